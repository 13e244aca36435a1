// Large-build throughput with the loop engine closing all 96 channels at the shortest integration
module tb_perf_loop;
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
  localparam int RUN_MS = `PERF_RUN_MS;
  localparam longint unsigned RUN_SAMPLES = 64'(RUN_MS) * SAMPLES_PER_MS;
  localparam longint unsigned START_LEAD = 4096;
  localparam longint unsigned TAIL_SAMPLES = 5 * BLOCK_SAMPLES;
  localparam int POLL_CYCLES = 4096;

  // Budgets of the architecture: the worst wait for a pass and the buffer slack behind it
  localparam real WAIT_BUDGET = 3620.0;
  localparam real BUFFER_SLACK = 9384.0;

  // Four satellites per port on 256-chip codes at 0.46 to 0.48 chips per sample, so that every
  // integration is one epoch of 532 to 556 samples, just above the 512-sample minimum
  localparam int SATS = 4;
  localparam int LEN = 256;
  localparam bit [31:0] RING_BASE = 32'h8000_0000;
  localparam int RING_LOG2 = 18;
  localparam int DUMP_BYTES = 16 * DUMP_BEATS;

  localparam bit [15:0] REG_BUILD = 16'h0004;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam bit [15:0] REG_PORT_STATUS = 16'h010C;
  localparam bit [15:0] REG_DROP_COUNT = 16'h0110;
  localparam bit [15:0] REG_TB_NOW_LO = 16'h0300;
  localparam bit [15:0] REG_TB_NOW_HI = 16'h0304;
  localparam bit [15:0] REG_TB_CTRL = 16'h0308;
  localparam bit [15:0] REG_RING_CTRL = 16'h0400;
  localparam bit [15:0] REG_RING_BASE = 16'h0404;
  localparam bit [15:0] REG_RING_WPTR = 16'h0408;
  localparam bit [15:0] REG_RING_RPTR = 16'h040C;
  localparam bit [15:0] REG_RING_THRESH = 16'h0410;
  localparam bit [15:0] REG_RING_STATUS = 16'h0414;
  localparam bit [15:0] REG_RING_DROPS = 16'h0418;
  localparam bit [15:0] REG_CMD_DATA = 16'h0500;
  localparam bit [15:0] REG_CMD_ISSUE = 16'h0540;
  localparam bit [15:0] REG_CODE_ADDR = 16'h0700;
  localparam bit [15:0] REG_CODE_DATA = 16'h0704;
  localparam bit [15:0] REG_LOOP_PROFILE = 16'h0800;
  localparam bit [15:0] REG_CH_STATE = 16'h1000;
  localparam bit [15:0] REG_CH_BLOCK = 16'h100C;
  localparam bit [15:0] REG_CFG = 16'h2000;

  localparam bit [31:0] IRQ_BAD = (32'd1 << IRQ_OVERRUN) | (32'd1 << IRQ_FIFO_OVERFLOW) |
                                  (32'd1 << IRQ_CMD_REJECT) | (32'd1 << IRQ_AXI_ERROR) |
                                  (32'd1 << IRQ_CFG_ERROR) | (32'd1 << IRQ_PORT_DOWN);

  `include "grd_loop_design.svh"

  // Same aiding ratio as the small-build loop tests: 41,943 / 2^24 chips per carrier cycle
  localparam int AID_CODE = 41943;
  localparam int AID_SHIFT = 8;
  localparam real AID_RATIO = 41943.0 / 16777216.0;
  localparam real TWO_48 = 281474976710656.0;

  function automatic bit [15:0] port_reg(int p, bit [15:0] reg_addr);
    return reg_addr + 16'(p * 'h40);
  endfunction

  function automatic bit [15:0] ch_reg(int c, bit [15:0] reg_addr);
    return reg_addr + 16'(c * 'h10);
  endfunction

  function automatic bit [15:0] cfg_reg(int c, int offset);
    return REG_CFG + 16'(c * 'h40 + offset);
  endfunction

  // Clock, watchdog and verdicts
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = 200_000 + 16 * RUN_SAMPLES;
  string           stage = "bring-up";
  int unsigned     errors = 0;

  always #(CORE_PERIOD / 2.0) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_cycles) begin
      $display("TEST FAILED: cycle watchdog at %0d core cycles during %s", cycle, stage);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    $display("[cycle %0d] ERROR: %s", cycle, msg);
    if (errors >= 40) begin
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

  bit         [63:0] seed;
  grd_rng            host_rng;
  grd_rng            mem_rng;
  grd_rng            test_rng;
  grd_sig_gen        gen;

  initial begin
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    seed = 64'(value);
    host_rng = new(seed ^ 64'h1111);
    mem_rng = new(seed ^ 64'h2222);
    test_rng = new(seed ^ 64'h3333);
    gen = new(seed ^ 64'h4444, NP);
  end

  // Sample ports; edge k of a port carries the signal at time k T, and every edge's time is kept
  logic            [NP-1:0]            smp_clk = '0;
  logic            [NP-1:0]            smp_rst_n = '0;
  logic            [NP-1:0][RAW_W-1:0] smp_i = '0;
  logic            [NP-1:0][RAW_W-1:0] smp_q = '0;
  logic                                time_mark = 1'b0;
  bit                                  smp_run = 0;
  bit                                  smp_rst_req      [NP];
  longint unsigned                     smp_edges        [NP];
  realtime                             edge_time        [NP] [$];

  for (genvar gp = 0; gp < NP; gp++) begin : g_smp
    initial begin : drive
      realtime due;
      bit [3:0] code_i;
      bit [3:0] code_q;
      smp_rst_req[gp] = 0;
      smp_edges[gp]   = 0;
      wait (smp_run);
      due = $realtime + SMP_PERIOD * (0.31 + 0.17 * gp);
      forever begin
        gen.sample(gp, real'(smp_edges[gp]) * SMP_PERIOD * 1.0e-9, code_i, code_q);
        smp_i[gp] = code_i;
        smp_q[gp] = code_q;
        if (due > $realtime) #(due - $realtime);
        smp_clk[gp] = 1'b1;
        smp_rst_n[gp] <= smp_rst_req[gp];
        edge_time[gp].push_back($realtime);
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

  // Satellites, channel plan and index mapping
  grd_sat                 sats             [NP] [SATS];
  real                    sat_rho          [NP] [SATS];
  int                     chan_port        [NC];
  int                     chan_sat         [NC];
  longint unsigned        start_target     [NC];
  bit              [47:0] start_carr       [NC];
  // Edge count minus write index of each port: sample index n was captured at edge n + offset
  longint                 index_offset     [NP];

  // Host view of the ring and what the records showed
  longint unsigned        ring_rptr = 0;
  int unsigned            ring_records = 0;
  int unsigned            window_dumps     [NC];
  int unsigned            seen             [NC];
  longint unsigned        last_index       [NC];
  bit              [31:0] last_epoch       [NC];
  grd_dump_rec            last_rec         [NC];

  task automatic read_tb_now(output longint unsigned now);
    bit [31:0] lo;
    bit [31:0] hi;
    rd(REG_TB_NOW_LO, lo);
    rd(REG_TB_NOW_HI, hi);
    now = {hi, lo};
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

  // Index offset of each port: its write index read with the edge count unchanged across the read
  task automatic map_indexes();
    for (int p = 0; p < NP; p++) begin
      longint unsigned edges_before;
      longint unsigned now;
      wr(REG_TB_CTRL, 32'(p));
      do begin
        edges_before = smp_edges[p];
        read_tb_now(now);
      end while (smp_edges[p] != edges_before);
      index_offset[p] = longint'(edges_before) - longint'(now);
    end
    wr(REG_TB_CTRL, 32'h0);
  endtask

  function automatic real index_time(int p, longint unsigned n);
    return real'(longint'(n) + index_offset[p]) * SMP_PERIOD * 1.0e-9;
  endfunction

  function automatic bit [15:0] loop_reg(int k, int w);
    return REG_LOOP_PROFILE + 16'(k * 'h40 + 4 * w);
  endfunction

  task automatic setup_signal();
    for (int p = 0; p < NP; p++) begin
      gen.noise_sigma[p] = 1.5;
      for (int s = 0; s < SATS; s++) begin
        grd_sat sat;
        sat_rho[p][s] = 0.46 + 0.006 * s + 0.001 * p;
        sat = gen.add_sat(p, SATS * p + s, LEN, 2.0, real'(test_rng.range(-3000, 3000)), 0, 0);
        sat.chip_rate = sat_rho[p][s] * GRD_FS_NOMINAL;
        sat.code_per_cycle = AID_RATIO;
        sats[p][s] = sat;
        load_code(SATS * p + s, sat.code);
      end
    end
  endtask

  // Every channel in scalar control with the FLL pull-in, code early and late at +-0.5 chip
  task automatic write_channel(int c);
    bit [31:0] loop0;
    chan_port[c] = (c / NE) % NP;
    chan_sat[c] = (c / (NE * NP)) % SATS;
    loop0 = 32'h0 | (32'd1 << 3);
    wr(cfg_reg(c, 'h00), 32'(TRACK_CONV) | (32'(CTRL_SCALAR) << 2) | (32'(chan_port[c]) << 13));
    wr(cfg_reg(c, 'h04), 32'(SATS * chan_port[c] + chan_sat[c]));
    wr(cfg_reg(c, 'h08), 32'(LEN));
    wr(cfg_reg(c, 'h0C), 32'd1);
    for (int j = 0; j < TAPS; j++) begin
      int ofs;
      ofs = (j == 1) ? 128 : (j == 2) ? -128 : (j - 3) * 64;
      wr(cfg_reg(c, 'h10 + 4 * j), {20'h0, 12'(ofs)});
    end
    wr(cfg_reg(c, 'h30), loop0);
    wr(cfg_reg(c, 'h34), 32'(AID_CODE) | (32'(AID_SHIFT) << 16));
  endtask

  // START near the satellite: carrier within 150 Hz, code phase from the index mapping
  task automatic start_channel(int c, longint unsigned target);
    grd_cmd_words_t words;
    grd_sat sat;
    real f_cmd;
    real t;
    real code;
    longint chip;
    bit [47:0] code_rate;
    bit [1:0] resp;
    sat = sats[chan_port[c]][chan_sat[c]];
    t = index_time(chan_port[c], target);
    f_cmd = sat.carr_freq + real'(test_rng.range(-150, 150));
    start_target[c] = target;
    start_carr[c] = 48'(longint'(f_cmd / GRD_FS_NOMINAL * TWO_48));
    code_rate = 48'(longint'((sat_rho[chan_port[c]][chan_sat[c]] + AID_RATIO * f_cmd / GRD_FS_NOMINAL) * TWO_48));
    code = sat.code_phase0 + sat.chip_rate * t + sat.code_per_cycle * sat.doppler_cycles(t);
    code = code - real'(LEN) * $floor(code / real'(LEN));
    chip = longint'($floor(code));
    if (chip >= LEN) chip = 0;
    foreach (words[k]) words[k] = '0;
    words[0] = 32'(OP_START) | (32'(c) << 8);
    {words[3], words[2]} = target;
    {words[5], words[4]} = 64'(start_carr[c]);
    {words[7], words[6]} = 64'(code_rate);
    {words[11], words[10]} = 64'(48'(test_rng.next64()));
    {words[13], words[12]} = {16'(chip), 48'(longint'((code - real'(chip)) * TWO_48))};
    issue_cmd(words, resp);
    check(resp == AXI_RESP_OKAY, $sformatf(
          "START of channel %0d at %0d answered %0d", c, target, resp));
  endtask

  task automatic setup_ring();
    wr(REG_RING_BASE, RING_BASE);
    wr(REG_RING_CTRL, 32'(RING_LOG2) << 8);
    wr(REG_RING_CTRL, (32'(RING_LOG2) << 8) | 32'h2);
    wr(REG_RING_THRESH, 0);
    wr(REG_RING_CTRL, (32'(RING_LOG2) << 8) | 32'h1);
  endtask

  // Records: in index order, one epoch apart, FIRST only on the first, counted inside the window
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
      check(!rec.reserved_set, $sformatf(
            "channel %0d: record at %0d has reserved bits set", rec.ch, rec.index));
      if (seen[rec.ch] != 0)
        check(rec.index > last_index[rec.ch] && rec.epoch == last_epoch[rec.ch] + 1, $sformatf(
              "channel %0d: record at %0d epoch %0d after %0d epoch %0d",
              rec.ch,
              rec.index,
              rec.epoch,
              last_index[rec.ch],
              last_epoch[rec.ch]
              ));
      check(rec.flags[DFLAG_FIRST] == (seen[rec.ch] == 0), $sformatf(
            "channel %0d: record %0d at %0d has FIRST %0d",
            rec.ch,
            seen[rec.ch],
            rec.index,
            rec.flags[DFLAG_FIRST]
            ));
      last_index[rec.ch] = rec.index;
      last_epoch[rec.ch] = rec.epoch;
      last_rec[rec.ch]   = rec;
      seen[rec.ch]++;
      if (rec.index < window_end) window_dumps[rec.ch]++;
    end
    wr(REG_RING_RPTR, 32'(ring_rptr));
  endtask

  // Wait of every pass from the moment its block was complete (the edge of its last sample)
  task automatic pass_waits(longint unsigned window_end, output real worst, output real mean,
                            output int count);
    int worst_ch;
    longint unsigned worst_block;
    int over_budget;
    int histogram[5];
    worst = -1.0e9;
    mean = 0.0;
    count = 0;
    over_budget = 0;
    foreach (histogram[k]) histogram[k] = 0;
    foreach (grd_probe_pkg::passes[k]) begin
      grd_probe_pkg::grd_pass_event_t ev;
      int p;
      longint edge_no;
      real wait_cycles;
      ev = grd_probe_pkg::passes[k];
      if (ev.ch >= NC) continue;
      p = chan_port[ev.ch];
      edge_no = longint'(256 * (ev.block + 1) - 1) + index_offset[p];
      if (edge_no < 0 || edge_no >= edge_time[p].size() || 256 * (ev.block + 1) > window_end)
        continue;
      wait_cycles = (ev.t - edge_time[p][edge_no]) / CORE_PERIOD;
      count++;
      mean += wait_cycles;
      if (wait_cycles > worst) begin
        worst = wait_cycles;
        worst_ch = ev.ch;
        worst_block = ev.block;
      end
      if (wait_cycles > WAIT_BUDGET) over_budget++;
      histogram[(wait_cycles < 500) ? 0 : (wait_cycles < 1000) ? 1 : (wait_cycles < 2000) ? 2 : (wait_cycles < WAIT_BUDGET) ? 3 : 4]++;
    end
    if (count > 0) mean /= real'(count);
    note($sformatf(
         "pass waits over %0d passes: under 500 cycles %0d, to 1,000 %0d, to 2,000 %0d, to 3,620 %0d, beyond %0d",
         count,
         histogram[0],
         histogram[1],
         histogram[2],
         histogram[3],
         histogram[4]
         ));
    if (count > 0)
      note($sformatf(
           "worst wait for a pass %0.0f cycles (channel %0d, block %0d), mean %0.0f; budget %0.0f, buffer slack %0.0f",
           worst,
           worst_ch,
           worst_block,
           mean,
           WAIT_BUDGET,
           BUFFER_SLACK
           ));
    if (over_budget > 0)
      note($sformatf(
           "%0d passes waited longer than the budget of %0.0f cycles", over_budget, WAIT_BUDGET));
  endtask

  initial begin
    real wall_begin;
    longint unsigned now;
    longint unsigned base;
    longint unsigned window_end;
    bit [31:0] value;
    bit [31:0] words[LOOP_PROFILE_WORDS];
    loop_design_t d;
    real worst_wait;
    real mean_wait;
    int passes;
    int locked;
    int closed;

    #1;
    wall_begin = grd_wall_seconds();
    host_max_skew = 0;
    host_max_resp_wait = 0;
    mem_ready_pct = 100;
    mem_b_lat_min = 1;
    mem_b_lat_max = 2;
    foreach (window_dumps[c]) begin
      window_dumps[c] = 0;
      seen[c] = 0;
      last_index[c] = 0;
      last_epoch[c] = 0;
    end
    note($sformatf(
         "large-build closed-loop throughput run: %0d ms, %0d samples per port, seed %0d",
         RUN_MS,
         RUN_SAMPLES,
         seed
         ));

    smp_run = 1;
    repeat (20) @(posedge clk);
    for (int p = 0; p < NP; p++) smp_rst_req[p] = 1;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    rd(REG_BUILD, value);
    check(value[3:0] == NP && value[11:4] == NC && value[15:12] == NE, $sformatf(
          "BUILD 0x%h is not the large build", value));
    do begin
      bit up;
      up = 1;
      for (int p = 0; p < NP; p++) begin
        rd(port_reg(p, REG_PORT_STATUS), value);
        up &= value[0];
      end
      if (up) break;
    end while (cycle < 20_000);

    // Codes, profile 0, shadows and the ring
    stage = "setup";
    setup_signal();
    // The other three satellites of a port dominate the noise (about 69 dB-Hz, e_f about 1,850
    // units of noise per update), so the FLL hands over on 8 updates within three sigma
    d = default_design(real'(LEN) / 0.47, GRD_FS_NOMINAL);
    d.fll_thr = 5500;
    d.fll_count = 8;
    design_profile(d, real'(LEN) / 0.47, GRD_FS_NOMINAL, words);
    for (int w = 0; w < LOOP_PROFILE_WORDS; w++) wr(loop_reg(0, w), words[w]);
    for (int c = 0; c < NC; c++) write_channel(c);
    setup_ring();
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_PORT_STATUS), 32'h6);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    map_indexes();

    // Every START in one block, so that all 96 channels become eligible together
    read_tb_now(now);
    base = ((now + START_LEAD) >> 8) << 8;
    window_end = base + RUN_SAMPLES;
    for (int c = 0; c < NC; c++) start_channel(c, base + 64'(4 * ((37 * c) % 64)));
    read_tb_now(now);
    check(now < base, $sformatf("STARTs took until T = %0d, past the first target %0d", now, base));
    note($sformatf(
         "setup done at T = %0d; channels start in block %0d, window ends at %0d",
         now,
         base >> 8,
         window_end
         ));

    stage = "run";
    do begin
      repeat (POLL_CYCLES) @(posedge clk);
      ring_consume(window_end);
      read_tb_now(now);
    end while (now < window_end + TAIL_SAMPLES);
    stage = "checks";
    repeat (2 * POLL_CYCLES) @(posedge clk);
    ring_consume(window_end);

    // Channels running, dump counts, loops closed
    locked = 0;
    closed = 0;
    for (int c = 0; c < NC; c++) begin
      real expected;
      rd(ch_reg(c, REG_CH_STATE), value);
      check(value[0] && value[3:1] == STOP_NONE && !value[10], $sformatf(
            "channel %0d: CH_STATE 0x%h (running %0d, stop reason %0d, OVERRUN %0d)",
            c,
            value,
            value[0],
            value[3:1],
            value[10]
            ));
      expected = real'(window_end - start_target[c]) * sat_rho[chan_port[c]][chan_sat[c]] / real'(LEN);
      check(real'(window_dumps[c]) > expected - 3.0 && real'(window_dumps[c]) < expected + 3.0,
            $sformatf(
            "channel %0d: %0d records in the window, about %0.1f expected",
            c,
            window_dumps[c],
            expected
            ));
      if (seen[c] != 0) begin
        if (last_rec[c].carr_rate != start_carr[c]) closed++;
        if (last_rec[c].loop_word0[12]) locked++;
      end
    end
    note($sformatf(
         "%0d of %0d channels run a carrier rate other than the commanded one; %0d report frequency lock",
         closed,
         NC,
         locked
         ));
    check(closed >= NC * 9 / 10, $sformatf(
          "only %0d channels show a loop term in their carrier rate", closed));

    // Loop engine inside the top
    check(grd_probe_pkg::second_dump == 0, $sformatf(
          "%0d dumps entered the loop engine with one of their channel still in it",
          grd_probe_pkg::second_dump
          ));
    check(grd_probe_pkg::stray_updates == 0, $sformatf(
          "%0d updates for channels without a dump", grd_probe_pkg::stray_updates));
    check(grd_probe_pkg::shortest_gap >= LOOP_DUMP_INTERVAL * CORE_PERIOD - 0.01, $sformatf(
          "dumps taken %0.0f cycles apart", grd_probe_pkg::shortest_gap / CORE_PERIOD));
    note($sformatf(
         "loop engine: %0d dumps, %0d updates, worst update %0.0f cycles after its dump",
         grd_probe_pkg::dumps,
         grd_probe_pkg::updates,
         grd_probe_pkg::worst_update / CORE_PERIOD
         ));

    // Pass waits against the budget; an overrun is the failure
    pass_waits(window_end, worst_wait, mean_wait, passes);
    check(passes > NC * 100, $sformatf("testbench: only %0d passes measured", passes));
    check(worst_wait < BUFFER_SLACK, $sformatf(
          "worst wait for a pass %0.0f cycles reaches the buffer slack", worst_wait));

    rd(REG_RING_DROPS, value);
    check(value == 0, $sformatf("RING_DROPS %0d", value));
    rd(REG_RING_STATUS, value);
    check(value[1:0] == 0, $sformatf("RING_STATUS 0x%h", value));
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_DROP_COUNT), value);
      check(value == 0, $sformatf("port %0d: DROP_COUNT %0d", p, value));
    end
    rd(REG_IRQ_STATUS, value);
    check((value & IRQ_BAD) == 0, $sformatf("IRQ_STATUS 0x%h has an error cause", value));
    note($sformatf(
         "%0d dump records read; wall clock %0.1f s", ring_records, grd_wall_seconds() - wall_begin
         ));
    if (errors == 0) begin
      $display("TEST PASSED (%0d core cycles)", cycle);
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "test failed");
    end
  end
endmodule
