// Testbench of the RAM wrappers, on flop and macro-tiled sizes
module tb_ram;

  localparam int CHECKERS = 6;
  localparam int WATCHDOG_CYCLES = 20_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic done  [CHECKERS];
  int   errors[CHECKERS];

  // Flop arrays
  tb_ram_1rw_check #(
      .WIDTH(12),
      .DEPTH(40)
  ) u_1rw_flops (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );
  tb_ram_1r1w_check #(
      .WIDTH(9),
      .DEPTH(100)
  ) u_1r1w_flops (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  // Macros tiled in depth and width, with a partly used last row and column
  tb_ram_1rw_check #(
      .WIDTH(70),
      .DEPTH(600)
  ) u_1rw_tiled (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );
  tb_ram_1r1w_check #(
      .WIDTH(72),
      .DEPTH(200)
  ) u_1r1w_tiled (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  // One macro each, narrower than the macro word
  tb_ram_1rw_check #(
      .WIDTH(30),
      .DEPTH(2048)
  ) u_1rw_deep (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );
  tb_ram_1r1w_check #(
      .WIDTH(40),
      .DEPTH(128)
  ) u_1r1w_single (
      .i_clk   (clk),
      .o_done  (done[5]),
      .o_errors(errors[5])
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
