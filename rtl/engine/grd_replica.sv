// Code, overlay and subcarrier replica of the eight taps
//
// Each tap finds its chip in the pass's code window through a relative index,
// so the code wrap is already folded into the window. The subcarrier phase is
// either the ratio times the epoch-extended code phase (slaved modes) or the
// double-estimator NCO, which runs here because a commit can enter that mode
// mid-vector and carries on from the slaved phase of the switch sample. A
// sample in double-estimator mode takes its product with the old ratio for
// that reason. The NCO runs in two halves over two stages.
module grd_replica
  import grd_pkg::*;
  import grd_engine_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_run,
    input  det_vec_t                    i_vec,
    input  eng_bank_t   [1:0]           i_bank,
    input  eng_window_t [1:0]           i_window,
    output rep_vec_t                    o_vec,
    output logic        [1:0][SC_W-1:0] o_sc_dump,
    output logic        [1:0][SC_W-1:0] o_sc_end,
    output logic        [1:0][SC_W-1:0] o_sc_snap
);

  // The slaved product is taken in parts, which are joined in the next stage
  localparam int PART_W = RATIO_PART_W;
  localparam int PARTS = RATIO_PARTS;
  localparam int PROD_W = RATIO_PROD_W;

  // The double-estimator NCO is split in two halves, and the replica takes
  // the high half's bits up to bit 48 of the phase
  localparam int SC_LO = SC_W / 2;
  localparam int SC_HI = SC_W - SC_LO;
  localparam int SIGN_W = PHASE_W + 1 - SC_LO;

  // Index stage
  eng_bank_t                                                 bank4;
  chan_cfg_t   [VEC_SAMPLES-1:0]                             cfg4;
  logic        [VEC_SAMPLES-1:0][     BOC_W-1:0]             ratio;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0][ REL_W-1:0] rel;
  logic        [VEC_SAMPLES-1:0][     PARTS-1:0][PROD_W-1:0] part;
  logic        [VEC_SAMPLES-1:0]                             ovl_bit;

  // Lookup stage inputs
  vec_hdr_t                                                  n5_hdr_r;
  vec_smp_t                                                  n5_smp_r;
  logic        [VEC_SAMPLES-1:0][    TRIG_W-1:0]             n5_carr_index_r;
  close_t                                                    n5_close_r;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0][ REL_W-1:0] n5_rel_r;
  logic        [VEC_SAMPLES-1:0][     PARTS-1:0][PROD_W-1:0] n5_part_r;
  logic        [VEC_SAMPLES-1:0]                             n5_ovl_r;

  // Lookup stage
  eng_window_t                                               window5;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0]             chip_bit;
  logic        [VEC_SAMPLES-1:0][      SC_W-1:0]             slaved;
  eng_bank_t                                                 bank5;
  logic        [            3:0][     MUL_W-1:0]             sc_mul;
  logic                                                      rebase;
  logic        [            1:0]                             anchor_pos;
  logic        [VEC_SAMPLES-1:0]                             de_mode;
  logic        [VEC_SAMPLES-1:0][      SC_W-1:0]             sc_step;
  logic        [       SC_W-1:0]                             sc_step_next;

  // Subcarrier low stage inputs
  vec_hdr_t                                                  n6_hdr_r;
  vec_smp_t                                                  n6_smp_r;
  logic        [VEC_SAMPLES-1:0][    TRIG_W-1:0]             n6_carr_index_r;
  close_t                                                    n6_close_r;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0]             n6_code_r;
  logic        [VEC_SAMPLES-1:0][      SC_W-1:0]             n6_slaved_r;
  logic        [VEC_SAMPLES-1:0]                             n6_ovl_r;
  logic                                                      n6_load_r;
  logic        [       SC_W-1:0]                             n6_load_sc_r;
  logic        [VEC_SAMPLES-1:0]                             n6_de_mode_r;
  logic        [VEC_SAMPLES-1:0][      SC_W-1:0]             n6_sc_step_r;
  logic        [       SC_W-1:0]                             n6_sc_step_next_r;

  // Subcarrier low stage: low halves of the double-estimator NCO
  logic        [      SC_LO-1:0]                             anchor_lo;
  logic        [VEC_SAMPLES-1:0][       SC_LO:0]             sc_lo;
  logic        [        SC_LO:0]                             sc_next_lo;
  logic        [      SC_LO-1:0]                             sc_lo_r;

  // Subcarrier high stage inputs
  vec_hdr_t                                                  n7_hdr_r;
  vec_smp_t                                                  n7_smp_r;
  logic        [VEC_SAMPLES-1:0][    TRIG_W-1:0]             n7_carr_index_r;
  close_t                                                    n7_close_r;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0]             n7_code_r;
  logic        [VEC_SAMPLES-1:0]                             n7_ovl_r;
  logic                                                      n7_load_r;
  logic        [      SC_HI-1:0]                             n7_load_hi_r;
  logic        [      SC_LO-1:0]                             n7_anchor_lo_r;
  logic        [VEC_SAMPLES-1:0]                             n7_de_mode_r;
  logic        [VEC_SAMPLES-1:0]                             n7_carry_r;
  logic        [VEC_SAMPLES-1:0][    SIGN_W-1:0]             n7_step_hi_r;
  logic        [VEC_SAMPLES-1:0][TAP_OFS_FRAC:0]             n7_slaved_sc_r;
  logic        [      SC_HI-1:0]                             n7_step_next_hi_r;
  logic                                                      n7_carry_next_r;
  logic        [       SC_W-1:0]                             n7_slaved_first_r;
  logic                                                      n7_close_de_r;
  logic                                                      n7_close_carry_r;
  logic        [      SC_LO-1:0]                             n7_close_lo_r;
  logic        [      SC_HI-1:0]                             n7_close_step_hi_r;
  logic        [       SC_W-1:0]                             n7_close_slaved_r;

  // Subcarrier high stage: high halves and the phase of each sample
  logic        [      SC_HI-1:0]                             anchor_hi;
  logic        [VEC_SAMPLES-1:0][    SIGN_W-1:0]             sc_sign_part;
  logic        [VEC_SAMPLES-1:0][TAP_OFS_FRAC:0]             sc_phase;
  logic        [      SC_HI-1:0]                             sc_hi_r;

  // Sign stage inputs
  vec_hdr_t                                                  n8_hdr_r;
  vec_smp_t                                                  n8_smp_r;
  logic        [VEC_SAMPLES-1:0][    TRIG_W-1:0]             n8_carr_index_r;
  close_t                                                    n8_close_r;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0]             n8_code_r;
  logic        [VEC_SAMPLES-1:0]                             n8_ovl_r;
  logic        [VEC_SAMPLES-1:0][TAP_OFS_FRAC:0]             n8_sc_r;

  // Sign stage
  eng_bank_t                                                 bank8;
  chan_cfg_t   [VEC_SAMPLES-1:0]                             cfg8;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0]             sc_bit;
  rep_vec_t                                                  vec_nxt;
  rep_vec_t                                                  vec_r;
  logic        [            1:0][      SC_W-1:0]             sc_dump_r;
  logic                                                      close_pend_r;
  logic                                                      close_bank_r;
  logic                                                      close_de_r;
  logic                                                      close_carry_r;
  logic        [      SC_HI-1:0]                             close_anchor_hi_r;
  logic        [      SC_HI-1:0]                             close_step_hi_r;
  logic        [      SC_LO-1:0]                             close_lo_r;
  logic        [       SC_W-1:0]                             close_slaved_r;
  logic        [            1:0][      SC_W-1:0]             sc_end_r;
  logic        [            1:0][      SC_W-1:0]             sc_snap_r;

  // Index stage: tap chip indexes, overlay bit and the slaved product halves
  assign bank4 = i_bank[i_vec.hdr.bank];

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      logic [CHIP_W+PHASE_W-1:0] code_lin;
      logic [OVL_PICKS-1:0] ovl_bits;
      cfg4[i]  = i_vec.close.new_cfg[i] ? bank4.cfg_new : bank4.cfg_old;
      code_lin = {i_vec.chip[i], i_vec.code_phase[i]};
      ratio[i] = i_vec.ratio[i];
      for (int k = 0; k < PARTS; k++) begin
        part[i][k] = PROD_W'(PART_W'(SC_W'(code_lin) >> (PART_W * k))) * PROD_W'(ratio[i]);
      end

      // The epoch term lands on the sub-chip count only
      part[i][PARTS-1] = part[i][PARTS-1] + PROD_W'(i_vec.sc_ext[i]);
      ovl_bits   = i_vec.close.new_cfg[i] ? i_window[i_vec.hdr.bank].ovl_new :
          i_window[i_vec.hdr.bank].ovl_old;
      ovl_bit[i] = cfg4[i].ovl_en && ovl_bits[ovl_pick(i_vec.ovl_delta[i])];
      for (int j = 0; j < TAPS; j++) begin
        logic [TAP_OFS_W-1:0] ofs;
        ofs = i_vec.close.new_cfg[i] ? bank4.cfg_new.taps[j].code_ofs : bank4.code_ofs[j];
        rel[i][j] = i_vec.rel_chip[i] + REL_W'($signed(ofs[TAP_OFS_W-1:TAP_OFS_FRAC])) +
            REL_W'(({1'b0, i_vec.code_phase[i][PHASE_W-1-:TAP_OFS_FRAC]} +
                    {1'b0, ofs[TAP_OFS_FRAC-1:0]}) >> TAP_OFS_FRAC);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n5_hdr_r <= '0;
    end else if (i_run) begin
      n5_hdr_r <= i_vec.hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      n5_smp_r        <= i_vec.smp;
      n5_carr_index_r <= i_vec.carr_index;
      n5_close_r      <= i_vec.close;
      n5_rel_r        <= rel;
      n5_part_r       <= part;
      n5_ovl_r        <= ovl_bit;
    end
  end

  // Lookup stage: one 256:1 mux per tap and sample, and the slaved phase
  assign window5 = i_window[n5_hdr_r.bank];

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      for (int j = 0; j < TAPS; j++) begin
        chip_bit[i][j] = window5.chips[n5_rel_r[i][j][7:0]];
      end
      slaved[i] = ratio_join(n5_part_r[i]);
    end
  end

  // Subcarrier operands of each sample, picked a stage ahead of their adds.
  // The NCO is loaded with the pass's starting phase on the first vector, and
  // with the slaved phase of the switch sample on entry to double-estimator
  // mode.
  assign bank5 = i_bank[n5_hdr_r.bank];
  assign sc_mul = n5_hdr_r.rate_b ? bank5.sc_mul_b : bank5.sc_mul_a;
  assign rebase = n5_close_r.commit && bank5.cfg_new.track == TRACK_DE &&
      bank5.cfg_old.track != TRACK_DE;
  assign anchor_pos = rebase ? n5_close_r.pos : 2'd0;

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      de_mode[i] = (n5_close_r.new_cfg[i] ? bank5.cfg_new.track : bank5.cfg_old.track) == TRACK_DE;
      sc_step[i] = '0;
      if (2'(i) > anchor_pos) begin
        sc_step[i] = SC_W'(sc_mul[2'(i)-anchor_pos-2'd1]);
      end
    end
    if (n5_hdr_r.rate_next && bank5.sc_step_en && de_mode[VEC_SAMPLES-1]) begin
      sc_step_next = bank5.sc_spec[2'd3-anchor_pos];
    end else begin
      sc_step_next = SC_W'(sc_mul[2'd3-anchor_pos]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n6_hdr_r <= '0;
    end else if (i_run) begin
      n6_hdr_r <= n5_hdr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      n6_smp_r          <= n5_smp_r;
      n6_carr_index_r   <= n5_carr_index_r;
      n6_close_r        <= n5_close_r;
      n6_code_r         <= chip_bit;
      n6_slaved_r       <= slaved;
      n6_ovl_r          <= n5_ovl_r;
      n6_load_r         <= n5_hdr_r.first || rebase;
      n6_load_sc_r      <= rebase ? slaved[anchor_pos] : bank5.sc;
      n6_de_mode_r      <= de_mode;
      n6_sc_step_r      <= sc_step;
      n6_sc_step_next_r <= sc_step_next;
    end
  end

  // Subcarrier low stage: the low half of the double-estimator NCO runs its
  // own recurrence, and the carries go to the high half a stage later
  assign anchor_lo = n6_load_r ? n6_load_sc_r[SC_LO-1:0] : sc_lo_r;

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      sc_lo[i] = {1'b0, anchor_lo} + {1'b0, n6_sc_step_r[i][SC_LO-1:0]};
    end
    sc_next_lo = {1'b0, anchor_lo} + {1'b0, n6_sc_step_next_r[SC_LO-1:0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_lo_r <= '0;
    end else if (i_run && n6_hdr_r.valid) begin
      sc_lo_r <= sc_next_lo[SC_LO-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n7_hdr_r <= '0;
    end else if (i_run) begin
      n7_hdr_r <= n6_hdr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [1:0] pos;
    pos = n6_close_r.pos;
    if (i_run) begin
      n7_smp_r          <= n6_smp_r;
      n7_carr_index_r   <= n6_carr_index_r;
      n7_close_r        <= n6_close_r;
      n7_code_r         <= n6_code_r;
      n7_ovl_r          <= n6_ovl_r;
      n7_load_r         <= n6_load_r;
      n7_load_hi_r      <= n6_load_sc_r[SC_W-1:SC_LO];
      n7_anchor_lo_r    <= anchor_lo;
      n7_de_mode_r      <= n6_de_mode_r;
      n7_step_next_hi_r <= n6_sc_step_next_r[SC_W-1:SC_LO];
      n7_carry_next_r   <= sc_next_lo[SC_LO];
      n7_slaved_first_r <= n6_slaved_r[0];
      for (int i = 0; i < VEC_SAMPLES; i++) begin
        n7_carry_r[i]     <= sc_lo[i][SC_LO];
        n7_step_hi_r[i]   <= n6_sc_step_r[i][PHASE_W:SC_LO];
        n7_slaved_sc_r[i] <= n6_slaved_r[i][PHASE_W-:TAP_OFS_FRAC+1];
      end

      // Operands of the closing sample's phase
      n7_close_de_r      <= n6_de_mode_r[pos];
      n7_close_carry_r   <= sc_lo[pos][SC_LO];
      n7_close_lo_r      <= sc_lo[pos][SC_LO-1:0];
      n7_close_step_hi_r <= n6_sc_step_r[pos][SC_W-1:SC_LO];
      n7_close_slaved_r  <= n6_slaved_r[pos];
    end
  end

  // Subcarrier high stage: the high half, of which the replica needs only
  // the bits up to the sub-chip count's lowest
  assign anchor_hi = n7_load_r ? n7_load_hi_r : sc_hi_r;

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      sc_sign_part[i] = SIGN_W'(anchor_hi) + n7_step_hi_r[i] + SIGN_W'(n7_carry_r[i]);
      sc_phase[i] = n7_de_mode_r[i] ? sc_sign_part[i][SIGN_W-1-:TAP_OFS_FRAC+1] : n7_slaved_sc_r[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_hi_r <= '0;
    end else if (i_run && n7_hdr_r.valid) begin
      sc_hi_r <= anchor_hi + n7_step_next_hi_r + SC_HI'(n7_carry_next_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n8_hdr_r <= '0;
    end else if (i_run) begin
      n8_hdr_r <= n7_hdr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      n8_smp_r        <= n7_smp_r;
      n8_carr_index_r <= n7_carr_index_r;
      n8_close_r      <= n7_close_r;
      n8_code_r       <= n7_code_r;
      n8_ovl_r        <= n7_ovl_r;
      n8_sc_r         <= sc_phase;
    end
  end

  // Sign stage: subcarrier of each tap and the replica sign
  assign bank8 = i_bank[n8_hdr_r.bank];

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      cfg8[i] = n8_close_r.new_cfg[i] ? bank8.cfg_new : bank8.cfg_old;
      for (int j = 0; j < TAPS; j++) begin
        logic [TAP_OFS_FRAC:0] sub;
        sub = n8_sc_r[i] + cfg8[i].taps[j].sc_ofs[TAP_OFS_FRAC:0];
        sc_bit[i][j] = cfg8[i].boc_ratio != '0 &&
            (sub[TAP_OFS_FRAC] ^ (cfg8[i].boc_cos && sub[TAP_OFS_FRAC-1]));
      end
    end
  end

  always_comb begin
    vec_nxt            = '0;
    vec_nxt.hdr        = n8_hdr_r;
    vec_nxt.smp        = n8_smp_r;
    vec_nxt.carr_index = n8_carr_index_r;
    vec_nxt.close      = n8_close_r;
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      vec_nxt.replica[i] = n8_code_r[i] ^ sc_bit[i] ^ {TAPS{n8_ovl_r[i]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_r.hdr <= '0;
    end else if (i_run) begin
      vec_r.hdr <= vec_nxt.hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      vec_r.smp        <= vec_nxt.smp;
      vec_r.carr_index <= vec_nxt.carr_index;
      vec_r.replica    <= vec_nxt.replica;
      vec_r.close      <= vec_nxt.close;
    end
  end

  assign o_vec = vec_r;

  // Each stage reads only its own fields of the shared bank and window
  logic unused_bank;
  assign unused_bank = ^{bank4, bank5, bank8, window5.ovl_old, window5.ovl_new};

  // Subcarrier phase after the pass. The tail's first sample never takes a
  // step, so in double-estimator mode it is the NCO's value.
  always_ff @(posedge i_clk) begin
    if (i_run && n7_hdr_r.valid && n7_hdr_r.tail) begin
      sc_end_r[n7_hdr_r.bank] <= n7_de_mode_r[0] ? {anchor_hi, n7_anchor_lo_r} : n7_slaved_first_r;
    end
  end

  // Subcarrier phase at the tic's sample, the first of its vector, which
  // likewise never takes a step
  always_ff @(posedge i_clk) begin
    if (i_run && n7_hdr_r.valid && n7_hdr_r.snap) begin
      sc_snap_r[n7_hdr_r.bank] <= n7_de_mode_r[0] ? {anchor_hi, n7_anchor_lo_r} : n7_slaved_first_r;
    end
  end

  assign o_sc_snap = sc_snap_r;

  // The closing sample's high half is added a cycle later from its operands,
  // to keep the add out of the closing sample's select. The dump reads it
  // only when the pass's tail leaves the correlator.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_pend_r <= 1'b0;
    end else begin
      close_pend_r <= i_run && n7_hdr_r.valid && n7_close_r.close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && n7_hdr_r.valid && n7_close_r.close) begin
      close_bank_r      <= n7_hdr_r.bank;
      close_de_r        <= n7_close_de_r;
      close_carry_r     <= n7_close_carry_r;
      close_anchor_hi_r <= anchor_hi;
      close_step_hi_r   <= n7_close_step_hi_r;
      close_lo_r        <= n7_close_lo_r;
      close_slaved_r    <= n7_close_slaved_r;
    end
    if (close_pend_r) begin
      if (close_de_r) begin
        sc_dump_r[close_bank_r] <= {
          close_anchor_hi_r + close_step_hi_r + SC_HI'(close_carry_r), close_lo_r
        };
      end else begin
        sc_dump_r[close_bank_r] <= close_slaved_r;
      end
    end
  end

  assign o_sc_dump = sc_dump_r;
  assign o_sc_end  = sc_end_r;

  // Window reach
  // verilog_format: off
  for (genvar i = 0; i < VEC_SAMPLES; i++) begin : g_reach
    for (genvar j = 0; j < TAPS; j++) begin : g_tap
      a_window_reach: assert property (@(posedge i_clk) disable iff (!i_rst_n)
          n5_hdr_r.valid && !n5_hdr_r.tail |-> n5_rel_r[i][j] < REL_W'(WINDOW_BITS))
        else $error("%m: tap index outside the code window");
    end
  end
  // verilog_format: on

endmodule
