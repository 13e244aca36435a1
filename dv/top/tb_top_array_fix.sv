// Array mode at a sample rate near one round per frame, with pairing errors close after the
// first round of an up period; the large build defines GRD_TOP_LARGE first
module tb_top_array_fix;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_top_array.svh"

  // About 95 MHz, so that the head takes a round in nearly every frame of four core cycles
  localparam real FAST_PERIOD = 10.5;
  localparam int VICTIM = NP - 1;

  string case_name;
  int unsigned downs = 0;
  int unsigned pair_errors = 0;

  `define FIX_FRONTEND dut.u_gnss.u_frontend
  `define FIX_VICTIM dut.u_gnss.u_frontend.u_ingest.g_port[VICTIM].g_present.u_port

  // T never steps back while every element runs from one clock
  longint unsigned time_last = 0;
  longint unsigned time_backs = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (`FIX_FRONTEND.u_timebase.o_time < time_last) begin
        time_backs++;
        fail($sformatf("T stepped back from %0d to %0d", time_last, `FIX_FRONTEND.u_timebase.o_time));
      end
      time_last = `FIX_FRONTEND.u_timebase.o_time;
    end
  end

  task automatic check_counts(string what);
    rd_expect(REG_ARRAY + 16'(ARR_DOWNS), downs, {what, " ARRAY_DOWNS"});
    rd_expect(REG_ARRAY + 16'(ARR_PAIR_ERRORS), pair_errors, {what, " PAIR_ERRORS"});
  endtask

  task automatic check_ports(bit up, string what);
    bit [31:0] value;
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_PORT_STATUS), value);
      check(value[0] == up, $sformatf("%s: port %0d status 0x%h", what, p, value));
    end
  endtask

  fe_entry_t forced_entry;

  // One entry of the victim written with its tag one behind
  task automatic force_tag_behind();
    @(negedge smp_clk[VICTIM]);
    #1;
    forced_entry = `FIX_VICTIM.wr_entry;
    forced_entry.tag = forced_entry.tag - 1'b1;
    force `FIX_VICTIM.wr_entry = forced_entry;
    @(negedge smp_clk[VICTIM]);
    release `FIX_VICTIM.wr_entry;
  endtask

  // Entry e0 of the victim one behind takes the array down, and aligning takes the first round of
  // the next up period from entry e0 + 1. Entry e0 + 2, one behind too, then gives a pairing error
  // at the next decision, and the second up period's first round comes three frames later with
  // the index two above the first one's. T must hold each first round's index until its beams are
  // written and never step back.
  task automatic stale_first_case();
    longint unsigned now;
    bit [31:0] value;
    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    wait_samples(0, 500);
    check_ports(1, "stale first round: up");
    wr(REG_IRQ_STATUS, 32'hFFFF);

    for (int trial = 0; trial < 4; trial++) begin
      wait_samples(0, 300 + 37 * trial);
      force_tag_behind();
      force_tag_behind();
      pair_errors += 2;
      downs += 2;
      wait_samples(0, 400);
      check_counts($sformatf("stale first round, trial %0d:", trial));
      rd(REG_ARRAY + 16'(ARR_STATUS), value);
      check(value[0] == 1'b1, $sformatf("stale first round, trial %0d: ARRAY_STATUS 0x%h", trial, value));
      check_ports(1, $sformatf("stale first round, trial %0d: back up", trial));
    end
    read_tb_now(now);
    check(now >= time_last - 64 && now <= time_last + 64, $sformatf("TB_NOW %0d, T %0d", now, time_last));
    check(time_backs == 0, $sformatf("T stepped back %0d times", time_backs));
  endtask

  // A restart mark at the head of the victim's FIFO for the decision at which EN is first seen
  // cleared. That decision takes the array to disabling and is no pairing error, so nothing is
  // counted, PAIR_ERROR stays clear and no IRQ_ARRAY_DOWN is raised. The heads hold still until
  // that decision, because no decision before it takes a sample.
  `define FIX_PAIR dut.u_gnss.u_frontend.u_ingest.u_pair
  fe_entry_t [TDM_SLOTS-1:0] forced_heads;

  task automatic restart_disable_case();
    bit [31:0] value;
    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    wait_samples(0, 500);
    check_ports(1, "restart at disable: up");
    wr(REG_IRQ_STATUS, 32'hFFFF);
    fork
      arr_wr(ARR_CTRL, 32'h80);
      begin
        wait (`FIX_PAIR.en_r == 1'b0);
        check(`FIX_PAIR.state_r == 3'd3, "restart at disable: the array left the up state before EN fell");
        forced_heads = `FIX_FRONTEND.u_ingest.fifo_data;
        forced_heads[VICTIM].drops = '1;
        force `FIX_FRONTEND.u_ingest.fifo_data = forced_heads;
        wait (`FIX_PAIR.state_r != 3'd3);
        @(negedge clk);
        release `FIX_FRONTEND.u_ingest.fifo_data;
      end
    join
    wait_samples(0, 200);
    check_counts("restart at disable:");
    arr_rd(ARR_FLAGS, value);
    check(value[9] == 1'b0, $sformatf("restart at disable: ARRAY_FLAGS 0x%h with PAIR_ERROR", value));
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_ARRAY_DOWN] == 1'b0, $sformatf("restart at disable: IRQ_STATUS 0x%h with IRQ_ARRAY_DOWN", value));
    rd(REG_ARRAY + 16'(ARR_STATUS), value);
    check(value[0] == 1'b0, $sformatf("restart at disable: ARRAY_STATUS 0x%h", value));
    check_ports(1, "restart at disable: array off");
  endtask

  initial begin
    watchdog_cycles = 400_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "stale_first";
    #1;
    array_e2e_init();
    for (int p = 0; p < NP; p++) smp_period[p] = FAST_PERIOD;
    void'(agen.add_noise_jammer(20.0, 120.0, 20.0));
    agen.set_loading(4.5, 1.0);
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    wr(REG_IRQ_ENABLE, 32'hFFFF);
    case (case_name)
      "stale_first": stale_first_case();
      "restart_disable": restart_disable_case();
      default: fail({"unknown case ", case_name});
    endcase
    finish_test();
  end
endmodule
