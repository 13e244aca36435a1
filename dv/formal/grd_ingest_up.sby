[tasks]
prove cut proof
cover cut reach
fifo real proof

[options]
proof: mode prove
reach: mode cover
cover: depth 40
real: multiclock on

[engines]
proof: abc pdr
reach: smtbmc yices

[script]
# The front end of the small build, two ports and one engine, with array mode
# off. The up state in the buffer depends only on the valid, port and re-align
# bits of the ingest pipeline and on the port downs, so the blocks that carry
# sample data alone are cut and their outputs left free: the notch filters,
# the buffer RAMs and the histograms. The tail moves those bits beside the
# filters in a shift register of its own, and the filters' outputs are
# samples and tone estimates only. Each port's FIFO and its write side are cut
# too, which gives the head any sequence of entries, drop counts and peer
# downs, and so every sequence that a sample clock and its resets can make.
# The drift request is left free in every cycle, which includes every drift
# that the buffer's check can raise and keeps the 64-bit indexes out of the
# proof. The combiner is replaced by one whose enable never sets, so the array
# head stays off.
#
# The fifo tasks keep the FIFOs and their write sides, and let the core clock
# and both sample clocks run at any rates and phases. Every reset changes only
# at an edge of its own clock. At power-up the core reset and both sample
# resets are held until each clock has had an edge in them, as the
# specification's power-up overlap requires, and after that each reset may be
# asserted alone at any time.
cut: read_slang --ignore-assertions grd_pkg.sv grd_ram_pkg.sv grd_sync.sv grd_array_pkg.sv grd_array_off.sv grd_hist.sv grd_notch_table.sv grd_notch_coef.sv grd_notch.sv grd_sim_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv grd_ram_macro_1r1w.sv grd_ram_1r1w.sv grd_async_fifo_link.sv grd_async_fifo.sv grd_ingest_wr.sv grd_ingest_port.sv grd_array_pair.sv grd_ingest_tail.sv grd_ingest.sv grd_sbuf_port.sv grd_sbuf.sv grd_timebase.sv grd_frontend.sv --top grd_frontend -G NUM_PORTS=2 -G NUM_ENGINES=1 --blackboxed-module grd_notch --blackboxed-module grd_ram_1r1w --blackboxed-module grd_async_fifo --blackboxed-module grd_ingest_wr --blackboxed-module grd_hist
cut: read_slang grd_pkg.sv grd_ingest_up_port_props.sv grd_ingest_up_props.sv top.sv --top top
real: read_slang --ignore-assertions grd_pkg.sv grd_ram_pkg.sv grd_sync.sv grd_array_pkg.sv grd_array_off.sv grd_hist.sv grd_notch_table.sv grd_notch_coef.sv grd_notch.sv grd_sim_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv grd_ram_macro_1r1w.sv grd_ram_1r1w.sv grd_async_fifo_link.sv grd_async_fifo.sv grd_ingest_wr.sv grd_ingest_port.sv grd_array_pair.sv grd_ingest_tail.sv grd_ingest.sv grd_sbuf_port.sv grd_sbuf.sv grd_timebase.sv grd_frontend.sv --top grd_frontend -G NUM_PORTS=2 -G NUM_ENGINES=1 --blackboxed-module grd_notch --blackboxed-module grd_ram_1r1w --blackboxed-module grd_hist
real: read_verilog -formal clock_rules.v
real: read_slang -D REAL_FIFO grd_pkg.sv grd_ingest_up_port_props.sv grd_ingest_up_props.sv top.sv --top top
prep -top top
cutpoint -blackbox
flatten
real: memory_map
connect -set u_props.i_head_up u_dut.u_ingest.port_head_up[1:0]
connect -set u_props.i_s1_valid u_dut.u_ingest.s1_valid_r
connect -set u_props.i_s1_port u_dut.u_ingest.s1_port_r
connect -set u_props.i_s1_realign u_dut.u_ingest.s1_realign_r
connect -set u_props.i_arr_active u_dut.arr_active
cutpoint top/u_dut.drift
opt -fast

[files]
rtl/grd_pkg.sv
rtl/common/grd_ram_pkg.sv
rtl/common/grd_sync.sv
rtl/macros/grd_sim_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/grd_ram_macro_1r1w.sv
rtl/common/grd_ram_1r1w.sv
rtl/common/grd_async_fifo_link.sv
rtl/common/grd_async_fifo.sv
rtl/frontend/grd_array_pkg.sv
rtl/frontend/grd_hist.sv
rtl/frontend/grd_notch_table.sv
rtl/frontend/grd_notch_coef.sv
rtl/frontend/grd_notch.sv
rtl/frontend/grd_ingest_wr.sv
rtl/frontend/grd_ingest_port.sv
rtl/frontend/grd_array_pair.sv
rtl/frontend/grd_ingest_tail.sv
rtl/frontend/grd_ingest.sv
rtl/frontend/grd_sbuf_port.sv
rtl/frontend/grd_sbuf.sv
rtl/frontend/grd_timebase.sv
rtl/frontend/grd_frontend.sv
dv/formal/grd_ingest_up_port_props.sv
dv/formal/grd_ingest_up_props.sv

[file grd_array_off.sv]
module grd_array
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  arr_smp_t                                 i_smp,
    output arr_smp_t                                 o_smp,
    input  logic                                     i_array_up,
    input  arr_link_t                                i_link,
    input  logic      [SMP_IDX_W-1:0]                i_tic_next,
    input  reg_req_t                                 i_reg_req,
    output reg_rsp_t                                 o_reg_rsp,
    output arr_ctrl_t                                o_ctrl,
    output logic      [NUM_PORTS-1:0]                o_commit,
    output logic      [NUM_PORTS-1:0][SMP_IDX_W-1:0] o_commit_index,
    output logic                                     o_irq_down,
    output logic                                     o_irq_limit
);

  assign o_smp          = '0;
  assign o_reg_rsp      = '0;
  assign o_ctrl         = '0;
  assign o_commit       = '0;
  assign o_commit_index = '0;
  assign o_irq_down     = 1'b0;
  assign o_irq_limit    = 1'b0;

endmodule

[file top.sv]
module top
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = 2
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_smp_clk0,
    input logic                                    i_smp_clk1,
    input logic         [NUM_PORTS-1:0]            i_smp_rst_n,
    input logic         [NUM_PORTS-1:0][RAW_W-1:0] i_smp_i,
    input logic         [NUM_PORTS-1:0][RAW_W-1:0] i_smp_q,
    input logic                                    i_time_mark,
    input port_cfg_t    [NUM_PORTS-1:0]            i_port_cfg,
    input tb_cfg_t                                 i_tb_cfg,
    input sbuf_rd_req_t                            i_sbuf_req,
    input reg_req_t                                i_arr_reg_req
);

  logic                 first_r = 1'b1;
  logic [NUM_PORTS-1:0] smp_clk;
  logic [NUM_PORTS-1:0] port_up;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first: assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // Clocks of one bit each, because the multiclock flow names their flops
  // after them
  assign smp_clk = {i_smp_clk1, i_smp_clk0};

`ifdef REAL_FIFO
  grd_ingest_up_clocks u_clocks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_smp_clk  (smp_clk),
      .i_smp_rst_n(i_smp_rst_n)
  );
`endif

  grd_frontend u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_smp_clk         (smp_clk),
      .i_smp_rst_n       (i_smp_rst_n),
      .i_smp_i           (i_smp_i),
      .i_smp_q           (i_smp_q),
      .i_time_mark       (i_time_mark),
      .i_port_cfg        (i_port_cfg),
      .i_tb_cfg          (i_tb_cfg),
      .o_port_status     (),
      .o_hist            (),
      .o_tb_status       (),
      .o_pps             (),
      .o_wr_index        (),
      .o_port_up         (port_up),
      .o_port_down       (),
      .o_tic             (),
      .o_tic_index       (),
      .o_evt_overflow    (),
      .o_evt_mark        (),
      .o_slot            (),
      .i_sbuf_req        (i_sbuf_req),
      .o_sbuf_rsp        (),
      .o_acq_smp_valid   (),
      .o_acq_smp_port    (),
      .o_acq_smp         (),
      .o_acq_smp_index   (),
      .i_arr_reg_req     (i_arr_reg_req),
      .o_arr_reg_rsp     (),
      .o_arr_commit      (),
      .o_arr_commit_index(),
      .o_irq_array_down  (),
      .o_irq_array_limit ()
  );

  grd_ingest_up_props #(
      .NUM_PORTS(NUM_PORTS)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_head_up   (),
      .i_s1_valid  (),
      .i_s1_port   (),
      .i_s1_realign(),
      .i_arr_active(),
      .i_port_up   (port_up)
  );

endmodule

[file clock_rules.v]
module grd_ingest_up_clocks (
    input       i_clk,
    input       i_rst_n,
    input [1:0] i_smp_clk,
    input [1:0] i_smp_rst_n
);

  reg       started_r = 1'b0;
  reg [2:0] overlap_r = 3'b000;

  always @($global_clock) begin
    started_r <= 1'b1;
    if (started_r && $rose(i_smp_clk[0]) && !i_rst_n && !i_smp_rst_n[0]) overlap_r[0] <= 1'b1;
    if (started_r && $rose(i_smp_clk[1]) && !i_rst_n && !i_smp_rst_n[1]) overlap_r[1] <= 1'b1;
    if (started_r && $rose(i_clk) && !i_rst_n) overlap_r[2] <= 1'b1;
    if (overlap_r != 3'b111) assume (!i_rst_n && i_smp_rst_n == 2'b00);
    if (started_r && !$rose(i_clk)) assume ($stable(i_rst_n));
    if (started_r && !$rose(i_smp_clk[0])) assume ($stable(i_smp_rst_n[0]));
    if (started_r && !$rose(i_smp_clk[1])) assume ($stable(i_smp_rst_n[1]));
  end

endmodule
