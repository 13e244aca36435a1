// Large-build throughput: all 96 channels at full rate with no sample-buffer overrun
module tb_perf_large;
  import grd_pkg::*;
  import grd_model_pkg::*;
  import grd_tb_pkg::*;

  import "DPI-C" function real grd_wall_seconds();

  // Sample clocks are placed by delays computed at run time
  // verilator lint_off ZERODLY

`ifndef PERF_RUN_MS
  `define PERF_RUN_MS 1
`endif

  localparam int NP = LARGE_PORTS;
  localparam int NC = LARGE_CHANNELS;
  localparam int NE = LARGE_ENGINES;
  localparam real CORE_PERIOD = 2.5;
  localparam real SMP_PERIOD = 1.0e9 / GRD_FS_NOMINAL;
  localparam int SAMPLES_PER_MS = 32736;

  // Run length and pacing
  localparam int RUN_MS = `PERF_RUN_MS;
  localparam longint unsigned RUN_SAMPLES = 64'(RUN_MS) * SAMPLES_PER_MS;
  localparam longint unsigned START_LEAD = 4096;
  localparam longint unsigned TAIL_SAMPLES = 5 * BLOCK_SAMPLES;
  localparam int POLL_CYCLES = 8192;
  localparam int STATUS_EVERY = 4;

  // Dump ring: 512 records, drained every poll, so at most a few hundred are ever held
  localparam bit [31:0] RING_BASE = 32'h8000_0000;
  localparam int RING_LOG2 = 16;
  localparam int DUMP_BYTES = 16 * DUMP_BEATS;

  // Code lengths of the three channel kinds and their nominal chip rates
  localparam int KINDS = 3;
  localparam int KIND_LEN[KINDS] = '{1023, 4092, 10230};
  localparam real KIND_CHIP_RATE[KINDS] = '{1.023e6, 1.023e6, 10.23e6};
  localparam int KIND_BOC[KINDS] = '{0, 2, 0};
  localparam real L1_HZ = 1575.42e6;

  // Register map
  localparam bit [15:0] REG_BUILD = 16'h0004;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam bit [15:0] REG_PORT_STATUS = 16'h010C;
  localparam bit [15:0] REG_DROP_COUNT = 16'h0110;
  localparam bit [15:0] REG_TB_NOW_LO = 16'h0300;
  localparam bit [15:0] REG_TB_NOW_HI = 16'h0304;
  localparam bit [15:0] REG_RING_CTRL = 16'h0400;
  localparam bit [15:0] REG_RING_BASE = 16'h0404;
  localparam bit [15:0] REG_RING_WPTR = 16'h0408;
  localparam bit [15:0] REG_RING_RPTR = 16'h040C;
  localparam bit [15:0] REG_RING_THRESH = 16'h0410;
  localparam bit [15:0] REG_RING_STATUS = 16'h0414;
  localparam bit [15:0] REG_RING_DROPS = 16'h0418;
  localparam bit [15:0] REG_CMD_DATA = 16'h0500;
  localparam bit [15:0] REG_CMD_ISSUE = 16'h0540;
  localparam bit [15:0] REG_ACCEPT_COUNT = 16'h0560;
  localparam bit [15:0] REG_CODE_ADDR = 16'h0700;
  localparam bit [15:0] REG_CODE_DATA = 16'h0704;
  localparam bit [15:0] REG_CH_STATE = 16'h1000;
  localparam bit [15:0] REG_CH_DUMPS = 16'h1008;
  localparam bit [15:0] REG_CH_BLOCK = 16'h100C;
  localparam bit [15:0] REG_CFG = 16'h2000;

  // Interrupt causes that a clean run never raises
  localparam bit [31:0] IRQ_BAD = (32'd1 << IRQ_OVERRUN) | (32'd1 << IRQ_FIFO_OVERFLOW) |
                                  (32'd1 << IRQ_CMD_REJECT) | (32'd1 << IRQ_AXI_ERROR) |
                                  (32'd1 << IRQ_CFG_ERROR) | (32'd1 << IRQ_PORT_DOWN);

  function automatic bit [15:0] port_reg(int p, bit [15:0] reg_addr);
    return reg_addr + 16'(p * 'h40);
  endfunction

  function automatic bit [15:0] ch_reg(int c, bit [15:0] reg_addr);
    return reg_addr + 16'(c * 'h10);
  endfunction

  function automatic bit [15:0] cfg_reg(int c, int offset);
    return REG_CFG + 16'(c * 'h40 + offset);
  endfunction

  // Core clock, cycle count and watchdog
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = 200_000 + 16 * RUN_SAMPLES;
  string           stage = "bring-up";

  always #(CORE_PERIOD / 2.0) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_cycles) begin
      $display("TEST FAILED: cycle watchdog at %0d core cycles during %s", cycle, stage);
      $fatal(1, "watchdog");
    end
  end

  // Verdicts
  int unsigned errors = 0;
  int unsigned max_errors = 40;

  function automatic void fail(string msg);
    errors++;
    $display("[cycle %0d] ERROR: %s", cycle, msg);
    if (errors >= max_errors) begin
      $display("TEST FAILED (%0d errors, stopping)", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check(bit ok, string msg);
    if (!ok) fail(msg);
  endfunction

  function automatic void note(string msg);
    $display("[cycle %0d] %s", cycle, msg);
  endfunction

  // Seeds
  bit [63:0]  seed;
  grd_rng     host_rng;
  grd_rng     mem_rng;
  grd_rng     test_rng;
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

  // Sample ports: new codes on the falling edge, captured on the rising one
  logic [NP-1:0]            smp_clk = '0;
  logic [NP-1:0]            smp_rst_n = '0;
  logic [NP-1:0][RAW_W-1:0] smp_i = '0;
  logic [NP-1:0][RAW_W-1:0] smp_q = '0;
  logic                     time_mark = 1'b0;
  bit                       smp_run = 0;
  bit                       smp_rst_req[NP];
  longint unsigned          smp_edges[NP];

  for (genvar gp = 0; gp < NP; gp++) begin : g_smp
    initial begin : drive
      realtime  due;
      bit [3:0] code_i;
      bit [3:0] code_q;
      smp_rst_req[gp] = 0;
      smp_edges[gp] = 0;
      wait (smp_run);
      due = $realtime + SMP_PERIOD * (0.31 + 0.17 * gp);
      forever begin
        gen.sample(gp, real'(smp_edges[gp]) * SMP_PERIOD * 1.0e-9, code_i, code_q);
        smp_i[gp] = code_i;
        smp_q[gp] = code_q;
        if (due > $realtime) #(due - $realtime);
        smp_clk[gp] = 1'b1;
        smp_rst_n[gp] <= smp_rst_req[gp];
        smp_edges[gp]++;
        #(SMP_PERIOD / 2.0);
        smp_clk[gp] = 1'b0;
        due += SMP_PERIOD;
      end
    end
  end

  `include "bfm/grd_axil_host.svh"
  `include "bfm/grd_axi_mem.svh"

  logic pps;
  logic irq;

  grd_gnss_large dut (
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

  // Channel plan and what each START commanded
  typedef struct {
    int unsigned kind;
    int unsigned port;
    int unsigned slot;
    int unsigned len;
    int unsigned boc_ratio;
    bit          boc_cos;
    int unsigned track;
    int unsigned shift;
  } plan_t;

  plan_t           plan[NC];
  longint unsigned start_target[NC];
  bit [63:0]       start_code[NC];
  bit [47:0]       start_rate[NC];
  grd_sat          sats[KINDS][NP];

  // Dump ring as seen by the host
  longint unsigned ring_rptr = 0;
  int unsigned     ring_records = 0;
  int unsigned     window_dumps[NC];
  longint unsigned last_index[NC];
  int unsigned     seen_records[NC];

  // Backlog behind the write index, per engine, and the first stop seen
  int              max_lag[NE];
  bit              stop_seen[NC];

  function automatic bit [47:0] rate_word(real per_sample);
    return 48'(longint'(per_sample * 281474976710656.0));
  endfunction

  // Epoch count E(n) of channel c by the NCO recursion from its START (loop terms are zero)
  function automatic longint unsigned epoch_at(int c, longint unsigned n);
    bit [127:0] phase;
    if (n < start_target[c]) return 0;
    phase = 128'(start_code[c]) + 128'(start_rate[c]) * 128'(n - start_target[c]);
    return longint'(phase / (128'(plan[c].len) << PHASE_W));
  endfunction

  task automatic read_tb_now(output longint unsigned now);
    bit [31:0] lo;
    bit [31:0] hi;
    rd(REG_TB_NOW_LO, lo);
    rd(REG_TB_NOW_HI, hi);
    now = {hi, lo};
  endtask

  task automatic wait_port_up(int p);
    bit [31:0] status;
    longint unsigned limit;
    limit = cycle + 8000;
    do begin
      rd(port_reg(p, REG_PORT_STATUS), status);
      if (cycle > limit) begin
        fail($sformatf("port %0d not up after 8000 cycles", p));
        return;
      end
    end while (!status[0]);
  endtask

  task automatic load_code(int slot, bit code[]);
    bit [31:0] word;
    wr(REG_CODE_ADDR, 32'(512 * slot));
    for (int w = 0; w < (code.size() + 31) / 32; w++) begin
      word = '0;
      for (int b = 0; b < 32; b++) if (32 * w + b < code.size()) word[b] = code[32*w+b];
      wr(REG_CODE_DATA, word);
    end
  endtask

  // One satellite per kind and port, so every channel's code is present on its port
  task automatic setup_signal();
    for (int k = 0; k < KINDS; k++) begin
      for (int p = 0; p < NP; p++) begin
        real doppler;
        doppler = real'(test_rng.range(-4000, 4000));
        sats[k][p] = gen.add_sat(p, 4 * k + p, KIND_LEN[k], 0.8, doppler, KIND_BOC[k], p % 2);
        sats[k][p].chip_rate = KIND_CHIP_RATE[k] * (1.0 + doppler / L1_HZ);
        load_code(4 * k + p, sats[k][p].code);
      end
    end
    for (int p = 0; p < NP; p++) gen.noise_sigma[p] = 4.0;
  endtask

  // Channel c runs on engine c mod 4; every engine gets every port and every kind
  function automatic plan_t channel_plan(int c);
    plan_t pl;
    pl.kind = (c / 4) % KINDS;
    pl.port = (c / 4) % NP;
    pl.slot = 4 * pl.kind + pl.port;
    pl.len = KIND_LEN[pl.kind];
    pl.boc_ratio = KIND_BOC[pl.kind];
    pl.boc_cos = pl.boc_ratio != 0 && (c / 48) % 2 == 1;
    pl.track = (pl.boc_ratio != 0) ? (c / 12) % 3 : TRACK_CONV;
    pl.shift = c % 4;
    return pl;
  endfunction

  // Shadow: vector control keeps the loop terms at zero, so the code rate stays as commanded
  task automatic write_shadow(int c);
    plan_t pl;
    pl = plan[c];
    wr(cfg_reg(c, 'h00), 32'(pl.track) | (32'(CTRL_VECTOR) << 2) | (32'(pl.boc_ratio) << 4) |
                         (32'(pl.boc_cos) << 9) | (32'(pl.shift) << 10) | (32'(pl.port) << 13));
    wr(cfg_reg(c, 'h04), 32'(pl.slot));
    wr(cfg_reg(c, 'h08), 32'(pl.len));
    wr(cfg_reg(c, 'h0C), 32'd1);
    for (int j = 0; j < TAPS; j++) begin
      int code_ofs;
      int sc_ofs;
      code_ofs = (j - 3) * 128;
      sc_ofs = (pl.track == TRACK_DE) ? (j % 3 - 1) * 64 : 0;
      wr(cfg_reg(c, 'h10 + 4 * j), {4'h0, 12'(sc_ofs), 4'h0, 12'(code_ofs)});
    end
  endtask

  task automatic start_channel(int c, longint unsigned target);
    grd_cmd_words_t words;
    grd_sat sat;
    real doppler;
    bit [47:0] carr_rate;
    bit [63:0] sc_phase;
    bit [1:0] resp;
    sat = sats[plan[c].kind][plan[c].port];
    doppler = sat.carr_freq + 40.0 * real'(c % 5 - 2);
    start_target[c] = target;
    start_rate[c] = rate_word(KIND_CHIP_RATE[plan[c].kind] * (1.0 + doppler / L1_HZ) / GRD_FS_NOMINAL);
    start_code[c] = {16'(test_rng.range(0, int'(plan[c].len) - 1)), 48'(test_rng.next64())};
    carr_rate = 48'(longint'(doppler / GRD_FS_NOMINAL * 281474976710656.0));
    sc_phase = start_code[c] * 64'(plan[c].boc_ratio);
    foreach (words[k]) words[k] = '0;
    words[0] = 32'(OP_START) | (32'(c) << 8);
    {words[3], words[2]} = target;
    {words[5], words[4]} = 64'(carr_rate);
    {words[7], words[6]} = 64'(start_rate[c]);
    {words[9], words[8]} = 64'(48'(start_rate[c] * plan[c].boc_ratio));
    {words[11], words[10]} = 64'(48'(test_rng.next64()));
    {words[13], words[12]} = start_code[c];
    {words[15], words[14]} = sc_phase;
    issue_cmd(words, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("START of channel %0d at %0d answered %0d", c, target, resp));
  endtask

  task automatic setup_ring();
    wr(REG_RING_BASE, RING_BASE);
    wr(REG_RING_CTRL, 32'(RING_LOG2) << 8);
    wr(REG_RING_CTRL, (32'(RING_LOG2) << 8) | 32'h2);
    wr(REG_RING_THRESH, 0);
    wr(REG_RING_CTRL, (32'(RING_LOG2) << 8) | 32'h1);
  endtask

  // Host side of the dump ring: read records from memory, count those inside the window
  task automatic ring_consume(longint unsigned window_end);
    bit [31:0] wptr;
    grd_beat_t beats[DUMP_BEATS];
    grd_dump_rec rec;
    rd(REG_RING_WPTR, wptr);
    while (ring_rptr != 64'(wptr)) begin
      for (int b = 0; b < DUMP_BEATS; b++) begin
        bit [31:0] addr;
        addr = (RING_BASE + 32'(ring_rptr) + 32'(16 * b)) >> 4;
        beats[b] = mem_data.exists(addr) ? mem_data[addr] : '0;
      end
      rec = new();
      rec.unpack(beats);
      ring_records++;
      ring_rptr = (ring_rptr + DUMP_BYTES) & ((64'd1 << RING_LOG2) - 1);
      if (rec.ch >= NC) begin
        fail($sformatf("dump record for channel %0d", rec.ch));
        continue;
      end
      if (rec.index < start_target[rec.ch] || (seen_records[rec.ch] != 0 && rec.index <= last_index[rec.ch]))
        fail($sformatf("channel %0d: record at %0d after %0d (START at %0d)", rec.ch, rec.index,
                       last_index[rec.ch], start_target[rec.ch]));
      check(rec.flags[DFLAG_FIRST] == (seen_records[rec.ch] == 0),
            $sformatf("channel %0d: record %0d at %0d has FIRST %0d", rec.ch, seen_records[rec.ch], rec.index,
                      rec.flags[DFLAG_FIRST]));
      last_index[rec.ch] = rec.index;
      seen_records[rec.ch]++;
      if (rec.index < window_end) window_dumps[rec.ch]++;
    end
    wr(REG_RING_RPTR, 32'(ring_rptr));
  endtask

  // Backlog of every started channel and any stop, as the registers show them
  task automatic sample_status(longint unsigned now);
    bit [31:0] state;
    bit [31:0] block;
    for (int c = 0; c < NC; c++) begin
      int lag;
      if (now < start_target[c] + 4 * BLOCK_SAMPLES) continue;
      rd(ch_reg(c, REG_CH_BLOCK), block);
      lag = int'(longint'(now >> 8) - longint'(block));
      if (lag > max_lag[c % NE]) max_lag[c % NE] = lag;
      rd(ch_reg(c, REG_CH_STATE), state);
      if (!state[0] && !stop_seen[c]) begin
        stop_seen[c] = 1;
        fail($sformatf("channel %0d stopped near T = %0d: CH_STATE 0x%h (reason %0d, OVERRUN %0d)", c, now,
                       state, state[3:1], state[10]));
      end
    end
  endtask

  initial begin
    real             wall_begin;
    real             wall_setup;
    real             wall_window_start;
    real             wall_window_end;
    real             wall_end;
    longint unsigned cycle_window_start;
    longint unsigned cycle_window_end;
    longint unsigned now;
    longint unsigned base;
    longint unsigned window_end;
    bit [31:0]       value;
    int unsigned     polls;
    int unsigned     dumps_total;

    #1;
    wall_begin = grd_wall_seconds();
    host_max_skew = 0;
    host_max_resp_wait = 0;
    mem_ready_pct = 100;
    mem_b_lat_min = 1;
    mem_b_lat_max = 2;
    foreach (max_lag[e]) max_lag[e] = 0;
    foreach (stop_seen[c]) stop_seen[c] = 0;
    foreach (window_dumps[c]) begin
      window_dumps[c] = 0;
      seen_records[c] = 0;
      last_index[c] = 0;
      start_target[c] = 0;
    end
    note($sformatf("large-build throughput run: %0d ms, %0d samples per port, seed %0d", RUN_MS, RUN_SAMPLES,
                   seed));

    // Core and sample domains out of reset, every port up
    smp_run = 1;
    repeat (20) @(posedge clk);
    for (int p = 0; p < NP; p++) smp_rst_req[p] = 1;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    rd(REG_BUILD, value);
    check(value[3:0] == NP && value[11:4] == NC && value[15:12] == NE,
          $sformatf("BUILD 0x%h is not the large build", value));
    for (int p = 0; p < NP; p++) wait_port_up(p);

    // Codes, shadows and the ring
    stage = "setup";
    setup_signal();
    for (int c = 0; c < NC; c++) begin
      plan[c] = channel_plan(c);
      write_shadow(c);
    end
    setup_ring();
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_PORT_STATUS), 32'h6);
    wr(REG_IRQ_STATUS, 32'h3FFF);

    // Every START lands in one block, so all 96 channels become eligible together
    read_tb_now(now);
    base = ((now + START_LEAD) >> 8) << 8;
    window_end = base + RUN_SAMPLES;
    for (int c = 0; c < NC; c++) start_channel(c, base + 64'(4 * ((37 * c) % 64)));
    read_tb_now(now);
    check(now < base, $sformatf("STARTs took until T = %0d, past the first target %0d", now, base));
    wall_setup = grd_wall_seconds();
    note($sformatf("setup done at T = %0d; channels start in block %0d, window ends at %0d", now, base >> 8,
                   window_end));

    // The window: host drains the ring and watches backlog and state
    stage = "run";
    polls = 0;
    cycle_window_start = 0;
    wall_window_start = 0.0;
    cycle_window_end = 0;
    wall_window_end = 0.0;
    do begin
      repeat (POLL_CYCLES) @(posedge clk);
      ring_consume(window_end);
      read_tb_now(now);
      if (cycle_window_start == 0 && now >= base) begin
        cycle_window_start = cycle;
        wall_window_start = grd_wall_seconds();
      end
      if (cycle_window_end == 0 && now >= window_end) begin
        cycle_window_end = cycle;
        wall_window_end = grd_wall_seconds();
      end
      polls++;
      if (polls % STATUS_EVERY == 0) sample_status(now);
    end while (now < window_end + TAIL_SAMPLES);

    // Records of every dump before the window end have had time to land
    stage = "checks";
    repeat (2 * POLL_CYCLES) @(posedge clk);
    ring_consume(window_end);
    read_tb_now(now);
    sample_status(now);

    // Channel state, progress and dump counts
    dumps_total = 0;
    for (int c = 0; c < NC; c++) begin
      bit [31:0] state;
      bit [31:0] block_before;
      bit [31:0] block_after;
      bit [31:0] dumps;
      longint unsigned low;
      longint unsigned high;
      longint unsigned expected;
      rd(ch_reg(c, REG_CH_STATE), state);
      check(state[0] && state[3:1] == STOP_NONE && !state[10],
            $sformatf("channel %0d: CH_STATE 0x%h (running %0d, stop reason %0d, OVERRUN %0d)", c, state,
                      state[0], state[3:1], state[10]));
      rd(ch_reg(c, REG_CH_BLOCK), block_before);
      rd(ch_reg(c, REG_CH_DUMPS), dumps);
      rd(ch_reg(c, REG_CH_BLOCK), block_after);
      check(256 * 64'(block_before) >= window_end,
            $sformatf("channel %0d: next block %0d, the window ends in block %0d", c, block_before,
                      (window_end - 1) >> 8));
      low = epoch_at(c, 256 * 64'(block_before) - 1);
      high = epoch_at(c, 256 * 64'(block_after) - 1);
      check(64'(dumps) + 1 >= low && 64'(dumps) <= high + 1,
            $sformatf("channel %0d: CH_DUMPS %0d with next block %0d..%0d, predicted %0d..%0d", c, dumps,
                      block_before, block_after, low, high));
      expected = epoch_at(c, window_end - 1);
      check(64'(window_dumps[c]) + 1 >= expected && 64'(window_dumps[c]) <= expected + 1,
            $sformatf("channel %0d (length %0d): %0d ring records in [%0d, %0d), predicted %0d", c, plan[c].len,
                      window_dumps[c], start_target[c], window_end, expected));
      dumps_total += window_dumps[c];
    end

    // Ring, ports, commands and interrupts
    rd(REG_RING_DROPS, value);
    check(value == 0, $sformatf("RING_DROPS %0d", value));
    rd(REG_RING_STATUS, value);
    check(value[1:0] == 0, $sformatf("RING_STATUS 0x%h", value));
    rd(REG_ACCEPT_COUNT, value);
    check(value == NC, $sformatf("ACCEPT_COUNT %0d, %0d STARTs issued", value, NC));
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_PORT_STATUS), value);
      check(value[2:0] == 3'b001, $sformatf("port %0d: PORT_STATUS 0x%h", p, value));
      rd(port_reg(p, REG_DROP_COUNT), value);
      check(value == 0, $sformatf("port %0d: DROP_COUNT %0d", p, value));
    end
    rd(REG_IRQ_STATUS, value);
    check(!value[IRQ_OVERRUN], $sformatf("IRQ_STATUS 0x%h has OVERRUN", value));
    check((value & IRQ_BAD) == 0, $sformatf("IRQ_STATUS 0x%h has an error cause", value));

    // Report
    wall_end = grd_wall_seconds();
    note($sformatf("%0d dump records read, %0d inside the window", ring_records, dumps_total));
    for (int e = 0; e < NE; e++)
      note($sformatf("engine %0d: largest backlog seen %0d blocks behind the write index", e, max_lag[e]));
    note("engine load: not observable, the register map has no engine busy or pass counter");
    if (cycle_window_end > cycle_window_start && cycle_window_start != 0)
      note($sformatf("wall clock: setup %0.1f s, %0d ms window %0.1f s (%0d core cycles, %0.0f cycles/s), total %0.1f s",
                     wall_setup - wall_begin, RUN_MS, wall_window_end - wall_window_start,
                     cycle_window_end - cycle_window_start,
                     real'(cycle_window_end - cycle_window_start) / (wall_window_end - wall_window_start),
                     wall_end - wall_begin));
    if (errors == 0) begin
      $display("TEST PASSED (%0d core cycles)", cycle);
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "test failed");
    end
  end
endmodule
