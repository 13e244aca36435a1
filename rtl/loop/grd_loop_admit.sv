// Loop engine admission: dumps in round robin and the stage of each in flight
//
// We take a dump every 16 cycles at most, from the first engine with one
// ready after the engine taken last, and give it the next slot. A shift
// register then carries each dump's stage and slot tag through the schedule,
// and the dump is done when it reaches ST_DONE. We also track which channels
// have a dump in flight, to check that a channel never has two.
module grd_loop_admit
  import grd_pkg::*;
  import grd_loop_pkg::*;
#(
    parameter int NUM_ENGINES  = LARGE_ENGINES,
    parameter int NUM_CHANNELS = LARGE_CHANNELS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dumps from the engines' FIFOs
    input  logic  [NUM_ENGINES-1:0] i_dump_valid,
    output logic  [NUM_ENGINES-1:0] o_dump_ready,
    input  dump_t [NUM_ENGINES-1:0] i_dump,

    // Admitted dump and its slot
    output logic               o_admit,
    output dump_t              o_dump,
    output logic  [SLOT_W-1:0] o_slot,

    // Stages and slot tags of the dumps in flight
    output logic [STAGES:1]             o_stage,
    output logic [STAGES:1][SLOT_W-1:0] o_tag,

    // Dump done, with its channel
    output logic            o_done,
    input  logic [CH_W-1:0] i_done_ch
);

  localparam int ENG_IDX_W = NUM_ENGINES > 1 ? $clog2(NUM_ENGINES) : 1;
  localparam int ENG_SLOTS = 1 << ENG_IDX_W;
  localparam int CH_IDX_W = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1;
  localparam int GAP_W = $clog2(LOOP_DUMP_INTERVAL);
  localparam logic [GAP_W-1:0] GAP_LAST = GAP_W'(LOOP_DUMP_INTERVAL - 1);

  // Admission, round robin from the engine after the last one taken
  logic  [ENG_IDX_W-1:0]             rr_r;
  logic  [ENG_IDX_W-1:0]             pick;
  logic                              pick_valid;
  logic  [ENG_SLOTS-1:0]             dump_valid;
  dump_t [ENG_SLOTS-1:0]             dump_all;
  logic  [    GAP_W-1:0]             gap_r;
  logic  [     SLOT_W:0]             used_r;
  logic                              open;
  logic                              admit;
  logic  [     STAGES:1]             stage_r;
  logic  [     STAGES:1][SLOT_W-1:0] tag_r;
  logic  [   SLOT_W-1:0]             wr_ptr_r;
  logic                              done;

  always_comb begin
    dump_valid = '0;
    dump_all   = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dump_valid[e] = i_dump_valid[e];
      dump_all[e]   = i_dump[e];
    end
  end

  always_comb begin
    pick = rr_r;
    pick_valid = 1'b0;
    for (int k = NUM_ENGINES - 1; k >= 0; k--) begin
      logic [ENG_IDX_W:0] e;
      e = {1'b0, rr_r} + (ENG_IDX_W + 1)'(k);
      if (e >= (ENG_IDX_W + 1)'(NUM_ENGINES)) begin
        e -= (ENG_IDX_W + 1)'(NUM_ENGINES);
      end
      if (dump_valid[e[ENG_IDX_W-1:0]]) begin
        pick = e[ENG_IDX_W-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  assign open   = i_rst_n && gap_r == '0;
  assign admit  = open && pick_valid;
  assign o_dump = dump_all[pick];

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_dump_ready
    assign o_dump_ready[e] = open && pick == ENG_IDX_W'(e);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r  <= '0;
      gap_r <= '0;
    end else begin
      if (admit) begin
        rr_r  <= int'(pick) == NUM_ENGINES - 1 ? '0 : pick + 1'b1;
        gap_r <= GAP_LAST;
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  // Stage of each admitted dump and its slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-1:1], admit};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1] <= wr_ptr_r;
    for (int s = 2; s <= STAGES; s++) begin
      tag_r[s] <= tag_r[s-1];
    end
  end

  // The stage flops take their reset only at the first clock edge, so the
  // RAM enables that they drive are gated by the reset as well. They are then
  // low from its first cycle, whatever the unreset tags and slots hold.
  assign done = i_rst_n && stage_r[ST_DONE];

  // At most five dumps are in flight (ST_DONE over 16), so a slot is always
  // free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      used_r   <= '0;
    end else begin
      if (admit) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      used_r <= used_r + (SLOT_W + 1)'(admit) - (SLOT_W + 1)'(done);
    end
  end

  assign o_admit = admit;
  assign o_slot  = wr_ptr_r;
  assign o_stage = stage_r;
  assign o_tag   = tag_r;
  assign o_done  = done;

  // Channels with a dump in the engine
  logic [NUM_CHANNELS-1:0] in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (admit && int'(o_dump.ch) == c) begin
          in_flight_r[c] <= 1'b1;
        end else if (done && int'(i_done_ch) == c) begin
          in_flight_r[c] <= 1'b0;
        end
      end
    end
  end

  // Admission invariants
  // verilog_format: off
  a_one_per_channel: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> int'(o_dump.ch) < NUM_CHANNELS && !in_flight_r[CH_IDX_W'(o_dump.ch)])
    else $error("%m: a second dump of a channel admitted before its update returned");
  a_done_in_flight: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done |-> in_flight_r[CH_IDX_W'(i_done_ch)] && used_r != '0)
    else $error("%m: a dump finished that was not in flight");
  a_admission_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |=> !admit [* (LOOP_DUMP_INTERVAL - 1)])
    else $error("%m: two dumps admitted less than 16 cycles apart");
  a_slot_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      admit |-> used_r < (SLOT_W + 1)'(SLOTS))
    else $error("%m: a dump admitted with no free slot");
  a_one_dump_taken: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(o_dump_ready & i_dump_valid))
    else $error("%m: two dumps taken in one cycle");
  // verilog_format: on

endmodule
