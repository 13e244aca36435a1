// A 50 dB-Hz channel on beam 0 through a wideband jammer switched on mid-track: the adaptive
// beam keeps code and phase lock (+CASE=adaptive), the raw element loses it (+CASE=raw)
module tb_top_array_lock;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_top_array.svh"
  `include "grd_loop_top.svh"

  localparam longint unsigned ROUNDS_PER_MS = 32736;
  localparam real CN0_DBHZ = 50.0;
  localparam real JN_DB = 30.0;
  localparam int STEP = 4;
  localparam int CH = 0;
  localparam bit [15:0] REG_LOCK_STATUS = 16'h0C00;

  // Milliseconds from START to the jammer and from the jammer to the end
  localparam int LOCK_MS = 12;
  localparam int JAM_MS = 24;

  // Lock thresholds for 1 ms dumps. Phase lock holds while the mean |e_p| stays under 40 units
  // of 2^-9 cycle (a Costas error spread over its whole range averages 64). Code lock sets at
  // 35 dB-Hz and clears under 30, so a raw element at some 20 dB-Hz drops it.
  localparam int PL_ON = 20;
  localparam int PL_OFF = 40;
  localparam int CL_ON = 35;
  localparam int CL_OFF = 30;

  string case_name;
  grd_array_src satellite;
  grd_array_src jammer;
  // Carrier phase of the satellite at element 0 against the generator's carrier (cycles)
  real element_phase;

  function automatic bit [31:0] lock0_word(int cn0_log2, int pl_log2, int pl_on, int pl_off, int confirm);
    return {8'(confirm), 8'(pl_off), 8'(pl_on), 4'(pl_log2), 4'(cn0_log2)};
  endfunction

  function automatic bit [31:0] lock1_word(int cl_on, int cl_off);
    return {16'h0, 8'(cl_off), 8'(cl_on)};
  endfunction

  // Round index of the array, counted from the anchor
  task automatic wait_round(longint unsigned index);
    wait (smp_edges[0] >= round_edge + (index - round_index));
  endtask

  // One satellite at 50 dB-Hz and one wideband jammer, off until switched. The ADC is loaded for
  // the jammer, as an AGC settled on it would leave it, so before the jammer the elements see
  // the noise at a fraction of a step.
  task automatic lock_scene();
    grd_array_src src;
    src = agen.add_sat_dir(0, 1023, CN0_DBHZ, 1350.0, 20.0, 70.0);
    lsat[0] = '{port: 0, slot: 0, len: 1023, boc_ratio: 0, boc_cos: 0, rho: 1.023e6 / GRD_FS_NOMINAL,
                doppler: 1350.0, doppler_dot: 0.0, data_epochs: 0};
    src.sat.chip_rate = lsat[0].rho * sample_rate();
    src.sat.code_per_cycle = LOOP_AID_RATIO;
    lgen[0] = src.sat;
    sats[0] = src.sat;
    load_code(0, src.sat.code, image);
    jammer = agen.add_noise_jammer(JN_DB, 110.0, 10.0);
    check(src.separation_deg(jammer) >= 30.0,
          $sformatf("testbench: satellite %0.1f degrees from the jammer", src.separation_deg(jammer)));
    note($sformatf("satellite %0.1f degrees from the jammer", src.separation_deg(jammer)));
    agen.random_mismatch(0.5, 5.0);
    agen.set_loading(8.0, 1.0);
    jammer.t_on = 1.0e9;
    satellite = src;
    element_phase = agen.arrival_phase(src, 0) / GRD_TWO_PI;
  endtask

  // Scalar PLL and carrier-aided DLL for 1 ms updates, started on the truth without FLL pull-in
  task automatic lock_channel();
    loop_design_t d;
    grd_tb_cfg_t c;
    bit [31:0] words[LOOP_PROFILE_WORDS];
    real samples;
    samples = real'(ROUNDS_PER_MS);
    d = default_design(samples, sample_rate());
    d.pll_bw = 18.0;
    d.dll_gain = 0.05;
    c = loop_cfg(CH, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 0, 0, 0, 0, 0, 0, 0));
    c.shift = 3;
    // Tap 7 two chips late as the noise correlator; a stop after 16 dumps without code lock
    c.code_ofs[7] = -512;
    c.loop[2] = {8'd1, 12'h0, 12'(int'(100.0 * $log10(sample_rate() / samples)))};
    chan_sat[CH] = 0;
    loop_used[CH] = 1;
    chan_samples[CH] = samples;
    cfgs[CH] = c;
    write_shadow(CH, c);
    cmds.shadow[CH] = to_shadow(c);
    design_profile(d, samples, sample_rate(), words);
    words[14] = lock0_word(2, 2, PL_ON, PL_OFF, 4);
    words[15] = lock1_word(CL_ON, CL_OFF);
    write_profile(0, words);
  endtask

  // Worst code error (chip) of the records from first to last, and their carrier errors at
  // element 0 (cycle, modulo half a cycle), as their mean and the largest deviation from it. A
  // beam turns the satellite's carrier by its own constant phase, which the mean takes up.
  function automatic void worst_errors(int first, int last, output real code, output real carr_mean,
                                       output real carr_spread);
    real carr[$];
    code = 0.0;
    carr_mean = 0.0;
    carr_spread = 0.0;
    for (int k = first; k <= last; k++) begin
      real carr_err;
      real code_err;
      real rate_err;
      record_errors(CH, got[CH][k], carr_err, code_err, rate_err);
      if (real_abs(code_err) > code) code = real_abs(code_err);
      carr.push_back(wrap(carr_err + element_phase, 0.5));
    end
    foreach (carr[k]) carr_mean += wrap(carr[k] - carr[0], 0.5) / real'(carr.size());
    carr_mean = wrap(carr_mean + carr[0], 0.5);
    foreach (carr[k])
      if (real_abs(wrap(carr[k] - carr_mean, 0.5)) > carr_spread) carr_spread = real_abs(wrap(carr[k] - carr_mean, 0.5));
  endfunction

  task automatic lock_case(bit adaptive);
    longint unsigned k_tic;
    longint unsigned start;
    longint unsigned switch_index;
    int w_re[];
    int w_im[];
    int n;
    int first_lock;
    int last_before;
    int first_after;
    int pl_drops;
    int cl_drops;
    int first_loss;
    real code_err;
    real carr_mean;
    real carr_spread;
    grd_cmd_words_t words;
    bit [31:0] value;
    w_re = new[NP];
    w_im = new[NP];

    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    setup_ring();
    lock_scene();
    lock_channel();
    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    wait_samples(0, 200);
    anchor_array("lock");

    // Beam 0 from identity weights at the tic, adaptive or fixed at the element
    k_tic = (round_index + 3000) & ~64'd3;
    array_tics(k_tic, ROUNDS_PER_MS);
    wr(REG_TB_CTRL, 32'h10);
    for (int k = 0; k < NP; k++) begin
      w_re[k] = (k == 0) ? 16384 : 0;
      w_im[k] = 0;
    end
    if (adaptive) write_beam(0, w_re, w_im, beam_cfg_word(1, 0, STEP, 0, 1));
    else write_beam(0, w_re, w_im, beam_cfg_word(0, 0, STEP, 0, 0));
    arr_wr(ARR_ARM, 32'h1);
    smp_resume();
    wait (smp_edges[0] > anchor_edge[0]);

    // Channel started on the truth a millisecond after the commit, the jammer after LOCK_MS
    start = (k_tic + ROUNDS_PER_MS) & ~64'd3;
    switch_index = start + ROUNDS_PER_MS * LOCK_MS + ROUNDS_PER_MS / 3;
    jammer.t_on = index_time(0, switch_index);
    wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    words = loop_start(CH, start, 0.0, 0.0, 0.0);
    {words[11], words[10]} = 64'(48'(longint'(wrap(true_carrier(0, start) + element_phase, 1.0) * TWO_48)));
    send(words, "START on beam 0");
    cmds.running[CH] = 1;
    consume_loop();
    wait_round(switch_index);
    note("jammer on");
    wait_round(switch_index + ROUNDS_PER_MS * JAM_MS);
    repeat (3000) @(posedge clk);
    stop_consuming = 1;
    ring_consume();
    begin
      int trace;
      if ($value$plusargs("TRACE_CH=%d", trace)) trace_channel(CH);
    end

    // Records before and after the jammer
    n = got[CH].size();
    first_lock = -1;
    last_before = -1;
    first_after = -1;
    for (int k = 0; k < n; k++) begin
      if (first_lock < 0 && got[CH][k].loop_word0[10] && got[CH][k].loop_word0[11]) first_lock = k;
      if (got[CH][k].index <= switch_index) last_before = k;
      else if (first_after < 0) first_after = k;
    end
    note($sformatf("%0d records, first with phase and code lock %0d, jammer after record %0d", n, first_lock,
                   last_before));
    check(n >= LOCK_MS + JAM_MS - 20, $sformatf("only %0d records", n));
    if (first_lock < 0 || last_before < 0 || first_after < 0 || first_lock > last_before - 3) begin
      fail("channel not in phase and code lock before the jammer");
      return;
    end
    for (int k = first_lock; k <= last_before; k++)
      check(got[CH][k].loop_word0[10] && got[CH][k].loop_word0[11],
            $sformatf("record %0d before the jammer: loop word 0 0x%h, out of lock", k, got[CH][k].loop_word0));
    note($sformatf("C/N0 before the jammer %0.1f dB-Hz", real'(got[CH][last_before].loop_word0[9:0]) / 10.0));
    worst_errors(first_lock, last_before, code_err, carr_mean, carr_spread);
    note($sformatf("before the jammer: code within %0.4f chip, carrier %0.4f cycle on average and within %0.4f of it",
                   code_err, carr_mean, carr_spread));
    check(code_err <= 0.1, $sformatf("code phase error %0.4f chip before the jammer", code_err));
    check(carr_spread <= 0.1, $sformatf("carrier phase error spread %0.4f cycle before the jammer", carr_spread));

    pl_drops = 0;
    cl_drops = 0;
    first_loss = -1;
    for (int k = first_after; k < n; k++) begin
      if (!got[CH][k].loop_word0[10]) pl_drops++;
      if (!got[CH][k].loop_word0[11]) begin
        cl_drops++;
        if (first_loss < 0) first_loss = k;
      end
    end
    note($sformatf("after the jammer: %0d records, %0d without phase lock, %0d without code lock, last C/N0 %0.1f dB-Hz",
                   n - first_after, pl_drops, cl_drops, real'(got[CH][n-1].loop_word0[9:0]) / 10.0));
    rd(ch_reg(CH, REG_CH_STATE), value);
    note($sformatf("CH_STATE 0x%h", value));

    if (adaptive) begin
      check(n - first_after >= JAM_MS - 2, $sformatf("%0d records after the jammer", n - first_after));
      check(pl_drops == 0 && cl_drops == 0, $sformatf(
            "beam 0 lost lock through the jammer: %0d records without phase lock, %0d without code lock", pl_drops,
            cl_drops));
      worst_errors(first_after, n - 1, code_err, carr_mean, carr_spread);
      note($sformatf("through the jammer: code within %0.4f chip, carrier %0.4f cycle on average and within %0.4f of it",
                     code_err, carr_mean, carr_spread));
      check(code_err <= 0.1, $sformatf("code phase error %0.4f chip through the jammer", code_err));
      check(carr_spread <= 0.1, $sformatf("carrier phase error spread %0.4f cycle through the jammer", carr_spread));
      check(value[0], $sformatf("channel stopped through the jammer (CH_STATE 0x%h)", value));
      rd(REG_LOCK_STATUS + 16'(4 * CH), value);
      check(!value[25] && value[10] && value[11], $sformatf("LOCK_STATUS 0x%h after the jammer", value));
    end else begin
      check(pl_drops > 0, "the raw element kept phase lock through the jammer");
      check(cl_drops > 0, "the raw element kept code lock through the jammer");
      check(!value[0] && value[3:1] == 3'(STOP_LOCK), $sformatf(
            "raw element: CH_STATE 0x%h, expected stopped with reason LOCK", value));
      rd(REG_LOCK_STATUS + 16'(4 * CH), value);
      note($sformatf("LOCK_STATUS 0x%h", value));
      check(value[25] && !value[11], $sformatf("LOCK_STATUS 0x%h, expected loss of lock without code lock", value));
      rd(REG_IRQ_STATUS, value);
      check(value[5], $sformatf("no reacquisition request (IRQ_STATUS 0x%h)", value));
    end
  endtask

  initial begin
    watchdog_cycles = 24_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "adaptive";
    #1;
    array_e2e_init(0);
    case (case_name)
      "adaptive": lock_case(1);
      "raw": lock_case(0);
      default: fail({"unknown case ", case_name});
    endcase
    finish_test();
  end
endmodule
