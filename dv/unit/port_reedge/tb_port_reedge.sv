// Testbench of sample resets that meet a port's come-up edge, on grd_frontend
//
// Each case puts a sample reset, or the core reset with every sample reset,
// close to the edge of a sample that can bring a port up, at phases that walk
// against the core clock and with sample clocks up to 6% fast. Expected
// behaviour comes from the port and reset rules alone: the testbench logs the
// codes of every edge and checks which of them are written, with a few cycles
// for the synchronizers. +CASE selects come_up_reset, one_edge, core_reset or
// full_reset, and GRD_REEDGE_LARGE selects the large build.
module tb_port_reedge;
  import grd_pkg::*;

`ifdef GRD_REEDGE_LARGE
  localparam int NP = LARGE_PORTS;
  localparam int NE = LARGE_ENGINES;
`else
  localparam int NP = SMALL_PORTS;
  localparam int NE = SMALL_ENGINES;
`endif
  localparam real CORE_PERIOD = 2.5;
  localparam real SMP_PERIOD = 1.0e9 / 32.736e6;
  localparam int TRIALS = 96;

  // Two synchronizer stages, the port down and the buffer, with margin
  localparam int RESET_SEEN = 12;

  // A restart mark crosses the FIFO and the pipeline in a few samples
  localparam int UP_SEEN = 200;

  // Samples compared after each release
  localparam int FIRST_SAMPLES = 8;

  // Captures dropped after a core reset while the FIFO's reset handshake ends
  localparam int CORE_RESET_DROPS = 12;

  // A full FIFO of 16 entries is discarded one entry per slot of four cycles
  // while the core sees the reset. The cycle in which an up port is lost takes
  // no entry, so 65 cycles cover every slot alignment.
  localparam int FIFO_DEPTH = 16;
  localparam int FULL_RESET_SEEN = 65;
  localparam int FIFO_DEPTH_W = $clog2(FIFO_DEPTH);

  logic                                                        clk = 1'b0;
  logic                                                        rst_n;
  logic         [       NP-1:0]                                smp_clk = '0;
  logic         [       NP-1:0]                                smp_rst_n = '0;
  logic         [       NP-1:0][    RAW_W-1:0]                 smp_i = '0;
  logic         [       NP-1:0][    RAW_W-1:0]                 smp_q = '0;
  port_cfg_t    [       NP-1:0]                                port_cfg;
  tb_cfg_t                                                     tb_cfg;
  port_status_t [       NP-1:0]                                port_status;
  logic         [       NP-1:0][HIST_BINS-1:0][HIST_CNT_W-1:0] hist;
  tb_status_t                                                  tb_status;
  logic                                                        pps;
  logic         [       NP-1:0][SMP_IDX_W-1:0]                 wr_index;
  logic         [       NP-1:0]                                port_up;
  logic         [       NP-1:0]                                port_down;
  logic                                                        tic;
  logic         [SMP_IDX_W-1:0]                                tic_index;
  logic         [       NP-1:0]                                evt_overflow;
  logic                                                        evt_mark;
  logic         [    ENG_W-1:0]                                slot;
  sbuf_rd_req_t [       NE-1:0]                                sbuf_req;
  sbuf_rd_rsp_t [       NE-1:0]                                sbuf_rsp;
  logic                                                        acq_valid;
  logic         [   PORT_W-1:0]                                acq_port;
  smp_t                                                        acq_smp;
  logic         [SMP_IDX_W-1:0]                                acq_index;
  reg_rsp_t                                                    arr_reg_rsp;
  logic         [       NP-1:0]                                arr_commit;
  logic         [       NP-1:0][SMP_IDX_W-1:0]                 arr_commit_index;
  logic                                                        irq_array_down;
  logic                                                        irq_array_limit;

  always #(CORE_PERIOD / 2.0) clk = ~clk;

  grd_frontend #(
      .NUM_PORTS  (NP),
      .NUM_ENGINES(NE)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_smp_clk         (smp_clk),
      .i_smp_rst_n       (smp_rst_n),
      .i_smp_i           (smp_i),
      .i_smp_q           (smp_q),
      .i_time_mark       (1'b0),
      .i_port_cfg        (port_cfg),
      .i_tb_cfg          (tb_cfg),
      .o_port_status     (port_status),
      .o_hist            (hist),
      .o_tb_status       (tb_status),
      .o_pps             (pps),
      .o_wr_index        (wr_index),
      .o_port_up         (port_up),
      .o_port_down       (port_down),
      .o_tic             (tic),
      .o_tic_index       (tic_index),
      .o_evt_overflow    (evt_overflow),
      .o_evt_mark        (evt_mark),
      .o_slot            (slot),
      .i_sbuf_req        (sbuf_req),
      .o_sbuf_rsp        (sbuf_rsp),
      .o_acq_smp_valid   (acq_valid),
      .o_acq_smp_port    (acq_port),
      .o_acq_smp         (acq_smp),
      .o_acq_smp_index   (acq_index),
      .i_arr_reg_req     ('0),
      .o_arr_reg_rsp     (arr_reg_rsp),
      .o_arr_commit      (arr_commit),
      .o_arr_commit_index(arr_commit_index),
      .o_irq_array_down  (irq_array_down),
      .o_irq_array_limit (irq_array_limit)
  );

  assign sbuf_req = '0;

  // Sample clocks
  // A port whose reset follows its request takes it on each edge, as a reset
  // synchronous to the sample clock does. Otherwise the case drives the reset
  // itself at an offset after an edge. Each edge's codes are logged, with
  // whether the sample domain was out of reset at that edge.
  typedef struct {
    logic [RAW_W-1:0] i;
    logic [RAW_W-1:0] q;
    bit               taken;
  } edge_t;

  bit              smp_run   [NP];
  bit              follow_req[NP];
  bit              rst_req   [NP];
  real             smp_phase [NP];
  real             smp_period[NP];
  longint unsigned edges     [NP];
  realtime         edge_at   [NP];
  edge_t           edge_log  [NP] [$];

  for (genvar p = 0; p < NP; p++) begin : g_smp
    initial begin
      edge_t entry;
      forever begin
        wait (smp_run[p]);
        #(smp_period[p] * smp_phase[p]);
        while (smp_run[p]) begin
          smp_i[p] = RAW_W'($urandom);
          smp_q[p] = RAW_W'($urandom);
          #(smp_period[p] / 2.0);
          smp_clk[p] = 1'b1;
          entry.i = smp_i[p];
          entry.q = smp_q[p];
          entry.taken = smp_rst_n[p] === 1'b1;
          edge_log[p].push_back(entry);
          edges[p]++;
          edge_at[p] = $realtime;
          if (follow_req[p]) smp_rst_n[p] <= rst_req[p];
          #(smp_period[p] / 2.0);
          smp_clk[p] = 1'b0;
        end
      end
    end
  end

  // Written samples and port downs of each port
  smp_t                     written      [NP] [$];
  longint unsigned          down_events  [NP];
  longint unsigned          last_down_at [NP];
  longint unsigned          up_rise_at   [NP];
  longint unsigned          up_rises     [NP];
  longint unsigned          cycle = 0;
  logic            [NP-1:0] up_prev = '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n === 1'b1) begin
      if (acq_valid && 32'(acq_port) < NP) written[acq_port].push_back(acq_smp);
      for (int p = 0; p < NP; p++) begin
        if (port_down[p]) begin
          down_events[p]++;
          last_down_at[p] = cycle;
        end
        if (port_up[p] && !up_prev[p]) begin
          up_rise_at[p] = cycle;
          up_rises[p]++;
        end
      end
      up_prev <= port_up;
    end else begin
      up_prev <= '0;
    end
  end

  // Errors by kind
  typedef enum int {
    ERR_RESET,
    ERR_NOT_UP,
    ERR_FIRST,
    ERR_DOWN,
    ERR_DROP,
    ERR_UPS,
    ERR_CASE
  } err_kind_e;

  int errors = 0;
  int kind_errors[ERR_CASE+1];

  function automatic void error(err_kind_e kind, string text);
    errors++;
    kind_errors[kind]++;
    if (kind_errors[kind] < 6) $display("ERROR: cycle %0d %s", cycle, text);
  endfunction

  // A port held in reset reads down once the synchronizers have seen it
  int reset_age[NP];

  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      reset_age[p] <= smp_rst_n[p] ? 0 : reset_age[p] + 1;
      if (rst_n === 1'b1 && reset_age[p] > RESET_SEEN && (port_up[p] || port_status[p].up)) begin
        error(ERR_RESET, $sformatf("port %0d up after %0d cycles in reset", p, reset_age[p]));
      end
    end
  end

  task automatic wait_edges(int p, int count);
    repeat (count) @(posedge smp_clk[p]);
  endtask

  task automatic expect_up(int p, string when);
    int waited = 0;
    while (!port_up[p] && waited < UP_SEEN) begin
      @(posedge clk);
      waited++;
    end
    if (!port_up[p]) begin
      error(ERR_NOT_UP, $sformatf("port %0d not up %0d cycles after %s", p, UP_SEEN, when));
    end
  endtask

  // The samples written for port p from written index first_written on are
  // the codes of consecutive edges, starting at first_edge or, where the
  // rules allow a few captures to be dropped, up to slack edges later
  task automatic expect_first(int p, int first_written, longint unsigned first_edge, int slack,
                              string when);
    int waited = 0;
    bit found = 1'b0;
    while (written[p].size() < first_written + FIRST_SAMPLES && waited < UP_SEEN) begin
      @(posedge clk);
      waited++;
    end
    if (written[p].size() < first_written + FIRST_SAMPLES) begin
      error(ERR_FIRST, $sformatf(
            "port %0d wrote %0d samples after %s", p, written[p].size() - first_written, when));
      return;
    end
    for (int start = 0; start <= slack && !found; start++) begin
      found = 1'b1;
      for (int k = 0; k < FIRST_SAMPLES; k++) begin
        edge_t e;
        smp_t  s;
        e = edge_log[p][first_edge+start+k];
        s = written[p][first_written+k];
        if (!e.taken || s.erased || s.i != e.i || s.q != e.q) found = 1'b0;
      end
    end
    if (!found) begin
      smp_t s;
      s = written[p][first_written];
      error(ERR_FIRST, $sformatf(
            "port %0d after %s: first written %0s%h %h is not edge %0d (%h %h) or up to %0d later",
            p,
            when,
            s.erased ? "erased " : "",
            s.i,
            s.q,
            first_edge,
            edge_log[p][first_edge].i,
            edge_log[p][first_edge].q,
            slack
            ));
    end
  endtask

  // Release port p's reset just after an edge and check its come-up: the
  // first sample written is the one of the first edge after the release, the
  // port comes up, and it does not go down again, since it was already down
  task automatic release_and_check(int p, string when);
    int first_written;
    longint unsigned first_edge;
    longint unsigned downs;
    wait_edges(p, 1);
    #0.2;
    first_written = written[p].size();
    first_edge = edges[p];
    downs = down_events[p];
    smp_rst_n[p] = 1'b1;
    expect_up(p, when);
    expect_first(p, first_written, first_edge, 0, when);
    repeat (300) @(posedge clk);
    if (down_events[p] != downs) begin
      error(ERR_DOWN, $sformatf(
            "port %0d went down %0d times after %s", p, down_events[p] - downs, when));
    end
  endtask

  // First sample after a watchdog down with the reset asserted tau after its
  // edge. The port must read down all through the reset, whether or not that
  // sample was written.
  int come_up_written;
  int come_up_discarded;

  task automatic come_up_reset_trial(int p, real tau);
    longint unsigned drops;
    int written_before;
    follow_req[p] = 1'b0;
    smp_run[p] = 1'b0;
    repeat (PORT_WATCHDOG_CYCLES + 400) @(posedge clk);
    if (port_up[p]) error(ERR_CASE, $sformatf("port %0d up with its clock stopped", p));
    drops = port_status[p].drop_count;
    written_before = written[p].size();
    smp_phase[p] = $urandom_range(0, 999) / 1000.0;
    smp_run[p] = 1'b1;
    wait_edges(p, 1);
    #(tau);
    smp_rst_n[p] = 1'b0;
    repeat ($urandom_range(500, 900)) @(posedge clk);
    if (written[p].size() > written_before) come_up_written++;
    else come_up_discarded++;
    release_and_check(p, $sformatf("the release after a reset %.1f ns after the first edge", tau));
    if (port_status[p].drop_count != drops) begin
      error(ERR_DROP, $sformatf(
            "port %0d DROP_COUNT %0d -> %0d", p, drops, port_status[p].drop_count));
    end
  endtask

  // A reset released for exactly one edge and asserted again tau after it.
  // Whatever that one sample did, at the final release the first sample
  // written is the first one captured after it, and no drops are counted.
  task automatic one_edge_trial(int p, real tau);
    longint unsigned drops;
    follow_req[p] = 1'b0;
    wait_edges(p, 1);
    #0.3;
    smp_rst_n[p] = 1'b0;
    repeat ($urandom_range(300, 600)) @(posedge clk);
    drops = port_status[p].drop_count;
    wait_edges(p, 1);
    #0.2;
    smp_rst_n[p] = 1'b1;
    wait_edges(p, 1);
    #(tau);
    smp_rst_n[p] = 1'b0;
    repeat ($urandom_range(700, 1300)) @(posedge clk);
    release_and_check(p, $sformatf("the final release, one edge re-asserted at %.1f ns", tau));
    if (port_status[p].drop_count != drops) begin
      error(ERR_DROP, $sformatf(
            "port %0d DROP_COUNT %0d -> %0d", p, drops, port_status[p].drop_count));
    end
  endtask

  // The core reset and every sample reset asserted together in mid-traffic,
  // as at power-up: the sample resets follow their requests on each port's
  // next edge and end first. The write side counts nothing while the core is
  // in reset, so DROP_COUNT reads zero after it, and every port comes up with
  // the first sample captured after the later release.
  task automatic core_reset_trial(real offset);
    int first_written[NP];
    longint unsigned first_edge[NP];
    for (int p = 0; p < NP; p++) begin
      follow_req[p] = 1'b1;
      rst_req[p] = 1'b1;
    end
    repeat ($urandom_range(150, 400)) @(posedge clk);
    wait_edges(0, 1);
    if (offset > 0.0) #(offset);
    for (int p = 0; p < NP; p++) rst_req[p] = 1'b0;
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    for (int p = 0; p < NP; p++) rst_req[p] = 1'b1;
    repeat (20) @(posedge clk);
    for (int p = 0; p < NP; p++) begin
      first_written[p] = written[p].size();
      first_edge[p] = edges[p];
      if (smp_rst_n[p] !== 1'b1) error(ERR_CASE, $sformatf("port %0d still in reset", p));
    end
    rst_n <= 1'b1;
    for (int p = 0; p < NP; p++) begin
      expect_up(p, "a core reset");
      expect_first(p, first_written[p], first_edge[p], CORE_RESET_DROPS, "a core reset");
    end
    for (int p = 0; p < NP; p++) begin
      if (port_status[p].drop_count != 0) begin
        error(ERR_DROP, $sformatf(
              "port %0d DROP_COUNT %0d after a core reset", p, port_status[p].drop_count));
      end
    end
  endtask

  // The core's view of each sample reset, and the FIFO's contents in the
  // first cycle that sees it. They place and classify the full_reset trials
  // and take no part in the checks.
  logic [NP-1:0] core_in_reset;
  int            seen_run      [NP];
  int            seen_length   [NP];
  int            seen_slot     [NP];
  bit            seen_up       [NP];
  int            seen_fill     [NP];
  int            seen_mark     [NP];

  for (genvar p = 0; p < NP; p++) begin : g_probe
    assign core_in_reset[p] = u_dut.u_ingest.g_port[p].g_present.u_port.o_in_reset;

    always @(posedge clk) begin
      if (rst_n === 1'b1 && core_in_reset[p]) begin
        if (seen_run[p] == 0) begin
          logic      [FIFO_DEPTH_W:0] rd;
          logic      [FIFO_DEPTH_W:0] wr;
          fe_entry_t                  entry;
          rd = u_dut.u_ingest.g_port[p].g_present.u_port.u_fifo.rd_bin_r;
          wr = u_dut.u_ingest.g_port[p].g_present.u_port.u_fifo.wr_bin_r;
          seen_slot[p] = int'(slot);
          seen_up[p] = u_dut.u_ingest.g_port[p].g_present.u_port.o_up;
          wr = wr - rd;
          seen_fill[p] = int'(wr);
          seen_mark[p] = 0;
          for (int k = 0; k < seen_fill[p]; k++) begin
            entry = u_dut.u_ingest.g_port[p].g_present.u_port.u_fifo.mem_r[FIFO_DEPTH_W'(rd+k)];
            if (entry.drops == '1) seen_mark[p] = k + 1;
          end
        end
        seen_run[p]++;
      end else if (seen_run[p] != 0) begin
        seen_length[p] = seen_run[p];
        seen_run[p] = 0;
      end
    end
  end

  // A full FIFO with a restart mark behind older entries, then the last reset
  // seen for exactly `seen` cycles. Sample edges at 225 to 400 MHz fill the
  // FIFO, and a reset held for one of them puts a restart mark behind the
  // backlog. The last reset starts after the edge whose slot alignment is
  // `align` (cycles from the first cycle that sees it to the port's next
  // slot), and its edges are spaced so that it ends exactly `seen` core cycles
  // later. The port must then come up once, with the first capture after the
  // release, and neither go down nor count drops again.
  int full_trials   [4];
  int full_with_mark[4];
  int full_mark_max [4];

  task automatic full_reset_trial(int p, int align, int seen);
    real             fast;
    real             nominal;
    int              extra;
    int              predicted;
    int              spaced;
    int              first_written;
    longint unsigned first_edge;
    longint unsigned drops;
    longint unsigned downs;
    longint unsigned rises;
    string           when;

    follow_req[p] = 1'b0;
    nominal = smp_period[p];
    expect_up(p, "the start of a full-FIFO trial");

    // Backlog
    fast = 1000.0 / $urandom_range(225, 400);
    smp_period[p] = fast;
    wait_edges(p, $urandom_range(60, 90));

    // Earlier release, whose restart mark lands behind the backlog
    #0.2;
    smp_rst_n[p] = 1'b0;
    wait_edges(p, 1);
    #0.2;
    smp_rst_n[p] = 1'b1;
    wait_edges(p, 1);

    // The last reset follows the first edge with the wanted alignment, and
    // none that lies within 50 ps of a core edge
    extra = 0;
    forever begin
      real offset;
      #0.2;
      offset = $realtime - CORE_PERIOD / 2.0;
      offset = offset - CORE_PERIOD * $floor(offset / CORE_PERIOD);
      predicted = (p - (int'(slot) + 2)) & 3;
      if (offset > 0.05 && offset < CORE_PERIOD - 0.05 && (predicted == align || extra == 12))
        break;
      wait_edges(p, 1);
      extra++;
    end
    smp_rst_n[p] = 1'b0;

    // Edges in reset, the last one 0.2 ns ahead of the release
    spaced = int'((seen * CORE_PERIOD) / 30.0);
    if (spaced < 1) spaced = 1;
    smp_period[p] = (seen * CORE_PERIOD - fast / 2.0) / (spaced - 0.5);
    #(seen * CORE_PERIOD);
    if ($realtime - edge_at[p] < 0.19 || $realtime - edge_at[p] > 0.21) begin
      error(ERR_CASE, $sformatf("port %0d release %.3f ns after its edge", p, $realtime - edge_at[p]
            ));
    end
    drops = port_status[p].drop_count;
    downs = down_events[p];
    rises = up_rises[p];
    first_written = written[p].size();
    first_edge = edges[p];
    smp_rst_n[p] = 1'b1;
    smp_period[p] = nominal;

    // What the core saw
    repeat (4) @(posedge clk);
    if (seen_length[p] != seen || ((p - seen_slot[p]) & 3) != predicted) begin
      error(ERR_CASE, $sformatf(
            "port %0d reset seen for %0d cycles from slot %0d, meant %0d cycles at alignment %0d",
            p,
            seen_length[p],
            seen_slot[p],
            seen,
            predicted
            ));
    end
    full_trials[predicted]++;
    if (seen_fill[p] == FIFO_DEPTH && seen_mark[p] != 0) begin
      full_with_mark[predicted]++;
      if (seen_mark[p] > full_mark_max[predicted]) full_mark_max[predicted] = seen_mark[p];
    end

    // Come-up after the last release
    when = $sformatf(
        "a reset seen for %0d cycles at alignment %0d (%0d entries, old mark at %0d, port %s)",
        seen,
        predicted,
        seen_fill[p],
        seen_mark[p],
        seen_up[p] ? "up" : "down"
    );
    expect_up(p, when);
    expect_first(p, first_written, first_edge, 0, when);
    repeat (400) @(posedge clk);
    if (down_events[p] != downs) begin
      error(ERR_DOWN, $sformatf(
            "port %0d went down %0d times after %s", p, down_events[p] - downs, when));
    end
    if (up_rises[p] != rises + 1) begin
      error(ERR_UPS, $sformatf("port %0d came up %0d times after %s", p, up_rises[p] - rises, when
            ));
    end
    if (port_status[p].drop_count != drops) begin
      error(ERR_DROP, $sformatf(
            "port %0d DROP_COUNT %0d -> %0d after %s", p, drops, port_status[p].drop_count, when));
    end
  endtask

  initial begin
    string test_case;
    int p;
    real tau;
    int seen;
    int align;

    if (!$value$plusargs("CASE=%s", test_case)) test_case = "come_up_reset";
    if (!$value$plusargs("SEEN=%d", seen)) seen = FULL_RESET_SEEN;
    if (!$value$plusargs("ALIGN=%d", align)) align = -1;
    port_cfg = '0;
    tb_cfg = '0;
    tb_cfg.ref_port = '0;
    rst_n = 1'b0;
    come_up_written = 0;
    come_up_discarded = 0;
    for (int k = 0; k < NP; k++) begin
      smp_phase[k] = $urandom_range(0, 999) / 1000.0;
      smp_period[k] = SMP_PERIOD / (1.0 + $urandom_range(0, 60) / 1000.0);
      follow_req[k] = 1'b1;
      rst_req[k] = 1'b0;
      edges[k] = 0;
      down_events[k] = 0;
      up_rises[k] = 0;
      seen_run[k] = 0;
    end

    // Power-up: both resets overlap, then every port comes up
    for (int k = 0; k < NP; k++) smp_run[k] = 1'b1;
    repeat (20) @(posedge clk);
    for (int k = 0; k < NP; k++) rst_req[k] = 1'b1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    for (int k = 0; k < NP; k++) expect_up(k, "power-up");
    repeat (200) @(posedge clk);

    for (int trial = 0; trial < TRIALS; trial++) begin
      p = trial % NP;
      case (test_case)
        "come_up_reset": begin
          tau = 0.2 + 0.5 * (trial / NP % 24);
          come_up_reset_trial(p, tau);
        end
        "one_edge": begin
          tau = 0.2 + 0.5 * (trial / NP % 5);
          one_edge_trial(p, tau);
        end
        "core_reset": begin
          tau = (trial % 3 == 0) ? 0.0 : $urandom_range(1, 299) / 10.0;
          core_reset_trial(tau);
        end
        "full_reset": begin
          full_reset_trial(1 + trial % (NP - 1), align < 0 ? trial % 4 : align, seen);
        end
        default: begin
          error(ERR_CASE, $sformatf("no case %s", test_case));
          break;
        end
      endcase
    end

    if (test_case == "come_up_reset") begin
      $display("%0d trials wrote the first sample before the reset, %0d discarded it",
               come_up_written, come_up_discarded);
      if (come_up_written == 0 || come_up_discarded == 0) begin
        error(ERR_CASE, "the reset offsets did not reach both sides of the come-up");
      end
    end
    if (test_case == "full_reset") begin
      for (int a = 0; a < 4; a++) begin
        $display(
            "alignment %0d: %0d trials, %0d with a full FIFO holding an old mark, the latest at %0d",
            a, full_trials[a], full_with_mark[a], full_mark_max[a]);
      end
    end
    if (test_case == "full_reset") begin
      bit reached;
      reached = 1'b0;
      for (int a = 0; a < 4; a++) if (full_mark_max[a] == FIFO_DEPTH) reached = 1'b1;
      if (!reached) error(ERR_CASE, "no trial had an old mark as the last of a full FIFO");
    end
    $display("%0d trials of %s", TRIALS, test_case);
    $display(
        "errors: %0d up in reset, %0d not up, %0d first samples, %0d downs, %0d drops, %0d come-ups",
        kind_errors[ERR_RESET], kind_errors[ERR_NOT_UP], kind_errors[ERR_FIRST],
        kind_errors[ERR_DOWN], kind_errors[ERR_DROP], kind_errors[ERR_UPS]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
