// Array mode at the top: identity beams against array mode off, and beams, weights, gains,
// snapshots, covariance and commits against the model; the large build defines GRD_TOP_LARGE first
module tb_top_array;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_top_array.svh"

  localparam int CHANNELS = 2 * NP;
  localparam bit [31:0] PORT_DC = 32'h0000_0031;
  localparam bit [31:0] NOTCH_ON = 32'h0000_1261;

  string case_name;
  longint unsigned stop_index;

  // Satellites in several directions, a CW and a wideband jammer, mismatched elements
  task automatic array_scene(real jn_noise_db, real jn_cw_db);
    real azimuth[8] = '{10.0, 80.0, 150.0, 220.0, 290.0, 330.0, 45.0, 200.0};
    real elevation[8] = '{70.0, 40.0, 55.0, 25.0, 60.0, 35.0, 80.0, 50.0};
    for (int s = 0; s < 8; s++) begin
      grd_array_src src;
      src = agen.add_sat_dir(s, 256 + 97 * s, 50.0, -2500.0 + 1100.0 * s, azimuth[s], elevation[s]);
      sats[s] = src.sat;
      sat_rho[s] = 0.15 + 0.04 * s;
      sats[s].chip_rate = sat_rho[s] * GRD_FS_NOMINAL * (1.0 + PPM * 1.0e-6);
      load_code(s, sats[s].code, image);
    end
    if (jn_noise_db > -100.0) void'(agen.add_noise_jammer(jn_noise_db, 120.0, 20.0));
    if (jn_cw_db > -100.0) void'(agen.add_cw_jammer(jn_cw_db, 1.7e6, 250.0, 10.0));
    agen.random_mismatch(1.0, 10.0);
    agen.set_loading(4.5, 1.0);
  endtask

  // Array off: port models from the element samples, as today
  task automatic anchor_off();
    longint unsigned w[NP];
    smp_pause();
    for (int p = 0; p < NP; p++) begin
      wr(port_reg(p, REG_PORT_CTRL), PORT_DC);
      fe.ports[p].set_port_ctrl(PORT_DC);
    end
    wr(port_reg(0, REG_NOTCH_CFG), NOTCH_ON);
    fe.ports[0].notch[0].write_cfg(NOTCH_ON);
    read_write_indexes(32'h0, w);
    for (int p = 0; p < NP; p++) begin
      anchor_edge[p] = smp_edges[p];
      anchor_w[p] = w[p];
      fe.ports[p].come_up(w[p]);
      fed_edge[p] = smp_edges[p];
    end
    smp_resume();
  endtask

  task automatic start_all(longint unsigned target, string what);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      send(start_words(ch, target, 0.0), $sformatf("%s: START of channel %0d", what, ch));
      cmds.running[ch] = 1;
    end
  endtask

  task automatic stop_all(string what);
    longint unsigned now;
    read_tb_now(now);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      send(make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0), $sformatf("%s: STOP of channel %0d", what, ch));
      runners[ch].stop_valid = 1;
      runners[ch].stop_block = (now >> 8) + 1;
      run_settle[ch].push_back(256 * ((now >> 8) - 3));
      cmds.running[ch] = 0;
    end
    wait_samples(0, 1200);
  endtask

  // Array mode on from array mode off, the channels stopped first
  task automatic enable_array(string what);
    bit [31:0] value;
    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    rd(port_reg(0, REG_PORT_STATUS), value);
    wait_samples(0, 200);
    anchor_array(what);
  endtask

  task automatic check_all_channels(string what, longint unsigned settled);
    ring_consume();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      compare_array_channel(ch, settled);
      check(got[ch].size() >= 2, $sformatf("%s: channel %0d has %0d records", what, ch, got[ch].size()));
    end
  endtask

  // Array mode with identity weights writes what array mode off writes
  task automatic ident_case();
    longint unsigned now;
    longint unsigned w_end[NP];
    bring_up();
    array_scene(20.0, 15.0);
    for (int p = 0; p < NP; p++) wait_port_up(p);
    setup_ring();
    array_channels(CHANNELS);
    wait_samples(0, 200);

    // Array off
    anchor_off();
    read_tb_now(now);
    start_all((now + 1500) & ~64'd3, "array off");
    wait_samples(0, 9000);
    stop_all("array off");
    smp_pause();
    run_models(w_end);
    smp_resume();

    // Identity weights at unit gain, the reset settings; the notch is cleared at the anchor
    enable_array("identity");
    for (int p = 0; p < NP; p++) begin
      check(fe.ports[p].dc_en, "testbench: DC removal off in array mode");
    end
    wr(port_reg(0, REG_NOTCH_CFG), 32'h0);
    fe.ports[0].notch[0].write_cfg(32'h0);
    wr(port_reg(0, REG_NOTCH_CFG), NOTCH_ON);
    fe.ports[0].notch[0].write_cfg(NOTCH_ON);
    smp_resume();
    read_tb_now(now);
    start_all((now + 1500) & ~64'd3, "identity");
    wait_samples(0, 9000);
    smp_pause();
    run_array_models();
    read_tb_now(now);
    check_all_channels("identity", now - 1500);
    check_array_regs("identity", 0);
    smp_resume();
  endtask

  // Fixed, adaptive and automatic-gain beams against the model, committed at tics
  task automatic beams_case();
    longint unsigned now;
    longint unsigned k_tic;
    bit [31:0] value;
    bit [31:0] lo;
    bit [31:0] hi;
    int w_re[];
    int w_im[];
    w_re = new[NP];
    w_im = new[NP];
    bring_up();
    array_scene(25.0, 20.0);
    for (int p = 0; p < NP; p++) wait_port_up(p);
    setup_ring();
    array_channels(CHANNELS);

    // Beam 0 fixed on random weights before the enable, which applies at once
    for (int k = 0; k < NP; k++) begin
      w_re[k] = test_rng.range(-12000, 12000);
      w_im[k] = test_rng.range(-12000, 12000);
    end
    w_re[0] = 16384;
    write_beam(0, w_re, w_im, beam_cfg_word(0, 0, 0, 0, 1));
    arr_wr(ARR_ARM, 32'h1);
    for (int p = 0; p < NP; p++) begin
      wr(port_reg(p, REG_PORT_CTRL), PORT_DC);
      fe.ports[p].set_port_ctrl(PORT_DC);
    end
    wait_samples(0, 300);
    enable_array("beams");

    // Tics from here on; every beam that keeps state is committed at the first
    k_tic = (round_index + 3000) & ~64'd3;
    array_tics(k_tic, 32736);
    wr(REG_TB_CTRL, 32'h10);
    arr_wr(ARR_COV_WINDOW, 1500);
    for (int j = 1; j < NP; j++) begin
      for (int k = 0; k < NP; k++) begin
        w_re[k] = (k == j) ? 16384 : 0;
        w_im[k] = 0;
      end
      write_beam(j, w_re, w_im, beam_cfg_word(1, j, (j == 1) ? 3 : 5, j % 2, 0));
    end
    arr_wr(ARR_ARM, (32'(1) << NP) - 2);
    arr_expect(ARR_ARM, "armed beams");
    // A write to an armed shadow is refused
    arr_wr(beam_reg(1, 12'h0), 32'h1234_5678, 1);
    smp_resume();
    start_all(k_tic - 1200, "beams");

    // First tic: the power estimate is taken from its snapshot, everything else is predicted
    wait_index(k_tic + 300);
    smp_pause();
    arr_rd(ARR_SNAP_INDEX_LO, lo);
    arr_rd(ARR_SNAP_INDEX_HI, hi);
    check({hi, lo} == k_tic, $sformatf("snapshot index %0d, the tic at %0d", {hi, lo}, k_tic));
    arr_rd(ARR_SNAP_POWER, value);
    amodel.power_sync = 1;
    amodel.power_sync_index = k_tic;
    amodel.power_sync_avg = value;
    arr_rd(ARR_SNAP_POWER_EXP, value);
    amodel.power_sync_exp = value[4:0];
    run_array_models();
    check_array_regs("first tic");
    smp_resume();

    // Second tic: beam 0 gets new weights, and a shadow written without an arm changes nothing
    wait_index(k_tic + 32736 - 3000);
    for (int k = 0; k < NP; k++) begin
      w_re[k] = test_rng.range(-9000, 9000);
      w_im[k] = test_rng.range(-9000, 9000);
    end
    write_beam(0, w_re, w_im, beam_cfg_word(0, 0, 0, 0, 0));
    arr_wr(ARR_ARM, 32'h1);
    if (NP > 2) arr_wr(beam_reg(3, 12'h4), 32'h0000_2000);
    wait_index(k_tic + 32736 + 2000);
    smp_pause();
    run_array_models();
    check_array_regs("second tic");
    check_covariance("second tic");
    read_tb_now(now);
    check_all_channels("beams", now - 1500);
    smp_resume();
  endtask

  initial begin
    watchdog_cycles = 3_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "ident";
    #1;
    array_e2e_init();
    case (case_name)
      "ident": ident_case();
      "beams": beams_case();
      default: fail({"unknown case ", case_name});
    endcase
    finish_test();
  end
endmodule
