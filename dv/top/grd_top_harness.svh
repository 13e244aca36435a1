// Top-level harness of the small build, included into each test module

// Sample-clock delays are computed at run time and never zero
// verilator lint_off ZERODLY

import grd_pkg::*;
import grd_model_pkg::*;
import grd_tb_pkg::*;

// A test defines GRD_TOP_LARGE before the include to run the large build
`ifdef GRD_TOP_LARGE
localparam int NP = LARGE_PORTS;
localparam int NC = LARGE_CHANNELS;
`else
localparam int NP = SMALL_PORTS;
localparam int NC = SMALL_CHANNELS;
`endif
localparam real CORE_PERIOD = 2.5;
localparam real SMP_PERIOD = 1.0e9 / GRD_FS_NOMINAL;

// Register map
localparam bit [15:0] REG_ID = 16'h0000;
localparam bit [15:0] REG_BUILD = 16'h0004;
localparam bit [15:0] REG_SCRATCH = 16'h000C;
localparam bit [15:0] REG_IRQ_STATUS = 16'h0010;
localparam bit [15:0] REG_IRQ_ENABLE = 16'h0014;
localparam bit [15:0] REG_PORT_CTRL = 16'h0100;
localparam bit [15:0] REG_BLANK_THR = 16'h0104;
localparam bit [15:0] REG_HIST_WINDOW = 16'h0108;
localparam bit [15:0] REG_PORT_STATUS = 16'h010C;
localparam bit [15:0] REG_DROP_COUNT = 16'h0110;
localparam bit [15:0] REG_BLANK_COUNT = 16'h0114;
localparam bit [15:0] REG_DC_EST = 16'h0118;
localparam bit [15:0] REG_HIST_SEQ = 16'h011C;
localparam bit [15:0] REG_DOWN_COUNT = 16'h0120;
localparam bit [15:0] REG_HIST_BIN = 16'h0200;
localparam bit [15:0] REG_TB_NOW_LO = 16'h0300;
localparam bit [15:0] REG_TB_NOW_HI = 16'h0304;
localparam bit [15:0] REG_TB_CTRL = 16'h0308;
localparam bit [15:0] REG_TB_STATUS = 16'h030C;
localparam bit [15:0] REG_TIC_PERIOD = 16'h0310;
localparam bit [15:0] REG_TIC_NEXT_LO = 16'h0314;
localparam bit [15:0] REG_TIC_NEXT_HI = 16'h0318;
localparam bit [15:0] REG_TIC_COUNT = 16'h031C;
localparam bit [15:0] REG_PPS_NEXT_LO = 16'h0320;
localparam bit [15:0] REG_PPS_NEXT_HI = 16'h0324;
localparam bit [15:0] REG_PPS_WIDTH = 16'h0328;
localparam bit [15:0] REG_MARK_LO = 16'h0330;
localparam bit [15:0] REG_MARK_HI = 16'h0334;
localparam bit [15:0] REG_MARK_COUNT = 16'h0338;
localparam bit [15:0] REG_RING_CTRL = 16'h0400;
localparam bit [15:0] REG_RING_BASE = 16'h0404;
localparam bit [15:0] REG_RING_WPTR = 16'h0408;
localparam bit [15:0] REG_RING_RPTR = 16'h040C;
localparam bit [15:0] REG_RING_THRESH = 16'h0410;
localparam bit [15:0] REG_RING_STATUS = 16'h0414;
localparam bit [15:0] REG_RING_DROPS = 16'h0418;
localparam bit [15:0] REG_CMD_DATA = 16'h0500;
localparam bit [15:0] REG_CMD_ISSUE = 16'h0540;
localparam bit [15:0] REG_CMD_LAST = 16'h0544;
localparam bit [15:0] REG_REJ_COUNT = 16'h0548;
localparam bit [15:0] REG_ACCEPT_COUNT = 16'h0560;
localparam bit [15:0] REG_COMMIT_ARM = 16'h0600;
localparam bit [15:0] REG_COMMIT_FROZEN = 16'h0610;
localparam bit [15:0] REG_FROZEN_WRITES = 16'h0620;
localparam bit [15:0] REG_CODE_ADDR = 16'h0700;
localparam bit [15:0] REG_CODE_DATA = 16'h0704;
localparam bit [15:0] REG_LOOP_PROFILE = 16'h0800;
localparam bit [15:0] REG_CH_STATE = 16'h1000;
localparam bit [15:0] REG_CH_EPOCH = 16'h1004;
localparam bit [15:0] REG_CH_DUMPS = 16'h1008;
localparam bit [15:0] REG_CH_BLOCK = 16'h100C;
localparam bit [15:0] REG_CFG = 16'h2000;

function automatic bit [15:0] port_reg(int p, bit [15:0] reg_addr);
  return reg_addr + 16'(p * 'h40);
endfunction

function automatic bit [15:0] ring_reg(int r, bit [15:0] reg_addr);
  return reg_addr + 16'(r * 'h20);
endfunction

function automatic bit [15:0] ch_reg(int c, bit [15:0] reg_addr);
  return reg_addr + 16'(c * 'h10);
endfunction

function automatic bit [15:0] cfg_reg(int c, int offset);
  return REG_CFG + 16'(c * 'h40 + offset);
endfunction

// Core clock and reset
logic            clk = 1'b0;
logic            rst_n = 1'b0;
longint unsigned cycle = 0;
longint unsigned watchdog_cycles = 2_000_000;

always #(CORE_PERIOD / 2.0) clk = ~clk;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle >= watchdog_cycles) begin
    $display("TEST FAILED: cycle watchdog at %0d core cycles", cycle);
    $fatal(1, "watchdog");
  end
end

task automatic core_reset(int cycles);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
endtask

// Verdicts
int unsigned errors = 0;
int unsigned max_errors = 20;

function automatic void fail(string msg);
  errors++;
  $display("[%0t] ERROR: %s", $realtime, msg);
  if (errors >= max_errors) begin
    $display("TEST FAILED (%0d errors, stopping)", errors);
    $fatal(1, "too many errors");
  end
endfunction

function automatic void note(string msg);
  $display("[cycle %0d] %s", cycle, msg);
endfunction

function automatic void check(bit ok, string msg);
  if (!ok) fail(msg);
endfunction

task automatic finish_test();
  if (errors == 0) begin
    $display("TEST PASSED (%0d core cycles)", cycle);
    $finish;
  end else begin
    $display("TEST FAILED (%0d errors)", errors);
    $fatal(1, "test failed");
  end
endtask

// Seeds
bit [63:0] seed;
grd_rng    host_rng;
grd_rng    mem_rng;
grd_rng    test_rng;
grd_sig_gen gen;

initial begin
  int value;
  if (!$value$plusargs("seed=%d", value)) value = 1;
  seed = 64'(value);
  host_rng = new(seed ^ 64'h1111);
  mem_rng = new(seed ^ 64'h2222);
  test_rng = new(seed ^ 64'h3333);
  gen = new(seed ^ 64'h4444, NP);
end

// Sample ports
logic [NP-1:0]            smp_clk = '0;
logic [NP-1:0]            smp_rst_n = '0;
logic [NP-1:0][RAW_W-1:0] smp_i = '0;
logic [NP-1:0][RAW_W-1:0] smp_q = '0;
logic                     time_mark = 1'b0;

typedef struct {
  bit [3:0] i;
  bit [3:0] q;
  bit       mark;
  bit       in_reset;
  real      t;
  longint unsigned core_cycle;
} grd_edge_t;

real             smp_period[NP];
real             smp_phase[NP];
bit              smp_run[NP];
bit              smp_rst_req[NP];
longint unsigned smp_edges[NP];
grd_edge_t       smp_log[NP][$];
grd_mark_model   smp_mark[NP];
bit              smp_hold = 0;
realtime         smp_hold_start;
real             smp_pause_total = 0.0;
real             smp_next_due[NP];
longint unsigned smp_hold_cycle;

initial begin
  for (int p = 0; p < NP; p++) begin
    smp_period[p] = SMP_PERIOD;
    smp_phase[p] = 0.37 + 0.21 * p;
    smp_run[p] = 0;
    smp_rst_req[p] = 0;
    smp_edges[p] = 0;
    smp_mark[p] = new();
  end
end

for (genvar gp = 0; gp < NP; gp++) begin : g_smp
  initial begin : drive
    realtime due;
    real     pause_seen;
    bit [3:0] code_i;
    bit [3:0] code_q;
    grd_edge_t entry;
    wait (smp_run[gp]);
    due = $realtime + smp_period[gp] * smp_phase[gp];
    forever begin
      pause_seen = smp_pause_total;
      if (due > $realtime) #(due - $realtime);
      while (smp_hold || smp_pause_total != pause_seen || !smp_run[gp]) begin
        if (smp_hold) wait (!smp_hold);
        if (smp_pause_total != pause_seen) begin
          due += smp_pause_total - pause_seen;
          pause_seen = smp_pause_total;
        end
        if (!smp_run[gp]) begin
          wait (smp_run[gp]);
          due = $realtime + smp_period[gp] * smp_phase[gp];
          pause_seen = smp_pause_total;
        end
        if (due > $realtime) #(due - $realtime);
      end

      // Data for this edge, then the edge
      gen.sample(gp, (due - smp_pause_total) * 1.0e-9, code_i, code_q);
      smp_i[gp] = code_i;
      smp_q[gp] = code_q;
      #0.01;
      smp_clk[gp] = 1'b1;
      entry.i = code_i;
      entry.q = code_q;
      entry.in_reset = !smp_rst_n[gp];
      entry.t = due - smp_pause_total;
      entry.core_cycle = cycle;
      entry.mark = smp_mark[gp].step(time_mark);
      smp_log[gp].push_back(entry);
      smp_edges[gp]++;
      smp_rst_n[gp] <= smp_rst_req[gp];
      #(smp_period[gp] / 2.0);
      smp_clk[gp] = 1'b0;
      due += smp_period[gp];
      smp_next_due[gp] = due - smp_pause_total;
    end
  end
end

// Hold every sample clock, keeping their relative phases
task automatic smp_pause(int drain_cycles = 96);
  smp_hold = 1;
  smp_hold_start = $realtime;
  smp_hold_cycle = cycle;
  repeat (drain_cycles) @(posedge clk);
endtask

task automatic smp_resume();
  // A hold must stay well inside the port watchdog
  if (cycle - smp_hold_cycle > 1800) fail($sformatf("testbench hold of %0d cycles", cycle - smp_hold_cycle));
  smp_pause_total += $realtime - smp_hold_start;
  smp_hold = 0;
endtask

// Time mark edges fall in the middle of the reference port's low phase
task automatic mark_pulse(int p, int high_samples);
  longint unsigned start_edge;
  start_edge = smp_edges[p];
  wait (smp_edges[p] > start_edge);
  #(smp_period[p] * 0.5 + smp_period[p] * 0.25);
  time_mark = 1'b1;
  start_edge = smp_edges[p];
  wait (smp_edges[p] >= start_edge + longint'(high_samples));
  #(smp_period[p] * 0.75);
  time_mark = 1'b0;
endtask

// Monitors
longint unsigned pps_rise[$];
longint unsigned pps_fall[$];
longint unsigned irq_rise[$];
logic pps;
logic irq;

always @(posedge clk) begin : monitor
  logic pps_prev;
  logic irq_prev;
  if (rst_n) begin
    if (irq === 1'b1 && irq_prev !== 1'b1) irq_rise.push_back(cycle);
    if (pps === 1'b1 && pps_prev !== 1'b1) pps_rise.push_back(cycle);
    if (pps !== 1'b1 && pps_prev === 1'b1) pps_fall.push_back(cycle);
    if (pps === 1'bx || irq === 1'bx) fail("o_pps or o_irq unknown out of reset");
  end
  pps_prev = pps;
  irq_prev = irq;
end

`include "bfm/grd_axil_host.svh"
`include "bfm/grd_axi_mem.svh"

// Device under test
`ifdef GRD_TOP_LARGE
grd_gnss_large dut (
`else
grd_gnss_small dut (
`endif
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_smp_clk  (smp_clk),
    .i_smp_rst_n(smp_rst_n),
    .i_smp_i    (smp_i),
    .i_smp_q    (smp_q),
    .i_time_mark(time_mark),
    .o_pps      (pps),
    .i_s_awvalid(s_awvalid),
    .o_s_awready(s_awready),
    .i_s_awaddr (s_awaddr),
    .i_s_awprot (s_awprot),
    .i_s_wvalid (s_wvalid),
    .o_s_wready (s_wready),
    .i_s_wdata  (s_wdata),
    .i_s_wstrb  (s_wstrb),
    .o_s_bvalid (s_bvalid),
    .i_s_bready (s_bready),
    .o_s_bresp  (s_bresp),
    .i_s_arvalid(s_arvalid),
    .o_s_arready(s_arready),
    .i_s_araddr (s_araddr),
    .i_s_arprot (s_arprot),
    .o_s_rvalid (s_rvalid),
    .i_s_rready (s_rready),
    .o_s_rdata  (s_rdata),
    .o_s_rresp  (s_rresp),
    .o_m_awvalid(m_awvalid),
    .i_m_awready(m_awready),
    .o_m_awid   (m_awid),
    .o_m_awaddr (m_awaddr),
    .o_m_awlen  (m_awlen),
    .o_m_awsize (m_awsize),
    .o_m_awburst(m_awburst),
    .o_m_awcache(m_awcache),
    .o_m_awprot (m_awprot),
    .o_m_wvalid (m_wvalid),
    .i_m_wready (m_wready),
    .o_m_wdata  (m_wdata),
    .o_m_wstrb  (m_wstrb),
    .o_m_wlast  (m_wlast),
    .i_m_bvalid (m_bvalid),
    .o_m_bready (m_bready),
    .i_m_bid    (m_bid),
    .i_m_bresp  (m_bresp),
    .o_m_arvalid(m_arvalid),
    .i_m_arready(m_arready),
    .o_m_arid   (m_arid),
    .o_m_araddr (m_araddr),
    .o_m_arlen  (m_arlen),
    .o_m_arsize (m_arsize),
    .o_m_arburst(m_arburst),
    .o_m_arcache(m_arcache),
    .o_m_arprot (m_arprot),
    .i_m_rvalid (m_rvalid),
    .o_m_rready (m_rready),
    .i_m_rid    (m_rid),
    .i_m_rdata  (m_rdata),
    .i_m_rresp  (m_rresp),
    .i_m_rlast  (m_rlast),
    .o_irq      (irq)
);

// Common steps

// Core reset, sample clocks running, ports out of reset
task automatic bring_up(int reset_cycles = 20);
  for (int p = 0; p < NP; p++) begin
    smp_run[p] = 1;
    smp_rst_req[p] = 0;
  end
  rst_n = 1'b0;
  repeat (reset_cycles) @(posedge clk);
  for (int p = 0; p < NP; p++) smp_rst_req[p] = 1;
  repeat (reset_cycles) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
endtask

task automatic read_tb_now(output longint unsigned now);
  bit [31:0] lo;
  bit [31:0] hi;
  rd(REG_TB_NOW_LO, lo);
  rd(REG_TB_NOW_HI, hi);
  now = {hi, lo};
endtask

// Wait until a port reads as up
task automatic wait_port_up(int p, int max_cycles = 4000);
  bit [31:0] status;
  longint unsigned limit;
  limit = cycle + longint'(max_cycles);
  do begin
    rd(port_reg(p, REG_PORT_STATUS), status);
    if (cycle > limit) begin
      fail($sformatf("port %0d not up after %0d cycles", p, max_cycles));
      return;
    end
  end while (!status[0]);
endtask

task automatic wait_samples(int p, int count);
  longint unsigned target;
  target = smp_edges[p] + longint'(count);
  wait (smp_edges[p] >= target);
endtask

// Code RAM load through the host window; the model image gets the same bits
task automatic load_code(int slot, bit code[], grd_code_image image);
  bit [31:0] word;
  wr(REG_CODE_ADDR, 32'(512 * slot));
  for (int w = 0; w < (code.size() + 31) / 32; w++) begin
    word = '0;
    for (int b = 0; b < 32; b++) if (32 * w + b < code.size()) word[b] = code[32*w+b];
    wr(REG_CODE_DATA, word);
  end
  if (image != null) foreach (code[k]) image.set_chip(slot, k, code[k]);
endtask

// Feed a port model with the real samples of edges first to last - 1
function automatic void feed_port(grd_port_model model, int p, longint unsigned first,
                                  longint unsigned last);
  for (longint unsigned e = first; e < last; e++)
    if (!smp_log[p][e].in_reset) void'(model.ingest(smp_log[p][e].i, smp_log[p][e].q));
endfunction

// Index offset of port b against port a at one instant, from write indexes read while held.
// The pending edge of each port gets its write index.
function automatic real index_offset(int a, longint unsigned w_a, int b, longint unsigned w_b);
  return real'(longint'(w_b - w_a)) - (smp_next_due[b] - smp_next_due[a]) / SMP_PERIOD;
endfunction

// While held: W of every port, read through the reference selection
task automatic read_write_indexes(input bit [31:0] tb_ctrl, output longint unsigned w[NP]);
  for (int p = 0; p < NP; p++) begin
    wr(REG_TB_CTRL, (tb_ctrl & ~32'h3) | 32'(p));
    read_tb_now(w[p]);
  end
  wr(REG_TB_CTRL, tb_ctrl);
endtask

// Ports are aligned to within one sample; the ideal index of a sample between two
// reference samples is fractional, so half a sample of rounding is allowed on top.
function automatic void check_aligned(int a, longint unsigned w_a, int b, longint unsigned w_b,
                                      string what);
  real offset;
  offset = index_offset(a, w_a, b, w_b);
  if (offset > 1.5 || offset < -1.5)
    fail($sformatf("%s: port %0d is %0.2f samples off port %0d (W %0d and %0d)", what, b, offset,
                   a, w_b, w_a));
endfunction

// Channel configuration as the testbench writes it
typedef struct {
  int unsigned track;
  int unsigned ctrl;
  int unsigned boc_ratio;
  bit          boc_cos;
  int unsigned shift;
  int unsigned port;
  bit          ovl_en;
  bit          align_en;
  int unsigned code_slot;
  int unsigned ovl_slot;
  int unsigned ovl_offset;
  int unsigned len;
  int unsigned ovl_len;
  int unsigned int_epochs;
  int unsigned align_res;
  int          code_ofs[TAPS];
  int          sc_ofs[TAPS];
  bit [31:0]   loop[4];
} grd_tb_cfg_t;

function automatic grd_tb_cfg_t default_cfg(int unsigned port, int unsigned slot, int unsigned len);
  grd_tb_cfg_t c;
  c = '{default: 0};
  c.port = port;
  c.code_slot = slot;
  c.len = len;
  c.int_epochs = 1;
  // Very early to very late at half-chip spacing
  for (int j = 0; j < TAPS; j++) c.code_ofs[j] = (j - 3) * 128;
  return c;
endfunction

function automatic bit [31:0] cfg_word(grd_tb_cfg_t c, int offset);
  case (offset)
    'h00: return 32'(c.track) | (32'(c.ctrl) << 2) | (32'(c.boc_ratio) << 4) | (32'(c.boc_cos) << 9) |
                  (32'(c.shift) << 10) | (32'(c.port) << 13) | (32'(c.ovl_en) << 15) | (32'(c.align_en) << 16);
    'h04: return 32'(c.code_slot) | (32'(c.ovl_slot) << 8) | (32'(c.ovl_offset) << 16);
    'h08: return 32'(c.len) | (32'(c.ovl_len) << 16);
    'h0C: return 32'(c.int_epochs) | (32'(c.align_res) << 16);
    'h30, 'h34, 'h38, 'h3C: return c.loop[(offset-'h30)/4];
    default: begin
      if (offset >= 'h10 && offset < 'h30) begin
        int j;
        j = (offset - 'h10) / 4;
        return {4'h0, 12'(c.sc_ofs[j]), 4'h0, 12'(c.code_ofs[j])};
      end
      return 0;
    end
  endcase
endfunction

task automatic write_shadow(int ch, grd_tb_cfg_t c);
  for (int offset = 0; offset < 'h40; offset += 4) wr(cfg_reg(ch, offset), cfg_word(c, offset));
endtask

function automatic chan_cfg_t to_chan_cfg(grd_tb_cfg_t c);
  chan_cfg_t a;
  a = '0;
  a.track = track_mode_e'(c.track);
  a.ctrl = ctrl_mode_e'(c.ctrl);
  a.boc_ratio = c.boc_ratio;
  a.boc_cos = c.boc_cos;
  a.shift = c.shift;
  a.port = c.port;
  a.code_slot = c.code_slot;
  a.ovl_slot = c.ovl_slot;
  a.ovl_en = c.ovl_en;
  a.align_en = c.align_en;
  a.code_len = c.len;
  a.ovl_len = c.ovl_len;
  a.int_epochs = c.int_epochs;
  a.align_res = c.align_res;
  a.ovl_offset = c.ovl_offset;
  for (int j = 0; j < TAPS; j++) begin
    a.taps[j].code_ofs = c.code_ofs[j];
    a.taps[j].sc_ofs = c.sc_ofs[j];
  end
  for (int k = 0; k < 4; k++) a.loop[k] = c.loop[k];
  return a;
endfunction

function automatic grd_shadow_t to_shadow(grd_tb_cfg_t c);
  grd_shadow_t s;
  s.len = c.len;
  s.int_epochs = c.int_epochs;
  s.boc_ratio = c.boc_ratio;
  s.ovl_en = c.ovl_en;
  s.ovl_len = c.ovl_len;
  s.align_en = c.align_en;
  s.align_res = c.align_res;
  s.port = c.port;
  s.track = c.track;
  s.ctrl = c.ctrl;
  return s;
endfunction

// Command words
function automatic grd_cmd_words_t make_cmd(cmd_op_e op, int ch, longint unsigned target,
                                            bit [47:0] carr_rate, bit [47:0] code_rate,
                                            bit [47:0] sc_rate, bit [47:0] carr_phase,
                                            bit [63:0] code_phase, bit [63:0] sc_phase,
                                            bit [3:0] flags = 4'h0);
  grd_cmd_words_t words;
  foreach (words[k]) words[k] = '0;
  words[0] = 32'(op) | (32'(ch) << 8) | (32'(flags) << 16);
  {words[3], words[2]} = target;
  {words[5], words[4]} = 64'(carr_rate);
  {words[7], words[6]} = 64'(code_rate);
  {words[9], words[8]} = 64'(sc_rate);
  {words[11], words[10]} = 64'(carr_phase);
  {words[13], words[12]} = code_phase;
  {words[15], words[14]} = sc_phase;
  return words;
endfunction


// Read and write presented in the cycle in which the reset is released
task automatic first_cycle_access(bit [31:0] scratch);
  longint unsigned release_cycle;
  longint unsigned ar_cycle;
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  bit ar_done;
  bit aw_done;
  bit w_done;
  bit r_done;
  bit b_done;
  host_lock();
  rst_n <= 1'b0;
  repeat (40) @(posedge clk);
  check(s_awready !== 1'b1 && s_wready !== 1'b1 && s_arready !== 1'b1, "AXI slave ready during core reset");
  check(m_awvalid !== 1'b1 && m_wvalid !== 1'b1 && m_arvalid !== 1'b1, "AXI master valid during core reset");
  rst_n <= 1'b1;
  release_cycle = cycle;
  s_araddr <= REG_ID;
  s_arvalid <= 1'b1;
  s_awaddr <= REG_SCRATCH;
  s_awvalid <= 1'b1;
  s_wdata <= scratch;
  s_wstrb <= 4'hF;
  s_wvalid <= 1'b1;
  s_rready <= 1'b1;
  s_bready <= 1'b1;
  ar_done = 0;
  aw_done = 0;
  w_done = 0;
  r_done = 0;
  b_done = 0;
  note("core reset released with a read and a write presented");
  while (!(ar_done && aw_done && w_done && r_done && b_done)) begin
    @(posedge clk);
    if (!ar_done && s_arready) begin
      ar_done = 1;
      ar_cycle = cycle;
      s_arvalid <= 1'b0;
    end
    if (!aw_done && s_awready) begin
      aw_done = 1;
      aw_cycle = cycle;
      s_awvalid <= 1'b0;
    end
    if (!w_done && s_wready) begin
      w_done = 1;
      w_cycle = cycle;
      s_wvalid <= 1'b0;
    end
    if (!r_done && s_rvalid) begin
      r_done = 1;
      check(s_rdata == 32'h4752_4430 && s_rresp == AXI_RESP_OKAY,
            $sformatf("first-cycle read of ID gave 0x%h resp %0d", s_rdata, s_rresp));
      s_rready <= 1'b0;
    end
    if (!b_done && s_bvalid) begin
      b_done = 1;
      check(s_bresp == AXI_RESP_OKAY, "first-cycle write answered an error");
      s_bready <= 1'b0;
    end
  end
  check(ar_cycle == release_cycle + 1 && aw_cycle == release_cycle + 1 && w_cycle == release_cycle + 1,
        $sformatf("first-cycle transfer taken %0d (AR), %0d (AW), %0d (W) cycles after the release",
                  ar_cycle - release_cycle, aw_cycle - release_cycle, w_cycle - release_cycle));
  host_unlock();
  rd_expect(REG_SCRATCH, scratch, "SCRATCH written in the first cycle");
endtask

// Measurement ring on the host side
grd_ring_model meas_ring;
grd_meas_rec   meas_got[$];

task automatic meas_ring_setup(bit [31:0] base, int unsigned size_log2, bit enable = 1);
  meas_ring = new(RING_MEAS, 16 * MEAS_BEATS);
  meas_ring.base = base;
  meas_ring.size_log2 = size_log2;
  meas_ring.enable = enable;
  wr(ring_reg(RING_MEAS, REG_RING_CTRL), 32'(size_log2) << 8);
  wr(ring_reg(RING_MEAS, REG_RING_BASE), base);
  wr(ring_reg(RING_MEAS, REG_RING_CTRL), (32'(size_log2) << 8) | 32'h2);
  if (enable) wr(ring_reg(RING_MEAS, REG_RING_CTRL), (32'(size_log2) << 8) | 32'h1);
endtask

task automatic meas_ring_enable(bit enable);
  meas_ring.enable = enable;
  wr(ring_reg(RING_MEAS, REG_RING_CTRL), (32'(meas_ring.size_log2) << 8) | 32'(enable));
endtask

// Read every record up to WPTR; RPTR follows only when free is set
task automatic meas_ring_consume(bit free = 1);
  bit [31:0]   wptr;
  grd_beat_t   beats[MEAS_BEATS];
  grd_meas_rec rec;
  longint unsigned ptr;
  rd(ring_reg(RING_MEAS, REG_RING_WPTR), wptr);
  ptr = meas_ring.rptr;
  while (ptr != 64'(wptr)) begin
    for (int b = 0; b < MEAS_BEATS; b++) begin
      bit [31:0] addr;
      addr = (meas_ring.addr_of(ptr) + 32'(16 * b)) >> 4;
      beats[b] = mem_data.exists(addr) ? mem_data[addr] : '0;
    end
    rec = new();
    rec.unpack(beats);
    meas_got.push_back(rec);
    ptr = meas_ring.next(ptr);
  end
  if (free) begin
    meas_ring.rptr = ptr;
    wr(ring_reg(RING_MEAS, REG_RING_RPTR), 32'(ptr));
  end
endtask

// Tic at index k: TIC_NEXT is loaded and the tic awaited through TIC_COUNT
task automatic tic_at(longint unsigned k);
  wr(REG_TIC_NEXT_LO, k[31:0]);
  wr(REG_TIC_NEXT_HI, k[63:32]);
endtask

task automatic wait_tic_count(int unsigned count, int max_cycles = 200_000);
  bit [31:0] value;
  longint unsigned limit;
  limit = cycle + longint'(max_cycles);
  do begin
    repeat (50) @(posedge clk);
    rd(REG_TIC_COUNT, value);
    if (cycle > limit) begin
      fail($sformatf("TIC_COUNT still %0d, waiting for %0d", value, count));
      return;
    end
  end while (value < count);
endtask

// Wait until the time base has reached index
task automatic wait_index(longint unsigned index, int max_cycles = 400_000);
  longint unsigned now;
  longint unsigned limit;
  limit = cycle + longint'(max_cycles);
  do begin
    repeat (20) @(posedge clk);
    read_tb_now(now);
    if (cycle > limit) begin
      fail($sformatf("time base at %0d, waiting for %0d", now, index));
      return;
    end
  end while (now < index);
endtask
