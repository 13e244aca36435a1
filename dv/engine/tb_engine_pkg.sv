// Stimulus of the engine testbench: channel jobs, sample sources and cases
package tb_engine_pkg;
  import grd_pkg::*;
  import grd_model_pkg::*;

  localparam longint unsigned CHIP = 64'h1 << PHASE_W;
  localparam int NUM_SLOTS = 24;

  typedef enum int {
    SRC_NOISE,
    SRC_CONST,
    SRC_SIGNAL
  } src_kind_e;

  // Signal of one satellite on a port from t0 up to t1, locked to one
  // channel's START, with its own noise level
  typedef struct {
    longint unsigned t0;
    longint unsigned t1;
    bit [PHASE_W-1:0] carr_phase;
    bit [PHASE_W-1:0] carr_rate;
    bit [63:0] code_phase;
    bit [PHASE_W-1:0] code_rate;
    int code_slot;
    int code_len;
    real amplitude;
    real sigma;
  } signal_t;

  // Sample words of every port, made on first use and kept
  class eng_samples;
    src_kind_e kind[MAX_PORTS];
    int erase_pct[MAX_PORTS];
    int const_i[MAX_PORTS];
    int const_q[MAX_PORTS];
    // Signal windows of each port in time order; outside them the port
    // carries noise of noise_sigma
    signal_t windows[MAX_PORTS][$];
    real noise_sigma[MAX_PORTS];
    grd_chan_rng rng;
    grd_code_image code_ram;
    logic [BUF_WORD_W-1:0] cache[longint unsigned];

    longint unsigned base_seed;

    function new(longint unsigned seed, grd_code_image image);
      base_seed = seed;
      rng = new(seed);
      code_ram = image;
      for (int p = 0; p < MAX_PORTS; p++) begin
        kind[p] = SRC_NOISE;
        erase_pct[p] = 0;
        const_i[p] = 15;
        const_q[p] = 15;
        noise_sigma[p] = 0.0;
      end
    endfunction

    static function int quantize(real value);
      int code;
      code = int'($floor(value / 2.0 + 8.0));
      if (code < 0) code = 0;
      if (code > 15) code = 15;
      return code;
    endfunction

    // Window holding a sample index, or -1
    function int window_of(int port, longint unsigned index);
      int lo;
      int hi;
      int mid;
      lo = 0;
      hi = windows[port].size() - 1;
      while (lo <= hi) begin
        mid = (lo + hi) / 2;
        if (index < windows[port][mid].t0) hi = mid - 1;
        else if (index >= windows[port][mid].t1) lo = mid + 1;
        else return mid;
      end
      return -1;
    endfunction

    function smp_t make_sample(int port, longint unsigned index);
      smp_t smp;
      real vi;
      real vq;
      real theta;
      real chip;
      real sigma;
      longint unsigned k;
      bit [PHASE_W-1:0] carr;
      bit [63:0] code;
      signal_t sig;
      int window;
      smp = '0;
      case (kind[port])
        SRC_CONST: begin
          smp.i = RAW_W'(const_i[port]);
          smp.q = RAW_W'(const_q[port]);
        end
        SRC_SIGNAL: begin
          window = window_of(port, index);
          sigma = (window < 0) ? noise_sigma[port] : windows[port][window].sigma;
          vi = sigma * rng.gauss();
          vq = sigma * rng.gauss();
          if (window >= 0) begin
            sig = windows[port][window];
            k = index - sig.t0;
            carr = sig.carr_phase + PHASE_W'(k * 64'(sig.carr_rate));
            // Long windows pass 2^64 of code travel, so the phase is formed in 128 bits
            code = 64'((128'(sig.code_phase) + 128'(k) * 128'(sig.code_rate))
                       % (128'(sig.code_len) << PHASE_W));
            chip = code_ram.chip(sig.code_slot, int'(code >> PHASE_W)) ? -1.0 : 1.0;
            theta = 6.283185307179586 * real'(carr) / 281474976710656.0;
            vi += sig.amplitude * chip * $cos(theta);
            vq += sig.amplitude * chip * $sin(theta);
          end
          smp.i = RAW_W'(quantize(vi));
          smp.q = RAW_W'(quantize(vq));
        end
        default: begin
          smp.i = RAW_W'(rng.next());
          smp.q = RAW_W'(rng.next());
          smp.erased = rng.chance(erase_pct[port]);
        end
      endcase
      return smp;
    endfunction

    function logic [BUF_WORD_W-1:0] word(int port, longint unsigned word_index);
      longint unsigned key;
      logic [BUF_WORD_W-1:0] value;
      key = (word_index << 2) | longint'(port);
      if (!cache.exists(key)) begin
        // Each word has its own generator, so the samples do not depend on
        // the order in which passes ask for them
        rng = new(base_seed ^ (word_index * 64'h9E37_79B9_7F4A_7C15) ^ (64'(port) << 58));
        for (int s = 0; s < WORD_SAMPLES; s++)
          value[s*SMP_W+:SMP_W] = make_sample(port, word_index * WORD_SAMPLES + s);
        cache[key] = value;
      end
      return cache[key];
    endfunction
  endclass

  // One run of a channel from its START to its last pass
  class eng_job;
    string name;
    chan_cfg_t cfg;
    cmd_t cmds[$];
    chan_cfg_t start_cfgs[$];
    int passes;
    loop_upd_t upd_plan[int];
    bit upd_stale[int];
    int rand_upd_pct;
    bit commit_en;
    longint unsigned commit_tic;
    longint unsigned commit_from;
    chan_cfg_t commit_cfg;
    int stale_pass;
    string group;
    // Slot that must run the job (-1: the next free one), and its signal
    int slot;
    signal_t signal;

    // What the job is meant to reach, and what the model made of it
    int want_config_stops;
    int want_dumps;
    int want_discarded;
    int config_stops;
    int dumps;
    int discarded;

    // Code steps across an epoch with the committed overlay: -1 back, 1 on
    int want_cross;
    int crossed;

    function new(string job_name);
      name = job_name;
      cfg = '0;
      passes = 0;
      rand_upd_pct = 0;
      commit_en = 0;
      stale_pass = -1;
      group = "";
      slot = -1;
      want_config_stops = -1;
      want_dumps = 0;
      want_discarded = 0;
      config_stops = 0;
      dumps = 0;
      discarded = 0;
      want_cross = 0;
      crossed = 0;
    endfunction
  endclass

  // Channel state held by the testbench scheduler
  class eng_chan;
    int slot;
    bit [CH_W-1:0] ch;
    eng_job job;
    chan_cfg_t cfg;
    chan_ctx_t ctx;
    longint unsigned next_block;
    bit running;
    bit in_flight;
    int dumps_due;
    int passes_done;
    int dumps;
    bit upd_pending;
    loop_upd_t upd;
    bit commit_pending;
    pass_in_t last_pass[$];
    // Subcarrier handed over from the code, and the sample from which a RATE
    // in double-estimator mode lets it run apart
    bit hand_on;
    longint unsigned hand_until;

    function new(int slot_index);
      slot = slot_index;
      ch = CH_W'(slot_index * MAX_ENGINES);
      running = 0;
      in_flight = 0;
      dumps_due = 0;
      ctx = '0;
    endfunction

    function bit eligible();
      return job != null && running && !in_flight && dumps_due == 0
          && passes_done < job.passes;
    endfunction
  endclass

  // Settings of one case
  class eng_case;
    string name;
    eng_job jobs[$];
    // Jobs bound to a slot, run in order after the slot's current job
    eng_job slot_jobs[NUM_SLOTS][$];
    eng_job bound_jobs[$];
    int grant_pct;
    int ready_pct;
    int idle_pct;
    int slots;
    longint unsigned max_cycles;
    bit check_bias;
    string out_dir;
    string script;
    longint unsigned reset_at[$];
    int reset_len;
    // Dump ready held low for long spans with single takes inside
    bit long_holds;

    function new(string case_name);
      name = case_name;
      grant_pct = 60;
      ready_pct = 70;
      idle_pct = 10;
      slots = NUM_SLOTS;
      max_cycles = 2_000_000;
      check_bias = 0;
      out_dir = "";
      reset_len = 1;
      long_holds = 0;
    endfunction
  endclass

  // Building blocks of the cases

  function automatic bit [PHASE_W-1:0] chips_per_sample(real chips);
    return PHASE_W'(longint'(chips * 281474976710656.0));
  endfunction

  function automatic bit [PHASE_W-1:0] hz_to_rate(real hz);
    return PHASE_W'(longint'(hz / 32.736e6 * 281474976710656.0));
  endfunction

  function automatic chan_cfg_t base_cfg(int port, int slot, int len, int int_epochs);
    chan_cfg_t cfg;
    cfg = '0;
    cfg.track = TRACK_CONV;
    cfg.ctrl = CTRL_SCALAR;
    cfg.port = PORT_W'(port);
    cfg.code_slot = CODE_SLOT_W'(slot);
    cfg.code_len = CODE_LEN_W'(len);
    cfg.int_epochs = INT_EPOCHS_W'(int_epochs);
    // Very early, early, prompt, late, very late and three corners
    cfg.taps[0] = '{sc_ofs: 0, code_ofs: 0};
    cfg.taps[1] = '{sc_ofs: 0, code_ofs: -12'sd64};
    cfg.taps[2] = '{sc_ofs: 0, code_ofs: 12'sd64};
    cfg.taps[3] = '{sc_ofs: 0, code_ofs: -12'sd256};
    cfg.taps[4] = '{sc_ofs: 0, code_ofs: 12'sd256};
    cfg.taps[5] = '{sc_ofs: 12'sd128, code_ofs: 0};
    cfg.taps[6] = '{sc_ofs: -12'sd128, code_ofs: 0};
    cfg.taps[7] = '{sc_ofs: 12'sd32, code_ofs: -12'sd2047};
    return cfg;
  endfunction

  function automatic void random_taps(grd_chan_rng rng, ref chan_cfg_t cfg);
    for (int j = 0; j < TAPS; j++) begin
      cfg.taps[j].code_ofs = TAP_OFS_W'(rng.range(-2048, 2047));
      cfg.taps[j].sc_ofs = TAP_OFS_W'(rng.range(-2048, 2047));
    end
  endfunction

  function automatic cmd_t start_cmd(longint unsigned target, bit [PHASE_W-1:0] carr_phase,
                                     bit [PHASE_W-1:0] carr_rate, bit [63:0] code_phase,
                                     bit [PHASE_W-1:0] code_rate);
    cmd_t cmd;
    cmd = '0;
    cmd.op = OP_START;
    cmd.target = target;
    cmd.carr_phase = carr_phase;
    cmd.carr_rate = carr_rate;
    cmd.code_phase = code_phase;
    cmd.code_rate = code_rate;
    return cmd;
  endfunction

  function automatic cmd_t rate_cmd(longint unsigned target, bit [PHASE_W-1:0] carr_rate,
                                    bit [PHASE_W-1:0] code_rate);
    cmd_t cmd;
    cmd = '0;
    cmd.op = OP_RATE;
    cmd.target = target;
    cmd.carr_rate = carr_rate;
    cmd.code_rate = code_rate;
    return cmd;
  endfunction

  // Code phase at START that puts the first epoch at sample epoch_at
  function automatic bit [63:0] phase_for_epoch(grd_chan_rng rng, longint unsigned target,
                                                longint unsigned epoch_at,
                                                bit [PHASE_W-1:0] rate, int len);
    bit [63:0] span;
    bit [63:0] travel;
    span = 64'(len) << PHASE_W;
    travel = (epoch_at - target) * 64'(rate);
    if (travel > span) $fatal(1, "epoch placement beyond one code period");
    return span - travel + 64'(rng.range(0, longint'(rate) - 1));
  endfunction

  // Sample of the k-th epoch after START at a constant rate
  function automatic longint unsigned epoch_sample(longint unsigned target, bit [63:0] phase,
                                                   bit [PHASE_W-1:0] rate, int len, int k);
    bit [63:0] need;
    need = 64'(k) * (64'(len) << PHASE_W) - phase;
    return target + (need + 64'(rate) - 1) / 64'(rate);
  endfunction

  function automatic eng_job new_job(string name, chan_cfg_t cfg, cmd_t start, int passes);
    eng_job job;
    job = new(name);
    job.cfg = cfg;
    job.cmds.push_back(start);
    job.start_cfgs.push_back(cfg);
    job.passes = passes;
    return job;
  endfunction

  function automatic loop_upd_t step_update(bit [63:0] code_step);
    loop_upd_t upd;
    upd = '0;
    upd.step_en = 1;
    upd.code_step = code_step;
    return upd;
  endfunction

  // Cases

  // Epochs at every vector position and across the pass, with RATE on the
  // epoch's vector
  function automatic void case_epoch(eng_case c, grd_chan_rng rng);
    int offsets[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 125, 126, 127, 128, 252, 253, 254, 255};
    for (int i = 0; i < 32; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      longint unsigned t;
      longint unsigned epoch_at;
      longint unsigned second;
      bit [PHASE_W-1:0] rate;
      bit [63:0] phase;
      cmd_t rate_change;
      int len;
      len = (i % 3 == 0) ? 256 : 1023;
      cfg = base_cfg(i % 4, i % 8, len, 1);
      cfg.shift = SHIFT_W'(rng.range(0, 3));
      rate = chips_per_sample(0.25 + 0.24 * real'(rng.range(0, 1000)) / 1000.0);
      t = 256 * longint'(rng.range(1, 3)) + 4 * longint'(rng.range(0, 63));
      epoch_at = 256 * (t / 256 + 1 + ((len == 256) ? 0 : longint'(rng.range(0, 1))))
          + longint'(offsets[i%16]);
      phase = phase_for_epoch(rng, t, epoch_at, rate, len);
      job = new_job($sformatf("epoch%0d", i), cfg,
                    start_cmd(t, PHASE_W'(rng.next()), hz_to_rate(real'(rng.range(-5000, 5000))),
                              phase, rate), 14);
      // RATE on the vector of the second epoch
      second = epoch_sample(t, phase, rate, len, 2);
      rate_change = rate_cmd(second & ~64'h3, job.cmds[0].carr_rate + 48'h1000,
                             rate + PHASE_W'(rng.range(-1000000, 1000000)));
      case (i % 8)
        1: begin
          rate_change.code_step_en = 1;
          rate_change.code_phase = 64'(rng.range(0, 2 * longint'(CHIP)));
        end
        2: begin
          rate_change.code_step_en = 1;
          rate_change.code_phase = -64'(rng.range(0, 2 * longint'(CHIP)));
        end
        3: begin
          rate_change.carr_step_en = 1;
          rate_change.carr_phase = PHASE_W'(rng.next());
        end
        5: begin
          rate_change.code_step_en = 1;
          rate_change.code_phase = -64'(3 * longint'(rate));
        end
        default: ;
      endcase
      if (i % 8 != 7) job.cmds.push_back(rate_change);
      c.jobs.push_back(job);
    end
  endfunction

  // Backward and forward code steps with the epoch at samples 240 to 255
  function automatic void case_steps(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 64; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      longint unsigned t;
      longint unsigned epoch_at;
      bit [PHASE_W-1:0] rate;
      bit [63:0] phase;
      int e;
      int group;
      cmd_t step_cmd;
      e = 240 + i % 16;
      group = i / 16;
      cfg = base_cfg(i % 4, 8 + i % 4, 256, 1);
      // Bump-jumping BOCs(1,1) with one sub-chip of four samples
      cfg.track = TRACK_BJ;
      cfg.boc_ratio = 2;
      cfg.ovl_en = group == 3;
      cfg.ovl_len = (group >= 2) ? 15'd5 : 15'd0;
      cfg.ovl_slot = 20;
      cfg.ovl_offset = OVL_IDX_W'(rng.range(0, 100));
      rate = chips_per_sample(0.125);
      t = 256 * longint'(rng.range(1, 2)) + 4 * longint'(rng.range(0, 60));
      epoch_at = 256 * (t / 256 + 1) + longint'(e);
      phase = phase_for_epoch(rng, t, epoch_at, rate, 256);
      job = new_job($sformatf("step%0d_%0d", group, e), cfg,
                    start_cmd(t, PHASE_W'(rng.next()), hz_to_rate(1234.5), phase, rate), 24);
      case (group)
        0: begin
          // Jump back past the epoch and cross it again five samples later
          job.upd_plan[0] = step_update(-64'((256 - e + 5) * longint'(rate)));
          job.upd_plan[1] = step_update(64'(longint'(CHIP) / 2));
        end
        1: begin
          job.upd_plan[0] = step_update(64'(16 * longint'(rate)));
          job.upd_plan[1] = step_update(-64'(2 * longint'(CHIP)));
        end
        2: begin
          // Forward step onto the epoch before it is reached
          step_cmd = rate_cmd((epoch_at & ~64'h3) - 4 * (i % 3), rate, rate);
          step_cmd.code_step_en = 1;
          step_cmd.code_phase = 64'(16 * longint'(rate));
          job.cmds.push_back(step_cmd);
          job.upd_plan[0] = step_update(-64'(longint'(CHIP) / 2));
        end
        default: begin
          // Backward step after the epoch, in its pass or the next
          step_cmd = rate_cmd(((epoch_at + 4) & ~64'h3) + 4 * (i % 4), rate, rate);
          step_cmd.code_step_en = 1;
          step_cmd.code_phase = -64'(2 * longint'(CHIP));
          job.cmds.push_back(step_cmd);
        end
      endcase
      c.jobs.push_back(job);
    end
  endfunction

  // Saturation with and without the pre-shift
  function automatic void case_sat(eng_case c, grd_chan_rng rng);
    int shifts[6] = '{0, 1, 0, 0, 7, 2};
    int slots[6] = '{63, 63, 62, 3, 4, 63};
    for (int i = 0; i < 6; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      cfg = base_cfg(i < 5 ? 2 : 3, slots[i], 1023, 5);
      cfg.shift = SHIFT_W'(shifts[i]);
      if (i == 3) cfg.int_epochs = 1;
      job = new_job($sformatf("sat%0d", i), cfg,
                    start_cmd(256 + 4 * i, 0, 0, 64'(i) << PHASE_W, chips_per_sample(0.125)), 340);
      c.jobs.push_back(job);
    end
    c.idle_pct = 0;
    c.out_dir = "sat";
    c.script = "dv/engine/model_check.py";
  endfunction

  // Sine and cosine BOC in every tracking mode
  function automatic void case_boc(eng_case c, grd_chan_rng rng);
    int ratios[8] = '{1, 2, 6, 12, 2, 10, 1, 31};
    for (int i = 0; i < 24; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      bit [PHASE_W-1:0] rate;
      cmd_t start;
      cmd_t change;
      int len;
      len = (ratios[i%8] % 2 == 1) ? 4092 : 1023;
      cfg = base_cfg(i % 4, 16 + i % 8, len, 1);
      cfg.boc_ratio = BOC_W'(ratios[i%8]);
      cfg.boc_cos = i % 2;
      cfg.track = track_mode_e'(i % 3);
      cfg.shift = SHIFT_W'(rng.range(0, 4));
      random_taps(rng, cfg);
      rate = chips_per_sample(0.3 + 0.19 * real'(rng.range(0, 1000)) / 1000.0);
      start = start_cmd(256 + 4 * longint'(rng.range(0, 63)), PHASE_W'(rng.next()),
                        hz_to_rate(real'(rng.range(-4000, 4000))),
                        64'(rng.range(0, len - 1)) << PHASE_W | 64'(rng.range(0, longint'(CHIP) - 1)),
                        rate);
      start.sc_phase = rng.next();
      start.sc_rate = PHASE_W'(64'(ratios[i%8]) * 64'(rate) + 64'(rng.range(-5000, 5000)));
      job = new_job($sformatf("boc%0d", i), cfg, start, (len == 4092) ? 70 : 24);
      change = rate_cmd(start.target + 256 * 5 + 8, start.carr_rate, rate);
      change.sc_step_en = 1;
      change.sc_phase = 64'(rng.range(-longint'(CHIP), longint'(CHIP)));
      change.sc_rate_en = i % 4 < 2;
      change.sc_rate = start.sc_rate + 48'd777;
      change.code_step_en = i % 5 == 0;
      change.code_phase = 64'(rng.range(-longint'(CHIP), longint'(CHIP)));
      job.cmds.push_back(change);
      job.rand_upd_pct = 50;
      c.jobs.push_back(job);
    end
  endfunction

  // Overlay codes, with backward steps across epochs
  function automatic void case_overlay(eng_case c, grd_chan_rng rng);
    int lens[6] = '{4, 20, 25, 100, 1, 7};
    for (int i = 0; i < 12; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      bit [PHASE_W-1:0] rate;
      cmd_t start;
      cmd_t back;
      cfg = base_cfg(i % 4, 24 + i % 4, 256, 1 + i % 2);
      cfg.ovl_en = i != 11;
      cfg.ovl_len = CODE_LEN_W'(lens[i%6]);
      cfg.ovl_slot = CODE_SLOT_W'(30 + i % 3);
      cfg.ovl_offset = OVL_IDX_W'(rng.range(0, 16383));
      cfg.boc_ratio = (i % 3 == 0) ? 5'd2 : 5'd0;
      rate = chips_per_sample(0.45 + 0.04 * real'(rng.range(0, 1000)) / 1000.0);
      start = start_cmd(256 * longint'(rng.range(1, 4)) + 4 * longint'(rng.range(0, 63)),
                        PHASE_W'(rng.next()), hz_to_rate(real'(rng.range(-2000, 2000))),
                        64'(rng.range(200, 255)) << PHASE_W, rate);
      job = new_job($sformatf("ovl%0d", i), cfg, start, 70);
      // Step back across the third epoch
      back = rate_cmd((epoch_sample(start.target, start.code_phase, rate, 256, 3) + 4) & ~64'h3,
                      start.carr_rate, rate);
      back.code_step_en = 1;
      back.code_phase = -64'(2 * longint'(CHIP));
      job.cmds.push_back(back);
      job.rand_upd_pct = 30;
      c.jobs.push_back(job);
    end
  endfunction

  // Code lengths 1,023, 4,092, 10,230 and 16,384
  function automatic void case_lengths(eng_case c, grd_chan_rng rng);
    int lens[4] = '{1023, 4092, 10230, 16384};
    for (int i = 0; i < 8; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      bit [PHASE_W-1:0] rate;
      cmd_t start;
      int len;
      len = lens[i%4];
      cfg = base_cfg(i % 4, 40 + i, len, 1);
      cfg.shift = 3;
      if (i >= 4) begin
        random_taps(rng, cfg);
        cfg.boc_ratio = 5'd2;
        cfg.ovl_en = 1;
        cfg.ovl_len = 15'd5;
        cfg.ovl_slot = 50;
      end
      rate = chips_per_sample(0.49);
      start = start_cmd(256 + 4 * longint'(rng.range(0, 63)), PHASE_W'(rng.next()),
                        hz_to_rate(real'(rng.range(-4000, 4000))),
                        64'(len - 1 - rng.range(0, 100)) << PHASE_W, rate);
      job = new_job($sformatf("len%0d_%0d", len, i), cfg, start,
                    3 + (3 * len * 256 / 125) / 256 + 2);
      c.jobs.push_back(job);
    end
    c.idle_pct = 0;
    c.ready_pct = 90;
  endfunction

  // Configuration commits: plain, aligned, mode switches and stale updates
  function automatic void case_commit(eng_case c, grd_chan_rng rng, bit to_vector);
    for (int i = 0; i < 24; i++) begin
      chan_cfg_t cfg;
      chan_cfg_t next;
      eng_job job;
      bit [PHASE_W-1:0] rate;
      cmd_t start;
      longint unsigned epoch_at;
      loop_upd_t upd;
      int kind;
      kind = to_vector ? 5 : i % 5;
      cfg = base_cfg(i % 4, 32 + i % 4, 256, 2);
      cfg.ovl_en = 1;
      cfg.ovl_slot = 34;
      cfg.ovl_len = 15'd10;
      cfg.boc_ratio = 5'd2;
      cfg.track = (kind == 3) ? TRACK_BJ : TRACK_DE;
      cfg.shift = 2;
      random_taps(rng, cfg);
      next = cfg;
      random_taps(rng, next);
      next.shift = SHIFT_W'(rng.range(0, 7));
      case (kind)
        0: next.int_epochs = 3;
        1: begin
          next.align_en = 1;
          next.align_res = OVL_IDX_W'(rng.range(0, 9));
          next.ovl_offset = OVL_IDX_W'(rng.range(0, 9));
          next.int_epochs = 5;
        end
        2: begin
          next.track = TRACK_BJ;
          next.boc_cos = 1;
        end
        3: next.track = TRACK_DE;
        4: begin
          next.track = TRACK_CONV;
          next.boc_ratio = 5'd6;
          next.align_en = 1;
          next.align_res = 3;
        end
        default: begin
          // Into vector control, and back out of it on odd channels
          cfg.ctrl = (i % 2) ? CTRL_VECTOR : CTRL_SCALAR;
          next.ctrl = (i % 2) ? CTRL_SCALAR : CTRL_VECTOR;
          next.port = 3 - cfg.port;
        end
      endcase
      rate = chips_per_sample(0.45);
      // The first epoch lands inside a vector at a position set by i
      start = start_cmd(256 + 4 * longint'(rng.range(0, 63)), PHASE_W'(rng.next()),
                        hz_to_rate(real'(rng.range(-3000, 3000))), 0, rate);
      epoch_at = 256 * (start.target / 256 + 1) + 4 * longint'(rng.range(0, 63)) + i % 4;
      start.code_phase = phase_for_epoch(rng, start.target, epoch_at, rate, 256);
      start.sc_phase = rng.next();
      start.sc_rate = PHASE_W'(2 * 64'(rate) + 64'(rng.range(-3000, 3000)));
      job = new_job($sformatf("commit%0d_%0d", kind, i), cfg, start, 60);
      job.commit_en = 1;
      job.commit_tic = (start.target & ~64'hff) + 256 * longint'(rng.range(4, 9))
          + 4 * longint'(rng.range(0, 63));
      job.commit_from = job.commit_tic / 256 - longint'(rng.range(0, 2));
      job.commit_cfg = next;
      // Loop updates with rates and steps, stale after the commit
      for (int d = 0; d < 30; d++) begin
        upd = '0;
        upd.rate_en = 1;
        upd.carr_rate_loop = PHASE_W'(rng.range(-100000, 100000));
        upd.code_rate_loop = PHASE_W'(rng.range(-10000, 10000));
        upd.sc_rate_loop = PHASE_W'(rng.range(-10000, 10000));
        upd.step_en = d % 2;
        upd.carr_step = PHASE_W'(rng.next());
        upd.code_step = 64'(rng.range(-longint'(CHIP) / 4, longint'(CHIP) / 4));
        upd.sc_step = 64'(rng.range(-longint'(CHIP), longint'(CHIP)));
        job.upd_plan[d] = upd;
      end
      c.jobs.push_back(job);
    end
  endfunction

  // Commits whose switch sample is the first sample of a pass: at a quarter
  // chip per sample every epoch of a 256-chip code starts a block
  function automatic void case_commit_edge(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 16; i++) begin
      chan_cfg_t cfg;
      chan_cfg_t next;
      eng_job job;
      cmd_t start;
      cfg = base_cfg(i % 4, 36 + i % 4, 256, 3);
      cfg.ovl_en = i % 2;
      cfg.ovl_slot = 40;
      cfg.ovl_len = 15'd4;
      cfg.boc_ratio = 5'd2;
      cfg.track = (i % 3 == 0) ? TRACK_DE : TRACK_BJ;
      random_taps(rng, cfg);
      next = cfg;
      random_taps(rng, next);
      next.shift = SHIFT_W'(rng.range(0, 7));
      next.track = (cfg.track == TRACK_DE) ? TRACK_BJ : TRACK_DE;
      next.align_en = i < 12;
      next.align_res = OVL_IDX_W'(i % 4);
      next.ovl_offset = OVL_IDX_W'(rng.range(0, 3));
      start = start_cmd(256 + 4 * longint'(rng.range(0, 63)), PHASE_W'(rng.next()),
                        hz_to_rate(real'(rng.range(-3000, 3000))), 0, 48'h4000_0000_0000);
      start.code_phase = phase_for_epoch(rng, start.target, 256 * (start.target / 256 + 2),
                                         start.code_rate, 256);
      start.code_phase &= ~64'hffff_ffff_ffff;
      start.sc_phase = rng.next();
      start.sc_rate = 48'h8000_0000_0000 + 48'(rng.range(-3000, 3000));
      job = new_job($sformatf("commit_edge%0d", i), cfg, start, 80);
      job.commit_en = 1;
      job.commit_tic = 256 * (start.target / 256 + 4 * longint'(rng.range(2, 5)) + 2)
          + ((i % 4 == 0) ? 0 : 4 * longint'(rng.range(0, 63)));
      job.commit_from = job.commit_tic / 256 - 2;
      job.commit_cfg = next;
      c.jobs.push_back(job);
    end
  endfunction

  // Overlay changes by commit, with a RATE code step across an epoch under
  // the new overlay: back across the switch epoch later in its pass (kinds 0
  // and 1), forward onto the switch epoch (2), and forward onto the epoch
  // after the switch (3). Long overlays span several code RAM words, and from
  // two words on the new offset lies at least a word from the old one, so the
  // two configurations read an epoch's bit from different words.
  function automatic void case_commit_ovl(eng_case c, grd_chan_rng rng, bit long_ovl);
    int lens[4];
    lens = long_ovl ? '{1000, 300, 1800, 5000} : '{5, 7, 20, 25};
    for (int i = 0; i < 32; i++) begin
      chan_cfg_t cfg;
      chan_cfg_t next;
      eng_job job;
      cmd_t start;
      cmd_t step;
      bit [PHASE_W-1:0] rate;
      longint unsigned at;
      longint unsigned second;
      int kind;
      int k;
      int len;
      bit on_start;
      kind = i % 4;
      len = lens[(i / 4) % 4];
      k = int'(rng.range(2, 4));
      cfg = base_cfg(i % 4, 8 + i % 8, 256, (kind == 1) ? 3 : 1);
      cfg.ovl_len = CODE_LEN_W'(len);
      cfg.ovl_slot = CODE_SLOT_W'(rng.range(16, 23));
      cfg.ovl_offset = OVL_IDX_W'(rng.range(0, len - 1));
      cfg.boc_ratio = (i % 3 == 0) ? 5'd2 : 5'd0;
      cfg.track = (i % 5 == 0) ? TRACK_DE : TRACK_CONV;
      random_taps(rng, cfg);
      next = cfg;
      random_taps(rng, next);
      next.shift = SHIFT_W'(rng.range(0, 4));
      next.ovl_offset = OVL_IDX_W'(rng.range(0, len - 1));
      if (long_ovl && len >= 2 * CODE_WORD_BITS)
        next.ovl_offset = OVL_IDX_W'((int'(cfg.ovl_offset)
            + int'(rng.range(CODE_WORD_BITS, len - CODE_WORD_BITS))) % len);
      next.ovl_slot = CODE_SLOT_W'(24 + (int'(cfg.ovl_slot) + int'(rng.range(1, 7))) % 8);
      // Overlay on to on, off to on, on to off, and a slot change only
      case ((i / 2) % 4)
        0: begin
          cfg.ovl_en = 1;
          next.ovl_en = 1;
        end
        1: begin
          cfg.ovl_en = 0;
          next.ovl_en = 1;
        end
        2: begin
          cfg.ovl_en = 1;
          next.ovl_en = 0;
        end
        default: begin
          cfg.ovl_en = 1;
          next.ovl_en = 1;
          next.ovl_offset = cfg.ovl_offset;
        end
      endcase
      if (kind == 1) begin
        next.align_en = 1;
        next.align_res = OVL_IDX_W'(k % len);
      end

      // The k-th epoch is the switch epoch, away from the pass edges, or on
      // every other job the first epoch on a pass start (kinds 0 and 1) or
      // just after it with the step on the pass start (kinds 2 and 3)
      rate = chips_per_sample(0.3 + 0.05 * real'(rng.range(0, 1000)) / 1000.0);
      on_start = (i / 4) % 2 == 1;
      if (on_start) begin
        k = 1;
        start = start_cmd(256 * longint'(rng.range(1, 3)) + 4 * longint'(rng.range(0, 63)),
                          PHASE_W'(rng.next()), hz_to_rate(real'(rng.range(-3000, 3000))), 0,
                          rate);
        at = 256 * (start.target / 256 + 2) + ((kind >= 2) ? longint'(rng.range(1, 4)) : 0);
        start.code_phase = phase_for_epoch(rng, start.target, at, rate, 256);
        if (epoch_sample(start.target, start.code_phase, rate, 256, 1) != at)
          $fatal(1, "first epoch of job %0d misplaced", i);
        if (kind == 1) next.align_res = OVL_IDX_W'(k % len);
      end
      else for (int attempt = 0; attempt < 1000; attempt++) begin
        start = start_cmd(256 * longint'(rng.range(1, 3)) + 4 * longint'(rng.range(0, 63)),
                          PHASE_W'(rng.next()), hz_to_rate(real'(rng.range(-3000, 3000))),
                          64'(rng.range(0, 255)) << PHASE_W
                          | 64'(rng.range(0, longint'(CHIP) - 1)), rate);
        at = epoch_sample(start.target, start.code_phase, rate, 256, k);
        if (at % 256 >= 8 && at % 256 <= 247) break;
        if (attempt == 999) $fatal(1, "no room for the switch epoch of job %0d", i);
      end
      start.sc_phase = rng.next();
      start.sc_rate = PHASE_W'(2 * 64'(rate) + 64'(rng.range(-3000, 3000)));
      job = new_job($sformatf("commit_ovl%0d_%0d", kind, i), cfg, start, 0);

      step = rate_cmd(0, start.carr_rate, rate);
      step.code_step_en = 1;
      case (kind)
        0, 1: begin
          // Less than two chips past the switch epoch
          step.target = (at & ~64'h3) + 4;
          step.code_phase = -64'(2 * longint'(CHIP));
          job.want_cross = -1;
        end
        2: begin
          // Just short of the epoch, which the step then reaches
          step.target = (at - 1) & ~64'h3;
          step.code_phase = 64'(2 * longint'(CHIP));
          at = step.target;
          job.want_cross = 1;
        end
        default: begin
          second = epoch_sample(start.target, start.code_phase, rate, 256, k + 1);
          step.target = (second - 1) & ~64'h3;
          step.code_phase = 64'(2 * longint'(CHIP));
          job.want_cross = 1;
        end
      endcase
      job.cmds.push_back(step);
      job.passes = int'(step.target / 256 - start.target / 256) + 6;
      job.commit_en = 1;
      job.commit_tic = (at - longint'(rng.range(0, 120))) & ~64'h3;
      job.commit_from = job.commit_tic / 256 - longint'(rng.range(0, 1));
      job.commit_cfg = next;
      c.jobs.push_back(job);
    end
  endfunction

  // Tap spacing from loop updates in double-estimator mode: taps 1 to 4 on
  // either side of the prompt, some at zero, updates in every pass after a
  // dump (so inside the next integration), stale updates after commits, and
  // channels outside double-estimator mode that must ignore the spacing
  function automatic void case_spacing(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 24; i++) begin
      chan_cfg_t cfg;
      chan_cfg_t next;
      eng_job job;
      cmd_t start;
      loop_upd_t upd;
      bit [PHASE_W-1:0] rate;
      int len;
      len = (i % 3 == 0) ? 2046 : ((i % 3 == 1) ? 1023 : 511);
      cfg = base_cfg(i % 4, 8 + i % 16, len, 1 + i % 2);
      cfg.track = (i % 6 == 5) ? track_mode_e'((i / 6) % 2 ? TRACK_BJ : TRACK_CONV) : TRACK_DE;
      cfg.boc_ratio = (i % 4 == 1) ? 5'd0 : 5'd2;
      cfg.boc_cos = i % 2;
      cfg.shift = SHIFT_W'(rng.range(0, 3));
      random_taps(rng, cfg);
      cfg.loop[0] = 32'(rng.next());
      cfg.loop[1] = 32'(rng.next());
      cfg.loop[2] = 32'(rng.next());
      cfg.loop[3] = 32'(rng.next());
      // Early taps positive, late taps negative, one of them at zero on some jobs
      cfg.taps[1].code_ofs = TAP_OFS_W'(rng.range(1, 2047));
      cfg.taps[2].code_ofs = TAP_OFS_W'(-rng.range(1, 2048));
      cfg.taps[3].code_ofs = TAP_OFS_W'(rng.chance(50) ? rng.range(1, 2047) : -rng.range(1, 2048));
      cfg.taps[4].code_ofs = TAP_OFS_W'(rng.chance(50) ? rng.range(1, 2047) : -rng.range(1, 2048));
      if (i % 4 == 2) cfg.taps[1 + i / 4 % 4].code_ofs = 0;
      rate = chips_per_sample(0.3 + 0.19 * real'(rng.range(0, 1000)) / 1000.0);
      start = start_cmd(256 + 4 * longint'(rng.range(0, 63)), PHASE_W'(rng.next()),
                        hz_to_rate(real'(rng.range(-4000, 4000))),
                        64'(rng.range(0, len - 1)) << PHASE_W | 64'(rng.range(0, longint'(CHIP) - 1)),
                        rate);
      start.sc_phase = rng.next();
      start.sc_rate = PHASE_W'(2 * 64'(rate) + 64'(rng.range(-5000, 5000)));
      job = new_job($sformatf("spacing%0d", i), cfg, start, 60);
      for (int d = 0; d < 40; d++) begin
        upd = '0;
        upd.spacing_en = !rng.chance(15);
        upd.spacing = SPACING_W'(rng.chance(10) ? 0 : rng.range(1, 2047));
        upd.rate_en = rng.chance(50);
        upd.carr_rate_loop = PHASE_W'(rng.range(-100000, 100000));
        upd.code_rate_loop = PHASE_W'(rng.range(-10000, 10000));
        upd.sc_rate_loop = PHASE_W'(rng.range(-10000, 10000));
        upd.step_en = rng.chance(30);
        upd.code_step = 64'(rng.range(-longint'(CHIP) / 4, longint'(CHIP) / 4));
        upd.sc_step = 64'(rng.range(-longint'(CHIP), longint'(CHIP)));
        job.upd_plan[d] = upd;
      end
      // Commits into and out of double-estimator mode and within it
      if (i % 3 != 2) begin
        next = cfg;
        random_taps(rng, next);
        next.taps[1].code_ofs = TAP_OFS_W'(rng.range(1, 2047));
        next.taps[2].code_ofs = TAP_OFS_W'(-rng.range(1, 2048));
        next.loop[0] = 32'(rng.next());
        next.track = (i % 3 == 1 && cfg.track == TRACK_DE) ? TRACK_BJ : TRACK_DE;
        job.commit_en = 1;
        job.commit_tic = (start.target & ~64'hff) + 256 * longint'(rng.range(8, 20))
            + 4 * longint'(rng.range(0, 63));
        job.commit_from = job.commit_tic / 256 - longint'(rng.range(0, 2));
        job.commit_cfg = next;
      end
      c.jobs.push_back(job);
    end
  endfunction

  // RATE with steps on the first sample of a pass, with and without a loop
  // update in the same pass
  function automatic void case_rate_start(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 16; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      cmd_t start;
      cmd_t change;
      loop_upd_t upd;
      cfg = base_cfg(i % 4, i, 1023, 1);
      cfg.track = (i % 4 == 3) ? TRACK_DE : TRACK_CONV;
      cfg.boc_ratio = 5'd2;
      start = start_cmd(256 + 4 * i, PHASE_W'(rng.next()), hz_to_rate(500.0),
                        64'(1000 + i) << PHASE_W, chips_per_sample(0.4));
      job = new_job($sformatf("rate_start%0d", i), cfg, start, 30);
      for (int p = 1; p < 28; p += 3) begin
        change = rate_cmd(256 * (start.target / 256 + p) + ((i % 2) ? 0 : 4), start.carr_rate,
                          start.code_rate + 48'(p));
        change.carr_step_en = (p + i) % 3 != 0;
        change.code_step_en = (p + i) % 3 != 1;
        change.sc_step_en = 1;
        change.carr_phase = PHASE_W'(rng.next());
        change.code_phase = 64'(rng.range(-2 * longint'(CHIP), 2 * longint'(CHIP)));
        change.sc_phase = rng.next();
        job.cmds.push_back(change);
      end
      for (int d = 0; d < 20; d++) begin
        upd = '0;
        upd.rate_en = i % 4 < 2;
        upd.code_rate_loop = 48'(d * 1000);
        upd.step_en = i % 8 < 4;
        upd.code_step = 64'(rng.range(-longint'(CHIP), longint'(CHIP)));
        job.upd_plan[d] = upd;
      end
      c.jobs.push_back(job);
    end
  endfunction

  // Carrier rate through zero, with carrier steps and negative loop terms
  function automatic void case_doppler(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 8; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      cmd_t start;
      cmd_t change;
      longint hz;
      loop_upd_t upd;
      cfg = base_cfg(i % 4, i, 256, 1);
      start = start_cmd(256 + 16 * i, (i % 2) ? 48'hFFFF_FFFF_0000 : 48'h0, hz_to_rate(300.0), 0,
                        chips_per_sample(0.49));
      job = new_job($sformatf("doppler%0d", i), cfg, start, 40);
      for (int p = 1; p < 36; p++) begin
        hz = 300 - p * 20 - i;
        change = rate_cmd(start.target + 256 * p + 4 * (p % 4), hz_to_rate(real'(hz)),
                          start.code_rate);
        change.carr_step_en = p % 5 == 0;
        change.carr_phase = (p % 2) ? 48'h8000_0000_0000 : 48'hFFFF_FFFF_FFFF;
        job.cmds.push_back(change);
      end
      for (int d = 0; d < 20; d++) begin
        upd = '0;
        upd.rate_en = 1;
        upd.carr_rate_loop = hz_to_rate(real'(-50 * d + 200));
        job.upd_plan[d] = upd;
      end
      c.jobs.push_back(job);
    end
  endfunction

  // Random contexts
  function automatic void random_job(eng_case c, grd_chan_rng rng, int index);
    chan_cfg_t cfg;
    chan_cfg_t again;
    eng_job job;
    cmd_t start;
    cmd_t change;
    bit [PHASE_W-1:0] rate;
    int len;
    int ratio;
    int commands;
    longint unsigned at;
    len = int'(rng.range(256, 2000));
    ratio = int'(rng.range(0, 12));
    if ((ratio * len) % 2 == 1) len++;
    cfg = base_cfg(int'(rng.range(0, 3)), int'(rng.range(0, 63)), len,
                   int'(rng.range(1, 3)));
    cfg.track = track_mode_e'(rng.range(0, 2));
    cfg.ctrl = ctrl_mode_e'(rng.range(0, 2));
    cfg.boc_ratio = BOC_W'(ratio);
    cfg.boc_cos = rng.chance(50);
    cfg.shift = SHIFT_W'(rng.range(0, 7));
    cfg.ovl_en = rng.chance(50);
    cfg.ovl_len = CODE_LEN_W'(rng.range(cfg.ovl_en ? 1 : 0, 40));
    cfg.ovl_slot = CODE_SLOT_W'(rng.range(0, 63));
    cfg.ovl_offset = OVL_IDX_W'(rng.range(0, 16383));
    random_taps(rng, cfg);
    rate = chips_per_sample(0.1 + 0.39 * real'(rng.range(0, 1000)) / 1000.0);
    start = start_cmd(256 * longint'(rng.range(1, 3)) + 4 * longint'(rng.range(0, 63)),
                      PHASE_W'(rng.next()), PHASE_W'(rng.range(-64'sd3000000000, 64'sd3000000000)),
                      64'(rng.range(0, len - 1)) << PHASE_W | 64'(rng.range(0, longint'(CHIP) - 1)),
                      rate);
    start.sc_phase = rng.next();
    start.sc_rate = PHASE_W'(64'(ratio) * 64'(rate) + 64'(rng.range(-100000, 100000)));
    job = new_job($sformatf("random%0d", index), cfg, start, int'(rng.range(10, 40)));
    job.rand_upd_pct = 60;
    commands = int'(rng.range(0, 4));
    // One command per block, none in the START's block
    at = (start.target | 64'hff) + 1;
    for (int k = 0; k < commands; k++) begin
      at = (at + 64'(rng.range(0, 2500))) & ~64'h3;
      change = rate_cmd(at, PHASE_W'(rng.range(-64'sd3000000000, 64'sd3000000000)),
                        chips_per_sample(0.1 + 0.39 * real'(rng.range(0, 1000)) / 1000.0));
      change.carr_step_en = rng.chance(50);
      change.code_step_en = rng.chance(50);
      change.sc_step_en = rng.chance(50);
      change.sc_rate_en = rng.chance(50);
      change.carr_phase = PHASE_W'(rng.next());
      change.code_phase = 64'(rng.range(-2 * longint'(CHIP), 2 * longint'(CHIP)));
      change.sc_phase = rng.next();
      change.sc_rate = PHASE_W'(rng.next());
      job.cmds.push_back(change);
      // Keep one command per block
      at = (at | 64'hff) + 1;
    end
    if (rng.chance(30)) begin
      again = cfg;
      again.shift = SHIFT_W'(rng.range(0, 7));
      again.track = track_mode_e'(rng.range(0, 2));
      random_taps(rng, again);
      again.align_en = cfg.ovl_len != 0 && rng.chance(50);
      again.align_res = (cfg.ovl_len != 0) ? OVL_IDX_W'(rng.range(0, cfg.ovl_len - 1)) : 0;
      job.commit_en = 1;
      job.commit_tic = (at & ~64'hff) + 256 * longint'(rng.range(1, 6));
      job.commit_from = job.commit_tic / 256 - 1;
      job.commit_cfg = again;
      if (job.passes < int'(job.commit_tic / 256 - start.target / 256) + 12)
        job.passes = int'(job.commit_tic / 256 - start.target / 256) + 12;
    end else if (rng.chance(30)) begin
      // START again on the running channel
      again = cfg;
      again.shift = SHIFT_W'(rng.range(0, 7));
      random_taps(rng, again);
      at = (at | 64'hff) + 1 + 256 * longint'(rng.range(1, 5)) + 4 * longint'(rng.range(0, 63));
      change = start_cmd(at, PHASE_W'(rng.next()), start.carr_rate,
                         64'(rng.range(0, len - 1)) << PHASE_W, rate);
      change.sc_phase = rng.next();
      change.sc_rate = start.sc_rate;
      job.cmds.push_back(change);
      job.start_cfgs.push_back(again);
      if (job.passes < int'(at / 256 - start.target / 256) + 6)
        job.passes = int'(at / 256 - start.target / 256) + 6;
    end
    c.jobs.push_back(job);
  endfunction

  function automatic void case_random(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 48; i++) random_job(c, rng, i);
    c.grant_pct = int'(rng.range(20, 100));
    c.ready_pct = int'(rng.range(20, 100));
    c.idle_pct = int'(rng.range(0, 30));
  endfunction

  // Short integrations on every slot behind a dump output held for long spans
  function automatic void case_stalls(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 2 * NUM_SLOTS; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      cmd_t start;
      bit [PHASE_W-1:0] rate;
      cfg = base_cfg(i % 4, i % 8, 256, 1);
      random_taps(rng, cfg);
      cfg.track = track_mode_e'(rng.range(0, 2));
      cfg.boc_ratio = BOC_W'(rng.range(0, 12));
      cfg.boc_cos = rng.chance(50);
      cfg.shift = SHIFT_W'(rng.range(0, 4));
      rate = chips_per_sample(0.4 + 0.09 * real'(rng.range(0, 1000)) / 1000.0);
      start = start_cmd(256 * longint'(rng.range(1, 3)) + 4 * longint'(rng.range(0, 63)),
                        PHASE_W'(rng.next()), hz_to_rate(real'(rng.range(-4000, 4000))),
                        64'(rng.range(0, 255)) << PHASE_W, rate);
      start.sc_phase = rng.next();
      start.sc_rate = PHASE_W'(64'(cfg.boc_ratio) * 64'(rate));
      job = new_job($sformatf("stalls%0d", i), cfg, start, 40);
      job.rand_upd_pct = 50;
      c.jobs.push_back(job);
    end
    c.long_holds = 1;
    c.idle_pct = 0;
    c.grant_pct = 80;
  endfunction

  // Core reset in mid-traffic, twice, then new channels
  function automatic void case_reset(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 72; i++) random_job(c, rng, i);
    c.reset_at.push_back(longint'(rng.range(2000, 6000)));
    c.reset_at.push_back(c.reset_at[0] + longint'(rng.range(8000, 15000)));
    c.reset_len = int'(rng.range(1, 12));
    c.idle_pct = 0;
  endfunction

  // Stale sample-buffer reads: no dump, the channel stops
  function automatic void case_overrun(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 8; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      bit [PHASE_W-1:0] rate;
      cmd_t start;
      longint unsigned epoch_at;
      cfg = base_cfg(i % 4, i, 256, 1);
      rate = chips_per_sample(0.45);
      start = start_cmd(256 + 8 * i, 0, hz_to_rate(100.0), 0, rate);
      epoch_at = 512 + (37 * i) % 256;
      start.code_phase = phase_for_epoch(rng, start.target, epoch_at, rate, 256);
      job = new_job($sformatf("overrun%0d", i), cfg, start, 20);
      // The stale read lands on the pass of the epoch or on a plain pass
      job.stale_pass = (i % 2 == 0) ? int'(epoch_at / 256 - start.target / 256) : 1 + i;
      c.jobs.push_back(job);
      // Run the same channel again afterwards
      job = new_job($sformatf("after_overrun%0d", i), cfg, start, 6);
      c.jobs.push_back(job);
    end
  endfunction

  // Sample of the k-th epoch when the rate changes at sample s from rate to
  // next (a loop update at a pass start)
  function automatic longint unsigned epoch_after_change(longint unsigned target, bit [63:0] phase,
                                                         bit [PHASE_W-1:0] rate,
                                                         longint unsigned s,
                                                         bit [PHASE_W-1:0] next, int len, int k);
    bit [63:0] reached;
    bit [63:0] need;
    reached = phase + (s - target) * 64'(rate);
    need = 64'(k) * (64'(len) << PHASE_W) - reached;
    return s + (need + 64'(next) - 1) / 64'(next);
  endfunction

  // Code rate in use at or above half a chip per sample: a loop update
  // brings it there at a pass start, or a RATE at its target (also on the
  // first sample of a pass), both by the sum of command and loop term and by
  // its wrap modulo 2^48. Just below the limit, and in vector control, the
  // channel keeps running.
  function automatic void case_config(eng_case c, grd_chan_rng rng);
    localparam bit [PHASE_W-1:0] HALF = 48'h8000_0000_0000;
    eng_job after[$];
    for (int i = 0; i < 14; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      cmd_t start;
      cmd_t change;
      loop_upd_t upd;
      bit [PHASE_W-1:0] rate;
      bit [PHASE_W-1:0] loop_term;
      longint unsigned first;
      longint unsigned update_at;
      longint unsigned second;
      longint unsigned block_ofs;
      int len;
      len = (i % 2) ? 1023 : 256;
      cfg = base_cfg(i % 4, i, len, 1);
      cfg.shift = SHIFT_W'(rng.range(0, 3));
      cfg.ovl_len = 15'd3;
      random_taps(rng, cfg);
      upd = '0;
      upd.rate_en = 1;
      upd.carr_rate_loop = PHASE_W'(rng.range(-100000, 100000));
      if (i < 6) begin
        // Loop update at the pass start after the first dump
        rate = chips_per_sample(0.3 + 0.19 * real'(rng.range(0, 1000)) / 1000.0);
        case (i)
          0: loop_term = HALF - rate;
          1: loop_term = HALF - rate + chips_per_sample(0.2);
          2: loop_term = -rate - chips_per_sample(0.01 + 0.3 * real'(rng.range(0, 1000)) / 1000.0);
          3: loop_term = HALF - 48'd1 - rate;
          4: loop_term = HALF - 48'd1001 - rate;
          default: loop_term = HALF - rate + 48'(rng.range(0, 1000000));
        endcase
        if (i == 5) cfg.ctrl = CTRL_VECTOR;
        start = start_cmd(256 * longint'(rng.range(1, 3)) + 4 * longint'(rng.range(0, 63)),
                          PHASE_W'(rng.next()), hz_to_rate(real'(rng.range(-3000, 3000))),
                          64'(rng.range(0, len - 1)) << PHASE_W
                          | 64'(rng.range(0, longint'(CHIP) - 1)), rate);
        job = new_job($sformatf("config_update%0d", i), cfg, start, 40);
        upd.code_rate_loop = loop_term;
        job.upd_plan[0] = upd;
        if (i == 4) begin
          // Loop update and RATE both just below the limit in one pass
          first = epoch_sample(start.target, start.code_phase, rate, len, 1);
          change = rate_cmd(256 * (first / 256 + 1) + 4 * longint'(rng.range(1, 60)),
                            start.carr_rate, rate + 48'd1000);
          job.cmds.push_back(change);
        end
        job.want_config_stops = (i <= 2) ? 1 : 0;
        job.want_dumps = (i <= 2) ? 1 : 3;
      end else begin
        // RATE on a pass that already holds a dump, or before or on its
        // epoch, after a loop update has set the loop term
        rate = chips_per_sample(0.25 + 0.1 * real'(rng.range(0, 1000)) / 1000.0);
        loop_term = chips_per_sample(0.05 + 0.05 * real'(rng.range(0, 1000)) / 1000.0);
        if (i == 10) loop_term = -loop_term;
        // Place the second epoch where the RATE has room on either side
        for (int attempt = 0; attempt < 1000; attempt++) begin
          start = start_cmd(256 * longint'(rng.range(1, 3)) + 4 * longint'(rng.range(0, 63)),
                            PHASE_W'(rng.next()), hz_to_rate(real'(rng.range(-3000, 3000))),
                            64'(rng.range(0, len - 1)) << PHASE_W
                            | 64'(rng.range(0, longint'(CHIP) - 1)), rate);
          first = epoch_sample(start.target, start.code_phase, rate, len, 1);
          update_at = 256 * (first / 256 + 1);
          second = epoch_after_change(start.target, start.code_phase, rate, update_at,
                                      rate + loop_term, len, 2);
          if (second % 256 >= 24 && second % 256 <= 228 && second / 256 > update_at / 256) break;
          if (attempt == 999) $fatal(1, "no room for the RATE of job %0d", i);
        end
        block_ofs = second & ~64'h3;
        case (i)
          6: block_ofs += 8;
          7: block_ofs -= 16;
          8: ;
          9: block_ofs += 12;
          12, 13: block_ofs = second & ~64'hff;
          default: block_ofs += 4;
        endcase
        change = rate_cmd(block_ofs, start.carr_rate, rate);
        case (i)
          6, 8: change.code_rate = HALF - loop_term;
          7: change.code_rate = HALF - loop_term + 48'(longint'(loop_term) / 2);
          9, 13: change.code_rate = HALF - 48'd1 - loop_term;
          10: change.code_rate = chips_per_sample(0.01);
          default: change.code_rate = HALF - loop_term + 48'd1;
        endcase
        if (i == 11) begin
          change.code_step_en = 1;
          change.code_phase = -64'(2 * longint'(CHIP));
        end
        job = new_job($sformatf("config_rate%0d", i), cfg, start,
                      int'(second / 256 - start.target / 256) + ((i == 9 || i == 13) ? 24 : 8));
        upd.code_rate_loop = loop_term;
        job.upd_plan[0] = upd;
        job.cmds.push_back(change);
        job.want_config_stops = (i == 9 || i == 13) ? 0 : 1;
        job.want_dumps = (i == 9 || i == 13) ? 3 : 1;
        // The dump of the second epoch comes before the RATE and is lost
        job.want_discarded = int'(i == 6 || i == 10 || i == 11);
      end
      c.jobs.push_back(job);
      job = new_job($sformatf("after_config%0d", i), base_cfg(i % 4, i, 256, 1),
                    start_cmd(0, 0, 0, 64'(rng.range(0, 255)) << PHASE_W, chips_per_sample(0.4)), 6);
      job.want_dumps = 1;
      after.push_back(job);
    end
    // The channels run again from a new START once they have stopped
    foreach (after[k]) c.jobs.push_back(after[k]);
    c.slots = 14;
  endfunction

  // 20 ms of noise at SHIFT 5: the dumps must carry no bias
  function automatic void case_bias(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 8; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      cmd_t start;
      cfg = base_cfg(i % 4, 44 + i, 1023, 20);
      cfg.shift = 5;
      random_taps(rng, cfg);
      start = start_cmd(256 + 4 * i, PHASE_W'(rng.next()), hz_to_rate(real'(rng.range(-3000, 3000))),
                        0, hz_to_rate(1.023e6));
      job = new_job($sformatf("bias%0d", i), cfg, start, 2 * 2558 + 2);
      c.jobs.push_back(job);
    end
    c.idle_pct = 0;
    c.ready_pct = 100;
    c.grant_pct = 100;
    c.check_bias = 1;
    c.max_cycles = 20_000_000;
  endfunction

  // Two hundred single dumps for the post-correlation SNR figure. Each job
  // has its own satellite window on its port, its own integration length
  // (log-uniform from 512 samples to 20 ms), code, code rate and phase,
  // Doppler, C/N0 (30 to 55 dB-Hz), noise level and shift. The windows of a
  // port follow one another, and each port's jobs go round robin to its six
  // slots, so that no two signals ever share a sample.
  function automatic void case_snr(eng_case c, grd_chan_rng rng, eng_samples src);
    localparam int DUMPS = 200;
    localparam real FS = 32.736e6;
    longint unsigned next_t[MAX_PORTS];
    int per_port[MAX_PORTS];
    for (int p = 0; p < MAX_PORTS; p++) begin
      next_t[p] = 1024;
      per_port[p] = 0;
      src.kind[p] = SRC_SIGNAL;
      src.noise_sigma[p] = 4.0;
    end
    for (int i = 0; i < DUMPS; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      cmd_t start;
      signal_t sig;
      int port;
      int len;
      int epochs;
      int shift_min;
      longint unsigned samples;
      longint unsigned t;
      bit [PHASE_W-1:0] rate;
      bit [127:0] span;
      bit [127:0] travel;
      bit [127:0] phase;
      real cn0_db;
      real peak;
      port = i % MAX_PORTS;

      // Length, code rate and a code long enough for at most 1,000 epochs
      samples = longint'($exp($ln(512.0) + ($ln(654720.0) - $ln(512.0))
                              * real'(rng.range(0, 1000000)) / 1000000.0));
      rate = chips_per_sample(0.03 + 0.46 * real'(rng.range(0, 1000000)) / 1000000.0);
      len = int'(rng.range(256, 16384));
      if (real'(samples) * real'(rate) / 281474976710656.0 > 1000.0 * real'(len))
        len = int'(real'(samples) * real'(rate) / 281474976710656.0 / 1000.0) + 1;

      // Code phase at START that closes the first integration exactly after
      // the chosen number of samples
      // The travel of a 20 ms dump needs more than 64 bits
      span = 128'(len) << PHASE_W;
      travel = 128'(samples) * 128'(rate) - 128'(rng.range(0, longint'(rate) - 1));
      epochs = int'(travel / span) + 1;
      phase = 128'(epochs) * span - travel;
      if (phase == span) begin
        epochs--;
        phase = 0;
      end

      cfg = base_cfg(port, 8 + i % 48, len, epochs);
      random_taps(rng, cfg);
      cfg.taps[0] = '{sc_ofs: 0, code_ofs: 0};
      t = (next_t[port] + 3) & ~64'h3;
      start = start_cmd(t, PHASE_W'(rng.next()), hz_to_rate(real'(rng.range(-5000, 5000))),
                        64'(phase), rate);

      // Signal level from C/N0 against the noise of this window
      sig.t0 = t;
      sig.t1 = t + samples + 1;
      sig.carr_phase = start.carr_phase;
      sig.carr_rate = start.carr_rate;
      sig.code_phase = start.code_phase;
      sig.code_rate = start.code_rate;
      sig.code_slot = cfg.code_slot;
      sig.code_len = cfg.code_len;
      sig.sigma = 2.5 + 3.5 * real'(rng.range(0, 1000)) / 1000.0;
      cn0_db = 30.0 + 25.0 * real'(rng.range(0, 1000)) / 1000.0;
      sig.amplitude = sig.sigma * $sqrt(2.0 * $pow(10.0, cn0_db / 10.0) / FS);

      // Smallest shift that keeps the taps well inside 24 bits, then up to
      // three more
      peak = 15.0 * (sig.amplitude * real'(samples) + 8.0 * sig.sigma * $sqrt(real'(samples))) * 1.5;
      shift_min = 0;
      while (shift_min < 7 && peak / real'(64'h1 << shift_min) > 4.0e6) shift_min++;
      cfg.shift = SHIFT_W'(rng.range(shift_min, (shift_min + 3 > 7) ? 7 : shift_min + 3));

      job = new_job($sformatf("snr%0d", i), cfg, start,
                    int'((t % 256 + samples) / 256) + 1);
      job.slot = port + MAX_PORTS * (per_port[port] % (NUM_SLOTS / MAX_PORTS));
      job.signal = sig;
      src.windows[port].push_back(sig);
      c.slot_jobs[job.slot].push_back(job);
      c.bound_jobs.push_back(job);
      per_port[port]++;
      next_t[port] = sig.t1 + 64 + 4 * longint'(rng.range(0, 63));
    end
    c.idle_pct = 0;
    c.ready_pct = 90;
    c.max_cycles = 40_000_000;
    c.out_dir = "snr";
    c.script = "dv/engine/snr.py";
  endfunction

  // Constant-rate channels with BOC, overlay and random taps, written out
  // for an independent recomputation of the model
  function automatic void case_xcheck(eng_case c, grd_chan_rng rng);
    for (int i = 0; i < 8; i++) begin
      chan_cfg_t cfg;
      eng_job job;
      cmd_t start;
      int ratio;
      ratio = int'(rng.range(1, 12));
      cfg = base_cfg(i % 4, i, 1024, int'(rng.range(1, 2)));
      random_taps(rng, cfg);
      cfg.track = track_mode_e'(rng.range(0, 2));
      cfg.boc_ratio = BOC_W'(ratio);
      cfg.boc_cos = rng.chance(50);
      cfg.shift = SHIFT_W'(rng.range(0, 7));
      cfg.ovl_en = 1;
      cfg.ovl_len = CODE_LEN_W'(rng.range(1, 30));
      cfg.ovl_slot = CODE_SLOT_W'(8 + i);
      cfg.ovl_offset = OVL_IDX_W'(rng.range(0, 16383));
      start = start_cmd(256 + 4 * i, PHASE_W'(rng.next()), PHASE_W'(rng.range(-64'sd3000000000, 64'sd3000000000)),
                        64'(rng.range(0, 1023)) << PHASE_W | 64'(rng.range(0, longint'(CHIP) - 1)),
                        chips_per_sample(0.3 + 0.19 * real'(rng.range(0, 1000)) / 1000.0));
      start.sc_phase = rng.next();
      start.sc_rate = PHASE_W'(64'(ratio) * 64'(start.code_rate) + 64'(rng.range(-100000, 100000)));
      start.sc_step_en = rng.chance(50);
      start.sc_rate_en = rng.chance(50);
      job = new_job($sformatf("xcheck%0d", i), cfg, start, 60);
      c.jobs.push_back(job);
    end
    c.out_dir = "xcheck";
    c.script = "dv/engine/model_check.py";
  endfunction

  // Subcarrier hand-over into double-estimator mode at a commit (from the
  // conventional and bump-jumping modes) and at START, and back out of it,
  // with subcarrier command rates that follow no rule and code loop terms in
  // every control mode. A RATE is aimed before the switch in its pass, after
  // it, or at a later pass. The testbench checks that every double-estimator
  // dump has its subcarrier exactly on the ratio times the epoch-extended code
  // phase until a RATE in that mode moves the code alone.
  function automatic void case_handover(eng_case c, grd_chan_rng rng);
    int ratios[6] = '{1, 2, 4, 6, 10, 12};
    for (int i = 0; i < 24; i++) begin
      chan_cfg_t cfg;
      chan_cfg_t next;
      eng_job job;
      cmd_t start;
      cmd_t change;
      loop_upd_t upd;
      bit [PHASE_W-1:0] rate;
      bit from_start;
      int ratio;
      int len;
      longint loop_term;
      longint unsigned switch_at;
      longint unsigned target;
      from_start = i % 4 == 3;
      ratio = ratios[i%6];
      len = 256 + 64 * (i % 3);
      cfg = base_cfg(i % 4, 44 + i % 4, len, 1);
      cfg.boc_ratio = BOC_W'(ratio);
      cfg.boc_cos = rng.chance(50);
      cfg.ctrl = ctrl_mode_e'(i % 3);
      cfg.track = from_start ? TRACK_DE : ((i % 2) ? TRACK_BJ : TRACK_CONV);
      random_taps(rng, cfg);
      next = cfg;
      random_taps(rng, next);
      next.track = from_start ? TRACK_BJ : TRACK_DE;

      // The ratio times the code rate stays below one sub-chip per sample
      rate = chips_per_sample((0.2 + 0.2 * real'(rng.range(0, 1000)) / 1000.0) / real'(ratio));
      start = start_cmd(256 + 4 * longint'(rng.range(0, 63)), PHASE_W'(rng.next()),
                        hz_to_rate(real'(rng.range(-3000, 3000))),
                        64'(rng.range(0, len - 1)) << PHASE_W | 64'(rng.range(0, longint'(CHIP) - 1)),
                        rate);
      start.sc_phase = rng.next();
      start.sc_rate = (i % 2) ? '0 : PHASE_W'(rng.next());
      job = new_job($sformatf("handover%0d", i), cfg, start, 100);
      job.commit_en = 1;
      job.commit_tic = (start.target & ~64'hff) + 256 * longint'(rng.range(4, 8))
          + 4 * longint'(rng.range(0, 63));
      job.commit_from = job.commit_tic / 256 - longint'(rng.range(0, 2));
      job.commit_cfg = next;

      // Every update holds one code loop term, with the subcarrier's to match.
      // The term is small enough to leave the switch sample where the command
      // rate puts it, give or take a few samples.
      loop_term = rng.range(-200000000, 200000000);
      for (int d = 0; d < 100; d++) begin
        upd = '0;
        upd.rate_en = 1;
        upd.carr_rate_loop = PHASE_W'(rng.range(-100000, 100000));
        upd.code_rate_loop = PHASE_W'(loop_term);
        upd.sc_rate_loop = PHASE_W'(longint'(ratio) * loop_term);
        job.upd_plan[d] = upd;
      end

      // A RATE with a new code rate and a subcarrier command of no use: at the
      // start of the switch's block, 24 samples after the switch, or two
      // blocks after it
      if (!from_start) begin
        switch_at = 0;
        for (int k = 1; switch_at < job.commit_tic; k++)
          switch_at = epoch_sample(start.target, start.code_phase, rate, len, k);
        case (i % 3)
          0: target = (switch_at & ~64'hff) - ((switch_at % 256 < 24) ? 256 : 0);
          1: target = ((switch_at + 24) & ~64'h3) + ((switch_at % 256 >= 228) ? 256 : 0);
          default: target = (switch_at & ~64'hff) + 512 + 4 * longint'(rng.range(0, 63));
        endcase
        change = rate_cmd(target, start.carr_rate,
                          rate + PHASE_W'(rng.range(-1000000000, 1000000000)));
        change.sc_rate_en = 1;
        change.sc_rate = PHASE_W'(rng.next());
        job.cmds.push_back(change);
      end
      c.jobs.push_back(job);
    end
  endfunction

  function automatic bit known_case(string name);
    case (name)
      "epoch", "steps", "sat", "boc", "overlay", "lengths", "commit", "commit_vector", "doppler",
          "rate_start", "commit_edge", "commit_ovl", "commit_ovl_long", "random", "overrun", "reset",
          "config", "bias", "snr", "xcheck", "spacing", "stalls", "handover":
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic eng_case build_case(string name, longint unsigned seed, eng_samples src);
    eng_case c;
    grd_chan_rng rng;
    c = new(name);
    rng = new(seed + 64'h5EED);
    case (name)
      "epoch": case_epoch(c, rng);
      "steps": case_steps(c, rng);
      "sat": begin
        case_sat(c, rng);
        src.kind[2] = SRC_CONST;
        src.const_i[2] = 15;
        src.const_q[2] = 0;
        src.kind[3] = SRC_CONST;
        src.const_i[3] = 0;
        src.const_q[3] = 15;
      end
      "boc": case_boc(c, rng);
      "overlay": case_overlay(c, rng);
      "lengths": case_lengths(c, rng);
      "commit": case_commit(c, rng, 0);
      "commit_vector": case_commit(c, rng, 1);
      "doppler": case_doppler(c, rng);
      "rate_start": case_rate_start(c, rng);
      "commit_edge": case_commit_edge(c, rng);
      "commit_ovl": case_commit_ovl(c, rng, 0);
      "commit_ovl_long": case_commit_ovl(c, rng, 1);
      "spacing": case_spacing(c, rng);
      "random": begin
        case_random(c, rng);
        src.erase_pct[1] = 10;
      end
      "overrun": case_overrun(c, rng);
      "reset": case_reset(c, rng);
      "stalls": case_stalls(c, rng);
      "config": case_config(c, rng);
      "bias": case_bias(c, rng);
      "snr": case_snr(c, rng, src);
      "handover": case_handover(c, rng);
      "xcheck": begin
        case_xcheck(c, rng);
        src.erase_pct[1] = 10;
      end
      default: $fatal(1, "unknown case %s", name);
    endcase
    return c;
  endfunction
endpackage
