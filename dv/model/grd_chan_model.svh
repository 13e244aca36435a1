// Channel and correlator reference model, one sample at a time

// Code RAM contents as the engines and the host window see them
class grd_code_image;
  logic [CODE_WORD_BITS-1:0] words[CODE_WORDS];

  function new();
    foreach (words[w]) words[w] = '0;
  endfunction

  function bit chip(int unsigned slot, int unsigned index);
    int unsigned word;
    word = slot * (CODE_LEN_MAX / CODE_WORD_BITS) + index / CODE_WORD_BITS;
    return words[word][index%CODE_WORD_BITS];
  endfunction

  // Host window: 32-bit word w holds chips 32w to 32w + 31 of the RAM
  function void host_write(int unsigned word, bit [31:0] data);
    words[word/8][(word%8)*32+:32] = data;
  endfunction

  function bit [31:0] host_read(int unsigned word);
    return words[word/8][(word%8)*32+:32];
  endfunction

  function void set_chip(int unsigned slot, int unsigned index, bit value);
    int unsigned word;
    word = slot * (CODE_LEN_MAX / CODE_WORD_BITS) + index / CODE_WORD_BITS;
    words[word][index%CODE_WORD_BITS] = value;
  endfunction
endclass

// Small deterministic generator, so that a seed gives the same stimulus on
// every simulator
class grd_chan_rng;
  bit [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function bit [63:0] next();
    bit [63:0] x;
    x = state;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    state = x;
    return x * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Uniform in [low, high]
  function longint range(longint low, longint high);
    bit [63:0] span;
    span = 64'(high - low) + 1;
    if (span == 0) return longint'(next());
    return low + longint'(next() % span);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction

  // Approximately normal with unit variance (sum of twelve uniforms)
  function real gauss();
    real sum;
    sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'(next() >> 11) / 9007199254740992.0;
    return sum - 6.0;
  endfunction
endclass

// One channel as the engine runs it
class grd_chan_model;

  // Wipe-off table, round(15 cos(2 pi (i + 0.5) / 32))
  static const int COS_TABLE[32] = '{
      15, 14, 13, 12, 10, 7, 4, 1, -1, -4, -7, -10, -12, -13, -14, -15,
      -15, -14, -13, -12, -10, -7, -4, -1, 1, 4, 7, 10, 12, 13, 14, 15};
  static const int SIN_TABLE[32] = '{
      1, 4, 7, 10, 12, 13, 14, 15, 15, 14, 13, 12, 10, 7, 4, 1,
      -1, -4, -7, -10, -12, -13, -14, -15, -15, -14, -13, -12, -10, -7, -4, -1};

  grd_code_image code_ram;

  // NCO state at the sample being processed
  bit [79:0] carr;
  bit [63:0] code;
  bit [EPOCH_W-1:0] epoch;
  bit [EPOCH_W-1:0] dump_epoch;
  bit [OVL_IDX_W-1:0] ovl_idx;
  bit [63:0] sc;
  bit [PHASE_W-1:0] carr_rate_cmd;
  bit [PHASE_W-1:0] carr_rate_loop;
  bit [PHASE_W-1:0] code_rate_cmd;
  bit [PHASE_W-1:0] code_rate_loop;
  bit [PHASE_W-1:0] sc_rate_cmd;
  bit [PHASE_W-1:0] sc_rate_loop;
  bit [1:0] cfg_ver;
  bit [SPACING_W-1:0] spacing;
  bit sat;
  bit host_step;
  bit first;
  int acc[TAPS][2];
  chan_cfg_t cfg;

  // Dumps closed in passes that a stop then discarded, for stimulus checks
  int discarded_dumps;

  // Set from a commit's hand-over into TRACK_DE to the end of its pass, with the ratio used
  bit handed_over;
  bit [BOC_W-1:0] handover_ratio;

  // Per-pass bookkeeping
  bit [EPOCH_W-1:0] prev_epoch;
  bit prev_valid;
  int vec_sum[TAPS][2];
  bit [SHIFT_W-1:0] vec_shift;

  function new(grd_code_image image);
    code_ram = image;
    discarded_dumps = 0;
  endfunction

  // Levels and rates

  static function int level(logic [RAW_W-1:0] code_bits, logic erased);
    if (erased) return 0;
    return 2 * int'(code_bits) - 15;
  endfunction

  static function bit [79:0] sext48(bit [PHASE_W-1:0] value);
    return {{32{value[PHASE_W-1]}}, value};
  endfunction

  function bit [PHASE_W-1:0] carr_rate();
    return carr_rate_cmd + carr_rate_loop;
  endfunction

  function bit [PHASE_W-1:0] code_rate();
    return code_rate_cmd + code_rate_loop;
  endfunction

  function bit [PHASE_W-1:0] sc_rate();
    return sc_rate_cmd + sc_rate_loop;
  endfunction

  // Half a chip per sample or more stops the channel
  function bit code_rate_invalid();
    return code_rate() >= (64'h1 << (PHASE_W - 1));
  endfunction

  function bit slaved();
    return cfg.track != TRACK_DE;
  endfunction

  function bit [63:0] code_span();
    return 64'(cfg.code_len) << PHASE_W;
  endfunction

  // Slaved subcarrier on the epoch-extended code phase, modulo 2^64
  function bit [63:0] code_ext();
    bit [63:0] chips;
    chips = 64'(epoch) * 64'(cfg.code_len) + 64'(code[63:PHASE_W]);
    return (chips << PHASE_W) | 64'(code[PHASE_W-1:0]);
  endfunction

  function void sync_sc();
    if (slaved()) sc = 64'(cfg.boc_ratio) * code_ext();
  endfunction

  // Overlay index moves with the epoch count
  function void ovl_step(int dir);
    int unsigned len;
    len = cfg.ovl_len;
    if (len == 0) begin
      ovl_idx = 0;
      return;
    end
    if (dir > 0) ovl_idx = OVL_IDX_W'((int'(ovl_idx) + 1) % len);
    else ovl_idx = OVL_IDX_W'((int'(ovl_idx) + len - 1) % len);
  endfunction

  // Signed code step of at most two chips, carrying into chip and epoch
  function void code_step(bit [63:0] step);
    longint pos;
    pos = longint'(code) + longint'(step);
    if (pos < 0) begin
      pos += longint'(code_span());
      epoch -= 1;
      ovl_step(-1);
    end else if (pos >= longint'(code_span())) begin
      pos -= longint'(code_span());
      epoch += 1;
      ovl_step(1);
    end
    code = 64'(pos);
    sync_sc();
  endfunction

  // Advance from sample n to n + 1
  function void advance();
    carr += sext48(carr_rate());
    code += 64'(code_rate());
    if (code >= code_span()) begin
      code -= code_span();
      epoch += 1;
      ovl_step(1);
    end
    if (slaved()) sync_sc();
    else sc += 64'(sc_rate());
  endfunction

  // Code offset of a tap. In double-estimator mode a non-zero spacing from
  // the loop replaces the offsets of taps 1 to 4, keeping their signs.
  function int tap_code_ofs(int tap);
    int configured;
    configured = int'($signed(cfg.taps[tap].code_ofs));
    if (cfg.track != TRACK_DE || spacing == 0 || tap < 1 || tap > 4 || configured == 0)
      return configured;
    return (configured > 0) ? int'(spacing) : -int'(spacing);
  endfunction

  // Replica of one tap at the current state
  function int replica(int tap);
    bit a;
    bit b;
    bit s;
    longint frac;
    int shift_chips;
    int index;
    bit [63:0] sc_tap;
    tap_t entry;
    entry = cfg.taps[tap];

    frac = longint'(code[PHASE_W-1:0]) + (longint'(tap_code_ofs(tap)) <<< (PHASE_W - TAP_OFS_FRAC));
    shift_chips = int'(frac >>> PHASE_W);
    index = int'(code[63:PHASE_W]) + shift_chips;
    index = index % int'(cfg.code_len);
    if (index < 0) index += int'(cfg.code_len);
    a = code_ram.chip(cfg.code_slot, index);

    b = 1'b0;
    if (cfg.ovl_en && cfg.ovl_len != 0)
      b = code_ram.chip(cfg.ovl_slot, (int'(ovl_idx) + int'(cfg.ovl_offset)) % int'(cfg.ovl_len));

    s = 1'b0;
    if (cfg.boc_ratio != 0) begin
      sc_tap = sc + (64'(longint'($signed(entry.sc_ofs))) << (PHASE_W - TAP_OFS_FRAC));
      s = cfg.boc_cos ? (sc_tap[48] ^ sc_tap[47]) : sc_tap[48];
    end
    return (a ^ b ^ s) ? -1 : 1;
  endfunction

  // Add the collected part of a vector to the accumulators
  function void flush_vector();
    longint sum;
    for (int j = 0; j < TAPS; j++) begin
      for (int c = 0; c < 2; c++) begin
        sum = longint'(acc[j][c]) + (longint'(vec_sum[j][c]) <<< (ACC_FRAC - int'(vec_shift)));
        if (sum > 64'sd1073741823) begin
          sum = 64'sd1073741823;
          sat = 1'b1;
        end else if (sum < -64'sd1073741824) begin
          sum = -64'sd1073741824;
          sat = 1'b1;
        end
        acc[j][c] = int'(sum);
        vec_sum[j][c] = 0;
      end
    end
    vec_shift = cfg.shift;
  endfunction

  function void correlate(smp_t smp);
    int lvl_i;
    int lvl_q;
    int wipe_i;
    int wipe_q;
    int trig;
    int r;
    lvl_i = level(smp.i, smp.erased);
    lvl_q = level(smp.q, smp.erased);
    trig = int'(carr[47:43]);
    wipe_i = lvl_i * COS_TABLE[trig] + lvl_q * SIN_TABLE[trig];
    wipe_q = lvl_q * COS_TABLE[trig] - lvl_i * SIN_TABLE[trig];
    for (int j = 0; j < TAPS; j++) begin
      r = replica(j);
      vec_sum[j][0] += wipe_i * r;
      vec_sum[j][1] += wipe_q * r;
    end
  endfunction

  // Context in and out

  function void load_ctx(chan_ctx_t ctx, chan_cfg_t active);
    cfg = active;
    carr = {ctx.carr_cycles, ctx.carr_phase};
    code = {2'b0, ctx.code_chip, ctx.code_phase};
    epoch = ctx.epoch;
    dump_epoch = ctx.dump_epoch;
    ovl_idx = ctx.ovl_idx;
    sc = {ctx.sc_count, ctx.sc_phase};
    carr_rate_cmd = ctx.carr_rate_cmd;
    carr_rate_loop = ctx.carr_rate_loop;
    code_rate_cmd = ctx.code_rate_cmd;
    code_rate_loop = ctx.code_rate_loop;
    sc_rate_cmd = ctx.sc_rate_cmd;
    sc_rate_loop = ctx.sc_rate_loop;
    cfg_ver = ctx.cfg_ver;
    spacing = ctx.spacing;
    sat = ctx.sat;
    host_step = ctx.host_step;
    first = ctx.first;
    for (int j = 0; j < TAPS; j++)
      for (int c = 0; c < 2; c++) acc[j][c] = int'($signed(ctx.acc[j][c]));
  endfunction

  function chan_ctx_t save_ctx();
    chan_ctx_t ctx;
    ctx = '0;
    ctx.carr_cycles = carr[79:48];
    ctx.carr_phase = carr[47:0];
    ctx.carr_rate_cmd = carr_rate_cmd;
    ctx.carr_rate_loop = carr_rate_loop;
    ctx.code_chip = code[61:48];
    ctx.code_phase = code[47:0];
    ctx.code_rate_cmd = code_rate_cmd;
    ctx.code_rate_loop = code_rate_loop;
    ctx.epoch = epoch;
    ctx.dump_epoch = dump_epoch;
    ctx.ovl_idx = ovl_idx;
    ctx.sc_count = sc[63:48];
    ctx.sc_phase = sc[47:0];
    ctx.sc_rate_cmd = sc_rate_cmd;
    ctx.sc_rate_loop = sc_rate_loop;
    ctx.cfg_ver = cfg_ver;
    ctx.spacing = spacing;
    ctx.sat = sat;
    ctx.host_step = host_step;
    ctx.first = first;
    for (int j = 0; j < TAPS; j++)
      for (int c = 0; c < 2; c++) ctx.acc[j][c] = ACC_FULL_W'(acc[j][c]);
    return ctx;
  endfunction

  // State at the START target
  function void start(cmd_t cmd, chan_cfg_t active, bit [1:0] old_ver);
    cfg = active;
    carr = {32'b0, cmd.carr_phase};
    code = cmd.code_phase;
    epoch = 0;
    dump_epoch = 0;
    ovl_idx = 0;
    carr_rate_cmd = cmd.carr_rate;
    code_rate_cmd = cmd.code_rate;
    sc_rate_cmd = cmd.sc_rate;
    carr_rate_loop = 0;
    code_rate_loop = 0;
    sc_rate_loop = 0;
    // The subcarrier starts on the code; the command's own terms only with their enables
    sc = 64'(cfg.boc_ratio) * cmd.code_phase;
    if (cmd.sc_step_en) sc += cmd.sc_phase;
    sc_rate_cmd = PHASE_W'(64'(cfg.boc_ratio) * 64'(cmd.code_rate));
    if (cmd.sc_rate_en) sc_rate_cmd = cmd.sc_rate;
    sync_sc();
    cfg_ver = old_ver + 2'd1;
    spacing = 0;
    sat = 0;
    host_step = 0;
    first = 1;
    foreach (acc[j, c]) acc[j][c] = 0;
  endfunction

  // Loop update at the pass start
  function void apply_update(loop_upd_t upd);
    bit current;
    current = upd.cfg_ver == cfg_ver;
    if (upd.rate_en) begin
      carr_rate_loop = upd.carr_rate_loop;
      code_rate_loop = upd.code_rate_loop;
      // A stale update's subcarrier term gives way to R times its code term in TRACK_DE
      if (current) sc_rate_loop = upd.sc_rate_loop;
      else if (!slaved())
        sc_rate_loop = PHASE_W'(64'(cfg.boc_ratio) * 64'(upd.code_rate_loop));
    end
    // The overlay slip goes first, so that a code step carries into the slipped index
    if (upd.slip && current) ovl_idx = (int'(ovl_idx) + 1 >= int'(cfg.ovl_len)) ? '0 : ovl_idx + 1'b1;
    if (upd.step_en && current) begin
      carr += sext48(upd.carr_step);
      code_step(upd.code_step);
      if (!slaved()) sc += upd.sc_step;
    end
    if (upd.spacing_en && current) spacing = upd.spacing;
  endfunction

  function void hold_vector_loop();
    if (cfg.ctrl == CTRL_VECTOR) begin
      carr_rate_loop = 0;
      code_rate_loop = 0;
      sc_rate_loop = 0;
    end
  endfunction

  // RATE at its target: steps on the reached state, then the new rates
  function void apply_rate(cmd_t cmd);
    if (cmd.carr_step_en) carr += sext48(cmd.carr_phase);
    if (cmd.code_step_en) code_step(cmd.code_phase);
    if (cmd.sc_step_en && !slaved()) sc += cmd.sc_phase;
    carr_rate_cmd = cmd.carr_rate;
    code_rate_cmd = cmd.code_rate;
    if (cmd.sc_rate_en) sc_rate_cmd = cmd.sc_rate;
    // After a hand-over in the same pass the subcarrier command follows the code command
    if (handed_over) sc_rate_cmd = PHASE_W'(64'(handover_ratio) * 64'(cmd.code_rate));
  endfunction

  // Taps and flags of the closing integration
  function dump_t close_dump(bit [SMP_IDX_W-1:0] index, bit [CH_W-1:0] ch, bit short_flag,
                             bit commit_flag);
    dump_t dump;
    dump = '0;
    flush_vector();
    dump.index = index;
    dump.ch = ch;
    dump.flags[DFLAG_SAT] = sat;
    dump.flags[DFLAG_FIRST] = first;
    dump.flags[DFLAG_SHORT] = short_flag;
    dump.flags[DFLAG_COMMIT] = commit_flag;
    dump.flags[DFLAG_HOST_STEP] = host_step;
    dump.cfg_ver = cfg_ver;
    dump.track = cfg.track;
    dump.ctrl = cfg.ctrl;
    dump.loop_cfg = cfg.loop;
    dump.boc_ratio = cfg.boc_ratio;
    dump.code_len = cfg.code_len;
    dump.port = cfg.port;
    dump.code_slot = cfg.code_slot;
    dump.boc_cos = cfg.boc_cos;
    for (int j = 0; j < TAPS; j++) dump.tap_code_ofs[j] = cfg.taps[j].code_ofs;
    dump.ovl_en = cfg.ovl_en;
    dump.ovl_len = cfg.ovl_len;
    dump.ovl_offset = cfg.ovl_offset;
    for (int j = 0; j < TAPS; j++)
      for (int c = 0; c < 2; c++) begin
        dump.taps[j][c] = ACC_W'(acc[j][c] >>> ACC_FRAC);
        acc[j][c] = 0;
      end
    sat = 0;
    host_step = 0;
    first = 0;
    return dump;
  endfunction

  // NCO state of the sample the dump closed at
  function void dump_state(ref dump_t dump);
    dump.epoch = epoch;
    dump.code_chip = code[61:48];
    dump.code_phase = code[47:0];
    dump.carr_cycles = carr[79:48];
    dump.carr_phase = carr[47:0];
    dump.ovl_idx = ovl_idx;
    dump.sc_count = sc[63:48];
    dump.sc_phase = sc[47:0];
    dump.carr_rate = carr_rate();
    dump.code_rate = code_rate();
  endfunction

  // The port, code slot and both lengths of a committed configuration wait
  // for the next pass start, and so does its control mode, like any change
  // of the loop terms. The rest of this pass keeps the old values.
  // On entry to TRACK_DE the subcarrier is handed over from the code with the old ratio: its
  // phase is still the slaved one and both rate terms are R times the code's.
  function void switch_cfg(chan_cfg_t next);
    bit [BOC_W-1:0] ratio;
    bit into_de;
    ratio = cfg.boc_ratio;
    into_de = cfg.track != TRACK_DE && next.track == TRACK_DE;
    next.port = cfg.port;
    next.code_slot = cfg.code_slot;
    next.code_len = cfg.code_len;
    next.ovl_len = cfg.ovl_len;
    next.ctrl = cfg.ctrl;
    cfg = next;
    cfg_ver += 2'd1;
    spacing = 0;
    if (into_de) begin
      sc_rate_cmd = PHASE_W'(64'(ratio) * 64'(code_rate_cmd));
      sc_rate_loop = PHASE_W'(64'(ratio) * 64'(code_rate_loop));
      handed_over = 1;
      handover_ratio = ratio;
    end
    sync_sc();
  endfunction

  // Run one pass. words holds the block's sixteen buffer words. overrun
  // marks a pass in which a read came back stale.
  function void run_pass(input pass_in_t pin, input logic [BUF_WORD_W-1:0] words[16],
                         input bit overrun, output pass_out_t pout, ref dump_t dumps[$]);
    bit [SMP_IDX_W-1:0] base;
    bit [SMP_IDX_W-1:0] n;
    bit is_start;
    bit is_rate;
    bit commit_open;
    bit commit_done;
    bit closes;
    bit switch_now;
    bit epoch_here;
    int closed;
    dump_t dump;
    dump_t pass_dumps[$];
    smp_t smp;
    int word_index;
    int lane;

    pout = '0;
    pout.ch = pin.ch;
    pout.stop = STOP_NONE;
    base = {pin.block, 8'h00};
    is_start = pin.cmd_valid && pin.cmd.op == OP_START;
    is_rate = pin.cmd_valid && pin.cmd.op == OP_RATE;
    commit_open = pin.commit_valid;
    commit_done = 0;
    closed = 0;
    handed_over = 0;

    if (is_start) begin
      start(pin.cmd, pin.cfg, pin.ctx.cfg_ver);
      prev_valid = 0;
    end else begin
      load_ctx(pin.ctx, pin.cfg);
      // The sample before the pass used the stored rates, so a stored
      // code phase below the rate means the epoch count moved on it.
      prev_epoch = epoch - ((code < 64'(code_rate())) ? 1 : 0);
      prev_valid = 1;
      if (pin.upd_valid) apply_update(pin.upd);
      hold_vector_loop();
    end

    // Code rate in use at the pass start
    if (code_rate_invalid()) begin
      pout.stop = STOP_CONFIG;
      pout.ctx = save_ctx();
      return;
    end

    foreach (vec_sum[j, c]) vec_sum[j][c] = 0;
    vec_shift = cfg.shift;

    for (int offset = int'(pin.start_ofs); offset < BLOCK_SAMPLES; offset++) begin
      n = base + SMP_IDX_W'(offset);
      if (offset % VEC_SAMPLES == 0) vec_shift = cfg.shift;

      if (is_rate && n == pin.cmd.target) begin
        apply_rate(pin.cmd);
        if (code_rate_invalid()) begin
          pout.stop = STOP_CONFIG;
          break;
        end
      end

      epoch_here = prev_valid && $signed(epoch - prev_epoch) > 0;
      closes = $signed(epoch - dump_epoch) >= $signed({22'b0, cfg.int_epochs});
      switch_now = 0;
      if (commit_open && !commit_done && n >= pin.commit_tic) begin
        if (!pin.cfg_new.align_en) switch_now = closes;
        else switch_now = epoch_here && ovl_idx == pin.cfg_new.align_res;
      end

      if (closes || switch_now) begin
        // Valid rates and code lengths leave room for one close per pass
        closed++;
        if (closed > 1) $fatal(1, "channel %0d closes a second integration in one pass", pin.ch);
        dump = close_dump(n, pin.ch, switch_now && !closes, switch_now);
        dump_epoch = epoch;
        if (switch_now) begin
          switch_cfg(pin.cfg_new);
          commit_done = 1;
          vec_shift = cfg.shift;
        end
        dump_state(dump);
        pass_dumps.push_back(dump);
      end

      // A RATE step belongs to the integration that its target sample opens or continues
      if (is_rate && n == pin.cmd.target && (pin.cmd.code_step_en || pin.cmd.sc_step_en)) begin
        host_step = 1;
      end

      word_index = offset / WORD_SAMPLES;
      lane = offset % WORD_SAMPLES;
      smp = words[word_index][lane*SMP_W+:SMP_W];
      correlate(smp);

      prev_epoch = epoch;
      prev_valid = 1;
      advance();
      if (offset % VEC_SAMPLES == VEC_SAMPLES - 1) flush_vector();
    end

    // A stopped pass gives no dump
    if (overrun && pout.stop == STOP_NONE) pout.stop = STOP_OVERRUN;
    if (pout.stop != STOP_NONE) begin
      discarded_dumps += pass_dumps.size();
      pass_dumps.delete();
    end
    pout.dumped = pass_dumps.size() != 0;
    pout.commit_applied = commit_done;
    pout.cmd_applied = pin.cmd_valid;
    pout.ctx = save_ctx();
    foreach (pass_dumps[i]) dumps.push_back(pass_dumps[i]);
  endfunction
endclass
