// Shared types, widths and record layouts of the Gridley-GNSS baseband
package grd_pkg;

  // Build limits
  localparam int MAX_PORTS = 4;
  localparam int MAX_CHANNELS = 96;
  localparam int MAX_ENGINES = 4;
  localparam int CH_PER_ENGINE = 24;
  localparam int TDM_SLOTS = 4;

  localparam int LARGE_PORTS = 4;
  localparam int LARGE_CHANNELS = 96;
  localparam int LARGE_ENGINES = 4;
  localparam int LARGE_FFT_POINTS = 8192;
  localparam int SMALL_PORTS = 2;
  localparam int SMALL_CHANNELS = 24;
  localparam int SMALL_ENGINES = 1;
  localparam int SMALL_FFT_POINTS = 2048;

  localparam int PORT_W = 2;
  localparam int CH_W = 7;
  localparam int LCH_W = 5;
  localparam int ENG_W = 2;

  // Samples
  localparam int RAW_W = 4;
  localparam int LEVEL_W = 5;
  localparam int SMP_IDX_W = 64;
  localparam int BLOCK_SAMPLES = 256;
  localparam int WORD_SAMPLES = 16;
  localparam int VEC_SAMPLES = 4;
  localparam int BUF_WORDS = 64;
  localparam int BUF_BLOCKS = 4;
  localparam int BLK_IDX_W = SMP_IDX_W - 8;
  localparam int WORD_IDX_W = SMP_IDX_W - 4;
  localparam int BUF_ADDR_W = 6;
  localparam int SBUF_RD_LAT = 2;
  localparam int DROP_RUN_W = 16;
  localparam int TAG_W = 8;
  localparam int DC_W = 16;
  localparam int DC_FRAC = 10;
  localparam int HIST_BINS = 16;
  localparam int HIST_CNT_W = 32;
  localparam int PORT_WATCHDOG_CYCLES = 2048;
  localparam int PORT_DRIFT_LIMIT = 256;
  localparam int PORT_DRIFT_CYCLES = 4;

  // Time base
  localparam int TIC_MIN = 32736;
  localparam int TIC_MAX = 3273600;
  localparam int PPS_PERIOD = 32736000;

  // NCOs
  localparam int PHASE_W = 48;
  localparam int CYCLE_W = 32;
  localparam int CHIP_W = 14;
  localparam int CODE_LEN_W = 15;
  localparam int EPOCH_W = 32;
  localparam int SUBCHIP_W = 16;
  localparam int OVL_IDX_W = 14;
  localparam int BOC_W = 5;
  localparam int INT_EPOCHS_W = 10;
  localparam int CODE_LEN_MIN = 256;
  localparam int CODE_LEN_MAX = 16384;

  // Tap table and correlator
  localparam int TAPS = 8;
  localparam int TAP_OFS_W = 12;
  localparam int TAP_OFS_FRAC = 8;
  localparam int SHIFT_W = 3;
  localparam int ACC_W = 24;
  localparam int ACC_FRAC = 7;
  localparam int ACC_FULL_W = ACC_W + ACC_FRAC;
  localparam int TRIG_W = 5;

  // Loop engine
  localparam int LOOP_PROFILES = 8;
  localparam int LOOP_PROFILE_W = 3;
  localparam int LOOP_PROFILE_WORDS = 16;
  localparam int CORDIC_STAGES = 24;
  localparam int CORDIC_W = 28;
  localparam int ANGLE_W = 32;
  localparam int DISC_W = 16;
  localparam int GAIN_W = 16;
  localparam int GAIN_EXP_W = 5;
  localparam int SPACING_W = TAP_OFS_W - 1;
  localparam int LOOP_DUMP_INTERVAL = 16;

  // Code RAM
  localparam int CODE_SLOTS = 64;
  localparam int CODE_SLOT_W = 6;
  localparam int CODE_WORD_BITS = 256;
  localparam int CODE_WORDS = CODE_SLOTS * CODE_LEN_MAX / CODE_WORD_BITS;
  localparam int CODE_ADDR_W = 12;
  localparam int CODE_HOST_ADDR_W = 15;
  localparam int CODE_RD_LAT = 2;

  // AXI
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Records
  localparam int DUMP_BEATS = 16;
  localparam int MEAS_BEATS = 4;
  localparam int ACQ_BEATS = 4;
  localparam int CMD_BEATS = 4;
  localparam int CMD_WORDS = 16;

  // Enumerations
  typedef enum logic [1:0] {
    TRACK_CONV = 2'd0,
    TRACK_DE   = 2'd1,
    TRACK_BJ   = 2'd2
  } track_mode_e;

  typedef enum logic [1:0] {
    CTRL_SCALAR  = 2'd0,
    CTRL_VECTOR  = 2'd1,
    CTRL_BLENDED = 2'd2
  } ctrl_mode_e;

  typedef enum logic [3:0] {
    OP_NONE  = 4'd0,
    OP_START = 4'd1,
    OP_RATE  = 4'd2,
    OP_STOP  = 4'd3
  } cmd_op_e;

  typedef enum logic [2:0] {
    REJ_NONE       = 3'd0,
    REJ_MISALIGNED = 3'd1,
    REJ_LATE       = 3'd2,
    REJ_ORDER      = 3'd3,
    REJ_STOPPED    = 3'd4,
    REJ_FULL       = 3'd5,
    REJ_MALFORMED  = 3'd6
  } cmd_reject_e;

  typedef enum logic [2:0] {
    STOP_NONE    = 3'd0,
    STOP_HOST    = 3'd1,
    STOP_OVERRUN = 3'd2,
    STOP_PORT    = 3'd3,
    STOP_CONFIG  = 3'd4,
    STOP_LOCK    = 3'd5
  } stop_reason_e;

  typedef enum logic [1:0] {
    RING_DUMP = 2'd0,
    RING_MEAS = 2'd1,
    RING_ACQ  = 2'd2,
    RING_CMD  = 2'd3
  } ring_e;

  // Interrupt status bits
  localparam int IRQ_DUMP_RING = 0;
  localparam int IRQ_MEAS_RING = 1;
  localparam int IRQ_ACQ_RING = 2;
  localparam int IRQ_TIC = 3;
  localparam int IRQ_ACQ_DONE = 4;
  localparam int IRQ_REACQ = 5;
  localparam int IRQ_OVERRUN = 6;
  localparam int IRQ_FIFO_OVERFLOW = 7;
  localparam int IRQ_CMD_REJECT = 8;
  localparam int IRQ_AXI_ERROR = 9;
  localparam int IRQ_CFG_ERROR = 10;
  localparam int IRQ_PORT_DOWN = 11;
  localparam int IRQ_TIME_MARK = 12;
  localparam int IRQ_FROZEN_WRITE = 13;
  localparam int IRQ_ARRAY_DOWN = 14;
  localparam int IRQ_ARRAY_LIMIT = 15;
  localparam int IRQ_W = 16;

  // Dump flags
  localparam int DFLAG_SAT = 0;
  localparam int DFLAG_FIRST = 1;
  localparam int DFLAG_SHORT = 2;
  localparam int DFLAG_COMMIT = 3;
  localparam int DFLAG_BEAM_COMMIT = 4;
  localparam int DFLAG_HOST_STEP = 5;
  localparam int DFLAG_W = 8;

  // Buffer sample: erased flag, then I and Q codes
  typedef struct packed {
    logic             erased;
    logic [RAW_W-1:0] i;
    logic [RAW_W-1:0] q;
  } smp_t;

  localparam int SMP_W = $bits(smp_t);
  localparam int BUF_WORD_W = WORD_SAMPLES * SMP_W;

  // Asynchronous FIFO entry of one port
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [DROP_RUN_W-1:0] drops;
    logic                  mark;
    logic [RAW_W-1:0]      i;
    logic [RAW_W-1:0]      q;
  } fe_entry_t;

  // Notch filters of one port
  localparam int NOTCHES = 2;
  localparam int NOTCH_RADIUS_W = 4;
  localparam int NOTCH_STEP_W = 5;
  localparam int NOTCH_FREQ_W = 24;

  // Ingest settings of one port
  typedef struct packed {
    logic             dc_en;
    logic [3:0]       dc_shift;
    logic             blank_en;
    logic [15:0]      blank_thr;
    logic [NOTCHES-1:0]                     notch_en;
    logic [NOTCHES-1:0][NOTCH_RADIUS_W-1:0] notch_radius;
    logic [NOTCHES-1:0][NOTCH_STEP_W-1:0]   notch_step;
    logic [NOTCHES-1:0][NOTCH_FREQ_W-1:0]   notch_start;
    logic [23:0]      hist_window;
  } port_cfg_t;

  typedef struct packed {
    logic                  up;
    logic                  overflow;
    logic [31:0]           drop_count;
    logic [31:0]           blank_count;
    logic [DC_W-1:0]       dc_i;
    logic [DC_W-1:0]       dc_q;
    logic [31:0]           hist_seq;
    logic [15:0]           down_count;
    logic [NOTCHES-1:0][NOTCH_FREQ_W-1:0] notch_freq;
    logic                  drift;
  } port_status_t;

  // Engine read of the sample buffer (issued in the engine's slot)
  typedef struct packed {
    logic                  valid;
    logic [PORT_W-1:0]     port;
    logic [WORD_IDX_W-1:0] word;
  } sbuf_rd_req_t;

  typedef struct packed {
    logic                  valid;
    logic                  stale;
    logic [BUF_WORD_W-1:0] data;
  } sbuf_rd_rsp_t;

  // Tap table entry
  typedef struct packed {
    logic signed [TAP_OFS_W-1:0] sc_ofs;
    logic signed [TAP_OFS_W-1:0] code_ofs;
  } tap_t;

  // Active channel configuration
  typedef struct packed {
    track_mode_e              track;
    ctrl_mode_e               ctrl;
    logic [BOC_W-1:0]         boc_ratio;
    logic                     boc_cos;
    logic [SHIFT_W-1:0]       shift;
    logic [PORT_W-1:0]        port;
    logic [CODE_SLOT_W-1:0]   code_slot;
    logic [CODE_SLOT_W-1:0]   ovl_slot;
    logic                     ovl_en;
    logic                     align_en;
    logic [CODE_LEN_W-1:0]    code_len;
    logic [CODE_LEN_W-1:0]    ovl_len;
    logic [INT_EPOCHS_W-1:0]  int_epochs;
    logic [OVL_IDX_W-1:0]     align_res;
    logic [OVL_IDX_W-1:0]     ovl_offset;
    tap_t [TAPS-1:0]          taps;
    logic [3:0][31:0]         loop;
  } chan_cfg_t;

  // Dynamic state of one channel between passes
  typedef struct packed {
    logic [CYCLE_W-1:0]                     carr_cycles;
    logic [PHASE_W-1:0]                     carr_phase;
    logic [PHASE_W-1:0]                     carr_rate_cmd;
    logic [PHASE_W-1:0]                     carr_rate_loop;
    logic [CHIP_W-1:0]                      code_chip;
    logic [PHASE_W-1:0]                     code_phase;
    logic [PHASE_W-1:0]                     code_rate_cmd;
    logic [PHASE_W-1:0]                     code_rate_loop;
    logic [EPOCH_W-1:0]                     epoch;
    logic [EPOCH_W-1:0]                     dump_epoch;
    logic [OVL_IDX_W-1:0]                   ovl_idx;
    logic [SUBCHIP_W-1:0]                   sc_count;
    logic [PHASE_W-1:0]                     sc_phase;
    logic [PHASE_W-1:0]                     sc_rate_cmd;
    logic [PHASE_W-1:0]                     sc_rate_loop;
    logic [SPACING_W-1:0]                   spacing;
    logic [1:0]                             cfg_ver;
    logic                                   sat;
    logic                                   host_step;
    logic                                   first;
    logic [TAPS-1:0][1:0][ACC_FULL_W-1:0]   acc;
  } chan_ctx_t;

  // Command as received from the host, the ring or acquisition
  typedef struct packed {
    cmd_op_e                 op;
    logic [CH_W-1:0]         ch;
    logic                    carr_step_en;
    logic                    code_step_en;
    logic                    sc_step_en;
    logic                    sc_rate_en;
    logic [SMP_IDX_W-1:0]    target;
    logic [PHASE_W-1:0]      carr_rate;
    logic [PHASE_W-1:0]      code_rate;
    logic [PHASE_W-1:0]      sc_rate;
    logic [PHASE_W-1:0]      carr_phase;
    logic [63:0]             code_phase;
    logic [63:0]             sc_phase;
  } cmd_t;

  // Loop update returned for a dump
  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic [1:0]        cfg_ver;
    logic              rate_en;
    logic [PHASE_W-1:0] carr_rate_loop;
    logic [PHASE_W-1:0] code_rate_loop;
    logic [PHASE_W-1:0] sc_rate_loop;
    logic              step_en;
    logic [PHASE_W-1:0] carr_step;
    logic [63:0]        code_step;
    logic [63:0]        sc_step;
    logic               spacing_en;
    logic [SPACING_W-1:0] spacing;
    logic               slip;
    logic               stop;
  } loop_upd_t;

  // Measurement snapshot of a channel at a tic: the NCO state at the tic's
  // sample and the configuration in use there
  localparam int MEAS_VEC_W = 6;

  typedef struct packed {
    logic [1:0]           cfg_ver;
    track_mode_e          track;
    logic [CHIP_W-1:0]    code_chip;
    logic [PHASE_W-1:0]   code_phase;
    logic [EPOCH_W-1:0]   epoch;
    logic [OVL_IDX_W-1:0] ovl_idx;
    logic [SUBCHIP_W-1:0] sc_count;
    logic [PHASE_W-1:0]   sc_phase;
    logic [CYCLE_W-1:0]   carr_cycles;
    logic [PHASE_W-1:0]   carr_phase;
    logic [PHASE_W-1:0]   carr_rate;
  } meas_snap_t;

  // One pass as handed to an engine
  typedef struct packed {
    logic [CH_W-1:0]          ch;
    logic [BLK_IDX_W-1:0]     block;
    logic [7:0]               start_ofs;
    chan_ctx_t                ctx;
    chan_cfg_t                cfg;
    logic                     commit_valid;
    logic [SMP_IDX_W-1:0]     commit_tic;
    chan_cfg_t                cfg_new;
    logic                     cmd_valid;
    cmd_t                     cmd;
    logic                     upd_valid;
    loop_upd_t                upd;
    logic                     snap_valid;
    logic                     snap_slot;
    logic [MEAS_VEC_W-1:0]    snap_vec;
    logic                     unwritten;
  } pass_in_t;

  // Result of one pass
  typedef struct packed {
    logic [CH_W-1:0]  ch;
    chan_ctx_t        ctx;
    logic             dumped;
    logic             commit_applied;
    logic             cmd_applied;
    stop_reason_e     stop;
    logic             snap_valid;
    logic             snap_slot;
    logic             snap_taken;
    logic             snap_late;
    logic             snap_overrun;
    meas_snap_t       snap;
  } pass_out_t;

  // Dump as it leaves an engine
  typedef struct packed {
    logic [SMP_IDX_W-1:0]              index;
    logic [EPOCH_W-1:0]                epoch;
    logic [CH_W-1:0]                   ch;
    logic [DFLAG_W-1:0]                flags;
    logic [1:0]                        cfg_ver;
    track_mode_e                       track;
    ctrl_mode_e                        ctrl;
    logic [TAPS-1:0][1:0][ACC_W-1:0]   taps;
    logic [CHIP_W-1:0]                 code_chip;
    logic [PHASE_W-1:0]                code_phase;
    logic [CYCLE_W-1:0]                carr_cycles;
    logic [PHASE_W-1:0]                carr_phase;
    logic [OVL_IDX_W-1:0]              ovl_idx;
    logic [SUBCHIP_W-1:0]              sc_count;
    logic [PHASE_W-1:0]                sc_phase;
    logic [PHASE_W-1:0]                carr_rate;
    logic [PHASE_W-1:0]                code_rate;
    logic [31:0]                       loop_word0;
    logic [31:0]                       loop_word1;
    logic [3:0][31:0]                  loop_cfg;
    logic [BOC_W-1:0]                  boc_ratio;
    logic [CODE_LEN_W-1:0]             code_len;
    logic [PORT_W-1:0]                 port;
    logic [CODE_SLOT_W-1:0]            code_slot;
    logic                              boc_cos;
    logic [TAPS-1:0][TAP_OFS_W-1:0]    tap_code_ofs;
    logic                              ovl_en;
    logic [CODE_LEN_W-1:0]             ovl_len;
    logic [OVL_IDX_W-1:0]              ovl_offset;
  } dump_t;

  // Per-channel loop words of the configuration (CFG_LOOP0 and CFG_LOOP1)
  typedef struct packed {
    logic [21:0]               reserved0;
    logic                      de_corr;
    logic                      code_order2;
    logic                      carr_order3;
    logic                      adapt;
    logic                      four_point;
    logic                      norm;
    logic                      fll_pullin;
    logic [LOOP_PROFILE_W-1:0] profile;
  } loop_word0_t;

  typedef struct packed {
    logic [11:0] reserved1;
    logic [3:0]  aid_shift;
    logic [15:0] aid_code;
  } loop_word1_t;

  // One gain of a loop profile: signed mantissa and signed power of two
  typedef struct packed {
    logic signed [GAIN_EXP_W-1:0] exp;
    logic signed [GAIN_W-1:0]     mant;
  } loop_gain_t;

  // Loop engine results of one dump, as the dump record carries them
  typedef struct packed {
    logic [63:0]                   range;
    logic signed [DISC_W-1:0]      disc_code;
    logic signed [DISC_W-1:0]      disc_sc;
    logic signed [DISC_W-1:0]      disc_pll;
    logic signed [DISC_W-1:0]      disc_fll;
    logic [PHASE_W-1:0]            carr_rate_loop;
    logic [PHASE_W-1:0]            code_rate_loop;
    logic [PHASE_W-1:0]            sc_rate_loop;
    logic [ANGLE_W-1:0]            angle;
    logic signed [15:0]            sc_diff;
    logic signed [31:0]            sc_diff_filt;
    logic [TAPS-1:0][CORDIC_W-1:0] mag;
    logic [63:0]                   code_step;
    logic [63:0]                   sc_step;
    logic [7:0]                    bj_early;
    logic [7:0]                    bj_late;
    logic [SPACING_W-1:0]          spacing;
    logic [31:0]                   spacing_filt;
    logic                          spacing_en;
    logic                          jump;
    logic                          correction;
    logic                          fll_mode;
    logic                          vector;
    logic [7:0]                    fll_count;
    logic [3:0]                    prescale;
    logic [127:0]                  lock_beat;
  } loop_out_t;

  // Completed dump record: the engine's dump with the loop results
  typedef struct packed {
    dump_t     dump;
    loop_out_t loop;
  } dump_rec_t;

  // Code RAM port of a client (engine window fetch, acquisition, host)
  typedef struct packed {
    logic                       valid;
    logic [CODE_ADDR_W-1:0]     addr;
  } code_rd_req_t;

  typedef struct packed {
    logic                       valid;
    logic [CODE_WORD_BITS-1:0]  data;
  } code_rd_rsp_t;

  // Host access to the code RAM, one 32-bit word
  typedef struct packed {
    logic                        valid;
    logic                        write;
    logic [CODE_HOST_ADDR_W-1:0] addr;
    logic [31:0]                 wdata;
  } code_host_req_t;

  // Internal register access used by the host for stores behind RAMs
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic        valid;
    logic        error;
    logic [31:0] rdata;
  } reg_rsp_t;

  // Command issue and its verdict
  typedef struct packed {
    logic        valid;
    cmd_reject_e reject;
  } cmd_rsp_t;

  // Reacquisition request of a stopped channel, for the acquisition engine
  typedef struct packed {
    logic [CH_W-1:0]        ch;
    logic [PORT_W-1:0]      port;
    logic [CODE_SLOT_W-1:0] code_slot;
    logic [CODE_LEN_W-1:0]  code_len;
    logic [BOC_W-1:0]       boc_ratio;
    logic                   boc_cos;
  } acq_reacq_t;

  // Time base settings and state
  typedef struct packed {
    logic [PORT_W-1:0]    ref_port;
    logic                 tic_en;
    logic [21:0]          tic_period;
    logic                 tic_next_wr;
    logic [SMP_IDX_W-1:0] tic_next;
    logic                 pps_en;
    logic                 pps_next_wr;
    logic [SMP_IDX_W-1:0] pps_next;
    logic [23:0]          pps_width;
  } tb_cfg_t;

  typedef struct packed {
    logic [SMP_IDX_W-1:0] now;
    logic [PORT_W-1:0]    active_ref;
    logic                 live;
    logic [SMP_IDX_W-1:0] tic_next;
    logic [31:0]          tic_count;
    logic [SMP_IDX_W-1:0] pps_next;
    logic [SMP_IDX_W-1:0] mark_index;
    logic [31:0]          mark_count;
  } tb_status_t;

  // Ring settings as the host holds them
  typedef struct packed {
    logic                  enable;
    logic [AXI_ADDR_W-1:0] base;
    logic [4:0]            size_log2;
    logic [23:0]           rptr;
    logic [23:0]           thresh;
  } ring_cfg_t;

  typedef struct packed {
    logic [23:0] wptr;
    logic        error;
    logic [31:0] drops;
  } ring_status_t;

  // Measurements: flags of beat 0, the note reason for a START after the tic,
  // and the channel of the closing record
  localparam int MFLAG_SNAP = 0;
  localparam int MFLAG_NOTE = 1;
  localparam int MFLAG_CLOSE = 2;
  localparam int MFLAG_LOOP = 3;
  localparam int MFLAG_AV = 4;
  localparam int MFLAG_CL = 5;
  localparam int MFLAG_PL = 6;
  localparam int MFLAG_W = 8;
  localparam logic [2:0] MEAS_NOTE_START = 3'd6;
  localparam logic [CH_W-1:0] MEAS_CLOSE_CH = '1;
  localparam int MEAS_OPEN = 2;
  localparam int MEAS_COUNT_W = 8;
  localparam int MEAS_FREE_W = 4;

  // One token of a possible tic member: its snapshot at the tic, a note, or a
  // withdrawal (no snapshot and reason 0) of a channel that is no member
  typedef struct packed {
    logic            slot;
    logic [CH_W-1:0] ch;
    logic            pass;
    logic            snap;
    logic [2:0]      reason;
    meas_snap_t      state;
    logic            loop_valid;
    logic [15:0]     loop_word0;
    logic [63:0]     rho;
  } meas_token_t;

endpackage
