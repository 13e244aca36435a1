// Array-mode head of the ingest: pairing, rounds, array count and up/down
//
// In array mode we decide for every element at once, once per frame of four
// slots. The next sample of each element is found in the frame's third cycle,
// and in its last cycle a round is taken when every tag agrees. While the
// array aligns the older samples are discarded instead, and while it is down
// every element is drained. A round's samples leave in the next frame, element
// k in slot k, all with the round's index. We count the samples taken from the
// reference element (or the lowest live one), and the count feeds the time
// base while no beam is being written.
module grd_array_pair
  import grd_pkg::*;
#(
    parameter int NUM_PORTS     = LARGE_PORTS,
    parameter int FIFO_DEPTH    = 16,
    parameter int DOWN_DELAY    = 24,
    parameter int ENABLE_GUARD  = 16,
    parameter int DISABLE_GUARD = 32
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [   PORT_W-1:0] i_slot,
    input logic                 i_en,
    input logic [   PORT_W-1:0] i_ref_port,
    input logic [SMP_IDX_W-1:0] i_time,

    // Element FIFOs and head state
    input  logic      [NUM_PORTS-1:0]                 i_fifo_valid,
    input  fe_entry_t [NUM_PORTS-1:0]                 i_fifo_data,
    input  logic      [NUM_PORTS-1:0]                 i_live,
    input  logic      [NUM_PORTS-1:0]                 i_lost,
    input  logic      [NUM_PORTS-1:0]                 i_await,
    input  logic      [NUM_PORTS-1:0]                 i_in_reset,
    input  logic      [NUM_PORTS-1:0][DROP_RUN_W-1:0] i_inserted,
    output logic      [NUM_PORTS-1:0]                 o_pop,
    output logic      [NUM_PORTS-1:0]                 o_insert,
    output logic      [NUM_PORTS-1:0]                 o_skip,
    output logic      [NUM_PORTS-1:0]                 o_go_live,
    output logic      [NUM_PORTS-1:0]                 o_clear_await,
    output logic      [NUM_PORTS-1:0][DROP_RUN_W-1:0] o_drops,
    output logic                                      o_active,
    output logic                                      o_leave,

    // Sample of the current slot
    output logic                 o_emit_valid,
    output logic                 o_emit_erased,
    output logic [    RAW_W-1:0] o_emit_i,
    output logic [    RAW_W-1:0] o_emit_q,
    output logic                 o_emit_mark,
    output logic                 o_emit_first,
    output logic [    TAG_W-1:0] o_emit_tag,
    output logic [SMP_IDX_W-1:0] o_emit_index,

    // Array state, time base source and events
    output logic                 o_up,
    output logic                 o_unpaired,
    output logic                 o_port_down,
    output logic                 o_time_valid,
    output logic [SMP_IDX_W-1:0] o_time,
    output logic [   PORT_W-1:0] o_count_element,
    output logic                 o_count_live,
    output logic                 o_evt_down,
    output logic                 o_evt_pair_error
);

  localparam int GUARD_W = $clog2(DISABLE_GUARD + 1);
  localparam int INSERTED_FULL = FIFO_DEPTH;
  localparam logic [PORT_W-1:0] SNAP_SLOT = PORT_W'(TDM_SLOTS - 2);
  localparam logic [PORT_W-1:0] DECIDE_SLOT = PORT_W'(TDM_SLOTS - 1);
  localparam int SETTLE_CYCLES = 3;

  typedef enum logic [2:0] {
    ARR_OFF       = 3'd0,
    ARR_ENABLING  = 3'd1,
    ARR_DOWN      = 3'd2,
    ARR_UP        = 3'd3,
    ARR_DISABLING = 3'd4
  } arr_state_e;

  // One element's sample of a round
  typedef struct packed {
    logic             erased;
    logic [RAW_W-1:0] i;
    logic [RAW_W-1:0] q;
    logic             mark;
    logic [TAG_W-1:0] tag;
  } round_smp_t;

  arr_state_e                              state_r;
  arr_state_e                              state_nxt;
  logic                                    en_r;
  logic        [   GUARD_W-1:0]            guard_r;
  logic                                    guard_done;
  logic                                    frame_end;

  // Next sample of each element, found one cycle ahead of the decision
  logic        [ NUM_PORTS-1:0]            snap_has_r;
  logic        [ NUM_PORTS-1:0]            snap_insert_r;
  logic        [ NUM_PORTS-1:0]            snap_restart_r;
  logic        [ NUM_PORTS-1:0][TAG_W-1:0] snap_tag_r;

  // Decision
  logic                                    decide;
  logic                                    draining;
  logic        [ NUM_PORTS-1:0]            ready;
  logic        [ NUM_PORTS-1:0]            has;
  logic        [ NUM_PORTS-1:0]            restart;
  logic        [ NUM_PORTS-1:0]            behind;
  logic                                    all_has;
  logic                                    all_ready;
  logic                                    tags_equal;
  logic                                    can_up;
  logic                                    take_round;
  logic                                    pair_error;
  logic        [ NUM_PORTS-1:0]            take;
  logic        [ NUM_PORTS-1:0]            discard_restart;
  logic signed [     TAG_W-1:0]            offset          [NUM_PORTS];
  logic signed [     TAG_W-1:0]            lead;
  logic        [ TDM_SLOTS-1:0]            ready_pad;
  logic        [ TDM_SLOTS-1:0]            take_pad;
  logic        [ TDM_SLOTS-1:0]            restart_pad;

  // Round emitted in the next frame
  logic                                    round_valid_r;
  logic                                    round_first_r;
  logic        [ SMP_IDX_W-1:0]            round_index_r;
  round_smp_t  [ TDM_SLOTS-1:0]            round_r;

  // Array count and what the time base sees
  logic        [ SMP_IDX_W-1:0]            count_r;
  logic        [ SMP_IDX_W-1:0]            time_r;
  logic        [    PORT_W-1:0]            count_element;
  logic                                    count_live;
  logic                                    count_step;
  logic                                    written_r;

  // Pairing state
  logic        [ NUM_PORTS-1:0]            together_r;
  logic        [ NUM_PORTS-1:0]            in_reset_r;
  logic        [ NUM_PORTS-1:0]            reset_ended;
  logic                                    all_in_reset;
  logic                                    unpaired_r;
  logic                                    unpaired_set;
  logic        [           1:0]            settle_r;

  // Port down and first-round marks on their way to the buffer
  logic                                    down_now;
  logic        [DOWN_DELAY-1:0]            down_line_r;
  logic        [DOWN_DELAY-1:0]            first_line_r;

  // Enable as the register block holds it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= 1'b0;
    end else begin
      en_r <= i_en;
    end
  end

  // Next sample of each element
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_has_r     <= '0;
      snap_restart_r <= '0;
    end else if (i_slot == SNAP_SLOT) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        snap_has_r[k]     <= i_live[k] && i_fifo_valid[k] && i_fifo_data[k].drops != '1;
        snap_restart_r[k] <= i_live[k] && i_fifo_valid[k] && i_fifo_data[k].drops == '1;
      end
    end
  end

  // An erased sample stands in for each drop, and takes the tag of the edge
  // whose sample it replaces
  always_ff @(posedge i_clk) begin
    if (i_slot == SNAP_SLOT) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        logic             insert;
        logic [TAG_W-1:0] back;
        insert = i_inserted[k] < i_fifo_data[k].drops;
        back   = TAG_W'(i_fifo_data[k].drops - i_inserted[k]);
        snap_insert_r[k] <= insert;
        snap_tag_r[k]    <= insert ? i_fifo_data[k].tag - back : i_fifo_data[k].tag;
      end
    end
  end

  // Tag offsets from element 0 and the leading one
  always_comb begin
    lead = '0;
    for (int k = 0; k < NUM_PORTS; k++) begin
      offset[k] = $signed(snap_tag_r[k] - snap_tag_r[0]);
      if (offset[k] > lead) begin
        lead = offset[k];
      end
    end
  end

  // Decision in the last cycle of the frame
  assign decide = i_slot == DECIDE_SLOT
      && (state_r == ARR_DOWN || state_r == ARR_UP || state_r == ARR_DISABLING);
  assign ready = i_live & ~i_lost;
  assign has = snap_has_r & ready;
  assign restart = snap_restart_r & ready;
  assign all_has = &has;
  assign all_ready = &ready;
  assign can_up = en_r && !unpaired_r && all_ready && restart == '0;
  assign draining = state_r == ARR_DISABLING || (state_r == ARR_DOWN && !can_up);

  always_comb begin
    tags_equal = 1'b1;
    for (int k = 0; k < NUM_PORTS; k++) begin
      behind[k] = offset[k] < lead;
      if (snap_tag_r[k] != snap_tag_r[0]) begin
        tags_equal = 1'b0;
      end
    end
  end

  always_comb begin
    take_round      = 1'b0;
    pair_error      = 1'b0;
    take            = '0;
    discard_restart = '0;
    if (decide) begin
      if (state_r == ARR_UP) begin
        if (restart != '0) begin
          pair_error      = en_r;
          discard_restart = restart;
        end else if (en_r && !unpaired_r && all_ready && all_has) begin
          if (tags_equal) begin
            take_round = 1'b1;
            take       = has;
          end else begin
            pair_error = 1'b1;
          end
        end
      end else if (draining) begin
        take            = has;
        discard_restart = restart;
      end else if (all_has) begin
        if (tags_equal) begin
          take_round = 1'b1;
          take       = has;
        end else begin
          take = has & behind;
        end
      end
    end
  end

  // Actions on each element
  // In every state that decides, an element that is not live drops the entries
  // from before its reset, all those seen in reset included, then goes live.
  always_comb begin
    o_pop         = '0;
    o_insert      = '0;
    o_skip        = '0;
    o_go_live     = '0;
    o_clear_await = '0;
    o_drops       = '0;
    for (int k = 0; k < NUM_PORTS; k++) begin
      if (take[k]) begin
        o_insert[k] = snap_insert_r[k];
        o_pop[k]    = !snap_insert_r[k];
        o_drops[k]  = DROP_RUN_W'(snap_insert_r[k]);
      end else if (discard_restart[k]) begin
        o_pop[k]   = 1'b1;
        o_drops[k] = '1;
      end else if (decide && !i_live[k] && i_fifo_valid[k]) begin
        if (i_in_reset[k] || (i_await[k] && i_fifo_data[k].drops != '1
            && i_inserted[k] != DROP_RUN_W'(INSERTED_FULL))) begin
          o_pop[k]  = 1'b1;
          o_skip[k] = 1'b1;
        end else begin
          o_pop[k]         = 1'b1;
          o_go_live[k]     = 1'b1;
          o_clear_await[k] = i_await[k];
        end
      end
    end
  end

  // State
  // Every change that takes the ports down is made at the end of a frame, where
  // no round is taken, so the down follows the last round by a whole frame.
  assign frame_end = i_slot == DECIDE_SLOT;

  always_comb begin
    state_nxt = state_r;
    down_now  = 1'b0;
    case (state_r)
      ARR_OFF: begin
        if (en_r) begin
          state_nxt = ARR_ENABLING;
        end
      end
      // Enabling waits for its guard also when EN is cleared, because it ends by
      // loading the count from T, and T takes the last samples of array-off mode
      // only a few cycles before the guard runs out
      ARR_ENABLING: begin
        if (frame_end && guard_done) begin
          down_now = 1'b1;
          if (en_r) begin
            state_nxt = ARR_DOWN;
          end else begin
            state_nxt = ARR_DISABLING;
          end
        end
      end
      ARR_DOWN: begin
        if (frame_end && !en_r) begin
          state_nxt = ARR_DISABLING;
          down_now  = 1'b1;
        end else if (take_round) begin
          state_nxt = ARR_UP;
        end
      end
      ARR_UP: begin
        if (frame_end && !en_r) begin
          state_nxt = ARR_DISABLING;
          down_now  = 1'b1;
        end else if (decide && !take_round && (pair_error || unpaired_r || !all_ready)) begin
          state_nxt = ARR_DOWN;
          down_now  = 1'b1;
        end
      end
      ARR_DISABLING: begin
        if (guard_done) begin
          state_nxt = ARR_OFF;
        end
      end
      default: state_nxt = ARR_OFF;
    endcase
  end

  assign guard_done = guard_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ARR_OFF;
      guard_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_nxt == ARR_ENABLING && state_r != ARR_ENABLING) begin
        guard_r <= GUARD_W'(ENABLE_GUARD - 1);
      end else if (state_nxt == ARR_DISABLING && state_r != ARR_DISABLING) begin
        guard_r <= GUARD_W'(DISABLE_GUARD - 1);
      end else if (!guard_done) begin
        guard_r <= guard_r - GUARD_W'(1);
      end
    end
  end

  // Round for the next frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_valid_r <= 1'b0;
      round_first_r <= 1'b0;
    end else if (i_slot == DECIDE_SLOT) begin
      round_valid_r <= take_round;
      round_first_r <= take_round && state_r != ARR_UP;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_slot == DECIDE_SLOT) begin
      round_index_r <= count_r;
      for (int k = 0; k < TDM_SLOTS; k++) begin
        if (k < NUM_PORTS) begin
          round_r[k].erased <= snap_insert_r[k];
          round_r[k].i      <= snap_insert_r[k] ? '0 : i_fifo_data[k].i;
          round_r[k].q      <= snap_insert_r[k] ? '0 : i_fifo_data[k].q;
          round_r[k].mark   <= !snap_insert_r[k] && i_fifo_data[k].mark;
          round_r[k].tag    <= snap_tag_r[k];
        end else begin
          round_r[k] <= '0;
        end
      end
    end
  end

  assign o_emit_valid  = round_valid_r && 32'(i_slot) < NUM_PORTS;
  assign o_emit_erased = round_r[i_slot].erased;
  assign o_emit_i      = round_r[i_slot].i;
  assign o_emit_q      = round_r[i_slot].q;
  assign o_emit_mark   = round_r[i_slot].mark;
  assign o_emit_tag    = round_r[i_slot].tag;
  assign o_emit_first  = round_first_r;
  assign o_emit_index  = round_index_r;

  // Counting element: the reference while it is live, else the lowest live
  assign ready_pad     = TDM_SLOTS'(ready);

  always_comb begin
    count_element = '0;
    for (int k = NUM_PORTS - 1; k >= 0; k--) begin
      if (ready[k]) begin
        count_element = PORT_W'(k);
      end
    end
    if (ready_pad[i_ref_port]) begin
      count_element = i_ref_port;
    end
  end

  assign count_live = ready != '0;
  assign take_pad    = TDM_SLOTS'(take);
  assign restart_pad = TDM_SLOTS'(discard_restart);
  assign count_step  = count_live && (take_pad[count_element] || restart_pad[count_element]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      time_r  <= '0;
    end else begin
      if (state_r == ARR_ENABLING && down_now) begin
        count_r <= i_time;
      end else if (count_step) begin
        count_r <= count_r + SMP_IDX_W'(1);
      end

      // The copy holds only while the time base reads it in the up state, and
      // follows the count once the first round is written, because the time
      // base reads it again from the first cycle of the down state, where an
      // older value would step T back
      if (state_r == ARR_ENABLING && down_now) begin
        time_r <= i_time;
      end else if (state_r != ARR_UP || written_r) begin
        time_r <= count_r;
      end
    end
  end

  // Port down and first-round marks travel the pipeline's depth, so that the
  // buffer sees a port go down after the beams of its last round and come up
  // with the first round of the next up period
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_line_r  <= '0;
      first_line_r <= '0;
      written_r    <= 1'b0;
    end else begin
      down_line_r <= {down_line_r[DOWN_DELAY-2:0], down_now};
      // A down drops the marks of rounds still on their way, because the first
      // round of an up period that ended early must not end the next period's hold
      if (down_now) begin
        first_line_r <= '0;
      end else begin
        first_line_r <= {first_line_r[DOWN_DELAY-2:0], take_round && state_r == ARR_DOWN};
      end
      written_r <= state_nxt == ARR_UP && (written_r || first_line_r[DOWN_DELAY-1]);
    end
  end

  // Pairing state
  // An element that is in reset when the core reset ends counts as having met
  // every element, and the synchronizers need a few cycles to show it.
  assign all_in_reset = &i_in_reset;
  assign reset_ended  = in_reset_r & ~i_in_reset;
  assign unpaired_set = |(reset_ended & ~together_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r   <= '0;
      together_r <= '1;
      in_reset_r <= '0;
      unpaired_r <= 1'b0;
    end else begin
      in_reset_r <= i_in_reset;
      if (settle_r != 2'(SETTLE_CYCLES)) begin
        settle_r <= settle_r + 2'd1;
      end else begin
        together_r <= {NUM_PORTS{all_in_reset}} | (i_in_reset & together_r);
      end
      if (all_in_reset) begin
        unpaired_r <= 1'b0;
      end else if (unpaired_set) begin
        unpaired_r <= 1'b1;
      end
    end
  end

  // Outputs
  assign o_active         = state_r != ARR_OFF;
  assign o_leave          = state_r == ARR_DISABLING && guard_done;
  assign o_up             = state_r == ARR_UP;
  assign o_unpaired       = unpaired_r;
  assign o_port_down      = down_line_r[DOWN_DELAY-1];
  assign o_time_valid     = state_r == ARR_DOWN || state_r == ARR_DISABLING
      || (state_r == ARR_UP && !written_r);
  assign o_time           = time_r;
  assign o_count_element  = count_element;
  assign o_count_live     = count_live;
  assign o_evt_pair_error = pair_error && state_r == ARR_UP;
  assign o_evt_down = en_r && ((state_r == ARR_UP && state_nxt == ARR_DOWN)
      || (!unpaired_r && unpaired_set && !all_in_reset));

  // Round checks
  // verilog_format: off
  a_round_tags_agree: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_round |-> tags_equal && all_has)
    else $error("%m: round taken with tags that differ");
  a_round_one_tag: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_emit_valid && i_slot != '0 |-> o_emit_tag == round_r[0].tag)
    else $error("%m: one round with two tags");
  a_round_whole: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot == DECIDE_SLOT && take_round |-> take == ready)
    else $error("%m: round taken without every element");
  a_pop_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pop & ~i_fifo_valid) == '0)
    else $error("%m: pop from an empty FIFO");
  a_quiet_off: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ARR_OFF || state_r == ARR_ENABLING |-> o_pop == '0 && o_insert == '0 && !o_emit_valid)
    else $error("%m: array head acted while off or enabling");
  a_one_action: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pop & o_insert) == '0 && (o_skip & o_go_live) == '0)
    else $error("%m: two actions on one element");
  a_down_at_frame_end: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      down_now |-> frame_end && !take_round)
    else $error("%m: ports taken down inside a frame or with a round");
  a_up_needs_en: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_round |-> en_r && !unpaired_r)
    else $error("%m: round taken while disabled or unpaired");
  a_pair_error_enabled: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_pair_error |-> en_r)
    else $error("%m: pairing error counted at a decision that disables the array");
  a_load_after_guard: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ARR_ENABLING && down_now |-> guard_done)
    else $error("%m: count loaded from T before the enabling guard ran out");
  // verilog_format: on

endmodule
