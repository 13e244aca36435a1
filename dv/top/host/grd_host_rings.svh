// Command ring and dump ring as host software drives them, included after the harness

import grd_host_pkg::*;

localparam int        CMD_BYTES = CMD_WORDS * 4;

// Sample index rounded down to a vector
function automatic longint unsigned al(longint unsigned index);
  return index & ~64'd3;
endfunction

function automatic bit [15:0] profile_reg(int k, int offset);
  return REG_LOOP_PROFILE + 16'(k * 'h40 + offset);
endfunction

// Command ring: software keeps its own write pointer and the number of commands it wrote.
// A SIZE_LOG2 outside 12 to 24 is written as given and acts as the nearer limit.
bit [31:0]       cring_base;
int unsigned     cring_log2 = 12;
int unsigned     cring_log2_written = 12;
longint unsigned cring_wptr = 0;
int unsigned     cring_written = 0;
// Bursts that the reader may be fetching, so that every AR can be checked as it is taken
bit              cring_bursts_checked = 1;

function automatic longint unsigned cring_size();
  return longint'(1) << cring_log2;
endfunction

task automatic cring_setup(bit [31:0] base, int unsigned size_log2, bit enable = 1);
  cring_base = base;
  cring_log2_written = size_log2;
  cring_log2 = (size_log2 < 12) ? 12 : (size_log2 > 24) ? 24 : size_log2;
  cring_wptr = 0;
  wr(ring_reg(RING_CMD, REG_RING_CTRL), 32'(size_log2) << 8);
  wr(ring_reg(RING_CMD, REG_RING_BASE), base);
  wr(ring_reg(RING_CMD, REG_RING_CTRL), (32'(size_log2) << 8) | 32'h2);
  if (enable) wr(ring_reg(RING_CMD, REG_RING_CTRL), (32'(size_log2) << 8) | 32'h1);
endtask

task automatic cring_enable(bit enable);
  wr(ring_reg(RING_CMD, REG_RING_CTRL), (32'(cring_log2_written) << 8) | 32'(enable));
endtask

// One command into memory at the software write pointer, little-endian words, beat 0 first
function automatic void cring_put(grd_cmd_words_t words);
  for (int b = 0; b < CMD_BEATS; b++) begin
    bit [AXI_DATA_W-1:0] beat;
    for (int k = 0; k < 4; k++) beat[32*k+:32] = words[4*b+k];
    mem_data[(cring_base + 32'(cring_wptr) + 32'(16 * b)) >> 4] = beat;
  end
  cring_wptr = (cring_wptr + CMD_BYTES) & (cring_size() - 1);
  cring_written++;
endfunction

task automatic cring_kick(bit [5:0] low_bits = 0);
  wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'(cring_wptr) | 32'(low_bits));
endtask

task automatic cring_read_rptr(output longint unsigned rptr);
  bit [31:0] value;
  rd(ring_reg(RING_CMD, REG_RING_RPTR), value);
  rptr = 64'(value);
endtask

// Wait until the reader has given a verdict on everything up to the software pointer
task automatic cring_wait(longint unsigned target, int max_cycles, string what);
  longint unsigned rptr;
  longint unsigned limit;
  limit = cycle + longint'(max_cycles);
  forever begin
    cring_read_rptr(rptr);
    if (rptr == target) return;
    if (cycle > limit) begin
      fail($sformatf("%s: RPTR 0x%h, expected 0x%h after %0d cycles", what, rptr, target, max_cycles));
      return;
    end
    repeat (16) @(posedge clk);
  end
endtask

// Every read burst as the reader must issue it: one command from inside the ring
always @(posedge clk) begin : cring_ar_check
  if (rst_n && cring_bursts_checked && m_arvalid === 1'b1 && m_arready === 1'b1) begin
    bit [31:0] offset;
    offset = m_araddr - cring_base;
    if (m_arid != 4'(RING_CMD) || m_arlen != 8'd3 || m_arsize != 3'd4 || m_arburst != 2'b01 ||
        m_arcache != 4'b0011 || m_arprot != 3'b000)
      fail($sformatf("read burst id %0d len %0d size %0d burst %0d cache %b prot %b", m_arid, m_arlen,
                     m_arsize, m_arburst, m_arcache, m_arprot));
    if (64'(offset) >= cring_size() || offset[5:0] != 0)
      fail($sformatf("read burst at 0x%08h outside the ring at 0x%08h of %0d bytes or not on a command",
                     m_araddr, cring_base, cring_size()));
  end
end

// Counters of the command checks
typedef struct {
  int unsigned rej[7];
  int unsigned accepted;
  int unsigned ring_drops;
} grd_cmd_counts_t;

task automatic read_cmd_counts(output grd_cmd_counts_t counts);
  bit [31:0] value;
  counts.rej[0] = 0;
  for (int r = 1; r <= 6; r++) begin
    rd(REG_REJ_COUNT + 16'(4 * (r - 1)), value);
    counts.rej[r] = value;
  end
  rd(REG_ACCEPT_COUNT, value);
  counts.accepted = value;
  rd(ring_reg(RING_CMD, REG_RING_DROPS), value);
  counts.ring_drops = value;
endtask

// Dump ring as software consumes it
bit [31:0]       dring_base;
int unsigned     dring_log2;
longint unsigned dring_rptr;
int unsigned     dring_records = 0;

task automatic dring_setup(bit [31:0] base, int unsigned size_log2);
  dring_base = base;
  dring_log2 = size_log2;
  dring_rptr = 0;
  wr(ring_reg(RING_DUMP, REG_RING_CTRL), 32'(size_log2) << 8);
  wr(ring_reg(RING_DUMP, REG_RING_BASE), base);
  wr(ring_reg(RING_DUMP, REG_RING_CTRL), (32'(size_log2) << 8) | 32'h2);
  wr(ring_reg(RING_DUMP, REG_RING_CTRL), (32'(size_log2) << 8) | 32'h1);
endtask

// Take every record written since the last call
task automatic dring_poll(ref grd_host_rec recs[$]);
  bit [31:0] wptr;
  longint unsigned mask;
  mask = (longint'(1) << dring_log2) - 1;
  rd(ring_reg(RING_DUMP, REG_RING_WPTR), wptr);
  while (dring_rptr != 64'(wptr)) begin
    grd_host_beats_t beats;
    grd_host_rec rec;
    for (int b = 0; b < DUMP_BEATS; b++) begin
      bit [31:0] addr;
      addr = (dring_base + 32'(dring_rptr) + 32'(16 * b)) >> 4;
      beats[b] = mem_data.exists(addr) ? mem_data[addr] : '0;
    end
    rec = new();
    rec.unpack(beats);
    if (rec.layout_error != "") fail($sformatf("dump record at 0x%h:%s", dring_rptr, rec.layout_error));
    recs.push_back(rec);
    dring_records++;
    dring_rptr = (dring_rptr + HOST_REC_BYTES) & mask;
  end
  wr(ring_reg(RING_DUMP, REG_RING_RPTR), 32'(dring_rptr));
endtask

// CMD_ISSUE written with address and data together, handed over at or after a given cycle.
// Returns the cycle of the later of the two handshakes and the response.
task automatic issue_at(longint unsigned at_cycle, output longint unsigned taken, output bit [1:0] resp);
  bit aw_done;
  bit w_done;
  host_lock();
  while (cycle + 1 < at_cycle) @(posedge clk);
  s_awaddr <= REG_CMD_ISSUE;
  s_awprot <= 3'b000;
  s_awvalid <= 1'b1;
  s_wdata <= 32'h1;
  s_wstrb <= 4'hF;
  s_wvalid <= 1'b1;
  s_bready <= 1'b1;
  aw_done = 0;
  w_done = 0;
  while (!(aw_done && w_done)) begin
    @(posedge clk);
    if (!aw_done && s_awready) begin
      aw_done = 1;
      s_awvalid <= 1'b0;
    end
    if (!w_done && s_wready) begin
      w_done = 1;
      s_wvalid <= 1'b0;
    end
  end
  taken = cycle;
  while (!s_bvalid) @(posedge clk);
  resp = s_bresp;
  s_bready <= 1'b0;
  host_unlock();
endtask
