// Ingest tail: the two notch filters, requantization and the buffer write
//
// A sample of either an element (array mode off) or a beam enters notch 0 and
// leaves notch 1 six cycles later, while its other fields wait beside the
// filters. Requantization takes one more stage. A beam keeps its round's index
// and a flag that tells the buffer to write it there.
module grd_ingest_tail
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  arr_smp_t                                                   i_smp,
    input  logic                                                       i_array,
    input  port_cfg_t [NUM_PORTS-1:0]                                  i_port_cfg,
    output logic                                                       o_wr_valid,
    output logic      [   PORT_W-1:0]                                  o_wr_port,
    output smp_t                                                       o_wr_smp,
    output logic                                                       o_wr_mark,
    output logic                                                       o_wr_realign,
    output logic                                                       o_wr_array,
    output logic      [SMP_IDX_W-1:0]                                  o_wr_index,
    output logic      [  NOTCHES-1:0][NUM_PORTS-1:0][NOTCH_FREQ_W-1:0] o_notch_freq
);

  localparam int Y_W = ARR_Y_W;
  localparam int BIASED_W = Y_W + 1;
  localparam int QUANT_SHIFT = 11;
  localparam logic signed [BIASED_W-1:0] QUANT_BIAS = BIASED_W'(16384);
  localparam int SIDE_DEPTH = NOTCHES * NOTCH_LAT;

  // Notch settings per notch and port
  logic        [  NOTCHES-1:0][NUM_PORTS-1:0]                     notch_en;
  logic        [  NOTCHES-1:0][NUM_PORTS-1:0][NOTCH_RADIUS_W-1:0] notch_radius;
  logic        [  NOTCHES-1:0][NUM_PORTS-1:0][  NOTCH_STEP_W-1:0] notch_step;
  logic        [  NOTCHES-1:0][NUM_PORTS-1:0][  NOTCH_FREQ_W-1:0] notch_start;

  // Notch chain and the sample's other fields beside it
  logic signed [    NOTCHES:0][      Y_W-1:0]                     notch_y_i;
  logic signed [    NOTCHES:0][      Y_W-1:0]                     notch_y_q;
  logic        [ SIDE_DEPTH:0]                                    side_valid;
  logic        [ SIDE_DEPTH:0][   PORT_W-1:0]                     side_port;
  logic        [ SIDE_DEPTH:0]                                    side_erased;
  logic        [ SIDE_DEPTH:0]                                    side_mark;
  logic        [ SIDE_DEPTH:0]                                    side_realign;
  logic        [ SIDE_DEPTH:0]                                    side_up;
  logic        [ SIDE_DEPTH:0]                                    side_array;
  logic        [ SIDE_DEPTH:0][SMP_IDX_W-1:0]                     side_index;

  logic                                                           s4_valid_r;
  logic        [   PORT_W-1:0]                                    s4_port_r;
  smp_t                                                           s4_smp_r;
  logic                                                           s4_mark_r;
  logic                                                           s4_realign_r;
  logic                                                           s4_array_r;
  logic        [SMP_IDX_W-1:0]                                    s4_index_r;
  logic        [    RAW_W-1:0]                                    quant_code_i;
  logic        [    RAW_W-1:0]                                    quant_code_q;

  function automatic logic [RAW_W-1:0] requantize(logic signed [Y_W-1:0] value);
    logic signed [BIASED_W-1:0] biased;
    biased = BIASED_W'(value) + QUANT_BIAS;
    if (biased[BIASED_W-1]) begin
      return '0;
    end else if (|biased[BIASED_W-2:QUANT_SHIFT+RAW_W]) begin
      return '1;
    end else begin
      return biased[QUANT_SHIFT+:RAW_W];
    end
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cfg
    for (genvar k = 0; k < NOTCHES; k++) begin : g_notch_cfg
      assign notch_en[k][p]     = i_port_cfg[p].notch_en[k];
      assign notch_radius[k][p] = i_port_cfg[p].notch_radius[k];
      assign notch_step[k][p]   = i_port_cfg[p].notch_step[k];
      assign notch_start[k][p]  = i_port_cfg[p].notch_start[k];
    end
  end

  // Notch filters
  assign notch_y_i[0]    = i_smp.y_i;
  assign notch_y_q[0]    = i_smp.y_q;
  assign side_valid[0]   = i_smp.valid;
  assign side_port[0]    = i_smp.port;
  assign side_erased[0]  = i_smp.erased;
  assign side_mark[0]    = i_smp.mark;
  assign side_realign[0] = i_smp.realign;
  assign side_up[0]      = i_smp.up;
  assign side_array[0]   = i_array;
  assign side_index[0]   = i_smp.index;

  for (genvar k = 0; k < NOTCHES; k++) begin : g_notch
    grd_notch #(
        .NUM_PORTS(NUM_PORTS),
        .X_W      (Y_W)
    ) u_notch (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (side_valid[k*NOTCH_LAT]),
        .i_port   (side_port[k*NOTCH_LAT]),
        .i_erased (side_erased[k*NOTCH_LAT]),
        .i_realign(side_realign[k*NOTCH_LAT]),
        .i_up     (side_up[k*NOTCH_LAT]),
        .i_x_i    (notch_y_i[k]),
        .i_x_q    (notch_y_q[k]),
        .i_en     (notch_en[k]),
        .i_radius (notch_radius[k]),
        .i_step   (notch_step[k]),
        .i_start  (notch_start[k]),
        .o_e_i    (notch_y_i[k+1]),
        .o_e_q    (notch_y_q[k+1]),
        .o_freq   (o_notch_freq[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid[SIDE_DEPTH:1] <= '0;
      side_up[SIDE_DEPTH:1]    <= '0;
    end else begin
      side_valid[SIDE_DEPTH:1] <= side_valid[SIDE_DEPTH-1:0];
      side_up[SIDE_DEPTH:1]    <= side_up[SIDE_DEPTH-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    side_port[SIDE_DEPTH:1]    <= side_port[SIDE_DEPTH-1:0];
    side_erased[SIDE_DEPTH:1]  <= side_erased[SIDE_DEPTH-1:0];
    side_mark[SIDE_DEPTH:1]    <= side_mark[SIDE_DEPTH-1:0];
    side_realign[SIDE_DEPTH:1] <= side_realign[SIDE_DEPTH-1:0];
    side_array[SIDE_DEPTH:1]   <= side_array[SIDE_DEPTH-1:0];
    side_index[SIDE_DEPTH:1]   <= side_index[SIDE_DEPTH-1:0];
  end

  // Requantization to the buffer format
  assign quant_code_i = side_erased[SIDE_DEPTH] ? '0 : requantize(notch_y_i[NOTCHES]);
  assign quant_code_q = side_erased[SIDE_DEPTH] ? '0 : requantize(notch_y_q[NOTCHES]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= side_valid[SIDE_DEPTH];
    end
  end

  always_ff @(posedge i_clk) begin
    s4_port_r       <= side_port[SIDE_DEPTH];
    s4_smp_r.erased <= side_erased[SIDE_DEPTH];
    s4_smp_r.i      <= quant_code_i;
    s4_smp_r.q      <= quant_code_q;
    s4_mark_r       <= side_mark[SIDE_DEPTH];
    s4_realign_r    <= side_realign[SIDE_DEPTH];
    s4_array_r      <= side_array[SIDE_DEPTH];
    s4_index_r      <= side_index[SIDE_DEPTH];
  end

  assign o_wr_valid   = s4_valid_r;
  assign o_wr_port    = s4_port_r;
  assign o_wr_smp     = s4_smp_r;
  assign o_wr_mark    = s4_mark_r;
  assign o_wr_realign = s4_realign_r;
  assign o_wr_array   = s4_array_r;
  assign o_wr_index   = s4_index_r;

  // Output checks
  // verilog_format: off
  a_erased_clean: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && o_wr_smp.erased |-> o_wr_smp.i == '0 && o_wr_smp.q == '0)
    else $error("%m: erased sample with non-zero codes");
  a_port_present: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> 32'(o_wr_port) < NUM_PORTS)
    else $error("%m: sample of an absent port");
  // verilog_format: on

endmodule
