// Flop synchronizer, cleared by reset
module grd_sync #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] stage_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        stage_r[i] <= '0;
      end
    end else begin
      stage_r[0] <= i_d;
      for (int i = 1; i < STAGES; i++) begin
        stage_r[i] <= stage_r[i-1];
      end
    end
  end

  assign o_q = stage_r[STAGES-1];

  // Parameter check
  if (STAGES < 2) begin : g_bad_stages
    $error("grd_sync: STAGES must be at least 2");
  end

  // A steady input reaches the output after STAGES clocks
  // verilog_format: off
  a_latency: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ($past(i_rst_n) && $stable(i_d)) [* STAGES] |-> o_q == i_d)
    else $error("%m: output differs from an input held for STAGES clocks");
  // verilog_format: on

endmodule
