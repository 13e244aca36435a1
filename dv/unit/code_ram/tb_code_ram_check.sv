// Random client and host traffic on one grd_code_ram against a reference
module tb_code_ram_check
  import grd_pkg::*;
#(
    parameter int NUM_ENGINES = 1,
    parameter int CYCLES      = 20_000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int CLIENTS = NUM_ENGINES + 1;
  localparam int LANES = CODE_WORD_BITS / AXIL_DATA_W;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORDS_USED = 6;
  localparam int HOST_BOUND = 8;

  logic                         rst_n = 1'b0;
  code_rd_req_t   [CLIENTS-1:0] req = '0;
  logic           [CLIENTS-1:0] gnt;
  code_rd_rsp_t   [CLIENTS-1:0] rsp;
  code_host_req_t               host_req = '0;
  reg_rsp_t                     host_rsp;

  grd_code_ram #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_req     (req),
      .o_gnt     (gnt),
      .o_rsp     (rsp),
      .i_host_req(host_req),
      .o_host_rsp(host_rsp)
  );

  // Reference: lanes written by the host, the round robin pointer and the
  // reads in flight
  logic [AXIL_DATA_W-1:0] lane_value[WORDS_USED][LANES];
  bit lane_known[WORDS_USED][LANES] = '{default: 1'b0};
  logic [CODE_ADDR_W-1:0] word_addr[WORDS_USED];
  int last_granted = 0;
  int read_client[CODE_RD_LAT];
  int read_word[CODE_RD_LAT];
  bit read_lane_known[CODE_RD_LAT][LANES];
  bit host_busy = 1'b0;
  bit host_write = 1'b0;
  int host_word = 0;
  int host_lane = 0;
  logic [AXIL_DATA_W-1:0] host_data = '0;
  int host_wait = 0;
  int reset_left = 3;
  bit all_at_start = 1'b1;

  int cycle = 0;
  int grants_since_reset = 0;
  int first_grants_contested = 0;
  int lanes_checked = 0;
  int host_reads_checked = 0;
  int errors = 0;

  // Round robin from the client after the last one granted
  function automatic int next_client(logic [CLIENTS-1:0] want, int last);
    for (int step = 1; step <= CLIENTS; step++) begin
      int c;
      c = (last + step) % CLIENTS;
      if (want[c]) return c;
    end
    return -1;
  endfunction

  function automatic int word_of(logic [CODE_ADDR_W-1:0] addr);
    for (int w = 0; w < WORDS_USED; w++) if (word_addr[w] == addr) return w;
    return -1;
  endfunction

  initial begin
    word_addr[0] = CODE_ADDR_W'($urandom);
    for (int w = 1; w < WORDS_USED; w++) begin
      word_addr[w] = word_addr[w-1] + CODE_ADDR_W'(1 + $urandom_range(0, 40));
    end
    for (int s = 0; s < CODE_RD_LAT; s++) read_client[s] = -1;
  end

  always @(posedge i_clk) begin
    logic [CLIENTS-1:0] want;
    int winner;
    int due;
    code_rd_req_t [CLIENTS-1:0] req_next;
    code_host_req_t host_next;

    cycle++;
    for (int c = 0; c < CLIENTS; c++) want[c] = req[c].valid;
    req_next  = req;
    host_next = '0;

    if (!rst_n) begin
      // Nothing is granted or answered in reset
      if (gnt !== '0 || host_rsp.valid !== 1'b0) begin
        errors++;
        $error("%m: grant %b or host answer in reset", gnt);
      end

      // A write in flight may or may not reach the RAM
      if (host_busy && host_write) lane_known[host_word][host_lane] = 1'b0;
      host_busy = 1'b0;

      // Client 0 counts as the last one granted after a reset
      last_granted = 0;
      for (int s = 0; s < CODE_RD_LAT; s++) read_client[s] = -1;
      req_next = '0;

      // Every client asks in the first cycle after some of the resets
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        if (all_at_start) begin
          for (int c = 0; c < CLIENTS; c++) begin
            req_next[c].valid = 1'b1;
            req_next[c].addr  = word_addr[$urandom_range(0, WORDS_USED-1)];
          end
        end
      end
    end else begin
      // Grant
      winner = next_client(want, last_granted);
      if (gnt !== '0 && !$onehot(gnt)) begin
        errors++;
        $error("%m: grants %b in one cycle", gnt);
      end else if (gnt !== '0) begin
        if (winner < 0 || gnt !== CLIENTS'(1) << winner) begin
          errors++;
          $error("%m: cycle %0d: grant %b for requests %b, expected client %0d after client %0d",
                 cycle, gnt, want, winner, last_granted);
        end
        if ($countones(want) > 1 && grants_since_reset == 0) first_grants_contested++;
      end else if (want != '0 && !host_busy) begin
        errors++;
        $error("%m: cycle %0d: requests %b and no host access, but no grant", cycle, want);
      end

      // Responses of the reads granted CODE_RD_LAT cycles ago
      due = read_client[CODE_RD_LAT-1];
      for (int c = 0; c < CLIENTS; c++) begin
        if (rsp[c].valid !== (c == due)) begin
          errors++;
          $error("%m: cycle %0d: response valid %b at client %0d, expected %b", cycle,
                 rsp[c].valid, c, c == due);
        end
      end
      if (due >= 0) begin
        for (int l = 0; l < LANES; l++) begin
          if (read_lane_known[CODE_RD_LAT-1][l]) begin
            lanes_checked++;
            if (rsp[due].data[l*AXIL_DATA_W+:AXIL_DATA_W] !== lane_value[read_word[CODE_RD_LAT-1]][l]) begin
              errors++;
              $error("%m: cycle %0d: client %0d lane %0d read %h, expected %h", cycle, due, l,
                     rsp[due].data[l*AXIL_DATA_W+:AXIL_DATA_W],
                     lane_value[read_word[CODE_RD_LAT-1]][l]);
            end
          end
        end
      end
      for (int s = CODE_RD_LAT - 1; s > 0; s--) begin
        read_client[s] = read_client[s-1];
        read_word[s] = read_word[s-1];
        read_lane_known[s] = read_lane_known[s-1];
      end
      read_client[0] = -1;
      if (gnt !== '0 && winner >= 0 && gnt === CLIENTS'(1) << winner) begin
        grants_since_reset++;
        last_granted   = winner;
        read_client[0] = winner;
        read_word[0]   = word_of(req[winner].addr);
        for (int l = 0; l < LANES; l++) begin
          read_lane_known[0][l] = lane_known[read_word[0]][l]
              && !(host_busy && host_write && host_word == read_word[0] && host_lane == l);
        end
      end

      // Host answer
      if (host_rsp.valid === 1'b1) begin
        if (!host_busy) begin
          errors++;
          $error("%m: cycle %0d: host answer without an access", cycle);
        end else if (!host_write) begin
          if (lane_known[host_word][host_lane]) begin
            host_reads_checked++;
            if (host_rsp.rdata !== lane_value[host_word][host_lane]) begin
              errors++;
              $error("%m: cycle %0d: host read %h, expected %h", cycle, host_rsp.rdata,
                     lane_value[host_word][host_lane]);
            end
          end
        end else begin
          lane_value[host_word][host_lane] = host_data;
          lane_known[host_word][host_lane] = 1'b1;
        end
        host_busy = 1'b0;
      end else if (host_busy && ++host_wait > HOST_BOUND) begin
        errors++;
        $error("%m: cycle %0d: host access not answered within %0d cycles", cycle, HOST_BOUND);
        host_busy = 1'b0;
      end

      // Requests are held until granted
      for (int c = 0; c < CLIENTS; c++) begin
        if (gnt[c] === 1'b1) req_next[c].valid = 1'b0;
        if (!req_next[c].valid && $urandom_range(0, 99) < 40) begin
          req_next[c].valid = 1'b1;
          req_next[c].addr  = word_addr[$urandom_range(0, WORDS_USED-1)];
        end
      end

      // One host access at a time, writes first so that reads find data
      if (!host_busy && $urandom_range(0, 99) < 30) begin
        host_busy = 1'b1;
        host_wait = 0;
        host_word = $urandom_range(0, WORDS_USED - 1);
        host_lane = $urandom_range(0, LANES - 1);
        host_write = cycle < CYCLES / 4 ? $urandom_range(0, 99) < 80 : $urandom_range(0, 99) < 30;
        host_data = $urandom;
        host_next.valid = 1'b1;
        host_next.write = host_write;
        host_next.addr = {word_addr[host_word], LANE_W'(host_lane)};
        host_next.wdata = host_data;
      end

      // Resets in mid-traffic
      if (cycle < CYCLES - 100 && $urandom_range(0, 999) < 4) begin
        rst_n <= 1'b0;
        reset_left = $urandom_range(1, 3);
        all_at_start = $urandom_range(0, 1) == 1;
        req_next = '0;
        host_next = '0;
        grants_since_reset = 0;
      end
    end

    req <= req_next;
    host_req <= host_next;
  end

  assign o_errors = errors;

  initial begin
    o_done = 1'b0;
    wait (cycle >= CYCLES);
    if (first_grants_contested == 0 || lanes_checked == 0 || host_reads_checked == 0) begin
      errors++;
      $error("%m: %0d contested first grants, %0d lanes and %0d host reads checked",
             first_grants_contested, lanes_checked, host_reads_checked);
    end
    $display("%m: %0d contested first grants after reset, %0d lanes and %0d host reads checked",
             first_grants_contested, lanes_checked, host_reads_checked);
    o_done = 1'b1;
  end

endmodule
