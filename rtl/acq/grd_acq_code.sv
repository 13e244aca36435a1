// Code copy and code samples of the acquisition engine
//
// At the start of a request the code is copied from the code RAM into a local
// RAM of 64 words of 256 chips, so later host writes to the slot do not reach
// the search. A code transform then reads the copy one chip per code sample
// and gives the sample value +-64 with its BOC subcarrier, or 0 past the end
// of the segment.
module grd_acq_code
  import grd_pkg::*;
  import grd_acq_pkg::*;
#(
    parameter  int FFT_POINTS = LARGE_FFT_POINTS,
    localparam int LOG2       = $clog2(FFT_POINTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Copy
    input  logic     i_copy,
    input  acq_req_t i_req,
    input  logic     i_abort,
    output logic     o_copy_done,

    // Code RAM client
    output code_rd_req_t o_code_req,
    input  logic         i_code_gnt,
    input  code_rd_rsp_t i_code_rsp,

    // Segment samples: two cycles after the start and every cycle after it
    input  logic                      i_seg_start,
    input  logic        [ACQ_S_W-1:0] i_seg_first,
    input  logic        [   LOG2-1:0] i_seg_count,
    output logic signed [ACQ_D_W-1:0] o_value
);

  localparam int COPY_ADDR_W = $clog2(ACQ_CODE_WORDS);
  localparam int BIT_W = $clog2(CODE_WORD_BITS);

  // Copy state
  logic                             copying_r;
  logic        [     COPY_ADDR_W:0] asked_r;
  logic        [     COPY_ADDR_W:0] got_r;
  logic        [     COPY_ADDR_W:0] words_r;
  logic        [   CODE_SLOT_W-1:0] slot_r;
  logic        [    CODE_LEN_W-1:0] len_r;
  logic        [               1:0] spc_log2_r;
  logic        [         BOC_W-1:0] boc_r;
  logic                             boc_cos_r;
  logic                             done_r;

  // Sample stream
  logic                             active_r;
  logic        [          LOG2-1:0] left_r;
  logic        [          LOG2-1:0] nonzero_r;
  logic        [        CHIP_W-1:0] chip_r;
  logic        [               1:0] sub_r;
  logic        [        CHIP_W-1:0] chip;
  logic        [               1:0] sub;
  logic                             stream;
  logic                             s1_nonzero_r;
  logic        [         BIT_W-1:0] s1_bit_r;
  logic                             s1_subcarrier_r;
  logic        [   COPY_ADDR_W-1:0] ram_addr;
  logic                             ram_en;
  logic        [CODE_WORD_BITS-1:0] ram_rdata;
  logic signed [       ACQ_D_W-1:0] value_r;
  logic        [               1:0] half_count;
  logic                             subcarrier;

  // Copy: ask for each word of the code in turn, write the answers in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copying_r <= 1'b0;
      done_r    <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (i_abort) begin
        copying_r <= 1'b0;
      end else if (i_copy) begin
        copying_r <= 1'b1;
      end else if (copying_r && got_r == words_r) begin
        copying_r <= 1'b0;
        done_r    <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_copy) begin
      asked_r    <= '0;
      got_r      <= '0;
      words_r    <= (COPY_ADDR_W + 1)'((i_req.code_len + CODE_LEN_W'(CODE_WORD_BITS - 1)) >> BIT_W);
      slot_r     <= i_req.code_slot;
      len_r      <= i_req.code_len;
      spc_log2_r <= i_req.spc_log2;
      boc_r      <= i_req.boc_ratio;
      boc_cos_r  <= i_req.boc_cos;
    end else begin
      if (o_code_req.valid && i_code_gnt) begin
        asked_r <= asked_r + 1'b1;
      end
      if (copying_r && i_code_rsp.valid) begin
        got_r <= got_r + 1'b1;
      end
    end
  end

  assign o_code_req.valid = copying_r && asked_r != words_r && !i_abort;
  assign o_code_req.addr  = {slot_r, asked_r[COPY_ADDR_W-1:0]};
  assign o_copy_done      = done_r;

  // Sample stream: chip and sub-sample counters, wrapping at the code length
  assign stream           = i_seg_start || active_r;
  assign chip             = i_seg_start ? CHIP_W'(i_seg_first >> spc_log2_r) : chip_r;
  assign sub              = i_seg_start ? 2'(i_seg_first & ACQ_S_W'((1 << spc_log2_r) - 1)) : sub_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_abort) begin
      active_r <= 1'b0;
    end else if (i_seg_start) begin
      active_r <= 1'b1;
    end else if (active_r && left_r == '0) begin
      active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream) begin
      left_r <= i_seg_start ? LOG2'(FFT_POINTS - 2) : left_r - 1'b1;
      if (i_seg_start) begin
        nonzero_r <= i_seg_count == '0 ? '0 : i_seg_count - 1'b1;
      end else if (nonzero_r != '0) begin
        nonzero_r <= nonzero_r - 1'b1;
      end
      if (sub == 2'((1 << spc_log2_r) - 1)) begin
        sub_r  <= '0;
        chip_r <= chip == CHIP_W'(len_r - 1'b1) ? '0 : chip + 1'b1;
      end else begin
        sub_r  <= sub + 1'b1;
        chip_r <= chip;
      end
    end
  end

  // Half sub-chip count of the sample within its chip, and the subcarrier bit
  assign half_count = 2'(8'((9'(boc_r) * 9'(sub)) << 1) >> spc_log2_r);

  always_comb begin
    subcarrier = boc_r[0] & chip[0] ^ half_count[1];
    if (boc_cos_r) begin
      subcarrier = subcarrier ^ half_count[0];
    end
    if (boc_r == '0) begin
      subcarrier = 1'b0;
    end
  end

  // Copy RAM: written by the copy, read by the stream
  assign ram_en   = (copying_r && i_code_rsp.valid) || stream;
  assign ram_addr = copying_r ? got_r[COPY_ADDR_W-1:0] : chip[CHIP_W-1:BIT_W];

  grd_ram_1rw #(
      .WIDTH(CODE_WORD_BITS),
      .DEPTH(ACQ_CODE_WORDS)
  ) u_copy (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && ram_en),
      .i_we   (copying_r),
      .i_addr (ram_addr),
      .i_wdata(i_code_rsp.data),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    s1_bit_r        <= chip[BIT_W-1:0];
    s1_subcarrier_r <= subcarrier;
    s1_nonzero_r    <= i_seg_start ? i_seg_count != '0 : active_r && nonzero_r != '0;
  end

  // Sample value: a chip bit of 1 is the replica value -1
  always_ff @(posedge i_clk) begin
    if (!s1_nonzero_r) begin
      value_r <= '0;
    end else if (ram_rdata[s1_bit_r] ^ s1_subcarrier_r) begin
      value_r <= -ACQ_D_W'(ACQ_CODE_AMP);
    end else begin
      value_r <= ACQ_D_W'(ACQ_CODE_AMP);
    end
  end

  assign o_value = value_r;

  logic unused_req;
  assign unused_req = ^i_req;

  // Checks
  // verilog_format: off
  a_copy_not_streaming: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copying_r |-> !stream)
    else $error("%m: a code transform started while the code is copied");
  a_answers_asked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copying_r && i_code_rsp.valid |-> got_r < asked_r)
    else $error("%m: code RAM answer with no read outstanding");
  // verilog_format: on

endmodule
