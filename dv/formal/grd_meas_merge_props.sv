// Token passage through grd_meas_merge: every token given leaves once,
// unchanged and in time. Besides the ports we watch the engines' pass token
// queues and note registers fill, where a token could be lost.
module grd_meas_merge_props
  import grd_pkg::*;
#(
    parameter  int NUM_CHANNELS = SMALL_CHANNELS,
    parameter  int NUM_ENGINES  = SMALL_ENGINES,
    localparam int PASS_GAP     = 4,
    localparam int ROOM_FREE    = 7,
    localparam int PASS_CYCLES  = 8 * NUM_ENGINES + 8,
    localparam int CH_CHECK_W   = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic        [NUM_ENGINES-1:0] i_token_valid,
    input meas_token_t [NUM_ENGINES-1:0] i_token,
    input logic        [NUM_ENGINES-1:0] o_token_room,
    input logic                          o_token_valid,
    input meas_token_t                   o_token,
    input logic        [MEAS_FREE_W-1:0] i_free,

    // Pass token queues and note registers inside
    input logic [NUM_ENGINES-1:0] i_queue_push,
    input logic [NUM_ENGINES-1:0] i_queue_ready,
    input logic [NUM_ENGINES-1:0] i_note_push,
    input logic [NUM_ENGINES-1:0] i_note_valid
);

  typedef struct packed {
    logic       pass;
    logic       snap;
    logic [2:0] reason;
  } kind_t;

  logic  [  MEAS_OPEN-1:0][NUM_CHANNELS-1:0]      held_r;
  kind_t [  MEAS_OPEN-1:0][NUM_CHANNELS-1:0]      kind_r;
  logic  [  MEAS_OPEN-1:0][NUM_CHANNELS-1:0][4:0] age_r;
  logic  [NUM_ENGINES-1:0]                        room_r;
  logic  [NUM_ENGINES-1:0][             4:0]      gap_r;
  logic  [ CH_CHECK_W-1:0]                        out_ch;
  logic                                           roomy;

  assign out_ch = o_token.ch[CH_CHECK_W-1:0];
  assign roomy  = 32'(i_free) >= ROOM_FREE;

  // Tokens inside the merge, and their age in cycles with room behind it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      age_r  <= '0;
      room_r <= '0;
      gap_r  <= '0;
    end else begin
      for (int s = 0; s < MEAS_OPEN; s++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (held_r[s][c] && roomy && age_r[s][c] != '1) begin
            age_r[s][c] <= age_r[s][c] + 1'b1;
          end
        end
      end
      if (o_token_valid) begin
        held_r[o_token.slot][out_ch] <= 1'b0;
        age_r[o_token.slot][out_ch]  <= '0;
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (i_token_valid[e]) begin
          held_r[i_token[e].slot][i_token[e].ch[CH_CHECK_W-1:0]] <= 1'b1;
          age_r[i_token[e].slot][i_token[e].ch[CH_CHECK_W-1:0]]  <= '0;
        end
        if (i_token_valid[e] && i_token[e].pass) begin
          gap_r[e] <= 5'(PASS_GAP - 1);
        end else if (gap_r[e] != '0) begin
          gap_r[e] <= gap_r[e] - 1'b1;
        end
      end
      room_r <= o_token_room;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (i_token_valid[e]) begin
        kind_r[i_token[e].slot][i_token[e].ch[CH_CHECK_W-1:0]] <= {
          i_token[e].pass, i_token[e].snap, i_token[e].reason
        };
      end
    end
  end

  // Environment: each engine gives tokens of its own channels, a channel's
  // token for a slot is not given again while the last one is inside, a note
  // only after a cycle with room offered, and pass tokens of one engine come
  // at least PASS_GAP cycles apart, as passes do
  // verilog_format: off
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine_rules
    am_token_channel: assume property (@(posedge i_clk)
        !i_rst_n || !i_token_valid[e]
          || (32'(i_token[e].ch) < NUM_CHANNELS && 32'(i_token[e].ch) % NUM_ENGINES == e
            && !held_r[i_token[e].slot][i_token[e].ch[CH_CHECK_W-1:0]]))
      else $error("%m: token of another engine's channel, or given again while inside");
    am_note_room: assume property (@(posedge i_clk)
        !i_rst_n || !i_token_valid[e] || i_token[e].pass || room_r[e])
      else $error("%m: note given without room offered");
    am_pass_gap: assume property (@(posedge i_clk)
        !i_rst_n || !(i_token_valid[e] && i_token[e].pass) || gap_r[e] == '0)
      else $error("%m: pass tokens of one engine closer than PASS_GAP cycles");
  end
  // verilog_format: on

  // verilog_format: off
  a_passed_once: assert property (@(posedge i_clk)
      !i_rst_n || !o_token_valid
        || (32'(o_token.ch) < NUM_CHANNELS && held_r[o_token.slot][out_ch]
          && kind_r[o_token.slot][out_ch] == {o_token.pass, o_token.snap, o_token.reason}))
    else $error("%m: token left that was not given, left twice or changed");
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    a_queue_room: assert property (@(posedge i_clk)
        !i_rst_n || !i_queue_push[e] || i_queue_ready[e])
      else $error("%m: pass token of engine %0d lost at its full queue", e);
    a_note_room: assert property (@(posedge i_clk)
        !i_rst_n || !i_note_push[e] || !i_note_valid[e])
      else $error("%m: note of engine %0d written over a waiting note", e);
  end
  for (genvar s = 0; s < MEAS_OPEN; s++) begin : g_slot
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
      a_passed_in_time: assert property (@(posedge i_clk)
          !i_rst_n || 32'(age_r[s][c]) <= PASS_CYCLES)
        else $error("%m: token held too long while the assembler had room");
    end
  end

  c_both_engines: cover property (@(posedge i_clk)
      i_rst_n && o_token_valid && o_token.pass && 32'($countones(held_r)) >= 3);
  // verilog_format: on

endmodule
