// Arm target taken from the time base's TIC_NEXT around a tic whose advance carries into the
// upper half
module tb_array_tic;
  import grd_pkg::*;
  import grd_array_pkg::*;

  localparam int P = 4;
  localparam longint unsigned TIC_PERIOD = 32736;
  localparam longint unsigned FIRST_TIC = (64'd1 << 32) - 16;
  localparam longint unsigned START_INDEX = (64'd1 << 32) - 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  tb_cfg_t                                   cfg;
  logic       [        P-1:0][SMP_IDX_W-1:0] wr_index;
  logic       [        P-1:0]                port_up;
  logic       [SMP_IDX_W-1:0]                time_now;
  logic       [SMP_IDX_W-1:0]                time_next;
  tb_status_t                                status;
  logic                                      pps;
  logic                                      tic;
  logic       [SMP_IDX_W-1:0]                tic_index;
  logic                                      evt_mark;

  reg_req_t                                  reg_req;
  reg_rsp_t                                  reg_rsp;
  logic       [        P-1:0]                armed;
  logic       [        P-1:0][SMP_IDX_W-1:0] target;

  grd_timebase #(
      .NUM_PORTS(P)
  ) u_timebase (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_wr_index   (wr_index),
      .i_port_up    (port_up),
      .i_mark_valid (1'b0),
      .i_mark_port  ('0),
      .i_mark_index ('0),
      .i_arr_valid  (1'b0),
      .i_arr_time   ('0),
      .i_arr_element('0),
      .i_arr_live   (1'b0),
      .o_time       (time_now),
      .o_time_next  (time_next),
      .o_status     (status),
      .o_pps        (pps),
      .o_tic        (tic),
      .o_tic_index  (tic_index),
      .o_evt_mark   (evt_mark)
  );

  grd_array_regs #(
      .NUM_PORTS(P)
  ) u_regs (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_reg_req       (reg_req),
      .o_reg_rsp       (reg_rsp),
      .o_en            (),
      .o_pwr_shift     (),
      .i_tic_next      (status.tic_next),
      .i_commit        ('0),
      .o_shadow_cfg    (),
      .o_shadow_weight (),
      .o_armed         (armed),
      .o_target        (target),
      .i_link          ('0),
      .i_sat           ('0),
      .i_limit         ('0),
      .i_gain          ('0),
      .i_changes       ('0),
      .i_snap_round    (1'b0),
      .i_snap_index    ('0),
      .i_snap_beam     (1'b0),
      .i_snap_beam_id  ('0),
      .i_snap_weight   ('0),
      .i_snap_gain     ('0),
      .i_snap_power    (1'b0),
      .i_snap_power_avg('0),
      .i_snap_power_exp('0),
      .o_cov_window    (),
      .o_cov_restart   (),
      .i_cov_re        ('0),
      .i_cov_im        ('0),
      .i_cov_seq       ('0),
      .o_irq_down      (),
      .o_irq_limit     ()
  );

  int errors = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 10_000) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  // TIC_NEXT as every reader sees it is the old or the new value, never a mix
  always @(posedge clk) begin
    if (rst_n && cfg.tic_en && status.tic_next != FIRST_TIC && status.tic_next != FIRST_TIC + TIC_PERIOD) begin
      $error("TIC_NEXT reads 0x%016h between 0x%016h and 0x%016h", status.tic_next, FIRST_TIC,
             FIRST_TIC + TIC_PERIOD);
      errors++;
    end
  end

  // One beam armed in the cycle that follows the tic, the next beam one cycle later, and so on
  initial begin
    cfg     = '0;
    reg_req = '0;
    port_up = '1;
    for (int p = 0; p < P; p++) wr_index[p] = START_INDEX;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    cfg.tic_period  = 22'(TIC_PERIOD);
    cfg.tic_next    = FIRST_TIC;
    cfg.tic_next_wr = 1'b1;
    @(negedge clk);
    cfg.tic_next_wr = 1'b0;
    cfg.tic_en      = 1'b1;
    repeat (6) @(negedge clk);

    fork
      forever begin
        @(negedge clk);
        for (int p = 0; p < P; p++) wr_index[p] = wr_index[p] + 1;
      end
      begin
        @(posedge clk iff u_timebase.tic_fire);
        for (int j = 0; j < P; j++) begin
          @(negedge clk);
          reg_req.valid = 1'b1;
          reg_req.write = 1'b1;
          reg_req.addr  = 12'('h018 >> 2);
          reg_req.wdata = 32'(1) << j;
        end
        @(negedge clk);
        reg_req = '0;
      end
    join_any
    repeat (4) @(negedge clk);

    for (int j = 0; j < P; j++) begin
      $display("beam %0d armed %0b, target 0x%016h", j, armed[j], target[j]);
      if (!armed[j] || (target[j] != FIRST_TIC && target[j] != FIRST_TIC + TIC_PERIOD)) begin
        $error(
            "beam %0d armed in cycle %0d after the tic has target 0x%016h, want 0x%016h or 0x%016h",
            j, j + 1, target[j], FIRST_TIC, FIRST_TIC + TIC_PERIOD);
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
