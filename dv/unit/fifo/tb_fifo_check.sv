// Random traffic and resets on one grd_fifo against a queue
module tb_fifo_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int OPS   = 5000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  // Extra cycles from a write to the output, as grd_fifo states them
  localparam int LATENCY = WIDTH * DEPTH > 4096 ? 2 : 0;

  logic                   rst_n = 1'b0;
  logic                   valid = 1'b0;
  logic                   ready;
  logic [      WIDTH-1:0] data = '0;
  logic                   out_valid;
  logic                   out_ready = 1'b0;
  logic [      WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  grd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(valid),
      .o_ready(ready),
      .i_data (data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_count(count)
  );

  logic [WIDTH-1:0] model[$];
  int ops = 0;
  int errors = 0;
  int full_cycles = 0;
  int resets = 0;
  int reset_cycles = 2;
  int waiting = 0;

  task automatic fail(input string message);
    errors++;
    $error("%m: %s", message);
  endtask

  always @(posedge i_clk) begin
    if (!rst_n) begin
      // A reset empties the FIFO, and nothing is taken during it
      model.delete();
    end else begin
      if (count != COUNT_WIDTH'(model.size()))
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      if (ready != (model.size() < DEPTH)) fail("ready disagrees with the occupancy");
      if (out_valid && model.size() == 0) fail("valid while empty");
      waiting = out_valid || model.size() == 0 ? 0 : waiting + 1;
      if (waiting > LATENCY) fail("head entry not shown in time");
      if (out_valid && out_data !== model[0])
        fail($sformatf("head %h, expected %h", out_data, model[0]));
      if (!ready) full_cycles++;
      if (out_valid && out_ready) void'(model.pop_front());
      if (valid && ready) model.push_back(data);
    end

    // Resets, often of one cycle, in the middle of traffic
    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n <= reset_cycles == 0;
    end else if ($urandom_range(299) == 0) begin
      reset_cycles = $urandom_range(1) ? 1 : $urandom_range(5, 2);
      resets++;
      rst_n <= 1'b0;
    end

    if (ops < OPS) begin
      valid <= $urandom_range(99) < 60;
      // Phases of slow, even and fast draining, so the FIFO also fills up
      out_ready <= $urandom_range(99) < (ops / 400 % 3 == 0 ? 10 : ops / 400 % 3 == 1 ? 50 : 90);
      data <= WIDTH'($urandom);
      ops++;
    end else begin
      valid <= 1'b0;
      out_ready <= 1'b1;
    end
  end

  assign o_done   = ops >= OPS && model.size() == 0 && full_cycles > 0 && resets > 0;
  assign o_errors = errors;

endmodule
