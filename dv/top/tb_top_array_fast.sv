// A sample clock far above the ingest rate on one port until its drop run saturates, with array
// mode off and on, and array enables that are cancelled in or just after the enabling state
//
// Each drop run is written while the head fills in the run ahead of it, so every run of the
// sixteen FIFO entries is the one before it times the ratio of the clock to the rate at which
// the head takes the port's samples. The first run saturates after about 2 ms with array mode off
// (1 GHz against one sample per 10 ns) and after about 1.2 ms with array mode on (0.6 ns against
// one round per sample of the other port), where a ratio near 50 saturates the third round of
// runs instead of a fourth. A reset of the port's sample domain then discards the erased samples
// still owed, which would take over 10 ms to write. With array mode off the victim is the
// reference, because the drift check would take any other port down long before a run could
// saturate.
module tb_top_array_fast;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_top_array.svh"

  localparam int VICTIM = 1;
  localparam int OTHER = 0;
  localparam real FAST_PERIOD_OFF = 1.0;
  localparam real FAST_PERIOD_ARRAY = 0.6;
  localparam int RUN_SATURATED = 65535;
  localparam int SATURATE_CYCLES = 1_600_000;

  string case_name;
  real nominal_period;

  task automatic check_irq(int bit_index, bit expected, string what);
    bit [31:0] value;
    rd(REG_IRQ_STATUS, value);
    check(value[bit_index] == expected, $sformatf("%s: IRQ_STATUS bit %0d is %0d (0x%h)", what, bit_index,
                                                  value[bit_index], value));
  endtask

  task automatic read_counts(output bit [31:0] down[NP], output bit [31:0] drops[NP]);
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_DOWN_COUNT), down[p]);
      rd(port_reg(p, REG_DROP_COUNT), drops[p]);
    end
  endtask

  // Sticky port flags and interrupts cleared
  task automatic clear_flags();
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_PORT_STATUS), 32'hE);
    wr(REG_IRQ_STATUS, 32'hFFFF);
  endtask

  task automatic fast_on(real period);
    gen.fixed_en[VICTIM] = 1;
    gen.fixed_i[VICTIM] = 4'hA;
    gen.fixed_q[VICTIM] = 4'h5;
    smp_period[VICTIM] = period;
  endtask

  task automatic fast_off();
    smp_period[VICTIM] = nominal_period;
    gen.fixed_en[VICTIM] = 0;
  endtask

  // Poll a register until it differs from its old value
  task automatic wait_change(input bit [15:0] addr, input bit [31:0] old, input int max_cycles,
                             input string what, output bit [31:0] value);
    longint unsigned limit;
    limit = cycle + longint'(max_cycles);
    do begin
      repeat (100) @(posedge clk);
      rd(addr, value);
      if (cycle > limit) begin
        fail($sformatf("%s: 0x%04h still 0x%h after %0d cycles", what, addr, value, max_cycles));
        return;
      end
    end while (value == old);
    note($sformatf("%s: 0x%04h from 0x%h to 0x%h", what, addr, old, value));
  endtask

  // Sample domains of some ports in reset for a number of the other port's samples
  task automatic reset_ports(bit [NP-1:0] which, int samples);
    for (int p = 0; p < NP; p++) if (which[p]) smp_rst_req[p] = 0;
    wait_samples(OTHER, samples);
    for (int p = 0; p < NP; p++) if (which[p]) smp_rst_req[p] = 1;
    wait_samples(OTHER, 4);
  endtask

  // Over a window without drops, every port's W advances by its sample edges
  task automatic check_quiet_window(string what);
    longint unsigned w0[NP];
    longint unsigned w1[NP];
    longint unsigned e0[NP];
    longint unsigned e1[NP];
    bit [31:0] down0[NP];
    bit [31:0] drop0[NP];
    bit [31:0] down1[NP];
    bit [31:0] drop1[NP];
    smp_pause();
    read_write_indexes(32'h0, w0);
    for (int p = 0; p < NP; p++) e0[p] = smp_edges[p];
    read_counts(down0, drop0);
    smp_resume();
    wait_samples(OTHER, 3000);
    smp_pause();
    read_write_indexes(32'h0, w1);
    for (int p = 0; p < NP; p++) e1[p] = smp_edges[p];
    read_counts(down1, drop1);
    smp_resume();
    for (int p = 0; p < NP; p++) begin
      check(w1[p] - w0[p] == e1[p] - e0[p],
            $sformatf("%s: port %0d W advanced %0d over %0d edges", what, p, w1[p] - w0[p], e1[p] - e0[p]));
      check(down1[p] == down0[p] && drop1[p] == drop0[p],
            $sformatf("%s: port %0d DOWN_COUNT %0d to %0d, DROP_COUNT %0d to %0d", what, p, down0[p], down1[p],
                      drop0[p], drop1[p]));
    end
  endtask

  // Array mode off, the victim the reference: the saturated run takes the victim down and straight
  // back up. The erased samples move T far ahead of the other port, which the drift check takes
  // down and brings back re-aligned again and again, and which drops nothing.
  task automatic fast_off_case();
    longint unsigned w0[NP];
    longint unsigned w1[NP];
    longint unsigned e0[NP];
    longint unsigned e1[NP];
    bit [31:0] down0[NP];
    bit [31:0] drop0[NP];
    bit [31:0] down1[NP];
    bit [31:0] drop1[NP];
    bit [31:0] value;
    bit [31:0] restarts;

    smp_pause();
    read_write_indexes(32'(VICTIM), w0);
    for (int p = 0; p < NP; p++) e0[p] = smp_edges[p];
    read_counts(down0, drop0);
    clear_flags();
    smp_resume();

    // Each saturated run is a down, and the port is up again at once. The runs of one round
    // saturate together, so several restarts follow each other.
    fast_on(FAST_PERIOD_OFF);
    wait_change(port_reg(VICTIM, REG_DOWN_COUNT), down0[VICTIM], SATURATE_CYCLES, "array off", restarts);
    repeat (200) @(posedge clk);
    rd(port_reg(VICTIM, REG_PORT_STATUS), value);
    check(value[0] && !value[3], $sformatf("array off: victim PORT_STATUS 0x%h after the restart", value));
    fast_off();
    reset_ports(NP'(1) << VICTIM, 80);
    wait_port_up(VICTIM);
    wait_samples(OTHER, 300);

    smp_pause();
    read_write_indexes(32'(VICTIM), w1);
    for (int p = 0; p < NP; p++) e1[p] = smp_edges[p];
    read_counts(down1, drop1);
    note($sformatf("array off: victim DOWN_COUNT %0d to %0d, DROP_COUNT %0d to %0d", down0[VICTIM],
                   down1[VICTIM], drop0[VICTIM], drop1[VICTIM]));
    check(down1[VICTIM] > restarts,
          $sformatf("array off: victim DOWN_COUNT %0d after %0d at the restarts and a reset", down1[VICTIM],
                    restarts));
    check(drop1[VICTIM] - drop0[VICTIM] >= RUN_SATURATED,
          $sformatf("array off: victim counted %0d drops", drop1[VICTIM] - drop0[VICTIM]));
    rd(port_reg(VICTIM, REG_PORT_STATUS), value);
    check(value[3:0] == 4'h7,
          $sformatf("array off: victim PORT_STATUS 0x%h, expected up, overflow and discontinuity", value));
    note($sformatf("array off: port %0d DOWN_COUNT %0d to %0d", OTHER, down0[OTHER], down1[OTHER]));
    check(down1[OTHER] > down0[OTHER] && drop1[OTHER] == drop0[OTHER],
          $sformatf("array off: port %0d DOWN_COUNT %0d to %0d, DROP_COUNT %0d to %0d", OTHER, down0[OTHER],
                    down1[OTHER], drop0[OTHER], drop1[OTHER]));
    rd(port_reg(OTHER, REG_PORT_STATUS), value);
    check(value[3:0] == 4'hD, $sformatf("array off: port %0d PORT_STATUS 0x%h, expected up, discontinuity and drift",
                                        OTHER, value));
    check_aligned(OTHER, w1[OTHER], VICTIM, w1[VICTIM], "array off, after the reset");
    smp_resume();
    check_irq(IRQ_PORT_DOWN, 1, "array off");
    check_irq(IRQ_FIFO_OVERFLOW, 1, "array off");
    check_quiet_window("array off, after the reset");
  endtask

  // Array mode on: the restart mark at the victim's head is a pairing error and the array goes
  // down. The victim's reset alone then leaves the array unpaired, and a reset of every element
  // together brings it back up.
  task automatic fast_array_case();
    bit [31:0] down0[NP];
    bit [31:0] drop0[NP];
    bit [31:0] down1[NP];
    bit [31:0] drop1[NP];
    bit [31:0] pair_errors;
    bit [31:0] array_downs;
    bit [31:0] value;

    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    wait_samples(OTHER, 300);
    read_counts(down0, drop0);
    rd_expect(REG_ARRAY + 16'(ARR_PAIR_ERRORS), 0, "array on: PAIR_ERRORS before");
    rd_expect(REG_ARRAY + 16'(ARR_DOWNS), 0, "array on: ARRAY_DOWNS before");
    clear_flags();

    fast_on(FAST_PERIOD_ARRAY);
    wait_change(REG_ARRAY + 16'(ARR_PAIR_ERRORS), 0, SATURATE_CYCLES, "array on", pair_errors);
    rd(REG_ARRAY + 16'(ARR_DOWNS), array_downs);
    check(array_downs >= 1, "array on: the pairing error left the array up");
    arr_rd(ARR_FLAGS, value);
    check(value[9], $sformatf("array on: ARRAY_FLAGS 0x%h without PAIR_ERROR", value));
    check_irq(IRQ_ARRAY_DOWN, 1, "array on");
    fast_off();

    reset_ports(NP'(1) << VICTIM, 80);
    arr_rd(ARR_STATUS, value);
    check(value[1:0] == 2'b10, $sformatf("array on: ARRAY_STATUS 0x%h after the victim's reset", value));
    reset_ports('1, 80);
    wait_array_up();
    wait_samples(OTHER, 300);

    read_counts(down1, drop1);
    rd(REG_ARRAY + 16'(ARR_PAIR_ERRORS), pair_errors);
    rd(REG_ARRAY + 16'(ARR_DOWNS), array_downs);
    note($sformatf("array on: %0d pairing errors, %0d downs, victim DROP_COUNT %0d to %0d", pair_errors,
                   array_downs, drop0[VICTIM], drop1[VICTIM]));
    check(drop1[VICTIM] - drop0[VICTIM] >= RUN_SATURATED,
          $sformatf("array on: victim counted %0d drops", drop1[VICTIM] - drop0[VICTIM]));
    rd(port_reg(VICTIM, REG_PORT_STATUS), value);
    check(value[1], $sformatf("array on: victim PORT_STATUS 0x%h without OVERFLOW", value));
    arr_rd(ARR_STATUS, value);
    check(value[1:0] == 2'b01, $sformatf("array on: ARRAY_STATUS 0x%h, expected up and paired", value));
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_PORT_STATUS), value);
      check(value[0], $sformatf("array on: port %0d PORT_STATUS 0x%h", p, value));
    end
    check_irq(IRQ_FIFO_OVERFLOW, 1, "array on");

    // Back at the nominal rate the array stays up
    wait_samples(OTHER, 3000);
    rd_expect(REG_ARRAY + 16'(ARR_PAIR_ERRORS), pair_errors, "array on: PAIR_ERRORS after the return");
    rd_expect(REG_ARRAY + 16'(ARR_DOWNS), array_downs, "array on: ARRAY_DOWNS after the return");
    arr_rd(ARR_STATUS, value);
    check(value[1:0] == 2'b01, $sformatf("array on: ARRAY_STATUS 0x%h after the return", value));
  endtask

  // EN set and cleared inside the 16 cycles of the enabling state: the array never comes up, every
  // port goes down once and comes back up re-aligned, and the time base keeps counting
  task automatic enable_abort_case();
    longint unsigned w0[NP];
    longint unsigned w1[NP];
    longint unsigned e0[NP];
    longint unsigned e1[NP];
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned last;
    longint unsigned now;
    longint unsigned set_cycle;
    longint unsigned clear_cycle;
    longint signed difference;
    bit [31:0] down0[NP];
    bit [31:0] drop0[NP];
    bit [31:0] down1[NP];
    bit [31:0] drop1[NP];
    bit [31:0] value;
    int skew;
    int resp_wait;

    wait_samples(OTHER, 300);
    clear_flags();
    smp_pause();
    read_write_indexes(32'h0, w0);
    read_tb_now(t0);
    for (int p = 0; p < NP; p++) e0[p] = smp_edges[p];
    read_counts(down0, drop0);
    smp_resume();

    // Both writes back to back, without the host's random skew
    skew = host_max_skew;
    resp_wait = host_max_resp_wait;
    host_max_skew = 0;
    host_max_resp_wait = 0;
    set_cycle = cycle;
    arr_wr(ARR_CTRL, 32'h81);
    arr_wr(ARR_CTRL, 32'h80);
    clear_cycle = cycle;
    host_max_skew = skew;
    host_max_resp_wait = resp_wait;
    check(clear_cycle - set_cycle < 16, $sformatf("testbench: EN set and cleared %0d cycles apart",
                                                  clear_cycle - set_cycle));

    // The time base never steps back
    last = t0;
    for (int i = 0; i < 60; i++) begin
      read_tb_now(now);
      check(now >= last, $sformatf("enable cancelled: time base from %0d back to %0d", last, now));
      last = now;
    end
    wait_samples(OTHER, 400);
    for (int p = 0; p < NP; p++) wait_port_up(p);

    smp_pause();
    read_write_indexes(32'h0, w1);
    read_tb_now(t1);
    for (int p = 0; p < NP; p++) e1[p] = smp_edges[p];
    read_counts(down1, drop1);
    difference = longint'(t1 - t0) - longint'(e1[OTHER] - e0[OTHER]);
    note($sformatf("enable cancelled: T from %0d to %0d over %0d edges of port %0d", t0, t1,
                   e1[OTHER] - e0[OTHER], OTHER));
    check(difference >= -2 && difference <= 2,
          $sformatf("enable cancelled: T moved by %0d over %0d edges of the reference port", longint'(t1 - t0),
                    e1[OTHER] - e0[OTHER]));
    for (int p = 0; p < NP; p++) begin
      check_aligned(OTHER, w1[OTHER], p, w1[p], "enable cancelled");
      check(down1[p] == down0[p] + 1, $sformatf("enable cancelled: port %0d went down %0d times", p,
                                                down1[p] - down0[p]));
      check(drop1[p] == drop0[p], $sformatf("enable cancelled: port %0d dropped %0d samples", p,
                                            drop1[p] - drop0[p]));
      rd(port_reg(p, REG_PORT_STATUS), value);
      check(value[2:0] == 3'b101, $sformatf("enable cancelled: port %0d PORT_STATUS 0x%h", p, value));
    end
    smp_resume();
    arr_rd(ARR_STATUS, value);
    check(value[1:0] == 2'b00, $sformatf("enable cancelled: ARRAY_STATUS 0x%h", value));
    rd_expect(REG_ARRAY + 16'(ARR_DOWNS), 0, "enable cancelled: ARRAY_DOWNS");
    rd_expect(REG_ARRAY + 16'(ARR_PAIR_ERRORS), 0, "enable cancelled: PAIR_ERRORS");
    check_irq(IRQ_PORT_DOWN, 1, "enable cancelled");
    check_irq(IRQ_ARRAY_DOWN, 0, "enable cancelled");
    check_quiet_window("enable cancelled, array off");
  endtask

  // One write with AW and W presented together from cycle start on, B taken as soon as it comes.
  // The handshake is the cycle in which the later of AW and W was accepted.
  task automatic timed_write(input bit [15:0] addr, input bit [31:0] data, input longint unsigned start,
                             output longint unsigned handshake, output bit [1:0] resp);
    bit aw_done;
    bit w_done;
    while (cycle < start) @(posedge clk);
    s_awaddr <= addr;
    s_awprot <= 3'h0;
    s_awvalid <= 1'b1;
    s_wdata <= data;
    s_wstrb <= 4'hF;
    s_wvalid <= 1'b1;
    aw_done = 0;
    w_done = 0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!aw_done && s_awready) begin
        aw_done = 1;
        s_awvalid <= 1'b0;
      end
      if (!w_done && s_wready) begin
        w_done = 1;
        s_wvalid <= 1'b0;
      end
    end
    handshake = cycle;
    do @(posedge clk); while (!s_bvalid);
    resp = s_bresp;
  endtask

  // Two writes of one register, the second handshake delay cycles after the first
  task automatic write_pair(input bit [15:0] addr, input bit [31:0] first, input bit [31:0] second,
                            input int delay, output longint unsigned first_at,
                            output longint unsigned second_at, output bit [1:0] first_resp,
                            output bit [1:0] second_resp);
    host_lock();
    s_bready <= 1'b1;
    timed_write(addr, first, cycle, first_at, first_resp);
    timed_write(addr, second, first_at + longint'(delay) - 1, second_at, second_resp);
    s_bready <= 1'b0;
    host_unlock();
  endtask

  // ARRAY_CTRL written with EN set and again with EN clear a given number of cycles after the
  // first write's handshake, then TB_NOW_LO read back to back. Returns whether the array had
  // time to come up in between (a second down of every port).
  task automatic enable_clear_trial(int trial, int delay, output bit came_up);
    longint unsigned w1[NP];
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned e0;
    longint unsigned e1;
    longint unsigned set_at;
    longint unsigned clear_at;
    longint signed difference;
    bit [31:0] down0[NP];
    bit [31:0] drop0[NP];
    bit [31:0] down1[NP];
    bit [31:0] drop1[NP];
    bit [31:0] last;
    bit [31:0] now;
    bit [31:0] value;
    bit [1:0] set_resp;
    bit [1:0] clear_resp;
    string what;
    what = $sformatf("trial %0d, EN cleared %0d cycles after the set", trial, delay);
    came_up = 0;

    smp_pause();
    read_tb_now(t0);
    e0 = smp_edges[OTHER];
    read_counts(down0, drop0);
    clear_flags();
    smp_resume();
    repeat (test_rng.range(0, 40)) @(posedge clk);

    // Set, then clear on the chosen cycle
    write_pair(REG_ARRAY + 16'(ARR_CTRL), 32'h81, 32'h80, delay, set_at, clear_at, set_resp, clear_resp);
    check(set_resp == AXI_RESP_OKAY && !amodel.reg_write(ARR_CTRL, 32'h81, 0),
          $sformatf("%s: enable answered %0d", what, set_resp));
    check(clear_resp == AXI_RESP_OKAY && !amodel.reg_write(ARR_CTRL, 32'h80, 0),
          $sformatf("%s: disable answered %0d", what, clear_resp));
    check(clear_at - set_at == longint'(delay),
          $sformatf("testbench: %s, but the handshakes were %0d cycles apart", what, clear_at - set_at));

    // The time base holds or counts on
    last = t0[31:0];
    for (int i = 0; i < 48; i++) begin
      rd(REG_TB_NOW_LO, now);
      check(now >= last, $sformatf("%s: TB_NOW_LO from %0d back to %0d, read %0d", what, last, now, i));
      last = now;
    end
    for (int p = 0; p < NP; p++) wait_port_up(p);
    wait_samples(OTHER, 40);

    // Ports back up aligned, counted down once (twice if the array came up), and T on the
    // reference port's count
    smp_pause();
    read_write_indexes(32'h0, w1);
    read_tb_now(t1);
    check(t1 >= longint'(last), $sformatf("%s: T %0d after TB_NOW_LO read %0d", what, t1, last));
    e1 = smp_edges[OTHER];
    read_counts(down1, drop1);
    difference = longint'(t1 - t0) - longint'(e1 - e0);
    check(difference >= -2 && difference <= 2,
          $sformatf("%s: T moved by %0d over %0d edges of port %0d", what, longint'(t1 - t0), e1 - e0, OTHER));
    came_up = down1[0] - down0[0] == 2;
    for (int p = 0; p < NP; p++) begin
      check_aligned(OTHER, w1[OTHER], p, w1[p], what);
      check(down1[p] - down0[p] == 1 || (delay >= 16 && down1[p] - down0[p] == 32'(1 + came_up)),
            $sformatf("%s: port %0d went down %0d times", what, p, down1[p] - down0[p]));
      check(drop1[p] == drop0[p], $sformatf("%s: port %0d dropped %0d samples", what, p, drop1[p] - drop0[p]));
      rd(port_reg(p, REG_PORT_STATUS), value);
      check(value[2:0] == 3'b101, $sformatf("%s: port %0d PORT_STATUS 0x%h", what, p, value));
    end
    smp_resume();

    // Array registers: off, paired, nothing counted
    arr_expect(ARR_CTRL, {what, ": ARRAY_CTRL"});
    rd_expect(REG_ARRAY + 16'(ARR_STATUS), amodel.reg_read(ARR_ARM) << 8, {what, ": ARRAY_STATUS"});
    arr_expect(ARR_FLAGS, {what, ": ARRAY_FLAGS"});
    arr_expect(ARR_REFUSED, {what, ": ARRAY_REFUSED"});
    rd_expect(REG_ARRAY + 16'(ARR_DOWNS), 0, {what, ": ARRAY_DOWNS"});
    rd_expect(REG_ARRAY + 16'(ARR_PAIR_ERRORS), 0, {what, ": PAIR_ERRORS"});
    check_irq(IRQ_PORT_DOWN, 1, what);
    check_irq(IRQ_ARRAY_DOWN, 0, what);
  endtask

  // Trials with EN cleared 6 to 10 cycles after the set, inside the enabling state, and 11 to 20
  // cycles after it, across its end, each at a random phase of the samples and frames
  task automatic enable_clear_case();
    longint unsigned now;
    int trials;
    int delay;
    int ups;
    bit came_up;
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 150;
    read_tb_now(now);
    if (now < 1000) wait_samples(OTHER, int'(1000 - now));
    host_max_skew = 0;
    host_max_resp_wait = 0;
    ups = 0;
    for (int i = 0; i < trials; i++) begin
      delay = (i % 3 == 2) ? 11 + (i / 3) % 10 : 6 + i % 5;
      enable_clear_trial(i, delay, came_up);
      ups += came_up;
      wait_samples(OTHER, 20 + test_rng.range(0, 30));
    end
    note($sformatf("%0d trials, the array up before the clear in %0d", trials, ups));
    check_quiet_window("after the trials, array off");
  endtask

  initial begin
    watchdog_cycles = 6_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "off";
    #1;
    array_e2e_init();
    nominal_period = smp_period[VICTIM];
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    wr(REG_IRQ_ENABLE, 32'hFFFF);
    wait_samples(OTHER, 200);
    case (case_name)
      "off": fast_off_case();
      "array": fast_array_case();
      "enable_abort": enable_abort_case();
      "enable_clear": enable_clear_case();
      default: fail({"unknown case ", case_name});
    endcase
    finish_test();
  end
endmodule
