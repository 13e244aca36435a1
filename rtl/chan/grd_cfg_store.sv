// Active and shadow channel configurations, with the tic-timed commit
//
// Every engine has a bank holding an active and a shadow copy of the
// configuration of each of its channels. The host reads and writes the shadow
// one register at a time, as a read-modify-write of the whole entry. Armed
// channels freeze their shadow at the next tic, and a frozen shadow refuses
// host writes until a copy to the active bank, requested by the scheduler when
// the engine applies the commit or when the channel stops, releases it.
module grd_cfg_store
  import grd_pkg::*;
#(
    parameter int NUM_CHANNELS = SMALL_CHANNELS,
    parameter int NUM_ENGINES = SMALL_ENGINES,
    localparam int CPE = NUM_CHANNELS / NUM_ENGINES,
    localparam int LOCAL_W = $clog2(CPE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host registers (commit and shadow windows)
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Tic
    input logic                 i_tic,
    input logic [SMP_IDX_W-1:0] i_tic_index,

    // Channel run state
    input  logic [NUM_CHANNELS-1:0] i_run,
    input  logic [NUM_CHANNELS-1:0] i_stopped,
    output logic [NUM_CHANNELS-1:0] o_stop_cfg,

    // Scheduler access, one set per engine
    input  logic      [NUM_ENGINES-1:0]              i_active_rd_req,
    input  logic      [NUM_ENGINES-1:0][LOCAL_W-1:0] i_active_rd_ch,
    output logic      [NUM_ENGINES-1:0]              o_active_rd_gnt,
    output chan_cfg_t [NUM_ENGINES-1:0]              o_active_rdata,
    input  logic      [NUM_ENGINES-1:0]              i_active_wr_req,
    input  logic      [NUM_ENGINES-1:0][LOCAL_W-1:0] i_active_wr_ch,
    input  chan_cfg_t [NUM_ENGINES-1:0]              i_active_wdata,
    output logic      [NUM_ENGINES-1:0]              o_active_wr_gnt,
    input  logic      [NUM_ENGINES-1:0]              i_shadow_rd_req,
    input  logic      [NUM_ENGINES-1:0][LOCAL_W-1:0] i_shadow_rd_ch,
    output logic      [NUM_ENGINES-1:0]              o_shadow_rd_gnt,
    output chan_cfg_t [NUM_ENGINES-1:0]              o_shadow_rdata,
    input  logic      [NUM_ENGINES-1:0]              i_copy_req,
    input  logic      [NUM_ENGINES-1:0][LOCAL_W-1:0] i_copy_ch,

    // Per-channel state
    output logic [NUM_CHANNELS-1:0]                 o_armed,
    output logic [NUM_CHANNELS-1:0]                 o_frozen,
    output logic [NUM_CHANNELS-1:0]                 o_copy_pend,
    output logic [NUM_CHANNELS-1:0][ SMP_IDX_W-1:0] o_commit_tic,
    output logic [NUM_CHANNELS-1:0]                 o_shadow_valid,
    output logic [NUM_CHANNELS-1:0][    PORT_W-1:0] o_shadow_port,
    output logic [NUM_CHANNELS-1:0][CODE_LEN_W-1:0] o_shadow_len,

    // Events
    output logic o_evt_cfg_error,
    output logic o_evt_frozen_write
);

  localparam int CFG_W = $bits(chan_cfg_t);
  localparam int ENG_SHIFT = $clog2(NUM_ENGINES);
  localparam int CH_IDX_W = $clog2(NUM_CHANNELS);
  localparam int ARM_WORDS = 4;
  localparam logic [5:0] COMMIT_PAGE = 6'h06;
  localparam logic [5:0] REG_FROZEN_WRITES = 6'h08;

  // Shadow register layout
  function automatic logic [31:0] cfg_word(chan_cfg_t cfg, logic [3:0] word);
    logic [31:0] data;
    data = '0;
    case (word)
      4'd0: begin
        data[1:0]   = cfg.track;
        data[3:2]   = cfg.ctrl;
        data[8:4]   = cfg.boc_ratio;
        data[9]     = cfg.boc_cos;
        data[12:10] = cfg.shift;
        data[14:13] = cfg.port;
        data[15]    = cfg.ovl_en;
        data[16]    = cfg.align_en;
      end
      4'd1: begin
        data[5:0]   = cfg.code_slot;
        data[13:8]  = cfg.ovl_slot;
        data[29:16] = cfg.ovl_offset;
      end
      4'd2: begin
        data[14:0]  = cfg.code_len;
        data[30:16] = cfg.ovl_len;
      end
      4'd3: begin
        data[9:0]   = cfg.int_epochs;
        data[29:16] = cfg.align_res;
      end
      4'd12: data = cfg.loop[0];
      4'd13: data = cfg.loop[1];
      4'd14: data = cfg.loop[2];
      4'd15: data = cfg.loop[3];
      default: begin
        for (int j = 0; j < TAPS; j++) begin
          if (word == 4'(4 + j)) begin
            data[11:0]  = cfg.taps[j].code_ofs;
            data[27:16] = cfg.taps[j].sc_ofs;
          end
        end
      end
    endcase
    return data;
  endfunction

  function automatic chan_cfg_t cfg_merge(chan_cfg_t cfg, logic [3:0] word, logic [31:0] data);
    chan_cfg_t merged;
    merged = cfg;
    case (word)
      4'd0: begin
        merged.track     = track_mode_e'(data[1:0]);
        merged.ctrl      = ctrl_mode_e'(data[3:2]);
        merged.boc_ratio = data[8:4];
        merged.boc_cos   = data[9];
        merged.shift     = data[12:10];
        merged.port      = data[14:13];
        merged.ovl_en    = data[15];
        merged.align_en  = data[16];
      end
      4'd1: begin
        merged.code_slot  = data[5:0];
        merged.ovl_slot   = data[13:8];
        merged.ovl_offset = data[29:16];
      end
      4'd2: begin
        merged.code_len = data[14:0];
        merged.ovl_len  = data[30:16];
      end
      4'd3: begin
        merged.int_epochs = data[9:0];
        merged.align_res  = data[29:16];
      end
      4'd12, 4'd13, 4'd14, 4'd15: merged.loop[word[1:0]] = data;
      default: begin
        for (int j = 0; j < TAPS; j++) begin
          if (word == 4'(4 + j)) begin
            merged.taps[j].code_ofs = data[11:0];
            merged.taps[j].sc_ofs   = data[27:16];
          end
        end
      end
    endcase
    return merged;
  endfunction

  // The rules a START or a commit checks the shadow against. Mode value 3 is
  // reserved in both the tracking and the control field.
  function automatic logic cfg_valid(
      logic [CODE_LEN_W-1:0] code_len, logic [INT_EPOCHS_W-1:0] int_epochs, logic boc_odd,
      logic ovl_en, logic align_en, logic [CODE_LEN_W-1:0] ovl_len, logic [OVL_IDX_W-1:0] align_res,
      track_mode_e track, ctrl_mode_e ctrl);
    return 32'(code_len) >= CODE_LEN_MIN && 32'(code_len) <= CODE_LEN_MAX &&
        int_epochs != '0 && !(boc_odd && code_len[0]) && !(ovl_en && ovl_len == '0) &&
        32'(ovl_len) <= CODE_LEN_MAX &&
        !(align_en && CODE_LEN_W'(align_res) >= ovl_len) && track != track_mode_e'(2'd3) &&
        ctrl != ctrl_mode_e'(2'd3);
  endfunction

  // Per-channel state
  logic      [NUM_CHANNELS-1:0]                 armed_r;
  logic      [NUM_CHANNELS-1:0]                 frozen_r;
  logic      [NUM_CHANNELS-1:0]                 copy_pend_r;
  logic      [NUM_CHANNELS-1:0][ SMP_IDX_W-1:0] commit_tic_r;
  logic      [NUM_CHANNELS-1:0]                 written_r;
  logic      [NUM_CHANNELS-1:0]                 valid_r;
  logic      [NUM_CHANNELS-1:0][    PORT_W-1:0] port_r;
  logic      [NUM_CHANNELS-1:0][CODE_LEN_W-1:0] len_r;
  logic      [NUM_CHANNELS-1:0]                 stop_cfg_r;
  logic                                         evt_cfg_error_r;

  // Host access
  logic                                         req_commit;
  logic                                         req_shadow;
  logic      [        CH_W-1:0]                 req_ch;
  logic      [    CH_IDX_W-1:0]                 req_idx;
  logic                                         req_ch_ok;
  logic      [       ENG_W-1:0]                 req_bank;
  logic      [     LOCAL_W-1:0]                 req_local;
  logic                                         req_refused;
  logic                                         req_frozen;
  logic                                         host_written;
  logic                                         host_rd_now;
  logic                                         host_rd_r;
  logic                                         host_wr_r;
  logic                                         host_write_r;
  logic      [    CH_IDX_W-1:0]                 host_ch_r;
  logic      [       ENG_W-1:0]                 host_bank_r;
  logic      [     LOCAL_W-1:0]                 host_local_r;
  logic      [             3:0]                 host_word_r;
  logic      [            31:0]                 host_wdata_r;
  chan_cfg_t                                    host_cur;
  chan_cfg_t                                    merge_r;
  logic      [ARM_WORDS*32-1:0]                 armed_words;
  logic      [ARM_WORDS*32-1:0]                 frozen_words;
  logic      [            31:0]                 frozen_writes_r;
  logic                                         evt_frozen_write_r;
  reg_rsp_t                                     rsp_r;

  // Banks
  logic      [ NUM_ENGINES-1:0][     CFG_W-1:0] shadow_rdata;
  logic      [ NUM_ENGINES-1:0][     CFG_W-1:0] active_rdata;
  logic      [ NUM_ENGINES-1:0]                 copy_rd;
  logic      [ NUM_ENGINES-1:0]                 copy_wr_r;
  logic      [ NUM_ENGINES-1:0][   LOCAL_W-1:0] copy_local_r;
  logic      [NUM_CHANNELS-1:0]                 copy_done;
  logic      [NUM_CHANNELS-1:0]                 copy_set;
  logic      [NUM_CHANNELS-1:0]                 start_clear;
  logic      [NUM_CHANNELS-1:0]                 take;
  logic      [NUM_CHANNELS-1:0]                 arm_set;
  logic      [NUM_CHANNELS-1:0]                 freeze;
  logic      [NUM_CHANNELS-1:0]                 refuse;
  logic      [NUM_CHANNELS-1:0]                 copy_now;

  // Host request decode
  assign req_commit = i_reg_req.valid && i_reg_req.addr[11:6] == COMMIT_PAGE;
  assign req_shadow = i_reg_req.valid && i_reg_req.addr[11];
  assign req_ch = i_reg_req.addr[10:4];
  assign req_idx = CH_IDX_W'(req_ch);
  assign req_ch_ok = 32'(req_ch) < NUM_CHANNELS;
  assign req_bank = ENG_W'(req_ch & CH_W'(NUM_ENGINES - 1));
  assign req_local = LOCAL_W'(req_ch >> ENG_SHIFT);
  always_comb begin
    req_frozen   = 1'b0;
    host_written = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (req_idx == CH_IDX_W'(c)) begin
        req_frozen = frozen_r[c];
      end
      if (host_ch_r == CH_IDX_W'(c)) begin
        host_written = written_r[c];
      end
    end
  end

  assign req_refused  = req_shadow && req_ch_ok && i_reg_req.write && req_frozen;
  assign host_rd_now  = req_shadow && req_ch_ok && !req_refused;

  assign armed_words  = (ARM_WORDS * 32)'(armed_r);
  assign frozen_words = (ARM_WORDS * 32)'(frozen_r);

  // Shadow entry that the host op works on; never-written entries read as zero
  always_comb begin
    host_cur = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (host_bank_r == ENG_W'(e) && host_written) begin
        host_cur = chan_cfg_t'(shadow_rdata[e]);
      end
    end
  end

  // Host op sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_rd_r    <= 1'b0;
      host_wr_r    <= 1'b0;
      host_write_r <= 1'b0;
      host_ch_r    <= '0;
      host_bank_r  <= '0;
      host_local_r <= '0;
      host_word_r  <= '0;
      host_wdata_r <= '0;
      merge_r      <= '0;
    end else begin
      host_rd_r <= host_rd_now;
      host_wr_r <= host_rd_r && host_write_r;
      if (host_rd_now) begin
        host_write_r <= i_reg_req.write;
        host_ch_r    <= req_idx;
        host_bank_r  <= req_bank;
        host_local_r <= req_local;
        host_word_r  <= i_reg_req.addr[3:0];
        host_wdata_r <= i_reg_req.wdata;
      end
      if (host_rd_r && host_write_r) begin
        merge_r <= cfg_merge(host_cur, host_word_r, host_wdata_r);
      end
    end
  end

  // Host responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r              <= '0;
      evt_frozen_write_r <= 1'b0;
    end else begin
      rsp_r              <= '0;
      evt_frozen_write_r <= 1'b0;
      if (req_commit) begin
        rsp_r.valid <= 1'b1;
        if (!i_reg_req.write) begin
          if (i_reg_req.addr[5:2] == 4'd0) begin
            rsp_r.rdata <= armed_words[32*i_reg_req.addr[1:0]+:32];
          end else if (i_reg_req.addr[5:2] == 4'd1) begin
            rsp_r.rdata <= frozen_words[32*i_reg_req.addr[1:0]+:32];
          end else if (i_reg_req.addr[5:0] == REG_FROZEN_WRITES) begin
            rsp_r.rdata <= frozen_writes_r;
          end
        end
      end
      if (req_shadow && !req_ch_ok) begin
        rsp_r.valid <= 1'b1;
        rsp_r.error <= 1'b1;
      end
      if (req_refused) begin
        rsp_r.valid        <= 1'b1;
        rsp_r.error        <= 1'b1;
        evt_frozen_write_r <= 1'b1;
      end
      if (host_rd_r && !host_write_r) begin
        rsp_r.valid <= 1'b1;
        rsp_r.rdata <= cfg_word(host_cur, host_word_r);
      end
      if (host_wr_r) begin
        rsp_r.valid <= 1'b1;
      end
    end
  end

  // Refused writes, counted from the registered event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frozen_writes_r <= '0;
    end else if (evt_frozen_write_r) begin
      frozen_writes_r <= frozen_writes_r + 1'b1;
    end
  end

  // Bank ports
  //
  // Shadow: host first (read, one reserved cycle for a write, then the
  // write), then the scheduler, then copies. Active: the copy's write, which
  // follows its shadow read by one cycle, then the scheduler's write and read.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_bank
    logic               host_use;
    logic               host_reserved;
    logic               shadow_en;
    logic               shadow_we;
    logic [LOCAL_W-1:0] shadow_addr;
    logic               active_en;
    logic               active_we;
    logic [LOCAL_W-1:0] active_addr;
    logic [  CFG_W-1:0] active_wdata;
    logic [    CPE-1:0] pend;
    logic [    CPE-1:0] first;
    logic [LOCAL_W-1:0] first_local;
    logic               copy_written;

    assign host_reserved = host_rd_r && host_write_r && host_bank_r == ENG_W'(e);
    assign host_use = (host_rd_now && req_bank == ENG_W'(e)) || host_reserved ||
        (host_wr_r && host_bank_r == ENG_W'(e));
    assign o_shadow_rd_gnt[e] = i_shadow_rd_req[e] && !host_use;

    // Lowest pending copy of the bank
    always_comb begin
      for (int l = 0; l < CPE; l++) begin
        pend[l] = copy_pend_r[(l<<ENG_SHIFT)|e];
      end
      first = pend & (~pend + 1'b1);
      first_local = '0;
      for (int l = 0; l < CPE; l++) begin
        if (first[l]) begin
          first_local = first_local | LOCAL_W'(l);
        end
      end
    end
    assign copy_rd[e] = |pend && !host_use && !i_shadow_rd_req[e];

    always_comb begin
      shadow_en   = (host_use && !host_reserved) || i_shadow_rd_req[e] || copy_rd[e];
      shadow_we   = host_wr_r && host_bank_r == ENG_W'(e);
      shadow_addr = first_local;
      if (host_rd_now && req_bank == ENG_W'(e)) begin
        shadow_addr = req_local;
      end else if (host_use) begin
        shadow_addr = host_local_r;
      end else if (i_shadow_rd_req[e]) begin
        shadow_addr = i_shadow_rd_ch[e];
      end
    end

    // The reserved host cycle reads nothing, so the captured entry stays put
    grd_ram_1rw #(
        .WIDTH(CFG_W),
        .DEPTH(CPE)
    ) u_shadow_ram (
        .i_clk  (i_clk),
        .i_en   (i_rst_n && shadow_en),
        .i_we   (shadow_we),
        .i_addr (shadow_addr),
        .i_wdata(merge_r),
        .o_rdata(shadow_rdata[e])
    );

    assign o_active_wr_gnt[e] = i_active_wr_req[e] && !copy_wr_r[e];
    assign o_active_rd_gnt[e] = i_active_rd_req[e] && !copy_wr_r[e] && !i_active_wr_req[e];
    always_comb begin
      copy_written = 1'b0;
      for (int l = 0; l < CPE; l++) begin
        if (copy_local_r[e] == LOCAL_W'(l)) begin
          copy_written = written_r[(l<<ENG_SHIFT)|e];
        end
      end
    end

    always_comb begin
      active_en    = copy_wr_r[e] || i_active_wr_req[e] || i_active_rd_req[e];
      active_we    = copy_wr_r[e] || i_active_wr_req[e];
      active_addr  = i_active_rd_ch[e];
      active_wdata = i_active_wdata[e];
      if (copy_wr_r[e]) begin
        active_addr  = copy_local_r[e];
        active_wdata = copy_written ? shadow_rdata[e] : '0;
      end else if (i_active_wr_req[e]) begin
        active_addr = i_active_wr_ch[e];
      end
    end

    grd_ram_1rw #(
        .WIDTH(CFG_W),
        .DEPTH(CPE)
    ) u_active_ram (
        .i_clk  (i_clk),
        .i_en   (i_rst_n && active_en),
        .i_we   (active_we),
        .i_addr (active_addr),
        .i_wdata(active_wdata),
        .o_rdata(active_rdata[e])
    );

    assign o_active_rdata[e] = chan_cfg_t'(active_rdata[e]);
    assign o_shadow_rdata[e] = chan_cfg_t'(shadow_rdata[e]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        copy_wr_r[e]    <= 1'b0;
        copy_local_r[e] <= '0;
      end else begin
        copy_wr_r[e] <= copy_rd[e];
        if (copy_rd[e]) begin
          copy_local_r[e] <= first_local;
        end
      end
    end

    // Channel-indexed views of the bank's copy and START events
    for (genvar l = 0; l < CPE; l++) begin : g_chan
      assign copy_done[(l<<ENG_SHIFT)|e] = copy_wr_r[e] && copy_local_r[e] == LOCAL_W'(l);
      assign copy_set[(l<<ENG_SHIFT)|e] = i_copy_req[e] && i_copy_ch[e] == LOCAL_W'(l);
      assign start_clear[(l<<ENG_SHIFT)|e] = o_active_wr_gnt[e] && i_active_wr_ch[e] == LOCAL_W'(l);
    end
  end

  // Commit arm, freeze and copies
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      take[c] = i_tic && armed_r[c] && !frozen_r[c];
      arm_set[c] = req_commit && i_reg_req.write && i_reg_req.addr[5:2] == 4'd0 &&
          i_reg_req.addr[1:0] == 2'(c >> 5) && i_reg_req.wdata[c&31];
      freeze[c] = take[c] && i_run[c] && valid_r[c];
      refuse[c] = take[c] && i_run[c] && !valid_r[c];
      copy_now[c] = (take[c] && !i_run[c]) || (i_stopped[c] && frozen_r[c]) || copy_set[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r         <= '0;
      frozen_r        <= '0;
      copy_pend_r     <= '0;
      commit_tic_r    <= '0;
      stop_cfg_r      <= '0;
      evt_cfg_error_r <= 1'b0;
    end else begin
      armed_r         <= (armed_r & ~take) | arm_set;
      frozen_r        <= (frozen_r | freeze) & ~copy_done & ~start_clear;
      copy_pend_r     <= (copy_pend_r & ~copy_done) | copy_now;
      stop_cfg_r      <= refuse;
      evt_cfg_error_r <= |refuse;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (freeze[c]) begin
          commit_tic_r[c] <= i_tic_index;
        end
      end
    end
  end

  // Shadow summary for the command checks, updated with each host write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      valid_r   <= '0;
      port_r    <= '0;
      len_r     <= '0;
    end else if (host_wr_r) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (host_ch_r == CH_IDX_W'(c)) begin
          written_r[c] <= 1'b1;
          valid_r[c] <= cfg_valid(
              merge_r.code_len,
              merge_r.int_epochs,
              merge_r.boc_ratio[0],
              merge_r.ovl_en,
              merge_r.align_en,
              merge_r.ovl_len,
              merge_r.align_res,
              merge_r.track,
              merge_r.ctrl
          );
          port_r[c] <= merge_r.port;
          len_r[c] <= merge_r.code_len;
        end
      end
    end
  end

  assign o_reg_rsp          = rsp_r;
  assign o_armed            = armed_r;
  assign o_frozen           = frozen_r;
  assign o_copy_pend        = copy_pend_r;
  assign o_commit_tic       = commit_tic_r;
  assign o_shadow_valid     = valid_r;
  assign o_shadow_port      = port_r;
  assign o_shadow_len       = len_r;
  assign o_stop_cfg         = stop_cfg_r;
  assign o_evt_cfg_error    = evt_cfg_error_r;
  assign o_evt_frozen_write = evt_frozen_write_r;

  // Frozen shadows and bank ports
  // verilog_format: off
  a_no_frozen_write: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_shadow && req_ch_ok && i_reg_req.write && req_frozen |-> !host_rd_now)
    else $error("%m: host write to a frozen shadow went ahead");
  a_one_host_op: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (host_rd_r || host_wr_r) |-> !(req_shadow && req_ch_ok))
    else $error("%m: shadow request while the previous one is still under way");
  a_copy_wr_alone: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |copy_wr_r |-> !(|(o_active_wr_gnt & copy_wr_r)) && !(|(o_active_rd_gnt & copy_wr_r)))
    else $error("%m: active bank granted beside a copy write");
  // verilog_format: on

endmodule
