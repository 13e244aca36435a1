// Core reset alone in mid-traffic, with bus transfers in the first cycle after it; the large build
// defines GRD_TOP_LARGE first
module tb_top_core_reset;
  `include "grd_top_harness.svh"

  // The master's response ready signals at the first clock edge after each core reset, the edge at
  // which the AXI4-Lite slave takes its first transfer. The interconnect is reset with the core,
  // so no response is due there, but one presented would be taken.
  logic rst_seen = 1'b0;
  bit   first_bready[$];
  bit   first_rready[$];

  // The command reader keeps rready high, so every read beat is taken in the cycle it is offered
  int rready_low = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && m_rvalid && m_rready !== 1'b1) rready_low++;
    if (rst_n === 1'b1 && rst_seen === 1'b0) begin
      first_bready.push_back(m_bready === 1'b1);
      first_rready.push_back(m_rready === 1'b1);
    end
    rst_seen <= rst_n;
  end

  // Command ring started right after a reset, against a memory that answers at once: the first
  // read burst and its data are taken as soon as they are offered
  task automatic ring_after_reset();
    bit [AXI_DATA_W-1:0] beat;
    bit [31:0] value;
    longint unsigned ar_at;
    int ar_before;
    mem_r_ready_pct = 100;
    mem_r_lat_min = 0;
    mem_r_lat_max = 0;
    beat = '0;
    beat[31:0] = 32'(OP_STOP) | (32'd5 << 8);
    mem_data[32'h4001_0000 >> 4] = beat;
    for (int b = 1; b < 4; b++) mem_data[(32'h4001_0000 >> 4) + b] = '0;
    ar_before = mem_ar_log.size();
    wr(ring_reg(RING_CMD, REG_RING_BASE), 32'h4001_0000);
    wr(ring_reg(RING_CMD, REG_RING_CTRL), (32'd12 << 8) | 32'h3);
    wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'h40);
    ar_at = cycle;
    do begin
      repeat (8) @(posedge clk);
      rd(ring_reg(RING_CMD, REG_RING_RPTR), value);
    end while (value != 32'h40 && cycle < ar_at + 2000);
    check(value == 32'h40, $sformatf("command ring RPTR 0x%h after one command fetched from a fast memory", value));
    check(mem_ar_log.size() == ar_before + 1, $sformatf("%0d read bursts for one command", mem_ar_log.size() - ar_before));
    rd_expect(REG_ACCEPT_COUNT, 1, "the ring's STOP accepted");
    check(rready_low == 0, $sformatf("read data waited %0d cycles for rready", rready_low));
    mem_r_ready_pct = 70;
    mem_r_lat_min = 2;
    mem_r_lat_max = 16;
  endtask


  initial begin
    bit [31:0] code_words[8];
    bit [31:0] value;
    longint unsigned w[NP];
    longint unsigned release_edge[NP];
    longint unsigned edges;
    bit [1:0] resp;

    watchdog_cycles = 200_000;
    #1;
    for (int p = 0; p < NP; p++) gen.noise_sigma[p] = 4.0;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);

    // State that the reset must clear, and code words that it must keep
    wr(REG_TIC_PERIOD, 40000);
    wr(REG_TB_CTRL, 32'h31);
    wr(REG_IRQ_ENABLE, 32'h3FFF);
    wr(port_reg(0, REG_PORT_CTRL), 32'h131);
    wr(port_reg(1, REG_HIST_WINDOW), 10);
    wr(REG_CODE_ADDR, 32'(512 * 9));
    for (int k = 0; k < 8; k++) begin
      code_words[k] = test_rng.next32();
      wr(REG_CODE_DATA, code_words[k]);
    end
    wait_samples(0, 300);

    // Core reset in mid-traffic, with transfers in the first cycle after it
    first_cycle_access(32'hC0DE_0001);
    for (int p = 0; p < NP; p++) release_edge[p] = smp_edges[p];
    ring_after_reset();

    note("checking reset values");
    // Registers are back at their reset values
    rd_expect(REG_TIC_PERIOD, 32736, "TIC_PERIOD after core reset");
    rd_expect(REG_TIC_NEXT_LO, 32736, "TIC_NEXT after core reset");
    rd_expect(REG_TB_CTRL, 0, "TB_CTRL after core reset");
    rd_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after core reset");
    rd_expect(REG_TIC_COUNT, 0, "TIC_COUNT after core reset");
    rd_expect(port_reg(0, REG_PORT_CTRL), 0, "PORT_CTRL after core reset");
    rd_expect(port_reg(1, REG_HIST_WINDOW), 0, "HIST_WINDOW after core reset");
    rd_expect(port_reg(0, REG_DROP_COUNT), 0, "DROP_COUNT after core reset");
    for (int ch = 0; ch < NC; ch += 7) rd_expect(ch_reg(ch, REG_CH_STATE), 0, "CH_STATE after core reset");

    // Code RAM kept
    wr(REG_CODE_ADDR, 32'(512 * 9));
    for (int k = 0; k < 8; k++) rd_expect(REG_CODE_DATA, code_words[k], $sformatf("code word %0d kept", k));

    note("waiting for the ports");
    // Ports come back, the first one up at T = 0, both aligned
    for (int p = 0; p < NP; p++) wait_port_up(p);
    wait_samples(0, 200);
    smp_pause();
    read_write_indexes(32'h0, w);
    edges = smp_edges[0] - release_edge[0];
    check(w[0] <= edges && w[0] + 6 >= edges,
          $sformatf("T = %0d after core reset, %0d sample edges since the release", w[0], edges));
    for (int p = 1; p < NP; p++) check_aligned(0, w[0], p, w[p], "after core reset");
    rd_expect(REG_TB_STATUS, 32'h4, "TB_STATUS after core reset", 32'h7);
    smp_resume();

    // A second reset held over many sample periods, and a burst that would have overflowed
    smp_period[1] = 4.0;
    first_cycle_access(32'hC0DE_0002);
    smp_period[1] = SMP_PERIOD;
    for (int p = 0; p < NP; p++) wait_port_up(p);
    rd_expect(port_reg(1, REG_DROP_COUNT), 0, "DROP_COUNT of a burst during core reset");
    rd(port_reg(1, REG_PORT_STATUS), value);
    check(value[1] == 0, "OVERFLOW set by samples during core reset");
    wait_samples(0, 200);
    smp_pause();
    read_write_indexes(32'h0, w);
    for (int p = 1; p < NP; p++) check_aligned(0, w[0], p, w[p], "after the second core reset");
    smp_resume();

    // Response ready at the first edge after each reset (the first entry is the bring-up)
    check(first_bready.size() == 3, $sformatf("testbench: %0d core reset releases seen", first_bready.size()));
    foreach (first_bready[k])
      check(first_bready[k] && first_rready[k], $sformatf(
            "reset %0d: o_m_bready %0d and o_m_rready %0d at the first edge after the release", k, first_bready[k],
            first_rready[k]));

    // Access rules: partial strobes refused, unmapped reads zero, read-only writes ignored
    axil_write(REG_SCRATCH, 32'h1111_2222, resp, 4'h3);
    check(resp == AXI_RESP_SLVERR, $sformatf("partial-strobe write answered %0d", resp));
    rd_expect(REG_SCRATCH, 32'hC0DE_0002, "SCRATCH after a partial-strobe write");
    axil_read(16'h0FF0, value, resp);
    check(resp == AXI_RESP_OKAY && value == 0, $sformatf("unmapped read gave 0x%h resp %0d", value, resp));
    axil_write(REG_ID, 32'h0, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("write to ID answered %0d", resp));
    rd_expect(REG_ID, 32'h4752_4430, "ID after a write");

    finish_test();
  end
endmodule
