// Testbench of grd_fifo at several depths
module tb_fifo;

  localparam int CHECKERS = 5;
  localparam int WATCHDOG_CYCLES = 20_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic done  [CHECKERS];
  int   errors[CHECKERS];

  tb_fifo_check #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_depth1 (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );
  tb_fifo_check #(
      .WIDTH(16),
      .DEPTH(4)
  ) u_depth4 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );
  tb_fifo_check #(
      .WIDTH(33),
      .DEPTH(5)
  ) u_depth5 (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  // Kept in RAM macros behind the output registers
  tb_fifo_check #(
      .WIDTH(72),
      .DEPTH(100),
      .OPS  (8000)
  ) u_ram_macros (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );
  tb_fifo_check #(
      .WIDTH(260),
      .DEPTH(16)
  ) u_ram_wide (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  initial begin
    int cycles;
    int total;
    bit all_done;
    cycles = 0;
    total = 0;
    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      cycles++;
      all_done = 1'b1;
      for (int i = 0; i < CHECKERS; i++) all_done &= done[i];
      if (cycles > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog");
        $fatal(1, "watchdog expired after %0d cycles", cycles);
      end
    end
    for (int i = 0; i < CHECKERS; i++) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
