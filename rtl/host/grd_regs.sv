// Register file of the host slave
//
// One access at a time arrives from the slave and gets exactly one response.
// Registers held here answer in the next cycle. The command, commit and
// channel windows are forwarded to the channel controller, the loop profiles
// to the loop engine, the acquisition window to the acquisition engine and
// CODE_DATA to the code RAM, and their answers are
// passed back a cycle after they arrive.
// Ring settings use one convention for all four rings: the pointer that
// software owns travels as ring_cfg_t.rptr and the one the hardware owns comes
// back as ring_status_t.wptr, so for the command ring they are WPTR and RPTR.
module grd_regs
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int NUM_CHANNELS = LARGE_CHANNELS,
    parameter int NUM_ENGINES = LARGE_ENGINES,
    parameter int FFT_POINTS = LARGE_FFT_POINTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access from the slave
    input  logic                   i_req_valid,
    input  logic                   i_req_write,
    input  logic [AXIL_ADDR_W-1:0] i_req_addr,
    input  logic [AXIL_DATA_W-1:0] i_req_wdata,
    input  logic                   i_req_strb_full,
    output logic                   o_rsp_valid,
    output logic                   o_rsp_error,
    output logic [AXIL_DATA_W-1:0] o_rsp_rdata,

    // Front end
    output port_cfg_t    [NUM_PORTS-1:0]                                o_port_cfg,
    input  port_status_t [NUM_PORTS-1:0]                                i_port_status,
    input  logic         [NUM_PORTS-1:0][HIST_BINS-1:0][HIST_CNT_W-1:0] i_hist,
    output tb_cfg_t                                                     o_tb_cfg,
    input  tb_status_t                                                  i_tb_status,
    input  logic         [NUM_PORTS-1:0]                                i_set_overflow,
    input  logic         [NUM_PORTS-1:0]                                i_set_discontinuity,

    // Channel controller, code RAM and loop engine
    output reg_req_t       o_chan_req,
    input  reg_rsp_t       i_chan_rsp,
    output code_host_req_t o_code_req,
    input  reg_rsp_t       i_code_rsp,
    output reg_req_t       o_loop_req,
    input  reg_rsp_t       i_loop_rsp,
    output reg_req_t       o_acq_req,
    input  reg_rsp_t       i_acq_rsp,
    output reg_req_t       o_arr_req,
    input  reg_rsp_t       i_arr_rsp,

    // Rings
    output ring_cfg_t    [3:0]      o_ring_cfg,
    output logic         [3:0]      o_ring_clear,
    input  ring_status_t [3:0]      i_ring_status,
    input  logic         [3:0]      i_ring_full,
    input  logic         [3:0][1:0] i_ring_resp,
    input  logic         [3:0]      i_ring_stop,
    input  logic                    i_cmd_idle,
    output logic                    o_cmd_wptr_stop,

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
  localparam int RINGS = 4;
  localparam logic [4:0] RING_SIZE_LOG2_MIN = 5'd12;
  localparam logic [4:0] RING_SIZE_LOG2_MAX = 5'd24;
  localparam int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;

  // Register pages, byte address bits [15:8]
  localparam logic [7:0] PAGE_GLOBAL = 8'h00;
  localparam logic [7:0] PAGE_PORT = 8'h01;
  localparam logic [7:0] PAGE_HIST = 8'h02;
  localparam logic [7:0] PAGE_TB = 8'h03;
  localparam logic [7:0] PAGE_RING = 8'h04;
  localparam logic [7:0] PAGE_CODE = 8'h07;

  // Global words, byte address bits [7:2]
  localparam logic [5:0] G_ID = 6'h00;
  localparam logic [5:0] G_BUILD = 6'h01;
  localparam logic [5:0] G_SCRATCH = 6'h03;
  localparam logic [5:0] G_IRQ_STATUS = 6'h04;
  localparam logic [5:0] G_IRQ_ENABLE = 6'h05;
  localparam logic [5:0] G_STALLS = 6'h08;

  // Port words, byte address bits [5:2]
  localparam logic [3:0] P_CTRL = 4'h0;
  localparam logic [3:0] P_BLANK_THR = 4'h1;
  localparam logic [3:0] P_HIST_WINDOW = 4'h2;
  localparam logic [3:0] P_STATUS = 4'h3;
  localparam logic [3:0] P_DROP_COUNT = 4'h4;
  localparam logic [3:0] P_BLANK_COUNT = 4'h5;
  localparam logic [3:0] P_DC_EST = 4'h6;
  localparam logic [3:0] P_HIST_SEQ = 4'h7;
  localparam logic [3:0] P_DOWN_COUNT = 4'h8;
  localparam logic [3:0] P_NOTCH_CFG = 4'h9;
  localparam logic [3:0] P_NOTCH_FREQ = 4'hA;

  // Notch settings: reset values, radius limit and frequency range
  localparam logic [NOTCH_RADIUS_W-1:0] NOTCH_RADIUS_RESET = NOTCH_RADIUS_W'(6);
  localparam logic [NOTCH_RADIUS_W-1:0] NOTCH_RADIUS_MAX = NOTCH_RADIUS_W'(12);
  localparam logic [NOTCH_STEP_W-1:0] NOTCH_STEP_RESET = NOTCH_STEP_W'(18);
  localparam logic signed [31:0] NOTCH_FREQ_MAX = 32'sd7340032;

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

  // Ring words, byte address bits [4:2]
  localparam logic [2:0] R_CTRL = 3'h0;
  localparam logic [2:0] R_BASE = 3'h1;
  localparam logic [2:0] R_WPTR = 3'h2;
  localparam logic [2:0] R_RPTR = 3'h3;
  localparam logic [2:0] R_THRESH = 3'h4;
  localparam logic [2:0] R_STATUS = 3'h5;
  localparam logic [2:0] R_DROPS = 3'h6;

  // Code window words, byte address bits [7:2]
  localparam logic [5:0] C_ADDR = 6'h00;
  localparam logic [5:0] C_DATA = 6'h01;

  // Address fields
  logic [           7:0] page;
  logic [           5:0] word;
  logic [           1:0] port;
  logic [PORT_IDX_W-1:0] port_idx;
  logic [           3:0] port_word;
  logic [           1:0] ring;
  logic [           2:0] ring_word;
  logic                  port_exists;
  logic                  to_chan;
  logic                  to_code;
  logic                  to_loop;
  logic                  to_acq;
  logic                  to_arr;
  logic                  wr;
  logic                  rd;

  assign page = i_req_addr[15:8];
  assign word = i_req_addr[7:2];
  assign port = i_req_addr[7:6];
  assign port_word = i_req_addr[5:2];
  assign ring = i_req_addr[6:5];
  assign ring_word = i_req_addr[4:2];
  assign port_exists = int'(port) < NUM_PORTS;
  assign port_idx = port[PORT_IDX_W-1:0];

  assign to_chan = (i_req_addr >= 16'h0500 && i_req_addr < 16'h0700)
      || (i_req_addr >= 16'h1000 && i_req_addr < 16'h4000);
  assign to_code = page == PAGE_CODE && word == C_DATA;
  assign to_loop = (i_req_addr >= 16'h0800 && i_req_addr < 16'h0A00)
      || (i_req_addr >= 16'h0C00 && i_req_addr < 16'h1000);
  assign to_acq = i_req_addr >= 16'h0A00 && i_req_addr < 16'h0B00;
  assign to_arr = i_req_addr >= 16'h4000 && i_req_addr < 16'h5000;

  assign wr = i_req_valid && i_req_write && i_req_strb_full;
  assign rd = i_req_valid && !i_req_write;

  // Register state
  logic      [     AXIL_DATA_W-1:0]                 scratch_r;
  port_cfg_t [       NUM_PORTS-1:0]                 port_cfg_r;
  logic      [       NUM_PORTS-1:0]                 overflow_r;
  logic      [       NUM_PORTS-1:0]                 discontinuity_r;
  logic      [          PORT_W-1:0]                 ref_port_r;
  logic                                             tic_en_r;
  logic                                             pps_en_r;
  logic      [                21:0]                 tic_period_r;
  logic      [                31:0]                 tic_next_lo_r;
  logic                                             tic_next_wr_r;
  logic      [       SMP_IDX_W-1:0]                 tic_next_r;
  logic      [                31:0]                 pps_next_lo_r;
  logic                                             pps_next_wr_r;
  logic      [       SMP_IDX_W-1:0]                 pps_next_r;
  logic      [                23:0]                 pps_width_r;
  logic      [                31:0]                 now_hi_r;
  logic      [                31:0]                 mark_hi_r;
  logic      [           RINGS-1:0]                 ring_enable_r;
  logic      [           RINGS-1:0][           4:0] ring_size_r;
  logic      [           RINGS-1:0][AXI_ADDR_W-1:0] ring_base_r;
  logic      [           RINGS-1:0][          23:0] ring_sw_ptr_r;
  logic      [           RINGS-1:0][          23:0] ring_thresh_r;
  logic      [CODE_HOST_ADDR_W-1:0]                 code_addr_r;
  logic      [                 7:0]                 cmd_wptr_top_r;
  logic                                             cmd_wptr_error_r;
  logic                                             cmd_wptr_stop_r;

  // Write checks
  logic                                             tic_period_ok;
  logic                                             refused;

  assign tic_period_ok = i_req_wdata >= 32'(TIC_MIN) && i_req_wdata <= 32'(TIC_MAX)
      && i_req_wdata[1:0] == 2'b00;
  assign refused = i_req_write && (!i_req_strb_full
      || (page == PAGE_TB && word == T_TIC_PERIOD && !tic_period_ok));

  // Global and interrupt registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
    end else if (wr && page == PAGE_GLOBAL && word == G_SCRATCH) begin
      scratch_r <= i_req_wdata;
    end
  end

  assign o_irq_clear_valid  = wr && page == PAGE_GLOBAL && word == G_IRQ_STATUS;
  assign o_irq_clear        = i_req_wdata[IRQ_W-1:0];
  assign o_irq_enable_valid = wr && page == PAGE_GLOBAL && word == G_IRQ_ENABLE;
  assign o_irq_enable       = i_req_wdata[IRQ_W-1:0];

  function automatic logic [NOTCH_RADIUS_W-1:0] notch_radius_clamp(
      logic [NOTCH_RADIUS_W-1:0] value);
    return value > NOTCH_RADIUS_MAX ? NOTCH_RADIUS_MAX : value;
  endfunction

  function automatic logic signed [31:0] notch_freq_clamp(logic signed [31:0] value);
    if (value > NOTCH_FREQ_MAX) begin
      return NOTCH_FREQ_MAX;
    end else if (value < -NOTCH_FREQ_MAX) begin
      return -NOTCH_FREQ_MAX;
    end else begin
      return value;
    end
  endfunction

  // Port settings and sticky status
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic sel;
    assign sel = wr && page == PAGE_PORT && int'(port) == p;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        port_cfg_r[p]      <= '0;
        overflow_r[p]      <= 1'b0;
        discontinuity_r[p] <= 1'b0;
        for (int k = 0; k < NOTCHES; k++) begin
          port_cfg_r[p].notch_radius[k] <= NOTCH_RADIUS_RESET;
          port_cfg_r[p].notch_step[k]   <= NOTCH_STEP_RESET;
        end
      end else begin
        if (sel && port_word == P_CTRL) begin
          port_cfg_r[p].dc_en    <= i_req_wdata[0];
          port_cfg_r[p].dc_shift <= i_req_wdata[7:4];
          port_cfg_r[p].blank_en <= i_req_wdata[8];
        end
        for (int k = 0; k < NOTCHES; k++) begin
          if (sel && port_word == P_NOTCH_CFG + 4'(2 * k)) begin
            port_cfg_r[p].notch_en[k]     <= i_req_wdata[0];
            port_cfg_r[p].notch_radius[k] <= notch_radius_clamp(i_req_wdata[7:4]);
            port_cfg_r[p].notch_step[k]   <= i_req_wdata[12:8];
          end
          if (sel && port_word == P_NOTCH_FREQ + 4'(2 * k)) begin
            port_cfg_r[p].notch_start[k] <= NOTCH_FREQ_W'(notch_freq_clamp(i_req_wdata));
          end
        end
        if (sel && port_word == P_BLANK_THR) begin
          port_cfg_r[p].blank_thr <= i_req_wdata[15:0];
        end
        if (sel && port_word == P_HIST_WINDOW) begin
          port_cfg_r[p].hist_window <= i_req_wdata[23:0];
        end

        // A status bit raised in the cycle the host clears it stays set
        overflow_r[p] <= (overflow_r[p] && !(sel && port_word == P_STATUS && i_req_wdata[1]))
            || i_set_overflow[p];
        discontinuity_r[p] <= (discontinuity_r[p]
            && !(sel && port_word == P_STATUS && i_req_wdata[2])) || i_set_discontinuity[p];
      end
    end
  end

  assign o_port_cfg = port_cfg_r;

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
      if (wr && page == PAGE_TB) begin
        case (word)
          T_CTRL: begin
            ref_port_r <= i_req_wdata[1:0];
            tic_en_r   <= i_req_wdata[4];
            pps_en_r   <= i_req_wdata[5];
          end
          T_TIC_PERIOD: begin
            if (tic_period_ok) begin
              tic_period_r <= i_req_wdata[21:0];
            end
          end
          T_TIC_NEXT_LO: tic_next_lo_r <= i_req_wdata;
          T_TIC_NEXT_HI: begin
            tic_next_wr_r <= 1'b1;
            tic_next_r    <= {i_req_wdata, tic_next_lo_r} & ~SMP_IDX_W'(3);
          end
          T_PPS_NEXT_LO: pps_next_lo_r <= i_req_wdata;
          T_PPS_NEXT_HI: begin
            pps_next_wr_r <= 1'b1;
            pps_next_r    <= {i_req_wdata, pps_next_lo_r};
          end
          T_PPS_WIDTH: pps_width_r <= i_req_wdata[23:0];
          default: ;
        endcase
      end

      // Reads of the low words latch the high words
      if (rd && page == PAGE_TB && word == T_NOW_LO) begin
        now_hi_r <= i_tb_status.now[63:32];
      end
      if (rd && page == PAGE_TB && word == T_MARK_LO) begin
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

  // Command ring WPTR check. Every write of RING_CTRL or RING_WPTR of the
  // command ring that leaves ENABLE set is checked with the values after the
  // write, and a WPTR at or past the ring size stops the ring.
  logic                   cmd_ctrl_wr;
  logic                   cmd_wptr_wr;
  logic                   cmd_clear;
  logic                   cmd_enable_after;
  logic [            4:0] cmd_size_after;
  logic [            4:0] cmd_size_log2;
  logic [AXIL_DATA_W-1:0] cmd_wptr_after;
  logic                   cmd_wptr_bad;

  assign cmd_ctrl_wr = wr && page == PAGE_RING && !i_req_addr[7] && ring == RING_CMD
      && ring_word == R_CTRL;
  assign cmd_wptr_wr = wr && page == PAGE_RING && !i_req_addr[7] && ring == RING_CMD
      && ring_word == R_WPTR;
  assign cmd_clear = cmd_ctrl_wr && i_req_wdata[1] && !ring_enable_r[RING_CMD];
  assign cmd_enable_after = cmd_ctrl_wr ? i_req_wdata[0] : ring_enable_r[RING_CMD];
  assign cmd_size_after = cmd_ctrl_wr ? i_req_wdata[12:8] : ring_size_r[RING_CMD];
  assign cmd_size_log2 = cmd_size_after < RING_SIZE_LOG2_MIN ? RING_SIZE_LOG2_MIN
      : cmd_size_after > RING_SIZE_LOG2_MAX ? RING_SIZE_LOG2_MAX : cmd_size_after;

  always_comb begin
    if (cmd_clear) begin
      cmd_wptr_after = '0;
    end else if (cmd_wptr_wr) begin
      cmd_wptr_after = i_req_wdata;
    end else begin
      cmd_wptr_after = {cmd_wptr_top_r, ring_sw_ptr_r[RING_CMD]};
    end
  end

  assign cmd_wptr_bad = (cmd_ctrl_wr || cmd_wptr_wr) && cmd_enable_after
      && (cmd_wptr_after >> cmd_size_log2) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_wptr_top_r   <= '0;
      cmd_wptr_error_r <= 1'b0;
      cmd_wptr_stop_r  <= 1'b0;
    end else begin
      cmd_wptr_stop_r <= cmd_wptr_bad;
      if (cmd_clear) begin
        cmd_wptr_top_r <= '0;
      end else if (cmd_wptr_wr) begin
        cmd_wptr_top_r <= i_req_wdata[31:24];
      end
      if (cmd_wptr_bad) begin
        cmd_wptr_error_r <= 1'b1;
      end else if (cmd_ctrl_wr && i_req_wdata[0]) begin
        cmd_wptr_error_r <= 1'b0;
      end
    end
  end

  assign o_cmd_wptr_stop = cmd_wptr_stop_r;

  // Ring settings
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    logic sel;
    logic clear;
    assign sel = wr && page == PAGE_RING && !i_req_addr[7] && int'(ring) == r;
    assign clear = sel && ring_word == R_CTRL && i_req_wdata[1] && !ring_enable_r[r];

    // The clear reaches the DMA at the same edge as the new ENABLE, so a
    // write that clears and enables never lets a record in at the old pointer
    assign o_ring_clear[r] = clear;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ring_enable_r[r] <= 1'b0;
        ring_size_r[r]   <= '0;
        ring_base_r[r]   <= '0;
        ring_sw_ptr_r[r] <= '0;
        ring_thresh_r[r] <= '0;
      end else begin
        // An error response stops the ring even against a host write, and so
        // does a command ring WPTR out of range
        if (i_ring_stop[r] || r == RING_CMD && cmd_wptr_bad) begin
          ring_enable_r[r] <= 1'b0;
        end else if (sel && ring_word == R_CTRL) begin
          ring_enable_r[r] <= i_req_wdata[0];
        end
        if (sel && ring_word == R_CTRL) begin
          ring_size_r[r] <= i_req_wdata[12:8];
        end
        if (sel && ring_word == R_BASE) begin
          ring_base_r[r] <= i_req_wdata;
        end
        if (clear) begin
          ring_sw_ptr_r[r] <= '0;
        end else if (sel && ring_word == (r == RING_CMD ? R_WPTR : R_RPTR)) begin
          ring_sw_ptr_r[r] <= i_req_wdata[23:0];
        end
        if (sel && ring_word == R_THRESH) begin
          ring_thresh_r[r] <= i_req_wdata[23:0];
        end
      end
    end

    // Sizes read back as written; the ring writer limits them
    always_comb begin
      o_ring_cfg[r].enable = ring_enable_r[r];
      o_ring_cfg[r].base = ring_base_r[r];
      o_ring_cfg[r].size_log2 = ring_size_r[r];
      o_ring_cfg[r].rptr = ring_sw_ptr_r[r];
      o_ring_cfg[r].thresh = ring_thresh_r[r];
    end
  end


  // Code window address, advanced by every CODE_DATA access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_addr_r <= '0;
    end else if (wr && page == PAGE_CODE && word == C_ADDR) begin
      code_addr_r <= i_req_wdata[CODE_HOST_ADDR_W-1:0];
    end else if (i_req_valid && to_code && !refused) begin
      code_addr_r <= code_addr_r + 1'b1;
    end
  end

  // Read data of the registers held here
  logic [AXIL_DATA_W-1:0] local_rdata;

  always_comb begin
    local_rdata = '0;
    case (page)
      PAGE_GLOBAL: begin
        case (word)
          G_ID: local_rdata = BLOCK_ID;
          G_BUILD: local_rdata = BUILD_WORD;
          G_SCRATCH: local_rdata = scratch_r;
          G_IRQ_STATUS: local_rdata = 32'(i_irq_status);
          G_IRQ_ENABLE: local_rdata = 32'(i_irq_enable);
          default: begin
            for (int e = 0; e < NUM_ENGINES; e++) begin
              if (word == G_STALLS + 6'(e)) begin
                local_rdata = i_stall_count[e];
              end
            end
          end
        endcase
      end
      PAGE_PORT: begin
        if (port_exists) begin
          case (port_word)
            P_CTRL: begin
              local_rdata[0]   = port_cfg_r[port_idx].dc_en;
              local_rdata[7:4] = port_cfg_r[port_idx].dc_shift;
              local_rdata[8]   = port_cfg_r[port_idx].blank_en;
            end
            P_BLANK_THR: local_rdata = 32'(port_cfg_r[port_idx].blank_thr);
            P_HIST_WINDOW: local_rdata = 32'(port_cfg_r[port_idx].hist_window);
            P_STATUS: begin
              local_rdata[0] = i_port_status[port_idx].up;
              local_rdata[1] = overflow_r[port_idx];
              local_rdata[2] = discontinuity_r[port_idx];
            end
            P_DROP_COUNT: local_rdata = i_port_status[port_idx].drop_count;
            P_BLANK_COUNT: local_rdata = i_port_status[port_idx].blank_count;
            P_DC_EST: local_rdata = {i_port_status[port_idx].dc_q, i_port_status[port_idx].dc_i};
            P_HIST_SEQ: local_rdata = i_port_status[port_idx].hist_seq;
            P_DOWN_COUNT: local_rdata = 32'(i_port_status[port_idx].down_count);
            default: begin
              for (int k = 0; k < NOTCHES; k++) begin
                if (port_word == P_NOTCH_CFG + 4'(2 * k)) begin
                  local_rdata[0]    = port_cfg_r[port_idx].notch_en[k];
                  local_rdata[7:4]  = port_cfg_r[port_idx].notch_radius[k];
                  local_rdata[12:8] = port_cfg_r[port_idx].notch_step[k];
                end
                if (port_word == P_NOTCH_FREQ + 4'(2 * k)) begin
                  local_rdata = 32'($signed(i_port_status[port_idx].notch_freq[k]));
                end
              end
            end
          endcase
        end
      end
      PAGE_HIST: begin
        if (port_exists) begin
          local_rdata = i_hist[port_idx][port_word];
        end
      end
      PAGE_TB: begin
        case (word)
          T_NOW_LO: local_rdata = i_tb_status.now[31:0];
          T_NOW_HI: local_rdata = now_hi_r;
          T_CTRL: begin
            local_rdata[1:0] = ref_port_r;
            local_rdata[4]   = tic_en_r;
            local_rdata[5]   = pps_en_r;
          end
          T_STATUS: begin
            local_rdata[1:0] = i_tb_status.active_ref;
            local_rdata[2]   = i_tb_status.live;
          end
          T_TIC_PERIOD: local_rdata = 32'(tic_period_r);
          T_TIC_NEXT_LO: local_rdata = i_tb_status.tic_next[31:0];
          T_TIC_NEXT_HI: local_rdata = i_tb_status.tic_next[63:32];
          T_TIC_COUNT: local_rdata = i_tb_status.tic_count;
          T_PPS_NEXT_LO: local_rdata = i_tb_status.pps_next[31:0];
          T_PPS_NEXT_HI: local_rdata = i_tb_status.pps_next[63:32];
          T_PPS_WIDTH: local_rdata = 32'(pps_width_r);
          T_MARK_LO: local_rdata = i_tb_status.mark_index[31:0];
          T_MARK_HI: local_rdata = mark_hi_r;
          T_MARK_COUNT: local_rdata = i_tb_status.mark_count;
          default: ;
        endcase
      end
      PAGE_RING: begin
        if (!i_req_addr[7]) begin
          case (ring_word)
            R_CTRL: begin
              local_rdata[0]    = ring_enable_r[ring];
              local_rdata[12:8] = ring_size_r[ring];
            end
            R_BASE:   local_rdata = ring_base_r[ring];
            R_WPTR: begin
              local_rdata = ring == RING_CMD ? {cmd_wptr_top_r, ring_sw_ptr_r[ring]} :
                  32'(i_ring_status[ring].wptr);
            end
            R_RPTR: begin
              local_rdata = 32'(ring == RING_CMD ? i_ring_status[ring].wptr : ring_sw_ptr_r[ring]);
            end
            R_THRESH: local_rdata = 32'(ring_thresh_r[ring]);
            R_STATUS: begin
              local_rdata[0]   = i_ring_status[ring].error;
              local_rdata[1]   = i_ring_full[ring];
              local_rdata[3:2] = i_ring_resp[ring];
              if (ring == RING_CMD) begin
                local_rdata[0] = i_ring_status[ring].error || cmd_wptr_error_r;
                local_rdata[4] = i_cmd_idle;
                local_rdata[5] = cmd_wptr_error_r;
              end
            end
            R_DROPS:  local_rdata = i_ring_status[ring].drops;
            default:  ;
          endcase
        end
      end
      PAGE_CODE: begin
        if (word == C_ADDR) begin
          local_rdata = 32'(code_addr_r);
        end
      end
      default: ;
    endcase
  end

  // Forwarded accesses
  reg_req_t       chan_req_r;
  code_host_req_t code_req_r;
  reg_req_t       loop_req_r;
  reg_req_t       acq_req_r;
  reg_req_t       arr_req_r;
  logic           wait_arr_r;
  logic           wait_chan_r;
  logic           wait_code_r;
  logic           wait_loop_r;
  logic           wait_acq_r;
  logic           forward;

  assign forward = i_req_valid && !refused && (to_chan || to_code || to_loop || to_acq || to_arr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_req_r  <= '0;
      code_req_r  <= '0;
      loop_req_r  <= '0;
      acq_req_r   <= '0;
      arr_req_r   <= '0;
      wait_arr_r  <= 1'b0;
      wait_chan_r <= 1'b0;
      wait_code_r <= 1'b0;
      wait_loop_r <= 1'b0;
      wait_acq_r  <= 1'b0;
    end else begin
      chan_req_r.valid <= forward && to_chan;
      code_req_r.valid <= forward && to_code;
      loop_req_r.valid <= forward && to_loop;
      acq_req_r.valid  <= forward && to_acq;
      arr_req_r.valid  <= forward && to_arr;
      if (forward && to_arr) begin
        arr_req_r.write <= i_req_write;
        arr_req_r.addr  <= i_req_addr[13:2];
        arr_req_r.wdata <= i_req_wdata;
        wait_arr_r      <= 1'b1;
      end else if (i_arr_rsp.valid) begin
        wait_arr_r <= 1'b0;
      end
      if (forward && to_acq) begin
        acq_req_r.write <= i_req_write;
        acq_req_r.addr  <= i_req_addr[13:2];
        acq_req_r.wdata <= i_req_wdata;
      end
      if (forward && to_acq) begin
        wait_acq_r <= 1'b1;
      end else if (i_acq_rsp.valid) begin
        wait_acq_r <= 1'b0;
      end
      if (forward && to_loop) begin
        loop_req_r.write <= i_req_write;
        loop_req_r.addr  <= i_req_addr[13:2];
        loop_req_r.wdata <= i_req_wdata;
      end
      if (forward && to_loop) begin
        wait_loop_r <= 1'b1;
      end else if (i_loop_rsp.valid) begin
        wait_loop_r <= 1'b0;
      end
      if (forward && to_chan) begin
        chan_req_r.write <= i_req_write;
        chan_req_r.addr  <= i_req_addr[13:2];
        chan_req_r.wdata <= i_req_wdata;
      end
      if (forward && to_code) begin
        code_req_r.write <= i_req_write;
        code_req_r.addr  <= code_addr_r;
        code_req_r.wdata <= i_req_wdata;
      end
      if (forward && to_chan) begin
        wait_chan_r <= 1'b1;
      end else if (i_chan_rsp.valid) begin
        wait_chan_r <= 1'b0;
      end
      if (forward && to_code) begin
        wait_code_r <= 1'b1;
      end else if (i_code_rsp.valid) begin
        wait_code_r <= 1'b0;
      end
    end
  end

  assign o_chan_req = chan_req_r;
  assign o_code_req = code_req_r;
  assign o_loop_req = loop_req_r;
  assign o_acq_req  = acq_req_r;
  assign o_arr_req  = arr_req_r;

  // Responses
  logic                   rsp_valid_r;
  logic                   rsp_error_r;
  logic [AXIL_DATA_W-1:0] rsp_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_error_r <= 1'b0;
      rsp_rdata_r <= '0;
    end else begin
      rsp_valid_r <= 1'b0;
      if (i_req_valid && !forward) begin
        rsp_valid_r <= 1'b1;
        rsp_error_r <= refused;
        rsp_rdata_r <= i_req_write ? '0 : local_rdata;
      end else if (wait_chan_r && i_chan_rsp.valid) begin
        rsp_valid_r <= 1'b1;
        rsp_error_r <= i_chan_rsp.error;
        rsp_rdata_r <= i_chan_rsp.rdata;
      end else if (wait_code_r && i_code_rsp.valid) begin
        rsp_valid_r <= 1'b1;
        rsp_error_r <= i_code_rsp.error;
        rsp_rdata_r <= i_code_rsp.rdata;
      end else if (wait_loop_r && i_loop_rsp.valid) begin
        rsp_valid_r <= 1'b1;
        rsp_error_r <= i_loop_rsp.error;
        rsp_rdata_r <= i_loop_rsp.rdata;
      end else if (wait_acq_r && i_acq_rsp.valid) begin
        rsp_valid_r <= 1'b1;
        rsp_error_r <= i_acq_rsp.error;
        rsp_rdata_r <= i_acq_rsp.rdata;
      end else if (wait_arr_r && i_arr_rsp.valid) begin
        rsp_valid_r <= 1'b1;
        rsp_error_r <= i_arr_rsp.error;
        rsp_rdata_r <= i_arr_rsp.rdata;
      end
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_error = rsp_error_r;
  assign o_rsp_rdata = rsp_rdata_r;

  // One access at a time, one answer each
  logic busy;
  assign busy = rsp_valid_r || wait_chan_r || wait_code_r || wait_loop_r || wait_acq_r
      || wait_arr_r || chan_req_r.valid || code_req_r.valid || loop_req_r.valid
      || acq_req_r.valid || arr_req_r.valid;

  // verilog_format: off
  a_one_access: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> !busy)
    else $error("%m: access while the previous one is unanswered");
  a_chan_answer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chan_rsp.valid |-> wait_chan_r)
    else $error("%m: channel answer with no access forwarded");
  a_code_answer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_code_rsp.valid |-> wait_code_r)
    else $error("%m: code RAM answer with no access forwarded");
  a_chan_in_time: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chan_req_r.valid |-> ##[0:8] i_chan_rsp.valid)
    else $error("%m: channel controller did not answer within 8 cycles");
  a_loop_answer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loop_rsp.valid |-> wait_loop_r)
    else $error("%m: loop engine answer with no access forwarded");
  a_acq_answer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_rsp.valid |-> wait_acq_r)
    else $error("%m: acquisition engine answer with no access forwarded");
  a_arr_answer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arr_rsp.valid |-> wait_arr_r)
    else $error("%m: array answer with no access forwarded");
  a_one_forward: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({wait_chan_r, wait_code_r, wait_loop_r, wait_acq_r, wait_arr_r}))
    else $error("%m: two forwarded accesses in flight");
  a_cmd_wptr_in_ring: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_enable_r[RING_CMD] && $changed({ring_enable_r[RING_CMD], ring_size_r[RING_CMD],
        cmd_wptr_top_r, ring_sw_ptr_r[RING_CMD]}) |->
        ({cmd_wptr_top_r, ring_sw_ptr_r[RING_CMD]} >> cmd_size_log2) == '0)
    else $error("%m: command ring enabled with WPTR at or past the ring size");
  a_cmd_wptr_stop: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_wptr_bad |=> !ring_enable_r[RING_CMD] && cmd_wptr_error_r && cmd_wptr_stop_r)
    else $error("%m: a WPTR out of range did not stop the command ring");
  // verilog_format: on

endmodule
