// Code and subcarrier discriminator operands for the divider
//
// Taps 0 to 4 arrive one per cycle with their CORDIC magnitudes. Each tap is
// prescaled by the shift that the prompt magnitude sets and projected on the
// prompt (t_I p_I + t_Q p_Q), and the projections or the magnitudes are summed
// with the signs of the early and late roles into a numerator and a
// denominator for the code and for the subcarrier. The pairs then go to the
// divider on consecutive cycles, code first.
module grd_loop_disc
  import grd_pkg::*;
  import grd_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Dump start, with the prompt magnitude and the dump's modes
    input logic                       i_start,
    input logic        [CORDIC_W-1:0] i_mag0,
    input track_mode_e                i_track,
    input logic                       i_norm,
    input logic                       i_four_point,

    // Taps 0 to 4, one per cycle
    input logic                           i_tap_valid,
    input logic [         2:0]            i_tap_index,
    input logic [         1:0][ACC_W-1:0] i_tap,
    input logic [CORDIC_W-1:0]            i_mag,

    output logic [NS_W-1:0] o_prescale,

    output logic                    o_valid,
    output logic signed [NUM_W-1:0] o_num,
    output logic        [DEN_W-1:0] o_den
);

  localparam logic [2:0] LAST_TAP = 3'(LOOP_TAPS - 1);

  // Prescale shift from the prompt magnitude: bitlen(M_0) - 17, at least 0
  function automatic logic [NS_W-1:0] prescale_of(logic [CORDIC_W-1:0] mag);
    logic [NS_W-1:0] ns;
    ns = '0;
    for (int b = 17; b < CORDIC_W; b++) begin
      if (mag[b]) begin
        ns = NS_W'(b - 16);
      end
    end
    return ns;
  endfunction

  function automatic logic signed [TAP_W-1:0] sat16(logic signed [ACC_W-1:0] x);
    if (x > $signed(ACC_W'(32767))) begin
      return 16'sh7FFF;
    end else if (x < $signed(-ACC_W'(32768))) begin
      return 16'sh8000;
    end
    return x[TAP_W-1:0];
  endfunction

  // Signs of the roles: +1 early, -1 late, 0 unused
  function automatic logic [1:0] code_sign(logic [2:0] index, logic four_point);
    case (index)
      3'd1: return 2'b01;
      3'd2: return four_point ? 2'b01 : 2'b11;
      3'd3: return four_point ? 2'b11 : 2'b00;
      3'd4: return four_point ? 2'b11 : 2'b00;
      default: return 2'b00;
    endcase
  endfunction

  function automatic logic [1:0] sc_sign(logic [2:0] index, logic four_point);
    case (index)
      3'd1: return four_point ? 2'b01 : 2'b00;
      3'd2: return four_point ? 2'b11 : 2'b00;
      3'd3: return 2'b01;
      3'd4: return 2'b11;
      default: return 2'b00;
    endcase
  endfunction

  // Dump modes and prescale
  logic            double_r;
  logic            four_point_r;
  logic            norm_r;
  logic [NS_W-1:0] ns_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      double_r     <= i_track == TRACK_DE;
      four_point_r <= i_track == TRACK_DE && i_four_point;
      norm_r       <= i_norm;
      ns_r         <= prescale_of(i_mag0);
    end
  end

  assign o_prescale = ns_r;

  // Stage 1: prescaled tap, and the prompt kept for the products
  logic                  scaled_valid_r;
  logic   [         2:0] scaled_index_r;
  tap16_t                scaled_r;
  tap16_t                prompt_r;
  logic   [CORDIC_W-1:0] scaled_mag_r;
  tap16_t                scaled;

  assign scaled.i = sat16($signed(i_tap[0]) >>> ns_r);
  assign scaled.q = sat16($signed(i_tap[1]) >>> ns_r);

  always_ff @(posedge i_clk) begin
    if (i_tap_valid) begin
      scaled_index_r <= i_tap_index;
      scaled_r       <= scaled;
      scaled_mag_r   <= i_mag;
      if (i_tap_index == '0) begin
        prompt_r <= scaled;
      end
    end
  end

  // Stage 2: products with the prompt, over four cycles
  logic        [         2:0] mul_valid_r;
  logic        [         2:0] mul_index_r     [3];
  logic        [CORDIC_W-1:0] mul_mag_r       [3];
  logic                       product_valid_r;
  logic        [         2:0] product_index_r;
  logic        [CORDIC_W-1:0] product_mag_r;
  logic signed [ 2*TAP_W-1:0] product_i;
  logic signed [ 2*TAP_W-1:0] product_q;

  grd_loop_mul #(
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_mul_i (
      .i_clk    (i_clk),
      .i_a      (scaled_r.i),
      .i_b      (prompt_r.i),
      .o_product(product_i)
  );

  grd_loop_mul #(
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_mul_q (
      .i_clk    (i_clk),
      .i_a      (scaled_r.q),
      .i_b      (prompt_r.q),
      .o_product(product_q)
  );

  always_ff @(posedge i_clk) begin
    if (scaled_valid_r) begin
      mul_index_r[0] <= scaled_index_r;
      mul_mag_r[0]   <= scaled_mag_r;
    end
    if (mul_valid_r[0]) begin
      mul_index_r[1] <= mul_index_r[0];
      mul_mag_r[1]   <= mul_mag_r[0];
    end
    if (mul_valid_r[1]) begin
      mul_index_r[2] <= mul_index_r[1];
      mul_mag_r[2]   <= mul_mag_r[1];
    end
    if (mul_valid_r[2]) begin
      product_index_r <= mul_index_r[2];
      product_mag_r   <= mul_mag_r[2];
    end
  end

  // Stage 3: projection on the prompt, and the roles of the tap
  logic                       proj_valid_r;
  logic        [         2:0] proj_index_r;
  logic signed [  PROD_W-1:0] proj_r;
  logic        [CORDIC_W-1:0] proj_mag_r;
  logic        [         1:0] code_role_r;
  logic        [         1:0] sc_role_r;

  always_ff @(posedge i_clk) begin
    if (product_valid_r) begin
      proj_index_r <= product_index_r;
      proj_r       <= PROD_W'(product_i) + PROD_W'(product_q);
      proj_mag_r   <= product_mag_r;
      code_role_r  <= code_sign(product_index_r, four_point_r);
      sc_role_r    <= double_r ? sc_sign(product_index_r, four_point_r) : 2'b00;
    end
  end

  // Stage 4: terms of the sums, a late tap's term inverted with a carry in.
  // The prompt starts the sums: with the dot form it gives the denominator
  // p_I^2 + p_Q^2 (twice that for four points).
  logic                    term_valid_r;
  logic                    term_first_r;
  logic signed [NUM_W-1:0] term;
  logic signed [NUM_W-1:0] code_term_r;
  logic signed [NUM_W-1:0] sc_term_r;
  logic                    code_carry_r;
  logic                    sc_carry_r;
  logic        [DEN_W-1:0] code_den_term_r;
  logic        [DEN_W-1:0] sc_den_term_r;
  logic        [DEN_W-1:0] prompt_den;
  logic                    last_term_r;

  assign term       = norm_r ? $signed(NUM_W'(proj_mag_r)) : NUM_W'(proj_r);
  assign prompt_den = four_point_r ? DEN_W'(proj_r) << 1 : DEN_W'(proj_r);

  always_ff @(posedge i_clk) begin
    if (proj_valid_r) begin
      term_first_r    <= proj_index_r == '0;
      last_term_r     <= proj_index_r == LAST_TAP;
      code_term_r     <= code_role_r == 2'b00 ? '0 : (code_role_r[1] ? ~term : term);
      sc_term_r       <= sc_role_r == 2'b00 ? '0 : (sc_role_r[1] ? ~term : term);
      code_carry_r    <= code_role_r[1];
      sc_carry_r      <= sc_role_r[1];
      code_den_term_r <= norm_r && code_role_r != 2'b00 ? DEN_W'(proj_mag_r) : '0;
      sc_den_term_r   <= norm_r && sc_role_r != 2'b00 ? DEN_W'(proj_mag_r) : '0;
      if (proj_index_r == '0) begin
        code_den_term_r <= norm_r ? '0 : prompt_den;
        sc_den_term_r   <= norm_r ? '0 : prompt_den;
      end
    end
  end

  // Stage 5: sums
  logic signed [NUM_W-1:0] code_num_r;
  logic        [DEN_W-1:0] code_den_r;
  logic signed [NUM_W-1:0] sc_num_r;
  logic        [DEN_W-1:0] sc_den_r;

  always_ff @(posedge i_clk) begin
    if (term_valid_r) begin
      if (term_first_r) begin
        code_num_r <= '0;
        sc_num_r   <= '0;
        code_den_r <= code_den_term_r;
        sc_den_r   <= sc_den_term_r;
      end else begin
        code_num_r <= code_num_r + code_term_r + NUM_W'(code_carry_r);
        sc_num_r   <= sc_num_r + sc_term_r + NUM_W'(sc_carry_r);
        code_den_r <= code_den_r + code_den_term_r;
        sc_den_r   <= sc_den_r + sc_den_term_r;
      end
    end
  end

  // Code pair, then subcarrier pair
  logic code_out_r;
  logic sc_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scaled_valid_r  <= 1'b0;
      mul_valid_r     <= '0;
      product_valid_r <= 1'b0;
      proj_valid_r    <= 1'b0;
      term_valid_r    <= 1'b0;
      code_out_r      <= 1'b0;
      sc_out_r        <= 1'b0;
    end else begin
      scaled_valid_r  <= i_tap_valid;
      mul_valid_r     <= {mul_valid_r[1:0], scaled_valid_r};
      product_valid_r <= mul_valid_r[2];
      proj_valid_r    <= product_valid_r;
      term_valid_r    <= proj_valid_r;
      code_out_r      <= term_valid_r && last_term_r;
      sc_out_r        <= code_out_r;
    end
  end

  assign o_valid = code_out_r || sc_out_r;
  assign o_num   = code_out_r ? code_num_r : sc_num_r;
  assign o_den   = code_out_r ? code_den_r : sc_den_r;

  // Order checks
  // verilog_format: off
  a_taps_in_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tap_valid && i_tap_index != '0 |-> scaled_valid_r && i_tap_index == scaled_index_r + 1'b1)
    else $error("%m: taps of a dump not on consecutive cycles");
  a_prompt_projection: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      proj_valid_r && proj_index_r == '0 |-> proj_r >= 0 && proj_r < 2 ** 30)
    else $error("%m: prompt power outside 0 to 2^30");
  // verilog_format: on

endmodule
