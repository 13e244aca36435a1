// Token passage through grd_meas_merge: every token given leaves once,
// unchanged and in time. Besides the ports we watch the engines' pass token
// queues and note registers fill, where a token could be lost.
module grd_meas_merge_props
  import grd_pkg::*;
#(
    parameter  int NUM_CHANNELS = SMALL_CHANNELS,
    parameter  int NUM_ENGINES  = SMALL_ENGINES,
    parameter  int TRACKED      = MEAS_OPEN * NUM_CHANNELS,
    localparam int PASS_GAP     = 4,
    localparam int ROOM_FREE    = 7,
    localparam int PASS_CYCLES  = 8 * NUM_ENGINES + 8,
    localparam int AGE_W        = $clog2(PASS_CYCLES + 2),
    localparam int KEY_W        = 1 + CH_W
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
    input logic [NUM_ENGINES-1:0] i_note_valid,

    // Slot and channel of the token the proof follows
    input logic [KEY_W-1:0] i_track
);

  logic        [    TRACKED-1:0][KEY_W-1:0] key_r;
  logic        [    TRACKED-1:0]            held_r;
  meas_token_t [    TRACKED-1:0]            kept_r;
  logic        [    TRACKED-1:0][AGE_W-1:0] age_r;
  logic        [NUM_ENGINES-1:0]            room_r;
  logic        [NUM_ENGINES-1:0][      4:0] gap_r;
  logic                                     roomy;

  // The fields that must leave as they came. The merge writes the loop fields
  // of a snapshot, so only those are left out.
  function automatic meas_token_t passage(meas_token_t token);
    meas_token_t kept;
    kept = token;
    if (token.snap) begin
      kept.loop_valid = 1'b0;
      kept.loop_word0 = '0;
      kept.rho        = '0;
    end
    return kept;
  endfunction

  function automatic logic [KEY_W-1:0] key_of(meas_token_t token);
    return {token.slot, token.ch};
  endfunction

  assign roomy = 32'(i_free) >= ROOM_FREE;

  // Every slot and channel has a tracker of its own in a simulation. The proof
  // has one, and picks its slot and channel freely through i_track during
  // reset, so it stands for every token.
  for (genvar k = 0; k < TRACKED; k++) begin : g_key
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
`ifdef SYNTHESIS
        key_r[k] <= i_track;
`else
        key_r[k] <= {1'(k / NUM_CHANNELS), CH_W'(k % NUM_CHANNELS)};
`endif
      end
    end
  end

  // Tracked tokens inside the merge, and the cycles they have waited since the
  // assembler last lacked room
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      age_r  <= '0;
    end else begin
      for (int k = 0; k < TRACKED; k++) begin
        if (!roomy) begin
          age_r[k] <= '0;
        end else if (held_r[k] && age_r[k] != '1) begin
          age_r[k] <= age_r[k] + 1'b1;
        end
        if (o_token_valid && key_of(o_token) == key_r[k]) begin
          held_r[k] <= 1'b0;
          age_r[k]  <= '0;
        end
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (i_token_valid[e] && key_of(i_token[e]) == key_r[k]) begin
            held_r[k] <= 1'b1;
            age_r[k]  <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TRACKED; k++) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (i_token_valid[e] && key_of(i_token[e]) == key_r[k]) begin
          kept_r[k] <= passage(i_token[e]);
        end
      end
    end
  end

  // Pass gaps and offered room
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= '0;
      gap_r  <= '0;
    end else begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (i_token_valid[e] && i_token[e].pass) begin
          gap_r[e] <= 5'(PASS_GAP - 1);
        end else if (gap_r[e] != '0) begin
          gap_r[e] <= gap_r[e] - 1'b1;
        end
      end
      room_r <= o_token_room;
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
          || (32'(i_token[e].ch) < NUM_CHANNELS && i_token[e].ch % CH_W'(NUM_ENGINES) == CH_W'(e)))
      else $error("%m: token of another engine's channel");
    am_note_room: assume property (@(posedge i_clk)
        !i_rst_n || !i_token_valid[e] || i_token[e].pass || room_r[e])
      else $error("%m: note given without room offered");
    am_pass_gap: assume property (@(posedge i_clk)
        !i_rst_n || !(i_token_valid[e] && i_token[e].pass) || gap_r[e] == '0)
      else $error("%m: pass tokens of one engine closer than PASS_GAP cycles");
    for (genvar k = 0; k < TRACKED; k++) begin : g_key
      am_token_once: assume property (@(posedge i_clk)
          !i_rst_n || !i_token_valid[e] || key_of(i_token[e]) != key_r[k] || !held_r[k])
        else $error("%m: token given again while the last one is inside");
    end
  end
  // verilog_format: on

  // verilog_format: off
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    a_queue_room: assert property (@(posedge i_clk)
        !i_rst_n || !i_queue_push[e] || i_queue_ready[e])
      else $error("%m: pass token of engine %0d lost at its full queue", e);
    a_note_room: assert property (@(posedge i_clk)
        !i_rst_n || !i_note_push[e] || !i_note_valid[e])
      else $error("%m: note of engine %0d written over a waiting note", e);
  end
  a_passed_known: assert property (@(posedge i_clk)
      !i_rst_n || !o_token_valid || 32'(o_token.ch) < NUM_CHANNELS)
    else $error("%m: token left for a channel past NUM_CHANNELS");
  for (genvar k = 0; k < TRACKED; k++) begin : g_track
    a_passed_once: assert property (@(posedge i_clk)
        !i_rst_n || !o_token_valid || key_of(o_token) != key_r[k]
          || (held_r[k] && passage(o_token) == kept_r[k]))
      else $error("%m: token left that was not given, left twice or changed");
    a_passed_in_time: assert property (@(posedge i_clk)
        !i_rst_n || 32'(age_r[k]) <= PASS_CYCLES)
      else $error("%m: token held too long while the assembler had room");
  end

  c_note_late: cover property (@(posedge i_clk)
      i_rst_n && o_token_valid && !o_token.pass && key_of(o_token) == key_r[0]
        && 32'(age_r[0]) >= 12);
  c_pass_late: cover property (@(posedge i_clk)
      i_rst_n && o_token_valid && o_token.pass && key_of(o_token) == key_r[0]
        && 32'(age_r[0]) >= 8);
  // verilog_format: on

endmodule
