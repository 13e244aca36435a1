// Array combiner model: beams, adaptation, gains, covariance, commit and snapshot, register images

localparam int ARR_MAX = 4;
localparam int ARR_LMS_DELAY = 2;
localparam int ARR_GAIN_MIN = -8;
localparam int ARR_GAIN_MAX = 12;
localparam longint ARR_GAIN_LOW = 32768;
localparam longint ARR_GAIN_HIGH = 196608;
localparam longint ARR_GAIN_START = 65536;
localparam int ARR_DFLAG_BEAM_COMMIT = 4;

// Array register offsets in the 0x4000 window
localparam bit [11:0] ARR_CTRL = 12'h000;
localparam bit [11:0] ARR_STATUS = 12'h004;
localparam bit [11:0] ARR_FLAGS = 12'h008;
localparam bit [11:0] ARR_DOWNS = 12'h00C;
localparam bit [11:0] ARR_PAIR_ERRORS = 12'h010;
localparam bit [11:0] ARR_REFUSED = 12'h014;
localparam bit [11:0] ARR_ARM = 12'h018;
localparam bit [11:0] ARR_SNAP_INDEX_LO = 12'h020;
localparam bit [11:0] ARR_SNAP_INDEX_HI = 12'h024;
localparam bit [11:0] ARR_SNAP_SEQ = 12'h028;
localparam bit [11:0] ARR_SNAP_POWER = 12'h02C;
localparam bit [11:0] ARR_SNAP_POWER_EXP = 12'h030;
localparam bit [11:0] ARR_COV_WINDOW = 12'h040;
localparam bit [11:0] ARR_COV_SEQ = 12'h044;
localparam bit [11:0] ARR_COV = 12'h080;
localparam bit [11:0] ARR_BEAM = 12'h100;
localparam bit [11:0] ARR_W_SHADOW = 12'h000;
localparam bit [11:0] ARR_BEAM_CFG = 12'h010;
localparam bit [11:0] ARR_GAIN_STATUS = 12'h014;
localparam bit [11:0] ARR_SNAP_GAIN = 12'h018;
localparam bit [11:0] ARR_SNAP_W = 12'h020;

typedef struct {
  bit [1:0]    mode;
  bit          keep;
  int unsigned ref_element;
  int unsigned step;
  bit          gain_auto;
  int          gain;
} grd_beam_cfg_t;

// One delayed update of a beam: weight steps and an automatic gain sample
typedef struct {
  longint unsigned round;
  bit              clamped;
  bit              has_weights;
  longint          step_re[ARR_MAX];
  longint          step_im[ARR_MAX];
  bit              has_gain;
  longint          q;
} grd_beam_update_t;

class grd_array_model;
  int unsigned     num_elements;

  // Configuration
  bit              en;
  int unsigned     pwr_shift;
  int unsigned     cov_window;

  // Shadows and arming
  int              shadow_wr[ARR_MAX][ARR_MAX];
  int              shadow_wi[ARR_MAX][ARR_MAX];
  grd_beam_cfg_t   shadow_cfg[ARR_MAX];
  bit [31:0]       shadow_cfg_word[ARR_MAX];
  bit              armed[ARR_MAX];
  longint unsigned arm_target[ARR_MAX];

  // Live beams
  longint          wr[ARR_MAX][ARR_MAX];
  longint          wi[ARR_MAX][ARR_MAX];
  grd_beam_cfg_t   live[ARR_MAX];
  int              gain[ARR_MAX];
  longint          gain_avg[ARR_MAX];
  int unsigned     gain_changes[ARR_MAX];
  grd_beam_update_t pending[ARR_MAX][$];

  // Power estimate
  longint unsigned power_avg;
  int unsigned     power_exp;

  // Covariance
  longint          cov_re[ARR_MAX * (ARR_MAX + 1) / 2];
  longint          cov_im[ARR_MAX * (ARR_MAX + 1) / 2];
  longint          bank_re[ARR_MAX * (ARR_MAX + 1) / 2];
  longint          bank_im[ARR_MAX * (ARR_MAX + 1) / 2];
  int unsigned     cov_count;
  int unsigned     cov_seq;

  // Snapshot
  int              snap_wr[ARR_MAX][ARR_MAX];
  int              snap_wi[ARR_MAX][ARR_MAX];
  int              snap_gain[ARR_MAX];
  longint unsigned snap_power;
  int unsigned     snap_power_exp;
  longint unsigned snap_index;
  int unsigned     snap_seq;

  // Status
  bit [3:0]        weight_sat;
  bit [3:0]        gain_limit;
  int unsigned     refused;
  bit              refused_flag;
  // Host banks by COV_SEQ, for reads that meet a swap
  longint          bank_history_re[int unsigned][];
  longint          bank_history_im[int unsigned][];

  // Rounds and tics as the combiner sees them
  longint unsigned rounds;
  bit              tic_en;
  longint unsigned tic_first;
  longint unsigned tic_period;
  // Commit rounds per beam, for the dump flag
  longint unsigned commits[ARR_MAX][$];
  // Power of the snapshot round, taken from the design once to start a run in mid-stream
  bit              power_sync;
  longint unsigned power_sync_index;
  longint unsigned power_sync_avg;
  int unsigned     power_sync_exp;

  function new(int unsigned num_elements);
    this.num_elements = num_elements;
    reset();
  endfunction

  function void reset();
    en = 0;
    pwr_shift = 8;
    cov_window = 0;
    for (int j = 0; j < ARR_MAX; j++) begin
      for (int k = 0; k < ARR_MAX; k++) begin
        shadow_wr[j][k] = (j == k) ? 16384 : 0;
        shadow_wi[j][k] = 0;
        snap_wr[j][k] = 0;
        snap_wi[j][k] = 0;
      end
      shadow_cfg_word[j] = 32'(j) << 4;
      shadow_cfg[j] = decode_cfg(shadow_cfg_word[j]);
      armed[j] = 0;
      arm_target[j] = 0;
      snap_gain[j] = 0;
      gain_changes[j] = 0;
      commits[j].delete();
      apply_commit(j, 0);
      commits[j].delete();
    end
    power_avg = 0;
    power_exp = 0;
    foreach (cov_re[i]) begin
      cov_re[i] = 0;
      cov_im[i] = 0;
      bank_re[i] = 0;
      bank_im[i] = 0;
    end
    cov_count = 0;
    cov_seq = 0;
    snap_power = 0;
    snap_power_exp = 0;
    snap_index = 0;
    snap_seq = 0;
    weight_sat = 0;
    gain_limit = 0;
    refused = 0;
    refused_flag = 0;
    bank_history_re.delete();
    bank_history_im.delete();
    rounds = 0;
    tic_en = 0;
    tic_first = 0;
    tic_period = 32736;
    power_sync = 0;
  endfunction

  // Arithmetic helpers
  static function longint sat(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  static function longint sat32(longint value, inout bit clamped);
    if (value > 64'sd2147483647) begin
      clamped = 1;
      return 64'sd2147483647;
    end
    if (value < -64'sd2147483648) begin
      clamped = 1;
      return -64'sd2147483648;
    end
    return value;
  endfunction

  // floor((value + 2^(shift-1)) / 2^shift)
  static function longint round_shift(longint value, int shift);
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  static function int unsigned bitlen(longint unsigned value);
    int unsigned n;
    n = 0;
    while (value != 0) begin
      n++;
      value >>= 1;
    end
    return n;
  endfunction

  static function int top16(longint value);
    return int'(value >>> 16);
  endfunction

  static function grd_beam_cfg_t decode_cfg(bit [31:0] value);
    grd_beam_cfg_t c;
    c.mode = value[1:0];
    c.keep = value[2];
    c.ref_element = value[5:4];
    c.step = value[11:8];
    c.gain_auto = value[12];
    c.gain = int'($signed(value[20:16]));
    return c;
  endfunction

  static function int clamp_gain(int value);
    if (value < ARR_GAIN_MIN) return ARR_GAIN_MIN;
    if (value > ARR_GAIN_MAX) return ARR_GAIN_MAX;
    return value;
  endfunction

  function bit adaptive(int j);
    return live[j].mode == 2'd1;
  endfunction

  function int pair_of(int k, int l);
    int i;
    i = 0;
    for (int a = 0; a < int'(num_elements); a++)
      for (int b = a; b < int'(num_elements); b++) begin
        if (a == k && b == l) return i;
        i++;
      end
    return -1;
  endfunction

  function int unsigned num_pairs();
    return num_elements * (num_elements + 1) / 2;
  endfunction

  // Commit of beam j's shadow at round index c
  function void apply_commit(int j, longint unsigned c);
    grd_beam_cfg_t s;
    s = shadow_cfg[j];
    if (!s.keep)
      for (int k = 0; k < ARR_MAX; k++) begin
        wr[j][k] = longint'(shadow_wr[j][k]) <<< 16;
        wi[j][k] = longint'(shadow_wi[j][k]) <<< 16;
      end
    live[j] = s;
    gain[j] = clamp_gain(s.gain);
    gain_avg[j] = ARR_GAIN_START;
    pending[j].delete();
    armed[j] = 0;
    commits[j].push_back(c);
  endfunction

  // Host writes; returns 1 when the write is refused with SLVERR. unpaired is the design's
  // pairing state, which the test knows.
  function bit reg_write(bit [11:0] offset, bit [31:0] value, longint unsigned tic_next, bit unpaired = 0);
    if (offset == ARR_CTRL) begin
      if (value[0] && unpaired) begin
        refused++;
        refused_flag = 1;
        return 1;
      end
      en = value[0];
      pwr_shift = value[7:4];
      // A beam still armed when EN clears commits as one armed with EN clear
      if (!en)
        for (int j = 0; j < int'(num_elements); j++) if (armed[j]) apply_commit(j, rounds);
      return 0;
    end
    if (offset == ARR_FLAGS) begin
      weight_sat &= ~value[3:0];
      gain_limit &= ~value[7:4];
      if (value[8]) refused_flag = 0;
      return 0;
    end
    if (offset == ARR_COV_WINDOW) begin
      cov_window = value[15:0];
      foreach (cov_re[i]) begin
        cov_re[i] = 0;
        cov_im[i] = 0;
      end
      cov_count = 0;
      return 0;
    end
    if (offset == ARR_ARM) begin
      for (int j = 0; j < int'(num_elements); j++)
        if (value[j] && armed[j]) begin
          refused++;
          return 1;
        end
      for (int j = 0; j < int'(num_elements); j++)
        if (value[j]) begin
          armed[j] = 1;
          arm_target[j] = tic_next;
          if (!en) apply_commit(j, rounds);
        end
      return 0;
    end
    if (offset >= ARR_BEAM && offset < ARR_BEAM + 12'(num_elements * 'h40)) begin
      int j;
      int local_offset;
      j = (offset - ARR_BEAM) / 'h40;
      local_offset = (offset - ARR_BEAM) % 'h40;
      if (local_offset < 4 * int'(num_elements) || local_offset == ARR_BEAM_CFG) begin
        if (armed[j]) begin
          refused++;
          return 1;
        end
        if (local_offset == ARR_BEAM_CFG) begin
          shadow_cfg_word[j] = value & ((num_elements > 2) ? 32'h001F_1F37 : 32'h001F_1F17);
          shadow_cfg[j] = decode_cfg(shadow_cfg_word[j]);
        end else begin
          shadow_wr[j][local_offset/4] = int'($signed(value[15:0]));
          shadow_wi[j][local_offset/4] = int'($signed(value[31:16]));
        end
      end
    end
    return 0;
  endfunction

  // Expected value of a register the model predicts exactly while no round flows
  function bit [31:0] reg_read(bit [11:0] offset);
    bit [31:0] armed_bits;
    armed_bits = 0;
    for (int j = 0; j < int'(num_elements); j++) armed_bits[j] = armed[j];
    case (offset)
      ARR_CTRL: return 32'(en) | (32'(pwr_shift) << 4);
      ARR_FLAGS: return 32'(weight_sat) | (32'(gain_limit) << 4) | (32'(refused_flag) << 8);
      ARR_REFUSED: return refused;
      ARR_ARM: return armed_bits;
      ARR_SNAP_INDEX_LO: return snap_index[31:0];
      ARR_SNAP_INDEX_HI: return snap_index[63:32];
      ARR_SNAP_SEQ: return snap_seq;
      ARR_SNAP_POWER: return snap_power[31:0];
      ARR_SNAP_POWER_EXP: return snap_power_exp;
      ARR_COV_WINDOW: return cov_window;
      ARR_COV_SEQ: return cov_seq;
      default: ;
    endcase
    if (offset >= ARR_COV && offset < ARR_COV + 12'(8 * num_pairs())) begin
      int i;
      i = (offset - ARR_COV) / 8;
      return ((offset - ARR_COV) % 8 == 0) ? 32'(bank_re[i]) : 32'(bank_im[i]);
    end
    if (offset >= ARR_BEAM && offset < ARR_BEAM + 12'(num_elements * 'h40)) begin
      int j;
      int local_offset;
      j = (offset - ARR_BEAM) / 'h40;
      local_offset = (offset - ARR_BEAM) % 'h40;
      if (local_offset < 4 * int'(num_elements))
        return {16'(shadow_wi[j][local_offset/4]), 16'(shadow_wr[j][local_offset/4])};
      if (local_offset == ARR_BEAM_CFG) return shadow_cfg_word[j];
      if (local_offset == ARR_GAIN_STATUS) return {16'(gain_changes[j]), 11'h0, 5'(gain[j])};
      if (local_offset == ARR_SNAP_GAIN) return {27'h0, 5'(snap_gain[j])};
      if (local_offset >= ARR_SNAP_W && local_offset < ARR_SNAP_W + 4 * int'(num_elements))
        return {16'(snap_wi[j][(local_offset-ARR_SNAP_W)/4]), 16'(snap_wr[j][(local_offset-ARR_SNAP_W)/4])};
    end
    return 0;
  endfunction

  function bit is_tic_index(longint unsigned index);
    return tic_en && index >= tic_first && (index - tic_first) % tic_period == 0;
  endfunction

  // One round: element samples in (blanking outputs), beams out. first_of_up marks the first
  // round of an up period, whose tic, if it has the round's index, has fired already.
  function void round(longint unsigned index, int x_i[], int x_q[], bit erased, bit first_of_up,
                      output int z_i[ARR_MAX], output int z_q[ARR_MAX], output bit z_erased);
    longint xa_i[ARR_MAX];
    longint xa_q[ARR_MAX];
    longint y_re[ARR_MAX];
    longint y_im[ARR_MAX];
    longint q[ARR_MAX];
    bit snapshot;
    snapshot = is_tic_index(index) && !first_of_up;

    // Commits at or after their target
    for (int j = 0; j < int'(num_elements); j++)
      if (armed[j] && index >= arm_target[j]) apply_commit(j, index);

    // Beams
    for (int k = 0; k < ARR_MAX; k++) begin
      xa_i[k] = 0;
      xa_q[k] = 0;
      if (k < int'(num_elements)) begin
        xa_i[k] = (longint'(x_i[k]) + 128) >>> 8;
        xa_q[k] = (longint'(x_q[k]) + 128) >>> 8;
      end
    end
    for (int j = 0; j < ARR_MAX; j++) begin
      longint sr;
      longint si;
      z_i[j] = 0;
      z_q[j] = 0;
      y_re[j] = 0;
      y_im[j] = 0;
      q[j] = 0;
      if (j >= int'(num_elements)) continue;
      sr = 0;
      si = 0;
      for (int k = 0; k < int'(num_elements); k++) begin
        longint w_re;
        longint w_im;
        w_re = top16(wr[j][k]);
        w_im = top16(wi[j][k]);
        sr += w_re * x_i[k] + w_im * x_q[k];
        si += w_re * x_q[k] - w_im * x_i[k];
      end
      if (!erased) begin
        z_i[j] = int'(sat(round_shift(sr, 14 - gain[j]), 32767));
        z_q[j] = int'(sat(round_shift(si, 14 - gain[j]), 32767));
      end
      y_re[j] = sat(round_shift(sr, 16), 32767);
      y_im[j] = sat(round_shift(si, 16), 32767);
      q[j] = (longint'(z_i[j]) >>> 8) * (longint'(z_i[j]) >>> 8) + (longint'(z_q[j]) >>> 8) * (longint'(z_q[j]) >>> 8);
      if (snapshot) begin
        for (int k = 0; k < int'(num_elements); k++) begin
          snap_wr[j][k] = top16(wr[j][k]);
          snap_wi[j][k] = top16(wi[j][k]);
        end
        snap_gain[j] = gain[j];
      end
    end
    z_erased = erased;

    // Power estimate, covariance and the updates of this round
    if (!erased) begin
      longint unsigned pw;
      longint unsigned estimate;
      pw = 0;
      for (int k = 0; k < int'(num_elements); k++) pw += xa_i[k] * xa_i[k] + xa_q[k] * xa_q[k];
      power_avg = 32'(power_avg - (power_avg >> pwr_shift) + pw);
      estimate = power_avg >> pwr_shift;
      if (pw > estimate) estimate = pw;
      power_exp = bitlen(estimate);
      if (power_sync && index == power_sync_index) begin
        power_avg = power_sync_avg;
        power_exp = power_sync_exp;
        power_sync = 0;
      end

      if (cov_window != 0) begin
        for (int k = 0; k < int'(num_elements); k++)
          for (int l = k; l < int'(num_elements); l++) begin
            int i;
            i = pair_of(k, l);
            cov_re[i] += xa_i[k] * xa_i[l] + xa_q[k] * xa_q[l];
            cov_im[i] += xa_q[k] * xa_i[l] - xa_i[k] * xa_q[l];
          end
        cov_count++;
        if (cov_count >= cov_window) begin
          foreach (cov_re[i]) begin
            bank_re[i] = cov_re[i];
            bank_im[i] = cov_im[i];
            cov_re[i] = 0;
            cov_im[i] = 0;
          end
          cov_count = 0;
          cov_seq++;
          bank_history_re[cov_seq] = new[num_pairs()];
          bank_history_im[cov_seq] = new[num_pairs()];
          for (int i = 0; i < int'(num_pairs()); i++) begin
            bank_history_re[cov_seq][i] = bank_re[i];
            bank_history_im[cov_seq][i] = bank_im[i];
          end
        end
      end

      for (int j = 0; j < int'(num_elements); j++) begin
        grd_beam_update_t u;
        u.round = rounds;
        u.clamped = 0;
        u.has_weights = adaptive(j);
        u.has_gain = live[j].gain_auto;
        u.q = q[j];
        for (int k = 0; k < ARR_MAX; k++) begin
          u.step_re[k] = 0;
          u.step_im[k] = 0;
        end
        if (u.has_weights) begin
          int t;
          bit clamped;
          t = 24 - int'(live[j].step) - int'(power_exp);
          clamped = 0;
          for (int k = 0; k < int'(num_elements); k++) begin
            longint pr;
            longint pi;
            if (k == int'(live[j].ref_element)) continue;
            pr = xa_i[k] * y_re[j] + xa_q[k] * y_im[j];
            pi = xa_q[k] * y_re[j] - xa_i[k] * y_im[j];
            if (t >= 0) begin
              pr = pr <<< t;
              pi = pi <<< t;
            end else begin
              pr = pr >>> (-t);
              pi = pi >>> (-t);
            end
            u.step_re[k] = sat32(pr, clamped);
            u.step_im[k] = sat32(pi, clamped);
          end
          u.clamped = clamped;
        end
        if (u.has_weights || u.has_gain) pending[j].push_back(u);
      end
    end
    if (snapshot) begin
      snap_power = power_avg;
      snap_power_exp = power_exp;
      snap_index = index;
      snap_seq++;
    end

    // Updates formed D rounds ago land after this round's beams
    for (int j = 0; j < int'(num_elements); j++)
      while (pending[j].size() > 0 && pending[j][0].round + ARR_LMS_DELAY <= rounds) begin
        grd_beam_update_t u;
        u = pending[j].pop_front();
        if (u.has_weights && u.clamped) weight_sat[j] = 1;
        if (u.has_weights)
          for (int k = 0; k < int'(num_elements); k++) begin
            bit clamped;
            clamped = 0;
            wr[j][k] = sat32(wr[j][k] - u.step_re[k], clamped);
            wi[j][k] = sat32(wi[j][k] - u.step_im[k], clamped);
            if (clamped) weight_sat[j] = 1;
          end
        if (u.has_gain) begin
          gain_avg[j] = 24'(gain_avg[j] - (gain_avg[j] >> 8) + u.q);
          if (gain_avg[j] >= ARR_GAIN_HIGH) begin
            if (gain[j] > ARR_GAIN_MIN) begin
              gain[j]--;
              gain_avg[j] = gain_avg[j] >> 2;
              gain_changes[j] = 16'(gain_changes[j] + 1);
            end else gain_limit[j] = 1;
          end else if (gain_avg[j] < ARR_GAIN_LOW) begin
            if (gain[j] < ARR_GAIN_MAX) begin
              gain[j]++;
              gain_avg[j] = 24'(gain_avg[j] << 2);
              gain_changes[j] = 16'(gain_changes[j] + 1);
            end else gain_limit[j] = 1;
          end
        end
      end
    rounds++;
  endfunction

  // Dump flag of a channel on port j whose integration runs from index s (exclusive) to e
  function bit beam_commit_between(int j, longint unsigned s, longint unsigned e);
    for (int m = 0; m < commits[j].size(); m++) if (commits[j][m] > s && commits[j][m] < e) return 1;
    return 0;
  endfunction
endclass

// Front end of one element up to the combiner (DC removal and blanking), and of one beam after it
// (notches and requantization), on the port models' state
class grd_array_frontend;
  grd_array_model array;
  grd_port_model  ports[];

  function new(grd_array_model array, grd_port_model ports[]);
    this.array = array;
    this.ports = ports;
  endfunction

  static function void element(grd_port_model m, bit [3:0] code_i, bit [3:0] code_q, output int y_i,
                               output int y_q, output bit erased);
    int x_i;
    int x_q;
    if (m.hist_window != 0) begin
      m.hist_count[code_i]++;
      m.hist_count[code_q]++;
      m.hist_fill++;
      if (m.hist_fill >= m.hist_window) begin
        foreach (m.hist_count[k]) begin
          m.hist_bank[k] = m.hist_count[k];
          m.hist_count[k] = 0;
        end
        m.hist_fill = 0;
        m.hist_seq++;
      end
    end
    x_i = grd_port_model::level(code_i);
    x_q = grd_port_model::level(code_q);
    if (m.dc_en) begin
      y_i = 1024 * x_i - m.dc_i;
      y_q = 1024 * x_q - m.dc_q;
      m.dc_i = grd_port_model::wrap16(m.dc_i + (y_i >>> m.dc_shift));
      m.dc_q = grd_port_model::wrap16(m.dc_q + (y_q >>> m.dc_shift));
    end else begin
      y_i = 1024 * x_i;
      y_q = 1024 * x_q;
    end
    erased = 0;
    if (m.blank_en && (grd_port_model::iabs(y_i) >= int'(m.blank_thr) ||
                       grd_port_model::iabs(y_q) >= int'(m.blank_thr))) begin
      erased = 1;
      m.blank_count++;
      y_i = 0;
      y_q = 0;
    end
  endfunction

  static function smp_t beam(grd_port_model m, int z_i, int z_q, bit erased);
    smp_t out;
    out = '0;
    if (erased) begin
      out.erased = 1'b1;
      return out;
    end
    foreach (m.notch[k]) m.notch[k].process(z_i, z_q);
    out.i = grd_port_model::requant(z_i);
    out.q = grd_port_model::requant(z_q);
    return out;
  endfunction

  // One round of element codes (an element flagged as dropped gives an erased sample); the beams
  // are written at index. Returns the beams' buffer samples.
  function void round(longint unsigned index, bit [3:0] code_i[], bit [3:0] code_q[], bit dropped[],
                      bit first_of_up, output smp_t beams[ARR_MAX]);
    int y_i[];
    int y_q[];
    int z_i[ARR_MAX];
    int z_q[ARR_MAX];
    bit any_erased;
    bit z_erased;
    y_i = new[array.num_elements];
    y_q = new[array.num_elements];
    any_erased = 0;
    for (int k = 0; k < int'(array.num_elements); k++) begin
      bit erased;
      if (dropped[k]) begin
        y_i[k] = 0;
        y_q[k] = 0;
        erased = 1;
      end else element(ports[k], code_i[k], code_q[k], y_i[k], y_q[k], erased);
      any_erased |= erased;
    end
    array.round(index, y_i, y_q, any_erased, first_of_up, z_i, z_q, z_erased);
    for (int j = 0; j < ARR_MAX; j++) begin
      beams[j] = '0;
      if (j >= int'(array.num_elements)) continue;
      if (first_of_up) ports[j].come_up(index);
      beams[j] = beam(ports[j], z_i[j], z_q[j], z_erased);
      ports[j].push_written(index, beams[j]);
      ports[j].w = index + 1;
    end
  endfunction
endclass
