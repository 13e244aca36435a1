// AXI4 slave memory with latency, random backpressure on every channel and error injection

logic                    m_awvalid;
logic                    m_awready = 1'b0;
logic [AXI_ID_W-1:0]     m_awid;
logic [AXI_ADDR_W-1:0]   m_awaddr;
logic [AXI_LEN_W-1:0]    m_awlen;
logic [2:0]              m_awsize;
logic [1:0]              m_awburst;
logic [3:0]              m_awcache;
logic [2:0]              m_awprot;
logic                    m_wvalid;
logic                    m_wready = 1'b0;
logic [AXI_DATA_W-1:0]   m_wdata;
logic [AXI_DATA_W/8-1:0] m_wstrb;
logic                    m_wlast;
logic                    m_bvalid = 1'b0;
logic                    m_bready;
logic [AXI_ID_W-1:0]     m_bid = '0;
logic [1:0]              m_bresp = '0;
logic                    m_arvalid;
logic                    m_arready = 1'b0;
logic [AXI_ID_W-1:0]     m_arid;
logic [AXI_ADDR_W-1:0]   m_araddr;
logic [AXI_LEN_W-1:0]    m_arlen;
logic [2:0]              m_arsize;
logic [1:0]              m_arburst;
logic [3:0]              m_arcache;
logic [2:0]              m_arprot;
logic                    m_rvalid = 1'b0;
logic                    m_rready;
logic [AXI_ID_W-1:0]     m_rid = '0;
logic [AXI_DATA_W-1:0]   m_rdata = '0;
logic [1:0]              m_rresp = '0;
logic                    m_rlast = 1'b0;

// Settings
int mem_ready_pct = 70;
int mem_b_lat_min = 2;
int mem_b_lat_max = 24;
int mem_r_lat_min = 2;
int mem_r_lat_max = 16;
// Holds every write channel ready low while set
bit mem_stall = 0;
// With mem_hold_cycles set, an AW valid after mem_hold_idle cycles without one holds AW and W
// for that many cycles. AW and W ready then rise only after their valid, so that the first
// transfer of the burst waits for the whole hold.
int unsigned     mem_hold_cycles = 0;
int unsigned     mem_hold_idle = 600;
int unsigned     mem_holds = 0;
longint unsigned mem_hold_until = 0;
longint unsigned mem_aw_seen = 0;
// Burst number (in AW order, from 0) to the error response it gets
bit [1:0] mem_err_burst[int unsigned];
// Read channel: ready and valid percentage, a stall of AR and R, and errors by AR burst
// number (from 0, counted across resets) on one beat of the burst
int mem_r_ready_pct = 70;
bit mem_r_stall = 0;
// Holds the read data channel alone, so that accepted bursts stay outstanding
bit mem_r_data_stall = 0;
bit [1:0] mem_r_err_burst[int unsigned];
int unsigned mem_r_err_beat[int unsigned];

typedef struct {
  bit [AXI_ADDR_W-1:0] addr;
  int unsigned         len;
  bit [AXI_ID_W-1:0]   id;
  int unsigned         num;
} grd_aw_t;

typedef struct {
  bit [AXI_ADDR_W-1:0] addr;
  int unsigned         beats;
  bit [AXI_ID_W-1:0]   id;
  bit [1:0]            resp;
  int unsigned         num;
  longint unsigned     cycle;
} grd_burst_t;

typedef struct {
  bit [AXI_ID_W-1:0] id;
  bit [1:0]          resp;
  longint unsigned   due;
  int unsigned       num;
} grd_bresp_t;

bit [AXI_DATA_W-1:0] mem_data[bit [AXI_ADDR_W-1:0]];
grd_aw_t             mem_aw_q[$];
bit [AXI_DATA_W:0]   mem_w_q[$];
grd_bresp_t          mem_b_q[$];
grd_burst_t          mem_bursts[$];
grd_aw_t             mem_ar_q[$];
longint unsigned     mem_r_due;
int unsigned         mem_r_beat;
int unsigned         mem_aw_count;
int unsigned         mem_ar_count;
int unsigned         mem_ar_max_outstanding;
longint unsigned     mem_r_last_cycle;

// Accepted read bursts, for the tests
typedef struct {
  bit [AXI_ADDR_W-1:0] addr;
  int unsigned         len;
  bit [AXI_ID_W-1:0]   id;
  bit [3:0]            cache;
  bit [2:0]            prot;
  int unsigned         num;
  longint unsigned     cycle;
} grd_ar_t;
grd_ar_t             mem_ar_log[$];

// Held-payload checks
bit                  mem_aw_hold;
bit [63:0]           mem_aw_prev;
bit                  mem_w_hold;
bit [AXI_DATA_W+16:0] mem_w_prev;
bit                  mem_ar_hold;
bit [63:0]           mem_ar_prev;

function automatic bit [63:0] aw_payload();
  return {m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awcache, m_awprot};
endfunction

function automatic bit [63:0] ar_payload();
  return {m_arid, m_araddr, m_arlen, m_arsize, m_arburst, m_arcache, m_arprot};
endfunction

function automatic void mem_reset_state();
  mem_aw_q.delete();
  mem_w_q.delete();
  mem_b_q.delete();
  mem_ar_q.delete();
  mem_r_beat = 0;
  mem_aw_hold = 0;
  mem_w_hold = 0;
  mem_ar_hold = 0;
  mem_ar_max_outstanding = 0;
endfunction

function automatic void mem_check_aw();
  if (m_awsize != 3'd4) fail($sformatf("awsize %0d", m_awsize));
  if (m_awburst != 2'b01) fail($sformatf("awburst %0d", m_awburst));
  if (m_awcache != 4'b0011) fail($sformatf("awcache %b", m_awcache));
  if (m_awprot != 3'b000) fail($sformatf("awprot %b", m_awprot));
  if (m_awaddr[3:0] != 0) fail($sformatf("awaddr 0x%08h not aligned", m_awaddr));
  if ((m_awaddr & 32'hFFF) + 16 * (m_awlen + 1) > 32'h1000)
    fail($sformatf("burst at 0x%08h, %0d beats, crosses 4 KB", m_awaddr, m_awlen + 1));
endfunction

// Completed write bursts move data into memory and queue their responses
function automatic void mem_drain_writes();
  while (mem_aw_q.size() != 0 && mem_w_q.size() >= mem_aw_q[0].len + 1) begin
    grd_aw_t    aw;
    grd_bresp_t b;
    grd_burst_t rec;
    aw = mem_aw_q.pop_front();
    for (int k = 0; k <= int'(aw.len); k++) begin
      bit [AXI_DATA_W:0] beat;
      beat = mem_w_q.pop_front();
      if (beat[AXI_DATA_W] != (k == int'(aw.len)))
        fail($sformatf("wlast %0d on beat %0d of a %0d-beat burst", beat[AXI_DATA_W], k, aw.len + 1));
      mem_data[(aw.addr + 32'(16 * k)) >> 4] = beat[AXI_DATA_W-1:0];
    end
    b.id = aw.id;
    b.resp = mem_err_burst.exists(aw.num) ? mem_err_burst[aw.num] : AXI_RESP_OKAY;
    b.due = cycle + longint'(mem_rng.range(mem_b_lat_min, mem_b_lat_max));
    b.num = aw.num;
    mem_b_q.push_back(b);
    rec.addr = aw.addr;
    rec.beats = aw.len + 1;
    rec.id = aw.id;
    rec.resp = b.resp;
    rec.num = aw.num;
    rec.cycle = cycle;
    mem_bursts.push_back(rec);
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    if (m_awvalid === 1'b1 || m_wvalid === 1'b1 || m_arvalid === 1'b1)
      fail("AXI master valid high during core reset");
    mem_reset_state();
    m_awready <= 1'b0;
    m_wready <= 1'b0;
    m_arready <= 1'b0;
    m_bvalid <= 1'b0;
    m_rvalid <= 1'b0;
  end else begin
    // Write hold at the start of a burst
    if (mem_hold_cycles != 0 && m_awvalid === 1'b1 && cycle >= mem_hold_until &&
        cycle - mem_aw_seen >= longint'(mem_hold_idle)) begin
      mem_hold_until = cycle + longint'(mem_hold_cycles);
      mem_holds++;
    end
    if (m_awvalid === 1'b1) mem_aw_seen = cycle;

    // Write address
    if (mem_aw_hold && aw_payload() != mem_aw_prev) fail("AW payload changed while waiting");
    if (mem_aw_hold && m_awvalid !== 1'b1) fail("AW valid dropped before ready");
    if (m_awvalid === 1'b1 && m_awready) begin
      grd_aw_t aw;
      mem_check_aw();
      aw.addr = m_awaddr;
      aw.len = m_awlen;
      aw.id = m_awid;
      aw.num = mem_aw_count++;
      mem_aw_q.push_back(aw);
    end
    mem_aw_hold = m_awvalid === 1'b1 && !m_awready;
    mem_aw_prev = aw_payload();
    m_awready <= !mem_stall && cycle + 1 >= mem_hold_until && mem_rng.chance(mem_ready_pct) &&
        (mem_hold_cycles == 0 || m_awvalid === 1'b1);

    // Write data
    if (mem_w_hold && {m_wlast, m_wstrb, m_wdata} != mem_w_prev) fail("W payload changed while waiting");
    if (mem_w_hold && m_wvalid !== 1'b1) fail("W valid dropped before ready");
    if (m_wvalid === 1'b1 && m_wready) begin
      if (m_wstrb != '1) fail($sformatf("wstrb %h", m_wstrb));
      mem_w_q.push_back({m_wlast, m_wdata});
    end
    mem_w_hold = m_wvalid === 1'b1 && !m_wready;
    mem_w_prev = {m_wlast, m_wstrb, m_wdata};
    m_wready <= !mem_stall && cycle + 1 >= mem_hold_until && mem_rng.chance(mem_ready_pct) &&
        (mem_hold_cycles == 0 || m_wvalid === 1'b1);
    mem_drain_writes();

    // Write response
    if (m_bvalid && m_bready === 1'b1) begin
      void'(mem_b_q.pop_front());
      m_bvalid <= 1'b0;
    end else if (!m_bvalid && mem_b_q.size() != 0 && mem_b_q[0].due <= cycle) begin
      m_bvalid <= 1'b1;
      m_bid <= mem_b_q[0].id;
      m_bresp <= mem_b_q[0].resp;
    end

    // Read address and data
    if (mem_ar_hold && m_arvalid !== 1'b1) fail("AR valid dropped before ready");
    if (mem_ar_hold && ar_payload() != mem_ar_prev) fail("AR payload changed while waiting");
    if (m_arvalid === 1'b1 && m_arready) begin
      grd_aw_t ar;
      grd_ar_t entry;
      ar.addr = m_araddr;
      ar.len = m_arlen;
      ar.id = m_arid;
      ar.num = mem_ar_count++;
      if (m_arsize != 3'd4 || m_arburst != 2'b01) fail("AR size or burst type");
      if (mem_ar_q.size() == 0) mem_r_due = cycle + longint'(mem_rng.range(mem_r_lat_min, mem_r_lat_max));
      mem_ar_q.push_back(ar);
      if (mem_ar_q.size() > mem_ar_max_outstanding) mem_ar_max_outstanding = mem_ar_q.size();
      entry.addr = m_araddr;
      entry.len = m_arlen;
      entry.id = m_arid;
      entry.cache = m_arcache;
      entry.prot = m_arprot;
      entry.num = ar.num;
      entry.cycle = cycle;
      mem_ar_log.push_back(entry);
    end
    mem_ar_hold = m_arvalid === 1'b1 && !m_arready;
    mem_ar_prev = ar_payload();
    m_arready <= !mem_r_stall && mem_rng.chance(mem_r_ready_pct);
    if (m_rvalid && m_rready === 1'b1) begin
      m_rvalid <= 1'b0;
      if (m_rlast) begin
        mem_r_last_cycle = cycle;
        void'(mem_ar_q.pop_front());
        mem_r_beat = 0;
        if (mem_ar_q.size() != 0) mem_r_due = cycle + longint'(mem_rng.range(mem_r_lat_min, mem_r_lat_max));
      end else begin
        mem_r_beat++;
      end
    end else if (!m_rvalid && !mem_r_stall && !mem_r_data_stall && mem_ar_q.size() != 0 && mem_r_due <= cycle &&
                 mem_rng.chance(mem_r_ready_pct)) begin
      bit [AXI_ADDR_W-1:0] addr;
      int unsigned num;
      addr = (mem_ar_q[0].addr + 32'(16 * mem_r_beat)) >> 4;
      num = mem_ar_q[0].num;
      m_rvalid <= 1'b1;
      m_rid <= mem_ar_q[0].id;
      m_rdata <= mem_data.exists(addr) ? mem_data[addr] : '0;
      m_rresp <= (mem_r_err_burst.exists(num) &&
                  (mem_r_err_beat.exists(num) ? mem_r_err_beat[num] : 0) == mem_r_beat) ?
          mem_r_err_burst[num] : AXI_RESP_OKAY;
      m_rlast <= mem_r_beat == mem_ar_q[0].len;
    end
  end
end
