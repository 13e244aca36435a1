// Sample resets of a port whose FIFO is full after a fast burst: one edge low, then held; the
// large build defines GRD_TOP_LARGE first
module tb_top_port_full_reset;
  `include "grd_top_harness.svh"

  // The reset pin is written between edges, beside the harness's own driver, which only changes
  // it at an edge
  // verilator lint_off MULTIDRIVEN

  localparam int PORT = 1;
  localparam real FAST_PERIOD = 1.0e3 / 239.0;
  localparam int FAST_EDGES = 79;
  localparam int LONG_EDGES = 8;
  localparam int SETTLE_CYCLES = 10_000;
  localparam int SLOTS = 4;
  localparam real SLOT_PERIOD = SLOTS * CORE_PERIOD;
  // The count before the last release is read while the second reset holds, and with +SHORT=1
  // (second reset one edge long) before that reset ends
  localparam int HELD_READ_CYCLES = 60;
  localparam int SHORT_READ_CYCLES = 44;
  localparam bit [3:0] GAP_CODE = 4'h0;
  localparam bit [3:0] FIRST_CODE = 4'hF;

  // Each of the two resets discards at most one FIFO of entries
  localparam int MAX_DISCARDS = 32;

  int trials;
  int short_case;
  int trials_met = 0;
  int came_up_between = 0;
  string tag;

  function automatic void trial_check(bit ok, string msg);
    if (!ok) fail({tag, ": ", msg});
  endfunction

  function automatic real grid_phase(real t);
    real position;
    position = (t - CORE_PERIOD / 2.0) / CORE_PERIOD;
    return position - real'(SLOTS) * $floor(position / real'(SLOTS));
  endfunction

  task automatic wait_until(longint unsigned at);
    while (cycle < at) @(posedge clk);
  endtask

  // Log index of the next edge of the port, returned once it is taken
  task automatic next_edge(output longint unsigned index);
    longint unsigned start;
    start = smp_edges[PORT];
    wait (smp_edges[PORT] > start);
    index = start;
  endtask

  task automatic wait_edge(longint unsigned index);
    wait (smp_edges[PORT] > index);
  endtask

  // The harness adds the period to an edge's due time when the clock falls, so a new period set
  // after the fall of edge index first spaces edge index + 1 from the edge after it
  task automatic set_period_after(longint unsigned index, real period);
    wait_edge(index);
    if (smp_clk[PORT]) @(negedge smp_clk[PORT]);
    #0.001;
    smp_period[PORT] = period;
  endtask

  task automatic set_reset(bit value, real offset);
    #(offset);
    smp_rst_req[PORT] = value;
    smp_rst_n[PORT]   = value;
  endtask

  task automatic fixed_codes(bit enable, bit [3:0] code = 4'h0);
    gen.fixed_en[PORT] = enable;
    gen.fixed_i[PORT]  = code;
    gen.fixed_q[PORT]  = code;
  endtask

  task automatic clear_flags();
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_PORT_STATUS), 32'hE);
    wr(REG_IRQ_STATUS, 32'hFFFF);
  endtask

  task automatic down_count(int p, output int unsigned count);
    bit [31:0] value;
    rd(port_reg(p, REG_DOWN_COUNT), value);
    count = value[15:0];
  endtask

  task automatic trial(int n, real stretch);
    int unsigned down_before[NP];
    int unsigned count;
    int unsigned rise;
    int unsigned expected_rise;
    bit [31:0] drops_before;
    bit [31:0] drops_after;
    bit [31:0] seq_before;
    bit [31:0] seq_held;
    bit [31:0] seq_after;
    bit [31:0] value;
    bit [31:0] gap_bin;
    longint unsigned e_start;
    longint unsigned e_end;
    longint unsigned e_fast;
    longint unsigned e_assert;
    longint unsigned e_low;
    longint unsigned e_gap;
    longint unsigned e_held;
    longint unsigned e_first;
    longint unsigned assert_cycle;
    longint unsigned captured;
    longint unsigned written;
    longint unsigned dropped;
    longint unsigned w[NP];
    real assert_phase;
    real offset;
    int gap;
    int hold;
    bit up_between;
    int errors_before;

    gap = test_rng.range(1, 3);
    hold = short_case ? 1 : LONG_EDGES + test_rng.range(0, 4);
    offset = 0.2 + test_rng.uniform();
    tag = $sformatf("trial %0d stretch %0.2f ns gap %0d hold %0d", n, stretch, gap, hold);
    errors_before = errors;

    // Start from a drained FIFO with the port up and the flags clear
    wait_port_up(PORT);
    clear_flags();
    for (int p = 0; p < NP; p++) down_count(p, down_before[p]);
    rd(port_reg(PORT, REG_DROP_COUNT), drops_before);
    smp_pause();
    e_start = smp_edges[PORT];
    rd(port_reg(PORT, REG_HIST_SEQ), seq_before);
    smp_resume();

    // One longer period moves every later edge of the port against the core clock
    next_edge(e_fast);
    set_period_after(e_fast, SMP_PERIOD + stretch);
    set_period_after(e_fast + 1, SMP_PERIOD);

    // Fast burst, then the nominal rate again while the FIFO is still full
    set_period_after(e_fast + 2, FAST_PERIOD);
    set_period_after(e_fast + 2 + FAST_EDGES, SMP_PERIOD);
    e_assert = e_fast + 3 + FAST_EDGES + longint'(gap);

    // First reset: asserted right after an edge, seen by the next edge only
    wait_edge(e_assert);
    set_reset(0, offset);
    assert_cycle = cycle;
    assert_phase = grid_phase($realtime);
    e_low = e_assert + 1;
    wait_edge(e_low);
    fixed_codes(1, GAP_CODE);
    set_reset(1, offset);

    // Two edges later the second reset, held for hold edges
    e_gap = e_low + 2;
    wait_edge(e_gap);
    set_reset(0, offset);
    fixed_codes(0);
    fork
      begin
        wait_until(assert_cycle + longint'(short_case ? SHORT_READ_CYCLES : HELD_READ_CYCLES));
        rd(port_reg(PORT, REG_HIST_SEQ), seq_held);
        rd(port_reg(PORT, REG_HIST_BIN + 16'(4 * GAP_CODE)), gap_bin);
      end
      begin
        e_held = e_gap + longint'(hold);
        wait_edge(e_held);
        fixed_codes(1, FIRST_CODE);
        set_reset(1, offset);
      end
    join
    e_first = e_held + 1;
    wait_edge(e_first);
    fixed_codes(0);
    smp_pause();

    // Reset pattern and marker codes as intended
    check(
        !smp_log[PORT][e_assert].in_reset && smp_log[PORT][e_low].in_reset &&
          !smp_log[PORT][e_low+1].in_reset && !smp_log[PORT][e_gap].in_reset &&
          smp_log[PORT][e_gap+1].in_reset && smp_log[PORT][e_held].in_reset &&
          !smp_log[PORT][e_first].in_reset,
        {tag, ": testbench: reset edges"});
    for (longint unsigned e = e_start; e <= e_first; e++) begin
      bit marker;
      marker = (e == e_low + 1 || e == e_gap) ? smp_log[PORT][e].i == GAP_CODE && smp_log[PORT][e].q == GAP_CODE :
          (e == e_first) ? smp_log[PORT][e].i == FIRST_CODE && smp_log[PORT][e].q == FIRST_CODE :
          smp_log[PORT][e].in_reset || (smp_log[PORT][e].i != GAP_CODE && smp_log[PORT][e].q != GAP_CODE &&
                                        smp_log[PORT][e].i != FIRST_CODE && smp_log[PORT][e].q != FIRST_CODE);
      check(marker, $sformatf("%s: testbench: codes of edge %0d", tag, e));
    end

    // A sample taken between the resets was written only if the port came up between them
    up_between = gap_bin == 2;
    if (up_between) came_up_between++;

    // The first sample written after the last release is that of its first edge
    rd(port_reg(PORT, REG_HIST_SEQ), value);
    trial_check(
        value - seq_held == 1, $sformatf(
        "%0d samples written from the second reset to the first edge after it", value - seq_held));
    for (int k = 0; k < HIST_BINS; k++) begin
      bit [31:0] bin;
      rd(port_reg(PORT, REG_HIST_BIN + 16'(4 * k)), bin);
      trial_check(bin == ((k == FIRST_CODE) ? 2 : 0), $sformatf(
                  "histogram bin %0d reads %0d after the first edge of the release, its sample gives %0d",
                  k,
                  bin,
                  (k == FIRST_CODE) ? 2 : 0
                  ));
    end
    rd(port_reg(PORT, REG_PORT_STATUS), value);
    trial_check(value[0], $sformatf(
                "PORT_STATUS 0x%h after the first edge of the release, expected up", value));
    smp_resume();

    // Counters after the backlog has long cleared
    wait_until(cycle + SETTLE_CYCLES);
    smp_pause();
    e_end = smp_edges[PORT];
    rd(port_reg(PORT, REG_DROP_COUNT), drops_after);
    rd(port_reg(PORT, REG_HIST_SEQ), seq_after);
    rd(port_reg(PORT, REG_PORT_STATUS), value);
    down_count(PORT, count);
    rise = count - down_before[PORT];
    expected_rise = up_between ? 2 : 1;
    trial_check(rise == expected_rise, $sformatf(
                "DOWN_COUNT %0d -> %0d, expected %0d downs (%s)",
                down_before[PORT],
                count,
                expected_rise,
                up_between ? "a sample between the resets was written" : "no sample between the resets was written"
                ));
    trial_check(value[3:0] == 4'h7, $sformatf(
                "PORT_STATUS 0x%h at the end, expected UP, OVERFLOW, DISCONTINUITY", value));

    captured = 0;
    for (longint unsigned e = e_start; e < e_end; e++) if (!smp_log[PORT][e].in_reset) captured++;
    written = 64'(seq_after - seq_before);
    dropped = 64'(drops_after - drops_before);
    trial_check(dropped > 0 && dropped < 65_535, $sformatf("DROP_COUNT rose by %0d", dropped));
    trial_check(written + dropped <= captured, $sformatf(
                "%0d samples written and %0d drops counted over %0d captured edges",
                written,
                dropped,
                captured
                ));
    note($sformatf(
         "%s: %0d captured, %0d written, %0d drops, %0d neither",
         tag,
         captured,
         written,
         dropped,
         captured - written - dropped
         ));
    if (captured > written + dropped + MAX_DISCARDS)
      note($sformatf("%s: more captures unaccounted than the two resets can discard", tag));

    for (int p = 0; p < NP; p++)
      if (p != PORT) begin
        down_count(p, count);
        trial_check(count == down_before[p], $sformatf(
                    "port %0d DOWN_COUNT %0d -> %0d", p, down_before[p], count));
      end
    read_write_indexes(32'h0, w);
    check_aligned(0, w[0], PORT, w[PORT], {tag, ": at the end"});
    smp_resume();

    if (errors > errors_before) trials_met++;
    note($sformatf(
         "%s: assert at %0.2f core cycles into the slot frame, DOWN_COUNT +%0d, DROP_COUNT +%0d, %s",
         tag,
         assert_phase,
         rise,
         dropped,
         (errors > errors_before) ? "FAILED" : "passed"
         ));
  endtask

  initial begin
    real shift;
    watchdog_cycles = 2_000_000;
    max_errors = 1000;
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 8;
    if (!$value$plusargs("SHORT=%d", short_case)) short_case = 0;
    #1;
    for (int p = 0; p < NP; p++) gen.noise_sigma[p] = 4.0;
    // Noise of 2 levels never reaches the marker codes 0 and 15
    gen.noise_sigma[PORT] = 2.0;
    tag = "setup";
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    wr(REG_TB_CTRL, 32'h0);
    wr(port_reg(PORT, REG_HIST_WINDOW), 1);
    wait_samples(0, 60);

    // Stretches step across the slot frame, and each seed shifts them
    shift = SLOT_PERIOD * real'((seed - 1) % 7) / 7.0 / real'(trials);
    for (int n = 0; n < trials; n++) trial(n, shift + SLOT_PERIOD * real'(n) / real'(trials));
    note($sformatf(
         "%s: %0d of %0d trials failed, a sample between the resets was written in %0d",
         short_case ? "short second reset" : "held second reset",
         trials_met,
         trials,
         came_up_between
         ));
    finish_test();
  end
endmodule
