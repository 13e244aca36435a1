// Code (DLL) and subcarrier (SLL) filters with carrier aiding
//
// The two filters are the same first- or second-order loop, so the code item
// and then the subcarrier item pass through one pipeline on consecutive
// cycles. The aiding term and the integrator of an item are picked four
// cycles after it enters. Each sum takes two stages, low half first.
module grd_loop_code
  import grd_pkg::*;
  import grd_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Code item, then subcarrier item on the next cycle
    input logic                     i_valid,
    input logic                     i_sc_item,
    input logic signed [DISC_W-1:0] i_disc,
    input loop_relay_t              i_relay,

    // Aiding terms of the dump
    input logic [RATE_W-1:0] i_aid_code,
    input logic [RATE_W-1:0] i_aid_sc,

    output logic              o_valid,
    output logic [RATE_W-1:0] o_rate_code,
    output logic [RATE_W-1:0] o_integ_code,
    output logic [RATE_W-1:0] o_rate_sc,
    output logic [RATE_W-1:0] o_integ_sc
);

  localparam int LAST = 7;

  // Item flags along the pipeline
  logic [LAST:0] valid_r;
  logic [LAST:0] sc_item_r;
  logic [LAST:0] zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:0], i_valid};
    end
  end

  // The subcarrier loop runs only in double-estimator mode
  always_ff @(posedge i_clk) begin
    sc_item_r <= {sc_item_r[LAST-1:0], i_sc_item};
    zero_r    <= {zero_r[LAST-1:0], i_sc_item && !i_relay.double_est};
  end

  // Proportional and integral gain products
  logic signed [RATE_W-1:0] g_prop;
  logic signed [RATE_W-1:0] g_integ;
  logic        [       1:0] gain_valid;

  grd_loop_gain u_gain_prop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_gain (i_sc_item ? i_relay.ks1 : i_relay.kd1),
      .i_err  (i_disc),
      .o_valid(gain_valid[0]),
      .o_value(g_prop)
  );

  grd_loop_gain u_gain_integ (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_gain (i_sc_item ? i_relay.ks2 : i_relay.kd2),
      .i_err  (i_disc),
      .o_valid(gain_valid[1]),
      .o_value(g_integ)
  );

  // Operands of the item, picked while its gains are formed
  logic [6:4] order2_r;
  logic [RATE_W-1:0] aid_r;
  logic [RATE_W-1:0] integ_old_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      order2_r[4] <= i_relay.order2;
      aid_r       <= sc_item_r[3] ? i_aid_sc : i_aid_code;
      integ_old_r <= sc_item_r[3] ? i_relay.v : i_relay.u;
    end
    for (int k = 5; k <= 6; k++) begin
      if (valid_r[k-1]) begin
        order2_r[k] <= order2_r[k-1];
      end
    end
  end

  // Low halves of the integrator sum and the aided proportional sum
  logic [LOW_W:0] integ_low_r;
  logic [LOW_W:0] prop_low_r;
  logic [RATE_W-1:0] integ_old2_r;
  logic [RATE_W-1:0] g_integ_r;
  logic [RATE_W-1:0] aid2_r;
  logic [RATE_W-1:0] g_prop_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      integ_low_r  <= add_low(wide(integ_old_r), wide(g_integ));
      prop_low_r   <= add_low(wide(aid_r), wide(g_prop));
      integ_old2_r <= integ_old_r;
      g_integ_r    <= g_integ;
      aid2_r       <= aid_r;
      g_prop_r     <= g_prop;
    end
  end

  // High halves; the integrator saturates here
  logic [WIDE_W-1:0] prop_sum_r;
  logic [RATE_W-1:0] integ_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      integ_r <= order2_r[5] ? sat_rate(
          add_high(wide(integ_old2_r), wide(g_integ_r), integ_low_r)
      ) : integ_old2_r;
      prop_sum_r <= add_high(wide(aid2_r), wide(g_prop_r), prop_low_r);
    end
  end

  // Rate sum over two stages, saturated in the last one
  logic [LOW_W:0] rate_low_r;
  logic [WIDE_W-1:0] prop_sum2_r;
  logic [WIDE_W-1:0] integ_term_r;
  logic [RATE_W-1:0] integ_out_r;
  logic [RATE_W-1:0] rate;

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      rate_low_r   <= add_low(prop_sum_r, order2_r[6] ? wide(integ_r) : '0);
      prop_sum2_r  <= prop_sum_r;
      integ_term_r <= order2_r[6] ? wide(integ_r) : '0;
      integ_out_r  <= integ_r;
    end
  end

  assign rate = sat_rate(add_high(prop_sum2_r, integ_term_r, rate_low_r));

  always_ff @(posedge i_clk) begin
    if (valid_r[LAST]) begin
      if (!sc_item_r[LAST]) begin
        o_rate_code  <= rate;
        o_integ_code <= integ_out_r;
      end else begin
        o_rate_sc  <= zero_r[LAST] ? '0 : rate;
        o_integ_sc <= zero_r[LAST] ? '0 : integ_out_r;
      end
    end
  end

  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= valid_r[LAST] && sc_item_r[LAST];
    end
  end

  assign o_valid = done_r;

  // verilog_format: off
  a_gain_timing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gain_valid == {2{valid_r[4]}})
    else $error("%m: gain products out of step with the items");
  a_item_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_sc_item |-> valid_r[0] && !sc_item_r[0])
    else $error("%m: subcarrier item without the code item before it");
  // verilog_format: on

endmodule
