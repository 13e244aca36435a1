// Closed-loop runs on the small build: satellites, profiles and lock checks, included after
// grd_e2e.svh

`include "grd_loop_design.svh"

// One generated satellite and the channel that tracks it
typedef struct {
  int unsigned port;
  int unsigned slot;
  int unsigned len;
  int unsigned boc_ratio;
  bit          boc_cos;
  // Chips per sample without Doppler, Doppler at time 0 (Hz) and its rate (Hz/s)
  real         rho;
  real         doppler;
  real         doppler_dot;
  int unsigned data_epochs;
} loop_sat_t;

// Code Doppler of every satellite is tied to its carrier Doppler by one ratio, so that carrier
// aiding can be exact: 41,943 / 2^24 chips per carrier cycle (AID_CODE 41,943, AID_SHIFT 8)
localparam int LOOP_AID_CODE = 41943;
localparam int LOOP_AID_SHIFT = 8;
localparam real LOOP_AID_RATIO = 41943.0 / 16777216.0;
localparam real TWO_48 = 281474976710656.0;

loop_sat_t lsat[4];
grd_sat lgen[4];
int chan_sat[NC];
bit loop_used[NC];
real chan_samples[NC];

function automatic real sample_rate();
  return 1.0e9 / smp_period[0];
endfunction

// Satellite s at its port: generator, code in its slot
task automatic add_loop_sat(int s, loop_sat_t ls, real amp);
  grd_sat sat;
  lsat[s] = ls;
  sat = gen.add_sat(ls.port, ls.slot, ls.len, amp, ls.doppler, ls.boc_ratio, ls.boc_cos);
  sat.chip_rate = ls.rho * sample_rate();
  sat.carr_dot = ls.doppler_dot;
  sat.code_per_cycle = LOOP_AID_RATIO;
  if (ls.data_epochs != 0) sat.random_data(gen.rng, ls.data_epochs, 64);
  lgen[s] = sat;
  load_code(ls.slot, sat.code, image);
endtask

// Anchor the ports, then wait for each port's anchor edge, whose time maps indexes to signal time
task automatic anchor_loop_ports();
  anchor_ports();
  for (int p = 0; p < NP; p++) wait (smp_edges[p] > anchor_edge[p]);
endtask

// Signal time (s) of a port's sample index
function automatic real index_time(int p, longint unsigned index);
  return (smp_log[p][anchor_edge[p]].t + real'(longint'(index - anchor_w[p])) * smp_period[p]) * 1.0e-9;
endfunction

// True code phase in chips (unwrapped) and carrier phase in cycles at a sample index
function automatic real true_code(int s, longint unsigned index);
  real t;
  t = index_time(lsat[s].port, index);
  return lgen[s].code_phase0 + lgen[s].chip_rate * t + lgen[s].code_per_cycle * lgen[s].doppler_cycles(
      t
  );
endfunction

function automatic real true_carrier(int s, longint unsigned index);
  return lgen[s].carr_phase0 + lgen[s].doppler_cycles(index_time(lsat[s].port, index));
endfunction

// True carrier rate in cycles per sample at an index
function automatic real true_carr_rate(int s, longint unsigned index);
  return (lgen[s].carr_freq + lgen[s].carr_dot * index_time(lsat[s].port, index)) *
      smp_period[lsat[s].port] * 1.0e-9;
endfunction

// Phase differences folded to the nearest period
function automatic real wrap(real x, real period);
  return x - period * $floor(x / period + 0.5);
endfunction

function automatic real signed48(bit [47:0] value);
  return real'(longint'({{16{value[47]}}, value}));
endfunction

// Channel configuration for a loop channel. Conventional and bump-jumping modes track the whole
// BOC replica, so every tap moves its subcarrier with its code (SC_OFS = R CODE_OFS); the very
// early and very late taps sit one sub-chip out. The double estimator places code early and late
// at +-early_ofs with the subcarrier on the prompt, and subcarrier early and late at +-sc_ofs
// sub-chip with the code on the prompt.
function automatic grd_tb_cfg_t loop_cfg(int ch, int s, int unsigned track, int unsigned ctrl,
                                         int early_ofs, int sc_ofs, bit [31:0] loop0);
  grd_tb_cfg_t c;
  int r;
  c = default_cfg(lsat[s].port, lsat[s].slot, lsat[s].len);
  r = int'(lsat[s].boc_ratio);
  c.boc_ratio = lsat[s].boc_ratio;
  c.boc_cos = lsat[s].boc_cos;
  c.track = track;
  c.ctrl = ctrl;
  c.shift = 0;
  c.int_epochs = 1;
  foreach (c.code_ofs[j]) c.code_ofs[j] = 0;
  c.code_ofs[1] = early_ofs;
  c.code_ofs[2] = -early_ofs;
  if (track == TRACK_BJ) begin
    c.code_ofs[3] = 256 / r;
    c.code_ofs[4] = -256 / r;
  end
  // Taps 5 to 7 are only reported: half a chip either side and one chip late
  c.code_ofs[5] = 128;
  c.code_ofs[6] = -128;
  c.code_ofs[7] = -256;
  foreach (c.sc_ofs[j]) c.sc_ofs[j] = (track == TRACK_DE) ? 0 : r * c.code_ofs[j];
  if (track == TRACK_DE) begin
    c.sc_ofs[3] = sc_ofs;
    c.sc_ofs[4] = -sc_ofs;
  end
  foreach (c.sc_ofs[j]) begin
    if (c.sc_ofs[j] > 2047) c.sc_ofs[j] = 2047;
    if (c.sc_ofs[j] < -2048) c.sc_ofs[j] = -2048;
  end
  c.loop[0] = loop0;
  c.loop[1] = 32'(LOOP_AID_CODE) | (32'(LOOP_AID_SHIFT) << 16);
  c.loop[2] = 32'h0000_0000;
  c.loop[3] = 32'h0000_0000;
  return c;
endfunction

function automatic bit [31:0] loop_word0(int profile, bit fll_pullin, bit norm, bit four_point,
                                         bit adapt, bit order3, bit order2, bit de_corr);
  return 32'(profile) | (32'(fll_pullin) << 3) | (32'(norm) << 4) | (32'(four_point) << 5) |
         (32'(adapt) << 6) | (32'(order3) << 7) | (32'(order2) << 8) | (32'(de_corr) << 9);
endfunction

// Bring-up without the e2e satellites: models, ports, ring, and every channel's shadow
task automatic loop_init();
  fe = new(NP);
  image = new();
  cmds = new(NC);
  loop_model = new(NC);
  grd_chan_runner::shared_loop = loop_model;
  for (int ch = 0; ch < NC; ch++) begin
    runners[ch]   = new(ch, image);
    loop_used[ch] = 0;
  end
  bring_up();
  for (int p = 0; p < NP; p++) wait_port_up(p);
  setup_ring();
  for (int p = 0; p < NP; p++) begin
    smp_period[p] = SMP_PERIOD / (1.0 + PPM * 1.0e-6);
    gen.noise_sigma[p] = 2.0;
  end
endtask

// Channel ch on satellite s with its configuration and profile
task automatic setup_loop_channel(int ch, int s, grd_tb_cfg_t c, loop_design_t d);
  bit [31:0] words[LOOP_PROFILE_WORDS];
  chan_sat[ch] = s;
  loop_used[ch] = 1;
  chan_samples[ch] = real'(lsat[s].len) / lsat[s].rho;
  cfgs[ch] = c;
  write_shadow(ch, c);
  cmds.shadow[ch] = to_shadow(c);
  design_profile(d, chan_samples[ch], sample_rate(), words);
  write_profile(int'(c.loop[0][2:0]), words);
endtask

// START with a carrier offset (Hz) and a code offset (chips); the commanded code rate follows
// the commanded carrier through the aiding ratio. The engine starts the subcarrier on the code,
// and a non-zero sc_off (sub-chips) is sent as a subcarrier step with SC_STEP_EN.
function automatic grd_cmd_words_t loop_start(int ch, longint unsigned target, real carr_off,
                                              real code_off, real sc_off);
  int s;
  real f_cmd;
  real code;
  real frac;
  longint chip;
  bit [63:0] code_word;
  bit [63:0] sc_word;
  bit [47:0] code_rate;
  bit [47:0] carr_rate;
  s = chan_sat[ch];
  f_cmd = lgen[s].carr_freq + lgen[s].carr_dot * index_time(lsat[s].port, target) + carr_off;
  carr_rate = 48'(longint'(f_cmd * smp_period[lsat[s].port] * 1.0e-9 * TWO_48));
  code_rate = 48'(longint'((lsat[s].rho + LOOP_AID_RATIO * f_cmd * smp_period[lsat[s].port] * 1.0e-9) * TWO_48));
  code = true_code(s, target) + code_off;
  code = code - real'(lsat[s].len) * $floor(code / real'(lsat[s].len));
  chip = longint'($floor(code));
  if (chip >= lsat[s].len) chip = 0;
  frac = code - real'(chip);
  code_word = {16'(chip), 48'(longint'(frac * TWO_48))};
  sc_word = 64'(longint'(sc_off * TWO_48));
  return make_cmd(
      OP_START,
      ch,
      target,
      carr_rate,
      code_rate,
      48'(code_rate * lsat[s].boc_ratio),
      48'(test_rng.next64()),
      code_word,
      sc_word,
      (sc_off != 0.0) ? 4'b0100 : 4'b0000
  );
endfunction

// Errors of one record against the generated signal: carrier phase (cycles, modulo half a
// cycle for the Costas loop), code phase (chips) and carrier rate in use (cycles per sample)
function automatic void record_errors(int ch, grd_dump_rec r, output real carr_err,
                                      output real code_err, output real rate_err);
  int  s;
  real nco_carr;
  real nco_code;
  s = chan_sat[ch];
  nco_carr = real'(r.carr_phase) / TWO_48;
  carr_err = wrap(true_carrier(s, r.index) - nco_carr, 0.5);
  nco_code = real'(r.code_phase[61:48]) + real'(r.code_phase[47:0]) / TWO_48;
  code_err = wrap(true_code(s, r.index) - nco_code, real'(lsat[s].len));
  rate_err = signed48(r.carr_rate) / TWO_48 - true_carr_rate(s, r.index);
endfunction

// Lock over the last count records: every carrier phase within max_carr cycles and code phase
// within max_code chips, and a mean frequency error below 2 max_carr / window (the phase
// cannot drift further than the two bounds apart over the window)
task automatic check_lock(int ch, int count, real max_carr, real max_code, string what);
  int  n;
  real worst_carr;
  real worst_code;
  real mean_rate;
  real window;
  real bound;
  n = got[ch].size();
  if (n < count + 10) begin
    fail($sformatf("%s: channel %0d has %0d records, the check needs %0d", what, ch, n, count + 10
         ));
    return;
  end
  worst_carr = 0.0;
  worst_code = 0.0;
  mean_rate  = 0.0;
  for (int k = n - count; k < n; k++) begin
    real carr_err;
    real code_err;
    real rate_err;
    record_errors(ch, got[ch][k], carr_err, code_err, rate_err);
    if (real_abs(carr_err) > worst_carr) worst_carr = real_abs(carr_err);
    if (real_abs(code_err) > worst_code) worst_code = real_abs(code_err);
    mean_rate += rate_err / real'(count);
  end
  window = real'(got[ch][n-1].index - got[ch][n-count].index);
  bound  = 2.0 * max_carr / window;
  note($sformatf(
       "%s: channel %0d over its last %0d records: carrier within %0.4f cycle, code within %0.4f chip, mean frequency error %0.2f Hz (bound %0.1f Hz)",
       what,
       ch,
       count,
       worst_carr,
       worst_code,
       mean_rate * sample_rate(),
       bound * sample_rate()
       ));
  check(
      worst_carr <= max_carr, $sformatf(
      "%s: channel %0d carrier phase error %0.4f cycle, limit %0.3f", what, ch, worst_carr, max_carr
      ));
  check(worst_code <= max_code, $sformatf(
        "%s: channel %0d code phase error %0.4f chip, limit %0.3f", what, ch, worst_code, max_code
        ));
  check(real_abs(mean_rate) <= bound, $sformatf(
        "%s: channel %0d mean frequency error %0.2f Hz, bound %0.2f Hz",
        what,
        ch,
        mean_rate * sample_rate(),
        bound * sample_rate()
        ));
endtask

// Per-record errors and loop results of one channel, for +TRACE_CH=<n>
task automatic trace_channel(int ch);
  for (int k = 0; k < got[ch].size(); k++) begin
    real carr_err;
    real code_err;
    real rate_err;
    grd_dump_rec r;
    r = got[ch][k];
    record_errors(ch, r, carr_err, code_err, rate_err);
    $display(
        "trace ch %0d rec %0d n %0d: carr %0.4f code %0.4f sc %0.4f rate %0.1f Hz | e_p %0d e_f %0d D %0d,%0d fll %0d cnt %0d delta14 %0d F %0d corr %0d jump %0d sp %0d",
        ch, k, r.index, carr_err, code_err, wrap(
        real'(r.sc_count) + real'(r.sc_phase) / TWO_48 - real'(lsat[chan_sat[ch]].boc_ratio) * true_code(
        chan_sat[ch], r.index), 2.0), rate_err * sample_rate(), $signed(r.loop.disc_pll),
        $signed(r.loop.disc_fll), $signed(r.loop.disc_code), $signed(r.loop.disc_sc),
        r.loop.fll_mode, r.loop.fll_count, $signed(r.loop.sc_diff), $signed(r.loop.sc_diff_filt),
        r.loop.correction, r.loop.jump, r.loop.spacing);
  end
endtask

// First record (by count) after which the FLL had handed over to the PLL, -1 if never
function automatic int handover_record(int ch);
  for (int k = 0; k < got[ch].size(); k++)
  if (got[ch][k].loop_word0[12] && !got[ch][k].loop.fll_mode) return k;
  return -1;
endfunction

// Ring consumption in the background until stop_consuming is set
bit stop_consuming = 0;

task automatic consume_loop();
  fork
    while (!stop_consuming) begin
      repeat (3000) @(posedge clk);
      if (!stop_consuming) ring_consume();
    end
  join_none
endtask

// Records of every loop channel against the model, and the phase invariant
task automatic check_all_records();
  longint unsigned now;
  longint unsigned w_end[NP];
  bit [31:0] value;
  read_tb_now(now);
  repeat (3000) @(posedge clk);
  stop_consuming = 1;
  ring_consume();
  run_models(w_end);
  for (int ch = 0; ch < NC; ch++) begin
    if (!loop_used[ch]) begin
      check(got[ch].size() == 0, $sformatf("records for idle channel %0d", ch));
      continue;
    end
    note($sformatf(
         "channel %0d: %0d records, %0d model dumps", ch, got[ch].size(), runners[ch].dumps.size()
         ));
    compare_channel(ch, 256 * ((now >> 8) - 3));
    check_invariants(ch);
  end
  rd(ring_reg(RING_DUMP, REG_RING_DROPS), value);
  check(value == 0, $sformatf("dump ring dropped %0d records", value));
  begin
    int trace;
    if ($value$plusargs("TRACE_CH=%d", trace) && trace >= 0 && trace < NC) trace_channel(trace);
  end
endtask
