// Cover points of the test plan, bound into grd_gnss in the coverage builds
//
// The module imports no package, because the coverage builds of the unit
// testbenches read it too. The bind below picks the fields out in grd_gnss.
module grd_cover #(
    parameter int NUM_PORTS = 2,
    parameter int NUM_ENGINES = 1,
    parameter int NUM_CHANNELS = 24,
    parameter int CH_W = 7,
    parameter int PORT_W = 2,
    parameter int INDEX_W = 64,
    parameter int WPTR_W = 24,
    parameter int BEAT_W = 128
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_PORTS-1:0] i_smp_rst_n,
    input logic [NUM_PORTS-1:0] i_port_up,

    // Engine 0
    input logic [NUM_ENGINES-1:0] i_dump_taken,
    input logic                   i_pass_taken,
    input logic [       CH_W-1:0] i_pass_ch,
    input logic [     PORT_W-1:0] i_pass_port,
    input logic                   i_pass_cmd,
    input logic [    INDEX_W-1:0] i_pass_cmd_target,
    input logic                   i_pass_done,

    // Dump records into the DMA
    input logic               i_rec_taken,
    input logic [   CH_W-1:0] i_rec_ch,
    input logic [INDEX_W-1:0] i_rec_index,
    input logic               i_rec_commit,
    input logic               i_rec_de,
    input logic               i_rec_bj,
    input logic               i_rec_rate_negative,
    input logic               i_rec_fll,
    input logic               i_rec_jump,
    input logic               i_rec_correction,
    input logic               i_rec_av,
    input logic               i_rec_rejump,
    input logic               i_rec_stop,

    // Measurement records into the DMA
    input logic              i_meas_taken,
    input logic [BEAT_W-1:0] i_meas_beat0,

    // Rings and the AXI master
    input logic [3:0][WPTR_W-1:0] i_ring_wptr,
    input logic [3:0]             i_ring_clear,
    input logic [3:0]             i_ring_full,
    input logic                   i_axi_write_error,
    input logic                   i_axi_read_error,

    // Front end and acquisition
    input logic [1:0][1:0] i_notch_en,
    input logic            i_overflow,
    input logic            i_handoff_accepted
);

  localparam int VEC_W = INDEX_W - 2;

  // Measurement record fields of beat 0
  localparam int TIC_COUNT_LSB = 64;
  localparam int FLAG_SNAP = 104;
  localparam int FLAG_NOTE = 105;
  localparam int FLAG_CLOSE = 106;
  localparam int REASON_LSB = 112;

  // Last record of each channel
  logic [NUM_CHANNELS-1:0]             seen_r;
  logic [NUM_CHANNELS-1:0]             de_r;
  logic [NUM_CHANNELS-1:0]             bj_r;
  logic [NUM_CHANNELS-1:0]             negative_r;
  logic [NUM_CHANNELS-1:0]             fll_r;
  logic [NUM_CHANNELS-1:0]             av_r;
  logic [NUM_CHANNELS-1:0]             cmd_seen_r;
  logic [NUM_CHANNELS-1:0][ VEC_W-1:0] cmd_vec_r;

  // Pass of engine 0 in flight
  logic                                busy_r;
  logic [      PORT_W-1:0]             busy_port_r;

  // Rings
  logic [             3:0][WPTR_W-1:0] wptr_r;
  logic [             3:0]             clear_r;

  // Open tics as the measurement records show them
  logic                                members_open_r;
  logic [            31:0]             member_tic_r;

  // Records seen since the simulation started, across core resets
  logic                                traffic_r = 1'b0;

  logic [             2:0]             meas_reason;
  logic                                meas_member;
  logic                                cmd_on_epoch;

  assign meas_reason = i_meas_beat0[REASON_LSB+:3];
  assign meas_member = i_meas_taken && (i_meas_beat0[FLAG_SNAP] || i_meas_beat0[FLAG_NOTE]);
  assign cmd_on_epoch = i_rec_taken && cmd_seen_r[i_rec_ch]
      && i_rec_index[INDEX_W-1:2] == cmd_vec_r[i_rec_ch];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r         <= '0;
      cmd_seen_r     <= '0;
      busy_r         <= 1'b0;
      wptr_r         <= '0;
      clear_r        <= '1;
      members_open_r <= 1'b0;
    end else begin
      if (i_rec_taken) begin
        seen_r[i_rec_ch]     <= 1'b1;
        de_r[i_rec_ch]       <= i_rec_de;
        bj_r[i_rec_ch]       <= i_rec_bj;
        negative_r[i_rec_ch] <= i_rec_rate_negative;
        fll_r[i_rec_ch]      <= i_rec_fll;
        av_r[i_rec_ch]       <= i_rec_av;
      end

      if (i_pass_taken) begin
        busy_r      <= 1'b1;
        busy_port_r <= i_pass_port;
        if (i_pass_cmd) begin
          cmd_seen_r[i_pass_ch] <= 1'b1;
          cmd_vec_r[i_pass_ch]  <= i_pass_cmd_target[INDEX_W-1:2];
        end
      end else if (i_pass_done) begin
        busy_r <= 1'b0;
      end

      wptr_r  <= i_ring_wptr;
      clear_r <= i_ring_clear;

      if (meas_member) begin
        members_open_r <= 1'b1;
        member_tic_r   <= i_meas_beat0[TIC_COUNT_LSB+:32];
      end else if (i_meas_taken && i_meas_beat0[FLAG_CLOSE]) begin
        members_open_r <= 1'b0;
      end
    end
  end

  // The handshake is random before the first reset ends, so only count it
  // out of reset
  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_rec_taken) traffic_r <= 1'b1;
  end

  // verilog_format: off

  // Dump path
  cp_dump_engine0: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dump_taken[0]);
  cp_epoch_pos0: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && i_rec_index[1:0] == 2'd0);
  cp_epoch_pos1: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && i_rec_index[1:0] == 2'd1);
  cp_epoch_pos2: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && i_rec_index[1:0] == 2'd2);
  cp_epoch_pos3: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && i_rec_index[1:0] == 2'd3);
  cp_cmd_on_epoch: cover property (@(posedge i_clk) disable iff (!i_rst_n) cmd_on_epoch);
  cp_doppler_zero: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && seen_r[i_rec_ch] && i_rec_rate_negative != negative_r[i_rec_ch]);
  cp_commit: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_taken && i_rec_commit);

  // Loop engine and lock supervisor
  cp_switch_de_to_bj: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && seen_r[i_rec_ch] && de_r[i_rec_ch] && i_rec_bj);
  cp_switch_bj_to_de: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && seen_r[i_rec_ch] && bj_r[i_rec_ch] && i_rec_de);
  cp_fll_to_pll: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && seen_r[i_rec_ch] && fll_r[i_rec_ch] && !i_rec_fll);
  cp_de_correction: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && i_rec_de && i_rec_correction);
  cp_bump_jump: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && i_rec_bj && i_rec_jump);
  cp_false_lock_rejump: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && i_rec_rejump);
  cp_av_set: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_taken && seen_r[i_rec_ch] && !av_r[i_rec_ch] && i_rec_av);
  cp_lock_stop: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_taken && i_rec_stop);

  // Measurements
  cp_meas_snapshot: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_taken && i_meas_beat0[FLAG_SNAP]);
  cp_meas_note_host: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_taken && i_meas_beat0[FLAG_NOTE] && meas_reason == 3'd1);
  cp_meas_note_overrun: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_taken && i_meas_beat0[FLAG_NOTE] && meas_reason == 3'd2);
  cp_meas_note_port: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_taken && i_meas_beat0[FLAG_NOTE] && meas_reason == 3'd3);
  cp_meas_note_config: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_taken && i_meas_beat0[FLAG_NOTE] && meas_reason == 3'd4);
  cp_meas_note_start: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_taken && i_meas_beat0[FLAG_NOTE] && meas_reason == 3'd6);
  cp_meas_close: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_taken && i_meas_beat0[FLAG_CLOSE]);
  cp_meas_two_open: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      meas_member && members_open_r && i_meas_beat0[TIC_COUNT_LSB+:32] != member_tic_r);

  // Rings and bus errors. A pointer below its last value is a wrap, unless the
  // ring was just cleared.
  cp_ring_wrap_dump: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_wptr[0] < wptr_r[0] && !clear_r[0]);
  cp_ring_wrap_meas: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_wptr[1] < wptr_r[1] && !clear_r[1]);
  cp_ring_wrap_acq: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_wptr[2] < wptr_r[2] && !clear_r[2]);
  cp_ring_wrap_cmd: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_wptr[3] < wptr_r[3] && !clear_r[3]);
  cp_ring_full_dump: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_full[0]);
  cp_ring_full_meas: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_full[1]);
  cp_ring_full_acq: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ring_full[2]);
  cp_axi_write_error: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_write_error);
  cp_axi_read_error: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_read_error);

  // Resets
  cp_port0_reset_in_pass: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && busy_port_r == 0 && !i_smp_rst_n[0]);
  cp_port1_reset_in_pass: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && busy_port_r == 1 && !i_smp_rst_n[1]);
  cp_core_reset_after_traffic: cover property (@(posedge i_clk) traffic_r && !i_rst_n);

  // Front end and acquisition
  cp_notch0_on: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      |(i_port_up[1:0] & {i_notch_en[1][0], i_notch_en[0][0]}));
  cp_notch1_on: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      |(i_port_up[1:0] & {i_notch_en[1][1], i_notch_en[0][1]}));
  cp_fifo_overflow: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overflow);
  cp_acq_handoff: cover property (@(posedge i_clk) disable iff (!i_rst_n) i_handoff_accepted);

  // verilog_format: on

endmodule

bind grd_gnss grd_cover #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_ENGINES (NUM_ENGINES),
    .NUM_CHANNELS(NUM_CHANNELS),
    .CH_W        (CH_W),
    .PORT_W      (PORT_W),
    .INDEX_W     (SMP_IDX_W),
    .WPTR_W      ($bits(ring_status[0].wptr)),
    .BEAT_W      (AXI_DATA_W)
) u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_smp_rst_n(i_smp_rst_n),
    .i_port_up(port_up),
    .i_dump_taken(dump_valid & dump_ready),
    .i_pass_taken(pass_valid[0] && pass_ready[0]),
    .i_pass_ch(pass[0].ch),
    .i_pass_port(pass[0].cfg.port),
    .i_pass_cmd(pass[0].cmd_valid),
    .i_pass_cmd_target(pass[0].cmd.target),
    .i_pass_done(done_valid[0]),
    .i_rec_taken(rec_valid && rec_ready),
    .i_rec_ch(rec.dump.ch),
    .i_rec_index(rec.dump.index),
    .i_rec_commit(rec.dump.flags[DFLAG_COMMIT]),
    .i_rec_de(rec.dump.track == TRACK_DE),
    .i_rec_bj(rec.dump.track == TRACK_BJ),
    .i_rec_rate_negative(rec.dump.carr_rate[PHASE_W-1]),
    .i_rec_fll(rec.loop.fll_mode),
    .i_rec_jump(rec.loop.jump),
    .i_rec_correction(rec.loop.correction),
    .i_rec_av(rec.dump.loop_word0[13]),
    .i_rec_rejump(rec.loop.lock_beat[67]),
    .i_rec_stop(rec.loop.lock_beat[64]),
    .i_meas_taken(u_dma.i_meas_valid && u_dma.o_meas_ready),
    .i_meas_beat0(u_dma.i_meas[0]),
    .i_ring_wptr({
      ring_status[3].wptr, ring_status[2].wptr, ring_status[1].wptr, ring_status[0].wptr
    }),
    .i_ring_clear(ring_clear),
    .i_ring_full(ring_full),
    .i_axi_write_error(i_m_bvalid && o_m_bready && i_m_bresp[1]),
    .i_axi_read_error(i_m_rvalid && o_m_rready && i_m_rresp[1]),
    .i_notch_en({port_cfg[1].notch_en, port_cfg[0].notch_en}),
    .i_overflow(|evt_overflow),
    .i_handoff_accepted(handoff_rsp.valid && handoff_rsp.reject == REJ_NONE)
);
