// Fixed delay line of the FFT pipeline: o_data is i_data of DELAY cycles ago
//
// Short lines are shift registers. A long line is a one-port RAM of DELAY / 2
// words, each holding two consecutive entries: a word is written in the cycle
// after its second entry arrives and read one cycle before its first entry is
// due, so writes fall on even and reads on odd positions of the pointer and
// never meet. The line runs every cycle and keeps no valid state.
module grd_acq_delay #(
    parameter int DELAY = 4,
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  localparam int FLOP_DELAY_MAX = 64;

  if (DELAY <= FLOP_DELAY_MAX) begin : g_flops
    logic [WIDTH-1:0] line_r[DELAY];

    always_ff @(posedge i_clk) begin
      line_r[0] <= i_data;
      for (int k = 1; k < DELAY; k++) begin
        line_r[k] <= line_r[k-1];
      end
    end

    assign o_data = line_r[DELAY-1];

    logic unused_rst;
    assign unused_rst = i_rst_n;

  end else begin : g_ram
    localparam int WORDS = DELAY / 2;
    localparam int PTR_W = $clog2(DELAY);
    localparam int ADDR_W = $clog2(WORDS);

    logic [  PTR_W-1:0] ptr_r;
    logic [  WIDTH-1:0] first_r;
    logic [  WIDTH-1:0] second_r;
    logic [  WIDTH-1:0] late_r;
    logic [ ADDR_W-1:0] write_word;
    logic [ ADDR_W-1:0] read_word;
    logic               write;
    logic [ ADDR_W-1:0] addr;
    logic [2*WIDTH-1:0] rdata;
    logic               odd_r;

    // Cycle pointer, modulo the delay
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ptr_r <= '0;
      end else begin
        ptr_r <= ptr_r == PTR_W'(DELAY - 1) ? '0 : ptr_r + 1'b1;
      end
    end

    // Pair assembly: the entry of an even pointer waits for its partner
    always_ff @(posedge i_clk) begin
      if (!ptr_r[0]) begin
        first_r <= i_data;
      end else begin
        second_r <= i_data;
      end
    end

    // Write the finished pair on the even pointer after it, read the pair due
    // next on an odd pointer
    assign write      = !ptr_r[0];
    assign write_word = ptr_r[PTR_W-1:1] == '0 ? ADDR_W'(WORDS - 1) : ptr_r[PTR_W-1:1] - 1'b1;
    assign read_word  = ptr_r[PTR_W-1:1] == ADDR_W'(WORDS - 1) ? '0 : ptr_r[PTR_W-1:1] + 1'b1;
    assign addr       = write ? write_word : read_word;

    grd_ram_1rw #(
        .WIDTH(2 * WIDTH),
        .DEPTH(WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_rst_n),
        .i_we   (write),
        .i_addr (addr),
        .i_wdata({second_r, first_r}),
        .o_rdata(rdata)
    );

    // The pair read on an odd pointer gives the entries of the next two cycles
    always_ff @(posedge i_clk) begin
      odd_r <= ptr_r[0];
      if (odd_r) begin
        late_r <= rdata[2*WIDTH-1:WIDTH];
      end
    end

    assign o_data = odd_r ? rdata[WIDTH-1:0] : late_r;

    if (DELAY % 2 != 0 || DELAY < 8) begin : g_bad_delay
      $error("grd_acq_delay: a RAM line needs an even delay of at least 8");
    end
  end

endmodule
