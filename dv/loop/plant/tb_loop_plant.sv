// Loop engine closed on the correlation-level plant, checked against the model, the double-precision loops and the false-lock trials
module tb_loop_plant;
  import grd_pkg::*;
  import grd_model_pkg::*;
  import grd_plant_pkg::*;

  localparam int NE = 4;
  localparam int NC = 96;
  localparam int UPDATE_LIMIT = 200;
  localparam int REG_LIMIT = 8;
  localparam int STALL_LIMIT = 20_000;
  localparam int TRACE_DUMPS = 300;
  localparam int MISMATCH_REPORTS = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  logic      [  NE-1:0] dump_valid = '0;
  logic      [  NE-1:0] dump_ready;
  dump_t     [  NE-1:0] dump_in = '0;
  logic                 upd_valid;
  loop_upd_t            upd;
  logic                 reacq_valid;
  logic      [CH_W-1:0] reacq_ch;
  logic                 rec_valid;
  logic                 rec_ready = 1'b1;
  dump_rec_t            rec;
  logic                 rec_drop;
  logic                 done_valid;
  dump_rec_t            done_rec;
  reg_req_t             reg_req = '0;
  reg_rsp_t             reg_rsp;

  grd_loop #(
      .NUM_ENGINES (NE),
      .NUM_CHANNELS(NC)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_dump_valid (dump_valid),
      .o_dump_ready (dump_ready),
      .i_dump       (dump_in),
      .o_upd_valid  (upd_valid),
      .o_upd        (upd),
      .o_reacq_valid(reacq_valid),
      .o_reacq_ch   (reacq_ch),
      .o_reacq      (),
      .o_rec_valid  (rec_valid),
      .i_rec_ready  (rec_ready),
      .o_rec        (rec),
      .o_rec_drop   (rec_drop),
      .o_done_valid (done_valid),
      .o_done_rec   (done_rec),
      .i_reg_req    (reg_req),
      .o_reg_rsp    (reg_rsp)
  );

  // Plant truth at a dump, kept until its record arrives
  typedef struct {
    grd_loop_plant plant;
    dump_t         dump;
    real           code;
    real           sc;
    real           carr;
  } truth_t;

  grd_loop_model    model;
  grd_plant_surface surface;
  grd_plant_cases   setup;
  grd_loop_plant    plants                [NC];
  // Cases still to run on each channel, one trial after the other
  grd_plant_case    waiting               [NC] [$];
  bit               false_lock = 0;
  bit               four_point = 0;
  // Diagnostic only: close the loops on the model's updates instead of the design's
  bit               model_loop = 0;

  string            folder;
  int               errors = 0;
  int               mismatches = 0;
  int               update_mismatches = 0;
  int               lock_mismatches = 0;
  longint unsigned  cycle = 0;
  longint unsigned  last_progress = 0;
  bit               running = 0;
  int               log_fd = 0;
  int               lock_fd = 0;
  int               trace_fd = 0;
  event             bench_done;

  // Engine dump FIFOs
  dump_t            fifo                  [NE] [$];

  // Per channel: the dump in the loop engine, its expected update and the truth of each dump
  bit               in_flight             [NC];
  longint unsigned  take_cycle            [NC];
  loop_upd_t        exp_upd               [NC];
  truth_t           truth                 [NC] [$];
  int               updates_total = 0;
  int               trials_done = 0;
  int               trials_total = 0;
  int               stops = 0;

  // Records in the order the dumps were taken
  dump_rec_t        exp_rec               [ $];

  reg_rsp_t         reg_answer;
  bit               reg_answered = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[cycle %0d] ERROR: %s", cycle, msg);
  endfunction

  function automatic void mismatch(int count, string msg);
    mismatches++;
    if (count <= MISMATCH_REPORTS) $display("[cycle %0d] MISMATCH: %s", cycle, msg);
  endfunction

  function automatic string build_dir();
    int fd;
    int ch;
    string entry;
    fd = $fopen("/proc/self/environ", "r");
    if (fd == 0) return "build";
    entry = "";
    do begin
      ch = $fgetc(fd);
      if (ch <= 0) begin
        if (entry.len() > 6 && entry.substr(0, 5) == "BUILD=") begin
          $fclose(fd);
          return entry.substr(6, entry.len() - 1);
        end
        entry = "";
      end else begin
        entry = $sformatf("%s%c", entry, ch);
      end
    end while (ch != -1);
    $fclose(fd);
    return "build";
  endfunction

  // Updates compare their rates always, steps and spacing only with their enables
  function automatic loop_upd_t masked(loop_upd_t u);
    if (!u.step_en) begin
      u.carr_step = '0;
      u.code_step = '0;
      u.sc_step   = '0;
    end
    if (!u.spacing_en) u.spacing = '0;
    return u;
  endfunction

  // Signed trace values go through typed variables, because Verilator prints
  // a $signed() slice of a packed struct wrongly
  function automatic longint tap_int(bit [ACC_W-1:0] value);
    bit signed [ACC_W-1:0] v;
    v = value;
    return longint'(v);
  endfunction

  function automatic longint rate_int(bit [PHASE_W-1:0] value);
    bit signed [PHASE_W-1:0] v;
    v = value;
    return longint'(v);
  endfunction

  function automatic void trace_update(grd_loop_plant p, loop_upd_t u);
    longint carr;
    longint code;
    longint sc;
    carr = rate_int(u.carr_rate_loop);
    code = rate_int(u.code_rate_loop);
    sc   = rate_int(u.sc_rate_loop);
    $fwrite(trace_fd, "A %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", p.c.id, p.updates_seen,
            u.rate_en, carr, code, sc, u.step_en, longint'(u.code_step), longint'(u.sc_step),
            u.spacing_en, u.spacing);
  endfunction

  // Channel events

  function automatic void queue_dump(int ch);
    truth_t t;
    t.plant = plants[ch];
    t.dump = t.plant.next_dump();
    t.code = t.plant.err_code;
    t.sc = t.plant.err_sc;
    t.carr = t.plant.err_carr;
    if (t.plant.fault != "") fail($sformatf("case %0d plant: %s", t.plant.c.id, t.plant.fault));
    fifo[ch%NE].push_back(t.dump);
    truth[ch].push_back(t);
    if (false_lock || t.plant.dumps > TRACE_DUMPS) return;
    $fwrite(trace_fd, "T %0d %0d %0d", t.plant.c.id, t.plant.dumps - 1, t.dump.index);
    for (int j = 0; j < TAPS; j++) begin
      $fwrite(trace_fd, " %0d %0d", tap_int(t.dump.taps[j][0]), tap_int(t.dump.taps[j][1]));
    end
    $fwrite(trace_fd, "\n");
  endfunction

  function automatic void on_take(dump_t d);
    loop_upd_t u;
    loop_out_t lo;
    if (in_flight[d.ch]) fail($sformatf("channel %0d taken with a dump in flight", d.ch));
    model.process(d, u, lo);
    if (model.unknown_state) fail($sformatf("model holds no state for channel %0d", d.ch));
    exp_upd[d.ch] = u;
    exp_rec.push_back(grd_loop_model::record(d, lo, model.last_word0));
    in_flight[d.ch]  = 1;
    take_cycle[d.ch] = cycle;
  endfunction

  // A trial ends with its last record; the channel then starts its next case
  function automatic bit trial_over(grd_loop_plant p);
    return p.records_seen == p.dumps && (p.stopped || p.updates_seen >= p.c.warmup + p.c.updates);
  endfunction

  function automatic void next_trial(int ch);
    bit [1:0] version;
    version = (plants[ch] == null) ? 2'd0 : plants[ch].version + 2'd1;
    plants[ch] = null;
    if (waiting[ch].size() == 0) return;
    plants[ch] = new(waiting[ch].pop_front(), surface, version);
    queue_dump(ch);
  endfunction

  function automatic void on_update(loop_upd_t u, bit reacq, int reacq_at);
    int ch;
    grd_loop_plant p;
    loop_upd_t got;
    loop_upd_t expected;
    ch = u.ch;
    if ($isunknown(u) || ch >= NC || !in_flight[ch] || plants[ch] == null) begin
      fail($sformatf("update for channel %0d, which has no dump in the loop engine", ch));
      return;
    end
    p = plants[ch];
    got = masked(u);
    expected = masked(exp_upd[ch]);
    if (got != expected) begin
      update_mismatches++;
      mismatch(update_mismatches, $sformatf(
               "case %0d (channel %0d) update %0d is %h, the model's %h",
               p.c.id,
               ch,
               p.updates_seen,
               got,
               expected
               ));
    end
    if (cycle - take_cycle[ch] > UPDATE_LIMIT)
      fail($sformatf("channel %0d update %0d cycles after its dump", ch, cycle - take_cycle[ch]));
    if (u.stop && !(reacq && reacq_at == ch))
      fail($sformatf("channel %0d stopped without its reacquisition request", ch));
    if (!false_lock && p.updates_seen < TRACE_DUMPS) trace_update(p, u);
    in_flight[ch] = 0;
    p.updates_seen++;
    updates_total++;
    last_progress = cycle;
    if (model_loop) u = exp_upd[ch];
    p.take_update(u);
    if (u.stop) begin
      p.stopped = 1;
      stops++;
    end else if (p.updates_seen < p.c.warmup + p.c.updates) begin
      queue_dump(ch);
    end
    if (trial_over(p)) begin
      trials_done++;
      next_trial(ch);
    end
  endfunction

  function automatic void on_record(dump_rec_t r);
    dump_rec_t e;
    truth_t t;
    grd_loop_plant p;
    int ch;
    bit [127:0] lock;
    if ($isunknown(r) || exp_rec.size() == 0) begin
      fail("record with unknown bits or with no dump outstanding");
      return;
    end
    e  = exp_rec.pop_front();
    ch = e.dump.ch;
    t  = truth[ch].pop_front();
    p  = t.plant;
    if (r != e) begin
      dump_rec_t r_rest;
      dump_rec_t e_rest;
      r_rest = r;
      e_rest = e;
      r_rest.dump.loop_word0 = '0;
      e_rest.dump.loop_word0 = '0;
      r_rest.loop.lock_beat = '0;
      e_rest.loop.lock_beat = '0;
      if (r_rest == e_rest && r.dump.loop_word0[12] == e.dump.loop_word0[12]) lock_mismatches++;
      mismatch(mismatches - update_mismatches + 1, $sformatf(
               "case %0d (channel %0d) record %0d is %h %h, the model's %h %h",
               p.c.id,
               ch,
               p.records_seen,
               r.dump.loop_word0,
               r.loop,
               e.dump.loop_word0,
               e.loop
               ));
    end
    if (model_loop) r = e;
    $fwrite(log_fd, "%0d %0d %.12e %.12e %.12e %.12e\n", p.c.id, p.records_seen, t.code, t.sc,
            p.range_error(r.loop.range, t.code), t.carr);
    lock = r.loop.lock_beat;
    $fwrite(lock_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", p.c.id, p.records_seen,
            r.dump.loop_word0[13], r.dump.loop_word0[14], lock[31:24], lock[66], lock[67],
            r.loop.correction, lock[64], r.loop.mag[0], r.loop.mag[5], r.loop.mag[6]);
    p.records_seen++;
    if (trial_over(p) && plants[ch] == p && !in_flight[ch]) begin
      trials_done++;
      next_trial(ch);
    end
  endfunction

  // Handshakes on each edge, then the next cycle's offers

  always @(posedge clk) begin : bench
    cycle++;
    if (rst_n && running) begin
      for (int e = 0; e < NE; e++) begin
        if (dump_valid[e] && dump_ready[e] === 1'b1) on_take(fifo[e].pop_front());
      end
      if (upd_valid === 1'b1) on_update(upd, reacq_valid === 1'b1, int'(reacq_ch));
      else if (reacq_valid !== 1'b0) fail("reacquisition request without an update");
      if (rec_valid === 1'b1) on_record(rec);
      if (rec_drop !== 1'b0) fail("record dropped while the ring takes every record");
    end
    if (reg_rsp.valid === 1'b1) begin
      reg_answer   = reg_rsp;
      reg_answered = 1;
    end
    for (int e = 0; e < NE; e++) begin
      dump_valid[e] <= running && fifo[e].size() > 0;
      dump_in[e] <= (fifo[e].size() > 0) ? fifo[e][0] : '0;
    end
    ->bench_done;
  end

  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    longint unsigned issued;
    @(bench_done);
    reg_answered = 0;
    reg_req <= '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data};
    issued = cycle;
    @(bench_done);
    reg_req <= '0;
    while (!reg_answered && cycle < issued + REG_LIMIT) @(bench_done);
    if (!reg_answered) fail($sformatf("no response to the profile write at 0x%h", addr));
    else if (reg_answer.error) fail($sformatf("profile write at 0x%h answered an error", addr));
    model.reg_write(addr, data);
  endtask

  function automatic bit all_done();
    return trials_done == trials_total;
  endfunction

  initial begin
    longint unsigned seed;
    string simulator;
    string command;
    string verdict;
    int    verdict_fd;
    int    status;
    bit    missed;
    int count;
    missed = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    false_lock = $test$plusargs("false_lock");
    four_point = false_lock && $test$plusargs("four_point");
    model_loop = $test$plusargs("model_loop");
    if (model_loop)
      $display("loop plant: loops closed on the model's updates, which is a diagnostic run");
`ifdef VERILATOR
    simulator = "verilator";
`else
    simulator = "sim";
`endif
    folder = $sformatf("%s/%s/%s_%0d", build_dir(),
                       four_point ? "false_lock_four_point" : false_lock ? "false_lock" : "loop_plant", simulator,
                       seed);
    void'($value$plusargs("plant_dir=%s", folder));
    $display("loop plant: seed %0d, folder %s", seed, folder);

    // Tables and cases, written for this run
    command = $sformatf("python3 dv/loop/plant/plant_gen.py '%s' --seed %0d", folder, seed);
    if (false_lock) command = {command, " --false-lock"};
    if (four_point) command = {command, " --four-point"};
    if ($value$plusargs("updates=%d", count))
      command = {command, $sformatf(" --updates %0d", count)};
    if ($value$plusargs("warmup=%d", count)) command = {command, $sformatf(" --warmup %0d", count)};
    if ($system(command) != 0) begin
      $display("TEST FAILED: %s did not run", command);
      $finish;
    end
    surface = new();
    setup   = new();
    if (!surface.load(folder) || !setup.load({folder, "/cases.txt"})) begin
      $display("TEST FAILED: cannot read the plant tables or cases in %s", folder);
      $finish;
    end
    log_fd   = $fopen({folder, "/fixed_errors.txt"}, "w");
    lock_fd  = $fopen({folder, "/lock_events.txt"}, "w");
    trace_fd = $fopen({folder, "/plant_trace.txt"}, "w");
    if (log_fd == 0 || lock_fd == 0 || trace_fd == 0) begin
      $display("TEST FAILED: cannot write in %s", folder);
      $finish;
    end
    model = new(NC);
    foreach (setup.cases[i]) begin
      if (setup.cases[i].ch < 0 || setup.cases[i].ch >= NC) begin
        $display("TEST FAILED: case %0d on channel %0d", setup.cases[i].id, setup.cases[i].ch);
        $finish;
      end
      waiting[setup.cases[i].ch].push_back(setup.cases[i]);
    end
    trials_total = setup.cases.size();

    repeat (10) @(bench_done);
    rst_n <= 1'b1;
    repeat (5) @(bench_done);
    for (int k = 0; k < LOOP_PROFILES; k++) begin
      for (int w = 0; w < LOOP_PROFILE_WORDS; w++) begin
        if (setup.profile[k][w] != 0)
          reg_write(LOOP_REG_BASE + 12'(k * LOOP_PROFILE_WORDS + w), setup.profile[k][w]);
      end
    end

    // Closed loop until every channel has its warm-up and measured updates
    foreach (waiting[ch]) next_trial(ch);
    running = 1;
    last_progress = cycle;
    while (!all_done()) begin
      @(bench_done);
      if (cycle > last_progress + STALL_LIMIT) begin
        fail($sformatf("no update for %0d cycles", STALL_LIMIT));
        break;
      end
    end
    running = 0;
    $fclose(log_fd);
    $fclose(lock_fd);
    $fclose(trace_fd);

    $display(
        "loop plant: %0d trials, %0d updates and records checked against the model, %0d differ, %0d stops",
        trials_done, updates_total, mismatches, stops);
    $display(
        "loop plant: %0d updates differ, %0d records differ in the lock supervisor's fields alone",
        update_mismatches, lock_mismatches);
    if (mismatches > 0) fail($sformatf("%0d updates or records differ from the model", mismatches));
    if (all_done()) begin
      if (false_lock)
        command = $sformatf("python3 dv/loop/plant/false_lock.py '%s'%s", folder, four_point ? " --four-point" : "");
      else command = $sformatf("python3 dv/loop/plant/loop_accuracy.py '%s'", folder);
      void'($system($sformatf("rm -f '%s/verdict.txt'", folder)));
      status = $system(command);
      if (false_lock && !four_point) begin
        // A recovery share under its target alone is the run's own verdict, and anything else
        // short of "met" fails
        verdict = "";
        verdict_fd = $fopen({folder, "/verdict.txt"}, "r");
        if (verdict_fd != 0) begin
          void'($fscanf(verdict_fd, "%s", verdict));
          $fclose(verdict_fd);
        end
        if (verdict == "recovery" && status != 0) missed = 1;
        else if (verdict != "met" || status != 0)
          fail($sformatf("false-lock trials failed or not measured (verdict '%s', exit %0d)", verdict, status));
      end else if (status != 0) fail("target figures missed or not measured");
    end
    if (errors == 0 && missed) $display("TEST MISSED recovery");
    else if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
