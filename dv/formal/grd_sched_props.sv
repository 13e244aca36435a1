// One pass at a time per channel in grd_sched: no pass and no context load
// for a channel while its last pass is with the engine or its loop update is
// outstanding, seen at its ports
module grd_sched_props
  import grd_pkg::*;
#(
    parameter  int NUM_CHANNELS = SMALL_CHANNELS,
    parameter  int NUM_ENGINES  = SMALL_ENGINES,
    parameter  int ENGINE       = 0,
    localparam int CPE          = NUM_CHANNELS / NUM_ENGINES,
    localparam int LOCAL_W      = $clog2(CPE),
    localparam int ENG_SHIFT    = $clog2(NUM_ENGINES),
    localparam int UPD_DELAY    = 2
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    o_pass_valid,
    input logic                    i_pass_ready,
    input pass_in_t                o_pass,
    input logic                    i_done_valid,
    input pass_out_t               i_done,
    input logic                    i_upd_valid,
    input logic      [LOCAL_W-1:0] i_upd_ch,
    input logic                    o_ctx_rd_req,
    input logic      [LOCAL_W-1:0] o_ctx_rd_ch,
    input logic                    i_ctx_rd_gnt
);

  logic                    pass_take;
  logic [LOCAL_W-1:0]      pass_local;
  logic [LOCAL_W-1:0]      done_local;
  logic [    CPE-1:0]      out_r;
  logic [    CPE-1:0]      owed_r;
  logic [    CPE-1:0][1:0] owed_age_r;
  logic [    CPE-1:0]      busy;
  logic [    CPE-1:0]      updated_r;

  assign pass_take  = o_pass_valid && i_pass_ready;
  assign pass_local = LOCAL_W'(o_pass.ch >> ENG_SHIFT);
  assign done_local = LOCAL_W'(i_done.ch >> ENG_SHIFT);
  assign busy       = out_r | owed_r;

  // Passes with the engine, and loop updates owed for dumps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r      <= '0;
      owed_r     <= '0;
      owed_age_r <= '0;
      updated_r  <= '0;
    end else begin
      for (int l = 0; l < CPE; l++) begin
        if (owed_r[l] && owed_age_r[l] != 2'(UPD_DELAY)) begin
          owed_age_r[l] <= owed_age_r[l] + 1'b1;
        end
      end
      if (pass_take) begin
        out_r[pass_local]     <= 1'b1;
        updated_r[pass_local] <= 1'b0;
      end
      if (i_upd_valid) begin
        owed_r[i_upd_ch]    <= 1'b0;
        updated_r[i_upd_ch] <= 1'b1;
      end
      if (i_done_valid) begin
        out_r[done_local] <= 1'b0;
        if (i_done.dumped) begin
          owed_r[done_local]     <= 1'b1;
          owed_age_r[done_local] <= '0;
        end
      end
    end
  end

  // Environment: the engine ends only passes it was given, with this
  // engine's channels, and the loop engine answers a dump no earlier than
  // UPD_DELAY cycles after the pass end that carried it
  // verilog_format: off
  am_done_given: assume property (@(posedge i_clk)
      !i_rst_n || !i_done_valid
        || (out_r[done_local] && 32'(i_done.ch) % NUM_ENGINES == ENGINE
          && 32'(i_done.ch) < NUM_CHANNELS))
    else $error("%m: pass end for a channel with no pass at the engine");
  am_update_owed: assume property (@(posedge i_clk)
      !i_rst_n || !i_upd_valid || (owed_r[i_upd_ch] && owed_age_r[i_upd_ch] == 2'(UPD_DELAY)))
    else $error("%m: loop update for a channel that owes none, or too soon");
  // verilog_format: on

  // verilog_format: off
  a_one_pass: assert property (@(posedge i_clk)
      !i_rst_n || !pass_take
        || (32'(o_pass.ch) % NUM_ENGINES == ENGINE && !busy[pass_local]))
    else $error("%m: pass for a channel in flight or with its loop update outstanding");
  a_one_load: assert property (@(posedge i_clk)
      !i_rst_n || !(o_ctx_rd_req && i_ctx_rd_gnt) || !busy[o_ctx_rd_ch])
    else $error("%m: context load for a channel in flight or with its loop update outstanding");

  c_back_to_back: cover property (@(posedge i_clk)
      i_rst_n && pass_take && out_r != '0);
  c_after_update: cover property (@(posedge i_clk)
      i_rst_n && pass_take && updated_r[pass_local]);
  // verilog_format: on

endmodule
