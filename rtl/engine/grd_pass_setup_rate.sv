// Pass setup rates: rates in use, subcarrier hand-over and rate multiples
//
// We add each command term to its loop term in two halves, the subcarrier's a
// step behind the carrier's and code's, because its terms may be ratio
// products of the code's. A code rate of half a chip per sample or more zeroes
// the rates from that point, and the multiples and the increments into the
// RATE target are then taken from the rates as held.
module grd_pass_setup_rate
  import grd_pkg::*;
  import grd_engine_pkg::*;
#(
    parameter int STEPS = 10
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [STEPS-1:0] i_step,

    // Hand-over and RATE steps, decoded in the first step
    input logic               i_rate_first,
    input logic               i_hand_start,
    input logic               i_hand_entry,
    input logic               i_hand_follow,
    input logic               i_hand_rate_en,
    input logic [  BOC_W-1:0] i_ratio,
    input logic [PHASE_W-1:0] i_hand_cmd_a,
    input logic [PHASE_W-1:0] i_hand_cmd_b,
    input logic [PHASE_W-1:0] i_hand_loop,
    input logic [  MUL_W-1:0] i_rate_carr,
    input logic [  MUL_W-1:0] i_rate_code,
    input logic [   SC_W-1:0] i_rate_sc,

    // Rate terms as the first step leaves them
    input logic [PHASE_W-1:0] i_carr_cmd_a,
    input logic [PHASE_W-1:0] i_carr_cmd_b,
    input logic [PHASE_W-1:0] i_carr_loop,
    input logic [PHASE_W-1:0] i_code_cmd_a,
    input logic [PHASE_W-1:0] i_code_cmd_b,
    input logic [PHASE_W-1:0] i_code_loop,
    input logic [PHASE_W-1:0] i_sc_cmd_a,
    input logic [PHASE_W-1:0] i_sc_cmd_b,
    input logic [PHASE_W-1:0] i_sc_loop,

    // Subcarrier terms handed over in place of the command terms or the loop
    // term, and the hand-over of a pass that may enter double-estimator mode
    output logic               o_sc_cmd_hand,
    output logic               o_sc_loop_hand,
    output logic               o_sc_hand,
    output logic [PHASE_W-1:0] o_sc_hand_cmd,
    output logic [PHASE_W-1:0] o_sc_hand_loop,

    // Rates, their multiples and the increments into the RATE target
    output logic [PHASE_W-1:0]            o_carr_rate_a,
    output logic [PHASE_W-1:0]            o_carr_rate_b,
    output logic [PHASE_W-1:0]            o_code_rate_a,
    output logic [PHASE_W-1:0]            o_code_rate_b,
    output logic [        3:0][MUL_W-1:0] o_carr_mul_a,
    output logic [        3:0][MUL_W-1:0] o_carr_mul_b,
    output logic [  MUL_W-1:0]            o_carr_spec,
    output logic [        3:0][MUL_W-1:0] o_code_mul_a,
    output logic [        3:0][MUL_W-1:0] o_code_mul_b,
    output logic [  MUL_W-1:0]            o_code_spec,
    output logic [        3:0][MUL_W-1:0] o_sc_mul_a,
    output logic [        3:0][MUL_W-1:0] o_sc_mul_b,
    output logic [        3:0][ SC_W-1:0] o_sc_spec,

    // Rates held from the first sample, or from the RATE vector
    output logic o_hold_a,
    output logic o_hold_b
);

  // Split adds
  localparam int RATE_LO = PHASE_W / 2;
  localparam int RATE_HI = PHASE_W - RATE_LO;
  localparam int MUL_LO = MUL_LO_W;
  localparam int MUL_HI = MUL_W - MUL_LO;
  localparam int SC_LO = SC_W / 2;
  localparam int SC_HI = SC_W - SC_LO;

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

  logic [STEPS-1:0] step_r;
  assign step_r = i_step;

  // Results
  logic [PHASE_W-1:0] carr_rate_a_r;
  logic [PHASE_W-1:0] carr_rate_b_r;
  logic [PHASE_W-1:0] code_rate_a_r;
  logic [PHASE_W-1:0] code_rate_b_r;
  logic [RATES-1:0][3:0][MUL_W-1:0] mul_r;
  logic [MUL_W-1:0] carr_spec_r;
  logic [MUL_W-1:0] code_spec_r;
  logic [3:0][SC_W-1:0] sc_spec_r;

  // First step results
  logic rate_first_r;
  logic [MUL_W-1:0] rate_carr_r;
  logic [MUL_W-1:0] rate_code_r;
  logic [SC_W-1:0] rate_sc_r;

  // Rates in use
  logic [CODE_RATES-1:0][PHASE_W-1:0] cmd_term;
  logic [CODE_RATES-1:0][PHASE_W-1:0] loop_term;
  logic [CODE_RATES-1:0][RATE_LO:0] rate_lo;
  logic [CODE_RATES-1:0][RATE_HI-1:0] rate_hi;
  logic [RATES-1:0] rate_carry_r;
  logic [PHASE_W-1:0] sc_rate_a_r;
  logic [PHASE_W-1:0] sc_rate_b_r;

  // Subcarrier hand-over: ratio products of the code command terms before
  // and after a RATE, and of the code loop term
  logic hand_start_r;
  logic hand_entry_r;
  logic hand_follow_r;
  logic hand_rate_en_r;
  logic [BOC_W-1:0] hand_ratio_r;
  ratio_parts_t hand_cmd_a_parts_r;
  ratio_parts_t hand_cmd_b_parts_r;
  ratio_parts_t hand_loop_parts_r;
  logic [PHASE_W-1:0] hand_cmd_a;
  logic [PHASE_W-1:0] hand_cmd_b;
  logic [PHASE_W-1:0] hand_loop;

  // Subcarrier rate terms as the adds take them
  logic [PHASE_W-1:0] sc_cmd_a_op_r;
  logic [PHASE_W-1:0] sc_cmd_b_op_r;
  logic [PHASE_W-1:0] sc_loop_op_r;
  logic [RATE_LO:0] sc_rate_a_lo;
  logic [RATE_LO:0] sc_rate_b_lo;
  logic [RATE_HI-1:0] sc_rate_a_hi;
  logic [RATE_HI-1:0] sc_rate_b_hi;

  // Rates in use after the code rate check, and their multiples
  logic hold_a;
  logic hold_b;
  logic [RATES-1:0][MUL_W-1:0] held;
  logic [RATES-1:0][MUL_LO:0] three_lo;
  logic [RATES-1:0][MUL_HI-1:0] three_hi;
  logic [RATES-1:0] three_carry_r;

  // Increments into the RATE target
  logic [MUL_LO:0] carr_spec_lo;
  logic [MUL_LO:0] code_spec_lo;
  logic [MUL_HI-1:0] carr_spec_hi;
  logic [MUL_HI-1:0] code_spec_hi;
  logic carr_spec_carry_r;
  logic code_spec_carry_r;
  logic [3:0][SC_LO:0] sc_spec_lo;
  logic [3:0][SC_HI-1:0] sc_spec_hi;
  logic [3:0] sc_spec_carry_r;

  // Rate adders: command term plus loop term
  always_comb begin
    cmd_term[CARR_A]  = i_carr_cmd_a;
    cmd_term[CARR_B]  = i_carr_cmd_b;
    cmd_term[CODE_A]  = i_code_cmd_a;
    cmd_term[CODE_B]  = i_code_cmd_b;
    loop_term[CARR_A] = i_carr_loop;
    loop_term[CARR_B] = i_carr_loop;
    loop_term[CODE_A] = i_code_loop;
    loop_term[CODE_B] = i_code_loop;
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
  assign hold_a = code_rate_a_r[PHASE_W-1];
  assign hold_b = hold_a || code_rate_b_r[PHASE_W-1];

  always_comb begin
    held[CARR_A] = hold_a ? '0 : MUL_W'($signed(carr_rate_a_r));
    held[CARR_B] = hold_b ? '0 : MUL_W'($signed(carr_rate_b_r));
    held[CODE_A] = hold_a ? '0 : MUL_W'(code_rate_a_r);
    held[CODE_B] = hold_b ? '0 : MUL_W'(code_rate_b_r);
    held[SC_A]   = hold_a ? '0 : MUL_W'(sc_rate_a_r);
    held[SC_B]   = hold_b ? '0 : MUL_W'(sc_rate_b_r);

    // Three times a rate is once plus twice, from the registered multiples
    for (int r = 0; r < RATES; r++) begin
      three_lo[r] = {1'b0, mul_r[r][0][MUL_LO-1:0]} + {1'b0, mul_r[r][1][MUL_LO-1:0]};
      three_hi[r] = mul_r[r][0][MUL_W-1:MUL_LO] + mul_r[r][1][MUL_W-1:MUL_LO] +
          MUL_HI'(three_carry_r[r]);
    end
  end

  // Increments into the RATE target: four rates plus the RATE step
  assign carr_spec_lo = {1'b0, mul_r[CARR_A][3][MUL_LO-1:0]} + {1'b0, rate_carr_r[MUL_LO-1:0]};
  assign code_spec_lo = {1'b0, mul_r[CODE_A][3][MUL_LO-1:0]} + {1'b0, rate_code_r[MUL_LO-1:0]};
  assign carr_spec_hi = mul_r[CARR_A][3][MUL_W-1:MUL_LO] + rate_carr_r[MUL_W-1:MUL_LO] +
      MUL_HI'(carr_spec_carry_r);
  assign code_spec_hi = mul_r[CODE_A][3][MUL_W-1:MUL_LO] + rate_code_r[MUL_W-1:MUL_LO] +
      MUL_HI'(code_spec_carry_r);

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      sc_spec_lo[k] = {1'b0, SC_LO'(mul_r[SC_A][k])} + {1'b0, rate_sc_r[SC_LO-1:0]};
      sc_spec_hi[k] = SC_HI'(mul_r[SC_A][k] >> SC_LO) + rate_sc_r[SC_W-1:SC_LO] +
          SC_HI'(sc_spec_carry_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    case (1'b1)
      // Hand-over products with the ratio of the configuration in use, and
      // the RATE step
      step_r[1]: begin
        rate_first_r <= i_rate_first;
        hand_start_r <= i_hand_start;
        hand_entry_r <= i_hand_entry;
        hand_follow_r <= i_hand_follow;
        hand_rate_en_r <= i_hand_rate_en;
        hand_ratio_r <= i_ratio;
        hand_cmd_a_parts_r <= ratio_split(SC_W'(i_hand_cmd_a), i_ratio);
        hand_cmd_b_parts_r <= ratio_split(SC_W'(i_hand_cmd_b), i_ratio);
        hand_loop_parts_r <= ratio_split(SC_W'(i_hand_loop), i_ratio);
        rate_carr_r <= i_rate_carr;
        rate_code_r <= i_rate_code;
        rate_sc_r <= i_rate_sc;
      end

      // Rates, low halves
      step_r[2]: begin
        {rate_carry_r[CARR_A], carr_rate_a_r[RATE_LO-1:0]} <= rate_lo[CARR_A];
        {rate_carry_r[CARR_B], carr_rate_b_r[RATE_LO-1:0]} <= rate_lo[CARR_B];
        {rate_carry_r[CODE_A], code_rate_a_r[RATE_LO-1:0]} <= rate_lo[CODE_A];
        {rate_carry_r[CODE_B], code_rate_b_r[RATE_LO-1:0]} <= rate_lo[CODE_B];

        // Subcarrier terms for the adds. A START and a pass that may enter
        // double-estimator mode take the ratio times the code terms,
        // and so does the loop term of a stale update in that mode. A RATE at
        // the first sample sets the rates from the start.
        o_sc_hand                                          <= hand_entry_r;
        o_sc_hand_cmd                                      <= hand_cmd_b;
        o_sc_hand_loop                                     <= hand_loop;
        if (hand_entry_r) begin
          sc_cmd_a_op_r <= rate_first_r ? hand_cmd_b : hand_cmd_a;
          sc_cmd_b_op_r <= hand_cmd_b;
          sc_loop_op_r  <= hand_loop;
        end else if (hand_follow_r) begin
          sc_cmd_a_op_r <= rate_first_r ? i_sc_cmd_b : i_sc_cmd_a;
          sc_cmd_b_op_r <= i_sc_cmd_b;
          sc_loop_op_r  <= hand_loop;
        end else if (hand_start_r && !hand_rate_en_r) begin
          sc_cmd_a_op_r <= hand_cmd_b;
          sc_cmd_b_op_r <= hand_cmd_b;
          sc_loop_op_r  <= i_sc_loop;
        end else begin
          sc_cmd_a_op_r <= rate_first_r ? i_sc_cmd_b : i_sc_cmd_a;
          sc_cmd_b_op_r <= i_sc_cmd_b;
          sc_loop_op_r  <= i_sc_loop;
        end
      end

      // High halves
      step_r[3]: begin
        carr_rate_a_r[PHASE_W-1:RATE_LO] <= rate_hi[CARR_A];
        carr_rate_b_r[PHASE_W-1:RATE_LO] <= rate_hi[CARR_B];
        code_rate_a_r[PHASE_W-1:RATE_LO] <= rate_hi[CODE_A];
        code_rate_b_r[PHASE_W-1:RATE_LO] <= rate_hi[CODE_B];
        {rate_carry_r[SC_A], sc_rate_a_r[RATE_LO-1:0]} <= sc_rate_a_lo;
        {rate_carry_r[SC_B], sc_rate_b_r[RATE_LO-1:0]} <= sc_rate_b_lo;
      end

      // A RATE at the first sample sets the rates
      step_r[4]: begin
        sc_rate_a_r[PHASE_W-1:RATE_LO] <= sc_rate_a_hi;
        sc_rate_b_r[PHASE_W-1:RATE_LO] <= sc_rate_b_hi;
        if (rate_first_r) begin
          carr_rate_a_r <= carr_rate_b_r;
          code_rate_a_r <= code_rate_b_r;
        end
      end

      // Once, twice and four times each rate; three times follows
      step_r[5]: begin
        for (int r = 0; r < RATES; r++) begin
          mul_r[r][0] <= held[r];
          mul_r[r][1] <= held[r] << 1;
          mul_r[r][3] <= held[r] << 2;
        end
      end

      // Three times each rate and the increment into the RATE target, low
      // halves
      step_r[6]: begin
        for (int r = 0; r < RATES; r++) begin
          {three_carry_r[r], mul_r[r][2][MUL_LO-1:0]} <= three_lo[r];
        end
        {carr_spec_carry_r, carr_spec_r[MUL_LO-1:0]} <= carr_spec_lo;
        {code_spec_carry_r, code_spec_r[MUL_LO-1:0]} <= code_spec_lo;
      end

      // High halves
      step_r[7]: begin
        for (int r = 0; r < RATES; r++) begin
          mul_r[r][2][MUL_W-1:MUL_LO] <= three_hi[r];
        end
        carr_spec_r[MUL_W-1:MUL_LO] <= carr_spec_hi;
        code_spec_r[MUL_W-1:MUL_LO] <= code_spec_hi;
      end

      // Subcarrier increments into the RATE target, low halves
      step_r[8]: begin
        for (int k = 0; k < 4; k++) begin
          {sc_spec_carry_r[k], sc_spec_r[k][SC_LO-1:0]} <= sc_spec_lo[k];
        end
      end

      // High halves
      step_r[9]: begin
        for (int k = 0; k < 4; k++) begin
          sc_spec_r[k][SC_W-1:SC_LO] <= sc_spec_hi[k];
        end
      end

      default: ;
    endcase
  end

  assign o_sc_cmd_hand = hand_start_r && !hand_rate_en_r;
  assign o_sc_loop_hand = hand_follow_r;
  assign o_carr_rate_a = carr_rate_a_r;
  assign o_carr_rate_b = carr_rate_b_r;
  assign o_code_rate_a = code_rate_a_r;
  assign o_code_rate_b = code_rate_b_r;
  assign o_carr_mul_a  = mul_r[CARR_A];
  assign o_carr_mul_b  = mul_r[CARR_B];
  assign o_carr_spec   = carr_spec_r;
  assign o_code_mul_a  = mul_r[CODE_A];
  assign o_code_mul_b  = mul_r[CODE_B];
  assign o_code_spec   = code_spec_r;
  assign o_sc_mul_a    = mul_r[SC_A];
  assign o_sc_mul_b    = mul_r[SC_B];
  assign o_sc_spec     = sc_spec_r;
  assign o_hold_a      = hold_a;
  assign o_hold_b      = hold_b;

  // Hand-over checks
  // verilog_format: off
  a_hand_one: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !step_r[0] && !step_r[1] |-> $onehot0({hand_start_r, hand_entry_r, hand_follow_r}))
    else $error("%m: hand-over taken for a START, a commit or a stale update at once");
  a_hand_follow: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[5] && hand_follow_r |->
        o_sc_hand_loop == PHASE_W'(64'(hand_ratio_r) * 64'(i_code_loop)))
    else $error("%m: stale update's subcarrier loop term is not the ratio times its code term");
  a_hand_rates: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[5] && (hand_entry_r || hand_start_r && !hand_rate_en_r) |->
        sc_rate_a_r == PHASE_W'(64'(hand_ratio_r) * 64'(code_rate_a_r))
        && sc_rate_b_r == PHASE_W'(64'(hand_ratio_r) * 64'(code_rate_b_r)))
    else $error("%m: handed-over subcarrier rate is not the ratio times the code rate");
  // verilog_format: on

endmodule
