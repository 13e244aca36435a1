Verification plan
=================

The tests check the block against one transaction-level reference model,
written in SystemVerilog classes from the interface specification. The model
predicts every dump record, pass result, loop update and register response bit
for bit, and every test compares the design's outputs with it. Double-precision
Double-precision NumPy models give the bounds for the accuracy targets. Expected values never
come from the design.

Tests run on fixed seeds with assertions on, under the simulator and under
Verilator, which also starts every run from a random register state.
``make test`` runs them on the simulator and ``make test-verilator`` on
Verilator. ``make coverage`` runs the Verilator tests with coverage on and
checks the figures (see Coverage). ``make ci`` runs ``make lint``,
``make test``, ``make coverage``, ``make elab``, ``make formal`` and
``make mutants``. Each test is one line of a ``tests.list``
file under ``dv/`` and prints ``TEST PASSED`` or fails, and a cycle watchdog
fails a test that hangs.

A test that is known to miss a target ends, when every other check has
passed, with ``TEST MISSED`` and a word that names the miss (for example
``TEST MISSED spread``), and the runner gives the run the verdict
``MISSED spread``. ``dv/known_failing.list`` gives each such test with the
words it may end on and the reason. The runner labels a run ``KNOWN-FAIL``
only when its verdict is ``MISSED`` with one of its test's words. Any other
failure of a listed test, such as a model mismatch, an assertion, the
watchdog, a time-out, a build failure or a bound that could not run, is
unexpected and fails ``make test`` as in any other test.

Invariants
----------

Every test checks these three rules, in the scoreboard and as concurrent
assertions where the RTL can state them:

1. Every sample of a port is consumed exactly once per running channel, and in
   order, across passes, context switches, commands and commits.
2. Every reported NCO phase (carrier, code and subcarrier) equals its start
   value plus the sum of its rate increments and phase steps.
3. All snapshots of one tic share one sample index.

Testbenches
-----------

Only the hardest units and the shared building blocks get a testbench of their
own. Everything else is tested at the top level, ``grd_gnss_small`` and, for
throughput, ``grd_gnss_large``.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Device under test
     - Tests
     - Checks
   * - Engine (``dv/engine``)
     - ``grd_engine``
     - ``engine_*`` (23 cases)
     - Passes from the model with epochs at every vector position, steps
       around epochs at offsets 240 to 255, RATE at the first sample and on
       the epoch's vector, Doppler through zero, saturation and the shift,
       sine and cosine BOC, overlays, code lengths 1,023 to 16,384, commits
       (aligned, mode switches, stale updates), overruns, the code-rate stop,
       resets, random contexts, adaptive spacing and a held dump output with
       ``ENGINE_STALLS`` checked cycle by cycle. Every dump and written-back
       context is compared bit for bit, and ``model_check.py`` recomputes
       dumps in NumPy. In ``engine_handover`` channels enter the double
       estimator at START and by commit from both slaved modes, with
       subcarrier command rates that follow no rule, code loop terms in
       every control mode and a RATE before the switch, after it in its pass
       or in a later pass. Every double-estimator dump must then have its
       subcarrier at exactly the ratio times the epoch-extended code phase.
   * - DMA (``dv/unit/dma``)
     - ``grd_dma``
     - ``dma``, ``dma_size_limit``
     - Random completed dump records, every burst and 16-beat record field by
       field, ``WPTR`` only on OKAY, full ring, drops counted before the
       writer, error responses, ``CLEAR`` and a reset in mid-traffic.
   * - Command ring reader (``dv/unit/cmd_reader``)
     - ``grd_cmd_reader``
     - ``cmd_reader``
     - Laps of the ring in ring order, ``ENABLE`` cleared with bursts in
       flight and resumed, an error response, ``CLEAR`` with verdicts owed,
       random read and check latencies. ``IDLE`` is checked every cycle
       against the bus and the checks, and nothing may move after it while
       the ring is disabled.
   * - Asynchronous FIFO
     - ``grd_async_fifo``
     - ``async_fifo``
     - Order, nothing lost or duplicated on unrelated clocks, a reset of
       either side in mid-traffic and the flush that follows.
   * - FIFO and RAM wrappers
     - ``grd_fifo``, ``grd_ram_1rw``, ``grd_ram_1r1w``
     - ``fifo``, ``ram``
     - Random traffic against a plain model, for flop and macro tilings.
   * - Port up and down (``dv/unit/port_flap``, ``dv/unit/port_reedge``)
     - ``grd_frontend``
     - ``port_flap``, ``port_reedge_up``, ``port_reedge_one_edge``,
       ``port_reedge_core_reset``, ``port_reedge_full`` and their ``_large``
       runs
     - Ports lost by a reset or a stopped clock on the sample that brought
       them up or on the next one, at swept sample-clock phases. A port in
       reset must read down and ``T`` must follow the lowest port that is
       up. A reset asserted within a core cycle of a restarted clock's first
       edge, a reset released for a single edge, and the core and sample
       resets together in mid-traffic must each leave the first capture
       after the release as the port's first written sample, with no extra
       port down and no drops. The same holds for a full FIFO holding a
       restart mark from an earlier release, with the last reset seen for
       the specification's 65 cycles at each of the four slot alignments.
   * - Array head under element resets (``dv/unit/array_reset``)
     - ``grd_array_pair``
     - ``array_reset``, ``array_reset_large``
     - Random FIFO heads and reset stretches. No entry seen while an
       element's reset is seen may make the element live.
   * - Loop engine (``dv/loop``)
     - ``grd_loop``
     - ``loop_*`` (random, directed, FLL, rate, backpressure, reset, lock,
       registers, small build)
     - Every update, record, record drop and reacquisition request against
       the model, round robin, one dump every 16 cycles, the 200-cycle update
       bound, and a record FIFO of 128 (large) or 32 (small) records that
       fills and then drops while the record path is held. ``model_check.py``
       recomputes the model's results in Python.
   * - Lock supervisor (``dv/loop``)
     - ``grd_loop``
     - ``lock_*`` (C/N0, phase, bit sync, symbol sync, symbol sync in
       noise, false lock, bump-jumping, loss, ambiguity, random)
     - Loop word 0, beat 15, the update's stop and re-jump, ``LOCK_STATUS``
       and ``LOCK_SYNC`` after every dump, and the reacquisition request's
       channel, port, code slot, ``LEN`` and BOC fields against the stopping
       dump, all against the lock model, with case checks against the
       stimulus. ``lock_bump`` runs the side taps in bump-jumping mode: each
       forced re-jump steps the code by the side tap's offset alone and
       clears the jump counters, failed re-jumps stop the channel, and
       without side taps the flag is never set. ``lock_skew`` runs the
       comparison of the two sides in bump-jumping: alike sides confirm, a
       side whose sum leads by more than ``FL_SKEW`` with every tap under
       ``FL_RATIO``, or with one tap of opposite sign above it, forces a
       re-jump to that side, and without ``FL_SKEW`` the same taps win. ``lock_symsync`` runs the
       overlay search on generated pilot codes of 20 to 40 chips and a
       10-chip code with data, with sign errors, lost phase lock, ``FIRST``
       and stale versions in mid-search, and checks every slip and the symbol
       start found against the stimulus's true alignment.
       ``lock_symsync_noise`` searches overlays of 25 and 100 at 35 dB-Hz
       (see Symbol synchronization in noise below).
       ``lock_random`` marks 3% of the dumps after the first with
       ``HOST_STEP`` and must meet at least one on a channel whose ambiguity
       is confirmed.
   * - Correlation-level plant (``dv/loop/plant``)
     - ``grd_loop`` in closed loop
     - ``loop_accuracy``, ``false_lock``, ``false_lock_four_point``
     - The loop accuracy and false-lock targets, with every update checked
       against the model, and the ambiguity-valid flag of every dump of all
       three against the plant's true delay. ``false_lock_four_point`` runs
       the double-estimator trials with ``FOUR_POINT`` discriminators.
   * - Acquisition (``dv/acq``)
     - ``grd_acq`` and its FFT
     - ``acq_*``
     - The FFT bit-exact to the model and within the stated bound of
       ``numpy.fft``, searches of C/A-like and E1-like codes at even, odd
       and fractional bins in both builds, a best peak on the last lag of its
       window that leaves room for the side lag, noise only, requests and
       their checks, reacquisition, abort, port down, the cache and reset.
       ``acq_strong`` and ``acq_strong_large`` search BPSK and BOC(1,1)
       memory codes at 45, 55 and 60 dB-Hz with the reset scaling: the best
       peak on the signal, the side-peak test passing on the BOC main peak,
       the hand-off START and the search time, with no clipping in the
       model's data transforms, coherent sums or inverse transforms.
       ``acq_band`` puts two peaks in one row, so that their noise-floor
       bands overlap. ``acq_boc_rule`` and ``acq_boc_rule_large`` refuse BOC
       requests below two samples a sub-chip, by ``GO`` and by a
       reacquisition entry, with status ``BOC`` ahead of ``LONG`` and behind
       ``PARAM``, and search an allowed request right after each refusal.
       FLUSH writes swept across a refused entry's checks must each be
       counted with it in ``ACQ_REFUSED``, also in the cycle of its verdict.

.. list-table::
   :header-rows: 1

   * - Top-level test
     - Checks
   * - ``top_smp_basic``, ``top_smp_dc``
     - Generated samples through DC removal, blanking, requantization with
       both clamps and histograms, against the front-end model, and through a
       channel's dumps.
   * - ``top_smp_overflow``
     - FIFO overflow from a 250 MHz sample clock on the reference port, its
       index kept exact by erased samples, drop counters and the time mark
       after a burst. The other ports fall more than a block behind ``T``
       and must go down with ``DRIFT`` and come back within a block of it.
   * - ``top_timebase``
     - Tic at its period limits, PPS timing, width and re-arming, time mark
       to the sample on either reference port.
   * - ``top_port_reset``, ``top_core_reset`` and their ``_large`` runs
     - Each port's reset alone in mid-traffic (port 0 included), a stopped
       sample clock, the core reset, failover, re-alignment, and an access in
       the first cycle after each reset (see Resets below).
   * - ``top_port_drift_fast``, ``top_port_drift_burst``,
       ``top_port_drift_gap`` and their ``_large`` runs
     - The drift check and the come-up index, against port models fed with
       every port's edges in time order. ``fast`` runs port 1 6% fast with
       two channels on it and two on port 0. Port 1 must go down with
       ``DRIFT`` each time it leads ``T`` by more than 256 samples, its
       channels must stop with ``PORT`` and never overrun, and a channel
       started after one return runs until the next down. ``burst`` runs
       port 1 at 178 to 244 MHz for 800 to 970 edges. Real samples and drops
       must add up to the edges, the port must come back within a block of
       ``T`` with ``DRIFT``, and a channel started afterwards must run
       without overrun. ``gap`` holds port 1's sample reset from just after
       a START about 600 samples ahead until ``T`` is 900 to 1,000 samples
       past it, so the port comes up above the target. That START must
       overrun with no dump, and a second START above the come-up index
       must run with every dump as the model's.
   * - ``top_port_lost_reset``, ``top_port_relost``,
       ``top_port_reedge_restart``, ``top_port_reedge_one_edge`` and their
       ``_large`` runs
     - A port lost one edge after the sample that brought it up, the
       reference and another port in turn, at swept sample-clock phases.
       ``lost_reset`` brings the port up by a reset's release, ``relost`` by
       a restarted clock, a drift down and a restart mark, and
       ``reedge_restart`` asserts the reset within a core cycle of a
       restarted clock's first edge. Sixty cycles later the port must read
       down, a START on it must be refused with ``LATE``, ``T`` must follow
       the lowest port that is up, the tic and PPS must fire, and no other
       port may go down. ``reedge_one_edge`` releases a reset for a single
       edge. At the final release the first capture must be the first
       sample written, by the histogram, with no later port down or drops.
   * - ``top_port_full_reset`` and its ``_large`` run
     - Port 1 at 239 MHz for 79 edges fills its FIFO, then a sample reset of
       one edge and, two edges later, one held for 8 to 12 edges at the
       nominal rate, at swept phases against the slot frame. The first
       capture after the last release must be the first sample written (by
       the histogram), ``DOWN_COUNT`` must rise by one (two if a sample
       between the resets was written), ``DROP_COUNT`` must rise by less
       than 65,535 and by no more than the captures not written, and the
       port must end up, aligned with port 0.
   * - ``top_cmd_check``
     - Every reject reason on the register path, SLVERR, counters, the
       two-entry queue, and the access after a rejection.
   * - ``top_e2e``, ``top_e2e_single``
     - All 24 channels on both ports started by START at target indexes,
       RATE steps and a mode commit mid-track in both directions, every dump
       record in the ring checked against the model. ``top_e2e_single`` runs
       one channel alone and holds the loop engine's dump input (a force on
       its handshake) until the engine's dump FIFO fills and the channel falls
       two blocks behind, so that it is picked for several passes back to
       back.
   * - ``top_e2e_reset``, ``top_e2e_reset_large``, ``top_dma_ring``
     - Each clock domain reset under traffic (in the large build with eight
       channels on each of the four ports), ring full, threshold and error
       responses.
   * - ``top_dump_burst``, ``top_dump_burst_large``
     - Every channel on one code length and code rate in vector control, so
       that all epochs fall in the same block every 522 samples. The memory
       holds the write channel for 1 us (400 cycles) from the first record of
       each of six bursts. No dump record may be dropped (``RING_DROPS`` of
       ring 0 stays 0), and every record is checked against the model.
   * - ``top_e2e_backlog``, ``top_e2e_overrun``
     - One channel with a backlog of blocks, and overruns followed by STOP
       and a new START.
   * - ``perf_large``, ``perf_large_10ms``
     - The large build with all 96 channels for 1 ms and 10 ms, no overrun,
       no drop, every channel's dump count as predicted.
   * - ``perf_loop``, ``perf_loop_10ms``
     - The same with the loop engine closing all 96 channels at about the
       minimum integration, the worst wait for a pass against the budget.
   * - ``top_commit_race``, ``top_commit_race_large``
     - Commits frozen by a tic on a block's first sample with the ports about
       one sample apart, and by a tic four samples before the end of a block
       whose port leads the time base by 4.05 to 4.85 samples, so that the
       block is complete less than one sample before the tic fires. Both fail
       on the pass limit from before its fix (``make mutants
       MUTANTS=dv/mutants/fixes.tsv``, see DR-30 in the design review).
   * - ``top_large_range``
     - Register accesses of channels 96 to 127 in the large build answer
       SLVERR and change nothing.
   * - ``top_engine_stalls``
     - The AXI write channel held off: records dropped and counted, no
       overrun, and ``ENGINE_STALLS`` as specified.
   * - ``top_notch_*``
     - One and two CW tones, a sweeping tone, a tone beside a clean port,
       correlator SNR with the notch on and off, and the clears, bit-exact to
       the front-end model and bounded by a double-precision NumPy notch.
   * - ``top_loop_*``
     - Satellites pulled in from START through FLL to PLL, Doppler through
       zero with the loops closed, switches between the double estimator and
       bump-jumping, commands on a closed-loop channel's epoch, records
       against the models.
   * - ``top_lock_*``
     - A data transition inside coherent integration with bit sync and an
       aligned 20-epoch commit, a loss of lock with the LOCK stop and
       ``IRQ_REACQ``, and the ambiguity flag through a forced false lock. In
       ``top_lock_symsync``, ``top_lock_symsync_data`` and
       ``top_lock_symsync_long`` a satellite with an overlay code of 20, 10 or
       40 is started at a wrong ``OVL_OFFSET``, the search slips it into
       place, and the host reads ``BR`` from ``LOCK_SYNC`` (32 or more for the
       40-chip overlay) and commits a long integration aligned to it, whose
       dumps must close on symbol edges with the generator's data signs. In ``top_lock_reacq`` a BOCs(1,1) channel loses lock after
       its satellite jumps, and with ``REACQ_EN`` set its request starts a
       search at once. The search must use the stopping dump's port, code
       slot, ``LEN`` and BOC fields (the registers and the channel's shadow
       hold other values meanwhile) with ``START`` at the write index plus 16,
       and its hand-off START must bring the channel back into lock.
   * - ``top_track_*``
     - In ``top_track_bj_false_lock`` a BOCs(1,1) channel in bump-jumping
       mode starts about a chip late under a second path of half the
       amplitude 0.6 chip behind and settles on a false lock 1.1 chip off,
       where neither bump-jumping tap beats the prompt. The side taps must
       detect it and force a re-jump, the ambiguity must be confirmed on the
       right peak, and on no record of the device or the model may the flag
       be set with the combined range half a sub-chip or more off the
       generator's direct path. In ``top_track_bj_code_step`` the same
       channel starts on the direct path, and once the ambiguity is
       confirmed a RATE with a code step of one chip back puts the replica
       about a chip late, in the false-lock region of the delayed path. The
       monitor must detect the false lock and re-jump, the ambiguity must be
       confirmed again on the right peak, and the flag is checked on every
       record of the device and the model as above.
       ``top_track_bj_antiphase`` runs the case of one static second path of
       -0.5 at 0.75 chip ("Advanced Receiver Design for Modernised GNSS
       Signals", section 5.5.2, Figure 49) on one port: BOCs(1,1) with a
       256-chip code at 0.23 chip a sample, a direct path of 2 levels and
       noise of 1.5 levels rms per component. Six bump-jumping channels
       start 0.55 to 0.85 chip late with the true rates, with the taps of
       the bump-jumping trials, ``FL_RATIO`` 48, ``FL_SKEW`` 48, ``FL_THR``
       16, ``CONFIRM`` 5, ``RJ_LIMIT`` 8, ``BJ_THR`` 11, ``CL_ON`` 30 and
       ``CL_OFF`` 25. Some of them reach a lock about 0.7 chip off, where
       the second path fills the direct path's side lobe and the prompt is
       the largest tap. The flag is checked on every record of the device
       and the model against the generator's direct path.
       ``top_track_bj_antiphase_recommended`` runs the same case with the
       specification's bump-jumping settings for BOCs(1,1) (``FL_RATIO``
       56, ``CL_ON`` 34, ``CL_OFF`` 32 and ``CN0_LOG2`` 4), where a side
       tap hits less often and the comparison of the sides does more of the
       work. The signal is far stronger than 40 dB-Hz, so code lock holds
       throughout and keeps no dump from winning there.
       ``top_track_bj_antiphase_code`` repeats it with taps 1 to 4
       offset in code only, ``FL_RATIO`` 16, ``FL_THR`` 4, ``CONFIRM`` 2 and
       ``BJ_THR`` 3, where the monitor hits on nearly every dump and the
       channels stop after ``RJ_LIMIT`` re-jumps. The first and the last run
       in both builds. ``top_track_switch`` and
       ``top_track_switch_blended`` switch a channel from bump-jumping to the
       double estimator and back by commits in mid-track, in scalar and in
       blended control (RATE commands every 4,000 samples), with a
       subcarrier command rate of zero. From ten records before the first
       switch on, the combined range must stay within 0.1 sub-chip of the
       signal and move less than 0.04 sub-chip from record to record, the
       subcarrier within 0.05 sub-chip of twice the code in the double
       estimator, no DLL-to-SLL correction may fire, and each change of mode
       must clear the ambiguity flag, which is then confirmed again.
   * - ``top_cmd_ring``, ``top_cmd_ring_axi``, ``top_cmd_ring_reset``,
       ``top_cmd_epoch``
     - Ring commands with every reject reason, targets with bit 63 set,
       wrap, AXI read backpressure, latency and errors, a core reset in
       mid-fetch, the first access after reset, and about 1,400 RATE commands
       on or beside epoch vectors.
   * - ``top_cmd_ring_status``
     - ``IDLE`` clear while commands wait for their address or data and set
       once ``RPTR`` reaches ``WPTR``. A ``WPTR`` at the ring size written
       with read data held, and one written while data flows: the ring
       stops with ``ERROR`` and ``WPTR_ERROR`` and ``IRQ_AXI_ERROR``, the
       bursts in flight are discarded, commands that arrived whole are
       checked, ``IDLE`` follows once the reader has settled, and ``RPTR``
       then holds still. ``ENABLE`` set with ``WPTR`` out of range after an
       error response (whose code stays), ``SIZE_LOG2`` lowered under
       ``WPTR``, ``SIZE_LOG2`` of 30 and of 5 taken as 24 and 12, ``WPTR``
       written back while disabled, and the refetch after ``ENABLE``.
   * - ``top_vector_scalar``, ``top_vector_filter``, ``top_vector_blended``
     - Scalar loops run by the host model at 1 kHz through the command ring,
       a small vector filter steering every channel of a port, and blended
       control with a change of mode and the FLL-to-PLL handover.
   * - ``top_acq_*``
     - A search handing off to a channel that pulls in and tracks, a
       reacquisition, a full acquisition ring and one that wraps three times,
       a reacquisition queue filled from losses of lock (requests with
       ``REACQ_EN`` clear left to the host, a fifth request dropped, the
       entries served in order with decoys in the registers), a port reset
       during capture, and the search time of both builds against the
       formula. BPSK and BOC(1,1) satellites at 45, 55 and 60 dB-Hz are
       searched and handed off to channels in both builds
       (``top_acq_strong_*``), and the 55 and 60 dB-Hz channels pull in and
       track. In ``top_acq_reacq_rejump`` a BOCs(1,1) channel stops after
       failed re-jumps and its queued request is refused with status
       ``BOC``, because the registers give two samples a chip: a record,
       ``ACQ_REFUSED`` 1, no search and no START. The host's ``GO`` at four
       samples a chip then hands the channel back. ``top_acq_boc_rule`` and
       ``top_acq_boc_rule_large`` refuse a BOC(1,1) ``GO`` at two samples a
       chip (SLVERR, ``REFUSE``, ``ACQ_REFUSED``, and no record, interrupt,
       search or START) and search the same code at four samples a chip
       right after it. ``top_acq_reacq_reset`` cuts three queued entries with
       a core reset, and ``top_acq_reacq_go`` moves a ``GO`` one cycle at a
       time across the cycle in which an entry is taken.
       ``top_acq_coherent`` runs a C/A-like code with ``COH`` 2 (eight
       segments, four recomputed each group), the same search again from
       the cache, and a 256-chip code with ``COH`` 3 and ``NONCOH`` 2,
       records and ``ACQ_CYCLES`` against the model.
   * - ``top_meas_*``
     - Tic snapshots sharing one index around starts, stops, commits and
       RATE steps at the tic and four samples either side, code-rate stops
       before and after the tic, a port reset and a stopped clock during an
       open tic, two open tics and a third one skipped, measurements off,
       a full ring, a ring that wraps three times, an error response and a
       held bus on ring 1, a core reset with a tic open, and the large build.
       In ``top_meas_queue_full`` the write channel is held while every token
       of a tic arrives, and in ``top_meas_write_hold`` (both builds) it is
       held from just after one tic until after the next, then stalled at
       random, then held across three tics, of which the third finds both
       slots held and must be skipped. Its tics are placed through
       ``TIC_NEXT`` six blocks apart, closer than the specified tic periods,
       to keep the large build's run to about a minute. In
       ``top_meas_hold_period`` (both builds) the tics come from a
       ``TIC_PERIOD`` of 1 ms, the write channel is held from just after one
       tic until three blocks after the next, and the tic after that is
       written under random backpressure. In all of them no measurement
       record may be dropped and every snapshot of every measured tic is
       checked.
       Directed cases pin membership down at the boundary: STOPs written
       just before and after the time base passes the tic, a port going down
       while another holds the tic back, twelve ``PORT`` notes at once with
       an empty ring, and a pass over the tic's block that both overruns and
       stops on the code rate. Every record is compared field
       by field to the measurement model, and each snapshot's phases are
       recomputed from its START, the accepted commands and the loop terms
       of the dump records. ``top_meas_ring_thresh`` fills ring 1 with
       ``RPTR`` held: a ``RING_THRESH`` of 0 never sets ``IRQ_MEAS_RING``, a
       fill one record short leaves it clear, a fill that reaches or passes
       the threshold sets it, and a cleared cause stays clear without an
       advance. In ``top_meas_frozen_write`` a shadow write between the tic
       and the switch sample is answered SLVERR, counted in
       ``FROZEN_WRITES``, sets ``IRQ_FROZEN_WRITE`` and leaves the shadow
       unchanged, and the same write is taken after the switch. In
       ``top_meas_drift_slow`` (both builds) port 1 runs 6% slow and the tic
       comes 24,000 samples after the start. Port 1 must go down on drift
       about every 4,500 samples, port 0's channels must never overrun, and
       the tic has snapshots on both ports, port 1's from a channel started
       again after the last return.
   * - ``top_array_ident`` (both builds)
     - Array mode with identity weights and unit gain writes the same buffer
       samples as array mode off. Channels on every port run first with the
       array off and then with it on, DC removal on and notch 0 of port 0
       on, and every dump of both runs is compared with one port model fed
       with the element samples. Every port reads the same write index.
       At every anchor after array mode changes or the array comes back up,
       the port models take the design's ``DC_EST`` values, because the
       samples drained meanwhile pass no DC stage and the testbench cannot
       place them to the sample; the dumps after the anchor are predicted.
   * - ``top_array_beams`` (both builds)
     - Beam 0 fixed on random weights, the other beams adaptive (one with
       automatic gain) from a commit at a tic, with satellites, a wideband
       and a CW jammer and mismatched elements. Dumps of channels on every
       beam, the weights, gains, ``GAIN_STATUS``, the snapshots of two tics,
       the covariance bank and ``BEAM_COMMIT`` on dumps that span a commit
       are compared with the array model. A write to an armed shadow is
       refused and counted, a new commit of beam 0 lands at the next tic, and
       a shadow written without an arm changes nothing. The power average
       depends on every round since the array came up, whose first round
       the testbench cannot place to the sample, so the model takes it once
       from the design's snapshot at the commit tic. That snapshot's power
       is therefore not checked, and every later value is predicted. The
       same holds in ``top_array_step`` and the ``top_array_null_*`` runs.
   * - ``top_array_enable`` (both builds)
     - Array enable and disable with channels running: every channel stops
       with ``PORT``, every port goes down once and comes back, the time base
       runs on, beams after the enable and element samples after the disable
       are bit-exact in the dumps.
   * - ``top_array_unpaired`` (both builds)
     - Each element's sample reset alone under traffic: the array goes down
       and ``UNPAIRED`` is set at the release, ``IRQ_ARRAY_DOWN``, channels
       stopped, every port down and staying down, ``ARRAY_DOWNS``, and
       ``ARRAY_STATUS`` read in the first access after the release. After
       element 0 the array is disabled and an enable is refused (SLVERR,
       ``REFUSED``, ``ARRAY_REFUSED``, ``IRQ_ARRAY_DOWN``). Every element is
       then reset together, and the array comes back (by itself while
       ``EN`` stays set) with every beam bit-exact to its element.
   * - ``top_array_extra_edge``
     - One extra edge on the last element's sample clock, outside the
       integration rule: no pairing error, no port down, the counts
       unchanged, and that element's beam (identity weights) equal to the
       element one sample earlier against the others.
   * - ``top_array_tic_reset`` (both builds)
     - The last element's reset alone with the tic and PPS due while the
       array is down: both follow element 0's count to within the latency
       of ``top_port_reset``. After every element is reset together, the
       index on return is element 0's count less its restart mark and the
       zero to two entries that its reset discards uncounted.
   * - ``top_array_step`` (both builds)
     - Every beam adaptive at ``STEP`` 1, the largest stable step, with a CW
       jammer switched on at full scale and a pulsed interferer under the
       blanking threshold: no weight saturates, beam 0's power settles, and
       beams, weights, gains and snapshots stay bit-exact to the model.
   * - ``top_array_covariance`` (both builds)
     - Covariance banks of 25-round windows read while windows complete:
       every read with equal ``COV_SEQ`` before and after matches the
       model's bank of that window, and at least ten reads meet a swap.
   * - ``top_array_core_reset``
     - A core reset under traffic in array mode with an access in its first
       cycle: ``ARRAY_CTRL`` and ``ARRAY_STATUS`` at their reset values, the
       array enabled at once afterwards (the elements' counts ran on) and
       every beam bit-exact to its element.
   * - ``top_array_null_*``
     - The nulling targets (see Targets), with the weights, gains and
       snapshots of every tic and the dumps of a channel on beam 0 checked
       against the model.
   * - ``top_array_lock``, ``top_array_lock_raw`` (both builds)
     - A closed-loop channel on beam 0 tracks a 50 dB-Hz satellite with
       1 ms dumps, started on the generator's code phase, Doppler and
       carrier phase. After 12 ms a wideband jammer at J/N 30 dB comes on
       80 degrees away, with the ADCs loaded for it. With beam 0 adaptive
       from identity weights (``STEP`` 4) every record after the jammer
       keeps ``PL`` and ``CL``, the channel keeps running, and the code
       error against the generator stays under 0.1 chip and the carrier
       error within 0.1 cycle of its mean (the beam turns the satellite's
       phase by a constant). With beam 0 fixed at identity weights (the raw
       element) both indicators drop, and the channel stops with ``LOCK``
       and raises the reacquisition request. The profile uses a PLL of
       18 Hz, a C/N0 average of four dumps, ``PL_ON`` 20 and ``PL_OFF`` 40,
       ``CL_ON`` 35 and ``CL_OFF`` 30 dB-Hz, and ``LOSS_LIMIT`` 1. These
       runs check lock behavior, and their dumps are not compared with the
       array model.
   * - ``top_array_more_core_reset`` (both builds)
     - A core reset under traffic in array mode with the array's state away
       from reset: beam 0 fixed on random weights with gain 2, the other
       beams adaptive with automatic gain, covariance windows of 700 rounds
       completed, a second commit of beam 0 armed for the next tic, and
       channels on every beam running with the dump ring writing. The
       testbench first checks that the model's weights, ``COV_SEQ`` and arm
       are away from reset, and checks the registers and dumps against the
       model. The reset is released with a read of ``BEAM_CFG`` of the last
       beam and a write of ``EN`` presented in the first cycle, both taken at
       the first edge. They go to different registers, because the order of
       a read and a write of one register presented together is not defined.
       Every register of the array window then reads its
       reset value, the array comes up at once, and channels on every beam
       across a tic match the model of identity beams with no commit. The
       tic's snapshot holds identity weights and gain 0. Next, one element is
       reset alone with ``EN`` set. The array goes down and ``UNPAIRED`` is
       set, and a write of ``ARRAY_CTRL`` with ``EN`` set (and a new
       ``PWR_SHIFT``) is refused although ``EN`` is already set. A second
       core reset, with ``ARRAY_CTRL`` read and a shadow weight written in
       its first cycle, clears ``UNPAIRED``, ``EN``, the flags and the
       counters. Every element is then reset together, and the array is
       enabled with every beam bit-exact to its element. The power average
       after a core reset is not checked, because the rounds before the
       first anchor are not known to the sample.
   * - ``top_array_enable_abort``
     - ``EN`` set and cleared again within the enabling state: ``T`` never
       steps back, it moves with the reference port's edges to within two
       samples, and every port goes down once, drops nothing and comes back
       up aligned with the others.
   * - ``top_array_enable_clear`` (both builds)
     - 150 trials per seed of ``EN`` set and cleared again, the second
       write's handshake 6 to 10 core cycles after the first's (inside the
       enabling state) in two trials of three and 11 to 20 cycles after it
       in the others, each at a random phase of the samples. ``TB_NOW_LO``
       is read back to back after the clear and never steps back. After each
       trial every port went down once (or twice, when the array came up
       before a clear 16 or more cycles after the set), dropped nothing and is
       up and aligned, ``T`` moved with the reference port's edges to within
       two samples, ``ARRAY_STATUS`` reads off and paired, ``ARRAY_CTRL``,
       ``ARRAY_FLAGS`` and ``ARRAY_REFUSED`` match the model, and
       ``ARRAY_DOWNS``, ``PAIR_ERRORS`` and ``IRQ_ARRAY_DOWN`` stay clear.
   * - ``top_array_fast_off``, ``top_array_fast_array``
     - One port's sample clock far above the ingest rate until its drop run
       saturates. Array mode off, with that port as the reference: the port
       restarts, and the other port goes down on drift and comes back.
       Array mode on: the restart mark is a pairing error, and the array
       comes back after every element is reset together.
   * - ``top_array_more_enable_tic`` (both builds)
     - A tic and a PPS edge fall due a few samples after an array enable,
       and again after a disable. The tic interrupt, ``TIC_COUNT`` and both
       PPS edges follow element 0's sample count from an anchor taken with
       the array off, within the latency of ``top_port_reset`` (and one
       sample either way after the disable). The first round takes exactly
       the index that the count gives, and after the disable every port
       comes back within one sample of it.

Resets
------

Each reset is tested alone, under traffic, and with an access in the first
cycle after it ends. The core reset and the sample resets of ports 0 and 1
behave alike in both builds; ports 2 and 3 exist only in the large build.

.. list-table::
   :header-rows: 1

   * - Reset
     - Alone
     - Under traffic
     - First cycle after the reset
   * - Core (``i_rst_n``), small build
     - ``top_core_reset``: samples flowing on both ports, registers back at
       their reset values, the code RAM kept, ports back at ``T = 0``
       aligned, a sample burst held off during a long reset
     - ``top_e2e_reset`` (every channel tracking, dump ring writing),
       ``top_cmd_ring_reset`` (command bursts in flight, one partly
       delivered), ``top_meas_core_reset`` (a tic open)
     - ``top_core_reset``: an AXI4-Lite read and write taken at the first
       edge, the AXI4 master's ``bready`` and ``rready`` high there, and a
       command fetched from a memory that answers at once;
       ``top_cmd_ring_reset``: ring registers in the first cycle
   * - Core, large build
     - ``top_core_reset_large``
     - ``top_e2e_reset_large`` (32 channels tracking)
     - ``top_core_reset_large``, as in the small build
   * - Sample domain of port 0 or 1, small build
     - ``top_port_reset``: the port's reset with the other port, the tic
       and PPS running, failover and re-alignment
     - ``top_e2e_reset`` (its channels stopped with ``PORT`` while the other
       port's channels run on), ``top_meas_port_reset`` (a tic open),
       ``top_acq_port_reset`` (during capture)
     - ``top_port_reset``: the samples of the first and second edges after
       the release are the port's first two, by value, through the
       histogram
   * - Sample domain of port 0 to 3, large build
     - ``top_port_reset_large``
     - ``top_e2e_reset_large`` (eight channels on each port)
     - ``top_port_reset_large``, as in the small build
   * - Core, array mode
     - ``top_array_core_reset``, ``top_array_more_core_reset`` (both builds)
     - ``top_array_more_core_reset`` (adaptive beams, covariance, an armed
       shadow and channels on every beam, and again while unpaired)
     - ``top_array_core_reset``: a read and a write taken at the first edge;
       ``top_array_more_core_reset``: array registers read and written there
   * - Sample domain of one element alone, array mode
     - ``top_array_unpaired``, ``top_array_tic_reset`` (both builds)
     - ``top_array_unpaired`` (channels on every beam),
       ``top_array_review_sn1`` (both builds)
     - ``top_array_review_sn1``: a read of ``ARRAY_DOWNS`` and a write of
       ``SCRATCH`` presented in the first cycle after the release and taken
       at the first edge, for the last element, for element 0
       (``top_array_review_sn1_ref``) and in the large build for elements 1
       and 2 (``top_array_review_sn1_e1_large``,
       ``top_array_review_sn1_e2_large``)
   * - Sample domains of every element together, array mode
     - ``top_array_unpaired``, ``top_array_tic_reset``
     - ``top_array_unpaired``, ``top_array_review_sn1``
     - ``top_array_review_sn1``: the same access after the release of
       every element

The AXI4 master has no request outstanding in the first cycle after a core
reset, because the interconnect is reset with the core, so no response can
be due there. The test checks that one would be taken, and that the first
request after the reset takes a response offered in the next cycle.

Formal proofs
-------------

The properties that simulation misses most easily are written as concurrent
assertions in one property module per unit (``dv/formal/*_props.sv``). A
property module sees the unit's ports and keeps a few counters of its own,
and the rules that the specification sets for the unit's inputs are written
in it as ``assume property``. Where a proof needs a signal inside the unit,
the module takes it as an extra input: the bind file connects it by name in
simulation, and the ``.sby`` file connects it after flattening. ``make
formal`` proves the properties with SymbiYosys at small sizes, one ``.sby``
file per unit, and ``make ci`` runs it. The same modules are bound into
simulation by the ``props_*`` tests of ``dv/formal/tests.list``, which run
the unit testbenches, the ``top_acq_handoff`` case, five ``top_meas`` cases
and ``top_e2e_backlog`` with every property module bound, on both
simulators. ``props_top_meas_large`` runs the ``large`` case of the large
top, with its four engines, under the merge's properties alone, and only in
the simulator, because Verilator takes about ten minutes to build that top. There the assumptions are checked like assertions, so a
testbench or a unit that breaks a rule of the specification fails.

Order and loss are checked with one tracked entry. The proof picks any
position in the stream, the property module records what was written there
and checks what is read at the same position, so every position is covered.
The data written there is free too, so one data bit is enough to tell the
tracked entry from any other. Simulation draws the position at random. Yosys reads the RTL through its
slang front end, which takes only a clocked assertion of one expression, so
the properties are single expressions over ``$past`` and the module's
registers rather than sequences. The units' own assertions are left to
simulation.

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Properties
     - Kind
     - Engine
   * - ``grd_fifo``, 3 entries of 3 bits in flops
     - Every read returns the write of the same position, so nothing is lost,
       duplicated or reordered. No read from empty, ``o_count`` and
       ``o_ready`` follow writes less reads, the head is shown in the next
       cycle.
     - full
     - ``abc pdr``
   * - ``grd_fifo``, 5 entries of 820 bits in RAM macros, one data bit
       tracked
     - The same, with the head shown within two cycles
     - full
     - ``abc pdr``
   * - ``grd_async_fifo``, 2 entries of 1 bit, free clocks
     - The n-th read of a read session returns the n-th write of the write
       session it overlaps, across resets of either side, so a flush leaves
       nothing behind
     - full
     - ``abc pdr``
   * - ``grd_async_fifo``, 4 entries of 2 bits, free clocks
     - The same
     - bounded, 44 steps of the formal clock (each step is an edge of either
       clock)
     - ``smtbmc boolector``
   * - ``grd_cmd_src``
     - The ring waits while a hand-off command is offered. Every command taken
       is offered to the checks once and unchanged, none is offered that no
       source gave, and each verdict reaches the source of its command
       unchanged.
     - full
     - ``abc pdr``
   * - ``grd_ring_writer``, 4-beat records, two bursts outstanding
     - Every record taken is either counted in ``RING_DROPS`` or written as
       exactly one AW and one W burst of ``BEATS`` beats with ``WLAST`` on
       the last
     - full
     - ``abc pdr``
   * - ``grd_ring_writer``, the same, every ring size
     - No record is written over unread records or into the free slot, from
       reset up to the first change of ``SIZE_LOG2``, across ``CLEAR`` and
       error responses. Helper properties state that the issue pointer is
       ``WPTR`` plus the records in flight that still count, and that the
       record waiting for its AW is the last of them.
     - full, induction over 4 steps, taking the row above as given
     - ``smtbmc yices``
   * - ``grd_dma``, three record rings
     - One writer owns AW and W at a time. The W beats of every burst follow
       its ``AWLEN`` and no AW falls inside another burst's beats. A record
       that a writer has staged has its AW accepted within 25 cycles in
       which AW and W are both ready, and a bound of 24 fails.
     - full
     - ``abc pdr``
   * - ``grd_sched_pick``, 4 channels on 2 ports
     - Only a channel that runs or waits on a START and was not held is
       picked, one at a time and only while the pass build is idle. A channel
       free to run for four cycles keeps a pick offered, and is never passed
       over by four picks of other channels.
     - full
     - ``abc pdr``
   * - ``grd_sched`` with its pick, pass build and tokens, 2 channels on
       2 ports, every other input free
     - No pass is handed to the engine and no context is loaded for a
       channel while its last pass is with the engine or the loop update of
       that pass's dump is outstanding
     - full
     - ``abc pdr``
   * - ``grd_meas_merge``, 2 channels on 2 engines, 4-entry queues
     - No pass token meets a full queue and no note a full note register,
       so no token is lost where it enters
     - full
     - ``abc pdr``
   * - ``grd_meas_merge``, the same
     - Every token leaves at most once and unchanged (``a_passed_once``),
       and none leaves that was not given. Helper properties state that the
       queue pointers agree with the counts, that each lookup follows its
       snapshot, and that the tracked token sits in exactly one place,
       unchanged.
     - full, induction over 4 steps, taking the row above as given
     - ``smtbmc bitwuzla``
   * - ``grd_meas_merge``, the same
     - Every token leaves within 24 cycles (8 per engine plus 8) once the
       assembler has had room for it throughout (``a_passed_in_time``)
     - full, induction over 30 steps, taking the two rows above as given
     - ``smtbmc yices``
   * - ``grd_meas``, 8-record queue, tokens of 4 channels
     - Every token is counted once: a snapshot or a note enters the record
       queue as one record with its channel and flags in the cycle it
       arrives, or is counted as dropped, and a withdrawal makes neither. A
       measured tic is closed exactly once, only when its member count is in
       and every possible member has delivered, and in tic order. It is
       closed in the first cycle in which it is the oldest open tic and
       complete, whatever tokens arrive.
     - full
     - ``abc pdr``
   * - ``grd_meas``, 8-record buffer, tokens of 3 channels, a ring that
       takes every record offered
     - Every measured tic has its closing record offered to the writer
       within 16 cycles of the cycle in which it is complete and the oldest
       open tic (``a_close_in_time``). The count is the same for any bound,
       so it also gives the specification's 64 cycles.
     - bounded, 36 steps
     - ``smtbmc bitwuzla``
   * - ``grd_array_pair``, 2 elements, FIFO heads and head state free
     - Every slot of a round carries one tag and the round's index, a round
       fills slots 0 and 1 of its frame, no round sample falls in the slot
       of an absent port, and each round of an up period is one index after
       the last
     - full
     - ``abc pdr``

The proofs of the channel and measurement units assume what channel control
and the engines guarantee. In ``grd_meas`` every possible member delivers one token per tic,
before or after the member count arrives, and never more tokens than the
count. The proof follows one measured tic, which it picks freely, and tells
records apart by the low four bits of their tic index, so every measured tic
takes the next value of those bits there. Records are seen where they enter
the record queue, whose order the ``grd_fifo`` proof covers. In
``grd_meas_merge`` a note comes only after a cycle in which room was
offered, the pass tokens of one engine come at least four cycles apart (a
pass takes 64) and a channel gives no second token for a slot while its
first is inside. In ``grd_sched`` the engine ends only the passes it was
given, and a loop update arrives at least two cycles after the pass end
that carried its dump, which the loop engine's pipeline guarantees.

Each file also has a cover task (``smtbmc``, 16 to 40 steps) whose cover
points show that the assumptions still allow the interesting cases: a full
FIFO, the tracked entry well after the first, a ring command after a hand-off,
a verdict to the ring, two rings with bursts outstanding, a W burst ahead of
its AW, each channel picked last in a round, the longest wait for the write
channels, a pass while the two channels run on different ports, a pass after
a loop update, a token ahead of the member count, a tic closed with a dropped
record, one closed behind another open tic and a closing record that waited.
For each unit a one-line fault on a copy of the RTL was shown to fail its
proof, but not yet for the full proof of the asynchronous FIFO. With an
assembler that closes a tic only in a cycle without a token, the closing
bound task finds a counterexample at step 8 with the bound set to 4 (three
tokens of the next tic arrive back to back). On the loaded build machine the
full asynchronous FIFO proof took 407 s, and each task has a limit of 20
minutes. PDR proves the closing bound in full at the same size in four of five
runs outside CI (83 s to 342 s), but the fifth, beside another proof, and a
run in ``bash .ci/run`` were still open at their limits, so ``make formal`` checks it by BMC to 36 steps (about two
and a half minutes), deep enough for a tic completed by step 20 to wait its
16 cycles.

The array head's proof leaves every FIFO entry, drop count, live and reset
state free and runs the round-robin slot itself, so the tags it compares can
be anything. Its cover task reaches a first round and the round after it.
Two copies of the head with a one-line fault each fail the proof: one that
also takes a round when the tags differ, and one whose count steps by two.
The proof took 247 s on two cores of the loaded build machine. ``props_top_array`` binds the same properties into the
``top_array_ident`` case of the small top.

The merge's passage follows one slot and channel, which the proof picks
freely at reset, so it stands for every token. Simulation follows every slot
and channel at once. Only the tracked channel gives no second token while its
first is inside, so the other tokens may repeat any slot and channel, and two
channels give each engine as many tokens as the pass gap allows. A token must leave with every field
as it came, except the loop fields of a snapshot, which the proof does not
compare and the top-level tests check against the model. The wait counts cycles in which the assembler has at
least seven free entries and starts again at a cycle with fewer, because pass
tokens go ahead of notes, so a note can wait for as long as room comes and
goes. The helper properties read the merge's queues, note registers and
lookup stages, which the ``.sby`` file connects after flattening. The
merge's four tasks took 86 s on two cores of the loaded build machine. Four
one-line faults on a copy of the merge were each shown to fail these tasks,
and, with the helper properties left out, the property named here: a note
register that is never cleared and an output register fed from the wrong
stage (``a_passed_once``), a note granted in the cycle of a pass token and
pass tokens that wait for a nearly full queue even with room
(``a_passed_in_time``).

Some properties are checked in simulation only. ``grd_ring_writer`` checks the
writes after a change of ``SIZE_LOG2`` in ``a_room_later``. The merge's passage
is proved with two engines only. With four engines, pass tokens four cycles
apart could in principle keep a note waiting without end, so
``a_passed_in_time`` relies there on passes of 64 cycles and is checked in
simulation only (``props_top_meas_large``).

In ``grd_meas``, ``a_close_in_time`` checks the specification's bound of 64
cycles from the cycle in which a tic is complete and the oldest open one to
its closing record being offered to the writer, for every measured tic. A
closing record waits only for the member records queued before it, and the
proof's buffer of eight records keeps that short. In the large build about
sixty tics closing back to back could in principle queue more than 64
records ahead of a closing record, but tics are at least a block apart. The
closing record's counts and its place behind the tic's member records at the
writer (``a_close_counts``, ``a_close_after``, ``a_close_written``) are
checked in simulation only, because their proof did not finish in about ten
minutes. The proofs start the record queue's entries at zero, which the
``grd_fifo`` proof justifies, and the large build's RAM queue is checked in
simulation only. A second write
session of the asynchronous FIFO and a full ring are deeper than the cover
traces. The asynchronous FIFO proof also assumes that at power-on each side is
clocked in reset before the other side leaves reset, because a side that was
never reset shows its partner arbitrary pointers. The command ring reader has
the read channels to itself, so it waits on no arbiter and has no progress
property.

Testbench models
----------------

The signal generator produces several satellites through a 4-bit ADC, with
seeded random memory codes, BOC subcarriers, Doppler and code Doppler, data,
multipath, CW tones, pulses, noise and a sample clock with a ppm offset. For
array mode it has an antenna array (``dv/top/gen/grd_array_gen.svh``): a 2x2
square at half a wavelength in the large build and two elements on an east
line in the small one, a gain and phase mismatch per element, satellites and
jammers with an azimuth and elevation, wideband noise, CW and pulsed jammers
given by their J/N, unit thermal noise per element, and a 4-bit ADC per
element with its own loading. Every element runs from one sample clock, and
every reset is released on one edge of it. For each instant the generator
also makes a twin sample without the satellites from the same noise draws,
which the nulling figures use. The array model
(``dv/model/grd_array_model.svh``) predicts the beams, weights, gains, power
estimate, covariance, commits and snapshots bit for bit from the register
writes and the element samples. The NumPy bound of the nulling targets is
described under Targets.

The correlation-level plant computes the band-limited two-dimensional correlation
surface by the frequency-domain method and adds noise correlated across
closely spaced taps ("Advanced Receiver Design for Modernised GNSS Signals",
section 3.2). It is needed for the loop targets only. The AXI memory adds
latency, backpressure and error responses. The host model runs scalar loops
or a small vector filter.

Cover points
------------

The cover points are ``cover property`` statements in
``dv/coverage/grd_cover.sv``, which the coverage builds bind into
``grd_gnss``. They watch the handshakes and records between the units rather
than unit internals, so they survive changes inside a unit. Verilator counts
them in its coverage database, and ``make coverage`` reads them from there
and fails when one was never hit. Only the small build runs under Verilator,
so the points see its one engine and its ports 0 and 1.

Events that one branch of one module shows are left to branch coverage, for
example each reject reason (``grd_vtrk``) and each stop reason
(``grd_sched``). A data transition inside a coherent integration is reached
by ``top_lock_bitsync``, which checks it against the model.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Shows
     - Sampled at
   * - ``cp_dump_engine0``
     - A dump taken from the engine
     - Dump handshake of engine 0
   * - ``cp_epoch_pos0`` to ``cp_epoch_pos3``
     - A dump epoch at each position of a four-sample vector
     - Dump record into the DMA, index bits [1:0]
   * - ``cp_cmd_on_epoch``
     - A command applied in the vector that holds the channel's dump epoch
     - Command of a pass of engine 0, then the dump record
   * - ``cp_doppler_zero``
     - The carrier rate of a channel changes sign between two dumps
     - Dump record
   * - ``cp_commit``
     - A dump with ``COMMIT``, the first after a commit at a tic
     - Dump record flags
   * - ``cp_switch_de_to_bj``, ``cp_switch_bj_to_de``
     - A channel's tracking mode changes, in each direction
     - Dump record
   * - ``cp_fll_to_pll``
     - FLL-to-PLL handover of a channel
     - Loop results of the dump record
   * - ``cp_de_correction``
     - A DLL-to-SLL correction in double-estimator mode
     - Loop results of the dump record
   * - ``cp_bump_jump``
     - A bump-jump in bump-jumping mode
     - Loop results of the dump record
   * - ``cp_false_lock_rejump``
     - A re-jump forced by the false-lock monitor
     - Beat 15 of the dump record
   * - ``cp_av_set``
     - ``AV`` set on a channel whose last dump had it clear
     - Loop word 0 of the dump record
   * - ``cp_lock_stop``
     - A stop request of the lock supervisor
     - Beat 15 of the dump record
   * - ``cp_meas_snapshot``, ``cp_meas_close``
     - A snapshot record and a closing record
     - Measurement record into the DMA
   * - ``cp_meas_note_host``, ``_overrun``, ``_port``, ``_config``,
       ``_lock``, ``_start``
     - A note of each reason
     - Measurement record into the DMA
   * - ``cp_meas_two_open``
     - A member record of one tic after a member record of an earlier tic
       that has not closed yet, so two tics are open
     - Measurement record into the DMA
   * - ``cp_ring_wrap_dump``, ``_meas``, ``_acq``, ``_cmd``
     - ``WPTR`` of each record ring, and ``RPTR`` of the command ring,
       wraps to the ring start
     - Ring status
   * - ``cp_ring_full_dump``, ``_meas``, ``_acq``
     - ``FULL`` of each record ring
     - Ring status
   * - ``cp_axi_write_error``, ``cp_axi_read_error``
     - A SLVERR or DECERR response on B and on R
     - AXI master
   * - ``cp_port0_reset_in_pass``, ``cp_port1_reset_in_pass``
     - A port's sample reset while engine 0 runs a pass on that port
     - Sample resets and the passes of engine 0
   * - ``cp_core_reset_after_traffic``
     - A core reset after dump records have been written
     - Core reset
   * - ``cp_notch0_on``, ``cp_notch1_on``
     - Each notch filter enabled on a port that is up
     - Port settings
   * - ``cp_fifo_overflow``
     - A front-end FIFO overflow
     - Front-end events
   * - ``cp_acq_handoff``
     - An acquisition hand-off START accepted
     - Hand-off response

Coverage
--------

``make coverage`` runs the tests of ``make test-verilator`` in Verilator
builds with ``--coverage-line`` and ``--coverage-user`` (``COVERAGE=1`` in
``tools/flow.mk``), and each run writes its coverage file beside its log.
``dv/scripts/coverage.py`` merges the files with ``verilator_coverage``,
keeps the points of the files under ``rtl/`` and drops the exclusions. The
line figure counts every RTL line that a point covers, and a line is hit when
any point on it is. Verilator has no separate switch for branches: its line
coverage also places a point on both arms of every ``if`` and ``?:``, and the
branch figure counts those arms. The items of a ``case`` are line points.
A continuous assignment has no line point, so the line figure covers the
procedural code, and a ``?:`` in an assignment counts as a branch. Points are
summed over instances, so a unit testbench and the top-level tests
count for the same lines.

The testbenches, the models and the simulation models of the RAM macros in
``rtl/macros`` are not counted, and ``dv/coverage/coverage.vlt`` keeps
Verilator from placing line and branch points in them. The large-build tests
run on the simulator only, which counts no coverage, so ``grd_gnss_large`` is
not measured, and the large build's engines and ports count only where the
small build or a unit testbench reaches the same lines. A run that fails
stops on ``$fatal``, which writes no coverage file, so its coverage is left
out and the report names it.

The target fails when either figure is below 90%, when a cover point is never
hit, when a passing run left no coverage file, when a file cannot be read,
and when an exclusion matches no coverage point. The merged database, the
figures per file and sources annotated with their counts are left in
``build/coverage``.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, with the
file, a piece of text of the source line and the reason. Every point that
starts on such a line is left out. Only points that no run can count are
excluded: code that cannot be reached, such as the default arm of a case
statement whose items cover every value, and the arms that Verilator leaves
uncounted (see Array combiner and ingest).

``make ci`` runs ``make coverage`` with ``J=7`` on 8 cores. Its last full run
(in ``bash .ci/run`` on a clean clone) merged all 252 runs:

.. list-table::
   :header-rows: 1

   * - Figure
     - Goal
     - ``make coverage``
   * - Lines
     - 90%
     - 98.5% (9,637 of 9,782)
   * - Branches
     - 90%
     - 98.2% (2,727 of 2,776)
   * - Cover points
     - All 40
     - 40 hit

The least covered files are the notch filter's constant table
``grd_notch_table`` (74% of lines, entries that no test reads),
``grd_notch_coef`` (78% of lines), ``grd_cfg_store`` (88% of lines) and
``grd_sched`` (83% of branches). The Verilator runs are a subset of the
simulator's (see the known issues), so these figures do not include the
large top, the strong-signal acquisition runs at the top or three other long
top-level runs. The coverage step took 63.9 minutes of that run, side by
side with the simulator's tests, and the Verilator runs of the top-level
tests are the largest part of it (see the known issues).

Array combiner and ingest
~~~~~~~~~~~~~~~~~~~~~~~~~

In the last full ``make coverage`` above, the combiner (``grd_array*``), the
ingest with its array head (``grd_ingest*``, ``grd_array_pair``), the time
base and the sample buffer reach every line and branch:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``grd_array``
     - 100% (105 of 105)
     - 100% (38 of 38)
   * - ``grd_array_beam``
     - 100% (87 of 87)
     - 100% (10 of 10)
   * - ``grd_array_cov``
     - 100% (44 of 44)
     - 100% (22 of 22)
   * - ``grd_array_gain``
     - 100% (36 of 36)
     - 100% (10 of 10)
   * - ``grd_array_lms``
     - 100% (152 of 152)
     - 100% (45 of 45)
   * - ``grd_array_regs``
     - 100% (157 of 157)
     - 100% (53 of 53)
   * - ``grd_array_pair``
     - 100% (193 of 193)
     - 100% (74 of 74)
   * - ``grd_ingest``
     - 100% (155 of 155)
     - 100% (56 of 56)
   * - ``grd_ingest_port``
     - 100% (70 of 70)
     - 100% (28 of 28)
   * - ``grd_ingest_tail``
     - 100% (33 of 33)
     - 100% (8 of 8)
   * - ``grd_ingest_wr``
     - 100% (17 of 17)
     - 100% (6 of 6)
   * - ``grd_timebase``
     - 100% (116 of 116)
     - 100% (32 of 32)
   * - ``grd_sbuf``
     - 100% (40 of 40)
     - 100% (10 of 10)
   * - ``grd_sbuf_port``
     - 100% (66 of 66)
     - 100% (29 of 29)

Verilator does not count the arms of an ``if`` that end in a ``return``
inside a function, so their points read zero however often the arms run.
The clamps of the beam former (``sat_beam``, ``sat_reduced``), the gains
(``clamp_gain``), the adaptation (``sat_acc``, ``clamp_next``) and the
requantizer (``requantize``) are written that way, and their arms are
excluded. To see that the tests reach them, a copy of the RTL with each of
these functions assigning a result variable instead was run once with
coverage. The array unit tests took every arm of the first five, and
``top_array_ident`` and ``top_array_beams`` took both clips of the
requantizer.

Two tests were written for points that no other test reached.
``array_edges_*`` commit gains beyond both limits, hold an automatic gain at
its upper limit and drive adaptive beams at ``STEP`` 0 until their weights
clamp, with every beam and register checked against the model.
``top_array_fast_*`` run one port's sample clock far above the ingest rate
until its drop run saturates, with array mode off (the port restarts) and
on (the restart mark is a pairing error). With array mode off that port
must be the reference, because the drift check takes any other port down
first.

Targets
-------

The figures are those of the requirements and are not changed by results.

.. list-table::
   :header-rows: 1

   * - Target
     - Required
     - Measured by
     - Result
   * - Correlator accuracy, exactness
     - Dumps bit-exact to the model
     - ``make test``
     - every engine and end-to-end test passes
   * - Correlator accuracy, SNR
     - At most 0.15 dB post-correlation SNR loss against a double-precision
       NumPy correlation of the same samples, over 200 random dumps
     - ``make snr``
     - 0.011 dB over the eight correlators, -0.004 dB on the prompt (seed 1)
   * - Loop accuracy
     - At 35, 40 and 45 dB-Hz with 1 ms updates over 20,000 updates, code
       jitter within 0.5 dB of double precision and double-estimator bias
       without multipath below 0.002 chips
     - ``make loop-accuracy``
     - within 0.022 dB in every case (BPSK and BOCs(1,1) double estimator at
       35, 40 and 45 dB-Hz); bias at most 0.00028 chips; no dump with the
       ambiguity-valid flag set on a combined range half a sub-chip (BPSK:
       half a chip) or more off
   * - False-lock recovery
     - BOCs(1,1) with the false-lock multipath cases, starting 0.5 to 1 chip
       off, corrected within 200 updates in at least 95% of 200 seeded trials,
       misses printed
     - ``make false-lock``
     - met in both modes on seed 1: double estimator 195 of 200 (97.5%),
       bump-jumping 194 of 200 (97.0%); no dump of either mode with the
       ambiguity-valid flag set on a combined range half a sub-chip or more
       off
   * - Throughput
     - Large build, all 96 channels at full rate for 10 ms, no sample-buffer
       overrun
     - ``make test T=perf_large_10ms``, ``make test T=perf_loop_10ms``
     - passes; with the loops closed the worst wait for a pass is 1,505
       cycles against the budget of 3,620
   * - Nulling, SNR
     - After 1 ms of adaptation from identity weights, the post-correlation
       SNR of every 45 dB-Hz satellite at least 30 degrees from every jammer,
       on beam 0's buffer stream, within 1 dB of the double-precision
       power-inversion beam on the same samples, with an estimate spread
       under 0.2 dB; one, two and three wideband jammers and CW jammers at
       J/N 30 and 40 dB (one jammer in the small build)
     - ``make nulling``
     - missed on the spread. Loss against the bound per satellite, seed 1,
       4 ms: one wideband jammer -0.02 to 0.35 dB (small build) and 0.11 to
       0.68 dB (large), two -0.28 to 0.90 dB, three -0.09 to 1.46 dB with one satellite near the
       jammers' nulls at -4.98 dB (spread 2.9 dB), CW at J/N 30 dB -0.16 to
       0.06 dB, CW at 40 dB -0.37 to 0.30 dB. The 1.46 dB of three jammers
       (spread 0.95 dB) became 0.44 dB over 12 ms (``NULLING_MS=12``),
       where the four satellites lose -1.24 to 0.78 dB. Estimate spreads
       0.4 to 2.9 dB at 4 ms and 0.46 to 1.9 dB at 12 ms, never under
       0.2 dB
   * - Nulling, gain over the element
     - With one wideband jammer at J/N 40 dB, that SNR at least 15 dB above
       the reference element's
     - ``make nulling``
     - 15.7 to 22.0 dB over the four satellites (seed 1, 4 ms); the
       spreads of 0.7 to 2.3 dB are over 0.2 dB, so the target counts as
       missed
   * - Nulling, settling
     - A jammer at J/N 40 dB switched on mid-run brings beam 0's output
       power within 1 dB of its final value within 1 ms
     - ``make nulling``
     - met: within 1 dB of the final power from 0.031 ms after the switch
       (seed 1), with the gain fixed at 1 so that the buffer codes show the
       power

The SNR figure comes from 200 single dumps, each with its own satellite on an
otherwise noisy port. Integration lengths are drawn log-uniformly from 512
samples to 20 ms, and the code, code rate, code phase, Doppler (within 5 kHz),
C/N0 (30 to 55 dB-Hz), noise level and shift are random too. For every
correlator of a dump, ``dv/engine/snr.py`` computes three sums over the same
4-bit samples: the double-precision correlation ``r`` with the exact carrier
and the tap's replica, and the coherent signals that the reference (``m``) and
the design (``c``, with the wipe-off table) give on the expected samples. The
expected sample is the mean of the 4-bit level under the testbench's noise,
computed exactly. The reference noise is ``r - m`` and the design noise is
``(z - c) / G``, where ``z`` is the dumped tap scaled by its shift and ``G``
the design's mean complex gain over the dump's carrier phases, so both are in
the same signal units. Each noise energy is divided by the reference's
expected noise energy, so that every dump counts the same, and the loss is the
ratio of the two sums in dB. A gain or phase error of the table that is
constant over a dump biases the coherent signal and is not counted as noise.
The script also recomputes every tap in integers and fails when the reference
noise strays more than 15% from its prediction.

The nulling figures come from the array's top-level runs. Beam 0 adapts in
power inversion (``STEP`` 4, reference element 0, automatic gain) from a
commit at a tic, and the measured window starts 32,736 rounds later. The
testbench writes the 4-bit samples of every element over the window, with
beam 0's buffer samples from the array model, which the same run checks
against the design through the weights, gains and snapshots of every tic and
the dumps of a channel on beam 0. ``dv/array/pi_bound.py`` forms the bound
``w = R^-1 e_ref`` with ``R`` the sample covariance of the same 4-bit samples.
For each satellite it correlates beam 0, the bound and the reference element
in 1 ms dumps with the generator's exact replica. The noise power is taken
from 128 correlations at other code delays. The signal power is taken from
the prompt correlation minus that of the stream's twin without the
satellites, which removes nearly all of the noise from the signal estimate.
The script prints every figure with its spread and its limit, and gives the
testbench one verdict per run: ``met``, ``missed``, ``spread`` when only the
spread condition is unmet, or ``within-spread`` when, besides, a loss or gain
misses its limit by less than its own spread. A run whose other checks all
pass ends with ``TEST MISSED`` and the last two words. A figure that misses
its limit by its spread or more, or that is not finite, fails the run, as
does a bound that writes no verdict. At J/N 40 dB
the 4-bit quantization noise of the elements lies about 23 dB above the
thermal noise, so even the bound's SNR is near -5 dB per 1 ms dump, and the
spread of an estimate over 4 ms is 0.3 to 2.9 dB. The spread falls with the
square root of the window, so 0.2 dB needs about 35 ms for the best-placed
satellites and several hundred ms for those near a jammer's null.
``make nulling NULLING_MS=N`` lengthens the window outside CI.
The satellites sit at least 30 degrees from every jammer. In the small
build the two elements cannot tell apart directions with the same east
component, so the satellites are placed off the jammer's cone there.

The loop accuracy figure runs ``grd_loop`` in closed loop with the
correlation-level plant: the band-limited two-dimensional correlation surface
of BPSK, BOCs(1,1) and BOCc(1,1) at a 4.092 MHz front-end bandwidth, computed
by the frequency-domain method ("Advanced Receiver Design for Modernised GNSS
Signals", Appendix B), with noise correlated across the taps by the Cholesky
factor of their covariance (same document, Appendix A). Eleven channels run
2,000 updates to settle and 20,000 measured updates each. The same loops run
in double precision in ``dv/loop/plant/loop_double.py`` on the same noise
samples, because with a 1 Hz DLL 20,000 updates hold only about 80
independent samples, and two independent double-precision runs differed by up
to 1.4 dB. The jitter figure is ``20 log10(rms fixed / rms double)`` of the
code error (the combined-range error in double-estimator mode), and it must
lie within 0.5 dB either way. The bias is the mean combined-range error
without multipath.

The false-lock figure runs 200 seeded BOCs(1,1) trials at 40 dB-Hz in each
tracking mode that the block offers for BOC signals, the double estimator and
bump-jumping. Each trial starts 0.5 to 1 chip off, early or late, with one
static second path of "Advanced Receiver Design for Modernised GNSS Signals",
sections 5.5, 5.5.2 and 6.9. The trials take the five cases in turn, 40 trials
each per mode, given as relative amplitude and delay:

.. list-table::
   :header-rows: 1

   * - Second path
     - Where the reference shows a false lock
   * - +0.5 at 0.45, 0.6 and 0.7 chip
     - The double estimator's code loop (sections 5.5 and 5.5.1)
   * - +0.5 at 0.85 chip, -0.5 at 0.75 chip
     - The bump-jumping channel (section 5.5.2, Figures 48 and 49)

A trial is corrected at the
first update from which the combined range stays within a quarter sub-chip of
the truth with the ambiguity-valid flag set, to the end of its 400 updates,
and the target must be met in each mode. Every miss is printed with its case,
seed, start error and update count. The trials configure the loops as software
would for this signal, with the specification's monitor and code-lock settings
for BOCs(1,1) (Lock supervisor, steps 5 and 7), which are placed in
``dv/loop/plant/plant_gen.py``:

.. list-table::
   :header-rows: 1

   * - Setting
     - Double estimator
     - Bump-jumping
   * - Side taps 5 and 6 (code, subcarrier)
     - (208, 416), (-208, -416)
     - (256, 512), (-256, -512)
   * - Very early and very late taps 3 and 4
     - not used by the monitor
     - (128, 256), (-128, -256)
   * - ``FL_RATIO``, ``FL_SKEW``, ``FL_THR``
     - 48, 0, 12
     - 56, 48, 16
   * - ``BJ_THR``
     - 0
     - 11

Both modes use ``CONFIRM`` 5, ``RJ_LIMIT`` 8, ``CL_ON`` 34, ``CL_OFF`` 32,
``CN0_LOG2`` 4 and ``CN0_OFS`` 300, with tap 7 three chips out as the noise
correlator. The double estimator's SLL bandwidth is 6 Hz. On seed 1 ``make
false-lock`` corrects 195 of 200 double-estimator trials (97.5%) and 194 of
200 bump-jumping trials (97.0%) within 200 updates, so the target is met in
both modes. Per second path:

.. list-table::
   :header-rows: 1

   * - Second path
     - Double estimator
     - Bump-jumping
   * - +0.5 at 0.45 chip
     - 40 of 40
     - 40 of 40
   * - +0.5 at 0.6 chip
     - 36 of 40
     - 39 of 40
   * - +0.5 at 0.7 chip
     - 39 of 40
     - 35 of 40
   * - +0.5 at 0.85 chip
     - 40 of 40
     - 40 of 40
   * - -0.5 at 0.75 chip
     - 40 of 40
     - 40 of 40

The trial seed is the test's ``+seed`` plusarg. Run once on seeds 2 and 3, the
same trials correct 95.5% and 95.5% of the double-estimator trials and 97.5%
and 97.5% of the bump-jumping trials, with no wrong flag. A run of ``make
false-lock`` takes about 19 s of wall-clock time with two jobs.

Both plant runs also check the ambiguity-valid flag on every dump: a dump
with the flag set and the combined range half a sub-chip or more from the
plant's true delay (half a chip for BPSK) fails ``make false-lock`` or
``make loop-accuracy``, and each such dump is printed with its case and seed.
The loop-accuracy cases of the double estimator run the monitor so that the
flag is watched there too (side taps half a chip out in code and subcarrier
together, ``FL_THR`` 12, ``FL_RATIO`` 48, no comparison of the sides, no
code-lock thresholds and no stop on re-jumps). On seed 1 it is set on 239,556
of the 242,000 dumps, never half a sub-chip or more off, no re-jump is made
and the accuracy figures are those without the monitor. In ``make false-lock``
it is set on 124,997 of 160,000 dumps, none of them half a sub-chip or more
off.

``false_lock_four_point``, which ``make false-lock`` also runs, repeats the 200
double-estimator trials with ``FOUR_POINT`` discriminators. Taps 1 to 4 sit at
the corners a quarter chip and a quarter sub-chip out, the DLL and SLL gains
come from the four-point discriminator slopes, and the monitor and its side
taps are those of the double-estimator trials. The flag is checked on every
dump as above. We print the share of trials corrected within 200 updates but
do not hold it to the target, because the requirement sets the target for the
tracking modes.
On seed 1 the flag is set on 62,553 of 80,000 dumps, none of them half a
sub-chip or more off, and 195 of 200 trials (97.5%) are corrected within 200
updates, 39 of the 40 under -0.5 at 0.75 chip.

Symbol synchronization in noise
-------------------------------

``lock_symsync_noise`` runs the overlay search at 35 dB-Hz with 1 ms dumps,
where the prompt's sign is wrong on about 0.6% of the dumps
(``p = Q(sqrt(2 C/N0 T))``). It searches pilot and data overlays of 25 and
100 from 1 to 24 wrong alignments and dwells 20,000 dumps at the right
alignment of a 25-chip pilot with symbol sync out of reach. The slips of a
search must be the slips needed plus ``OVL_LEN`` for each false slip (a slip
made at the right alignment), and fewer than ``OVL_LEN`` without one. The
time bound is the specification's ``k (2 OVL_LEN + 2) + SYM_COUNT OVL_LEN``
dumps for ``k`` slips (Symbol search procedure), which assumes no wrong sign,
with two dumps for the start, ``SYM_COUNT OVL_LEN`` more for each false slip
and each misfit at the right alignment (each restarts the count), and one
period for each wrong sign. The data rounds are held to the same bound,
because a data edge can hide a misfit at one overlay index only and the codes
change sign at least four times per period against every shift.
Over all rounds the false slips must stay within three standard deviations
and one slip of the specification's ``(OVL_LEN + 1) p^2`` per counting dump
at the right alignment. ``BR`` is read from ``LOCK_SYNC`` and must be the
symbol start, 32 or more for the overlays of 100. On seed 1 the searches end
after 221 to 10,301 dumps, within their bounds, and over 19,305 counting
dumps at the right alignment with 177 misfits there are 4 false slips, where
the specification's figure gives 19.8.

Mutants
-------

The mutants in ``dv/mutants/mutants.tsv`` are deliberate test bugs, one-line
faults applied to a copy of the RTL and run against the test named for each
by ``make mutants``. Rows are drawn with ``dv/mutants/draw.sh`` and only ever
added. A row leaves the table only if it does not build or its line is gone.
A row whose line has moved, but whose text still appears exactly once in its
file, is given the new line number by ``dv/mutants/rebase.sh``. A survivor
passes only when the table proves it equivalent (a proof by
``dv/mutants/equiv.sh``) or waives it, at most two rows. A survivor marked
known fails the run.

``make mutants``, and so ``make ci``, runs every row of the units listed in
``dv/mutants/units.enabled``, which holds all nine units, so the whole table
runs. It prints each row's verdict and ends with the number of rows in the
table, those left out because their unit is not enabled, and the counts of
rows killed, proved equivalent, waived, surviving and not run. A row whose
copy does not build, whose line is gone or whose test runs out of time counts
as not run, and the run fails on it as on a survivor. A test's seed log is
stopped at 1 GiB (``LOG_LIMIT_MB``), because a fault that fails an assertion
in every cycle, such as M113 or M115, otherwise writes tens of gigabytes. A
run stopped there counts as killed only if a check had failed before it, and
otherwise as not run.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Rows
     - Count
     - Rows proved or waived
   * - In the table
     - 109
     -
   * - Killed by their test
     - 91
     -
   * - Proved equivalent
     - 17
     - M07, M12, M15, M23, M34, M37, M47, M58, M68, M75, M76, M77, M78, M91,
       M94, M112 and M114
   * - Waived
     - 1
     - M104
   * - Surviving or not run
     - 0
     -

These counts were measured by ``make mutants J=3`` on the whole table, which
took 10 minutes on a machine shared with other work.

Rows that left the table
~~~~~~~~~~~~~~~~~~~~~~~~

Eleven ids are missing from M01 to M103. Three rows were dropped because
their copies do not build, which the table's rules allow, and they stay out: M02 (the
sample-domain reset synchronizer of ``grd_ingest`` at one stage), M72 (a
repeated case label in ``grd_ram_macro_1r1w``) and M99 (the inverted size
check of ``grd_acq_fft``, which stops elaboration). M23 was drawn to replace
M02.

Seven rows left when the engine, the scheduler and the DMA were restructured,
and M45 left without a stated reason. Their lines had moved or been
rewritten, but the logic they broke was still in the design. Each of them was
added back as a new row at the end of the table, with the same fault on the
line that now does the same job. A row shown as killed when it left had an
empty last column while its unit ran in CI, which fails on a survivor.

.. list-table::
   :header-rows: 1
   :widths: 10 40 18 10 22

   * - Old row
     - Fault
     - When it left
     - New row
     - Now
   * - M11
     - Commit of the pass header inverted (moved unchanged to
       ``grd_sched_build``)
     - killed
     - M106
     - killed by ``top_e2e``
   * - M18
     - Dump record's loop word 1 written to beat 8
     - killed by ``dma``
     - M107
     - killed by ``dma``
   * - M22
     - Dump record's sample index written to beat 1
     - killed
     - M108
     - killed by ``top_e2e``
   * - M24
     - Subcarrier phase loop started at sample 1 (now the high stage of
       the subcarrier NCO in ``grd_replica``)
     - killed
     - M109
     - killed by ``engine_random``
   * - M25
     - Reset of the NCO's first header register inverted
     - killed
     - M110
     - killed by ``engine_reset``
   * - M29
     - Reset value of the NCO's carrier base changed
     - surviving, listed as known
     - M104
     - waived
   * - M30
     - Update step left out of the pass's code phase add
     - killed
     - M111
     - killed by ``engine_random``
   * - M45
     - Stage 2 of the parameter check in ``grd_acq_regs`` written to
       stage 3
     - no verdict recorded
     - M105
     - does not build, dropped again

The code phase add of ``grd_pass_setup`` is split into a low and a high
half, so M111 drops the update step from the low half. ``engine_steps``, the
test of M30, steps only by multiples of the rate, whose low half is zero, and
M111 survives it, so its row names ``engine_random``, whose random loop steps
kill it. M105 gives ``param_bad_r`` a second writer in another
``always_ff`` block, which the simulator refuses, so it left the table again.

No fault was redrawn or rewritten in the table's history. The old and new
text of M43, M59 and M60 followed renamed signals (``i_best_lag`` to
``best_lag`` and ``token`` to ``i_token``). The test of M08, M18, M26, M43,
M46, M56, M75, M82, M85, M87, M89, M92, M111 and M118 was changed to a test
that kills the row. M120's line was rewritten when every snapshot register
came to change in one cycle, so its fault, the inverted capture condition,
was put on the line that now gates the capture, as for M104 to M111.

Proofs
~~~~~~

``equiv.sh`` runs eqy on the row's module, or on an enclosing module given
with ``-t``. With ``-b`` every other unit is a black box, the same module on
both sides, so only the inputs of the boxes need to be equal. M76 and M78 (an
extra, undriven element in the top's engine arrays) and M77 (a register that
feeds only an assertion) are proved that way on ``grd_gnss`` in seconds.
M75 is proved with ``grd_acq`` and ``grd_acq_regs`` kept, because the
acquisition engine passes the lock supervisor's reacquisition request straight
through, so the mutated OR has two names of one signal. M12 and M15 are proved
at both builds' sizes. At the large build's sizes their proofs took 620 s and
567 s, so their rows name the small build's sizes, where they take about
three minutes.

An unpacked array is read as a memory, and eqy pairs the nets of its read
and write ports by their generated names. A mutant that adds an access to an
array renumbers those names, so the proof pairs unrelated nets and fails on a
fault that changes nothing. With ``-m`` the arrays are mapped to registers
before the nets are matched. M112 and M114 each add a loop pass past the end
of their arrays and are proved that way at both builds' sizes. The simulator
drops the extra write of M114, while the netlist that the proof reads wraps
its index onto element 0 and writes element 0's own terms there again, and
either reading leaves the beams unchanged. With ``-m`` the proofs of the
killed rows M117 and M119 still fail, at ``z8_im`` and ``prod_iq_lo_r``.

A changed reset value needs a sequential proof (``-s``). SymbiYosys proves by
a one-step induction that a miter of two copies, reset in the first cycle and
started in one state, keeps every output, box input and register equal. A
register given with ``-d`` may differ while a condition on the gold copy's
registers holds. For M07 ``pps_end_r`` may differ while the PPS hold is at
its reset value of six and ``pps_end_cmp_r`` while the hold is five or more,
and for M23 ``pps_start_cmp_r`` while the hold is six. The hold gates
``o_pps`` and the PPS advance, so both rows are proved. For M91
``side_plus_r`` may differ while ``side_tested_r`` is low, and
``grd_acq_finish`` reads it only while that is high. Both methods were
shown to fail on observable rows (M21 and M79 with ``-b``, M89 and M43 with
``-s``), and the M07 proof fails without its conditions or with the hold
condition on ``pps_end_cmp_r`` widened to every value.

The ``-s`` miter compares outputs in every cycle, also data whose valid
signal is low, so it can report a difference that no consumer sees. That is
why M104 is waived. ``carr_r`` is read only for a vector that is not the
first of its pass, and the engine marks the first vector of every pass, which
reloads the register, so its reset value never reaches a valid vector. Before
that vector the changed value runs through the NCO pipeline in vectors whose
valid bit is low. ``equiv.sh M104 -t grd_engine -b -k grd_nco -s -d
'u_nco.carr_r:!issue_active_r || issue_first_r'`` does not close the
induction, and its search finds the NCO's output to ``grd_dump_detect``
different five cycles after reset.

``make ci`` does not run the proofs again. It trusts the command in each
proved row, and ``dv/mutants/reprove.sh`` runs every one of them. All 17
passed when they were last run, two at a time beside a mutant run on a
machine shared with other work. They took 24 minutes between them, and the
longest was M68 at 265 s, so the proofs are left out of CI.

Drawing and shares
~~~~~~~~~~~~~~~~~~

The measurement unit's rows M57 to M60 were drawn once its tests passed, and
M58 only opens the loop of an assertion. M61 to M64 come from the symbol
search (``grd_loop_sync``) and M65 and M66 from the scheduler's token
bookkeeping (``grd_sched_tokens``). M65 survives ``top_meas_snap``, so its row
names ``top_meas_port_notes``, which kills it. ``engine_commit_ovl_long``
kills M82. It commits between overlays of 300 to 5,000 bits, so the old and
the new offset read an epoch's bit from different code RAM words.
``acq_spc`` kills M92. It searches BPSK codes at two and one decimated
samples a chip.
``code_ram`` kills M89. Its clients all ask in the first cycle after a reset,
where the changed reset value of the round-robin pointer gives a different
first grant. ``acq_side_edge`` puts the best peak on the last lag of its
window that still has a side lag (M43), and ``top_cmd_ring_axi`` sends ring
commands whose targets have bit 63 set (M55).

Rows M67 to M103 give each unit a share of the table that follows its share
of the RTL. Lines are counted as the non-blank lines that are not comments in
the unit's ``.sv`` files, leaving out the generated constant tables
(``grd_notch_table``, ``grd_acq_twiddle_rom``, ``grd_acq_rotation_rom``,
``grd_loop_angles_pkg`` and ``grd_loop_log_pkg``). That gives acq 3,896
lines, chan 2,743, common 856, engine 3,031, frontend 1,853, host 1,946, loop
3,364, meas 604 and top 802, so a table of about 90 rows holds 17, 13, 4, 15,
9, 9, 16, 3 and 4 rows of them. Rows are only added, so frontend and meas keep
one row more than their share. Channel control, the common blocks, the top and
the engine were drawn first, and the acquisition engine, the loop engine and
one more common row after the other units' last changes were merged. Of the 35
new rows 17 are control faults and 18 datapath faults. M74 (two synchronizer
flops instead of three) is killed by ``async_fifo``, whose testbench checks
that no entry is read before its write pointer has crossed the three flops.
The restored rows M104 and M106 to M111 were not drawn and add one row to
chan, two to host and four to engine.

The array combiner's rows M112 to M121 were drawn once its tests passed, from
the files ``rtl/frontend/grd_array*.sv`` and against ``top_array_beams``.
Nine rows, its share by whole lines of the files, were drawn first with
``LIST=<list of those files> dv/mutants/draw.sh frontend 9 2571
top_array_beams``. Counted as above, the combiner holds 2,104 lines and the
rest of the RTL 20,689, so at the table's 99 rows its share is ten. The tenth
row was drawn from the same list and seed with ``FIRST_KIND=datapath`` and a
count of one, which makes five control and five datapath faults. A first call
that left out ``LIST`` drew from the whole unit, and its rows were discarded
before they were committed or run.

``top_array_beams`` kills seven of the ten. M113, M115 and M116 are caught by
assertions (the loop engine's CORDIC check on the beams' dumps, and the beam
issue check), and M117, M119, M120 and M121 by the model's compare of the
array registers and dumps. M118 keeps every element from being found behind
the leading one, so elements whose tags differ never align. The beams test
never needs that, but ``top_array_review_pairing`` does, because the array
must come back up after its pairing error, and it kills the row. M112 and
M114 are proved equivalent (see Proofs).

Not run in CI
-------------

The token merge's time bound with four engines and the closing record's
counts at the writer are checked in simulation only, and the closing bound's
full proof runs outside CI (see Formal proofs). Synthesis, layout with the
equivalence of every routed netlist, and the gate-level runs are outside the
per-landing CI (``make synth``, ``make pnr``, ``make gate-xstart`` and
``make gate-e2e``). The README says which of them were run for the release.
