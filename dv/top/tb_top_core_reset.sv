// Core reset alone in mid-traffic, with bus transfers in the first cycle after it
module tb_top_core_reset;
  `include "grd_top_harness.svh"


  initial begin
    bit [31:0] code_words[8];
    bit [31:0] value;
    longint unsigned w[NP];
    longint unsigned release_edge[NP];
    longint unsigned edges;
    bit [1:0] resp;

    watchdog_cycles = 200_000;
    #1;
    gen.noise_sigma[0] = 4.0;
    gen.noise_sigma[1] = 4.0;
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
    check_aligned(0, w[0], 1, w[1], "after core reset");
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
    check_aligned(0, w[0], 1, w[1], "after the second core reset");
    smp_resume();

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
