// Ownership of the AXI4 write channels by one record writer at a time, and
// the wait of a staged record for them, seen at the ports of grd_dma
module grd_dma_props
  import grd_pkg::*;
#(
    localparam int COUNT_W = 3,
    localparam int RECORD_RINGS = 3,
    localparam int GRANT_CYCLES = 25
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_dump_valid,
    input logic                      o_dump_ready,
    input logic                      i_meas_valid,
    input logic                      o_meas_ready,
    input logic                      i_acq_valid,
    input logic                      o_acq_ready,
    input ring_cfg_t [          3:0] i_ring_cfg,
    input logic      [          3:0] o_ring_full,
    input logic                      o_m_awvalid,
    input logic                      i_m_awready,
    input logic      [ AXI_ID_W-1:0] o_m_awid,
    input logic      [AXI_LEN_W-1:0] o_m_awlen,
    input logic                      o_m_wvalid,
    input logic                      i_m_wready,
    input logic                      o_m_wlast,
    input logic                      i_m_bvalid,
    input logic      [ AXI_ID_W-1:0] i_m_bid
);

  logic                                 aw_fire;
  logic                                 w_fire;
  logic [     COUNT_W-1:0]              aws_r;
  logic [     COUNT_W-1:0]              wlasts_r;
  logic [     AXI_LEN_W:0]              beats_r;
  logic [   AXI_LEN_W-1:0]              aw_len_r;
  logic [     AXI_LEN_W:0]              w_len_r;
  logic [             2:0][COUNT_W-1:0] owed_r;

  // Records staged by each writer and not yet given their AW
  logic [RECORD_RINGS-1:0]              offered;
  logic [RECORD_RINGS-1:0]              staged;
  logic [RECORD_RINGS-1:0]              waiting_r;
  logic [RECORD_RINGS-1:0][        4:0] wait_r;
  logic                                 accepting;

  assign aw_fire            = o_m_awvalid && i_m_awready;
  assign w_fire             = o_m_wvalid && i_m_wready;

  // A record offered to an enabled ring that is not full is staged
  assign offered[RING_DUMP] = i_dump_valid && o_dump_ready;
  assign offered[RING_MEAS] = i_meas_valid && o_meas_ready;
  assign offered[RING_ACQ]  = i_acq_valid && o_acq_ready;
  assign accepting          = i_m_awready && i_m_wready;

  always_comb begin
    for (int r = 0; r < RECORD_RINGS; r++) begin
      staged[r] = offered[r] && i_ring_cfg[r].enable && !o_ring_full[r];
    end
  end

  // Cycles in which AW and W both accept, while a staged record waits for its AW
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
      wait_r    <= '0;
    end else begin
      for (int r = 0; r < RECORD_RINGS; r++) begin
        if (aw_fire && o_m_awid == AXI_ID_W'(r)) begin
          waiting_r[r] <= 1'b0;
          wait_r[r]    <= '0;
        end else begin
          if (staged[r]) begin
            waiting_r[r] <= 1'b1;
          end
          if (waiting_r[r] && accepting && wait_r[r] != '1) begin
            wait_r[r] <= wait_r[r] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aws_r    <= '0;
      wlasts_r <= '0;
      beats_r  <= '0;
      for (int r = 0; r < 3; r++) owed_r[r] <= '0;
    end else begin
      aws_r    <= aws_r + COUNT_W'(aw_fire);
      wlasts_r <= wlasts_r + COUNT_W'(w_fire && o_m_wlast);
      if (w_fire) begin
        beats_r <= o_m_wlast ? '0 : beats_r + 1'b1;
      end
      for (int r = 0; r < 3; r++) begin
        owed_r[r] <= owed_r[r] + COUNT_W'(aw_fire && o_m_awid == AXI_ID_W'(r))
            - COUNT_W'(i_m_bvalid && i_m_bid == AXI_ID_W'(r));
      end
    end
    if (aw_fire) begin
      aw_len_r <= o_m_awlen;
    end
    if (w_fire && o_m_wlast) begin
      w_len_r <= beats_r + 1'b1;
    end
  end

  // Environment: one response per burst, with the burst's ID, after its AW
  // verilog_format: off
  am_response_owed: assume property (@(posedge i_clk)
      !i_rst_n || !i_m_bvalid || (i_m_bid < AXI_ID_W'(3) && owed_r[i_m_bid[1:0]] != '0));
  // verilog_format: on

  // verilog_format: off
  a_one_burst: assert property (@(posedge i_clk)
      !i_rst_n || aws_r - wlasts_r <= COUNT_W'(1) || wlasts_r - aws_r <= COUNT_W'(1))
    else $error("%m: AW and W moved apart by more than one burst");
  a_w_after_aw: assert property (@(posedge i_clk)
      !i_rst_n || !(w_fire && o_m_wlast && aws_r - wlasts_r == COUNT_W'(1))
        || beats_r == (AXI_LEN_W + 1)'(aw_len_r))
    else $error("%m: W burst length differs from its AWLEN");
  a_aw_after_w: assert property (@(posedge i_clk)
      !i_rst_n || !(aw_fire && wlasts_r - aws_r == COUNT_W'(1))
        || w_len_r == (AXI_LEN_W + 1)'(o_m_awlen) + 1'b1)
    else $error("%m: AWLEN differs from the W burst that came first");
  a_no_split: assert property (@(posedge i_clk)
      !i_rst_n || !(aw_fire && beats_r != '0 && aws_r != wlasts_r))
    else $error("%m: AW of a new burst inside another burst's W beats");

  for (genvar r = 0; r < RECORD_RINGS; r++) begin : g_progress
    a_granted: assert property (@(posedge i_clk)
        !i_rst_n || 32'(wait_r[r]) <= GRANT_CYCLES)
      else $error("%m: staged record of ring %0d waited too long for the write channels", r);
  end

  c_longest_wait: cover property (@(posedge i_clk)
      i_rst_n && aw_fire && o_m_awid == AXI_ID_W'(RING_MEAS) && 32'(wait_r[RING_MEAS]) == GRANT_CYCLES);

  c_two_rings: cover property (@(posedge i_clk)
      i_rst_n && aw_fire && o_m_awid == AXI_ID_W'(RING_ACQ) && owed_r[RING_DUMP] != '0);
  c_w_first: cover property (@(posedge i_clk)
      i_rst_n && aw_fire && wlasts_r != aws_r && o_m_awid == AXI_ID_W'(RING_MEAS));
  // verilog_format: on

endmodule
