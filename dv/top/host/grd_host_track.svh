// Host tracking of generated satellites through the command ring, included after grd_e2e.svh

localparam real HOST_HALF_SPACING = 0.5;

// Host state of each channel
grd_nco_track    trk[NC];
int              sat_of[NC] = '{default: 0};
bit              host_on[NC] = '{default: 0};
int unsigned     len_of[NC] = '{default: 0};
longint unsigned int_start[NC] = '{default: 0};
bit              psi_valid[NC] = '{default: 0};
real             psi_prev[NC] = '{default: 0.0};
real             t_mid_prev[NC] = '{default: 0.0};
real             freq_est[NC] = '{default: 0.0};
int unsigned     host_cmds = 0;
int unsigned     host_records = 0;
int unsigned     host_mismatches = 0;

// Error logs against the truth, one entry per record
typedef struct {
  longint unsigned index;
  real             code;
  real             phase;
  real             freq;
} grd_err_t;
grd_err_t err_log[NC][$];

// Seconds at sample index n of port p, from the anchor
function automatic real t_of(int p, real n);
  if (smp_log[p].size() <= anchor_edge[p]) $fatal(1, "sample time asked before the anchor sample was taken");
  return (smp_log[p][anchor_edge[p]].t + (n - real'(anchor_w[p])) * smp_period[p]) * 1.0e-9;
endfunction

// Anchor the port models and wait until the anchor sample has been taken on every port
task automatic host_anchor();
  anchor_ports();
  for (int p = 0; p < NP; p++) wait (smp_edges[p] > anchor_edge[p]);
endtask

function automatic real truth_code(int s, real n);
  real phase;
  phase = sats[s].code_phase0 + sats[s].chip_rate * t_of(sats[s].port, n);
  return phase - real'(sats[s].len) * $floor(phase / real'(sats[s].len));
endfunction

function automatic real truth_carr(int s, real n);
  return sats[s].carr_phase0 + sats[s].carr_freq * t_of(sats[s].port, n);
endfunction

function automatic real samples_per_second(int p);
  return 1.0e9 / smp_period[p];
endfunction

// START from the ring at the truth plus the given errors
function automatic grd_cmd_words_t host_start_words(int ch, longint unsigned target, real code_err,
                                                   real freq_err, real phase);
  int s;
  real code;
  real fs;
  s = sat_of[ch];
  fs = samples_per_second(sats[s].port);
  code = truth_code(s, real'(target)) + code_err;
  code = code - real'(sats[s].len) * $floor(code / real'(sats[s].len));
  freq_est[ch] = sats[s].carr_freq + freq_err;
  return host_cmd(OP_START, ch, target, host_rate_word(freq_est[ch] / fs),
                  host_rate_word(HOST_CHIP_HZ * (1.0 + freq_est[ch] / HOST_L1_HZ) / fs), 0,
                  48'(longint'((phase - $floor(phase)) * HOST_TWO_POW48)),
                  {16'(longint'($floor(code))), 48'(longint'((code - $floor(code)) * HOST_TWO_POW48))}, 0);
endfunction

// Every command the host sends goes to the ring, the host's account and the channel model
function automatic void host_send(int ch, grd_cmd_words_t words);
  cring_put(words);
  host_cmds++;
  if (words[0][3:0] == OP_START) begin
    trk[ch].start(words, len_of[ch]);
    int_start[ch] = {words[3], words[2]};
    psi_valid[ch] = 0;
  end else begin
    trk[ch].add_rate(words);
  end
  runners[ch].add_cmd(words, to_chan_cfg(cfgs[ch]));
endfunction

// Measurements of one record from the host's account of the NCOs, taken before the record
// moves the account on: mean carrier (cycles) and code (chips) over the integration, the
// time at its middle, the Costas angle (cycles) and the code error from the envelope
typedef struct {
  real t_mid;
  real n_mid;
  real carr_mean;
  real code_mean;
  real theta;
  real tau;
  real psi;
} grd_meas_t;

function automatic grd_meas_t host_measure(int ch, grd_host_rec rec);
  grd_meas_t m;
  real early;
  real late;
  m.n_mid = (real'(int_start[ch]) + real'(rec.index) - 1.0) / 2.0;
  m.t_mid = t_of(sats[sat_of[ch]].port, m.n_mid);
  m.carr_mean = trk[ch].anchor_carr_cycles() + trk[ch].mean_rel(int_start[ch], rec.index, 0);
  m.code_mean = trk[ch].anchor_code_chips() + trk[ch].mean_rel(int_start[ch], rec.index, 1);
  m.theta = host_costas(real'(rec.tap_i[0]), real'(rec.tap_q[0]));
  early = rec.tap_mag(1);
  late = rec.tap_mag(2);
  m.tau = (early + late == 0.0) ? 0.0 : (1.0 - HOST_HALF_SPACING) * (early - late) / (early + late);
  m.psi = m.carr_mean + m.theta;
  return m;
endfunction

// Check a record against the host's account, log its errors against the truth, and start
// the next integration there
function automatic void host_account(int ch, grd_host_rec rec, bit vector_next);
  string difference;
  grd_err_t e;
  int s;
  s = sat_of[ch];
  difference = trk[ch].check(rec);
  if (difference != "") begin
    host_mismatches++;
    fail($sformatf("channel %0d record at %0d against the commands:%s", ch, rec.index, difference));
  end
  trk[ch].add_loop(rec, vector_next);
  e.index = rec.index;
  e.code = host_wrap(truth_code(s, real'(rec.index)) - rec.code_chips(), real'(len_of[ch]));
  e.phase = host_wrap(truth_carr(s, real'(rec.index)) - rec.carr_cycles_real(), 0.5);
  e.freq = sats[s].carr_freq - host_signed48(rec.carr_rate) * samples_per_second(sats[s].port);
  err_log[ch].push_back(e);
  int_start[ch] = rec.index;
  host_records++;
endfunction

// Largest errors of a channel from sample index from on; fails past the bounds
function automatic void host_bounds(int ch, longint unsigned from, real code_bound, real phase_bound,
                                    real freq_bound, string what);
  real max_code;
  real max_phase;
  real max_freq;
  int count;
  max_code = 0.0;
  max_phase = 0.0;
  max_freq = 0.0;
  count = 0;
  for (int k = 0; k < err_log[ch].size(); k++) begin
    if (err_log[ch][k].index < from) continue;
    count++;
    if (host_abs(err_log[ch][k].code) > max_code) max_code = host_abs(err_log[ch][k].code);
    if (host_abs(err_log[ch][k].phase) > max_phase) max_phase = host_abs(err_log[ch][k].phase);
    if (host_abs(err_log[ch][k].freq) > max_freq) max_freq = host_abs(err_log[ch][k].freq);
  end
  $display("%s channel %0d: %0d records from %0d, largest errors %.4f chip, %.4f cycle, %.2f Hz", what, ch,
           count, from, max_code, max_phase, max_freq);
  check(count >= 3, $sformatf("%s channel %0d: only %0d records to judge", what, ch, count));
  check(max_code <= code_bound, $sformatf("%s channel %0d: code error %.4f chip over %.4f", what, ch, max_code,
                                          code_bound));
  check(max_phase <= phase_bound, $sformatf("%s channel %0d: carrier phase error %.4f cycle over %.4f", what, ch,
                                            max_phase, phase_bound));
  check(max_freq <= freq_bound, $sformatf("%s channel %0d: frequency error %.2f Hz over %.2f", what, ch, max_freq,
                                          freq_bound));
endfunction

function automatic void host_print_errors(int ch);
  string line;
  line = "";
  for (int k = 0; k < err_log[ch].size(); k++)
    line = {line, $sformatf(" %.3f/%.3f/%.1f", err_log[ch][k].code, err_log[ch][k].phase, err_log[ch][k].freq)};
  $display("channel %0d code/phase/freq errors:%s", ch, line);
endfunction

// Satellites of the tests: random codes of 1,023 chips on port 0 at 1 ms epochs
task automatic host_sat(int ch, int s, real amp, real doppler, int data_epochs);
  sats[s] = gen.add_sat(0, s, 1023, amp, doppler);
  if (data_epochs != 0) sats[s].random_data(gen.rng, data_epochs, 64);
  load_code(s, sats[s].code, image);
  sat_of[ch] = s;
  len_of[ch] = 1023;
  host_on[ch] = 1;
  trk[ch] = new(ch);
endtask

// Channel configuration: prompt, early and late at half a chip, the rest spread
function automatic grd_tb_cfg_t host_cfg(int ch, ctrl_mode_e ctrl);
  grd_tb_cfg_t c;
  int offsets[TAPS] = '{0, 128, -128, 256, -256, 64, -64, 32};
  c = default_cfg(0, sat_of[ch], len_of[ch]);
  c.ctrl = ctrl;
  foreach (offsets[j]) c.code_ofs[j] = offsets[j];
  return c;
endfunction

// Records of a channel against the channel model run on the commands the host sent: every
// engine field bit for bit, and every model dump before settled present
grd_host_rec host_recs[NC][$];

function automatic string host_diff(grd_host_rec rec, dump_t d);
  string s;
  s = "";
  if (rec.index != d.index) s = {s, $sformatf(" index %0d/%0d", rec.index, d.index)};
  if (rec.epoch != d.epoch) s = {s, $sformatf(" epoch %0d/%0d", rec.epoch, d.epoch)};
  if (rec.flags != d.flags || rec.cfg_ver != d.cfg_ver || rec.track != d.track || rec.ctrl != d.ctrl)
    s = {s, $sformatf(" flags %h ver %0d modes %0d,%0d / %h %0d %0d,%0d", rec.flags, rec.cfg_ver, rec.track,
                      rec.ctrl, d.flags, d.cfg_ver, d.track, d.ctrl)};
  for (int j = 0; j < TAPS; j++)
    if (rec.tap_i[j] != int'($signed(d.taps[j][0])) || rec.tap_q[j] != int'($signed(d.taps[j][1])))
      s = {s, $sformatf(" tap%0d %0d,%0d/%0d,%0d", j, rec.tap_i[j], rec.tap_q[j], $signed(d.taps[j][0]),
                        $signed(d.taps[j][1]))};
  if (rec.code != {d.code_chip, d.code_phase}) s = {s, $sformatf(" code %h/%h", rec.code, {d.code_chip, d.code_phase})};
  if ({rec.carr_cycles, rec.carr_frac} != {d.carr_cycles, d.carr_phase})
    s = {s, $sformatf(" carr %h/%h", {rec.carr_cycles, rec.carr_frac}, {d.carr_cycles, d.carr_phase})};
  if (rec.sc_count != d.sc_count || rec.sc_frac != d.sc_phase || rec.ovl != d.ovl_idx) s = {s, " subcarrier or overlay"};
  if (rec.carr_rate != d.carr_rate || rec.code_rate != d.code_rate) s = {s, " rates"};
  return s;
endfunction

function automatic void host_compare_model(int ch, longint unsigned settled);
  int required;
  required = 0;
  for (int k = 0; k < runners[ch].dumps.size(); k++) if (runners[ch].dumps[k].index < settled) required++;
  check(host_recs[ch].size() >= required && host_recs[ch].size() <= runners[ch].dumps.size(),
        $sformatf("channel %0d: %0d records, the model has %0d dumps (%0d before %0d)", ch, host_recs[ch].size(),
                  runners[ch].dumps.size(), required, settled));
  for (int k = 0; k < host_recs[ch].size(); k++) begin
    string difference;
    if (k >= runners[ch].dumps.size()) break;
    difference = host_diff(host_recs[ch][k], runners[ch].dumps[k]);
    if (difference != "") begin
      fail($sformatf("channel %0d record %0d against the model (got/expected):%s", ch, k, difference));
      break;
    end
  end
endfunction

// Scalar loops of one channel in software, once per record: the frequency estimate follows the
// Costas phase track, and a RATE at the target carries the new rates with steps that remove a
// share of the predicted carrier phase and code errors there. The code rate is carrier-aided.
task automatic host_scalar_update(int ch, grd_meas_t m, longint unsigned target, real k_phase, real k_freq,
                                  real k_code);
  real fs;
  real t_target;
  real chip_hz;
  real carr_step;
  real code_step;
  fs = samples_per_second(sats[sat_of[ch]].port);
  if (psi_valid[ch]) begin
    real dt;
    dt = m.t_mid - t_mid_prev[ch];
    freq_est[ch] += k_freq * host_wrap(m.psi - (psi_prev[ch] + freq_est[ch] * dt), 0.5) / dt;
  end
  psi_prev[ch] = m.psi;
  t_mid_prev[ch] = m.t_mid;
  psi_valid[ch] = 1;

  t_target = t_of(sats[sat_of[ch]].port, real'(target));
  chip_hz = HOST_CHIP_HZ * (1.0 + freq_est[ch] / HOST_L1_HZ);
  carr_step = k_phase * host_wrap(m.psi + freq_est[ch] * (t_target - m.t_mid) - trk[ch].carr_abs_at(target), 0.5);
  code_step = k_code * host_wrap(m.code_mean + m.tau + chip_hz * (t_target - m.t_mid) - trk[ch].code_chips_at(target),
                                 real'(len_of[ch]));
  host_send(ch, host_cmd(OP_RATE, ch, target, host_rate_word(freq_est[ch] / fs), host_rate_word(chip_hz / fs), 0,
                         48'(longint'(carr_step * HOST_TWO_POW48)), 64'(longint'(code_step * HOST_TWO_POW48)), 0,
                         4'b0011));
endtask
