// Loop engine output: update, state write-back, status and record of a dump
//
// Everything here is formed in the cycle the dump reaches ST_DONE, from the
// filters' results and the dump's slot. A rejump of the lock supervisor takes
// the place of the steps decided by the filters. In vector control the
// integrators restart from zero and the update carries no rate and no step,
// while the record still reports the steps decided.
module grd_loop_update
  import grd_pkg::*;
  import grd_loop_pkg::*;
#(
    parameter  int NUM_CHANNELS = LARGE_CHANNELS,
    localparam int CH_IDX_W     = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dump done, from its slot
    input logic                              i_done,
    input logic                              i_vector,
    input dump_t                             i_dump,
    input logic  [   TAPS-1:0][CORDIC_W-1:0] i_mag,
    input logic  [ANGLE_W-1:0]               i_angle,
    input logic  [   NS_W-1:0]               i_prescale,

    // Discriminators
    input logic signed [DISC_W-1:0] i_disc_code,
    input logic signed [DISC_W-1:0] i_disc_sc,
    input logic signed [DISC_W-1:0] i_disc_pll,
    input logic signed [DISC_W-1:0] i_disc_fll,

    // Carrier loop
    input logic [ RATE_W-1:0] i_carr_rate,
    input logic [ RATE_W-1:0] i_w1,
    input logic [ RATE_W-1:0] i_w2,
    input logic               i_fll,
    input logic [COUNT_W-1:0] i_fll_count,

    // Code and subcarrier filters
    input logic [RATE_W-1:0] i_code_rate,
    input logic [RATE_W-1:0] i_integ_code,
    input logic [RATE_W-1:0] i_sc_rate,
    input logic [RATE_W-1:0] i_integ_sc,

    // Double estimator and bump-jumping
    input logic        [         63:0] i_range,
    input logic signed [   DISC_W-1:0] i_sc_diff,
    input logic        [   FILT_W-1:0] i_diff_filt,
    input logic                        i_correction,
    input logic        [         63:0] i_sc_step,
    input logic        [   FILT_W-1:0] i_spacing_filt,
    input logic                        i_spacing_en,
    input logic        [SPACING_W-1:0] i_spacing,
    input logic                        i_jump,
    input logic        [         63:0] i_code_step,
    input logic        [  COUNT_W-1:0] i_bj_early,
    input logic        [  COUNT_W-1:0] i_bj_late,

    // Lock supervisor
    input lock_out_t i_lock,

    // Loop update and reacquisition request
    output logic                  o_upd_valid,
    output loop_upd_t             o_upd,
    output logic                  o_reacq_valid,
    output logic       [CH_W-1:0] o_reacq_ch,
    output acq_reacq_t            o_reacq,

    // Record as formed
    output dump_rec_t o_record,

    // State write-back
    output logic                       o_state_we,
    output logic        [CH_IDX_W-1:0] o_state_waddr,
    output loop_state_t                o_state_wdata,

    // Channel status
    output logic                o_status_we,
    output logic [CH_IDX_W-1:0] o_status_ch,
    output logic [        31:0] o_status,
    output logic [        31:0] o_sync_status
);

  loop_upd_t upd;
  loop_out_t result;

  always_comb begin
    upd                        = '0;
    upd.ch                     = i_dump.ch;
    upd.cfg_ver                = i_dump.cfg_ver;
    upd.rate_en                = 1'b1;
    upd.carr_rate_loop         = i_vector ? '0 : i_carr_rate;
    upd.code_rate_loop         = i_vector ? '0 : i_code_rate;
    upd.sc_rate_loop           = i_vector ? '0 : i_sc_rate;
    upd.step_en                = !i_vector && (i_jump || i_correction || i_lock.rejump);
    upd.code_step              = i_vector ? '0 : i_lock.rejump ? i_lock.code_step : i_code_step;
    upd.sc_step                = i_vector ? '0 : i_lock.rejump ? i_lock.sc_step : i_sc_step;
    upd.spacing_en             = i_spacing_en;
    upd.spacing                = i_spacing;
    upd.slip                   = i_lock.slip;
    upd.stop                   = i_lock.stop;

    result                     = '0;
    result.mag                 = i_mag;
    result.angle               = i_angle;
    result.prescale            = i_prescale;
    result.range               = i_range;
    result.disc_code           = i_disc_code;
    result.disc_sc             = i_disc_sc;
    result.disc_pll            = i_disc_pll;
    result.disc_fll            = i_disc_fll;
    result.carr_rate_loop      = i_carr_rate;
    result.code_rate_loop      = i_code_rate;
    result.sc_rate_loop        = i_sc_rate;
    result.sc_diff             = i_sc_diff;
    result.sc_diff_filt        = i_diff_filt;
    result.code_step           = i_lock.rejump ? i_lock.code_step : i_code_step;
    result.sc_step             = i_lock.rejump ? i_lock.sc_step : i_sc_step;
    result.lock_beat           = i_lock.beat;
    result.bj_early            = i_lock.rejump ? '0 : i_bj_early;
    result.bj_late             = i_lock.rejump ? '0 : i_bj_late;
    result.spacing             = i_spacing;
    result.spacing_filt        = i_spacing_filt;
    result.spacing_en          = i_spacing_en;
    result.jump                = i_jump;
    result.correction          = i_correction;
    result.fll_mode            = i_fll;
    result.vector              = i_vector;
    result.fll_count           = i_fll_count;

    o_state_we                 = i_done;
    o_state_waddr              = CH_IDX_W'(i_dump.ch);
    o_state_wdata.angle        = i_angle;
    o_state_wdata.angle_valid  = 1'b1;
    o_state_wdata.fll          = i_fll;
    o_state_wdata.fll_count    = i_fll_count;
    o_state_wdata.w1           = i_vector ? '0 : i_w1;
    o_state_wdata.w2           = i_vector ? '0 : i_w2;
    o_state_wdata.u            = i_vector ? '0 : i_integ_code;
    o_state_wdata.v            = i_vector ? '0 : i_integ_sc;
    o_state_wdata.diff_filt    = i_diff_filt;
    o_state_wdata.spacing_filt = i_spacing_filt;
    o_state_wdata.bj_early     = i_lock.rejump ? '0 : i_bj_early;
    o_state_wdata.bj_late      = i_lock.rejump ? '0 : i_bj_late;
    o_state_wdata.track        = i_dump.track;
    o_state_wdata.lock         = i_lock.state;

    o_status_we                = i_done;
    o_status_ch                = CH_IDX_W'(i_dump.ch);
    o_status                   = i_lock.status;
    o_status[12]               = !i_fll;
    o_sync_status              = i_lock.sync;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upd_valid   <= 1'b0;
      o_reacq_valid <= 1'b0;
    end else begin
      o_upd_valid   <= i_done;
      o_reacq_valid <= i_done && i_lock.stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_done) begin
      o_upd             <= upd;
      o_reacq_ch        <= i_dump.ch;

      // The search parameters come from the configuration of the stopping dump
      o_reacq.ch        <= i_dump.ch;
      o_reacq.port      <= i_dump.port;
      o_reacq.code_slot <= i_dump.code_slot;
      o_reacq.code_len  <= i_dump.code_len;
      o_reacq.boc_ratio <= i_dump.boc_ratio;
      o_reacq.boc_cos   <= i_dump.boc_cos;
    end
  end

  // Record: loop word 0 from the lock supervisor, with the frequency lock
  always_comb begin
    o_record                     = '0;
    o_record.dump                = i_dump;
    o_record.dump.loop_word0     = i_lock.word0;
    o_record.dump.loop_word0[12] = !i_fll;
    o_record.dump.loop_word1     = {i_disc_pll, i_disc_code};
    o_record.loop                = result;
  end

  // Lock fields that neither the update nor the record carries
  logic unused_lock;
  assign unused_lock = ^{i_lock.word0[12], i_lock.loss, i_lock.fail};

  // Output checks
  // verilog_format: off
  a_reacq_with_stop: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reacq_valid |-> o_upd_valid && o_upd.stop && o_reacq_ch == o_upd.ch)
    else $error("%m: reacquisition request without its stopping update");
  a_update_from_dump: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_valid |-> $past(i_done))
    else $error("%m: an update without a dump");
  // verilog_format: on

endmodule
