// Pass setup: rates, rate multiples and the NCO state at the first sample
//
// A pass is taken through ten fixed steps, with every add split so that the
// setup never sets the engine's clock. We decode the pass and its commands in
// the first step, and the code window fetch starts from the second. The rate
// and phase units then fold the loop update and a RATE due at the first
// sample into the starting state, while the epoch unit takes the closing
// epoch, the commit vector and the overlay picks.
module grd_pass_setup
  import grd_pkg::*;
  import grd_engine_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_start,
    input  pass_in_t                                     i_pass,
    output logic                                         o_busy,
    output logic                                         o_done,
    output eng_bank_t                                    o_bank,
    output logic                                         o_win_start,
    output logic      [CODE_SLOT_W-1:0]                  o_win_slot,
    output logic      [ CODE_LEN_W-1:0]                  o_win_len,
    output logic      [     CHIP_W-1:0]                  o_win_base,
    output logic      [  OVL_IDX_W-1:0]                  o_win_ovl_idx,
    output logic      [            1:0]                  o_win_ovl_en,
    output logic      [            1:0][CODE_SLOT_W-1:0] o_win_ovl_slot,
    output logic      [ CODE_LEN_W-1:0]                  o_win_ovl_len,
    output logic      [            1:0][  OVL_IDX_W-1:0] o_win_ovl_offset
);

  localparam int STEPS = 10;

  // The commit distance is taken in four parts, one a step
  localparam int DIFF_PARTS = 4;

  // Bank fields set here; the rate, phase and epoch units set the others
  typedef struct packed {
    logic [CH_W-1:0]                      ch;
    logic [BLK_IDX_W-1:0]                 block;
    logic [VEC_IDX_W-1:0]                 first_vec;
    logic                                 is_start;
    logic                                 cmd_applied;
    logic                                 commit_valid;
    logic [VEC_W-1:0]                     rate_vec;
    logic [VEC_W-1:0]                     stop_vec;
    logic                                 sc_step_en;
    logic                                 snap_en;
    logic                                 snap_slot;
    logic [VEC_IDX_W-1:0]                 snap_vec;
    chan_cfg_t                            cfg_old;
    chan_cfg_t                            cfg_new;
    logic [SPACING_W-1:0]                 spacing;
    logic [TAPS-1:0][TAP_OFS_W-1:0]       code_ofs;
    logic [EPOCH_W-1:0]                   dump_epoch;
    logic [PHASE_W-1:0]                   carr_cmd_a;
    logic [PHASE_W-1:0]                   carr_cmd_b;
    logic [PHASE_W-1:0]                   carr_loop;
    logic [PHASE_W-1:0]                   code_cmd_a;
    logic [PHASE_W-1:0]                   code_cmd_b;
    logic [PHASE_W-1:0]                   code_loop;
    logic [PHASE_W-1:0]                   sc_cmd_a;
    logic [PHASE_W-1:0]                   sc_cmd_b;
    logic [PHASE_W-1:0]                   sc_loop;
    logic [TAPS-1:0][1:0][ACC_FULL_W-1:0] acc;
    logic                                 sat;
    logic                                 host_step;
    logic                                 first;
    logic [1:0]                           cfg_ver;
    logic                                 rate_step;
  } setup_bank_t;

  // One bit per step, bit 0 while idle
  logic        [       STEPS:0] step_r;
  pass_in_t                     pass_r;
  setup_bank_t                  bank_r;

  // Pass decode
  logic                         is_start;
  logic                         is_rate;
  logic                         rate_first;
  logic                         ver_ok;
  logic                         upd_rate;
  logic                         upd_step;
  logic                         upd_slip;
  logic                         vector_ctrl;
  logic                         de;
  logic        [   PHASE_W-1:0] code_cmd_a;
  logic        [   PHASE_W-1:0] code_cmd_b;
  logic        [   PHASE_W-1:0] code_loop;
  logic                         is_start_r;
  logic                         rate_first_r;

  logic        [CODE_LEN_W-1:0] len;
  logic                         slip_r;
  logic                         hold_a;
  logic                         hold_b;

  assign len = bank_r.cfg_old.code_len;

  // Commands and the loop update
  assign is_start = pass_r.cmd_valid && pass_r.cmd.op == OP_START;
  assign is_rate = pass_r.cmd_valid && pass_r.cmd.op == OP_RATE;
  assign rate_first = is_rate && vec_of(pass_r.cmd.target[OFS_W-1:0]) == '0;
  assign ver_ok = pass_r.upd.cfg_ver == pass_r.ctx.cfg_ver;
  assign upd_rate = pass_r.upd_valid && pass_r.upd.rate_en && !is_start;
  assign upd_step = pass_r.upd_valid && pass_r.upd.step_en && ver_ok && !is_start;
  assign upd_slip = pass_r.upd_valid && pass_r.upd.slip && ver_ok && !is_start;
  assign vector_ctrl = pass_r.cfg.ctrl == CTRL_VECTOR;
  assign de = pass_r.cfg.track == TRACK_DE;
  assign code_cmd_a = is_start ? pass_r.cmd.code_rate : pass_r.ctx.code_rate_cmd;
  assign code_cmd_b = is_start || is_rate ? pass_r.cmd.code_rate : pass_r.ctx.code_rate_cmd;
  assign code_loop = is_start || vector_ctrl ? '0 :
      upd_rate ? pass_r.upd.code_rate_loop : pass_r.ctx.code_rate_loop;

  // Hand-over and RATE steps for the rate unit
  logic             hand_entry;
  logic             hand_follow;
  logic [MUL_W-1:0] rate_carr;
  logic [MUL_W-1:0] rate_code;
  logic [ SC_W-1:0] rate_sc;

  assign hand_entry = !is_start && pass_r.commit_valid && !de && pass_r.cfg_new.track == TRACK_DE;
  assign hand_follow = !is_start && de && upd_rate && !ver_ok;
  assign rate_carr = is_rate && pass_r.cmd.carr_step_en ? MUL_W'($signed(
      pass_r.cmd.carr_phase
  )) : '0;
  assign rate_code = is_rate && pass_r.cmd.code_step_en ? pass_r.cmd.code_phase[MUL_W-1:0] : '0;
  assign rate_sc = is_rate && pass_r.cmd.sc_step_en ? pass_r.cmd.sc_phase : '0;

  // Starting point and phase steps for the phase unit
  logic [CYCLE_W-1:0] start_cycles;
  logic [PHASE_W-1:0] start_carr_phase;
  logic [ CHIP_W-1:0] start_chip;
  logic [PHASE_W-1:0] start_code_phase;
  logic [EPOCH_W-1:0] start_epoch;
  logic [   SC_W-1:0] start_sc;
  logic [  MUL_W-1:0] upd_carr;
  logic [  MUL_W-1:0] upd_code;
  logic [   SC_W-1:0] upd_sc;
  logic [  MUL_W-1:0] first_carr;
  logic [  MUL_W-1:0] first_code;
  logic [   SC_W-1:0] first_sc;

  always_comb begin
    if (is_start) begin
      start_cycles     = '0;
      start_carr_phase = pass_r.cmd.carr_phase;
      start_chip       = pass_r.cmd.code_phase[PHASE_W+:CHIP_W];
      start_code_phase = pass_r.cmd.code_phase[PHASE_W-1:0];
      start_epoch      = '0;

      // The hand-over adds the ratio product later, in place of a RATE step
      start_sc         = pass_r.cmd.sc_step_en ? pass_r.cmd.sc_phase : '0;
    end else begin
      start_cycles     = pass_r.ctx.carr_cycles;
      start_carr_phase = pass_r.ctx.carr_phase;
      start_chip       = pass_r.ctx.code_chip;
      start_code_phase = pass_r.ctx.code_phase;
      start_epoch      = pass_r.ctx.epoch;
      start_sc         = {pass_r.ctx.sc_count, pass_r.ctx.sc_phase};
    end
  end

  // Phase steps: the loop update's go to the adders first
  assign upd_carr = upd_step ? MUL_W'($signed(pass_r.upd.carr_step)) : '0;
  assign upd_code = upd_step ? pass_r.upd.code_step[MUL_W-1:0] : '0;
  assign upd_sc = upd_step && de ? pass_r.upd.sc_step : '0;
  assign first_carr = rate_first && pass_r.cmd.carr_step_en ? MUL_W'($signed(
      pass_r.cmd.carr_phase
  )) : '0;
  assign first_code = rate_first && pass_r.cmd.code_step_en ? pass_r.cmd.code_phase[MUL_W-1:0] : '0;
  assign first_sc = rate_first && de && pass_r.cmd.sc_step_en ? pass_r.cmd.sc_phase : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= (STEPS + 1)'(1);
    end else if (step_r[0]) begin
      if (i_start) begin
        step_r <= (STEPS + 1)'(2);
      end
    end else if (step_r[STEPS]) begin
      step_r <= (STEPS + 1)'(1);
    end else begin
      step_r <= step_r << 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r[0] && i_start) begin
      pass_r <= i_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    case (1'b1)
      // Commands, loop update and the window
      step_r[1]: begin
        logic [CODE_LEN_W-1:0] ovl_next;
        logic [    CHIP_W-1:0] chip_start;
        ovl_next = CODE_LEN_W'(pass_r.ctx.ovl_idx) + 1'b1;
        is_start_r <= is_start;
        rate_first_r <= rate_first;

        bank_r.ch <= pass_r.ch;
        bank_r.block <= pass_r.block;
        bank_r.first_vec <= is_start ? vec_of(pass_r.start_ofs) : '0;
        bank_r.is_start <= is_start;
        bank_r.cmd_applied <= is_start || is_rate;
        bank_r.commit_valid <= pass_r.commit_valid && !is_start;
        bank_r.rate_vec <= is_rate ? {1'b0, vec_of(pass_r.cmd.target[OFS_W-1:0])} : VEC_NONE;
        bank_r.sc_step_en <= is_rate && pass_r.cmd.sc_step_en;
        bank_r.rate_step <= is_rate && (pass_r.cmd.code_step_en || pass_r.cmd.sc_step_en);
        bank_r.snap_en <= pass_r.snap_valid;
        bank_r.snap_slot <= pass_r.snap_slot;
        bank_r.snap_vec <= pass_r.snap_vec;
        bank_r.cfg_old <= pass_r.cfg;
        bank_r.cfg_new <= pass_r.cfg_new;

        // Tap spacing: cleared by START, replaced by a current update
        if (is_start) begin
          bank_r.spacing <= '0;
        end else if (pass_r.upd_valid && pass_r.upd.spacing_en && ver_ok) begin
          bank_r.spacing <= pass_r.upd.spacing;
        end else begin
          bank_r.spacing <= pass_r.ctx.spacing;
        end

        // Loop terms
        bank_r.code_loop <= code_loop;
        if (is_start || vector_ctrl) begin
          bank_r.carr_loop <= '0;
          bank_r.sc_loop   <= '0;
        end else begin
          bank_r.carr_loop <= upd_rate ? pass_r.upd.carr_rate_loop : pass_r.ctx.carr_rate_loop;
          bank_r.sc_loop <= upd_rate && ver_ok ? pass_r.upd.sc_rate_loop : pass_r.ctx.sc_rate_loop;
        end

        // Command terms before and after a RATE
        bank_r.code_cmd_a <= code_cmd_a;
        bank_r.code_cmd_b <= code_cmd_b;
        if (is_start) begin
          bank_r.carr_cmd_a <= pass_r.cmd.carr_rate;
          bank_r.sc_cmd_a   <= pass_r.cmd.sc_rate;
          bank_r.carr_cmd_b <= pass_r.cmd.carr_rate;
          bank_r.sc_cmd_b   <= pass_r.cmd.sc_rate;
        end else begin
          bank_r.carr_cmd_a <= pass_r.ctx.carr_rate_cmd;
          bank_r.sc_cmd_a <= pass_r.ctx.sc_rate_cmd;
          bank_r.carr_cmd_b <= is_rate ? pass_r.cmd.carr_rate : pass_r.ctx.carr_rate_cmd;
          bank_r.sc_cmd_b   <= is_rate && pass_r.cmd.sc_rate_en ? pass_r.cmd.sc_rate :
              pass_r.ctx.sc_rate_cmd;
        end

        // Integration state
        if (is_start) begin
          bank_r.dump_epoch <= '0;
          bank_r.acc        <= '0;
          bank_r.sat        <= 1'b0;
          bank_r.host_step  <= 1'b0;
          bank_r.first      <= 1'b1;
          bank_r.cfg_ver    <= pass_r.ctx.cfg_ver + 1'b1;
        end else begin
          bank_r.dump_epoch <= pass_r.ctx.dump_epoch;
          bank_r.acc        <= pass_r.ctx.acc;
          bank_r.sat        <= pass_r.ctx.sat;
          bank_r.host_step  <= pass_r.ctx.host_step;
          bank_r.first      <= pass_r.ctx.first;
          bank_r.cfg_ver    <= pass_r.ctx.cfg_ver;
        end

        // Window from 16 chips before the starting chip
        chip_start = is_start ? pass_r.cmd.code_phase[PHASE_W+:CHIP_W] : pass_r.ctx.code_chip;
        o_win_base <= chip_start >= CHIP_W'(WINDOW_LEAD) ? chip_start - CHIP_W'(WINDOW_LEAD) :
            CHIP_W'(CODE_LEN_W'(chip_start) + pass_r.cfg.code_len - CODE_LEN_W'(WINDOW_LEAD));
        slip_r <= upd_slip;
        if (is_start) begin
          o_win_ovl_idx <= '0;
        end else if (upd_slip) begin
          o_win_ovl_idx <= ovl_next >= pass_r.cfg.ovl_len ? '0 : OVL_IDX_W'(ovl_next);
        end else begin
          o_win_ovl_idx <= pass_r.ctx.ovl_idx;
        end
      end

      // Tap offsets
      step_r[2]: begin
        // Taps 1 to 4 take the spacing, with their configured sign, in
        // double-estimator mode
        for (int j = 0; j < TAPS; j++) begin
          logic [TAP_OFS_W-1:0] ofs;
          ofs = bank_r.cfg_old.taps[j].code_ofs;
          if (j >= 1 && j <= 4 && bank_r.cfg_old.track == TRACK_DE && bank_r.spacing != '0 &&
              ofs != '0) begin
            ofs = ofs[TAP_OFS_W-1] ? -{1'b0, bank_r.spacing} : {1'b0, bank_r.spacing};
          end
          bank_r.code_ofs[j] <= ofs;
        end
      end

      // Stop vector
      step_r[5]: begin
        // Vector the channel stops at
        if (hold_a) begin
          bank_r.stop_vec <= '0;
        end else if (hold_b) begin
          bank_r.stop_vec <= bank_r.rate_vec;
        end else begin
          bank_r.stop_vec <= VEC_NONE;
        end

        // A RATE due after a stop at the pass start is never applied
        if (hold_a && !rate_first_r && !is_start_r) begin
          bank_r.rate_vec    <= VEC_NONE;
          bank_r.cmd_applied <= 1'b0;
        end
      end

      default: ;
    endcase
  end

  // Closing epoch, commit vector, overlay picks and slaved epoch terms
  logic [EPOCH_W-1:0] due_epoch;
  logic [VEC_W-1:0] commit_vec;
  logic [OVL_PICKS-1:0][OVL_IDX_W-1:0] ovl_picks;
  logic [OVL_PICKS-1:0] align_match;
  logic [OVL_PICKS-1:0][SUBCHIP_W-1:0] sc_ext_old;
  logic [OVL_PICKS-1:0][SUBCHIP_W-1:0] sc_ext_new;

  grd_pass_setup_epoch #(
      .DIFF_PARTS(DIFF_PARTS)
  ) u_epoch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_step        (step_r[DIFF_PARTS+1:1]),
      .i_commit_tic  (pass_r.commit_tic),
      .i_block       (pass_r.block),
      .i_ext_epoch   (is_start ? '0 : pass_r.ctx.epoch[SUBCHIP_W-1:0]),
      .i_commit_valid(bank_r.commit_valid),
      .i_dump_epoch  (bank_r.dump_epoch),
      .i_int_epochs  (bank_r.cfg_old.int_epochs),
      .i_len         (len),
      .i_ratio_old   (bank_r.cfg_old.boc_ratio),
      .i_ratio_new   (bank_r.cfg_new.boc_ratio),
      .i_ovl_idx     (o_win_ovl_idx),
      .i_ovl_len     (bank_r.cfg_old.ovl_len),
      .i_align_res   (bank_r.cfg_new.align_res),
      .o_due_epoch   (due_epoch),
      .o_commit_vec  (commit_vec),
      .o_ovl_picks   (ovl_picks),
      .o_align_match (align_match),
      .o_sc_ext_old  (sc_ext_old),
      .o_sc_ext_new  (sc_ext_new)
  );

  // Rates, subcarrier hand-over and multiples
  logic sc_cmd_hand;
  logic sc_loop_hand;
  logic sc_hand;
  logic [PHASE_W-1:0] sc_hand_cmd;
  logic [PHASE_W-1:0] sc_hand_loop;
  logic [PHASE_W-1:0] carr_rate_a;
  logic [PHASE_W-1:0] carr_rate_b;
  logic [PHASE_W-1:0] code_rate_a;
  logic [PHASE_W-1:0] code_rate_b;
  logic [3:0][MUL_W-1:0] carr_mul_a;
  logic [3:0][MUL_W-1:0] carr_mul_b;
  logic [MUL_W-1:0] carr_spec;
  logic [3:0][MUL_W-1:0] code_mul_a;
  logic [3:0][MUL_W-1:0] code_mul_b;
  logic [MUL_W-1:0] code_spec;
  logic [3:0][MUL_W-1:0] sc_mul_a;
  logic [3:0][MUL_W-1:0] sc_mul_b;
  logic [3:0][SC_W-1:0] sc_spec;

  grd_pass_setup_rate #(
      .STEPS(STEPS)
  ) u_rate (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_step        (step_r[STEPS-1:0]),
      .i_rate_first  (rate_first),
      .i_hand_start  (is_start),
      .i_hand_entry  (hand_entry),
      .i_hand_follow (hand_follow),
      .i_hand_rate_en(pass_r.cmd.sc_rate_en),
      .i_ratio       (pass_r.cfg.boc_ratio),
      .i_hand_cmd_a  (code_cmd_a),
      .i_hand_cmd_b  (code_cmd_b),
      .i_hand_loop   (code_loop),
      .i_rate_carr   (rate_carr),
      .i_rate_code   (rate_code),
      .i_rate_sc     (rate_sc),
      .i_carr_cmd_a  (bank_r.carr_cmd_a),
      .i_carr_cmd_b  (bank_r.carr_cmd_b),
      .i_carr_loop   (bank_r.carr_loop),
      .i_code_cmd_a  (bank_r.code_cmd_a),
      .i_code_cmd_b  (bank_r.code_cmd_b),
      .i_code_loop   (bank_r.code_loop),
      .i_sc_cmd_a    (bank_r.sc_cmd_a),
      .i_sc_cmd_b    (bank_r.sc_cmd_b),
      .i_sc_loop     (bank_r.sc_loop),
      .o_sc_cmd_hand (sc_cmd_hand),
      .o_sc_loop_hand(sc_loop_hand),
      .o_sc_hand     (sc_hand),
      .o_sc_hand_cmd (sc_hand_cmd),
      .o_sc_hand_loop(sc_hand_loop),
      .o_carr_rate_a (carr_rate_a),
      .o_carr_rate_b (carr_rate_b),
      .o_code_rate_a (code_rate_a),
      .o_code_rate_b (code_rate_b),
      .o_carr_mul_a  (carr_mul_a),
      .o_carr_mul_b  (carr_mul_b),
      .o_carr_spec   (carr_spec),
      .o_code_mul_a  (code_mul_a),
      .o_code_mul_b  (code_mul_b),
      .o_code_spec   (code_spec),
      .o_sc_mul_a    (sc_mul_a),
      .o_sc_mul_b    (sc_mul_b),
      .o_sc_spec     (sc_spec),
      .o_hold_a      (hold_a),
      .o_hold_b      (hold_b)
  );

  // NCO state at the first sample
  logic [CYCLE_W-1:0] carr_cycles;
  logic [PHASE_W-1:0] carr_phase;
  logic [CHIP_W-1:0] code_chip;
  logic [PHASE_W-1:0] code_phase;
  logic [EPOCH_W-1:0] epoch;
  logic [REL_W-1:0] rel_chip;
  logic [1:0] ovl_delta;
  logic epoch_first;
  logic [SC_W-1:0] sc;

  grd_pass_setup_phase #(
      .STEPS(STEPS)
  ) u_phase (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_step            (step_r[STEPS-1:1]),
      .i_len             (len),
      .i_is_start        (is_start),
      .i_carr_cycles     (start_cycles),
      .i_carr_phase      (start_carr_phase),
      .i_code_chip       (start_chip),
      .i_code_phase      (start_code_phase),
      .i_epoch           (start_epoch),
      .i_sc_base         (start_sc),
      .i_upd_carr        (upd_carr),
      .i_upd_code        (upd_code),
      .i_upd_sc          (upd_sc),
      .i_first_carr      (first_carr),
      .i_first_code      (first_code),
      .i_first_sc        (first_sc),
      .i_ratio           (pass_r.cfg.boc_ratio),
      .i_start_code_phase(pass_r.cmd.code_phase),
      .i_prev_cmd        (pass_r.ctx.code_rate_cmd),
      .i_prev_loop       (pass_r.ctx.code_rate_loop),
      .o_carr_cycles     (carr_cycles),
      .o_carr_phase      (carr_phase),
      .o_code_chip       (code_chip),
      .o_code_phase      (code_phase),
      .o_epoch           (epoch),
      .o_rel_chip        (rel_chip),
      .o_ovl_delta       (ovl_delta),
      .o_epoch_first     (epoch_first),
      .o_sc              (sc)
  );

  assign o_busy = !step_r[0];
  assign o_done = step_r[STEPS];

  // The bank as the engine takes it
  always_comb begin
    o_bank = '0;
    o_bank.ch = bank_r.ch;
    o_bank.block = bank_r.block;
    o_bank.first_vec = bank_r.first_vec;
    o_bank.is_start = bank_r.is_start;
    o_bank.cmd_applied = bank_r.cmd_applied;
    o_bank.commit_valid = bank_r.commit_valid;
    o_bank.commit_vec = commit_vec;
    o_bank.rate_vec = bank_r.rate_vec;
    o_bank.stop_vec = bank_r.stop_vec;
    o_bank.sc_step_en = bank_r.sc_step_en;
    o_bank.snap_en = bank_r.snap_en;
    o_bank.snap_slot = bank_r.snap_slot;
    o_bank.snap_vec = bank_r.snap_vec;
    o_bank.cfg_old = bank_r.cfg_old;
    o_bank.cfg_new = bank_r.cfg_new;
    o_bank.spacing = bank_r.spacing;
    o_bank.code_ofs = bank_r.code_ofs;
    o_bank.dump_epoch = bank_r.dump_epoch;
    o_bank.due_epoch = due_epoch;
    o_bank.align_match = align_match;
    o_bank.carr_cmd_a = bank_r.carr_cmd_a;
    o_bank.carr_cmd_b = bank_r.carr_cmd_b;
    o_bank.carr_loop = bank_r.carr_loop;
    o_bank.code_cmd_a = bank_r.code_cmd_a;
    o_bank.code_cmd_b = bank_r.code_cmd_b;
    o_bank.code_loop = bank_r.code_loop;
    o_bank.ovl_picks = ovl_picks;
    o_bank.sc_ext_old = sc_ext_old;
    o_bank.sc_ext_new = sc_ext_new;
    o_bank.acc = bank_r.acc;
    o_bank.sat = bank_r.sat;
    o_bank.host_step = bank_r.host_step;
    o_bank.first = bank_r.first;
    o_bank.cfg_ver = bank_r.cfg_ver;
    o_bank.rate_step = bank_r.rate_step;

    // Subcarrier terms, handed over for a START without a subcarrier rate of
    // its own and for a stale update in double-estimator mode
    o_bank.sc_cmd_a = sc_cmd_hand ? sc_hand_cmd : bank_r.sc_cmd_a;
    o_bank.sc_cmd_b = sc_cmd_hand ? sc_hand_cmd : bank_r.sc_cmd_b;
    o_bank.sc_loop = sc_loop_hand ? sc_hand_loop : bank_r.sc_loop;
    o_bank.sc_hand = sc_hand;
    o_bank.sc_hand_cmd = sc_hand_cmd;
    o_bank.sc_hand_loop = sc_hand_loop;

    // Rates and multiples
    o_bank.carr_rate_a = carr_rate_a;
    o_bank.carr_rate_b = carr_rate_b;
    o_bank.code_rate_a = code_rate_a;
    o_bank.code_rate_b = code_rate_b;
    o_bank.carr_mul_a = carr_mul_a;
    o_bank.carr_mul_b = carr_mul_b;
    o_bank.carr_spec = carr_spec;
    o_bank.code_mul_a = code_mul_a;
    o_bank.code_mul_b = code_mul_b;
    o_bank.code_spec = code_spec;
    o_bank.sc_mul_a = sc_mul_a;
    o_bank.sc_mul_b = sc_mul_b;
    o_bank.sc_spec = sc_spec;

    // NCO state at the first sample
    o_bank.carr_cycles = carr_cycles;
    o_bank.carr_phase = carr_phase;
    o_bank.code_chip = code_chip;
    o_bank.code_phase = code_phase;
    o_bank.epoch = epoch;
    o_bank.rel_chip = rel_chip;
    o_bank.ovl_delta = ovl_delta;
    o_bank.epoch_first = epoch_first;
    o_bank.sc = sc;
  end

  // Window request
  assign o_win_start  = step_r[2];
  assign o_win_slot   = bank_r.cfg_old.code_slot;
  assign o_win_len    = bank_r.cfg_old.code_len;
  assign o_win_ovl_en = {bank_r.commit_valid && bank_r.cfg_new.ovl_en, bank_r.cfg_old.ovl_en};
  assign o_win_ovl_slot = {bank_r.cfg_new.ovl_slot, bank_r.cfg_old.ovl_slot};
  assign o_win_ovl_len = bank_r.cfg_old.ovl_len;
  assign o_win_ovl_offset = {bank_r.cfg_new.ovl_offset, bank_r.cfg_old.ovl_offset};

  // The engine takes the come-up mark as the pass is accepted
  logic unused_unwritten;
  assign unused_unwritten = pass_r.unwritten;

  // Setup checks
  // verilog_format: off
  a_step_onehot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot(step_r))
    else $error("%m: setup step not one-hot");
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> step_r[0])
    else $error("%m: pass taken while the previous setup runs");
  a_code_len: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[2] |-> len >= CODE_LEN_W'(CODE_LEN_MIN) && len <= CODE_LEN_W'(CODE_LEN_MAX))
    else $error("%m: code length outside the specification's range");
  a_slip_below_len: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[2] && slip_r && bank_r.cfg_old.ovl_len != '0 |->
        CODE_LEN_W'(o_win_ovl_idx) < bank_r.cfg_old.ovl_len)
    else $error("%m: overlay slip left the index at or above OVL_LEN");
  a_slip_current: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[2] && slip_r |-> !bank_r.is_start && bank_r.cfg_ver == pass_r.upd.cfg_ver)
    else $error("%m: overlay slip applied from a stale update");
  a_hand_phase: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[8] && is_start_r |->
        sc == SC_W'(64'(pass_r.cfg.boc_ratio) * pass_r.cmd.code_phase)
          + (pass_r.cmd.sc_step_en ? pass_r.cmd.sc_phase : '0))
    else $error("%m: START subcarrier phase is not the ratio times the code phase");
  // verilog_format: on

endmodule
