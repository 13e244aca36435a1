// Testbench of the array head's elements around their sample resets, on grd_array_pair
//
// The array is enabled with no element live, so it stays down and decides for
// every element once per frame. Each element's FIFO head and reset level are
// random, with reset stretches from one cycle up, and its await and
// erased-sample count follow the head's actions as the port keeps them.
// Expected actions come from the reset rules: an entry seen while its reset
// is seen was captured before the reset and is discarded, restart mark or not,
// and after the reset the element drops entries until the restart mark, which
// makes it live. GRD_ARRAY_RESET_LARGE selects four elements.
module tb_array_reset;
  import grd_pkg::*;

`ifdef GRD_ARRAY_RESET_LARGE
  localparam int NP = LARGE_PORTS;
`else
  localparam int NP = SMALL_PORTS;
`endif
  localparam int FIFO_DEPTH = 16;
  localparam int CYCLES = 200_000;
  localparam int SETTLE_CYCLES = 200;

  logic                                      clk = 1'b0;
  logic                                      rst_n;
  logic      [   PORT_W-1:0]                 slot;
  logic      [SMP_IDX_W-1:0]                 time_now;
  logic      [       NP-1:0]                 fifo_valid;
  fe_entry_t [       NP-1:0]                 fifo_data;
  logic      [       NP-1:0]                 live;
  logic      [       NP-1:0]                 in_reset;
  logic      [       NP-1:0]                 await_r;
  logic      [       NP-1:0][DROP_RUN_W-1:0] inserted_r;
  logic      [       NP-1:0]                 pop;
  logic      [       NP-1:0]                 insert;
  logic      [       NP-1:0]                 skip;
  logic      [       NP-1:0]                 go_live;
  logic      [       NP-1:0]                 clear_await;
  logic      [       NP-1:0][DROP_RUN_W-1:0] drops;
  logic                                      active;
  logic                                      leave;
  logic                                      emit_valid;
  logic                                      emit_erased;
  logic      [    RAW_W-1:0]                 emit_i;
  logic      [    RAW_W-1:0]                 emit_q;
  logic                                      emit_mark;
  logic                                      emit_first;
  logic      [    TAG_W-1:0]                 emit_tag;
  logic      [SMP_IDX_W-1:0]                 emit_index;
  logic                                      arr_up;
  logic                                      unpaired;
  logic                                      port_down;
  logic                                      time_valid;
  logic      [SMP_IDX_W-1:0]                 arr_time;
  logic      [   PORT_W-1:0]                 count_element;
  logic                                      count_live;
  logic                                      evt_down;
  logic                                      evt_pair_error;

  always #1.25 clk = ~clk;

  grd_array_pair #(
      .NUM_PORTS (NP),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_slot          (slot),
      .i_en            (1'b1),
      .i_ref_port      ('0),
      .i_time          (time_now),
      .i_fifo_valid    (fifo_valid),
      .i_fifo_data     (fifo_data),
      .i_live          (live),
      .i_lost          ('0),
      .i_await         (await_r),
      .i_in_reset      (in_reset),
      .i_inserted      (inserted_r),
      .o_pop           (pop),
      .o_insert        (insert),
      .o_skip          (skip),
      .o_go_live       (go_live),
      .o_clear_await   (clear_await),
      .o_drops         (drops),
      .o_active        (active),
      .o_leave         (leave),
      .o_emit_valid    (emit_valid),
      .o_emit_erased   (emit_erased),
      .o_emit_i        (emit_i),
      .o_emit_q        (emit_q),
      .o_emit_mark     (emit_mark),
      .o_emit_first    (emit_first),
      .o_emit_tag      (emit_tag),
      .o_emit_index    (emit_index),
      .o_up            (arr_up),
      .o_unpaired      (unpaired),
      .o_port_down     (port_down),
      .o_time_valid    (time_valid),
      .o_time          (arr_time),
      .o_count_element (count_element),
      .o_count_live    (count_live),
      .o_evt_down      (evt_down),
      .o_evt_pair_error(evt_pair_error)
  );

  // Slots, time and the element state that the port keeps
  int reset_left[NP];

  always @(posedge clk) begin
    if (!rst_n) begin
      slot       <= '0;
      time_now   <= '0;
      await_r    <= '0;
      inserted_r <= '0;
    end else begin
      slot     <= slot + PORT_W'(1);
      time_now <= time_now + SMP_IDX_W'(1);
      for (int k = 0; k < NP; k++) begin
        if (in_reset[k]) await_r[k] <= 1'b1;
        else if (clear_await[k]) await_r[k] <= 1'b0;
        if (in_reset[k] || go_live[k]) inserted_r[k] <= '0;
        else if (insert[k] || skip[k]) inserted_r[k] <= inserted_r[k] + DROP_RUN_W'(1);
        else if (pop[k]) inserted_r[k] <= '0;
      end
    end
  end

  // Random heads and reset stretches, changed between clock edges
  always @(negedge clk) begin
    for (int k = 0; k < NP; k++) begin
      fifo_valid[k] = $urandom_range(0, 9) < 7;
      fifo_data[k].tag = TAG_W'($urandom);
      fifo_data[k].drops = $urandom_range(0, 9) < 3 ? '1 : DROP_RUN_W'($urandom_range(0, 3));
      fifo_data[k].mark = 1'b0;
      fifo_data[k].i = RAW_W'($urandom);
      fifo_data[k].q = RAW_W'($urandom);
      if (reset_left[k] == 0) begin
        in_reset[k]   = !in_reset[k];
        reset_left[k] = $urandom_range(0, 3) == 0 ? 1 : $urandom_range(1, 40);
      end
      reset_left[k]--;
    end
  end

  // Checks at each decision of the down state
  int errors = 0;
  int discarded_marks = 0;
  int made_live = 0;
  int cycle = 0;

  function automatic void error(string text);
    errors++;
    if (errors < 10) $display("ERROR: cycle %0d %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle > SETTLE_CYCLES) begin
      for (int k = 0; k < NP; k++) begin
        if (go_live[k] && in_reset[k]) error($sformatf("element %0d made live in reset", k));
        if (!time_valid || slot != PORT_W'(TDM_SLOTS - 1) || !fifo_valid[k]) continue;
        if (in_reset[k]) begin
          if (!pop[k] || go_live[k]) begin
            error($sformatf(
                  "element %0d in reset: entry with drops %0d not discarded (pop %0d, live %0d)",
                  k,
                  fifo_data[k].drops,
                  pop[k],
                  go_live[k]
                  ));
          end
          if (fifo_data[k].drops == '1) discarded_marks++;
        end else if (await_r[k] && fifo_data[k].drops != '1
                     && inserted_r[k] != DROP_RUN_W'(FIFO_DEPTH)) begin
          if (!pop[k] || go_live[k]) begin
            error($sformatf("element %0d after its reset: entry ahead of the restart mark kept", k
                  ));
          end
        end else begin
          if (!pop[k] || !go_live[k] || clear_await[k] != await_r[k]) begin
            error($sformatf(
                  "element %0d not made live by its entry (pop %0d, live %0d, await %0d)",
                  k,
                  pop[k],
                  go_live[k],
                  await_r[k]
                  ));
          end
          made_live++;
        end
      end
    end
  end

  initial begin
    live = '0;
    in_reset = '0;
    fifo_valid = '0;
    fifo_data = '0;
    for (int k = 0; k < NP; k++) reset_left[k] = $urandom_range(1, 40);
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("%0d restart marks discarded in reset, %0d entries made an element live",
             discarded_marks, made_live);
    if (discarded_marks == 0 || made_live == 0) error("the reset stretches missed a case");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
