// Dump ring under memory backpressure: full ring, threshold, and error responses on chosen bursts
module tb_top_dma_ring;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam int SMALL_LOG2 = 12;

  int unsigned lost_to_errors = 0;

  // Error response on a burst a few records ahead; the ring stops at that record
  task automatic error_case(bit [1:0] resp, string what);
    int unsigned fail_num;
    bit [31:0] value;
    bit [31:0] wptr;
    longint unsigned fail_offset;
    ring_consume();
    fail_num = mem_aw_count + 2;
    mem_err_burst[fail_num] = resp;
    wr(REG_IRQ_STATUS, 32'h3FFF);
    do begin
      wait_samples(0, 200);
      ring_consume();
      rd(ring_reg(RING_DUMP, REG_RING_STATUS), value);
    end while (!value[0]);
    check(value[3:2] == resp, $sformatf("%s: RING_STATUS 0x%h", what, value));
    rd(ring_reg(RING_DUMP, REG_RING_CTRL), value);
    check(value[0] == 0, $sformatf("%s: ENABLE still set (RING_CTRL 0x%h)", what, value));
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_AXI_ERROR], {what, ": IRQ_AXI_ERROR not set"});
    wait_samples(0, 600);
    fail_offset = 0;
    foreach (mem_bursts[k]) if (mem_bursts[k].num == fail_num) fail_offset = mem_bursts[k].addr - RING_BASE;
    rd(ring_reg(RING_DUMP, REG_RING_WPTR), wptr);
    check(64'(wptr) == fail_offset, $sformatf("%s: WPTR 0x%h, the failing record was at 0x%h", what, wptr,
                                              fail_offset));
    ring_consume();
    lost_to_errors += mem_aw_count - fail_num;
    note($sformatf("%s on burst %0d: %0d records lost behind it", what, fail_num, mem_aw_count - fail_num));
    wr(ring_reg(RING_DUMP, REG_RING_CTRL), (32'(SMALL_LOG2) << 8) | 32'h1);
    rd(ring_reg(RING_DUMP, REG_RING_STATUS), value);
    check(value[0] == 0, $sformatf("%s: ERROR not cleared by ENABLE (0x%h)", what, value));
  endtask

  initial begin
    longint unsigned base;
    longint unsigned now;
    longint unsigned w_end[NP];
    bit [31:0] value;
    bit [31:0] drops;
    int unsigned missing;

    watchdog_cycles = 700_000;
    #1;
    mem_ready_pct = 45;
    mem_b_lat_max = 60;
    e2e_init(0);
    setup_ring(SMALL_LOG2, 1024);
    anchor_ports();
    base = (anchor_w[0] + 3) & ~64'd3;
    for (int ch = 0; ch < NC; ch++) begin
      send(start_words(ch, base + 600 + 4 * (31 * ch % 53) + 40 * ch, 0.0), $sformatf("START channel %0d", ch));
      cmds.running[ch] = 1;
    end

    // Threshold: the interrupt cause follows the fill
    wr(REG_IRQ_STATUS, 32'h3FFF);
    do begin
      wait_samples(0, 100);
      rd(ring_reg(RING_DUMP, REG_RING_WPTR), value);
    end while (!dump_ring.thresh_hit(value));
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_DUMP_RING], "IRQ_DUMP_RING not set with the fill above RING_THRESH");

    // Full ring: no consumption until records are dropped
    do begin
      wait_samples(0, 200);
      rd(ring_reg(RING_DUMP, REG_RING_DROPS), drops);
    end while (drops < 5);
    rd(ring_reg(RING_DUMP, REG_RING_WPTR), value);
    check(dump_ring.full_at(value), $sformatf("full ring: WPTR 0x%h with RPTR 0x%h", value, dump_ring.rptr));
    rd(ring_reg(RING_DUMP, REG_RING_STATUS), value);
    check(value[1], $sformatf("full ring: RING_STATUS 0x%h without FULL", value));
    ring_consume();
    rd(ring_reg(RING_DUMP, REG_RING_STATUS), value);
    check(!value[1], $sformatf("drained ring: RING_STATUS 0x%h still FULL", value));

    // Error responses stop the ring; ENABLE resumes it at the failing record
    fork
      begin
        error_case(AXI_RESP_SLVERR, "SLVERR");
        error_case(AXI_RESP_DECERR, "DECERR");
      end
    join

    // Drain, then a clean tail so that every late dump is recorded
    for (int k = 0; k < 8; k++) begin
      wait_samples(0, 500);
      ring_consume();
    end
    read_tb_now(now);
    for (int k = 0; k < 6; k++) begin
      wait_samples(0, 250);
      ring_consume();
    end
    repeat (2000) @(posedge clk);
    ring_consume();

    // Every record matches the model at its place; the missing ones are the drops and the lost
    run_models(w_end);
    rd(ring_reg(RING_DUMP, REG_RING_DROPS), drops);
    missing = 0;
    for (int ch = 0; ch < NC; ch++) begin
      int m;
      m = 0;
      for (int k = 0; k < got[ch].size(); k++) begin
        grd_dump_rec expected;
        string difference;
        while (m < runners[ch].dumps.size() && runners[ch].dumps[m].index < got[ch][k].index) begin
          if (runners[ch].dumps[m].index < 256 * ((now >> 8) - 3)) missing++;
          m++;
        end
        if (m >= runners[ch].dumps.size()) begin
          fail($sformatf("channel %0d: record at %0d not in the model", ch, got[ch][k].index));
          break;
        end
        expected = new();
        expected.from_rec(runners[ch].record(m));
        difference = got[ch][k].diff(expected);
        if (difference != "") begin
          fail($sformatf("channel %0d record at %0d (got/expected):%s", ch, got[ch][k].index, difference));
          break;
        end
        m++;
      end
      for (; m < runners[ch].dumps.size(); m++)
        if (runners[ch].dumps[m].index < 256 * ((now >> 8) - 3)) missing++;
      check_invariants(ch);
    end
    check(missing == drops + lost_to_errors,
          $sformatf("%0d dumps missing from the ring, %0d dropped and %0d lost to error responses", missing, drops,
                    lost_to_errors));
    note($sformatf("%0d records checked, %0d dropped, %0d lost to errors", ring_records, drops, lost_to_errors));
    finish_test();
  end
endmodule
