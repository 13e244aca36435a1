// Testbench of grd_async_fifo: random traffic on unrelated clocks with resets of either side
//
// Each entry carries its sequence number, and the write side counts flush epochs
// (one each time it goes down). The scoreboard takes reads in order without
// duplicates and lets entries go missing only across a flush. Once the read side
// is back up it must return no entry from before a flush that it could have
// noticed, that is one that began NOTICE read clocks earlier. No entry is read
// before its write pointer has crossed the three synchronizer flops.
module tb_async_fifo;

  localparam int WIDTH = 32;
  localparam int DEPTH_LOG2 = 3;
  localparam int SEQ_BITS = 20;
  localparam int MAX_WRITES = 1 << SEQ_BITS;
  localparam int PHASES = 9;
  localparam int PHASE_NS = 40_000;
  localparam int RECOVERY_CYCLES = 64;
  localparam int NOTICE = 3;
  localparam int CROSS_EDGES = 4;
  localparam int WATCHDOG_NS = PHASES * PHASE_NS + 200_000;

  // Clocks and resets
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  realtime wr_half = 2.0;
  realtime rd_half = 3.0;
  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;

  always #(wr_half) wr_clk = ~wr_clk;
  always #(rd_half) rd_clk = ~rd_clk;

  // DUT
  logic wr_valid = 1'b0;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data = '0;
  logic wr_peer_down;
  logic rd_valid;
  logic rd_ready = 1'b0;
  logic [WIDTH-1:0] rd_data;
  logic rd_peer_down;

  grd_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .i_wr_clk(wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data(wr_data),
      .o_wr_peer_down(wr_peer_down),
      .i_rd_clk(rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(rd_ready),
      .o_rd_data(rd_data),
      .o_rd_peer_down(rd_peer_down)
  );

  // Test controls
  bit traffic_on = 1'b0;
  bit resets_on = 1'b0;
  int write_percent = 50;
  int read_percent = 50;
  int reset_odds = 400;
  int errors = 0;

  // Scoreboard state
  logic [WIDTH-1:0] written_data[MAX_WRITES];
  int written_epoch[MAX_WRITES];
  int written_rd_edge[MAX_WRITES];
  int rd_edges = 0;
  int writes = 0;
  int reads = 0;
  int wr_epoch = 0;
  int min_epoch = 0;
  int last_seq = -1;
  int flushed = 0;

  // Coverage of the cases the test is for
  int full_cycles = 0;
  int wr_short_resets = 0;
  int rd_short_resets = 0;
  int wr_resets = 0;
  int rd_resets = 0;
  int first_cycle_writes = 0;
  int first_cycle_read_tries = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  function automatic logic [WIDTH-1:0] entry(input int seq);
    return {SEQ_BITS'(seq), (WIDTH - SEQ_BITS)'($urandom)};
  endfunction

  // Write side: a held entry stays on the port until it is taken
  bit wr_was_down = 1'b1;
  bit wr_was_up = 1'b0;
  always @(posedge wr_clk) begin
    bit down;
    down = !wr_rst_n || wr_peer_down;
    if (down && !wr_was_down) wr_epoch++;
    wr_was_down = down;

    if (!wr_rst_n && wr_ready) fail("write side ready during its reset");
    if (wr_peer_down && wr_ready) fail("write side ready while its peer is down");
    if (wr_rst_n && !wr_peer_down && !wr_ready) full_cycles++;

    if (wr_valid && wr_ready) begin
      if (!wr_was_up) first_cycle_writes++;
      written_data[writes]  = wr_data;
      written_epoch[writes] = wr_epoch;
      written_rd_edge[writes] = rd_edges;
      writes++;
      wr_valid <= 1'b0;
    end
    wr_was_up = wr_rst_n && !wr_peer_down;

    if ((!wr_valid || wr_ready) && traffic_on && $urandom_range(99) < write_percent) begin
      wr_valid <= 1'b1;
      wr_data  <= entry(writes);
    end
  end

  // Read side: check each entry against the scoreboard
  bit rd_was_up = 1'b0;
  int epoch_seen[NOTICE] = '{default: 0};
  always @(posedge rd_clk) begin
    bit up;
    int seq;
    rd_edges++;
    up = rd_rst_n && !rd_peer_down;
    if (up && !rd_was_up) min_epoch = epoch_seen[NOTICE-1];
    for (int i = NOTICE - 1; i > 0; i--) epoch_seen[i] = epoch_seen[i-1];
    epoch_seen[0] = wr_epoch;

    if (!rd_rst_n && rd_valid) fail("read side valid during its reset");
    if (rd_peer_down && rd_valid) fail("read side valid while its peer is down");

    if (up && !rd_was_up && rd_ready) first_cycle_read_tries++;

    if (rd_valid && rd_ready) begin
      seq = int'(rd_data[WIDTH-1-:SEQ_BITS]);
      if (seq >= writes) begin
        fail($sformatf("read entry %0d, which was never written", seq));
      end else if (rd_data != written_data[seq]) begin
        fail($sformatf("entry %0d read as %h, written as %h", seq, rd_data, written_data[seq]));
      end else if (seq <= last_seq) begin
        fail($sformatf("entry %0d read after entry %0d", seq, last_seq));
      end else if (rd_edges - written_rd_edge[seq] < CROSS_EDGES) begin
        // Three pointer flops, so the entry is seen at the fourth read edge
        fail($sformatf("entry %0d read %0d read clocks after its write", seq,
                       rd_edges - written_rd_edge[seq]));
      end else if (written_epoch[seq] < min_epoch) begin
        fail($sformatf("entry %0d from before a flush read after it", seq));
      end else begin
        for (int k = last_seq + 1; k < seq; k++) begin
          if (written_epoch[k] >= written_epoch[seq]) begin
            fail($sformatf("entry %0d lost without a flush", k));
          end
          flushed++;
        end
      end
      last_seq = seq;
      reads++;
    end
    rd_was_up = up;

    // Often ready from the first cycle the side is up
    if (!up) rd_ready <= $urandom_range(1);
    else rd_ready <= $urandom_range(99) < read_percent;
  end

  // Resets of each side alone, often of one cycle
  function automatic int reset_cycles();
    case ($urandom_range(
        3
    ))
      0, 1: return 1;
      2: return 2;
      default: return $urandom_range(30, 3);
    endcase
  endfunction

  initial begin
    int cycles;
    forever begin
      @(posedge wr_clk);
      if (resets_on && $urandom_range(reset_odds - 1) == 0) begin
        cycles = reset_cycles();
        wr_resets++;
        if (cycles == 1) wr_short_resets++;
        wr_rst_n <= 1'b0;
        repeat (cycles) @(posedge wr_clk);
        wr_rst_n <= 1'b1;
      end
    end
  end

  initial begin
    int cycles;
    forever begin
      @(posedge rd_clk);
      if (resets_on && $urandom_range(reset_odds - 1) == 0) begin
        cycles = reset_cycles();
        rd_resets++;
        if (cycles == 1) rd_short_resets++;
        rd_rst_n <= 1'b0;
        repeat (cycles) @(posedge rd_clk);
        rd_rst_n <= 1'b1;
      end
    end
  end

  // Both sides up again within a bound after every reset
  task automatic wait_linked();
    int cycles = 0;
    while (!(wr_rst_n && rd_rst_n && !wr_peer_down && !rd_peer_down)) begin
      @(posedge rd_clk);
      @(posedge wr_clk);
      cycles++;
      if (cycles > RECOVERY_CYCLES) begin
        fail("sides not linked again after a reset");
        break;
      end
    end
  endtask

  // Clock ratios per phase: write faster, read faster, then close
  task automatic set_clocks(input int phase);
    realtime fast = 1.0 + $urandom_range(1000) / 1000.0;
    realtime slow = fast * (2.0 + $urandom_range(3000) / 1000.0);
    case (phase % 3)
      0: begin
        wr_half = fast;
        rd_half = slow;
      end
      1: begin
        wr_half = slow;
        rd_half = fast;
      end
      default: begin
        wr_half = fast;
        rd_half = fast * (0.8 + $urandom_range(400) / 1000.0);
      end
    endcase
    write_percent = $urandom_range(100, 20);
    read_percent  = $urandom_range(100, 20);
  endtask

  initial begin
    repeat (4) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    repeat (3) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    traffic_on = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      set_clocks(phase);
      resets_on = 1'b1;
      #(PHASE_NS);
      resets_on = 1'b0;
      wait_linked();
    end

    // Drain with no resets, then every entry since the last flush must have come out
    traffic_on   = 1'b0;
    read_percent = 100;
    wait (!wr_valid);
    wait_linked();
    repeat (4 * RECOVERY_CYCLES) @(posedge rd_clk);
    if (last_seq != writes - 1) begin
      fail($sformatf("drain ended at entry %0d of %0d", last_seq, writes));
    end

    $display("writes %0d reads %0d flushed %0d epochs %0d", writes, reads, flushed, wr_epoch);
    $display("resets write %0d (%0d of one cycle) read %0d (%0d of one cycle)", wr_resets,
             wr_short_resets, rd_resets, rd_short_resets);
    $display("full cycles %0d, first-cycle writes %0d, first-cycle read tries %0d", full_cycles,
             first_cycle_writes, first_cycle_read_tries);
    if (wr_short_resets == 0 || rd_short_resets == 0 || flushed == 0 || full_cycles == 0
        || first_cycle_writes == 0 || first_cycle_read_tries == 0) begin
      fail("a case the test is for did not occur");
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog on simulated time
  initial begin
    #(WATCHDOG_NS);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog expired");
  end

endmodule
