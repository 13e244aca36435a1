// Pass starts and loop updates seen inside the large top, bound onto the engines and the loop engine

package grd_probe_pkg;
  import grd_pkg::*;

  // Pass starts in the order the engines took them
  typedef struct {
    int unsigned     ch;
    longint unsigned block;
    realtime         t;
  } grd_pass_event_t;

  grd_pass_event_t passes[$];

  // Loop engine: time each channel's dump was taken, and the figures of the updates
  realtime taken_at[MAX_CHANNELS];
  bit in_loop[MAX_CHANNELS];
  realtime worst_update = 0;
  int unsigned updates = 0;
  int unsigned dumps = 0;
  int unsigned second_dump = 0;
  int unsigned stray_updates = 0;
  realtime last_take = 0;
  realtime shortest_gap = 1.0e9;
endpackage

module grd_pass_probe
  import grd_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_pass_valid,
    input logic     o_pass_ready,
    input pass_in_t i_pass
);
  always @(posedge i_clk) begin
    if (i_rst_n && i_pass_valid && o_pass_ready)
      grd_probe_pkg::passes.push_back('{ch: i_pass.ch, block: 64'(i_pass.block), t: $realtime});
  end
endmodule

module grd_loop_probe
  import grd_pkg::*;
#(
    parameter int NUM_ENGINES = 4
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic      [NUM_ENGINES-1:0] i_dump_valid,
    input logic      [NUM_ENGINES-1:0] o_dump_ready,
    input dump_t     [NUM_ENGINES-1:0] i_dump,
    input logic                        o_upd_valid,
    input loop_upd_t                   o_upd
);
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (i_dump_valid[e] && o_dump_ready[e]) begin
          int ch;
          ch = i_dump[e].ch;
          if (grd_probe_pkg::in_loop[ch]) grd_probe_pkg::second_dump++;
          grd_probe_pkg::in_loop[ch]  = 1;
          grd_probe_pkg::taken_at[ch] = $realtime;
          if (grd_probe_pkg::dumps != 0 && $realtime - grd_probe_pkg::last_take < grd_probe_pkg::shortest_gap)
            grd_probe_pkg::shortest_gap = $realtime - grd_probe_pkg::last_take;
          grd_probe_pkg::last_take = $realtime;
          grd_probe_pkg::dumps++;
        end
      end
      if (o_upd_valid) begin
        int ch;
        ch = o_upd.ch;
        if (!grd_probe_pkg::in_loop[ch]) grd_probe_pkg::stray_updates++;
        else if ($realtime - grd_probe_pkg::taken_at[ch] > grd_probe_pkg::worst_update)
          grd_probe_pkg::worst_update = $realtime - grd_probe_pkg::taken_at[ch];
        grd_probe_pkg::in_loop[ch] = 0;
        grd_probe_pkg::updates++;
      end
    end
  end
endmodule

bind grd_engine grd_pass_probe u_pass_probe (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_pass_valid(i_pass_valid),
    .o_pass_ready(o_pass_ready),
    .i_pass      (i_pass)
);

bind grd_loop grd_loop_probe #(
    .NUM_ENGINES(NUM_ENGINES)
) u_loop_probe (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_dump_valid(i_dump_valid),
    .o_dump_ready(o_dump_ready),
    .i_dump      (i_dump),
    .o_upd_valid (o_upd_valid),
    .o_upd       (o_upd)
);
