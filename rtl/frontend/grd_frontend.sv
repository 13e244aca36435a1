// Front end: sample ingest, sample buffer and time base
module grd_frontend
  import grd_pkg::*;
#(
    parameter int NUM_PORTS   = LARGE_PORTS,
    parameter int NUM_ENGINES = LARGE_ENGINES
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic         [  NUM_PORTS-1:0]                                i_smp_clk,
    input  logic         [  NUM_PORTS-1:0]                                i_smp_rst_n,
    input  logic         [  NUM_PORTS-1:0][    RAW_W-1:0]                 i_smp_i,
    input  logic         [  NUM_PORTS-1:0][    RAW_W-1:0]                 i_smp_q,
    input  logic                                                          i_time_mark,
    input  port_cfg_t    [  NUM_PORTS-1:0]                                i_port_cfg,
    input  tb_cfg_t                                                       i_tb_cfg,
    output port_status_t [  NUM_PORTS-1:0]                                o_port_status,
    output logic         [  NUM_PORTS-1:0][HIST_BINS-1:0][HIST_CNT_W-1:0] o_hist,
    output tb_status_t                                                    o_tb_status,
    output logic                                                          o_pps,
    output logic         [  NUM_PORTS-1:0][SMP_IDX_W-1:0]                 o_wr_index,
    output logic         [  NUM_PORTS-1:0]                                o_port_up,
    output logic         [  NUM_PORTS-1:0]                                o_port_down,
    output logic                                                          o_tic,
    output logic         [  SMP_IDX_W-1:0]                                o_tic_index,
    output logic         [  NUM_PORTS-1:0]                                o_evt_overflow,
    output logic                                                          o_evt_mark,
    output logic         [      ENG_W-1:0]                                o_slot,
    input  sbuf_rd_req_t [NUM_ENGINES-1:0]                                i_sbuf_req,
    output sbuf_rd_rsp_t [NUM_ENGINES-1:0]                                o_sbuf_rsp,
    output logic                                                          o_acq_smp_valid,
    output logic         [     PORT_W-1:0]                                o_acq_smp_port,
    output smp_t                                                          o_acq_smp,
    output logic         [  SMP_IDX_W-1:0]                                o_acq_smp_index,
    input  reg_req_t                                                      i_arr_reg_req,
    output reg_rsp_t                                                      o_arr_reg_rsp,
    output logic         [  NUM_PORTS-1:0]                                o_arr_commit,
    output logic         [  NUM_PORTS-1:0][SMP_IDX_W-1:0]                 o_arr_commit_index,
    output logic                                                          o_irq_array_down,
    output logic                                                          o_irq_array_limit
);

  logic [    ENG_W-1:0] slot_r;
  logic                 wr_valid;
  logic [   PORT_W-1:0] wr_port;
  smp_t                 wr_smp;
  logic                 wr_mark;
  logic                 wr_realign;
  logic                 wr_up;
  logic                 wr_array;
  logic [SMP_IDX_W-1:0] wr_index;
  logic                 arr_time_valid;
  logic [SMP_IDX_W-1:0] arr_time;
  logic [   PORT_W-1:0] arr_count_element;
  logic                 arr_count_live;
  logic [SMP_IDX_W-1:0] time_now;
  logic [SMP_IDX_W-1:0] time_next;
  logic                 mark_valid;
  logic [   PORT_W-1:0] mark_port;
  logic [SMP_IDX_W-1:0] mark_index;
  logic                 arr_active;
  logic [NUM_PORTS-1:0] check_en;
  logic [NUM_PORTS-1:0] drift;

  // Round-robin slot, shared by the ingest ports and the engine reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + ENG_W'(1);
    end
  end

  assign o_slot = slot_r;

  grd_ingest #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ingest (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_smp_clk          (i_smp_clk),
      .i_smp_rst_n        (i_smp_rst_n),
      .i_smp_i            (i_smp_i),
      .i_smp_q            (i_smp_q),
      .i_time_mark        (i_time_mark),
      .i_port_cfg         (i_port_cfg),
      .i_slot             (slot_r),
      .i_port_up          (o_port_up),
      .i_ref_port         (i_tb_cfg.ref_port),
      .i_time             (time_now),
      .i_tic_next         (o_tb_status.tic_next),
      .o_wr_valid         (wr_valid),
      .o_wr_port          (wr_port),
      .o_wr_smp           (wr_smp),
      .o_wr_mark          (wr_mark),
      .o_wr_realign       (wr_realign),
      .o_wr_up            (wr_up),
      .o_wr_array         (wr_array),
      .o_wr_index         (wr_index),
      .o_port_down        (o_port_down),
      .i_drift            (drift),
      .o_arr_active       (arr_active),
      .o_evt_overflow     (o_evt_overflow),
      .o_status           (o_port_status),
      .o_hist             (o_hist),
      .o_arr_time_valid   (arr_time_valid),
      .o_arr_time         (arr_time),
      .o_arr_count_element(arr_count_element),
      .o_arr_count_live   (arr_count_live),
      .i_arr_reg_req      (i_arr_reg_req),
      .o_arr_reg_rsp      (o_arr_reg_rsp),
      .o_arr_commit       (o_arr_commit),
      .o_arr_commit_index (o_arr_commit_index),
      .o_irq_array_down   (o_irq_array_down),
      .o_irq_array_limit  (o_irq_array_limit)
  );

  grd_sbuf #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_sbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot      (slot_r),
      .i_wr_valid  (wr_valid),
      .i_wr_port   (wr_port),
      .i_wr_smp    (wr_smp),
      .i_wr_mark   (wr_mark),
      .i_wr_realign(wr_realign),
      .i_wr_up     (wr_up),
      .i_wr_array  (wr_array),
      .i_wr_index  (wr_index),
      .i_port_down (o_port_down),
      .i_check_en  (check_en),
      .i_time      (time_now),
      .i_time_next (time_next),
      .o_wr_index  (o_wr_index),
      .o_port_up   (o_port_up),
      .o_drift     (drift),
      .o_mark_valid(mark_valid),
      .o_mark_port (mark_port),
      .o_mark_index(mark_index),
      .i_req       (i_sbuf_req),
      .o_rsp       (o_sbuf_rsp)
  );

  // Drift check on every port but the one the time base follows, with array
  // mode off
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    assign check_en[p] = !arr_active && o_tb_status.active_ref != PORT_W'(p);
  end

  grd_timebase #(
      .NUM_PORTS(NUM_PORTS)
  ) u_timebase (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_tb_cfg),
      .i_wr_index   (o_wr_index),
      .i_port_up    (o_port_up),
      .i_mark_valid (mark_valid),
      .i_mark_port  (mark_port),
      .i_mark_index (mark_index),
      .i_arr_valid  (arr_time_valid),
      .i_arr_time   (arr_time),
      .i_arr_element(arr_count_element),
      .i_arr_live   (arr_count_live),
      .o_time       (time_now),
      .o_time_next  (time_next),
      .o_status     (o_tb_status),
      .o_pps        (o_pps),
      .o_tic        (o_tic),
      .o_tic_index  (o_tic_index),
      .o_evt_mark   (o_evt_mark)
  );

  // Samples as they are written, with their index, for the acquisition engine
  assign o_acq_smp_valid = wr_valid;
  assign o_acq_smp_port = wr_port;
  assign o_acq_smp = wr_smp;
  assign o_acq_smp_index = wr_array ? wr_index : wr_realign ? time_now
      : o_wr_index[32'(wr_port) < NUM_PORTS ? wr_port : '0];

  // Parameter checks
  if (NUM_PORTS < 1 || NUM_PORTS > MAX_PORTS) begin : g_bad_ports
    $error("grd_frontend: NUM_PORTS must be 1 to %0d", MAX_PORTS);
  end
  if (NUM_ENGINES < 1 || NUM_ENGINES > TDM_SLOTS) begin : g_bad_engines
    $error("grd_frontend: NUM_ENGINES must be 1 to %0d", TDM_SLOTS);
  end

endmodule
