// Write side of one port's sample buffer: staging, write index and RAM
//
// Samples are staged until a word is full; the sixteenth sample goes straight
// into the RAM write together with the fifteen staged ones, so a word is in the
// RAM by the time the write index says it is complete. A re-aligned sample
// takes its index from the time base and starts its word with erased samples,
// and brings the port up unless a later port down has overtaken it.
// A beam of array mode brings its round's index along and is written there.
// The drift check compares the write index with the time base over two
// cycles and asks for the port to go down when they are more than a block
// apart. The mark keeps the highest block the write index has reached, so
// that a read after a re-alignment back is still checked against it.
module grd_sbuf_port
  import grd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_wr_sel,
    input  logic                  i_wr_realign,
    input  logic                  i_wr_up,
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
    output logic                  o_drift,
    output logic [ BLK_IDX_W-1:0] o_mark_blk
);

  localparam int LANE_W = $clog2(WORD_SAMPLES);
  localparam smp_t ERASED = '{erased: 1'b1, i: '0, q: '0};
  localparam logic signed [SMP_IDX_W-1:0] DRIFT_MAX = SMP_IDX_W'(PORT_DRIFT_LIMIT);
  localparam logic signed [SMP_IDX_W-1:0] DRIFT_MIN = -DRIFT_MAX;
  localparam int MARK_LO_W = BLK_IDX_W / 2;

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
  logic [   BLK_IDX_W-1:0] w_blk;
  logic [   BLK_IDX_W-1:0] t_blk;
  logic                    chk_valid_r;
  logic                    chk_equal_r;
  logic                    chk_above_r;
  logic                    chk_below_r;
  logic                    chk_le_r;
  logic                    chk_ge_r;
  logic                    chk_near;
  logic                    off_r;

  // High-water mark
  logic                    behind_r;
  logic [   BLK_IDX_W-1:0] mark_blk_r;
  logic                    pass_valid_r;
  logic                    pass_high_gt_r;
  logic                    pass_high_eq_r;
  logic                    pass_low_ge_r;
  logic                    passed;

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
    end else if (i_wr_sel && i_wr_up) begin
      up_r <= 1'b1;
    end
  end

  // Drift check, with W and T split into a block and an offset in it. The
  // difference lies within one block exactly when the blocks are equal, or
  // the write index is one block ahead at an offset not above the time
  // base's, or one block behind at an offset not below it. The block steps
  // are found without a carry chain, and the second stage combines them. A
  // step across 2^56 blocks counts as far, because the index never wraps.
  function automatic logic next_of(logic [BLK_IDX_W-1:0] upper, logic [BLK_IDX_W-1:0] lower);
    logic [BLK_IDX_W:0] flip;
    logic               result;
    flip   = {1'b0, upper ^ lower};
    result = flip[0];
    for (int i = 0; i < BLK_IDX_W; i++) begin
      if (flip[i]) begin
        result = result && upper[i] == !flip[i+1] && (i == 0 || flip[i-1]);
      end
    end
    return result;
  endfunction

  assign check = i_check_en && up_r && !i_port_down;
  assign w_blk = w_r[SMP_IDX_W-1:8];
  assign t_blk = i_time[SMP_IDX_W-1:8];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
      chk_equal_r <= 1'b0;
      chk_above_r <= 1'b0;
      chk_below_r <= 1'b0;
      chk_le_r    <= 1'b0;
      chk_ge_r    <= 1'b0;
      off_r       <= 1'b0;
    end else begin
      chk_valid_r <= check;
      chk_equal_r <= w_blk == t_blk;
      chk_above_r <= next_of(w_blk, t_blk);
      chk_below_r <= next_of(t_blk, w_blk);
      chk_le_r    <= w_r[7:0] <= i_time[7:0];
      chk_ge_r    <= w_r[7:0] >= i_time[7:0];
      off_r       <= chk_valid_r && check && !chk_near;
    end
  end

  assign chk_near = chk_equal_r || (chk_above_r && chk_le_r) || (chk_below_r && chk_ge_r);

  // High-water mark. The mark follows the write index a cycle late and holds
  // from a re-aligned sample on, until a compare in two halves finds the
  // write index at or above it again. A compare that saw the index from
  // before a re-aligned sample is dropped, because a step back would
  // otherwise release the mark.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      behind_r       <= 1'b0;
      mark_blk_r     <= '0;
      pass_valid_r   <= 1'b0;
      pass_high_gt_r <= 1'b0;
      pass_high_eq_r <= 1'b0;
      pass_low_ge_r  <= 1'b0;
    end else begin
      pass_valid_r   <= !(i_wr_sel && i_wr_realign);
      pass_high_gt_r <= w_blk[BLK_IDX_W-1:MARK_LO_W] > mark_blk_r[BLK_IDX_W-1:MARK_LO_W];
      pass_high_eq_r <= w_blk[BLK_IDX_W-1:MARK_LO_W] == mark_blk_r[BLK_IDX_W-1:MARK_LO_W];
      pass_low_ge_r  <= w_blk[MARK_LO_W-1:0] >= mark_blk_r[MARK_LO_W-1:0];
      if (i_wr_sel && i_wr_realign) begin
        behind_r <= 1'b1;
      end else if (passed) begin
        behind_r <= 1'b0;
      end
      if (!behind_r || passed) begin
        mark_blk_r <= w_blk;
      end
    end
  end

  assign passed = behind_r && pass_valid_r && (pass_high_gt_r || (pass_high_eq_r && pass_low_ge_r));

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
  assign o_mark_blk = mark_blk_r;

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
  a_up_is_realign: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_sel && i_wr_up |-> i_wr_realign)
    else $error("%m: sample that is not re-aligned brings the port up");
  a_up_after_realign: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !up_r ##1 up_r |-> $past(i_wr_sel && i_wr_up))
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
  a_mark_covers: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> w_blk >= $past(w_blk) || mark_blk_r >= $past(w_blk))
    else $error("%m: block reached by the write index is above both the index and the mark");
  a_mark_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      behind_r && !passed |=> mark_blk_r == $past(mark_blk_r))
    else $error("%m: mark moved while the write index is below it");
  a_mark_passed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $fell(behind_r) |-> w_blk >= mark_blk_r)
    else $error("%m: mark released while the write index is below it");
  // verilog_format: on

endmodule
