// Loop engine: discriminators, loop filters and dump records for all channels
//
// Dumps are admitted one every 16 cycles at most, and each holds a slot until
// its update and record are made at ST_DONE, so the datapath never stalls. The
// taps pass the CORDIC, the prompt-projected taps the divider, and the
// channel's loop state is read just before the carrier, code and
// double-estimator filters and the lock supervisor start. The record then
// waits in a FIFO for the dump ring's writer, and one that finds the FIFO full
// is dropped and reported while its update is sent all the same.
module grd_loop
  import grd_pkg::*;
  import grd_loop_pkg::*;
#(
    parameter int NUM_ENGINES  = LARGE_ENGINES,
    parameter int NUM_CHANNELS = LARGE_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dumps from the engines' FIFOs
    input  logic  [NUM_ENGINES-1:0] i_dump_valid,
    output logic  [NUM_ENGINES-1:0] o_dump_ready,
    input  dump_t [NUM_ENGINES-1:0] i_dump,

    // Loop update to channel control
    output logic      o_upd_valid,
    output loop_upd_t o_upd,

    // Reacquisition request, with the update that stops the channel
    output logic                  o_reacq_valid,
    output logic       [CH_W-1:0] o_reacq_ch,
    output acq_reacq_t            o_reacq,

    // Completed record to the dump ring
    output logic      o_rec_valid,
    input  logic      i_rec_ready,
    output dump_rec_t o_rec,
    output logic      o_rec_drop,

    // Every completed record as it is formed, also one that the FIFO drops
    output logic      o_done_valid,
    output dump_rec_t o_done_rec,

    // Loop profile window
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp
);

  localparam int CH_IDX_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1;

  // Slots of the dumps in flight. They are read at several stages in one
  // cycle, by different slots, so they are flops and never a RAM macro.
  dump_t [ SLOTS-1:0]                            slot_dump_r;
  logic  [ SLOTS-1:0][   TAPS-1:0][CORDIC_W-1:0] slot_mag_r;
  logic  [ SLOTS-1:0][ANGLE_W-1:0]               slot_angle_r;
  logic  [ SLOTS-1:0][   NS_W-1:0]               slot_prescale_r;

  // Admission and the stage of each dump in flight
  logic                                          admit;
  dump_t                                         dump_in;
  logic  [SLOT_W-1:0]                            wr_ptr;
  logic  [  STAGES:1]                            stage;
  logic  [  STAGES:1][ SLOT_W-1:0]               tag;
  logic                                          done;
  logic  [SLOT_W-1:0]                            done_tag;
  dump_t                                         done_dump_r;

  grd_loop_admit #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_admit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dump_valid(i_dump_valid),
      .o_dump_ready(o_dump_ready),
      .i_dump      (i_dump),
      .o_admit     (admit),
      .o_dump      (dump_in),
      .o_slot      (wr_ptr),
      .o_stage     (stage),
      .o_tag       (tag),
      .o_done      (done),
      .i_done_ch   (done_dump_r.ch)
  );

  assign done_tag = tag[ST_DONE];

  // The dump at ST_DONE is read from its slot a stage ahead, to keep the slot
  // select off the record's path into the measurements. A slot is written
  // again only eight admissions later, so the copy still matches it.
  always_ff @(posedge i_clk) begin
    done_dump_r <= slot_dump_r[tag[ST_DONE-1]];
  end

  // Record FIFO
  dump_rec_t record;

  grd_loop_rec_fifo #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_records (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (done),
      .i_record   (record),
      .o_rec_valid(o_rec_valid),
      .i_rec_ready(i_rec_ready),
      .o_rec      (o_rec),
      .o_rec_drop (o_rec_drop)
  );

  assign o_done_valid = done;
  assign o_done_rec   = record;

  // Loop profiles
  loop_profile_t [LOOP_PROFILES-1:0] profile;

  logic                              status_we;
  logic          [     CH_IDX_W-1:0] status_ch;
  logic          [             31:0] status;
  logic          [             31:0] sync_status;

  grd_loop_regs #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_regs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_reg_req  (i_reg_req),
      .o_reg_rsp  (o_reg_rsp),
      .o_profile  (profile),
      .i_status_we(status_we),
      .i_status_ch(status_ch),
      .i_status   (status),
      .i_sync     (sync_status)
  );

  // CORDIC, fed taps 0 to 7 in the cycles after admission
  logic                           feed_valid;
  logic [  SLOT_W-1:0]            feed_tag;
  logic [         2:0]            feed_index;
  logic [         1:0][ACC_W-1:0] feed_tap;
  logic                           cordic_valid;
  logic [CORDIC_W-1:0]            cordic_mag;
  logic [ ANGLE_W-1:0]            cordic_angle;
  logic                           out_valid;
  logic [  SLOT_W-1:0]            out_tag;
  logic [         2:0]            out_index;

  always_comb begin
    feed_valid = 1'b0;
    feed_tag   = '0;
    feed_index = '0;
    out_valid  = 1'b0;
    out_tag    = '0;
    out_index  = '0;
    for (int j = 0; j < TAPS; j++) begin
      if (stage[ST_FEED+j]) begin
        feed_valid = 1'b1;
        feed_tag   = tag[ST_FEED+j];
        feed_index = 3'(j);
      end
      if (stage[ST_CORDIC_OUT+j]) begin
        out_valid = 1'b1;
        out_tag   = tag[ST_CORDIC_OUT+j];
        out_index = 3'(j);
      end
    end
  end

  assign feed_tap = slot_dump_r[feed_tag].taps[feed_index];

  grd_loop_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(feed_valid),
      .i_i    (feed_tap[0]),
      .i_q    (feed_tap[1]),
      .o_valid(cordic_valid),
      .o_mag  (cordic_mag),
      .o_angle(cordic_angle)
  );

  // Discriminator operands, taps 0 to 4 after the prompt's magnitude
  logic                     disc_tap_valid;
  logic        [SLOT_W-1:0] disc_tap_tag;
  logic        [       2:0] disc_tap_index;
  logic        [  NS_W-1:0] prescale;
  logic                     div_in_valid;
  logic signed [ NUM_W-1:0] div_num;
  logic        [ DEN_W-1:0] div_den;
  loop_word0_t              disc_word0;

  assign disc_word0 = slot_dump_r[tag[ST_DISC]].loop_cfg[0];

  always_comb begin
    disc_tap_valid = 1'b0;
    disc_tap_tag   = '0;
    disc_tap_index = '0;
    for (int j = 0; j < LOOP_TAPS; j++) begin
      if (stage[ST_DISC+1+j]) begin
        disc_tap_valid = 1'b1;
        disc_tap_tag   = tag[ST_DISC+1+j];
        disc_tap_index = 3'(j);
      end
    end
  end

  grd_loop_disc u_disc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (stage[ST_DISC]),
      .i_mag0      (cordic_mag),
      .i_track     (slot_dump_r[tag[ST_DISC]].track),
      .i_norm      (disc_word0.norm),
      .i_four_point(disc_word0.four_point),
      .i_tap_valid (disc_tap_valid),
      .i_tap_index (disc_tap_index),
      .i_tap       (slot_dump_r[disc_tap_tag].taps[disc_tap_index]),
      .i_mag       (slot_mag_r[disc_tap_tag][disc_tap_index]),
      .o_prescale  (prescale),
      .o_valid     (div_in_valid),
      .o_num       (div_num),
      .o_den       (div_den)
  );

  // Normalized discriminators, code then subcarrier
  logic                     div_valid;
  logic signed [DISC_W-1:0] div_quot;
  logic signed [DISC_W-1:0] disc_code_r;
  logic signed [DISC_W-1:0] disc_sc_r;

  grd_loop_div u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(div_in_valid),
      .i_num  (div_num),
      .i_den  (div_den),
      .o_valid(div_valid),
      .o_quot (div_quot)
  );

  always_ff @(posedge i_clk) begin
    if (stage[ST_DIV_OUT]) begin
      disc_code_r <= div_quot;
    end
    if (stage[ST_DIV_OUT+1]) begin
      disc_sc_r <= div_quot;
    end
  end

  // Loop state and context
  loop_state_t                state_r;
  loop_ctx_t                  ctx_r;
  loop_relay_t                relay_r;
  logic        [  SLOT_W-1:0] read_tag;
  logic        [  SLOT_W-1:0] context_tag;
  logic                       state_we;
  logic        [CH_IDX_W-1:0] state_waddr;
  loop_state_t                state_wdata;

  assign read_tag    = tag[ST_STATE_READ];
  assign context_tag = tag[ST_CONTEXT];

  grd_loop_context #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_context (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_read          (stage[ST_STATE_READ]),
      .i_read_first    (slot_dump_r[read_tag].flags[DFLAG_FIRST]),
      .i_read_ch       (CH_IDX_W'(slot_dump_r[read_tag].ch)),
      .i_load          (stage[ST_CONTEXT]),
      .i_first         (slot_dump_r[context_tag].flags[DFLAG_FIRST]),
      .i_commit        (slot_dump_r[context_tag].flags[DFLAG_COMMIT]),
      .i_track         (slot_dump_r[context_tag].track),
      .i_word0         (slot_dump_r[context_tag].loop_cfg[0]),
      .i_word1         (slot_dump_r[context_tag].loop_cfg[1]),
      .i_boc_ratio     (slot_dump_r[context_tag].boc_ratio),
      .i_ofs_early     (slot_dump_r[context_tag].tap_code_ofs[1]),
      .i_ofs_very_early(slot_dump_r[context_tag].tap_code_ofs[3]),
      .i_ofs_very_late (slot_dump_r[context_tag].tap_code_ofs[4]),
      .i_profile       (profile),
      .i_relay         (stage[ST_RELAY]),
      .i_state_we      (state_we),
      .i_state_waddr   (state_waddr),
      .i_state_wdata   (state_wdata),
      .o_state         (state_r),
      .o_ctx           (ctx_r),
      .o_relay         (relay_r)
  );

  // Carrier loop
  logic        [ SLOT_W-1:0] late_tag;
  logic                      carrier_valid;
  logic signed [ DISC_W-1:0] disc_pll;
  logic signed [ DISC_W-1:0] disc_fll;
  logic        [ RATE_W-1:0] carr_rate;
  logic        [ RATE_W-1:0] aid_code;
  logic        [ RATE_W-1:0] aid_sc;
  logic        [ RATE_W-1:0] w1;
  logic        [ RATE_W-1:0] w2;
  logic                      fll;
  logic        [COUNT_W-1:0] fll_count;

  assign late_tag = tag[ST_LATE];

  grd_loop_carrier u_carrier (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (stage[ST_LATE]),
      .i_angle    (slot_angle_r[late_tag]),
      .i_state    (state_r),
      .i_ctx      (ctx_r),
      .o_valid    (carrier_valid),
      .o_disc_pll (disc_pll),
      .o_disc_fll (disc_fll),
      .o_rate     (carr_rate),
      .o_aid_code (aid_code),
      .o_aid_sc   (aid_sc),
      .o_w1       (w1),
      .o_w2       (w2),
      .o_fll      (fll),
      .o_fll_count(fll_count)
  );

  // Epoch-extended chip count, (epoch LEN + chip) modulo 2^16, for the code
  // and subcarrier difference
  logic [   SLOT_W-1:0] ext_tag;
  logic [         31:0] epoch_len;
  logic [SUBCHIP_W-1:0] code_ext_r;

  assign ext_tag = tag[ST_EXT];

  grd_loop_mul #(
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_epoch_len (
      .i_clk    (i_clk),
      .i_a      (slot_dump_r[ext_tag].epoch[15:0]),
      .i_b      (16'(slot_dump_r[ext_tag].code_len)),
      .o_product(epoch_len)
  );

  always_ff @(posedge i_clk) begin
    if (stage[ST_EXT+4]) begin
      code_ext_r <= epoch_len[15:0] + 16'(slot_dump_r[tag[ST_EXT+4]].code_chip);
    end
  end

  // Double estimator and bump-jumping
  logic                        de_valid;
  logic        [         63:0] range;
  logic signed [   DISC_W-1:0] sc_diff;
  logic        [   FILT_W-1:0] diff_filt;
  logic                        correction;
  logic        [         63:0] sc_step;
  logic        [   FILT_W-1:0] spacing_filt;
  logic                        spacing_en;
  logic        [SPACING_W-1:0] spacing;
  logic                        jump;
  logic        [         63:0] code_step;
  logic        [  COUNT_W-1:0] bj_early;
  logic        [  COUNT_W-1:0] bj_late;

  grd_loop_de u_de (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (stage[ST_LATE]),
      .i_code_ext      (code_ext_r),
      .i_code_phase    (slot_dump_r[late_tag].code_phase),
      .i_sc_count      (slot_dump_r[late_tag].sc_count),
      .i_sc_phase      (slot_dump_r[late_tag].sc_phase),
      .i_mag_prompt    (slot_mag_r[late_tag][0]),
      .i_mag_very_early(slot_mag_r[late_tag][3]),
      .i_mag_very_late (slot_mag_r[late_tag][4]),
      .i_state         (state_r),
      .i_ctx           (ctx_r),
      .o_valid         (de_valid),
      .o_range         (range),
      .o_diff          (sc_diff),
      .o_diff_filt     (diff_filt),
      .o_correction    (correction),
      .o_sc_step       (sc_step),
      .o_spacing_filt  (spacing_filt),
      .o_spacing_en    (spacing_en),
      .o_spacing       (spacing),
      .o_jump          (jump),
      .o_code_step     (code_step),
      .o_bj_early      (bj_early),
      .o_bj_late       (bj_late)
  );

  // Lock supervisor
  lock_out_t lock;

  grd_loop_lock u_lock (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (stage[ST_LATE]),
      .i_state         (state_r.lock),
      .i_ctx           (ctx_r),
      .i_word2         (slot_dump_r[late_tag].loop_cfg[2]),
      .i_word3         (slot_dump_r[late_tag].loop_cfg[3]),
      .i_flags         (slot_dump_r[late_tag].flags),
      .i_epoch         (slot_dump_r[late_tag].epoch[7:0]),
      .i_ovl_idx       (slot_dump_r[late_tag].ovl_idx),
      .i_ovl_en        (slot_dump_r[late_tag].ovl_en),
      .i_ovl_len       (slot_dump_r[late_tag].ovl_len),
      .i_ovl_offset    (slot_dump_r[late_tag].ovl_offset),
      .i_prompt        (slot_dump_r[late_tag].taps[0]),
      .i_noise         (slot_dump_r[late_tag].taps[7]),
      .i_very_early    (slot_dump_r[late_tag].taps[3]),
      .i_very_late     (slot_dump_r[late_tag].taps[4]),
      .i_side_early    (slot_dump_r[late_tag].taps[5]),
      .i_side_late     (slot_dump_r[late_tag].taps[6]),
      .i_angle         (slot_angle_r[late_tag]),
      .i_prescale      (slot_prescale_r[late_tag]),
      .i_ofs_side_early(slot_dump_r[late_tag].tap_code_ofs[5]),
      .i_ofs_side_late (slot_dump_r[late_tag].tap_code_ofs[6]),
      .i_decide        (stage[ST_LATE+CARRIER_LAT]),
      .i_fll           (fll),
      .i_jump          (jump),
      .i_correction    (correction),
      .i_diff          (sc_diff),
      .i_bj_early      (bj_early),
      .i_bj_late       (bj_late),
      .o_lock          (lock)
  );

  // Code and subcarrier filters
  logic              code_valid;
  logic [RATE_W-1:0] code_rate;
  logic [RATE_W-1:0] integ_code;
  logic [RATE_W-1:0] sc_rate;
  logic [RATE_W-1:0] integ_sc;

  grd_loop_code u_code (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (div_valid),
      .i_sc_item   (stage[ST_DIV_OUT+1]),
      .i_disc      (div_quot),
      .i_relay     (relay_r),
      .i_aid_code  (aid_code),
      .i_aid_sc    (aid_sc),
      .o_valid     (code_valid),
      .o_rate_code (code_rate),
      .o_integ_code(integ_code),
      .o_rate_sc   (sc_rate),
      .o_integ_sc  (integ_sc)
  );

  // Update, state write-back and record
  logic vector;

  assign vector = slot_dump_r[done_tag].ctrl == CTRL_VECTOR;

  grd_loop_update #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_update (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_done        (done),
      .i_vector      (vector),
      .i_dump        (done_dump_r),
      .i_mag         (slot_mag_r[done_tag]),
      .i_angle       (slot_angle_r[done_tag]),
      .i_prescale    (slot_prescale_r[done_tag]),
      .i_disc_code   (disc_code_r),
      .i_disc_sc     (disc_sc_r),
      .i_disc_pll    (disc_pll),
      .i_disc_fll    (disc_fll),
      .i_carr_rate   (carr_rate),
      .i_w1          (w1),
      .i_w2          (w2),
      .i_fll         (fll),
      .i_fll_count   (fll_count),
      .i_code_rate   (code_rate),
      .i_integ_code  (integ_code),
      .i_sc_rate     (sc_rate),
      .i_integ_sc    (integ_sc),
      .i_range       (range),
      .i_sc_diff     (sc_diff),
      .i_diff_filt   (diff_filt),
      .i_correction  (correction),
      .i_sc_step     (sc_step),
      .i_spacing_filt(spacing_filt),
      .i_spacing_en  (spacing_en),
      .i_spacing     (spacing),
      .i_jump        (jump),
      .i_code_step   (code_step),
      .i_bj_early    (bj_early),
      .i_bj_late     (bj_late),
      .i_lock        (lock),
      .o_upd_valid   (o_upd_valid),
      .o_upd         (o_upd),
      .o_reacq_valid (o_reacq_valid),
      .o_reacq_ch    (o_reacq_ch),
      .o_reacq       (o_reacq),
      .o_record      (record),
      .o_state_we    (state_we),
      .o_state_waddr (state_waddr),
      .o_state_wdata (state_wdata),
      .o_status_we   (status_we),
      .o_status_ch   (status_ch),
      .o_status      (status),
      .o_sync_status (sync_status)
  );

  // Slot contents: the dump at admission, then the magnitudes and angle from
  // the CORDIC and the prescale
  always_ff @(posedge i_clk) begin
    if (admit) begin
      slot_dump_r[wr_ptr] <= dump_in;
    end
    if (out_valid) begin
      slot_mag_r[out_tag][out_index] <= cordic_mag;
      if (out_index == '0) begin
        slot_angle_r[out_tag] <= cordic_angle;
      end
    end
    if (stage[ST_DISC+1]) begin
      slot_prescale_r[tag[ST_DISC+1]] <= prescale;
    end
  end

  // Loop word 0 fields used in the late stages only, and the high product bits
  logic unused_disc_word0;
  assign unused_disc_word0 = ^{
    disc_word0.reserved0,
    disc_word0.de_corr,
    disc_word0.code_order2,
    disc_word0.carr_order3,
    disc_word0.adapt,
    disc_word0.fll_pullin,
    disc_word0.profile,
    epoch_len[31:16]
  };

  // Pipeline invariants
  // verilog_format: off
  a_update_per_dump: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> ##(ST_DONE + 1) o_upd_valid)
    else $error("%m: an admitted dump did not get its update");
  a_cordic_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cordic_valid == out_valid)
    else $error("%m: CORDIC output out of step with the schedule");
  a_div_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_valid == (stage[ST_DIV_OUT] || stage[ST_DIV_OUT+1]))
    else $error("%m: divider output out of step with the schedule");
  a_late_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      carrier_valid == stage[ST_LATE+CARRIER_LAT] && de_valid == stage[ST_LATE+DE_LAT]
        && code_valid == done)
    else $error("%m: filter results out of step with the schedule");
  a_done_dump: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done |-> done_dump_r == slot_dump_r[done_tag])
    else $error("%m: dump read ahead differs from its slot at ST_DONE");
  a_quiet_in_reset: assert property (@(posedge i_clk)
      !i_rst_n |-> o_dump_ready == '0 && !o_rec_valid)
    else $error("%m: a handshake signal active during reset");
  // verilog_format: on

endmodule
