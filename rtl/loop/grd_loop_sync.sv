// Bit and symbol synchronization of the lock supervisor
//
// Everything that does not wait for the phase lock is worked out in the
// sixteen cycles after the context window: the histogram bin and its
// increment, the overlay index B that the engine wipes with chip 0, found as
// OVL_OFFSET mod OVL_LEN by a serial remainder, and the next values of the
// symbol search counters. A slip needs misfits in two symbols, so one wrong
// sign at the right alignment does not move the overlay. At i_decide the
// phase lock arrives and the outputs follow from it in a few gates, for the
// lock supervisor to merge into the loop state and the update.
module grd_loop_sync
  import grd_pkg::*;
  import grd_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Context window
    input logic                          i_start,
    input lock_state_t                   i_state,
    input loop_word2_t                   i_word2,
    input logic        [SYM_COUNT_W-1:0] i_sym_count,
    input logic        [    DFLAG_W-1:0] i_flags,
    input logic        [            7:0] i_epoch,
    input logic        [  OVL_IDX_W-1:0] i_ovl_idx,
    input logic                          i_sign,
    input logic                          i_ovl_en,
    input logic        [ CODE_LEN_W-1:0] i_ovl_len,
    input logic        [  OVL_IDX_W-1:0] i_ovl_offset,

    // Decision, with the phase lock after step 3
    input  logic      i_decide,
    input  logic      i_pl,
    output sync_out_t o_sync
);

  localparam int STEPS = 16;
  localparam int REM_STEPS = OVL_IDX_W;
  localparam int ST_HOLD = REM_STEPS;

  logic [STEPS-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      step_r <= {step_r[STEPS-2:0], i_start};
    end
  end

  // Capture at the context window
  logic                   first_r;
  logic                   short_r;
  logic                   commit_r;
  logic                   sign_r;
  logic [            7:0] epoch_r;
  logic [  OVL_IDX_W-1:0] ovl_r;
  logic                   armed_r;
  logic [SYM_COUNT_W-1:0] sym_count_r;
  logic [ CODE_LEN_W-1:0] len_r;
  logic                   pv_r;
  logic                   ps_r;
  logic [            7:0] pe_r;
  logic [  OVL_IDX_W-1:0] po_r;
  logic                   ss_r;
  logic                   sl_r;
  logic [  SYM_FIT_W-1:0] sq_r;
  logic [   MISFIT_W-1:0] mf_r;
  logic                   ms_r;
  logic [  OVL_IDX_W-1:0] so_r;
  logic                   bit_open_r;
  logic [  BIN_IDX_W-1:0] bin_index_r;
  logic [      BIN_W-1:0] bin_r;
  logic [      BIN_W-1:0] bit_count_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      logic [BIN_IDX_W-1:0] bin_index;
      bin_index = i_state.po < OVL_IDX_W'(BIT_BINS) ? BIN_IDX_W'(i_state.po) : '0;
      first_r <= i_flags[DFLAG_FIRST];
      short_r <= i_flags[DFLAG_SHORT];
      commit_r <= i_flags[DFLAG_COMMIT];
      sign_r <= i_sign;
      epoch_r <= i_epoch;
      ovl_r <= i_ovl_idx;
      armed_r <= i_sym_count != '0 && i_ovl_en && i_ovl_len >= CODE_LEN_W'(2);
      sym_count_r <= i_sym_count;
      len_r <= i_ovl_len;
      pv_r <= i_state.pv;
      ps_r <= i_state.ps;
      pe_r <= i_state.pe;
      po_r <= i_state.po;
      ss_r <= i_state.ss;
      sl_r <= i_state.sl;
      sq_r <= i_state.sq;
      mf_r <= i_state.mf;
      ms_r <= i_state.ms;
      so_r <= i_state.so;
      bit_open_r  <= i_word2.bit_len >= 5'd2 && i_word2.bit_len <= 5'(BIT_BINS) && !i_state.bs
          && i_state.po < OVL_IDX_W'(i_word2.bit_len);
      bin_index_r <= bin_index;
      bin_r <= i_state.hist[bin_index];
      bit_count_r <= i_word2.bit_count;
    end
  end

  // OVL_OFFSET mod OVL_LEN, one quotient bit a step, most significant first
  logic [ OVL_IDX_W-1:0] numer_r;
  logic [CODE_LEN_W-1:0] rem_r;
  logic [  CODE_LEN_W:0] partial;

  assign partial = {rem_r, numer_r[OVL_IDX_W-1]};

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      numer_r <= i_ovl_offset;
      rem_r   <= '0;
    end else if (|step_r[REM_STEPS-1:0]) begin
      numer_r <= numer_r << 1;
      rem_r   <= partial >= {1'b0, len_r} ? CODE_LEN_W'(partial - {1'b0, len_r})
          : CODE_LEN_W'(partial);
    end
  end

  // Counter increments, the confirmation length and the sign comparison
  logic                 epoch_next_r;
  logic                 change_r;
  logic [SYM_FIT_W-1:0] fit_target_r;
  logic [SYM_FIT_W-1:0] sq_inc_r;
  logic [OVL_IDX_W-1:0] so_inc_r;
  logic [ MISFIT_W-1:0] mf_misfit_r;
  logic                 period_done_r;
  logic                 fit_done_r;
  logic [    BIN_W-1:0] bin_inc_r;
  logic                 bit_done_r;

  always_ff @(posedge i_clk) begin
    if (step_r[0]) begin
      logic [CODE_LEN_W-1:0] so_inc;
      so_inc = CODE_LEN_W'(so_r) + 1'b1;
      epoch_next_r <= epoch_r == pe_r + 8'd1;
      change_r     <= sign_r != ps_r;
      fit_target_r <= SYM_FIT_W'(sym_count_r) * SYM_FIT_W'(len_r);
      sq_inc_r     <= sq_r + 1'b1;
      so_inc_r     <= so_inc >= len_r ? '0 : OVL_IDX_W'(so_inc);
      mf_misfit_r  <= ms_r || mf_r == MISFIT_SLIP ? mf_r : mf_r + 1'b1;
      bin_inc_r    <= bin_r == '1 ? bin_r : bin_r + 1'b1;
    end
    if (step_r[1]) begin
      period_done_r <= sq_inc_r >= SYM_FIT_W'(len_r);
      fit_done_r <= sq_inc_r >= fit_target_r;
      bit_done_r <= bit_count_r != '0 && bin_inc_r >= bit_count_r;
    end
  end

  // Symbol start B and the boundary test, then everything the decision reads,
  // held past the next dump's context window
  logic                  bit_pre_d;
  logic                  sym_pre_d;
  logic                  boundary_d;
  logic [ OVL_IDX_W-1:0] start_d;
  logic                  change_d;
  logic                  commit_d;
  logic                  short_d;
  logic                  sign_d;
  logic [           7:0] epoch_d;
  logic [ OVL_IDX_W-1:0] ovl_d;
  logic [ OVL_IDX_W-1:0] po_d;
  logic                  ss_d;
  logic                  sl_d;
  logic [ SYM_FIT_W-1:0] sq_d;
  logic [ SYM_FIT_W-1:0] sq_inc_d;
  logic [  MISFIT_W-1:0] mf_d;
  logic                  ms_d;
  logic [  MISFIT_W-1:0] mf_misfit_d;
  logic                  period_done_d;
  logic                  fit_done_d;
  logic [ OVL_IDX_W-1:0] so_d;
  logic [ OVL_IDX_W-1:0] so_inc_d;
  logic [ BIN_IDX_W-1:0] bin_index_d;
  logic [     BIN_W-1:0] bin_inc_d;
  logic                  bit_done_d;
  logic                  armed_d;
  logic [CODE_LEN_W-1:0] len_d;

  always_ff @(posedge i_clk) begin
    if (step_r[ST_HOLD]) begin
      logic [CODE_LEN_W-1:0] start;
      logic                  usable;
      start  = rem_r == '0 ? '0 : len_r - rem_r;
      usable = pv_r && !first_r && !short_r && epoch_next_r;
      bit_pre_d     <= usable && bit_open_r && !armed_r;
      sym_pre_d     <= usable && armed_r && !ss_r;
      boundary_d    <= CODE_LEN_W'(po_r) == start;
      start_d       <= OVL_IDX_W'(start);
      change_d      <= change_r;
      commit_d      <= commit_r;
      short_d       <= short_r;
      sign_d        <= sign_r;
      epoch_d       <= epoch_r;
      ovl_d         <= ovl_r;
      po_d          <= po_r;
      ss_d          <= ss_r;
      sl_d          <= sl_r;
      sq_d          <= sq_r;
      sq_inc_d      <= sq_inc_r;
      mf_d          <= mf_r;
      ms_d          <= ms_r;
      mf_misfit_d   <= mf_misfit_r;
      period_done_d <= period_done_r;
      fit_done_d    <= fit_done_r;
      so_d          <= so_r;
      so_inc_d      <= so_inc_r;
      bin_index_d   <= bin_index_r;
      bin_inc_d     <= bin_inc_r;
      bit_done_d    <= bit_done_r;
      armed_d       <= armed_r;
      len_d         <= len_r;
    end
  end

  // Decision
  logic bit_count_now;
  logic sym_count_now;
  logic misfit;
  logic fit;
  logic slip;
  logic found;

  assign bit_count_now = bit_pre_d && i_pl;
  assign sym_count_now = sym_pre_d && i_pl;
  assign misfit = sym_count_now && change_d && !boundary_d;
  assign fit = sym_count_now && !misfit;
  assign slip = misfit && mf_misfit_d == MISFIT_SLIP && !commit_d;
  assign found = fit && fit_done_d;

  always_comb begin
    o_sync            = '0;
    o_sync.hist_we    = bit_count_now && change_d;
    o_sync.hist_index = bin_index_d;
    o_sync.hist_value = bin_inc_d;
    o_sync.bs_set     = (o_sync.hist_we && bit_done_d) || found;
    o_sync.br         = found ? start_d : po_d;
    o_sync.ss         = ss_d || found;
    o_sync.sq         = misfit ? '0 : fit ? sq_inc_d : sq_d;
    o_sync.mf         = slip ? '0 : misfit ? mf_misfit_d : fit && period_done_d ? '0 : mf_d;
    o_sync.ms         = slip ? 1'b0 : misfit ? 1'b1 : fit && boundary_d ? 1'b0 : ms_d;
    o_sync.so         = slip ? so_inc_d : so_d;
    o_sync.slip       = slip;
    o_sync.pv         = !short_d && !slip && !sl_d;
    o_sync.ps         = sign_d;
    o_sync.pe         = epoch_d;
    o_sync.po         = ovl_d;
  end

  logic unused_state;
  assign unused_state = ^{i_state.sp, i_state.sn, i_state.pf, i_state.pl, i_state.cl, i_state.lc,
                          i_state.flc_e, i_state.flc_l, i_state.rj, i_state.ac, i_state.av,
                          i_state.br, i_word2.cn0_ofs, i_word2.loss_limit, i_word2.reserved2,
                          i_flags[DFLAG_SAT], i_flags[DFLAG_W-1:DFLAG_COMMIT+1],
                          step_r[STEPS-1:ST_HOLD+1]};

  // Search invariants
  // verilog_format: off
  a_decide_after_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> ##[ST_HOLD+1:STEPS+10] i_decide)
    else $error("%m: synchronization decided before its inputs were held");

  a_remainder_below_len: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[ST_HOLD] && len_r != '0 |-> rem_r < len_r)
    else $error("%m: overlay offset remainder not below OVL_LEN");

  a_slip_on_overlay: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && o_sync.slip |-> armed_d && !ss_d && len_d >= CODE_LEN_W'(2))
    else $error("%m: overlay slip on a channel without an armed search");

  a_slips_below_len: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && o_sync.slip |-> CODE_LEN_W'(o_sync.so) < len_d)
    else $error("%m: slip count not below OVL_LEN");

  a_found_start: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && found |-> CODE_LEN_W'(start_d) < len_d && o_sync.bs_set)
    else $error("%m: symbol sync found at an overlay index outside the code");

  a_search_holds: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && ss_d |-> o_sync.ss && !o_sync.slip && o_sync.sq == sq_d && o_sync.so == so_d
        && o_sync.mf == mf_d && o_sync.ms == ms_d)
    else $error("%m: symbol search moved after sync was found");

  a_misfits_bounded: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide |-> o_sync.mf <= MISFIT_SLIP)
    else $error("%m: misfit count past two symbols");

  a_slip_needs_two_symbols: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && o_sync.slip |-> misfit && mf_d != '0)
    else $error("%m: overlay slip without a misfit in an earlier symbol");

  // verilog_format: on

endmodule
