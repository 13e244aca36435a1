// Loop engine: discriminators, loop filters and dump records for all channels
//
// We admit one dump at most every 16 cycles, round robin over the engines, so
// the datapath never stalls. A slot holds the dump and its early results
// until the dump is done, and the completed record then waits in a FIFO for
// the dump ring's writer. A record that finds the FIFO full is
// dropped and reported, and its update is sent all the same, so memory never
// holds up tracking. The taps go through the CORDIC, the prompt-projected taps through
// the divider, and the channel's loop state is read from RAM just before the
// filters start. A register loaded for one dump may be reloaded by the next 16
// cycles later, so the few values that the code filters read after that are
// copied once more (the relay). The update, the state write-back and the
// record are all made at cycle ST_DONE after admission. The lock supervisor
// runs beside the late stages and decides once the filters are out.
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

  localparam int ENG_IDX_W = NUM_ENGINES > 1 ? $clog2(NUM_ENGINES) : 1;
  localparam int ENG_SLOTS = 1 << ENG_IDX_W;
  localparam int CH_IDX_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1;
  localparam int GAP_W = $clog2(LOOP_DUMP_INTERVAL);
  localparam logic [GAP_W-1:0] GAP_LAST = GAP_W'(LOOP_DUMP_INTERVAL - 1);

  // Admission, round robin from the engine after the last one taken
  logic  [ENG_IDX_W-1:0] rr_r;
  logic  [ENG_IDX_W-1:0] pick;
  logic                  pick_valid;
  logic  [ENG_SLOTS-1:0] dump_valid;
  dump_t [ENG_SLOTS-1:0] dump_all;
  dump_t                 dump_in;
  logic  [    GAP_W-1:0] gap_r;
  logic  [     SLOT_W:0] used_r;
  logic                  open;
  logic                  admit;

  always_comb begin
    dump_valid = '0;
    dump_all   = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dump_valid[e] = i_dump_valid[e];
      dump_all[e]   = i_dump[e];
    end
  end

  always_comb begin
    pick = rr_r;
    pick_valid = 1'b0;
    for (int k = NUM_ENGINES - 1; k >= 0; k--) begin
      logic [ENG_IDX_W:0] e;
      e = {1'b0, rr_r} + (ENG_IDX_W + 1)'(k);
      if (e >= (ENG_IDX_W + 1)'(NUM_ENGINES)) begin
        e -= (ENG_IDX_W + 1)'(NUM_ENGINES);
      end
      if (dump_valid[e[ENG_IDX_W-1:0]]) begin
        pick = e[ENG_IDX_W-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  assign open    = i_rst_n && gap_r == '0;
  assign admit   = open && pick_valid;
  assign dump_in = dump_all[pick];

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_dump_ready
    assign o_dump_ready[e] = open && pick == ENG_IDX_W'(e);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r  <= '0;
      gap_r <= '0;
    end else begin
      if (admit) begin
        rr_r  <= int'(pick) == NUM_ENGINES - 1 ? '0 : pick + 1'b1;
        gap_r <= GAP_LAST;
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  // Stage of each admitted dump and its slot
  logic [STAGES:1] stage_r;
  logic [SLOT_W-1:0] tag_r[1:STAGES];
  logic [SLOT_W-1:0] wr_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-1:1], admit};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1] <= wr_ptr_r;
    for (int s = 2; s <= STAGES; s++) begin
      tag_r[s] <= tag_r[s-1];
    end
  end

  // Slots of the dumps in flight. They are read at several stages in one
  // cycle, by different slots, so they are flops and never a RAM macro. At
  // most five dumps are in flight (ST_DONE over 16), so a slot is always free.
  dump_t [ SLOTS-1:0]                            slot_dump_r;
  logic  [ SLOTS-1:0][   TAPS-1:0][CORDIC_W-1:0] slot_mag_r;
  logic  [ SLOTS-1:0][ANGLE_W-1:0]               slot_angle_r;
  logic  [ SLOTS-1:0][   NS_W-1:0]               slot_prescale_r;
  logic                                          done;
  logic  [SLOT_W-1:0]                            done_tag;

  // The stage flops take their reset only at the first clock edge, so the
  // RAM enables that they drive are gated by the reset as well. They are then
  // low from its first cycle, whatever the unreset tags and slots hold.
  assign done     = i_rst_n && stage_r[ST_DONE];
  assign done_tag = tag_r[ST_DONE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      used_r   <= '0;
    end else begin
      if (admit) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      used_r <= used_r + (SLOT_W + 1)'(admit) - (SLOT_W + 1)'(done);
    end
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
      if (stage_r[ST_FEED+j]) begin
        feed_valid = 1'b1;
        feed_tag   = tag_r[ST_FEED+j];
        feed_index = 3'(j);
      end
      if (stage_r[ST_CORDIC_OUT+j]) begin
        out_valid = 1'b1;
        out_tag   = tag_r[ST_CORDIC_OUT+j];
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

  assign disc_word0 = slot_dump_r[tag_r[ST_DISC]].loop_cfg[0];

  always_comb begin
    disc_tap_valid = 1'b0;
    disc_tap_tag   = '0;
    disc_tap_index = '0;
    for (int j = 0; j < LOOP_TAPS; j++) begin
      if (stage_r[ST_DISC+1+j]) begin
        disc_tap_valid = 1'b1;
        disc_tap_tag   = tag_r[ST_DISC+1+j];
        disc_tap_index = 3'(j);
      end
    end
  end

  grd_loop_disc u_disc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (stage_r[ST_DISC]),
      .i_mag0      (cordic_mag),
      .i_track     (slot_dump_r[tag_r[ST_DISC]].track),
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
    if (stage_r[ST_DIV_OUT]) begin
      disc_code_r <= div_quot;
    end
    if (stage_r[ST_DIV_OUT+1]) begin
      disc_sc_r <= div_quot;
    end
  end

  // Loop state and context. The state of a FIRST dump is not read.
  logic        [  SLOT_W-1:0] read_tag;
  logic        [  SLOT_W-1:0] context_tag;
  loop_state_t                state_rdata;
  loop_state_t                state_in;
  loop_state_t                state_r;
  loop_ctx_t                  ctx_in;
  loop_ctx_t                  ctx_r;
  logic                       state_we;
  logic        [CH_IDX_W-1:0] state_waddr;
  loop_state_t                state_wdata;

  assign read_tag    = tag_r[ST_STATE_READ];
  assign context_tag = tag_r[ST_CONTEXT];

  logic state_re;

  assign state_re = i_rst_n && stage_r[ST_STATE_READ] && !slot_dump_r[read_tag].flags[DFLAG_FIRST];

  grd_ram_1r1w #(
      .WIDTH($bits(loop_state_t)),
      .DEPTH(NUM_CHANNELS)
  ) u_state (
      .i_clk  (i_clk),
      .i_re   (state_re),
      .i_raddr(CH_IDX_W'(slot_dump_r[read_tag].ch)),
      .o_rdata(state_rdata),
      .i_we   (state_we),
      .i_waddr(state_waddr),
      .i_wdata(state_wdata)
  );

  // Step 1: initial state for FIRST, hand-over on a tracking mode change
  loop_word0_t                 context_word0;
  track_mode_e                 context_track;
  logic        [SPACING_W-1:0] context_wide;

  assign context_word0 = slot_dump_r[context_tag].loop_cfg[0];
  assign context_track = slot_dump_r[context_tag].track;
  assign context_wide  = wide_of(slot_dump_r[context_tag].tap_code_ofs[1]);

  always_comb begin
    if (slot_dump_r[context_tag].flags[DFLAG_FIRST]) begin
      state_in              = '0;
      state_in.fll          = context_word0.fll_pullin;
      state_in.spacing_filt = {5'd0, context_wide, 16'h0000};
    end else begin
      state_in = state_rdata;
      if (context_track != state_rdata.track) begin
        if (context_track == TRACK_DE) begin
          state_in.v            = '0;
          state_in.diff_filt    = '0;
          state_in.spacing_filt = {5'd0, context_wide, 16'h0000};
        end
        if (context_track == TRACK_BJ) begin
          state_in.bj_early = '0;
          state_in.bj_late  = '0;
        end
        state_in.lock.flc_e = '0;
        state_in.lock.flc_l = '0;
        state_in.lock.rj    = '0;
        state_in.lock.ac    = '0;
        state_in.lock.av    = 1'b0;
      end
    end
    state_in.track = context_track;

    ctx_in.profile = profile[context_word0.profile];
    ctx_in.word0 = context_word0;
    ctx_in.word1 = slot_dump_r[context_tag].loop_cfg[1];
    ctx_in.track = context_track;
    ctx_in.commit = slot_dump_r[context_tag].flags[DFLAG_COMMIT];
    ctx_in.boc_ratio = slot_dump_r[context_tag].boc_ratio;
    ctx_in.wide = context_wide;
    ctx_in.ofs_very_early = slot_dump_r[context_tag].tap_code_ofs[3];
    ctx_in.ofs_very_late = slot_dump_r[context_tag].tap_code_ofs[4];
    ctx_in.lock_clear     = slot_dump_r[context_tag].flags[DFLAG_FIRST]
        || context_track != state_rdata.track;
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[ST_CONTEXT]) begin
      state_r <= state_in;
      ctx_r   <= ctx_in;
    end
  end

  // On entry to double-estimator mode the SLL integrator starts at
  // V = sat_48(R U). We form R U modulo 2^64 from 16-bit parts of the
  // sign-extended U, join the parts by carry select and saturate, one step
  // each, well before the relay reads it. The registers run freely, because
  // state_r and ctx_r hold still for at least 16 cycles.
  localparam int V_PART_W = 16;
  localparam int V_PARTS = 4;
  localparam int V_PROD_W = V_PART_W + BOC_W;
  localparam int V_FULL_W = V_PART_W * V_PARTS;

  logic                              de_entry_r;
  logic [ V_PARTS-1:0][V_PROD_W-1:0] v_part_r;
  logic [V_FULL_W-1:0]               v_prod_r;
  logic [  RATE_W-1:0]               v_entry_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[ST_CONTEXT]) begin
      de_entry_r <= !slot_dump_r[context_tag].flags[DFLAG_FIRST] && context_track == TRACK_DE
          && state_rdata.track != TRACK_DE;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [V_FULL_W-1:0] u_ext;
    logic [V_FULL_W-1:0] sum;
    logic                carry;
    u_ext = V_FULL_W'($signed(state_r.u));
    for (int k = 0; k < V_PARTS; k++) begin
      v_part_r[k] <= V_PROD_W'(u_ext[V_PART_W*k+:V_PART_W]) * V_PROD_W'(ctx_r.boc_ratio);
    end

    sum[V_PART_W-1:0] = v_part_r[0][V_PART_W-1:0];
    carry = 1'b0;
    for (int k = 1; k < V_PARTS; k++) begin
      logic [V_PART_W:0] with_0;
      logic [V_PART_W:0] with_1;
      with_0 = {1'b0, v_part_r[k][V_PART_W-1:0]} +
          (V_PART_W + 1)'(v_part_r[k-1][V_PROD_W-1:V_PART_W]);
      with_1 = {1'b0, v_part_r[k][V_PART_W-1:0]} +
          (V_PART_W + 1)'(v_part_r[k-1][V_PROD_W-1:V_PART_W]) + 1'b1;
      {carry, sum[V_PART_W*k+:V_PART_W]} = carry ? with_1 : with_0;
    end
    v_prod_r <= sum;

    if (v_prod_r[V_FULL_W-1:RATE_W-1] != '0 && v_prod_r[V_FULL_W-1:RATE_W-1] != '1) begin
      v_entry_r <= v_prod_r[V_FULL_W-1] ? {1'b1, (RATE_W - 1)'(0)} : {1'b0, {(RATE_W - 1) {1'b1}}};
    end else begin
      v_entry_r <= v_prod_r[RATE_W-1:0];
    end
  end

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

  assign late_tag = tag_r[ST_LATE];

  grd_loop_carrier u_carrier (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (stage_r[ST_LATE]),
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

  assign ext_tag = tag_r[ST_EXT];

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
    if (stage_r[ST_EXT+4]) begin
      code_ext_r <= epoch_len[15:0] + 16'(slot_dump_r[tag_r[ST_EXT+4]].code_chip);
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
      .i_start         (stage_r[ST_LATE]),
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

  // Lock supervisor. It reads the magnitudes of its monitor taps three cycles
  // after its start, from the slot of the dump then at that stage.
  localparam int ST_LOCK_MAG = ST_LATE + 3;

  lock_out_t              lock;
  logic      [SLOT_W-1:0] lock_mag_tag;

  assign lock_mag_tag = tag_r[ST_LOCK_MAG];

  grd_loop_lock u_lock (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (stage_r[ST_LATE]),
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
      .i_angle         (slot_angle_r[late_tag]),
      .i_prescale      (slot_prescale_r[late_tag]),
      .i_ofs_side_early(slot_dump_r[late_tag].tap_code_ofs[5]),
      .i_ofs_side_late (slot_dump_r[late_tag].tap_code_ofs[6]),
      .i_mag_prompt    (slot_mag_r[lock_mag_tag][0]),
      .i_mag_very_early(slot_mag_r[lock_mag_tag][3]),
      .i_mag_very_late (slot_mag_r[lock_mag_tag][4]),
      .i_mag_side_early(slot_mag_r[lock_mag_tag][5]),
      .i_mag_side_late (slot_mag_r[lock_mag_tag][6]),
      .i_decide        (stage_r[ST_LATE+CARRIER_LAT]),
      .i_fll           (fll),
      .i_jump          (jump),
      .i_correction    (correction),
      .i_diff          (sc_diff),
      .i_bj_early      (bj_early),
      .i_bj_late       (bj_late),
      .o_lock          (lock)
  );

  // What the code and subcarrier filters read after the context window
  loop_relay_t relay_r;

  always_ff @(posedge i_clk) begin
    if (stage_r[ST_RELAY]) begin
      relay_r.kd1        <= ctx_r.profile.kd1;
      relay_r.kd2        <= ctx_r.profile.kd2;
      relay_r.ks1        <= ctx_r.profile.ks1;
      relay_r.ks2        <= ctx_r.profile.ks2;
      relay_r.order2     <= ctx_r.word0.code_order2;
      relay_r.double_est <= ctx_r.track == TRACK_DE;
      relay_r.u          <= state_r.u;
      relay_r.v          <= de_entry_r ? v_entry_r : state_r.v;
    end
  end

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
      .i_sc_item   (stage_r[ST_DIV_OUT+1]),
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

  // Update, state write-back and record. In vector control the integrators
  // restart from zero and the update carries no rate and no step, while the
  // record still reports the steps decided.
  logic      vector;
  loop_upd_t upd;
  loop_out_t result;

  assign vector = slot_dump_r[done_tag].ctrl == CTRL_VECTOR;

  always_comb begin
    upd                      = '0;
    upd.ch                   = slot_dump_r[done_tag].ch;
    upd.cfg_ver              = slot_dump_r[done_tag].cfg_ver;
    upd.rate_en              = 1'b1;
    upd.carr_rate_loop       = vector ? '0 : carr_rate;
    upd.code_rate_loop       = vector ? '0 : code_rate;
    upd.sc_rate_loop         = vector ? '0 : sc_rate;
    upd.step_en              = !vector && (jump || correction || lock.rejump);
    upd.code_step            = vector ? '0 : lock.rejump ? lock.code_step : code_step;
    upd.sc_step              = vector ? '0 : lock.rejump ? lock.sc_step : sc_step;
    upd.spacing_en           = spacing_en;
    upd.spacing              = spacing;
    upd.slip                 = lock.slip;
    upd.stop                 = lock.stop;

    result                   = '0;
    result.mag               = slot_mag_r[done_tag];
    result.angle             = slot_angle_r[done_tag];
    result.prescale          = slot_prescale_r[done_tag];
    result.range             = range;
    result.disc_code         = disc_code_r;
    result.disc_sc           = disc_sc_r;
    result.disc_pll          = disc_pll;
    result.disc_fll          = disc_fll;
    result.carr_rate_loop    = carr_rate;
    result.code_rate_loop    = code_rate;
    result.sc_rate_loop      = sc_rate;
    result.sc_diff           = sc_diff;
    result.sc_diff_filt      = diff_filt;
    result.code_step         = lock.rejump ? lock.code_step : code_step;
    result.sc_step           = lock.rejump ? lock.sc_step : sc_step;
    result.lock_beat         = lock.beat;
    result.bj_early          = lock.rejump ? '0 : bj_early;
    result.bj_late           = lock.rejump ? '0 : bj_late;
    result.spacing           = spacing;
    result.spacing_filt      = spacing_filt;
    result.spacing_en        = spacing_en;
    result.jump              = jump;
    result.correction        = correction;
    result.fll_mode          = fll;
    result.vector            = vector;
    result.fll_count         = fll_count;

    state_we                 = done;
    state_waddr              = CH_IDX_W'(slot_dump_r[done_tag].ch);
    state_wdata.angle        = slot_angle_r[done_tag];
    state_wdata.angle_valid  = 1'b1;
    state_wdata.fll          = fll;
    state_wdata.fll_count    = fll_count;
    state_wdata.w1           = vector ? '0 : w1;
    state_wdata.w2           = vector ? '0 : w2;
    state_wdata.u            = vector ? '0 : integ_code;
    state_wdata.v            = vector ? '0 : integ_sc;
    state_wdata.diff_filt    = diff_filt;
    state_wdata.spacing_filt = spacing_filt;
    state_wdata.bj_early     = lock.rejump ? '0 : bj_early;
    state_wdata.bj_late      = lock.rejump ? '0 : bj_late;
    state_wdata.track        = slot_dump_r[done_tag].track;
    state_wdata.lock         = lock.state;

    status_we                = done;
    status_ch                = CH_IDX_W'(slot_dump_r[done_tag].ch);
    status                   = lock.status;
    status[12]               = !fll;
    sync_status              = lock.sync;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_upd_valid   <= 1'b0;
      o_reacq_valid <= 1'b0;
    end else begin
      o_upd_valid   <= done;
      o_reacq_valid <= done && lock.stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done) begin
      o_upd             <= upd;
      o_reacq_ch        <= slot_dump_r[done_tag].ch;

      // The search parameters come from the configuration of the stopping dump
      o_reacq.ch        <= slot_dump_r[done_tag].ch;
      o_reacq.port      <= slot_dump_r[done_tag].port;
      o_reacq.code_slot <= slot_dump_r[done_tag].code_slot;
      o_reacq.code_len  <= slot_dump_r[done_tag].code_len;
      o_reacq.boc_ratio <= slot_dump_r[done_tag].boc_ratio;
      o_reacq.boc_cos   <= slot_dump_r[done_tag].boc_cos;
    end
  end

  // Record: loop word 0 from the lock supervisor, with the frequency lock
  always_comb begin
    record                     = '0;
    record.dump                = slot_dump_r[done_tag];
    record.dump.loop_word0     = lock.word0;
    record.dump.loop_word0[12] = !fll;
    record.dump.loop_word1     = {disc_pll, disc_code_r};
    record.loop                = result;
  end

  // Slot contents: the dump at admission, then the magnitudes and angle from
  // the CORDIC and the prescale
  always_ff @(posedge i_clk) begin
    if (admit) begin
      slot_dump_r[wr_ptr_r] <= dump_in;
    end
    if (out_valid) begin
      slot_mag_r[out_tag][out_index] <= cordic_mag;
      if (out_index == '0) begin
        slot_angle_r[out_tag] <= cordic_angle;
      end
    end
    if (stage_r[ST_DISC+1]) begin
      slot_prescale_r[tag_r[ST_DISC+1]] <= prescale;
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
    epoch_len[31:16],
    lock.word0[12],
    lock.loss,
    lock.fail
  };

  // Channels with a dump in the engine
  logic [NUM_CHANNELS-1:0] in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (admit && int'(dump_in.ch) == c) begin
          in_flight_r[c] <= 1'b1;
        end else if (done && int'(slot_dump_r[done_tag].ch) == c) begin
          in_flight_r[c] <= 1'b0;
        end
      end
    end
  end

  // Reference of the entry hand-over for the check below
  function automatic logic signed [RATE_W-1:0] sat_entry(logic signed [RATE_W+BOC_W:0] value);
    logic signed [RATE_W+BOC_W:0] top;
    logic signed [RATE_W+BOC_W:0] bottom;
    top    = (RATE_W + BOC_W + 1)'({1'b0, {(RATE_W - 1) {1'b1}}});
    bottom = -top - 1'b1;
    if (value > top) return RATE_W'(top);
    if (value < bottom) return RATE_W'(bottom);
    return RATE_W'(value);
  endfunction

  // Pipeline invariants
  // verilog_format: off
  a_one_per_channel: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> int'(dump_in.ch) < NUM_CHANNELS && !in_flight_r[CH_IDX_W'(dump_in.ch)])
    else $error("%m: a second dump of a channel admitted before its update returned");
  a_done_in_flight: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done |-> in_flight_r[CH_IDX_W'(slot_dump_r[done_tag].ch)] && used_r != '0)
    else $error("%m: a dump finished that was not in flight");
  a_update_per_dump: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> ##(ST_DONE + 1) o_upd_valid)
    else $error("%m: an admitted dump did not get its update");
  a_reacq_with_stop: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_reacq_valid |-> o_upd_valid && o_upd.stop && o_reacq_ch == o_upd.ch)
    else $error("%m: reacquisition request without its stopping update");
  a_update_from_dump: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_valid |-> $past(done))
    else $error("%m: an update without a dump");
  a_admission_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |=> !admit [* (LOOP_DUMP_INTERVAL - 1)])
    else $error("%m: two dumps admitted less than 16 cycles apart");
  a_slot_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> used_r < (SLOT_W + 1)'(SLOTS))
    else $error("%m: a dump admitted with no free slot");
  a_one_dump_taken: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(o_dump_ready & i_dump_valid))
    else $error("%m: two dumps taken in one cycle");
  a_cordic_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cordic_valid == out_valid)
    else $error("%m: CORDIC output out of step with the schedule");
  a_div_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_valid == (stage_r[ST_DIV_OUT] || stage_r[ST_DIV_OUT+1]))
    else $error("%m: divider output out of step with the schedule");
  a_late_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      carrier_valid == stage_r[ST_LATE+CARRIER_LAT] && de_valid == stage_r[ST_LATE+DE_LAT]
        && code_valid == done)
    else $error("%m: filter results out of step with the schedule");
  a_lock_magnitudes: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r[ST_LATE] |-> ##3 lock_mag_tag == $past(late_tag, 3))
    else $error("%m: lock supervisor read the magnitudes of another dump");
  a_de_entry_v: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r[ST_RELAY] && de_entry_r |-> $signed(v_entry_r) == sat_entry(
        $signed(state_r.u) * $signed({1'b0, ctx_r.boc_ratio})))
    else $error("%m: SLL integrator on entry is not sat_48(BOC_RATIO U)");
  a_state_ram_idle_in_reset: assert property (@(posedge i_clk)
      !i_rst_n |-> !state_re && !state_we)
    else $error("%m: state RAM enabled during reset");
  a_quiet_in_reset: assert property (@(posedge i_clk)
      !i_rst_n |-> o_dump_ready == '0 && !o_rec_valid)
    else $error("%m: a handshake signal active during reset");
  // verilog_format: on

endmodule
