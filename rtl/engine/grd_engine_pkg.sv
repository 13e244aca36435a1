// Internal types of the correlator engine
package grd_engine_pkg;
  import grd_pkg::*;

  // Vector positions in a pass, with VEC_NONE for a RATE, commit or stop not due in it
  localparam int VEC_W = 7;
  localparam logic [VEC_W-1:0] VEC_NONE = '1;

  // Sample offset in a block, and its vector and buffer word
  localparam int OFS_W = 8;
  localparam int VEC_IDX_W = 6;
  localparam int WORD_OFS_W = 4;
  localparam logic [VEC_IDX_W-1:0] LAST_VEC = '1;
  localparam logic [WORD_OFS_W-1:0] LAST_WORD = '1;

  function automatic logic [VEC_IDX_W-1:0] vec_of(logic [OFS_W-1:0] offset);
    return VEC_IDX_W'(offset >> (OFS_W - VEC_IDX_W));
  endfunction

  function automatic logic [WORD_OFS_W-1:0] word_of(logic [OFS_W-1:0] offset);
    return WORD_OFS_W'(offset >> (OFS_W - WORD_OFS_W));
  endfunction

  // Rate multiples and steps, signed, wide enough for four rates plus a step.
  // The stream adds them in two halves.
  localparam int MUL_W = 52;
  localparam int MUL_LO_W = MUL_W / 2;
  localparam int SC_W = SUBCHIP_W + PHASE_W;

  // Ratio products R x for the subcarrier, taken in 16-bit parts so that
  // each part has a short carry chain; the parts are joined by carry select
  localparam int RATIO_PART_W = 16;
  localparam int RATIO_PARTS = SC_W / RATIO_PART_W;
  localparam int RATIO_PROD_W = RATIO_PART_W + BOC_W;

  typedef logic [RATIO_PARTS-1:0][RATIO_PROD_W-1:0] ratio_parts_t;

  function automatic ratio_parts_t ratio_split(logic [SC_W-1:0] value, logic [BOC_W-1:0] ratio);
    ratio_parts_t parts;
    for (int k = 0; k < RATIO_PARTS; k++) begin
      parts[k] = RATIO_PROD_W'(value[RATIO_PART_W*k+:RATIO_PART_W]) * RATIO_PROD_W'(ratio);
    end
    return parts;
  endfunction

  // Sum of the parts, each 16 bits above the one before, modulo 2^64. Every
  // 16-bit group is added for both carries in and then picked, so the carry
  // only ripples through the multiplexers.
  function automatic logic [SC_W-1:0] ratio_join(ratio_parts_t parts);
    logic [SC_W-1:0] sum;
    logic            carry;
    sum[RATIO_PART_W-1:0] = parts[0][RATIO_PART_W-1:0];
    carry = 1'b0;
    for (int k = 1; k < RATIO_PARTS; k++) begin
      logic [RATIO_PART_W:0] with_0;
      logic [RATIO_PART_W:0] with_1;
      with_0 = {1'b0, parts[k][RATIO_PART_W-1:0]} +
          (RATIO_PART_W + 1)'(parts[k-1][RATIO_PROD_W-1:RATIO_PART_W]);
      with_1 = {1'b0, parts[k][RATIO_PART_W-1:0]} +
          (RATIO_PART_W + 1)'(parts[k-1][RATIO_PROD_W-1:RATIO_PART_W]) + 1'b1;
      {carry, sum[RATIO_PART_W*k+:RATIO_PART_W]} = carry ? with_1 : with_0;
    end
    return sum;
  endfunction

  // Code window: chips of a pass seen relative to the window base
  localparam int WINDOW_BITS = 256;
  localparam int WINDOW_LEAD = 16;
  localparam int REL_W = 9;
  localparam int OVL_PICKS = 3;

  // Wipe-off and tap sums
  localparam int Y_W = 10;
  localparam int V_W = 12;

  // Samples of one vector
  typedef logic [VEC_SAMPLES-1:0][SMP_W-1:0] vec_smp_t;

  // Everything a pass needs once it streams, computed at setup
  typedef struct packed {
    // Pass identity
    logic [CH_W-1:0]      ch;
    logic [BLK_IDX_W-1:0] block;
    logic [VEC_IDX_W-1:0] first_vec;
    logic                 is_start;
    logic                 cmd_applied;
    logic                 commit_valid;
    logic [VEC_W-1:0]     commit_vec;
    logic [VEC_W-1:0]     rate_vec;
    logic [VEC_W-1:0]     stop_vec;
    logic                 sc_step_en;
    logic                 snap_en;
    logic                 snap_slot;
    logic [VEC_IDX_W-1:0] snap_vec;
    chan_cfg_t            cfg_old;
    chan_cfg_t            cfg_new;

    // Tap spacing and the code offsets it gives the old configuration
    logic [SPACING_W-1:0]           spacing;
    logic [TAPS-1:0][TAP_OFS_W-1:0] code_ofs;

    // State at the first processed sample
    logic [CYCLE_W-1:0] carr_cycles;
    logic [PHASE_W-1:0] carr_phase;
    logic [CHIP_W-1:0]  code_chip;
    logic [PHASE_W-1:0] code_phase;
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCH_W-1:0] dump_epoch;
    logic [REL_W-1:0]   rel_chip;
    logic [1:0]         ovl_delta;
    logic               epoch_first;
    logic [SC_W-1:0]    sc;

    // Epoch count that closes the open integration, and the aligned-commit
    // test of each overlay pick
    logic [EPOCH_W-1:0]   due_epoch;
    logic [OVL_PICKS-1:0] align_match;

    // Rate terms before and after the RATE target
    logic [PHASE_W-1:0] carr_cmd_a;
    logic [PHASE_W-1:0] carr_cmd_b;
    logic [PHASE_W-1:0] carr_loop;
    logic [PHASE_W-1:0] code_cmd_a;
    logic [PHASE_W-1:0] code_cmd_b;
    logic [PHASE_W-1:0] code_loop;
    logic [PHASE_W-1:0] sc_cmd_a;
    logic [PHASE_W-1:0] sc_cmd_b;
    logic [PHASE_W-1:0] sc_loop;

    // Subcarrier terms handed over from the code, for a pass that may enter
    // double-estimator mode through its commit
    logic               sc_hand;
    logic [PHASE_W-1:0] sc_hand_cmd;
    logic [PHASE_W-1:0] sc_hand_loop;
    logic [PHASE_W-1:0] carr_rate_a;
    logic [PHASE_W-1:0] carr_rate_b;
    logic [PHASE_W-1:0] code_rate_a;
    logic [PHASE_W-1:0] code_rate_b;

    // Multiples 1 to 4 of each rate, and the increment into the RATE target
    logic [3:0][MUL_W-1:0] carr_mul_a;
    logic [3:0][MUL_W-1:0] carr_mul_b;
    logic [MUL_W-1:0]      carr_spec;
    logic [3:0][MUL_W-1:0] code_mul_a;
    logic [3:0][MUL_W-1:0] code_mul_b;
    logic [MUL_W-1:0]      code_spec;
    logic [3:0][MUL_W-1:0] sc_mul_a;
    logic [3:0][MUL_W-1:0] sc_mul_b;
    logic [3:0][SC_W-1:0]  sc_spec;

    // Overlay indexes for ovl_delta -1, 0 and +1
    logic [OVL_PICKS-1:0][OVL_IDX_W-1:0] ovl_picks;

    // Epoch term R E LEN of the slaved sub-chip count for the same three
    // epochs, with the old and the new ratio
    logic [OVL_PICKS-1:0][SUBCHIP_W-1:0] sc_ext_old;
    logic [OVL_PICKS-1:0][SUBCHIP_W-1:0] sc_ext_new;

    // Accumulators and flags of the open integration
    logic [TAPS-1:0][1:0][ACC_FULL_W-1:0] acc;
    logic                                 sat;
    logic                                 host_step;
    logic                                 first;
    logic [1:0]                           cfg_ver;

    // RATE of the pass carries a code or subcarrier step
    logic rate_step;
  } eng_bank_t;

  // Code window and overlay bits of a pass
  typedef struct packed {
    logic [WINDOW_BITS-1:0] chips;
    logic [OVL_PICKS-1:0]   ovl_old;
    logic [OVL_PICKS-1:0]   ovl_new;
  } eng_window_t;

  // Vector header carried down the pipeline, with the vector's place against
  // the RATE target (at or after it, or just before it) and whether its first
  // sample is the tic's
  typedef struct packed {
    logic                 valid;
    logic                 first;
    logic                 tail;
    logic                 bank;
    logic [VEC_IDX_W-1:0] vec;
    logic                 rate_b;
    logic                 rate_next;
    logic                 snap;
  } vec_hdr_t;

  // Low halves of the issue stage's NCO operands, picked from the bank a
  // cycle ahead: the multiples for samples 1 to 3, the increment to the next
  // vector and the pass's starting phase
  typedef struct packed {
    logic [2:0][MUL_LO_W-1:0] carr_mul;
    logic [2:0][MUL_LO_W-1:0] code_mul;
    logic [MUL_LO_W-1:0]      carr_inc;
    logic [MUL_LO_W-1:0]      code_inc;
    logic [MUL_LO_W-1:0]      carr_base;
    logic [MUL_LO_W-1:0]      code_base;
  } nco_issue_t;

  // Per-sample code and carrier state after the counters
  typedef struct packed {
    vec_hdr_t                            hdr;
    vec_smp_t                            smp;
    logic [VEC_SAMPLES-1:0][PHASE_W-1:0] carr_phase;
    logic [VEC_SAMPLES-1:0][3:0]         carr_delta;
    logic [CYCLE_W-1:0]                  carr_cycles;
    logic [VEC_SAMPLES-1:0][CHIP_W-1:0]  chip;
    logic [VEC_SAMPLES-1:0][PHASE_W-1:0] code_phase;
    logic [VEC_SAMPLES-1:0][EPOCH_W-1:0] epoch;
    logic [VEC_SAMPLES-1:0][1:0]         ovl_delta;
    logic [VEC_SAMPLES-1:0][REL_W-1:0]   rel_chip;
    logic [VEC_SAMPLES-1:0]              epoch_hit;
    logic [EPOCH_W-1:0]                  due_epoch;
    logic                                live;
    logic                                commit_ok;
  } nco_vec_t;

  // Integration boundary of a vector
  typedef struct packed {
    logic                   close;
    logic [1:0]             pos;
    logic                   commit;
    logic [VEC_SAMPLES-1:0] new_cfg;
  } close_t;

  // Vector after the dump decision, as the replica needs it
  typedef struct packed {
    vec_hdr_t                              hdr;
    vec_smp_t                              smp;
    logic [VEC_SAMPLES-1:0][TRIG_W-1:0]    carr_index;
    logic [VEC_SAMPLES-1:0][CHIP_W-1:0]    chip;
    logic [VEC_SAMPLES-1:0][PHASE_W-1:0]   code_phase;
    logic [VEC_SAMPLES-1:0][1:0]           ovl_delta;
    logic [VEC_SAMPLES-1:0][REL_W-1:0]     rel_chip;
    logic [VEC_SAMPLES-1:0][BOC_W-1:0]     ratio;
    logic [VEC_SAMPLES-1:0][SUBCHIP_W-1:0] sc_ext;
    close_t                                close;
  } det_vec_t;

  // Vector with its replica signs, as the correlator needs it
  typedef struct packed {
    vec_hdr_t                           hdr;
    vec_smp_t                           smp;
    logic [VEC_SAMPLES-1:0][TRIG_W-1:0] carr_index;
    logic [VEC_SAMPLES-1:0][TAPS-1:0]   replica;
    close_t                             close;
  } rep_vec_t;

  // Dump fields taken at the closing sample
  typedef struct packed {
    logic [SMP_IDX_W-1:0] index;
    logic [EPOCH_W-1:0]   epoch;
    logic [CHIP_W-1:0]    code_chip;
    logic [PHASE_W-1:0]   code_phase;
    logic [CYCLE_W-1:0]   carr_cycles;
    logic [3:0]           carr_delta;
    logic [PHASE_W-1:0]   carr_phase;
    logic [OVL_IDX_W-1:0] ovl_idx;
    logic [PHASE_W-1:0]   carr_rate;
    logic [PHASE_W-1:0]   code_rate;
    logic                 short_dump;
    logic                 commit;
    logic                 host_step;
  } dump_state_t;

  // Code and carrier state at the tic's sample, and the configuration there
  typedef struct packed {
    logic [EPOCH_W-1:0]   epoch;
    logic [CHIP_W-1:0]    code_chip;
    logic [PHASE_W-1:0]   code_phase;
    logic [CYCLE_W-1:0]   carr_cycles;
    logic [PHASE_W-1:0]   carr_phase;
    logic [OVL_IDX_W-1:0] ovl_idx;
    logic [PHASE_W-1:0]   carr_rate;
    logic                 new_cfg;
  } snap_state_t;

  // End-of-pass code and carrier state
  typedef struct packed {
    logic [CYCLE_W-1:0]   carr_cycles;
    logic [PHASE_W-1:0]   carr_phase;
    logic [CHIP_W-1:0]    code_chip;
    logic [PHASE_W-1:0]   code_phase;
    logic [EPOCH_W-1:0]   epoch;
    logic [EPOCH_W-1:0]   dump_epoch;
    logic [OVL_IDX_W-1:0] ovl_idx;
    logic                 switched;
    logic                 dumped;
    logic                 config_error;
    logic                 host_step;
  } end_state_t;

  // Overlay pick of an epoch offset of -1, 0 or +1 from the pass start
  function automatic logic [1:0] ovl_pick(logic [1:0] delta);
    case (delta)
      2'b11:   return 2'd0;
      2'b00:   return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // Carrier wipe-off table, round(15 cos(2 pi (i + 0.5) / 32))
  function automatic logic signed [LEVEL_W-1:0] trig_cos(logic [TRIG_W-1:0] index);
    logic signed [LEVEL_W-1:0] quarter[8];
    logic signed [LEVEL_W-1:0] value;
    quarter = '{5'sd15, 5'sd14, 5'sd13, 5'sd12, 5'sd10, 5'sd7, 5'sd4, 5'sd1};
    case (index[4:3])
      2'd0: value = quarter[index[2:0]];
      2'd1: value = -quarter[3'd7-index[2:0]];
      2'd2: value = -quarter[index[2:0]];
      default: value = quarter[3'd7-index[2:0]];
    endcase
    return value;
  endfunction

  // Sine is the cosine a quarter cycle back
  function automatic logic signed [LEVEL_W-1:0] trig_sin(logic [TRIG_W-1:0] index);
    return trig_cos(index - TRIG_W'(8));
  endfunction

  // Level of one component of a buffer sample
  function automatic logic signed [LEVEL_W-1:0] smp_level(logic erased, logic [RAW_W-1:0] code);
    logic [LEVEL_W-1:0] level;
    level = {code, 1'b0} - LEVEL_W'(15);
    return erased ? '0 : $signed(level);
  endfunction

endpackage
