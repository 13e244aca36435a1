// Random traffic on one grd_ram_1rw against a plain array
module tb_ram_1rw_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter int OPS   = 4000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic                  en = 1'b0;
  logic                  we = 1'b0;
  logic [ADDR_WIDTH-1:0] addr = '0;
  logic [     WIDTH-1:0] wdata = '0;
  logic [     WIDTH-1:0] rdata;

  grd_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // Reference
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH] = '{default: 1'b0};
  bit expect_known = 1'b0;
  logic [WIDTH-1:0] expected = '0;
  int ops = 0;
  int checked = 0;
  int errors = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  always @(posedge i_clk) begin
    // Data of the last read, held through writes and idle cycles
    if (expect_known) begin
      checked++;
      if (rdata !== expected) begin
        errors++;
        $error("%m: read data %h, expected %h", rdata, expected);
      end
    end

    if (en && !we) begin
      expect_known = written[addr];
      expected = model[addr];
    end
    if (en && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end

    // Next access: idle, write or read, with runs at the first and last words
    if (ops < OPS) begin
      en <= $urandom_range(3) != 0;
      we <= $urandom_range(1);
      addr <= $urandom_range(
          7
      ) == 0 ? ($urandom_range(
          1
      ) ? DEPTH - 1 : 0) : $urandom_range(
          DEPTH - 1
      );
      wdata <= random_word();
      ops++;
    end else begin
      en <= 1'b0;
    end
  end

  assign o_done   = ops >= OPS && checked > OPS / 8;
  assign o_errors = errors;

endmodule
