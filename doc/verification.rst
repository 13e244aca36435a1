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
``make test`` runs them on the simulator, ``make test-verilator`` on
Verilator, and ``make ci`` runs ``make lint``, both test targets,
``make elab`` and ``make mutants``. Each test is one line of a ``tests.list``
file under ``dv/`` and prints ``TEST PASSED`` or fails, and a cycle watchdog
fails a test that hangs.

Invariants
----------

Every test checks these three rules, in the scoreboard and as concurrent
assertions where the RTL can state them:

1. Every sample of a port is consumed exactly once per running channel, and in
   order, across passes, context switches, commands and commits.
2. Every reported NCO phase (carrier, code and subcarrier) equals its start
   value plus the sum of its rate increments and phase steps.
3. All snapshots of one tic share one sample index.

The third applies once measurements are built.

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
     - ``engine_*`` (22 cases)
     - Passes from the model with epochs at every vector position, steps
       around epochs at offsets 240 to 255, RATE at the first sample and on
       the epoch's vector, Doppler through zero, saturation and the shift,
       sine and cosine BOC, overlays, code lengths 1,023 to 16,384, commits
       (aligned, mode switches, stale updates), overruns, the code-rate stop,
       resets, random contexts, adaptive spacing and a held dump output with
       ``ENGINE_STALLS`` checked cycle by cycle. Every dump and written-back
       context is compared bit for bit, and ``model_check.py`` recomputes
       dumps in NumPy.
   * - DMA (``dv/unit/dma``)
     - ``grd_dma``
     - ``dma``, ``dma_size_limit``
     - Random completed dump records, every burst and 16-beat record field by
       field, ``WPTR`` only on OKAY, full ring, drops counted before the
       writer, error responses, ``CLEAR`` and a reset in mid-traffic.
   * - Asynchronous FIFO
     - ``grd_async_fifo``
     - ``async_fifo``
     - Order, nothing lost or duplicated on unrelated clocks, a reset of
       either side in mid-traffic and the flush that follows.
   * - FIFO and RAM wrappers
     - ``grd_fifo``, ``grd_ram_1rw``, ``grd_ram_1r1w``
     - ``fifo``, ``ram``
     - Random traffic against a plain model, for flop and macro tilings.
   * - Loop engine (``dv/loop``)
     - ``grd_loop``
     - ``loop_*`` (random, directed, FLL, rate, backpressure, reset, lock,
       registers, small build)
     - Every update, record, record drop and reacquisition request against
       the model, round robin, one dump every 16 cycles, the 200-cycle update
       bound and the four-record FIFO. ``model_check.py`` recomputes the
       model's results in Python.
   * - Lock supervisor (``dv/loop``)
     - ``grd_loop``
     - ``lock_*`` (C/N0, phase, bit sync, false lock, bump-jumping, loss,
       ambiguity, random)
     - Loop word 0, beat 15, the update's stop and re-jump, and
       ``LOCK_STATUS`` against the lock model, with case checks against the
       stimulus.
   * - Correlation-level plant (``dv/loop/plant``)
     - ``grd_loop`` in closed loop
     - ``loop_accuracy``, ``false_lock``
     - The loop accuracy and false-lock targets, with every update checked
       against the model.
   * - Acquisition (``dv/acq``)
     - ``grd_acq`` and its FFT
     - ``acq_*``
     - The FFT bit-exact to the model and within the stated bound of
       ``numpy.fft``, searches of C/A-like and E1-like codes at even, odd
       and fractional bins in both builds, noise only, requests and their
       checks, reacquisition, abort, port down, the cache and reset.

.. list-table::
   :header-rows: 1

   * - Top-level test
     - Checks
   * - ``top_smp_basic``, ``top_smp_dc``
     - Generated samples through DC removal, blanking, requantization with
       both clamps and histograms, against the front-end model, and through a
       channel's dumps.
   * - ``top_smp_overflow``
     - FIFO overflow from a 250 MHz sample clock, the index kept exact by
       erased samples, drop counters and the time mark after a burst.
   * - ``top_timebase``
     - Tic at its period limits, PPS timing, width and re-arming, time mark
       to the sample on either reference port.
   * - ``top_port_reset``, ``top_core_reset``
     - Each port's reset alone in mid-traffic (port 0 included), a stopped
       sample clock, the core reset, failover, re-alignment, and an access in
       the first cycle after each reset.
   * - ``top_cmd_check``
     - Every reject reason on the register path, SLVERR, counters, the
       two-entry queue, and the access after a rejection.
   * - ``top_e2e``, ``top_e2e_single``
     - All 24 channels on both ports started by START at target indexes,
       RATE steps and a mode commit mid-track in both directions, every dump
       record in the ring checked against the model.
   * - ``top_e2e_reset``, ``top_dma_ring``
     - Each clock domain reset under traffic, ring full, threshold and error
       responses.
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
     - Commits frozen by a tic just after a pass was built, with ports one
       sample apart.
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
       ``IRQ_REACQ``, and the ambiguity flag through a forced false lock.
   * - ``top_cmd_ring``, ``top_cmd_ring_axi``, ``top_cmd_ring_reset``,
       ``top_cmd_epoch``
     - Ring commands with every reject reason, wrap, AXI read backpressure,
       latency and errors, a core reset in mid-fetch, the first access after
       reset, and about 1,400 RATE commands on or beside epoch vectors.
   * - ``top_vector_scalar``, ``top_vector_filter``, ``top_vector_blended``
     - Scalar loops run by the host model at 1 kHz through the command ring,
       a small vector filter steering every channel of a port, and blended
       control with a change of mode and the FLL-to-PLL handover.
   * - ``top_acq_*``
     - A search handing off to a channel that pulls in and tracks, a
       reacquisition, a full acquisition ring, a port reset during capture,
       and the search time of both builds against the formula.
   * - ``top_meas_*``
     - Tic snapshots sharing one index around starts, stops and commands, a
       port reset and a stopped clock during an open tic, a full measurement
       ring, and the large build. They fail until the measurements are
       built.

Testbench models
----------------

The signal generator produces several satellites through a 4-bit ADC, with
seeded random memory codes, BOC subcarriers, Doppler and code Doppler, data,
multipath, CW tones, pulses, noise and a sample clock with a ppm offset. The
correlation-level plant computes the band-limited two-dimensional correlation
surface by the frequency-domain method and adds noise correlated across
closely spaced taps ("Advanced Receiver Design for Modernised GNSS Signals",
section 3.2). It is needed for the loop targets only. The AXI memory adds
latency, backpressure and error responses. The host model runs scalar loops
or a small vector filter.

Cover points
------------

The cover points are reached by directed cases and checked by the tests
named. Line, branch and cover-point counts are not collected yet.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Epoch at each of the four vector positions
     - ``engine_epoch``
   * - Command on the vector that holds the epoch
     - ``engine_rate_start``, ``engine_random``
   * - Doppler through zero
     - ``engine_doppler``
   * - Data transition inside a coherent integration
     - ``top_lock_bitsync`` (started off the bit edge, then aligned)
   * - Mode switch mid-track, each direction
     - ``engine_commit``, ``top_e2e``
   * - FIFO overflow
     - ``top_smp_overflow``
   * - Each reject reason (1 to 6)
     - ``top_cmd_check``
   * - Stop reasons ``HOST``, ``OVERRUN``, ``PORT``, ``CONFIG``
     - ``top_e2e_overrun``, ``top_port_reset``, ``engine_config``,
       ``top_lock_loss``
   * - Ring full and ring error response
     - ``top_dma_ring``, ``dma``
   * - Reset of each port alone, core reset
     - ``top_port_reset``, ``top_core_reset``, ``top_e2e_reset``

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
       35, 40 and 45 dB-Hz); bias at most 0.00028 chips
   * - False-lock recovery
     - BOCs(1,1) with the false-lock multipath cases, starting 0.5 to 1 chip
       off, corrected within 200 updates in at least 95% of 200 seeded trials,
       misses printed
     - ``make false-lock``
     - missed: 142 of 200 double-estimator trials (71.0%); bump-jumping 149
       of 200, reported only
   * - Throughput
     - Large build, all 96 channels at full rate for 10 ms, no sample-buffer
       overrun
     - ``make test T=perf_large_10ms``, ``make test T=perf_loop_10ms``
     - passes; with the loops closed the worst wait for a pass is 1,505
       cycles against the budget of 3,620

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

The false-lock figure runs 200 seeded BOCs(1,1) double-estimator trials at
40 dB-Hz, each starting 0.5 to 1 chip off with a static second path of
relative amplitude 0.5 at 0.45, 0.6 or 0.7 chip ("Advanced Receiver Design for
Modernised GNSS Signals", sections 5.5 and 6.9). A trial is corrected at the
first update from which the combined range stays within a quarter sub-chip of
the truth with the ambiguity-valid flag set, to the end of its 400 updates.
Every miss is printed with its case, seed, start error and update count.

Not run yet
-----------

Line and branch coverage, with its 90% goal and the cover points above, is not
collected yet, and the formal proofs are not written. They will cover ordering
and nothing lost or duplicated in the asynchronous FIFO and the command
queues, one pass at a time per channel, and the closing of every tic, each at
a stated depth and each also written as a concurrent assertion.

The mutants in ``dv/mutants/mutants.tsv`` are deliberate test bugs, one-line
faults applied to a copy of the RTL and run against the test named for each
by ``make mutants``. Rows are drawn with ``dv/mutants/draw.sh`` and only ever
added. A row leaves the table only if it does not build or its line is gone,
and seven rows left it when the engine, the scheduler and the DMA were
restructured. Survivors that are equivalent to the design carry their reason
in the table: an eqy proof by ``dv/mutants/equiv.sh``, a waiver (at most
two), or a known survivor listed in the known issues. Of the 47 rows, 38 are
killed, M12, M15, M37 and M47 are proved equivalent, M07 and M23 are waived,
and M34, M43 and M55 are known survivors. The proofs of M12 and M15 were made
on the channel control of an earlier landing and were not run again after its
lines moved. The proofs take several minutes each and are not part of
``make ci``.

Synthesis (``make synth``) and trial layouts of the units and the small top
were run. Equivalence checking of a routed netlist and gate-level simulation
from an unknown state were not run.
