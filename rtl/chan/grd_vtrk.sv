// Vector-tracking command port: checks, per-channel queues and counters
//
// Commands come from the host command registers and from the external input
// (command ring, acquisition hand-off). Each is checked on arrival, one at a
// time in two cycles, and is either rejected with its reason or placed in its
// channel's two-entry queue (START, RATE) or sent to the scheduler (STOP).
// No source ever waits on a channel. The queue entries live in a RAM per
// engine that the scheduler reads at pass start, while the queue pointers and
// the target blocks stay in flops so the scheduler can see them every cycle.
module grd_vtrk
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = SMALL_PORTS,
    parameter int NUM_CHANNELS = SMALL_CHANNELS,
    parameter int NUM_ENGINES = SMALL_ENGINES,
    localparam int CPE = NUM_CHANNELS / NUM_ENGINES,
    localparam int LOCAL_W = $clog2(CPE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host registers (command page)
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // External commands
    input  logic     i_ext_cmd_valid,
    output logic     o_ext_cmd_ready,
    input  cmd_t     i_ext_cmd,
    output cmd_rsp_t o_ext_cmd_rsp,

    // Front end
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input logic [NUM_PORTS-1:0]                i_port_up,

    // Channel state
    input logic [NUM_CHANNELS-1:0]                 i_run,
    input logic [NUM_CHANNELS-1:0]                 i_run_view,
    input logic [NUM_CHANNELS-1:0][    PORT_W-1:0] i_run_port,
    input logic [NUM_CHANNELS-1:0]                 i_shadow_valid,
    input logic [NUM_CHANNELS-1:0][    PORT_W-1:0] i_shadow_port,
    input logic [NUM_CHANNELS-1:0][CODE_LEN_W-1:0] i_shadow_len,
    input logic [NUM_CHANNELS-1:0]                 i_flush,

    // Scheduler reads of the queue head, one per engine; a read pops the head
    input  logic [NUM_ENGINES-1:0]              i_queue_rd,
    input  logic [NUM_ENGINES-1:0][LOCAL_W-1:0] i_queue_rd_ch,
    output cmd_t [NUM_ENGINES-1:0]              o_queue_rdata,

    // Queue state
    output logic [NUM_CHANNELS-1:0][          1:0] o_queue_count,
    output logic [NUM_CHANNELS-1:0]                o_queue_head_start,
    output logic [NUM_CHANNELS-1:0][BLK_IDX_W-1:0] o_queue_head_blk,
    output logic [NUM_CHANNELS-1:0]                o_stop_host,

    // Events
    output logic o_evt_cmd_reject
);

  localparam int CMD_W = $bits(cmd_t);
  localparam int ENG_SHIFT = $clog2(NUM_ENGINES);
  localparam int CH_IDX_W = $clog2(NUM_CHANNELS);
  localparam int BANK_W = NUM_ENGINES > 1 ? $clog2(NUM_ENGINES) : 1;
  localparam int SLOT_ADDR_W = LOCAL_W + 1;
  localparam int REJ_REASONS = 6;
  localparam logic [5:0] REG_ISSUE = 6'h10;
  localparam logic [5:0] REG_LAST = 6'h11;
  localparam logic [5:0] REG_REJ_FIRST = 6'h12;
  localparam logic [5:0] REG_REJ_LAST = 6'h17;
  localparam logic [5:0] REG_ACCEPT = 6'h18;
  localparam logic signed [63:0] STEP_MAX = 64'sd1 <<< 49;

  // Host registers
  logic        [   CMD_WORDS-1:0][31:0]                cmd_data_r;
  logic                                                host_pend_r;
  logic        [             2:0]                      last_reason_r;
  logic        [        CH_W-1:0]                      last_ch_r;
  logic        [ REJ_REASONS-1:0][31:0]                rej_count_r;
  logic        [            31:0]                      accept_count_r;
  reg_rsp_t                                            rsp_r;
  logic                                                req_page;
  logic        [             5:0]                      req_ofs;

  // Check pipeline
  logic                                                take;
  logic                                                take_host;
  cmd_t                                                take_cmd;
  logic                                                take_ch_ok;
  logic        [    CH_IDX_W-1:0]                      take_idx;
  cmd_t                                                host_cmd;
  logic                                                take_malformed;
  logic        [      PORT_W-1:0]                      take_port;
  logic                                                check_valid_r;
  logic                                                check_host_r;
  cmd_t                                                check_cmd_r;
  logic        [    CH_IDX_W-1:0]                      check_idx_r;
  logic                                                check_malformed_r;
  logic                                                check_misaligned_r;
  logic        [   SMP_IDX_W-1:0]                      check_windex_r;
  logic                                                check_port_up_r;
  logic        [   BLK_IDX_W-1:0]                      check_last_blk_r;
  logic                                                check_is_stop;
  logic                                                check_is_start;
  logic                                                check_stopped;
  logic                                                check_late;
  logic                                                check_order;
  logic                                                check_full;
  cmd_reject_e                                         check_reason;
  logic                                                check_stall;
  logic                                                commit;
  logic        [      BANK_W-1:0]                      check_bank;
  logic        [     LOCAL_W-1:0]                      check_local;
  logic                                                evt_reject_r;
  logic                                                count_acc_r;
  logic                                                count_rej_r;
  logic        [             2:0]                      count_slot_r;
  cmd_rsp_t                                            ext_rsp_r;

  // Queues
  logic        [NUM_CHANNELS-1:0][ 1:0]                count_r;
  logic        [NUM_CHANNELS-1:0]                      head_r;
  logic        [NUM_CHANNELS-1:0][ 1:0]                slot_start_r;
  logic        [NUM_CHANNELS-1:0][ 1:0][BLK_IDX_W-1:0] slot_blk_r;
  logic        [NUM_CHANNELS-1:0]                      last_valid_r;
  logic        [NUM_CHANNELS-1:0]                      last_slot_r;
  logic        [NUM_CHANNELS-1:0]                      start_queued;
  logic        [NUM_CHANNELS-1:0]                      push;
  logic        [NUM_CHANNELS-1:0]                      pop;
  logic        [NUM_CHANNELS-1:0]                      flush;
  logic                                                push_slot;
  logic        [NUM_CHANNELS-1:0]                      stop_host_r;

  // Channel views
  logic                                                take_shadow_valid;
  logic        [  CODE_LEN_W-1:0]                      take_shadow_len;
  logic                                                take_run;
  logic        [      PORT_W-1:0]                      take_shadow_port;
  logic        [      PORT_W-1:0]                      take_run_port;
  logic        [   BLK_IDX_W-1:0]                      take_newest_blk;
  logic                                                check_run_view;
  logic                                                check_start_queued;
  logic                                                check_last_valid;
  logic        [             1:0]                      check_count;
  logic                                                check_head;
  logic        [            31:0]                      rej_read;

  assign req_page = i_reg_req.valid;
  assign req_ofs  = i_reg_req.addr[5:0];

  // Host registers and responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_data_r  <= '0;
      host_pend_r <= 1'b0;
      rsp_r       <= '0;
    end else begin
      rsp_r <= '0;
      if (take_host) begin
        host_pend_r <= 1'b0;
      end
      if (req_page) begin
        if (i_reg_req.write && req_ofs == REG_ISSUE) begin
          host_pend_r <= 1'b1;
        end else begin
          rsp_r.valid <= 1'b1;
        end
        if (i_reg_req.write && req_ofs < 6'(CMD_WORDS)) begin
          cmd_data_r[req_ofs[3:0]] <= i_reg_req.wdata;
        end
        if (!i_reg_req.write) begin
          if (req_ofs < 6'(CMD_WORDS)) begin
            rsp_r.rdata <= cmd_data_r[req_ofs[3:0]];
          end else if (req_ofs == REG_LAST) begin
            rsp_r.rdata <= {17'd0, last_ch_r, 5'd0, last_reason_r};
          end else if (req_ofs >= REG_REJ_FIRST && req_ofs <= REG_REJ_LAST) begin
            rsp_r.rdata <= rej_read;
          end else if (req_ofs == REG_ACCEPT) begin
            rsp_r.rdata <= accept_count_r;
          end
        end
      end
      if (commit && check_host_r) begin
        rsp_r.valid <= 1'b1;
        rsp_r.error <= check_reason != REJ_NONE;
      end
    end
  end

  // Command words as the registers and the ring hold them
  always_comb begin
    host_cmd              = '0;
    host_cmd.op           = cmd_op_e'(cmd_data_r[0][3:0]);
    host_cmd.ch           = cmd_data_r[0][14:8];
    host_cmd.carr_step_en = cmd_data_r[0][16];
    host_cmd.code_step_en = cmd_data_r[0][17];
    host_cmd.sc_step_en   = cmd_data_r[0][18];
    host_cmd.sc_rate_en   = cmd_data_r[0][19];
    host_cmd.target       = {cmd_data_r[3], cmd_data_r[2]};
    host_cmd.carr_rate    = {cmd_data_r[5][15:0], cmd_data_r[4]};
    host_cmd.code_rate    = {cmd_data_r[7][15:0], cmd_data_r[6]};
    host_cmd.sc_rate      = {cmd_data_r[9][15:0], cmd_data_r[8]};
    host_cmd.carr_phase   = {cmd_data_r[11][15:0], cmd_data_r[10]};
    host_cmd.code_phase   = {cmd_data_r[13], cmd_data_r[12]};
    host_cmd.sc_phase     = {cmd_data_r[15], cmd_data_r[14]};
  end

  // Arrival: the host has priority, and one command is checked at a time
  assign take_host = host_pend_r && !check_valid_r;
  assign o_ext_cmd_ready = i_rst_n && !host_pend_r && !check_valid_r;
  assign take = take_host || (i_ext_cmd_valid && o_ext_cmd_ready);
  assign take_cmd = take_host ? host_cmd : i_ext_cmd;
  assign take_ch_ok = 32'(take_cmd.ch) < NUM_CHANNELS;
  assign take_idx = take_ch_ok ? CH_IDX_W'(take_cmd.ch) : '0;

  // Channel views for the arriving command and the one being checked
  always_comb begin
    take_shadow_valid = 1'b0;
    take_shadow_len   = '0;
    take_run          = 1'b0;
    take_shadow_port  = '0;
    take_run_port     = '0;
    take_newest_blk   = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (take_idx == CH_IDX_W'(c)) begin
        take_shadow_valid = i_shadow_valid[c];
        take_shadow_len   = i_shadow_len[c];
        take_run          = i_run[c];
        take_shadow_port  = i_shadow_port[c];
        take_run_port     = i_run_port[c];
        take_newest_blk   = slot_blk_r[c][last_slot_r[c]];
      end
    end
  end

  always_comb begin
    check_run_view     = 1'b0;
    check_start_queued = 1'b0;
    check_last_valid   = 1'b0;
    check_count        = '0;
    check_head         = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (check_idx_r == CH_IDX_W'(c)) begin
        check_run_view     = i_run_view[c];
        check_start_queued = start_queued[c];
        check_last_valid   = last_valid_r[c];
        check_count        = count_r[c];
        check_head         = head_r[c];
      end
    end
  end

  always_comb begin
    rej_read = '0;
    for (int r = 0; r < REJ_REASONS; r++) begin
      if (req_ofs == REG_REJ_FIRST + 6'(r)) begin
        rej_read = rej_count_r[r];
      end
    end
  end

  // Checks that depend on the command and the shadow only
  always_comb begin
    logic op_ok;
    logic rate_bad;
    logic step_bad;
    logic start_bad;
    op_ok = take_cmd.op == OP_START || take_cmd.op == OP_RATE || take_cmd.op == OP_STOP;
    rate_bad = take_cmd.op != OP_STOP && take_cmd.code_rate[PHASE_W-1];
    step_bad = take_cmd.op == OP_RATE && take_cmd.code_step_en &&
        ($signed(take_cmd.code_phase) > STEP_MAX || $signed(take_cmd.code_phase) < -STEP_MAX);
    start_bad = take_cmd.op == OP_START &&
        (!take_shadow_valid ||
         take_cmd.code_phase[63:PHASE_W] >= 16'(take_shadow_len));
    take_malformed = !op_ok || !take_ch_ok || rate_bad || step_bad || start_bad;
    take_port = take_cmd.op == OP_START || !take_run ? take_shadow_port : take_run_port;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r      <= 1'b0;
      check_host_r       <= 1'b0;
      check_cmd_r        <= '0;
      check_idx_r        <= '0;
      check_malformed_r  <= 1'b0;
      check_misaligned_r <= 1'b0;
      check_windex_r     <= '0;
      check_port_up_r    <= 1'b0;
      check_last_blk_r   <= '0;
    end else begin
      if (commit) begin
        check_valid_r <= 1'b0;
      end
      if (take) begin
        check_valid_r      <= 1'b1;
        check_host_r       <= take_host;
        check_cmd_r        <= take_cmd;
        check_idx_r        <= take_idx;
        check_malformed_r  <= take_malformed;
        check_misaligned_r <= take_cmd.op != OP_STOP && take_cmd.target[1:0] != 2'b00;
        check_windex_r     <= '0;
        check_port_up_r    <= 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (take_port == PORT_W'(p)) begin
            check_windex_r  <= i_wr_index[p];
            check_port_up_r <= i_port_up[p];
          end
        end
        check_last_blk_r <= take_newest_blk;
      end
    end
  end

  // Checks against the live queue and run state, in the order of the reasons
  assign check_is_stop = check_cmd_r.op == OP_STOP;
  assign check_is_start = check_cmd_r.op == OP_START;
  assign check_stopped = !check_is_stop && !check_is_start &&
      !(check_run_view || check_start_queued);
  assign check_late = !check_is_stop && (check_cmd_r.target < check_windex_r || !check_port_up_r);
  assign check_order = !check_is_stop && check_last_valid &&
      check_cmd_r.target[SMP_IDX_W-1:8] <= check_last_blk_r;
  assign check_full = !check_is_stop && check_count == 2'd2;

  always_comb begin
    if (check_malformed_r) check_reason = REJ_MALFORMED;
    else if (check_misaligned_r) check_reason = REJ_MISALIGNED;
    else if (check_stopped) check_reason = REJ_STOPPED;
    else if (check_late) check_reason = REJ_LATE;
    else if (check_order) check_reason = REJ_ORDER;
    else if (check_full) check_reason = REJ_FULL;
    else check_reason = REJ_NONE;
  end

  // A queue write waits for a cycle in which its bank's scheduler is not reading
  assign check_bank = BANK_W'(32'(check_idx_r) & (NUM_ENGINES - 1));
  assign check_local = LOCAL_W'(check_idx_r >> ENG_SHIFT);
  assign check_stall = check_reason == REJ_NONE && !check_is_stop &&
      (i_queue_rd & (NUM_ENGINES'(1) << check_bank)) != '0;
  assign commit = check_valid_r && !check_stall;

  // Last verdict, responses and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_reason_r <= '0;
      last_ch_r     <= '0;
      evt_reject_r  <= 1'b0;
      ext_rsp_r     <= '0;
      stop_host_r   <= '0;
      count_rej_r   <= 1'b0;
      count_acc_r   <= 1'b0;
      count_slot_r  <= '0;
    end else begin
      evt_reject_r <= commit && check_reason != REJ_NONE;
      ext_rsp_r    <= '0;
      stop_host_r  <= '0;
      count_acc_r  <= commit && check_reason == REJ_NONE;
      count_rej_r  <= commit && check_reason != REJ_NONE;
      count_slot_r <= 3'(check_reason) - 3'd1;
      if (commit) begin
        if (check_host_r) begin
          last_reason_r <= check_reason;
          last_ch_r     <= check_cmd_r.ch;
        end else begin
          ext_rsp_r.valid  <= 1'b1;
          ext_rsp_r.reject <= check_reason;
        end
        if (check_reason == REJ_NONE && check_is_stop) begin
          stop_host_r <= NUM_CHANNELS'(1) << check_idx_r;
        end
      end
    end
  end

  // Counters, a cycle behind the verdict to keep the adders off the check path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rej_count_r    <= '0;
      accept_count_r <= '0;
    end else begin
      if (count_acc_r) begin
        accept_count_r <= accept_count_r + 1'b1;
      end
      if (count_rej_r) begin
        for (int r = 0; r < REJ_REASONS; r++) begin
          if (count_slot_r == 3'(r)) begin
            rej_count_r[r] <= rej_count_r[r] + 1'b1;
          end
        end
      end
    end
  end

  // Queue pointers and target blocks
  assign push_slot = check_count == 2'd0 ? check_head : !check_head;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      push[c] = commit && check_reason == REJ_NONE && !check_is_stop && check_idx_r == CH_IDX_W'(c);
      flush[c] = i_flush[c] ||
          (commit && check_reason == REJ_NONE && check_is_stop && check_idx_r == CH_IDX_W'(c));
      pop[c] = i_queue_rd[c&(NUM_ENGINES-1)] && i_queue_rd_ch[c&(NUM_ENGINES-1)] == LOCAL_W'(c >> ENG_SHIFT)
          && count_r[c] != 2'd0 && !flush[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      start_queued[c] = (count_r[c] != 2'd0 && slot_start_r[c][head_r[c]]) ||
          (count_r[c] == 2'd2 && slot_start_r[c][!head_r[c]]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      head_r       <= '0;
      slot_start_r <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        slot_blk_r[c] <= '0;
      end
      last_valid_r <= '0;
      last_slot_r  <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (flush[c]) begin
          count_r[c]      <= 2'd0;
          last_valid_r[c] <= 1'b0;
        end else begin
          count_r[c] <= count_r[c] + 2'(push[c]) - 2'(pop[c]);
          if (pop[c]) begin
            head_r[c] <= !head_r[c];
          end
          if (push[c]) begin
            last_valid_r[c] <= 1'b1;
          end
        end
        if (push[c]) begin
          slot_start_r[c][push_slot] <= check_is_start;
          slot_blk_r[c][push_slot]   <= check_cmd_r.target[SMP_IDX_W-1:8];
          last_slot_r[c]             <= push_slot;
        end
      end
    end
  end

  // Queue entries, one RAM per engine
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_bank
    logic                   wr;
    logic [SLOT_ADDR_W-1:0] addr;
    logic [      CMD_W-1:0] rdata;
    logic                   rd_head;
    assign wr = commit && check_reason == REJ_NONE && !check_is_stop && check_bank == BANK_W'(e);
    always_comb begin
      rd_head = 1'b0;
      for (int l = 0; l < CPE; l++) begin
        if (i_queue_rd_ch[e] == LOCAL_W'(l)) begin
          rd_head = head_r[(l<<ENG_SHIFT)|e];
        end
      end
    end

    assign addr = i_queue_rd[e] ? {i_queue_rd_ch[e], rd_head} : {check_local, push_slot};

    grd_ram_1rw #(
        .WIDTH(CMD_W),
        .DEPTH(2 * CPE)
    ) u_queue_ram (
        .i_clk  (i_clk),
        .i_en   (i_rst_n && (i_queue_rd[e] || wr)),
        .i_we   (!i_queue_rd[e]),
        .i_addr (addr),
        .i_wdata(check_cmd_r),
        .o_rdata(rdata)
    );

    assign o_queue_rdata[e] = cmd_t'(rdata);
  end

  // Outputs
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_queue_head_start[c] = slot_start_r[c][head_r[c]];
      o_queue_head_blk[c]   = slot_blk_r[c][head_r[c]];
    end
  end

  assign o_queue_count    = count_r;
  assign o_stop_host      = stop_host_r;
  assign o_reg_rsp        = rsp_r;
  assign o_ext_cmd_rsp    = ext_rsp_r;
  assign o_evt_cmd_reject = evt_reject_r;

  // Queues and the check pipeline
  // verilog_format: off
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    a_queue_max: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[c] <= 2'd2)
      else $error("%m: command queue past two entries");
    a_no_overfill: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push[c] && !pop[c] |-> count_r[c] != 2'd2)
      else $error("%m: command accepted into a full queue");
    a_no_stopped_rate: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push[c] && !check_is_start |-> i_run_view[c] || start_queued[c])
      else $error("%m: RATE queued for a channel that is not running");
  end
  a_one_at_a_time: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> !check_valid_r)
    else $error("%m: command taken while another is being checked");
  a_ready_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> !o_ext_cmd_ready)
    else $error("%m: external command offered ready during a check");
  // verilog_format: on

endmodule
