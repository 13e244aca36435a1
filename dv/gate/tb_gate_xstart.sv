// Reset from unknown values on the synthesized small top: every control output
// must be known in each core cycle after the resets are released.
`timescale 1ns / 1ps
module tb_gate_xstart;
  import grd_pkg::*;

  localparam int PORTS = SMALL_PORTS;
  localparam real CORE_HALF_NS = 1.25;
  localparam real SAMPLE_HALF_NS = 1.0e3 / 32.736 / 2.0;
  localparam int RESET_CYCLES = 256;
  localparam int CHECK_CYCLES = 4096;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  logic [PORTS-1:0]                  smp_clk = '0;
  logic [PORTS-1:0]                  smp_rst_n = '0;
  logic [PORTS-1:0][RAW_W-1:0]       smp_i;
  logic [PORTS-1:0][RAW_W-1:0]       smp_q;

  logic                              pps;
  logic                              irq;
  logic                              s_awready;
  logic                              s_wready;
  logic                              s_bvalid;
  logic [1:0]                        s_bresp;
  logic                              s_arready;
  logic                              s_rvalid;
  logic [AXIL_DATA_W-1:0]            s_rdata;
  logic [1:0]                        s_rresp;
  logic                              m_awvalid;
  logic [AXI_ID_W-1:0]               m_awid;
  logic [AXI_ADDR_W-1:0]             m_awaddr;
  logic [AXI_LEN_W-1:0]              m_awlen;
  logic [2:0]                        m_awsize;
  logic [1:0]                        m_awburst;
  logic [3:0]                        m_awcache;
  logic [2:0]                        m_awprot;
  logic                              m_wvalid;
  logic [AXI_DATA_W-1:0]             m_wdata;
  logic [AXI_DATA_W/8-1:0]           m_wstrb;
  logic                              m_wlast;
  logic                              m_bready;
  logic                              m_arvalid;
  logic [AXI_ID_W-1:0]               m_arid;
  logic [AXI_ADDR_W-1:0]             m_araddr;
  logic [AXI_LEN_W-1:0]              m_arlen;
  logic [2:0]                        m_arsize;
  logic [1:0]                        m_arburst;
  logic [3:0]                        m_arcache;
  logic [2:0]                        m_arprot;
  logic                              m_rready;

  // Clocks
  always #(CORE_HALF_NS) clk = !clk;
  for (genvar p = 0; p < PORTS; p++) begin : g_port_clock
    initial begin
      #(0.37 * (p + 1));
      forever #(SAMPLE_HALF_NS) smp_clk[p] = !smp_clk[p];
    end
  end

  // Sample words change on each sample edge, so the ports see live data
  always @(posedge smp_clk[0]) begin
    smp_i <= (PORTS * RAW_W)'($urandom);
    smp_q <= (PORTS * RAW_W)'($urandom);
  end

  grd_gnss_small dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_smp_clk  (smp_clk),
      .i_smp_rst_n(smp_rst_n),
      .i_smp_i    (smp_i),
      .i_smp_q    (smp_q),
      .i_time_mark(1'b0),
      .o_pps      (pps),
      .i_s_awvalid(1'b0),
      .o_s_awready(s_awready),
      .i_s_awaddr ('0),
      .i_s_awprot ('0),
      .i_s_wvalid (1'b0),
      .o_s_wready (s_wready),
      .i_s_wdata  ('0),
      .i_s_wstrb  ('0),
      .o_s_bvalid (s_bvalid),
      .i_s_bready (1'b1),
      .o_s_bresp  (s_bresp),
      .i_s_arvalid(1'b0),
      .o_s_arready(s_arready),
      .i_s_araddr ('0),
      .i_s_arprot ('0),
      .o_s_rvalid (s_rvalid),
      .i_s_rready (1'b1),
      .o_s_rdata  (s_rdata),
      .o_s_rresp  (s_rresp),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(1'b1),
      .o_m_awid   (m_awid),
      .o_m_awaddr (m_awaddr),
      .o_m_awlen  (m_awlen),
      .o_m_awsize (m_awsize),
      .o_m_awburst(m_awburst),
      .o_m_awcache(m_awcache),
      .o_m_awprot (m_awprot),
      .o_m_wvalid (m_wvalid),
      .i_m_wready (1'b1),
      .o_m_wdata  (m_wdata),
      .o_m_wstrb  (m_wstrb),
      .o_m_wlast  (m_wlast),
      .i_m_bvalid (1'b0),
      .o_m_bready (m_bready),
      .i_m_bid    ('0),
      .i_m_bresp  ('0),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(1'b1),
      .o_m_arid   (m_arid),
      .o_m_araddr (m_araddr),
      .o_m_arlen  (m_arlen),
      .o_m_arsize (m_arsize),
      .o_m_arburst(m_arburst),
      .o_m_arcache(m_arcache),
      .o_m_arprot (m_arprot),
      .i_m_rvalid (1'b0),
      .o_m_rready (m_rready),
      .i_m_rid    ('0),
      .i_m_rdata  ('0),
      .i_m_rresp  ('0),
      .i_m_rlast  (1'b0),
      .o_irq      (irq)
  );

  // Control outputs, one bit each
  localparam int CONTROLS = 13;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "o_irq", "o_pps", "o_s_awready", "o_s_wready", "o_s_bvalid", "o_s_arready", "o_s_rvalid",
      "o_m_awvalid", "o_m_wvalid", "o_m_bready", "o_m_arvalid", "o_m_rready", "o_m_wlast"
  };
  logic [CONTROLS-1:0] controls;
  assign controls = {
    m_wlast, m_rready, m_arvalid, m_bready, m_wvalid, m_awvalid,
    s_rvalid, s_arready, s_bvalid, s_wready, s_awready, pps, irq
  };

  int unknown_cycles[CONTROLS];
  int errors = 0;

  // The master may hold wlast unknown while wvalid is low, so it counts only
  // with wvalid known and high.
  function automatic bit is_unknown(int index);
    if (CONTROL_NAMES[index] == "o_m_wlast") begin
      return m_wvalid === 1'b1 && $isunknown(m_wlast);
    end
    return $isunknown(controls[index]);
  endfunction

  initial begin
    // The flops start unknown, so before the first clock edge some control
    // outputs must be unknown too, or the run shows nothing.
    #(CORE_HALF_NS / 2.0);
    if (!$isunknown(controls)) begin
      $error("control outputs known before the first clock edge (%b)", controls);
      errors++;
    end else begin
      $display("before the first clock edge: control outputs %b", controls);
    end

    // Resets held long enough for several sample clocks
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    smp_rst_n = '1;
    rst_n = 1'b1;

    // Checked in the middle of each core cycle after the release
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      for (int index = 0; index < CONTROLS; index++) begin
        if (is_unknown(index)) begin
          if (unknown_cycles[index] == 0) begin
            $display("cycle %0d after reset: %s is unknown (%b)", cycle, CONTROL_NAMES[index],
                     controls[index]);
          end
          unknown_cycles[index]++;
        end
      end
    end

    for (int index = 0; index < CONTROLS; index++) begin
      if (unknown_cycles[index] > 0) begin
        $error("%s unknown in %0d of %0d cycles after reset", CONTROL_NAMES[index],
               unknown_cycles[index], CHECK_CYCLES);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("%0d control outputs known in each of %0d cycles after reset", CONTROLS, CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
