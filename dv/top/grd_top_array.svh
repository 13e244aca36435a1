// Array-mode steps of the top-level tests, included after grd_top_harness.svh and grd_e2e.svh

localparam bit [15:0] REG_ARRAY = 16'h4000;
localparam int IRQ_ARRAY_DOWN = 14;
localparam int IRQ_ARRAY_LIMIT = 15;
localparam bit [15:0] REG_NOTCH_CFG = 16'h0124;
localparam bit [15:0] REG_NOTCH_FREQ = 16'h0128;

grd_array_gen      agen;
grd_array_model    amodel;
grd_array_frontend afe;
// The same chain on the generator's twin samples (no satellites), for the SNR estimates
grd_array_model    amodel_twin;
grd_port_model     twin_ports[];
grd_array_frontend afe_twin;
bit                twin_en = 0;

// Next edge of every element to go into a round, and its index
longint unsigned   round_edge;
longint unsigned   round_index;
bit                round_first;
// Edge of element k in a round is round's edge plus this offset (an extra clock edge on an
// element shifts its pairing by one)
int                elem_offset[NP];
// An offset that takes effect from a given edge on
longint unsigned   offset_edge[NP];
int                offset_next[NP];

// Rounds written to the bound's file while it is open
int                bound_fd = 0;
string             bound_path;
// The bound's verdict when the target is unmet on the spread condition alone
string             bound_miss = "";

// Every element on one sample clock, every reset released on one edge; the generator computes
// all elements of an instant together
task automatic array_setup(bit twin = 0);
  agen = new(seed ^ 64'h5A5A, NP);
  gen = agen;
  agen.twin_log_en = twin;
  twin_en = twin;
  for (int p = 0; p < NP; p++) begin
    elem_offset[p] = 0;
    offset_edge[p] = '1;
    offset_next[p] = 0;
    smp_phase[p] = 0.37;
    smp_period[p] = SMP_PERIOD / (1.0 + PPM * 1.0e-6);
  end
  amodel = new(NP);
  amodel_twin = new(NP);
  twin_ports = new[NP];
  foreach (twin_ports[p]) twin_ports[p] = new(p);
endtask

// Models made after fe exists (and again after a core reset)
function automatic void array_models();
  amodel.reset();
  amodel_twin.reset();
  foreach (twin_ports[p]) twin_ports[p].reset();
  afe = new(amodel, fe.ports);
  afe_twin = new(amodel_twin, twin_ports);
endfunction

// Register access, mirrored in the model
task automatic arr_wr(bit [11:0] offset, bit [31:0] value, bit expect_refused = 0, bit unpaired = 0);
  bit [1:0] resp;
  bit [31:0] lo;
  bit [31:0] hi;
  bit refused;
  longint unsigned tic_next;
  tic_next = 0;
  if (offset == ARR_ARM) begin
    rd(REG_TIC_NEXT_LO, lo);
    rd(REG_TIC_NEXT_HI, hi);
    tic_next = {hi, lo};
  end
  axil_write(REG_ARRAY + 16'(offset), value, resp);
  refused = amodel.reg_write(offset, value, tic_next, unpaired);
  void'(amodel_twin.reg_write(offset, value, tic_next, unpaired));
  check(refused == expect_refused, $sformatf("testbench: array write 0x%h refused %0d by the model", offset, refused));
  check(resp == (refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY),
        $sformatf("array write 0x%h of 0x%h answered %0d, the model %0s", offset, value, resp,
                  refused ? "refuses it" : "takes it"));
endtask

task automatic arr_rd(bit [11:0] offset, output bit [31:0] value);
  rd(REG_ARRAY + 16'(offset), value);
endtask

task automatic arr_expect(bit [11:0] offset, string what, bit [31:0] mask = 32'hFFFF_FFFF);
  rd_expect(REG_ARRAY + 16'(offset), amodel.reg_read(offset), what, mask);
endtask

function automatic bit [11:0] beam_reg(int j, bit [11:0] offset);
  return ARR_BEAM + 12'(j * 'h40) + offset;
endfunction

function automatic bit [31:0] beam_cfg_word(int mode, int ref_element, int step, bit gain_auto, int gain,
                                            bit keep = 0);
  return 32'(mode) | (32'(keep) << 2) | (32'(ref_element) << 4) | (32'(step) << 8) | (32'(gain_auto) << 12) |
         (32'(5'(gain)) << 16);
endfunction

task automatic write_beam(int j, int w_re[], int w_im[], bit [31:0] cfg);
  for (int k = 0; k < NP; k++) arr_wr(beam_reg(j, 12'(4 * k)), {16'(w_im[k]), 16'(w_re[k])});
  arr_wr(beam_reg(j, ARR_BEAM_CFG), cfg);
endtask

task automatic array_status(output bit up, output bit unpaired, output bit [3:0] armed);
  bit [31:0] value;
  arr_rd(ARR_STATUS, value);
  up = value[0];
  unpaired = value[1];
  armed = value[11:8];
endtask

task automatic wait_array_up(int max_cycles = 20000);
  bit up;
  bit unpaired;
  bit [3:0] armed;
  longint unsigned limit;
  limit = cycle + longint'(max_cycles);
  do begin
    repeat (20) @(posedge clk);
    array_status(up, unpaired, armed);
    if (cycle > limit) begin
      fail($sformatf("array not up after %0d cycles (UNPAIRED %0d)", max_cycles, unpaired));
      return;
    end
  end while (!up);
endtask

// Tic schedule as the combiner sees it
task automatic array_tics(longint unsigned first, longint unsigned period);
  tic_at(first);
  wr(REG_TIC_PERIOD, 32'(period));
  amodel.tic_first = first;
  amodel.tic_period = period;
  amodel.tic_en = 1;
  amodel_twin.tic_first = first;
  amodel_twin.tic_period = period;
  amodel_twin.tic_en = 1;
endtask

// While held and with the array up: every port at one write index, which the next edge of every
// element takes. The port models take the design's DC estimates, so that DC removal can run
// across the enable, whose drained samples pass no DC stage.
task automatic anchor_array(string what);
  longint unsigned w[NP];
  bit [31:0] value;
  smp_pause();
  read_write_indexes(32'h30, w);
  for (int p = 1; p < NP; p++) begin
    check(w[p] == w[0], $sformatf("%s: beam %0d at index %0d, beam 0 at %0d", what, p, w[p], w[0]));
    check(smp_edges[p] == smp_edges[0], "testbench: elements not on one sample clock");
  end
  for (int p = 0; p < NP; p++) begin
    rd(port_reg(p, REG_DC_EST), value);
    fe.ports[p].dc_i = int'($signed(value[15:0]));
    fe.ports[p].dc_q = int'($signed(value[31:16]));
    twin_ports[p].dc_i = fe.ports[p].dc_i;
    twin_ports[p].dc_q = fe.ports[p].dc_q;
    fe.ports[p].come_up(w[0]);
    twin_ports[p].come_up(w[0]);
    anchor_edge[p] = smp_edges[p];
    anchor_w[p] = w[0];
    fed_edge[p] = smp_edges[p];
  end
  round_edge = smp_edges[0];
  round_index = w[0];
  round_first = 0;
endtask

// Rounds of every edge from round_edge up to (not including) last through the models
function automatic void feed_rounds(longint unsigned last);
  bit [3:0] code_i[];
  bit [3:0] code_q[];
  bit [3:0] twin_i[];
  bit [3:0] twin_q[];
  bit dropped[];
  smp_t beams[ARR_MAX];
  smp_t twin_beams[ARR_MAX];
  code_i = new[NP];
  code_q = new[NP];
  twin_i = new[NP];
  twin_q = new[NP];
  dropped = new[NP];
  for (longint unsigned e = round_edge; e < last; e++) begin
    string line;
    longint edge_k;
    for (int k = 0; k < NP; k++) begin
      if (e >= offset_edge[k]) begin
        elem_offset[k] = offset_next[k];
        offset_edge[k] = '1;
      end
      // A negative offset must be sign-extended, which an unsigned sum would not do
      edge_k = longint'(e) + longint'(elem_offset[k]);
      code_i[k] = smp_log[k][edge_k].i;
      code_q[k] = smp_log[k][edge_k].q;
      dropped[k] = 0;
      if (twin_en) {twin_i[k], twin_q[k]} = agen.twin_log[k][edge_k];
    end
    afe.round(round_index, code_i, code_q, dropped, round_first, beams);
    if (twin_en) afe_twin.round(round_index, twin_i, twin_q, dropped, round_first, twin_beams);
    if (bound_fd != 0) begin
      line = "r ";
      for (int k = 0; k < NP; k++) line = {line, $sformatf("%h%h", code_i[k], code_q[k])};
      line = {line, $sformatf("%h%h%h ", beams[0].erased, beams[0].i, beams[0].q)};
      for (int k = 0; k < NP; k++) line = {line, $sformatf("%h%h", twin_i[k], twin_q[k])};
      $fwrite(bound_fd, "%s%h%h%h\n", line, twin_beams[0].erased, twin_beams[0].i, twin_beams[0].q);
    end
    round_index++;
    round_first = 0;
  end
  if (last > round_edge) round_edge = last;
  for (int p = 0; p < NP; p++) if (last > fed_edge[p]) fed_edge[p] = last;
endfunction

// Rounds up to now, or up to the edge at which the rounds stopped, then every channel's model
// up to the last complete block
task automatic run_array_models(longint unsigned last = 0);
  feed_rounds((last != 0) ? last : smp_edges[0]);
  for (int ch = 0; ch < NC; ch++) begin
    if (runners[ch].cmds.size() == 0) continue;
    runners[ch].run(fe.ports, (fe.ports[cfgs[ch].port].w >> 8) - 1);
  end
endtask

// Live and snapshot registers of every beam against the model, while held
task automatic check_array_regs(string what, bit snapshots = 1);
  arr_expect(ARR_ARM, {what, " ARRAY_ARM"});
  arr_expect(ARR_REFUSED, {what, " ARRAY_REFUSED"});
  arr_expect(ARR_FLAGS, {what, " ARRAY_FLAGS beam bits and REFUSED"}, 32'h1FF);
  for (int j = 0; j < NP; j++) begin
    arr_expect(beam_reg(j, ARR_BEAM_CFG), $sformatf("%s BEAM_CFG %0d", what, j));
    arr_expect(beam_reg(j, ARR_GAIN_STATUS), $sformatf("%s GAIN_STATUS %0d", what, j), 32'hFFFF_001F);
    for (int k = 0; k < NP; k++)
      arr_expect(beam_reg(j, 12'(4 * k)), $sformatf("%s W_SHADOW %0d %0d", what, j, k));
  end
  if (!snapshots) return;
  arr_expect(ARR_SNAP_SEQ, {what, " SNAP_SEQ"});
  arr_expect(ARR_SNAP_INDEX_LO, {what, " SNAP_INDEX_LO"});
  arr_expect(ARR_SNAP_INDEX_HI, {what, " SNAP_INDEX_HI"});
  arr_expect(ARR_SNAP_POWER, {what, " SNAP_POWER"});
  arr_expect(ARR_SNAP_POWER_EXP, {what, " SNAP_POWER_EXP"}, 32'h1F);
  for (int j = 0; j < NP; j++) begin
    arr_expect(beam_reg(j, ARR_SNAP_GAIN), $sformatf("%s SNAP_GAIN %0d", what, j), 32'h1F);
    for (int k = 0; k < NP; k++)
      arr_expect(beam_reg(j, ARR_SNAP_W + 12'(4 * k)), $sformatf("%s SNAP_W %0d %0d", what, j, k));
  end
endtask

task automatic check_covariance(string what);
  arr_expect(ARR_COV_SEQ, {what, " COV_SEQ"});
  for (int i = 0; i < int'(amodel.num_pairs()); i++) begin
    arr_expect(ARR_COV + 12'(8 * i), $sformatf("%s COV_RE %0d", what, i));
    arr_expect(ARR_COV + 12'(8 * i + 4), $sformatf("%s COV_IM %0d", what, i));
  end
endtask

// Channel plan of the array tests: channel c on port c mod NP, tracking satellite c mod 8
// open loop from the generator's truth
function automatic grd_tb_cfg_t array_channel_cfg(int ch);
  grd_tb_cfg_t c;
  int s;
  s = ch % 8;
  c = default_cfg(ch % NP, s, sats[s].len);
  c.shift = 3;
  return c;
endfunction

// Satellites through the array, with their codes loaded and the channel plan written
task automatic array_signal(int count, real cn0_dbhz, real azimuth[], real elevation[]);
  int lens[8] = '{1023, 511, 700, 1000, 1023, 400, 600, 1000};
  for (int s = 0; s < count; s++) begin
    grd_array_src src;
    src = agen.add_sat_dir(s, lens[s], cn0_dbhz, -2500.0 + 1100.0 * s, azimuth[s], elevation[s]);
    sats[s] = src.sat;
    sat_rho[s] = 1.023e6 / GRD_FS_NOMINAL;
    sats[s].chip_rate = sat_rho[s] * GRD_FS_NOMINAL * (1.0 + PPM * 1.0e-6);
    load_code(s, sats[s].code, image);
  end
endtask

task automatic array_e2e_init(bit twin = 0);
  fe = new(NP);
  image = new();
  cmds = new(NC);
  loop_model = new(NC);
  grd_chan_runner::shared_loop = loop_model;
  for (int ch = 0; ch < NC; ch++) runners[ch] = new(ch, image);
  array_setup(twin);
  array_models();
endtask

task automatic array_channels(int count);
  for (int ch = 0; ch < count; ch++) begin
    cfgs[ch] = array_channel_cfg(ch);
    write_shadow(ch, cfgs[ch]);
    cmds.shadow[ch] = to_shadow(cfgs[ch]);
  end
endtask

// Dumps against the model, with the beam-commit flag taken from the model's commits: flag bit 4
// when a commit of the channel's beam lies strictly between the previous dump (or START) and this
// one
task automatic compare_array_channel(int ch, longint unsigned settled_index);
  for (int k = 0; k < runners[ch].dumps.size(); k++) begin
    longint unsigned s;
    longint unsigned e;
    e = runners[ch].dumps[k].index;
    s = 0;
    foreach (runners[ch].cmds[m])
      if (runners[ch].cmds[m].cmd.op == OP_START && runners[ch].cmds[m].cmd.target <= e) s = runners[ch].cmds[m].cmd.target;
    if (k > 0 && runners[ch].dumps[k-1].index >= s) s = runners[ch].dumps[k-1].index;
    if (amodel.beam_commit_between(cfgs[ch].port, s, e)) runners[ch].dumps[k].flags[ARR_DFLAG_BEAM_COMMIT] = 1'b1;
    else runners[ch].dumps[k].flags[ARR_DFLAG_BEAM_COMMIT] = 1'b0;
  end
  compare_channel(ch, settled_index);
endtask

// Bound file: header at the start of the measured window, rounds while open
task automatic bound_open(string name);
  string simulator;
`ifdef VERILATOR
  simulator = "verilator";
`else
  simulator = "sim";
`endif
  bound_path = $sformatf("%s/array_bound/%s_%0dp_%s_%0d.txt", array_build_dir(), name, NP, simulator, seed);
  void'($system({"mkdir -p \"$(dirname '", bound_path, "')\""}));
  bound_fd = $fopen(bound_path, "w");
  if (bound_fd == 0) begin
    fail($sformatf("cannot write %s", bound_path));
    return;
  end
  $fwrite(bound_fd, "case %s\nelements %0d\nref 0\n", name, NP);
  $fwrite(bound_fd, "window %0.17g %0.17g\n", smp_log[0][round_edge].t * 1.0e-9, smp_period[0] * 1.0e-9);
  foreach (agen.sources[s]) begin
    grd_array_src src;
    src = agen.sources[s];
    if (src.kind == ARRAY_SRC_SAT) begin
      string bits;
      bit [3:0] nibble;
      bits = "";
      for (int n = (int'(src.sat.len) + 3) / 4 - 1; n >= 0; n--) begin
        nibble = 0;
        for (int b = 0; b < 4; b++) if (4 * n + b < int'(src.sat.len)) nibble[b] = src.sat.code[4*n+b];
        bits = {bits, $sformatf("%h", nibble)};
      end
      $fwrite(bound_fd, "sat %0d %0d %0.17g %0.17g %0.17g %0.17g %0.3f %0.3f %s\n", src.sat.code_slot, src.sat.len,
              src.sat.chip_rate, src.sat.code_phase0, src.sat.carr_freq, src.sat.carr_phase0, src.azimuth_deg,
              src.elevation_deg, bits);
    end else
      $fwrite(bound_fd, "jammer %0d %0.3f %0.3f %0.6g %0.6g\n", src.kind, src.azimuth_deg, src.elevation_deg,
              src.power, src.freq);
  end
endtask

function automatic void bound_switch(longint unsigned round_number);
  if (bound_fd != 0) $fwrite(bound_fd, "switch %0d\n", round_number);
endfunction

// The bound prints each figure and its limit, and leaves its verdict word in a file. A miss on
// the spread condition alone is kept for the test's verdict, and anything else short of "met"
// fails. The word is read because Verilator's $system gives 0 for a script killed by a signal.
task automatic bound_run(int target);
  string verdict_path;
  string verdict;
  int status;
  int fd;
  if (bound_fd == 0) begin
    fail($sformatf("target %0d: no bound file open", target));
    return;
  end
  $fclose(bound_fd);
  bound_fd = 0;
  verdict_path = {bound_path, ".verdict"};
  void'($system({"rm -f '", verdict_path, "'"}));
  status = $system($sformatf("python3 dv/array/pi_bound.py --target %0d --verdict %s %s", target, verdict_path,
                             bound_path));

  verdict = "";
  fd = $fopen(verdict_path, "r");
  if (fd != 0) begin
    void'($fscanf(fd, "%s", verdict));
    $fclose(fd);
  end
  if (status == 0 && verdict == "met") return;
  if (status == 1 && (verdict == "spread" || verdict == "within-spread")) begin
    note($sformatf("target %0d unmet on the spread condition (%s)", target, verdict));
    bound_miss = verdict;
    return;
  end
  fail($sformatf("target %0d missed, or the double-precision bound failed or could not run (verdict '%s', exit %0d)",
                 target, verdict, status));
endtask

// The records go below the make variable BUILD when it was given. The simulators offer no
// getenv, so the environment is read from the process.
function automatic string array_env(string name, string fallback);
  int fd;
  int ch;
  string entry;
  string prefix;
  prefix = {name, "="};
  fd = $fopen("/proc/self/environ", "r");
  if (fd == 0) return fallback;
  entry = "";
  do begin
    ch = $fgetc(fd);
    if (ch <= 0) begin
      if (entry.len() > prefix.len() && entry.substr(0, prefix.len() - 1) == prefix) begin
        $fclose(fd);
        return entry.substr(prefix.len(), entry.len() - 1);
      end
      entry = "";
    end else entry = $sformatf("%s%c", entry, ch);
  end while (ch >= 0);
  $fclose(fd);
  return fallback;
endfunction

function automatic string array_build_dir();
  return array_env("BUILD", "build");
endfunction
