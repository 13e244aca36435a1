// Array registers: control, status, beam shadows and arming, snapshot and
// covariance bank
module grd_array_regs
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int NUM_PAIRS = NUM_PORTS * (NUM_PORTS + 1) / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Control
    output logic                   o_en,
    output logic [PWR_SHIFT_W-1:0] o_pwr_shift,

    // Shadows and arming
    input  logic      [SMP_IDX_W-1:0]                i_tic_next,
    input  logic      [NUM_PORTS-1:0]                i_commit,
    output beam_cfg_t [NUM_PORTS-1:0]                o_shadow_cfg,
    output weight_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] o_shadow_weight,
    output logic      [NUM_PORTS-1:0]                o_armed,
    output logic      [NUM_PORTS-1:0][SMP_IDX_W-1:0] o_target,

    // Status and events
    input arr_link_t                                       i_link,
    input logic        [NUM_PORTS-1:0]                     i_sat,
    input logic        [NUM_PORTS-1:0]                     i_limit,
    input logic signed [NUM_PORTS-1:0][   BEAM_GAIN_W-1:0] i_gain,
    input logic        [NUM_PORTS-1:0][GAIN_CHANGES_W-1:0] i_changes,

    // Snapshot
    input logic                          i_snap_round,
    input logic        [  SMP_IDX_W-1:0] i_snap_index,
    input logic                          i_snap_beam,
    input logic        [     PORT_W-1:0] i_snap_beam_id,
    input weight_t     [  NUM_PORTS-1:0] i_snap_weight,
    input logic signed [BEAM_GAIN_W-1:0] i_snap_gain,
    input logic                          i_snap_power,
    input logic        [      PWR_W-1:0] i_snap_power_avg,
    input logic        [  PWR_EXP_W-1:0] i_snap_power_exp,

    // Covariance
    output logic        [COV_WINDOW_W-1:0]            o_cov_window,
    output logic                                      o_cov_restart,
    input  logic signed [   NUM_PAIRS-1:0][COV_W-1:0] i_cov_re,
    input  logic signed [   NUM_PAIRS-1:0][COV_W-1:0] i_cov_im,
    input  logic        [            31:0]            i_cov_seq,

    output logic o_irq_down,
    output logic o_irq_limit
);

  localparam int BEAM_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int ADDR_W = 10;
  localparam int BEAM_BASE = 'h40;
  localparam int COV_BASE = 'h20;

  // Word addresses
  localparam logic [ADDR_W-1:0] A_CTRL = ADDR_W'('h00);
  localparam logic [ADDR_W-1:0] A_STATUS = ADDR_W'('h01);
  localparam logic [ADDR_W-1:0] A_FLAGS = ADDR_W'('h02);
  localparam logic [ADDR_W-1:0] A_DOWNS = ADDR_W'('h03);
  localparam logic [ADDR_W-1:0] A_PAIR_ERRORS = ADDR_W'('h04);
  localparam logic [ADDR_W-1:0] A_REFUSED = ADDR_W'('h05);
  localparam logic [ADDR_W-1:0] A_ARM = ADDR_W'('h06);
  localparam logic [ADDR_W-1:0] A_SNAP_INDEX_LO = ADDR_W'('h08);
  localparam logic [ADDR_W-1:0] A_SNAP_INDEX_HI = ADDR_W'('h09);
  localparam logic [ADDR_W-1:0] A_SNAP_SEQ = ADDR_W'('h0A);
  localparam logic [ADDR_W-1:0] A_SNAP_POWER = ADDR_W'('h0B);
  localparam logic [ADDR_W-1:0] A_SNAP_POWER_EXP = ADDR_W'('h0C);
  localparam logic [ADDR_W-1:0] A_COV_WINDOW = ADDR_W'('h10);
  localparam logic [ADDR_W-1:0] A_COV_SEQ = ADDR_W'('h11);

  // Words of a beam block
  localparam logic [3:0] B_CFG = 4'h4;
  localparam logic [3:0] B_GAIN_STATUS = 4'h5;
  localparam logic [3:0] B_SNAP_GAIN = 4'h6;

  localparam int FLAG_REFUSED = 8;
  localparam int FLAG_PAIR_ERROR = 9;

  // Register state
  logic                                            en_r;
  logic        [ PWR_SHIFT_W-1:0]                  pwr_shift_r;
  beam_cfg_t   [   NUM_PORTS-1:0]                  shadow_cfg_r;
  weight_t     [   NUM_PORTS-1:0][  NUM_PORTS-1:0] shadow_weight_r;
  logic        [   NUM_PORTS-1:0]                  armed_r;
  logic        [   NUM_PORTS-1:0][  SMP_IDX_W-1:0] target_r;
  logic        [   NUM_PORTS-1:0]                  weight_sat_r;
  logic        [   NUM_PORTS-1:0]                  gain_limit_r;
  logic                                            refused_r;
  logic                                            pair_error_r;
  logic        [            31:0]                  downs_r;
  logic        [            31:0]                  pair_errors_r;
  logic        [            31:0]                  shadow_refused_r;
  logic        [   SMP_IDX_W-1:0]                  snap_index_r;
  logic        [            31:0]                  snap_seq_r;
  logic        [       PWR_W-1:0]                  snap_power_r;
  logic        [   PWR_EXP_W-1:0]                  snap_exp_r;
  logic signed [   NUM_PORTS-1:0][BEAM_GAIN_W-1:0] snap_gain_r;
  weight_t     [   NUM_PORTS-1:0][  NUM_PORTS-1:0] snap_weight_r;
  logic        [   SMP_IDX_W-1:0]                  stage_index_r;
  logic signed [   NUM_PORTS-1:0][BEAM_GAIN_W-1:0] stage_gain_r;
  weight_t     [   NUM_PORTS-1:0][  NUM_PORTS-1:0] stage_weight_r;
  logic        [COV_WINDOW_W-1:0]                  cov_window_r;

  // Decode
  logic        [      ADDR_W-1:0]                  addr;
  logic                                            write;
  logic                                            read;
  logic                                            beam_sel;
  logic        [      PORT_W-1:0]                  beam;
  logic        [             3:0]                  beam_word;
  logic                                            beam_present;
  logic                                            element_present;
  logic                                            shadow_word;
  logic                                            shadow_write;
  logic                                            shadow_refuse;
  logic                                            arm_write;
  logic                                            arm_refuse;
  logic        [   NUM_PORTS-1:0]                  arm_bits;
  logic                                            enable_refuse;

  assign addr = i_reg_req.addr[ADDR_W-1:0];
  assign write = i_reg_req.valid && i_reg_req.write;
  assign read = i_reg_req.valid && !i_reg_req.write;
  assign beam_sel = addr[ADDR_W-1:6] == (ADDR_W - 6)'(BEAM_BASE >> 6);
  assign beam = addr[4+:PORT_W];
  assign beam_word = addr[3:0];
  assign beam_present = 32'(beam) < NUM_PORTS;
  assign element_present = 32'(beam_word[1:0]) < NUM_PORTS;
  assign shadow_word     = beam_sel && beam_present
      && ((beam_word[3:2] == 2'b00 && element_present) || beam_word == B_CFG);
  assign shadow_refuse = write && shadow_word && armed_r[beam[BEAM_W-1:0]];
  assign shadow_write = write && shadow_word && !armed_r[beam[BEAM_W-1:0]];
  assign arm_bits = i_reg_req.wdata[NUM_PORTS-1:0];
  assign arm_write = write && addr == A_ARM;
  assign arm_refuse = arm_write && |(arm_bits & armed_r);
  assign enable_refuse = write && addr == A_CTRL && i_reg_req.wdata[0] && i_link.unpaired;

  // Beam and element numbers cut to the build's widths, used once their range
  // has been checked
  logic [BEAM_W-1:0] beam_index;
  logic [BEAM_W-1:0] element_index;
  assign beam_index    = beam[BEAM_W-1:0];
  assign element_index = beam_word[BEAM_W-1:0];

  // Control and covariance window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r         <= 1'b0;
      pwr_shift_r  <= PWR_SHIFT_W'(8);
      cov_window_r <= '0;
    end else begin
      if (write && addr == A_CTRL && !enable_refuse) begin
        en_r        <= i_reg_req.wdata[0];
        pwr_shift_r <= i_reg_req.wdata[7:4];
      end
      if (write && addr == A_COV_WINDOW) begin
        cov_window_r <= i_reg_req.wdata[COV_WINDOW_W-1:0];
      end
    end
  end

  assign o_cov_restart = write && addr == A_COV_WINDOW;

  // Shadows
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_shadow
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        shadow_cfg_r[j]          <= '0;
        shadow_cfg_r[j].ref_elem <= PORT_W'(j);
        for (int k = 0; k < NUM_PORTS; k++) begin
          shadow_weight_r[j][k].re <= j == k ? WEIGHT_ONE : '0;
          shadow_weight_r[j][k].im <= '0;
        end
      end else if (shadow_write && beam == PORT_W'(j)) begin
        if (beam_word == B_CFG) begin
          shadow_cfg_r[j].mode      <= beam_mode_e'(i_reg_req.wdata[1:0]);
          shadow_cfg_r[j].keep      <= i_reg_req.wdata[2];
          shadow_cfg_r[j].ref_elem  <= i_reg_req.wdata[4+:PORT_W] & PORT_W'(NUM_PORTS - 1);
          shadow_cfg_r[j].step      <= i_reg_req.wdata[11:8];
          shadow_cfg_r[j].gain_auto <= i_reg_req.wdata[12];
          shadow_cfg_r[j].gain      <= i_reg_req.wdata[20:16];
        end else begin
          shadow_weight_r[j][element_index].re <= i_reg_req.wdata[15:0];
          shadow_weight_r[j][element_index].im <= i_reg_req.wdata[31:16];
        end
      end
    end
  end

  // Arming: the target is the next tic at the arm
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        if (i_commit[j]) begin
          armed_r[j] <= 1'b0;
        end else if (arm_write && !arm_refuse && arm_bits[j]) begin
          armed_r[j] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < NUM_PORTS; j++) begin
      if (arm_write && !arm_refuse && arm_bits[j]) begin
        target_r[j] <= i_tic_next;
      end
    end
  end

  // Flags, counters and interrupts
  logic [NUM_PORTS-1:0] flag_clear_sat;
  logic [NUM_PORTS-1:0] flag_clear_limit;
  logic                 flags_write;
  assign flags_write      = write && addr == A_FLAGS;
  assign flag_clear_sat   = flags_write ? i_reg_req.wdata[NUM_PORTS-1:0] : '0;
  assign flag_clear_limit = flags_write ? i_reg_req.wdata[4+:NUM_PORTS] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_sat_r     <= '0;
      gain_limit_r     <= '0;
      refused_r        <= 1'b0;
      pair_error_r     <= 1'b0;
      downs_r          <= '0;
      pair_errors_r    <= '0;
      shadow_refused_r <= '0;
      o_irq_down       <= 1'b0;
      o_irq_limit      <= 1'b0;
    end else begin
      weight_sat_r <= (weight_sat_r & ~flag_clear_sat) | i_sat;
      gain_limit_r <= (gain_limit_r & ~flag_clear_limit) | i_limit;
      if (enable_refuse) begin
        refused_r <= 1'b1;
      end else if (flags_write && i_reg_req.wdata[FLAG_REFUSED]) begin
        refused_r <= 1'b0;
      end
      if (i_link.evt_pair_error) begin
        pair_error_r <= 1'b1;
      end else if (flags_write && i_reg_req.wdata[FLAG_PAIR_ERROR]) begin
        pair_error_r <= 1'b0;
      end
      if (i_link.evt_down) begin
        downs_r <= downs_r + 32'd1;
      end
      if (i_link.evt_pair_error) begin
        pair_errors_r <= pair_errors_r + 32'd1;
      end
      if (shadow_refuse || arm_refuse || enable_refuse) begin
        shadow_refused_r <= shadow_refused_r + 32'd1;
      end
      o_irq_down  <= i_link.evt_down || enable_refuse;
      o_irq_limit <= |(i_sat & ~weight_sat_r) || |(i_limit & ~gain_limit_r);
    end
  end

  // Snapshot
  // The index, weights and gains of a snapshot are staged as they arrive and
  // published with the power, the last of them, so that every snapshot
  // register and SNAP_SEQ change in one cycle.
  always_ff @(posedge i_clk) begin
    if (i_snap_round) begin
      stage_index_r <= i_snap_index;
    end
    if (i_snap_beam) begin
      stage_gain_r[i_snap_beam_id[BEAM_W-1:0]]   <= i_snap_gain;
      stage_weight_r[i_snap_beam_id[BEAM_W-1:0]] <= i_snap_weight;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_index_r  <= '0;
      snap_seq_r    <= '0;
      snap_power_r  <= '0;
      snap_exp_r    <= '0;
      snap_gain_r   <= '0;
      snap_weight_r <= '0;
    end else if (i_snap_power) begin
      snap_index_r  <= stage_index_r;
      snap_seq_r    <= snap_seq_r + 32'd1;
      snap_power_r  <= i_snap_power_avg;
      snap_exp_r    <= i_snap_power_exp;
      snap_gain_r   <= stage_gain_r;
      snap_weight_r <= stage_weight_r;
    end
  end

  // Covariance pairs padded to the 16 that the address can name
  localparam int COV_PAIR_W = 4;
  logic [       COV_PAIR_W-1:0]            cov_pair;
  logic [(1 << COV_PAIR_W)-1:0][COV_W-1:0] cov_re_pad;
  logic [(1 << COV_PAIR_W)-1:0][COV_W-1:0] cov_im_pad;

  assign cov_pair = COV_PAIR_W'((addr - ADDR_W'(COV_BASE)) >> 1);

  always_comb begin
    cov_re_pad = '0;
    cov_im_pad = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      cov_re_pad[p] = i_cov_re[p];
      cov_im_pad[p] = i_cov_im[p];
    end
  end

  // Read data
  logic [31:0] rdata;

  always_comb begin
    rdata = '0;
    if (beam_sel) begin
      if (beam_present) begin
        if (beam_word[3:2] == 2'b00 && element_present) begin
          rdata = shadow_weight_r[beam_index][element_index];
        end else if (beam_word[3:2] == 2'b10 && element_present) begin
          rdata = snap_weight_r[beam_index][element_index];
        end else if (beam_word == B_CFG) begin
          rdata[1:0]       = shadow_cfg_r[beam_index].mode;
          rdata[2]         = shadow_cfg_r[beam_index].keep;
          rdata[4+:PORT_W] = shadow_cfg_r[beam_index].ref_elem;
          rdata[11:8]      = shadow_cfg_r[beam_index].step;
          rdata[12]        = shadow_cfg_r[beam_index].gain_auto;
          rdata[20:16]     = shadow_cfg_r[beam_index].gain;
        end else if (beam_word == B_GAIN_STATUS) begin
          rdata[4:0]   = i_gain[beam_index];
          rdata[31:16] = i_changes[beam_index];
        end else if (beam_word == B_SNAP_GAIN) begin
          rdata[4:0] = snap_gain_r[beam_index];
        end
      end
    end else if (addr >= ADDR_W'(COV_BASE) && addr < ADDR_W'(COV_BASE + 2 * NUM_PAIRS)) begin
      rdata = addr[0] ? cov_im_pad[cov_pair] : cov_re_pad[cov_pair];
    end else begin
      case (addr)
        A_CTRL: begin
          rdata[0]   = en_r;
          rdata[7:4] = pwr_shift_r;
        end
        A_STATUS: begin
          rdata[0]            = i_link.up;
          rdata[1]            = i_link.unpaired;
          rdata[8+:NUM_PORTS] = armed_r;
        end
        A_FLAGS: begin
          rdata[NUM_PORTS-1:0]   = weight_sat_r;
          rdata[4+:NUM_PORTS]    = gain_limit_r;
          rdata[FLAG_REFUSED]    = refused_r;
          rdata[FLAG_PAIR_ERROR] = pair_error_r;
        end
        A_DOWNS:          rdata = downs_r;
        A_PAIR_ERRORS:    rdata = pair_errors_r;
        A_REFUSED:        rdata = shadow_refused_r;
        A_ARM:            rdata[NUM_PORTS-1:0] = armed_r;
        A_SNAP_INDEX_LO:  rdata = snap_index_r[31:0];
        A_SNAP_INDEX_HI:  rdata = snap_index_r[63:32];
        A_SNAP_SEQ:       rdata = snap_seq_r;
        A_SNAP_POWER:     rdata = snap_power_r;
        A_SNAP_POWER_EXP: rdata[PWR_EXP_W-1:0] = snap_exp_r;
        A_COV_WINDOW:     rdata[COV_WINDOW_W-1:0] = cov_window_r;
        A_COV_SEQ:        rdata = i_cov_seq;
        default:          ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_reg_rsp <= '0;
    end else begin
      o_reg_rsp.valid <= i_reg_req.valid;
      o_reg_rsp.error <= shadow_refuse || arm_refuse || enable_refuse;
      o_reg_rsp.rdata <= read ? rdata : '0;
    end
  end

  assign o_en            = en_r;
  assign o_pwr_shift     = pwr_shift_r;
  assign o_shadow_cfg    = shadow_cfg_r;
  assign o_shadow_weight = shadow_weight_r;
  assign o_armed         = armed_r;
  assign o_target        = target_r;
  assign o_cov_window    = cov_window_r;

  logic unused;
  assign unused = ^{i_reg_req.addr[11:ADDR_W]};

  // Beam numbers are wider than the beam count in the small build
  logic unused_beam;
  assign unused_beam = ^{beam, i_snap_beam_id};

  // Register checks
  // verilog_format: off
  a_refuse_only_writes: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shadow_refuse || arm_refuse || enable_refuse |-> write)
    else $error("%m: refusal of a read");
  a_response_follows: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reg_req.valid |=> o_reg_rsp.valid)
    else $error("%m: request without a response");
  a_snap_power_last: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snap_beam |-> !i_snap_power)
    else $error("%m: snapshot published before its last beam");
  // verilog_format: on

endmodule
