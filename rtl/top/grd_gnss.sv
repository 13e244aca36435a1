// Gridley-GNSS tracking baseband, top level
//
// The front end moves each port's samples into the core clock and the sample
// buffers, the channel controller hands passes to the correlator engines, and
// the engines' dumps pass through the loop engine, which answers each with a
// loop update and hands the completed record to the DMA rings. The
// acquisition engine searches a captured span of a port and can start a
// channel through the same command checks. The host reaches the units through
// the register slave.
module grd_gnss
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int NUM_CHANNELS = LARGE_CHANNELS,
    parameter int NUM_ENGINES = LARGE_ENGINES,
    parameter int FFT_POINTS = LARGE_FFT_POINTS
) (
    // Core clock and reset
    input logic i_clk,
    input logic i_rst_n,

    // Sample ports
    input logic [NUM_PORTS-1:0]            i_smp_clk,
    input logic [NUM_PORTS-1:0]            i_smp_rst_n,
    input logic [NUM_PORTS-1:0][RAW_W-1:0] i_smp_i,
    input logic [NUM_PORTS-1:0][RAW_W-1:0] i_smp_q,

    // Time mark and PPS
    input  logic i_time_mark,
    output logic o_pps,

    // AXI4-Lite slave
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    input  logic [AXIL_ADDR_W-1:0] i_s_awaddr,
    input  logic [            2:0] i_s_awprot,
    input  logic                   i_s_wvalid,
    output logic                   o_s_wready,
    input  logic [AXIL_DATA_W-1:0] i_s_wdata,
    input  logic [            3:0] i_s_wstrb,
    output logic                   o_s_bvalid,
    input  logic                   i_s_bready,
    output logic [            1:0] o_s_bresp,
    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    input  logic [AXIL_ADDR_W-1:0] i_s_araddr,
    input  logic [            2:0] i_s_arprot,
    output logic                   o_s_rvalid,
    input  logic                   i_s_rready,
    output logic [AXIL_DATA_W-1:0] o_s_rdata,
    output logic [            1:0] o_s_rresp,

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
    input  logic                    i_m_rlast,

    // Interrupt
    output logic o_irq
);

  localparam int CODE_CLIENTS = NUM_ENGINES + 1;
  localparam int ACQ_CLIENT = NUM_ENGINES;

  // Front end to the rest
  port_cfg_t      [   NUM_PORTS-1:0]                                   port_cfg;
  tb_cfg_t                                                             tb_cfg;
  port_status_t   [   NUM_PORTS-1:0]                                   port_status;
  logic           [   NUM_PORTS-1:0][   HIST_BINS-1:0][HIST_CNT_W-1:0] hist;
  tb_status_t                                                          tb_status;
  logic           [   NUM_PORTS-1:0][   SMP_IDX_W-1:0]                 wr_index;
  logic           [   NUM_PORTS-1:0]                                   port_up;
  logic           [   NUM_PORTS-1:0]                                   port_down;
  logic                                                                tic;
  logic           [   SMP_IDX_W-1:0]                                   tic_index;
  logic           [   NUM_PORTS-1:0]                                   evt_overflow;
  logic                                                                evt_mark;
  logic           [             1:0]                                   slot;

  // Engines
  sbuf_rd_req_t   [ NUM_ENGINES-1:0]                                   sbuf_req;
  sbuf_rd_rsp_t   [ NUM_ENGINES-1:0]                                   sbuf_rsp;
  logic           [ NUM_ENGINES-1:0]                                   pass_valid;
  logic           [ NUM_ENGINES-1:0]                                   pass_ready;
  pass_in_t       [ NUM_ENGINES-1:0]                                   pass;
  logic           [ NUM_ENGINES-1:0]                                   done_valid;
  pass_out_t      [ NUM_ENGINES-1:0]                                   done;
  logic           [ NUM_ENGINES-1:0]                                   dump_valid;
  logic           [ NUM_ENGINES-1:0]                                   dump_ready;
  dump_t          [ NUM_ENGINES-1:0]                                   dump;
  logic           [ NUM_ENGINES-1:0][            31:0]                 stall_count;

  // Code RAM clients
  code_rd_req_t   [CODE_CLIENTS-1:0]                                   code_req;
  logic           [CODE_CLIENTS-1:0]                                   code_gnt;
  code_rd_rsp_t   [CODE_CLIENTS-1:0]                                   code_rsp;
  code_host_req_t                                                      code_host_req;
  reg_rsp_t                                                            code_host_rsp;

  // Channel control
  reg_req_t                                                            chan_reg_req;
  reg_rsp_t                                                            chan_reg_rsp;
  logic                                                                upd_valid;
  loop_upd_t                                                           upd;
  logic                                                                ext_cmd_valid;
  logic                                                                ext_cmd_ready;
  cmd_t                                                                ext_cmd;
  cmd_rsp_t                                                            ext_cmd_rsp;
  logic                                                                ring_cmd_valid;
  logic                                                                ring_cmd_ready;
  cmd_t                                                                ring_cmd;
  cmd_rsp_t                                                            ring_cmd_rsp;
  logic                                                                handoff_ready;
  cmd_rsp_t                                                            handoff_rsp;
  logic                                                                evt_overrun;
  logic                                                                evt_cfg_error;
  logic                                                                evt_cmd_reject;
  logic                                                                evt_frozen_write;

  // Rings
  ring_cfg_t      [             3:0]                                   ring_cfg;
  logic           [             3:0]                                   ring_clear;
  ring_status_t   [             3:0]                                   ring_status;
  logic           [             3:0]                                   ring_full;
  logic           [             3:0][             1:0]                 ring_resp;
  logic           [             2:0]                                   evt_ring_thresh;
  logic           [             3:0]                                   ring_stop;
  logic                                                                cmd_ring_idle;
  logic           [  MEAS_BEATS-1:0][  AXI_DATA_W-1:0]                 meas_rec;
  logic           [   ACQ_BEATS-1:0][  AXI_DATA_W-1:0]                 acq_rec;
  logic                                                                meas_ready;
  logic                                                                meas_valid;
  logic                                                                meas_drop;

  // Measurements
  logic                                                                meas_open_now;
  logic                                                                meas_open_slot;
  logic           [   MEAS_OPEN-1:0]                                   meas_open;
  logic           [   MEAS_OPEN-1:0][   SMP_IDX_W-1:0]                 meas_open_index;
  logic           [   MEAS_OPEN-1:0]                                   member_valid;
  logic           [   MEAS_OPEN-1:0][MEAS_COUNT_W-1:0]                 member_count;
  logic           [ NUM_ENGINES-1:0]                                   chan_token_valid;
  meas_token_t    [ NUM_ENGINES-1:0]                                   chan_token;
  logic           [ NUM_ENGINES-1:0]                                   chan_token_room;
  logic           [NUM_CHANNELS-1:0]                                   chan_start;
  logic                                                                token_valid;
  meas_token_t                                                         token;
  logic           [ MEAS_FREE_W-1:0]                                   meas_free;
  logic                                                                acq_ready;
  logic                                                                acq_valid;

  // Acquisition engine
  reg_req_t                                                            acq_reg_req;
  reg_rsp_t                                                            acq_reg_rsp;
  reg_req_t                                                            arr_reg_req;
  reg_rsp_t                                                            arr_reg_rsp;
  logic                                                                irq_array_down;
  logic                                                                irq_array_limit;
  logic           [   NUM_PORTS-1:0]                                   arr_commit;
  logic           [   NUM_PORTS-1:0][   SMP_IDX_W-1:0]                 arr_commit_index;
  logic                                                                acq_smp_valid;
  logic           [      PORT_W-1:0]                                   acq_smp_port;
  smp_t                                                                acq_smp;
  logic           [   SMP_IDX_W-1:0]                                   acq_smp_index;
  logic                                                                handoff_valid;
  cmd_t                                                                handoff_cmd;
  logic                                                                evt_acq_done;
  logic                                                                evt_reacq;

  // Reacquisition requests of the lock supervisor. They name only a channel,
  // so the acquisition engine's queue, which needs the channel's port and
  // code, does not take them yet and the host serves them.
  logic                                                                lock_reacq_valid;
  logic           [        CH_W-1:0]                                   lock_reacq_ch;
  acq_reacq_t                                                          lock_reacq;

  // Front end
  grd_frontend #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_frontend (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_smp_clk         (i_smp_clk),
      .i_smp_rst_n       (i_smp_rst_n),
      .i_smp_i           (i_smp_i),
      .i_smp_q           (i_smp_q),
      .i_time_mark       (i_time_mark),
      .i_port_cfg        (port_cfg),
      .i_tb_cfg          (tb_cfg),
      .o_port_status     (port_status),
      .o_hist            (hist),
      .o_tb_status       (tb_status),
      .o_pps             (o_pps),
      .o_wr_index        (wr_index),
      .o_port_up         (port_up),
      .o_port_down       (port_down),
      .o_tic             (tic),
      .o_tic_index       (tic_index),
      .o_evt_overflow    (evt_overflow),
      .o_evt_mark        (evt_mark),
      .o_slot            (slot),
      .i_sbuf_req        (sbuf_req),
      .o_sbuf_rsp        (sbuf_rsp),
      .o_acq_smp_valid   (acq_smp_valid),
      .o_acq_smp_port    (acq_smp_port),
      .o_acq_smp         (acq_smp),
      .o_acq_smp_index   (acq_smp_index),
      .i_arr_reg_req     (arr_reg_req),
      .o_arr_reg_rsp     (arr_reg_rsp),
      .o_arr_commit      (arr_commit),
      .o_arr_commit_index(arr_commit_index),
      .o_irq_array_down  (irq_array_down),
      .o_irq_array_limit (irq_array_limit)
  );

  // Beam commits for the engines' dump flag, padded to every port number
  logic [MAX_PORTS-1:0]                beam_commit;
  logic [MAX_PORTS-1:0][SMP_IDX_W-1:0] beam_commit_index;

  always_comb begin
    beam_commit                      = '0;
    beam_commit_index                = '0;
    beam_commit[NUM_PORTS-1:0]       = arr_commit;
    beam_commit_index[NUM_PORTS-1:0] = arr_commit_index;
  end

  // Correlator engines
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    grd_engine #(
        .ENGINE     (e),
        .NUM_ENGINES(NUM_ENGINES)
    ) u_engine (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_slot             (slot),
        .i_pass_valid       (pass_valid[e]),
        .o_pass_ready       (pass_ready[e]),
        .i_pass             (pass[e]),
        .o_done_valid       (done_valid[e]),
        .o_done             (done[e]),
        .o_sbuf_req         (sbuf_req[e]),
        .i_sbuf_rsp         (sbuf_rsp[e]),
        .o_code_req         (code_req[e]),
        .i_code_gnt         (code_gnt[e]),
        .i_code_rsp         (code_rsp[e]),
        .o_dump_valid       (dump_valid[e]),
        .i_dump_ready       (dump_ready[e]),
        .o_dump             (dump[e]),
        .i_beam_commit      (beam_commit),
        .i_beam_commit_index(beam_commit_index),
        .o_stall_count      (stall_count[e])
    );
  end

  // Acquisition engine
  grd_acq #(
      .NUM_PORTS (NUM_PORTS),
      .FFT_POINTS(FFT_POINTS)
  ) u_acq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reg_req      (acq_reg_req),
      .o_reg_rsp      (acq_reg_rsp),
      .i_smp_valid    (acq_smp_valid),
      .i_smp_port     (acq_smp_port),
      .i_smp          (acq_smp),
      .i_smp_index    (acq_smp_index),
      .i_wr_index     (wr_index),
      .i_port_up      (port_up),
      .i_port_down    (port_down),
      .o_code_req     (code_req[ACQ_CLIENT]),
      .i_code_gnt     (code_gnt[ACQ_CLIENT]),
      .i_code_rsp     (code_rsp[ACQ_CLIENT]),
      .i_reacq_valid  (lock_reacq_valid),
      .i_reacq        (lock_reacq),
      .o_handoff_valid(handoff_valid),
      .i_handoff_ready(handoff_ready),
      .o_handoff_cmd  (handoff_cmd),
      .i_handoff_rsp  (handoff_rsp),
      .o_rec_valid    (acq_valid),
      .i_rec_ready    (acq_ready),
      .o_rec          (acq_rec),
      .o_evt_done     (evt_acq_done),
      .o_evt_reacq    (evt_reacq)
  );

  // Code RAM
  grd_code_ram #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_code_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (code_req),
      .o_gnt     (code_gnt),
      .o_rsp     (code_rsp),
      .i_host_req(code_host_req),
      .o_host_rsp(code_host_rsp)
  );

  // Channel control
  grd_chan #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) u_chan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reg_req         (chan_reg_req),
      .o_reg_rsp         (chan_reg_rsp),
      .i_wr_index        (wr_index),
      .i_port_up         (port_up),
      .i_port_down       (port_down),
      .i_tic             (tic),
      .i_tic_index       (tic_index),
      .i_time            (tb_status.now),
      .o_pass_valid      (pass_valid),
      .i_pass_ready      (pass_ready),
      .o_pass            (pass),
      .i_done_valid      (done_valid),
      .i_done            (done),
      .i_upd_valid       (upd_valid),
      .i_upd             (upd),
      .i_ext_cmd_valid   (ext_cmd_valid),
      .o_ext_cmd_ready   (ext_cmd_ready),
      .i_ext_cmd         (ext_cmd),
      .o_ext_cmd_rsp     (ext_cmd_rsp),
      .i_meas_open       (meas_open_now),
      .i_meas_open_slot  (meas_open_slot),
      .i_meas_open_index (tic_index),
      .o_member_valid    (member_valid),
      .o_member_count    (member_count),
      .o_token_valid     (chan_token_valid),
      .o_token           (chan_token),
      .i_token_room      (chan_token_room),
      .o_start           (chan_start),
      .o_evt_overrun     (evt_overrun),
      .o_evt_cfg_error   (evt_cfg_error),
      .o_evt_cmd_reject  (evt_cmd_reject),
      .o_evt_frozen_write(evt_frozen_write)
  );

  // Command sources of the external port: the acquisition hand-off ahead of
  // the command ring
  grd_cmd_src u_cmd_src (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_handoff_valid(handoff_valid),
      .o_handoff_ready(handoff_ready),
      .i_handoff_cmd  (handoff_cmd),
      .o_handoff_rsp  (handoff_rsp),
      .i_ring_valid   (ring_cmd_valid),
      .o_ring_ready   (ring_cmd_ready),
      .i_ring_cmd     (ring_cmd),
      .o_ring_rsp     (ring_cmd_rsp),
      .o_cmd_valid    (ext_cmd_valid),
      .i_cmd_ready    (ext_cmd_ready),
      .o_cmd          (ext_cmd),
      .i_cmd_rsp      (ext_cmd_rsp)
  );

  // Loop engine
  logic      rec_valid;
  logic      rec_ready;
  dump_rec_t rec;
  logic      rec_drop;
  logic      loop_done_valid;
  dump_rec_t loop_done_rec;
  reg_req_t  loop_reg_req;
  reg_rsp_t  loop_reg_rsp;

  grd_loop #(
      .NUM_ENGINES (NUM_ENGINES),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_loop (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dump_valid (dump_valid),
      .o_dump_ready (dump_ready),
      .i_dump       (dump),
      .o_upd_valid  (upd_valid),
      .o_upd        (upd),
      .o_reacq_valid(lock_reacq_valid),
      .o_reacq_ch   (lock_reacq_ch),
      .o_reacq      (lock_reacq),
      .o_rec_valid  (rec_valid),
      .i_rec_ready  (rec_ready),
      .o_rec        (rec),
      .o_rec_drop   (rec_drop),
      .o_done_valid (loop_done_valid),
      .o_done_rec   (loop_done_rec),
      .i_reg_req    (loop_reg_req),
      .o_reg_rsp    (loop_reg_rsp)
  );

  // Host registers and interrupts
  grd_host #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES),
      .FFT_POINTS  (FFT_POINTS)
  ) u_host (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_s_awvalid       (i_s_awvalid),
      .o_s_awready       (o_s_awready),
      .i_s_awaddr        (i_s_awaddr),
      .i_s_awprot        (i_s_awprot),
      .i_s_wvalid        (i_s_wvalid),
      .o_s_wready        (o_s_wready),
      .i_s_wdata         (i_s_wdata),
      .i_s_wstrb         (i_s_wstrb),
      .o_s_bvalid        (o_s_bvalid),
      .i_s_bready        (i_s_bready),
      .o_s_bresp         (o_s_bresp),
      .i_s_arvalid       (i_s_arvalid),
      .o_s_arready       (o_s_arready),
      .i_s_araddr        (i_s_araddr),
      .i_s_arprot        (i_s_arprot),
      .o_s_rvalid        (o_s_rvalid),
      .i_s_rready        (i_s_rready),
      .o_s_rdata         (o_s_rdata),
      .o_s_rresp         (o_s_rresp),
      .o_port_cfg        (port_cfg),
      .i_port_status     (port_status),
      .i_hist            (hist),
      .o_tb_cfg          (tb_cfg),
      .i_tb_status       (tb_status),
      .i_port_down       (port_down),
      .i_evt_overflow    (evt_overflow),
      .i_evt_mark        (evt_mark),
      .i_tic             (tic),
      .o_chan_req        (chan_reg_req),
      .i_chan_rsp        (chan_reg_rsp),
      .o_code_req        (code_host_req),
      .i_code_rsp        (code_host_rsp),
      .o_loop_req        (loop_reg_req),
      .i_loop_rsp        (loop_reg_rsp),
      .o_acq_req         (acq_reg_req),
      .i_acq_rsp         (acq_reg_rsp),
      .o_arr_req         (arr_reg_req),
      .i_arr_rsp         (arr_reg_rsp),
      .o_ring_cfg        (ring_cfg),
      .o_ring_clear      (ring_clear),
      .i_ring_status     (ring_status),
      .i_ring_full       (ring_full),
      .i_ring_resp       (ring_resp),
      .i_evt_ring_thresh (evt_ring_thresh),
      .i_ring_stop       (ring_stop),
      .i_cmd_idle        (cmd_ring_idle),
      .i_stall_count     (stall_count),
      .i_evt_overrun     (evt_overrun),
      .i_evt_cfg_error   (evt_cfg_error),
      .i_evt_cmd_reject  (evt_cmd_reject),
      .i_evt_frozen_write(evt_frozen_write),
      .i_evt_acq_done    (evt_acq_done),
      .i_evt_reacq       (evt_reacq || lock_reacq_valid),
      .i_irq_array_down  (irq_array_down),
      .i_irq_array_limit (irq_array_limit),
      .o_irq             (o_irq)
  );

  // Tic measurements. The loop fields are taken from the dump records as the
  // loop engine forms them, so a record that the dump ring drops or has not
  // written yet still counts.
  grd_meas_merge #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) u_meas_merge (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_token_valid(chan_token_valid),
      .i_token      (chan_token),
      .o_token_room (chan_token_room),
      .i_open_index (meas_open_index),
      .i_rec_valid  (loop_done_valid),
      .i_rec        (loop_done_rec),
      .i_start      (chan_start),
      .o_token_valid(token_valid),
      .o_token      (token),
      .i_free       (meas_free)
  );

  grd_meas #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_meas (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tic         (tic),
      .i_tic_index   (tic_index),
      .i_tic_count   (tb_status.tic_count),
      .i_time        (tb_status.now),
      .i_ring_enable (ring_cfg[RING_MEAS].enable),
      .i_ring_full   (ring_full[RING_MEAS]),
      .o_open_now    (meas_open_now),
      .o_open_slot   (meas_open_slot),
      .o_open        (meas_open),
      .o_open_index  (meas_open_index),
      .i_member_valid(member_valid),
      .i_member_count(member_count),
      .i_token_valid (token_valid),
      .i_token       (token),
      .o_rec_valid   (meas_valid),
      .i_rec_ready   (meas_ready),
      .o_rec         (meas_rec),
      .o_rec_drop    (meas_drop),
      .o_free        (meas_free)
  );

  // DMA
  grd_dma u_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dump_valid (rec_valid),
      .o_dump_ready (rec_ready),
      .i_dump       (rec),
      .i_dump_drop  (rec_drop),
      .i_meas_valid (meas_valid),
      .o_meas_ready (meas_ready),
      .i_meas       (meas_rec),
      .i_meas_drop  (meas_drop),
      .i_acq_valid  (acq_valid),
      .o_acq_ready  (acq_ready),
      .i_acq        (acq_rec),
      .i_ring_cfg   (ring_cfg),
      .i_ring_clear (ring_clear),
      .o_ring_status(ring_status),
      .o_ring_full  (ring_full),
      .o_ring_resp  (ring_resp),
      .o_evt_thresh (evt_ring_thresh),
      .o_ring_stop  (ring_stop),
      .o_cmd_idle   (cmd_ring_idle),
      .o_cmd_valid  (ring_cmd_valid),
      .i_cmd_ready  (ring_cmd_ready),
      .o_cmd        (ring_cmd),
      .i_cmd_rsp    (ring_cmd_rsp),
      .o_m_awvalid  (o_m_awvalid),
      .i_m_awready  (i_m_awready),
      .o_m_awid     (o_m_awid),
      .o_m_awaddr   (o_m_awaddr),
      .o_m_awlen    (o_m_awlen),
      .o_m_awsize   (o_m_awsize),
      .o_m_awburst  (o_m_awburst),
      .o_m_awcache  (o_m_awcache),
      .o_m_awprot   (o_m_awprot),
      .o_m_wvalid   (o_m_wvalid),
      .i_m_wready   (i_m_wready),
      .o_m_wdata    (o_m_wdata),
      .o_m_wstrb    (o_m_wstrb),
      .o_m_wlast    (o_m_wlast),
      .i_m_bvalid   (i_m_bvalid),
      .o_m_bready   (o_m_bready),
      .i_m_bid      (i_m_bid),
      .i_m_bresp    (i_m_bresp),
      .o_m_arvalid  (o_m_arvalid),
      .i_m_arready  (i_m_arready),
      .o_m_arid     (o_m_arid),
      .o_m_araddr   (o_m_araddr),
      .o_m_arlen    (o_m_arlen),
      .o_m_arsize   (o_m_arsize),
      .o_m_arburst  (o_m_arburst),
      .o_m_arcache  (o_m_arcache),
      .o_m_arprot   (o_m_arprot),
      .i_m_rvalid   (i_m_rvalid),
      .o_m_rready   (o_m_rready),
      .i_m_rid      (i_m_rid),
      .i_m_rdata    (i_m_rdata),
      .i_m_rresp    (i_m_rresp),
      .i_m_rlast    (i_m_rlast)
  );

  // Outputs that nothing reads yet
  logic unused_outputs;
  assign unused_outputs = ^{meas_open, lock_reacq_ch};

  // Write channel refusals while a dump record waits, counted from the last
  // cycle in which the loop engine's record FIFO was empty. Only the record
  // check below reads them.
  localparam int HOLD_LIMIT = 400;
  localparam int HOLD_W = $clog2(HOLD_LIMIT + 2);
  localparam logic [HOLD_W-1:0] HOLD_MAX = '1;

  logic              write_refused;
  logic [HOLD_W-1:0] dump_hold_r;

  assign write_refused = (o_m_awvalid && !i_m_awready) || (o_m_wvalid && !i_m_wready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !rec_valid) begin
      dump_hold_r <= '0;
    end else if (write_refused && dump_hold_r != HOLD_MAX) begin
      dump_hold_r <= dump_hold_r + 1'b1;
    end
  end

  // Dump path and reset checks
  // verilog_format: off
  a_one_dump_taken: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(dump_valid & dump_ready))
    else $error("%m: two dumps taken in one cycle");
  a_dump_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_drop |-> 32'(dump_hold_r) > HOLD_LIMIT)
    else $error("%m: dump record dropped with the write channel held %0d cycles at most",
                HOLD_LIMIT);
  a_quiet_in_reset: assert property (@(posedge i_clk)
      !i_rst_n |-> !o_s_awready && !o_s_wready && !o_s_arready && !o_m_awvalid && !o_m_wvalid
        && !o_m_arvalid)
    else $error("%m: a handshake signal active during core reset");
  // verilog_format: on

endmodule
