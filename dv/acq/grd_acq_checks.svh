// Host steps, requests and record checks of the acquisition testbench

// The checks and cases are class methods because Verilator compiles each method as a function of
// its own, while it expands a module task into every caller. Each timed step of the module is
// therefore called from one place below.
class grd_acq_checks;

  // Module steps
  task reg_access(bit write, bit [11:0] offset, bit [31:0] wdata, output bit [31:0] rdata, output bit error);
    tb_acq.reg_access(write, offset, wdata, rdata, error);
  endtask

  task wait_index(int p, longint unsigned index);
    tb_acq.wait_index(p, index);
  endtask

  task reset_dut(int cycles);
    tb_acq.reset_dut(cycles);
  endtask

  task start_ports();
    tb_acq.start_ports();
  endtask

  task reg_write(bit [11:0] offset, bit [31:0] value, bit expect_error = 0);
    bit [31:0] unused;
    bit error;
    reg_access(1, offset, value, unused, error);
    check(error == expect_error, $sformatf("write 0x%03h = 0x%08h answered %s", offset, value,
                                           error ? "SLVERR" : "OKAY"));
    if (!error) void'(regs.write(offset, value));
  endtask

  task reg_read(bit [11:0] offset, output bit [31:0] value);
    bit error;
    reg_access(0, offset, 0, value, error);
    check(!error, $sformatf("read 0x%03h answered SLVERR", offset));
  endtask

  // All request registers from the register model
  task write_request(grd_acq_req r);
    bit [31:0] value;
    regs.set_request(r);
    for (bit [11:0] offset = 12'hA00; offset <= 12'hA40; offset += 4) begin
      if (offset == ACQ_CMD || offset == ACQ_STATUS) continue;
      void'(regs.read(offset, value));
      reg_write(offset, value);
    end
  endtask

  // Set up the model side of an accepted request: cache lookup and the code copy
  function search_t accepted(grd_acq_req r, string what);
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
  task go(grd_acq_req r, string what, output search_t s);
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
  function bit capture_levels(grd_acq_req r, output int x_i[], output int x_q[]);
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

  // Wait for the search's record and check it, its hand-off and its timing against the model
  task finish(search_t s, output grd_acq_result res);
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
  function void check_truth(search_t s, grd_acq_req r, grd_acq_result res);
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
  function void truth(search_t s, grd_acq_req r);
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
  function grd_acq_req base_request(int p, grd_sat sat, int spc_log2, int coh, int noncoh, int dop_min,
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
  function grd_sat add_signal(int p, int slot, int len, real amp, real doppler_hz, int boc = 0,
                                        bit boc_cos = 0);
    grd_sat sat;
    sat = gen.add_sat(p, slot, len, amp, doppler_hz, boc, boc_cos);
    code_to_image(slot, sat.code);
    return sat;
  endfunction
endclass
