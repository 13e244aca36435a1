// Types and widths of the acquisition engine
package grd_acq_pkg;

  import grd_pkg::*;

  // Datapath widths
  localparam int ACQ_D_W = 16;
  localparam int ACQ_K_W = 12;
  localparam int ACQ_Y_W = 20;
  localparam int ACQ_ACC_W = 45;
  localparam int ACQ_POW_W = 30;
  localparam int ACQ_TW_W = 16;
  localparam int ACQ_TW_FRAC = 14;
  localparam int ACQ_SCALE_W = 13;
  localparam int ACQ_CODE_AMP = 64;
  localparam int ACQ_REPORT_W = 32;

  // Block exponent of the inverse transform: the coherent sum is shifted
  // until its components fit ACQ_INV_IN_BITS bits
  localparam int ACQ_EXP_W = 3;
  localparam int ACQ_INV_IN_BITS = 14;

  // Noise-floor bands of the peak list entries
  localparam int ACQ_BAND_CELLS_W = 4;
  localparam int ACQ_BAND_W = ACQ_ACC_W + ACQ_BAND_CELLS_W;

  // Capture and request fields
  localparam int ACQ_CAP_W = 17;
  localparam int ACQ_S_W = 17;
  localparam int ACQ_CS_W = 20;
  localparam int ACQ_WIN_W = 7;
  localparam int ACQ_SEG_W = 11;
  localparam int ACQ_NEED_W = 27;
  localparam int ACQ_ND_W = 11;
  localparam int ACQ_COH_W = 4;
  localparam int ACQ_NONCOH_W = 6;
  localparam int ACQ_NONCOH_MAX = 32;
  localparam int ACQ_TAG_W = 8;
  localparam int ACQ_MARGIN_W = 24;
  localparam int ACQ_THR_W = 16;
  localparam int ACQ_SIDE_W = 8;
  localparam int ACQ_CELLS_W = 27;
  localparam int ACQ_SUM_W = 72;
  localparam int ACQ_REACQ_DEPTH = 4;
  localparam int ACQ_CACHE_SLOTS = 4;
  localparam int ACQ_SLOTS = ACQ_CACHE_SLOTS + 1;
  localparam int ACQ_DOP_W = 16;
  localparam int ACQ_CODE_WORDS = CODE_LEN_MAX / CODE_WORD_BITS;

  // Request status, also the status field of the record
  typedef enum logic [3:0] {
    ACQ_DONE  = 4'd0,
    ACQ_BUSY  = 4'd1,
    ACQ_PARAM = 4'd2,
    ACQ_LONG  = 4'd3,
    ACQ_SPAN  = 4'd4,
    ACQ_PORT  = 4'd5,
    ACQ_LATE  = 4'd6,
    ACQ_ABORT = 4'd7,
    ACQ_BOC   = 4'd8
  } acq_status_e;

  // Transform types of the FFT pipeline
  typedef enum logic [1:0] {
    PASS_DATA = 2'd0,
    PASS_CODE = 2'd1,
    PASS_INV  = 2'd2
  } acq_pass_e;

  // Request as accepted, with the values derived by the checks
  typedef struct packed {
    logic [PORT_W-1:0]       port;
    logic [CODE_SLOT_W-1:0]  code_slot;
    logic [1:0]              spc_log2;
    logic [BOC_W-1:0]        boc_ratio;
    logic                    boc_cos;
    logic [ACQ_TAG_W-1:0]    tag;
    logic [CODE_LEN_W-1:0]   code_len;
    logic signed [7:0]       dop_min;
    logic [7:0]              dop_bins;
    logic [1:0]              fine_log2;
    logic [ACQ_COH_W-1:0]    coh;
    logic [ACQ_NONCOH_W-1:0] noncoh;
    logic [SMP_IDX_W-1:0]    start;
    logic                    handoff_en;
    logic [CH_W-1:0]         handoff_ch;
    logic                    reacq;
    logic [ACQ_THR_W-1:0]    thresh;
    logic [ACQ_MARGIN_W-1:0] margin;
    logic [PHASE_W-1:0]      code_rate;
    logic [15:0]             aid_code;
    logic [3:0]              aid_shift;
    logic [3:0]              qshift;
    logic [4:0]              prod_shift;
    logic [ACQ_SIDE_W-1:0]   side_thr;
    logic [ACQ_SCALE_W-1:0]  scale_data;
    logic [ACQ_SCALE_W-1:0]  scale_code;
    logic [ACQ_S_W-1:0]      s_len;
    logic [ACQ_CS_W-1:0]     cs_len;
    logic [ACQ_WIN_W-1:0]    windows;
    logic [ACQ_SEG_W-1:0]    segments;
    logic [ACQ_NEED_W-1:0]   need;
    logic [ACQ_ND_W-1:0]     nd;
  } acq_req_t;

  // Cache tag
  typedef struct packed {
    logic [CODE_SLOT_W-1:0] code_slot;
    logic [CODE_LEN_W-1:0]  code_len;
    logic [1:0]             spc_log2;
    logic [BOC_W-1:0]       boc_ratio;
    logic                   boc_cos;
    logic [ACQ_COH_W-1:0]   coh;
    logic [ACQ_SCALE_W-1:0] scale_code;
  } acq_tag_t;

  // What the output side of the FFT does with a transform
  typedef struct packed {
    acq_pass_e                   kind;
    logic [2:0]                  slot;
    logic                        first;
    logic                        last;
    logic [ACQ_EXP_W-1:0]        exponent;
    logic                        negate;
    logic [12:0]                 bin_shift;
    logic                        period_first;
    logic                        period_last;
    logic                        final_row;
    logic [ACQ_WIN_W-1:0]        window;
    logic signed [ACQ_DOP_W-1:0] dop;
  } acq_pass_t;

  // One final cell of a row
  typedef struct packed {
    logic [ACQ_S_W-1:0]          tau;
    logic [12:0]                 lag;
    logic signed [ACQ_DOP_W-1:0] dop;
    logic [ACQ_ACC_W-1:0]        power;
  } acq_cell_t;

  // Peak list entry, with its noise-floor band; fresh marks an entry whose
  // cell came from the row being scanned
  typedef struct packed {
    logic                        valid;
    logic                        fresh;
    logic [ACQ_S_W-1:0]          tau;
    logic [12:0]                 lag;
    logic signed [ACQ_DOP_W-1:0] dop;
    logic [ACQ_ACC_W-1:0]        power;
    logic [ACQ_BAND_W-1:0]       band_sum;
    logic [ACQ_BAND_CELLS_W-1:0] band_cells;
  } acq_peak_t;

  // Reset scale masks of the three transform types
  function automatic logic [ACQ_SCALE_W-1:0] scale_data_reset(int points);
    return points >= 8192 ? ACQ_SCALE_W'('h00AA) : ACQ_SCALE_W'('h002A);
  endfunction

  function automatic logic [ACQ_SCALE_W-1:0] scale_code_reset(int points);
    return points >= 8192 ? ACQ_SCALE_W'('h02AA) : ACQ_SCALE_W'('h00AA);
  endfunction

  // Capture size of a build
  function automatic int cap_samples(int points);
    return points >= 8192 ? 65536 : 32768;
  endfunction

endpackage
