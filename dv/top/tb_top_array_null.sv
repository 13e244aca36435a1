// Nulling targets of beam 0 after 1 ms of adaptation, against the double-precision bound on the
// same samples; the large build defines GRD_TOP_LARGE first
module tb_top_array_null;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_top_array.svh"

  localparam longint unsigned ROUNDS_PER_MS = 32736;
  localparam int CN0_DBHZ = 45;
  localparam int STEP = 4;

  string case_name;
  int measure_ms;

  // Satellites at 45 dB-Hz and jammers, every satellite at least 30 degrees from every jammer
  grd_array_src jam[$];

  task automatic null_scene(int jammers, bit cw, real jn_db);
    real sat_az[4] = '{0.0, 270.0, 200.0, 320.0};
    real sat_el[4] = '{75.0, 40.0, 45.0, 60.0};
    real jam_az[3] = '{100.0, 250.0, 30.0};
    real jam_el[3] = '{10.0, 5.0, 15.0};
    for (int s = 0; s < 4; s++) begin
      grd_array_src src;
      src = agen.add_sat_dir(s, 1023, real'(CN0_DBHZ), -3000.0 + 1700.0 * s, sat_az[s], sat_el[s]);
      sats[s] = src.sat;
      sat_rho[s] = 1.023e6 / GRD_FS_NOMINAL;
      sats[s].chip_rate = sat_rho[s] * GRD_FS_NOMINAL * (1.0 + PPM * 1.0e-6);
      load_code(s, sats[s].code, image);
    end
    for (int m = 0; m < jammers; m++) begin
      if (cw) jam.push_back(agen.add_cw_jammer(jn_db, 2.1e6 - 1.3e6 * m, jam_az[m], jam_el[m]));
      else jam.push_back(agen.add_noise_jammer(jn_db, jam_az[m], jam_el[m]));
    end
    foreach (agen.sources[s])
      if (agen.sources[s].kind == ARRAY_SRC_SAT)
        foreach (jam[m])
          check(agen.sources[s].separation_deg(jam[m]) >= 30.0,
                $sformatf("testbench: satellite %0d is %0.1f degrees from jammer %0d", s,
                          agen.sources[s].separation_deg(jam[m]), m));
    agen.random_mismatch(0.5, 5.0);
    agen.set_loading(4.5, 1.0);
  endtask

  // While held: the jammers switch on half a sample before the edge of the round of index
  function automatic void switch_jammers(longint unsigned index);
    foreach (jam[m])
      jam[m].t_on = (smp_next_due[0] + (real'(index - round_index) - 0.5) * smp_period[0]) * 1.0e-9;
  endfunction

  // Edge of every element that the round of index takes
  function automatic longint unsigned edge_of_round(longint unsigned index);
    return round_edge + (index - round_index);
  endfunction

  // Run until the round of index, feed the model exactly up to it and, with hold, on to the
  // element edges taken so far, and stay held
  task automatic run_to(longint unsigned index, bit hold = 0);
    while (round_index < index) begin
      longint unsigned target;
      target = (index - round_index > 8000) ? round_index + 8000 : index;
      wait (smp_edges[0] >= edge_of_round(target) + 20);
      smp_pause();
      feed_rounds(edge_of_round(target));
      if (round_index < index || !hold) smp_resume();
    end
    if (hold) feed_rounds(smp_edges[0]);
  endtask

  task automatic snapshot_sync(longint unsigned tic);
    bit [31:0] value;
    bit [31:0] lo;
    bit [31:0] hi;
    wait_index(tic + 200);
    smp_pause();
    arr_rd(ARR_SNAP_INDEX_LO, lo);
    arr_rd(ARR_SNAP_INDEX_HI, hi);
    check({hi, lo} == tic, $sformatf("snapshot index %0d, the tic at %0d", {hi, lo}, tic));
    arr_rd(ARR_SNAP_POWER, value);
    amodel.power_sync = 1;
    amodel.power_sync_index = tic;
    amodel.power_sync_avg = value;
    amodel_twin.power_sync = 1;
    amodel_twin.power_sync_index = tic;
    amodel_twin.power_sync_avg = value;
    arr_rd(ARR_SNAP_POWER_EXP, value);
    amodel.power_sync_exp = value[4:0];
    amodel_twin.power_sync_exp = value[4:0];
    smp_resume();
  endtask

  task automatic null_case(int target, int jammers, bit cw, real jn_db, bit switched);
    longint unsigned k_tic;
    longint unsigned measure_start;
    longint unsigned now;
    int w_re[];
    int w_im[];
    w_re = new[NP];
    w_im = new[NP];

    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    setup_ring();
    null_scene(jammers, cw, jn_db);
    array_channels(1);
    if (switched) foreach (jam[m]) jam[m].t_on = 1.0e9;
    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    wait_samples(0, 200);
    anchor_array("nulling");
    k_tic = (round_index + 3000) & ~64'd3;
    measure_start = k_tic + ROUNDS_PER_MS;
    if (switched) switch_jammers(measure_start);

    // Beam 0 adapts from identity weights from the tic on
    array_tics(k_tic, ROUNDS_PER_MS);
    wr(REG_TB_CTRL, 32'h10);
    for (int k = 0; k < NP; k++) begin
      w_re[k] = (k == 0) ? 16384 : 0;
      w_im[k] = 0;
    end
    write_beam(0, w_re, w_im, beam_cfg_word(1, 0, STEP, !switched, switched ? 1 : 0));
    arr_wr(ARR_ARM, 32'h1);
    smp_resume();
    send(start_words(0, k_tic + 1000, 0.0), "START on beam 0");
    cmds.running[0] = 1;
    snapshot_sync(k_tic);

    // One millisecond of adaptation, then the measured window; the switched jammer's window
    // starts half a millisecond early to show the power before it
    run_to(switched ? measure_start - ROUNDS_PER_MS / 2 : measure_start);
    bound_open(case_name);
    if (switched) bound_switch(ROUNDS_PER_MS / 2);
    for (int m = 1; m <= measure_ms; m++) begin
      run_to(measure_start + ROUNDS_PER_MS * longint'(m) + 1, 1);
      check_array_regs($sformatf("tic %0d", m));
      smp_resume();
    end

    // Beam 0's buffer stream is the model's only where the design's dumps agree with it
    smp_pause();
    run_array_models();
    read_tb_now(now);
    ring_consume();
    compare_array_channel(0, now - 2 * ROUNDS_PER_MS);
    check(got[0].size() >= measure_ms, $sformatf("%0d dumps on beam 0", got[0].size()));
    smp_resume();
    note($sformatf("weight saturation flags 0x%h, gain of beam 0 %0d after %0d changes", amodel.weight_sat,
                   amodel.gain[0], amodel.gain_changes[0]));
    check(amodel.weight_sat == 0, "a weight saturated in the model");
    bound_run(target);
  endtask

  initial begin
    watchdog_cycles = 12_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "wb1";
    // The make variable NULLING_MS lengthens the measured window outside CI
    if (!$value$plusargs("MEASURE_MS=%d", measure_ms)) measure_ms = array_env("NULLING_MS", "4").atoi();
    note($sformatf("%0d ms measured after 1 ms of adaptation", measure_ms));
    #1;
    array_e2e_init(1);
    case (case_name)
      "wb1": null_case(1, 1, 0, 40.0, 0);
      "wb2": null_case(1, 2, 0, 40.0, 0);
      "wb3": null_case(1, 3, 0, 40.0, 0);
      "cw30": null_case(1, 1, 1, 30.0, 0);
      "cw40": null_case(1, 1, 1, 40.0, 0);
      "gain": null_case(2, 1, 0, 40.0, 0);
      "switch": null_case(3, 1, 0, 40.0, 1);
      default: fail({"unknown case ", case_name});
    endcase

    // Every other check passed, so the run ends on its own verdict for the runner's known failures
    if (errors == 0 && bound_miss != "") begin
      $display("TEST MISSED %s (%0d core cycles)", bound_miss, cycle);
      $finish;
    end
    finish_test();
  end
endmodule
