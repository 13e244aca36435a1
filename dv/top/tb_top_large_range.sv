// Channel numbers 96 to 127 in the large build: register accesses answer SLVERR and change
// nothing, commands are rejected as MALFORMED
`define GRD_TOP_LARGE
module tb_top_large_range;
  `include "grd_top_harness.svh"

  localparam int CH_ADDRESSABLE = 128;
  localparam int CFG_WORDS = 16;
  localparam int STATUS_WORDS = 4;

  // Defined bits of each shadow word
  function automatic bit [31:0] cfg_mask(int offset);
    case (offset)
      'h00: return 32'h0001_FFFF;
      'h04: return 32'h3FFF_3F3F;
      'h08: return 32'h7FFF_7FFF;
      'h0C: return 32'h3FFF_03FF;
      'h30: return 32'h0000_03FF;
      'h34: return 32'h000F_FFFF;
      'h38, 'h3C: return 32'hFFFF_FFFF;
      default: return 32'h0FFF_0FFF;
    endcase
  endfunction

  // A value for each real channel's shadow word; tracking and control modes stay in range
  function automatic bit [31:0] pattern(int ch, int offset);
    bit [31:0] value;
    value = test_rng.next32() & cfg_mask(offset);
    if (offset == 'h00) value = (value & ~32'hF) | 32'(ch % 3) | (32'((ch / 3) % 3) << 2);
    return value;
  endfunction

  bit [31:0] shadow[NC][CFG_WORDS];
  bit [31:0] status[NC][STATUS_WORDS];

  task automatic read_all(string what, bit compare);
    bit [31:0] value;
    for (int ch = 0; ch < NC; ch++) begin
      for (int k = 0; k < CFG_WORDS; k++) begin
        rd(cfg_reg(ch, 4 * k), value);
        if (compare && (value & cfg_mask(4 * k)) != shadow[ch][k])
          fail($sformatf(
               "%s: channel %0d shadow word 0x%02h reads 0x%08h, written 0x%08h",
               what,
               ch,
               4 * k,
               value,
               shadow[ch][k]
               ));
      end
      for (int k = 0; k < STATUS_WORDS; k++) begin
        rd(ch_reg(ch, REG_CH_STATE + 16'(4 * k)), value);
        if (compare && value != status[ch][k])
          fail($sformatf(
               "%s: channel %0d status word 0x%0h reads 0x%08h, was 0x%08h",
               what,
               ch,
               4 * k,
               value,
               status[ch][k]
               ));
        status[ch][k] = value;
      end
    end
  endtask

  initial begin
    grd_cmd_model cmds;
    bit [31:0] value;
    bit [31:0] accepted;
    bit [31:0] malformed;
    bit [31:0] build;
    bit [1:0] resp;
    longint unsigned now;
    int rejected;
    int accesses;
    int wrong[4];

    watchdog_cycles = 2_000_000;
    #1;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    rd(REG_BUILD, build);
    check(build[11:4] == NC && build[3:0] == NP, $sformatf(
          "BUILD 0x%h is not the large build", build));

    // Known contents in every real channel's shadow
    for (int ch = 0; ch < NC; ch++)
    for (int k = 0; k < CFG_WORDS; k++) begin
      shadow[ch][k] = pattern(ch, 4 * k);
      wr(cfg_reg(ch, 4 * k), shadow[ch][k]);
    end
    read_all("before", 1);

    // Every shadow and status word of channels 96 to 127, written and read; wrong answers
    // are counted per kind, so that the checks of what changed still run
    accesses = 0;
    foreach (wrong[k]) wrong[k] = 0;
    for (int ch = NC; ch < CH_ADDRESSABLE; ch++) begin
      for (int k = 0; k < CFG_WORDS; k++) begin
        axil_write(cfg_reg(ch, 4 * k), ~shadow[ch%NC][k], resp);
        if (resp != AXI_RESP_SLVERR) wrong[0]++;
        axil_read(cfg_reg(ch, 4 * k), value, resp);
        if (resp != AXI_RESP_SLVERR) wrong[1]++;
        accesses += 2;
      end
      for (int k = 0; k < STATUS_WORDS; k++) begin
        axil_write(ch_reg(ch, REG_CH_STATE + 16'(4 * k)), 32'hFFFF_FFFF, resp);
        if (resp != AXI_RESP_SLVERR) wrong[2]++;
        axil_read(ch_reg(ch, REG_CH_STATE + 16'(4 * k)), value, resp);
        if (resp != AXI_RESP_SLVERR) wrong[3]++;
        accesses += 2;
      end
      // The next access after a refused one completes normally
      rd_expect(REG_ID, 32'h4752_4430, $sformatf("ID after the accesses of channel %0d", ch));
    end
    note($sformatf("%0d accesses to channels %0d to %0d", accesses, NC, CH_ADDRESSABLE - 1));
    check(wrong[0] == 0, $sformatf(
          "%0d of %0d shadow writes answered OKAY", wrong[0], CFG_WORDS * (CH_ADDRESSABLE - NC)));
    check(wrong[1] == 0, $sformatf(
          "%0d of %0d shadow reads answered OKAY", wrong[1], CFG_WORDS * (CH_ADDRESSABLE - NC)));
    check(wrong[2] == 0, $sformatf(
          "%0d of %0d status writes answered OKAY", wrong[2], STATUS_WORDS * (CH_ADDRESSABLE - NC)
          ));
    check(wrong[3] == 0, $sformatf(
          "%0d of %0d status reads answered OKAY", wrong[3], STATUS_WORDS * (CH_ADDRESSABLE - NC)));
    read_all("after the accesses", 1);

    // Commands for channels 96 to 127: MALFORMED on every opcode, counted, nothing accepted
    cmds = new(NC);
    rd(REG_ACCEPT_COUNT, accepted);
    rd(REG_REJ_COUNT + 16'(4 * (REJ_MALFORMED - 1)), malformed);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    read_tb_now(now);
    rejected = 0;
    for (int ch = NC; ch < CH_ADDRESSABLE; ch++) begin
      grd_cmd_words_t words;
      longint unsigned w[];
      bit port_up[];
      cmd_op_e op;
      w = new[NP];
      port_up = new[NP];
      foreach (w[p]) begin
        w[p] = now;
        port_up[p] = 1;
      end
      op = cmd_op_e'(1 + (ch % 3));
      words = make_cmd(op, ch, (now + 20000) & ~64'd3, 48'h100, 48'h1000_0000_0000, 0, 0, 0, 0);
      check(cmds.check(words, w, port_up) == REJ_MALFORMED,
            "testbench: the command model accepts the channel");
      issue_cmd(words, resp);
      check(resp == AXI_RESP_SLVERR, $sformatf(
            "%s for channel %0d answered %0d", op.name(), ch, resp));
      rd(REG_CMD_LAST, value);
      check(value[2:0] == REJ_MALFORMED && value[14:8] == ch, $sformatf(
            "CMD_LAST 0x%h after %s for channel %0d", value, op.name(), ch));
      rejected++;
    end
    rd_expect(REG_ACCEPT_COUNT, accepted, "ACCEPT_COUNT after the commands");
    rd_expect(REG_REJ_COUNT + 16'(4 * (REJ_MALFORMED - 1)), malformed + 32'(rejected),
              "REJ_COUNT6 after the commands");
    rd_expect(REG_IRQ_STATUS, 32'd1 << IRQ_CMD_REJECT, "IRQ_STATUS after the commands",
              32'd1 << IRQ_CMD_REJECT);
    read_all("after the commands", 1);

    // The last real channel still answers
    axil_write(cfg_reg(NC - 1, 'h10), 32'h0123_0456, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("write to channel %0d answered %0d", NC - 1, resp));
    rd_expect(cfg_reg(NC - 1, 'h10), 32'h0123_0456, "last channel's tap word", cfg_mask('h10));
    finish_test();
  end
endmodule
