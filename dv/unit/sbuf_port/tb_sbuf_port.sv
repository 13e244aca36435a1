// Testbench of the drift check of grd_sbuf_port
//
// A port is written every four to seven cycles while the time base walks on
// its own, with jumps that put the difference near the limit and across the
// 32-bit boundary of the split compare. The port down is fed back a cycle
// after the drift request, as the ingest does. Expected values come from a
// 64-bit difference formed here. The high-water mark is checked against the
// highest block of the write index seen here: the greater of the index's
// block and the mark must equal it, and the mark never lies above it.
module tb_sbuf_port;
  import grd_pkg::*;

  localparam int CYCLES = 200_000;
  localparam longint LIMIT = PORT_DRIFT_LIMIT;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                  rst_n;
  logic                  wr_sel;
  logic                  wr_realign;
  smp_t                  wr_smp;
  logic [ SMP_IDX_W-1:0] time_now;
  logic [ SMP_IDX_W-1:0] time_next;
  logic                  port_down;
  logic                  check_en;
  logic [BUF_WORD_W-1:0] rd_data;
  logic [ SMP_IDX_W-1:0] index;
  logic [ SMP_IDX_W-1:0] wr_index;
  logic                  up;
  logic                  drift;
  logic [ BLK_IDX_W-1:0] mark_blk;

  grd_sbuf_port u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wr_sel    (wr_sel),
      .i_wr_realign(wr_realign),
      .i_wr_up     (wr_realign),
      .i_wr_array  (1'b0),
      .i_wr_index  ('0),
      .i_wr_smp    (wr_smp),
      .i_time      (time_now),
      .i_time_next (time_next),
      .i_port_down (port_down),
      .i_check_en  (check_en),
      .i_rd_en     (1'b0),
      .i_rd_addr   ('0),
      .o_rd_data   (rd_data),
      .o_index     (index),
      .o_wr_index  (wr_index),
      .o_up        (up),
      .o_drift     (drift),
      .o_mark_blk  (mark_blk)
  );

  assign time_next = time_now + 1'b1;

  // Model: the request follows two cycles after a cycle in which the check
  // is on and the port is more than a block away, while it stays on
  bit [2:0] far_hist;
  bit [2:0] check_hist;
  int drift_errors;
  int late_errors;
  int drifts;
  int far_cycles;

  function automatic bit far_now();
    longint diff;
    diff = longint'(wr_index - time_now);
    return diff > LIMIT || diff < -LIMIT;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      far_hist   <= '0;
      check_hist <= '0;
      port_down  <= 1'b0;
    end else begin
      bit checking;
      bit expected;
      checking = check_en && up && !port_down;
      far_hist   <= {far_hist[1:0], checking && far_now()};
      check_hist <= {check_hist[1:0], checking};
      expected = far_hist[1] && check_hist[0] && checking;
      if (drift !== expected) begin
        drift_errors++;
        if (drift_errors < 10)
          $display(
              "ERROR: cycle %0t drift %0b, expected %0b (W %0d, T %0d)",
              $time,
              drift,
              expected,
              wr_index,
              time_now
          );
      end
      if (drift) drifts++;
      if (checking && far_now()) far_cycles++;
      port_down <= drift;
    end
  end

  // High-water mark
  longint unsigned top_blk;
  int              mark_errors;
  int              behind_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_blk <= 0;
    end else begin
      longint unsigned w_blk_now;
      longint unsigned top_now;
      w_blk_now = longint'(wr_index) >> 8;
      top_now   = w_blk_now > top_blk ? w_blk_now : top_blk;
      top_blk <= top_now;
      if (w_blk_now < top_now) behind_cycles++;
      if ((w_blk_now > mark_blk ? w_blk_now : longint'(mark_blk)) != top_now ||
          mark_blk > top_now) begin
        mark_errors++;
        if (mark_errors < 10)
          $display(
              "ERROR: cycle %0t mark %0d, write block %0d, highest block %0d",
              $time,
              mark_blk,
              w_blk_now,
              top_now
          );
      end
    end
  end

  // The port must be down within PORT_DRIFT_CYCLES of a far cycle
  int far_age;
  always_ff @(posedge clk) begin
    if (!rst_n || !up || !check_en) begin
      far_age <= 0;
    end else if (far_now() || far_age != 0) begin
      far_age <= far_age + 1;
      if (far_age == PORT_DRIFT_CYCLES) begin
        late_errors++;
        $display("ERROR: cycle %0t port still up %0d cycles after leaving the limit", $time,
                 far_age);
      end
    end
  end

  // Stimulus
  initial begin
    int errors;
    longint base;
    int gap;
    int jump;
    rst_n = 1'b0;
    wr_sel = 1'b0;
    wr_realign = 1'b0;
    wr_smp = '0;
    // Indexes never wrap at 2^64 in the life of the part, so the walk starts
    // well above zero
    time_now = 64'h0000_0001_0000_0000 - 64'd5000;
    check_en = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int c = 0; c < CYCLES; c += gap) begin
      gap = 4 + $urandom_range(0, 3);
      @(posedge clk);
      wr_sel <= 1'b1;
      wr_realign <= !up;
      wr_smp <= smp_t'($urandom);
      @(posedge clk);
      wr_sel <= 1'b0;
      wr_realign <= 1'b0;

      // The time base runs a little faster or slower than the port, and now
      // and then jumps next to the limit or across a 32-bit boundary
      repeat (gap - 2) @(posedge clk);
      case ($urandom_range(
          0, 99
      ))
        0: time_now <= wr_index - SMP_IDX_W'(LIMIT + $urandom_range(0, 2));
        1: time_now <= wr_index + SMP_IDX_W'(LIMIT - 1 + $urandom_range(0, 2));
        2: begin
          base = longint'({$urandom_range(1, 4), 32'hFFFF_FF00});
          time_now <= SMP_IDX_W'(base);
        end
        3: check_en <= !check_en;
        default: begin
          jump = $urandom_range(0, 9) < 5 ? 1 : $urandom_range(0, 2);
          time_now <= time_now + SMP_IDX_W'(jump);
        end
      endcase
    end

    repeat (10) @(posedge clk);
    $display("%0d drift requests, %0d far cycles, %0d cycles below the mark", drifts, far_cycles,
             behind_cycles);
    errors = drift_errors + late_errors + mark_errors;
    if (behind_cycles < 1000) begin
      errors++;
      $display("ERROR: only %0d cycles with the write index below its highest block",
               behind_cycles);
    end
    if (drifts < 50) begin
      errors++;
      $display("ERROR: only %0d drift requests", drifts);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
