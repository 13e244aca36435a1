// Decimator and capture RAM of the acquisition engine
//
// The decimator follows the written samples of the requested port from the
// start index on. Each sample adds into the two windows of fifteen that it
// belongs to, a window is requantized to I and Q codes when its last sample
// has arrived, and four decimated samples share one RAM word. The search
// reads the RAM through its own port once the capture is complete.
module grd_acq_capture
  import grd_pkg::*;
  import grd_acq_pkg::*;
#(
    parameter  int NUM_PORTS  = LARGE_PORTS,
    parameter  int FFT_POINTS = LARGE_FFT_POINTS,
    localparam int CAP        = cap_samples(FFT_POINTS),
    localparam int ADDR_W     = $clog2(CAP / 4)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request
    input  logic     i_arm,
    input  acq_req_t i_req,
    input  logic     i_abort,
    output logic     o_done,
    output logic     o_port_fail,

    // Written samples and port state
    input logic                 i_smp_valid,
    input logic [   PORT_W-1:0] i_smp_port,
    input smp_t                 i_smp,
    input logic [SMP_IDX_W-1:0] i_smp_index,
    input logic [NUM_PORTS-1:0] i_port_up,
    input logic [NUM_PORTS-1:0] i_port_down,

    // Search read port: one word of four samples, one cycle after the address
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [      31:0] o_rd_word
);

  localparam int V_W = 11;
  localparam int LVL_W = 5;
  localparam int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;

  typedef enum logic [1:0] {
    CAP_IDLE,
    CAP_WAIT,
    CAP_RUN
  } cap_state_e;

  cap_state_e                   state_r;
  logic        [    PORT_W-1:0] port_r;
  logic        [ SMP_IDX_W-1:0] start_r;
  logic        [ACQ_NEED_W-1:0] need_r;
  logic        [           3:0] qshift_r;
  logic        [           2:0] phase_r;
  logic                         first_window_r;
  logic signed [       V_W-1:0] cur_i_r;
  logic signed [       V_W-1:0] cur_q_r;
  logic signed [       V_W-1:0] prev_i_r;
  logic signed [       V_W-1:0] prev_q_r;
  logic                         take;
  logic                         begin_now;
  logic                         port_lost;
  logic signed [     LVL_W-1:0] level_i;
  logic signed [     LVL_W-1:0] level_q;
  logic        [           3:0] tap_cur;
  logic        [           3:0] tap_prev;
  logic signed [       V_W-1:0] add_cur_i;
  logic signed [       V_W-1:0] add_cur_q;
  logic signed [       V_W-1:0] add_prev_i;
  logic signed [       V_W-1:0] add_prev_q;
  logic signed [       V_W-1:0] base_prev_i;
  logic signed [       V_W-1:0] base_prev_q;
  logic signed [       V_W-1:0] base_cur_i;
  logic signed [       V_W-1:0] base_cur_q;
  logic                         window_end;

  // Output of a window
  logic                         out_valid_r;
  logic signed [       V_W-1:0] out_i_r;
  logic signed [       V_W-1:0] out_q_r;
  logic        [ACQ_NEED_W-1:0] out_index_r;
  logic        [           3:0] code_i;
  logic        [           3:0] code_q;
  logic        [          31:0] pack_r;
  logic                         wr_valid_r;
  logic        [    ADDR_W-1:0] wr_addr_r;
  logic                         wr_last_r;
  logic                         done_r;

  function automatic logic [3:0] requant(logic signed [V_W-1:0] v, logic [3:0] shift);
    logic signed [V_W-1:0] scaled;
    scaled = (v >>> shift) + V_W'(8);
    if (scaled < 0) return 4'd0;
    if (scaled > V_W'(15)) return 4'd15;
    return scaled[3:0];
  endfunction

  function automatic logic [3:0] weight(logic [3:0] t);
    return t <= 4'd7 ? t + 4'd1 : 4'd15 - t;
  endfunction

  // Levels of the sample, an erased sample counting as zero
  assign level_i = i_smp.erased ? '0 : LVL_W'({1'b0, i_smp.i, 1'b0}) - LVL_W'(15);
  assign level_q = i_smp.erased ? '0 : LVL_W'({1'b0, i_smp.q, 1'b0}) - LVL_W'(15);

  assign take = i_smp_valid && i_smp_port == port_r;
  assign begin_now = state_r == CAP_WAIT && take && i_smp_index == start_r;
  assign port_lost = (state_r == CAP_WAIT || state_r == CAP_RUN)
      && (!i_port_up[PORT_IDX_W'(port_r)] || i_port_down[PORT_IDX_W'(port_r)]);

  // Request state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CAP_IDLE;
    end else if (i_abort || port_lost || done_r) begin
      state_r <= CAP_IDLE;
    end else if (i_arm) begin
      state_r <= CAP_WAIT;
    end else if (begin_now) begin
      state_r <= CAP_RUN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      port_r   <= i_req.port;
      start_r  <= i_req.start;
      need_r   <= i_req.need;
      qshift_r <= i_req.qshift;
    end
  end

  // Filter: the sample at phase t of window c also has phase t + 8 in
  // window c - 1, which the previous-window sum collects
  assign tap_cur    = {1'b0, begin_now ? 3'd0 : phase_r};
  assign tap_prev   = tap_cur + 4'd8;
  assign add_cur_i  = V_W'(level_i) * V_W'(weight(tap_cur));
  assign add_cur_q  = V_W'(level_q) * V_W'(weight(tap_cur));
  assign add_prev_i = V_W'(level_i) * V_W'(weight(tap_prev));
  assign add_prev_q = V_W'(level_q) * V_W'(weight(tap_prev));

  // At phase 0 the running window becomes the previous one
  assign base_prev_i = tap_cur == 4'd0 ? cur_i_r : prev_i_r;
  assign base_prev_q = tap_cur == 4'd0 ? cur_q_r : prev_q_r;
  assign base_cur_i  = tap_cur == 4'd0 ? '0 : cur_i_r;
  assign base_cur_q  = tap_cur == 4'd0 ? '0 : cur_q_r;
  assign window_end  = tap_cur == 4'd6 && !first_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r        <= '0;
      first_window_r <= 1'b1;
      out_valid_r    <= 1'b0;
    end else begin
      out_valid_r <= 1'b0;
      if (i_arm) begin
        phase_r        <= '0;
        first_window_r <= 1'b1;
      end else if (begin_now || (state_r == CAP_RUN && take)) begin
        phase_r <= tap_cur[2:0] + 3'd1;
        if (tap_cur == 4'd7) begin
          first_window_r <= 1'b0;
        end
        out_valid_r <= window_end;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (begin_now || (state_r == CAP_RUN && take)) begin
      cur_i_r <= base_cur_i + add_cur_i;
      cur_q_r <= base_cur_q + add_cur_q;
      if (tap_prev <= 4'd14) begin
        prev_i_r <= base_prev_i + add_prev_i;
        prev_q_r <= base_prev_q + add_prev_q;
      end else begin
        prev_i_r <= base_prev_i;
        prev_q_r <= base_prev_q;
      end
      out_i_r <= base_prev_i + add_prev_i;
      out_q_r <= base_prev_q + add_prev_q;
    end
  end

  // Window count
  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      out_index_r <= '0;
    end else if (out_valid_r) begin
      out_index_r <= out_index_r + 1'b1;
    end
  end

  // Requantize and pack four decimated samples into a word
  assign code_i = requant(out_i_r, qshift_r);
  assign code_q = requant(out_q_r, qshift_r);

  always_ff @(posedge i_clk) begin
    if (out_valid_r) begin
      pack_r[out_index_r[1:0]*8+:8] <= {code_i, code_q};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_last_r  <= 1'b0;
      done_r     <= 1'b0;
    end else begin
      wr_valid_r <= out_valid_r && state_r == CAP_RUN
          && (out_index_r[1:0] == 2'd3 || out_index_r == need_r - 1'b1);
      wr_last_r <= out_valid_r && out_index_r == need_r - 1'b1;
      done_r <= wr_valid_r && wr_last_r && state_r == CAP_RUN && !port_lost && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid_r) begin
      wr_addr_r <= ADDR_W'(out_index_r >> 2);
    end
  end

  grd_ram_1rw #(
      .WIDTH(32),
      .DEPTH(CAP / 4)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (wr_valid_r || i_rd_en)),
      .i_we   (wr_valid_r),
      .i_addr (wr_valid_r ? wr_addr_r : i_rd_addr),
      .i_wdata(pack_r),
      .o_rdata(o_rd_word)
  );

  assign o_done      = done_r;
  assign o_port_fail = port_lost;

  logic unused_req;
  assign unused_req = ^i_req;

  // Checks
  // verilog_format: off
  a_no_read_while_writing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r |-> !i_rd_en)
    else $error("%m: search read of the capture while it is written");
  a_start_not_passed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CAP_WAIT && take |-> i_smp_index <= start_r)
    else $error("%m: the start index was passed without being seen");
  a_index_follows: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CAP_RUN && take |-> i_smp_index != start_r)
    else $error("%m: the start index came round again during the capture");
  // verilog_format: on

endmodule
