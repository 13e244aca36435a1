// Host vector filter over the first channels of port 0, included after grd_host_track.svh

localparam int  VECTOR_MAX = 8;
localparam real VECTOR_MAX_STEP = 1.9;

grd_vector_filter vf;
int unsigned      vector_channels;
// Receiver truth against the filter's zero start: position (m), velocity (m/s), bias, drift
real              true_p[3];
real              true_v[3];
real              true_b;
real              true_d;
real              rho_res[VECTOR_MAX];
real              rate_res[VECTOR_MAX];
bit               have_code[VECTOR_MAX] = '{default: 0};
bit               have_rate[VECTOR_MAX] = '{default: 0};
longint unsigned  last_target[NC] = '{default: 0};
int unsigned      rounds = 0;

// Receiver offsets from the filter's start, drawn once
function automatic void vector_truth();
  true_p = '{12.0 * (2.0 * test_rng.uniform() - 1.0), 12.0 * (2.0 * test_rng.uniform() - 1.0), 8.0};
  true_v = '{3.0, -2.0, 4.0 * (2.0 * test_rng.uniform() - 1.0)};
  true_b = 25.0;
  true_d = 8.0 + 4.0 * test_rng.uniform();
endfunction

// Channel ch tracks a satellite whose code and carrier follow its pseudorange exactly
task automatic vector_sat(int ch, real az, real el, real range_m, real rate_mps, real amp, int data_epochs);
  int s;
  real a;
  real b;
  real code0;
  host_sat(ch, ch, amp, 0.0, data_epochs);
  s = sat_of[ch];
  vf.set_sat(ch, az, el, range_m, rate_mps, 1023);
  a = vf.pseudorange(ch, 0.0, true_p, true_b);
  b = rate_mps - (vf.ux[ch] * true_v[0] + vf.uy[ch] * true_v[1] + vf.uz[ch] * true_v[2]) + true_d;
  code0 = -a / HOST_CODE_M;
  sats[s].code_phase0 = code0 - 1023.0 * $floor(code0 / 1023.0);
  sats[s].chip_rate = HOST_CHIP_HZ - b / HOST_CODE_M;
  sats[s].carr_freq = -b / HOST_CARR_M;
endtask

// Five satellites around the sky, rising and setting
task automatic vector_setup(int unsigned channels, real amp);
  real az[5] = '{0.0, 90.0, 180.0, 270.0, 45.0};
  real el[5] = '{60.0, 30.0, 45.0, 20.0, 75.0};
  real rate[5] = '{450.0, -300.0, 120.0, -520.0, 50.0};
  vector_channels = channels;
  vf = new(channels, 0.35, 0.3);
  vector_truth();
  for (int ch = 0; ch < channels; ch++) vector_sat(ch, az[ch], el[ch], 2.0e7 + 1.0e6 * ch, rate[ch], amp, (ch % 2 == 0) ? 20 : 0);
endtask

// START where the filter's start state puts the channel
function automatic grd_cmd_words_t vector_start(int ch, longint unsigned target);
  real t;
  t = t_of(0, real'(target));
  last_target[ch] = target;
  return host_start_words(ch, target, host_wrap(vf.code_hat(ch, t) - truth_code(ch, real'(target)), 1023.0),
                          vf.freq_hat(ch) - sats[ch].carr_freq, test_rng.uniform());
endfunction

// Residuals of one record: code from the envelope discriminator at the middle of the
// integration, frequency from the Costas phase track between consecutive records
function automatic void vector_measure(int ch, grd_meas_t m);
  rho_res[ch] = -host_wrap(m.code_mean + m.tau - vf.code_hat(ch, m.t_mid), 1023.0) * HOST_CODE_M;
  have_code[ch] = 1;
  if (psi_valid[ch]) begin
    real dt;
    dt = m.t_mid - t_mid_prev[ch];
    rate_res[ch] = -host_wrap(m.psi - psi_prev[ch] - vf.freq_hat(ch) * dt, 0.5) / dt * HOST_CARR_M;
    have_rate[ch] = 1;
  end
  psi_prev[ch] = m.psi;
  t_mid_prev[ch] = m.t_mid;
  psi_valid[ch] = 1;
endfunction

// One filter round once every channel has reported since the last; returns whether it ran
function automatic bit vector_round(longint unsigned write_index);
  bit used[];
  real rho[];
  real rate[];
  used = new[vector_channels];
  rho = new[vector_channels];
  rate = new[vector_channels];
  for (int ch = 0; ch < vector_channels; ch++) if (!have_code[ch] || !have_rate[ch]) return 0;
  for (int ch = 0; ch < vector_channels; ch++) begin
    used[ch] = 1;
    rho[ch] = rho_res[ch];
    rate[ch] = rate_res[ch];
    have_code[ch] = 0;
    have_rate[ch] = 0;
  end
  vf.propagate(t_of(0, real'(write_index)));
  if (!vf.update(rho, rate, used)) fail("filter geometry is singular");
  rounds++;
  return 1;
endfunction

// RATE at the channel's first epoch past the margin, each in a later block than the last,
// with the predicted rates and, when asked, a code step onto the predicted code phase
function automatic void vector_command(int ch, longint unsigned write_index, longint unsigned margin, bit with_step);
  longint unsigned target;
  real fs;
  real step;
  fs = samples_per_second(0);
  target = trk[ch].next_epoch(write_index + margin);
  if ((target >> 8) <= (last_target[ch] >> 8)) target = trk[ch].next_epoch(last_target[ch] | 64'hFF);
  target = al(target);
  last_target[ch] = target;
  step = 0.0;
  if (with_step) begin
    step = host_wrap(vf.code_hat(ch, t_of(0, real'(target))) - trk[ch].code_chips_at(target), 1023.0);
    if (step > VECTOR_MAX_STEP) step = VECTOR_MAX_STEP;
    if (step < -VECTOR_MAX_STEP) step = -VECTOR_MAX_STEP;
  end
  host_send(ch, host_cmd(OP_RATE, ch, target, host_rate_word(vf.freq_hat(ch) / fs),
                         host_rate_word(vf.chip_rate_hat(ch) / fs), 0, 0, 64'(longint'(step * HOST_TWO_POW48)), 0,
                         with_step ? 4'b0010 : 4'b0000));
endfunction

function automatic void vector_report();
  real t;
  t = vf.t_state;
  $display("filter after %0d rounds: position error %.2f %.2f %.2f m, velocity error %.2f %.2f %.2f m/s, bias error %.2f m, drift error %.2f m/s",
           rounds, vf.p[0] - (true_p[0] + true_v[0] * t), vf.p[1] - (true_p[1] + true_v[1] * t),
           vf.p[2] - (true_p[2] + true_v[2] * t), vf.v[0] - true_v[0], vf.v[1] - true_v[1], vf.v[2] - true_v[2],
           vf.b - (true_b + true_d * t), vf.d - true_d);
endfunction
