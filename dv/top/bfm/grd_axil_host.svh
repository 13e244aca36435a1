// AXI4-Lite host driver with random address/data skew and response backpressure

logic                   s_awvalid = 1'b0;
logic [AXIL_ADDR_W-1:0] s_awaddr = '0;
logic [2:0]             s_awprot = '0;
logic                   s_wvalid = 1'b0;
logic [AXIL_DATA_W-1:0] s_wdata = '0;
logic [3:0]             s_wstrb = '0;
logic                   s_bready = 1'b0;
logic                   s_arvalid = 1'b0;
logic [AXIL_ADDR_W-1:0] s_araddr = '0;
logic [2:0]             s_arprot = '0;
logic                   s_rready = 1'b0;
logic                   s_awready;
logic                   s_wready;
logic                   s_bvalid;
logic [1:0]             s_bresp;
logic                   s_arready;
logic                   s_rvalid;
logic [AXIL_DATA_W-1:0] s_rdata;
logic [1:0]             s_rresp;

bit host_busy = 0;
int host_max_skew = 2;
int host_max_resp_wait = 3;

task automatic host_lock();
  @(posedge clk);
  while (host_busy) @(posedge clk);
  host_busy = 1;
endtask

task automatic host_unlock();
  host_busy = 0;
endtask

task automatic axil_write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                          input bit [3:0] strb = 4'hF);
  int aw_delay;
  int w_delay;
  int b_delay;
  host_lock();
  aw_delay = host_rng.range(0, host_max_skew);
  w_delay = host_rng.range(0, host_max_skew);
  b_delay = host_rng.range(0, host_max_resp_wait);
  fork
    begin
      repeat (aw_delay) @(posedge clk);
      s_awaddr <= addr;
      s_awprot <= 3'(host_rng.range(0, 7));
      s_awvalid <= 1'b1;
      @(posedge clk);
      while (!s_awready) @(posedge clk);
      s_awvalid <= 1'b0;
    end
    begin
      repeat (w_delay) @(posedge clk);
      s_wdata <= data;
      s_wstrb <= strb;
      s_wvalid <= 1'b1;
      @(posedge clk);
      while (!s_wready) @(posedge clk);
      s_wvalid <= 1'b0;
    end
  join
  repeat (b_delay) @(posedge clk);
  s_bready <= 1'b1;
  @(posedge clk);
  while (!s_bvalid) @(posedge clk);
  resp = s_bresp;
  s_bready <= 1'b0;
  host_unlock();
endtask

task automatic axil_read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
  int r_delay;
  host_lock();
  r_delay = host_rng.range(0, host_max_resp_wait);
  s_araddr <= addr;
  s_arprot <= 3'(host_rng.range(0, 7));
  s_arvalid <= 1'b1;
  @(posedge clk);
  while (!s_arready) @(posedge clk);
  s_arvalid <= 1'b0;
  repeat (r_delay) @(posedge clk);
  s_rready <= 1'b1;
  @(posedge clk);
  while (!s_rvalid) @(posedge clk);
  data = s_rdata;
  resp = s_rresp;
  s_rready <= 1'b0;
  host_unlock();
endtask

// Register helpers that expect OKAY
task automatic wr(input bit [15:0] addr, input bit [31:0] data);
  bit [1:0] resp;
  axil_write(addr, data, resp);
  if (resp != AXI_RESP_OKAY) fail($sformatf("write 0x%04h = 0x%08h answered %0d", addr, data, resp));
endtask

task automatic rd(input bit [15:0] addr, output bit [31:0] data);
  bit [1:0] resp;
  axil_read(addr, data, resp);
  if (resp != AXI_RESP_OKAY) fail($sformatf("read 0x%04h answered %0d", addr, resp));
endtask

task automatic rd_expect(input bit [15:0] addr, input bit [31:0] expected, input string what,
                         input bit [31:0] mask = 32'hFFFF_FFFF);
  bit [31:0] data;
  rd(addr, data);
  if ((data & mask) != (expected & mask))
    fail($sformatf("%s: 0x%04h read 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr, data,
                   expected, mask));
endtask

task automatic rd64(input bit [15:0] addr_lo, output bit [63:0] value);
  bit [31:0] lo;
  bit [31:0] hi;
  rd(addr_lo, lo);
  rd(addr_lo + 16'd4, hi);
  value = {hi, lo};
endtask

// Command through CMD_DATA and CMD_ISSUE; returns the write response
task automatic issue_cmd(input grd_cmd_words_t words, output bit [1:0] resp);
  for (int k = 0; k < CMD_WORDS; k++) wr(REG_CMD_DATA + 16'(4 * k), words[k]);
  axil_write(REG_CMD_ISSUE, 32'h1, resp);
endtask
