// Code, overlay and subcarrier replica of the eight taps
//
// Each tap finds its chip in the pass's code window through a relative index,
// so the code wrap is already folded into the window. The subcarrier phase is
// either the ratio times the code phase (slaved modes) or the double-estimator
// NCO, which runs here because a commit can enter that mode mid-vector and
// carries on from the slaved phase of the switch sample. A sample in
// double-estimator mode takes its product with the old ratio for that reason.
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
    output logic        [1:0][SC_W-1:0] o_sc_end
);

  localparam int LO_W = 32;

  // Index stage
  eng_bank_t                                                bank4;
  chan_cfg_t   [VEC_SAMPLES-1:0]                            cfg4;
  logic        [VEC_SAMPLES-1:0][     BOC_W-1:0]            ratio;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0][REL_W-1:0] rel;
  logic        [VEC_SAMPLES-1:0][LO_W+BOC_W-1:0]            part_lo;
  logic        [VEC_SAMPLES-1:0][      LO_W-1:0]            part_hi;
  logic        [VEC_SAMPLES-1:0]                            ovl_bit;

  // Lookup stage inputs
  vec_hdr_t                                                 n5_hdr_r;
  vec_smp_t                                                 n5_smp_r;
  logic        [VEC_SAMPLES-1:0][    TRIG_W-1:0]            n5_carr_index_r;
  close_t                                                   n5_close_r;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0][REL_W-1:0] n5_rel_r;
  logic        [VEC_SAMPLES-1:0][LO_W+BOC_W-1:0]            n5_part_lo_r;
  logic        [VEC_SAMPLES-1:0][      LO_W-1:0]            n5_part_hi_r;
  logic        [VEC_SAMPLES-1:0]                            n5_ovl_r;

  // Lookup stage
  eng_window_t                                              window5;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0]            chip_bit;
  logic        [VEC_SAMPLES-1:0][      SC_W-1:0]            slaved;
  eng_bank_t                                                bank5;
  logic        [            3:0][     MUL_W-1:0]            sc_mul;
  logic                                                     rebase;
  logic        [            1:0]                            anchor_pos;
  logic        [VEC_SAMPLES-1:0]                            de_mode;
  logic        [VEC_SAMPLES-1:0][      SC_W-1:0]            sc_step;
  logic        [       SC_W-1:0]                            sc_step_next;

  // Subcarrier stage inputs
  vec_hdr_t                                                 n6_hdr_r;
  vec_smp_t                                                 n6_smp_r;
  logic        [VEC_SAMPLES-1:0][    TRIG_W-1:0]            n6_carr_index_r;
  close_t                                                   n6_close_r;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0]            n6_code_r;
  logic        [VEC_SAMPLES-1:0][      SC_W-1:0]            n6_slaved_r;
  logic        [VEC_SAMPLES-1:0]                            n6_ovl_r;
  logic                                                     n6_rebase_r;
  logic        [            1:0]                            n6_anchor_pos_r;
  logic        [VEC_SAMPLES-1:0]                            n6_de_mode_r;
  logic        [VEC_SAMPLES-1:0][      SC_W-1:0]            n6_sc_step_r;
  logic        [       SC_W-1:0]                            n6_sc_step_next_r;
  logic        [       SC_W-1:0]                            n6_sc_start_r;

  // Subcarrier stage
  logic        [       SC_W-1:0]                            anchor;
  logic        [VEC_SAMPLES-1:0][      SC_W-1:0]            sc_phase;
  logic        [       SC_W-1:0]                            sc_next;
  logic        [       SC_W-1:0]                            sc_r;
  // Sign stage inputs
  vec_hdr_t                                                 n7_hdr_r;
  vec_smp_t                                                 n7_smp_r;
  logic        [VEC_SAMPLES-1:0][    TRIG_W-1:0]            n7_carr_index_r;
  close_t                                                   n7_close_r;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0]            n7_code_r;
  logic        [VEC_SAMPLES-1:0]                            n7_ovl_r;
  logic        [VEC_SAMPLES-1:0][TAP_OFS_FRAC:0]            n7_sc_r;

  // Sign stage
  eng_bank_t                                                bank7;
  chan_cfg_t   [VEC_SAMPLES-1:0]                            cfg7;
  logic        [VEC_SAMPLES-1:0][      TAPS-1:0]            sc_bit;
  rep_vec_t                                                 vec_nxt;
  rep_vec_t                                                 vec_r;
  logic        [            1:0][      SC_W-1:0]            sc_dump_r;
  logic        [            1:0][      SC_W-1:0]            sc_end_r;

  // Index stage: tap chip indexes, overlay bit and the slaved product halves
  assign bank4 = i_bank[i_vec.hdr.bank];

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      logic [CHIP_W+PHASE_W-1:0] code_lin;
      logic [OVL_PICKS-1:0] ovl_bits;
      cfg4[i] = i_vec.close.new_cfg[i] ? bank4.cfg_new : bank4.cfg_old;
      code_lin = {i_vec.chip[i], i_vec.code_phase[i]};
      ratio[i] = i_vec.close.new_cfg[i] ? i_vec.ratio_new : i_vec.ratio_old;
      part_lo[i] = (LO_W + BOC_W)'(code_lin[LO_W-1:0]) * (LO_W + BOC_W)'(ratio[i]);
      part_hi[i] = LO_W'(code_lin[CHIP_W+PHASE_W-1:LO_W]) * LO_W'(ratio[i]);
      ovl_bits   = i_vec.close.new_cfg[i] ? i_window[i_vec.hdr.bank].ovl_new :
          i_window[i_vec.hdr.bank].ovl_old;
      ovl_bit[i] = cfg4[i].ovl_en && ovl_bits[ovl_pick(i_vec.ovl_delta[i])];
      for (int j = 0; j < TAPS; j++) begin
        logic [TAP_OFS_W-1:0] ofs;
        ofs = cfg4[i].taps[j].code_ofs;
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
      n5_part_lo_r    <= part_lo;
      n5_part_hi_r    <= part_hi;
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
      slaved[i] = {
        n5_part_hi_r[i] + LO_W'(n5_part_lo_r[i][LO_W+BOC_W-1:LO_W]), n5_part_lo_r[i][LO_W-1:0]
      };
    end
  end

  // Subcarrier operands of each sample, picked a stage ahead of their adds
  assign bank5 = i_bank[n5_hdr_r.bank];
  assign sc_mul = {1'b0, n5_hdr_r.vec} >= bank5.rate_vec ? bank5.sc_mul_b : bank5.sc_mul_a;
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
    if ({1'b0, n5_hdr_r.vec} + 1'b1 == bank5.rate_vec && bank5.sc_step_en &&
        de_mode[VEC_SAMPLES-1]) begin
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
      n6_rebase_r       <= rebase;
      n6_anchor_pos_r   <= anchor_pos;
      n6_de_mode_r      <= de_mode;
      n6_sc_step_r      <= sc_step;
      n6_sc_step_next_r <= sc_step_next;
      n6_sc_start_r     <= bank5.sc;
    end
  end

  // Subcarrier stage: double-estimator NCO and the phase of each sample
  always_comb begin
    anchor = n6_hdr_r.first ? n6_sc_start_r : sc_r;
    if (n6_rebase_r) begin
      anchor = n6_slaved_r[n6_anchor_pos_r];
    end
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      sc_phase[i] = n6_de_mode_r[i] ? anchor + n6_sc_step_r[i] : n6_slaved_r[i];
    end
    sc_next = anchor + n6_sc_step_next_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sc_r <= '0;
    end else if (i_run && n6_hdr_r.valid) begin
      sc_r <= sc_next;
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
    if (i_run) begin
      n7_smp_r        <= n6_smp_r;
      n7_carr_index_r <= n6_carr_index_r;
      n7_close_r      <= n6_close_r;
      n7_code_r       <= n6_code_r;
      n7_ovl_r        <= n6_ovl_r;
      for (int i = 0; i < VEC_SAMPLES; i++) begin
        n7_sc_r[i] <= sc_phase[i][PHASE_W-:TAP_OFS_FRAC+1];
      end
    end
  end

  // Sign stage: subcarrier of each tap and the replica sign
  assign bank7 = i_bank[n7_hdr_r.bank];

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      cfg7[i] = n7_close_r.new_cfg[i] ? bank7.cfg_new : bank7.cfg_old;
      for (int j = 0; j < TAPS; j++) begin
        logic [TAP_OFS_FRAC:0] sub;
        sub = n7_sc_r[i] + cfg7[i].taps[j].sc_ofs[TAP_OFS_FRAC:0];
        sc_bit[i][j] = cfg7[i].boc_ratio != '0 &&
            (sub[TAP_OFS_FRAC] ^ (cfg7[i].boc_cos && sub[TAP_OFS_FRAC-1]));
      end
    end
  end

  always_comb begin
    vec_nxt            = '0;
    vec_nxt.hdr        = n7_hdr_r;
    vec_nxt.smp        = n7_smp_r;
    vec_nxt.carr_index = n7_carr_index_r;
    vec_nxt.close      = n7_close_r;
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      vec_nxt.replica[i] = n7_code_r[i] ^ sc_bit[i] ^ {TAPS{n7_ovl_r[i]}};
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
  assign unused_bank = ^{bank4, bank5, bank7, window5.ovl_old, window5.ovl_new};

  // Subcarrier phase at the closing sample and after the pass
  always_ff @(posedge i_clk) begin
    if (i_run && n6_hdr_r.valid) begin
      if (n6_close_r.close) begin
        sc_dump_r[n6_hdr_r.bank] <= sc_phase[n6_close_r.pos];
      end
      if (n6_hdr_r.tail) begin
        sc_end_r[n6_hdr_r.bank] <= sc_phase[0];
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
