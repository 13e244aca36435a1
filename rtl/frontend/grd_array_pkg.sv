// Types and formats of the array combiner
package grd_array_pkg;
  import grd_pkg::*;

  // Element and beam samples, units of 2^-10 level (the blanking output)
  localparam int ARR_Y_W = DC_W + 1;
  localparam int X_W = 16;
  localparam int BEAM_MAX = 32767;
  localparam int TREE_WIDTH = MAX_PORTS;

  // Input to beam output, in core cycles (three turns of the four slots)
  localparam int ARRAY_LAT = 12;

  // Weights: 16 bits with 14 fraction bits into the products, held with 30
  localparam int WEIGHT_W = 16;
  localparam int WEIGHT_FRAC = 14;
  localparam int WEIGHT_ACC_W = 32;
  localparam int WEIGHT_ACC_FRAC = 30;
  localparam int WEIGHT_LOW_W = WEIGHT_ACC_W - WEIGHT_W;
  localparam logic signed [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(1 << WEIGHT_FRAC);

  // Adaptation: reduced element samples (2^-2 level), reduced beam (2^-8 level)
  localparam int XA_W = 8;
  localparam int XA_SHIFT = 8;
  localparam int YA_W = 16;
  localparam int YA_SHIFT = 16;
  localparam int YA_MAX = 32767;
  localparam int LMS_DELAY = 2;
  localparam int HIST_SLOT_W = 2;
  localparam int HIST_SLOTS = 1 << HIST_SLOT_W;
  localparam int STEP_W = 4;
  localparam int UPDATE_W = XA_W + YA_W + 1;
  localparam int PWR_W = 32;
  localparam int PWR_SHIFT_W = 4;
  localparam int PWR_EXP_W = 5;
  localparam int POWER_SUM_W = 17;

  // Beam gain, a signed power of two
  localparam int BEAM_GAIN_W = 5;
  localparam int GAIN_MIN = -8;
  localparam int GAIN_MAX = 12;
  localparam int GAIN_SHIFT_W = 5;
  localparam int GAIN_AVG_W = 24;
  localparam int GAIN_AVG_SHIFT = 8;
  localparam int GAIN_LOW = 1 << 15;
  localparam int GAIN_HIGH = 3 << 16;
  localparam int GAIN_START = 1 << 16;
  localparam int GAIN_POWER_W = 16;
  localparam int GAIN_CHANGES_W = 16;

  // Covariance
  localparam int COV_W = 32;
  localparam int COV_WINDOW_W = 16;

  typedef enum logic [1:0] {
    BEAM_FIXED    = 2'd0,
    BEAM_ADAPTIVE = 2'd1,
    BEAM_FROZEN   = 2'd2
  } beam_mode_e;

  // One slot of a round, element samples in and beams out
  typedef struct packed {
    logic                      valid;
    logic [PORT_W-1:0]         port;
    logic                      erased;
    logic signed [ARR_Y_W-1:0] y_i;
    logic signed [ARR_Y_W-1:0] y_q;
    logic                      mark;
    logic                      realign;
    logic                      up;
    logic [SMP_IDX_W-1:0]      index;
  } arr_smp_t;

  // Complex weight as the products see it
  typedef struct packed {
    logic signed [WEIGHT_W-1:0] im;
    logic signed [WEIGHT_W-1:0] re;
  } weight_t;

  // Complex weight as it is held
  typedef struct packed {
    logic signed [WEIGHT_ACC_W-1:0] im;
    logic signed [WEIGHT_ACC_W-1:0] re;
  } weight_acc_t;

  // Beam shadow and live settings
  typedef struct packed {
    beam_mode_e                    mode;
    logic                          keep;
    logic [PORT_W-1:0]             ref_elem;
    logic [STEP_W-1:0]             step;
    logic                          gain_auto;
    logic signed [BEAM_GAIN_W-1:0] gain;
  } beam_cfg_t;

  // Array settings for the ingest
  typedef struct packed {logic en;} arr_ctrl_t;

  // Array state and events from the ingest
  typedef struct packed {
    logic up;
    logic unpaired;
    logic evt_down;
    logic evt_pair_error;
  } arr_link_t;

endpackage
