// Pass setup: rates, rate multiples and the NCO state at the first sample
//
// A pass is taken through six fixed steps with one wide add per field and step.
// The loop update and a RATE due at the first sample are folded into the
// starting state here, so the stream only ever sees a RATE at a later vector.
// The code window fetch is started from the second step. A code rate in use of
// half a chip per sample or more stops the channel, and we then zero the rate
// multiples from that point so the pass stays inside its code window.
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

  localparam int STEPS = 6;
  localparam int STEP_W = $clog2(STEPS + 1);

  logic        [    STEP_W-1:0] step_r;
  pass_in_t                     pass_r;
  eng_bank_t                    bank_r;

  // First step results
  logic                         is_start_r;
  logic                         rate_first_r;
  logic                         de_r;
  logic        [   PHASE_W-1:0] prev_rate_r;
  logic        [     MUL_W-1:0] step_carr_r;
  logic        [     MUL_W-1:0] step_code_r;
  logic        [      SC_W-1:0] step_sc_r;
  logic        [     MUL_W-1:0] rate_carr_r;
  logic        [     MUL_W-1:0] rate_code_r;
  logic        [      SC_W-1:0] rate_sc_r;
  logic        [ SMP_IDX_W-1:0] commit_diff_r;

  // Rates and the state between steps
  logic        [   PHASE_W-1:0] sc_rate_a_r;
  logic        [   PHASE_W-1:0] sc_rate_b_r;
  logic        [     MUL_W-1:0] carr_sum_r;
  logic        [     MUL_W-1:0] code_sum_r;
  logic                         natural_wrap_r;
  logic        [           2:0] epoch_steps_r;

  logic        [CODE_LEN_W-1:0] len;
  logic signed [CODE_LEN_W+1:0] chip_sum;

  function automatic logic [MUL_W-1:0] times(logic [PHASE_W-1:0] rate, int factor, logic sign);
    logic [MUL_W-1:0] wide;
    wide = sign ? MUL_W'($signed(rate)) : MUL_W'(rate);
    return wide * MUL_W'(factor);
  endfunction

  assign len = bank_r.cfg_old.code_len;

  // Chip count after a carry of -4 to +4 chips
  assign chip_sum = $signed(
      {3'b0, bank_r.code_chip}
  ) + (CODE_LEN_W + 2)'($signed(
      code_sum_r[MUL_W-1:PHASE_W]
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (step_r == '0) begin
      if (i_start) begin
        step_r <= STEP_W'(1);
      end
    end else if (step_r == STEP_W'(STEPS)) begin
      step_r <= '0;
    end else begin
      step_r <= step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r == '0 && i_start) begin
      pass_r <= i_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    case (step_r)
      // Commands, loop update and the starting point
      STEP_W'(1): begin
        logic              is_start;
        logic              is_rate;
        logic              ver_ok;
        logic              upd_rate;
        logic              upd_step;
        logic              vector_ctrl;
        logic              de;
        logic [CHIP_W-1:0] chip_start;
        is_start    = pass_r.cmd_valid && pass_r.cmd.op == OP_START;
        is_rate     = pass_r.cmd_valid && pass_r.cmd.op == OP_RATE;
        ver_ok      = pass_r.upd.cfg_ver == pass_r.ctx.cfg_ver;
        upd_rate    = pass_r.upd_valid && pass_r.upd.rate_en && !is_start;
        upd_step    = pass_r.upd_valid && pass_r.upd.step_en && ver_ok && !is_start;
        vector_ctrl = pass_r.cfg.ctrl == CTRL_VECTOR;
        de          = pass_r.cfg.track == TRACK_DE;
        is_start_r          <= is_start;
        rate_first_r        <= is_rate && vec_of(pass_r.cmd.target[OFS_W-1:0]) == '0;
        de_r                <= de;

        bank_r              <= '0;
        bank_r.ch           <= pass_r.ch;
        bank_r.block        <= pass_r.block;
        bank_r.first_vec    <= is_start ? vec_of(pass_r.start_ofs) : '0;
        bank_r.is_start     <= is_start;
        bank_r.cmd_applied  <= is_start || is_rate;
        bank_r.commit_valid <= pass_r.commit_valid && !is_start;
        bank_r.rate_vec     <= is_rate ? {1'b0, vec_of(pass_r.cmd.target[OFS_W-1:0])} : VEC_NONE;
        bank_r.sc_step_en   <= is_rate && pass_r.cmd.sc_step_en;
        bank_r.cfg_old      <= pass_r.cfg;
        bank_r.cfg_new      <= pass_r.cfg_new;

        // Loop terms
        if (is_start || vector_ctrl) begin
          bank_r.carr_loop <= '0;
          bank_r.code_loop <= '0;
          bank_r.sc_loop   <= '0;
        end else begin
          bank_r.carr_loop <= upd_rate ? pass_r.upd.carr_rate_loop : pass_r.ctx.carr_rate_loop;
          bank_r.code_loop <= upd_rate ? pass_r.upd.code_rate_loop : pass_r.ctx.code_rate_loop;
          bank_r.sc_loop <= upd_rate && ver_ok ? pass_r.upd.sc_rate_loop : pass_r.ctx.sc_rate_loop;
        end

        // Command terms before and after a RATE
        if (is_start) begin
          bank_r.carr_cmd_a <= pass_r.cmd.carr_rate;
          bank_r.code_cmd_a <= pass_r.cmd.code_rate;
          bank_r.sc_cmd_a   <= pass_r.cmd.sc_rate;
          bank_r.carr_cmd_b <= pass_r.cmd.carr_rate;
          bank_r.code_cmd_b <= pass_r.cmd.code_rate;
          bank_r.sc_cmd_b   <= pass_r.cmd.sc_rate;
        end else begin
          bank_r.carr_cmd_a <= pass_r.ctx.carr_rate_cmd;
          bank_r.code_cmd_a <= pass_r.ctx.code_rate_cmd;
          bank_r.sc_cmd_a <= pass_r.ctx.sc_rate_cmd;
          bank_r.carr_cmd_b <= is_rate ? pass_r.cmd.carr_rate : pass_r.ctx.carr_rate_cmd;
          bank_r.code_cmd_b <= is_rate ? pass_r.cmd.code_rate : pass_r.ctx.code_rate_cmd;
          bank_r.sc_cmd_b   <= is_rate && pass_r.cmd.sc_rate_en ? pass_r.cmd.sc_rate :
              pass_r.ctx.sc_rate_cmd;
        end
        prev_rate_r <= pass_r.ctx.code_rate_cmd + pass_r.ctx.code_rate_loop;

        // Starting point
        if (is_start) begin
          bank_r.carr_cycles <= '0;
          bank_r.carr_phase  <= pass_r.cmd.carr_phase;
          bank_r.code_chip   <= pass_r.cmd.code_phase[PHASE_W+:CHIP_W];
          bank_r.code_phase  <= pass_r.cmd.code_phase[PHASE_W-1:0];
          bank_r.epoch       <= '0;
          bank_r.dump_epoch  <= '0;
          bank_r.sc          <= pass_r.cmd.sc_phase;
          bank_r.acc         <= '0;
          bank_r.sat         <= 1'b0;
          bank_r.first       <= 1'b1;
          bank_r.cfg_ver     <= pass_r.ctx.cfg_ver + 1'b1;
        end else begin
          bank_r.carr_cycles <= pass_r.ctx.carr_cycles;
          bank_r.carr_phase  <= pass_r.ctx.carr_phase;
          bank_r.code_chip   <= pass_r.ctx.code_chip;
          bank_r.code_phase  <= pass_r.ctx.code_phase;
          bank_r.epoch       <= pass_r.ctx.epoch;
          bank_r.dump_epoch  <= pass_r.ctx.dump_epoch;
          bank_r.sc          <= {pass_r.ctx.sc_count, pass_r.ctx.sc_phase};
          bank_r.acc         <= pass_r.ctx.acc;
          bank_r.sat         <= pass_r.ctx.sat;
          bank_r.first       <= pass_r.ctx.first;
          bank_r.cfg_ver     <= pass_r.ctx.cfg_ver;
        end
        bank_r.rel_chip <= REL_W'(WINDOW_LEAD);

        // Phase steps of the loop update and of a RATE due at the first sample
        step_carr_r <= upd_step ? MUL_W'($signed(pass_r.upd.carr_step)) : '0;
        step_code_r <= upd_step ? pass_r.upd.code_step[MUL_W-1:0] : '0;
        step_sc_r <= upd_step && de ? pass_r.upd.sc_step : '0;
        rate_carr_r <= is_rate && pass_r.cmd.carr_step_en ? MUL_W'($signed(
            pass_r.cmd.carr_phase
        )) : '0;
        rate_code_r <= is_rate && pass_r.cmd.code_step_en ? pass_r.cmd.code_phase[MUL_W-1:0] : '0;
        rate_sc_r <= is_rate && pass_r.cmd.sc_step_en ? pass_r.cmd.sc_phase : '0;

        // Commit switch not before the tic's vector
        commit_diff_r <= pass_r.commit_tic - {pass_r.block, OFS_W'(0)};

        // Window from 16 chips before the starting chip
        chip_start = is_start ? pass_r.cmd.code_phase[PHASE_W+:CHIP_W] : pass_r.ctx.code_chip;
        o_win_base <= chip_start >= CHIP_W'(WINDOW_LEAD) ? chip_start - CHIP_W'(WINDOW_LEAD) :
            CHIP_W'(CODE_LEN_W'(chip_start) + pass_r.cfg.code_len - CODE_LEN_W'(WINDOW_LEAD));
        o_win_ovl_idx <= is_start ? '0 : pass_r.ctx.ovl_idx;
      end

      // Rates, the update step and the commit vector
      STEP_W'(2): begin
        logic [PHASE_W-1:0] carr_b;
        logic [PHASE_W-1:0] code_b;
        logic [PHASE_W-1:0] sc_b;
        logic [OVL_IDX_W-1:0] ovl_start;
        logic [CODE_LEN_W-1:0] ovl_len;
        carr_b = bank_r.carr_cmd_b + bank_r.carr_loop;
        code_b = bank_r.code_cmd_b + bank_r.code_loop;
        sc_b   = bank_r.sc_cmd_b + bank_r.sc_loop;
        bank_r.carr_rate_b <= carr_b;
        bank_r.code_rate_b <= code_b;
        sc_rate_b_r        <= sc_b;
        if (rate_first_r) begin
          bank_r.carr_rate_a <= carr_b;
          bank_r.code_rate_a <= code_b;
          sc_rate_a_r        <= sc_b;
        end else begin
          bank_r.carr_rate_a <= bank_r.carr_cmd_a + bank_r.carr_loop;
          bank_r.code_rate_a <= bank_r.code_cmd_a + bank_r.code_loop;
          sc_rate_a_r        <= bank_r.sc_cmd_a + bank_r.sc_loop;
        end
        carr_sum_r <= MUL_W'(bank_r.carr_phase) + step_carr_r;
        code_sum_r <= MUL_W'(bank_r.code_phase) + step_code_r;
        bank_r.sc <= bank_r.sc + step_sc_r;
        natural_wrap_r <= !is_start_r && bank_r.code_chip == '0 && bank_r.code_phase < prev_rate_r;
        if (!bank_r.commit_valid || commit_diff_r >= SMP_IDX_W'(BLOCK_SAMPLES) &&
            !commit_diff_r[SMP_IDX_W-1]) begin
          bank_r.commit_vec <= VEC_NONE;
        end else if (commit_diff_r[SMP_IDX_W-1]) begin
          bank_r.commit_vec <= '0;
        end else begin
          bank_r.commit_vec <= {1'b0, vec_of(commit_diff_r[OFS_W-1:0])};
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

      // Code rate check, rate multiples and the wrap after the update step
      STEP_W'(3): begin
        logic               hold_a;
        logic               hold_b;
        logic [PHASE_W-1:0] carr_a;
        logic [PHASE_W-1:0] carr_b;
        logic [PHASE_W-1:0] code_a;
        logic [PHASE_W-1:0] code_b;
        logic [PHASE_W-1:0] sc_a;
        logic [PHASE_W-1:0] sc_b;
        hold_a = bank_r.code_rate_a[PHASE_W-1];
        hold_b = hold_a || bank_r.code_rate_b[PHASE_W-1];
        carr_a = hold_a ? '0 : bank_r.carr_rate_a;
        carr_b = hold_b ? '0 : bank_r.carr_rate_b;
        code_a = hold_a ? '0 : bank_r.code_rate_a;
        code_b = hold_b ? '0 : bank_r.code_rate_b;
        sc_a   = hold_a ? '0 : sc_rate_a_r;
        sc_b   = hold_b ? '0 : sc_rate_b_r;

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

        bank_r.carr_mul_a <= {
          times(carr_a, 4, 1'b1),
          times(carr_a, 3, 1'b1),
          times(carr_a, 2, 1'b1),
          times(carr_a, 1, 1'b1)
        };
        bank_r.carr_mul_b <= {
          times(carr_b, 4, 1'b1),
          times(carr_b, 3, 1'b1),
          times(carr_b, 2, 1'b1),
          times(carr_b, 1, 1'b1)
        };
        bank_r.code_mul_a <= {
          times(code_a, 4, 1'b0),
          times(code_a, 3, 1'b0),
          times(code_a, 2, 1'b0),
          times(code_a, 1, 1'b0)
        };
        bank_r.code_mul_b <= {
          times(code_b, 4, 1'b0),
          times(code_b, 3, 1'b0),
          times(code_b, 2, 1'b0),
          times(code_b, 1, 1'b0)
        };
        bank_r.sc_mul_a <= {
          times(sc_a, 4, 1'b0), times(sc_a, 3, 1'b0), times(sc_a, 2, 1'b0), times(sc_a, 1, 1'b0)
        };
        bank_r.sc_mul_b <= {
          times(sc_b, 4, 1'b0), times(sc_b, 3, 1'b0), times(sc_b, 2, 1'b0), times(sc_b, 1, 1'b0)
        };
        wrap_state(1'b0);
      end

      // Increment into the RATE target and the RATE step at the first sample
      STEP_W'(4): begin
        bank_r.carr_spec <= bank_r.carr_mul_a[3] + rate_carr_r;
        bank_r.code_spec <= bank_r.code_mul_a[3] + rate_code_r;
        for (int k = 0; k < 4; k++) begin
          bank_r.sc_spec[k] <= SC_W'(bank_r.sc_mul_a[k]) + rate_sc_r;
        end
        carr_sum_r <= MUL_W'(bank_r.carr_phase) + (rate_first_r ? rate_carr_r : '0);
        code_sum_r <= MUL_W'(bank_r.code_phase) + (rate_first_r ? rate_code_r : '0);
        if (rate_first_r && de_r) begin
          bank_r.sc <= bank_r.sc + rate_sc_r;
        end
      end

      // Wrap after the RATE step and the epoch seen at the first sample
      STEP_W'(5): begin
        wrap_state(1'b1);
      end

      default: ;
    endcase
  end

  // Carry of a step into the chip, epoch, overlay and cycle counts
  task automatic wrap_state(input logic last);
    logic [1:0] epoch_step;
    logic [2:0] steps;
    epoch_step = 2'd0;
    bank_r.carr_phase  <= carr_sum_r[PHASE_W-1:0];
    bank_r.carr_cycles <= bank_r.carr_cycles + CYCLE_W'($signed(carr_sum_r[MUL_W-1:PHASE_W]));
    bank_r.code_phase  <= code_sum_r[PHASE_W-1:0];
    bank_r.rel_chip    <= bank_r.rel_chip + REL_W'($signed(code_sum_r[MUL_W-1:PHASE_W]));
    if (chip_sum < 0) begin
      bank_r.code_chip <= CHIP_W'(chip_sum + $signed({2'b0, len}));
      epoch_step = 2'b11;
    end else if (chip_sum >= $signed({2'b0, len})) begin
      bank_r.code_chip <= CHIP_W'(chip_sum - $signed({2'b0, len}));
      epoch_step = 2'b01;
    end else begin
      bank_r.code_chip <= CHIP_W'(chip_sum);
    end
    bank_r.epoch     <= bank_r.epoch + EPOCH_W'($signed(epoch_step));
    bank_r.ovl_delta <= bank_r.ovl_delta + epoch_step;
    steps = last ? epoch_steps_r + 3'($signed(epoch_step)) : 3'($signed(epoch_step));
    epoch_steps_r <= steps;
    if (last) begin
      bank_r.epoch_first <= !is_start_r &&
          $signed({2'b0, natural_wrap_r}) + $signed(steps) > $signed(3'sd0);
    end
  endtask

  assign o_busy = step_r != '0;
  assign o_done = step_r == STEP_W'(STEPS);
  assign o_bank = bank_r;

  // Window request
  assign o_win_start  = step_r == STEP_W'(2);
  assign o_win_slot   = bank_r.cfg_old.code_slot;
  assign o_win_len    = bank_r.cfg_old.code_len;
  assign o_win_ovl_en = {bank_r.commit_valid && bank_r.cfg_new.ovl_en, bank_r.cfg_old.ovl_en};
  assign o_win_ovl_slot = {bank_r.cfg_new.ovl_slot, bank_r.cfg_old.ovl_slot};
  assign o_win_ovl_len = bank_r.cfg_old.ovl_len;
  assign o_win_ovl_offset = {bank_r.cfg_new.ovl_offset, bank_r.cfg_old.ovl_offset};

  // Setup checks
  // verilog_format: off
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> step_r == '0)
    else $error("%m: pass taken while the previous setup runs");
  a_code_len: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == STEP_W'(2) |-> len >= CODE_LEN_W'(CODE_LEN_MIN) && len <= CODE_LEN_W'(CODE_LEN_MAX))
    else $error("%m: code length outside the specification's range");
  // verilog_format: on

endmodule
