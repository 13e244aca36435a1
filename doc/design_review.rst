Design review
=============

The architecture was reviewed before design work began, by working concrete
cases through it step by step and recomputing its budgets. Each row below is a
case that failed, with its severity, the fix that the specification now carries
and the test or run that covers it. Rows DR-11 to DR-16 come from a second
reading of the architecture. Rows DR-17 to DR-29 come from the same kind of
reading of the specification of the loop engine, the lock supervisor, the notch
filters and the command ring, before their tests were written. Rows from
DR-30 on come from a review of the code and its tests. A covering test
marked "not built" belongs to a unit that does not exist yet, and the rule is
in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - A BOCs(1,1) channel in bump-jumping mode at 32 samples per chip has its
       epoch at offset 245 of a pass, and the update from that dump jumps the
       code back by one sub-chip (16 samples) at the next pass. The epoch is
       crossed again five samples later, which gives either a second dump or
       an epoch count that no longer matches the code phase.
     - high
     - A code step of up to two chips moves the chip and epoch counts
       together. An integration closes only when the epoch count first
       passes the count at which it began, so a backward step never repeats a
       dump and a forward step across an epoch dumps at the step.
     - ``engine_steps`` (steps of both signs with the epoch at offsets 240 to
       255), ``engine_random``, and the assertion ``a_one_close`` in
       ``grd_dump_detect``
   * - DR-2
     - An overrun stops channel 9. A RATE for it then fills its command slot
       and is never consumed, because a stopped channel has no pass. The next
       START for channel 9 waits for the slot, and the STOP that would free
       it is queued behind it on the same bus, so the register bus deadlocks.
       The command ring and the acquisition hand-off block in the same way.
     - high
     - Every command is checked on arrival and either queued or rejected with
       a reason, counted and answered with SLVERR on the register path. No
       command source ever waits on a channel. STOP has its own path and
       flushes the queue.
     - ``top_cmd_check``
   * - DR-3
     - The command ring holds a command for channel 0 at T1, another for
       channel 0 at T1 + 5 ms and one for channel 1 at T1. With one slot per
       channel and a reader that waits, the second channel 0 command holds the
       reader until channel 0 reaches T1, and the channel 1 command then
       arrives late and is dropped.
     - medium
     - Each channel has a two-entry queue, and the reader never waits because
       a full queue rejects.
     - ``top_cmd_check`` and ``top_e2e`` on the register path,
       ``top_cmd_ring`` and ``top_cmd_epoch`` on the command ring
   * - DR-4
     - Port 1's sample domain is reset for 0.5 us in mid-traffic. Its index
       pauses for about 16 samples while port 0 runs on, and every port 1
       channel resumes half a chip late with a precise but wrong range. One
       FIFO drop shifts a port by one sample, and a reset of port 0 stops the
       tic and PPS for every port.
     - high
     - Each dropped sample is replaced by an erased sample. A port reset takes
       the port down and stops its channels with reason ``PORT``, and the
       index is set to the time base when the port returns. The time base
       fails over from a down reference port.
     - ``top_port_reset``, ``top_smp_overflow``, ``top_core_reset``,
       ``top_e2e_reset``, ``async_fifo``
   * - DR-5
     - A tic fires while channel 17 runs two blocks behind, and an overrun
       stops it before it reaches the tic. A rule that waits for every running
       channel to pass the tic never closes it, and every later tic stalls. A
       hand-off START with a target before a tic that has already fired joins
       after the record has closed, and its snapshot is lost.
     - high
     - An accepted START target is never in the past, so the channels running
       at a tic are fixed once the time base has passed it. Each of them
       delivers exactly one token, a snapshot or a note that it stopped
       before the tic, and the tic closes when all have arrived.
     - not built (measurements); the rule is in the specification
   * - DR-6
     - Channel 8 runs double-estimator mode with 4 ms integrations, and the
       host commits bump-jumping mode with a new tap table. Applied at a pass
       boundary inside an integration, one dump mixes two tap layouts. A host
       that writes the next configuration in its tic handler gets part of it
       applied a tic early.
     - medium
     - Shadows are frozen at the tic and writes to them are refused with
       SLVERR until applied. The switch happens at the first integration close
       at or after the tic (or at the aligned epoch), selected per sample
       inside the vector. START applies the shadow, and a slaved subcarrier is
       forced to the code phase on mode entry.
     - ``top_e2e`` (both directions, a refused frozen write),
       ``engine_commit``, ``engine_commit_edge``
   * - DR-7
     - One channel on an engine has blocks k and k + 1 both complete. While
       pass k streams, the scheduler picks the same channel again and loads
       its context before pass k has written it back, so pass k + 1 runs from
       stale state.
     - medium
     - A channel is not eligible from its context load until its write-back,
       and an assertion checks it.
     - ``top_e2e_backlog``, and the in-flight assertion in ``grd_sched``
   * - DR-8
     - Galileo E1 in the small build has a code period of 16,368 decimated
       samples. Capture and spectrum cache grow with the code period rather
       than with the FFT, so the small build needs 0.8 to 1.2 Mbit against
       the 0.375 Mbit first allowed.
     - high
     - Acquisition memory is sized from the longest code searched. The
       capture holds 65,536 samples in the large build and 32,768 in the
       small one, the spectrum cache holds four segments with recompute
       beyond them, and a longer code is rejected.
     - ``acq_e1`` (E1 in the small build, with recompute beyond the cache),
       ``acq_requests`` (an over-long code rejected)
   * - DR-9
     - With 24-bit accumulators at 55 dB-Hz the prompt reaches 2^23 after
       about 20.6 ms, so a 20 ms bit integration saturates. A clamped prompt
       beside unclamped very-early and very-late taps then upsets the
       bump-jumping comparison.
     - medium
     - A per-channel ``SHIFT`` of 0 to 7 scales each vector sum down before
       accumulation. Saturation still clamps and sets ``SAT``.
     - ``engine_sat``
   * - DR-10
     - In the code NCO a 48-bit add, the chip count increment and the compare
       against the code length take about 2.9 ns in series against the 2.5 ns
       cycle.
     - low
     - The chip, epoch and carrier-cycle counters run one cycle behind the
       phase adders on registered carries, and the epoch flag is delayed to
       match.
     - ``make synth UNIT=grd_engine SIZE=large``: the NCO counter paths no
       longer fail; the engine's remaining misses are in the known issues
   * - DR-11
     - A double-estimator channel's tic record held only the code phase and
       carrier. Software could neither form the precise range from the
       subcarrier estimate nor tell whether the sub-chip ambiguity had been
       resolved, so a range one subcarrier cycle wrong would pass as good.
     - high
     - The measurement record carries the subcarrier phase, the combined
       range and an ambiguity-valid flag. The flag is cleared at START, at
       each jump and on false-lock suspicion.
     - ``top_lock_ambiguity`` and ``lock_ambiguity`` (the flag in the dump
       record through a forced false lock); the measurement record is not
       built
   * - DR-12
     - A GPS L1 C/A channel is committed to 20 ms integrations. The switch
       falls on the first epoch after the tic, anywhere inside a data bit, so
       every later integration straddles a bit edge and a data transition
       cancels the prompt.
     - medium
     - With ``ALIGN_EN`` the commit waits for the epoch whose overlay index
       equals ``ALIGN_RES``, and ``OVL_OFFSET`` lines the overlay code up
       with that index.
     - ``engine_commit_edge``, ``engine_commit``, and ``top_e2e``
       (channel 10)
   * - DR-13
     - The four-sample sum was shifted right before accumulation. The floor
       of that shift takes almost half an LSB off every vector. Over a 20 ms
       integration with ``SHIFT`` 5 every accumulator gains about -78,000, some
       40 times the accumulated noise and more than a 45 dB-Hz signal.
     - medium
     - Accumulators keep seven fractional bits, so the scaled sum is exact,
       and a dump reports the top 24 bits.
     - ``engine_bias``, and ``make snr``
   * - DR-14
     - The last dump before a mode switch produces a loop update that is
       applied at the channel's next pass, after the switch. A subcarrier
       step computed from double-estimator taps then lands on a slaved
       subcarrier, or a bump-jumping jump on a double-estimator channel.
     - medium
     - Dumps and updates carry the configuration version. A stale update keeps
       its carrier and code rates but loses its subcarrier terms and phase
       steps.
     - ``engine_commit`` (updates made stale by a commit), ``top_loop_switch``
       (switches between the double estimator and bump-jumping with the loops
       closed)
   * - DR-15
     - The reference port's sample clock stops while its reset stays high.
       The port never goes down, so the time base stops and with it every
       tic and the PPS.
     - high
     - A per-port watchdog takes a port down when its FIFO delivers nothing
       for 2,048 core cycles, and the time base fails over.
     - ``top_port_reset``
   * - DR-16
     - A code longer than half the FFT is searched in segments, and a Doppler
       bin shift ``k`` is applied without each segment's start phase. At odd
       ``k`` neighboring segments add with opposite signs and cancel, so the
       signal is missed at every odd bin.
     - high
     - Each segment product is multiplied by ``(-1)^(k m)`` for segment ``m``.
     - ``acq_bins`` and ``acq_bins_large`` (odd and even bins), ``acq_e1``
   * - DR-17
     - The AXI interconnect holds ``wready`` low for 30 us. The loop engine
       stops taking dumps because it cannot hand records on, so no update
       returns, the channels that dumped cannot be scheduled, and their next
       pass overruns the buffer. A full dump FIFO then stops all 24 channels
       of its engine.
     - high
     - The loop engine never waits for the memory. Records wait in a FIFO of
       128 records (32 in the small build), a record that finds it full is
       dropped and counted in ``RING_DROPS`` of ring 0, and the update is
       returned all the same.
     - ``top_engine_stalls`` (the AXI write channel held for up to 35,000
       cycles: records dropped and counted, no overrun), ``loop_backpressure``
       and ``top_dump_burst`` (every channel dumping in one block under a
       1 us hold, no record dropped)
   * - DR-18
     - A bump-jumping channel reaches its jump threshold on the dump closed at
       a commit switch. The jump is decided and the counters cleared, but the
       update carries the old configuration version and loses its step, so
       the channel stays on the side peak for another threshold's worth of
       dumps while the record reports a jump.
     - medium
     - On a dump with ``COMMIT`` no jump or correction is decided, and the
       counters and the difference filter keep their values for the next
       dump.
     - ``loop_random`` and ``lock_random`` (random ``COMMIT`` dumps against the
       model)
   * - DR-19
     - The combined range of a BOC(1,1) channel with ``LEN`` 4,092 at epoch
       5 and chip 1,000 reads as chip 42,920, because it was given in
       sub-chips modulo 2^16. With a BOC ratio of 12 the chip phase cannot be
       recovered from it at all.
     - medium
     - The record carries the range residual ``rho`` (at most half a
       sub-chip), and the combined range is the code phase plus
       ``rho / BOC_RATIO``.
     - ``loop_accuracy`` (the combined-range error is formed from ``rho``), and
       every record compare against the model
   * - DR-20
     - A notch runs on noise without a tone. Its floored frequency step drifts
       by half an LSB per sample and parks the notch at the range limit after
       half a second, so a tone that returns is no longer removed.
     - medium
     - The frequency step is rounded to nearest.
     - ``top_notch_*`` (bit-exact to the model with the rounded step); no
       long run without a tone
   * - DR-21
     - With ``FLL_COUNT`` 1 the first dump after START, whose FLL
       discriminator is 0 by definition, counts as frequency lock and hands
       over to the PLL before any pull-in.
     - low
     - The lock count moves only when the previous prompt angle was valid.
     - ``loop_fll``
   * - DR-22
     - A channel commits from a slaved mode into double-estimator mode after
       a RATE changed its code rate without ``SC_RATE_EN``. The subcarrier
       then runs at its old command rate and the SLL starts far off.
     - low
     - The hardware hands the subcarrier over from the code on entry to
       double-estimator mode, at START and at the commit's switch sample:
       phase, command term and loop term become ``BOC_RATIO`` times the
       code's, a stale update there gives the ratio times its code loop term,
       and the loop engine starts ``V`` at ``BOC_RATIO U``. No software rule
       is left.
     - ``engine_handover`` (every double-estimator dump exactly on the ratio
       times the code), ``engine_commit``, ``loop_random``,
       ``top_loop_switch``
   * - DR-23
     - A very-early tap placed four chips out makes a bump-jump of four
       chips, past the two-chip limit of a code step.
     - low
     - Jumps are clamped to two chips.
     - ``loop_random`` (very-early offsets past two chips)
   * - DR-24
     - A commit lowers ``BJ_THR`` below the current counter value, and a
       threshold met by equality is never met again.
     - low
     - Thresholds are met at "at least".
     - ``loop_random`` and ``lock_bump``
   * - DR-25
     - A shadow with ``TRACK`` or ``CTRL`` of 3 is accepted, and no tap role
       or loop rule covers it.
     - low
     - Both reserved values make a START ``MALFORMED`` and a commit invalid.
     - ``top_cmd_check``
   * - DR-26
     - In vector control the record's step fields were said to hold both the
       decided step and the step sent, which differ.
     - low
     - The record holds the decided steps, and flag bit 4 says they were not
       sent.
     - ``loop_random`` (vector control)
   * - DR-27
     - A change of a notch's radius or step while samples flow reaches an
       undefined sample, so a bit-exact model loses step.
     - low
     - None in the design. The specification says that a test sets the notch
       before its port comes up or compares only after a clear.
     - ``top_notch`` follows that rule
   * - DR-28
     - Software writes ``WPTR`` equal to the ring size. The fetch position
       never equals it, so the reader runs round the ring and checks stale
       commands again.
     - low
     - A ``WPTR`` at or past the ring size stops the ring with ``ERROR`` and
       ``WPTR_ERROR``, checked at every write of ``RING_CTRL`` or
       ``RING_WPTR`` that leaves the ring enabled, and the effect of a write
       that sets ``ENABLE`` and ``CLEAR`` together is stated.
     - ``top_cmd_ring_status`` (``WPTR`` at the ring size and at 2^24,
       ``ENABLE`` set and ``SIZE_LOG2`` lowered with ``WPTR`` out of range),
       ``top_cmd_ring`` (low bits)
   * - DR-29
     - A command arrives in the cycle in which an overrun stop of its channel
       is decided, and the outcome was not stated.
     - low
     - The order table states that it is accepted and flushed or rejected as
       ``STOPPED``, with no effect either way.
     - no test; the outcome is free
   * - DR-30
     - Port 1 runs a little over four samples ahead of the reference port 0,
       and a tic lies four samples before the end of block ``b``. A channel
       on port 1 has its block ``b`` complete less than one sample before
       the tic fires, so its pass over ``b`` was set up before the tic froze
       its commit, and a switch due at an epoch between the tic and the end
       of the block came one epoch late.
     - medium
     - A pass over block ``b`` starts only once the time base has also
       reached the end of the block, so every tic inside the block has
       frozen its commits first.
     - ``top_commit_race`` and ``top_commit_race_large`` (rounds 1, 2 and
       4). Both fail with the old line restored in a copy of the RTL (rows
       F01 and F02 of ``dv/mutants/fixes.tsv``, run by ``make mutants
       MUTANTS=dv/mutants/fixes.tsv``): three and six switches come late.
   * - DR-31
     - Bump-jumping channel of BOCs(1,1) started about one chip off under
       the static multipath of the false-lock cases. Multipath flattens the
       discriminator near the wrong peak, neither the very early nor the
       very late tap beats the prompt, the jump counters never reach
       ``BJ_THR``, and the channel stays about a chip off with the
       ambiguity-valid flag set.
     - high
     - The side-tap monitor on taps 5 and 6 runs in ``TRACK_BJ`` beside the
       jump counters, with a forced re-jump of the code that clears the
       jump counters. The flag is confirmed only on side-tap evidence in
       both BOC modes, and in ``TRACK_DE`` only while the two estimates
       agree within a quarter sub-chip.
     - ``make false-lock`` (both modes, flag checked on every dump),
       ``top_track_bj_false_lock``, ``lock_bump``, ``lock_ambiguity``
   * - DR-32
     - A symbol search at low C/N0 meets one noisy sign change at the right
       alignment and slips, which costs up to ``OVL_LEN`` further
       alignments. For an overlay longer than 32 the host cannot read the
       symbol start, because ``BR`` had five bits.
     - medium
     - A slip needs misfits in two symbols less than one overlay period of
       clean dumps apart, with the false-slip probability and a time bound
       stated. ``BR`` is read in full from ``LOCK_SYNC`` and beat 15.
     - ``lock_symsync_noise`` (35 dB-Hz, overlays of 25 and 100),
       ``top_lock_symsync_long`` (``BR`` 39 read back)
   * - DR-33
     - The measurement ring's write channel stalls for a few microseconds
       while the engines deliver a tic's snapshot tokens. A token that
       finds the assembler's eight-record queue full is dropped although
       the ring has room.
     - high
     - The assembler's record buffer holds every member and closing record
       of both tic slots in a RAM, and a tic keeps its slot until the
       writer has taken its closing record.
     - ``top_meas_write_hold``, ``top_meas_hold_period`` (both builds),
       ``top_meas_queue_full``
   * - DR-34
     - Several channels dump while the dump ring's write channel stalls for
       about 64 cycles. The loop engine's record FIFO of four records drops
       records although the ring has room.
     - high
     - The record FIFO holds 128 records in the large build and 32 in the
       small one, in a RAM, which covers every channel dumping in one block
       under a 1 us hold.
     - ``top_dump_burst`` and ``top_dump_burst_large``
   * - DR-35
     - A BOC(1,1) signal at about 54 dB-Hz saturates the search. The best
       cells clip, the side-peak test fails on the main peak, and the best
       code phase can land on a side lobe.
     - high
     - A block exponent scales the inverse transform, every cell is
       accumulated on one 45-bit scale, the record carries a power shift,
       and the noise floor leaves out each peak's band.
     - ``acq_strong``, ``acq_strong_large``, ``top_acq_strong_*``,
       ``acq_band``
   * - DR-36
     - The next tic's tokens arrive back to back while a complete tic waits
       to close. Tokens go ahead of the closing record, so more than about
       61 of them hold it past the specification's 64 cycles, which the
       large build's 96 channels allow.
     - low
     - A tic closes as soon as it is complete and the oldest open one,
       whatever tokens arrive in that cycle. Its closing record is built
       from the slot and waits only for the member records that entered the
       buffer before it, so tokens neither wait nor hold it back.
     - ``meas_close_burst`` (96 tokens back to back behind a complete tic,
       fails on the old design), ``make formal`` task ``grd_meas_time``
       (``a_close_in_time`` with a 16-cycle bound at three
       channels, to 36 steps by BMC, and in full by PDR outside CI)
   * - DR-37
     - A bump-jumping BOCs(1,1) channel with its ambiguity confirmed gets a
       RATE with a code step of one chip back, into the false-lock region.
       The dump whose integration spans the step keeps the ambiguity-valid
       flag with the combined range about two sub-chips off, because only a
       jump, correction, re-jump or suspect channel cleared it.
     - high
     - The engine marks the first dump closed after a RATE target with a
       code or subcarrier step enable (``HOST_STEP``, carried in the channel
       context between passes), and the lock supervisor clears ``AV`` and
       ``AC`` on it as on a jump.
     - ``top_track_bj_code_step`` (fails on the old design),
       ``lock_random`` (random host-step dumps against the model),
       ``engine_steps`` and ``engine_random`` (compare the flag with the
       model)
   * - DR-38
     - Synthesis of the large top misses 2.5 ns by 28.1 ps at three CORDIC
       endpoints. The sign of each stage's y register, at the end of a carry
       chain, drives all 56 selects in front of the next stage's adders.
     - medium
     - Each stage keeps its rotation direction in two registers of its own,
       one for the x and one for the y selects, set from the sign bits of
       the candidate sums. Their reset values differ so that synthesis keeps
       both.
     - ``make synth`` of both tops, the loop engine's unit tests (bit-exact
       to the model) and the assertion ``a_direction`` in
       ``grd_loop_cordic``
   * - DR-39
     - ``grd_meas_merge`` at the large build's size leaves router DRC
       violations on M4 at the pin edges of the four 128 x 64 register files
       that hold the measurement loop fields (9 at 25% utilization, 260 at
       30%), so the unit has no timing or equivalence result.
     - low
     - Each bank of loop fields is split by channel into groups of 32 held
       in flops, and the group is selected after the read, with the lookup's
       latency unchanged. The unit is placed at the default utilization.
     - ``make pnr UNIT=grd_meas_merge SIZE=large`` and ``SIZE=small``,
       ``top_meas_large``, ``props_top_meas_large`` and the merge's proofs in
       ``make formal``
   * - DR-40
     - A BOC(1,1) acquisition at two decimated samples a chip gives the main
       lag and the side lags about equal power, so the best peak can fall on
       a side lobe and the hand-off starts the channel one sub-chip off. The
       specification's sampling rule was not enforced.
     - high
     - A request with ``BOC_RATIO`` above 0 and fewer than two samples a
       sub-chip is refused with status ``BOC``. A ``GO`` answers SLVERR, and
       a reacquisition entry gets a record with that status and is counted.
     - ``acq_boc_rule``, ``acq_boc_rule_large``, ``top_acq_boc_rule``,
       ``top_acq_boc_rule_large`` (the last two fail on the old design),
       ``top_acq_reacq_rejump``
   * - DR-41
     - A refused reacquisition entry starts the acquisition's finish in the
       cycle of its request, before the cache-hit register takes that
       request, so its record carries the cache-hit flag of the last search.
       A BOC entry refused after a search that hit the cache gets a record
       with ``CACHE_HIT`` set, and under Verilator's random start state
       ``top_acq_reacq_rejump`` got one on its first refusal.
     - low
     - The finish takes the cache-hit flag as clear for a request that starts
       it from the idle state.
     - ``acq_boc_rule`` (a cache hit now comes before the refused entry, and
       the test fails on the old design), ``top_acq_reacq_rejump``
   * - DR-42
     - Port 1's sample clock runs 6% fast against port 0's. Its write index
       moves ahead of ``T``, passes wait for ``T``'s block, and once the lead
       is about 720 samples every START on port 1 overruns at its first pass,
       until the port is reset. A port 6% slow holds every pass over a tic's
       block until port 0's buffer wraps, and port 0's channels overrun. A
       burst of fast edges leaves its port ahead by the surplus for good.
     - high
     - Every sample clock must come from one frequency reference, and a port
       whose index departs from ``T`` by more than one block is taken down
       with ``DRIFT`` and comes up re-aligned.
     - ``top_port_drift_fast``, ``top_meas_drift_slow``,
       ``top_port_drift_burst`` and their large-build runs (each fails on
       the old design)
   * - DR-43
     - A START waits across a down and up of its port, which comes up with
       its index past the START's target but inside the target's four
       blocks. The pass reads the buffer places of indexes the port never
       wrote, the samples of 1,024 indexes earlier, with no overrun.
     - high
     - Each port keeps the index at which it came up, and a START whose
       target lies below it overruns. A START is decided only once its port
       has been up for three cycles, which also closes a window in which a
       port down met the decision of a START pass and was not taken as a
       stop.
     - ``top_port_drift_gap``, ``top_port_drift_gap_large`` (fail on the
       old design)
   * - DR-44
     - A port ahead of ``T`` is re-aligned back by the drift check while a
       pass on it has stalled in mid-block. The pass's remaining reads are
       checked against the lower new write index, so a word that the old
       index had already overwritten is read with no overrun.
     - medium
     - A read is stale against the highest block the port's write index has
       reached, which holds across a backward re-alignment.
     - ``sbuf_stale`` (unit, fails on the design before the fix)
   * - DR-45
     - A bump-jumping BOCs(1,1) channel under a second path of -0.5 at 0.75
       chip, started 0.55 to 0.85 chip late, settles about 0.69 chip off.
       The prompt is the largest tap there and the very early tap, nearer
       the true peak, is smaller and of opposite sign, so the dumps win and
       the ambiguity-valid flag is set on a wrong sub-chip.
     - high
     - The monitor measures its taps in phase with the prompt, takes the
       very early and very late taps into its sides in bump-jumping, and
       compares the two sides' sums (``FL_SKEW``). The false-lock trials
       run the reference's bump-jumping multipath cases.
     - ``top_track_bj_antiphase``, ``top_track_bj_antiphase_code`` and
       their large-build runs, ``lock_skew``, ``false_lock`` (flag checked on
       every dump)
   * - DR-46
     - Port 0, the reference, comes up with the first sample after its reset
       is released, and its reset is asserted again right after the next
       edge. The port down reaches the buffer one cycle after the ingest
       decides it, the come-up sample ten cycles after the head takes it, so
       the sample is written after the down and brings the port up again.
       The ingest holds the port down, so neither the watchdog nor the drift
       check can take it down: ``PORT_STATUS.UP`` reads 1 in reset, a START
       on the port is accepted, ``T`` stops, and port 1 goes down with
       ``DRIFT`` over and over until the reset ends.
     - high
     - Each port keeps a line of marks for its re-aligned samples on their
       way to the buffer, and a port down clears the marks of the samples it
       overtakes. Only a marked sample brings the port up. An overtaken one
       is still written at ``T`` and leaves the port down.
     - ``top_port_lost_reset``, ``top_port_relost`` and their large-build
       runs, ``port_flap`` (unit), the assertions ``a_buffer_down`` and
       ``a_buffer_up`` in ``grd_ingest``, and the proof of the buffer's up
       state (all fail on the old design)
   * - DR-47
     - Port 1's clock stops until the watchdog takes the port down, and its
       reset is asserted within a core cycle after the restarted clock's
       first edge. The head takes that sample as the come-up in the first
       cycle in which the reset is seen, the reset keeps the ingest down, and
       no port down is raised. The buffer has the port up for the whole
       reset, its index frozen while ``T`` runs, and at the release the port
       jumps forward with no port down, so a START taken in reset reads
       places that were never written.
     - high
     - The head discards every entry that it sees while its port's reset is
       seen, because each was captured before the reset. No come-up leaves
       the head for a port that is lost or in reset.
     - ``top_port_reedge_restart`` and its large-build run,
       ``port_reedge_up`` (unit), the assertions ``a_come_up_in_reset`` and
       ``a_come_up_clear``, and the proof of the buffer's up state, which
       found the case after a core reset (fail on the old design)
   * - DR-48
     - A port's reset is released for a single edge and asserted again. The
       restart mark of that edge waits at the FIFO head through the second
       reset and is written as the come-up sample at its release, ahead of
       the first new capture, and the new restart mark then restarts the
       port with a port down and 65,535 drops counted.
     - medium
     - As DR-47, the entry at the head is discarded while the reset is seen,
       mark or not, in the array head too. The first capture after a release
       crosses the FIFO's three-stage pointer synchronizer and the release
       the two-stage reset synchronizer, so it reaches the head after the
       reset is no longer seen.
     - ``top_port_reedge_one_edge`` and its large-build run,
       ``port_reedge_one_edge``, ``array_reset`` (units), the assertion
       ``a_release_seen_first`` (fail on the old design)
   * - DR-49
     - The core reset and every sample reset are asserted together in
       mid-traffic, and port 0's reset is seen at a single sample edge. The
       write side's check ``a_run_counts`` counts that edge as a dropped
       sample and fires, though an edge in reset offers no sample and the
       specification has the write side count nothing in a core reset.
     - low
     - The check counts a drop only for a sample that is offered. The
       design was right.
     - ``port_reedge_core_reset`` (unit, fails on the old check)

Spatial nulling
---------------

The array mode was reviewed the same way before its RTL was written, by
working cases of the plan through the pairing, the time base and the
adaptation. The rows from SN-6 on come from a review of the RTL against the
specification, and SN-10, SN-11 and SN-13 from the tests written for it. Each row has
a test at the top in both builds unless it says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - SN-1
     - In the large build, element 2's sample domain is reset alone while the
       others have counted 5,000,005 edges. Pairing by tag then joins element
       2's sample t + 69 to the others' sample t for good with no error, so
       beam 2 sits 2.1 us off the other beams and element 2 spoils the null.
       An offset beyond the FIFOs' skew takes the array down and up without
       end.
     - high
     - The core tracks whether every element's count started on one edge. A
       reset of one element alone marks the array unpaired, which keeps it
       down with status and interrupt until every element has been in reset
       together, and enabling array mode while unpaired is refused.
     - ``top_array_unpaired``, ``top_array_unpaired_large``,
       ``top_array_review_sn1``, ``top_array_review_sn1_large``,
       ``top_array_review_sn1_e1_large``, ``top_array_review_sn1_e2_large``
       (element reset alone under traffic, then every element together)
   * - SN-2
     - With element 3 in reset for 2 ms no round forms and every array port
       is down, so the time base has no live port to follow and stops for
       65,472 samples. Tic and PPS stop, and every later PPS is 2 ms late.
       Each enable, disable or pairing error loses samples the same way.
     - high
     - While the array is down the head drains every element, and the time
       base counts the reference element's entries and drops, failing over
       to an element whose domain is not in reset. The array resumes from
       that count.
     - ``top_array_tic_reset``, ``top_array_tic_reset_large``,
       ``top_array_review_sn1_ref`` (the reference element reset, so the
       count fails over), ``top_array_review_pairing``,
       ``top_array_review_pairing_tic``, ``top_array_more_enable_tic``
       (enable and disable) and their large versions
   * - SN-3
     - A fixed beam's four complex weights take about 100 cycles of AXI4-Lite
       writes. For several rounds the beam runs on a torn vector that leaks
       the jammer, each write steps every satellite's phase in mid-integration
       with no flag, and the round where a write lands depends on bus timing,
       so no model can follow an adaptive beam after a write.
     - high
     - Each beam has a shadow of its weights, mode, step and fixed gain that
       the host writes and arms. It applies in one step at the first round at
       or after the next tic index, a dump whose integration spans the commit
       carries ``BEAM_COMMIT``, and the live weights are captured at each tic.
     - ``top_array_review_commit``, ``top_array_review_commit_large``
       (commits on a fixed and an adaptive beam with channels tracking, the
       flags against the commit rounds), ``top_array_review_commit_down``,
       ``top_array_beams``, ``top_array_review_regs`` (a write without
       arming changes nothing)
   * - SN-4
     - On array up each port realigns to the time base within one sample, so
       beam 0 can take index n and beam 1 index n + 1 for samples of one
       instant. Snapshots of channels on the two beams at one tic are then
       30.5 ns (about 9 m) apart, which software cannot see.
     - medium
     - The array is aligned as one port. Every beam of a round carries one
       index and the time base counts rounds.
     - ``top_array_review_snapshot``, ``top_array_review_snapshot_large``,
       ``top_array_ident``, the proof ``grd_array_pair`` in ``make formal``
       (one tag and one index in every slot of a round, small build) and its
       assertion in simulation
   * - SN-5
     - Delayed LMS with D = 2 is stable only while the effective step stays
       under about 0.62. With the power average at the thermal level and a
       step of 2^-4, a CW jammer of 300 per element squared gives 0.88, the
       weight error grows 11% a round for the 52 rounds that the average
       needs to catch up, and the weights saturate. Pulses under the
       blanking threshold do the same.
     - medium
     - The power estimate is the larger of the leaky average and the current
       round's power, as a power of two, and the specification states the
       largest stable step for the update's delay.
     - ``top_array_step``, ``top_array_step_large``,
       ``top_array_review_sn5``, ``top_array_review_sn5_large`` (a full-scale
       jammer and a pulsed interferer at the largest allowed step, no weight
       saturation, bit-exact to the model)
   * - SN-6
     - The combiner increments ``SNAP_SEQ`` in the cycle after the snapshot
       round is taken, but writes ``SNAP_POWER`` six cycles and the last
       beam's ``SNAP_W`` up to four cycles later. A host that polls
       ``SNAP_SEQ``, then reads ``SNAP_POWER`` and ``SNAP_SEQ`` again, sees
       equal sequence numbers around the previous snapshot's power.
     - medium
     - The index, weights and gains are staged as they arrive and published
       with the power, so every snapshot register and ``SNAP_SEQ`` change in
       one cycle.
     - ``array_unit_snap_seq``, ``array_unit_snap_seq_small`` (unit, reads
       ``SNAP_SEQ`` every cycle and the snapshot straight after it moves)
   * - SN-7
     - With rounds ``c - 1`` and ``c`` one frame apart, the update of round
       ``c - 3`` is in its last stage in the cycle in which a commit without
       ``KEEP`` replaces beam ``j``'s weights at round ``c``. Its clamp was
       masked, so ``WEIGHT_SAT`` and ``IRQ_ARRAY_LIMIT`` were lost, while a
       gap of a cycle between the rounds set them.
     - low
     - A clamp of the landing update sets the flags whether or not the same
       cycle replaces the weights.
     - ``array_unit_sat_commit``, ``array_unit_sat_commit_small`` (unit, the
       clamp with the rounds one frame apart and with a gap)
   * - SN-8
     - At a sample rate near one round per frame, a pairing error four cycles
       after the first round of an up period takes the array down, and
       aligning brings it up again 16 cycles later. The first round's mark,
       still on its way to the buffer, ends the next period's hold about 23
       cycles early. ``T`` steps back to a write index two below the new
       first round's, and the array is up with its beams written while no
       port is up.
     - medium
     - A down clears the first-round marks in flight. The time base asserts
       that ``T`` never steps back.
     - ``top_array_fix_stale_first`` (two seeds),
       ``top_array_fix_stale_first_large`` (every element at 95 MHz, tags
       forced one behind on two entries two apart, four times)
   * - SN-9
     - The tic advance adds the carry into the upper half of ``TIC_NEXT``
       one cycle after the lower half. An arm accepted in the cycle after a
       tic whose advance wraps the lower half takes a target 2^32 samples in
       the past, and the beam commits at the next round instead of at the
       tic.
     - low
     - The upper half's increment is held in a register and taken in the
       same cycle as the lower half, so ``TIC_NEXT`` changes in one step.
     - ``array_unit_tic_carry`` (unit, the time base and the array registers,
       an arm in each of the four cycles after such a tic)
   * - SN-10
     - The head's copy of the count for the time base moves only while the
       array is not up. In the first cycle of the down state it still holds
       an older value, the count of an earlier period (0 after reset) at the
       end of enabling, or the first round's index of the up period that has
       just ended, and ``T`` takes that value for one cycle. A PPS
       can drop for a cycle and ``TB_NOW`` is not monotonic.
     - low
     - The copy is loaded with ``T`` at the end of enabling and follows the
       count except while the time base holds the first round's index.
     - ``top_array_fix_stale_first``, ``top_array_fix_stale_first_large``
       (``T`` checked every cycle), and the time base's assertion in every
       test
   * - SN-11
     - A commit made while ``EN`` is clear sets the beam's hold-off of two
       rounds between rounds, and the next round counts it down before its
       own issue. The update of the last round before the commit then lands
       at the second round after it, although the commit discards every
       update that has not landed.
     - low
     - The hold-off counts the beam's own issues, so a commit between rounds
       and a commit at a round both discard the updates of the two rounds
       before them.
     - ``array_unit_commit_off``, ``array_unit_commit_off_small`` (unit,
       adaptive rounds, a commit with ``KEEP`` while ``EN`` is clear, more
       rounds against the model)
   * - SN-12
     - At the decision at which ``EN`` is first seen cleared, a restart mark
       counts as a pairing error and sets ``PAIR_ERROR``, while a tag
       mismatch there does not. Neither raises ``IRQ_ARRAY_DOWN``, because
       the array goes to disabling.
     - low
     - A restart mark is a pairing error only while ``EN`` is seen set, so
       that decision counts nothing on either path.
     - ``top_array_fix_restart_disable`` (small build only, a restart mark
       forced onto that decision)
   * - SN-13
     - ``EN`` cleared within 16 core cycles of being set takes the head from
       enabling straight to disabling, where the time base follows the
       array count. The count is loaded with ``T`` only at the end of
       enabling, so it still holds its value from reset or from the last
       array period, and ``T`` steps back (from 504 to 2 on seed 1).
     - medium
     - The count and its copy for the time base are loaded with ``T`` on
       either way out of enabling.
     - ``top_array_enable_abort`` (small build only, fails on the old design)
   * - SN-14
     - ``EN`` cleared 6 to 9 cycles after an array enable's write leaves
       enabling at the next frame end, before the last samples of array-off
       mode are written. The count is loaded with ``T``, a late sample moves
       ``T`` on by one, and ``T`` then takes the count and steps back.
     - medium
     - Enabling ends only after its 16-cycle guard on both ways out, and an
       elaboration check keeps the guard above the array-off latency to
       ``T``.
     - ``top_array_enable_clear``, ``top_array_enable_clear_large`` (fail on
       the old design), the array head's proof of the first count
