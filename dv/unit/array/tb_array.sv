// Smoke test of grd_array on its own: beam arithmetic, latency, commit,
// snapshot, covariance and the adaptation's convergence on one jammer
//
// Expected beams come from the combiner's formulas evaluated here on 64-bit
// integers with the weights and gains the test committed. The adaptive case
// checks only that the output power falls and that no weight saturates. With
// +CASE=model the transaction-level model of the array predicts every beam of
// a run with adaptive beams, automatic gains, erasures, commits and
// snapshots, and the registers at its end.
module tb_array #(
    parameter int P = 4
);
  import grd_pkg::*;
  import grd_array_pkg::*;

  localparam int LAT = ARRAY_LAT;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int NUM_PAIRS = P * (P + 1) / 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  arr_smp_t                                 smp_in;
  arr_smp_t                                 smp_out;
  arr_link_t                                link;
  logic      [SMP_IDX_W-1:0]                tic_next;
  reg_req_t                                 reg_req;
  reg_rsp_t                                 reg_rsp;
  arr_ctrl_t                                ctrl;
  logic      [        P-1:0]                commit;
  logic      [        P-1:0][SMP_IDX_W-1:0] commit_index;
  logic                                     irq_down;
  logic                                     irq_limit;

  grd_array #(
      .NUM_PORTS(P)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_smp         (smp_in),
      .o_smp         (smp_out),
      .i_array_up    (1'b1),
      .i_link        (link),
      .i_tic_next    (tic_next),
      .i_reg_req     (reg_req),
      .o_reg_rsp     (reg_rsp),
      .o_ctrl        (ctrl),
      .o_commit      (commit),
      .o_commit_index(commit_index),
      .o_irq_down    (irq_down),
      .o_irq_limit   (irq_limit)
  );

  // Cycle count and watchdog
  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // Register access
  task automatic reg_write(input int offset, input logic [31:0] data, output logic error);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = 1'b1;
    reg_req.addr  = 12'(offset >> 2);
    reg_req.wdata = data;
    @(negedge clk);
    reg_req = '0;
    error   = reg_rsp.error;
    if (!reg_rsp.valid) begin
      $error("no response to the write of 0x%0h", offset);
      errors++;
    end
  endtask

  task automatic reg_read(input int offset, output logic [31:0] data);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr  = 12'(offset >> 2);
    reg_req.wdata = '0;
    @(negedge clk);
    reg_req = '0;
    data    = reg_rsp.rdata;
  endtask

  task automatic write_ok(input int offset, input logic [31:0] data);
    logic error;
    reg_write(offset, data, error);
    if (error) begin
      $error("write of 0x%0h refused", offset);
      errors++;
    end
  endtask

  // Reference state of the beams as committed by the test
  int ref_wr  [P] [P];
  int ref_wi  [P] [P];
  int ref_gain[P];

  function automatic int sat(longint value, longint limit);
    if (value > limit) return int'(limit);
    if (value < -limit) return int'(-limit);
    return int'(value);
  endfunction

  function automatic void beam_ref(input int xi[P], input int xq[P], input int j, output int zr,
                                   output int zi);
    longint sr = 0;
    longint si = 0;
    int s;
    for (int k = 0; k < P; k++) begin
      sr += longint'(ref_wr[j][k]) * xi[k] + longint'(ref_wi[j][k]) * xq[k];
      si += longint'(ref_wr[j][k]) * xq[k] - longint'(ref_wi[j][k]) * xi[k];
    end
    s  = 14 - ref_gain[j];
    zr = sat((sr + (longint'(1) << (s - 1))) >>> s, 32767);
    zi = sat((si + (longint'(1) << (s - 1))) >>> s, 32767);
  endfunction

  // Rounds in and expected beams out
  typedef struct {
    longint cycle;
    int     beam;
    logic   erased;
    int     zr;
    int     zi;
    longint index;
    logic   mark;
  } expect_t;

  expect_t expected[$];
  bit check_beams = 1'b1;
  longint next_index = 1000;
  int beams_seen = 0;

  // Output power of beam 0 over the last rounds
  real power_acc = 0.0;
  int power_count = 0;

  task automatic send_round(input int xi[P], input int xq[P], input logic erased[P], input int gap);
    logic any_erased = 1'b0;
    for (int k = 0; k < P; k++) any_erased |= erased[k];
    repeat (gap * TDM_SLOTS) begin
      @(negedge clk);
      smp_in = '0;
    end
    for (int slot = 0; slot < TDM_SLOTS; slot++) begin
      @(negedge clk);
      smp_in = '0;
      if (slot < P) begin
        smp_in.valid  = 1'b1;
        smp_in.port   = PORT_W'(slot);
        smp_in.erased = erased[slot];
        smp_in.y_i    = erased[slot] ? '0 : ARR_Y_W'(xi[slot]);
        smp_in.y_q    = erased[slot] ? '0 : ARR_Y_W'(xq[slot]);
        smp_in.mark   = (next_index % 7) == slot;
        smp_in.up     = 1'b1;
        smp_in.index  = SMP_IDX_W'(next_index);
        if (check_beams) begin
          expect_t e;
          int zr;
          int zi;
          beam_ref(xi, xq, slot, zr, zi);
          e.cycle  = cycle + LAT;
          e.beam   = slot;
          e.erased = any_erased;
          e.zr     = any_erased ? 0 : zr;
          e.zi     = any_erased ? 0 : zi;
          e.index  = next_index;
          e.mark   = smp_in.mark;
          expected.push_back(e);
        end
      end
    end
    next_index++;
    @(negedge clk);
    smp_in = '0;
  endtask

  // A sample driven after edge c is taken at edge c + 1, and its beam must be
  // seen at edge c + LAT + 1, where the count still reads c + LAT
  always @(posedge clk) begin
    if (rst_n && smp_out.valid) begin
      beams_seen++;
      if (smp_out.port == '0 && !smp_out.erased) begin
        power_acc += real'($signed(smp_out.y_i)) ** 2 + real'($signed(smp_out.y_q)) ** 2;
        power_count++;
      end
      if (check_beams) begin
        expect_t e;
        if (expected.size() == 0) begin
          $error("beam %0d with no round behind it", smp_out.port);
          errors++;
        end else begin
          e = expected.pop_front();
          if (cycle != e.cycle || int'(smp_out.port) != e.beam || smp_out.erased != e.erased
              || int'($signed(
                  smp_out.y_i
              )) != e.zr || int'($signed(
                  smp_out.y_q
              )) != e.zi || longint'(smp_out.index) != e.index || smp_out.mark != e.mark) begin
            $error(
                "beam %0d index %0d: got (%0d, %0d) erased %0b at cycle %0d, want (%0d, %0d) erased %0b index %0d at cycle %0d",
                smp_out.port, smp_out.index, $signed(smp_out.y_i), $signed(smp_out.y_q),
                smp_out.erased, cycle, e.zr, e.zi, e.erased, e.index, e.cycle);
            errors++;
          end
        end
      end
    end
  end

  task automatic drain();
    repeat (4 * LAT) @(negedge clk);
    if (check_beams && expected.size() != 0) begin
      $error("%0d beams never came out", expected.size());
      errors++;
      expected.delete();
    end
  endtask

  function automatic int rand_level();
    return $urandom_range(61440) - 30720;
  endfunction

  // Commit every beam's shadow at once while array mode is off
  task automatic commit_now();
    write_ok('h000, 32'h0000_0080);
    write_ok('h018, (32'd1 << P) - 1);
    repeat (4) @(negedge clk);
  endtask

  task automatic set_beam(input int j, input int wr[P], input int wi[P], input int gain);
    for (int k = 0; k < P; k++) begin
      write_ok('h100 + 'h40 * j + 4 * k, {wi[k][15:0], wr[k][15:0]});
      ref_wr[j][k] = wr[k];
      ref_wi[j][k] = wi[k];
    end
    write_ok('h110 + 'h40 * j, {11'd0, 5'(gain), 3'd0, 1'b0, 4'd0, 2'd0, 2'(j), 1'b0, 1'b0, 2'd0});
    ref_gain[j] = gain;
  endtask

  // Cases
  task automatic case_identity();
    int xi[P];
    int xq[P];
    logic erased[P];
    for (int n = 0; n < 300; n++) begin
      for (int k = 0; k < P; k++) begin
        xi[k]     = rand_level();
        xq[k]     = rand_level();
        erased[k] = $urandom_range(40) == 0;
      end
      send_round(xi, xq, erased, $urandom_range(3) == 0 ? $urandom_range(3) : 0);
    end
    drain();
  endtask

  task automatic case_fixed_weights();
    int wr[P];
    int wi[P];
    int xi[P];
    int xq[P];
    logic erased[P];
    for (int j = 0; j < P; j++) begin
      for (int k = 0; k < P; k++) begin
        wr[k] = int'($urandom_range(65535)) - 32768;
        wi[k] = int'($urandom_range(65535)) - 32768;
      end
      set_beam(j, wr, wi, int'($urandom_range(GAIN_MAX - GAIN_MIN)) + GAIN_MIN);
    end
    commit_now();
    for (int n = 0; n < 300; n++) begin
      for (int k = 0; k < P; k++) begin
        xi[k]     = n < 20 ? (k % 2 ? 30720 : -30720) : rand_level() >>> $urandom_range(8);
        xq[k]     = n < 20 ? (k % 2 ? -30720 : 30720) : rand_level() >>> $urandom_range(8);
        erased[k] = 1'b0;
      end
      send_round(xi, xq, erased, $urandom_range(1));
    end
    drain();
  endtask

  // Arm with array mode on: the shadow waits for the target, refuses writes
  // and lands at the first round at or above it, together with the snapshot
  task automatic case_commit_and_snapshot();
    int wr[P];
    int wi[P];
    int xi[P];
    int xq[P];
    logic erased[P];
    logic error;
    logic [31:0] data;
    longint target;
    int identity_wr[P];
    int identity_wi[P];

    for (int k = 0; k < P; k++) begin
      identity_wr[k] = 0;
      identity_wi[k] = 0;
      wr[k] = int'($urandom_range(32767)) - 16384;
      wi[k] = int'($urandom_range(32767)) - 16384;
    end
    for (int j = 0; j < P; j++) begin
      identity_wr[j] = 16384;
      set_beam(j, identity_wr, identity_wi, 0);
      identity_wr[j] = 0;
    end
    commit_now();

    // Beam 1 armed for a target 30 rounds ahead
    target   = next_index + 30;
    tic_next = SMP_IDX_W'(target);
    for (int k = 0; k < P; k++) begin
      write_ok('h140 + 4 * k, {wi[k][15:0], wr[k][15:0]});
    end
    write_ok('h000, 32'h0000_0081);
    write_ok('h018, 32'h2);
    reg_write('h140, 32'h0, error);
    if (!error) begin
      $error("write to an armed shadow was accepted");
      errors++;
    end
    reg_write('h018, 32'h2, error);
    if (!error) begin
      $error("arm of an armed beam was accepted");
      errors++;
    end
    reg_read('h014, data);
    if (data != 2) begin
      $error("ARRAY_REFUSED is %0d, want 2", data);
      errors++;
    end

    for (int n = 0; n < 60; n++) begin
      for (int k = 0; k < P; k++) begin
        xi[k]     = rand_level();
        xq[k]     = rand_level();
        erased[k] = 1'b0;
      end
      if (next_index == target) begin
        for (int k = 0; k < P; k++) begin
          ref_wr[1][k] = wr[k];
          ref_wi[1][k] = wi[k];
        end
      end
      send_round(xi, xq, erased, 0);
    end
    drain();

    reg_read('h018, data);
    if (data != 0) begin
      $error("beam still armed after its target");
      errors++;
    end
    reg_read('h020, data);
    if (longint'(data) != target) begin
      $error("SNAP_INDEX_LO is %0d, want %0d", data, target);
      errors++;
    end
    for (int k = 0; k < P; k++) begin
      reg_read('h160 + 4 * k, data);
      if (data != {wi[k][15:0], wr[k][15:0]}) begin
        $error("SNAP_W %0d of beam 1 is 0x%08h", k, data);
        errors++;
      end
    end
    write_ok('h000, 32'h0000_0080);
  endtask

  task automatic case_covariance();
    int xi[P];
    int xq[P];
    logic erased[P];
    longint sum_re[NUM_PAIRS];
    longint sum_im[NUM_PAIRS];
    int xa_i[P];
    int xa_q[P];
    int window = 40;
    int taken = 0;
    int pair;
    logic [31:0] data;

    for (int p = 0; p < NUM_PAIRS; p++) begin
      sum_re[p] = 0;
      sum_im[p] = 0;
    end
    write_ok('h040, window);
    for (int n = 0; n < 2 * window; n++) begin
      for (int k = 0; k < P; k++) begin
        xi[k]     = rand_level();
        xq[k]     = rand_level();
        erased[k] = $urandom_range(10) == 0;
        xa_i[k]   = (xi[k] + 128) >>> 8;
        xa_q[k]   = (xq[k] + 128) >>> 8;
      end
      if (taken < window && !(erased.or())) begin
        pair = 0;
        for (int k = 0; k < P; k++) begin
          for (int l = k; l < P; l++) begin
            sum_re[pair] += xa_i[k] * xa_i[l] + xa_q[k] * xa_q[l];
            sum_im[pair] += xa_q[k] * xa_i[l] - xa_i[k] * xa_q[l];
            pair++;
          end
        end
        taken++;
      end
      send_round(xi, xq, erased, 0);
    end
    drain();
    reg_read('h044, data);
    if (data != 1) begin
      $error("COV_SEQ is %0d after one window, want 1", data);
      errors++;
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      reg_read('h080 + 8 * p, data);
      if (longint'($signed(data)) != sum_re[p]) begin
        $error("COV_RE %0d is %0d, want %0d", p, $signed(data), sum_re[p]);
        errors++;
      end
      reg_read('h084 + 8 * p, data);
      if (longint'($signed(data)) != sum_im[p]) begin
        $error("COV_IM %0d is %0d, want %0d", p, $signed(data), sum_im[p]);
        errors++;
      end
    end
    write_ok('h040, 0);
  endtask

  // One CW jammer from a direction: beam 0 adapts with STEP 1 from identity
  task automatic case_adaptive();
    int xi[P];
    int xq[P];
    logic erased[P];
    real phase;
    real first_power;
    real last_power;
    logic [31:0] data;
    int identity_wr[P];
    int identity_wi[P];

    check_beams = 1'b0;
    for (int k = 0; k < P; k++) begin
      identity_wr[k] = k == 0 ? 16384 : 0;
      identity_wi[k] = 0;
    end
    set_beam(0, identity_wr, identity_wi, 0);
    write_ok('h110, {11'd0, 5'd0, 3'd0, 1'b0, 4'd1, 2'd0, 2'd0, 1'b0, 1'b0, 2'd1});
    commit_now();
    write_ok('h008, 32'hFFFF_FFFF);

    for (int n = 0; n < 3000; n++) begin
      for (int k = 0; k < P; k++) begin
        phase     = 0.05 * n + 2.1 * k;
        xi[k]     = int'(12000.0 * $cos(phase)) + int'($urandom_range(400)) - 200;
        xq[k]     = int'(12000.0 * $sin(phase)) + int'($urandom_range(400)) - 200;
        erased[k] = 1'b0;
      end
      if (n == 100) begin
        first_power = power_acc / power_count;
      end
      if (n == 2900) begin
        power_acc   = 0.0;
        power_count = 0;
      end
      if (n == 0) begin
        power_acc   = 0.0;
        power_count = 0;
      end
      send_round(xi, xq, erased, 0);
    end
    repeat (4 * LAT) @(negedge clk);
    last_power = power_acc / power_count;
    $display("adaptive beam 0: power %.1f dB below its start", 10.0 * $log10
             (first_power / last_power));
    if (last_power > first_power / 100.0) begin
      $error("adaptive beam 0 nulled the jammer by less than 20 dB");
      errors++;
    end
    reg_read('h008, data);
    if (data[0]) begin
      $error("a weight of beam 0 saturated at the largest stable step");
      errors++;
    end
    check_beams = 1'b1;
  endtask

  // Link state and events from the ingest, the enable refusal and the flags
  int irq_down_count = 0;

  always @(posedge clk) begin
    if (rst_n && irq_down) irq_down_count++;
  end

  task automatic expect_reg(input int offset, input logic [31:0] want, input string what);
    logic [31:0] data;
    reg_read(offset, data);
    if (data !== want) begin
      $error("%s: register 0x%0h reads 0x%08h, want 0x%08h", what, offset, data, want);
      errors++;
    end
  endtask

  task automatic case_link();
    logic error;
    logic [31:0] refused_before;
    int irq_before;

    reg_read('h014, refused_before);
    irq_before = irq_down_count;
    @(negedge clk);
    link.up       = 1'b1;
    link.unpaired = 1'b1;
    expect_reg('h004, 32'h3, "status while up and unpaired");
    reg_write('h000, 32'h81, error);
    if (!error) begin
      $error("enable while unpaired was accepted");
      errors++;
    end
    expect_reg('h000, 32'h80, "control after a refused enable");
    expect_reg('h014, refused_before + 1, "refusals after a refused enable");
    expect_reg('h008, 32'h100, "flags after a refused enable");

    // Three downs and two pairing errors, one cycle each
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      link.evt_down       = 1'b1;
      link.evt_pair_error = i < 2;
      @(negedge clk);
      link.evt_down       = 1'b0;
      link.evt_pair_error = 1'b0;
    end
    expect_reg('h00C, 32'd3, "downs");
    expect_reg('h010, 32'd2, "pairing errors");
    expect_reg('h008, 32'h300, "flags after pairing errors");
    write_ok('h008, 32'h300);
    expect_reg('h008, 32'h0, "flags after clearing");
    if (irq_down_count - irq_before != 4) begin
      $error("IRQ_ARRAY_DOWN raised %0d times, want 4", irq_down_count - irq_before);
      errors++;
    end

    @(negedge clk);
    link = '0;
    expect_reg('h004, 32'h0, "status while down and paired");
  endtask

  // Every beam against the array model, from reset
  grd_model_pkg::grd_array_model model;
  longint tic_period = 40;

  task automatic model_write(input int offset, input logic [31:0] data);
    logic error;
    bit   want_error;
    want_error = model.reg_write(12'(offset), data, longint'(tic_next));
    reg_write(offset, data, error);
    if (error != want_error) begin
      $error("write of 0x%08h to 0x%0h answered %0b, the model says %0b", data, offset, error,
             want_error);
      errors++;
    end
  endtask

  // With next_close set the next round may follow in the very next frame
  task automatic model_round(input int xi[P], input int xq[P], input logic erased[P], input int gap,
                             input bit next_close = 1'b0);
    int x_i[];
    int x_q[];
    int z_i[4];
    int z_q[4];
    bit z_erased;
    logic any_erased = 1'b0;
    x_i = new[P];
    x_q = new[P];
    for (int k = 0; k < P; k++) begin
      x_i[k] = erased[k] ? 0 : xi[k];
      x_q[k] = erased[k] ? 0 : xq[k];
      any_erased |= erased[k];
    end
    model.round(longint'(next_index), x_i, x_q, any_erased, 1'b0, z_i, z_q, z_erased);
    for (int j = 0; j < P; j++) begin
      ref_wr[j][j] = 16384;
      ref_gain[j]  = 0;
    end
    send_model_round(xi, xq, erased, gap, z_i, z_q, z_erased, next_close);
  endtask

  // As send_round, with the expected beams given
  task automatic send_model_round(input int xi[P], input int xq[P], input logic erased[P],
                                  input int gap, input int z_i[4], input int z_q[4],
                                  input bit z_erased, input bit next_close = 1'b0);
    repeat (gap * TDM_SLOTS) begin
      @(negedge clk);
      smp_in = '0;
    end
    for (int slot = 0; slot < TDM_SLOTS; slot++) begin
      @(negedge clk);
      smp_in = '0;
      if (slot < P) begin
        expect_t e;
        smp_in.valid  = 1'b1;
        smp_in.port   = PORT_W'(slot);
        smp_in.erased = erased[slot];
        smp_in.y_i    = erased[slot] ? '0 : ARR_Y_W'(xi[slot]);
        smp_in.y_q    = erased[slot] ? '0 : ARR_Y_W'(xq[slot]);
        smp_in.up     = 1'b1;
        smp_in.index  = SMP_IDX_W'(next_index);
        e.cycle       = cycle + LAT;
        e.beam        = slot;
        e.erased      = z_erased;
        e.zr          = z_i[slot];
        e.zi          = z_q[slot];
        e.index       = next_index;
        e.mark        = 1'b0;
        expected.push_back(e);
      end
      // The tic moves on once its round has entered, after the edge that took
      // the round's first element
      if (slot == 1 && longint'(tic_next) == next_index) begin
        tic_next = tic_next + SMP_IDX_W'(tic_period);
      end
    end
    next_index++;
    if (!next_close) begin
      @(negedge clk);
      smp_in = '0;
    end
  endtask

  task automatic check_reg(input int offset);
    logic [31:0] data;
    logic [31:0] want;
    want = model.reg_read(12'(offset));
    reg_read(offset, data);
    if (data !== want) begin
      $error("register 0x%0h reads 0x%08h, the model says 0x%08h", offset, data, want);
      errors++;
    end
  endtask

  task automatic case_model();
    int xi[P];
    int xq[P];
    logic erased[P];
    real jam_phase[P];
    real jam_step;
    real pulse;
    int jam_amp;

    model = new(P);
    model.reset();
    model.tic_en     = 1'b1;
    model.tic_first  = 1040;
    model.tic_period = tic_period;
    tic_next         = SMP_IDX_W'(1040);
    next_index       = 1000;

    // Beams: 0 adaptive at the largest stable step with automatic gain, 1
    // adaptive on element 1 at a random step, the rest fixed at random weights
    // with a random fixed or automatic gain
    model_write('h000, {24'd0, 4'($urandom_range(15)), 4'd0});
    for (int j = 0; j < P; j++) begin
      for (int k = 0; k < P; k++) begin
        int wr;
        int wi;
        wr = j < 2 ? (j == k ? 16384 : 0) : int'($urandom_range(32767)) - 16384;
        wi = j < 2 ? 0 : int'($urandom_range(32767)) - 16384;
        model_write('h100 + 'h40 * j + 4 * k, {wi[15:0], wr[15:0]});
      end
    end
    model_write('h110, {11'd0, 5'd0, 3'd0, 1'b1, 4'd1, 2'd0, 2'd0, 2'd0, 2'd1});
    model_write('h150, {11'd0, 5'd2, 3'd0, 1'b0, 4'($urandom_range(6) + 1), 2'd0, 2'd1, 2'd0, 2'd1
                });
    for (int j = 2; j < P; j++) begin
      model_write(
          'h110 + 'h40 * j, {
          11'd0, 5'($urandom_range(8)), 3'd0, 1'($urandom_range(1)), 4'd0, 2'd0, 2'(j), 2'd0, 2'd0
          });
    end
    model_write('h018, (32'd1 << P) - 1);
    model_write('h040, 32'd25);
    model_write('h000, {24'd0, 4'($urandom_range(15)), 4'd1});

    // A CW jammer from a random direction, noise, a pulse and erasures
    jam_step = 0.03 + 0.1 * real'($urandom_range(100)) / 100.0;
    jam_amp  = 4000 + int'($urandom_range(8000));
    for (int k = 0; k < P; k++) jam_phase[k] = 6.283 * real'($urandom_range(1000)) / 1000.0;
    for (int n = 0; n < 1500; n++) begin
      pulse = (n >= 700 && n < 760) ? 3.0 : 1.0;
      for (int k = 0; k < P; k++) begin
        real phase;
        phase     = jam_step * n + jam_phase[k];
        xi[k]     = int'(pulse * jam_amp * $cos(phase)) + int'($urandom_range(2000)) - 1000;
        xq[k]     = int'(pulse * jam_amp * $sin(phase)) + int'($urandom_range(2000)) - 1000;
        erased[k] = $urandom_range(150) == 0;
        if (xi[k] > 30720) xi[k] = 30720;
        if (xi[k] < -30720) xi[k] = -30720;
        if (xq[k] > 30720) xq[k] = 30720;
        if (xq[k] < -30720) xq[k] = -30720;
      end

      // Drive beam 1 unstable with STEP 0 for a while, so that its weights clamp
      if (n == 1000) begin
        for (int k = 0; k < P; k++) model_write('h140 + 4 * k, 32'h8001_7FFF);
        model_write('h150, {11'd0, 5'd0, 3'd0, 1'b0, 4'd0, 2'd0, 2'd1, 1'b0, 1'b0, 2'd1});
        model_write('h018, 32'h2);
      end

      // Rearm beam 1 with new settings now and then, and try a refused write
      if (n % 300 == 150) begin
        model_write('h140, {16'd0, 16'($urandom_range(32767))});
        model_write('h150, {
                    11'd0,
                    5'($urandom_range(4)),
                    3'd0,
                    1'($urandom_range(1)),
                    4'($urandom_range(6) + 1),
                    2'd0,
                    2'd1,
                    1'b0,
                    1'($urandom_range(1)),
                    2'($urandom_range(2))
                    });
        model_write('h110, {
                    11'd0,
                    5'($urandom_range(4)),
                    3'd0,
                    1'($urandom_range(1)),
                    4'($urandom_range(6) + 1),
                    2'd0,
                    2'd0,
                    1'b0,
                    1'($urandom_range(1)),
                    2'($urandom_range(2))
                    });
        model_write('h018, 32'h3);
        model_write('h144, 32'h1234_5678);
      end
      model_round(xi, xq, erased, $urandom_range(4) == 0 ? $urandom_range(2) : 0);
    end
    drain();

    begin
      logic [31:0] flags;
      reg_read('h008, flags);
      $display("model run: ARRAY_FLAGS 0x%08h, %0d snapshots", flags, model.snap_seq);
      if (!flags[1]) begin
        $error("beam 1 at STEP 0 never clamped a weight, so the clamp went unchecked");
        errors++;
      end
    end
    check_reg('h000);
    check_reg('h008);
    check_reg('h014);
    check_reg('h018);
    check_reg('h020);
    check_reg('h024);
    check_reg('h028);
    check_reg('h02C);
    check_reg('h030);
    check_reg('h044);
    for (int i = 0; i < NUM_PAIRS; i++) begin
      check_reg('h080 + 8 * i);
      check_reg('h084 + 8 * i);
    end
    for (int j = 0; j < P; j++) begin
      check_reg('h110 + 'h40 * j);
      check_reg('h114 + 'h40 * j);
      check_reg('h118 + 'h40 * j);
      for (int k = 0; k < P; k++) begin
        check_reg('h100 + 'h40 * j + 4 * k);
        check_reg('h120 + 'h40 * j + 4 * k);
      end
    end
  endtask

  // Snapshot read as software does: SNAP_SEQ polled every cycle, and once it
  // moves, the power, a weight of the last beam and the index, then SNAP_SEQ
  // again. Equal sequence numbers must mean one snapshot.
  typedef struct {
    logic [31:0] power;
    logic [31:0] weight;
    logic [31:0] index;
  } snap_record_t;

  snap_record_t snap_records[int unsigned];
  bit snap_sending = 1'b0;
  int snap_checked = 0;

  task automatic snap_poll();
    int offsets[5];
    logic [31:0] values[5];
    logic [31:0] seq_seen;
    int step;
    int pending_offset;
    offsets        = '{'h028, 'h02C, 'h120 + 'h40 * (P - 1), 'h020, 'h028};
    seq_seen       = '0;
    step           = 0;
    pending_offset = -1;
    while (snap_sending || pending_offset != -1) begin
      @(negedge clk);
      if (pending_offset != -1) begin
        values[step] = reg_rsp.rdata;
        if (step == 0) begin
          if (values[0] != seq_seen) begin
            seq_seen = values[0];
            step     = 1;
          end
        end else if (step < 4) begin
          step++;
        end else begin
          if (values[4] == values[0] && snap_records.exists(values[0])) begin
            snap_record_t want;
            want = snap_records[values[0]];
            snap_checked++;
            if (values[1] != want.power || values[2] != want.weight || values[3] != want.index) begin
              $error(
                  "snapshot %0d read as one: power %0d weight 0x%08h index %0d, the model says %0d, 0x%08h and %0d",
                  values[0], values[1], values[2], values[3], want.power, want.weight, want.index);
              errors++;
            end
          end
          step = 0;
        end
      end
      reg_req = '0;
      pending_offset = -1;
      if (snap_sending) begin
        reg_req.valid  = 1'b1;
        reg_req.addr   = 12'(offsets[step] >> 2);
        pending_offset = offsets[step];
      end
    end
    reg_req = '0;
  endtask

  task automatic case_snap_seq();
    int xi[P];
    int xq[P];
    logic erased[P];
    int unsigned seq_before;

    model = new(P);
    model.reset();
    model.tic_en     = 1'b1;
    model.tic_first  = 1040;
    model.tic_period = tic_period;
    tic_next         = SMP_IDX_W'(1040);
    next_index       = 1000;

    // The last beam takes new weights at the first snapshot round
    for (int k = 0; k < P; k++) begin
      model_write('h100 + 'h40 * (P - 1) + 4 * k, {
                  16'($urandom_range(32767)), 16'($urandom_range(32767))});
    end
    model_write('h000, 32'h0000_0081);
    model_write('h018, 32'(1) << (P - 1));

    snap_sending = 1'b1;
    fork
      snap_poll();
      begin
        for (int n = 0; n < 400; n++) begin
          for (int k = 0; k < P; k++) begin
            xi[k]     = rand_level();
            xq[k]     = rand_level();
            erased[k] = 1'b0;
          end
          seq_before = model.snap_seq;
          model_round(xi, xq, erased, $urandom_range(3) == 0 ? 1 : 0);
          if (model.snap_seq != seq_before) begin
            snap_record_t record;
            record.power = 32'(model.snap_power);
            record.weight = {16'(model.snap_wi[P-1][0]), 16'(model.snap_wr[P-1][0])};
            record.index = model.snap_index[31:0];
            snap_records[model.snap_seq] = record;
          end
        end
        drain();
        snap_sending = 1'b0;
      end
    join
    $display("snapshot reads: %0d of %0d snapshots read as one", snap_checked, model.snap_seq);
    if (snap_checked < int'(model.snap_seq) / 2) begin
      $error("only %0d snapshots were read as one", snap_checked);
      errors++;
    end
    check_reg('h020);
    check_reg('h028);
    check_reg('h02C);
    check_reg('h030);
    for (int j = 0; j < P; j++) begin
      check_reg('h118 + 'h40 * j);
      for (int k = 0; k < P; k++) check_reg('h120 + 'h40 * j + 4 * k);
    end
  endtask

  // A clamp in the update of round c - 3, which lands at the end of round c - 1,
  // sets WEIGHT_SAT although round c commits new weights, for round c one frame
  // after round c - 1 and for a gap between them
  int irq_limit_count = 0;

  always @(posedge clk) begin
    if (rst_n && irq_limit) irq_limit_count++;
  end

  task automatic case_sat_commit();
    int xi[P];
    int xq[P];
    logic erased[P];
    longint commit_round;
    int irq_before;

    model = new(P);
    model.reset();
    tic_period       = 40;
    model.tic_en     = 1'b1;
    model.tic_first  = 1040;
    model.tic_period = tic_period;
    tic_next         = SMP_IDX_W'(1040);
    next_index       = 1000;

    // Beam 1 adaptive on element 1 at STEP 0, with W[1][0] near -2 so that a
    // step down clamps
    for (int k = 0; k < P; k++) begin
      model_write('h140 + 4 * k, k == 0 ? 32'h0000_8001 : (k == 1 ? 32'h0000_4000 : 32'h0));
    end
    model_write('h150, {11'd0, 5'd0, 3'd0, 1'b0, 4'd0, 2'd0, 2'd1, 1'b0, 1'b0, 2'd1});
    model_write('h018, 32'h2);
    repeat (4) @(negedge clk);
    model_write('h000, 32'h0000_0081);

    for (int gap = 0; gap < 2; gap++) begin
      commit_round = 1040 + gap * tic_period;
      irq_before   = irq_limit_count;
      for (int k = 0; k < P; k++) begin
        xi[k]     = 0;
        xq[k]     = 0;
        erased[k] = 1'b0;
      end
      while (next_index < commit_round - 3) model_round(xi, xq, erased, 0);
      xi[0] = 1000;
      xi[1] = 16000;
      model_round(xi, xq, erased, 0);
      xi[0] = 0;
      xi[1] = 0;
      model_round(xi, xq, erased, 0);
      model_write('h018, 32'h2);
      model_round(xi, xq, erased, 0, gap == 0);
      model_round(xi, xq, erased, gap);
      for (int n = 0; n < 4; n++) model_round(xi, xq, erased, 0);
      drain();

      if (model.weight_sat[1] != 1'b1) begin
        $error("gap %0d: the model saw no clamp, so the case checks nothing", gap);
        errors++;
      end
      check_reg('h008);
      check_reg('h018);
      if (irq_limit_count - irq_before != 1) begin
        $error("gap %0d: IRQ_ARRAY_LIMIT raised %0d times, want 1", gap,
               irq_limit_count - irq_before);
        errors++;
      end
      model_write('h008, 32'h0000_000F);
      check_reg('h008);
    end
    for (int k = 0; k < P; k++) check_reg('h160 + 4 * k);
  endtask

  // A beam armed for a far target while EN is set commits when EN is cleared
  task automatic case_arm_disable();
    int xi[P];
    int xq[P];
    logic erased[P];

    model = new(P);
    model.reset();
    tic_next   = SMP_IDX_W'(1_000_000);
    next_index = 1000;
    model_write('h000, 32'h0000_0081);
    for (int k = 0; k < P; k++) begin
      model_write('h100 + 4 * k, {16'($urandom_range(32767)), 16'($urandom_range(32767))});
    end
    model_write('h018, 32'h1);
    for (int n = 0; n < 20; n++) begin
      for (int k = 0; k < P; k++) begin
        xi[k]     = rand_level();
        xq[k]     = rand_level();
        erased[k] = 1'b0;
      end
      if (n == 10) begin
        drain();
        check_reg('h018);
        model_write('h000, 32'h0000_0080);
        repeat (4) @(negedge clk);
        check_reg('h018);
      end
      model_round(xi, xq, erased, 0);
    end
    drain();
  endtask

  // A commit made while EN is clear, between two runs of rounds, discards every
  // update of the beam that has not landed
  task automatic case_commit_off();
    int xi[P];
    int xq[P];
    logic erased[P];

    model = new(P);
    model.reset();
    tic_next   = '1;
    next_index = 1000;
    model_write('h110, {11'd0, 5'd0, 3'd0, 1'b0, 4'd1, 2'd0, 2'd0, 2'd0, 2'd1});
    model_write('h018, 32'h1);
    repeat (4) @(negedge clk);
    for (int n = 0; n < 40; n++) begin
      for (int k = 0; k < P; k++) begin
        real phase;
        phase     = 0.07 * n + 1.3 * k;
        xi[k]     = int'(12000.0 * $cos(phase)) + int'($urandom_range(400)) - 200;
        xq[k]     = int'(12000.0 * $sin(phase)) + int'($urandom_range(400)) - 200;
        erased[k] = 1'b0;
      end
      if (n == 20) begin
        drain();
        model_write('h110, {11'd0, 5'd0, 3'd0, 1'b0, 4'd1, 2'd0, 2'd0, 1'b0, 1'b1, 2'd1});
        model_write('h018, 32'h1);
        repeat (4) @(negedge clk);
      end
      model_round(xi, xq, erased, 0);
    end
    drain();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    smp_in   = '0;
    reg_req  = '0;
    link     = '0;
    tic_next = '1;
    for (int j = 0; j < P; j++) begin
      for (int k = 0; k < P; k++) begin
        ref_wr[j][k] = j == k ? 16384 : 0;
        ref_wi[j][k] = 0;
      end
      ref_gain[j] = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if ($test$plusargs("CASE=model")) begin
      case_model();
    end else if ($test$plusargs("CASE=snap_seq")) begin
      case_snap_seq();
    end else if ($test$plusargs("CASE=commit_off")) begin
      case_commit_off();
    end else if ($test$plusargs("CASE=arm_disable")) begin
      case_arm_disable();
    end else if ($test$plusargs("CASE=sat_commit")) begin
      case_sat_commit();
    end else begin
      case_identity();
      case_fixed_weights();
      case_commit_and_snapshot();
      case_covariance();
      case_adaptive();
      case_link();
    end

    if (errors == 0 && beams_seen > 0) begin
      $display("TEST PASSED: %0d beams", beams_seen);
    end else begin
      $display("TEST FAILED: %0d errors, %0d beams", errors, beams_seen);
    end
    $finish;
  end

endmodule
