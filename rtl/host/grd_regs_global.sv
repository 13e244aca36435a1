// Global, interrupt and time base registers
module grd_regs_global
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int NUM_CHANNELS = LARGE_CHANNELS,
    parameter int NUM_ENGINES = LARGE_ENGINES,
    parameter int FFT_POINTS = LARGE_FFT_POINTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access, with the selects of the two pages
    input  logic                   i_wr,
    input  logic                   i_rd,
    input  logic                   i_global_sel,
    input  logic                   i_time_sel,
    input  logic [            5:0] i_word,
    input  logic [AXIL_DATA_W-1:0] i_wdata,
    output logic [AXIL_DATA_W-1:0] o_rdata,
    output logic                   o_refuse,

    // Time base
    output tb_cfg_t    o_tb_cfg,
    input  tb_status_t i_tb_status,

    // Engines
    input logic [NUM_ENGINES-1:0][31:0] i_stall_count,

    // Interrupt registers
    input  logic [IRQ_W-1:0] i_irq_status,
    input  logic [IRQ_W-1:0] i_irq_enable,
    output logic             o_irq_clear_valid,
    output logic [IRQ_W-1:0] o_irq_clear,
    output logic             o_irq_enable_valid,
    output logic [IRQ_W-1:0] o_irq_enable
);

  localparam logic [31:0] BLOCK_ID = 32'h4752_4430;
  localparam logic [31:0] BUILD_WORD = {
    12'd0, 4'($clog2(FFT_POINTS)), 4'(NUM_ENGINES), 8'(NUM_CHANNELS), 4'(NUM_PORTS)
  };
  localparam logic [21:0] TIC_PERIOD_RESET = 22'(TIC_MIN);
  localparam logic [23:0] PPS_WIDTH_RESET = 24'(TIC_MAX);

  // Global words, byte address bits [7:2]
  localparam logic [5:0] G_ID = 6'h00;
  localparam logic [5:0] G_BUILD = 6'h01;
  localparam logic [5:0] G_SCRATCH = 6'h03;
  localparam logic [5:0] G_IRQ_STATUS = 6'h04;
  localparam logic [5:0] G_IRQ_ENABLE = 6'h05;
  localparam logic [5:0] G_STALLS = 6'h08;

  // Time base words, byte address bits [7:2]
  localparam logic [5:0] T_NOW_LO = 6'h00;
  localparam logic [5:0] T_NOW_HI = 6'h01;
  localparam logic [5:0] T_CTRL = 6'h02;
  localparam logic [5:0] T_STATUS = 6'h03;
  localparam logic [5:0] T_TIC_PERIOD = 6'h04;
  localparam logic [5:0] T_TIC_NEXT_LO = 6'h05;
  localparam logic [5:0] T_TIC_NEXT_HI = 6'h06;
  localparam logic [5:0] T_TIC_COUNT = 6'h07;
  localparam logic [5:0] T_PPS_NEXT_LO = 6'h08;
  localparam logic [5:0] T_PPS_NEXT_HI = 6'h09;
  localparam logic [5:0] T_PPS_WIDTH = 6'h0A;
  localparam logic [5:0] T_MARK_LO = 6'h0C;
  localparam logic [5:0] T_MARK_HI = 6'h0D;
  localparam logic [5:0] T_MARK_COUNT = 6'h0E;

  logic [5:0] word;
  assign word = i_word;

  // Register state
  logic [AXIL_DATA_W-1:0] scratch_r;
  logic [     PORT_W-1:0] ref_port_r;
  logic                   tic_en_r;
  logic                   pps_en_r;
  logic [           21:0] tic_period_r;
  logic [           31:0] tic_next_lo_r;
  logic                   tic_next_wr_r;
  logic [  SMP_IDX_W-1:0] tic_next_r;
  logic [           31:0] pps_next_lo_r;
  logic                   pps_next_wr_r;
  logic [  SMP_IDX_W-1:0] pps_next_r;
  logic [           23:0] pps_width_r;
  logic [           31:0] now_hi_r;
  logic [           31:0] mark_hi_r;

  // Tic period check
  logic                   tic_period_ok;

  assign tic_period_ok = i_wdata >= 32'(TIC_MIN) && i_wdata <= 32'(TIC_MAX)
      && i_wdata[1:0] == 2'b00;
  assign o_refuse = i_time_sel && word == T_TIC_PERIOD && !tic_period_ok;

  // Global and interrupt registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
    end else if (i_wr && i_global_sel && word == G_SCRATCH) begin
      scratch_r <= i_wdata;
    end
  end

  assign o_irq_clear_valid  = i_wr && i_global_sel && word == G_IRQ_STATUS;
  assign o_irq_clear        = i_wdata[IRQ_W-1:0];
  assign o_irq_enable_valid = i_wr && i_global_sel && word == G_IRQ_ENABLE;
  assign o_irq_enable       = i_wdata[IRQ_W-1:0];

  // Time base settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_port_r    <= '0;
      tic_en_r      <= 1'b0;
      pps_en_r      <= 1'b0;
      tic_period_r  <= TIC_PERIOD_RESET;
      tic_next_lo_r <= 32'(TIC_MIN);
      tic_next_wr_r <= 1'b0;
      tic_next_r    <= SMP_IDX_W'(TIC_MIN);
      pps_next_lo_r <= '0;
      pps_next_wr_r <= 1'b0;
      pps_next_r    <= '0;
      pps_width_r   <= PPS_WIDTH_RESET;
      now_hi_r      <= '0;
      mark_hi_r     <= '0;
    end else begin
      tic_next_wr_r <= 1'b0;
      pps_next_wr_r <= 1'b0;
      if (i_wr && i_time_sel) begin
        case (word)
          T_CTRL: begin
            ref_port_r <= i_wdata[1:0];
            tic_en_r   <= i_wdata[4];
            pps_en_r   <= i_wdata[5];
          end
          T_TIC_PERIOD: begin
            if (tic_period_ok) begin
              tic_period_r <= i_wdata[21:0];
            end
          end
          T_TIC_NEXT_LO: tic_next_lo_r <= i_wdata;
          T_TIC_NEXT_HI: begin
            tic_next_wr_r <= 1'b1;
            tic_next_r    <= {i_wdata, tic_next_lo_r} & ~SMP_IDX_W'(3);
          end
          T_PPS_NEXT_LO: pps_next_lo_r <= i_wdata;
          T_PPS_NEXT_HI: begin
            pps_next_wr_r <= 1'b1;
            pps_next_r    <= {i_wdata, pps_next_lo_r};
          end
          T_PPS_WIDTH: pps_width_r <= i_wdata[23:0];
          default: ;
        endcase
      end

      // Reads of the low words latch the high words
      if (i_rd && i_time_sel && word == T_NOW_LO) begin
        now_hi_r <= i_tb_status.now[63:32];
      end
      if (i_rd && i_time_sel && word == T_MARK_LO) begin
        mark_hi_r <= i_tb_status.mark_index[63:32];
      end
    end
  end

  assign o_tb_cfg.ref_port    = ref_port_r;
  assign o_tb_cfg.tic_en      = tic_en_r;
  assign o_tb_cfg.tic_period  = tic_period_r;
  assign o_tb_cfg.tic_next_wr = tic_next_wr_r;
  assign o_tb_cfg.tic_next    = tic_next_r;
  assign o_tb_cfg.pps_en      = pps_en_r;
  assign o_tb_cfg.pps_next_wr = pps_next_wr_r;
  assign o_tb_cfg.pps_next    = pps_next_r;
  assign o_tb_cfg.pps_width   = pps_width_r;

  // Read data
  always_comb begin
    o_rdata = '0;
    if (i_global_sel) begin
      case (word)
        G_ID: o_rdata = BLOCK_ID;
        G_BUILD: o_rdata = BUILD_WORD;
        G_SCRATCH: o_rdata = scratch_r;
        G_IRQ_STATUS: o_rdata = 32'(i_irq_status);
        G_IRQ_ENABLE: o_rdata = 32'(i_irq_enable);
        default: begin
          for (int e = 0; e < NUM_ENGINES; e++) begin
            if (word == G_STALLS + 6'(e)) begin
              o_rdata = i_stall_count[e];
            end
          end
        end
      endcase
    end else begin
      case (word)
        T_NOW_LO: o_rdata = i_tb_status.now[31:0];
        T_NOW_HI: o_rdata = now_hi_r;
        T_CTRL: begin
          o_rdata[1:0] = ref_port_r;
          o_rdata[4]   = tic_en_r;
          o_rdata[5]   = pps_en_r;
        end
        T_STATUS: begin
          o_rdata[1:0] = i_tb_status.active_ref;
          o_rdata[2]   = i_tb_status.live;
        end
        T_TIC_PERIOD: o_rdata = 32'(tic_period_r);
        T_TIC_NEXT_LO: o_rdata = i_tb_status.tic_next[31:0];
        T_TIC_NEXT_HI: o_rdata = i_tb_status.tic_next[63:32];
        T_TIC_COUNT: o_rdata = i_tb_status.tic_count;
        T_PPS_NEXT_LO: o_rdata = i_tb_status.pps_next[31:0];
        T_PPS_NEXT_HI: o_rdata = i_tb_status.pps_next[63:32];
        T_PPS_WIDTH: o_rdata = 32'(pps_width_r);
        T_MARK_LO: o_rdata = i_tb_status.mark_index[31:0];
        T_MARK_HI: o_rdata = mark_hi_r;
        T_MARK_COUNT: o_rdata = i_tb_status.mark_count;
        default: ;
      endcase
    end
  end

  // Page checks
  // verilog_format: off
  a_one_page: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_global_sel && i_time_sel))
    else $error("%m: global and time base pages selected at once");
  a_period_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr && o_refuse |=> $stable(tic_period_r))
    else $error("%m: a refused TIC_PERIOD write changed the period");
  // verilog_format: on

endmodule
