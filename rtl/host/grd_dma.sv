// DMA master: record rings over the 128-bit AXI4 master
//
// Completed dumps arrive from the loop engine, are formatted into the 16-beat
// dump record and go to the dump ring's writer, which drops them when the
// ring is full or disabled. The three record writers share the write channels:
// one writer owns AW and W from its burst's address to its last beat, so W
// beats always follow AW order. Responses return to the writer named by BID.
// The command ring reader has the read channels to itself.
module grd_dma
  import grd_pkg::*;
#(
    localparam int RECORD_RINGS = 3,
    localparam int RINGS = 4,
    localparam int RING_W = $clog2(RINGS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Completed dumps from the loop engine, and the records it dropped
    input  logic      i_dump_valid,
    output logic      o_dump_ready,
    input  dump_rec_t i_dump,
    input  logic      i_dump_drop,

    // Measurement and acquisition records, and the measurement records that
    // the assembler dropped
    input  logic                                  i_meas_valid,
    output logic                                  o_meas_ready,
    input  logic [MEAS_BEATS-1:0][AXI_DATA_W-1:0] i_meas,
    input  logic                                  i_meas_drop,
    input  logic                                  i_acq_valid,
    output logic                                  o_acq_ready,
    input  logic [ ACQ_BEATS-1:0][AXI_DATA_W-1:0] i_acq,

    // Ring settings and status, indexed by ring number
    input  ring_cfg_t    [3:0]      i_ring_cfg,
    input  logic         [3:0]      i_ring_clear,
    output ring_status_t [3:0]      o_ring_status,
    output logic         [3:0]      o_ring_full,
    output logic         [3:0][1:0] o_ring_resp,
    output logic         [2:0]      o_evt_thresh,
    output logic         [3:0]      o_ring_stop,
    output logic                    o_cmd_idle,

    // Commands read from the command ring, and their verdicts
    output logic     o_cmd_valid,
    input  logic     i_cmd_ready,
    output cmd_t     o_cmd,
    input  cmd_rsp_t i_cmd_rsp,

    // AXI4 master
    output logic                    o_m_awvalid,
    input  logic                    i_m_awready,
    output logic [    AXI_ID_W-1:0] o_m_awid,
    output logic [  AXI_ADDR_W-1:0] o_m_awaddr,
    output logic [   AXI_LEN_W-1:0] o_m_awlen,
    output logic [             2:0] o_m_awsize,
    output logic [             1:0] o_m_awburst,
    output logic [             3:0] o_m_awcache,
    output logic [             2:0] o_m_awprot,
    output logic                    o_m_wvalid,
    input  logic                    i_m_wready,
    output logic [  AXI_DATA_W-1:0] o_m_wdata,
    output logic [AXI_DATA_W/8-1:0] o_m_wstrb,
    output logic                    o_m_wlast,
    input  logic                    i_m_bvalid,
    output logic                    o_m_bready,
    input  logic [    AXI_ID_W-1:0] i_m_bid,
    input  logic [             1:0] i_m_bresp,
    output logic                    o_m_arvalid,
    input  logic                    i_m_arready,
    output logic [    AXI_ID_W-1:0] o_m_arid,
    output logic [  AXI_ADDR_W-1:0] o_m_araddr,
    output logic [   AXI_LEN_W-1:0] o_m_arlen,
    output logic [             2:0] o_m_arsize,
    output logic [             1:0] o_m_arburst,
    output logic [             3:0] o_m_arcache,
    output logic [             2:0] o_m_arprot,
    input  logic                    i_m_rvalid,
    output logic                    o_m_rready,
    input  logic [    AXI_ID_W-1:0] i_m_rid,
    input  logic [  AXI_DATA_W-1:0] i_m_rdata,
    input  logic [             1:0] i_m_rresp,
    input  logic                    i_m_rlast
);

  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  localparam int RING_BEATS[RINGS] = '{DUMP_BEATS, MEAS_BEATS, ACQ_BEATS, CMD_BEATS};

  // Dump record layout
  function automatic logic [DUMP_BEATS-1:0][AXI_DATA_W-1:0] format_dump(dump_rec_t r);
    logic [DUMP_BEATS-1:0][AXI_DATA_W-1:0] rec;
    rec = '0;

    // Beat 0: header
    rec[0][63:0]    = r.dump.index;
    rec[0][95:64]   = r.dump.epoch;
    rec[0][102:96]  = r.dump.ch;
    rec[0][111:104] = r.dump.flags;
    rec[0][113:112] = r.dump.cfg_ver;
    rec[0][115:114] = r.dump.track;
    rec[0][117:116] = r.dump.ctrl;

    // Beats 1 to 4: taps, two per beat, I below Q
    for (int j = 0; j < TAPS; j++) begin
      rec[1+j/2][64*(j%2)+:32]    = 32'(signed'(r.dump.taps[j][0]));
      rec[1+j/2][64*(j%2)+32+:32] = 32'(signed'(r.dump.taps[j][1]));
    end

    // Beat 5: code phase, carrier fraction, sub-chip count
    rec[5][61:0]    = {r.dump.code_chip, r.dump.code_phase};
    rec[5][111:64]  = r.dump.carr_phase;
    rec[5][127:112] = r.dump.sc_count;

    // Beat 6: carrier cycles, overlay index, subcarrier fraction, loop word 0
    rec[6][31:0]    = r.dump.carr_cycles;
    rec[6][45:32]   = r.dump.ovl_idx;
    rec[6][95:48]   = r.dump.sc_phase;
    rec[6][127:96]  = r.dump.loop_word0;

    // Beat 7: rates and loop word 1
    rec[7][47:0]    = r.dump.carr_rate;
    rec[7][95:48]   = r.dump.code_rate;
    rec[7][127:96]  = r.dump.loop_word1;

    // Beats 8 to 14: loop engine results
    rec[8][63:0]     = r.loop.range;
    rec[8][79:64]    = r.loop.disc_code;
    rec[8][95:80]    = r.loop.disc_sc;
    rec[8][111:96]   = r.loop.disc_pll;
    rec[8][127:112]  = r.loop.disc_fll;
    rec[9][47:0]     = r.loop.carr_rate_loop;
    rec[9][95:48]    = r.loop.code_rate_loop;
    rec[9][127:96]   = r.loop.angle;
    rec[10][47:0]    = r.loop.sc_rate_loop;
    rec[10][63:48]   = r.loop.sc_diff;
    rec[10][95:64]   = r.loop.sc_diff_filt;
    rec[10][123:96]  = r.loop.mag[0];
    rec[10][127:124] = r.loop.prescale;
    rec[11][63:0]    = r.loop.code_step;
    rec[11][127:64]  = r.loop.sc_step;
    for (int j = 1; j < TAPS; j++) begin
      rec[12+j/5][32*((j-1)%4)+:CORDIC_W] = r.loop.mag[j];
    end
    rec[13][103:96]  = r.loop.bj_early;
    rec[13][111:104] = r.loop.bj_late;
    rec[13][119:112] = r.loop.fll_count;
    rec[13][124:120] = {r.loop.vector, r.loop.spacing_en, r.loop.correction, r.loop.jump, r.loop.fll_mode};
    rec[14][10:0]    = r.loop.spacing;
    rec[14][63:32]   = r.loop.spacing_filt;
    rec[15]          = r.loop.lock_beat;
    return rec;
  endfunction

  logic [DUMP_BEATS-1:0][AXI_DATA_W-1:0] dump_rec;
  assign dump_rec = format_dump(i_dump);

  // Records that the loop engine dropped count in the dump ring's drops too
  ring_status_t dump_status;
  logic [31:0]  loop_drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_drops_r <= '0;
    end else if (i_dump_drop) begin
      loop_drops_r <= loop_drops_r + 1'b1;
    end
  end

  always_comb begin
    o_ring_status[RING_DUMP]       = dump_status;
    o_ring_status[RING_DUMP].drops = dump_status.drops + loop_drops_r;
  end

  // Likewise the measurement records that the assembler dropped
  ring_status_t meas_status;
  logic [31:0]  assembler_drops_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      assembler_drops_r <= '0;
    end else if (i_meas_drop) begin
      assembler_drops_r <= assembler_drops_r + 1'b1;
    end
  end

  always_comb begin
    o_ring_status[RING_MEAS]       = meas_status;
    o_ring_status[RING_MEAS].drops = meas_status.drops + assembler_drops_r;
  end

  // Record writers, one per ring
  logic [RINGS-1:0] req;
  logic [RINGS-1:0] aw_valid;
  logic [RINGS-1:0] aw_ready;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] aw_addr;
  logic [RINGS-1:0] w_valid;
  logic [RINGS-1:0] w_ready;
  logic [RINGS-1:0][AXI_DATA_W-1:0] w_data;
  logic [RINGS-1:0] w_last;
  logic [RINGS-1:0] b_valid;

  grd_ring_writer #(
      .BEATS(DUMP_BEATS)
  ) u_dump_ring (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_ring_cfg[RING_DUMP]),
      .i_clear     (i_ring_clear[RING_DUMP]),
      .i_rec_valid (i_dump_valid),
      .o_rec_ready (o_dump_ready),
      .i_rec       (dump_rec),
      .o_req       (req[RING_DUMP]),
      .o_aw_valid  (aw_valid[RING_DUMP]),
      .i_aw_ready  (aw_ready[RING_DUMP]),
      .o_aw_addr   (aw_addr[RING_DUMP]),
      .o_w_valid   (w_valid[RING_DUMP]),
      .i_w_ready   (w_ready[RING_DUMP]),
      .o_w_data    (w_data[RING_DUMP]),
      .o_w_last    (w_last[RING_DUMP]),
      .i_b_valid   (b_valid[RING_DUMP]),
      .i_b_resp    (i_m_bresp),
      .o_status    (dump_status),
      .o_full      (o_ring_full[RING_DUMP]),
      .o_resp      (o_ring_resp[RING_DUMP]),
      .o_evt_thresh(o_evt_thresh[RING_DUMP]),
      .o_evt_stop  (o_ring_stop[RING_DUMP])
  );

  grd_ring_writer #(
      .BEATS(MEAS_BEATS)
  ) u_meas_ring (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_ring_cfg[RING_MEAS]),
      .i_clear     (i_ring_clear[RING_MEAS]),
      .i_rec_valid (i_meas_valid),
      .o_rec_ready (o_meas_ready),
      .i_rec       (i_meas),
      .o_req       (req[RING_MEAS]),
      .o_aw_valid  (aw_valid[RING_MEAS]),
      .i_aw_ready  (aw_ready[RING_MEAS]),
      .o_aw_addr   (aw_addr[RING_MEAS]),
      .o_w_valid   (w_valid[RING_MEAS]),
      .i_w_ready   (w_ready[RING_MEAS]),
      .o_w_data    (w_data[RING_MEAS]),
      .o_w_last    (w_last[RING_MEAS]),
      .i_b_valid   (b_valid[RING_MEAS]),
      .i_b_resp    (i_m_bresp),
      .o_status    (meas_status),
      .o_full      (o_ring_full[RING_MEAS]),
      .o_resp      (o_ring_resp[RING_MEAS]),
      .o_evt_thresh(o_evt_thresh[RING_MEAS]),
      .o_evt_stop  (o_ring_stop[RING_MEAS])
  );

  grd_ring_writer #(
      .BEATS(ACQ_BEATS)
  ) u_acq_ring (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_ring_cfg[RING_ACQ]),
      .i_clear     (i_ring_clear[RING_ACQ]),
      .i_rec_valid (i_acq_valid),
      .o_rec_ready (o_acq_ready),
      .i_rec       (i_acq),
      .o_req       (req[RING_ACQ]),
      .o_aw_valid  (aw_valid[RING_ACQ]),
      .i_aw_ready  (aw_ready[RING_ACQ]),
      .o_aw_addr   (aw_addr[RING_ACQ]),
      .o_w_valid   (w_valid[RING_ACQ]),
      .i_w_ready   (w_ready[RING_ACQ]),
      .o_w_data    (w_data[RING_ACQ]),
      .o_w_last    (w_last[RING_ACQ]),
      .i_b_valid   (b_valid[RING_ACQ]),
      .i_b_resp    (i_m_bresp),
      .o_status    (o_ring_status[RING_ACQ]),
      .o_full      (o_ring_full[RING_ACQ]),
      .o_resp      (o_ring_resp[RING_ACQ]),
      .o_evt_thresh(o_evt_thresh[RING_ACQ]),
      .o_evt_stop  (o_ring_stop[RING_ACQ])
  );

  // The command ring has no writer, so its slot never asks for the write
  // channels; the slot keeps every index of owner_r inside the arrays
  assign req[RING_CMD]      = 1'b0;
  assign aw_valid[RING_CMD] = 1'b0;
  assign aw_addr[RING_CMD]  = '0;
  assign w_valid[RING_CMD]  = 1'b0;
  assign w_data[RING_CMD]   = '0;
  assign w_last[RING_CMD]   = 1'b0;

  // Write channel ownership, round robin over the writers with a staged record
  logic              owned_r;
  logic [RING_W-1:0] owner_r;
  logic [RING_W-1:0] next_owner;
  logic              next_valid;

  always_comb begin
    next_owner = owner_r;
    next_valid = 1'b0;
    for (int k = RECORD_RINGS; k >= 1; k--) begin
      logic [RING_W:0] r;
      r = {1'b0, owner_r} + (RING_W + 1)'(k);
      if (r >= (RING_W + 1)'(RECORD_RINGS)) begin
        r -= (RING_W + 1)'(RECORD_RINGS);
      end
      if (req[r[RING_W-1:0]]) begin
        next_owner = r[RING_W-1:0];
        next_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= 1'b0;
      owner_r <= '0;
    end else if (!owned_r) begin
      owned_r <= next_valid;
      owner_r <= next_owner;
    end else if (!req[owner_r]) begin
      owned_r <= 1'b0;
    end
  end

  for (genvar r = 0; r < RINGS; r++) begin : g_grant
    assign aw_ready[r] = owned_r && owner_r == RING_W'(r) && i_m_awready;
    assign w_ready[r]  = owned_r && owner_r == RING_W'(r) && i_m_wready;
    assign b_valid[r]  = i_m_bvalid && i_m_bid == AXI_ID_W'(r);
  end

  // Write channels. The valids are gated by the reset because a synchronous
  // reset would leave them up for the first cycle of a reset in mid-burst.
  assign o_m_awvalid = i_rst_n && owned_r && aw_valid[owner_r];
  assign o_m_awid    = AXI_ID_W'(owner_r);
  assign o_m_awaddr  = aw_addr[owner_r];
  assign o_m_awlen   = AXI_LEN_W'(RING_BEATS[owner_r] - 1);
  assign o_m_awsize  = BEAT_SIZE;
  assign o_m_awburst = BURST_INCR;
  assign o_m_awcache = CACHE_MODIFIABLE;
  assign o_m_awprot  = '0;
  assign o_m_wvalid  = i_rst_n && owned_r && w_valid[owner_r];
  assign o_m_wdata   = w_data[owner_r];
  assign o_m_wstrb   = '1;
  assign o_m_wlast   = w_last[owner_r];
  assign o_m_bready  = 1'b1;

  // Command ring reader. The read channels are its own, so reads never wait
  // for the record writers. Only the reader issues reads, so every read
  // response carries its ID.
  logic unused_cmd_ring_writer;
  assign unused_cmd_ring_writer = ^{aw_ready[RING_CMD], w_ready[RING_CMD], b_valid[RING_CMD]};

  grd_cmd_reader u_cmd_ring (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_ring_cfg[RING_CMD]),
      .i_clear    (i_ring_clear[RING_CMD]),
      .o_ar_valid (o_m_arvalid),
      .i_ar_ready (i_m_arready),
      .o_ar_addr  (o_m_araddr),
      .i_r_valid  (i_m_rvalid),
      .o_r_ready  (o_m_rready),
      .i_r_data   (i_m_rdata),
      .i_r_resp   (i_m_rresp),
      .i_r_last   (i_m_rlast),
      .o_cmd_valid(o_cmd_valid),
      .i_cmd_ready(i_cmd_ready),
      .o_cmd      (o_cmd),
      .i_cmd_rsp  (i_cmd_rsp),
      .o_status   (o_ring_status[RING_CMD]),
      .o_resp     (o_ring_resp[RING_CMD]),
      .o_evt_stop (o_ring_stop[RING_CMD]),
      .o_idle     (o_cmd_idle)
  );

  assign o_m_arid    = AXI_ID_W'(RING_CMD);
  assign o_m_arlen   = AXI_LEN_W'(CMD_BEATS - 1);
  assign o_m_arsize  = BEAT_SIZE;
  assign o_m_arburst = BURST_INCR;
  assign o_m_arcache = CACHE_MODIFIABLE;
  assign o_m_arprot  = '0;

  // No record is written to the command ring, so it is never full
  assign o_ring_full[RING_CMD] = 1'b0;

  // Handshake and ordering checks
  // verilog_format: off
  a_awvalid_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && !i_m_awready |=> o_m_awvalid
        && $stable(o_m_awaddr) && $stable(o_m_awid) && $stable(o_m_awlen))
    else $error("%m: AW withdrawn or changed before it was taken");
  a_wvalid_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(o_m_wdata) && $stable(o_m_wlast))
    else $error("%m: W withdrawn or changed before it was taken");
  a_owner_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owned_r && req[owner_r] |=> owned_r && $stable(owner_r))
    else $error("%m: write channels changed owner inside a burst");
  a_bid_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_bvalid |-> int'(i_m_bid) < RECORD_RINGS)
    else $error("%m: write response with an ID that no ring uses");
  a_ar_fixed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid |-> o_m_arlen == AXI_LEN_W'(CMD_BEATS - 1) && o_m_arburst == BURST_INCR
        && o_m_arsize == BEAT_SIZE && o_m_arid == AXI_ID_W'(RING_CMD))
    else $error("%m: AR burst length, type, size or ID not those of a command");
  a_rid_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_rvalid |-> i_m_rid == AXI_ID_W'(RING_CMD))
    else $error("%m: read data with an ID that the reader did not issue");
  // verilog_format: on

endmodule
