// Write side of one port's sample buffer: staging, write index and RAM
//
// Samples are staged until a word is full; the sixteenth sample goes straight
// into the RAM write together with the fifteen staged ones, so a word is in the
// RAM by the time the write index says it is complete. A re-aligned sample
// takes its index from the time base and starts its word with erased samples.
// A beam of array mode brings its round's index along and is written there.
// The drift check compares the write index with the time base in two halves
// over two cycles and asks for the port to go down when they are more than a
// block apart.
module grd_sbuf_port
  import grd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wr_sel,
    input  logic                  i_wr_realign,
    input  logic                  i_wr_array,
    input  logic [ SMP_IDX_W-1:0] i_wr_index,
    input  smp_t                  i_wr_smp,
    input  logic [ SMP_IDX_W-1:0] i_time,
    input  logic [ SMP_IDX_W-1:0] i_time_next,
    input  logic                  i_port_down,
    input  logic                  i_check_en,
    input  logic                  i_rd_en,
    input  logic [BUF_ADDR_W-1:0] i_rd_addr,
    output logic [BUF_WORD_W-1:0] o_rd_data,
    output logic [ SMP_IDX_W-1:0] o_index,
    output logic [ SMP_IDX_W-1:0] o_wr_index,
    output logic                  o_up,
    output logic                  o_drift
);

  localparam int LANE_W = $clog2(WORD_SAMPLES);
  localparam smp_t ERASED = '{erased: 1'b1, i: '0, q: '0};
  localparam int HALF_W = SMP_IDX_W / 2;
  localparam logic [HALF_W-1:0] LIMIT = HALF_W'(PORT_DRIFT_LIMIT);
  localparam logic [HALF_W-1:0] LIMIT_NEG = HALF_W'(-PORT_DRIFT_LIMIT);
  localparam logic signed [SMP_IDX_W-1:0] DRIFT_MAX = SMP_IDX_W'(PORT_DRIFT_LIMIT);
  localparam logic signed [SMP_IDX_W-1:0] DRIFT_MIN = -DRIFT_MAX;

  logic [   SMP_IDX_W-1:0] index;
  logic [      LANE_W-1:0] lane;
  logic                    word_end;
  logic [   SMP_IDX_W-1:0] w_r;
  logic [   SMP_IDX_W-1:0] w_next_r;
  logic                    up_r;
  smp_t [WORD_SAMPLES-2:0] stage_r;
  smp_t [WORD_SAMPLES-2:0] stage;
  logic                    ram_we;
  logic [  BUF_WORD_W-1:0] ram_wdata;

  // Drift check
  logic                    check;
  logic [        HALF_W:0] low_diff;
  logic [      HALF_W-1:0] high_diff;
  logic [      HALF_W-1:0] high_diff_borrow;
  logic                    chk_valid_r;
  logic [        HALF_W:0] chk_low_r;
  logic                    chk_zero_r;
  logic                    chk_ones_r;
  logic                    chk_borrow_zero_r;
  logic                    chk_borrow_ones_r;
  logic                    chk_zero;
  logic                    chk_ones;
  logic                    chk_near;
  logic                    off_r;

  assign index     = i_wr_array ? i_wr_index : i_wr_realign ? i_time : w_r;
  assign lane      = index[LANE_W-1:0];
  assign word_end  = lane == LANE_W'(WORD_SAMPLES - 1);

  // Staging
  assign stage     = i_wr_realign ? {(WORD_SAMPLES - 1) {ERASED}} : stage_r;
  assign ram_we    = i_wr_sel && word_end;
  assign ram_wdata = {i_wr_smp, stage};

  always_ff @(posedge i_clk) begin
    if (i_wr_sel) begin
      for (int k = 0; k < WORD_SAMPLES - 1; k++) begin
        stage_r[k] <= lane == LANE_W'(k) ? i_wr_smp : stage[k];
      end
    end
  end

  // Write index and up state
  // The next index is prepared in the cycles between two samples of the port,
  // which are at least four cycles apart, so no adder sits on the write path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_r      <= '0;
      w_next_r <= SMP_IDX_W'(1);
    end else begin
      w_next_r <= w_r + SMP_IDX_W'(1);
      if (i_wr_sel && i_wr_array) begin
        w_r <= i_wr_index + SMP_IDX_W'(1);
      end else if (i_wr_sel) begin
        w_r <= i_wr_realign ? i_time_next : w_next_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_port_down) begin
      up_r <= 1'b0;
    end else if (i_wr_sel && i_wr_realign) begin
      up_r <= 1'b1;
    end
  end

  // Drift check: W - T in two halves. The first stage forms the low half
  // with its borrow and the high half for both borrows, the second picks one
  // and asks whether the difference lies in [-LIMIT, LIMIT].
  assign check            = i_check_en && up_r && !i_port_down;
  assign low_diff         = {1'b0, w_r[HALF_W-1:0]} - {1'b0, i_time[HALF_W-1:0]};
  assign high_diff        = w_r[SMP_IDX_W-1:HALF_W] - i_time[SMP_IDX_W-1:HALF_W];
  assign high_diff_borrow = w_r[SMP_IDX_W-1:HALF_W] + ~i_time[SMP_IDX_W-1:HALF_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r       <= 1'b0;
      chk_low_r         <= '0;
      chk_zero_r        <= 1'b0;
      chk_ones_r        <= 1'b0;
      chk_borrow_zero_r <= 1'b0;
      chk_borrow_ones_r <= 1'b0;
      off_r             <= 1'b0;
    end else begin
      chk_valid_r       <= check;
      chk_low_r         <= low_diff;
      chk_zero_r        <= high_diff == '0;
      chk_ones_r        <= &high_diff;
      chk_borrow_zero_r <= high_diff_borrow == '0;
      chk_borrow_ones_r <= &high_diff_borrow;
      off_r             <= chk_valid_r && check && !chk_near;
    end
  end

  assign chk_zero = chk_low_r[HALF_W] ? chk_borrow_zero_r : chk_zero_r;
  assign chk_ones = chk_low_r[HALF_W] ? chk_borrow_ones_r : chk_ones_r;
  assign chk_near = (chk_zero && chk_low_r[HALF_W-1:0] <= LIMIT) ||
      (chk_ones && chk_low_r[HALF_W-1:0] >= LIMIT_NEG);

  grd_ram_1r1w #(
      .WIDTH(BUF_WORD_W),
      .DEPTH(BUF_WORDS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_rd_en),
      .i_raddr(i_rd_addr),
      .o_rdata(o_rd_data),
      .i_we   (ram_we),
      .i_waddr(index[LANE_W+:BUF_ADDR_W]),
      .i_wdata(ram_wdata)
  );

  assign o_index    = index;
  assign o_wr_index = w_r;
  assign o_up       = up_r;
  assign o_drift    = off_r && check;

  // Write index checks
  // verilog_format: off
  a_index_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_sel && !i_wr_realign |=> w_r == $past(w_r) + SMP_IDX_W'(1))
    else $error("%m: write index did not step by one sample");
  a_sample_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_sel |=> !i_wr_sel)
    else $error("%m: two samples of one port in adjacent cycles");
  a_time_next: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_sel && i_wr_realign |-> i_time_next == i_time + SMP_IDX_W'(1))
    else $error("%m: time base and its successor disagree");
  a_beam_in_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_sel && i_wr_array && !i_wr_realign |-> i_wr_index == w_r)
    else $error("%m: beam index does not follow the last one written");
  a_beam_up_after_down: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_sel && i_wr_array && i_wr_realign |-> !i_port_down)
    else $error("%m: first beam of an up period met the port down of the last");
  a_index_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_wr_sel |=> $stable(w_r))
    else $error("%m: write index moved without a sample");
  a_up_after_realign: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !up_r ##1 up_r |-> $past(i_wr_sel && i_wr_realign))
    else $error("%m: port came up without a re-aligned sample");
  a_down_wins: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_port_down |=> !up_r)
    else $error("%m: port up right after going down");
  a_realign_from_down: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_sel && i_wr_realign |-> !up_r)
    else $error("%m: re-aligned sample written while the port is up");
  a_drift_bounded: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check && ($signed(w_r - i_time) > DRIFT_MAX || $signed(w_r - i_time) < DRIFT_MIN)
      |-> ##[0:PORT_DRIFT_CYCLES] (!up_r || !i_check_en))
    else $error("%m: port stayed up more than a block away from the time base");
  a_drift_real: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drift |-> $past(up_r && i_check_en, 2) &&
          ($past($signed(w_r - i_time), 2) > DRIFT_MAX ||
           $past($signed(w_r - i_time), 2) < DRIFT_MIN))
    else $error("%m: drift reported for a port within a block of the time base");
  // verilog_format: on

endmodule
