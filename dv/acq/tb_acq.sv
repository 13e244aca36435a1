// Acquisition engine alone: searches of generated signals, requests, reacquisition and records
// against the model; +CASE=<name> picks the case
module tb_acq;
  import grd_pkg::*;
  import grd_model_pkg::*;

  `include "gen/grd_rng.svh"
  `include "gen/grd_sig_gen.svh"
  `include "grd_acq_tb_util.svh"

`ifdef ACQ_LARGE
  localparam int NP = LARGE_PORTS;
  localparam int POINTS = LARGE_FFT_POINTS;
`else
  localparam int NP = SMALL_PORTS;
  localparam int POINTS = SMALL_FFT_POINTS;
`endif
  localparam real BIN_HZ = 4.092e6 / real'(POINTS);

  // Register offsets
  localparam bit [11:0] ACQ_CTRL = 12'hA00;
  localparam bit [11:0] ACQ_CMD = 12'hA04;
  localparam bit [11:0] ACQ_STATUS = 12'hA08;
  localparam bit [11:0] ACQ_REFUSED = 12'hA48;
  localparam bit [11:0] ACQ_REACQ_DROPS = 12'hA4C;
  localparam bit [11:0] ACQ_CYCLES = 12'hA50;
  localparam bit [11:0] ACQ_RECORDS = 12'hA54;

  // Clock, reset and verdicts
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 20_000_000;
  int              errors = 0;
  string           case_name;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    $display("[cycle %0d] ERROR: %s", cycle, msg);
    if (errors >= 20) begin
      $display("TEST FAILED (%0d errors, stopping)", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check(bit ok, string msg);
    if (!ok) fail(msg);
  endfunction

  function automatic void note(string msg);
    $display("[cycle %0d] %s", cycle, msg);
  endfunction

  // Device under test
  reg_req_t                        reg_req;
  reg_rsp_t                        reg_rsp;
  logic                            smp_valid;
  logic [PORT_W-1:0]               smp_port;
  smp_t                            smp;
  logic [SMP_IDX_W-1:0]            smp_index;
  logic [NP-1:0][SMP_IDX_W-1:0]    wr_index;
  logic [NP-1:0]                   port_up;
  logic [NP-1:0]                   port_down;
  code_rd_req_t                    code_req;
  logic                            code_gnt;
  code_rd_rsp_t                    code_rsp;
  logic                            reacq_valid;
  acq_reacq_t                      reacq;
  logic                            handoff_valid;
  logic                            handoff_ready;
  cmd_t                            handoff_cmd;
  cmd_rsp_t                        handoff_rsp;
  logic                            rec_valid;
  logic                            rec_ready;
  logic [ACQ_BEATS-1:0][AXI_DATA_W-1:0] rec;
  logic                            evt_done;
  logic                            evt_reacq;

  grd_acq #(
      .NUM_PORTS (NP),
      .FFT_POINTS(POINTS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reg_req      (reg_req),
      .o_reg_rsp      (reg_rsp),
      .i_smp_valid    (smp_valid),
      .i_smp_port     (smp_port),
      .i_smp          (smp),
      .i_smp_index    (smp_index),
      .i_wr_index     (wr_index),
      .i_port_up      (port_up),
      .i_port_down    (port_down),
      .o_code_req     (code_req),
      .i_code_gnt     (code_gnt),
      .i_code_rsp     (code_rsp),
      .i_reacq_valid  (reacq_valid),
      .i_reacq        (reacq),
      .o_handoff_valid(handoff_valid),
      .i_handoff_ready(handoff_ready),
      .o_handoff_cmd  (handoff_cmd),
      .i_handoff_rsp  (handoff_rsp),
      .o_rec_valid    (rec_valid),
      .i_rec_ready    (rec_ready),
      .o_rec          (rec),
      .o_evt_done     (evt_done),
      .o_evt_reacq    (evt_reacq)
  );

  // Models and generators
  grd_rng       rng;
  grd_sig_gen   gen;
  grd_acq_model model;
  grd_acq_regs  regs;

  // Register window: one request at a time, answered within 8 cycles
  bit host_busy = 0;

  task automatic reg_access(bit write, bit [11:0] offset, bit [31:0] wdata, output bit [31:0] rdata,
                            output bit error);
    int waited;
    while (host_busy) @(posedge clk);
    host_busy = 1;
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = 12'({4'h0, offset} >> 2);
    reg_req.wdata = wdata;
    @(negedge clk);
    reg_req = '0;
    waited = 0;
    while (reg_rsp.valid !== 1'b1) begin
      if (waited > 8) begin
        fail($sformatf("register 0x%03h: no response within 8 cycles", offset));
        break;
      end
      @(negedge clk);
      waited++;
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(negedge clk);
    host_busy = 0;
  endtask

  // Front end: per-port sample streams in the four-slot round robin
  bit              stream_on[NP];
  real             stream_period[NP];
  real             stream_due[NP];
  longint unsigned w_next[NP];
  smp_t            history[NP][longint unsigned];
  int              erase_pct[NP];
  longint unsigned write_cycle[NP][longint unsigned];
  bit              go_down_req[NP];
  longint unsigned come_up_index[NP];
  bit              come_up_req[NP];

  function automatic longint unsigned w_of(int p);
    return w_next[p];
  endfunction

  // Buffer sample of a port index, false when the testbench never wrote it
  function automatic bit sample_at(int p, longint unsigned index, output smp_t s);
    if (!history[p].exists(index)) return 0;
    s = history[p][index];
    return 1;
  endfunction

  initial begin
    reg_req = '0;
    smp_valid = 1'b0;
    smp_port = '0;
    smp = '0;
    smp_index = '0;
    wr_index = '0;
    port_up = '0;
    port_down = '0;
    reacq_valid = 1'b0;
    reacq = '0;
    handoff_ready = 1'b0;
    handoff_rsp = '0;
    rec_ready = 1'b0;
    for (int p = 0; p < NP; p++) begin
      stream_on[p] = 0;
      stream_period[p] = 4.0;
      stream_due[p] = 0.0;
      w_next[p] = 0;
      erase_pct[p] = 0;
      go_down_req[p] = 0;
      come_up_req[p] = 0;
    end
  end

  // Sample writes change on the falling edge. A port's write index counts the sample being
  // written until the edge that writes it, as the buffer's write pointer does.
  always @(negedge clk) begin : front_end
    int slot;
    smp_valid <= 1'b0;
    port_down <= '0;
    for (int p = 0; p < NP; p++) begin
      if (go_down_req[p]) begin
        go_down_req[p] = 0;
        port_up[p] <= 1'b0;
        port_down[p] <= 1'b1;
      end
      if (come_up_req[p]) begin
        come_up_req[p] = 0;
        w_next[p] = come_up_index[p];
        port_up[p] <= 1'b1;
      end
      wr_index[p] <= w_of(p);
    end
    slot = int'(cycle % 4);
    if (rst_n && slot < NP && stream_on[slot] && port_up[slot] && real'(cycle) >= stream_due[slot]) begin
      bit [3:0] code_i;
      bit [3:0] code_q;
      smp_t s;
      longint unsigned index;
      index = w_of(slot);
      gen.sample(slot, real'(index) / GRD_FS_NOMINAL, code_i, code_q);
      s.erased = erase_pct[slot] != 0 && rng.range(0, 99) < erase_pct[slot];
      s.i = s.erased ? 4'h0 : code_i;
      s.q = s.erased ? 4'h0 : code_q;
      smp_valid <= 1'b1;
      smp_port <= PORT_W'(slot);
      smp <= s;
      smp_index <= index;
      history[slot][index] = s;
      w_next[slot] = index + 1;
      write_cycle[slot][index] = cycle;
      stream_due[slot] += stream_period[slot];
      if (stream_due[slot] < real'(cycle)) stream_due[slot] = real'(cycle);
    end
  end

  task automatic wait_index(int p, longint unsigned index);
    while (w_of(p) <= index) @(posedge clk);
  endtask

  // Code RAM: requests held until granted, data two cycles after the grant
  bit [CODE_WORD_BITS-1:0] code_image[CODE_WORDS];
  int                      code_gnt_pct = 60;
  longint unsigned         code_reads = 0;
  longint unsigned         last_code_read_cycle = 0;
  logic                    grant_allow = 1'b0;
  code_rd_rsp_t            code_pipe[CODE_RD_LAT];
  code_rd_req_t            code_req_q;
  logic                    code_wait_q = 1'b0;

  assign code_gnt = code_req.valid && grant_allow;
  assign code_rsp = code_pipe[CODE_RD_LAT-1];

  initial foreach (code_pipe[i]) code_pipe[i] = '0;

  always @(posedge clk) begin : code_ram
    code_rd_rsp_t rsp;
    rsp = '0;
    if (rst_n) begin
      // A request may be withdrawn (abort), but not moved before its grant
      if (code_wait_q && code_req.valid === 1'b1 && code_req.addr != code_req_q.addr)
        fail("code request moved to another word before its grant");
      if (code_req.valid === 1'b1 && code_gnt) begin
        rsp.valid = 1'b1;
        rsp.data = code_image[code_req.addr];
        code_reads++;
        last_code_read_cycle = cycle;
      end
    end
    code_wait_q <= rst_n && code_req.valid === 1'b1 && !code_gnt;
    code_req_q <= code_req;
    grant_allow <= rst_n && rng.range(0, 99) < code_gnt_pct;
    code_pipe[0] <= rsp;
    for (int i = 1; i < CODE_RD_LAT; i++) code_pipe[i] <= rst_n ? code_pipe[i-1] : '0;
  end

  function automatic void code_to_image(int slot, bit code[]);
    foreach (code[k]) code_image[64*slot+k/CODE_WORD_BITS][k%CODE_WORD_BITS] = code[k];
  endfunction

  function automatic void image_code(int slot, int unsigned len, output bit code[]);
    code = new[len];
    foreach (code[k]) code[k] = code_image[64*slot+k/CODE_WORD_BITS][k%CODE_WORD_BITS];
  endfunction

  // Command checks stand-in: random ready, a verdict some cycles after acceptance
  cmd_reject_e     next_verdict[$];
  cmd_t            handoff_got[$];
  cmd_reject_e     handoff_verdict[$];
  longint unsigned handoff_valid_cycle[$];
  longint unsigned handoff_wait[$];
  int              handoff_ready_pct = 50;
  bit              handoff_seen_valid = 0;
  int              verdict_delay = -1;
  cmd_reject_e     verdict_now;
  longint unsigned valid_since;

  always @(posedge clk) begin : command_checks
    handoff_rsp <= '0;
    if (!rst_n) begin
      verdict_delay = -1;
      handoff_seen_valid = 0;
    end else begin
      if (verdict_delay == 0) begin
        handoff_rsp.valid <= 1'b1;
        handoff_rsp.reject <= verdict_now;
        handoff_wait.push_back(cycle + 1 - valid_since);
        verdict_delay = -1;
      end else if (verdict_delay > 0) begin
        verdict_delay--;
      end
      if (handoff_valid === 1'b1 && !handoff_seen_valid) begin
        handoff_seen_valid = 1;
        valid_since = cycle;
        handoff_valid_cycle.push_back(cycle);
      end
      if (handoff_valid === 1'b1 && handoff_ready === 1'b1) begin
        handoff_got.push_back(handoff_cmd);
        verdict_now = (next_verdict.size() != 0) ? next_verdict.pop_front() : REJ_NONE;
        handoff_verdict.push_back(verdict_now);
        verdict_delay = rng.range(0, 12);
        handoff_seen_valid = 0;
      end
    end
    handoff_ready <= rst_n && verdict_delay < 0 && !(handoff_valid === 1'b1 && handoff_ready === 1'b1) &&
                     rng.range(0, 99) < handoff_ready_pct;
  end

  // Ring writer stand-in: records with backpressure
  grd_acq_rec      got_recs[$];
  longint unsigned rec_valid_cycle[$];
  int              rec_ready_pct = 70;
  bit              rec_seen_valid = 0;
  int unsigned     done_events = 0;
  int unsigned     reacq_events = 0;
  int unsigned     records_taken = 0;

  always @(posedge clk) begin : ring_writer
    if (!rst_n) rec_seen_valid = 0;
    else if (rec_valid === 1'b1 && !rec_seen_valid) begin
      rec_seen_valid = 1;
      rec_valid_cycle.push_back(cycle);
    end
    if (rst_n && rec_valid === 1'b1 && rec_ready === 1'b1) begin
      grd_beat_t beats[ACQ_BEATS];
      grd_acq_rec r;
      foreach (beats[b]) beats[b] = rec[b];
      r = new();
      r.unpack(beats);
      got_recs.push_back(r);
      records_taken++;
      rec_seen_valid = 0;
    end
    if (rst_n && evt_done === 1'b1) done_events++;
    if (rst_n && evt_reacq === 1'b1) reacq_events++;
    rec_ready <= rst_n && rng.range(0, 99) < rec_ready_pct;
  end

  // No record, command or event may be unknown out of reset
  always @(posedge clk)
    if (rst_n && (rec_valid === 1'bx || handoff_valid === 1'bx || evt_done === 1'bx || evt_reacq === 1'bx ||
                  code_req.valid === 1'bx))
      fail("control output unknown out of reset");

  // One search from the testbench's side: the request, what it must produce and when
  class search_t;
    grd_acq_req      req;
    string           what;
    bit              code[];
    bit              hit;
    longint unsigned accept_cycle;
    longint unsigned reacq_first_w;
    grd_acq_status_e end_status;
    grd_sat          sat;
    real             tau_true;
    real             dop_true;
    bit              expect_detect;
    bit              check_detect;
  endclass

  // Refused GO and FLUSH writes, as ACQ_REFUSED counts them
  int unsigned refused_total = 0;

  int unsigned searches_done = 0;
  longint unsigned last_cycles_lo;
  longint unsigned last_cycles_hi;

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model.flush();
    regs.reset();
  endtask

  task automatic start_ports();
    for (int p = 0; p < NP; p++) begin
      come_up_index[p] = 64'(rng.range(0, 100_000)) * 4;
      come_up_req[p] = 1;
      stream_on[p] = 1;
    end
    repeat (4) @(posedge clk);
  endtask

  `include "grd_acq_checks.svh"
  `include "tb_acq_cases.svh"

  initial begin
    grd_acq_cases cases;
    int value;
    if (!$value$plusargs("seed=%d", value)) value = 1;
    if (!$value$plusargs("CASE=%s", case_name)) begin
      $display("TEST FAILED: no case given, run with +CASE=<name>");
      $fatal(1, "no case");
    end
    rng = new(64'(value) ^ 64'h0AC0);
    gen = new(64'(value) ^ 64'h4444, NP);
    model = new(POINTS, NP);
    regs = new(POINTS);
    foreach (code_image[w]) code_image[w] = {rng.next64(), rng.next64(), rng.next64(), rng.next64()};
    $display("case %s, %0d points, %0d ports, seed %0d", case_name, POINTS, NP, value);

    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    cases = new();
    cases.run(case_name);

    // Every record taken was expected, and every record raised its event
    repeat (200) @(posedge clk);
    check(got_recs.size() == 0, $sformatf("%0d records nobody expected", got_recs.size()));
    check(handoff_got.size() == 0, $sformatf("%0d hand-off commands nobody expected", handoff_got.size()));
    check(done_events == records_taken, $sformatf("%0d done events for %0d records", done_events, records_taken));
    if (searches_done == 0) fail("no search finished");
    $display("%0d searches, %0d records", searches_done, records_taken);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
