// Testbench of the stale flag of grd_sbuf across re-alignments
//
// One port is written every four to seven cycles. Now and then it is taken
// down and comes up at a time base one to three blocks below its write index,
// or above it. Engine 0 reads words in its slot from blocks around the
// overrun boundary. The expected flag comes from a write index and its
// maximum kept here: a read is stale once the highest index the port has
// reached is four or more blocks past the block read.
module tb_sbuf_stale;
  import grd_pkg::*;

  localparam int CYCLES = 400_000;
  localparam int ENGINES = 1;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                        rst_n;
  logic         [    ENG_W-1:0]                slot;
  logic                                        wr_valid;
  logic                                        wr_realign;
  smp_t                                        wr_smp;
  logic         [SMP_IDX_W-1:0]                time_now;
  logic         [SMP_IDX_W-1:0]                time_next;
  logic         [          0:0]                port_down;
  logic         [          0:0][SMP_IDX_W-1:0] wr_index;
  logic         [          0:0]                port_up;
  logic         [          0:0]                drift;
  logic                                        mark_valid;
  logic         [   PORT_W-1:0]                mark_port;
  logic         [SMP_IDX_W-1:0]                mark_index;
  sbuf_rd_req_t [  ENGINES-1:0]                req;
  sbuf_rd_rsp_t [  ENGINES-1:0]                rsp;

  grd_sbuf #(
      .NUM_PORTS  (1),
      .NUM_ENGINES(ENGINES)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_slot      (slot),
      .i_wr_valid  (wr_valid),
      .i_wr_port   ('0),
      .i_wr_smp    (wr_smp),
      .i_wr_mark   (1'b0),
      .i_wr_realign(wr_realign),
      .i_wr_up     (wr_realign),
      .i_wr_array  (1'b0),
      .i_wr_index  ('0),
      .i_port_down (port_down),
      .i_check_en  (1'b0),
      .i_time      (time_now),
      .i_time_next (time_next),
      .o_wr_index  (wr_index),
      .o_port_up   (port_up),
      .o_drift     (drift),
      .o_mark_valid(mark_valid),
      .o_mark_port (mark_port),
      .o_mark_index(mark_index),
      .i_req       (req),
      .o_rsp       (rsp)
  );

  assign time_next = time_now + 1'b1;

  // Slot counter
  always_ff @(posedge clk) begin
    if (!rst_n) slot <= '0;
    else slot <= slot + 1'b1;
  end

  // Model of the write index and its maximum, updated with each write
  longint unsigned w_model;
  longint unsigned top_model;
  bit              up_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_model   <= 0;
      top_model <= 0;
      up_model  <= 1'b0;
    end else begin
      longint unsigned w_new;
      w_new = w_model;
      if (wr_valid) w_new = wr_realign ? time_now + 1 : w_model + 1;
      w_model <= w_new;
      if (w_new > top_model) top_model <= w_new;
      if (port_down) up_model <= 1'b0;
      else if (wr_valid && wr_realign) up_model <= 1'b1;
    end
  end

  // Reads: the flag is decided on the index in the cycle of the request
  longint unsigned exp_block   [2];
  bit              exp_stale   [2];
  bit              exp_valid   [2];
  int              reads;
  int              stale_reads;
  int              mark_only;
  int              errors;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_valid <= '{default: 1'b0};
    end else begin
      exp_valid[0] <= req[0].valid;
      exp_block[0] <= longint'(req[0].word) >> 4;
      exp_stale[0] <= (top_model >> 8) >= (longint'(req[0].word) >> 4) + 4;
      exp_valid[1] <= exp_valid[0];
      exp_block[1] <= exp_block[0];
      exp_stale[1] <= exp_stale[0];
      if (rsp[0].valid !== exp_valid[1]) begin
        errors++;
        $display("ERROR: cycle %0t response valid %0b, expected %0b", $time, rsp[0].valid,
                 exp_valid[1]);
      end else if (exp_valid[1]) begin
        reads++;
        if (exp_stale[1]) stale_reads++;
        if (rsp[0].stale !== exp_stale[1]) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR: cycle %0t read of block %0d stale %0b, expected %0b (W %0d, top %0d)",
                $time,
                exp_block[1],
                rsp[0].stale,
                exp_stale[1],
                w_model,
                top_model
            );
        end
      end
    end
  end

  // Reads of words whose block is above the write index but not above the
  // maximum are the case that needs the mark
  always_ff @(posedge clk) begin
    if (rst_n && req[0].valid && (longint'(req[0].word) >> 4) + 4 <= (top_model >> 8) &&
        (longint'(req[0].word) >> 4) + 4 > (w_model >> 8))
      mark_only++;
  end

  // Read requests in slot 0, in blocks from six below the maximum's block to
  // the write index's block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req <= '0;
    end else begin
      longint unsigned low_blk;
      longint unsigned high_blk;
      longint unsigned blk;
      req[0].valid <= 1'b0;
      if (slot == ENG_W'(TDM_SLOTS - 1) && $urandom_range(0, 3) != 0) begin
        high_blk = w_model >> 8;
        low_blk  = (top_model >> 8) - 6;
        if (low_blk > high_blk) low_blk = high_blk - 2;
        blk = low_blk + $urandom_range(0, int'(high_blk - low_blk));
        req[0].valid <= 1'b1;
        req[0].port  <= '0;
        req[0].word  <= WORD_IDX_W'((blk << 4) + $urandom_range(0, 15));
      end
    end
  end

  // Stimulus
  initial begin
    int gap;
    int failures;
    rst_n = 1'b0;
    wr_valid = 1'b0;
    wr_realign = 1'b0;
    wr_smp = '0;
    port_down = 1'b0;
    time_now = 64'h0000_0000_FFFF_0000;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int c = 0; c < CYCLES; c += gap) begin
      gap = 4 + $urandom_range(0, 3);
      @(posedge clk);
      wr_valid <= 1'b1;
      wr_realign <= !port_up[0];
      wr_smp <= smp_t'($urandom);
      @(posedge clk);
      wr_valid   <= 1'b0;
      wr_realign <= 1'b0;
      repeat (gap - 2) @(posedge clk);

      // The time base runs at about the port's rate. Now and then the port
      // goes down and the time base is set where it will come up: mostly
      // one to three blocks back, sometimes ahead.
      case ($urandom_range(
          0, 1999
      ))
        0, 1, 2: begin
          time_now  <= w_model - 64'($urandom_range(200, 900));
          port_down <= 1'b1;
          @(posedge clk);
          port_down <= 1'b0;
        end
        3: begin
          time_now  <= w_model + 64'($urandom_range(0, 1500));
          port_down <= 1'b1;
          @(posedge clk);
          port_down <= 1'b0;
        end
        default: begin
          if ($urandom_range(0, 1) == 0) time_now <= time_now + 1'b1;
        end
      endcase
    end

    repeat (10) @(posedge clk);
    $display("%0d reads, %0d stale, %0d above the write index's overrun boundary", reads,
             stale_reads, mark_only);
    failures = errors;
    if (mark_only < 100) begin
      failures++;
      $display("ERROR: only %0d reads that only the maximum makes stale", mark_only);
    end
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", failures);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
