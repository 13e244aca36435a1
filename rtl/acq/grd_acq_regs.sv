// Acquisition registers, request checks and the reacquisition queue
//
// A GO write or the oldest queued reacquisition request runs through a short
// check pipeline, which derives the search sizes and gives the verdict in its
// last stage, in the same cycle as the late check against the port's write
// index. An accepted request leaves as one pulse with the whole request; a
// refused GO answers SLVERR and a refused reacquisition request leaves with
// its status so that a record is written for it.
module grd_acq_regs
  import grd_pkg::*;
  import grd_acq_pkg::*;
#(
    parameter  int NUM_PORTS  = LARGE_PORTS,
    parameter  int FFT_POINTS = LARGE_FFT_POINTS,
    localparam int LOG2       = $clog2(FFT_POINTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register window
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Port state, registered in the acquisition engine
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input logic [NUM_PORTS-1:0]                i_port_up,

    // Reacquisition requests
    input  logic       i_reacq_valid,
    input  acq_reacq_t i_reacq,
    output logic       o_evt_reacq,

    // Engine control
    input  logic        i_busy,
    output logic        o_request,
    output acq_req_t    o_req,
    output acq_status_e o_req_status,
    output logic        o_abort,
    output logic        o_flush,

    // Engine state for the status registers
    input logic               i_cache_valid,
    input logic               i_rec_done,
    input acq_status_e        i_rec_status,
    input logic        [31:0] i_cycles
);

  localparam int CAP = cap_samples(FFT_POINTS);
  localparam int SEG_LOG2 = LOG2 - 1;
  localparam int WORD_W = 6;
  localparam int STAGES = 5;
  localparam int QUEUE_W = $clog2(ACQ_REACQ_DEPTH + 1);
  localparam int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;

  // Word offsets in the window
  localparam logic [WORD_W-1:0] W_CTRL = 6'h00;
  localparam logic [WORD_W-1:0] W_CMD = 6'h01;
  localparam logic [WORD_W-1:0] W_STATUS = 6'h02;
  localparam logic [WORD_W-1:0] W_CODE = 6'h03;
  localparam logic [WORD_W-1:0] W_LEN = 6'h04;
  localparam logic [WORD_W-1:0] W_DOPPLER = 6'h05;
  localparam logic [WORD_W-1:0] W_COUNT = 6'h06;
  localparam logic [WORD_W-1:0] W_START_LO = 6'h07;
  localparam logic [WORD_W-1:0] W_START_HI = 6'h08;
  localparam logic [WORD_W-1:0] W_HANDOFF = 6'h09;
  localparam logic [WORD_W-1:0] W_MARGIN = 6'h0A;
  localparam logic [WORD_W-1:0] W_RATE_LO = 6'h0B;
  localparam logic [WORD_W-1:0] W_RATE_HI = 6'h0C;
  localparam logic [WORD_W-1:0] W_AID = 6'h0D;
  localparam logic [WORD_W-1:0] W_SCALE = 6'h0E;
  localparam logic [WORD_W-1:0] W_SCALE_DATA = 6'h0F;
  localparam logic [WORD_W-1:0] W_SCALE_CODE = 6'h10;
  localparam logic [WORD_W-1:0] W_REFUSED = 6'h12;
  localparam logic [WORD_W-1:0] W_DROPS = 6'h13;
  localparam logic [WORD_W-1:0] W_CYCLES = 6'h14;
  localparam logic [WORD_W-1:0] W_RECORDS = 6'h15;

  // Register state
  logic                                    handoff_en_r;
  logic                                    reacq_en_r;
  logic        [                     31:0] code_r;
  logic        [                     31:0] len_r;
  logic        [                     31:0] doppler_r;
  logic        [                     31:0] count_r;
  logic        [                     31:0] start_lo_r;
  logic        [                     31:0] start_hi_r;
  logic        [                     31:0] handoff_r;
  logic        [                     31:0] margin_r;
  logic        [                     31:0] rate_lo_r;
  logic        [                     31:0] rate_hi_r;
  logic        [                     31:0] aid_r;
  logic        [                     31:0] scale_r;
  logic        [          ACQ_SCALE_W-1:0] scale_data_r;
  logic        [          ACQ_SCALE_W-1:0] scale_code_r;
  logic        [                     31:0] refused_r;
  logic        [                     31:0] drops_r;
  logic        [                     31:0] records_r;
  acq_status_e                             refuse_r;
  acq_status_e                             last_status_r;

  // Access decode
  logic        [               WORD_W-1:0] word;
  logic                                    write;
  logic                                    read;
  logic                                    cmd_write;
  logic                                    cmd_multi;
  logic                                    go_write;
  logic                                    abort_write;
  logic                                    flush_write;
  logic                                    flush_refused;

  // Reacquisition queue
  logic                                    queue_push;
  logic                                    queue_ready;
  logic                                    queue_valid;
  logic                                    queue_pop;
  acq_reacq_t                              queue_head;
  logic        [              QUEUE_W-1:0] queue_count;

  // Check pipeline
  logic        [               STAGES-1:0] check_valid_r;
  logic        [               STAGES-1:0] check_go_r;
  acq_req_t                                req0;
  acq_req_t    [               STAGES-1:0] req_r;
  logic        [               STAGES-1:0] param_bad_r;
  logic        [               STAGES-1:0] boc_bad_r;
  logic        [ACQ_CS_W+ACQ_NONCOH_W-1:0] period_span_r;
  logic                                    long_r;
  logic        [         ACQ_NONCOH_W-1:0] later_periods_r;
  logic                                    long2_r;
  logic                                    long3_r;
  logic                                    span_r;
  logic                                    take_go;
  logic                                    go_refused;
  logic                                    take_reacq;
  logic                                    param_bad;
  logic                                    boc_bad;
  logic                                    late;
  logic                                    port_down;
  acq_status_e                             verdict;
  logic                                    verdict_valid;
  logic                                    request_r;
  acq_req_t                                req_out_r;
  acq_status_e                             status_r;
  logic                                    busy_now;
  logic                                    refuse_check;
  logic                                    refuse_write;

  // Response
  logic                                    rsp_valid_r;
  logic                                    rsp_error_r;
  logic        [                     31:0] rsp_rdata_r;
  logic        [                     31:0] rdata;

  assign word          = i_reg_req.addr[WORD_W-1:0];
  assign write         = i_reg_req.valid && i_reg_req.write;
  assign read          = i_reg_req.valid && !i_reg_req.write;
  assign cmd_write     = write && word == W_CMD;
  assign cmd_multi     = cmd_write && $countones(i_reg_req.wdata[2:0]) > 1;
  assign go_write      = cmd_write && !cmd_multi && i_reg_req.wdata[0];
  assign abort_write   = cmd_write && !cmd_multi && i_reg_req.wdata[1];
  assign flush_write   = cmd_write && !cmd_multi && i_reg_req.wdata[2];

  // A search or a request under check counts as busy, and a GO or FLUSH that
  // finds the engine busy is refused at once
  assign busy_now      = i_busy || check_valid_r != '0 || request_r;
  assign flush_refused = flush_write && busy_now;
  assign go_refused    = go_write && busy_now;

  // Register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handoff_en_r <= 1'b0;
      reacq_en_r   <= 1'b0;
      code_r       <= 32'h0000_2000;
      len_r        <= '0;
      doppler_r    <= '0;
      count_r      <= 32'h0000_0101;
      start_lo_r   <= '0;
      start_hi_r   <= '0;
      handoff_r    <= '0;
      margin_r     <= 32'd4096;
      rate_lo_r    <= '0;
      rate_hi_r    <= 32'h0000_0800;
      aid_r        <= '0;
      scale_r      <= 32'h0080_0905;
      scale_data_r <= scale_data_reset(FFT_POINTS);
      scale_code_r <= scale_code_reset(FFT_POINTS);
    end else if (write) begin
      case (word)
        W_CTRL: begin
          handoff_en_r <= i_reg_req.wdata[0];
          reacq_en_r   <= i_reg_req.wdata[1];
        end
        W_CODE:       code_r <= i_reg_req.wdata & 32'hFF3F_333F;
        W_LEN:        len_r <= i_reg_req.wdata & 32'h0000_7FFF;
        W_DOPPLER:    doppler_r <= i_reg_req.wdata & 32'h0003_FFFF;
        W_COUNT:      count_r <= i_reg_req.wdata & 32'h0000_3F0F;
        W_START_LO:   start_lo_r <= i_reg_req.wdata;
        W_START_HI:   start_hi_r <= i_reg_req.wdata;
        W_HANDOFF:    handoff_r <= i_reg_req.wdata & 32'hFFFF_007F;
        W_MARGIN:     margin_r <= i_reg_req.wdata & 32'h00FF_FFFF;
        W_RATE_LO:    rate_lo_r <= i_reg_req.wdata;
        W_RATE_HI:    rate_hi_r <= i_reg_req.wdata & 32'h0000_FFFF;
        W_AID:        aid_r <= i_reg_req.wdata & 32'h000F_FFFF;
        W_SCALE:      scale_r <= i_reg_req.wdata & 32'h00FF_1F0F;
        W_SCALE_DATA: scale_data_r <= i_reg_req.wdata[ACQ_SCALE_W-1:0];
        W_SCALE_CODE: scale_code_r <= i_reg_req.wdata[ACQ_SCALE_W-1:0];
        default:      ;
      endcase
    end
  end

  // Reacquisition queue, filled only while the engine serves it
  assign queue_push  = i_reacq_valid && reacq_en_r;
  assign o_evt_reacq = i_reacq_valid;

  grd_fifo #(
      .WIDTH($bits(acq_reacq_t)),
      .DEPTH(ACQ_REACQ_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push),
      .o_ready(queue_ready),
      .i_data (i_reacq),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_head),
      .o_count(queue_count)
  );

  // Check pipeline entry: a GO first, a reacquisition request only when
  // nothing else is under way
  assign take_go = go_write && !busy_now;
  assign take_reacq = !take_go && !busy_now && reacq_en_r && queue_valid;
  assign queue_pop = take_reacq;

  // Request as the registers hold it, or with the reacquisition fields
  always_comb begin
    req0            = '0;
    req0.port       = code_r[9:8];
    req0.code_slot  = code_r[5:0];
    req0.spc_log2   = code_r[13:12];
    req0.boc_ratio  = code_r[20:16];
    req0.boc_cos    = code_r[21];
    req0.tag        = code_r[31:24];
    req0.code_len   = len_r[CODE_LEN_W-1:0];
    req0.dop_min    = doppler_r[7:0];
    req0.dop_bins   = doppler_r[15:8];
    req0.fine_log2  = doppler_r[17:16];
    req0.coh        = count_r[3:0];
    req0.noncoh     = count_r[13:8];
    req0.start      = {start_hi_r, start_lo_r};
    req0.handoff_en = handoff_en_r;
    req0.handoff_ch = handoff_r[CH_W-1:0];
    req0.thresh     = handoff_r[31:16];
    req0.margin     = margin_r[ACQ_MARGIN_W-1:0];
    req0.code_rate  = {rate_hi_r[15:0], rate_lo_r};
    req0.aid_code   = aid_r[15:0];
    req0.aid_shift  = aid_r[19:16];
    req0.qshift     = scale_r[3:0];
    req0.prod_shift = scale_r[12:8];
    req0.side_thr   = scale_r[23:16];
    req0.scale_data = scale_data_r;
    req0.scale_code = scale_code_r;
    if (!take_go) begin
      req0.reacq      = 1'b1;
      req0.port       = queue_head.port;
      req0.code_slot  = queue_head.code_slot;
      req0.code_len   = queue_head.code_len;
      req0.boc_ratio  = queue_head.boc_ratio;
      req0.boc_cos    = queue_head.boc_cos;
      req0.handoff_ch = queue_head.ch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
      check_go_r    <= '0;
    end else begin
      check_valid_r <= {check_valid_r[STAGES-2:0], take_go || take_reacq};
      check_go_r    <= {check_go_r[STAGES-2:0], take_go};
    end
  end

  // Highest whole bin of the search, in signed arithmetic throughout
  logic signed [9:0] dop_low;
  logic signed [9:0] dop_count;
  logic signed [9:0] dop_top;

  assign dop_low = {{2{req0.dop_min[7]}}, req0.dop_min};
  assign dop_count = {2'b00, req0.dop_bins};
  assign dop_top = dop_low + dop_count - 10'sd1;

  // Stage 0: code period, coherent length and parameter checks
  assign param_bad = 32'(req0.port) >= NUM_PORTS || req0.code_len < CODE_LEN_W'(CODE_LEN_MIN)
      || req0.code_len > CODE_LEN_W'(CODE_LEN_MAX) || req0.spc_log2 > 2'd2 || req0.coh == '0
      || req0.noncoh == '0 || req0.noncoh > ACQ_NONCOH_W'(ACQ_NONCOH_MAX) || req0.dop_bins == '0 || dop_top > 10'sd127;

  // A BOC code needs two samples a sub-chip. With fewer, a code period midway
  // between two samples gives the main and side lags equal power, and the
  // hand-off could start one sub-chip off.
  assign boc_bad = req0.boc_ratio != '0
      && (BOC_W + 2)'(1 << req0.spc_log2) < (BOC_W + 2)'({req0.boc_ratio, 1'b0});

  always_ff @(posedge i_clk) begin
    req_r[0]       <= req0;
    req_r[0].s_len <= ACQ_S_W'(req0.code_len) << req0.spc_log2;
    param_bad_r[0] <= param_bad;
    boc_bad_r[0]   <= boc_bad;
  end

  // Stage 1: coherent length, windows, segments and hypotheses
  logic [ACQ_CS_W-1:0] cs_len;
  assign cs_len = ACQ_CS_W'(req_r[0].s_len) * ACQ_CS_W'(req_r[0].coh);

  always_ff @(posedge i_clk) begin
    req_r[1] <= req_r[0];
    req_r[1].cs_len <= cs_len;
    req_r[1].windows  <= ACQ_WIN_W'(((ACQ_S_W + 1)'(req_r[0].s_len)
        + (ACQ_S_W + 1)'(2 ** SEG_LOG2 - 1)) >> SEG_LOG2);
    req_r[1].segments <= ACQ_SEG_W'(((ACQ_CS_W + 1)'(cs_len) + (ACQ_CS_W + 1)'(2 ** SEG_LOG2 - 1))
        >> SEG_LOG2);
    req_r[1].nd <= ACQ_ND_W'(req_r[0].dop_bins) << req_r[0].fine_log2;
    param_bad_r[1] <= param_bad_r[0];
    boc_bad_r[1] <= boc_bad_r[0];
    later_periods_r <= req_r[0].noncoh - 1'b1;
  end

  // Stage 2: span of the later periods, length check
  always_ff @(posedge i_clk) begin
    req_r[2] <= req_r[1];
    param_bad_r[2] <= param_bad_r[1];
    boc_bad_r[2] <= boc_bad_r[1];
    period_span_r  <= (ACQ_CS_W + ACQ_NONCOH_W)'(req_r[1].cs_len)
        * (ACQ_CS_W + ACQ_NONCOH_W)'(later_periods_r);
    long_r <= 32'(req_r[1].s_len) > CAP / 2;
  end

  // Stage 3: capture length
  always_ff @(posedge i_clk) begin
    req_r[3] <= req_r[2];
    req_r[3].need  <= ACQ_NEED_W'((ACQ_NEED_W'(req_r[2].windows) + ACQ_NEED_W'(req_r[2].segments))
        << SEG_LOG2) + ACQ_NEED_W'(period_span_r);
    param_bad_r[3] <= param_bad_r[2];
    boc_bad_r[3] <= boc_bad_r[2];
    long2_r <= long_r;
  end

  // Stage 4: span check
  always_ff @(posedge i_clk) begin
    req_r[4]       <= req_r[3];
    param_bad_r[4] <= param_bad_r[3];
    boc_bad_r[4]   <= boc_bad_r[3];
    span_r         <= 32'(req_r[3].need) > CAP;
    long3_r        <= long2_r;
  end

  // Last stage: port and late checks against the write index of this cycle,
  // and the verdict. A reacquisition request starts 16 samples ahead.
  logic [ SMP_IDX_W-1:0] port_index;
  logic [ SMP_IDX_W-1:0] start;
  logic [PORT_IDX_W-1:0] port_sel;

  assign port_sel   = PORT_IDX_W'(32'(req_r[4].port) < NUM_PORTS ? req_r[4].port : '0);
  assign port_index = i_wr_index[port_sel];
  assign port_down  = !i_port_up[port_sel];
  assign start      = req_r[4].reacq ? port_index + SMP_IDX_W'(16) : req_r[4].start;
  assign late       = start < port_index;

  always_comb begin
    if (param_bad_r[4]) begin
      verdict = ACQ_PARAM;
    end else if (boc_bad_r[4]) begin
      verdict = ACQ_BOC;
    end else if (long3_r) begin
      verdict = ACQ_LONG;
    end else if (span_r) begin
      verdict = ACQ_SPAN;
    end else if (port_down) begin
      verdict = ACQ_PORT;
    end else if (late) begin
      verdict = ACQ_LATE;
    end else begin
      verdict = ACQ_DONE;
    end
  end

  assign verdict_valid = check_valid_r[STAGES-1];

  // A refused GO leaves nothing; a refused reacquisition request is recorded
  assign o_req = req_out_r;

  // The outcome leaves through registers, to keep the late check off the
  // paths that it starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= 1'b0;
    end else begin
      request_r <= verdict_valid && (verdict == ACQ_DONE || !check_go_r[STAGES-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    req_out_r       <= req_r[STAGES-1];
    req_out_r.start <= start;
    status_r        <= verdict;
  end

  assign o_request    = request_r;
  assign o_req_status = status_r;
  assign o_abort      = abort_write;
  assign o_flush      = flush_write && !busy_now;

  // Counters and status. A refused reacquisition request is counted too, and
  // its verdict can meet a FLUSH refused in the same cycle.
  assign refuse_check = verdict_valid && verdict != ACQ_DONE;
  assign refuse_write = flush_refused || go_refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r     <= '0;
      drops_r       <= '0;
      records_r     <= '0;
      refuse_r      <= ACQ_DONE;
      last_status_r <= ACQ_DONE;
    end else begin
      if (refuse_check && refuse_write) begin
        refused_r <= refused_r + 32'd2;
      end else if (refuse_check || refuse_write) begin
        refused_r <= refused_r + 1'b1;
      end
      if (refuse_check && check_go_r[STAGES-1]) begin
        refuse_r <= verdict;
      end else if (refuse_write) begin
        refuse_r <= ACQ_BUSY;
      end
      if (queue_push && !queue_ready) begin
        drops_r <= drops_r + 1'b1;
      end
      if (i_rec_done) begin
        records_r     <= records_r + 1'b1;
        last_status_r <= i_rec_status;
      end
    end
  end

  // Read data
  always_comb begin
    rdata = '0;
    case (word)
      W_CTRL:       rdata = {30'd0, reacq_en_r, handoff_en_r};
      W_STATUS: begin
        rdata[0]     = busy_now;
        rdata[7:4]   = last_status_r;
        rdata[11:8]  = refuse_r;
        rdata[12]    = i_cache_valid;
        rdata[18:16] = 3'(queue_count);
      end
      W_CODE:       rdata = code_r;
      W_LEN:        rdata = len_r;
      W_DOPPLER:    rdata = doppler_r;
      W_COUNT:      rdata = count_r;
      W_START_LO:   rdata = start_lo_r;
      W_START_HI:   rdata = start_hi_r;
      W_HANDOFF:    rdata = handoff_r;
      W_MARGIN:     rdata = margin_r;
      W_RATE_LO:    rdata = rate_lo_r;
      W_RATE_HI:    rdata = rate_hi_r;
      W_AID:        rdata = aid_r;
      W_SCALE:      rdata = scale_r;
      W_SCALE_DATA: rdata = 32'(scale_data_r);
      W_SCALE_CODE: rdata = 32'(scale_code_r);
      W_REFUSED:    rdata = refused_r;
      W_DROPS:      rdata = drops_r;
      W_CYCLES:     rdata = i_cycles;
      W_RECORDS:    rdata = records_r;
      default:      rdata = '0;
    endcase
  end

  // Response: one cycle after the access, a GO when its verdict is given
  logic go_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_error_r <= 1'b0;
      go_wait_r   <= 1'b0;
    end else begin
      rsp_valid_r <= 1'b0;
      rsp_error_r <= 1'b0;
      if (take_go) begin
        go_wait_r <= 1'b1;
      end else if (read || write) begin
        rsp_valid_r <= 1'b1;
        rsp_error_r <= cmd_multi || flush_refused || go_refused;
      end
      if (go_wait_r && verdict_valid && check_go_r[STAGES-1]) begin
        go_wait_r   <= 1'b0;
        rsp_valid_r <= 1'b1;
        rsp_error_r <= verdict != ACQ_DONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_rdata_r <= read ? rdata : '0;
  end

  assign o_reg_rsp.valid = rsp_valid_r;
  assign o_reg_rsp.error = rsp_error_r;
  assign o_reg_rsp.rdata = rsp_rdata_r;

  // Checks
  // verilog_format: off
  a_one_check: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_go || take_reacq |-> check_valid_r == '0)
    else $error("%m: a request entered the checks while another was under way");
  a_go_answered: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go_write |-> !go_wait_r)
    else $error("%m: GO while an earlier GO waits for its verdict");
  a_checks_while_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r != '0 |-> !i_busy)
    else $error("%m: a request under check while the engine is busy");
  a_no_request_while_busy: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_request |-> !i_busy)
    else $error("%m: request accepted while a search runs");
  a_boc_sampling: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_request && o_req_status == ACQ_DONE && o_req.boc_ratio != '0
      |-> (BOC_W + 2)'(1 << o_req.spc_log2) >= (BOC_W + 2)'({o_req.boc_ratio, 1'b0}))
    else $error("%m: BOC request accepted below two samples a sub-chip");
  // verilog_format: on

endmodule
