// Pass setup phases: NCO state at the first sample, chip wraps and counts
//
// We take the stored or started phases through two split adds, the loop
// update's phase step first and then a RATE step due at the first sample, and
// carry each into the chip, epoch, overlay and carrier cycle counts. A START's
// subcarrier phase is the ratio times its code phase, added in place of the
// RATE step.
module grd_pass_setup_phase
  import grd_pkg::*;
  import grd_engine_pkg::*;
#(
    parameter int STEPS = 10
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [     STEPS-1:1] i_step,
    input logic [CODE_LEN_W-1:0] i_len,

    // Starting point and phase steps, decoded in the first step
    input logic               i_is_start,
    input logic [CYCLE_W-1:0] i_carr_cycles,
    input logic [PHASE_W-1:0] i_carr_phase,
    input logic [ CHIP_W-1:0] i_code_chip,
    input logic [PHASE_W-1:0] i_code_phase,
    input logic [EPOCH_W-1:0] i_epoch,
    input logic [   SC_W-1:0] i_sc_base,
    input logic [  MUL_W-1:0] i_upd_carr,
    input logic [  MUL_W-1:0] i_upd_code,
    input logic [   SC_W-1:0] i_upd_sc,
    input logic [  MUL_W-1:0] i_first_carr,
    input logic [  MUL_W-1:0] i_first_code,
    input logic [   SC_W-1:0] i_first_sc,
    input logic [  BOC_W-1:0] i_ratio,
    input logic [   SC_W-1:0] i_start_code_phase,

    // Code rate in use before the pass
    input logic [PHASE_W-1:0] i_prev_cmd,
    input logic [PHASE_W-1:0] i_prev_loop,

    // State at the first processed sample
    output logic [CYCLE_W-1:0] o_carr_cycles,
    output logic [PHASE_W-1:0] o_carr_phase,
    output logic [ CHIP_W-1:0] o_code_chip,
    output logic [PHASE_W-1:0] o_code_phase,
    output logic [EPOCH_W-1:0] o_epoch,
    output logic [  REL_W-1:0] o_rel_chip,
    output logic [        1:0] o_ovl_delta,
    output logic               o_epoch_first,
    output logic [   SC_W-1:0] o_sc
);

  localparam int COUNT_LO = EPOCH_W / 2;
  localparam int RATE_LO = PHASE_W / 2;
  localparam int RATE_HI = PHASE_W - RATE_LO;
  localparam int MUL_LO = MUL_LO_W;
  localparam int MUL_HI = MUL_W - MUL_LO;
  localparam int SC_LO = SC_W / 2;
  localparam int SC_HI = SC_W - SC_LO;

  // State as the engine takes it
  typedef struct packed {
    logic [CYCLE_W-1:0] carr_cycles;
    logic [PHASE_W-1:0] carr_phase;
    logic [CHIP_W-1:0]  code_chip;
    logic [PHASE_W-1:0] code_phase;
    logic [EPOCH_W-1:0] epoch;
    logic [REL_W-1:0]   rel_chip;
    logic [1:0]         ovl_delta;
    logic               epoch_first;
    logic [SC_W-1:0]    sc;
  } phase_bank_t;

  logic        [     STEPS-1:1] step_r;
  phase_bank_t                  bank_r;
  logic        [CODE_LEN_W-1:0] len;

  assign step_r = i_step;
  assign len = i_len;

  // First step results
  logic                       is_start_r;
  logic         [  MUL_W-1:0] first_carr_r;
  logic         [  MUL_W-1:0] first_code_r;
  logic         [   SC_W-1:0] first_sc_r;

  // Phase adders and their operands
  logic         [  MUL_W-1:0] carr_op_r;
  logic         [  MUL_W-1:0] code_op_r;
  logic         [   SC_W-1:0] sc_op_r;
  logic         [   SC_W-1:0] sc_base_r;
  logic         [  MUL_W-1:0] carr_sum_r;
  logic         [  MUL_W-1:0] code_sum_r;
  logic         [   SC_W-1:0] sc_sum_r;
  logic                       carr_carry_r;
  logic                       code_carry_r;
  logic                       sc_carry_r;
  logic         [   MUL_LO:0] carr_lo;
  logic         [   MUL_LO:0] code_lo;
  logic         [    SC_LO:0] sc_lo;
  logic         [ MUL_HI-1:0] carr_hi;
  logic         [ MUL_HI-1:0] code_hi;
  logic         [  SC_HI-1:0] sc_hi;

  // START subcarrier phase: the ratio times the code phase
  logic                       hand_start_r;
  ratio_parts_t               hand_phase_parts_r;
  logic         [   SC_W-1:0] hand_phase_r;

  // Chip wrap and counts
  logic         [        2:0] epoch_steps_r;
  logic         [        1:0] epoch_step_r;
  logic         [        3:0] cycle_step_r;
  logic         [        1:0] count_carry_r;
  logic         [ COUNT_LO:0] cycles_lo;
  logic         [ COUNT_LO:0] epoch_lo;

  // Natural epoch at the first sample: the stored phase against the code rate
  // in use before the pass
  logic         [RATE_LO-1:0] prev_rate_lo_r;
  logic                       prev_carry_r;
  logic         [RATE_HI-1:0] prev_rate_hi_r;
  logic         [  RATE_LO:0] prev_lo;
  logic         [RATE_HI-1:0] prev_hi;
  logic                       phase_below_lo_r;
  logic                       natural_wrap_r;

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

  // Counts after a chip wrap: the steps' sign extension goes to the high halves
  assign cycles_lo = {1'b0, bank_r.carr_cycles[COUNT_LO-1:0]} + {1'b0, COUNT_LO'($signed(
      cycle_step_r
  ))};
  assign epoch_lo = {1'b0, bank_r.epoch[COUNT_LO-1:0]} + {1'b0, COUNT_LO'($signed(epoch_step_r))};

  // Code rate before the pass
  assign prev_lo = {1'b0, i_prev_cmd[RATE_LO-1:0]} + {1'b0, i_prev_loop[RATE_LO-1:0]};
  assign prev_hi = i_prev_cmd[PHASE_W-1:RATE_LO] + i_prev_loop[PHASE_W-1:RATE_LO] +
      RATE_HI'(prev_carry_r);

  always_ff @(posedge i_clk) begin
    case (1'b1)
      // Starting point and the phase steps
      step_r[1]: begin
        is_start_r <= i_is_start;
        hand_start_r <= i_is_start;
        hand_phase_parts_r <= ratio_split(i_start_code_phase, i_ratio);
        {prev_carry_r, prev_rate_lo_r} <= prev_lo;
        bank_r.carr_cycles <= i_carr_cycles;
        bank_r.carr_phase <= i_carr_phase;
        bank_r.code_chip <= i_code_chip;
        bank_r.code_phase <= i_code_phase;
        bank_r.epoch <= i_epoch;
        bank_r.rel_chip <= REL_W'(WINDOW_LEAD);
        bank_r.ovl_delta <= '0;
        sc_base_r <= i_sc_base;
        carr_op_r <= i_upd_carr;
        code_op_r <= i_upd_code;
        sc_op_r <= i_upd_sc;
        first_carr_r <= i_first_carr;
        first_code_r <= i_first_code;
        first_sc_r <= i_first_sc;
      end

      // Update step, low halves
      step_r[2]: begin
        {carr_carry_r, carr_sum_r[MUL_LO-1:0]} <= carr_lo;
        {code_carry_r, code_sum_r[MUL_LO-1:0]} <= code_lo;
        {sc_carry_r, sc_sum_r[SC_LO-1:0]}      <= sc_lo;
        prev_rate_hi_r                         <= prev_hi;
        hand_phase_r                           <= ratio_join(hand_phase_parts_r);
      end

      // High halves
      step_r[3]: begin
        carr_sum_r[MUL_W-1:MUL_LO] <= carr_hi;
        code_sum_r[MUL_W-1:MUL_LO] <= code_hi;
        sc_sum_r[SC_W-1:SC_LO] <= sc_hi;
        phase_below_lo_r <= bank_r.code_phase[RATE_LO-1:0] < prev_rate_lo_r;
      end

      // The chip wrap after the update step. The adders take the RATE step
      // at the first sample next.
      step_r[4]: begin
        logic [RATE_HI-1:0] phase_hi;
        phase_hi = bank_r.code_phase[PHASE_W-1:RATE_LO];
        natural_wrap_r <= !is_start_r && bank_r.code_chip == '0 &&
            (phase_hi < prev_rate_hi_r || phase_hi == prev_rate_hi_r && phase_below_lo_r);
        wrap_chip(carr_sum_r, code_sum_r, 1'b0);
        carr_op_r <= first_carr_r;
        code_op_r <= first_code_r;
        sc_op_r   <= hand_start_r ? hand_phase_r : first_sc_r;
        sc_base_r <= sc_sum_r;
      end

      // Counts after the update step and the RATE step at the first sample,
      // low halves
      step_r[5]: begin
        count_lo();
        {carr_carry_r, carr_sum_r[MUL_LO-1:0]} <= carr_lo;
        {code_carry_r, code_sum_r[MUL_LO-1:0]} <= code_lo;
        {sc_carry_r, sc_sum_r[SC_LO-1:0]} <= sc_lo;
      end

      // High halves
      step_r[6]: begin
        count_hi();
        carr_sum_r[MUL_W-1:MUL_LO] <= carr_hi;
        code_sum_r[MUL_W-1:MUL_LO] <= code_hi;
        sc_sum_r[SC_W-1:SC_LO] <= sc_hi;
      end

      // The chip wrap after the RATE step
      step_r[7]: begin
        bank_r.sc <= sc_sum_r;
        wrap_chip(carr_sum_r, code_sum_r, 1'b1);
      end

      // Counts after the RATE step, low halves
      step_r[8]: begin
        count_lo();
      end

      // High halves
      step_r[9]: begin
        count_hi();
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

  assign o_carr_cycles = bank_r.carr_cycles;
  assign o_carr_phase  = bank_r.carr_phase;
  assign o_code_chip   = bank_r.code_chip;
  assign o_code_phase  = bank_r.code_phase;
  assign o_epoch       = bank_r.epoch;
  assign o_rel_chip    = bank_r.rel_chip;
  assign o_ovl_delta   = bank_r.ovl_delta;
  assign o_epoch_first = bank_r.epoch_first;
  assign o_sc          = bank_r.sc;

  // Count checks
  // verilog_format: off
  a_epoch_steps: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[8] |-> $signed(epoch_steps_r) >= -3'sd2 && $signed(epoch_steps_r) <= 3'sd2)
    else $error("%m: the two phase steps moved the epoch by more than two");
  // verilog_format: on

endmodule
