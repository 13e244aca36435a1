// Carrier and code NCOs of the current pass, four samples per clock
//
// The issue stage keeps the 48-bit carrier and code fractions and adds the
// precomputed rate multiples, which the engine picks from the bank a cycle
// ahead, to get every sample of the vector exactly. Each 52-bit add is split,
// the low halves in the issue stage and the high halves with the registered
// carries in the next, so each half runs its own recurrence. The chip, epoch,
// overlay and carrier-cycle counters follow on registered carries, and a last
// stage resolves the per-sample chip wraps. The subcarrier is derived further
// down, once the dump decision is known.
module grd_nco
  import grd_pkg::*;
  import grd_engine_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_run,
    input  vec_hdr_t         i_hdr,
    input  vec_smp_t         i_smp,
    input  nco_issue_t       i_issue,
    input  eng_bank_t  [1:0] i_bank,
    output nco_vec_t         o_vec
);

  // Epoch and cycle counters are split in two halves
  localparam int HALF_W = 16;
  localparam int EPOCH_HI_W = EPOCH_W - HALF_W;
  localparam int CYCLE_HI_W = CYCLE_W - HALF_W;

  // Phase adds are split in a low and a high half
  localparam int LO_W = MUL_LO_W;
  localparam int HI_W = MUL_W - LO_W;
  localparam int BASE_HI_W = PHASE_W - LO_W;

  // Issue stage state: low halves of the next vector's base
  logic        [       LO_W-1:0]                 carr_r;
  logic        [       LO_W-1:0]                 code_r;

  // Issue stage arithmetic
  logic        [       LO_W-1:0]                 carr_base;
  logic        [       LO_W-1:0]                 code_base;
  logic        [VEC_SAMPLES-1:0][        LO_W:0] carr_lo;
  logic        [VEC_SAMPLES-1:0][        LO_W:0] code_lo;
  logic        [         LO_W:0]                 carr_next;
  logic        [         LO_W:0]                 code_next;

  // High stage inputs
  vec_hdr_t                                      h_hdr_r;
  vec_smp_t                                      h_smp_r;
  logic        [VEC_SAMPLES-1:0][        LO_W:0] h_carr_lo_r;
  logic        [VEC_SAMPLES-1:0][        LO_W:0] h_code_lo_r;
  logic                                          h_carr_next_r;
  logic                                          h_code_next_r;

  // High stage state: high halves of the next vector's base and the carries
  // into the cycle and chip counts
  logic        [  BASE_HI_W-1:0]                 carr_hi_r;
  logic        [  BASE_HI_W-1:0]                 code_hi_r;
  logic        [            3:0]                 carr_carry_r;
  logic        [            3:0]                 code_carry_r;

  // High stage arithmetic
  eng_bank_t                                     bank_h;
  logic        [            3:0][     MUL_W-1:0] carr_mul_h;
  logic        [            3:0][     MUL_W-1:0] code_mul_h;
  logic        [       HI_W-1:0]                 carr_base_h;
  logic        [       HI_W-1:0]                 code_base_h;
  logic        [VEC_SAMPLES-1:0][      HI_W-1:0] carr_hi;
  logic        [VEC_SAMPLES-1:0][      HI_W-1:0] code_hi;
  logic        [       HI_W-1:0]                 carr_next_hi;
  logic        [       HI_W-1:0]                 code_next_hi;

  // Counter stage inputs
  vec_hdr_t                                      n1_hdr_r;
  vec_smp_t                                      n1_smp_r;
  logic        [VEC_SAMPLES-1:0][   PHASE_W-1:0] n1_carr_phase_r;
  logic        [VEC_SAMPLES-1:0][           3:0] n1_carr_delta_r;
  logic        [VEC_SAMPLES-1:0][   PHASE_W-1:0] n1_code_phase_r;
  logic        [VEC_SAMPLES-1:0][           1:0] n1_code_carry_r;
  logic        [            3:0]                 n1_carr_step_r;
  logic        [            3:0]                 n1_code_step_r;

  // Counter stage
  eng_bank_t                                     bank1;
  logic        [ CODE_LEN_W-1:0]                 len1;
  logic signed [ CODE_LEN_W+1:0]                 chip_sum;
  logic        [     CHIP_W-1:0]                 chip_nxt;
  logic        [     HALF_W-1:0]                 epoch_up;
  logic        [     HALF_W-1:0]                 epoch_down;
  logic        [     HALF_W-1:0]                 epoch_lo_nxt;
  logic        [ EPOCH_HI_W-1:0]                 epoch_hi_nxt;
  logic        [            1:0]                 epoch_carry_nxt;
  logic        [            1:0]                 ovl_nxt;
  logic        [      REL_W-1:0]                 rel_nxt;
  logic        [     HALF_W+1:0]                 cycles_lo_sum;
  logic        [     HALF_W-1:0]                 cycles_lo_nxt;
  logic        [ CYCLE_HI_W-1:0]                 cycles_hi_nxt;
  logic        [            1:0]                 cycles_carry_nxt;
  logic                                          epoch_in_nxt;

  // Resolve stage inputs
  vec_hdr_t                                      n2_hdr_r;
  vec_smp_t                                      n2_smp_r;
  logic        [VEC_SAMPLES-1:0][   PHASE_W-1:0] n2_carr_phase_r;
  logic        [VEC_SAMPLES-1:0][           3:0] n2_carr_delta_r;
  logic        [VEC_SAMPLES-1:0][   PHASE_W-1:0] n2_code_phase_r;
  logic        [VEC_SAMPLES-1:0][           1:0] n2_code_carry_r;
  logic        [     CHIP_W-1:0]                 chip_r;
  logic        [     HALF_W-1:0]                 epoch_lo_r;
  logic        [ EPOCH_HI_W-1:0]                 epoch_hi_r;
  logic        [            1:0]                 epoch_carry_r;
  logic        [            1:0]                 ovl_r;
  logic        [      REL_W-1:0]                 rel_r;
  logic        [     HALF_W-1:0]                 cycles_lo_r;
  logic        [ CYCLE_HI_W-1:0]                 cycles_hi_r;
  logic        [            1:0]                 cycles_carry_r;
  logic                                          epoch_in_r;
  logic                                          wrap_last_r;

  // Resolve stage
  eng_bank_t                                     bank2;
  logic        [ CODE_LEN_W-1:0]                 len2;
  logic        [VEC_SAMPLES-1:0][CODE_LEN_W-1:0] chip_lin;
  logic        [VEC_SAMPLES-1:0]                 wrap;
  logic        [    EPOCH_W-1:0]                 epoch_now;
  logic        [    EPOCH_W-1:0]                 epoch_wrap;
  nco_vec_t                                      vec_nxt;
  nco_vec_t                                      vec_r;

  // Issue stage: low halves of every sample of the vector, from operands the
  // engine has already picked, so no bank or rate select sits before the adds
  assign carr_base = i_hdr.first ? i_issue.carr_base : carr_r;
  assign code_base = i_hdr.first ? i_issue.code_base : code_r;

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      carr_lo[i] = {1'b0, carr_base};
      code_lo[i] = {1'b0, code_base};
      if (i > 0) begin
        carr_lo[i] = {1'b0, carr_base} + {1'b0, i_issue.carr_mul[i-1]};
        code_lo[i] = {1'b0, code_base} + {1'b0, i_issue.code_mul[i-1]};
      end
    end
    carr_next = {1'b0, carr_base} + {1'b0, i_issue.carr_inc};
    code_next = {1'b0, code_base} + {1'b0, i_issue.code_inc};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carr_r <= '0;
      code_r <= '0;
    end else if (i_run && i_hdr.valid) begin
      carr_r <= carr_next[LO_W-1:0];
      code_r <= code_next[LO_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_hdr_r <= '0;
    end else if (i_run) begin
      h_hdr_r <= i_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      h_smp_r       <= i_smp;
      h_carr_lo_r   <= carr_lo;
      h_code_lo_r   <= code_lo;
      h_carr_next_r <= carr_next[LO_W];
      h_code_next_r <= code_next[LO_W];
    end
  end

  // High stage: high halves with the carries out of the low halves
  assign bank_h      = i_bank[h_hdr_r.bank];
  assign carr_mul_h  = h_hdr_r.rate_b ? bank_h.carr_mul_b : bank_h.carr_mul_a;
  assign code_mul_h  = h_hdr_r.rate_b ? bank_h.code_mul_b : bank_h.code_mul_a;
  assign carr_base_h = HI_W'(h_hdr_r.first ? bank_h.carr_phase[PHASE_W-1:LO_W] : carr_hi_r);
  assign code_base_h = HI_W'(h_hdr_r.first ? bank_h.code_phase[PHASE_W-1:LO_W] : code_hi_r);

  always_comb begin
    logic [HI_W-1:0] carr_inc;
    logic [HI_W-1:0] code_inc;
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      carr_hi[i] = carr_base_h;
      code_hi[i] = code_base_h;
      if (i > 0) begin
        carr_hi[i] = carr_base_h + carr_mul_h[i-1][MUL_W-1:LO_W] + HI_W'(h_carr_lo_r[i][LO_W]);
        code_hi[i] = code_base_h + code_mul_h[i-1][MUL_W-1:LO_W] + HI_W'(h_code_lo_r[i][LO_W]);
      end
    end
    carr_inc = h_hdr_r.rate_next ? bank_h.carr_spec[MUL_W-1:LO_W] : carr_mul_h[3][MUL_W-1:LO_W];
    code_inc = h_hdr_r.rate_next ? bank_h.code_spec[MUL_W-1:LO_W] : code_mul_h[3][MUL_W-1:LO_W];
    carr_next_hi = carr_base_h + carr_inc + HI_W'(h_carr_next_r);
    code_next_hi = code_base_h + code_inc + HI_W'(h_code_next_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carr_hi_r    <= '0;
      code_hi_r    <= '0;
      carr_carry_r <= '0;
      code_carry_r <= '0;
    end else if (i_run && h_hdr_r.valid) begin
      carr_hi_r    <= carr_next_hi[BASE_HI_W-1:0];
      code_hi_r    <= code_next_hi[BASE_HI_W-1:0];
      carr_carry_r <= carr_next_hi[HI_W-1:BASE_HI_W];
      code_carry_r <= code_next_hi[HI_W-1:BASE_HI_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n1_hdr_r <= '0;
    end else if (i_run) begin
      n1_hdr_r <= h_hdr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      n1_smp_r       <= h_smp_r;
      n1_carr_step_r <= h_hdr_r.first ? '0 : carr_carry_r;
      n1_code_step_r <= h_hdr_r.first ? '0 : code_carry_r;
      for (int i = 0; i < VEC_SAMPLES; i++) begin
        n1_carr_phase_r[i] <= {carr_hi[i][BASE_HI_W-1:0], h_carr_lo_r[i][LO_W-1:0]};
        n1_carr_delta_r[i] <= carr_hi[i][HI_W-1:BASE_HI_W];
        n1_code_phase_r[i] <= {code_hi[i][BASE_HI_W-1:0], h_code_lo_r[i][LO_W-1:0]};
        n1_code_carry_r[i] <= code_hi[i][BASE_HI_W+1:BASE_HI_W];
      end
    end
  end

  // Counter stage: chip, epoch, overlay and cycle counters on registered carries.
  // The epoch and cycle counters keep the carry out of their low half in a
  // register (-1, 0 or +1) and add it to the high half a cycle later, so no
  // 32-bit carry chain sits in the loop. The resolve stage adds a pending
  // carry back in.
  assign bank1         = i_bank[n1_hdr_r.bank];
  assign len1          = bank1.cfg_old.code_len;
  assign chip_sum      = $signed({3'b0, chip_r}) + (CODE_LEN_W + 2)'($signed(n1_code_step_r));

  assign epoch_up      = epoch_lo_r + 1'b1;
  assign epoch_down    = epoch_lo_r - 1'b1;
  assign cycles_lo_sum = {2'b0, cycles_lo_r} + (HALF_W + 2)'($signed(n1_carr_step_r));

  always_comb begin
    chip_nxt        = chip_sum[CHIP_W-1:0];
    epoch_lo_nxt    = epoch_lo_r;
    epoch_carry_nxt = 2'd0;
    ovl_nxt         = ovl_r;
    epoch_in_nxt    = 1'b0;
    if (chip_sum < 0) begin
      chip_nxt        = CHIP_W'(chip_sum + $signed({2'b0, len1}));
      epoch_lo_nxt    = epoch_down;
      epoch_carry_nxt = epoch_lo_r == '0 ? 2'b11 : 2'b00;
      ovl_nxt         = ovl_r - 1'b1;
    end else if (chip_sum >= $signed({2'b0, len1})) begin
      chip_nxt        = CHIP_W'(chip_sum - $signed({2'b0, len1}));
      epoch_lo_nxt    = epoch_up;
      epoch_carry_nxt = epoch_lo_r == '1 ? 2'b01 : 2'b00;
      ovl_nxt         = ovl_r + 1'b1;
      epoch_in_nxt    = 1'b1;
    end
    epoch_hi_nxt     = epoch_hi_r + EPOCH_HI_W'($signed(epoch_carry_r));
    rel_nxt          = rel_r + REL_W'($signed(n1_code_step_r));
    cycles_lo_nxt    = cycles_lo_sum[HALF_W-1:0];
    cycles_carry_nxt = cycles_lo_sum[HALF_W+1:HALF_W];
    cycles_hi_nxt    = cycles_hi_r + CYCLE_HI_W'($signed(cycles_carry_r));
    if (n1_hdr_r.first) begin
      chip_nxt         = bank1.code_chip;
      epoch_lo_nxt     = bank1.epoch[HALF_W-1:0];
      epoch_hi_nxt     = bank1.epoch[EPOCH_W-1:HALF_W];
      epoch_carry_nxt  = 2'd0;
      ovl_nxt          = bank1.ovl_delta;
      rel_nxt          = bank1.rel_chip;
      cycles_lo_nxt    = bank1.carr_cycles[HALF_W-1:0];
      cycles_hi_nxt    = bank1.carr_cycles[CYCLE_W-1:HALF_W];
      cycles_carry_nxt = 2'd0;
      epoch_in_nxt     = bank1.epoch_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n2_hdr_r       <= '0;
      chip_r         <= '0;
      epoch_lo_r     <= '0;
      epoch_hi_r     <= '0;
      epoch_carry_r  <= '0;
      ovl_r          <= '0;
      rel_r          <= '0;
      cycles_lo_r    <= '0;
      cycles_hi_r    <= '0;
      cycles_carry_r <= '0;
      epoch_in_r     <= 1'b0;
    end else if (i_run) begin
      n2_hdr_r <= n1_hdr_r;
      if (n1_hdr_r.valid) begin
        chip_r         <= chip_nxt;
        epoch_lo_r     <= epoch_lo_nxt;
        epoch_hi_r     <= epoch_hi_nxt;
        epoch_carry_r  <= epoch_carry_nxt;
        ovl_r          <= ovl_nxt;
        rel_r          <= rel_nxt;
        cycles_lo_r    <= cycles_lo_nxt;
        cycles_hi_r    <= cycles_hi_nxt;
        cycles_carry_r <= cycles_carry_nxt;
        epoch_in_r     <= epoch_in_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      n2_smp_r        <= n1_smp_r;
      n2_carr_phase_r <= n1_carr_phase_r;
      n2_carr_delta_r <= n1_carr_delta_r;
      n2_code_phase_r <= n1_code_phase_r;
      n2_code_carry_r <= n1_code_carry_r;
    end
  end

  // Resolve stage: chip wraps inside the vector
  assign bank2 = i_bank[n2_hdr_r.bank];
  assign len2 = bank2.cfg_old.code_len;

  // Epoch with its pending carry, and one past it, side by side
  assign epoch_now = {epoch_hi_r + EPOCH_HI_W'($signed(epoch_carry_r)), epoch_lo_r};
  assign epoch_wrap = {epoch_hi_r, epoch_lo_r} + {EPOCH_HI_W'($signed(epoch_carry_r)), HALF_W'(1)};

  always_comb begin
    vec_nxt = '0;
    vec_nxt.hdr = n2_hdr_r;
    vec_nxt.smp = n2_smp_r;
    vec_nxt.carr_phase = n2_carr_phase_r;
    vec_nxt.carr_delta = n2_carr_delta_r;
    vec_nxt.carr_cycles = {cycles_hi_r + CYCLE_HI_W'($signed(cycles_carry_r)), cycles_lo_r};
    vec_nxt.code_phase = n2_code_phase_r;
    vec_nxt.due_epoch = bank2.due_epoch;
    vec_nxt.live = !n2_hdr_r.tail && {1'b0, n2_hdr_r.vec} < bank2.stop_vec;
    vec_nxt.commit_ok   = bank2.commit_valid && vec_nxt.live && {1'b0, n2_hdr_r.vec} >= bank2.commit_vec;
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      chip_lin[i]          = {1'b0, chip_r} + CODE_LEN_W'(n2_code_carry_r[i]);
      wrap[i]              = chip_lin[i] >= len2;
      vec_nxt.chip[i]      = wrap[i] ? CHIP_W'(chip_lin[i] - len2) : chip_lin[i][CHIP_W-1:0];
      vec_nxt.epoch[i]     = wrap[i] ? epoch_wrap : epoch_now;
      vec_nxt.ovl_delta[i] = ovl_r + 2'(wrap[i]);
      vec_nxt.rel_chip[i]  = rel_r + REL_W'(n2_code_carry_r[i]);
    end
    vec_nxt.epoch_hit[0] = epoch_in_r && (n2_hdr_r.first || !wrap_last_r);
    for (int i = 1; i < VEC_SAMPLES; i++) begin
      vec_nxt.epoch_hit[i] = wrap[i] && !wrap[i-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vec_r.hdr   <= '0;
      wrap_last_r <= 1'b0;
    end else if (i_run) begin
      vec_r.hdr <= vec_nxt.hdr;
      if (n2_hdr_r.valid) begin
        wrap_last_r <= wrap[VEC_SAMPLES-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      vec_r.smp         <= vec_nxt.smp;
      vec_r.carr_phase  <= vec_nxt.carr_phase;
      vec_r.carr_delta  <= vec_nxt.carr_delta;
      vec_r.carr_cycles <= vec_nxt.carr_cycles;
      vec_r.chip        <= vec_nxt.chip;
      vec_r.code_phase  <= vec_nxt.code_phase;
      vec_r.epoch       <= vec_nxt.epoch;
      vec_r.ovl_delta   <= vec_nxt.ovl_delta;
      vec_r.rel_chip    <= vec_nxt.rel_chip;
      vec_r.epoch_hit   <= vec_nxt.epoch_hit;
      vec_r.due_epoch   <= vec_nxt.due_epoch;
      vec_r.live        <= vec_nxt.live;
      vec_r.commit_ok   <= vec_nxt.commit_ok;
    end
  end

  assign o_vec = vec_r;

  // Each stage reads only its own fields of the shared bank
  logic unused_bank;
  assign unused_bank = ^{bank_h, bank1, bank2};

  // Counter checks
  // verilog_format: off
  a_chip_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      n2_hdr_r.valid |-> CODE_LEN_W'(chip_r) < len2)
    else $error("%m: chip count past the code length");
  a_carry_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      n1_hdr_r.valid && !n1_hdr_r.first |-> $signed(n1_code_step_r) >= -2 && $signed(n1_code_step_r) <= 4)
    else $error("%m: code carry out of range, rate or step past its limit");
  a_ovl_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vec_r.hdr.valid |-> vec_r.ovl_delta[0] != 2'b10 && vec_r.ovl_delta[3] != 2'b10)
    else $error("%m: overlay index moved more than one epoch in a pass");
  // verilog_format: on

endmodule
