// Random legal traffic through grd_cmd_src for its bound properties
module tb_cmd_src;
  import grd_pkg::*;

  localparam int CYCLES = 20_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic     rst_n = 1'b0;
  logic     handoff_valid = 1'b0;
  logic     handoff_ready;
  cmd_t     handoff_cmd = '0;
  cmd_rsp_t handoff_rsp;
  logic     ring_valid = 1'b0;
  logic     ring_ready;
  cmd_t     ring_cmd = '0;
  cmd_rsp_t ring_rsp;
  logic     cmd_valid;
  logic     cmd_ready = 1'b0;
  cmd_t     cmd;
  cmd_rsp_t cmd_rsp = '0;

  grd_cmd_src u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_handoff_valid(handoff_valid),
      .o_handoff_ready(handoff_ready),
      .i_handoff_cmd  (handoff_cmd),
      .o_handoff_rsp  (handoff_rsp),
      .i_ring_valid   (ring_valid),
      .o_ring_ready   (ring_ready),
      .i_ring_cmd     (ring_cmd),
      .o_ring_rsp     (ring_rsp),
      .o_cmd_valid    (cmd_valid),
      .i_cmd_ready    (cmd_ready),
      .o_cmd          (cmd),
      .i_cmd_rsp      (cmd_rsp)
  );

  function automatic cmd_t random_cmd();
    cmd_t c;
    c = '0;
    c.ch = CH_W'($urandom);
    c.target = {$urandom, $urandom};
    c.carr_rate = {$urandom, $urandom};
    c.sc_phase = {$urandom, $urandom};
    return c;
  endfunction

  // Sources hold a command until it is taken; the checks answer each one
  // after one to four cycles and take the next no earlier than its verdict
  int owed_wait = 0;
  bit owed = 1'b0;
  int handoff_taken = 0;
  int ring_taken = 0;
  int verdicts = 0;
  int contended = 0;
  int resets = 0;
  int reset_cycles = 2;

  always @(posedge clk) begin
    logic answer;
    if (rst_n) begin
      if (handoff_valid && handoff_ready) handoff_taken++;
      if (ring_valid && ring_ready) ring_taken++;
      if (handoff_valid && ring_valid && !cmd_valid) contended++;
      if (cmd_rsp.valid) verdicts++;
    end

    if (!rst_n || (handoff_valid && handoff_ready) || !handoff_valid) begin
      handoff_valid <= $urandom_range(99) < 30;
      handoff_cmd   <= random_cmd();
    end
    if (!rst_n || (ring_valid && ring_ready) || !ring_valid) begin
      ring_valid <= $urandom_range(99) < 70;
      ring_cmd   <= random_cmd();
    end

    if (!rst_n) begin
      owed = 1'b0;
    end else begin
      if (cmd_rsp.valid) owed = 1'b0;
      if (cmd_valid && cmd_ready) begin
        owed = 1'b1;
        owed_wait = $urandom_range(3);
      end else if (owed && owed_wait > 0) begin
        owed_wait--;
      end
    end
    answer = owed && owed_wait == 0;
    cmd_rsp.valid <= answer;
    cmd_rsp.reject <= cmd_reject_e'($urandom_range(6));
    cmd_ready <= (!owed || answer) && $urandom_range(99) < 60;

    // Resets of one to three cycles in mid-traffic
    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n <= reset_cycles == 0;
    end else if ($urandom_range(1999) == 0) begin
      reset_cycles = $urandom_range(3, 1);
      rst_n <= 1'b0;
      resets++;
    end
  end

  initial begin
    repeat (CYCLES) @(posedge clk);
    $display("handoff %0d, ring %0d, verdicts %0d, contended %0d, resets %0d", handoff_taken,
             ring_taken, verdicts, contended, resets);
    if (handoff_taken > 100 && ring_taken > 100 && contended > 100 && verdicts > 100)
      $display("TEST PASSED");
    else $display("TEST FAILED: too little traffic");
    $finish;
  end

endmodule
