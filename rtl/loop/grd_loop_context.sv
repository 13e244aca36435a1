// Loop engine context: the channel's loop state and the settings of its filters
//
// The state RAM is read at ST_STATE_READ for every dump but a FIRST one, and
// the state and context registers load one cycle later, with a fresh start for
// FIRST and a hand-over where the tracking mode changed. On entry to the double
// estimator we also form the SLL integrator's start value, and at ST_RELAY the
// few values that the code filters read late are copied once more.
module grd_loop_context
  import grd_pkg::*;
  import grd_loop_pkg::*;
#(
    parameter int NUM_CHANNELS = LARGE_CHANNELS,
    localparam int CH_IDX_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // State read
    input logic                i_read,
    input logic                i_read_first,
    input logic [CH_IDX_W-1:0] i_read_ch,

    // Dump at the context stage
    input logic                              i_load,
    input logic                              i_first,
    input logic                              i_commit,
    input track_mode_e                       i_track,
    input loop_word0_t                       i_word0,
    input loop_word1_t                       i_word1,
    input logic          [        BOC_W-1:0] i_boc_ratio,
    input logic          [    TAP_OFS_W-1:0] i_ofs_early,
    input logic          [    TAP_OFS_W-1:0] i_ofs_very_early,
    input logic          [    TAP_OFS_W-1:0] i_ofs_very_late,
    input loop_profile_t [LOOP_PROFILES-1:0] i_profile,

    // Relay load
    input logic i_relay,

    // State write-back
    input logic                       i_state_we,
    input logic        [CH_IDX_W-1:0] i_state_waddr,
    input loop_state_t                i_state_wdata,

    output loop_state_t o_state,
    output loop_ctx_t   o_ctx,
    output loop_relay_t o_relay
);

  // Loop state RAM. The state of a FIRST dump is not read.
  loop_state_t state_rdata;
  loop_state_t state_in;
  loop_state_t state_r;
  loop_ctx_t   ctx_in;
  loop_ctx_t   ctx_r;
  logic        state_re;

  assign state_re = i_rst_n && i_read && !i_read_first;

  grd_ram_1r1w #(
      .WIDTH($bits(loop_state_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_state (
      .i_clk  (i_clk),
      .i_re   (state_re),
      .i_raddr(i_read_ch),
      .o_rdata(state_rdata),
      .i_we   (i_state_we),
      .i_waddr(i_state_waddr),
      .i_wdata(i_state_wdata)
  );

  // Initial state for FIRST, hand-over on a tracking mode change
  logic [SPACING_W-1:0] wide_spacing;

  assign wide_spacing = wide_of(i_ofs_early);

  always_comb begin
    if (i_first) begin
      state_in              = '0;
      state_in.fll          = i_word0.fll_pullin;
      state_in.spacing_filt = {5'd0, wide_spacing, 16'h0000};
    end else begin
      state_in = state_rdata;
      if (i_track != state_rdata.track) begin
        if (i_track == TRACK_DE) begin
          state_in.v            = '0;
          state_in.diff_filt    = '0;
          state_in.spacing_filt = {5'd0, wide_spacing, 16'h0000};
        end
        if (i_track == TRACK_BJ) begin
          state_in.bj_early = '0;
          state_in.bj_late  = '0;
        end
        state_in.lock.flc_e = '0;
        state_in.lock.flc_l = '0;
        state_in.lock.rj    = '0;
        state_in.lock.ac    = '0;
        state_in.lock.av    = 1'b0;
      end
    end
    state_in.track = i_track;

    ctx_in.profile = i_profile[i_word0.profile];
    ctx_in.word0 = i_word0;
    ctx_in.word1 = i_word1;
    ctx_in.track = i_track;
    ctx_in.commit = i_commit;
    ctx_in.boc_ratio = i_boc_ratio;
    ctx_in.wide = wide_spacing;
    ctx_in.ofs_very_early = i_ofs_very_early;
    ctx_in.ofs_very_late = i_ofs_very_late;
    ctx_in.lock_clear = i_first || i_track != state_rdata.track;
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      state_r <= state_in;
      ctx_r   <= ctx_in;
    end
  end

  // On entry to double-estimator mode the SLL integrator starts at
  // V = sat_48(R U). We form R U modulo 2^64 from 16-bit parts of the
  // sign-extended U, join the parts by carry select and saturate, one step
  // each, well before the relay reads it. The registers run freely, because
  // state_r and ctx_r hold still for at least 16 cycles.
  localparam int V_PART_W = 16;
  localparam int V_PARTS = 4;
  localparam int V_PROD_W = V_PART_W + BOC_W;
  localparam int V_FULL_W = V_PART_W * V_PARTS;

  logic                              de_entry_r;
  logic [ V_PARTS-1:0][V_PROD_W-1:0] v_part_r;
  logic [V_FULL_W-1:0]               v_prod_r;
  logic [  RATE_W-1:0]               v_entry_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      de_entry_r <= !i_first && i_track == TRACK_DE && state_rdata.track != TRACK_DE;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [V_FULL_W-1:0] u_ext;
    logic [V_FULL_W-1:0] sum;
    logic                carry;
    u_ext = V_FULL_W'($signed(state_r.u));
    for (int k = 0; k < V_PARTS; k++) begin
      v_part_r[k] <= V_PROD_W'(u_ext[V_PART_W*k+:V_PART_W]) * V_PROD_W'(ctx_r.boc_ratio);
    end

    sum[V_PART_W-1:0] = v_part_r[0][V_PART_W-1:0];
    carry = 1'b0;
    for (int k = 1; k < V_PARTS; k++) begin
      logic [V_PART_W:0] with_0;
      logic [V_PART_W:0] with_1;
      with_0 = {1'b0, v_part_r[k][V_PART_W-1:0]} +
          (V_PART_W + 1)'(v_part_r[k-1][V_PROD_W-1:V_PART_W]);
      with_1 = {1'b0, v_part_r[k][V_PART_W-1:0]} +
          (V_PART_W + 1)'(v_part_r[k-1][V_PROD_W-1:V_PART_W]) + 1'b1;
      {carry, sum[V_PART_W*k+:V_PART_W]} = carry ? with_1 : with_0;
    end
    v_prod_r <= sum;

    if (v_prod_r[V_FULL_W-1:RATE_W-1] != '0 && v_prod_r[V_FULL_W-1:RATE_W-1] != '1) begin
      v_entry_r <= v_prod_r[V_FULL_W-1] ? {1'b1, (RATE_W - 1)'(0)} : {1'b0, {(RATE_W - 1) {1'b1}}};
    end else begin
      v_entry_r <= v_prod_r[RATE_W-1:0];
    end
  end

  // What the code and subcarrier filters read after the context window
  loop_relay_t relay_r;

  always_ff @(posedge i_clk) begin
    if (i_relay) begin
      relay_r.kd1        <= ctx_r.profile.kd1;
      relay_r.kd2        <= ctx_r.profile.kd2;
      relay_r.ks1        <= ctx_r.profile.ks1;
      relay_r.ks2        <= ctx_r.profile.ks2;
      relay_r.order2     <= ctx_r.word0.code_order2;
      relay_r.double_est <= ctx_r.track == TRACK_DE;
      relay_r.u          <= state_r.u;
      relay_r.v          <= de_entry_r ? v_entry_r : state_r.v;
    end
  end

  assign o_state = state_r;
  assign o_ctx   = ctx_r;
  assign o_relay = relay_r;

  // Reference of the entry hand-over for the check below
  function automatic logic signed [RATE_W-1:0] sat_entry(logic signed [RATE_W+BOC_W:0] value);
    logic signed [RATE_W+BOC_W:0] top;
    logic signed [RATE_W+BOC_W:0] bottom;
    top    = (RATE_W + BOC_W + 1)'({1'b0, {(RATE_W - 1) {1'b1}}});
    bottom = -top - 1'b1;
    if (value > top) return RATE_W'(top);
    if (value < bottom) return RATE_W'(bottom);
    return RATE_W'(value);
  endfunction

  // Hand-over and RAM checks
  // verilog_format: off
  a_de_entry_v: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_relay && de_entry_r |-> $signed(v_entry_r) == sat_entry(
        $signed(state_r.u) * $signed({1'b0, ctx_r.boc_ratio})))
    else $error("%m: SLL integrator on entry is not sat_48(BOC_RATIO U)");
  a_state_ram_idle_in_reset: assert property (@(posedge i_clk)
      !i_rst_n |-> !state_re && !i_state_we)
    else $error("%m: state RAM enabled during reset");
  // verilog_format: on

endmodule
