// Measurement assembler of the large build: closing delay, record contents and order
module tb_meas;
  import grd_pkg::*;
  import grd_tb_pkg::*;

  localparam int NUM_CHANNELS = LARGE_CHANNELS;
  localparam int CLOSE_BOUND = 64;
  localparam int REC_W = MEAS_BEATS * AXI_DATA_W;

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

  // Seed
  bit [63:0] seed;
  grd_rng    rng;
  grd_rng    writer_rng;

  initial begin
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    seed       = 64'(value);
    rng        = new(seed ^ 64'h5eed_0036);
    writer_rng = new(seed ^ 64'h0000_5717);
  end

  // Design under test
  logic                                            tic = 1'b0;
  logic        [  SMP_IDX_W-1:0]                   tic_index = '0;
  logic        [           31:0]                   tic_count = '0;
  logic        [  SMP_IDX_W-1:0]                   now = '0;
  logic                                            ring_enable = 1'b1;
  logic                                            ring_full = 1'b0;
  logic                                            open_now;
  logic                                            open_slot;
  logic        [  MEAS_OPEN-1:0]                   open;
  logic        [  MEAS_OPEN-1:0][   SMP_IDX_W-1:0] open_index;
  logic        [  MEAS_OPEN-1:0]                   member_valid = '0;
  logic        [  MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] member_count = '0;
  logic                                            token_valid = 1'b0;
  meas_token_t                                     token = '0;
  logic                                            rec_valid;
  logic                                            rec_ready = 1'b1;
  logic        [ MEAS_BEATS-1:0][  AXI_DATA_W-1:0] rec;
  logic                                            rec_drop;
  logic        [MEAS_FREE_W-1:0]                   free;

  grd_meas #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tic         (tic),
      .i_tic_index   (tic_index),
      .i_tic_count   (tic_count),
      .i_time        (now),
      .i_ring_enable (ring_enable),
      .i_ring_full   (ring_full),
      .o_open_now    (open_now),
      .o_open_slot   (open_slot),
      .o_open        (open),
      .o_open_index  (open_index),
      .i_member_valid(member_valid),
      .i_member_count(member_count),
      .i_token_valid (token_valid),
      .i_token       (token),
      .o_rec_valid   (rec_valid),
      .i_rec_ready   (rec_ready),
      .o_rec         (rec),
      .o_rec_drop    (rec_drop),
      .o_free        (free)
  );

  // Tics as the testbench sees them. A tic holds its slot from its firing
  // until the writer takes its closing record.
  class meas_tic;
    bit                 measured;
    bit                 slot;
    bit          [63:0] index;
    bit          [31:0] count;
    int                 snaps;
    int                 notes;
    int                 skipped;
    int                 written;
    longint             due          = -1;
    longint             offered      = -1;
    bit                 timed;
    bit                 closed;
    meas_token_t        tokens[int];
  endclass

  meas_tic tics                [$];
  int      skipped_pending = 0;
  int      closes_timed = 0;
  int      closes_written = 0;
  int      longest_wait = 0;

  function automatic int tic_of(bit [63:0] index);
    for (int i = 0; i < tics.size(); i++) begin
      if (tics[i].measured && tics[i].index == index) return i;
    end
    return -1;
  endfunction

  function automatic int oldest_unwritten();
    for (int i = 0; i < tics.size(); i++) begin
      if (tics[i].measured && !tics[i].closed) return i;
    end
    return -1;
  endfunction

  // Expected member record, from the record layout of the specification
  function automatic logic [REC_W-1:0] member_rec(meas_tic t, meas_token_t k);
    logic [MEAS_BEATS-1:0][AXI_DATA_W-1:0] r;
    r = '0;
    r[0][63:0] = t.index;
    r[0][95:64] = t.count;
    r[0][102:96] = 7'(k.ch);
    if (k.snap) begin
      r[0][104] = 1'b1;
      r[0][107] = k.loop_valid;
      r[0][108] = k.loop_valid && k.loop_word0[13];
      r[0][109] = k.loop_valid && k.loop_word0[11];
      r[0][110] = k.loop_valid && k.loop_word0[10];
      r[0][117:116] = k.state.cfg_ver;
      r[0][119:118] = 2'(k.state.track);
      r[1][61:0] = 62'({k.state.code_chip, k.state.code_phase});
      r[1][95:64] = 32'(k.state.epoch);
      r[1][109:96] = 14'(k.state.ovl_idx);
      r[1][127:112] = 16'(k.state.sc_count);
      r[2][47:0] = 48'(k.state.carr_phase);
      r[2][79:48] = 32'(k.state.carr_cycles);
      r[2][127:80] = 48'(k.state.carr_rate);
      r[3][47:0] = 48'(k.state.sc_phase);
      if (k.loop_valid) begin
        r[3][63:48]  = k.loop_word0;
        r[3][127:64] = k.rho;
      end
    end else begin
      r[0][105] = 1'b1;
      r[0][114:112] = k.reason;
    end
    return REC_W'(r);
  endfunction

  // Writer: every record taken is checked against the tic it names
  logic [REC_W-1:0] shown_rec;
  bit               shown = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      check(!rec_drop, "member record dropped although the buffer holds every record");
      if (shown) begin
        check(rec_valid && REC_W'(rec) == shown_rec,
              "record withdrawn or changed before it was taken");
      end
      shown     <= rec_valid && !rec_ready;
      shown_rec <= REC_W'(rec);
      if (rec_valid) begin
        int i;
        i = tic_of(rec[0][63:0]);
        if (i < 0) begin
          fail($sformatf("record of tic index %0d, which is not measured", rec[0][63:0]));
        end else if (rec[0][106]) begin
          if (tics[i].offered < 0) begin
            tics[i].offered = longint'(cycle);
            check(!(ring_enable && ring_full), $sformatf(
                  "closing record of tic %0d first offered while ring 1 is full", i));
            if (tics[i].timed && tics[i].due >= 0) begin
              int wait_cycles;
              wait_cycles = int'(longint'(cycle) - tics[i].due);
              closes_timed++;
              if (wait_cycles > longest_wait) longest_wait = wait_cycles;
              check(wait_cycles <= CLOSE_BOUND, $sformatf(
                    "closing record of tic %0d offered %0d cycles after its last token",
                    i,
                    wait_cycles
                    ));
            end
          end
          if (rec_ready) begin
            check(i == oldest_unwritten(), $sformatf("closing record of tic %0d out of tic order", i
                  ));
            check(tics[i].written == tics[i].snaps + tics[i].notes, $sformatf(
                  "closing record of tic %0d after %0d of its %0d member records",
                  i,
                  tics[i].written,
                  tics[i].snaps + tics[i].notes
                  ));
            check(rec[0][95:64] == tics[i].count, "closing record with the wrong tic count");
            check(rec[0][102:96] == 7'd127, "closing record not on channel 127");
            check(rec[0][111:104] == 8'h04, "closing record flags other than CLOSE");
            check(rec[1][7:0] == 8'(tics[i].snaps + tics[i].notes), "closing record member count");
            check(rec[1][15:8] == 8'(tics[i].snaps), "closing record snapshot count");
            check(rec[1][23:16] == 8'(tics[i].notes), "closing record note count");
            check(rec[1][31:24] == 8'(tics[i].skipped), "closing record skipped count");
            tics[i].closed = 1'b1;
            closes_written++;
          end
        end else if (rec_ready) begin
          int ch;
          ch = int'(rec[0][102:96]);
          if (tics[i].closed) begin
            fail($sformatf("member record of tic %0d after its closing record", i));
          end else if (!tics[i].tokens.exists(ch)) begin
            fail($sformatf(
                 "member record of tic %0d channel %0d, which gave no token or gave it twice", i, ch
                 ));
          end else begin
            check(REC_W'(rec) == member_rec(tics[i], tics[i].tokens[ch]), $sformatf(
                  "member record of tic %0d channel %0d differs from its token", i, ch));
            tics[i].tokens.delete(ch);
            tics[i].written++;
          end
        end
      end
    end
  end

  // Stimulus, driven after each rising edge
  task automatic step();
    @(posedge clk);
    #0.1;
    tic          = 1'b0;
    token_valid  = 1'b0;
    member_valid = '0;
  endtask

  // Fire a tic; the testbench knows whether it is measured
  task automatic fire(bit expect_measured, output int id);
    meas_tic t;
    t          = new();
    t.index    = 64'(1000 * (tics.size() + 1) + 17);
    t.count    = 32'(tics.size() + 1);
    t.measured = expect_measured;
    t.skipped  = skipped_pending;
    tic        = 1'b1;
    tic_index  = t.index[SMP_IDX_W-1:0];
    tic_count  = t.count;
    #0.5;
    check(open_now == expect_measured, $sformatf(
          "tic %0d %s", tics.size(), expect_measured ? "not measured" : "measured"));
    t.slot = open_slot;
    if (expect_measured) begin
      skipped_pending = 0;
    end else begin
      skipped_pending++;
    end
    tics.push_back(t);
    id = tics.size() - 1;
    step();
  endtask

  // One token of a tic; kind 0 snapshot, 1 note, 2 withdrawal
  function automatic meas_token_t make_token(int id, int ch, int kind);
    meas_token_t k;
    logic [2:0] reasons[5] = '{3'd1, 3'd2, 3'd3, 3'd4, 3'd6};
    k        = '0;
    k.slot   = tics[id].slot;
    k.ch     = CH_W'(ch);
    k.pass   = rng.chance(50);
    k.snap   = kind == 0;
    k.reason = kind == 1 ? reasons[rng.range(0, 4)] : 3'd0;
    if (kind == 0) begin
      logic [$bits(meas_snap_t)-1:0] bits;
      for (int b = 0; b < $bits(meas_snap_t); b += 32) begin
        bits = {bits, rng.next32()};
      end
      k.state = meas_snap_t'(bits);
      k.loop_valid = rng.chance(50);
      k.loop_word0 = k.loop_valid ? 16'(rng.next32()) : 16'd0;
      k.rho = k.loop_valid ? rng.next64() : 64'd0;
    end
    return k;
  endfunction

  task automatic send_token(int id, meas_token_t k);
    token_valid = 1'b1;
    token       = k;
    if (k.snap) begin
      tics[id].snaps++;
      tics[id].tokens[int'(k.ch)] = k;
    end else if (k.reason != 3'd0) begin
      tics[id].notes++;
      tics[id].tokens[int'(k.ch)] = k;
    end
    step();
  endtask

  task automatic send_members(int id, int count);
    member_valid[tics[id].slot] = 1'b1;
    member_count[tics[id].slot] = MEAS_COUNT_W'(count);
    step();
  endtask

  // Tokens of two open tics, interleaved. The older tic's last token starts
  // its closing delay, which is timed while the writer takes every record.
  task automatic run_pair(int older, int younger, int older_members, int younger_members,
                          int burst_after, bit writer_waits_now);
    int order[$];
    int chans[2][$];
    int counts[2];
    int ids[2];
    int given[2];
    bit told[2];
    ids    = '{older, younger};
    counts = '{older_members, younger_members};
    given  = '{0, 0};
    told   = '{1'b0, 1'b0};
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) chans[s].push_back(c);
      chans[s].shuffle();
      chans[s] = chans[s][0:counts[s]-1];
    end

    // Token order: interleaved, or every older token ahead of a burst of the
    // younger tic's
    if (burst_after != 0) begin
      repeat (counts[0]) order.push_back(0);
      repeat (counts[1]) order.push_back(1);
    end else begin
      repeat (counts[0]) order.push_back(0);
      repeat (counts[1]) order.push_back(1);
      order.shuffle();
    end

    // Member counts first in a burst case, else at a random point
    if (burst_after != 0) begin
      send_members(ids[0], counts[0]);
      send_members(ids[1], counts[1]);
      told = '{1'b1, 1'b1};
    end
    foreach (order[n]) begin
      int s;
      int kind;
      s = order[n];
      for (int m = 0; m < 2; m++) begin
        if (!told[m] && rng.chance(3)) begin
          member_valid[tics[ids[m]].slot] = 1'b1;
          member_count[tics[ids[m]].slot] = MEAS_COUNT_W'(counts[m]);
          told[m]                         = 1'b1;
          if (m == 0 && given[0] == counts[0]) begin
            tics[ids[0]].due   = longint'(cycle);
            tics[ids[0]].timed = !writer_waits_now;
          end
        end
      end
      kind = rng.chance(70) ? 0 : rng.chance(70) ? 1 : 2;
      send_token(ids[s], make_token(ids[s], chans[s][given[s]], kind));
      given[s]++;
      if (s == 0 && given[0] == counts[0] && told[0]) begin
        tics[ids[0]].due   = longint'(cycle) - 1;
        tics[ids[0]].timed = !writer_waits_now;
      end
      if (burst_after == 0) begin
        while (rng.chance(30)) step();
      end else if (s == 0 && given[0] < counts[0]) begin
        repeat (rng.range(0, 2)) step();
      end
    end
    for (int m = 0; m < 2; m++) begin
      if (!told[m]) begin
        if (m == 0) begin
          tics[ids[0]].due   = longint'(cycle);
          tics[ids[0]].timed = !writer_waits_now;
        end
        send_members(ids[m], counts[m]);
      end
    end
  endtask

  // Writer and ring: always ready, or random waits and a full ring
  bit writer_random = 1'b0;

  always @(posedge clk) begin
    #0.2;
    if (writer_random) begin
      rec_ready = writer_rng.chance(60);
      ring_full = writer_rng.chance(10) ? !ring_full : ring_full;
    end else begin
      rec_ready = 1'b1;
      ring_full = 1'b0;
    end
  end

  task automatic wait_written(int id);
    int guard;
    guard = 0;
    while (!tics[id].closed) begin
      step();
      guard++;
      if (guard > 20_000) begin
        fail($sformatf("closing record of tic %0d never written", id));
        return;
      end
    end
  endtask

  // Scenarios
  initial begin
    int a;
    int b;
    int c;
    int rounds;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
    repeat (4) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (2) step();

    // The case of the review: a complete tic waits while the next tic's
    // tokens of every channel arrive back to back
    note("burst: every channel of the next tic back to back behind a complete tic");
    fire(1'b1, a);
    fire(1'b1, b);
    run_pair(a, b, NUM_CHANNELS, NUM_CHANNELS, 1, 1'b0);
    wait_written(a);
    wait_written(b);
    check(tics[a].offered >= 0 && tics[a].timed, "burst case did not time the closing record");
    note($sformatf(
         "burst: closing record offered %0d cycles after the last token",
         tics[a].offered - tics[a].due
         ));

    // Random pairs, with a skipped tic now and then and a writer that waits
    // in every third round
    for (int r = 0; r < rounds; r++) begin
      bit waits;
      waits         = r % 3 == 2;
      writer_random = waits;
      repeat (3) step();
      fire(1'b1, a);
      fire(1'b1, b);
      if (rng.chance(30)) fire(1'b0, c);
      run_pair(a, b, rng.chance(20) ? NUM_CHANNELS : rng.range(0, NUM_CHANNELS), rng.chance(20
               ) ? NUM_CHANNELS : rng.range(0, NUM_CHANNELS), rng.chance(40), waits);
      wait_written(a);
      wait_written(b);
      writer_random = 1'b0;
    end
    repeat (10) step();

    foreach (tics[i]) begin
      if (tics[i].measured) begin
        check(tics[i].closed, $sformatf("tic %0d has no closing record", i));
        check(tics[i].tokens.size() == 0, $sformatf(
              "tic %0d lost %0d member records", i, tics[i].tokens.size()));
      end
    end
    check(closes_timed > rounds / 2, $sformatf("only %0d closing delays timed", closes_timed));
    note($sformatf(
         "%0d tics, %0d closing records, %0d timed, longest wait %0d cycles",
         tics.size(),
         closes_written,
         closes_timed,
         longest_wait
         ));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
