// Front-end port registers and histogram banks
module grd_regs_port
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access, with the selects of the two pages
    input  logic                   i_wr,
    input  logic                   i_port_sel,
    input  logic                   i_hist_sel,
    input  logic [            5:0] i_word,
    input  logic [AXIL_DATA_W-1:0] i_wdata,
    output logic [AXIL_DATA_W-1:0] o_rdata,

    // Front end
    output port_cfg_t    [NUM_PORTS-1:0]                                o_port_cfg,
    input  port_status_t [NUM_PORTS-1:0]                                i_port_status,
    input  logic         [NUM_PORTS-1:0][HIST_BINS-1:0][HIST_CNT_W-1:0] i_hist,
    input  logic         [NUM_PORTS-1:0]                                i_set_overflow,
    input  logic         [NUM_PORTS-1:0]                                i_set_discontinuity
);

  localparam int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;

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

  // Address fields
  logic [           1:0] port;
  logic [PORT_IDX_W-1:0] port_idx;
  logic [           3:0] port_word;
  logic                  port_exists;

  assign port = i_word[5:4];
  assign port_word = i_word[3:0];
  assign port_exists = int'(port) < NUM_PORTS;
  assign port_idx = port[PORT_IDX_W-1:0];

  // Register state
  port_cfg_t [NUM_PORTS-1:0] port_cfg_r;
  logic      [NUM_PORTS-1:0] overflow_r;
  logic      [NUM_PORTS-1:0] discontinuity_r;
  logic      [NUM_PORTS-1:0] drift_r;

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
    assign sel = i_wr && i_port_sel && int'(port) == p;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        port_cfg_r[p]      <= '0;
        overflow_r[p]      <= 1'b0;
        discontinuity_r[p] <= 1'b0;
        drift_r[p]         <= 1'b0;
        for (int k = 0; k < NOTCHES; k++) begin
          port_cfg_r[p].notch_radius[k] <= NOTCH_RADIUS_RESET;
          port_cfg_r[p].notch_step[k]   <= NOTCH_STEP_RESET;
        end
      end else begin
        if (sel && port_word == P_CTRL) begin
          port_cfg_r[p].dc_en    <= i_wdata[0];
          port_cfg_r[p].dc_shift <= i_wdata[7:4];
          port_cfg_r[p].blank_en <= i_wdata[8];
        end
        for (int k = 0; k < NOTCHES; k++) begin
          if (sel && port_word == P_NOTCH_CFG + 4'(2 * k)) begin
            port_cfg_r[p].notch_en[k]     <= i_wdata[0];
            port_cfg_r[p].notch_radius[k] <= notch_radius_clamp(i_wdata[7:4]);
            port_cfg_r[p].notch_step[k]   <= i_wdata[12:8];
          end
          if (sel && port_word == P_NOTCH_FREQ + 4'(2 * k)) begin
            port_cfg_r[p].notch_start[k] <= NOTCH_FREQ_W'(notch_freq_clamp(i_wdata));
          end
        end
        if (sel && port_word == P_BLANK_THR) begin
          port_cfg_r[p].blank_thr <= i_wdata[15:0];
        end
        if (sel && port_word == P_HIST_WINDOW) begin
          port_cfg_r[p].hist_window <= i_wdata[23:0];
        end

        // A status bit raised in the cycle the host clears it stays set
        overflow_r[p] <= (overflow_r[p] && !(sel && port_word == P_STATUS && i_wdata[1]))
            || i_set_overflow[p];
        discontinuity_r[p] <= (discontinuity_r[p]
            && !(sel && port_word == P_STATUS && i_wdata[2])) || i_set_discontinuity[p];
        drift_r[p] <= (drift_r[p] && !(sel && port_word == P_STATUS && i_wdata[3]))
            || i_port_status[p].drift;
      end
    end
  end

  assign o_port_cfg = port_cfg_r;

  // Read data
  logic [AXIL_DATA_W-1:0] local_rdata;

  always_comb begin
    local_rdata = '0;
    case (1'b1)
      i_port_sel: begin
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
              local_rdata[3] = drift_r[port_idx];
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
      i_hist_sel: begin
        if (port_exists) begin
          local_rdata = i_hist[port_idx][port_word];
        end
      end
      default: ;
    endcase
  end

  assign o_rdata = local_rdata;

  // Setting checks
  // verilog_format: off
  a_one_page: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_port_sel && i_hist_sel))
    else $error("%m: port and histogram pages selected at once");
  a_radius_limit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr && i_port_sel && port_exists |=> port_cfg_r[$past(port_idx)].notch_radius[0]
        <= NOTCH_RADIUS_MAX && port_cfg_r[$past(port_idx)].notch_radius[NOTCHES-1]
        <= NOTCH_RADIUS_MAX)
    else $error("%m: notch radius above its limit");
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_status_check
    a_drift_with_discontinuity: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_port_status[p].drift |-> i_set_discontinuity[p])
      else $error("%m: drift status without a port down");
  end
  // verilog_format: on

endmodule
