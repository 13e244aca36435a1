// Loop profile registers, eight profiles of sixteen words, and the lock status
// and lock synchronization windows
module grd_loop_regs
  import grd_pkg::*;
  import grd_loop_pkg::*;
#(
    parameter int NUM_CHANNELS = LARGE_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    output loop_profile_t [LOOP_PROFILES-1:0] o_profile,

    // Lock status of each channel's last dump
    input logic                                                   i_status_we,
    input logic [$clog2(NUM_CHANNELS > 1 ? NUM_CHANNELS : 2)-1:0] i_status_ch,
    input logic [                                           31:0] i_status,
    input logic [                                           31:0] i_sync
);

  localparam int CH_IDX_W = $clog2(NUM_CHANNELS > 1 ? NUM_CHANNELS : 2);

  localparam int GAINS = 10;
  localparam int WORD_W = 4;

  // Words of a profile
  localparam logic [WORD_W-1:0] W_FLL = 4'd10;
  localparam logic [WORD_W-1:0] W_DE = 4'd11;
  localparam logic [WORD_W-1:0] W_SPACING = 4'd12;
  localparam logic [WORD_W-1:0] W_BJ = 4'd13;
  localparam logic [WORD_W-1:0] W_SUPERVISOR0 = 4'd14;
  localparam logic [WORD_W-1:0] W_SUPERVISOR1 = 4'd15;

  logic [LOOP_PROFILE_W-1:0] profile;
  logic [        WORD_W-1:0] word;
  logic                      write;
  logic                      status_sel;
  logic                      sync_sel;

  // Word address 0x300 and up (byte 0x0C00) is the lock status window, and
  // 0x380 and up (byte 0x0E00) the lock synchronization window
  assign status_sel = i_reg_req.addr[8];
  assign sync_sel   = i_reg_req.addr[7];

  assign profile = i_reg_req.addr[WORD_W+:LOOP_PROFILE_W];
  assign word    = i_reg_req.addr[WORD_W-1:0];
  assign write   = i_reg_req.valid && i_reg_req.write && !status_sel;

  // Register state
  loop_gain_t [LOOP_PROFILES-1:0][    GAINS-1:0]       gain_r;
  logic       [LOOP_PROFILES-1:0][         15:0]       fll_thr_r;
  logic       [LOOP_PROFILES-1:0][  COUNT_W-1:0]       fll_count_r;
  logic       [LOOP_PROFILES-1:0][         15:0]       alpha_r;
  logic       [LOOP_PROFILES-1:0][         15:0]       beta_r;
  logic       [LOOP_PROFILES-1:0][SPACING_W-1:0]       narrow_r;
  logic       [LOOP_PROFILES-1:0][          2:0]       step_log2_r;
  logic       [LOOP_PROFILES-1:0][  COUNT_W-1:0]       bj_thr_r;
  logic       [LOOP_PROFILES-1:0][          1:0][31:0] supervisor_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_r       <= '0;
      fll_thr_r    <= '0;
      fll_count_r  <= '0;
      alpha_r      <= '0;
      beta_r       <= '0;
      narrow_r     <= '0;
      step_log2_r  <= '0;
      bj_thr_r     <= '0;
      supervisor_r <= '0;
    end else if (write) begin
      if (word < WORD_W'(GAINS)) begin
        gain_r[profile][word] <= i_reg_req.wdata[GAIN_EXP_W+GAIN_W-1:0];
      end
      case (word)
        W_FLL: begin
          fll_thr_r[profile]   <= i_reg_req.wdata[15:0];
          fll_count_r[profile] <= i_reg_req.wdata[23:16];
        end
        W_DE: begin
          alpha_r[profile] <= i_reg_req.wdata[15:0];
          beta_r[profile]  <= i_reg_req.wdata[31:16];
        end
        W_SPACING: begin
          narrow_r[profile]    <= i_reg_req.wdata[SPACING_W-1:0];
          step_log2_r[profile] <= i_reg_req.wdata[18:16];
        end
        W_BJ: bj_thr_r[profile] <= i_reg_req.wdata[COUNT_W-1:0];
        W_SUPERVISOR0: supervisor_r[profile][0] <= i_reg_req.wdata;
        W_SUPERVISOR1: supervisor_r[profile][1] <= {4'h0, i_reg_req.wdata[27:0]};
        default: ;
      endcase
    end
  end

  // Profiles as the datapath reads them
  for (genvar k = 0; k < LOOP_PROFILES; k++) begin : g_profile
    always_comb begin
      o_profile[k].kp1       = gain_r[k][0];
      o_profile[k].kp2       = gain_r[k][1];
      o_profile[k].kp3       = gain_r[k][2];
      o_profile[k].kf0       = gain_r[k][3];
      o_profile[k].kf1       = gain_r[k][4];
      o_profile[k].kf2       = gain_r[k][5];
      o_profile[k].kd1       = gain_r[k][6];
      o_profile[k].kd2       = gain_r[k][7];
      o_profile[k].ks1       = gain_r[k][8];
      o_profile[k].ks2       = gain_r[k][9];
      o_profile[k].fll_thr   = fll_thr_r[k];
      o_profile[k].fll_count = fll_count_r[k];
      o_profile[k].alpha     = alpha_r[k];
      o_profile[k].beta      = beta_r[k];
      o_profile[k].narrow    = narrow_r[k];
      o_profile[k].step_log2 = step_log2_r[k];
      o_profile[k].bj_thr    = bj_thr_r[k];
      o_profile[k].cn0_log2  = supervisor_r[k][0][3:0];
      o_profile[k].pl_log2   = supervisor_r[k][0][7:4];
      o_profile[k].pl_on     = supervisor_r[k][0][15:8];
      o_profile[k].pl_off    = supervisor_r[k][0][23:16];
      o_profile[k].confirm   = supervisor_r[k][0][31:24];
      o_profile[k].cl_on     = supervisor_r[k][1][7:0];
      o_profile[k].cl_off    = supervisor_r[k][1][15:8];
      o_profile[k].fl_thr    = supervisor_r[k][1][23:16];
      o_profile[k].rj_limit  = supervisor_r[k][1][27:24];
    end
  end

  // Read data, answered in the next cycle
  logic [31:0] rdata;

  always_comb begin
    rdata = '0;
    if (word < WORD_W'(GAINS)) begin
      rdata = 32'(gain_r[profile][word]);
    end
    case (word)
      W_FLL: begin
        rdata[15:0]  = fll_thr_r[profile];
        rdata[23:16] = fll_count_r[profile];
      end
      W_DE:          rdata = {beta_r[profile], alpha_r[profile]};
      W_SPACING: begin
        rdata[SPACING_W-1:0] = narrow_r[profile];
        rdata[18:16]         = step_log2_r[profile];
      end
      W_BJ:          rdata[COUNT_W-1:0] = bj_thr_r[profile];
      W_SUPERVISOR0: rdata = supervisor_r[profile][0];
      W_SUPERVISOR1: rdata = supervisor_r[profile][1];
      default:       ;
    endcase
  end

  // Lock status, 0 until a channel's first dump after core reset
  logic [NUM_CHANNELS-1:0] status_valid_r;

  // Padded to a power of two, so that no index reads past the vector
  logic [(1 << CH_IDX_W)-1:0] status_valid_all;
  assign status_valid_all = (1 << CH_IDX_W)'(status_valid_r);
  logic     [        63:0] status_rdata;
  logic                    status_read;
  logic                    status_read_r;
  logic                    sync_sel_r;
  logic                    status_hit_r;
  reg_rsp_t                rsp_r;

  logic     [CH_IDX_W-1:0] status_addr;

  assign status_read = i_reg_req.valid && !i_reg_req.write && status_sel;
  assign status_addr = 32'(i_reg_req.addr[6:0]) < NUM_CHANNELS ? CH_IDX_W'(i_reg_req.addr[6:0]) : '0;

  grd_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(NUM_CHANNELS)
  ) u_status (
      .i_clk  (i_clk),
      .i_re   (status_read),
      .i_raddr(status_addr),
      .o_rdata(status_rdata),
      .i_we   (i_status_we),
      .i_waddr(i_status_ch),
      .i_wdata({i_sync, i_status})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_valid_r <= '0;
    end else if (i_status_we) begin
      status_valid_r[i_status_ch] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r         <= '0;
      status_read_r <= 1'b0;
      status_hit_r  <= 1'b0;
      sync_sel_r    <= 1'b0;
    end else begin
      rsp_r.valid   <= i_reg_req.valid;
      rsp_r.error   <= 1'b0;
      rsp_r.rdata   <= i_reg_req.valid && !i_reg_req.write && !status_sel ? rdata : '0;
      status_read_r <= status_read;
      sync_sel_r    <= sync_sel;
      status_hit_r  <= 32'(i_reg_req.addr[6:0]) < NUM_CHANNELS && status_valid_all[status_addr];
    end
  end

  always_comb begin
    o_reg_rsp = rsp_r;
    if (status_read_r && status_hit_r) begin
      o_reg_rsp.rdata = sync_sel_r ? status_rdata[63:32] : status_rdata[31:0];
    end
  end

  logic unused_addr;
  assign unused_addr = ^{i_reg_req.addr[11:9], supervisor_r[0][1][31:28]};

endmodule
