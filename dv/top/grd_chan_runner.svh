// Channel runs predicted pass by pass from the model, given the accepted commands

typedef struct {
  cmd_t      cmd;
  chan_cfg_t cfg;
} grd_run_cmd_t;

class grd_chan_runner;
  int unsigned     ch;
  grd_chan_model   model;
  chan_ctx_t       ctx;
  chan_cfg_t       cfg;
  bit              running;
  grd_run_cmd_t    cmds[$];
  // STOP: the channel runs no pass after this block (the last one possibly under way)
  bit              stop_valid;
  longint unsigned stop_block;
  // Commit frozen at a tic
  bit              commit_valid;
  longint unsigned commit_tic;
  chan_cfg_t       commit_cfg;
  dump_t           dumps[$];
  // Loop engine: results of every dump and the update waiting for the next pass. Runners made
  // after the harness set shared_loop use its profiles; others get a model of their own at
  // their first dump, with every profile at its reset value of zero.
  static grd_loop_model shared_loop;
  grd_loop_model   loop;
  loop_out_t       loops[$];
  bit [31:0]       words0[$];
  loop_upd_t       upds[$];
  bit              upd_pending;
  loop_upd_t       upd_next;
  // Stops the model decided itself, with their reason and block
  int unsigned     stop_reasons[$];
  longint unsigned stop_blocks[$];
  // Progress of incremental runs
  bit              begun;
  longint unsigned next_block;
  int unsigned     cmd_next;

  function new(int unsigned ch, grd_code_image image);
    this.ch = ch;
    model = new(image);
    ctx = '0;
    cfg = '0;
    running = 0;
    stop_valid = 0;
    commit_valid = 0;
    begun = 0;
    next_block = 0;
    cmd_next = 0;
    loop = shared_loop;
    upd_pending = 0;
  endfunction

  function void add_cmd(grd_cmd_words_t words, chan_cfg_t shadow);
    grd_run_cmd_t entry;
    entry.cmd = to_cmd_t(words);
    entry.cfg = shadow;
    cmds.push_back(entry);
  endfunction

  static function cmd_t to_cmd_t(grd_cmd_words_t words);
    cmd_t c;
    c = '0;
    c.op = cmd_op_e'(words[0][3:0]);
    c.ch = words[0][14:8];
    c.carr_step_en = words[0][16];
    c.code_step_en = words[0][17];
    c.sc_step_en = words[0][18];
    c.sc_rate_en = words[0][19];
    c.target = {words[3], words[2]};
    c.carr_rate = {words[5][15:0], words[4]};
    c.code_rate = {words[7][15:0], words[6]};
    c.sc_rate = {words[9][15:0], words[8]};
    c.carr_phase = {words[11][15:0], words[10]};
    c.code_phase = {words[13], words[12]};
    c.sc_phase = {words[15], words[14]};
    return c;
  endfunction

  // A STOP while the port is down flushes the commands queued from index on, which no pass took
  function void flush_from(longint unsigned index);
    grd_run_cmd_t kept[$];
    foreach (cmds[k]) if (k < int'(cmd_next) || cmds[k].cmd.target < index) kept.push_back(cmds[k]);
    cmds = kept;
  endfunction

  // Completed record of dump k
  function dump_rec_t record(int k);
    if (k < loops.size()) return grd_loop_model::record(dumps[k], loops[k], words0[k]);
    return grd_loop_model::record(dumps[k], '0, '0);
  endfunction

  // Run the blocks from where the last call ended up to last_block over the samples the
  // front-end model wrote. A block that the model never saw written (a port that went down)
  // cannot be run, so the channel stops there.
  function void run(grd_port_model ports[], longint unsigned last_block);
    longint unsigned block;
    if (cmds.size() == 0) return;
    if (!begun) begin
      next_block = cmds[0].cmd.target >> 8;
      begun = 1;
    end
    for (block = next_block; block <= last_block; block++) begin
      pass_in_t              pin;
      pass_out_t             pout;
      logic [BUF_WORD_W-1:0] words[16];
      bit                    have_cmd;
      bit                    ok;
      smp_t                  smp;
      grd_port_model         port;

      have_cmd = cmd_next < cmds.size() && (cmds[cmd_next].cmd.target >> 8) == block;
      if (stop_valid && block > stop_block && !(have_cmd && cmds[cmd_next].cmd.op == OP_START)) begin
        running = 0;
        upd_pending = 0;
        if (!have_cmd) continue;
      end
      if (!running && !(have_cmd && cmds[cmd_next].cmd.op == OP_START)) begin
        upd_pending = 0;
        continue;
      end

      pin = '0;
      pin.ch = CH_W'(ch);
      pin.block = BLK_IDX_W'(block);
      pin.ctx = ctx;
      pin.cfg = cfg;
      if (have_cmd) begin
        pin.cmd_valid = 1;
        pin.cmd = cmds[cmd_next].cmd;
        if (pin.cmd.op == OP_START) begin
          pin.cfg = cmds[cmd_next].cfg;
          pin.start_ofs = pin.cmd.target[7:0];
          running = 1;
          if (stop_valid && stop_block < block) stop_valid = 0;
        end
        cmd_next++;
      end
      // The update of the last dump reaches the next pass; a START drops it
      if (upd_pending && !(pin.cmd_valid && pin.cmd.op == OP_START)) begin
        pin.upd_valid = 1;
        pin.upd = upd_next;
      end
      upd_pending = 0;
      if (commit_valid && 256 * (block + 1) > commit_tic) begin
        pin.commit_valid = 1;
        pin.commit_tic = commit_tic;
        pin.cfg_new = commit_cfg;
      end

      port = ports[pin.cfg.port];

      // A START that waited across a down and up of its port, with its target below the index
      // at which the port came up, overruns like a pass over an overwritten block
      if (pin.cmd_valid && pin.cmd.op == OP_START) begin
        longint unsigned up_at;
        if (port.up_when_reached(256 * (block + 1), up_at) && pin.cmd.target < up_at) begin
          foreach (words[w]) words[w] = '0;
          model.run_pass(pin, words, 1, pout, dumps);
          ctx = pout.ctx;
          cfg = pin.cfg;
          $display("model: channel %0d START at %0d below the port's up index %0d overruns in block %0d", ch,
                   pin.cmd.target, up_at, block);
          stop_reasons.push_back(pout.stop);
          stop_blocks.push_back(block);
          running = 0;
          upd_pending = 0;
          continue;
        end
      end

      ok = 1;
      for (int w = 0; w < 16; w++) begin
        words[w] = '0;
        for (int k = 0; k < 16; k++) begin
          if (!port.lookup(256 * block + 16 * w + k, smp)) ok = 0;
          words[w][k*SMP_W+:SMP_W] = smp;
        end
      end
      if (!ok) begin
        running = 0;
        upd_pending = 0;
        continue;
      end

      begin
        int first_new;
        first_new = dumps.size();
        model.run_pass(pin, words, 0, pout, dumps);
        if (loop == null && dumps.size() > first_new) loop = new(MAX_CHANNELS);
        for (int k = first_new; k < dumps.size(); k++) begin
          loop_upd_t upd;
          loop_out_t lo;
          // The dump carries the code length of its configuration
          if (dumps[k].code_len == 0) dumps[k].code_len = pin.cfg.code_len;
          loop.process(dumps[k], upd, lo);
          loops.push_back(lo);
          words0.push_back(loop.last_word0);
          upds.push_back(upd);
          upd_pending = 1;
          upd_next = upd;
        end
      end
      ctx = pout.ctx;
      cfg = pin.cfg;
      if (pout.commit_applied) begin
        cfg = commit_cfg;
        commit_valid = 0;
      end
      if (pout.stop != STOP_NONE) begin
        $display("model: channel %0d stopped with reason %0d in block %0d", ch, pout.stop, block);
        stop_reasons.push_back(pout.stop);
        stop_blocks.push_back(block);
        running = 0;
        upd_pending = 0;
      end
      // A stop request of the lock supervisor ends the run at this pass boundary
      if (upd_pending && upd_next.stop) begin
        $display("model: channel %0d stopped by the lock supervisor after block %0d", ch, block);
        running = 0;
        upd_pending = 0;
      end
    end
    if (block > next_block) next_block = block;
  endfunction
endclass
