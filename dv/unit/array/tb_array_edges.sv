// Array combiner at its limits: committed gains outside the gain range,
// automatic gains held at a limit, saturating beams and reduced beams, and
// adaptive beams whose steps and weights clamp
//
// Every beam of every round and the registers at the end are checked against
// the transaction-level model of the array.
module tb_array_edges #(
    parameter int P = 4
);
  import grd_pkg::*;
  import grd_array_pkg::*;

  localparam int LAT = ARRAY_LAT;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int NUM_PAIRS = P * (P + 1) / 2;
  localparam int FULL_SCALE = 30720;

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

  int irq_limit_count = 0;

  always @(posedge clk) begin
    if (rst_n && irq_limit) irq_limit_count++;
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

  // Model and its register image
  grd_model_pkg::grd_array_model model;
  longint tic_period = 40;
  longint next_index = 1000;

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

  task automatic check_reg(input int offset, input string what);
    logic [31:0] data;
    logic [31:0] want;
    want = model.reg_read(12'(offset));
    reg_read(offset, data);
    if (data !== want) begin
      $error("%s: register 0x%0h reads 0x%08h, the model says 0x%08h", what, offset, data, want);
      errors++;
    end
  endtask

  // Registers the model predicts while no round flows
  int check_offsets[] = '{'h000, 'h008, 'h014, 'h018, 'h020, 'h024, 'h028, 'h02C, 'h030, 'h044};

  task automatic check_all_regs(input string what);
    foreach (check_offsets[i]) check_reg(check_offsets[i], what);
    for (int i = 0; i < NUM_PAIRS; i++) begin
      check_reg('h080 + 8 * i, what);
      check_reg('h084 + 8 * i, what);
    end
    for (int j = 0; j < P; j++) begin
      check_reg('h110 + 'h40 * j, what);
      check_reg('h114 + 'h40 * j, what);
      check_reg('h118 + 'h40 * j, what);
      for (int k = 0; k < P; k++) begin
        check_reg('h100 + 'h40 * j + 4 * k, what);
        check_reg('h120 + 'h40 * j + 4 * k, what);
      end
    end
  endtask

  // Beam word of a beam's configuration
  function automatic logic [31:0] cfg_word(input int mode, input bit keep, input int ref_element,
                                           input int step, input bit gain_auto, input int gain);
    return {
      11'd0, 5'(gain), 3'd0, gain_auto, 4'(step), 2'd0, 2'(ref_element), 1'b0, keep, 2'(mode)
    };
  endfunction

  // Expected beams, in the order they leave
  typedef struct {
    longint cycle;
    int     beam;
    logic   erased;
    int     zr;
    int     zi;
    longint index;
  } expect_t;

  expect_t expected[$];
  int beams_seen = 0;
  int beams_saturated = 0;

  // A sample driven after edge c is taken at edge c + 1, and its beam must be
  // seen at edge c + LAT + 1, where the count still reads c + LAT
  always @(posedge clk) begin
    if (rst_n && smp_out.valid) begin
      expect_t e;
      beams_seen++;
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
            )) != e.zi || longint'(smp_out.index) != e.index) begin
          $error(
              "beam %0d index %0d: got (%0d, %0d) erased %0b at cycle %0d, want (%0d, %0d) erased %0b index %0d at cycle %0d",
              smp_out.port, smp_out.index, $signed(smp_out.y_i), $signed(smp_out.y_q),
              smp_out.erased, cycle, e.zr, e.zi, e.erased, e.index, e.cycle);
          errors++;
        end
      end
    end
  end

  // One round through the model and the combiner
  task automatic model_round(input int xi[P], input int xq[P], input logic erased[P],
                             input int gap);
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
      if (!z_erased && (z_i[j] == 32767 || z_i[j] == -32767 || z_q[j] == 32767
                        || z_q[j] == -32767)) begin
        beams_saturated++;
      end
    end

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
        expected.push_back(e);
      end
      // The tic moves on once its round has entered, after the edge that took
      // the round's first element
      if (slot == 1 && longint'(tic_next) == next_index) begin
        tic_next = tic_next + SMP_IDX_W'(tic_period);
      end
    end
    next_index++;
    @(negedge clk);
    smp_in = '0;
  endtask

  task automatic drain();
    repeat (4 * LAT) @(negedge clk);
    if (expected.size() != 0) begin
      $error("%0d beams never came out", expected.size());
      errors++;
      expected.delete();
    end
  endtask

  function automatic int clip(int value);
    if (value > FULL_SCALE) return FULL_SCALE;
    if (value < -FULL_SCALE) return -FULL_SCALE;
    return value;
  endfunction

  function automatic int rand_signed(int limit);
    return int'($urandom_range(2 * limit)) - limit;
  endfunction

  // Rounds of noise at a level, with rare erasures
  task automatic noise_rounds(input int count, input int level);
    int xi[P];
    int xq[P];
    logic erased[P];
    for (int n = 0; n < count; n++) begin
      for (int k = 0; k < P; k++) begin
        xi[k]     = clip(rand_signed(level));
        xq[k]     = clip(rand_signed(level));
        erased[k] = $urandom_range(200) == 0;
      end
      model_round(xi, xq, erased, $urandom_range(5) == 0 ? $urandom_range(2) : 0);
    end
  endtask

  // Wait for the armed beams to commit at the next tic, with rounds flowing
  task automatic rounds_to_commit(input int level);
    logic [31:0] armed;
    int rounds = 0;
    do begin
      noise_rounds(1, level);
      rounds++;
      reg_read('h018, armed);
    end while (armed != 0 && rounds < 4 * tic_period);
    if (armed != 0) begin
      $error("beams 0x%0h still armed after %0d rounds", armed, rounds);
      errors++;
    end
  endtask

  // Start of every case: the model from reset, tics every 40 rounds
  task automatic model_start();
    model            = new(P);
    model.tic_en     = 1'b1;
    model.tic_first  = 1040;
    model.tic_period = tic_period;
    tic_next         = SMP_IDX_W'(1040);
    next_index       = 1000;
  endtask

  // Gains outside -8 to 12 are committed as the nearest limit, and an
  // automatic gain committed above 12 stays there on silent rounds and raises
  // the limit flag
  task automatic case_gain_clamp();
    int out_of_range[] = '{13, 14, 15, -9, -12, -16};
    int gain;

    model_start();

    // Fixed gains, committed at once while array mode is off
    model_write('h000, {24'd0, 4'($urandom_range(15)), 4'd0});
    for (int j = 0; j < P; j++) begin
      for (int k = 0; k < P; k++) begin
        int wr;
        int wi;
        wr = int'($urandom_range(65535)) - 32768;
        wi = int'($urandom_range(65535)) - 32768;
        model_write('h100 + 'h40 * j + 4 * k, {wi[15:0], wr[15:0]});
      end
      gain = out_of_range[$urandom_range(out_of_range.size()-1)];
      model_write('h110 + 'h40 * j, cfg_word(0, 1'b0, j, 0, 1'b0, gain));
    end
    model_write('h018, (32'd1 << P) - 1);
    repeat (4) @(negedge clk);
    for (int j = 0; j < P; j++) check_reg('h114 + 'h40 * j, "fixed gain outside the range");

    // Full-scale and quiet rounds through the clamped gains
    model_write('h000, {24'd0, 4'($urandom_range(15)), 4'd1});
    noise_rounds(60, FULL_SCALE);
    noise_rounds(60, 200);
    noise_rounds(60, 4000);

    // Automatic gains from beyond each end. Silent rounds hold a gain of 12 at
    // its limit, which sets the limit flag, and raise a gain of -8. No input
    // can hold a gain at -8, because even full-scale elements through the
    // largest weights leave a beam far below the average that steps it down.
    model_write('h008, 32'h0000_00FF);
    for (int j = 0; j < P; j++) begin
      for (int k = 0; k < P; k++) begin
        model_write('h100 + 'h40 * j + 4 * k, j == k ? 32'h0000_4000 : 32'h0);
      end
      gain = j % 2 == 0 ? 15 : -16;
      model_write('h110 + 'h40 * j, cfg_word(0, 1'b0, j, 0, 1'b1, gain));
    end
    model_write('h018, (32'd1 << P) - 1);
    rounds_to_commit(100);
    for (int j = 0; j < P; j++) check_reg('h114 + 'h40 * j, "automatic gain after its commit");
    irq_limit_count = 0;
    noise_rounds(400, 0);
    noise_rounds(300, FULL_SCALE);
    drain();

    check_all_regs("gain clamp");
    begin
      logic [31:0] flags;
      reg_read('h008, flags);
      $display("gain clamp: ARRAY_FLAGS 0x%08h, %0d limit interrupts, %0d saturated beams", flags,
               irq_limit_count, beams_saturated);
      if (flags[4+:P] == '0 || irq_limit_count == 0) begin
        $error("no beam reached a gain limit, so the limit flag went unchecked");
        errors++;
      end
      if (beams_saturated == 0) begin
        $error("no beam saturated, so the beam clamp went unchecked");
        errors++;
      end
    end
  endtask

  // Adaptive beams at STEP 0, past the largest stable step, on a strong
  // jammer and on quiet rounds, so that the reduced beams saturate and the
  // weight steps and weights clamp
  task automatic case_saturate();
    int xi[P];
    int xq[P];
    logic erased[P];
    real jam_phase[P];
    real jam_step;

    model_start();
    model_write('h000, {24'd0, 4'($urandom_range(4) + 1), 4'd0});
    for (int j = 0; j < P; j++) begin
      for (int k = 0; k < P; k++) begin
        int wr;
        int wi;
        wr = j == k ? 16384 : int'($urandom_range(65535)) - 32768;
        wi = j == k ? 0 : int'($urandom_range(65535)) - 32768;
        model_write('h100 + 'h40 * j + 4 * k, {wi[15:0], wr[15:0]});
      end
      model_write('h110 + 'h40 * j, cfg_word(
                  1, 1'b0, j, j % 2 == 0 ? 0 : $urandom_range(3), 1'b0, $urandom_range(4)));
    end
    model_write('h018, (32'd1 << P) - 1);
    model_write('h040, 32'd30);
    model_write('h000, {24'd0, 4'($urandom_range(4) + 1), 4'd1});

    jam_step = 0.02 + 0.1 * real'($urandom_range(100)) / 100.0;
    for (int k = 0; k < P; k++) jam_phase[k] = 6.283 * real'($urandom_range(1000)) / 1000.0;
    for (int n = 0; n < 1200; n++) begin
      int amp;
      amp = (n / 150) % 2 == 0 ? FULL_SCALE : 300;
      for (int k = 0; k < P; k++) begin
        real phase;
        phase     = jam_step * n + jam_phase[k];
        xi[k]     = clip(int'(amp * $cos(phase)) + rand_signed(amp / 16));
        xq[k]     = clip(int'(amp * $sin(phase)) + rand_signed(amp / 16));
        erased[k] = $urandom_range(300) == 0;
      end

      // Weights set to the largest values now and then, which the next
      // update drives past the clamp
      if (n % 300 == 100) begin
        for (int k = 0; k < P; k++) model_write('h100 + 4 * k, 32'h8001_7FFF);
        model_write('h110, cfg_word(1, 1'b0, 0, 0, 1'b0, 0));
        model_write('h018, 32'h1);
      end
      model_round(xi, xq, erased, $urandom_range(4) == 0 ? $urandom_range(2) : 0);
    end
    drain();

    check_all_regs("saturate");
    begin
      logic [31:0] flags;
      reg_read('h008, flags);
      $display("saturate: ARRAY_FLAGS 0x%08h, %0d snapshots, %0d saturated beams", flags,
               model.snap_seq, beams_saturated);
      if (!flags[0]) begin
        $error("beam 0 at STEP 0 never clamped, so the clamp went unchecked");
        errors++;
      end
    end
  endtask

  initial begin
    int seed;
    string case_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "gain_clamp";
    void'($urandom(seed));
    smp_in   = '0;
    reg_req  = '0;
    link     = '0;
    tic_next = '1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (case_name)
      "gain_clamp": case_gain_clamp();
      "saturate":   case_saturate();
      default: begin
        $error("unknown case %s", case_name);
        errors++;
      end
    endcase

    if (errors == 0 && beams_seen > 0) begin
      $display("TEST PASSED: %0d beams", beams_seen);
    end else begin
      $display("TEST FAILED: %0d errors, %0d beams", errors, beams_seen);
    end
    $finish;
  end

endmodule
