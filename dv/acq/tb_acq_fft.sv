// Acquisition FFT alone: streams of transforms against the model, bound against NumPy
module tb_acq_fft;
  import grd_pkg::*;
  import grd_model_pkg::*;

  `include "gen/grd_rng.svh"
  `include "grd_acq_tb_util.svh"

`ifdef ACQ_LARGE
  localparam int POINTS = LARGE_FFT_POINTS;
  localparam bit [12:0] MASK_DATA = 13'h00AA;
  localparam bit [12:0] MASK_CODE = 13'h02AA;
`else
  localparam int POINTS = SMALL_FFT_POINTS;
  localparam bit [12:0] MASK_DATA = 13'h002A;
  localparam bit [12:0] MASK_CODE = 13'h00AA;
`endif
  // The inverse transform halves at every stage
  localparam bit [12:0] MASK_INV = 13'h1FFF;
  localparam int LOG2 = $clog2(POINTS);

  typedef struct {
    bit [12:0] mask;
    int        re[];
    int        im[];
    int        gap;
    bit        bound;
  } fft_job_t;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               in_start = 1'b0;
  logic        [12:0] in_mask = '0;
  logic signed [15:0] in_re = '0;
  logic signed [15:0] in_im = '0;
  logic               out_start;
  logic signed [15:0] out_re;
  logic signed [15:0] out_im;

  always #1.25 clk = ~clk;

  grd_acq_fft #(
      .POINTS(POINTS)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(in_start),
      .i_mask (in_mask),
      .i_re   (in_re),
      .i_im   (in_im),
      .o_start(out_start),
      .o_re   (out_re),
      .o_im   (out_im)
  );

  grd_rng          rng;
  grd_acq_fft      model;
  fft_job_t        jobs[$];
  fft_job_t        pending[$];
  int              errors = 0;
  int              transforms_checked = 0;
  int              bound_fd = 0;
  bit              dump_all = 0;
  longint unsigned cycle = 0;
  longint unsigned start_cycle[$];
  longint unsigned latency[$];
  string           case_name;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    $display("[cycle %0d] ERROR: %s", cycle, msg);
    if (errors >= 20) begin
      $display("TEST FAILED (%0d errors, stopping)", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int clip(real x, int limit);
    int v;
    v = int'(x);
    if (v > limit) return limit;
    if (v < -limit) return -limit;
    return v;
  endfunction

  // Input patterns
  function automatic fft_job_t noise_job(real sigma, int limit, bit [12:0] mask, int gap, bit bound);
    fft_job_t j;
    j.mask = mask;
    j.re = new[POINTS];
    j.im = new[POINTS];
    foreach (j.re[i]) begin
      j.re[i] = clip(sigma * rng.gauss(), limit);
      j.im[i] = clip(sigma * rng.gauss(), limit);
    end
    j.gap = gap;
    j.bound = bound;
    return j;
  endfunction

  function automatic fft_job_t full_scale_job(bit [12:0] mask, int gap);
    fft_job_t j;
    j = noise_job(0.0, 0, mask, gap, 0);
    foreach (j.re[i]) begin
      j.re[i] = int'($signed(16'(rng.next32())));
      j.im[i] = int'($signed(16'(rng.next32())));
    end
    return j;
  endfunction

  // A tone at a whole or fractional bin, or an impulse, at an amplitude
  function automatic fft_job_t tone_job(real bin, real amplitude, bit [12:0] mask, int gap);
    fft_job_t j;
    j = noise_job(0.0, 0, mask, gap, 0);
    foreach (j.re[i]) begin
      real phase;
      phase = 6.283185307179586 * bin * real'(i) / real'(POINTS);
      j.re[i] = clip(amplitude * $cos(phase), 32767);
      j.im[i] = clip(amplitude * $sin(phase), 32767);
    end
    return j;
  endfunction

  function automatic fft_job_t impulse_job(int position, int value, bit [12:0] mask, int gap);
    fft_job_t j;
    j = noise_job(0.0, 0, mask, gap, 0);
    j.re[position] = value;
    j.im[position] = (value == -32768) ? 32767 : -value;
    return j;
  endfunction

  // Expected output of a job, output t at position t
  function automatic void expect_job(fft_job_t j, output int re[], output int im[]);
    foreach (j.re[i]) begin
      model.re[i] = j.re[i];
      model.im[i] = j.im[i];
    end
    model.run(j.mask);
    re = model.re;
    im = model.im;
  endfunction

  // Driver: jobs back to back or with gaps of random values
  task automatic drive();
    while (jobs.size() != 0) begin
      fft_job_t j;
      j = jobs.pop_front();
      pending.push_back(j);
      for (int i = 0; i < POINTS; i++) begin
        @(negedge clk);
        if (i == 0) start_cycle.push_back(cycle);
        in_start = (i == 0);
        in_mask = j.mask;
        in_re = 16'(j.re[i]);
        in_im = 16'(j.im[i]);
      end
      for (int g = 0; g < j.gap; g++) begin
        @(negedge clk);
        in_start = 1'b0;
        in_mask = 13'(rng.next32());
        in_re = 16'(rng.next32());
        in_im = 16'(rng.next32());
      end
    end
    @(negedge clk);
    in_start = 1'b0;
  endtask

  // Monitor: every o_start opens one transform's output, checked point by point
  task automatic collect(int count);
    for (int n = 0; n < count; n++) begin
      fft_job_t j;
      int exp_re[];
      int exp_im[];
      int mismatches;
      do @(posedge clk); while (out_start !== 1'b1);
      if (pending.size() == 0) begin
        fail("o_start with no transform outstanding");
        return;
      end
      j = pending.pop_front();
      latency.push_back(cycle - start_cycle.pop_front());
      expect_job(j, exp_re, exp_im);
      mismatches = 0;
      for (int t = 0; t < POINTS; t++) begin
        if (t > 0) begin
          @(posedge clk);
          if (out_start === 1'b1) fail($sformatf("transform %0d: o_start again at output %0d", n, t));
        end
        if (out_re !== 16'(exp_re[t]) || out_im !== 16'(exp_im[t])) begin
          if (mismatches < 5)
            fail($sformatf("transform %0d mask %h output %0d (bin %0d): got (%0d, %0d), model (%0d, %0d)", n,
                           j.mask, t, grd_acq_fft::bitrev(t, LOG2), out_re, out_im, exp_re[t], exp_im[t]));
          mismatches++;
        end
        if ((j.bound || dump_all) && bound_fd != 0)
          $fwrite(bound_fd, "out %0d %0d %0d %0d\n", n, t, out_re, out_im);
      end
      if (mismatches > 0) $display("transform %0d: %0d outputs differ from the model", n, mismatches);
      transforms_checked++;
    end
  endtask

  function automatic void write_inputs(int number, fft_job_t j);
    $fwrite(bound_fd, "job %0d %0d\n", number, j.mask);
    foreach (j.re[i]) $fwrite(bound_fd, "in %0d %0d %0d %0d\n", number, i, j.re[i], j.im[i]);
  endfunction

  // Cases
  task automatic build_case();
    case (case_name)
      // Gaussian noise at the data mask, against a double-precision FFT
      "bound": begin
        for (int k = 0; k < ((POINTS == 8192) ? 4 : 8); k++) jobs.push_back(noise_job(600.0, 4095, MASK_DATA, 0, 1));
      end
      // Every mask of the build, random masks, full-scale inputs, tones and impulses, with and
      // without gaps
      "masks": begin
        jobs.push_back(noise_job(600.0, 4095, MASK_CODE, 0, 0));
        jobs.push_back(noise_job(3000.0, 32767, MASK_INV, 3, 0));
        jobs.push_back(full_scale_job(MASK_INV, 0));
        // An inverse input of a strong signal: components up to 2^14 after the block exponent
        jobs.push_back(tone_job(7.0, 16384.0, MASK_INV, 0));
        jobs.push_back(impulse_job(3, 16384, MASK_INV, 2));
        jobs.push_back(full_scale_job(13'h0000, 1));
        jobs.push_back(full_scale_job(13'h1FFF, 0));
        jobs.push_back(tone_job(3.0, 3000.0, MASK_DATA, 17));
        jobs.push_back(tone_job(-5.5, 6000.0, MASK_CODE, 0));
        jobs.push_back(tone_job(POINTS / 2 - 1, 30000.0, 13'h0000, 0));
        jobs.push_back(impulse_job(0, 32767, 13'h0000, 0));
        jobs.push_back(impulse_job(POINTS - 1, -32768, 13'h0000, 5));
        jobs.push_back(impulse_job(POINTS / 3, 20000, MASK_DATA, 0));
        for (int k = 0; k < 3; k++) jobs.push_back(noise_job(8000.0, 32767, 13'(rng.next32()), rng.range(0, 40), 0));
        jobs.push_back(noise_job(600.0, 4095, MASK_DATA, POINTS + 7, 0));
        jobs.push_back(noise_job(600.0, 4095, MASK_DATA, 0, 0));
      end
      default: begin
        $display("TEST FAILED: unknown case '%s'", case_name);
        $fatal(1, "unknown case");
      end
    endcase
  endtask

  // Reset inside a transform: nothing of it comes out, and the next transforms are exact
  task automatic reset_inside();
    fft_job_t j;
    j = noise_job(600.0, 4095, MASK_DATA, 0, 0);
    for (int i = 0; i < POINTS / 2 + 13; i++) begin
      @(negedge clk);
      in_start = (i == 0);
      in_mask = j.mask;
      in_re = 16'(j.re[i]);
      in_im = 16'(j.im[i]);
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    in_start = 1'b0;
    rst_n = 1'b1;
    repeat (2 * POINTS) begin
      @(posedge clk);
      if (out_start === 1'b1) fail("o_start of a transform cut by the reset");
    end
  endtask

  initial begin
    int value;
    int total;
    string out_file;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    if (!$value$plusargs("CASE=%s", case_name)) begin
      $display("TEST FAILED: no case given, run with +CASE=<name>");
      $fatal(1, "no case");
    end
    rng = new(64'(value) ^ 64'h5A5A);
    model = new(POINTS);
    $display("case %s, %0d points, seed %0d", case_name, POINTS, value);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (case_name == "reset") begin
      reset_inside();
      case_name = "masks";
    end
    build_case();

    dump_all = $test$plusargs("DUMP");
    if (case_name == "bound" || dump_all) begin
      out_file = records_file($sformatf("fft_bound_%0d", POINTS), value);
      bound_fd = $fopen(out_file, "w");
      if (bound_fd == 0) $fatal(1, "cannot write %s", out_file);
      $fwrite(bound_fd, "points %0d\n", POINTS);
      foreach (jobs[k]) write_inputs(k, jobs[k]);
    end

    total = jobs.size();
    fork
      drive();
      collect(total);
    join_any
    begin
      longint unsigned limit;
      limit = cycle + 64'(4 * POINTS + 4096);
      while (transforms_checked < total && cycle < limit) @(posedge clk);
    end
    disable fork;
    if (transforms_checked != total) fail($sformatf("%0d of %0d transforms came out", transforms_checked, total));
    if (latency.size() > 0) begin
      latency.sort();
      $display("latency from the first input to the first output: %0d to %0d cycles", latency[0],
               latency[latency.size()-1]);
    end

    if (bound_fd != 0) $fclose(bound_fd);
    if (case_name == "bound") begin
      if ($system({"python3 dv/acq/fft_check.py ", out_file}) != 0) fail("dv/acq/fft_check.py failed or could not run");
    end
    $display("%0d transforms checked", transforms_checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
