// Carrier wipe-off, eight complex taps and the saturating accumulators
//
// A vector that holds an integration boundary is summed in two parts: the
// samples before the closing sample finish the old integration and the rest
// start the new one, each with the shift of its own configuration. The
// accumulators keep seven fractional bits so the pre-shift adds no bias.
module grd_correlator
  import grd_pkg::*;
  import grd_engine_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_run,
    input  rep_vec_t                                       i_vec,
    input  eng_bank_t [1:0]                                i_bank,
    output vec_hdr_t                                       o_hdr,
    output logic      [1:0][TAPS-1:0][1:0][     ACC_W-1:0] o_dump_taps,
    output logic      [1:0]                                o_dump_sat,
    output logic      [1:0][TAPS-1:0][1:0][ACC_FULL_W-1:0] o_end_acc,
    output logic      [1:0]                                o_end_sat
);

  localparam int ADD_W = V_W + ACC_FRAC;
  localparam int SUM_LO_W = ADD_W - 1;
  localparam int SUM_TOP_W = ACC_FULL_W + 1 - SUM_LO_W;
  localparam logic signed [ACC_FULL_W:0] ACC_MAX = (ACC_FULL_W + 1)'((1 << (ACC_FULL_W - 1)) - 1);
  localparam logic signed [ACC_FULL_W:0] ACC_MIN = -(ACC_FULL_W + 1)'(1 << (ACC_FULL_W - 1));

  // Wipe-off stage
  logic      [VEC_SAMPLES-1:0][     1:0][       Y_W-1:0]                 wiped;
  vec_hdr_t                                                              c1_hdr_r;
  close_t                                                                c1_close_r;
  logic      [VEC_SAMPLES-1:0][     1:0][       Y_W-1:0]                 c1_y_r;
  logic      [VEC_SAMPLES-1:0][TAPS-1:0]                                 c1_replica_r;

  // Tap sum stage
  eng_bank_t                                                             bank1;
  logic      [       TAPS-1:0][     1:0][       V_W-1:0]                 sum_lo;
  logic      [       TAPS-1:0][     1:0][       V_W-1:0]                 sum_hi;
  logic      [    SHIFT_W-1:0]                                           shift_lo;
  logic      [    SHIFT_W-1:0]                                           shift_hi;
  logic      [       TAPS-1:0][     1:0][     ADD_W-1:0]                 add_lo;
  logic      [       TAPS-1:0][     1:0][     ADD_W-1:0]                 add_hi;
  vec_hdr_t                                                              c2_hdr_r;
  logic                                                                  c2_close_r;
  logic      [       TAPS-1:0][     1:0][     ADD_W-1:0]                 c2_lo_r;
  logic      [       TAPS-1:0][     1:0][     ADD_W-1:0]                 c2_hi_r;
  logic                                                                  c2_start_sat_r;

  // Accumulate stage
  logic      [       TAPS-1:0][     1:0][ACC_FULL_W-1:0]                 acc_in;
  logic                                                                  sat_in;
  logic      [       TAPS-1:0][     1:0][ACC_FULL_W-1:0]                 acc_lo;
  logic      [       TAPS-1:0][     1:0]                                 clamp_lo;
  logic      [       TAPS-1:0][     1:0][ACC_FULL_W-1:0]                 acc_hi;
  logic      [       TAPS-1:0][     1:0]                                 clamp_hi;
  logic      [       TAPS-1:0][     1:0][ACC_FULL_W-1:0]                 acc_nxt;
  logic      [       TAPS-1:0][     1:0][ACC_FULL_W-1:0]                 acc_r;
  logic                                                                  sat_base_r;
  logic      [       TAPS-1:0][     1:0]                                 clamp_r;
  logic                                                                  dump_due_r;
  logic                                                                  dump_bank_r;
  logic                                                                  dump_base_r;
  logic      [       TAPS-1:0][     1:0]                                 dump_clamp_r;
  vec_hdr_t                                                              hdr_r;
  logic      [            1:0][TAPS-1:0][           1:0][     ACC_W-1:0] dump_taps_r;
  logic      [            1:0]                                           dump_sat_r;
  logic      [            1:0][TAPS-1:0][           1:0][ACC_FULL_W-1:0] end_acc_r;
  logic      [            1:0]                                           end_sat_r;

  // The sum is one bit wider than the accumulator, so it is out of range
  // exactly when its two top bits differ. We test those bits rather than
  // compare against the limits to keep the clamp off the carry chain's end.
  function automatic logic [ACC_FULL_W-1:0] saturate(logic signed [ACC_FULL_W:0] value,
                                                     output logic clamped);
    clamped = value[ACC_FULL_W] != value[ACC_FULL_W-1];
    if (clamped) begin
      return value[ACC_FULL_W] ? ACC_MIN[ACC_FULL_W-1:0] : ACC_MAX[ACC_FULL_W-1:0];
    end
    return value[ACC_FULL_W-1:0];
  endfunction

  // Accumulator plus a tap sum. Only the low ADD_W - 1 bits take a full add.
  // Above them the addend is all sign, so the top of the sum is the
  // accumulator's top less the sign plus the low carry, and we pick it from
  // the top, its increment and its decrement, which are formed beside the
  // low add. This keeps the accumulator's loop to one short carry chain.
  function automatic logic [ACC_FULL_W-1:0] accumulate(logic [ACC_FULL_W-1:0] acc,
                                                       logic [ADD_W-1:0] add, output logic clamped);
    logic [SUM_LO_W:0] low;
    logic [SUM_TOP_W-1:0] top;
    logic [SUM_TOP_W-1:0] top_up;
    logic [SUM_TOP_W-1:0] top_down;
    logic [SUM_TOP_W-1:0] top_sum;
    top      = {acc[ACC_FULL_W-1], acc[ACC_FULL_W-1:SUM_LO_W]};
    top_up   = top + 1'b1;
    top_down = top - 1'b1;
    low      = {1'b0, acc[SUM_LO_W-1:0]} + {1'b0, add[SUM_LO_W-1:0]};
    case ({
      add[ADD_W-1], low[SUM_LO_W]
    })
      2'b01:   top_sum = top_up;
      2'b10:   top_sum = top_down;
      default: top_sum = top;
    endcase
    return saturate({top_sum, low[SUM_LO_W-1:0]}, clamped);
  endfunction

  // Wipe-off stage
  always_comb begin
    for (int i = 0; i < VEC_SAMPLES; i++) begin
      logic signed [LEVEL_W-1:0] level_i;
      logic signed [LEVEL_W-1:0] level_q;
      logic signed [LEVEL_W-1:0] cos_v;
      logic signed [LEVEL_W-1:0] sin_v;
      smp_t                      smp;
      smp         = i_vec.smp[i];
      level_i     = smp_level(smp.erased, smp.i);
      level_q     = smp_level(smp.erased, smp.q);
      cos_v       = trig_cos(i_vec.carr_index[i]);
      sin_v       = trig_sin(i_vec.carr_index[i]);
      wiped[i][0] = Y_W'(level_i) * Y_W'(cos_v) + Y_W'(level_q) * Y_W'(sin_v);
      wiped[i][1] = Y_W'(level_q) * Y_W'(cos_v) - Y_W'(level_i) * Y_W'(sin_v);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_hdr_r <= '0;
    end else if (i_run) begin
      c1_hdr_r <= i_vec.hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      c1_close_r   <= i_vec.close;
      c1_y_r       <= wiped;
      c1_replica_r <= i_vec.replica;
    end
  end

  // Tap sum stage: samples before the boundary and from it on
  assign bank1 = i_bank[c1_hdr_r.bank];

  always_comb begin
    for (int j = 0; j < TAPS; j++) begin
      for (int c = 0; c < 2; c++) begin
        sum_lo[j][c] = '0;
        sum_hi[j][c] = '0;
        for (int i = 0; i < VEC_SAMPLES; i++) begin
          logic [V_W-1:0] term;
          term = V_W'($signed(c1_y_r[i][c]));
          if (c1_replica_r[i][j]) begin
            term = -term;
          end
          if (c1_hdr_r.tail) begin
            term = '0;
          end
          if (c1_close_r.close && 2'(i) >= c1_close_r.pos) begin
            sum_hi[j][c] = sum_hi[j][c] + term;
          end else begin
            sum_lo[j][c] = sum_lo[j][c] + term;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_hdr_r <= '0;
    end else if (i_run) begin
      c2_hdr_r <= c1_hdr_r;
    end
  end

  // Pre-shift of each part by its own configuration
  assign shift_lo = c1_close_r.new_cfg[0] ? bank1.cfg_new.shift : bank1.cfg_old.shift;
  assign shift_hi = c1_close_r.new_cfg[VEC_SAMPLES-1] ? bank1.cfg_new.shift : bank1.cfg_old.shift;

  always_comb begin
    for (int j = 0; j < TAPS; j++) begin
      for (int c = 0; c < 2; c++) begin
        add_lo[j][c] = ADD_W'($signed(sum_lo[j][c])) <<< (ACC_FRAC - int'(shift_lo));
        add_hi[j][c] = ADD_W'($signed(sum_hi[j][c])) <<< (ACC_FRAC - int'(shift_hi));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      c2_close_r     <= c1_close_r.close;
      c2_lo_r        <= add_lo;
      c2_hi_r        <= add_hi;
      c2_start_sat_r <= bank1.sat;
    end
  end

  // Accumulate stage. The accumulators are loaded with the pass's starting
  // values as its first vector enters the stage, so the add needs no select.
  assign acc_in = acc_r;
  assign sat_in = c2_hdr_r.first ? c2_start_sat_r : sat_base_r || |clamp_r;

  always_comb begin
    for (int j = 0; j < TAPS; j++) begin
      for (int c = 0; c < 2; c++) begin
        acc_lo[j][c] = accumulate(acc_in[j][c], c2_lo_r[j][c], clamp_lo[j][c]);
        acc_hi[j][c] = saturate((ACC_FULL_W + 1)'($signed(c2_hi_r[j][c])), clamp_hi[j][c]);
      end
    end
    acc_nxt = c2_close_r ? acc_hi : acc_lo;
  end

  // The clamp flags of a vector are ORed into the sticky flag one cycle
  // later, so the OR tree stays out of the accumulate stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_r      <= '0;
      sat_base_r <= 1'b0;
      clamp_r    <= '0;
    end else if (i_run) begin
      hdr_r <= c2_hdr_r;
      if (c2_hdr_r.valid) begin
        sat_base_r <= !c2_close_r && sat_in;
        clamp_r    <= c2_close_r ? clamp_hi : clamp_lo;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run && c1_hdr_r.valid && c1_hdr_r.first) begin
      acc_r <= bank1.acc;
    end else if (i_run && c2_hdr_r.valid) begin
      acc_r <= acc_nxt;
    end
  end

  // Dumped taps and the accumulators after the pass
  always_ff @(posedge i_clk) begin
    if (i_run && c2_hdr_r.valid) begin
      if (c2_close_r) begin
        for (int j = 0; j < TAPS; j++) begin
          for (int c = 0; c < 2; c++) begin
            dump_taps_r[c2_hdr_r.bank][j][c] <= acc_lo[j][c][ACC_FULL_W-1:ACC_FRAC];
          end
        end
      end
      if (c2_hdr_r.tail) begin
        end_acc_r[c2_hdr_r.bank] <= acc_in;
        end_sat_r[c2_hdr_r.bank] <= sat_in;
      end
    end
  end

  // Dumped flag a cycle after the taps, still ahead of the tail
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dump_due_r <= 1'b0;
    end else if (i_run) begin
      dump_due_r <= c2_hdr_r.valid && c2_close_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_run) begin
      dump_bank_r  <= c2_hdr_r.bank;
      dump_base_r  <= sat_in;
      dump_clamp_r <= clamp_lo;
      if (dump_due_r) begin
        dump_sat_r[dump_bank_r] <= dump_base_r || |dump_clamp_r;
      end
    end
  end

  // Only the starting accumulators of the shared bank are read here
  logic unused_bank;
  assign unused_bank = ^{bank1, c1_close_r.commit};

  assign o_hdr       = hdr_r;
  assign o_dump_taps = dump_taps_r;
  assign o_dump_sat  = dump_sat_r;
  assign o_end_acc   = end_acc_r;
  assign o_end_sat   = end_sat_r;

  // Accumulator checks
  // verilog_format: off
  a_first_after_tail: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c1_hdr_r.valid && c1_hdr_r.first |-> !c2_hdr_r.valid || c2_hdr_r.tail)
    else $error("%m: pass started over a vector of the pass before");
  a_tail_empty: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_hdr_r.valid && c2_hdr_r.tail |-> !c2_close_r)
    else $error("%m: boundary on the tail vector");
  a_dump_flag_ahead: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dump_due_r |-> !(hdr_r.valid && hdr_r.tail))
    else $error("%m: dumped flag not written before the tail");
  // verilog_format: on

endmodule
