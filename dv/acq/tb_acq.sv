// Acquisition engine alone: searches of generated signals, requests, reacquisition and records
// against the model; +CASE=<name> picks the case
module tb_acq;
  import grd_pkg::*;
  import grd_model_pkg::*;

  `include "gen/grd_rng.svh"
  `include "gen/grd_sig_gen.svh"
  `include "grd_acq_tb_util.svh"

`ifdef ACQ_LARGE
  localparam int NP = LARGE_PORTS;
  localparam int POINTS = LARGE_FFT_POINTS;
`else
  localparam int NP = SMALL_PORTS;
  localparam int POINTS = SMALL_FFT_POINTS;
`endif
  localparam real BIN_HZ = 4.092e6 / real'(POINTS);

  // Register offsets
  localparam bit [11:0] ACQ_CTRL = 12'hA00;
  localparam bit [11:0] ACQ_CMD = 12'hA04;
  localparam bit [11:0] ACQ_STATUS = 12'hA08;
  localparam bit [11:0] ACQ_REFUSED = 12'hA48;
  localparam bit [11:0] ACQ_REACQ_DROPS = 12'hA4C;
  localparam bit [11:0] ACQ_CYCLES = 12'hA50;
  localparam bit [11:0] ACQ_RECORDS = 12'hA54;

  // Clock, reset and verdicts
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 20_000_000;
  int              errors = 0;
  string           case_name;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    $display("[cycle %0d] ERROR: %s", cycle, msg);
    if (errors >= 20) begin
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

  // Device under test
  reg_req_t                        reg_req;
  reg_rsp_t                        reg_rsp;
  logic                            smp_valid;
  logic [PORT_W-1:0]               smp_port;
  smp_t                            smp;
  logic [SMP_IDX_W-1:0]            smp_index;
  logic [NP-1:0][SMP_IDX_W-1:0]    wr_index;
  logic [NP-1:0]                   port_up;
  logic [NP-1:0]                   port_down;
  code_rd_req_t                    code_req;
  logic                            code_gnt;
  code_rd_rsp_t                    code_rsp;
  logic                            reacq_valid;
  acq_reacq_t                      reacq;
  logic                            handoff_valid;
  logic                            handoff_ready;
  cmd_t                            handoff_cmd;
  cmd_rsp_t                        handoff_rsp;
  logic                            rec_valid;
  logic                            rec_ready;
  logic [ACQ_BEATS-1:0][AXI_DATA_W-1:0] rec;
  logic                            evt_done;
  logic                            evt_reacq;

  grd_acq #(
      .NUM_PORTS (NP),
      .FFT_POINTS(POINTS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reg_req      (reg_req),
      .o_reg_rsp      (reg_rsp),
      .i_smp_valid    (smp_valid),
      .i_smp_port     (smp_port),
      .i_smp          (smp),
      .i_smp_index    (smp_index),
      .i_wr_index     (wr_index),
      .i_port_up      (port_up),
      .i_port_down    (port_down),
      .o_code_req     (code_req),
      .i_code_gnt     (code_gnt),
      .i_code_rsp     (code_rsp),
      .i_reacq_valid  (reacq_valid),
      .i_reacq        (reacq),
      .o_handoff_valid(handoff_valid),
      .i_handoff_ready(handoff_ready),
      .o_handoff_cmd  (handoff_cmd),
      .i_handoff_rsp  (handoff_rsp),
      .o_rec_valid    (rec_valid),
      .i_rec_ready    (rec_ready),
      .o_rec          (rec),
      .o_evt_done     (evt_done),
      .o_evt_reacq    (evt_reacq)
  );

  // Models and generators
  grd_rng       rng;
  grd_sig_gen   gen;
  grd_acq_model model;
  grd_acq_regs  regs;

  // Register window: one request at a time, answered within 8 cycles
  bit host_busy = 0;

  task automatic reg_access(bit write, bit [11:0] offset, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit error);
    int waited;
    while (host_busy) @(posedge clk);
    host_busy = 1;
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = 12'({4'h0, offset} >> 2);
    reg_req.wdata = wdata;
    @(negedge clk);
    reg_req = '0;
    waited = 0;
    while (reg_rsp.valid !== 1'b1) begin
      if (waited > 8) begin
        fail($sformatf("register 0x%03h: no response within 8 cycles", offset));
        break;
      end
      @(negedge clk);
      waited++;
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(negedge clk);
    host_busy = 0;
  endtask

  task automatic reg_write(bit [11:0] offset, bit [31:0] value, bit expect_error = 0);
    bit [31:0] unused;
    bit error;
    reg_access(1, offset, value, unused, error);
    check(error == expect_error, $sformatf("write 0x%03h = 0x%08h answered %s", offset, value,
                                           error ? "SLVERR" : "OKAY"));
    if (!error) void'(regs.write(offset, value));
  endtask

  task automatic reg_read(bit [11:0] offset, output bit [31:0] value);
    bit error;
    reg_access(0, offset, 0, value, error);
    check(!error, $sformatf("read 0x%03h answered SLVERR", offset));
  endtask

  // All request registers from the register model
  task automatic write_request(grd_acq_req r);
    bit [31:0] value;
    regs.set_request(r);
    for (bit [11:0] offset = 12'hA00; offset <= 12'hA44; offset += 4) begin
      if (offset == ACQ_CMD || offset == ACQ_STATUS) continue;
      void'(regs.read(offset, value));
      reg_write(offset, value);
    end
  endtask

  // Front end: per-port sample streams in the four-slot round robin
  bit              stream_on[NP];
  real             stream_period[NP];
  real             stream_due[NP];
  longint unsigned w_next[NP];
  smp_t            history[NP][longint unsigned];
  int              erase_pct[NP];
  longint unsigned write_cycle[NP][longint unsigned];
  bit              go_down_req[NP];
  longint unsigned come_up_index[NP];
  bit              come_up_req[NP];

  function automatic longint unsigned w_of(int p);
    return w_next[p];
  endfunction

  // Buffer sample of a port index, false when the testbench never wrote it
  function automatic bit sample_at(int p, longint unsigned index, output smp_t s);
    if (!history[p].exists(index)) return 0;
    s = history[p][index];
    return 1;
  endfunction

  initial begin
    reg_req = '0;
    smp_valid = 1'b0;
    smp_port = '0;
    smp = '0;
    smp_index = '0;
    wr_index = '0;
    port_up = '0;
    port_down = '0;
    reacq_valid = 1'b0;
    reacq = '0;
    handoff_ready = 1'b0;
    handoff_rsp = '0;
    rec_ready = 1'b0;
    for (int p = 0; p < NP; p++) begin
      stream_on[p] = 0;
      stream_period[p] = 4.0;
      stream_due[p] = 0.0;
      w_next[p] = 0;
      erase_pct[p] = 0;
      go_down_req[p] = 0;
      come_up_req[p] = 0;
    end
  end

  // Sample writes change on the falling edge. A port's write index counts the sample being
  // written until the edge that writes it, as the buffer's write pointer does.
  always @(negedge clk) begin : front_end
    int slot;
    smp_valid <= 1'b0;
    port_down <= '0;
    for (int p = 0; p < NP; p++) begin
      if (go_down_req[p]) begin
        go_down_req[p] = 0;
        port_up[p] <= 1'b0;
        port_down[p] <= 1'b1;
      end
      if (come_up_req[p]) begin
        come_up_req[p] = 0;
        w_next[p] = come_up_index[p];
        port_up[p] <= 1'b1;
      end
      wr_index[p] <= w_of(p);
    end
    slot = int'(cycle % 4);
    if (rst_n && slot < NP && stream_on[slot] && port_up[slot] && real'(cycle) >= stream_due[slot]) begin
      bit [3:0] code_i;
      bit [3:0] code_q;
      smp_t s;
      longint unsigned index;
      index = w_of(slot);
      gen.sample(slot, real'(index) / GRD_FS_NOMINAL, code_i, code_q);
      s.erased = erase_pct[slot] != 0 && rng.range(0, 99) < erase_pct[slot];
      s.i = s.erased ? 4'h0 : code_i;
      s.q = s.erased ? 4'h0 : code_q;
      smp_valid <= 1'b1;
      smp_port <= PORT_W'(slot);
      smp <= s;
      smp_index <= index;
      history[slot][index] = s;
      w_next[slot] = index + 1;
      write_cycle[slot][index] = cycle;
      stream_due[slot] += stream_period[slot];
      if (stream_due[slot] < real'(cycle)) stream_due[slot] = real'(cycle);
    end
  end

  task automatic wait_index(int p, longint unsigned index);
    while (w_of(p) <= index) @(posedge clk);
  endtask

  // Code RAM: requests held until granted, data two cycles after the grant
  bit [CODE_WORD_BITS-1:0] code_image[CODE_WORDS];
  int                      code_gnt_pct = 60;
  longint unsigned         code_reads = 0;
  longint unsigned         last_code_read_cycle = 0;
  logic                    grant_allow = 1'b0;
  code_rd_rsp_t            code_pipe[CODE_RD_LAT];
  code_rd_req_t            code_req_q;
  logic                    code_wait_q = 1'b0;

  assign code_gnt = code_req.valid && grant_allow;
  assign code_rsp = code_pipe[CODE_RD_LAT-1];

  initial foreach (code_pipe[i]) code_pipe[i] = '0;

  always @(posedge clk) begin : code_ram
    code_rd_rsp_t rsp;
    rsp = '0;
    if (rst_n) begin
      // A request may be withdrawn (abort), but not moved before its grant
      if (code_wait_q && code_req.valid === 1'b1 && code_req.addr != code_req_q.addr)
        fail("code request moved to another word before its grant");
      if (code_req.valid === 1'b1 && code_gnt) begin
        rsp.valid = 1'b1;
        rsp.data = code_image[code_req.addr];
        code_reads++;
        last_code_read_cycle = cycle;
      end
    end
    code_wait_q <= rst_n && code_req.valid === 1'b1 && !code_gnt;
    code_req_q <= code_req;
    grant_allow <= rst_n && rng.range(0, 99) < code_gnt_pct;
    code_pipe[0] <= rsp;
    for (int i = 1; i < CODE_RD_LAT; i++) code_pipe[i] <= rst_n ? code_pipe[i-1] : '0;
  end

  function automatic void code_to_image(int slot, bit code[]);
    foreach (code[k]) code_image[64*slot+k/CODE_WORD_BITS][k%CODE_WORD_BITS] = code[k];
  endfunction

  function automatic void image_code(int slot, int unsigned len, output bit code[]);
    code = new[len];
    foreach (code[k]) code[k] = code_image[64*slot+k/CODE_WORD_BITS][k%CODE_WORD_BITS];
  endfunction

  // Command checks stand-in: random ready, a verdict some cycles after acceptance
  cmd_reject_e     next_verdict[$];
  cmd_t            handoff_got[$];
  cmd_reject_e     handoff_verdict[$];
  longint unsigned handoff_valid_cycle[$];
  longint unsigned handoff_wait[$];
  int              handoff_ready_pct = 50;
  bit              handoff_seen_valid = 0;
  int              verdict_delay = -1;
  cmd_reject_e     verdict_now;
  longint unsigned valid_since;

  always @(posedge clk) begin : command_checks
    handoff_rsp <= '0;
    if (!rst_n) begin
      verdict_delay = -1;
      handoff_seen_valid = 0;
    end else begin
      if (verdict_delay == 0) begin
        handoff_rsp.valid <= 1'b1;
        handoff_rsp.reject <= verdict_now;
        handoff_wait.push_back(cycle + 1 - valid_since);
        verdict_delay = -1;
      end else if (verdict_delay > 0) begin
        verdict_delay--;
      end
      if (handoff_valid === 1'b1 && !handoff_seen_valid) begin
        handoff_seen_valid = 1;
        valid_since = cycle;
        handoff_valid_cycle.push_back(cycle);
      end
      if (handoff_valid === 1'b1 && handoff_ready === 1'b1) begin
        handoff_got.push_back(handoff_cmd);
        verdict_now = (next_verdict.size() != 0) ? next_verdict.pop_front() : REJ_NONE;
        handoff_verdict.push_back(verdict_now);
        verdict_delay = rng.range(0, 12);
        handoff_seen_valid = 0;
      end
    end
    handoff_ready <= rst_n && verdict_delay < 0 && !(handoff_valid === 1'b1 && handoff_ready === 1'b1) &&
                     rng.range(0, 99) < handoff_ready_pct;
  end

  // Ring writer stand-in: records with backpressure
  grd_acq_rec      got_recs[$];
  longint unsigned rec_valid_cycle[$];
  int              rec_ready_pct = 70;
  bit              rec_seen_valid = 0;
  int unsigned     done_events = 0;
  int unsigned     reacq_events = 0;
  int unsigned     records_taken = 0;

  always @(posedge clk) begin : ring_writer
    if (!rst_n) rec_seen_valid = 0;
    else if (rec_valid === 1'b1 && !rec_seen_valid) begin
      rec_seen_valid = 1;
      rec_valid_cycle.push_back(cycle);
    end
    if (rst_n && rec_valid === 1'b1 && rec_ready === 1'b1) begin
      grd_beat_t beats[ACQ_BEATS];
      grd_acq_rec r;
      foreach (beats[b]) beats[b] = rec[b];
      r = new();
      r.unpack(beats);
      got_recs.push_back(r);
      records_taken++;
      rec_seen_valid = 0;
    end
    if (rst_n && evt_done === 1'b1) done_events++;
    if (rst_n && evt_reacq === 1'b1) reacq_events++;
    rec_ready <= rst_n && rng.range(0, 99) < rec_ready_pct;
  end

  // No record, command or event may be unknown out of reset
  always @(posedge clk)
    if (rst_n && (rec_valid === 1'bx || handoff_valid === 1'bx || evt_done === 1'bx || evt_reacq === 1'bx ||
                  code_req.valid === 1'bx))
      fail("control output unknown out of reset");

  // One search from the testbench's side: the request, what it must produce and when
  class search_t;
    grd_acq_req      req;
    string           what;
    bit              code[];
    bit              hit;
    longint unsigned accept_cycle;
    longint unsigned reacq_first_w;
    grd_acq_status_e end_status;
    grd_sat          sat;
    real             tau_true;
    real             dop_true;
    bit              expect_detect;
    bit              check_detect;
  endclass

  // Refused GO and FLUSH writes, as ACQ_REFUSED counts them
  int unsigned refused_total = 0;

  // Set up the model side of an accepted request: cache lookup and the code copy
  function automatic search_t accepted(grd_acq_req r, string what);
    search_t s;
    s = new();
    s.req = r.copy();
    s.what = what;
    image_code(r.code_slot, r.len, s.code);
    s.hit = model.lookup(r);
    s.accept_cycle = cycle;
    s.end_status = ACQ_DONE;
    s.sat = null;
    s.check_detect = 0;
    return s;
  endfunction

  // GO with the registers as they are; the model decides acceptance, the write must agree
  task automatic go(grd_acq_req r, string what, output search_t s);
    grd_acq_status_e expected;
    bit [31:0] unused;
    bit error;
    int p;
    p = r.port;
    expected = model.check(r, (p < NP) ? port_up[p] : 1'b0, (p < NP) ? w_of(p) : 0);
    reg_access(1, ACQ_CMD, 32'h1, unused, error);
    if (error != (expected != ACQ_DONE)) begin
      bit [31:0] status;
      reg_read(ACQ_STATUS, status);
      fail($sformatf("%s: GO answered %s (ACQ_STATUS 0x%08h), the model gives status %s, W %0d, %s", what,
                     error ? "SLVERR" : "OKAY", status, expected.name(), w_of(p), r.describe()));
    end
    s = null;
    if (error) refused_total++;
    if (!error) begin
      s = accepted(r, what);
      note($sformatf("%s: accepted, %s", what, r.describe()));
    end
  endtask

  // Port levels of a capture, from the samples the testbench wrote
  function automatic bit capture_levels(grd_acq_req r, output int x_i[], output int x_q[]);
    longint unsigned span;
    span = model.capture_span(r);
    x_i = new[span];
    x_q = new[span];
    for (longint unsigned k = 0; k < span; k++) begin
      smp_t s;
      if (!sample_at(r.port, r.start + k, s)) return 0;
      x_i[k] = s.erased ? 0 : 2 * int'(s.i) - 15;
      x_q[k] = s.erased ? 0 : 2 * int'(s.q) - 15;
    end
    return 1;
  endfunction

  int unsigned searches_done = 0;
  longint unsigned last_cycles_lo;
  longint unsigned last_cycles_hi;

  // Wait for the search's record and check it, its hand-off and its timing against the model
  task automatic finish(search_t s, output grd_acq_result res);
    grd_acq_rec      got;
    grd_acq_rec      expected;
    int              x_i[];
    int              x_q[];
    bit              issued;
    longint unsigned target;
    cmd_reject_e     verdict;
    longint unsigned limit;
    longint unsigned cap_cycle;
    longint unsigned rec_cycle;
    longint unsigned verdict_wait;
    grd_acq_req      r;

    // Capture at the slowest stream rate, then the search formula's longest time and the verdict
    begin
      longint unsigned lo;
      longint unsigned hi;
      model.search_time(s.req, lo, hi);
      limit = cycle + longint'(13.0 * real'(model.capture_span(s.req) + (s.req.start > w_of(s.req.port) ?
                                                                   s.req.start - w_of(s.req.port) : 0))) +
              hi + 20_000;
    end
    while (got_recs.size() == 0 && cycle < limit) @(posedge clk);
    if (got_recs.size() == 0) begin
      fail($sformatf("%s: no record by cycle %0d (%s)", s.what, limit, s.req.describe()));
      note($sformatf("port %0d written up to %0d, capture ends at %0d, %0d code reads (last at %0d), hand-off valid %b",
                     s.req.port, w_of(s.req.port), s.req.start + model.capture_span(s.req), code_reads,
                     last_code_read_cycle, handoff_valid));
      res = null;
      return;
    end
    got = got_recs.pop_front();
    rec_cycle = rec_valid_cycle.pop_front();
    r = s.req;

    // A reacquisition search takes its start from the write index when it is served
    if (r.reacq) begin
      check(got.start >= s.reacq_first_w + 16 && got.start <= w_of(r.port) + 16,
            $sformatf("%s: START %0d, the write index ran from %0d to %0d", s.what, got.start, s.reacq_first_w,
                      w_of(r.port)));
      r.start = got.start;
    end

    res = new();
    res.status = s.end_status;
    res.cache_hit = s.hit;
    if (s.end_status == ACQ_DONE) begin
      if (!capture_levels(r, x_i, x_q)) begin
        fail($sformatf("%s: record before the capture was written", s.what));
        return;
      end
      model.decimate(r, x_i, x_q);
      res = model.search(r, s.code, s.hit);
    end

    // Hand-off: its target from the command, everything else from the model
    issued = 0;
    target = 0;
    verdict = REJ_NONE;
    if (handoff_got.size() != 0) begin
      cmd_t cmd;
      cmd_t cmd_expected;
      longint unsigned valid_at;
      longint unsigned lo;
      longint unsigned hi;
      cmd = handoff_got.pop_front();
      verdict = handoff_verdict.pop_front();
      valid_at = handoff_valid_cycle.pop_front();
      issued = 1;
      target = cmd.target;
      check(s.end_status == ACQ_DONE && r.handoff_en && res.detect,
            $sformatf("%s: hand-off START issued (status %s, enable %0d, detect %0d)", s.what, s.end_status.name(),
                      r.handoff_en, res.detect));
      lo = (r.start + model.capture_span(r) + r.margin + 3) & ~64'd3;
      hi = (w_of(r.port) + r.margin + 3) & ~64'd3;
      check(target >= lo && target <= hi && target % 4 == 0,
            $sformatf("%s: hand-off target %0d outside %0d to %0d", s.what, target, lo, hi));
      if (model.handoff(r, res, target, cmd_expected)) begin
        check(cmd == cmd_expected, $sformatf("%s: hand-off START\n  got      %p\n  expected %p", s.what, cmd,
                                             cmd_expected));
      end else begin
        fail($sformatf("%s: hand-off START issued with T - E of 2^32 or more", s.what));
      end
    end else if (s.end_status == ACQ_DONE && r.handoff_en && res.detect) begin
      cmd_t unused;
      check(!model.handoff(r, res, (w_of(r.port) + r.margin + 3) & ~64'd3, unused),
            $sformatf("%s: detection with hand-off enabled gave no START", s.what));
    end

    expected = model.record(r, res, issued, target, verdict);
    begin
      string difference;
      difference = got.diff(expected);
      if (difference != "") fail($sformatf("%s: record (got/expected):%s", s.what, difference));
    end

    // Search time against the formula
    if (s.end_status == ACQ_DONE) begin
      bit [31:0] value;
      model.search_time(r, last_cycles_lo, last_cycles_hi);
      reg_read(ACQ_CYCLES, value);
      check(value >= last_cycles_lo && value <= last_cycles_hi,
            $sformatf("%s: ACQ_CYCLES %0d outside the formula's %0d to %0d", s.what, value, last_cycles_lo,
                      last_cycles_hi));
      if (write_cycle[r.port].exists(r.start + model.capture_span(r) - 1)) begin
        cap_cycle = write_cycle[r.port][r.start+model.capture_span(r)-1];
        verdict_wait = issued ? handoff_wait.pop_front() : 0;
        begin
          longint unsigned measured;
          measured = rec_cycle - cap_cycle - 1 - verdict_wait;
          note($sformatf("%s: search %0d cycles (ACQ_CYCLES %0d), formula %0d to %0d", s.what, measured, value,
                         last_cycles_lo, last_cycles_hi));
          check(measured >= last_cycles_lo && measured <= last_cycles_hi + 8,
                $sformatf("%s: search took %0d cycles, the formula gives %0d to %0d", s.what, measured,
                          last_cycles_lo, last_cycles_hi));
        end
      end
    end else if (issued) begin
      void'(handoff_wait.pop_front());
    end

    if (res.status == ACQ_DONE) begin
      note($sformatf("%s: best tau %0d dop %0d power %0d, floor %0d, detect %0d, side %0d/%0d (%0.3f), hit %0d",
                     s.what, res.peak_tau[0], res.peak_dop[0], res.peak_power[0], res.noise_floor, res.detect,
                     res.side_made, res.side_ok, real'(res.side_power) / real'(res.peak_power[0] + 1),
                     res.cache_hit));
      if (s.sat != null) begin
        truth(s, r);
        check_truth(s, r, res);
      end
      if (s.check_detect)
        check(res.detect == s.expect_detect, $sformatf("%s: detect %0d, the test expects %0d", s.what, res.detect,
                                                       s.expect_detect));
    end
    searches_done++;
  endtask

  // The best peak lies on the generated signal
  function automatic void check_truth(search_t s, grd_acq_req r, grd_acq_result res);
    real dtau;
    real ddop;
    dtau = real'(res.peak_tau[0]) - s.tau_true;
    dtau = dtau - real'(r.period()) * $floor(dtau / real'(r.period()) + 0.5);
    ddop = real'(res.peak_dop[0]) - s.dop_true;
    check(dtau <= 1.5 && dtau >= -1.5, $sformatf("%s: best code phase %0d, the signal's %0.2f", s.what,
                                                 res.peak_tau[0], s.tau_true));
    check(ddop <= 256.0 / real'(r.fine()) && ddop >= -256.0 / real'(r.fine()),
          $sformatf("%s: best Doppler %0d, the signal's %0.1f (2^-8 bin)", s.what, res.peak_dop[0], s.dop_true));
  endfunction

  // Signal truth in the capture's terms: where a code period starts, and Doppler in 2^-8 bin
  function automatic void truth(search_t s, grd_acq_req r);
    real t0;
    real chips;
    real c0;
    grd_sat sat;
    sat = s.sat;
    t0 = real'(r.start + 7) / GRD_FS_NOMINAL;
    chips = sat.code_phase0 + sat.chip_rate * t0;
    // Decimated samples from the capture's first sample to the next code period start
    c0 = (real'(sat.len) * $ceil(chips / real'(sat.len)) - chips) / sat.chip_rate * GRD_FS_NOMINAL / 8.0;
    s.tau_true = c0 - real'(r.period()) * $floor(c0 / real'(r.period()));
    s.dop_true = sat.carr_freq / BIN_HZ * 256.0;
  endfunction

  // A request with the register defaults and the given code and search
  function automatic grd_acq_req base_request(int p, grd_sat sat, int spc_log2, int coh, int noncoh, int dop_min,
                                              int bin_count, int fine_log2, longint unsigned start);
    grd_acq_req r;
    regs.reset();
    r = regs.request();
    r.port = p;
    r.code_slot = sat.code_slot;
    r.len = sat.len;
    r.spc_log2 = spc_log2;
    r.boc_ratio = sat.boc_ratio;
    r.boc_cos = sat.boc_cos;
    r.coh = coh;
    r.noncoh = noncoh;
    r.dop_min = dop_min;
    r.dop_bins = bin_count;
    r.fine_log2 = fine_log2;
    r.start = start;
    r.tag = rng.range(0, 255);
    r.thresh = 16 * 6;
    r.handoff_ch = rng.range(0, 23);
    r.aid_code = 41943;
    r.aid_shift = 8;
    return r;
  endfunction

  // A satellite on a port whose code sits in a slot of the image
  function automatic grd_sat add_signal(int p, int slot, int len, real amp, real doppler_hz, int boc = 0,
                                        bit boc_cos = 0);
    grd_sat sat;
    sat = gen.add_sat(p, slot, len, amp, doppler_hz, boc, boc_cos);
    code_to_image(slot, sat.code);
    return sat;
  endfunction

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model.flush();
    regs.reset();
  endtask

  task automatic start_ports();
    for (int p = 0; p < NP; p++) begin
      come_up_index[p] = 64'(rng.range(0, 100_000)) * 4;
      come_up_req[p] = 1;
      stream_on[p] = 1;
    end
    repeat (4) @(posedge clk);
  endtask

  `include "tb_acq_cases.svh"

  initial begin
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    if (!$value$plusargs("CASE=%s", case_name)) begin
      $display("TEST FAILED: no case given, run with +CASE=<name>");
      $fatal(1, "no case");
    end
    rng = new(64'(value) ^ 64'h0AC0);
    gen = new(64'(value) ^ 64'h4444, NP);
    model = new(POINTS, NP);
    regs = new(POINTS);
    foreach (code_image[w]) code_image[w] = {rng.next64(), rng.next64(), rng.next64(), rng.next64()};
    $display("case %s, %0d points, %0d ports, seed %0d", case_name, POINTS, NP, value);

    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    run_case();

    // Every record taken was expected, and every record raised its event
    repeat (200) @(posedge clk);
    check(got_recs.size() == 0, $sformatf("%0d records nobody expected", got_recs.size()));
    check(handoff_got.size() == 0, $sformatf("%0d hand-off commands nobody expected", handoff_got.size()));
    check(done_events == records_taken, $sformatf("%0d done events for %0d records", done_events, records_taken));
    if (searches_done == 0) fail("no search finished");
    $display("%0d searches, %0d records", searches_done, records_taken);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
