// Token merge: tic tokens of all engines, completed with the loop fields
//
// The tokens of a pass come from an engine that never waits, so each engine
// has a small FIFO for them. Notes and withdrawals can wait in channel
// control, so each engine has one register for them, and a note is taken only
// while the assembler has room for its record. A round robin takes one token
// a cycle, pass tokens first. A snapshot looks up its channel's loop fields in
// the loop table, and the token leaves for the assembler when the answer is in.
module grd_meas_merge
  import grd_pkg::*;
#(
    parameter int NUM_CHANNELS = SMALL_CHANNELS,
    parameter int NUM_ENGINES  = SMALL_ENGINES,
    parameter int QUEUE_DEPTH  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tokens from the engines' schedulers
    input  logic        [NUM_ENGINES-1:0] i_token_valid,
    input  meas_token_t [NUM_ENGINES-1:0] i_token,
    output logic        [NUM_ENGINES-1:0] o_token_room,

    // Blocks of the open tics
    input logic [MEAS_OPEN-1:0][SMP_IDX_W-1:0] i_open_index,

    // Loop fields: completed dump records and runs started
    input logic                         i_rec_valid,
    input dump_rec_t                    i_rec,
    input logic      [NUM_CHANNELS-1:0] i_start,

    // Tokens to the assembler, and the free entries of its record queue
    output logic                          o_token_valid,
    output meas_token_t                   o_token,
    input  logic        [MEAS_FREE_W-1:0] i_free
);

  localparam int TOKEN_W = $bits(meas_token_t);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int LOOK_STAGES = 3;

  // A withdrawal carries neither a snapshot nor a reason
  function automatic logic withdrawn(logic snap, logic [2:0] reason);
    return !snap && reason == 3'd0;
  endfunction

  // Pass token queues and note registers of the engines
  logic        [NUM_ENGINES-1:0]              queue_push;
  logic        [NUM_ENGINES-1:0]              queue_ready;
  logic        [NUM_ENGINES-1:0]              queue_valid;
  logic        [NUM_ENGINES-1:0][TOKEN_W-1:0] queue_data;
  logic        [NUM_ENGINES-1:0][COUNT_W-1:0] queue_count;
  logic        [NUM_ENGINES-1:0]              queue_pop;
  logic        [NUM_ENGINES-1:0]              queue_urgent;
  meas_token_t [NUM_ENGINES-1:0]              queue_head;
  logic        [NUM_ENGINES-1:0]              queue_void;
  logic        [NUM_ENGINES-1:0]              queue_go;
  logic        [NUM_ENGINES-1:0]              note_push;
  logic        [NUM_ENGINES-1:0]              note_valid_r;
  meas_token_t [NUM_ENGINES-1:0]              note_r;
  logic        [NUM_ENGINES-1:0]              note_void;
  logic        [NUM_ENGINES-1:0]              note_go;
  logic        [NUM_ENGINES-1:0]              note_pop;
  logic        [MEAS_FREE_W-1:0]              in_flight;
  logic                                       room;

  // Round robin, pass tokens ahead of notes
  logic        [NUM_ENGINES-1:0]              rr_mask_r;
  logic        [NUM_ENGINES-1:0]              note_mask_r;
  logic        [NUM_ENGINES-1:0]              masked;
  logic        [NUM_ENGINES-1:0]              candidates;
  logic        [NUM_ENGINES-1:0]              grant;
  logic        [NUM_ENGINES-1:0]              note_masked;
  logic        [NUM_ENGINES-1:0]              note_candidates;
  logic        [NUM_ENGINES-1:0]              note_grant;
  meas_token_t                                granted;

  // Lookup pipeline
  logic        [LOOK_STAGES-1:0]              stage_valid_r;
  logic        [  LOOK_STAGES:0]              stage_rec;
  meas_token_t [LOOK_STAGES-1:0]              stage_token_r;
  logic                                       look_valid;
  logic                                       look_found;
  logic        [           15:0]              look_word0;
  logic        [           63:0]              look_rho;
  logic                                       out_valid_r;
  meas_token_t                                out_token_r;

  // Each engine's pass tokens queue up, and its notes take one register
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_queue
    assign queue_push[e] = i_token_valid[e] && i_token[e].pass;
    assign note_push[e]  = i_token_valid[e] && !i_token[e].pass;

    grd_fifo #(
        .WIDTH(TOKEN_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(queue_push[e]),
        .o_ready(queue_ready[e]),
        .i_data (TOKEN_W'(i_token[e])),
        .o_valid(queue_valid[e]),
        .i_ready(queue_pop[e]),
        .o_data (queue_data[e]),
        .o_count(queue_count[e])
    );

    assign queue_urgent[e] = 32'(queue_count[e]) >= QUEUE_DEPTH - 1;
    assign queue_head[e] = meas_token_t'(queue_data[e]);
    assign queue_void[e] = withdrawn(queue_head[e].snap, queue_head[e].reason);
    assign note_void[e] = withdrawn(note_r[e].snap, note_r[e].reason);

    // Channel control registers its note before we see it, so we offer room
    // only while no note is on its way
    assign o_token_room[e] = !note_valid_r[e] && !note_push[e];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      note_valid_r <= '0;
    end else begin
      note_valid_r <= (note_valid_r & ~note_pop) | note_push;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (note_push[e]) begin
        note_r[e] <= i_token[e];
      end
    end
  end

  // Record tokens wait while the assembler's record queue has no room for
  // them, and two entries stay free for the closing records of the open tics.
  // A note waits as long as it takes. A pass token queue that is about to fill
  // goes on all the same, because its engine never waits, and such a token
  // alone can then find the record queue full. Withdrawals make no record.
  assign in_flight       = MEAS_FREE_W'($countones(stage_rec));
  assign room            = i_free > in_flight + MEAS_FREE_W'(MEAS_OPEN);
  assign queue_go        = queue_valid & (room ? '1 : (queue_urgent | queue_void));
  assign note_go         = note_valid_r & (room ? '1 : note_void);

  // One token a cycle, from the engine after the last one served
  assign masked          = queue_go & rr_mask_r;
  assign candidates      = |masked ? masked : queue_go;
  assign grant           = candidates & (~candidates + 1'b1);
  assign note_masked     = note_go & note_mask_r;
  assign note_candidates = |note_masked ? note_masked : note_go;
  assign note_grant      = |queue_go ? '0 : note_candidates & (~note_candidates + 1'b1);
  assign queue_pop       = grant;
  assign note_pop        = note_grant;

  always_comb begin
    granted = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (grant[e]) begin
        granted = queue_head[e];
      end
      if (note_grant[e]) begin
        granted = note_r[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r   <= '0;
      note_mask_r <= '0;
    end else begin
      if (|queue_go) begin
        rr_mask_r <= ~(grant | (grant - 1'b1));
      end
      if (|note_grant) begin
        note_mask_r <= ~(note_grant | (note_grant - 1'b1));
      end
    end
  end

  // Lookup of the loop fields, answered two cycles after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LOOK_STAGES-2:0], |{grant, note_grant}};
    end
  end

  always_comb begin
    for (int k = 0; k < LOOK_STAGES; k++) begin
      stage_rec[k] = stage_valid_r[k] && !withdrawn(stage_token_r[k].snap, stage_token_r[k].reason);
    end
    stage_rec[LOOK_STAGES] = out_valid_r && !withdrawn(out_token_r.snap, out_token_r.reason);
  end

  always_ff @(posedge i_clk) begin
    stage_token_r <= {stage_token_r[LOOK_STAGES-2:0], granted};
  end

  grd_meas_loop #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_loop_fields (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rec_valid (i_rec_valid),
      .i_rec       (i_rec),
      .i_start     (i_start),
      .i_look_valid(i_rst_n && stage_valid_r[0] && stage_token_r[0].snap),
      .i_look_ch   (stage_token_r[0].ch),
      .i_look_block(i_open_index[stage_token_r[0].slot][SMP_IDX_W-1:8]),
      .o_look_valid(look_valid),
      .o_found     (look_found),
      .o_word0     (look_word0),
      .o_rho       (look_rho)
  );

  // Token with its loop fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= stage_valid_r[LOOK_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    out_token_r <= stage_token_r[LOOK_STAGES-1];
    if (look_valid && look_found) begin
      out_token_r.loop_valid <= 1'b1;
      out_token_r.loop_word0 <= look_word0;
      out_token_r.rho        <= look_rho;
    end
  end

  assign o_token_valid = out_valid_r;
  assign o_token       = out_token_r;

  // Merge checks
  // verilog_format: off
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_check
    a_never_full: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_push[e] |-> queue_ready[e])
      else $error("%m: pass token of engine %0d found its queue full", e);
    a_note_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        note_push[e] |-> !note_valid_r[e])
      else $error("%m: note of engine %0d arrived at a full note register", e);
  end
  a_note_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |note_grant |-> room || withdrawn(granted.snap, granted.reason))
    else $error("%m: note taken without room for its record");
  a_look_in_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_valid |-> stage_valid_r[LOOK_STAGES-1] && stage_token_r[LOOK_STAGES-1].snap)
    else $error("%m: loop fields out of step with their token");
  // verilog_format: on

endmodule
