// Code RAM: 64 codes of 16,384 chips in 256-bit words, shared by the engines,
// the acquisition engine and the host window
//
// Clients are granted round robin, one read per cycle, and get their word two
// cycles after the grant. The host takes the RAM ahead of the clients for one
// cycle per read and two per write, because a 32-bit write is merged into its
// 256-bit word. The host has one access in flight at a time, so the clients
// keep at least every other cycle.
module grd_code_ram
  import grd_pkg::*;
#(
    parameter  int NUM_ENGINES = 1,
    localparam int CLIENTS     = NUM_ENGINES + 1,
    localparam int CLIENT_W    = $clog2(CLIENTS)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  code_rd_req_t   [CLIENTS-1:0] i_req,
    output logic           [CLIENTS-1:0] o_gnt,
    output code_rd_rsp_t   [CLIENTS-1:0] o_rsp,
    input  code_host_req_t               i_host_req,
    output reg_rsp_t                     o_host_rsp
);

  localparam int HOST_LANES = CODE_WORD_BITS / AXIL_DATA_W;
  localparam int LANE_W = $clog2(HOST_LANES);

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_READ,
    HOST_MERGE,
    HOST_REPLY
  } host_state_e;

  // Host access
  host_state_e                        host_state_r;
  logic                               host_write_r;
  logic        [CODE_HOST_ADDR_W-1:0] host_addr_r;
  logic        [     AXIL_DATA_W-1:0] host_wdata_r;
  logic        [     AXIL_DATA_W-1:0] host_rdata_r;
  logic        [  CODE_WORD_BITS-1:0] merged;

  // Client arbitration
  logic        [         CLIENTS-1:0] want;
  logic        [        CLIENT_W-1:0] last_r;
  logic                               grant_any;
  logic        [        CLIENT_W-1:0] winner;
  logic        [        CLIENT_W-1:0] winner_above;
  logic        [        CLIENT_W-1:0] winner_any;
  logic                               found_above;
  logic                               read1_valid_r;
  logic        [        CLIENT_W-1:0] read1_client_r;
  logic                               read2_valid_r;
  logic        [        CLIENT_W-1:0] read2_client_r;
  logic        [  CODE_WORD_BITS-1:0] data_r;

  // RAM port
  logic                               ram_en;
  logic                               ram_we;
  logic        [     CODE_ADDR_W-1:0] ram_addr;
  logic        [  CODE_WORD_BITS-1:0] ram_wdata;
  logic        [  CODE_WORD_BITS-1:0] ram_rdata;

  // Host sequence: read the word, merge a write into it, answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_state_r <= HOST_IDLE;
    end else begin
      case (host_state_r)
        HOST_IDLE:  host_state_r <= i_host_req.valid ? HOST_READ : HOST_IDLE;
        HOST_READ:  host_state_r <= HOST_MERGE;
        HOST_MERGE: host_state_r <= HOST_REPLY;
        default:    host_state_r <= HOST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (host_state_r == HOST_IDLE && i_host_req.valid) begin
      host_write_r <= i_host_req.write;
      host_addr_r  <= i_host_req.addr;
      host_wdata_r <= i_host_req.wdata;
    end
    if (host_state_r == HOST_MERGE) begin
      host_rdata_r <= ram_rdata[host_addr_r[LANE_W-1:0]*AXIL_DATA_W+:AXIL_DATA_W];
    end
  end

  always_comb begin
    merged = ram_rdata;
    merged[host_addr_r[LANE_W-1:0]*AXIL_DATA_W+:AXIL_DATA_W] = host_wdata_r;
  end

  assign o_host_rsp.valid = i_rst_n && host_state_r == HOST_REPLY;
  assign o_host_rsp.error = 1'b0;
  assign o_host_rsp.rdata = host_write_r ? '0 : host_rdata_r;

  // Round robin from the client after the last one granted
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      want[c] = i_req[c].valid;
    end
    grant_any = i_rst_n && |want && host_state_r != HOST_READ && !(host_state_r == HOST_MERGE && host_write_r);
    winner_above = '0;
    winner_any = '0;
    found_above = 1'b0;
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      if (want[c]) begin
        winner_any = CLIENT_W'(c);
        if (CLIENT_W'(c) > last_r) begin
          winner_above = CLIENT_W'(c);
          found_above  = 1'b1;
        end
      end
    end
    winner = found_above ? winner_above : winner_any;
    o_gnt  = '0;
    if (grant_any) begin
      o_gnt[winner] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r        <= '0;
      read1_valid_r <= 1'b0;
      read2_valid_r <= 1'b0;
    end else begin
      if (grant_any) begin
        last_r <= winner;
      end
      read1_valid_r <= grant_any;
      read2_valid_r <= read1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read1_client_r <= winner;
    read2_client_r <= read1_client_r;
    if (read1_valid_r) begin
      data_r <= ram_rdata;
    end
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      o_rsp[c].valid = read2_valid_r && read2_client_r == CLIENT_W'(c);
      o_rsp[c].data  = data_r;
    end
  end

  // RAM port: host read, host merge write, or the granted client's read
  always_comb begin
    ram_en   = grant_any;
    ram_we   = 1'b0;
    ram_addr = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (o_gnt[c]) begin
        ram_addr = ram_addr | i_req[c].addr;
      end
    end
    ram_wdata = merged;
    if (host_state_r == HOST_READ) begin
      ram_en   = 1'b1;
      ram_addr = host_addr_r[CODE_HOST_ADDR_W-1:LANE_W];
    end else if (host_state_r == HOST_MERGE && host_write_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = host_addr_r[CODE_HOST_ADDR_W-1:LANE_W];
    end
  end

  grd_ram_1rw #(
      .WIDTH(CODE_WORD_BITS),
      .DEPTH(CODE_WORDS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // The read pipeline above is two cycles deep
  if (CODE_RD_LAT != 2) begin : g_bad_latency
    $error("grd_code_ram: the read pipeline is built for CODE_RD_LAT = 2");
  end

  // Arbiter and host checks
  // verilog_format: off
  a_one_grant: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(o_gnt))
    else $error("%m: more than one code RAM grant");
  a_grant_wanted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_gnt & ~want) == '0)
    else $error("%m: grant to a client without a request");
  a_host_one: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_req.valid |-> host_state_r == HOST_IDLE)
    else $error("%m: host access while the last one is in flight");
  for (genvar c = 0; c < CLIENTS; c++) begin : g_fair
    a_no_starve: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[c].valid |-> ##[0:2*CLIENTS+2] o_gnt[c])
      else $error("%m: client %0d waited past its round robin bound", c);
  end
  // verilog_format: on

endmodule
