// Dump ring of grd_dma: record layout, pointer rules, full ring, drops, error responses and CLEAR
module tb_dma;
  import grd_pkg::*;
  import grd_model_pkg::*;
  import grd_tb_pkg::*;

  localparam int REC_BYTES = DUMP_BEATS * AXI_DATA_W / 8;

  // Clock, reset and watchdog
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = 400_000;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_cycles) begin
      $display("TEST FAILED: cycle watchdog at %0d core cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Verdicts
  int unsigned errors = 0;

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

  // Seeds
  bit [63:0] seed;
  grd_rng    mem_rng;
  grd_rng    test_rng;

  initial begin
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    seed = 64'(value);
    mem_rng = new(seed ^ 64'h2222);
    test_rng = new(seed ^ 64'h3333);
  end

  `include "bfm/grd_axi_mem.svh"

  // Ring settings driven as the register file would
  logic                  ring_enable = 1'b0;
  logic [AXI_ADDR_W-1:0] ring_base = '0;
  logic [4:0]            ring_size_log2 = 5'd0;
  logic [23:0]           ring_rptr = '0;
  logic [23:0]           ring_thresh = '0;
  logic                  ring_clear = 1'b0;
  ring_cfg_t    [3:0]      ring_cfg;
  logic         [3:0]      ring_clear_v;
  ring_status_t [3:0]      ring_status;
  logic         [3:0]      ring_full;
  logic         [3:0][1:0] ring_resp;
  logic         [2:0]      evt_thresh;
  logic         [3:0]      ring_stop;

  always_comb begin
    ring_cfg = '0;
    ring_cfg[RING_DUMP] = {ring_enable, ring_base, ring_size_log2, ring_rptr, ring_thresh};
    ring_clear_v = {3'b000, ring_clear};
  end

  // Completed dump records from the loop engine, and its dropped records
  logic           dump_valid = 1'b0;
  logic           dump_ready;
  dump_rec_t      dump_data;
  logic           dump_drop = 1'b0;
  logic           meas_ready;
  logic           acq_ready;
  logic           cmd_valid;
  logic           cmd_idle;
  cmd_t           cmd_data;

  grd_dma dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_dump_valid (dump_valid),
      .o_dump_ready (dump_ready),
      .i_dump       (dump_data),
      .i_dump_drop  (dump_drop),
      .i_meas_valid (1'b0),
      .o_meas_ready (meas_ready),
      .i_meas       ('0),
      .i_meas_drop  (1'b0),
      .i_acq_valid  (1'b0),
      .o_acq_ready  (acq_ready),
      .i_acq        ('0),
      .i_ring_cfg   (ring_cfg),
      .i_ring_clear (ring_clear_v),
      .o_ring_status(ring_status),
      .o_ring_full  (ring_full),
      .o_ring_resp  (ring_resp),
      .o_evt_thresh (evt_thresh),
      .o_ring_stop  (ring_stop),
      .o_cmd_valid  (cmd_valid),
      .i_cmd_ready  (1'b0),
      .o_cmd        (cmd_data),
      .i_cmd_rsp    ('0),
      .o_cmd_idle   (cmd_idle),
      .o_m_awvalid  (m_awvalid),
      .i_m_awready  (m_awready),
      .o_m_awid     (m_awid),
      .o_m_awaddr   (m_awaddr),
      .o_m_awlen    (m_awlen),
      .o_m_awsize   (m_awsize),
      .o_m_awburst  (m_awburst),
      .o_m_awcache  (m_awcache),
      .o_m_awprot   (m_awprot),
      .o_m_wvalid   (m_wvalid),
      .i_m_wready   (m_wready),
      .o_m_wdata    (m_wdata),
      .o_m_wstrb    (m_wstrb),
      .o_m_wlast    (m_wlast),
      .i_m_bvalid   (m_bvalid),
      .o_m_bready   (m_bready),
      .i_m_bid      (m_bid),
      .i_m_bresp    (m_bresp),
      .o_m_arvalid  (m_arvalid),
      .i_m_arready  (m_arready),
      .o_m_arid     (m_arid),
      .o_m_araddr   (m_araddr),
      .o_m_arlen    (m_arlen),
      .o_m_arsize   (m_arsize),
      .o_m_arburst  (m_arburst),
      .o_m_arcache  (m_arcache),
      .o_m_arprot   (m_arprot),
      .i_m_rvalid   (m_rvalid),
      .o_m_rready   (m_rready),
      .i_m_rid      (m_rid),
      .i_m_rdata    (m_rdata),
      .i_m_rresp    (m_rresp),
      .i_m_rlast    (m_rlast)
  );

  // Record source: random contents in every field of the dump and the loop results, including
  // the fields that the record leaves out; the low 24 bits of the index are a serial number, so
  // a record in memory names its dump
  typedef struct {
    dump_rec_t       r;
    int unsigned     seq;
    longint unsigned taken;
  } taken_t;

  dump_rec_t   src_q[$];
  int unsigned src_rate = 0;
  int unsigned drop_rate = 0;
  int unsigned serial = 0;
  taken_t      by_index[bit [63:0]];
  int unsigned taken_count = 0;
  int unsigned drop_pulses = 0;

  function automatic dump_rec_t random_rec();
    bit [$bits(dump_rec_t)-1:0] raw;
    dump_rec_t r;
    for (int k = 0; k < $bits(dump_rec_t); k += 32) raw[k+:32] = test_rng.next32();
    r = raw;
    serial++;
    r.dump.index = {test_rng.next32(), 8'(test_rng.range(0, 255)), 24'(serial)};
    return r;
  endfunction

  always @(posedge clk) begin : sources
    if (!rst_n) begin
      dump_valid <= 1'b0;
      dump_drop <= 1'b0;
      src_q.delete();
    end else begin
      if (dump_valid && dump_ready === 1'b1) begin
        taken_t t;
        t.r = src_q.pop_front();
        t.seq = taken_count++;
        t.taken = cycle;
        if (t.r != dump_data) fail("testbench: record payload moved");
        by_index[t.r.dump.index] = t;
      end else if (dump_valid && dump_ready !== 1'b0) begin
        fail("o_dump_ready unknown");
      end
      if (!(dump_valid && dump_ready !== 1'b1)) begin
        if (src_rate != 0 && test_rng.range(0, 999) < int'(src_rate)) src_q.push_back(random_rec());
        if (src_q.size() != 0) begin
          dump_valid <= 1'b1;
          dump_data <= src_q[0];
        end else begin
          dump_valid <= 1'b0;
          dump_data <= random_rec();
        end
      end

      // Records dropped ahead of the writer, one a cycle at most
      dump_drop <= drop_rate != 0 && test_rng.range(0, 999) < int'(drop_rate);
    end
  end

  // Reference of the dump ring, updated from what the design saw at each edge
  typedef struct {
    bit              ignored;
    int unsigned     num;
  } flight_t;

  longint unsigned m_size;
  int unsigned     m_cap;
  longint unsigned m_wptr = 0;
  longint unsigned m_issue = 0;
  bit              m_error = 0;
  bit [1:0]        m_resp = 0;
  flight_t         flights[$];
  int unsigned     okays_pending = 0;
  bit              expect_wptr_zero = 0;
  longint unsigned wptr_abs = 0;
  longint unsigned issued_abs = 0;
  longint unsigned consumed_abs = 0;
  longint unsigned consumed_hist[8];
  longint unsigned enable_low_cycle = 0;
  longint unsigned issued_total = 0;
  int unsigned     taken_base = 0;
  longint unsigned issued_base = 0;
  longint unsigned drops_total = 0;
  longint unsigned error_cycle = 0;
  int unsigned     stops_expected = 0;
  int unsigned     stops_seen = 0;
  int unsigned     thresh_expected = 0;
  int unsigned     thresh_seen = 0;
  int unsigned     okay_count = 0;
  int unsigned     error_count = 0;
  int unsigned     full_drops = 0;
  int unsigned     pulses_owed = 0;
  longint unsigned pulses_total = 0;
  longint unsigned pulse_drops = 0;

  logic            enable_prev = 0;
  logic [23:0]     rptr_prev = 0;
  logic [23:0]     wptr_prev = 0;
  logic [31:0]     drops_prev = 0;

  function automatic longint unsigned size_of(logic [4:0] size_log2);
    int unsigned l;
    l = size_log2;
    if (l < 12) l = 12;
    if (l > 24) l = 24;
    return longint'(1) << l;
  endfunction

  always @(posedge clk) begin : reference
    if (!rst_n) begin
      // Core reset: bursts in flight are abandoned and every count starts again
      enable_prev = 0;
      rptr_prev = 0;
      wptr_prev = 0;
      drops_prev = 0;
      flights.delete();
      m_wptr = 0;
      m_issue = 0;
      m_error = 0;
      okays_pending = 0;
      expect_wptr_zero = 0;
      wptr_abs = 0;
      issued_abs = 0;
      consumed_abs = 0;
      stops_expected = stops_seen;
      taken_base = taken_count;
      issued_base = issued_total;
      drops_total = 0;
      pulses_owed = 0;
      pulses_total = 0;
      pulse_drops = 0;
    end else begin
      m_size = size_of(ring_size_log2);
      m_cap = int'(m_size / REC_BYTES) - 1;

      // Pointers zeroed by CLEAR; responses in flight are ignored from here on
      if (ring_clear) begin
        check(!ring_enable, "testbench: CLEAR while enabled");
        m_wptr = 0;
        m_issue = 0;
        foreach (flights[k]) flights[k].ignored = 1;
        okays_pending = 0;
        expect_wptr_zero = ring_status[RING_DUMP].wptr != 0;
        wptr_abs = 0;
        issued_abs = 0;
        consumed_abs = 0;
        rptr_prev = 0;
      end

      // ENABLE set again: ERROR clears and the next record goes to WPTR
      if (ring_enable && !enable_prev) begin
        m_error = 0;
        m_issue = m_wptr;
        issued_abs = wptr_abs;
      end
      if (!ring_enable) enable_low_cycle = cycle;

      // Software read pointer
      if (ring_rptr != rptr_prev) begin
        longint unsigned delta;
        delta = (longint'(ring_rptr) - longint'(rptr_prev)) & (m_size - 1);
        consumed_abs += delta / REC_BYTES;
        check(consumed_abs <= wptr_abs, "testbench: RPTR moved past WPTR");
      end
      rptr_prev = ring_rptr;
      for (int k = 7; k > 0; k--) consumed_hist[k] = consumed_hist[k-1];
      consumed_hist[0] = consumed_abs;

      // Record bursts
      if (m_awvalid === 1'b1 && m_awready) begin
        flight_t f;
        check(m_awid == 4'(RING_DUMP), $sformatf("awid %0d, only the dump ring is in use", m_awid));
        check(m_awlen == 8'(DUMP_BEATS - 1), $sformatf("awlen %0d", m_awlen));
        f.ignored = m_error;
        f.num = mem_aw_count;
        if (!m_error) begin
          check(m_awaddr == ring_base + 32'(m_issue),
                $sformatf("burst at 0x%08h, the next record belongs at 0x%08h (base + WPTR side)", m_awaddr,
                          ring_base + 32'(m_issue)));
          m_issue = (m_issue + REC_BYTES) & (m_size - 1);
          issued_abs++;
          check(issued_abs - consumed_abs <= m_cap,
                $sformatf("burst issued into a full ring: %0d records unread or in flight, room for %0d",
                          issued_abs - consumed_abs, m_cap));
        end
        flights.push_back(f);
        issued_total++;
      end
      if (m_arvalid === 1'b1) fail("read issued, the command ring is disabled");

      // Write responses, in order for the one ID
      if (m_bvalid && m_bready === 1'b1) begin
        flight_t f;
        if (flights.size() == 0) begin
          fail("write response with no burst in flight");
        end else begin
          f = flights.pop_front();
          if (!f.ignored && m_bresp == AXI_RESP_OKAY) begin
            m_wptr = (m_wptr + REC_BYTES) & (m_size - 1);
            wptr_abs++;
            okays_pending++;
            okay_count++;
            if (ring_thresh != 0 && ((m_wptr - longint'(ring_rptr)) & (m_size - 1)) >= longint'(ring_thresh))
              thresh_expected++;
          end else if (!f.ignored) begin
            m_error = 1;
            m_resp = m_bresp;
            error_cycle = cycle;
            error_count++;
            stops_expected++;
            foreach (flights[k]) flights[k].ignored = 1;
          end
        end
      end

      // WPTR moves only by records answered OKAY
      if (ring_status[RING_DUMP].wptr != wptr_prev) begin
        longint unsigned delta;
        if (expect_wptr_zero && ring_status[RING_DUMP].wptr == 0) begin
          expect_wptr_zero = 0;
        end else begin
          delta = (longint'(ring_status[RING_DUMP].wptr) - longint'(wptr_prev)) & (m_size - 1);
          if (delta % REC_BYTES != 0 || delta / REC_BYTES > okays_pending) begin
            fail($sformatf("WPTR moved from 0x%0h to 0x%0h with %0d OKAY responses owed", wptr_prev,
                           ring_status[RING_DUMP].wptr, okays_pending));
          end else begin
            okays_pending -= int'(delta / REC_BYTES);
          end
        end
      end
      wptr_prev = ring_status[RING_DUMP].wptr;

      // Drops: records dropped ahead of the writer, which are counted first, then records that
      // met a disabled or stopped ring or had no room counting records in flight. A record may
      // wait in the writer's stage before its burst, so two records of slack are allowed, and
      // the read pointer of up to eight cycles ago.
      if (ring_status[RING_DUMP].drops != drops_prev) begin
        int unsigned count;
        int unsigned ahead;
        count = ring_status[RING_DUMP].drops - drops_prev;
        drops_total += count;
        ahead = (count < pulses_owed) ? count : pulses_owed;
        pulses_owed -= ahead;
        pulse_drops += ahead;
        count -= ahead;
        if (count != 0 && ring_enable && !m_error && cycle - enable_low_cycle > 8) begin
          full_drops += count;
          check(issued_abs + 2 - consumed_hist[7] >= m_cap,
                $sformatf("%0d records dropped with %0d of %0d slots taken", count,
                          issued_abs - consumed_abs, m_cap));
        end
      end
      drops_prev = ring_status[RING_DUMP].drops;
      if (dump_drop) begin
        pulses_owed++;
        pulses_total++;
      end

      // Events
      if (ring_stop[RING_DUMP] === 1'b1) begin
        stops_seen++;
        check(stops_seen <= stops_expected, "ring stopped with no error response");
      end
      check(ring_stop[3:1] == 3'b000, "stop of an unused ring");
      if (evt_thresh[RING_DUMP] === 1'b1) thresh_seen++;
      enable_prev = ring_enable;
    end
  end

  // Every burst in memory against its dump, in the order the dumps were taken
  int          last_burst_seq = -1;
  int unsigned bursts_checked = 0;

  function automatic bit expected_record(grd_beat_t beats[DUMP_BEATS], output taken_t t, output string why);
    grd_dump_rec got;
    grd_dump_rec want;
    got = new();
    got.unpack(beats);
    if (!by_index.exists(got.index)) begin
      why = $sformatf("record with index 0x%h matches no dump taken", got.index);
      return 0;
    end
    t = by_index[got.index];
    want = new();
    want.from_rec(t.r);
    why = got.diff(want);
    if (why != "") why = {$sformatf("dump %0d (got/expected):", t.seq), why};
    return why == "";
  endfunction

  always @(negedge clk) begin : bursts
    while (mem_bursts.size() != 0) begin
      grd_burst_t b;
      grd_beat_t  beats[DUMP_BEATS];
      taken_t     t;
      string      why;
      b = mem_bursts.pop_front();
      for (int k = 0; k < DUMP_BEATS; k++) beats[k] = mem_data[(b.addr + 32'(16 * k)) >> 4];
      if (!expected_record(beats, t, why)) begin
        fail($sformatf("burst %0d at 0x%08h: %s", b.num, b.addr, why));
      end else begin
        check(int'(t.seq) > last_burst_seq,
              $sformatf("dump %0d written after dump %0d: out of the order taken", t.seq, last_burst_seq));
        last_burst_seq = t.seq;
      end
      bursts_checked++;
    end
  end

  // Software side: reads the records below WPTR and advances RPTR
  bit          consume_on = 0;
  int          consume_gap_max = 120;
  int          last_read_seq = -1;
  int unsigned records_read = 0;

  task automatic consume_once();
    longint unsigned rptr;
    longint unsigned wptr;
    rptr = ring_rptr;
    wptr = ring_status[RING_DUMP].wptr;
    while (rptr != wptr) begin
      grd_beat_t beats[DUMP_BEATS];
      taken_t t;
      string why;
      for (int k = 0; k < DUMP_BEATS; k++) begin
        bit [AXI_ADDR_W-1:0] addr;
        addr = (ring_base + 32'(rptr) + 32'(16 * k)) >> 4;
        beats[k] = mem_data.exists(addr) ? mem_data[addr] : '0;
      end
      if (!expected_record(beats, t, why)) begin
        fail($sformatf("record read at offset 0x%0h: %s", rptr, why));
      end else begin
        check(int'(t.seq) > last_read_seq, $sformatf("record of dump %0d read after dump %0d", t.seq, last_read_seq));
        last_read_seq = t.seq;
      end
      records_read++;
      rptr = (rptr + REC_BYTES) & (size_of(ring_size_log2) - 1);
    end
    ring_rptr <= 24'(rptr);
  endtask

  initial begin : consumer
    forever begin
      @(posedge clk);
      if (consume_on && rst_n) begin
        repeat (test_rng.range(1, consume_gap_max)) @(posedge clk);
        if (consume_on) consume_once();
      end
    end
  end

  // Steps of the sequence
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Sources stopped and every burst answered
  task automatic quiesce(string what);
    bit busy;
    src_rate = 0;
    drop_rate = 0;
    do begin
      wait_cycles(20);
      busy = flights.size() != 0 || mem_aw_q.size() != 0 || mem_b_q.size() != 0 || mem_bursts.size() != 0;
      if (src_q.size() != 0 || dump_valid) busy = 1;
    end while (busy);
    wait_cycles(20);
    check(pulses_owed == 0 && pulse_drops == pulses_total,
          $sformatf("%s: %0d drops signalled ahead of the writer, %0d counted", what, pulses_total,
                    pulse_drops));
    check(okays_pending == 0, $sformatf("%s: WPTR behind by %0d OKAY responses", what, okays_pending));
    check(ring_status[RING_DUMP].wptr == 24'(m_wptr),
          $sformatf("%s: WPTR 0x%0h, expected 0x%0h", what, ring_status[RING_DUMP].wptr, m_wptr));
    check(taken_count - taken_base == issued_total - issued_base + drops_total - pulse_drops,
          $sformatf("%s: %0d dumps taken, %0d written and %0d dropped by the writer", what,
                    taken_count - taken_base, issued_total - issued_base, drops_total - pulse_drops));
    check(ring_status[RING_DUMP].error == m_error,
          $sformatf("%s: ERROR %0d, expected %0d", what, ring_status[RING_DUMP].error, m_error));
    note($sformatf("%s: %0d taken, %0d written, %0d dropped (%0d for room, %0d ahead of the writer), %0d read, WPTR 0x%0h",
                   what, taken_count, issued_total, drops_total, full_drops, pulse_drops, records_read, m_wptr));
  endtask

  task automatic configure(logic [4:0] size_log2, int unsigned thresh);
    longint unsigned size;
    size = size_of(size_log2);
    @(posedge clk);
    ring_enable <= 1'b0;
    @(posedge clk);
    ring_size_log2 <= size_log2;
    ring_base <= 32'h4000_0000 + 32'(size * longint'(test_rng.range(0, 7)));
    ring_thresh <= 24'(thresh);
    ring_clear <= 1'b1;
    ring_rptr <= '0;
    @(posedge clk);
    ring_clear <= 1'b0;
    @(posedge clk);
    ring_enable <= 1'b1;
    @(posedge clk);
  endtask

  // An error on one of the next bursts, the ring stopped, then enabled again
  task automatic error_episode(bit [1:0] resp, bit twice, string what);
    int unsigned first;
    int unsigned last;
    bit pending;
    longint unsigned limit;
    first = mem_aw_count + test_rng.range(2, 6);
    last = twice ? first + 1 : first;
    mem_err_burst[first] = resp;
    if (twice) mem_err_burst[first+1] = (resp == AXI_RESP_SLVERR) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;

    // A second error whose burst was not yet issued at the first stop stops
    // the ring again after ENABLE, and is handled the same way
    do begin
      limit = cycle + 20000;
      while (stops_seen < stops_expected || !m_error) begin
        @(posedge clk);
        if (cycle > limit) begin
          fail($sformatf("%s: no stop after the error response", what));
          return;
        end
      end
      ring_enable <= 1'b0;
      wait_cycles(2);
      check(ring_status[RING_DUMP].error === 1'b1, $sformatf("%s: ERROR not set", what));
      check(ring_resp[RING_DUMP] == m_resp, $sformatf("%s: last response %0d, expected %0d", what,
                                                      ring_resp[RING_DUMP], m_resp));
      wait (flights.size() == 0);
      wait_cycles(test_rng.range(5, 60));
      check(ring_status[RING_DUMP].wptr == 24'(m_wptr),
            $sformatf("%s: WPTR 0x%0h after the error, expected 0x%0h", what, ring_status[RING_DUMP].wptr, m_wptr));
      check(ring_status[RING_DUMP].error === 1'b1, $sformatf("%s: ERROR cleared while disabled", what));
      pending = mem_aw_count <= last;
      @(posedge clk);
      ring_enable <= 1'b1;
      wait_cycles(4);
      check(ring_status[RING_DUMP].error === 1'b0, $sformatf("%s: ERROR still set after ENABLE", what));
      note($sformatf("%s: ring stopped at WPTR 0x%0h and enabled again", what, m_wptr));
    end while (pending);
  endtask

  // A size below the range acts as 4 KB, so the ring wraps after 32 records
  task automatic size_below_range();
    check(ring_full[RING_DUMP] === 1'b0, "FULL set on an empty ring at the reset value of SIZE_LOG2");
    configure(5'd3, 0);
    last_read_seq = -1;
    consume_on = 1;
    consume_gap_max = 40;
    src_rate = 40;
    drop_rate = 20;
    wait_cycles(8000);
    quiesce("SIZE_LOG2 below the range");
    check(records_read > 64, "testbench: the ring did not wrap");
  endtask

  task automatic finish();
    note($sformatf("%0d bursts checked field by field, %0d records read, %0d OKAY, %0d errors, %0d drops",
                   bursts_checked, records_read, okay_count, error_count, drops_total));
    check(stops_seen == stops_expected, $sformatf("%0d stops for %0d errors", stops_seen, stops_expected));
    if (errors == 0) begin
      $display("TEST PASSED (%0d core cycles)", cycle);
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    int unsigned thresh_records;
    longint unsigned limit;
    watchdog_cycles = 400_000;
    dump_data = '0;
    mem_ready_pct = 60;
    rst_n = 1'b0;
    wait_cycles(20);
    rst_n <= 1'b1;
    wait_cycles(5);
    check(ring_status[RING_DUMP].wptr == 0 && ring_status[RING_DUMP].drops == 0 &&
          ring_status[RING_DUMP].error == 0, "ring status after reset");

    if ($test$plusargs("size_limit")) begin
      size_below_range();
      finish();
    end

    // Steady traffic with the reader keeping up
    configure(5'd12, 0);
    consume_on = 1;
    src_rate = 25;
    drop_rate = 20;
    wait_cycles(6000);
    quiesce("steady");

    // Drops ahead of the writer count with the ring disabled too
    ring_enable <= 1'b0;
    drop_rate = 300;
    wait_cycles(400);
    quiesce("drops with the ring disabled");
    check(pulse_drops > 50, "testbench: too few drops ahead of the writer");
    ring_enable <= 1'b1;
    wait_cycles(300);

    // Full ring: nothing read, a threshold, a burst of dumps
    thresh_records = test_rng.range(1, 30);
    consume_on = 0;
    wait_cycles(200);
    configure(5'd12, thresh_records * REC_BYTES);
    thresh_expected = 0;
    thresh_seen = 0;
    src_rate = 200;
    drop_rate = 50;
    wait_cycles(3000);
    quiesce("full ring");
    check(issued_abs - consumed_abs == m_cap,
          $sformatf("full ring holds %0d records, room for %0d", issued_abs - consumed_abs, m_cap));
    check(drops_total > 0, "testbench: the ring never filled");
    check(ring_full[RING_DUMP] === 1'b1, "FULL clear on a full ring");
    check(thresh_seen == thresh_expected,
          $sformatf("%0d threshold events at %0d records, expected %0d", thresh_seen, thresh_records, thresh_expected));
    consume_on = 1;
    wait_cycles(400);
    check(ring_full[RING_DUMP] === 1'b0, "FULL still set after the ring was read");

    // Errors on chosen bursts, with the ring reader running
    src_rate = 60;
    drop_rate = 10;
    error_episode(AXI_RESP_SLVERR, 0, "SLVERR");
    wait_cycles(500);
    error_episode(AXI_RESP_DECERR, 0, "DECERR");
    wait_cycles(500);
    error_episode(AXI_RESP_SLVERR, 1, "two errors in a row");
    wait_cycles(1500);
    quiesce("errors");

    // Error while the ring is nearly full
    consume_on = 0;
    src_rate = 120;
    wait_cycles(test_rng.range(100, 300));
    error_episode(AXI_RESP_DECERR, 0, "error near full");
    consume_on = 1;
    wait_cycles(1500);
    quiesce("error near full");

    // CLEAR with bursts in flight: their responses must not move WPTR
    src_rate = 150;
    limit = cycle + 5000;
    do @(posedge clk); while (flights.size() < 2 && cycle < limit);
    check(flights.size() >= 2, "testbench: no bursts in flight for CLEAR");
    consume_on = 0;
    note($sformatf("CLEAR with %0d bursts in flight", flights.size()));
    ring_enable <= 1'b0;
    @(posedge clk);
    ring_clear <= 1'b1;
    ring_rptr <= '0;
    @(posedge clk);
    ring_clear <= 1'b0;
    src_rate = 0;
    wait (flights.size() == 0);
    wait_cycles(30);
    check(ring_status[RING_DUMP].wptr == 0, $sformatf("WPTR 0x%0h after CLEAR and the late responses",
                                                      ring_status[RING_DUMP].wptr));
    last_read_seq = -1;
    ring_enable <= 1'b1;
    consume_on = 1;
    src_rate = 30;
    wait_cycles(3000);
    quiesce("after CLEAR");

    // Core reset in mid-traffic: the settings return to their reset values with it
    consume_on = 1;
    src_rate = 80;
    drop_rate = 30;
    limit = cycle + 5000;
    do @(posedge clk); while (flights.size() < 2 && cycle < limit);
    check(flights.size() >= 2, "testbench: no bursts in flight for the core reset");
    note($sformatf("core reset with %0d bursts in flight", flights.size()));
    consume_on = 0;
    rst_n <= 1'b0;
    ring_enable <= 1'b0;
    ring_base <= '0;
    ring_size_log2 <= '0;
    ring_rptr <= '0;
    ring_thresh <= '0;
    wait_cycles(12);
    check(m_awvalid === 1'b0 && m_wvalid === 1'b0 && m_arvalid === 1'b0, "AXI master valid during core reset");
    rst_n <= 1'b1;
    @(posedge clk);
    check(ring_status[RING_DUMP].wptr == 0 && ring_status[RING_DUMP].drops == 0 &&
          ring_status[RING_DUMP].error == 0,
          $sformatf("ring status after the core reset: WPTR 0x%0h, drops %0d, ERROR %b",
                    ring_status[RING_DUMP].wptr, ring_status[RING_DUMP].drops, ring_status[RING_DUMP].error));
    wait_cycles(30);
    configure(5'd13, 0);
    last_read_seq = -1;
    consume_on = 1;
    src_rate = 40;
    wait_cycles(3000);
    quiesce("after the core reset");

    check(bursts_checked > 300 && records_read > 200 && error_count >= 4 && full_drops > 0,
          "testbench: too little traffic");
    finish();
  end
endmodule
