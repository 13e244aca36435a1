// Carrier and code NCOs of the current pass, four samples per clock
//
// The issue stage keeps the 48-bit carrier and code fractions and adds the
// precomputed rate multiples to get every sample of the vector exactly. The
// chip, epoch, overlay and carrier-cycle counters follow one stage later on
// registered carries, and a third stage resolves the per-sample chip wraps.
// The subcarrier is derived further down, once the dump decision is known.
module grd_nco
  import grd_pkg::*;
  import grd_engine_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_run,
    input  vec_hdr_t        i_hdr,
    input  vec_smp_t        i_smp,
    input  eng_bank_t [1:0] i_bank,
    output nco_vec_t        o_vec
);

  // Epoch and cycle counters are split in two halves
  localparam int HALF_W = 16;
  localparam int EPOCH_HI_W = EPOCH_W - HALF_W;
  localparam int CYCLE_HI_W = CYCLE_W - HALF_W;

  // Issue stage state
  logic        [    PHASE_W-1:0]                 carr_r;
  logic        [    PHASE_W-1:0]                 code_r;
  logic        [            3:0]                 carr_carry_r;
  logic        [            3:0]                 code_carry_r;

  // Issue stage arithmetic
  eng_bank_t                                     bank0;
  logic                                          use_b0;
  logic                                          into_target;
  logic        [            3:0][     MUL_W-1:0] carr_mul;
  logic        [            3:0][     MUL_W-1:0] code_mul;
  logic        [    PHASE_W-1:0]                 carr_base;
  logic        [    PHASE_W-1:0]                 code_base;
  logic        [VEC_SAMPLES-1:0][     MUL_W-1:0] carr_sum;
  logic        [VEC_SAMPLES-1:0][     MUL_W-1:0] code_sum;
  logic        [      MUL_W-1:0]                 carr_next;
  logic        [      MUL_W-1:0]                 code_next;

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

  // Issue stage: every sample of the vector from the base and the multiples
  assign bank0       = i_bank[i_hdr.bank];
  assign use_b0      = {1'b0, i_hdr.vec} >= bank0.rate_vec;
  assign into_target = {1'b0, i_hdr.vec} + 1'b1 == bank0.rate_vec;
  assign carr_mul    = use_b0 ? bank0.carr_mul_b : bank0.carr_mul_a;
  assign code_mul    = use_b0 ? bank0.code_mul_b : bank0.code_mul_a;
  assign carr_base   = i_hdr.first ? bank0.carr_phase : carr_r;
  assign code_base   = i_hdr.first ? bank0.code_phase : code_r;

  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      carr_sum[i] = MUL_W'(carr_base);
      code_sum[i] = MUL_W'(code_base);
      if (i > 0) begin
        carr_sum[i] = MUL_W'(carr_base) + carr_mul[i-1];
        code_sum[i] = MUL_W'(code_base) + code_mul[i-1];
      end
    end
  end

  assign carr_next = MUL_W'(carr_base) + (into_target ? bank0.carr_spec : carr_mul[3]);
  assign code_next = MUL_W'(code_base) + (into_target ? bank0.code_spec : code_mul[3]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carr_r       <= '0;
      code_r       <= '0;
      carr_carry_r <= '0;
      code_carry_r <= '0;
    end else if (i_run && i_hdr.valid) begin
      carr_r       <= carr_next[PHASE_W-1:0];
      code_r       <= code_next[PHASE_W-1:0];
      carr_carry_r <= carr_next[MUL_W-1:PHASE_W];
      code_carry_r <= code_next[MUL_W-1:PHASE_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n1_hdr_r <= '0;
    end else if (i_run) begin
      n1_hdr_r <= i_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      n1_smp_r       <= i_smp;
      n1_carr_step_r <= i_hdr.first ? '0 : carr_carry_r;
      n1_code_step_r <= i_hdr.first ? '0 : code_carry_r;
      for (int i = 0; i < VEC_SAMPLES; i++) begin
        n1_carr_phase_r[i] <= carr_sum[i][PHASE_W-1:0];
        n1_carr_delta_r[i] <= carr_sum[i][MUL_W-1:PHASE_W];
        n1_code_phase_r[i] <= code_sum[i][PHASE_W-1:0];
        n1_code_carry_r[i] <= code_sum[i][PHASE_W+1:PHASE_W];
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
    vec_nxt             = '0;
    vec_nxt.hdr         = n2_hdr_r;
    vec_nxt.smp         = n2_smp_r;
    vec_nxt.carr_phase  = n2_carr_phase_r;
    vec_nxt.carr_delta  = n2_carr_delta_r;
    vec_nxt.carr_cycles = {cycles_hi_r + CYCLE_HI_W'($signed(cycles_carry_r)), cycles_lo_r};
    vec_nxt.code_phase  = n2_code_phase_r;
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
    end
  end

  assign o_vec = vec_r;

  // Each stage reads only its own fields of the shared bank
  logic unused_bank;
  assign unused_bank = ^{bank0, bank1, bank2};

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
