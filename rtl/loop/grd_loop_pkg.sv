// Types and schedule of the loop engine
package grd_loop_pkg;
  import grd_pkg::*;

  localparam int RATE_W = PHASE_W;
  localparam int FILT_W = 32;
  localparam int COUNT_W = 8;
  localparam int NS_W = 4;
  localparam int TAP_W = 16;
  localparam int PROD_W = 2 * TAP_W + 1;
  // The prescaled prompt stays below 20,000 in magnitude, so the prompt power
  // is below 2^30 and every denominator fits 32 bits
  localparam int NUM_W = PROD_W + 2;
  localparam int DEN_W = PROD_W - 1;
  localparam int LOOP_TAPS = 5;

  // Slots of the record buffer, each holding one dump from admission until
  // its record leaves
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);

  // Schedule, in cycles after the admission cycle. A value that a unit holds
  // in a register loaded at cycle X can be read up to cycle X + 16, because
  // the next dump reaches the same stage no earlier than that.
  localparam int CORDIC_LAT = CORDIC_STAGES + 2;
  localparam int DIV_LAT = 18;
  localparam int ST_FEED = 1;
  localparam int ST_CORDIC_OUT = ST_FEED + CORDIC_LAT;
  localparam int ST_DISC = ST_CORDIC_OUT;
  localparam int ST_DIV_IN = ST_DISC + 13;
  localparam int ST_DIV_OUT = ST_DIV_IN + DIV_LAT;
  localparam int ST_STATE_READ = 30;
  localparam int ST_CONTEXT = ST_STATE_READ + 1;
  localparam int ST_LATE = ST_CONTEXT + 1;
  localparam int ST_RELAY = ST_CONTEXT + 16;
  localparam int ST_EXT = ST_LATE - 5;
  localparam int CARRIER_LAT = 25;
  localparam int DE_LAT = 21;
  localparam int ST_CODE = ST_DIV_OUT;
  localparam int CODE_LAT = 9;
  localparam int ST_DONE = ST_CODE + CODE_LAT + 1;
  localparam int STAGES = ST_DONE;

  // One loop profile as the datapath reads it
  typedef struct packed {
    loop_gain_t           kp1;
    loop_gain_t           kp2;
    loop_gain_t           kp3;
    loop_gain_t           kf0;
    loop_gain_t           kf1;
    loop_gain_t           kf2;
    loop_gain_t           kd1;
    loop_gain_t           kd2;
    loop_gain_t           ks1;
    loop_gain_t           ks2;
    logic [15:0]          fll_thr;
    logic [COUNT_W-1:0]   fll_count;
    logic [15:0]          alpha;
    logic [15:0]          beta;
    logic [SPACING_W-1:0] narrow;
    logic [2:0]           step_log2;
    logic [COUNT_W-1:0]   bj_thr;
    logic [3:0]           cn0_log2;
    logic [3:0]           pl_log2;
    logic [7:0]           pl_on;
    logic [7:0]           pl_off;
    logic [7:0]           confirm;
    logic [7:0]           cl_on;
    logic [7:0]           cl_off;
    logic [7:0]           fl_thr;
    logic [3:0]           rj_limit;
  } loop_profile_t;

  // Lock supervisor
  localparam int BIT_BINS = 20;
  localparam int BIN_W = 6;
  localparam int BIN_IDX_W = $clog2(BIT_BINS);
  localparam int POWER_W = 64;
  localparam int PHASE_SUM_W = 24;
  localparam int LOSS_W = 12;
  localparam int REJUMP_W = 4;
  localparam int CONFIRM_W = 10;
  localparam int CN0_W = 10;
  localparam int LG_W = 16;
  localparam int MISFIT_W = 2;
  localparam logic [MISFIT_W-1:0] MISFIT_SLIP = 2'd2;
  localparam int SYM_COUNT_W = 8;
  localparam int SYM_FIT_W = SYM_COUNT_W + CODE_LEN_W;

  // Lock fields of the loop state
  typedef struct packed {
    logic [POWER_W-1:0]             sp;
    logic [POWER_W-1:0]             sn;
    logic [PHASE_SUM_W-1:0]         pf;
    logic                           pl;
    logic                           cl;
    logic [LOSS_W-1:0]              lc;
    logic [COUNT_W-1:0]             flc_e;
    logic [COUNT_W-1:0]             flc_l;
    logic [REJUMP_W-1:0]            rj;
    logic [CONFIRM_W-1:0]           ac;
    logic                           av;
    logic [BIT_BINS-1:0][BIN_W-1:0] hist;
    logic                           bs;
    logic [OVL_IDX_W-1:0]           br;
    logic                           ss;
    logic [SYM_FIT_W-1:0]           sq;
    logic [MISFIT_W-1:0]            mf;
    logic                           ms;
    logic [OVL_IDX_W-1:0]           so;
    logic                           sl;
    logic                           pv;
    logic                           ps;
    logic [7:0]                     pe;
    logic [OVL_IDX_W-1:0]           po;
  } lock_state_t;

  // Bit and symbol synchronization results of one dump, for the decision
  // cycle: one histogram bin to write and the new small fields
  typedef struct packed {
    logic                 hist_we;
    logic [BIN_IDX_W-1:0] hist_index;
    logic [BIN_W-1:0]     hist_value;
    logic                 bs_set;
    logic [OVL_IDX_W-1:0] br;
    logic                 ss;
    logic [SYM_FIT_W-1:0] sq;
    logic [MISFIT_W-1:0]  mf;
    logic                 ms;
    logic [OVL_IDX_W-1:0] so;
    logic                 slip;
    logic                 pv;
    logic                 ps;
    logic [7:0]           pe;
    logic [OVL_IDX_W-1:0] po;
  } sync_out_t;

  // Per-channel lock words (CFG_LOOP2 and CFG_LOOP3)
  typedef struct packed {
    logic [7:0]  loss_limit;
    logic        reserved2;
    logic [5:0]  bit_count;
    logic [4:0]  bit_len;
    logic [11:0] cn0_ofs;
  } loop_word2_t;

  // Lock supervisor results of one dump
  typedef struct packed {
    lock_state_t  state;
    logic [31:0]  word0;
    logic [127:0] beat;
    logic         slip;
    logic         stop;
    logic         loss;
    logic         fail;
    logic         rejump;
    logic [63:0]  code_step;
    logic [63:0]  sc_step;
    logic [31:0]  status;
    logic [31:0]  sync;
  } lock_out_t;

  // Per-channel loop state, one word of the state RAM
  typedef struct packed {
    logic [ANGLE_W-1:0] angle;
    logic               angle_valid;
    logic               fll;
    logic [COUNT_W-1:0] fll_count;
    logic [RATE_W-1:0]  w1;
    logic [RATE_W-1:0]  w2;
    logic [RATE_W-1:0]  u;
    logic [RATE_W-1:0]  v;
    logic [FILT_W-1:0]  diff_filt;
    logic [FILT_W-1:0]  spacing_filt;
    logic [COUNT_W-1:0] bj_early;
    logic [COUNT_W-1:0] bj_late;
    track_mode_e        track;
    lock_state_t        lock;
  } loop_state_t;

  // Configuration of the dump under way in the late stages
  typedef struct packed {
    loop_profile_t        profile;
    loop_word0_t          word0;
    loop_word1_t          word1;
    track_mode_e          track;
    logic                 commit;
    logic [BOC_W-1:0]     boc_ratio;
    logic [SPACING_W-1:0] wide;
    logic [TAP_OFS_W-1:0] ofs_very_early;
    logic [TAP_OFS_W-1:0] ofs_very_late;
    logic                 lock_clear;
  } loop_ctx_t;

  // What the code and subcarrier filters need after the context window
  typedef struct packed {
    loop_gain_t        kd1;
    loop_gain_t        kd2;
    loop_gain_t        ks1;
    loop_gain_t        ks2;
    logic              order2;
    logic              double_est;
    logic [RATE_W-1:0] u;
    logic [RATE_W-1:0] v;
  } loop_relay_t;

  // Prescaled tap
  typedef struct packed {
    logic signed [TAP_W-1:0] i;
    logic signed [TAP_W-1:0] q;
  } tap16_t;

  // WIDE of step 1: the early tap's code offset, at most 2047
  function automatic logic [SPACING_W-1:0] wide_of(logic [TAP_OFS_W-1:0] ofs);
    logic [TAP_OFS_W-1:0] mag;
    mag = ofs[TAP_OFS_W-1] ? -ofs : ofs;
    return mag[TAP_OFS_W-1] ? '1 : mag[SPACING_W-1:0];
  endfunction

  // Saturation of a sum of up to four rates to the rate width
  localparam int WIDE_W = RATE_W + 3;

  function automatic logic [RATE_W-1:0] sat_rate(logic signed [WIDE_W-1:0] x);
    logic [WIDE_W-RATE_W:0] top;
    top = x[WIDE_W-1:RATE_W-1];
    if (top == '0 || top == '1) begin
      return x[RATE_W-1:0];
    end
    return x[WIDE_W-1] ? {1'b1, {(RATE_W - 1) {1'b0}}} : {1'b0, {(RATE_W - 1) {1'b1}}};
  endfunction

  // Wide sums take two stages: the low half and its carry first, then the high
  // half, because one adder over all 51 bits does not close at 2.5 ns
  localparam int LOW_W = 26;

  function automatic logic [LOW_W:0] add_low(logic [WIDE_W-1:0] a, logic [WIDE_W-1:0] b);
    logic unused_high;
    unused_high = ^{a[WIDE_W-1:LOW_W], b[WIDE_W-1:LOW_W]};
    return {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
  endfunction

  function automatic logic signed [WIDE_W-1:0] add_high(logic [WIDE_W-1:0] a, logic [WIDE_W-1:0] b,
                                                        logic [LOW_W:0] low);
    logic unused_low;
    unused_low = ^{a[LOW_W-1:0], b[LOW_W-1:0]};
    return {a[WIDE_W-1:LOW_W] + b[WIDE_W-1:LOW_W] + (WIDE_W - LOW_W)'(low[LOW_W]), low[LOW_W-1:0]};
  endfunction

  // Sign extension of a rate to the width of the sums
  function automatic logic signed [WIDE_W-1:0] wide(logic [RATE_W-1:0] x);
    return WIDE_W'($signed(x));
  endfunction

endpackage
