// Ring registers of the four DMA rings
//
// Ring settings use one convention for all four rings: the pointer that
// software owns travels as ring_cfg_t.rptr and the one the hardware owns comes
// back as ring_status_t.wptr, so for the command ring they are WPTR and RPTR.
// The command ring's WPTR is checked against the ring size on every write that
// leaves the ring enabled.
module grd_regs_ring
  import grd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Access to the ring window
    input  logic                   i_wr,
    input  logic                   i_sel,
    input  logic [            4:0] i_word,
    input  logic [AXIL_DATA_W-1:0] i_wdata,
    output logic [AXIL_DATA_W-1:0] o_rdata,

    // Rings
    output ring_cfg_t    [3:0]      o_ring_cfg,
    output logic         [3:0]      o_ring_clear,
    input  ring_status_t [3:0]      i_ring_status,
    input  logic         [3:0]      i_ring_full,
    input  logic         [3:0][1:0] i_ring_resp,
    input  logic         [3:0]      i_ring_stop,
    input  logic                    i_cmd_idle,
    output logic                    o_cmd_wptr_stop
);

  localparam int RINGS = 4;
  localparam logic [4:0] RING_SIZE_LOG2_MIN = 5'd12;
  localparam logic [4:0] RING_SIZE_LOG2_MAX = 5'd24;

  // Ring words, byte address bits [4:2]
  localparam logic [2:0] R_CTRL = 3'h0;
  localparam logic [2:0] R_BASE = 3'h1;
  localparam logic [2:0] R_WPTR = 3'h2;
  localparam logic [2:0] R_RPTR = 3'h3;
  localparam logic [2:0] R_THRESH = 3'h4;
  localparam logic [2:0] R_STATUS = 3'h5;
  localparam logic [2:0] R_DROPS = 3'h6;

  // Address fields
  logic [1:0] ring;
  logic [2:0] ring_word;

  assign ring = i_word[4:3];
  assign ring_word = i_word[2:0];

  // Register state
  logic [      RINGS-1:0]                 ring_enable_r;
  logic [      RINGS-1:0][           4:0] ring_size_r;
  logic [      RINGS-1:0][AXI_ADDR_W-1:0] ring_base_r;
  logic [      RINGS-1:0][          23:0] ring_sw_ptr_r;
  logic [      RINGS-1:0][          23:0] ring_thresh_r;
  logic [            7:0]                 cmd_wptr_top_r;
  logic                                   cmd_wptr_error_r;
  logic                                   cmd_wptr_stop_r;

  // Command ring WPTR check. Every write of RING_CTRL or RING_WPTR of the
  // command ring that leaves ENABLE set is checked with the values after the
  // write, and a WPTR at or past the ring size stops the ring.
  logic                                   cmd_ctrl_wr;
  logic                                   cmd_wptr_wr;
  logic                                   cmd_clear;
  logic                                   cmd_enable_after;
  logic [            4:0]                 cmd_size_after;
  logic [            4:0]                 cmd_size_log2;
  logic [AXIL_DATA_W-1:0]                 cmd_wptr_after;
  logic                                   cmd_wptr_bad;

  assign cmd_ctrl_wr = i_wr && i_sel && ring == RING_CMD && ring_word == R_CTRL;
  assign cmd_wptr_wr = i_wr && i_sel && ring == RING_CMD && ring_word == R_WPTR;
  assign cmd_clear = cmd_ctrl_wr && i_wdata[1] && !ring_enable_r[RING_CMD];
  assign cmd_enable_after = cmd_ctrl_wr ? i_wdata[0] : ring_enable_r[RING_CMD];
  assign cmd_size_after = cmd_ctrl_wr ? i_wdata[12:8] : ring_size_r[RING_CMD];
  assign cmd_size_log2 = cmd_size_after < RING_SIZE_LOG2_MIN ? RING_SIZE_LOG2_MIN
      : cmd_size_after > RING_SIZE_LOG2_MAX ? RING_SIZE_LOG2_MAX : cmd_size_after;

  always_comb begin
    if (cmd_clear) begin
      cmd_wptr_after = '0;
    end else if (cmd_wptr_wr) begin
      cmd_wptr_after = i_wdata;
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
        cmd_wptr_top_r <= i_wdata[31:24];
      end
      if (cmd_wptr_bad) begin
        cmd_wptr_error_r <= 1'b1;
      end else if (cmd_ctrl_wr && i_wdata[0]) begin
        cmd_wptr_error_r <= 1'b0;
      end
    end
  end

  assign o_cmd_wptr_stop = cmd_wptr_stop_r;

  // Ring settings
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    logic sel;
    logic clear;
    assign sel = i_wr && i_sel && int'(ring) == r;
    assign clear = sel && ring_word == R_CTRL && i_wdata[1] && !ring_enable_r[r];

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
          ring_enable_r[r] <= i_wdata[0];
        end
        if (sel && ring_word == R_CTRL) begin
          ring_size_r[r] <= i_wdata[12:8];
        end
        if (sel && ring_word == R_BASE) begin
          ring_base_r[r] <= i_wdata;
        end
        if (clear) begin
          ring_sw_ptr_r[r] <= '0;
        end else if (sel && ring_word == (r == RING_CMD ? R_WPTR : R_RPTR)) begin
          ring_sw_ptr_r[r] <= i_wdata[23:0];
        end
        if (sel && ring_word == R_THRESH) begin
          ring_thresh_r[r] <= i_wdata[23:0];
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

  // Read data
  always_comb begin
    o_rdata = '0;
    case (ring_word)
      R_CTRL: begin
        o_rdata[0]    = ring_enable_r[ring];
        o_rdata[12:8] = ring_size_r[ring];
      end
      R_BASE:   o_rdata = ring_base_r[ring];
      R_WPTR: begin
        o_rdata = ring == RING_CMD ? {cmd_wptr_top_r, ring_sw_ptr_r[ring]} :
            32'(i_ring_status[ring].wptr);
      end
      R_RPTR: begin
        o_rdata = 32'(ring == RING_CMD ? i_ring_status[ring].wptr : ring_sw_ptr_r[ring]);
      end
      R_THRESH: o_rdata = 32'(ring_thresh_r[ring]);
      R_STATUS: begin
        o_rdata[0]   = i_ring_status[ring].error;
        o_rdata[1]   = i_ring_full[ring];
        o_rdata[3:2] = i_ring_resp[ring];
        if (ring == RING_CMD) begin
          o_rdata[0] = i_ring_status[ring].error || cmd_wptr_error_r;
          o_rdata[4] = i_cmd_idle;
          o_rdata[5] = cmd_wptr_error_r;
        end
      end
      R_DROPS:  o_rdata = i_ring_status[ring].drops;
      default:  ;
    endcase
  end

  // Command ring WPTR checks
  // verilog_format: off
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
