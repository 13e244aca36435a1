// Testbench of the code RAM arbiter and host window, at one and four engines
module tb_code_ram;

  localparam int CHECKERS = 2;
  localparam int WATCHDOG_CYCLES = 30_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic done  [CHECKERS];
  int   errors[CHECKERS];

  tb_code_ram_check #(
      .NUM_ENGINES(1)
  ) u_small (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );
  tb_code_ram_check #(
      .NUM_ENGINES(4)
  ) u_large (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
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
