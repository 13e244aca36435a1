// Token merge: tic tokens of all engines, completed with the loop fields
//
// Every engine hands in at most one token a cycle and must never wait, so
// each has a small FIFO of its own, of which notes may fill all but one entry
// and the entry left over is kept for a pass token. A round robin takes one
// token a cycle. A snapshot looks up its channel's loop fields in the loop
// table, and the token leaves for the assembler when the answer is in.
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

  // Engine queues
  logic        [NUM_ENGINES-1:0]              queue_ready;
  logic        [NUM_ENGINES-1:0]              queue_valid;
  logic        [NUM_ENGINES-1:0][TOKEN_W-1:0] queue_data;
  logic        [NUM_ENGINES-1:0][COUNT_W-1:0] queue_count;
  logic        [NUM_ENGINES-1:0]              queue_pop;
  logic        [NUM_ENGINES-1:0]              queue_urgent;
  logic        [NUM_ENGINES-1:0]              queue_go;
  logic        [MEAS_FREE_W-1:0]              in_flight;
  logic                                       room;

  // Round robin
  logic        [NUM_ENGINES-1:0]              rr_mask_r;
  logic        [NUM_ENGINES-1:0]              masked;
  logic        [NUM_ENGINES-1:0]              candidates;
  logic        [NUM_ENGINES-1:0]              grant;
  meas_token_t                                granted;

  // Lookup pipeline
  logic        [LOOK_STAGES-1:0]              stage_valid_r;
  meas_token_t [LOOK_STAGES-1:0]              stage_token_r;
  logic                                       look_valid;
  logic                                       look_found;
  logic        [           15:0]              look_word0;
  logic        [           63:0]              look_rho;
  logic                                       out_valid_r;
  meas_token_t                                out_token_r;

  // One queue per engine; the last entry is kept for a pass token
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_queue
    grd_fifo #(
        .WIDTH(TOKEN_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_token_valid[e]),
        .o_ready(queue_ready[e]),
        .i_data (TOKEN_W'(i_token[e])),
        .o_valid(queue_valid[e]),
        .i_ready(queue_pop[e]),
        .o_data (queue_data[e]),
        .o_count(queue_count[e])
    );

    assign o_token_room[e] = 32'(queue_count[e]) + 32'(i_token_valid[e]) <= QUEUE_DEPTH - 2;
    assign queue_urgent[e] = 32'(queue_count[e]) >= QUEUE_DEPTH - 1;
  end

  // Tokens wait while the assembler's record queue has no room for them, so
  // a burst of notes loses no record. Two entries stay free for the closing
  // records of the open tics. A queue that is about to fill goes on all the
  // same, because its engine never waits.
  assign in_flight  = MEAS_FREE_W'($countones({stage_valid_r, out_valid_r}));
  assign room       = i_free > in_flight + MEAS_FREE_W'(MEAS_OPEN);
  assign queue_go   = queue_valid & (room ? '1 : queue_urgent);

  // One token a cycle, from the engine after the last one served
  assign masked     = queue_go & rr_mask_r;
  assign candidates = |masked ? masked : queue_go;
  assign grant      = candidates & (~candidates + 1'b1);
  assign queue_pop  = grant;

  always_comb begin
    granted = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (grant[e]) begin
        granted = meas_token_t'(queue_data[e]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '0;
    end else if (|queue_go) begin
      rr_mask_r <= ~(grant | (grant - 1'b1));
    end
  end

  // Lookup of the loop fields, answered two cycles after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LOOK_STAGES-2:0], |grant};
    end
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
        i_token_valid[e] |-> queue_ready[e])
      else $error("%m: token of engine %0d found its queue full", e);
  end
  a_look_in_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      look_valid |-> stage_valid_r[LOOK_STAGES-1] && stage_token_r[LOOK_STAGES-1].snap)
    else $error("%m: loop fields out of step with their token");
  // verilog_format: on

endmodule
