// Cases of the acquisition testbench

class grd_acq_cases extends grd_acq_checks;

  // Write the request, issue GO, and check the search on its record
  task search(grd_acq_req r, string what, grd_sat sat, output grd_acq_result res, input int detect = -1);
    search_t s;
    write_request(r);
    go(r, what, s);
    if (s == null) begin
      fail($sformatf("%s: GO refused", what));
      res = null;
      return;
    end
    s.sat = sat;
    if (detect >= 0) begin
      s.check_detect = 1;
      s.expect_detect = detect[0];
    end
    finish(s, res);
  endtask

  // Start index a little ahead of the port's write index
  function longint unsigned soon(int p, int samples = 400);
    return (w_of(p) + 64'(samples)) & ~64'd3;
  endfunction

  // GPS C/A-like BPSK memory codes at odd, even and fractional bins, positive and negative. Port 1
  // carries the first code again at another Doppler, so that search hits the cache, and a second
  // code at a negative fractional bin.
  task case_bins();
    grd_sat sat0;
    grd_sat sat1;
    grd_sat sat2;
    grd_acq_req r;
    grd_acq_result res;
    int len;
    bit large_build;
    large_build = POINTS == LARGE_FFT_POINTS;
    len = large_build ? 2046 : 512;
    sat0 = add_signal(0, 3, len, 0.5, 3.37 * BIN_HZ);
    sat1 = add_signal(1, 3, len, 0.5, -2.0 * BIN_HZ);
    sat1.code = sat0.code;
    code_to_image(3, sat0.code);
    sat2 = add_signal(1, 4, len, 0.5, -3.4 * BIN_HZ);
    erase_pct[1] = 1;
    start_ports();
    regs.reset();

    // Odd bin plus a fraction, fine steps, two periods in power
    r = base_request(0, sat0, 2, 1, 2, 2, large_build ? 3 : 4, large_build ? 1 : 2, soon(0));
    r.handoff_en = 1;
    search(r, "BPSK at 3.37 bins", sat0, res, 1);

    // Even negative bin, same tag, the command checks refuse the START as late
    r = base_request(1, sat0, 2, 1, 1, -3, 3, 0, soon(1));
    r.handoff_en = 1;
    next_verdict.push_back(REJ_LATE);
    search(r, "BPSK at -2 bins, cached spectra", sat1, res, 1);
    check(res != null && res.cache_hit, "second search with the same tag missed the cache");

    // Odd negative bin with a fraction
    r = base_request(1, sat2, 2, 1, 1, -4, 2, 2, soon(1));
    r.handoff_en = 1;
    search(r, "BPSK at -3.4 bins", sat2, res, 1);

    // Two periods coherently, a new tag, no hand-off
    r = base_request(0, sat0, 2, 2, 1, 3, 2, 1, soon(0));
    search(r, "BPSK, two periods coherently", sat0, res, 1);
  endtask

  // Galileo E1-like BOC(1,1) memory codes, sine on port 0 and cosine on port 1. The small build
  // recomputes segments beyond the cache; the side-peak test runs on the best peak.
  task case_boc();
    grd_sat sat0;
    grd_sat sat1;
    grd_acq_req r;
    grd_acq_result res;
    int len;
    bit large_build;
    large_build = POINTS == LARGE_FFT_POINTS;
    len = large_build ? 4092 : 1280;
    sat0 = add_signal(0, 7, len, 0.25, 1.5 * BIN_HZ, 2, 0);
    sat1 = add_signal(1, 8, len, 0.25, 0.75 * BIN_HZ, 2, 1);
    // Port 0 at the nominal sample rate
    stream_period[0] = 400.0 / 32.736;
    start_ports();

    r = base_request(0, sat0, 2, 1, 1, 1, 2, 1, soon(0));
    r.handoff_en = 1;
    search(r, "BOC(1,1) sine at 1.5 bins", sat0, res, 1);
    check(res != null && res.side_made && res.side_ok, "BOC sine: side-peak test not made or failed on the main peak");

    r = base_request(1, sat1, 2, 1, 1, 0, 2, 2, soon(1));
    r.handoff_en = 1;
    r.side_thr = 40;
    next_verdict.push_back(REJ_ORDER);
    search(r, "BOC(1,1) cosine at 0.75 bins, START refused", sat1, res, 1);
    check(res != null && res.side_made, "BOC cosine: side-peak test not made");
  endtask

  // Start of a search, moved in steps of 4 samples (half a lag) until a code period of the signal
  // begins at the given lag of a window
  function bit place_period(grd_acq_req r, grd_sat sat, real lag, output real tau_true);
    search_t probe;
    int unsigned lags;
    lags = POINTS / 2;
    probe = new();
    probe.sat = sat;
    for (int k = 0; k < 4 * int'(lags); k++) begin
      real offset;
      truth(probe, r);
      tau_true = probe.tau_true;
      offset = probe.tau_true - lag;
      offset = offset - real'(lags) * $floor(offset / real'(lags) + 0.5);
      if (offset >= -0.25 && offset <= 0.25) return 1;
      r.start += 4;
    end
    return 0;
  endfunction

  // BOC(1,1) with the best peak on the last lag of its window that still has a side lag after it.
  // A first search finds where the model puts the best peak against the signal's code period, and
  // the second moves its start by that much.
  task case_side_edge();
    grd_sat sat0;
    grd_acq_req r;
    grd_acq_result res;
    int unsigned lags;
    int unsigned edge_lag;
    real tau_true;
    real bias;
    sat0 = add_signal(0, 7, 1280, 0.25, 1.5 * BIN_HZ, 2, 0);
    start_ports();
    r = base_request(0, sat0, 2, 1, 1, 1, 2, 1, soon(0));
    r.handoff_en = 1;
    lags = POINTS / 2;
    edge_lag = lags - 1 - (1 << r.spc_log2) / r.boc_ratio;

    check(place_period(r, sat0, real'(edge_lag), tau_true), "testbench: no start for the first search");
    search(r, "BOC(1,1) near the edge lag", sat0, res, 1);
    if (res == null) return;
    bias = real'(res.peak_tau[0]) - tau_true;
    bias = bias - real'(r.period()) * $floor(bias / real'(r.period()) + 0.5);

    r.start = soon(0);
    check(place_period(r, sat0, real'(edge_lag) - $floor(bias + 0.5), tau_true),
          "testbench: no start for the second search");
    search(r, "BOC(1,1) best peak on the edge lag", sat0, res, 1);
    check(res != null && res.peak_tau[0] % lags == edge_lag && res.side_made,
          $sformatf("testbench: best peak not on lag %0d of its window or side-peak test not made", edge_lag));
  endtask

  // The true Galileo E1 length in the small build: 16 segments, 12 recomputed each group
  task case_e1();
    grd_sat sat0;
    grd_acq_req r;
    grd_acq_result res;
    sat0 = add_signal(0, 9, 4092, 0.125, 1.0 * BIN_HZ, 2, 0);
    start_ports();
    r = base_request(0, sat0, 2, 1, 1, 1, 1, 0, soon(0));
    r.handoff_en = 1;
    search(r, "E1 length, one bin", sat0, res, 1);
  endtask

  // Noise alone stays under the threshold and hands nothing off; the same threshold detects a
  // signal on the other port
  task case_noise();
    grd_sat sat1;
    grd_sat other;
    grd_acq_req r;
    grd_acq_result res;
    int len;
    bit large_build;
    large_build = POINTS == LARGE_FFT_POINTS;
    len = large_build ? 1023 : 256;
    other = add_signal(0, 12, len, 0.0, 0.0);
    sat1 = add_signal(1, 13, len, 0.5, 2.0 * BIN_HZ);
    start_ports();

    r = base_request(0, other, 2, 1, 4, 0, 5, 1, soon(0));
    r.handoff_en = 1;
    r.thresh = 16 * 8;
    search(r, "noise only", null, res, 0);
    if (res != null)
      note($sformatf("noise only: best cell %0.2f times the floor, threshold %0.2f", real'(res.peak_power[0]) /
                     real'(res.noise_floor), real'(r.thresh) / 16.0));

    r = base_request(1, sat1, 2, 1, 4, 0, 5, 1, soon(1));
    r.handoff_en = 1;
    r.thresh = 16 * 8;
    search(r, "signal at the same threshold", sat1, res, 1);
  endtask

  // Register reset values and read-back
  task check_registers();
    bit [31:0] value;
    bit [31:0] expected;
    for (bit [11:0] offset = 12'hA00; offset <= 12'hA54; offset += 4) begin
      reg_read(offset, value);
      if (!regs.read(offset, expected)) expected = 0;
      if (offset == ACQ_STATUS) expected = 0;
      check(value == expected, $sformatf("register 0x%03h reads 0x%08h after reset, expected 0x%08h", offset, value,
                                         expected));
    end
    for (bit [11:0] offset = 12'hA00; offset <= 12'hA44; offset += 4) begin
      if (offset == ACQ_CMD || offset == ACQ_STATUS) continue;
      reg_write(offset, rng.next32());
      reg_read(offset, value);
      void'(regs.read(offset, expected));
      check(value == expected, $sformatf("register 0x%03h reads 0x%08h, written fields give 0x%08h", offset, value,
                                         expected));
    end
    reg_write(12'hA58, 32'hFFFF_FFFF);
    reg_read(12'hA58, value);
    check(value == 0, $sformatf("unmapped 0x A58 reads 0x%08h", value));
    regs.reset();
    write_request(regs.request());
  endtask

  // A GO the model refuses: SLVERR, REFUSE, the refusal count, and no record
  task refuse(grd_acq_req r, grd_acq_status_e status, string what);
    search_t s;
    bit [31:0] value;
    write_request(r);
    check(model.check(r, port_up[r.port < NP ? r.port : 0] && r.port < NP, r.port < NP ? w_of(r.port) : 0) == status,
          $sformatf("testbench: %s is not a %s request", what, status.name()));
    go(r, what, s);
    if (s != null) begin
      fail($sformatf("%s: accepted", what));
      return;
    end
    reg_read(ACQ_STATUS, value);
    check(value[11:8] == 4'(status), $sformatf("%s: REFUSE %0d, expected %0d", what, value[11:8], status));
    reg_read(ACQ_REFUSED, value);
    check(value == refused_total, $sformatf("%s: ACQ_REFUSED %0d, expected %0d", what, value, refused_total));
  endtask

  task abort_at_once(grd_acq_req r, string what);
    search_t s;
    grd_acq_result res;
    write_request(r);
    go(r, what, s);
    if (s == null) return;
    reg_write(ACQ_CMD, 32'h2);
    s.end_status = ACQ_ABORT;
    finish(s, res);
    reg_write(ACQ_CMD, 32'h4);
    model.flush();
  endtask

  // Every refusal of GO, BUSY and FLUSH while busy, multi-bit commands, ABORT and FLUSH while idle
  task case_requests();
    grd_sat sat0;
    grd_acq_req r;
    grd_acq_req good;
    grd_acq_result res;
    search_t s;
    bit [31:0] value;
    bit [31:0] unused;
    bit error;
    sat0 = add_signal(0, 5, 300, 0.5, 0.0);
    check_registers();
    start_ports();
    good = base_request(0, sat0, 2, 1, 1, 0, 3, 0, soon(0));

    // Negative DOP_MIN is accepted; both are aborted at once
    r = good.copy();
    r.dop_min = -1;
    r.dop_bins = 1;
    r.start = soon(0);
    abort_at_once(r, "DOP_MIN -1");
    r = good.copy();
    r.dop_min = -128;
    r.dop_bins = 256 - 128;
    r.start = soon(0);
    abort_at_once(r, "DOP_MIN -128, 128 bins");

    r = good.copy();
    r.port = NP;
    refuse(r, ACQ_PARAM, "port beyond the build");
    r = good.copy();
    r.len = 255;
    refuse(r, ACQ_PARAM, "LEN 255");
    r = good.copy();
    r.len = 16385;
    refuse(r, ACQ_PARAM, "LEN 16,385");
    r = good.copy();
    r.spc_log2 = 3;
    refuse(r, ACQ_PARAM, "SPC_LOG2 3");
    r = good.copy();
    r.coh = 0;
    refuse(r, ACQ_PARAM, "COH 0");
    r = good.copy();
    r.noncoh = 0;
    refuse(r, ACQ_PARAM, "NONCOH 0");
    r = good.copy();
    r.noncoh = 33;
    refuse(r, ACQ_PARAM, "NONCOH 33");
    r = good.copy();
    r.dop_bins = 0;
    refuse(r, ACQ_PARAM, "DOP_BINS 0");
    r = good.copy();
    r.dop_min = 120;
    r.dop_bins = 9;
    refuse(r, ACQ_PARAM, "bins past 127");
    r = good.copy();
    r.len = model.capture_size / 8 + 1;
    refuse(r, ACQ_LONG, "code over half the capture");
    r = good.copy();
    r.len = model.capture_size / 8;
    r.noncoh = 2;
    refuse(r, ACQ_SPAN, "span over the capture");
    r = good.copy();
    r.start = w_of(0) - 8;
    refuse(r, ACQ_LATE, "start already written");

    // Bins up to 127 and a code of half the capture are accepted; both are aborted at once
    r = good.copy();
    r.dop_min = 126;
    r.dop_bins = 2;
    r.start = soon(0);
    abort_at_once(r, "bins up to 127");
    r = good.copy();
    r.len = model.capture_size / 8;
    r.start = soon(0);
    abort_at_once(r, "code of half the capture");

    // BUSY while a search runs, FLUSH refused while busy, the search unharmed
    r = good.copy();
    r.start = soon(0, 2000);
    write_request(r);
    go(r, "search under way", s);
    if (s == null) return;
    reg_access(1, ACQ_CMD, 32'h1, unused, error);
    check(error, "GO while busy answered OKAY");
    refused_total++;
    reg_read(ACQ_STATUS, value);
    check(value[0] && value[11:8] == 4'(ACQ_BUSY), $sformatf("ACQ_STATUS 0x%08h after GO while busy", value));
    reg_access(1, ACQ_CMD, 32'h4, unused, error);
    check(error, "FLUSH while busy answered OKAY");
    refused_total++;
    reg_read(ACQ_REFUSED, value);
    check(value == refused_total, $sformatf("ACQ_REFUSED %0d, expected %0d", value, refused_total));
    reg_access(1, ACQ_CMD, 32'h3, unused, error);
    check(error, "GO and ABORT together answered OKAY");
    reg_access(1, ACQ_CMD, 32'h6, unused, error);
    check(error, "ABORT and FLUSH together answered OKAY");
    reg_read(ACQ_STATUS, value);
    check(value[0], "a command with two bits set stopped the search");
    s.sat = sat0;
    finish(s, res);
    reg_read(ACQ_STATUS, value);
    check(!value[0] && value[7:4] == 0 && value[12], $sformatf("ACQ_STATUS 0x%08h after the search", value));

    // ABORT while idle changes nothing; FLUSH while idle clears the cache
    reg_write(ACQ_CMD, 32'h2);
    reg_read(ACQ_STATUS, value);
    check(value[12], "ABORT while idle cleared the cache");
    reg_write(ACQ_CMD, 32'h4);
    model.flush();
    reg_read(ACQ_STATUS, value);
    check(!value[12], "FLUSH while idle left the cache valid");

    // START equal to the write index, with the port held, is accepted
    stream_on[0] = 0;
    repeat (8) @(posedge clk);
    r = good.copy();
    r.start = w_of(0);
    r.tag = 77;
    write_request(r);
    go(r, "START at the write index", s);
    stream_on[0] = 1;
    if (s != null) begin
      s.sat = sat0;
      finish(s, res);
    end
    reg_read(ACQ_RECORDS, value);
    check(value == records_taken, $sformatf("ACQ_RECORDS %0d, %0d records taken", value, records_taken));
  endtask

  // Reacquisition requests: the queue of four, the drop counter, refused entries and hand-off to the
  // entry's channel
  task case_reacq();
    grd_sat sat0;
    grd_sat sat1;
    grd_acq_req r;
    grd_acq_result res;
    acq_reacq_t entries[$];
    search_t ahead;
    int channels[$];
    bit [31:0] value;
    longint unsigned first_w[$];
    sat0 = add_signal(0, 20, 300, 0.5, 1.25 * BIN_HZ);
    sat1 = add_signal(1, 21, 256, 0.5, 0.5 * BIN_HZ, 2, 1);
    start_ports();

    // Request fields other than the entry's from the registers
    r = base_request(0, sat0, 2, 1, 2, 0, 3, 2, 0);
    r.handoff_en = 1;
    write_request(r);
    reg_write(ACQ_CTRL, 32'h1);

    // Requests while REACQ_EN is clear are left to the host
    for (int k = 0; k < 2; k++) begin
      acq_reacq_t e;
      e = '0;
      e.ch = CH_W'(20 + k);
      e.code_slot = 20;
      e.code_len = 300;
      @(negedge clk);
      reacq_valid = 1'b1;
      reacq = e;
      @(negedge clk);
      reacq_valid = 1'b0;
      repeat (3) @(negedge clk);
    end
    check(reacq_events == 2, $sformatf("%0d reacquisition events for 2 requests", reacq_events));
    reg_read(ACQ_STATUS, value);
    check(value[18:16] == 0, $sformatf("ACQ_STATUS shows %0d queued requests with REACQ_EN clear", value[18:16]));
    check(got_recs.size() == 0, "a request was served with REACQ_EN clear");

    // Five requests during a search with REACQ_EN set: four queued, one dropped
    r.start = soon(0);
    write_request(r);
    go(r, "search ahead of the queue", ahead);
    reg_write(ACQ_CTRL, 32'h3);
    for (int k = 0; k < 5; k++) begin
      acq_reacq_t e;
      e = '0;
      e.ch = CH_W'(3 + k);
      e.port = PORT_W'(k % 2);
      e.code_slot = (k % 2 == 0) ? 20 : 21;
      e.code_len = (k % 2 == 0) ? 300 : 256;
      e.boc_ratio = (k % 2 == 0) ? 0 : 2;
      e.boc_cos = k % 2;
      if (k == 2) e.code_len = 100;
      @(negedge clk);
      reacq_valid = 1'b1;
      reacq = e;
      @(negedge clk);
      reacq_valid = 1'b0;
      if (k < 4) entries.push_back(e);
      repeat (3) @(negedge clk);
    end
    check(reacq_events == 7, $sformatf("%0d reacquisition events for 7 requests", reacq_events));
    reg_read(ACQ_STATUS, value);
    check(value[18:16] == 4, $sformatf("ACQ_STATUS shows %0d queued requests, expected 4", value[18:16]));
    reg_read(ACQ_REACQ_DROPS, value);
    check(value == 1, $sformatf("ACQ_REACQ_DROPS %0d, expected 1", value));
    if (ahead != null) begin
      ahead.sat = sat0;
      finish(ahead, res);
    end else begin
      fail("the search ahead of the queue was refused");
    end

    // Served in arrival order after it; the third is refused for its length
    foreach (entries[k]) begin
      search_t s;
      grd_acq_req q;
      q = regs.request();
      q.reacq = 1;
      q.port = entries[k].port;
      q.code_slot = entries[k].code_slot;
      q.len = entries[k].code_len;
      q.boc_ratio = entries[k].boc_ratio;
      q.boc_cos = entries[k].boc_cos;
      q.handoff_ch = entries[k].ch;
      s = new();
      s.req = q;
      s.what = $sformatf("reacquisition %0d (channel %0d)", k, entries[k].ch);
      s.reacq_first_w = w_of(q.port) > 64'd2000 ? w_of(q.port) - 2000 : 0;
      s.end_status = (k == 2) ? ACQ_PARAM : ACQ_DONE;
      s.check_detect = (k != 2);
      s.expect_detect = 1;
      if (k != 2) begin
        image_code(q.code_slot, q.len, s.code);
        s.hit = model.lookup(q);
      end else begin
        s.hit = 0;
      end
      finish(s, res);
    end
    reg_read(ACQ_STATUS, value);
    check(value[18:16] == 0, $sformatf("ACQ_STATUS shows %0d queued requests after serving them", value[18:16]));

    // One more while enabled: a loss of lock on channel 11 is reacquired at once
    begin
      acq_reacq_t e;
      search_t s;
      grd_acq_req q;
      e = '0;
      e.ch = 11;
      e.port = 0;
      e.code_slot = 20;
      e.code_len = 300;
      q = regs.request();
      q.reacq = 1;
      q.port = 0;
      q.code_slot = 20;
      q.len = 300;
      q.boc_ratio = 0;
      q.boc_cos = 0;
      q.handoff_ch = 11;
      s = new();
      s.req = q;
      s.what = "reacquisition after a loss of lock";
      s.reacq_first_w = w_of(0);
      s.end_status = ACQ_DONE;
      s.check_detect = 1;
      s.expect_detect = 1;
      @(negedge clk);
      reacq_valid = 1'b1;
      reacq = e;
      @(negedge clk);
      reacq_valid = 1'b0;
      image_code(20, 300, s.code);
      s.hit = model.lookup(q);
      s.sat = sat0;
      finish(s, res);
    end
  endtask

  // ABORT while waiting for the start, while capturing and while searching; the search after runs
  task case_abort();
    grd_sat sat0;
    grd_acq_req r;
    grd_acq_result res;
    search_t s;
    sat0 = add_signal(0, 30, 512, 0.5, 2.0 * BIN_HZ);
    start_ports();
    for (int phase = 0; phase < 3; phase++) begin
      r = base_request(0, sat0, 2, 1, 2, 1, 3, 1, soon(0, phase == 0 ? 4000 : 200));
      r.handoff_en = 1;
      write_request(r);
      go(r, $sformatf("abort %0d", phase), s);
      if (s == null) return;
      case (phase)
        0: repeat (200) @(posedge clk);
        1: wait_index(0, r.start + model.capture_span(r) / 2);
        default: begin
          wait_index(0, r.start + model.capture_span(r));
          repeat (POINTS * 5) @(posedge clk);
        end
      endcase
      begin
        longint unsigned abort_cycle;
        int unsigned records_before;
        records_before = rec_valid_cycle.size();
        abort_cycle = cycle;
        reg_write(ACQ_CMD, 32'h2);
        s.end_status = ACQ_ABORT;
        // The record follows once the pipeline has drained, 2 N + 64 cycles
        while (rec_valid_cycle.size() == records_before && cycle < abort_cycle + 64'(4 * POINTS)) @(posedge clk);
        if (rec_valid_cycle.size() > records_before) begin
          longint unsigned took;
          took = rec_valid_cycle[records_before] - abort_cycle;
          note($sformatf("abort %0d: record %0d cycles after the ABORT write", phase, took));
          check(took <= 64'(2 * POINTS + 64 + 8), $sformatf("abort %0d: record %0d cycles after ABORT, more than 2 N + 64",
                                                            phase, took));
        end
      end
      finish(s, res);
      // The cache state after a cut search is not specified, so it is flushed
      reg_write(ACQ_CMD, 32'h4);
      model.flush();
    end
    r = base_request(0, sat0, 2, 1, 2, 1, 3, 1, soon(0));
    r.handoff_en = 1;
    search(r, "search after the aborts", sat0, res, 1);
  endtask

  // Port down before the start and during the capture ends the request, and the engine then
  // searches again; after the capture the port does not matter, and a re-alignment far ahead
  // leaves the hand-off out
  task case_port();
    grd_sat sat0;
    grd_acq_req r;
    grd_acq_result res;
    search_t s;
    sat0 = add_signal(0, 31, 256, 0.5, 1.0 * BIN_HZ);
    start_ports();
    for (int phase = 0; phase < 3; phase++) begin
      r = base_request(0, sat0, 2, 1, 2, 0, 3, 0, soon(0, phase == 0 ? 3000 : 200));
      r.handoff_en = 1;
      write_request(r);
      go(r, $sformatf("port down %0d", phase), s);
      if (s == null) return;
      case (phase)
        0: repeat (300) @(posedge clk);
        1: wait_index(0, r.start + model.capture_span(r) / 3);
        default: wait_index(0, r.start + model.capture_span(r) + 20);
      endcase
      go_down_req[0] = 1;
      repeat (50) @(posedge clk);
      come_up_index[0] = w_of(0) + ((phase == 2) ? (64'd1 << 33) : 64'd3000);
      come_up_req[0] = 1;
      repeat (10) @(posedge clk);
      if (phase < 2) begin
        s.end_status = ACQ_PORT;
        finish(s, res);
        // The cache state after a cut search is not specified, so it is flushed
        reg_write(ACQ_CMD, 32'h4);
        model.flush();
        r = base_request(0, sat0, 2, 1, 1, 0, 3, 0, soon(0));
        search(r, $sformatf("search after port down %0d", phase), sat0, res, 1);
      end else begin
        s.sat = sat0;
        s.check_detect = 1;
        s.expect_detect = 1;
        finish(s, res);
      end
    end

    // GO on a down port is refused
    go_down_req[1] = 1;
    repeat (20) @(posedge clk);
    r = base_request(1, sat0, 2, 1, 1, 0, 1, 0, soon(1));
    refuse(r, ACQ_PORT, "port down");
  endtask

  // Cache: a rewritten code without FLUSH keeps the cached segments, FLUSH and a new scale mask
  // miss, and the code is copied when the request is accepted
  task case_cache();
    grd_sat sat0;
    grd_acq_req r;
    grd_acq_result res;
    search_t s;
    bit new_code[];
    int len;
    int words;
    bit large_build;
    large_build = POINTS == LARGE_FFT_POINTS;
    len = large_build ? 4600 : 1280;
    sat0 = add_signal(0, 40, len, 0.25, 0.5 * BIN_HZ, 2, 0);
    start_ports();
    r = base_request(0, sat0, 2, 1, 1, 0, 1, 1, soon(0));
    search(r, "cache fill", sat0, res, 1);

    // Rewrite the slot without FLUSH: cached segments stay, later ones use the new code
    new_code = new[len];
    foreach (new_code[k]) new_code[k] = rng.next32() >> 31;
    code_to_image(40, new_code);
    r.start = soon(0);
    r.tag = 1;
    search(r, "stale cache after a rewrite", null, res);
    check(res != null && res.cache_hit, "same tag after a rewrite without FLUSH missed the cache");

    reg_write(ACQ_CMD, 32'h4);
    model.flush();
    r.start = soon(0);
    r.tag = 2;
    search(r, "after FLUSH", null, res);
    check(res != null && !res.cache_hit, "search after FLUSH hit the cache");

    r.scale_code = r.scale_code ^ 13'h0001;
    r.start = soon(0);
    r.tag = 3;
    search(r, "new code scale mask", null, res);
    check(res != null && !res.cache_hit, "a new ACQ_SCALE_CODE hit the cache");

    // Put the signal's code back once the engine has read the slot: the search uses its copy
    reg_write(ACQ_CMD, 32'h4);
    model.flush();
    r.start = soon(0, 3000);
    r.tag = 4;
    write_request(r);
    words = (len + CODE_WORD_BITS - 1) / CODE_WORD_BITS;
    begin
      longint unsigned reads_before;
      reads_before = code_reads;
      go(r, "code rewritten after the copy", s);
      if (s == null) return;
      while (code_reads < reads_before + 64'(words)) @(posedge clk);
      repeat (50) @(posedge clk);
    end
    code_to_image(40, sat0.code);
    finish(s, res);
  endtask

  // Core reset in the middle of a search: no record, the cache is gone, the next search runs
  task case_reset();
    grd_sat sat0;
    grd_acq_req r;
    grd_acq_result res;
    search_t s;
    bit [31:0] value;
    sat0 = add_signal(0, 50, 512, 0.5, 3.0 * BIN_HZ);
    start_ports();
    r = base_request(0, sat0, 2, 1, 1, 2, 3, 0, soon(0));
    search(r, "before the reset", sat0, res, 1);

    r.start = soon(0);
    write_request(r);
    go(r, "cut by reset", s);
    wait_index(0, r.start + model.capture_span(r));
    repeat (POINTS * 3) @(posedge clk);
    reset_dut(5);
    repeat (POINTS * 20) @(posedge clk);
    check(got_recs.size() == 0, "a record after the reset for the search it cut");
    check(handoff_got.size() == 0, "a hand-off after the reset for the search it cut");
    reg_read(ACQ_STATUS, value);
    check(value == 0, $sformatf("ACQ_STATUS 0x%08h after the reset", value));

    r = base_request(0, sat0, 2, 1, 1, 2, 3, 0, soon(0));
    search(r, "after the reset", sat0, res, 1);
    check(res != null && !res.cache_hit, "the cache survived a core reset");
  endtask

  // Amplitude of a signal at a C/N0 (dB-Hz) against the generator's noise of one port
  function real amplitude_at(int p, real cn0_dbhz);
    return $sqrt(2.0 * gen.noise_sigma[p] * gen.noise_sigma[p] * $pow(10.0, cn0_dbhz / 10.0) / GRD_FS_NOMINAL);
  endfunction

  // BPSK and BOC(1,1) memory codes at 45, 55 and 60 dB-Hz with the register defaults: the best
  // peak on the signal, detection, the side-peak test passing on a BOC main peak, the hand-off
  // START and the search time, and no clipping in the data transform, the coherent sum or the
  // inverse transform of the model
  task case_strong();
    real levels[3] = '{45.0, 55.0, 60.0};
    bit large_build;
    int slot;
    large_build = POINTS == LARGE_FFT_POINTS;
    start_ports();
    slot = 10;
    for (int boc = 0; boc < 2; boc++) begin
      foreach (levels[k]) begin
        grd_sat sat;
        grd_acq_req r;
        grd_acq_result res;
        string what;
        int len;
        int noncoh;
        len = (boc != 0) ? (large_build ? 4092 : 1280) : (large_build ? 2046 : 1023);
        noncoh = (boc != 0) ? 2 : 4;
        what = $sformatf("%s at %0.0f dB-Hz", (boc != 0) ? "BOC(1,1)" : "BPSK", levels[k]);
        sat = add_signal(0, slot, len, amplitude_at(0, levels[k]), 1.5 * BIN_HZ, (boc != 0) ? 2 : 0, 0);
        slot++;
        r = base_request(0, sat, 2, 1, noncoh, 0, 2, 1, soon(0));
        r.handoff_en = 1;
        search(r, what, sat, res, 1);
        sat.amp = 0.0;
        if (res == null) continue;
        note($sformatf("%s: amplitude %0.3f, largest block exponent %0d, largest inverse power %0d, %0d band cells, clips %0d/%0d/%0d, power shift %0d",
                       what, amplitude_at(0, levels[k]), model.exponent_max, model.inverse_max, res.band_cells,
                       model.data_clips, model.sum_clips, model.inverse_clips,
                       (res.peak_power[0] >> 32) == 0 ? 0 : grd_acq_model::bit_length(res.peak_power[0]) - 32));
        check(model.data_clips == 0 && model.sum_clips == 0 && model.inverse_clips == 0,
              $sformatf("%s: the model clips %0d data, %0d coherent-sum and %0d inverse outputs", what,
                        model.data_clips, model.sum_clips, model.inverse_clips));
        check(model.inverse_max < (64'd1 << 30), $sformatf("%s: inverse power %0d", what, model.inverse_max));
        check(res.band_cells > 0, $sformatf("%s: no cells left out of the noise floor", what));
        if (boc != 0)
          check(res.side_made && res.side_ok, $sformatf("%s: side-peak test made %0d, passed %0d (side %0.3f of the peak)",
                                                        what, res.side_made, res.side_ok,
                                                        real'(res.side_power) / real'(res.peak_power[0])));
      end
    end
  endtask

  // Two copies of one code on one port at one Doppler, 1.5 chips apart: both peaks come from one
  // row and their noise-floor bands overlap, so the lags of the earlier entry's band stay out of
  // the later one's
  task case_band();
    grd_sat sat0;
    grd_sat sat1;
    grd_acq_req r;
    grd_acq_result res;
    sat0 = add_signal(0, 10, 1023, 0.5, 1.0 * BIN_HZ);
    sat1 = add_signal(0, 11, 1023, 0.35, 1.0 * BIN_HZ);
    sat1.code = sat0.code;
    sat1.code_phase0 = sat0.code_phase0 + 1.5;
    start_ports();
    r = base_request(0, sat0, 2, 1, 1, 0, 3, 1, soon(0));
    search(r, "two copies 1.5 chips apart", sat0, res, 1);
    if (res == null) return;
    note($sformatf("two copies: %0d band cells, %0d lags left to an earlier entry's band", res.band_cells,
                   model.band_overlaps));
    check(model.band_overlaps > 0, "testbench: the bands of the two peaks do not overlap");
  endtask

  // BPSK codes at 2.046 and 4.092 Mchip/s, so two and one decimated samples per chip
  task case_spc();
    grd_sat sat0;
    grd_sat sat1;
    grd_acq_req r;
    grd_acq_result res;
    bit large_build;
    int base_len;
    large_build = POINTS == LARGE_FFT_POINTS;
    base_len = large_build ? 2046 : 512;
    sat0 = add_signal(0, 12, base_len * 2, 0.5, 1.5 * BIN_HZ);
    sat0.chip_rate = 2.046e6 * (1.0 + 1.5 * BIN_HZ / 1575.42e6);
    sat1 = add_signal(1, 13, base_len * 4, 0.5, -2.25 * BIN_HZ);
    sat1.chip_rate = 4.092e6 * (1.0 - 2.25 * BIN_HZ / 1575.42e6);
    start_ports();

    r = base_request(0, sat0, 1, 1, 1, 1, 2, 1, soon(0));
    r.handoff_en = 1;
    search(r, "BPSK at 2.046 Mchip/s", sat0, res, 1);

    r = base_request(1, sat1, 0, 1, 1, -3, 2, 2, soon(1));
    search(r, "BPSK at 4.092 Mchip/s", sat1, res, 1);
  endtask

  // BOC codes below two samples a sub-chip, by GO and by a reacquisition entry: refused with status
  // BOC, counted, no search and no hand-off. PARAM goes ahead of BOC, and BOC ahead of LONG. A
  // BOC(1,1) search at four samples a chip right after each refusal runs to its end.
  task case_boc_rule();
    grd_sat sat0;
    grd_sat sat1;
    grd_acq_req r;
    grd_acq_req good;
    grd_acq_result res;
    bit [31:0] value;
    int unsigned handoffs_before;
    int unsigned done_before;
    int flushes_refused;
    bit large_build;
    int len;
    large_build = POINTS == LARGE_FFT_POINTS;
    len = large_build ? 2046 : 1023;
    sat0 = add_signal(0, 16, len, 0.35, 1.5 * BIN_HZ, 2, 0);
    sat1 = add_signal(1, 17, large_build ? 1024 : 512, 0.5, -1.0 * BIN_HZ);
    sat1.chip_rate = 2.046e6 * (1.0 - 1.0 * BIN_HZ / 1575.42e6);
    stream_period[0] = 400.0 / 32.736;
    start_ports();

    good = base_request(0, sat0, 2, 1, 1, 1, 2, 1, soon(0));
    good.handoff_en = 1;

    // Refused GO writes leave no record and no hand-off
    check(got_recs.size() == 0, "testbench: records left before the refusals");
    handoffs_before = handoff_got.size();
    r = good.copy();
    r.spc_log2 = 1;
    refuse(r, ACQ_BOC, "BOC(1,1) at two samples a chip");
    r = good.copy();
    r.spc_log2 = 0;
    refuse(r, ACQ_BOC, "BOC(1,1) at one sample a chip");
    r = good.copy();
    r.boc_ratio = 1;
    r.spc_log2 = 0;
    refuse(r, ACQ_BOC, "BOC_RATIO 1 at one sample a chip");
    r = good.copy();
    r.boc_ratio = 4;
    refuse(r, ACQ_BOC, "BOC_RATIO 4 at four samples a chip");
    r = good.copy();
    r.boc_ratio = 31;
    refuse(r, ACQ_BOC, "BOC_RATIO 31");
    r = good.copy();
    r.spc_log2 = 3;
    refuse(r, ACQ_PARAM, "BOC(1,1) with SPC_LOG2 3");
    r = good.copy();
    r.boc_ratio = 4;
    r.len = model.capture_size / 8 + 1;
    refuse(r, ACQ_BOC, "BOC_RATIO 4 with a code over half the capture");

    // The boundary is accepted: BOC_RATIO 1 at two samples a chip
    r = good.copy();
    r.boc_ratio = 1;
    r.spc_log2 = 1;
    r.start = soon(0);
    abort_at_once(r, "BOC_RATIO 1 at two samples a chip");
    repeat (2000) @(posedge clk);
    check(got_recs.size() == 0 && handoff_got.size() == handoffs_before,
          $sformatf("refused BOC requests left %0d records and %0d hand-offs", got_recs.size(),
                    handoff_got.size() - handoffs_before));

    // Allowed request right after the refusals
    r = good.copy();
    r.start = soon(0);
    search(r, "BOC(1,1) at four samples a chip after the refusals", sat0, res, 1);
    check(res != null && res.side_made && res.side_ok, "BOC(1,1) after the refusals: side-peak test not made or failed");

    // The same code again from the cache, so that the refused entry below follows a cache hit
    r = good.copy();
    r.start = soon(0);
    search(r, "BOC(1,1) again from the code cache", sat0, res, 1);
    check(res != null && res.cache_hit, "BOC(1,1) again: the code spectrum was not taken from the cache");

    // A reacquisition entry for a BOC(1,1) channel while the registers give two samples a chip
    r = base_request(1, sat1, 1, 1, 1, -2, 3, 1, 0);
    r.handoff_en = 1;
    write_request(r);
    reg_write(ACQ_CTRL, 32'h3);
    begin
      acq_reacq_t e;
      search_t s;
      grd_acq_req q;
      e = '0;
      e.ch = 9;
      e.port = 0;
      e.code_slot = CODE_SLOT_W'(sat0.code_slot);
      e.code_len = CODE_LEN_W'(sat0.len);
      e.boc_ratio = 2;
      e.boc_cos = 0;
      q = regs.request();
      q.reacq = 1;
      q.port = 0;
      q.code_slot = sat0.code_slot;
      q.len = sat0.len;
      q.boc_ratio = 2;
      q.boc_cos = 0;
      q.handoff_ch = 9;
      s = new();
      s.req = q;
      s.what = "reacquisition of a BOC(1,1) channel at two samples a chip";
      s.reacq_first_w = w_of(0);
      s.end_status = ACQ_BOC;
      s.check_detect = 0;
      s.hit = 0;
      check(model.check(q, 1, 0) == ACQ_BOC, "testbench: the reacquisition entry is not a BOC refusal");
      done_before = done_events;
      @(negedge clk);
      reacq_valid = 1'b1;
      reacq = e;
      @(negedge clk);
      reacq_valid = 1'b0;
      finish(s, res);
      refused_total++;
      check(done_events == done_before + 1, $sformatf("%0d done events for the refused entry", done_events - done_before));

      // FLUSH writes swept across the entry's checks, so that a refused FLUSH meets the entry's
      // verdict in one cycle and both are counted
      flushes_refused = 0;
      for (int delay = 0; delay < 12; delay++) begin
        bit error;
        bit [31:0] unused;
        s = new();
        s.req = q;
        s.what = $sformatf("refused entry with a FLUSH %0d cycles later", delay);
        s.reacq_first_w = w_of(0);
        s.end_status = ACQ_BOC;
        s.check_detect = 0;
        s.hit = 0;
        fork
          begin
            @(negedge clk);
            reacq_valid = 1'b1;
            reacq = e;
            @(negedge clk);
            reacq_valid = 1'b0;
          end
          begin
            repeat (delay) @(negedge clk);
            reg_access(1, ACQ_CMD, 32'h4, unused, error);
          end
        join
        if (error) flushes_refused++;
        else model.flush();
        refused_total += error ? 2 : 1;
        finish(s, res);
      end
      note($sformatf("%0d of 12 FLUSH writes refused while the entry was under check", flushes_refused));
      check(flushes_refused > 0, "testbench: no FLUSH met the entry's checks");
    end
    reg_write(ACQ_CTRL, 32'h1);
    reg_read(ACQ_STATUS, value);
    check(value[7:4] == 4'(ACQ_BOC), $sformatf("ACQ_STATUS last status %0d after the refused entry", value[7:4]));
    check(value[0] == 1'b0, "ACQ_STATUS busy after the refused entry");
    reg_read(ACQ_REFUSED, value);
    check(value == refused_total, $sformatf("ACQ_REFUSED %0d after the refused entry, expected %0d", value,
                                            refused_total));

    // Allowed request right after the refused entry
    r = base_request(1, sat1, 1, 1, 1, -2, 3, 1, soon(1));
    r.handoff_en = 1;
    search(r, "BPSK at two samples a chip after the refused entry", sat1, res, 1);
  endtask

  task run(string case_name);
    case (case_name)
      "bins": case_bins();
      "boc": case_boc();
      "e1": case_e1();
      "side_edge": case_side_edge();
      "noise": case_noise();
      "requests": case_requests();
      "reacq": case_reacq();
      "abort": case_abort();
      "port": case_port();
      "cache": case_cache();
      "reset": case_reset();
      "strong": case_strong();
      "band": case_band();
      "spc": case_spc();
      "boc_rule": case_boc_rule();
      default: begin
        $display("TEST FAILED: unknown case '%s'", case_name);
        $fatal(1, "unknown case");
      end
    endcase
  endtask
endclass
