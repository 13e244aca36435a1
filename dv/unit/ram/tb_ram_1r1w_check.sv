// Random traffic on one grd_ram_1r1w against a plain array
module tb_ram_1r1w_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter int OPS   = 4000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic                  re = 1'b0;
  logic                  we = 1'b0;
  logic [ADDR_WIDTH-1:0] raddr = '0;
  logic [ADDR_WIDTH-1:0] waddr = '0;
  logic [     WIDTH-1:0] wdata = '0;
  logic [     WIDTH-1:0] rdata;

  grd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  // Reference
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH] = '{default: 1'b0};
  bit expect_known = 1'b0;
  logic [WIDTH-1:0] expected = '0;
  int ops = 0;
  int checked = 0;
  int collisions = 0;
  int errors = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  always @(posedge i_clk) begin
    // Data of the last read, held until the next one
    if (expect_known) begin
      checked++;
      if (rdata !== expected) begin
        errors++;
        $error("%m: read data %h, expected %h", rdata, expected);
      end
    end

    // A read and a write of one address return the old word
    if (re) begin
      expect_known = written[raddr];
      expected = model[raddr];
      if (we && waddr == raddr) collisions++;
    end
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end

    if (ops < OPS) begin
      re    <= $urandom_range(2) != 0;
      we    <= $urandom_range(2) != 0;
      raddr <= $urandom_range(DEPTH - 1);
      waddr <= $urandom_range(DEPTH - 1);
      wdata <= random_word();
      if ($urandom_range(3) == 0) begin
        raddr <= $urandom_range(7) == 0 ? DEPTH - 1 : 0;
        waddr <= $urandom_range(7) == 0 ? DEPTH - 1 : 0;
      end
      ops++;
    end else begin
      re <= 1'b0;
      we <= 1'b0;
    end
  end

  assign o_done   = ops >= OPS && checked > OPS / 8 && collisions > 0;
  assign o_errors = errors;

endmodule
