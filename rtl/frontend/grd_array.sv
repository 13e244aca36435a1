// Array combiner: one beam per port from the element samples of each round
//
// The elements of a round arrive one per slot and are held until the last
// one is in. The round is then taken whole. Beams leave one per slot through
// the beam former, and in the same slots each beam's weight update and gain
// step from two rounds back run, so every change lands between two rounds.
// Commits are decided when a round is taken, and the snapshot is taken at the
// round whose index is the next tic.
module grd_array
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Element samples in, beams out
    input  arr_smp_t i_smp,
    output arr_smp_t o_smp,

    // Array state from the ingest and the time base
    input logic                      i_array_up,
    input arr_link_t                 i_link,
    input logic      [SMP_IDX_W-1:0] i_tic_next,

    // Host window
    input  reg_req_t  i_reg_req,
    output reg_rsp_t  o_reg_rsp,
    output arr_ctrl_t o_ctrl,

    // Commit of each beam, for the dump flag
    output logic [NUM_PORTS-1:0]                o_commit,
    output logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] o_commit_index,

    // Interrupt causes
    output logic o_irq_down,
    output logic o_irq_limit
);

  localparam int BEAM_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int NUM_PAIRS = NUM_PORTS * (NUM_PORTS + 1) / 2;
  localparam int OUT_DELAY = ARRAY_LAT - 7 - NUM_PORTS;
  localparam int HOLDOFF_W = 2;

  // Input stage
  arr_smp_t in_r;
  logic     in_snap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r      <= '0;
      in_snap_r <= 1'b0;
    end else begin
      in_r      <= i_smp;
      in_snap_r <= i_smp.valid && i_smp.port == '0 && i_smp.index == i_tic_next;
    end
  end

  // Elements of the round being collected
  logic signed [NUM_PORTS-1:0][X_W-1:0] collect_x_i_r;
  logic signed [NUM_PORTS-1:0][X_W-1:0] collect_x_q_r;
  logic        [NUM_PORTS-1:0]          collect_erased_r;
  logic        [NUM_PORTS-1:0]          collect_mark_r;
  logic        [NUM_PORTS-1:0]          collect_realign_r;
  logic        [NUM_PORTS-1:0]          collect_up_r;
  logic                                 collect_snap_r;
  logic                                 round_done;

  assign round_done = in_r.valid && in_r.port == PORT_W'(NUM_PORTS - 1);

  always_ff @(posedge i_clk) begin
    if (in_r.valid) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        if (in_r.port == PORT_W'(k)) begin
          collect_x_i_r[k]     <= in_r.y_i[X_W-1:0];
          collect_x_q_r[k]     <= in_r.y_q[X_W-1:0];
          collect_erased_r[k]  <= in_r.erased;
          collect_mark_r[k]    <= in_r.mark;
          collect_realign_r[k] <= in_r.realign;
          collect_up_r[k]      <= in_r.up;
        end
      end
      if (in_r.port == '0) begin
        collect_snap_r <= in_snap_r;
      end
    end
  end

  // Round taken whole
  logic signed [  NUM_PORTS-1:0][ X_W-1:0] round_x_i_r;
  logic signed [  NUM_PORTS-1:0][ X_W-1:0] round_x_q_r;
  logic signed [  NUM_PORTS-1:0][XA_W-1:0] round_xa_i_r;
  logic signed [  NUM_PORTS-1:0][XA_W-1:0] round_xa_q_r;
  logic        [  NUM_PORTS-1:0]           round_mark_r;
  logic        [  NUM_PORTS-1:0]           round_realign_r;
  logic        [  NUM_PORTS-1:0]           round_up_r;
  logic                                    round_erased_r;
  logic                                    round_snap_r;
  logic        [  SMP_IDX_W-1:0]           round_index_r;
  logic        [HIST_SLOT_W-1:0]           round_slot_r;
  logic                                    round_new_r;
  logic        [ HIST_SLOTS-1:0]           slot_valid_r;
  logic        [HIST_SLOT_W-1:0]           next_slot;
  logic                                    round_erased;

  assign next_slot    = round_slot_r + HIST_SLOT_W'(1);
  assign round_erased = in_r.erased || |collect_erased_r[NUM_PORTS-2:0];

  always_ff @(posedge i_clk) begin
    if (round_done) begin
      for (int k = 0; k < NUM_PORTS - 1; k++) begin
        round_x_i_r[k]     <= collect_x_i_r[k];
        round_x_q_r[k]     <= collect_x_q_r[k];
        round_mark_r[k]    <= collect_mark_r[k];
        round_realign_r[k] <= collect_realign_r[k];
        round_up_r[k]      <= collect_up_r[k];
      end
      round_x_i_r[NUM_PORTS-1]     <= in_r.y_i[X_W-1:0];
      round_x_q_r[NUM_PORTS-1]     <= in_r.y_q[X_W-1:0];
      round_mark_r[NUM_PORTS-1]    <= in_r.mark;
      round_realign_r[NUM_PORTS-1] <= in_r.realign;
      round_up_r[NUM_PORTS-1]      <= in_r.up;
      round_erased_r               <= round_erased;
      round_snap_r                 <= collect_snap_r;
      round_index_r                <= in_r.index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_slot_r <= '0;
      round_new_r  <= 1'b0;
      slot_valid_r <= '0;
    end else begin
      round_new_r <= round_done;
      if (round_done) begin
        round_slot_r            <= next_slot;
        slot_valid_r[next_slot] <= !round_erased;
      end
    end
  end

  // Reduced samples for the adaptation and the covariance, taken with the round
  logic [NUM_PORTS-1:0][2*XA_SHIFT-1:0] biased_low;

  for (genvar k = 0; k < NUM_PORTS; k++) begin : g_reduce
    logic signed [X_W-1:0] incoming_i;
    logic signed [X_W-1:0] incoming_q;
    logic signed [X_W-1:0] biased_i;
    logic signed [X_W-1:0] biased_q;

    if (k == NUM_PORTS - 1) begin : g_last
      assign incoming_i = in_r.y_i[X_W-1:0];
      assign incoming_q = in_r.y_q[X_W-1:0];
    end else begin : g_held
      assign incoming_i = collect_x_i_r[k];
      assign incoming_q = collect_x_q_r[k];
    end

    assign biased_i      = incoming_i + X_W'(1 << (XA_SHIFT - 1));
    assign biased_q      = incoming_q + X_W'(1 << (XA_SHIFT - 1));
    assign biased_low[k] = {biased_i[XA_SHIFT-1:0], biased_q[XA_SHIFT-1:0]};

    always_ff @(posedge i_clk) begin
      if (round_done) begin
        round_xa_i_r[k] <= biased_i[X_W-1:XA_SHIFT];
        round_xa_q_r[k] <= biased_q[X_W-1:XA_SHIFT];
      end
    end
  end

  // Beam issue, one slot per beam after the round is taken
  logic                   issue_r;
  logic [     PORT_W-1:0] issue_beam_r;
  logic [HIST_SLOT_W-1:0] update_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r      <= 1'b0;
      issue_beam_r <= '0;
    end else if (round_done) begin
      issue_r      <= 1'b1;
      issue_beam_r <= '0;
    end else if (issue_r) begin
      issue_r      <= issue_beam_r != PORT_W'(NUM_PORTS - 1);
      issue_beam_r <= issue_beam_r + PORT_W'(1);
    end
  end

  // Operand pick for the next issue, in the cycle before it. When round m is
  // taken, the slot register still holds round m - 1's slot, so round m - 2's
  // is one behind it.
  logic                   pre;
  logic [     PORT_W-1:0] pre_beam;
  logic [HIST_SLOT_W-1:0] pre_slot;

  always_comb begin
    pre      = 1'b0;
    pre_beam = '0;
    pre_slot = update_slot;
    if (round_done) begin
      pre = 1'b1;
      pre_slot = round_slot_r - HIST_SLOT_W'(LMS_DELAY - 1);
    end else if (issue_r && issue_beam_r != PORT_W'(NUM_PORTS - 1)) begin
      pre      = 1'b1;
      pre_beam = issue_beam_r + PORT_W'(1);
    end
  end

  // Round m - 2 sits two slots behind round m's
  assign update_slot = round_slot_r - HIST_SLOT_W'(LMS_DELAY);

  // Live settings, arming and commit
  logic                                       en;
  logic      [PWR_SHIFT_W-1:0]                pwr_shift;
  beam_cfg_t [  NUM_PORTS-1:0]                shadow_cfg;
  weight_t   [  NUM_PORTS-1:0][NUM_PORTS-1:0] shadow_weight;
  logic      [  NUM_PORTS-1:0]                armed;
  logic      [  NUM_PORTS-1:0][SMP_IDX_W-1:0] target;
  logic      [  NUM_PORTS-1:0]                armed_d_r;
  logic      [  NUM_PORTS-1:0]                reached_r;
  logic      [  NUM_PORTS-1:0]                commit;
  beam_cfg_t [  NUM_PORTS-1:0]                live_cfg_r;
  logic      [  NUM_PORTS-1:0][HOLDOFF_W-1:0] holdoff_r;

  // The target compare is one cycle old, so an arm counts from the cycle after
  // the one that loaded its target
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_d_r <= '0;
      reached_r <= '0;
    end else begin
      armed_d_r <= armed & ~commit;
      for (int j = 0; j < NUM_PORTS; j++) begin
        reached_r[j] <= in_r.index >= target[j];
      end
    end
  end

  // A commit is decided when its round is taken and applied to beam j in the
  // cycle before the beam's issue. By then the beam's update from three rounds
  // back has landed, as it has for the rounds before, so a commit that keeps
  // the weights keeps that update too. With array mode off there are no
  // rounds, and an armed beam commits at once.
  logic [NUM_PORTS-1:0] commit_decide;
  logic [NUM_PORTS-1:0] commit_due_r;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_commit
    assign commit_decide[j] = en && round_done && armed[j] && armed_d_r[j] && reached_r[j];

    if (j == 0) begin : g_first
      assign commit[j] = commit_decide[j] || (!en && armed[j] && armed_d_r[j]);
    end else begin : g_later
      assign commit[j] = (pre && pre_beam == PORT_W'(j) && commit_due_r[j])
          || (!en && armed[j] && armed_d_r[j]);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        commit_due_r[j] <= 1'b0;
      end else if (round_done) begin
        commit_due_r[j] <= commit_decide[j] && j != 0;
      end else if (commit[j]) begin
        commit_due_r[j] <= 1'b0;
      end
    end

    // The hold-off counts the beam's own issues rather than rounds, so that a
    // commit made between rounds while EN is clear also discards the updates
    // of the two rounds before it
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_cfg_r[j]          <= '0;
        live_cfg_r[j].ref_elem <= PORT_W'(j);
        holdoff_r[j]           <= '0;
      end else begin
        if (commit[j]) begin
          live_cfg_r[j] <= shadow_cfg[j];
          holdoff_r[j]  <= HOLDOFF_W'(LMS_DELAY);
        end else if (issue_r && issue_beam_r == PORT_W'(j) && holdoff_r[j] != '0) begin
          holdoff_r[j] <= holdoff_r[j] - HOLDOFF_W'(1);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_commit[j] <= 1'b0;
      end else begin
        o_commit[j] <= commit_decide[j];
      end
    end

    always_ff @(posedge i_clk) begin
      if (commit_decide[j]) begin
        o_commit_index[j] <= in_r.index;
      end
    end
  end

  // Beam former
  weight_t     [   NUM_PORTS-1:0]                     issue_weight;
  logic signed [   NUM_PORTS-1:0][   BEAM_GAIN_W-1:0] gain;
  logic        [   NUM_PORTS-1:0][GAIN_CHANGES_W-1:0] gain_changes;
  logic                                               ya_valid;
  logic        [      PORT_W-1:0]                     ya_beam;
  logic        [ HIST_SLOT_W-1:0]                     ya_slot;
  logic signed [        YA_W-1:0]                     ya_re;
  logic signed [        YA_W-1:0]                     ya_im;
  logic                                               power_valid;
  logic        [      PORT_W-1:0]                     power_beam;
  logic        [ HIST_SLOT_W-1:0]                     power_slot;
  logic        [GAIN_POWER_W-1:0]                     power;

  grd_array_beam #(
      .NUM_PORTS(NUM_PORTS),
      .OUT_DELAY(OUT_DELAY)
  ) u_beam (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (issue_r),
      .i_beam       (issue_beam_r),
      .i_slot       (round_slot_r),
      .i_erased     (round_erased_r),
      .i_x_i        (round_x_i_r),
      .i_x_q        (round_x_q_r),
      .i_weight     (issue_weight),
      .i_gain       (gain[issue_beam_r[BEAM_W-1:0]]),
      .i_mark       (round_mark_r[issue_beam_r[BEAM_W-1:0]]),
      .i_realign    (round_realign_r[issue_beam_r[BEAM_W-1:0]]),
      .i_up         (round_up_r[issue_beam_r[BEAM_W-1:0]]),
      .i_index      (round_index_r),
      .o_ya_valid   (ya_valid),
      .o_ya_beam    (ya_beam),
      .o_ya_slot    (ya_slot),
      .o_ya_re      (ya_re),
      .o_ya_im      (ya_im),
      .o_power_valid(power_valid),
      .o_power_beam (power_beam),
      .o_power_slot (power_slot),
      .o_power      (power),
      .o_smp        (o_smp)
  );

  // Adaptation
  logic                 issue_en;
  logic [NUM_PORTS-1:0] weight_sat;
  logic                 snap_power;
  logic [    PWR_W-1:0] snap_power_avg;
  logic [PWR_EXP_W-1:0] snap_power_exp;

  assign issue_en = slot_valid_r[update_slot] && holdoff_r[issue_beam_r[BEAM_W-1:0]] == '0;

  grd_array_lms #(
      .NUM_PORTS(NUM_PORTS)
  ) u_lms (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pwr_shift    (pwr_shift),
      .i_round        (round_new_r),
      .i_round_slot   (round_slot_r),
      .i_round_erased (round_erased_r),
      .i_round_snap   (round_snap_r),
      .i_xa_i         (round_xa_i_r),
      .i_xa_q         (round_xa_q_r),
      .i_ya_valid     (ya_valid),
      .i_ya_beam      (ya_beam),
      .i_ya_slot      (ya_slot),
      .i_ya_re        (ya_re),
      .i_ya_im        (ya_im),
      .i_issue        (issue_r),
      .i_issue_beam   (issue_beam_r),
      .i_issue_slot   (update_slot),
      .i_issue_en     (issue_en),
      .i_pre          (pre),
      .i_pre_beam     (pre_beam),
      .i_pre_slot     (pre_slot),
      .i_cfg          (live_cfg_r),
      .i_commit       (commit),
      .i_commit_weight(shadow_weight),
      .i_commit_cfg   (shadow_cfg),
      .o_weight       (issue_weight),
      .o_sat          (weight_sat),
      .o_snap_valid   (snap_power),
      .o_snap_power   (snap_power_avg),
      .o_snap_exp     (snap_power_exp)
  );

  // Beam gains
  logic [NUM_PORTS-1:0] gain_limit;

  grd_array_gain #(
      .NUM_PORTS(NUM_PORTS)
  ) u_gain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_power_valid(power_valid),
      .i_power_beam (power_beam),
      .i_power_slot (power_slot),
      .i_power      (power),
      .i_issue      (issue_r),
      .i_issue_beam (issue_beam_r),
      .i_issue_slot (update_slot),
      .i_issue_en   (issue_en),
      .i_cfg        (live_cfg_r),
      .i_commit     (commit),
      .i_commit_cfg (shadow_cfg),
      .o_gain       (gain),
      .o_changes    (gain_changes),
      .o_limit      (gain_limit)
  );

  // Covariance
  logic        [COV_WINDOW_W-1:0]            cov_window;
  logic                                      cov_restart;
  logic signed [   NUM_PAIRS-1:0][COV_W-1:0] cov_re;
  logic signed [   NUM_PAIRS-1:0][COV_W-1:0] cov_im;
  logic        [            31:0]            cov_seq;

  grd_array_cov #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PAIRS(NUM_PAIRS)
  ) u_cov (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_round       (round_new_r),
      .i_round_erased(round_erased_r),
      .i_xa_i        (round_xa_i_r),
      .i_xa_q        (round_xa_q_r),
      .i_window      (cov_window),
      .i_restart     (cov_restart),
      .o_bank_re     (cov_re),
      .o_bank_im     (cov_im),
      .o_seq         (cov_seq)
  );

  // Registers
  grd_array_regs #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PAIRS(NUM_PAIRS)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reg_req       (i_reg_req),
      .o_reg_rsp       (o_reg_rsp),
      .o_en            (en),
      .o_pwr_shift     (pwr_shift),
      .i_tic_next      (i_tic_next),
      .i_commit        (commit),
      .o_shadow_cfg    (shadow_cfg),
      .o_shadow_weight (shadow_weight),
      .o_armed         (armed),
      .o_target        (target),
      .i_link          (i_link),
      .i_sat           (weight_sat),
      .i_limit         (gain_limit),
      .i_gain          (gain),
      .i_changes       (gain_changes),
      .i_snap_round    (round_new_r && round_snap_r),
      .i_snap_index    (round_index_r),
      .i_snap_beam     (issue_r && round_snap_r),
      .i_snap_beam_id  (issue_beam_r),
      .i_snap_weight   (issue_weight),
      .i_snap_gain     (gain[issue_beam_r[BEAM_W-1:0]]),
      .i_snap_power    (snap_power),
      .i_snap_power_avg(snap_power_avg),
      .i_snap_power_exp(snap_power_exp),
      .o_cov_window    (cov_window),
      .o_cov_restart   (cov_restart),
      .i_cov_re        (cov_re),
      .i_cov_im        (cov_im),
      .i_cov_seq       (cov_seq),
      .o_irq_down      (o_irq_down),
      .o_irq_limit     (o_irq_limit)
  );

  assign o_ctrl.en = en;

  // The last element's erased flag is taken straight from the input stage,
  // and the low bits of the biased samples are rounded away
  logic unused_collect;
  assign unused_collect = ^{collect_erased_r[NUM_PORTS-1], biased_low};

  // Beam numbers are wider than the beam count in the small build
  logic unused_beam;
  assign unused_beam = ^{issue_beam_r};

  // Round checks
  // verilog_format: off
  a_input_in_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_smp.valid && !i_smp.erased |-> $signed(i_smp.y_i) >= -30720 && $signed(i_smp.y_i) <= 30720
          && $signed(i_smp.y_q) >= -30720 && $signed(i_smp.y_q) <= 30720)
    else $error("%m: element sample past the blanking output range");
  a_input_while_up: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_smp.valid |-> i_array_up)
    else $error("%m: element sample while the array is down");
  a_round_in_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_r.valid && 32'(in_r.port) < NUM_PORTS - 1 |=> i_rst_n && in_r.valid && in_r.port == $past(in_r.port) + PORT_W'(1))
    else $error("%m: element of a round missing from its slot");
  a_round_one_index: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_r.valid && in_r.port != '0 |-> in_r.index == $past(in_r.index))
    else $error("%m: elements of one round with different indexes");
  a_round_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      round_done |-> !round_new_r)
    else $error("%m: rounds closer than four cycles");
  a_commit_due_applied: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      round_done |-> (commit_due_r & ~commit) == '0)
    else $error("%m: commit of a round still due at the next round");
  a_commit_armed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |commit |-> |armed)
    else $error("%m: commit of a beam that is not armed");
  // verilog_format: on

endmodule
