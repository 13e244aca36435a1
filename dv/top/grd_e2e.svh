// End-to-end run of all channels with dumps checked record by record, included by the e2e tests

localparam bit [31:0] RING_BASE = 32'h8000_0000;
localparam int        RING_LOG2 = 17;
localparam real       PPM = 23.0;

grd_frontend_model fe;
grd_code_image     image;
grd_cmd_model      cmds;
grd_loop_model     loop_model;
grd_chan_runner    runners[NC];
grd_tb_cfg_t       cfgs[NC];
grd_dump_rec       got[NC][$];
longint unsigned   anchor_edge[NP];
longint unsigned   anchor_w[NP];
grd_ring_model     dump_ring;
int unsigned       ring_records = 0;
// Per channel: index before which every dump of an ended run must have been recorded
longint unsigned   run_settle[NC][$];
longint unsigned   fed_edge[NP];
// Write index and time base at each down of a port that the ordered feed saw
longint unsigned   down_w[NP][$];
longint unsigned   down_t[NP][$];
real               sat_rho[8];
grd_sat            sats[8];

// Host side of the dump ring
task automatic ring_consume();
  bit [31:0] wptr;
  grd_beat_t beats[DUMP_BEATS];
  grd_dump_rec rec;
  rd(ring_reg(RING_DUMP, REG_RING_WPTR), wptr);
  while (dump_ring.rptr != 64'(wptr)) begin
    for (int b = 0; b < DUMP_BEATS; b++) begin
      bit [31:0] addr;
      addr = (dump_ring.addr_of(dump_ring.rptr) + 32'(16 * b)) >> 4;
      beats[b] = mem_data.exists(addr) ? mem_data[addr] : '0;
    end
    rec = new();
    rec.unpack(beats);
    if (rec.ch >= NC) fail($sformatf("dump record for channel %0d", rec.ch));
    else got[rec.ch].push_back(rec);
    ring_records++;
    dump_ring.rptr = dump_ring.next(dump_ring.rptr);
  end
  wr(ring_reg(RING_DUMP, REG_RING_RPTR), 32'(dump_ring.rptr));
endtask

task automatic setup_ring(int unsigned size_log2 = RING_LOG2, int unsigned thresh = 0);
  dump_ring = new(RING_DUMP, 16 * DUMP_BEATS);
  dump_ring.base = RING_BASE;
  dump_ring.size_log2 = size_log2;
  dump_ring.thresh = thresh;
  wr(ring_reg(RING_DUMP, REG_RING_CTRL), 32'(size_log2) << 8);
  wr(ring_reg(RING_DUMP, REG_RING_BASE), RING_BASE);
  wr(ring_reg(RING_DUMP, REG_RING_THRESH), thresh);
  wr(ring_reg(RING_DUMP, REG_RING_CTRL), (32'(size_log2) << 8) | 32'h2);
  wr(ring_reg(RING_DUMP, REG_RING_CTRL), (32'(size_log2) << 8) | 32'h1);
endtask

// Satellites, codes and the channel plan
task automatic setup_signal(bit all_on_port0);
  int lens[8] = '{256, 300, 511, 700, 1023, 400, 600, 1000};
  bit ovl[];
  for (int s = 0; s < 8; s++) begin
    int unsigned port;
    port = all_on_port0 ? 0 : s % 2;
    sats[s] = gen.add_sat(port, s, lens[s], 1.5, -3000.0 + 900.0 * s, (s == 1 || s == 5) ? 2 : 0,
                          s == 5);
    sat_rho[s] = 0.1 + 0.04 * s + 0.01 * test_rng.uniform();
    sats[s].chip_rate = sat_rho[s] * GRD_FS_NOMINAL * (1.0 + PPM * 1.0e-6);
    if (s == 2) sats[s].random_data(gen.rng, 2, 64);
    if (s == 3) begin
      sats[s].mp_amp = 0.5;
      sats[s].mp_delay_chips = 0.35;
      sats[s].mp_phase = 1.1;
    end
    load_code(s, sats[s].code, image);
  end
  ovl = new[20];
  foreach (ovl[k]) ovl[k] = test_rng.chance(50);
  load_code(20, ovl, image);
  gen.cw_amp[1] = 2.0;
  gen.cw_freq[1] = 1.3e6;
  gen.noise_sigma[0] = 3.5;
  gen.noise_sigma[1] = 3.5;
  for (int p = 0; p < NP; p++) smp_period[p] = SMP_PERIOD / (1.0 + PPM * 1.0e-6);
endtask

function automatic grd_tb_cfg_t channel_cfg(int ch, bit all_on_port0);
  grd_tb_cfg_t c;
  int s;
  s = ch % 8;
  c = default_cfg(all_on_port0 ? 0 : s % 2, s, sats[s].len);
  c.boc_ratio = sats[s].boc_ratio;
  c.boc_cos = sats[s].boc_cos;
  c.track = (c.boc_ratio != 0) ? test_rng.range(0, 2) : 0;
  c.ctrl = test_rng.range(0, 2);
  c.shift = test_rng.range(0, 7);
  c.int_epochs = test_rng.range(1, 3);
  // Taps around the prompt on most channels, anywhere in the offset range on some
  for (int j = 0; j < TAPS; j++) begin
    c.code_ofs[j] = (ch % 6 == 5) ? test_rng.range(-2048, 2047) : (j - 3) * test_rng.range(16, 96);
    c.sc_ofs[j] = (c.track == TRACK_DE) ? test_rng.range(-300, 300) : 0;
  end
  if (s == 2) begin
    c.ovl_en = 1;
    c.ovl_slot = 20;
    c.ovl_len = 20;
    c.ovl_offset = test_rng.range(0, 19);
  end
  return c;
endfunction

// Code phase and carrier of a satellite at a port's sample index (anchored)
function automatic bit [63:0] code_phase_at(int s, int p, longint unsigned index, real offset_chips);
  real t;
  real phase;
  longint chip;
  real frac;
  t = (smp_log[p][anchor_edge[p]].t + real'(longint'(index - anchor_w[p])) * smp_period[p]) * 1.0e-9;
  phase = sats[s].code_phase0 + sats[s].chip_rate * t + offset_chips;
  phase = phase - real'(sats[s].len) * $floor(phase / real'(sats[s].len));
  chip = longint'($floor(phase));
  if (chip >= sats[s].len) chip = 0;
  frac = phase - real'(chip);
  return {16'(chip), 48'(longint'(frac * 281474976710656.0))};
endfunction

function automatic bit [47:0] rate_word(real per_sample);
  return 48'(longint'(per_sample * 281474976710656.0));
endfunction

// Issue a command, compare the verdict with the model, and keep it for the run model
task automatic send(grd_cmd_words_t words, string what, bit expect_ok = 1);
  longint unsigned w[];
  bit port_up[];
  cmd_reject_e expected;
  bit [1:0] resp;
  int ch;
  longint unsigned now;
  ch = words[0][14:8];
  read_tb_now(now);
  w = new[NP];
  port_up = new[NP];
  foreach (w[p]) begin
    w[p] = now;
    port_up[p] = 1;
  end
  expected = cmds.check(words, w, port_up);
  issue_cmd(words, resp);
  cmds.apply(words, expected);
  check(expected == REJ_NONE || !expect_ok, $sformatf("testbench: %s would be rejected (%s)", what, expected.name()));
  check(resp == ((expected == REJ_NONE) ? AXI_RESP_OKAY : AXI_RESP_SLVERR),
        $sformatf("%s: answered %0d, expected %s", what, resp, expected.name()));
  if (expected == REJ_NONE && words[0][3:0] != OP_STOP && ch < NC) begin
    runners[ch].add_cmd(words, to_chan_cfg(cfgs[ch]));
  end
endtask

function automatic grd_cmd_words_t start_words(int ch, longint unsigned target, real offset_chips);
  int s;
  bit [63:0] code;
  bit [47:0] code_rate;
  bit [47:0] carr_rate;
  s = ch % 8;
  code = code_phase_at(s, cfgs[ch].port, target, offset_chips);
  code_rate = rate_word(sat_rho[s]);
  carr_rate = 48'(longint'(sats[s].carr_freq / (GRD_FS_NOMINAL * (1.0 + PPM * 1.0e-6)) * 281474976710656.0));
  return make_cmd(OP_START, ch, target, carr_rate, code_rate, 48'(code_rate * cfgs[ch].boc_ratio),
                  48'(test_rng.next64()), code, {16'(cfgs[ch].boc_ratio * code[63:48]), 48'h0});
endfunction

// Independent invariants on one channel's records, from the accepted commands and the records
// themselves: records come in index order, and every reported carrier and code phase equals the
// START phase plus the rate in use times the samples since then, plus every step on the way. The
// rate in use is the command term plus the loop term. A loop term comes from the rates a record
// carries and starts at the pass after that record, which is why a run with a record missing
// from the ring can only be checked where the loop rates are zero.
task automatic check_invariants(int ch);
  for (int k = 0; k < got[ch].size(); k++) begin
    grd_dump_rec rec;
    int start;
    bit [79:0] carr;
    bit [127:0] code;
    bit [127:0] span;
    bit [47:0] carr_cmd;
    bit [47:0] code_cmd;
    bit [47:0] carr_loop;
    bit [47:0] code_loop;
    bit [47:0] carr_rate;
    bit [47:0] code_rate;
    longint unsigned at;
    bit [127:0] epoch_expected;
    bit [127:0] remainder;
    int next_rate;
    int next_rec;
    longint unsigned run_start;
    rec = got[ch][k];
    if (k > 0 && rec.index <= got[ch][k-1].index)
      fail($sformatf("channel %0d: record index %0d after %0d", ch, rec.index, got[ch][k-1].index));
    start = -1;
    foreach (runners[ch].cmds[m])
      if (runners[ch].cmds[m].cmd.op == OP_START && runners[ch].cmds[m].cmd.target <= rec.index) start = m;
    if (start < 0) continue;
    run_start = runners[ch].cmds[start].cmd.target;
    carr = {32'h0, runners[ch].cmds[start].cmd.carr_phase};
    code = 128'(runners[ch].cmds[start].cmd.code_phase);
    carr_cmd = runners[ch].cmds[start].cmd.carr_rate;
    code_cmd = runners[ch].cmds[start].cmd.code_rate;
    carr_loop = 0;
    code_loop = 0;
    at = run_start;
    next_rate = start + 1;
    next_rec = 0;
    while (next_rec < k && got[ch][next_rec].index < run_start) next_rec++;

    // Pass starts after earlier records and RATE targets, in sample order
    forever begin
      longint unsigned t_rate;
      longint unsigned t_pass;
      longint unsigned t;
      bit is_pass;
      while (next_rate < runners[ch].cmds.size() && runners[ch].cmds[next_rate].cmd.op != OP_RATE) next_rate++;
      t_rate = (next_rate < runners[ch].cmds.size() && runners[ch].cmds[next_rate].cmd.target <= rec.index) ?
          runners[ch].cmds[next_rate].cmd.target : 64'hFFFF_FFFF_FFFF_FFFF;
      t_pass = (next_rec < k) ? 256 * ((got[ch][next_rec].index >> 8) + 1) : 64'hFFFF_FFFF_FFFF_FFFF;
      if (t_rate == 64'hFFFF_FFFF_FFFF_FFFF && t_pass == 64'hFFFF_FFFF_FFFF_FFFF) break;
      is_pass = t_pass <= t_rate;
      t = is_pass ? t_pass : t_rate;
      carr_rate = carr_cmd + carr_loop;
      code_rate = code_cmd + code_loop;
      carr += {{32{carr_rate[47]}}, carr_rate} * 80'(t - at);
      code += 128'(code_rate) * 128'(t - at);
      at = t;
      if (is_pass) begin
        grd_dump_rec done;
        grd_dump_rec after;
        done = got[ch][next_rec];
        after = got[ch][next_rec+1];
        // Vector control holds the loop terms at zero; an update of an old version loses its step
        if (after.ctrl == CTRL_VECTOR || done.loop.vector) begin
          carr_loop = 0;
          code_loop = 0;
        end else begin
          carr_loop = done.loop.carr_rate_loop;
          code_loop = done.loop.code_rate_loop;
        end
        if (!done.flags[DFLAG_COMMIT]) code += {{64{done.loop.code_step[63]}}, done.loop.code_step};
        next_rec++;
      end else begin
        cmd_t c;
        c = runners[ch].cmds[next_rate].cmd;
        if (c.carr_step_en) carr += {{32{c.carr_phase[47]}}, c.carr_phase};
        if (c.code_step_en) code += {{64{c.code_phase[63]}}, c.code_phase};
        carr_cmd = c.carr_rate;
        code_cmd = c.code_rate;
        next_rate++;
      end
    end
    carr_rate = carr_cmd + carr_loop;
    code_rate = code_cmd + code_loop;
    carr += {{32{carr_rate[47]}}, carr_rate} * 80'(rec.index - at);
    code += 128'(code_rate) * 128'(rec.index - at);
    span = 128'(cfgs[ch].len) << 48;
    epoch_expected = code / span;
    remainder = code % span;
    check(carr == {rec.carr_cycles, rec.carr_phase},
          $sformatf("channel %0d: carrier phase at %0d is %h, start plus increments give %h", ch, rec.index,
                    {rec.carr_cycles, rec.carr_phase}, carr));
    check(32'(epoch_expected) == rec.epoch && 62'(remainder) == rec.code_phase,
          $sformatf("channel %0d: code phase at %0d is epoch %0d, %h; start plus increments give epoch %0d, %h",
                    ch, rec.index, rec.epoch, rec.code_phase, 32'(epoch_expected), 62'(remainder)));
    check(rec.carr_rate == carr_rate && rec.code_rate == code_rate,
          $sformatf("channel %0d: rates at %0d are %h, %h; commands and loop terms give %h, %h", ch, rec.index,
                    rec.carr_rate, rec.code_rate, carr_rate, code_rate));
  end
endtask

// Records against the run model, run by run. A run holds the dumps from its START target up to
// the next START's target. A run ended by a STOP, a port going down or an overrun must hold every
// dump before its settle index, the last run every dump before settled_index, and no run may
// hold a record that the model does not have.
task automatic compare_channel(int ch, longint unsigned settled_index);
  longint unsigned starts[$];
  foreach (runners[ch].cmds[k]) if (runners[ch].cmds[k].cmd.op == OP_START) starts.push_back(runners[ch].cmds[k].cmd.target);
  starts.push_back(64'hFFFF_FFFF_FFFF_FFFF);
  for (int k = 0; k < got[ch].size(); k++)
    if (starts.size() == 1 || got[ch][k].index < starts[0])
      fail($sformatf("channel %0d: record at %0d before its first START", ch, got[ch][k].index));
  for (int r = 0; r + 1 < starts.size(); r++) begin
    longint unsigned settle;
    int model_run[$];
    int got_run[$];
    settle = (r < run_settle[ch].size()) ? run_settle[ch][r] : settled_index;
    for (int k = 0; k < runners[ch].dumps.size(); k++)
      if (runners[ch].dumps[k].index >= starts[r] && runners[ch].dumps[k].index < starts[r+1]) model_run.push_back(k);
    for (int k = 0; k < got[ch].size(); k++)
      if (got[ch][k].index >= starts[r] && got[ch][k].index < starts[r+1]) got_run.push_back(k);
    begin
      int required;
      required = 0;
      foreach (model_run[k]) if (runners[ch].dumps[model_run[k]].index < settle) required++;
      check(got_run.size() >= required, $sformatf("channel %0d run %0d: %0d records, the model has %0d dumps before %0d",
                                                  ch, r, got_run.size(), required, settle));
      check(got_run.size() <= model_run.size(), $sformatf("channel %0d run %0d: %0d records, the model only %0d",
                                                          ch, r, got_run.size(), model_run.size()));
    end
    for (int k = 0; k < got_run.size() && k < model_run.size(); k++) begin
      grd_dump_rec expected;
      string difference;
      expected = new();
      expected.from_rec(runners[ch].record(model_run[k]));
      difference = got[ch][got_run[k]].diff(expected);
      if (difference != "") begin
        fail($sformatf("channel %0d run %0d record %0d (got/expected):%s", ch, r, k, difference));
        break;
      end
    end
  end
endtask

// Feed port p's model up to (not including) edge last
task automatic feed_upto(int p, longint unsigned last);
  if (last > fed_edge[p]) feed_port(fe.ports[p], p, fed_edge[p], last);
  if (last > fed_edge[p]) fed_edge[p] = last;
endtask

// Port models fed with every port's edges in time order, so that the drift rule sees T as the
// design does. Only edges before every running port's next edge are taken, because a later edge
// of another port may still come between them. An edge in a sample reset takes its port down.
function automatic void feed_in_order();
  forever begin
    int   next;
    real  next_t;
    real  bound;
    bit   bounded;
    bit [7:0] downs;
    grd_edge_t entry;
    bounded = 0;
    bound = 0.0;
    for (int p = 0; p < NP; p++)
      if (smp_run[p] && (!bounded || smp_next_due[p] < bound)) begin
        bound = smp_next_due[p];
        bounded = 1;
      end
    next = -1;
    next_t = 0.0;
    for (int p = 0; p < NP; p++)
      if (fed_edge[p] < smp_edges[p] && (!bounded || smp_log[p][fed_edge[p]].t < bound) &&
          (next < 0 || smp_log[p][fed_edge[p]].t < next_t)) begin
        next = p;
        next_t = smp_log[p][fed_edge[p]].t;
      end
    if (next < 0) return;

    entry = smp_log[next][fed_edge[next]];
    fed_edge[next]++;
    if (entry.in_reset) begin
      if (fe.ports[next].up) begin
        down_w[next].push_back(fe.ports[next].w);
        down_t[next].push_back(fe.time_now());
      end
      fe.ports[next].go_down();
      continue;
    end
    downs = fe.deliver(next, entry.i, entry.q);
    for (int p = 0; p < NP; p++)
      if (downs[p]) begin
        down_w[p].push_back(fe.ports[p].w);
        down_t[p].push_back(fe.time_now());
        $display("model: port %0d down on drift at W %0d, T %0d", p, fe.ports[p].w, fe.time_now());
      end
  end
endfunction

// While held: the ordered feed has taken every edge, and the port registers and write indexes
// agree with the model. A port that drifted can be one sample off at its down and its up.
task automatic check_port_model(bit [31:0] tb_ctrl, string what);
  longint unsigned w[NP];
  bit [31:0] value;
  feed_in_order();
  for (int p = 0; p < NP; p++) begin
    rd(port_reg(p, REG_PORT_STATUS), value);
    check(value[3:0] == fe.ports[p].status_word(),
          $sformatf("%s: port %0d PORT_STATUS 0x%h, the model has 0x%h", what, p, value, fe.ports[p].status_word()));
    rd_expect(port_reg(p, REG_DOWN_COUNT), fe.ports[p].down_count, $sformatf("%s: port %0d DOWN_COUNT", what, p),
              32'hFFFF);
  end
  read_write_indexes(tb_ctrl, w);
  for (int p = 0; p < NP; p++) begin
    longint slip;
    if (!fe.ports[p].up) continue;
    slip = longint'(w[p] - fe.ports[p].w);
    check(fe.ports[p].down_count == 0 ? slip == 0 : slip >= -2 && slip <= 2,
          $sformatf("%s: port %0d W %0d, the model has %0d", what, p, w[p], fe.ports[p].w));
    if (slip != 0 && slip >= -2 && slip <= 2) begin
      note($sformatf("%s: port %0d came up %0d samples off the model's index %0d", what, p, slip,
                     fe.ports[p].up_index[$]));
      fe.ports[p].shift_period(slip);
    end
  end
endtask

// Channels on ports that went down: each run ends at the first down after its START target,
// after the last block that both the port and the time base had completed. Records before that
// block must be in the ring.
task automatic run_models_in_order(output longint unsigned w_end[NP]);
  feed_in_order();
  for (int p = 0; p < NP; p++) w_end[p] = fe.ports[p].w;
  for (int ch = 0; ch < NC; ch++) begin
    int p;
    longint unsigned starts[$];
    if (runners[ch].cmds.size() == 0) continue;
    p = cfgs[ch].port;
    foreach (runners[ch].cmds[k]) if (runners[ch].cmds[k].cmd.op == OP_START) starts.push_back(runners[ch].cmds[k].cmd.target);
    starts.push_back(64'hFFFF_FFFF_FFFF_FFFF);
    for (int r = 0; r + 1 < starts.size(); r++) begin
      bit ended;
      ended = 0;
      for (int d = 0; d < down_w[p].size(); d++) begin
        longint unsigned reached;
        reached = (down_t[p][d] < down_w[p][d]) ? down_t[p][d] : down_w[p][d];
        if (!ended && reached > starts[r] && reached < starts[r+1]) begin
          longint unsigned last;
          last = (reached >> 8) - 1;
          run_settle[ch].push_back(256 * last);
          ended = 1;
          // A runner already run past the down stopped where the port's samples ended
          if (runners[ch].begun && runners[ch].next_block > last) continue;
          runners[ch].stop_valid = 1;
          runners[ch].stop_block = last;
          runners[ch].run(fe.ports, last);
          runners[ch].running = 0;
          runners[ch].upd_pending = 0;
        end
      end
      if (!ended && r + 2 < starts.size()) run_settle[ch].push_back(starts[r+1] & ~64'hFF);
    end
    runners[ch].run(fe.ports, (w_end[p] >> 8) - 1);
  end
endtask

// Feed the port models with every sample written since the anchor and run the channels
task automatic run_models(output longint unsigned w_end[NP]);
  for (int p = 0; p < NP; p++) begin
    feed_upto(p, smp_edges[p]);
    w_end[p] = fe.ports[p].w;
  end
  for (int ch = 0; ch < NC; ch++) begin
    if (runners[ch].cmds.size() == 0) continue;
    runners[ch].run(fe.ports, (w_end[cfgs[ch].port] >> 8) - 1);
  end
endtask

task automatic anchor_ports(bit [31:0] port_ctrl[NP] = '{default: 0}, bit [31:0] blank_thr[NP] = '{default: 0});
  longint unsigned w[NP];
  smp_pause();
  for (int p = 0; p < NP; p++) begin
    wr(port_reg(p, REG_BLANK_THR), blank_thr[p]);
    wr(port_reg(p, REG_PORT_CTRL), port_ctrl[p]);
    fe.ports[p].set_port_ctrl(port_ctrl[p]);
    fe.ports[p].blank_thr = blank_thr[p];
  end
  read_write_indexes(32'h0, w);
  check_aligned(0, w[0], 1, w[1], "anchor");
  for (int p = 0; p < NP; p++) begin
    anchor_edge[p] = smp_edges[p];
    anchor_w[p] = w[p];
    fe.ports[p].come_up(w[p]);
    fed_edge[p] = smp_edges[p];
  end
  smp_resume();
endtask

// A port came back: its samples before the reset are in the model, those from here on follow
task automatic reanchor_port(int p, longint unsigned reset_edge);
  longint unsigned w[NP];
  feed_upto(p, reset_edge);
  fe.ports[p].go_down();
  smp_pause();
  read_write_indexes(32'h0, w);
  check_aligned(0, w[0], 1, w[1], $sformatf("port %0d back", p));
  anchor_edge[p] = smp_edges[p];
  anchor_w[p] = w[p];
  fe.ports[p].come_up(w[p]);
  fed_edge[p] = smp_edges[p];
  smp_resume();
endtask

// Fresh models after a core reset; codes and the signal stay
task automatic models_after_core_reset();
  fe = new(NP);
  cmds = new(NC);
  loop_model = new(NC);
  grd_chan_runner::shared_loop = loop_model;
  for (int ch = 0; ch < NC; ch++) begin
    runners[ch] = new(ch, image);
    got[ch].delete();
    run_settle[ch].delete();
    cmds.shadow[ch] = to_shadow(cfgs[ch]);
  end
endtask

// Loop profile k through the registers, mirrored in the loop model
task automatic write_profile(int k, bit [31:0] words[LOOP_PROFILE_WORDS]);
  for (int w = 0; w < LOOP_PROFILE_WORDS; w++) begin
    wr(REG_LOOP_PROFILE + 16'(k * 'h40 + 4 * w), words[w]);
    loop_model.reg_write(12'((REG_LOOP_PROFILE >> 2) + 16'(k * LOOP_PROFILE_WORDS + w)), words[w]);
  end
endtask

task automatic e2e_init(bit all_on_port0);
  fe = new(NP);
  image = new();
  cmds = new(NC);
  loop_model = new(NC);
  grd_chan_runner::shared_loop = loop_model;
  for (int ch = 0; ch < NC; ch++) runners[ch] = new(ch, image);
  bring_up();
  for (int p = 0; p < NP; p++) wait_port_up(p);
  setup_signal(all_on_port0);
  setup_ring();
  for (int ch = 0; ch < NC; ch++) begin
    cfgs[ch] = channel_cfg(ch, all_on_port0);
    write_shadow(ch, cfgs[ch]);
    cmds.shadow[ch] = to_shadow(cfgs[ch]);
  end
endtask
