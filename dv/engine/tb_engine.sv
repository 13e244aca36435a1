// Engine testbench, checked against the channel model; +CASE=<name> picks the case
module tb_engine;
  import grd_pkg::*;
  import grd_model_pkg::*;
  import tb_engine_pkg::*;

  localparam int ENGINE_ID = 0;
  localparam int STALL_LIMIT = 200_000;

  logic clk;
  logic rst_n;
  logic [1:0] slot;

  logic pass_valid;
  logic pass_ready;
  pass_in_t pass_in;
  logic done_valid;
  pass_out_t done;
  sbuf_rd_req_t sbuf_req;
  sbuf_rd_rsp_t sbuf_rsp;
  code_rd_req_t code_req;
  logic code_gnt;
  code_rd_rsp_t code_rsp;
  logic dump_valid;
  logic dump_ready;
  dump_t dump;
  logic [31:0] stall_count;

  grd_engine #(
      .ENGINE(ENGINE_ID)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_slot       (slot),
      .i_pass_valid (pass_valid),
      .o_pass_ready (pass_ready),
      .i_pass       (pass_in),
      .o_done_valid (done_valid),
      .o_done       (done),
      .o_sbuf_req   (sbuf_req),
      .i_sbuf_rsp   (sbuf_rsp),
      .o_code_req   (code_req),
      .i_code_gnt   (code_gnt),
      .i_code_rsp   (code_rsp),
      .o_dump_valid (dump_valid),
      .i_dump_ready (dump_ready),
      .o_dump       (dump),
      .i_beam_commit('0),
      .i_beam_commit_index('0),
      .o_stall_count(stall_count)
  );

  // Testbench state

  string case_name;
  longint unsigned seed;
  grd_chan_rng rng;
  grd_code_image code_ram;
  grd_chan_model model;
  eng_samples samples;
  eng_case tc;
  eng_chan chans[NUM_SLOTS];
  int next_job;
  int rr;

  pass_out_t exp_done[$];
  dump_t exp_dump[$];
  bit exp_hand[$];

  // Stall bookkeeping: dumps of accepted passes, of ended passes and taken
  // from the FIFO, and the cycles in which a stall must or may be counted
  localparam int DUMP_DEPTH = 4;
  localparam int STALL_SETTLE = 4;
  localparam int LAST_READ_SETTLE = 128;
  typedef struct {
    int dumps;
    longint unsigned last_word;
    logic [PORT_W-1:0] port;
    bit last_read;
    longint unsigned last_read_at;
  } flight_t;
  int offered_dumps[$];
  flight_t flights[$];
  longint unsigned dumps_accepted;
  longint unsigned dumps_ended;
  longint unsigned dumps_taken;
  bit must_hist[STALL_SETTLE];
  bit may_hist[STALL_SETTLE];
  longint unsigned must_cycles;
  longint unsigned may_cycles;
  longint unsigned exact_one;
  longint unsigned exact_zero;
  bit stale_key[longint unsigned];

  int errors;
  longint unsigned cycle;
  longint unsigned last_progress;
  int passes_issued;
  int passes_done;
  int dumps_seen;
  int dumps_at_lane[4];
  int dumps_in_tail;
  int flag_count[DFLAG_HOST_STEP+1];
  int stops_seen[8];
  int commits_seen;
  logic [31:0] stall_last;
  int resets_done;
  int stale_steps;
  int stale_spacings;
  int ovl_back_hits;
  int ovl_word_hits;
  int spacing_passes;
  int spacing_commits;
  int hand_checked;
  int hand_rate_before;
  int hand_rate_after;
  int hand_rate_de;
  real bias_sum;
  real bias_sq;
  int bias_n;
  int snr_fd;

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  // Read slot, one cycle per engine
  always @(posedge clk) begin
    if (!rst_n) slot <= '0;
    else slot <= slot + 2'd1;
  end

  // Sample buffer: a request in the engine's slot returns its word two
  // cycles later
  sbuf_rd_rsp_t sbuf_pipe[SBUF_RD_LAT];
  assign sbuf_rsp = sbuf_pipe[SBUF_RD_LAT-1];

  always @(posedge clk) begin
    sbuf_rd_rsp_t rsp;
    longint unsigned key;
    rsp = '0;
    if (rst_n && sbuf_req.valid && slot == 2'(ENGINE_ID)) begin
      key = (64'(sbuf_req.word) << 2) | 64'(sbuf_req.port);
      rsp.valid = 1'b1;
      rsp.data = samples.word(int'(sbuf_req.port), 64'(sbuf_req.word));
      if (stale_key.exists(key)) begin
        rsp.stale = 1'b1;
        stale_key.delete(key);
      end
    end
    sbuf_pipe[0] <= rsp;
    for (int i = 1; i < SBUF_RD_LAT; i++) sbuf_pipe[i] <= rst_n ? sbuf_pipe[i-1] : '0;
  end

  // Code RAM: random grant delay, data two cycles after the grant, and the
  // request must be held until granted
  logic grant_allow;
  code_rd_rsp_t code_pipe[CODE_RD_LAT];
  code_rd_req_t code_req_q;
  logic code_wait_q;
  assign code_gnt = code_req.valid && grant_allow;
  assign code_rsp = code_pipe[CODE_RD_LAT-1];

  always @(posedge clk) begin
    code_rd_rsp_t rsp;
    rsp = '0;
    if (!rst_n) begin
      grant_allow <= 1'b0;
      code_wait_q <= 1'b0;
    end else begin
      grant_allow <= rng.chance(tc.grant_pct);
      if (code_wait_q && (!code_req.valid || code_req.addr != code_req_q.addr)) begin
        $error("code request dropped or changed before its grant");
        errors++;
      end
      code_wait_q <= code_req.valid && !code_gnt;
      code_req_q <= code_req;
      if (code_req.valid && code_gnt) begin
        rsp.valid = 1'b1;
        rsp.data = code_ram.words[code_req.addr];
      end
    end
    code_pipe[0] <= rsp;
    for (int i = 1; i < CODE_RD_LAT; i++) code_pipe[i] <= rst_n ? code_pipe[i-1] : '0;
  end

  // Dump FIFO backpressure, with long stalls now and then. With long holds
  // the output is held for thousands of cycles, with a single take now and
  // then, and opened again for a while.
  int ready_hold;
  int ready_open;
  always @(posedge clk) begin
    if (!rst_n) begin
      dump_ready <= 1'b0;
      ready_hold <= 0;
      ready_open <= 0;
    end else if (tc.long_holds) begin
      if (ready_hold > 0) begin
        ready_hold <= ready_hold - 1;
        dump_ready <= rng.range(0, 999) < 3 && !dump_ready;
        if (ready_hold == 1) ready_open <= int'(rng.range(100, 800));
      end else if (ready_open > 0) begin
        ready_open <= ready_open - 1;
        dump_ready <= 1'b1;
      end else begin
        ready_hold <= int'(rng.range(1500, 5000));
        dump_ready <= 1'b0;
      end
    end else if (ready_hold > 0) begin
      ready_hold <= ready_hold - 1;
      dump_ready <= 1'b0;
    end else begin
      dump_ready <= rng.chance(tc.ready_pct);
      if (tc.ready_pct < 100 && rng.chance(1)) ready_hold <= int'(rng.range(50, 600));
    end
  end

  // Scheduler

  function automatic void shift_job(eng_job job, longint unsigned blocks);
    longint unsigned samples_ofs;
    samples_ofs = blocks * BLOCK_SAMPLES;
    foreach (job.cmds[i]) job.cmds[i].target += samples_ofs;
    job.commit_tic += samples_ofs;
    job.commit_from += blocks;
  endfunction

  function automatic void launch(eng_chan chan);
    eng_job job;
    longint unsigned first_block;
    if (tc.slot_jobs[chan.slot].size() != 0) begin
      job = tc.slot_jobs[chan.slot].pop_front();
    end else if (next_job < tc.jobs.size()) begin
      job = tc.jobs[next_job];
      next_job++;
    end else begin
      chan.job = null;
      return;
    end
    first_block = job.cmds[0].target / BLOCK_SAMPLES;
    // A job bound to a slot carries samples made for its own time, so it is never moved
    if (chan.next_block + 1 > first_block && job.slot >= 0)
      $fatal(1, "job %s would start before the end of the slot's last job", job.name);
    if (chan.next_block + 1 > first_block) shift_job(job, chan.next_block + 1 - first_block);
    chan.job = job;
    chan.running = 1;
    chan.passes_done = 0;
    chan.hand_on = 0;
    chan.hand_until = '1;
    chan.dumps = 0;
    chan.upd_pending = 0;
    chan.commit_pending = job.commit_en;
    chan.next_block = job.cmds[0].target / BLOCK_SAMPLES;
  endfunction

  function automatic loop_upd_t make_update(eng_chan chan, dump_t d);
    loop_upd_t upd;
    upd = '0;
    if (chan.job.upd_plan.exists(chan.dumps)) upd = chan.job.upd_plan[chan.dumps];
    else if (rng.chance(chan.job.rand_upd_pct)) begin
      upd.rate_en = rng.chance(70);
      upd.carr_rate_loop = PHASE_W'(rng.range(-2000000000, 2000000000));
      upd.code_rate_loop = PHASE_W'(rng.range(-200000000, 200000000));
      upd.sc_rate_loop = PHASE_W'(rng.range(-200000000, 200000000));
      upd.step_en = rng.chance(50);
      upd.carr_step = PHASE_W'(rng.next());
      upd.code_step = 64'(rng.range(-2 * longint'(CHIP), 2 * longint'(CHIP)));
      upd.sc_step = rng.next();
      upd.slip = rng.chance(20);
    end
    upd.ch = chan.ch;
    upd.cfg_ver = d.cfg_ver;
    return upd;
  endfunction

  function automatic void get_words(int port, longint unsigned block,
                                    output logic [BUF_WORD_W-1:0] words[16]);
    for (int w = 0; w < 16; w++) words[w] = samples.word(port, block * 16 + w);
  endfunction

  // Count a RATE code step that took the model across an epoch under the
  // committed overlay, from the state its dumps report
  function automatic void count_cross(eng_job job, pass_in_t pin, dump_t dumps[$],
                                      bit was_committed);
    bit [63:0] code;
    bit [63:0] step;
    bit [63:0] span;
    bit [SMP_IDX_W-1:0] target;
    if (!pin.cmd_valid || pin.cmd.op != OP_RATE || !pin.cmd.code_step_en) return;
    step = pin.cmd.code_phase;
    target = SMP_IDX_W'(pin.cmd.target);
    span = 64'(pin.cfg.code_len) << PHASE_W;
    foreach (dumps[d]) begin
      code = {2'b00, dumps[d].code_chip, dumps[d].code_phase};
      if (job.want_cross < 0 && dumps[d].flags[DFLAG_COMMIT] && dumps[d].index < target) begin
        // Phase reached at the target before the step
        code += 64'(target - dumps[d].index) * 64'(dumps[d].code_rate);
        if (code < span && $signed(step) < 0 && code < -step) job.crossed--;
      end
      if (job.want_cross > 0 && dumps[d].index == target && $signed(step) > 0 && code < step
          && (dumps[d].flags[DFLAG_COMMIT] || was_committed))
        job.crossed++;
    end
  endfunction

  // Aligned commits onto an epoch that the pass's loop update stepped back
  // across, followed in the same pass by a RATE code step back across it
  // again. The samples before the second crossing run under the new
  // configuration one epoch before the pass start, so they need the new
  // overlay's bit of that epoch, from another slot and offset than the old.
  function automatic eng_case ovl_back_case(longint unsigned case_seed);
    eng_case c;
    grd_chan_rng rng;
    c = new("commit_ovl_back");
    rng = new(case_seed + 64'h5EED);
    for (int i = 0; i < 12; i++) begin
      chan_cfg_t cfg;
      chan_cfg_t next;
      eng_job job;
      cmd_t start;
      cmd_t back;
      longint unsigned block;
      longint unsigned first_epoch;
      int len;
      len = int'(rng.range(3, 25));
      cfg = base_cfg(i % 4, 8 + i % 8, 256, 1);
      random_taps(rng, cfg);
      cfg.shift = SHIFT_W'(rng.range(0, 4));
      cfg.ovl_en = 1;
      cfg.ovl_len = CODE_LEN_W'(len);
      cfg.ovl_slot = 63;
      cfg.ovl_offset = OVL_IDX_W'(rng.range(0, len - 1));
      next = cfg;
      random_taps(rng, next);
      next.ovl_slot = 62;
      next.ovl_offset = OVL_IDX_W'(rng.range(1, len - 1));
      next.align_en = 1;
      next.align_res = 2;

      // A quarter chip per sample puts every epoch at offset 254 of its block,
      // the second one in block b - 1
      block = longint'(rng.range(1, 3));
      start = start_cmd(256 * block + 4 * longint'(rng.range(0, 63)), PHASE_W'(rng.next()),
                        hz_to_rate(real'(rng.range(-3000, 3000))), 0, chips_per_sample(0.25));
      first_epoch = 256 * (block + 2) - 2;
      start.code_phase = phase_for_epoch(rng, start.target, first_epoch, start.code_rate, 256);
      block += 6;
      job = new_job($sformatf("commit_ovl_back%0d", i), cfg, start, 14);

      // The update after the second epoch's dump steps one chip back across
      // it, the switch falls on the way forward, and the RATE steps back
      job.upd_plan[1] = step_update(-64'(longint'(CHIP)));
      back = rate_cmd(256 * block + 4, start.carr_rate, start.code_rate);
      back.code_step_en = 1;
      back.code_phase = -64'(2 * longint'(CHIP));
      job.cmds.push_back(back);
      job.commit_en = 1;
      job.commit_tic = 256 * block;
      job.commit_from = block - 1;
      job.commit_cfg = next;
      c.jobs.push_back(job);
    end
    return c;
  endfunction

  // A pass of that case: the commit dump at the epoch of the pass start,
  // before a RATE code step that takes the phase back across it
  function automatic void count_ovl_back(pass_in_t pin, dump_t dumps[$]);
    bit [63:0] code;
    foreach (dumps[d]) begin
      if (!dumps[d].flags[DFLAG_COMMIT] || !pin.cmd_valid || pin.cmd.op != OP_RATE) continue;
      if (!pin.upd_valid || !pin.upd.step_en || dumps[d].epoch != pin.ctx.epoch) continue;
      code = {2'b00, dumps[d].code_chip, dumps[d].code_phase} +
          64'(pin.cmd.target - dumps[d].index) * 64'(dumps[d].code_rate);
      if (dumps[d].index < pin.cmd.target && code < -pin.cmd.code_phase) ovl_back_hits++;
    end
  endfunction

  // A commit pass that switches to an overlay whose bit of the epoch after
  // the pass start lies in another code RAM word than the old overlay's
  function automatic void count_ovl_words(pass_in_t pin);
    int len;
    int old_pos;
    int new_pos;
    len = int'(pin.cfg.ovl_len);
    if (!pin.cfg_new.ovl_en || len == 0) return;
    old_pos = (int'(pin.ctx.ovl_idx) + int'(pin.cfg.ovl_offset) + 1) % len;
    new_pos = (int'(pin.ctx.ovl_idx) + int'(pin.cfg_new.ovl_offset) + 1) % len;
    if (old_pos / CODE_WORD_BITS != new_pos / CODE_WORD_BITS) ovl_word_hits++;
  endfunction

  // Build the channel's next pass and predict its outcome
  function automatic pass_in_t make_pass(eng_chan chan);
    pass_in_t pin;
    pass_out_t pout;
    dump_t dumps[$];
    logic [BUF_WORD_W-1:0] words[16];
    bit overrun;
    int discarded;
    bit was_committed;
    eng_job job;
    job = chan.job;
    pin = '0;
    pin.ch = chan.ch;
    pin.block = BLK_IDX_W'(chan.next_block);
    pin.ctx = chan.ctx;
    pin.cfg = chan.cfg;
    if (job.cmds.size() != 0 && job.cmds[0].target / BLOCK_SAMPLES == chan.next_block) begin
      pin.cmd_valid = 1;
      pin.cmd = job.cmds.pop_front();
      pin.cmd.ch = chan.ch;
      if (pin.cmd.op == OP_START) begin
        pin.cfg = job.start_cfgs.pop_front();
        pin.start_ofs = pin.cmd.target[7:0];
        // Only the version is taken from the old context
        for (int b = 0; b < $bits(chan_ctx_t); b += 64) pin.ctx = {pin.ctx, rng.next()};
        pin.ctx.cfg_ver = chan.ctx.cfg_ver;
        chan.upd_pending = 0;
      end
    end
    if (chan.upd_pending) begin
      if (chan.upd.cfg_ver != chan.ctx.cfg_ver && chan.upd.step_en) stale_steps++;
      if (chan.upd.cfg_ver != chan.ctx.cfg_ver && chan.upd.spacing_en && chan.upd.spacing != 0)
        stale_spacings++;
      pin.upd_valid = 1;
      pin.upd = chan.upd;
      chan.upd_pending = 0;
    end
    if (chan.commit_pending && chan.next_block >= job.commit_from) begin
      pin.commit_valid = 1;
      pin.commit_tic = job.commit_tic;
      pin.cfg_new = job.commit_cfg;
    end

    overrun = chan.passes_done == job.stale_pass;
    if (overrun) stale_key[((chan.next_block * 16 + 15) << 2) | 64'(pin.cfg.port)] = 1;
    get_words(int'(pin.cfg.port), chan.next_block, words);
    was_committed = job.commit_en && !chan.commit_pending;
    discarded = model.discarded_dumps;
    model.run_pass(pin, words, overrun, pout, dumps);
    if (pin.cfg.track == TRACK_DE && model.spacing != 0 && !pout.commit_applied) spacing_passes++;
    if (pout.commit_applied && pin.cfg.track == TRACK_DE && (pin.ctx.spacing != 0
        || (pin.upd_valid && pin.upd.spacing_en && pin.upd.spacing != 0
        && pin.upd.cfg_ver == pin.ctx.cfg_ver)))
      spacing_commits++;
    if (job.want_cross != 0) count_cross(job, pin, dumps, was_committed);
    if (case_name == "commit_ovl_back") count_ovl_back(pin, dumps);
    if (case_name == "commit_ovl_long" && pin.commit_valid && pout.commit_applied) count_ovl_words(pin);
    job.discarded += model.discarded_dumps - discarded;
    job.dumps += dumps.size();
    if (pout.stop == STOP_CONFIG) job.config_stops++;

    exp_done.push_back(pout);
    foreach (dumps[i]) exp_dump.push_back(dumps[i]);
    note_handover(chan, pin, dumps);
    chan.dumps_due += dumps.size();

    // Write-back as the channel store would do it
    chan.ctx = pout.ctx;
    if (pin.cmd_valid && pin.cmd.op == OP_START) chan.cfg = pin.cfg;
    if (pout.commit_applied) begin
      chan.cfg = job.commit_cfg;
      chan.cfg.port = pin.cfg.port;
      chan.commit_pending = 0;
    end
    offered_dumps.push_back(dumps.size());
    if (dumps.size() != 0) begin
      chan.upd = make_update(chan, dumps[dumps.size()-1]);
      chan.upd_pending = 1;
      chan.dumps += dumps.size();
    end
    if (pout.stop != STOP_NONE) chan.running = 0;
    chan.next_block++;
    chan.passes_done++;
    chan.in_flight = 1;
    chan.last_pass.push_back(pin);
    return pin;
  endfunction

  // Which dumps of a pass have their subcarrier on the code: double-estimator
  // dumps after a hand-over at START or at a commit from a slaved mode, until
  // the target of a RATE in a pass that starts in double-estimator mode. A
  // RATE in the pass of the switch is counted by where it lands.
  function automatic void note_handover(eng_chan chan, pass_in_t pin, dump_t dumps[$]);
    bit is_rate;
    longint unsigned switch_at;
    is_rate = pin.cmd_valid && pin.cmd.op == OP_RATE;
    if (pin.cmd_valid && pin.cmd.op == OP_START) begin
      chan.hand_on = pin.cfg.track == TRACK_DE;
      chan.hand_until = '1;
    end
    if (is_rate && pin.cfg.track == TRACK_DE && pin.cmd.target < chan.hand_until) begin
      chan.hand_until = pin.cmd.target;
      hand_rate_de++;
    end
    switch_at = '1;
    foreach (dumps[i]) begin
      exp_hand.push_back(case_name == "handover" && chan.hand_on && dumps[i].track == TRACK_DE
          && dumps[i].index < chan.hand_until);
      if (dumps[i].flags[DFLAG_COMMIT]) begin
        switch_at = dumps[i].index;
        if (dumps[i].track != TRACK_DE && chan.job.commit_cfg.track == TRACK_DE) chan.hand_on = 1;
      end
    end
    if (is_rate && pin.cfg.track != TRACK_DE && switch_at != '1 && chan.hand_on) begin
      if (pin.cmd.target > switch_at) hand_rate_after++;
      else hand_rate_before++;
    end
  endfunction

  function automatic eng_chan pick();
    for (int k = 0; k < tc.slots; k++) begin
      int s;
      s = (rr + k) % tc.slots;
      if (!chans[s].in_flight && chans[s].dumps_due == 0 && (chans[s].job == null
          || !chans[s].running || chans[s].passes_done >= chans[s].job.passes))
        launch(chans[s]);
      if (chans[s].eligible()) begin
        rr = s + 1;
        return chans[s];
      end
    end
    return null;
  endfunction

  // A core reset drops every pass, dump and response in flight, and the
  // channels start again from new jobs
  function automatic void flush_for_reset();
    exp_done.delete();
    exp_dump.delete();
    exp_hand.delete();
    offered_dumps.delete();
    flights.delete();
    dumps_accepted = 0;
    dumps_ended = 0;
    dumps_taken = 0;
    foreach (must_hist[k]) must_hist[k] = 0;
    foreach (may_hist[k]) may_hist[k] = 0;
    stale_key.delete();
    for (int s = 0; s < tc.slots; s++) begin
      chans[s].job = null;
      chans[s].running = 0;
      chans[s].in_flight = 0;
      chans[s].dumps_due = 0;
      chans[s].last_pass.delete();
    end
  endfunction

  function automatic bit all_idle();
    for (int s = 0; s < tc.slots; s++) if (chans[s].job != null || tc.slot_jobs[s].size() != 0) return 0;
    return next_job >= tc.jobs.size();
  endfunction

  always @(posedge clk) begin
    eng_chan chan;
    if (!rst_n) begin
      pass_valid <= 1'b0;
    end else begin
      if (!pass_valid || pass_ready) begin
        pass_valid <= 1'b0;
        if (!rng.chance(tc.idle_pct)) begin
          chan = pick();
          if (chan != null) begin
            pass_in <= make_pass(chan);
            pass_valid <= 1'b1;
            passes_issued++;
          end
        end
      end
    end
  end

  // Checks

  function automatic string dump_text(dump_t d);
    string s;
    s = $sformatf("ch %0d index %0d epoch %0d flags %b ver %0d track %0d ctrl %0d", d.ch, d.index,
                  d.epoch, d.flags, d.cfg_ver, d.track, d.ctrl);
    s = {s, $sformatf("\n    chip %0d code %h carr %h.%h ovl %0d sc %h.%h rates %h %h", d.code_chip,
                      d.code_phase, d.carr_cycles, d.carr_phase, d.ovl_idx, d.sc_count,
                      d.sc_phase, d.carr_rate, d.code_rate)};
    s = {s, $sformatf("\n    loop words %h boc ratio %0d cos %0d len %0d port %0d slot %0d", d.loop_cfg,
                      d.boc_ratio, d.boc_cos, d.code_len, d.port, d.code_slot)};
    for (int j = 0; j < TAPS; j++)
      s = {s, $sformatf("\n    tap %0d I %0d Q %0d code offset %0d", j, $signed(d.taps[j][0]),
                        $signed(d.taps[j][1]), $signed(d.tap_code_ofs[j]))};
    return s;
  endfunction

  function automatic string dump_diff(dump_t a, dump_t b);
    string s;
    s = "";
    if (a.index !== b.index) s = {s, " index"};
    if (a.epoch !== b.epoch) s = {s, " epoch"};
    if (a.ch !== b.ch) s = {s, " ch"};
    if (a.flags !== b.flags) s = {s, " flags"};
    if (a.cfg_ver !== b.cfg_ver) s = {s, " cfg_ver"};
    if (a.track !== b.track || a.ctrl !== b.ctrl) s = {s, " modes"};
    for (int j = 0; j < TAPS; j++) begin
      if (a.taps[j][0] !== b.taps[j][0]) s = {s, $sformatf(" tap%0d.I", j)};
      if (a.taps[j][1] !== b.taps[j][1]) s = {s, $sformatf(" tap%0d.Q", j)};
    end
    if (a.code_chip !== b.code_chip || a.code_phase !== b.code_phase) s = {s, " code_phase"};
    if (a.carr_cycles !== b.carr_cycles || a.carr_phase !== b.carr_phase) s = {s, " carr_phase"};
    if (a.ovl_idx !== b.ovl_idx) s = {s, " ovl_idx"};
    if (a.sc_count !== b.sc_count || a.sc_phase !== b.sc_phase) s = {s, " sc_phase"};
    if (a.carr_rate !== b.carr_rate || a.code_rate !== b.code_rate) s = {s, " rates"};
    if (a.loop_word0 !== b.loop_word0 || a.loop_word1 !== b.loop_word1) s = {s, " loop_words"};
    if (a.loop_cfg !== b.loop_cfg) s = {s, " loop_cfg"};
    if (a.boc_ratio !== b.boc_ratio) s = {s, " boc_ratio"};
    if (a.tap_code_ofs !== b.tap_code_ofs) s = {s, " tap_code_ofs"};
    if (a.code_len !== b.code_len) s = {s, " code_len"};
    if (a.port !== b.port) s = {s, " port"};
    if (a.code_slot !== b.code_slot) s = {s, " code_slot"};
    if (a.boc_cos !== b.boc_cos) s = {s, " boc_cos"};
    return s;
  endfunction

  function automatic string pass_text(pass_in_t p);
    string s;
    s = $sformatf("block %0d start %0d", p.block, p.start_ofs);
    if (p.cmd_valid)
      s = {s, $sformatf(" cmd op %0d target %0d (offset %0d) steps %b%b%b sc_rate_en %b code step %h",
                        p.cmd.op, p.cmd.target, p.cmd.target[7:0], p.cmd.carr_step_en,
                        p.cmd.code_step_en, p.cmd.sc_step_en, p.cmd.sc_rate_en, p.cmd.code_phase)};
    if (p.upd_valid)
      s = {s, $sformatf(" upd ver %0d rate_en %b step_en %b code step %h spacing_en %b spacing %0d",
                        p.upd.cfg_ver, p.upd.rate_en, p.upd.step_en, p.upd.code_step,
                        p.upd.spacing_en, p.upd.spacing)};
    if (p.commit_valid) s = {s, $sformatf(" commit tic %0d", p.commit_tic)};
    return s;
  endfunction

  function automatic string ctx_text(chan_ctx_t c);
    string s;
    s = $sformatf("carr %h.%h chip %0d code %h epoch %0d D %0d ovl %0d sc %h.%h ver %0d sat %0d first %0d spacing %0d",
                  c.carr_cycles, c.carr_phase, c.code_chip, c.code_phase, c.epoch, c.dump_epoch,
                  c.ovl_idx, c.sc_count, c.sc_phase, c.cfg_ver, c.sat, c.first, c.spacing);
    s = {s, $sformatf("\n    rates carr %h+%h code %h+%h sc %h+%h", c.carr_rate_cmd, c.carr_rate_loop,
                      c.code_rate_cmd, c.code_rate_loop, c.sc_rate_cmd, c.sc_rate_loop)};
    for (int j = 0; j < TAPS; j++)
      s = {s, $sformatf("\n    acc %0d I %0d Q %0d", j, $signed(c.acc[j][0]), $signed(c.acc[j][1]))};
    return s;
  endfunction

  // Stall count against the FIFO state. A dump of an ended pass is in the
  // FIFO or held, and only accepted passes make dumps. With the ready low, a
  // stall must be counted when five dumps of ended passes are untaken, or
  // when four are and the oldest pass under way, which dumps, read the last
  // word of its block LAST_READ_SETTLE cycles ago. That allowance covers the
  // eight words read ahead of the correlator (32 cycles) and its pipeline,
  // and only weakens the rule. With fewer than five dumps of accepted passes
  // untaken nothing may be counted. The counter may lag a few clocks, so
  // each rule applies once it has held for STALL_SETTLE cycles.
  function automatic void check_stall_cycle();
    bit must_now;
    bit may_now;
    bit all_must;
    bit none_may;
    bit held_last;
    logic [31:0] delta;
    held_last = flights.size() != 0 && flights[0].dumps != 0 && flights[0].last_read
        && cycle - flights[0].last_read_at >= LAST_READ_SETTLE;
    must_now = !dump_ready && (dumps_ended - dumps_taken > DUMP_DEPTH
        || (dumps_ended - dumps_taken == DUMP_DEPTH && held_last));
    may_now = dumps_accepted - dumps_taken > DUMP_DEPTH;
    must_cycles += must_now;
    may_cycles += may_now;
    for (int k = STALL_SETTLE - 1; k > 0; k--) begin
      must_hist[k] = must_hist[k-1];
      may_hist[k] = may_hist[k-1];
    end
    must_hist[0] = must_now;
    may_hist[0] = may_now;
    all_must = 1;
    none_may = 1;
    foreach (must_hist[k]) begin
      all_must &= must_hist[k];
      none_may &= !may_hist[k];
    end
    delta = stall_count - stall_last;
    if (all_must) begin
      exact_one++;
      if (delta != 1) begin
        $error("stall count moved by %0d in a cycle with %0d dumps of ended passes untaken and the ready low (last read %0d cycles ago)",
               delta, dumps_ended - dumps_taken, flights.size() ? cycle - flights[0].last_read_at : 0);
        errors++;
      end
    end
    if (none_may) begin
      exact_zero++;
      if (delta != 0) begin
        $error("stall count moved by %0d with only %0d dumps of accepted passes untaken", delta,
               dumps_accepted - dumps_taken);
        errors++;
      end
    end

    // Events of this edge count from the next cycle on
    if (flights.size() != 0 && !flights[0].last_read && sbuf_req.valid && slot == 2'(ENGINE_ID)
        && 64'(sbuf_req.word) == flights[0].last_word && sbuf_req.port == flights[0].port) begin
      flights[0].last_read = 1;
      flights[0].last_read_at = cycle;
    end
    if (pass_valid && pass_ready) begin
      flight_t f;
      if (offered_dumps.size() == 0) $fatal(1, "accepted pass with no prediction");
      f.dumps = offered_dumps.pop_front();
      f.last_word = 64'(pass_in.block) * 16 + 15;
      f.port = pass_in.cfg.port;
      f.last_read = 0;
      f.last_read_at = 0;
      flights.push_back(f);
      dumps_accepted += f.dumps;
    end
    if (done_valid && exp_done.size() != 0) begin
      dumps_ended += exp_done[0].dumped;
      if (flights.size() != 0) void'(flights.pop_front());
    end
    if (dump_valid && dump_ready) dumps_taken++;
  endfunction

  always @(posedge clk) begin
    pass_out_t want;
    dump_t d;
    eng_chan chan;
    if (rst_n) begin
      cycle <= cycle + 1;
      if (stall_count < stall_last) begin
        $error("stall count went down from %0d to %0d", stall_last, stall_count);
        errors++;
      end
      stall_last <= stall_count;
      check_stall_cycle();
      if ($isunknown({pass_ready, done_valid, dump_valid, sbuf_req.valid, code_req.valid})) begin
        $error("handshake signal unknown after reset");
        errors++;
      end
      if (done_valid) begin
        last_progress <= cycle;
        passes_done++;
        if (exp_done.size() == 0) begin
          $error("pass end with no pass outstanding: ch %0d", done.ch);
          errors++;
        end else begin
          want = exp_done.pop_front();
          if (done.ch !== want.ch || done.dumped !== want.dumped
              || done.commit_applied !== want.commit_applied || done.cmd_applied !== want.cmd_applied
              || done.stop !== want.stop || (want.stop == STOP_NONE && done.ctx !== want.ctx)) begin
            chan = chans[int'(want.ch) / MAX_ENGINES];
            $error("pass end of ch %0d (%s) differs: dumped %0d/%0d commit %0d/%0d cmd %0d/%0d stop %0d/%0d",
                   want.ch, chan.job.name, done.dumped, want.dumped, done.commit_applied,
                   want.commit_applied, done.cmd_applied, want.cmd_applied, done.stop, want.stop);
            $display("  pass %s", pass_text(chan.last_pass[0]));
            $display("  seen     %s", ctx_text(done.ctx));
            $display("  expected %s", ctx_text(want.ctx));
            errors++;
          end
          stops_seen[want.stop]++;
          commits_seen += want.commit_applied;
          chan = chans[int'(want.ch) / MAX_ENGINES];
          chan.in_flight = 0;
          void'(chan.last_pass.pop_front());
        end
      end
      if (dump_valid && dump_ready) begin
        last_progress <= cycle;
        if (exp_dump.size() == 0) begin
          $error("unexpected dump: %s", dump_text(dump));
          errors++;
        end else begin
          d = exp_dump.pop_front();
          if (exp_hand.pop_front()) begin
            bit [63:0] code_ext;
            code_ext = ((64'(dump.epoch) * 64'(dump.code_len) + 64'(dump.code_chip)) << PHASE_W)
                | 64'(dump.code_phase);
            hand_checked++;
            if ({dump.sc_count, dump.sc_phase} != 64'(dump.boc_ratio) * code_ext) begin
              $error("dump of ch %0d (%s) at %0d: subcarrier %h, not %0d times the code %h",
                     d.ch, chans[int'(d.ch) / MAX_ENGINES].job.name, d.index,
                     {dump.sc_count, dump.sc_phase}, dump.boc_ratio, code_ext);
              errors++;
            end
          end
          if (dump !== d) begin
            $error("dump of ch %0d (%s) at %0d differs in%s", d.ch,
                   chans[int'(d.ch) / MAX_ENGINES].job.name, d.index, dump_diff(dump, d));
            $display("  seen     %s", dump_text(dump));
            $display("  expected %s", dump_text(d));
            errors++;
          end
          chans[int'(d.ch) / MAX_ENGINES].dumps_due--;
          dumps_seen++;
          dumps_at_lane[d.index[1:0]]++;
          if (d.index[7:0] >= 240) dumps_in_tail++;
          foreach (flag_count[f]) flag_count[f] += d.flags[f];
          if (tc.check_bias)
            for (int j = 0; j < TAPS; j++)
              for (int c = 0; c < 2; c++) begin
                bias_sum += real'($signed(dump.taps[j][c]));
                bias_sq += real'($signed(dump.taps[j][c])) ** 2;
                bias_n++;
              end
          if (snr_fd != 0) write_snr_dump(dump);
        end
      end
    end else begin
      stall_last <= '0;
    end
  end

  // Records for the SNR script

  function automatic void write_snr_dump(dump_t d);
    int tap_i;
    int tap_q;
    $fwrite(snr_fd, "dump %0d %0d %0d %0d %0d %0d", d.ch, d.index, d.epoch, d.flags[DFLAG_FIRST],
            d.cfg_ver, d.flags[DFLAG_SAT]);
    for (int j = 0; j < TAPS; j++) begin
      tap_i = int'($signed(d.taps[j][0]));
      tap_q = int'($signed(d.taps[j][1]));
      $fwrite(snr_fd, " %0d %0d", tap_i, tap_q);
    end
    $fwrite(snr_fd, "\n");
  endfunction

  function automatic void write_job_setup(eng_job job, int key, ref bit [CODE_SLOT_W-1:0] written[$]);
    chan_cfg_t cfg;
    int code_ofs;
    int sc_ofs;
    longint carr_rate;
    cfg = job.cfg;
    carr_rate = longint'($signed(job.cmds[0].carr_rate));
    $fwrite(snr_fd, "chan %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", key, cfg.port, cfg.code_slot,
            cfg.code_len, cfg.shift, job.cmds[0].target, job.cmds[0].carr_phase, carr_rate,
            job.cmds[0].code_phase, job.cmds[0].code_rate, cfg.int_epochs);
    $fwrite(snr_fd, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cfg.track, cfg.boc_ratio,
            cfg.boc_cos, cfg.ovl_en, cfg.ovl_len, cfg.ovl_slot, cfg.ovl_offset, job.cmds[0].sc_phase,
            job.cmds[0].sc_rate, job.cmds[0].sc_step_en, job.cmds[0].sc_rate_en);
    if (job.group != "") $fwrite(snr_fd, "group %0d %s\n", key, job.group);
    for (int j = 0; j < TAPS; j++) begin
      code_ofs = int'($signed(cfg.taps[j].code_ofs));
      sc_ofs = int'($signed(cfg.taps[j].sc_ofs));
      $fwrite(snr_fd, "tap %0d %0d %0d %0d\n", key, j, code_ofs, sc_ofs);
    end
    // Each code slot is written once
    foreach (written[k]) if (written[k] == cfg.code_slot) return;
    written.push_back(cfg.code_slot);
    for (int w = 0; w < CODE_LEN_MAX / CODE_WORD_BITS; w++)
      $fwrite(snr_fd, "code %0d %0d %h\n", cfg.code_slot, w,
              code_ram.words[cfg.code_slot*(CODE_LEN_MAX/CODE_WORD_BITS)+w]);
    if (cfg.ovl_en)
      for (int w = 0; w < CODE_LEN_MAX / CODE_WORD_BITS; w++)
        $fwrite(snr_fd, "code %0d %0d %h\n", cfg.ovl_slot, w,
                code_ram.words[cfg.ovl_slot*(CODE_LEN_MAX/CODE_WORD_BITS)+w]);
  endfunction

  // Jobs bound to slots share channels, so each gets its own key and an
  // owner line that gives its channel and the span of its samples
  function automatic void write_snr_setup();
    eng_job job;
    int key;
    bit [CODE_SLOT_W-1:0] written[$];
    for (int i = 0; i < tc.jobs.size(); i++) write_job_setup(tc.jobs[i], i * MAX_ENGINES, written);
    key = 1000;
    foreach (tc.bound_jobs[k]) begin
      job = tc.bound_jobs[k];
      write_job_setup(job, key, written);
      $fwrite(snr_fd, "owner %0d %0d %0d %0d\n", key, job.slot * MAX_ENGINES, job.signal.t0,
              job.signal.t1);
      $fwrite(snr_fd, "signal %0d %0.17g %0.17g\n", key, job.signal.amplitude, job.signal.sigma);
      key++;
    end
  endfunction

  function automatic void write_snr_samples();
    longint unsigned key;
    if (samples.cache.first(key))
      do $fwrite(snr_fd, "word %0d %0d %h\n", key & 3, key >> 2, samples.cache[key]); while (samples.cache.next(key));
  endfunction

  // The records go below the make variable BUILD when it was given, so that
  // each build folder keeps its own. The simulators offer no getenv, so the
  // environment is read from the process.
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

  // Main sequence

  string out_file;
  string simulator;

  initial begin
    real mean;
    real spread;
    int cross_back;
    int cross_forward;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    passes_issued = 0;
    passes_done = 0;
    dumps_seen = 0;
    dumps_in_tail = 0;
    commits_seen = 0;
    cross_back = 0;
    cross_forward = 0;
    resets_done = 0;
    stale_steps = 0;
    stale_spacings = 0;
    ovl_back_hits = 0;
    ovl_word_hits = 0;
    spacing_passes = 0;
    spacing_commits = 0;
    hand_checked = 0;
    hand_rate_before = 0;
    hand_rate_after = 0;
    hand_rate_de = 0;
    bias_sum = 0.0;
    bias_sq = 0.0;
    bias_n = 0;
    snr_fd = 0;
    next_job = 0;
    rr = 0;
    foreach (dumps_at_lane[i]) dumps_at_lane[i] = 0;
    foreach (flag_count[i]) flag_count[i] = 0;
    foreach (stops_seen[i]) stops_seen[i] = 0;
    if (!$value$plusargs("CASE=%s", case_name) || case_name == "") begin
      $display("TEST FAILED: no case given, run with +CASE=<name>");
      $fatal(1, "no +CASE plusarg");
    end
    if (!known_case(case_name) && case_name != "commit_ovl_back") begin
      $display("TEST FAILED: unknown case '%s'", case_name);
      $fatal(1, "unknown case %s", case_name);
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 64'($urandom);
    $display("case %s seed %0d", case_name, seed);

    // Random codes in every slot; slot 63 all +1 and slot 62 all -1
    rng = new(seed);
    code_ram = new();
    foreach (code_ram.words[w])
      code_ram.words[w] = {rng.next(), rng.next(), rng.next(), rng.next()};
    for (int w = 0; w < CODE_LEN_MAX / CODE_WORD_BITS; w++) begin
      code_ram.words[63*(CODE_LEN_MAX/CODE_WORD_BITS)+w] = '0;
      code_ram.words[62*(CODE_LEN_MAX/CODE_WORD_BITS)+w] = '1;
    end
    model = new(code_ram);
    samples = new(seed ^ 64'hA5A5, code_ram);
    if (case_name == "commit_ovl_back") tc = ovl_back_case(seed);
    else tc = build_case(case_name, seed, samples);
    for (int s = 0; s < NUM_SLOTS; s++) chans[s] = new(s);
    for (int s = 0; s < tc.slots; s++) launch(chans[s]);

    if (tc.out_dir != "") begin
      // One file per simulator and seed, because the runs of a test may
      // meet in time
`ifdef VERILATOR
      simulator = "verilator";
`else
      simulator = "sim";
`endif
      out_file = $sformatf("%s/engine_records/%s/%s_%0d.txt", build_dir(), tc.out_dir, simulator,
                           seed);
      if ($value$plusargs("records=%s", out_file)) ;
      void'($system({"mkdir -p \"$(dirname '", out_file, "')\""}));
      snr_fd = $fopen(out_file, "w");
      if (snr_fd == 0) $fatal(1, "cannot write %s", out_file);
      $fwrite(snr_fd, "seed %0d\n", seed);
      write_snr_setup();
    end

    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    // Run until every job has finished and every expected output arrived
    while (!(all_idle() && exp_done.size() == 0 && exp_dump.size() == 0 && !pass_valid)) begin
      @(posedge clk);
      if (tc.reset_at.size() != 0 && cycle >= tc.reset_at[0]) begin
        void'(tc.reset_at.pop_front());
        rst_n <= 1'b0;
        @(posedge clk);
        flush_for_reset();
        for (int k = 1; k < tc.reset_len; k++) begin
          @(posedge clk);
          // Nothing is accepted or offered while the engine is in reset
          if (pass_ready !== 1'b0 || done_valid !== 1'b0 || dump_valid !== 1'b0) begin
            $error("engine handshake active in reset: pass_ready %b done_valid %b dump_valid %b",
                   pass_ready, done_valid, dump_valid);
            errors++;
          end
        end
        rst_n <= 1'b1;
        resets_done++;
        last_progress = cycle;
      end
      if (cycle > tc.max_cycles) begin
        $error("watchdog: %0d cycles, %0d passes outstanding, %0d dumps outstanding", cycle,
               exp_done.size(), exp_dump.size());
        errors++;
        break;
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        $error("watchdog: no pass end or dump for %0d cycles", STALL_LIMIT);
        errors++;
        break;
      end
    end
    repeat (200) @(posedge clk);
    if (done_valid || dump_valid) begin
      $error("output after the last expected one");
      errors++;
    end

    $display("passes %0d issued %0d, dumps %0d, cycles %0d, stall count %0d", passes_done,
             passes_issued, dumps_seen, cycle, stall_count);
    $display("dump lanes %0d %0d %0d %0d, in samples 240-255 %0d", dumps_at_lane[0],
             dumps_at_lane[1], dumps_at_lane[2], dumps_at_lane[3], dumps_in_tail);
    $display("flags SAT %0d FIRST %0d SHORT %0d COMMIT %0d HOST_STEP %0d, commits %0d, stale updates with steps %0d",
             flag_count[0], flag_count[1], flag_count[2], flag_count[3], flag_count[DFLAG_HOST_STEP],
             commits_seen, stale_steps);
    $display("stops overrun %0d config %0d, resets %0d of %0d cycles", stops_seen[STOP_OVERRUN],
             stops_seen[STOP_CONFIG], resets_done, tc.reset_len);

    // Every stall cycle lies between the cycles that must and may stall
    $display("stall cycles: counted %0d, must %0d, may %0d; checked exactly in %0d stalled and %0d free cycles",
             stall_count, must_cycles, may_cycles, exact_one, exact_zero);
    if (resets_done == 0 && (64'(stall_count) < must_cycles || 64'(stall_count) > may_cycles)) begin
      $error("stall count %0d outside %0d to %0d", stall_count, must_cycles, may_cycles);
      errors++;
    end
    if (case_name == "stalls" && (exact_one < 1000 || exact_zero < 1000)) begin
      $error("the stalls case held the engine on a full FIFO for too few cycles");
      errors++;
    end

    // A dump path that is never held back never stalls the engine
    if (tc.ready_pct == 100 && stall_count != 0) begin
      $error("stall count %0d without backpressure", stall_count);
      errors++;
    end

    // Each case must have reached what it is for
    case (case_name)
      "epoch": if (dumps_at_lane[0] == 0 || dumps_at_lane[1] == 0 || dumps_at_lane[2] == 0
                   || dumps_at_lane[3] == 0) begin
        $error("an epoch position in the vector was not reached");
        errors++;
      end
      "steps": if (dumps_in_tail < 16) begin
        $error("too few dumps in samples 240 to 255");
        errors++;
      end
      "sat": if (flag_count[DFLAG_SAT] == 0 || flag_count[DFLAG_SAT] == dumps_seen) begin
        $error("saturation was not both reached and avoided");
        errors++;
      end
      "commit", "commit_vector", "commit_edge": if ((case_name != "commit_vector" && flag_count[DFLAG_SHORT] == 0)
          || flag_count[DFLAG_COMMIT] == 0 || (case_name != "commit_edge" && stale_steps == 0)) begin
        $error("no SHORT dump, no COMMIT dump or no stale update with steps");
        errors++;
      end
      "overrun": if (stops_seen[STOP_OVERRUN] != 8) begin
        $error("expected 8 overrun stops");
        errors++;
      end
      "reset": if (resets_done != 2) begin
        $error("expected two resets under traffic");
        errors++;
      end
      "config": foreach (tc.jobs[i]) begin
        eng_job job;
        job = tc.jobs[i];
        if ((job.want_config_stops >= 0 && job.config_stops != job.want_config_stops)
            || job.dumps < job.want_dumps || job.discarded != job.want_discarded) begin
          $error("job %s reached %0d configuration stops, %0d dumps and %0d discarded dumps, meant %0d, at least %0d and %0d",
                 job.name, job.config_stops, job.dumps, job.discarded, job.want_config_stops,
                 job.want_dumps, job.want_discarded);
          errors++;
        end
      end
      "spacing": begin
        $display("spacing: %0d passes in double-estimator mode with a spacing, %0d stale spacings, %0d commits that cleared one",
                 spacing_passes, stale_spacings, spacing_commits);
        if (spacing_passes < 100 || stale_spacings == 0 || spacing_commits == 0
            || flag_count[DFLAG_COMMIT] == 0) begin
          $error("the spacing case missed spaced passes, a stale spacing or a commit that clears one");
          errors++;
        end
      end
      "handover": begin
        $display("hand-over: %0d dumps on the code; RATE in the switch pass before the switch %0d, after it %0d, in a later pass %0d",
                 hand_checked, hand_rate_before, hand_rate_after, hand_rate_de);
        if (hand_checked < 80 || hand_rate_before == 0 || hand_rate_after == 0
            || flag_count[DFLAG_COMMIT] < tc.jobs.size()) begin
          $error("the hand-over case missed checked dumps, a RATE on either side of a switch or a commit");
          errors++;
        end
      end
      "commit_ovl_back": begin
        $display("commit dumps on a stepped-back epoch followed by a RATE step back: %0d of %0d",
                 ovl_back_hits, tc.jobs.size());
        if (ovl_back_hits != tc.jobs.size() || flag_count[DFLAG_SHORT] != tc.jobs.size()) begin
          $error("not every job switched on its stepped-back epoch and stepped back again");
          errors++;
        end
      end
      "commit_ovl", "commit_ovl_long": begin
        foreach (tc.jobs[i]) begin
          if (tc.jobs[i].crossed != tc.jobs[i].want_cross) begin
            $error("job %s crossed %0d epochs with its code step, meant %0d", tc.jobs[i].name,
                   tc.jobs[i].crossed, tc.jobs[i].want_cross);
            errors++;
          end
          if (tc.jobs[i].crossed < 0) cross_back++;
          if (tc.jobs[i].crossed > 0) cross_forward++;
        end
        $display("epoch crossings under the committed overlay: back %0d, forward %0d", cross_back,
                 cross_forward);
        if (case_name == "commit_ovl_long") begin
          $display("commits whose next overlay bit moves to another code RAM word: %0d",
                   ovl_word_hits);
          if (ovl_word_hits < 12) begin
            $error("too few commits moved the next overlay bit to another code RAM word");
            errors++;
          end
        end
      end
      "bias": begin
        mean = bias_sum / real'(bias_n);
        spread = $sqrt(bias_sq / real'(bias_n) - mean * mean);
        $display("bias: mean %f LSB over %0d tap values, spread %f", mean, bias_n, spread);
        // Truncating each vector at SHIFT 5 would pull the mean down by
        // about 80,000 LSB; the dump truncation alone costs half an LSB.
        if (bias_n == 0 || mean > 4.0 * spread / $sqrt(real'(bias_n)) + 0.5
            || mean < -4.0 * spread / $sqrt(real'(bias_n)) - 0.5) begin
          $error("dump mean is biased");
          errors++;
        end
      end
      "snr": if (dumps_seen != 200) begin
        $error("too few dumps for the SNR figure");
        errors++;
      end
      default: ;
    endcase
    if (dumps_seen == 0) begin
      $error("no dumps");
      errors++;
    end

    if (snr_fd != 0) begin
      write_snr_samples();
      $fclose(snr_fd);
      if ($system({"python3 ", tc.script, " ", out_file}) != 0) begin
        $error("%s failed or could not run", tc.script);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
