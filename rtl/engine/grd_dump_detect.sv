// Integration boundaries and the configuration switch of the current pass
//
// Every sample is tested against the epoch count that closes the open
// integration, and a pending commit is switched at the first sample that meets
// its rule. A pass closes at most one integration, so after its close nothing
// is tested again, and its NCO state is taken here for the dump. Nothing closes
// or switches from the vector at which a pass stops on the code rate check.
module grd_dump_detect
  import grd_pkg::*;
  import grd_engine_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_run,
    input  nco_vec_t          i_vec,
    input  eng_bank_t   [1:0] i_bank,
    output det_vec_t          o_vec,
    output dump_state_t [1:0] o_dump_state,
    output end_state_t  [1:0] o_end_state,
    output snap_state_t [1:0] o_snap_state,
    output logic        [1:0] o_snap_hit
);

  eng_bank_t                                    bank;
  logic        [    EPOCH_W-1:0]                dump_epoch_r;
  logic                                         switched_r;
  logic                                         closed_r;
  logic        [    EPOCH_W-1:0]                dump_epoch;
  logic                                         switched;
  logic                                         closed;
  logic                                         step_pending_r;
  logic                                         step_pending;
  logic                                         step_here;
  logic        [VEC_SAMPLES-1:0][OVL_IDX_W-1:0] ovl_idx;
  logic        [VEC_SAMPLES-1:0][  EPOCH_W-1:0] margin;
  logic        [VEC_SAMPLES-1:0]                due;
  logic        [VEC_SAMPLES-1:0]                switch_hit;
  logic                                         commit_armed;
  logic                                         any_close;
  logic        [            1:0]                pos;
  close_t                                       close;
  det_vec_t                                     vec_nxt;
  det_vec_t                                     vec_r;
  dump_state_t                                  dump_nxt;
  end_state_t                                   end_nxt;
  dump_state_t [            1:0]                dump_state_r;
  end_state_t  [            1:0]                end_state_r;
  logic                                         snap_hit;
  snap_state_t                                  snap_nxt;
  snap_state_t [            1:0]                snap_state_r;
  logic        [            1:0]                snap_hit_r;

  assign bank = i_bank[i_vec.hdr.bank];
  assign dump_epoch = i_vec.hdr.first ? bank.dump_epoch : dump_epoch_r;
  assign switched = i_vec.hdr.first ? 1'b0 : switched_r;
  assign closed = i_vec.hdr.first ? 1'b0 : closed_r;
  assign commit_armed = i_vec.commit_ok && !closed;

  // A RATE step lands on the first sample of its vector after that sample's
  // close test, so an integration closed there ends before the step and the
  // step goes to the next one.
  assign step_pending = i_vec.hdr.first ? bank.host_step : step_pending_r;
  assign step_here = bank.rate_step && !i_vec.hdr.tail && bank.stop_vec == VEC_NONE
      && {1'b0, i_vec.hdr.vec} == bank.rate_vec;

  // Close and switch tests of each sample
  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      logic [1:0] pick;
      pick       = grd_engine_pkg::ovl_pick(i_vec.ovl_delta[i]);
      ovl_idx[i] = bank.ovl_picks[pick];
      margin[i]  = i_vec.epoch[i] - i_vec.due_epoch;
      due[i]     = !margin[i][EPOCH_W-1] && i_vec.live && !closed;
      if (bank.cfg_new.align_en) begin
        switch_hit[i] = commit_armed && i_vec.epoch_hit[i] && bank.align_match[pick];
      end else begin
        switch_hit[i] = commit_armed && due[i];
      end
    end
  end

  // First boundary in the vector
  always_comb begin
    any_close = |(due | switch_hit);
    pos       = 2'd0;
    for (int i = VEC_SAMPLES - 1; i >= 0; i--) begin
      if (due[i] || switch_hit[i]) begin
        pos = 2'(i);
      end
    end
    close        = '0;
    close.close  = any_close;
    close.pos    = pos;
    close.commit = any_close && switch_hit[pos];
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      close.new_cfg[i] = switched || (close.commit && 2'(i) >= pos);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dump_epoch_r   <= '0;
      switched_r     <= 1'b0;
      closed_r       <= 1'b0;
      step_pending_r <= 1'b0;
    end else if (i_run && i_vec.hdr.valid) begin
      dump_epoch_r   <= any_close ? i_vec.epoch[pos] : dump_epoch;
      switched_r     <= switched || close.commit;
      closed_r       <= closed || any_close;
      step_pending_r <= any_close ? step_here && pos == '0 : step_pending || step_here;
    end
  end

  // Vector to the replica
  always_comb begin
    vec_nxt            = '0;
    vec_nxt.hdr        = i_vec.hdr;
    vec_nxt.smp        = i_vec.smp;
    vec_nxt.chip       = i_vec.chip;
    vec_nxt.code_phase = i_vec.code_phase;
    vec_nxt.ovl_delta  = i_vec.ovl_delta;
    vec_nxt.rel_chip   = i_vec.rel_chip;
    vec_nxt.close      = close;

    // Slaved subcarrier ratio and epoch term of each sample. A sample in
    // double-estimator mode keeps the old ones, from which the new mode starts.
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      logic [1:0] pick;
      pick = grd_engine_pkg::ovl_pick(i_vec.ovl_delta[i]);
      vec_nxt.carr_index[i] = i_vec.carr_phase[i][PHASE_W-1-:TRIG_W];
      if (close.new_cfg[i] && bank.cfg_new.track != TRACK_DE) begin
        vec_nxt.ratio[i]  = bank.cfg_new.boc_ratio;
        vec_nxt.sc_ext[i] = bank.sc_ext_new[pick];
      end else begin
        vec_nxt.ratio[i]  = bank.cfg_old.boc_ratio;
        vec_nxt.sc_ext[i] = bank.sc_ext_old[pick];
      end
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
      vec_r.chip       <= vec_nxt.chip;
      vec_r.code_phase <= vec_nxt.code_phase;
      vec_r.ovl_delta  <= vec_nxt.ovl_delta;
      vec_r.rel_chip   <= vec_nxt.rel_chip;
      vec_r.close      <= vec_nxt.close;
      vec_r.ratio      <= vec_nxt.ratio;
      vec_r.sc_ext     <= vec_nxt.sc_ext;
    end
  end

  assign o_vec = vec_r;

  // NCO state at the closing sample
  always_comb begin
    dump_nxt             = '0;
    dump_nxt.index       = {bank.block, i_vec.hdr.vec, pos};
    dump_nxt.epoch       = i_vec.epoch[pos];
    dump_nxt.code_chip   = i_vec.chip[pos];
    dump_nxt.code_phase  = i_vec.code_phase[pos];
    dump_nxt.carr_cycles = i_vec.carr_cycles;
    dump_nxt.carr_delta  = i_vec.carr_delta[pos];
    dump_nxt.carr_phase  = i_vec.carr_phase[pos];
    dump_nxt.ovl_idx     = ovl_idx[pos];
    if (i_vec.hdr.rate_b) begin
      dump_nxt.carr_rate = bank.carr_rate_b;
      dump_nxt.code_rate = bank.code_rate_b;
    end else begin
      dump_nxt.carr_rate = bank.carr_rate_a;
      dump_nxt.code_rate = bank.code_rate_a;
    end
    dump_nxt.short_dump = close.commit && !due[pos];
    dump_nxt.commit     = close.commit;
    dump_nxt.host_step  = step_pending || (step_here && pos != '0);
  end

  // NCO state after the last sample, carried by the tail vector
  always_comb begin
    end_nxt              = '0;
    end_nxt.carr_cycles  = i_vec.carr_cycles;
    end_nxt.carr_phase   = i_vec.carr_phase[0];
    end_nxt.code_chip    = i_vec.chip[0];
    end_nxt.code_phase   = i_vec.code_phase[0];
    end_nxt.epoch        = i_vec.epoch[0];
    end_nxt.dump_epoch   = dump_epoch;
    end_nxt.ovl_idx      = ovl_idx[0];
    end_nxt.switched     = switched;
    end_nxt.dumped       = closed && bank.stop_vec == VEC_NONE;
    end_nxt.config_error = bank.stop_vec != VEC_NONE;
    end_nxt.host_step    = step_pending;
  end

  always_ff @(posedge i_clk) begin
    if (i_run && i_vec.hdr.valid) begin
      if (any_close) begin
        dump_state_r[i_vec.hdr.bank] <= dump_nxt;
      end
      if (i_vec.hdr.tail) begin
        end_state_r[i_vec.hdr.bank] <= end_nxt;
      end
    end
  end

  // NCO state at the tic's sample, the first of its vector. The vector's
  // first sample never carries a cycle step of its own.
  assign snap_hit = i_vec.hdr.snap && i_vec.live;

  always_comb begin
    snap_nxt             = '0;
    snap_nxt.epoch       = i_vec.epoch[0];
    snap_nxt.code_chip   = i_vec.chip[0];
    snap_nxt.code_phase  = i_vec.code_phase[0];
    snap_nxt.carr_cycles = i_vec.carr_cycles;
    snap_nxt.carr_phase  = i_vec.carr_phase[0];
    snap_nxt.ovl_idx     = ovl_idx[0];
    snap_nxt.carr_rate   = i_vec.hdr.rate_b ? bank.carr_rate_b : bank.carr_rate_a;
    snap_nxt.new_cfg     = close.new_cfg[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_hit_r <= '0;
    end else if (i_run && i_vec.hdr.valid) begin
      if (i_vec.hdr.first) begin
        snap_hit_r[i_vec.hdr.bank] <= snap_hit;
      end else if (snap_hit) begin
        snap_hit_r[i_vec.hdr.bank] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && i_vec.hdr.valid && snap_hit) begin
      snap_state_r[i_vec.hdr.bank] <= snap_nxt;
    end
  end

  assign o_snap_state = snap_state_r;
  assign o_snap_hit   = snap_hit_r;

  // Only the pass's own fields of the shared bank are read here
  logic unused_bank;
  assign unused_bank = ^bank;

  assign o_dump_state = dump_state_r;
  assign o_end_state  = end_state_r;

  // Boundary checks
  // verilog_format: off
  a_tail_no_close: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vec.hdr.valid && i_vec.hdr.tail |-> !any_close)
    else $error("%m: integration closed on the tail vector");
  a_first_not_tail: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vec.hdr.valid |-> !(i_vec.hdr.first && i_vec.hdr.tail))
    else $error("%m: pass without samples");
  a_snap_no_cycle_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vec.hdr.valid && snap_hit |-> i_vec.carr_delta[0] == '0)
    else $error("%m: cycle step on the first sample of the tic's vector");
  a_one_close: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vec.hdr.valid && any_close |-> !closed)
    else $error("%m: second integration closed in one pass");
  // verilog_format: on

endmodule
