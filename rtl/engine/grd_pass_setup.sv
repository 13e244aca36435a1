// Pass setup: rates, rate multiples and the NCO state at the first sample
//
// A pass is taken through ten fixed steps. Every add has registered operands
// and a result register of its own, and adds wider than 32 bits are split into
// a low and a high half in consecutive steps with the carry in between, so the
// setup never sets the engine's clock. The loop update and a RATE due at the
// first sample are folded into the starting state here, so the stream only
// ever sees a RATE at a later vector. The code window fetch is started from
// the second step. A code rate in use of half a chip per sample or more stops
// the channel, and we then zero the rate multiples from that point so the pass
// stays inside its code window. An overlay slip of the update moves the
// stored overlay index on by one before anything reads it. A START, and a
// pass that may enter double-estimator mode through its commit, take the
// subcarrier rates as the ratio times the code's, and the START its phase
// too.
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
  localparam int COUNT_LO = EPOCH_W / 2;

  // Split adds: rates, phases with their steps, and the subcarrier
  localparam int RATE_LO = PHASE_W / 2;
  localparam int RATE_HI = PHASE_W - RATE_LO;
  localparam int MUL_LO = MUL_LO_W;
  localparam int MUL_HI = MUL_W - MUL_LO;
  localparam int SC_LO = SC_W / 2;
  localparam int SC_HI = SC_W - SC_LO;

  // The commit distance is taken in four parts, one a step
  localparam int DIFF_PARTS = 4;
  localparam int DIFF_W = SMP_IDX_W / DIFF_PARTS;

  // Rates in the order of the carries below. The carrier and code rates are
  // added a step ahead of the subcarrier's, whose terms may be products.
  localparam int RATES = 6;
  localparam int CODE_RATES = 4;
  localparam int CARR_A = 0;
  localparam int CARR_B = 1;
  localparam int CODE_A = 2;
  localparam int CODE_B = 3;
  localparam int SC_A = 4;
  localparam int SC_B = 5;

  // One bit per step, bit 0 while idle
  logic         [       STEPS:0]                         step_r;
  pass_in_t                                              pass_r;
  eng_bank_t                                             bank_r;

  // First step results
  logic                                                  is_start_r;
  logic                                                  rate_first_r;
  logic         [     MUL_W-1:0]                         first_carr_r;
  logic         [     MUL_W-1:0]                         first_code_r;
  logic         [      SC_W-1:0]                         first_sc_r;
  logic         [     MUL_W-1:0]                         rate_carr_r;
  logic         [     MUL_W-1:0]                         rate_code_r;
  logic         [      SC_W-1:0]                         rate_sc_r;

  // Phase adders and their operands
  logic         [     MUL_W-1:0]                         carr_op_r;
  logic         [     MUL_W-1:0]                         code_op_r;
  logic         [      SC_W-1:0]                         sc_op_r;
  logic         [      SC_W-1:0]                         sc_base_r;
  logic         [     MUL_W-1:0]                         carr_sum_r;
  logic         [     MUL_W-1:0]                         code_sum_r;
  logic         [      SC_W-1:0]                         sc_sum_r;
  logic                                                  carr_carry_r;
  logic                                                  code_carry_r;
  logic                                                  sc_carry_r;
  logic         [      MUL_LO:0]                         carr_lo;
  logic         [      MUL_LO:0]                         code_lo;
  logic         [       SC_LO:0]                         sc_lo;
  logic         [    MUL_HI-1:0]                         carr_hi;
  logic         [    MUL_HI-1:0]                         code_hi;
  logic         [     SC_HI-1:0]                         sc_hi;

  // Rates in use
  logic         [CODE_RATES-1:0][PHASE_W-1:0]            cmd_term;
  logic         [CODE_RATES-1:0][PHASE_W-1:0]            loop_term;
  logic         [CODE_RATES-1:0][  RATE_LO:0]            rate_lo;
  logic         [CODE_RATES-1:0][RATE_HI-1:0]            rate_hi;
  logic         [     RATES-1:0]                         rate_carry_r;
  logic         [   PHASE_W-1:0]                         sc_rate_a_r;
  logic         [   PHASE_W-1:0]                         sc_rate_b_r;

  // Subcarrier hand-over: ratio products of the code command terms before
  // and after a RATE, of the code loop term and of a START's code phase
  logic                                                  hand_start_r;
  logic                                                  hand_entry_r;
  logic                                                  hand_follow_r;
  logic                                                  hand_rate_en_r;
  logic                                                  hand_step_en_r;
  logic         [     BOC_W-1:0]                         hand_ratio_r;
  ratio_parts_t                                          hand_cmd_a_parts_r;
  ratio_parts_t                                          hand_cmd_b_parts_r;
  ratio_parts_t                                          hand_loop_parts_r;
  ratio_parts_t                                          hand_phase_parts_r;
  logic         [   PHASE_W-1:0]                         hand_cmd_a;
  logic         [   PHASE_W-1:0]                         hand_cmd_b;
  logic         [   PHASE_W-1:0]                         hand_loop;
  logic         [      SC_W-1:0]                         hand_phase_r;

  // Subcarrier rate terms as the adds take them
  logic         [   PHASE_W-1:0]                         sc_cmd_a_op_r;
  logic         [   PHASE_W-1:0]                         sc_cmd_b_op_r;
  logic         [   PHASE_W-1:0]                         sc_loop_op_r;
  logic         [     RATE_LO:0]                         sc_rate_a_lo;
  logic         [     RATE_LO:0]                         sc_rate_b_lo;
  logic         [   RATE_HI-1:0]                         sc_rate_a_hi;
  logic         [   RATE_HI-1:0]                         sc_rate_b_hi;

  // Rates in use after the code rate check, and their multiples
  logic                                                  hold_a;
  logic                                                  hold_b;
  logic         [     RATES-1:0][  MUL_W-1:0]            held;
  logic         [     RATES-1:0][        3:0][MUL_W-1:0] mul;
  logic         [     RATES-1:0][   MUL_LO:0]            three_lo;
  logic         [     RATES-1:0][ MUL_HI-1:0]            three_hi;
  logic         [     RATES-1:0]                         three_carry_r;

  // Increments into the RATE target
  logic         [      MUL_LO:0]                         carr_spec_lo;
  logic         [      MUL_LO:0]                         code_spec_lo;
  logic         [    MUL_HI-1:0]                         carr_spec_hi;
  logic         [    MUL_HI-1:0]                         code_spec_hi;
  logic                                                  carr_spec_carry_r;
  logic                                                  code_spec_carry_r;
  logic         [           3:0][    SC_LO:0]            sc_spec_lo;
  logic         [           3:0][  SC_HI-1:0]            sc_spec_hi;
  logic         [           3:0]                         sc_spec_carry_r;

  // Chip wrap and counts
  logic         [           2:0]                         epoch_steps_r;
  logic         [           1:0]                         epoch_step_r;
  logic         [           3:0]                         cycle_step_r;
  logic         [           1:0]                         count_carry_r;
  logic         [    COUNT_LO:0]                         cycles_lo;
  logic         [    COUNT_LO:0]                         epoch_lo;

  // Natural epoch at the first sample: the stored phase against the code rate
  // in use before the pass
  logic         [   RATE_LO-1:0]                         prev_rate_lo_r;
  logic                                                  prev_carry_r;
  logic         [   RATE_HI-1:0]                         prev_rate_hi_r;
  logic         [     RATE_LO:0]                         prev_lo;
  logic         [   RATE_HI-1:0]                         prev_hi;
  logic                                                  phase_below_lo_r;
  logic                                                  natural_wrap_r;

  // Epoch that closes the open integration
  logic         [    COUNT_LO:0]                         due_lo;
  logic         [  COUNT_LO-1:0]                         due_hi;
  logic                                                  due_carry_r;

  // Distance from the pass's first sample to the commit tic
  logic         [DIFF_PARTS-1:0][ DIFF_W-1:0]            tic_part;
  logic         [DIFF_PARTS-1:0][ DIFF_W-1:0]            base_part;
  logic         [DIFF_PARTS-1:0][ DIFF_W-1:0]            diff_r;
  logic         [DIFF_PARTS-1:0][   DIFF_W:0]            diff_part;
  logic         [DIFF_PARTS-1:0]                         diff_borrow_r;
  logic         [DIFF_PARTS-1:0]                         diff_step;

  // Epoch term of the slaved subcarrier
  logic         [ SUBCHIP_W-1:0]                         ext_epoch_r;
  logic         [ SUBCHIP_W-1:0]                         ext_step_old_r;
  logic         [ SUBCHIP_W-1:0]                         ext_step_new_r;
  logic         [ SUBCHIP_W-1:0]                         ext_old_r;
  logic         [ SUBCHIP_W-1:0]                         ext_new_r;

  logic         [CODE_LEN_W-1:0]                         len;
  logic                                                  slip_r;

  assign len = bank_r.cfg_old.code_len;

  // Phase adders. The operand registers hold the update step first and the
  // RATE step at the first sample after the first chip wrap.
  assign carr_lo = {1'b0, bank_r.carr_phase[MUL_LO-1:0]} + {1'b0, carr_op_r[MUL_LO-1:0]};
  assign code_lo = {1'b0, bank_r.code_phase[MUL_LO-1:0]} + {1'b0, code_op_r[MUL_LO-1:0]};
  assign sc_lo = {1'b0, sc_base_r[SC_LO-1:0]} + {1'b0, sc_op_r[SC_LO-1:0]};
  assign carr_hi = MUL_HI'(bank_r.carr_phase[PHASE_W-1:MUL_LO]) + carr_op_r[MUL_W-1:MUL_LO] +
      MUL_HI'(carr_carry_r);
  assign code_hi = MUL_HI'(bank_r.code_phase[PHASE_W-1:MUL_LO]) + code_op_r[MUL_W-1:MUL_LO] +
      MUL_HI'(code_carry_r);
  assign sc_hi = sc_base_r[SC_W-1:SC_LO] + sc_op_r[SC_W-1:SC_LO] + SC_HI'(sc_carry_r);

  // Rate adders: command term plus loop term
  always_comb begin
    cmd_term[CARR_A]  = bank_r.carr_cmd_a;
    cmd_term[CARR_B]  = bank_r.carr_cmd_b;
    cmd_term[CODE_A]  = bank_r.code_cmd_a;
    cmd_term[CODE_B]  = bank_r.code_cmd_b;
    loop_term[CARR_A] = bank_r.carr_loop;
    loop_term[CARR_B] = bank_r.carr_loop;
    loop_term[CODE_A] = bank_r.code_loop;
    loop_term[CODE_B] = bank_r.code_loop;
    for (int r = 0; r < CODE_RATES; r++) begin
      rate_lo[r] = {1'b0, cmd_term[r][RATE_LO-1:0]} + {1'b0, loop_term[r][RATE_LO-1:0]};
      rate_hi[r] = cmd_term[r][PHASE_W-1:RATE_LO] + loop_term[r][PHASE_W-1:RATE_LO] +
          RATE_HI'(rate_carry_r[r]);
    end
  end

  // Subcarrier rate adders, a step behind the others
  assign hand_cmd_a = PHASE_W'(ratio_join(hand_cmd_a_parts_r));
  assign hand_cmd_b = PHASE_W'(ratio_join(hand_cmd_b_parts_r));
  assign hand_loop = PHASE_W'(ratio_join(hand_loop_parts_r));
  assign sc_rate_a_lo = {1'b0, sc_cmd_a_op_r[RATE_LO-1:0]} + {1'b0, sc_loop_op_r[RATE_LO-1:0]};
  assign sc_rate_b_lo = {1'b0, sc_cmd_b_op_r[RATE_LO-1:0]} + {1'b0, sc_loop_op_r[RATE_LO-1:0]};
  assign sc_rate_a_hi = sc_cmd_a_op_r[PHASE_W-1:RATE_LO] + sc_loop_op_r[PHASE_W-1:RATE_LO] +
      RATE_HI'(rate_carry_r[SC_A]);
  assign sc_rate_b_hi = sc_cmd_b_op_r[PHASE_W-1:RATE_LO] + sc_loop_op_r[PHASE_W-1:RATE_LO] +
      RATE_HI'(rate_carry_r[SC_B]);

  // Multiples are taken from the rates as the fourth step leaves them
  assign hold_a = bank_r.code_rate_a[PHASE_W-1];
  assign hold_b = hold_a || bank_r.code_rate_b[PHASE_W-1];

  always_comb begin
    held[CARR_A] = hold_a ? '0 : MUL_W'($signed(bank_r.carr_rate_a));
    held[CARR_B] = hold_b ? '0 : MUL_W'($signed(bank_r.carr_rate_b));
    held[CODE_A] = hold_a ? '0 : MUL_W'(bank_r.code_rate_a);
    held[CODE_B] = hold_b ? '0 : MUL_W'(bank_r.code_rate_b);
    held[SC_A]   = hold_a ? '0 : MUL_W'(sc_rate_a_r);
    held[SC_B]   = hold_b ? '0 : MUL_W'(sc_rate_b_r);
    mul[CARR_A]  = bank_r.carr_mul_a;
    mul[CARR_B]  = bank_r.carr_mul_b;
    mul[CODE_A]  = bank_r.code_mul_a;
    mul[CODE_B]  = bank_r.code_mul_b;
    mul[SC_A]    = bank_r.sc_mul_a;
    mul[SC_B]    = bank_r.sc_mul_b;

    // Three times a rate is once plus twice, from the registered multiples
    for (int r = 0; r < RATES; r++) begin
      three_lo[r] = {1'b0, mul[r][0][MUL_LO-1:0]} + {1'b0, mul[r][1][MUL_LO-1:0]};
      three_hi[r] = mul[r][0][MUL_W-1:MUL_LO] + mul[r][1][MUL_W-1:MUL_LO] +
          MUL_HI'(three_carry_r[r]);
    end
  end

  // Increments into the RATE target: four rates plus the RATE step
  assign carr_spec_lo = {1'b0, bank_r.carr_mul_a[3][MUL_LO-1:0]} + {1'b0, rate_carr_r[MUL_LO-1:0]};
  assign code_spec_lo = {1'b0, bank_r.code_mul_a[3][MUL_LO-1:0]} + {1'b0, rate_code_r[MUL_LO-1:0]};
  assign carr_spec_hi = bank_r.carr_mul_a[3][MUL_W-1:MUL_LO] + rate_carr_r[MUL_W-1:MUL_LO] +
      MUL_HI'(carr_spec_carry_r);
  assign code_spec_hi = bank_r.code_mul_a[3][MUL_W-1:MUL_LO] + rate_code_r[MUL_W-1:MUL_LO] +
      MUL_HI'(code_spec_carry_r);

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      sc_spec_lo[k] = {1'b0, SC_LO'(bank_r.sc_mul_a[k])} + {1'b0, rate_sc_r[SC_LO-1:0]};
      sc_spec_hi[k] = SC_HI'(bank_r.sc_mul_a[k] >> SC_LO) + rate_sc_r[SC_W-1:SC_LO] +
          SC_HI'(sc_spec_carry_r[k]);
    end
  end

  // Counts after a chip wrap: the steps' sign extension goes to the high halves
  assign cycles_lo = {1'b0, bank_r.carr_cycles[COUNT_LO-1:0]} + {1'b0, COUNT_LO'($signed(
      cycle_step_r
  ))};
  assign epoch_lo = {1'b0, bank_r.epoch[COUNT_LO-1:0]} + {1'b0, COUNT_LO'($signed(epoch_step_r))};

  // Code rate before the pass, and the epoch that closes the integration
  assign prev_lo = {1'b0, pass_r.ctx.code_rate_cmd[RATE_LO-1:0]} +
      {1'b0, pass_r.ctx.code_rate_loop[RATE_LO-1:0]};
  assign prev_hi = pass_r.ctx.code_rate_cmd[PHASE_W-1:RATE_LO] +
      pass_r.ctx.code_rate_loop[PHASE_W-1:RATE_LO] + RATE_HI'(prev_carry_r);
  assign due_lo = {1'b0, bank_r.dump_epoch[COUNT_LO-1:0]} +
      (COUNT_LO + 1)'(bank_r.cfg_old.int_epochs);
  assign due_hi = bank_r.dump_epoch[EPOCH_W-1:COUNT_LO] + COUNT_LO'(due_carry_r);

  // Commit distance: the tic index less the block's first sample, one part a
  // step from the first step on
  assign tic_part = pass_r.commit_tic;
  assign base_part = {pass_r.block, OFS_W'(0)};
  assign diff_step = step_r[DIFF_PARTS:1];

  always_comb begin
    diff_part[0] = {1'b0, tic_part[0]} - {1'b0, base_part[0]};
    for (int p = 1; p < DIFF_PARTS; p++) begin
      diff_part[p] = {1'b0, tic_part[p]} - {1'b0, base_part[p]} - (DIFF_W + 1)'(diff_borrow_r[p-1]);
    end
  end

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

  // Commit distance parts
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < DIFF_PARTS; p++) begin
      if (diff_step[p]) begin
        {diff_borrow_r[p], diff_r[p]} <= diff_part[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    case (1'b1)
      // Commands, loop update and the starting point
      step_r[1]: begin
        logic                  is_start;
        logic                  is_rate;
        logic                  rate_first;
        logic                  ver_ok;
        logic                  upd_rate;
        logic                  upd_step;
        logic                  upd_slip;
        logic [CODE_LEN_W-1:0] ovl_next;
        logic                  vector_ctrl;
        logic                  de;
        logic [    CHIP_W-1:0] chip_start;
        logic [   PHASE_W-1:0] code_cmd_a;
        logic [   PHASE_W-1:0] code_cmd_b;
        logic [   PHASE_W-1:0] code_loop;
        is_start    = pass_r.cmd_valid && pass_r.cmd.op == OP_START;
        is_rate     = pass_r.cmd_valid && pass_r.cmd.op == OP_RATE;
        rate_first  = is_rate && vec_of(pass_r.cmd.target[OFS_W-1:0]) == '0;
        ver_ok      = pass_r.upd.cfg_ver == pass_r.ctx.cfg_ver;
        upd_rate    = pass_r.upd_valid && pass_r.upd.rate_en && !is_start;
        upd_step    = pass_r.upd_valid && pass_r.upd.step_en && ver_ok && !is_start;
        upd_slip    = pass_r.upd_valid && pass_r.upd.slip && ver_ok && !is_start;
        ovl_next    = CODE_LEN_W'(pass_r.ctx.ovl_idx) + 1'b1;
        vector_ctrl = pass_r.cfg.ctrl == CTRL_VECTOR;
        de          = pass_r.cfg.track == TRACK_DE;
        code_cmd_a  = is_start ? pass_r.cmd.code_rate : pass_r.ctx.code_rate_cmd;
        code_cmd_b  = is_start || is_rate ? pass_r.cmd.code_rate : pass_r.ctx.code_rate_cmd;
        if (is_start || vector_ctrl) begin
          code_loop = '0;
        end else begin
          code_loop = upd_rate ? pass_r.upd.code_rate_loop : pass_r.ctx.code_rate_loop;
        end
        is_start_r <= is_start;
        rate_first_r <= rate_first;

        // Hand-over products with the ratio of the configuration in use
        hand_start_r <= is_start;
        hand_entry_r <= !is_start && pass_r.commit_valid && !de && pass_r.cfg_new.track == TRACK_DE;
        hand_follow_r <= !is_start && de && upd_rate && !ver_ok;
        hand_rate_en_r <= pass_r.cmd.sc_rate_en;
        hand_step_en_r <= pass_r.cmd.sc_step_en;
        hand_ratio_r <= pass_r.cfg.boc_ratio;
        hand_cmd_a_parts_r <= ratio_split(SC_W'(code_cmd_a), pass_r.cfg.boc_ratio);
        hand_cmd_b_parts_r <= ratio_split(SC_W'(code_cmd_b), pass_r.cfg.boc_ratio);
        hand_loop_parts_r <= ratio_split(SC_W'(code_loop), pass_r.cfg.boc_ratio);
        hand_phase_parts_r <= ratio_split(pass_r.cmd.code_phase, pass_r.cfg.boc_ratio);

        bank_r <= '0;
        bank_r.ch <= pass_r.ch;
        bank_r.block <= pass_r.block;
        bank_r.first_vec <= is_start ? vec_of(pass_r.start_ofs) : '0;
        bank_r.is_start <= is_start;
        bank_r.cmd_applied <= is_start || is_rate;
        bank_r.commit_valid <= pass_r.commit_valid && !is_start;
        bank_r.rate_vec <= is_rate ? {1'b0, vec_of(pass_r.cmd.target[OFS_W-1:0])} : VEC_NONE;
        bank_r.sc_step_en <= is_rate && pass_r.cmd.sc_step_en;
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
        {prev_carry_r, prev_rate_lo_r} <= prev_lo;

        // Starting point
        if (is_start) begin
          bank_r.carr_cycles <= '0;
          bank_r.carr_phase  <= pass_r.cmd.carr_phase;
          bank_r.code_chip   <= pass_r.cmd.code_phase[PHASE_W+:CHIP_W];
          bank_r.code_phase  <= pass_r.cmd.code_phase[PHASE_W-1:0];
          bank_r.epoch       <= '0;
          bank_r.dump_epoch  <= '0;
          bank_r.acc         <= '0;
          bank_r.sat         <= 1'b0;
          bank_r.first       <= 1'b1;
          bank_r.cfg_ver     <= pass_r.ctx.cfg_ver + 1'b1;

          // The hand-over adds the ratio product later, in place of a
          // RATE step
          sc_base_r          <= pass_r.cmd.sc_step_en ? pass_r.cmd.sc_phase : '0;
        end else begin
          bank_r.carr_cycles <= pass_r.ctx.carr_cycles;
          bank_r.carr_phase  <= pass_r.ctx.carr_phase;
          bank_r.code_chip   <= pass_r.ctx.code_chip;
          bank_r.code_phase  <= pass_r.ctx.code_phase;
          bank_r.epoch       <= pass_r.ctx.epoch;
          bank_r.dump_epoch  <= pass_r.ctx.dump_epoch;
          bank_r.acc         <= pass_r.ctx.acc;
          bank_r.sat         <= pass_r.ctx.sat;
          bank_r.first       <= pass_r.ctx.first;
          bank_r.cfg_ver     <= pass_r.ctx.cfg_ver;
          sc_base_r          <= {pass_r.ctx.sc_count, pass_r.ctx.sc_phase};
        end
        bank_r.rel_chip <= REL_W'(WINDOW_LEAD);

        // Phase steps: the loop update's go to the adders first
        carr_op_r <= upd_step ? MUL_W'($signed(pass_r.upd.carr_step)) : '0;
        code_op_r <= upd_step ? pass_r.upd.code_step[MUL_W-1:0] : '0;
        sc_op_r <= upd_step && de ? pass_r.upd.sc_step : '0;
        first_carr_r <= rate_first && pass_r.cmd.carr_step_en ? MUL_W'($signed(
            pass_r.cmd.carr_phase
        )) : '0;
        first_code_r <= rate_first && pass_r.cmd.code_step_en ?
            pass_r.cmd.code_phase[MUL_W-1:0] : '0;
        first_sc_r <= rate_first && de && pass_r.cmd.sc_step_en ? pass_r.cmd.sc_phase : '0;
        rate_carr_r <= is_rate && pass_r.cmd.carr_step_en ? MUL_W'($signed(
            pass_r.cmd.carr_phase
        )) : '0;
        rate_code_r <= is_rate && pass_r.cmd.code_step_en ? pass_r.cmd.code_phase[MUL_W-1:0] : '0;
        rate_sc_r <= is_rate && pass_r.cmd.sc_step_en ? pass_r.cmd.sc_phase : '0;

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
        ext_epoch_r <= is_start ? '0 : pass_r.ctx.epoch[SUBCHIP_W-1:0];
      end

      // Rates, the update step and the integration's closing epoch, low halves
      step_r[2]: begin
        logic [ OVL_IDX_W-1:0] ovl_start;
        logic [CODE_LEN_W-1:0] ovl_len;
        {rate_carry_r[CARR_A], bank_r.carr_rate_a[RATE_LO-1:0]} <= rate_lo[CARR_A];
        {rate_carry_r[CARR_B], bank_r.carr_rate_b[RATE_LO-1:0]} <= rate_lo[CARR_B];
        {rate_carry_r[CODE_A], bank_r.code_rate_a[RATE_LO-1:0]} <= rate_lo[CODE_A];
        {rate_carry_r[CODE_B], bank_r.code_rate_b[RATE_LO-1:0]} <= rate_lo[CODE_B];
        {carr_carry_r, carr_sum_r[MUL_LO-1:0]}                  <= carr_lo;
        {code_carry_r, code_sum_r[MUL_LO-1:0]}                  <= code_lo;
        {sc_carry_r, sc_sum_r[SC_LO-1:0]}                       <= sc_lo;
        prev_rate_hi_r                                          <= prev_hi;
        {due_carry_r, bank_r.due_epoch[COUNT_LO-1:0]}           <= due_lo;

        // Subcarrier terms for the adds. A START and a pass that may enter
        // double-estimator mode take the ratio times the code terms,
        // and so does the loop term of a stale update in that mode. A RATE at
        // the first sample sets the rates from the start.
        hand_phase_r                                            <= ratio_join(hand_phase_parts_r);
        bank_r.sc_hand                                          <= hand_entry_r;
        bank_r.sc_hand_cmd                                      <= hand_cmd_b;
        bank_r.sc_hand_loop                                     <= hand_loop;
        if (hand_entry_r) begin
          sc_cmd_a_op_r <= rate_first_r ? hand_cmd_b : hand_cmd_a;
          sc_cmd_b_op_r <= hand_cmd_b;
          sc_loop_op_r  <= hand_loop;
        end else if (hand_follow_r) begin
          sc_cmd_a_op_r  <= rate_first_r ? bank_r.sc_cmd_b : bank_r.sc_cmd_a;
          sc_cmd_b_op_r  <= bank_r.sc_cmd_b;
          sc_loop_op_r   <= hand_loop;
          bank_r.sc_loop <= hand_loop;
        end else if (hand_start_r && !hand_rate_en_r) begin
          sc_cmd_a_op_r   <= hand_cmd_b;
          sc_cmd_b_op_r   <= hand_cmd_b;
          sc_loop_op_r    <= bank_r.sc_loop;
          bank_r.sc_cmd_a <= hand_cmd_b;
          bank_r.sc_cmd_b <= hand_cmd_b;
        end else begin
          sc_cmd_a_op_r <= rate_first_r ? bank_r.sc_cmd_b : bank_r.sc_cmd_a;
          sc_cmd_b_op_r <= bank_r.sc_cmd_b;
          sc_loop_op_r  <= bank_r.sc_loop;
        end

        // Epoch step of the slaved sub-chip count, R LEN, for both ratios.
        // The code length stays the old one until the next pass.
        ext_step_old_r <= SUBCHIP_W'(bank_r.cfg_old.boc_ratio * len);
        ext_step_new_r <= SUBCHIP_W'(bank_r.cfg_new.boc_ratio * len);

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

        // Overlay indexes one epoch either side of the start. A commit keeps
        // the old overlay length until the next pass, so both configurations
        // count with it.
        ovl_start = o_win_ovl_idx;
        ovl_len   = bank_r.cfg_old.ovl_len;
        if (ovl_len == '0) begin
          bank_r.ovl_picks <= '0;
        end else begin
          bank_r.ovl_picks[1] <= ovl_start;
          bank_r.ovl_picks[0] <= ovl_start == '0 ? OVL_IDX_W'(ovl_len - 1'b1) : ovl_start - 1'b1;
          bank_r.ovl_picks[2] <= CODE_LEN_W'(ovl_start) + 1'b1 >= ovl_len ? '0 : ovl_start + 1'b1;
        end
      end

      // High halves
      step_r[3]: begin
        bank_r.carr_rate_a[PHASE_W-1:RATE_LO] <= rate_hi[CARR_A];
        bank_r.carr_rate_b[PHASE_W-1:RATE_LO] <= rate_hi[CARR_B];
        bank_r.code_rate_a[PHASE_W-1:RATE_LO] <= rate_hi[CODE_A];
        bank_r.code_rate_b[PHASE_W-1:RATE_LO] <= rate_hi[CODE_B];
        {rate_carry_r[SC_A], sc_rate_a_r[RATE_LO-1:0]} <= sc_rate_a_lo;
        {rate_carry_r[SC_B], sc_rate_b_r[RATE_LO-1:0]} <= sc_rate_b_lo;
        carr_sum_r[MUL_W-1:MUL_LO] <= carr_hi;
        code_sum_r[MUL_W-1:MUL_LO] <= code_hi;
        sc_sum_r[SC_W-1:SC_LO] <= sc_hi;
        bank_r.due_epoch[EPOCH_W-1:COUNT_LO] <= due_hi;
        phase_below_lo_r <= bank_r.code_phase[RATE_LO-1:0] < prev_rate_lo_r;

        // Epoch term at the stored epoch
        ext_old_r <= SUBCHIP_W'(ext_epoch_r * ext_step_old_r);
        ext_new_r <= SUBCHIP_W'(ext_epoch_r * ext_step_new_r);

        // Aligned commit test of each overlay pick
        for (int k = 0; k < OVL_PICKS; k++) begin
          bank_r.align_match[k] <= bank_r.ovl_picks[k] == bank_r.cfg_new.align_res;
        end
      end

      // The chip wrap after the update step. The adders take the RATE step
      // at the first sample next, and a RATE there sets the rates.
      step_r[4]: begin
        logic [RATE_HI-1:0] phase_hi;
        phase_hi = bank_r.code_phase[PHASE_W-1:RATE_LO];
        natural_wrap_r <= !is_start_r && bank_r.code_chip == '0 &&
            (phase_hi < prev_rate_hi_r || phase_hi == prev_rate_hi_r && phase_below_lo_r);
        wrap_chip(carr_sum_r, code_sum_r, 1'b0);
        carr_op_r <= first_carr_r;
        code_op_r <= first_code_r;
        sc_op_r <= hand_start_r ? hand_phase_r : first_sc_r;
        sc_base_r <= sc_sum_r;
        sc_rate_a_r[PHASE_W-1:RATE_LO] <= sc_rate_a_hi;
        sc_rate_b_r[PHASE_W-1:RATE_LO] <= sc_rate_b_hi;
        if (rate_first_r) begin
          bank_r.carr_rate_a <= bank_r.carr_rate_b;
          bank_r.code_rate_a <= bank_r.code_rate_b;
        end
        bank_r.sc_ext_old[0] <= ext_old_r - ext_step_old_r;
        bank_r.sc_ext_old[1] <= ext_old_r;
        bank_r.sc_ext_old[2] <= ext_old_r + ext_step_old_r;
        bank_r.sc_ext_new[0] <= ext_new_r - ext_step_new_r;
        bank_r.sc_ext_new[1] <= ext_new_r;
        bank_r.sc_ext_new[2] <= ext_new_r + ext_step_new_r;
      end

      // Code rate check and multiples, the counts after the update step and
      // the RATE step at the first sample, low halves
      step_r[5]: begin
        count_lo();
        {carr_carry_r, carr_sum_r[MUL_LO-1:0]} <= carr_lo;
        {code_carry_r, code_sum_r[MUL_LO-1:0]} <= code_lo;
        {sc_carry_r, sc_sum_r[SC_LO-1:0]} <= sc_lo;

        // Commit switch not before the tic's vector
        if (!bank_r.commit_valid || !diff_r[DIFF_PARTS-1][DIFF_W-1] &&
            SMP_IDX_W'(diff_r) >= SMP_IDX_W'(BLOCK_SAMPLES)) begin
          bank_r.commit_vec <= VEC_NONE;
        end else if (diff_r[DIFF_PARTS-1][DIFF_W-1]) begin
          bank_r.commit_vec <= '0;
        end else begin
          bank_r.commit_vec <= {1'b0, vec_of(diff_r[0][OFS_W-1:0])};
        end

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

        // Once, twice and four times each rate; three times follows
        bank_r.carr_mul_a[0] <= held[CARR_A];
        bank_r.carr_mul_b[0] <= held[CARR_B];
        bank_r.code_mul_a[0] <= held[CODE_A];
        bank_r.code_mul_b[0] <= held[CODE_B];
        bank_r.sc_mul_a[0]   <= held[SC_A];
        bank_r.sc_mul_b[0]   <= held[SC_B];
        bank_r.carr_mul_a[1] <= held[CARR_A] << 1;
        bank_r.carr_mul_b[1] <= held[CARR_B] << 1;
        bank_r.code_mul_a[1] <= held[CODE_A] << 1;
        bank_r.code_mul_b[1] <= held[CODE_B] << 1;
        bank_r.sc_mul_a[1]   <= held[SC_A] << 1;
        bank_r.sc_mul_b[1]   <= held[SC_B] << 1;
        bank_r.carr_mul_a[3] <= held[CARR_A] << 2;
        bank_r.carr_mul_b[3] <= held[CARR_B] << 2;
        bank_r.code_mul_a[3] <= held[CODE_A] << 2;
        bank_r.code_mul_b[3] <= held[CODE_B] << 2;
        bank_r.sc_mul_a[3]   <= held[SC_A] << 2;
        bank_r.sc_mul_b[3]   <= held[SC_B] << 2;
      end

      // High halves, three times each rate and the increment into the RATE
      // target, low halves
      step_r[6]: begin
        count_hi();
        carr_sum_r[MUL_W-1:MUL_LO] <= carr_hi;
        code_sum_r[MUL_W-1:MUL_LO] <= code_hi;
        sc_sum_r[SC_W-1:SC_LO] <= sc_hi;
        {three_carry_r[CARR_A], bank_r.carr_mul_a[2][MUL_LO-1:0]} <= three_lo[CARR_A];
        {three_carry_r[CARR_B], bank_r.carr_mul_b[2][MUL_LO-1:0]} <= three_lo[CARR_B];
        {three_carry_r[CODE_A], bank_r.code_mul_a[2][MUL_LO-1:0]} <= three_lo[CODE_A];
        {three_carry_r[CODE_B], bank_r.code_mul_b[2][MUL_LO-1:0]} <= three_lo[CODE_B];
        {three_carry_r[SC_A], bank_r.sc_mul_a[2][MUL_LO-1:0]} <= three_lo[SC_A];
        {three_carry_r[SC_B], bank_r.sc_mul_b[2][MUL_LO-1:0]} <= three_lo[SC_B];
        {carr_spec_carry_r, bank_r.carr_spec[MUL_LO-1:0]} <= carr_spec_lo;
        {code_spec_carry_r, bank_r.code_spec[MUL_LO-1:0]} <= code_spec_lo;
      end

      // High halves, and the chip wrap after the RATE step
      step_r[7]: begin
        bank_r.carr_mul_a[2][MUL_W-1:MUL_LO] <= three_hi[CARR_A];
        bank_r.carr_mul_b[2][MUL_W-1:MUL_LO] <= three_hi[CARR_B];
        bank_r.code_mul_a[2][MUL_W-1:MUL_LO] <= three_hi[CODE_A];
        bank_r.code_mul_b[2][MUL_W-1:MUL_LO] <= three_hi[CODE_B];
        bank_r.sc_mul_a[2][MUL_W-1:MUL_LO] <= three_hi[SC_A];
        bank_r.sc_mul_b[2][MUL_W-1:MUL_LO] <= three_hi[SC_B];
        bank_r.carr_spec[MUL_W-1:MUL_LO] <= carr_spec_hi;
        bank_r.code_spec[MUL_W-1:MUL_LO] <= code_spec_hi;
        bank_r.sc <= sc_sum_r;
        wrap_chip(carr_sum_r, code_sum_r, 1'b1);
      end

      // Counts after the RATE step and the subcarrier increments into the
      // RATE target, low halves
      step_r[8]: begin
        count_lo();
        for (int k = 0; k < 4; k++) begin
          {sc_spec_carry_r[k], bank_r.sc_spec[k][SC_LO-1:0]} <= sc_spec_lo[k];
        end
      end

      // High halves
      step_r[9]: begin
        count_hi();
        for (int k = 0; k < 4; k++) begin
          bank_r.sc_spec[k][SC_W-1:SC_LO] <= sc_spec_hi[k];
        end
      end

      default: ;
    endcase
  end

  // Carry of a step into the chip and overlay counts; the epoch and cycle
  // counts follow a step later
  task automatic wrap_chip(input logic [MUL_W-1:0] carr_sum, input logic [MUL_W-1:0] code_sum,
                           input logic last);
    logic signed [CODE_LEN_W+1:0] chip_sum;
    logic        [           1:0] epoch_step;
    logic        [           2:0] steps;
    chip_sum = $signed({3'b0, bank_r.code_chip}) +
        (CODE_LEN_W + 2)'($signed(code_sum[MUL_W-1:PHASE_W]));
    epoch_step = 2'd0;
    bank_r.carr_phase <= carr_sum[PHASE_W-1:0];
    bank_r.code_phase <= code_sum[PHASE_W-1:0];
    bank_r.rel_chip   <= bank_r.rel_chip + REL_W'($signed(code_sum[MUL_W-1:PHASE_W]));
    cycle_step_r      <= carr_sum[MUL_W-1:PHASE_W];
    if (chip_sum < 0) begin
      bank_r.code_chip <= CHIP_W'(chip_sum + $signed({2'b0, len}));
      epoch_step = 2'b11;
    end else if (chip_sum >= $signed({2'b0, len})) begin
      bank_r.code_chip <= CHIP_W'(chip_sum - $signed({2'b0, len}));
      epoch_step = 2'b01;
    end else begin
      bank_r.code_chip <= CHIP_W'(chip_sum);
    end
    epoch_step_r     <= epoch_step;
    bank_r.ovl_delta <= bank_r.ovl_delta + epoch_step;
    steps = last ? epoch_steps_r + 3'($signed(epoch_step)) : 3'($signed(epoch_step));
    epoch_steps_r <= steps;
    if (last) begin
      bank_r.epoch_first <= !is_start_r &&
          $signed({2'b0, natural_wrap_r}) + $signed(steps) > $signed(3'sd0);
    end
  endtask

  // The cycle and epoch counts take their step in two halves
  task automatic count_lo();
    {count_carry_r[0], bank_r.carr_cycles[COUNT_LO-1:0]} <= cycles_lo;
    {count_carry_r[1], bank_r.epoch[COUNT_LO-1:0]} <= epoch_lo;
  endtask

  task automatic count_hi();
    bank_r.carr_cycles[CYCLE_W-1:COUNT_LO] <= bank_r.carr_cycles[CYCLE_W-1:COUNT_LO] +
        {(CYCLE_W - COUNT_LO) {cycle_step_r[3]}} + (CYCLE_W - COUNT_LO)'(count_carry_r[0]);
    bank_r.epoch[EPOCH_W-1:COUNT_LO] <= bank_r.epoch[EPOCH_W-1:COUNT_LO] +
        {(EPOCH_W - COUNT_LO) {epoch_step_r[1]}} + (EPOCH_W - COUNT_LO)'(count_carry_r[1]);
  endtask

  assign o_busy = !step_r[0];
  assign o_done = step_r[STEPS];
  assign o_bank = bank_r;

  // Window request
  assign o_win_start  = step_r[2];
  assign o_win_slot   = bank_r.cfg_old.code_slot;
  assign o_win_len    = bank_r.cfg_old.code_len;
  assign o_win_ovl_en = {bank_r.commit_valid && bank_r.cfg_new.ovl_en, bank_r.cfg_old.ovl_en};
  assign o_win_ovl_slot = {bank_r.cfg_new.ovl_slot, bank_r.cfg_old.ovl_slot};
  assign o_win_ovl_len = bank_r.cfg_old.ovl_len;
  assign o_win_ovl_offset = {bank_r.cfg_new.ovl_offset, bank_r.cfg_old.ovl_offset};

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
  a_hand_one: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !step_r[0] && !step_r[1] |-> $onehot0({hand_start_r, hand_entry_r, hand_follow_r}))
    else $error("%m: hand-over taken for a START, a commit or a stale update at once");
  a_hand_follow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[5] && hand_follow_r |->
        bank_r.sc_loop == PHASE_W'(64'(hand_ratio_r) * 64'(bank_r.code_loop)))
    else $error("%m: stale update's subcarrier loop term is not the ratio times its code term");
  a_hand_rates: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[5] && (hand_entry_r || hand_start_r && !hand_rate_en_r) |->
        sc_rate_a_r == PHASE_W'(64'(hand_ratio_r) * 64'(bank_r.code_rate_a))
        && sc_rate_b_r == PHASE_W'(64'(hand_ratio_r) * 64'(bank_r.code_rate_b)))
    else $error("%m: handed-over subcarrier rate is not the ratio times the code rate");
  a_hand_phase: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[8] && hand_start_r |->
        bank_r.sc == SC_W'(64'(hand_ratio_r) * pass_r.cmd.code_phase)
          + (hand_step_en_r ? pass_r.cmd.sc_phase : '0))
    else $error("%m: START subcarrier phase is not the ratio times the code phase");
  // verilog_format: on

endmodule
