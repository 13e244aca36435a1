// Correlator engine: one pass of one channel at a time, four samples per clock
//
// A pass is taken into one of two banks, where its rates, starting state and
// code window are prepared while the other bank's pass streams. Buffer words
// are read in the engine's slot into a small FIFO and split into vectors that
// run through the NCOs, the dump decision, the replica and the correlator. The
// end of each pass writes back the context and pushes its dump, and the whole
// pipeline holds while the dump FIFO is full.
module grd_engine
  import grd_pkg::*;
  import grd_engine_pkg::*;
#(
    parameter int ENGINE = 0,
    parameter int NUM_ENGINES = 1,
    parameter int DUMP_DEPTH = 4,
    parameter int WORD_DEPTH = 8
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic         [    ENG_W-1:0]                i_slot,
    input  logic                                        i_pass_valid,
    output logic                                        o_pass_ready,
    input  pass_in_t                                    i_pass,
    output logic                                        o_done_valid,
    output pass_out_t                                   o_done,
    output sbuf_rd_req_t                                o_sbuf_req,
    input  sbuf_rd_rsp_t                                i_sbuf_rsp,
    output code_rd_req_t                                o_code_req,
    input  logic                                        i_code_gnt,
    input  code_rd_rsp_t                                i_code_rsp,
    output logic                                        o_dump_valid,
    input  logic                                        i_dump_ready,
    output dump_t                                       o_dump,
    input  logic         [MAX_PORTS-1:0]                i_beam_commit,
    input  logic         [MAX_PORTS-1:0][SMP_IDX_W-1:0] i_beam_commit_index,
    output logic         [         31:0]                o_stall_count
);

  localparam int WORD_W = 1 + BUF_WORD_W;
  localparam int WORD_COUNT_W = $clog2(WORD_DEPTH + 1);
  localparam int DUMP_COUNT_W = $clog2(DUMP_DEPTH + 1);
  localparam int VEC_BITS = VEC_SAMPLES * SMP_W;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_SETUP,
    BANK_READY,
    BANK_ACTIVE
  } bank_state_e;

  // Banks
  bank_state_e  [             1:0]                                       bank_state_r;
  eng_bank_t    [             1:0]                                       bank_r;
  eng_window_t  [             1:0]                                       window;
  logic         [             1:0]                                       stale_r;
  logic                                                                  accept_next_r;
  logic                                                                  setup_bank_r;
  logic                                                                  setup_done_r;
  logic                                                                  window_done_r;
  logic                                                                  accept;

  // Setup and window
  logic                                                                  setup_busy;
  logic                                                                  setup_done;
  eng_bank_t                                                             setup_bank;
  logic                                                                  win_start;
  logic         [ CODE_SLOT_W-1:0]                                       win_slot;
  logic         [  CODE_LEN_W-1:0]                                       win_len;
  logic         [      CHIP_W-1:0]                                       win_base;
  logic         [   OVL_IDX_W-1:0]                                       win_ovl_idx;
  logic         [             1:0]                                       win_ovl_en;
  logic         [             1:0][CODE_SLOT_W-1:0]                      win_ovl_slot;
  logic         [  CODE_LEN_W-1:0]                                       win_ovl_len;
  logic         [             1:0][  OVL_IDX_W-1:0]                      win_ovl_offset;
  logic                                                                  win_busy;
  logic                                                                  win_done;
  code_rd_req_t                                                          win_req;

  // Buffer reads
  logic                                                                  read_active_r;
  logic                                                                  read_bank_r;
  logic         [      PORT_W-1:0]                                       read_port_r;
  logic         [   BLK_IDX_W-1:0]                                       read_block_r;
  logic         [  WORD_OFS_W-1:0]                                       read_word_r;
  logic                                                                  queue_valid_r;
  logic                                                                  queue_bank_r;
  logic         [      PORT_W-1:0]                                       queue_port_r;
  logic         [   BLK_IDX_W-1:0]                                       queue_block_r;
  logic         [  WORD_OFS_W-1:0]                                       queue_word_r;
  logic                                                                  read_go;
  logic         [ SBUF_RD_LAT-1:0]                                       flight_valid_r;
  logic         [ SBUF_RD_LAT-1:0]                                       flight_bank_r;
  logic         [WORD_COUNT_W-1:0]                                       flight_count;
  logic                                                                  word_push_ready;
  logic                                                                  word_valid;
  logic         [      WORD_W-1:0]                                       word_data;
  logic         [WORD_COUNT_W-1:0]                                       word_count;
  logic                                                                  word_pop;

  // Vector issue
  logic                                                                  issue_active_r;
  logic                                                                  issue_bank_r;
  logic         [   VEC_IDX_W-1:0]                                       issue_vec_r;
  logic                                                                  issue_first_r;
  logic                                                                  issue_tail_r;
  logic                                                                  issue_next_r;
  logic                                                                  issue_rate_b_r;
  logic                                                                  issue_rate_next_r;
  logic                                                                  issue_snap_r;
  nco_issue_t                                                            issue_ops_r;
  logic                                                                  issue_start;
  vec_hdr_t                                                              issue_hdr;
  vec_smp_t                                                              issue_smp;

  // Pipeline
  logic                                                                  run;
  nco_vec_t                                                              nco_vec;
  det_vec_t                                                              det_vec;
  rep_vec_t                                                              rep_vec;
  dump_state_t  [             1:0]                                       dump_state;
  end_state_t   [             1:0]                                       end_state;
  logic         [             1:0][       SC_W-1:0]                      sc_dump;
  logic         [             1:0][       SC_W-1:0]                      sc_end;
  snap_state_t  [             1:0]                                       snap_state;
  logic         [             1:0]                                       snap_hit;
  logic         [             1:0][       SC_W-1:0]                      sc_snap;
  vec_hdr_t                                                              end_hdr;
  logic         [             1:0][       TAPS-1:0][1:0][     ACC_W-1:0] dump_taps;
  logic         [             1:0]                                       dump_sat;
  logic         [             1:0][       TAPS-1:0][1:0][ACC_FULL_W-1:0] end_acc;
  logic         [             1:0]                                       end_sat;

  // Pass end
  logic                                                                  pass_end;
  eng_bank_t                                                             end_pass;
  logic                                                                  end_bank;
  logic                                                                  dump_push;
  logic                                                                  dump_fifo_ready;
  logic                                                                  dump_fifo_valid;
  logic                                                                  stall;
  dump_t                                                                 dump_rec;
  logic         [DUMP_COUNT_W-1:0]                                       dump_count;
  logic         [            31:0]                                       stall_count_r;

  // Pass intake into the bank after the last one taken
  assign o_pass_ready = i_rst_n && bank_state_r[accept_next_r] == BANK_FREE &&
      bank_state_r[setup_bank_r] != BANK_SETUP && !setup_busy && !win_busy;
  assign accept = i_pass_valid && o_pass_ready;

  grd_pass_setup u_setup (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (accept),
      .i_pass          (i_pass),
      .o_busy          (setup_busy),
      .o_done          (setup_done),
      .o_bank          (setup_bank),
      .o_win_start     (win_start),
      .o_win_slot      (win_slot),
      .o_win_len       (win_len),
      .o_win_base      (win_base),
      .o_win_ovl_idx   (win_ovl_idx),
      .o_win_ovl_en    (win_ovl_en),
      .o_win_ovl_slot  (win_ovl_slot),
      .o_win_ovl_len   (win_ovl_len),
      .o_win_ovl_offset(win_ovl_offset)
  );

  grd_code_window u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (win_start),
      .i_bank      (setup_bank_r),
      .i_code_slot (win_slot),
      .i_len       (win_len),
      .i_base      (win_base),
      .i_ovl_idx   (win_ovl_idx),
      .i_ovl_en    (win_ovl_en),
      .i_ovl_slot  (win_ovl_slot),
      .i_ovl_len   (win_ovl_len),
      .i_ovl_offset(win_ovl_offset),
      .o_busy      (win_busy),
      .o_done      (win_done),
      .o_window    (window),
      .o_code_req  (win_req),
      .i_code_gnt  (i_code_gnt),
      .i_code_rsp  (i_code_rsp)
  );

  // No request leaves while the engine is in reset
  always_comb begin
    o_code_req       = win_req;
    o_code_req.valid = win_req.valid && i_rst_n;
  end

  // Bank life: free, set up, ready, streaming until its tail leaves
  assign issue_start = !issue_active_r && bank_state_r[issue_next_r] == BANK_READY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_state_r  <= {BANK_FREE, BANK_FREE};
      accept_next_r <= 1'b0;
      setup_bank_r  <= 1'b0;
      setup_done_r  <= 1'b0;
      window_done_r <= 1'b0;
      stale_r       <= '0;
    end else begin
      if (accept) begin
        bank_state_r[accept_next_r] <= BANK_SETUP;
        accept_next_r               <= !accept_next_r;
        setup_bank_r                <= accept_next_r;
        setup_done_r                <= 1'b0;
        window_done_r               <= 1'b0;
        stale_r[accept_next_r]      <= i_pass.unwritten;
      end else begin
        if (setup_done) begin
          setup_done_r <= 1'b1;
        end
        if (win_done) begin
          window_done_r <= 1'b1;
        end
      end
      if (bank_state_r[setup_bank_r] == BANK_SETUP && setup_done_r && window_done_r) begin
        bank_state_r[setup_bank_r] <= BANK_READY;
      end
      if (issue_start) begin
        bank_state_r[issue_next_r] <= BANK_ACTIVE;
      end
      if (pass_end && !stall) begin
        bank_state_r[end_bank] <= BANK_FREE;
      end
      if (i_sbuf_rsp.valid && i_sbuf_rsp.stale) begin
        stale_r[flight_bank_r[SBUF_RD_LAT-1]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_done) begin
      bank_r[setup_bank_r] <= setup_bank;
    end
  end

  // Buffer reads in the engine's slot, in the order the passes were taken
  assign flight_count = WORD_COUNT_W'($countones(flight_valid_r));
  assign read_go = i_rst_n && read_active_r && i_slot == ENG_W'(ENGINE) &&
      word_count + flight_count < WORD_COUNT_W'(WORD_DEPTH);

  assign o_sbuf_req.valid = read_go;
  assign o_sbuf_req.port = read_port_r;
  assign o_sbuf_req.word = {read_block_r, read_word_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r  <= 1'b0;
      queue_valid_r  <= 1'b0;
      flight_valid_r <= '0;
    end else begin
      flight_valid_r <= {flight_valid_r[SBUF_RD_LAT-2:0], read_go};
      if (read_go && read_word_r == LAST_WORD) begin
        read_active_r <= queue_valid_r || accept;
        queue_valid_r <= 1'b0;
      end else if (accept && !read_active_r) begin
        read_active_r <= 1'b1;
      end else if (accept) begin
        queue_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [WORD_OFS_W-1:0] first_word;
    first_word = i_pass.cmd_valid && i_pass.cmd.op == OP_START ? word_of(i_pass.start_ofs) : '0;
    flight_bank_r <= {flight_bank_r[SBUF_RD_LAT-2:0], read_bank_r};
    if (read_go) begin
      read_word_r <= read_word_r + 1'b1;
    end
    if (read_go && read_word_r == LAST_WORD) begin
      read_bank_r  <= queue_bank_r;
      read_port_r  <= queue_port_r;
      read_block_r <= queue_block_r;
      read_word_r  <= queue_word_r;
      if (!queue_valid_r) begin
        read_bank_r  <= accept_next_r;
        read_port_r  <= i_pass.cfg.port;
        read_block_r <= i_pass.block;
        read_word_r  <= first_word;
      end
    end else if (accept && !read_active_r) begin
      read_bank_r  <= accept_next_r;
      read_port_r  <= i_pass.cfg.port;
      read_block_r <= i_pass.block;
      read_word_r  <= first_word;
    end
    if (accept) begin
      queue_bank_r  <= accept_next_r;
      queue_port_r  <= i_pass.cfg.port;
      queue_block_r <= i_pass.block;
      queue_word_r  <= first_word;
    end
  end

  grd_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(WORD_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_sbuf_rsp.valid),
      .o_ready(word_push_ready),
      .i_data ({flight_bank_r[SBUF_RD_LAT-1], i_sbuf_rsp.data}),
      .o_valid(word_valid),
      .i_ready(word_pop),
      .o_data (word_data),
      .o_count(word_count)
  );

  // Vector issue: one vector per cycle, then the tail that carries the end state
  always_comb begin
    issue_hdr           = '0;
    issue_hdr.first     = issue_first_r;
    issue_hdr.tail      = issue_tail_r;
    issue_hdr.bank      = issue_bank_r;
    issue_hdr.vec       = issue_vec_r;
    issue_hdr.rate_b    = issue_rate_b_r;
    issue_hdr.rate_next = issue_rate_next_r;
    issue_hdr.snap      = issue_snap_r && !issue_tail_r;
    issue_hdr.valid     = issue_active_r && (issue_tail_r || word_valid);
    issue_smp           = word_data[issue_vec_r[1:0]*VEC_BITS+:VEC_BITS];
  end

  assign word_pop = run && issue_active_r && !issue_tail_r && word_valid && issue_vec_r[1:0] == 2'd3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_active_r <= 1'b0;
      issue_bank_r   <= 1'b0;
      issue_vec_r    <= '0;
      issue_first_r  <= 1'b0;
      issue_tail_r   <= 1'b0;
      issue_next_r   <= 1'b0;
    end else if (issue_start) begin
      issue_active_r <= 1'b1;
      issue_bank_r   <= issue_next_r;
      issue_vec_r    <= bank_r[issue_next_r].first_vec;
      issue_first_r  <= 1'b1;
      issue_tail_r   <= 1'b0;
    end else if (run && issue_hdr.valid) begin
      issue_first_r <= 1'b0;
      if (issue_tail_r) begin
        issue_active_r <= 1'b0;
        issue_next_r   <= !issue_next_r;
      end else if (issue_vec_r == LAST_VEC) begin
        issue_tail_r <= 1'b1;
      end else begin
        issue_vec_r <= issue_vec_r + 1'b1;
      end
    end
  end

  // RATE target and tic flags and NCO operands of the vector being issued, a
  // cycle ahead of their use. The tail keeps those of the last vector.
  always_ff @(posedge i_clk) begin
    logic                        bank;
    logic [VEC_W-1:0]            vec;
    logic [VEC_W-1:0]            rate_vec;
    logic                        rate_b;
    logic                        rate_next;
    logic [      3:0][MUL_W-1:0] carr_mul;
    logic [      3:0][MUL_W-1:0] code_mul;
    bank = issue_start ? issue_next_r : issue_bank_r;
    vec  = issue_start ? {1'b0, bank_r[bank].first_vec} : {1'b0, issue_vec_r} + 1'b1;
    rate_vec  = bank_r[bank].rate_vec;
    rate_b    = vec >= rate_vec;
    rate_next = vec + 1'b1 == rate_vec;
    carr_mul  = rate_b ? bank_r[bank].carr_mul_b : bank_r[bank].carr_mul_a;
    code_mul  = rate_b ? bank_r[bank].code_mul_b : bank_r[bank].code_mul_a;
    if (issue_start || (run && issue_hdr.valid && !issue_tail_r && issue_vec_r != LAST_VEC)) begin
      issue_rate_b_r    <= rate_b;
      issue_rate_next_r <= rate_next;
      issue_snap_r      <= bank_r[bank].snap_en && vec == {1'b0, bank_r[bank].snap_vec};
      for (int k = 0; k < 3; k++) begin
        issue_ops_r.carr_mul[k] <= carr_mul[k][MUL_LO_W-1:0];
        issue_ops_r.code_mul[k] <= code_mul[k][MUL_LO_W-1:0];
      end
      issue_ops_r.carr_inc <= rate_next ? bank_r[bank].carr_spec[MUL_LO_W-1:0] :
          carr_mul[3][MUL_LO_W-1:0];
      issue_ops_r.code_inc <= rate_next ? bank_r[bank].code_spec[MUL_LO_W-1:0] :
          code_mul[3][MUL_LO_W-1:0];
      issue_ops_r.carr_base <= bank_r[bank].carr_phase[MUL_LO_W-1:0];
      issue_ops_r.code_base <= bank_r[bank].code_phase[MUL_LO_W-1:0];
    end
  end

  // Datapath
  grd_nco u_nco (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_run  (run),
      .i_hdr  (issue_hdr),
      .i_smp  (issue_smp),
      .i_issue(issue_ops_r),
      .i_bank (bank_r),
      .o_vec  (nco_vec)
  );

  grd_dump_detect u_detect (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (run),
      .i_vec       (nco_vec),
      .i_bank      (bank_r),
      .o_vec       (det_vec),
      .o_dump_state(dump_state),
      .o_end_state (end_state),
      .o_snap_state(snap_state),
      .o_snap_hit  (snap_hit)
  );

  grd_replica u_replica (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_run    (run),
      .i_vec    (det_vec),
      .i_bank   (bank_r),
      .i_window (window),
      .o_vec    (rep_vec),
      .o_sc_dump(sc_dump),
      .o_sc_end (sc_end),
      .o_sc_snap(sc_snap)
  );

  grd_correlator u_correlator (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_run      (run),
      .i_vec      (rep_vec),
      .i_bank     (bank_r),
      .o_hdr      (end_hdr),
      .o_dump_taps(dump_taps),
      .o_dump_sat (dump_sat),
      .o_end_acc  (end_acc),
      .o_end_sat  (end_sat)
  );

  // Beam commits on the ports. A pass that holds its port's last commit flags
  // its dump when the commit comes before the dump's index, and otherwise
  // leaves the flag to the channel's next dump. A commit on a START target's
  // own sample starts the integration on the new weights, so it flags
  // nothing. Only the last commit of each port is kept, which is enough while
  // commits of one port are further apart than the buffer's four blocks.
  localparam int LOCAL_CHANNELS = MAX_CHANNELS / NUM_ENGINES;
  localparam int LOCAL_W = $clog2(LOCAL_CHANNELS);

  logic [     MAX_PORTS-1:0]                beam_seen_r;
  logic [     MAX_PORTS-1:0][SMP_IDX_W-1:0] beam_index_r;
  logic [(1 << LOCAL_W)-1:0]                beam_pending_r;
  logic [     SMP_IDX_W-1:0]                beam_index;
  logic [     SMP_IDX_W-1:0]                beam_dump_index;
  logic [       LOCAL_W-1:0]                beam_local;
  logic                                     beam_in_pass;
  logic                                     beam_pending;
  logic                                     beam_flag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beam_seen_r <= '0;
    end else begin
      beam_seen_r <= beam_seen_r | i_beam_commit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (i_beam_commit[p]) begin
        beam_index_r[p] <= i_beam_commit_index[p];
      end
    end
  end

  assign beam_index = beam_index_r[end_pass.cfg_old.port];
  assign beam_dump_index = dump_state[end_bank].index;
  assign beam_local = LOCAL_W'(32'(end_pass.ch) / NUM_ENGINES);
  assign beam_in_pass    = beam_seen_r[end_pass.cfg_old.port]
      && beam_index[SMP_IDX_W-1:8] == end_pass.block
      && (!end_pass.is_start || beam_index[7:0] > {end_pass.first_vec, 2'b00});
  assign beam_pending = !end_pass.is_start && beam_pending_r[beam_local];
  assign beam_flag = beam_pending || (beam_in_pass && beam_index < beam_dump_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beam_pending_r <= '0;
    end else if (pass_end && !stall) begin
      if (end_state[end_bank].dumped) begin
        beam_pending_r[beam_local] <= beam_in_pass && beam_index > beam_dump_index;
      end else begin
        beam_pending_r[beam_local] <= beam_pending || beam_in_pass;
      end
    end
  end

  // Pass end: the dump waits for room in the FIFO and everything holds meanwhile
  assign pass_end  = end_hdr.valid && end_hdr.tail;
  assign end_bank  = end_hdr.bank;
  assign dump_push = pass_end && end_state[end_bank].dumped && !stale_r[end_bank];
  assign stall     = dump_push && !dump_fifo_ready;
  assign run       = !stall;

  assign end_pass  = bank_r[end_bank];

  always_comb begin
    dump_state_t state;
    state                             = dump_state[end_bank];

    dump_rec                          = '0;
    dump_rec.index                    = state.index;
    dump_rec.epoch                    = state.epoch;
    dump_rec.ch                       = end_pass.ch;
    dump_rec.flags[DFLAG_SAT]         = dump_sat[end_bank];
    dump_rec.flags[DFLAG_FIRST]       = end_pass.first;
    dump_rec.flags[DFLAG_SHORT]       = state.short_dump;
    dump_rec.flags[DFLAG_COMMIT]      = state.commit;
    dump_rec.flags[DFLAG_HOST_STEP]   = state.host_step;
    dump_rec.flags[DFLAG_BEAM_COMMIT] = beam_flag;
    dump_rec.cfg_ver                  = end_pass.cfg_ver;
    dump_rec.track                    = end_pass.cfg_old.track;
    dump_rec.ctrl                     = end_pass.cfg_old.ctrl;
    dump_rec.taps                     = dump_taps[end_bank];
    dump_rec.code_chip                = state.code_chip;
    dump_rec.code_phase               = state.code_phase;
    dump_rec.carr_cycles              = state.carr_cycles + CYCLE_W'($signed(state.carr_delta));
    dump_rec.carr_phase               = state.carr_phase;
    dump_rec.ovl_idx                  = state.ovl_idx;
    dump_rec.sc_count                 = sc_dump[end_bank][SC_W-1:PHASE_W];
    dump_rec.sc_phase                 = sc_dump[end_bank][PHASE_W-1:0];
    dump_rec.carr_rate                = state.carr_rate;
    dump_rec.code_rate                = state.code_rate;
    dump_rec.loop_cfg                 = end_pass.cfg_old.loop;
    dump_rec.boc_ratio                = end_pass.cfg_old.boc_ratio;
    dump_rec.code_len                 = end_pass.cfg_old.code_len;
    dump_rec.port                     = end_pass.cfg_old.port;
    dump_rec.code_slot                = end_pass.cfg_old.code_slot;
    dump_rec.boc_cos                  = end_pass.cfg_old.boc_cos;
    dump_rec.ovl_en                   = end_pass.cfg_old.ovl_en;
    dump_rec.ovl_len                  = end_pass.cfg_old.ovl_len;
    dump_rec.ovl_offset               = end_pass.cfg_old.ovl_offset;
    for (int j = 0; j < TAPS; j++) begin
      dump_rec.tap_code_ofs[j] = end_pass.cfg_old.taps[j].code_ofs;
    end
  end

  grd_fifo #(
      .WIDTH($bits(dump_t)),
      .DEPTH(DUMP_DEPTH)
  ) u_dumps (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(dump_push),
      .o_ready(dump_fifo_ready),
      .i_data (dump_rec),
      .o_valid(dump_fifo_valid),
      .i_ready(i_dump_ready && i_rst_n),
      .o_data (o_dump),
      .o_count(dump_count)
  );

  // Context written back
  always_comb begin
    end_state_t state;
    logic       handed;
    state                     = end_state[end_bank];
    handed                    = end_pass.sc_hand && state.switched;

    o_done                    = '0;
    o_done.ch                 = end_pass.ch;
    o_done.ctx.carr_cycles    = state.carr_cycles;
    o_done.ctx.carr_phase     = state.carr_phase;
    o_done.ctx.carr_rate_cmd  = end_pass.carr_cmd_b;
    o_done.ctx.carr_rate_loop = end_pass.carr_loop;
    o_done.ctx.code_chip      = state.code_chip;
    o_done.ctx.code_phase     = state.code_phase;
    o_done.ctx.code_rate_cmd  = end_pass.code_cmd_b;
    o_done.ctx.code_rate_loop = end_pass.code_loop;
    o_done.ctx.epoch          = state.epoch;
    o_done.ctx.dump_epoch     = state.dump_epoch;
    o_done.ctx.ovl_idx        = state.ovl_idx;
    o_done.ctx.sc_count       = sc_end[end_bank][SC_W-1:PHASE_W];
    o_done.ctx.sc_phase       = sc_end[end_bank][PHASE_W-1:0];
    o_done.ctx.sc_rate_cmd    = handed ? end_pass.sc_hand_cmd : end_pass.sc_cmd_b;
    o_done.ctx.sc_rate_loop   = handed ? end_pass.sc_hand_loop : end_pass.sc_loop;
    o_done.ctx.spacing        = state.switched ? '0 : end_pass.spacing;
    o_done.ctx.cfg_ver        = end_pass.cfg_ver + 2'(state.switched);
    o_done.ctx.sat            = end_sat[end_bank];
    o_done.ctx.host_step      = state.host_step;
    o_done.ctx.first          = end_pass.first && !state.dumped;
    o_done.ctx.acc            = end_acc[end_bank];
    o_done.dumped             = end_state[end_bank].dumped && !stale_r[end_bank];
    o_done.commit_applied     = state.switched || (end_pass.is_start && end_pass.commit_valid);
    o_done.cmd_applied        = end_pass.cmd_applied;

    // Snapshot at the tic's sample, when the pass was asked for one
    if (end_pass.snap_en) begin
      o_done.snap_valid = 1'b1;
      o_done.snap_slot = end_pass.snap_slot;
      o_done.snap_taken = snap_hit[end_bank];
      o_done.snap_late = end_pass.first_vec > end_pass.snap_vec;
      o_done.snap_overrun = stale_r[end_bank];
      o_done.snap.cfg_ver = end_pass.cfg_ver + 2'(snap_state[end_bank].new_cfg);
      o_done.snap.track       = snap_state[end_bank].new_cfg ? end_pass.cfg_new.track :
          end_pass.cfg_old.track;
      o_done.snap.code_chip = snap_state[end_bank].code_chip;
      o_done.snap.code_phase = snap_state[end_bank].code_phase;
      o_done.snap.epoch = snap_state[end_bank].epoch;
      o_done.snap.ovl_idx = snap_state[end_bank].ovl_idx;
      o_done.snap.sc_count = sc_snap[end_bank][SC_W-1:PHASE_W];
      o_done.snap.sc_phase = sc_snap[end_bank][PHASE_W-1:0];
      o_done.snap.carr_cycles = snap_state[end_bank].carr_cycles;
      o_done.snap.carr_phase = snap_state[end_bank].carr_phase;
      o_done.snap.carr_rate = snap_state[end_bank].carr_rate;
    end

    if (state.config_error) begin
      o_done.stop = STOP_CONFIG;
    end else if (stale_r[end_bank]) begin
      o_done.stop = STOP_OVERRUN;
    end else begin
      o_done.stop = STOP_NONE;
    end
  end

  assign o_done_valid = i_rst_n && pass_end && !stall;
  assign o_dump_valid = i_rst_n && dump_fifo_valid;

  // Cycles held on a full dump FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_count_r <= '0;
    end else if (stall) begin
      stall_count_r <= stall_count_r + 1'b1;
    end
  end

  assign o_stall_count = stall_count_r;

  // The pass end reads only the identity and result fields of its bank
  logic unused_end;
  assign unused_end = ^{end_pass, end_hdr};

  if (ENGINE >= NUM_ENGINES) begin : g_bad_engine
    $error("grd_engine: ENGINE must be below NUM_ENGINES");
  end

  // Engine checks
  // verilog_format: off
  a_word_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sbuf_rsp.valid |-> word_push_ready)
    else $error("%m: buffer word arrived with no room in the word FIFO");
  a_word_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sbuf_rsp.valid == flight_valid_r[SBUF_RD_LAT-1])
    else $error("%m: buffer response does not match a read");
  a_word_bank: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_active_r && !issue_tail_r && word_valid |-> word_data[WORD_W-1] == issue_bank_r)
    else $error("%m: buffer word of another pass at the head of the FIFO");
  a_read_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sbuf_req.valid |-> i_slot == ENG_W'(ENGINE))
    else $error("%m: buffer read outside the engine's slot");
  a_done_pulse: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |=> !o_done_valid)
    else $error("%m: pass end longer than one cycle");
  a_beam_local: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_end |-> 32'(beam_local) < LOCAL_CHANNELS && 32'(end_pass.ch) % NUM_ENGINES == ENGINE)
    else $error("%m: pass of a channel that another engine owns");
  a_dump_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dump_count <= DUMP_COUNT_W'(DUMP_DEPTH))
    else $error("%m: dump FIFO count past its depth");
  a_accept_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> bank_state_r[accept_next_r] == BANK_FREE)
    else $error("%m: pass taken into a busy bank");
  // verilog_format: on

endmodule
