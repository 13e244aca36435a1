// Transaction-level model of the baseband: front end, channels, commands and records
package grd_model_pkg;
  import grd_pkg::*;

  `include "grd_frontend_model.svh"
  `include "grd_array_model.svh"
  `include "grd_ring_model.svh"
  `include "grd_chan_model.svh"
  `include "grd_meas_model.svh"
  `include "grd_lock_model.svh"
  `include "grd_loop_model.svh"
  `include "grd_acq_model.svh"

  // Command words as written to CMD_DATA or the command ring
  typedef bit [31:0] grd_cmd_words_t[CMD_WORDS];

  // Shadow fields that decide whether a START is well formed
  typedef struct {
    int unsigned len;
    int unsigned int_epochs;
    int unsigned boc_ratio;
    bit          ovl_en;
    int unsigned ovl_len;
    bit          align_en;
    int unsigned align_res;
    int unsigned port;
    int unsigned track;
    int unsigned ctrl;
  } grd_shadow_t;

  // Command checks on arrival and the per-channel queue
  class grd_cmd_model;
    int unsigned     num_channels;
    grd_shadow_t     shadow[];
    bit              running[];
    int unsigned     port_of[];
    longint unsigned queue[][$];
    bit              newest_valid[];
    longint unsigned newest_block[];
    int unsigned     rej_count[7];
    int unsigned     accept_count;

    function new(int unsigned num_channels);
      this.num_channels = num_channels;
      shadow = new[num_channels];
      running = new[num_channels];
      port_of = new[num_channels];
      queue = new[num_channels];
      newest_valid = new[num_channels];
      newest_block = new[num_channels];
      reset();
    endfunction

    function void reset();
      foreach (shadow[c]) begin
        shadow[c] = '{default: 0};
        running[c] = 0;
        port_of[c] = 0;
        queue[c].delete();
        newest_valid[c] = 0;
        newest_block[c] = 0;
      end
      foreach (rej_count[r]) rej_count[r] = 0;
      accept_count = 0;
    endfunction

    static function bit shadow_ok(grd_shadow_t s);
      if (s.len < CODE_LEN_MIN || s.len > CODE_LEN_MAX) return 0;
      if (s.int_epochs == 0) return 0;
      if ((s.boc_ratio * s.len) % 2 == 1) return 0;
      if (s.ovl_en && s.ovl_len == 0) return 0;
      if (s.ovl_len > CODE_LEN_MAX) return 0;
      if (s.align_en && s.align_res >= s.ovl_len) return 0;
      if (s.track == 3 || s.ctrl == 3) return 0;
      return 1;
    endfunction

    static function bit [63:0] field64(grd_cmd_words_t words, int first);
      return {words[first+1], words[first]};
    endfunction

    // Verdict for a command, given each port's write index and state when it is checked
    function cmd_reject_e check(grd_cmd_words_t words, longint unsigned write_index[],
                                bit port_up[]);
      int unsigned      op;
      int unsigned      ch;
      longint unsigned  target;
      bit [63:0]        code_rate;
      bit signed [63:0] code_step;
      bit [63:0]        code_phase;
      int unsigned      port;

      op = words[0][3:0];
      ch = words[0][14:8];
      target = field64(words, 2);
      code_rate = field64(words, 6) & 64'hFFFF_FFFF_FFFF;
      code_step = field64(words, 12);
      code_phase = field64(words, 12);

      if (op < 1 || op > 3 || ch >= num_channels) return REJ_MALFORMED;
      if (op != OP_STOP && code_rate >= (64'd1 << 47)) return REJ_MALFORMED;
      if (op == OP_RATE && words[0][17] &&
          (code_step > (64'sd1 <<< 49) || code_step < -(64'sd1 <<< 49)))
        return REJ_MALFORMED;
      if (op == OP_START) begin
        if (!shadow_ok(shadow[ch])) return REJ_MALFORMED;
        if ((code_phase >> PHASE_W) >= shadow[ch].len) return REJ_MALFORMED;
      end
      if (op == OP_STOP) return REJ_NONE;
      if (target % 4 != 0) return REJ_MISALIGNED;
      if (op != OP_START && !running[ch]) return REJ_STOPPED;
      port = (op == OP_START) ? shadow[ch].port : port_of[ch];
      if (port >= write_index.size() || !port_up[port] || target < write_index[port])
        return REJ_LATE;
      if (newest_valid[ch] && (target >> 8) <= newest_block[ch]) return REJ_ORDER;
      if (queue[ch].size() >= 2) return REJ_FULL;
      return REJ_NONE;
    endfunction

    // Bookkeeping after the verdict
    function void apply(grd_cmd_words_t words, cmd_reject_e verdict);
      int unsigned     op;
      int unsigned     ch;
      longint unsigned target;
      op = words[0][3:0];
      ch = words[0][14:8];
      target = field64(words, 2);
      if (verdict != REJ_NONE) begin
        rej_count[verdict]++;
        return;
      end
      accept_count++;
      if (op == OP_STOP) begin
        queue[ch].delete();
        newest_valid[ch] = 0;
        return;
      end
      if (op == OP_START) port_of[ch] = shadow[ch].port;
      queue[ch].push_back(target);
      newest_valid[ch] = 1;
      newest_block[ch] = target >> 8;
    endfunction

    // A queued command reached its pass
    function void applied(int unsigned ch, longint unsigned target);
      if (queue[ch].size() > 0 && queue[ch][0] == target) void'(queue[ch].pop_front());
    endfunction
  endclass

endpackage
