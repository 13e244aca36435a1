Known issues
============

Each row is an unmet check, a limit or a weakness of release 1.0, with its
reason. A test that is known to fail is listed here and in
``dv/known_failing.list`` with the verdicts it may end on, and it stays in
the suite without failing CI. Any other failure of a listed test fails CI.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Tic membership at the boundary
     - Membership follows the time base in the cycle in which channel
       control takes each stop. A testbench that does not know that cycle
       cannot predict a stop taken within a few samples of ``K``. When every
       port goes down before the time base passes ``K``, the tic closes
       without snapshots, and a channel started on a port that comes back
       can then run through ``K`` with no record for that tic. A tic fired
       in the block of an open tic (after a write of ``TIC_NEXT``) is
       skipped, because a channel takes one snapshot per pass.
   * - Code lock and the ambiguity-valid flag
     - In ``TRACK_DE`` a lock about 1.1 chip off under +0.5 at 0.6 chip
       wins about half of its dumps, because its prompt holds almost none
       of the direct path. Only code lock keeps it from confirming, so the
       flag is safe there only while ``CL_OFF`` lies above the C/N0 read at
       such a lock. The thresholds depend on the signal level, and
       ``make false-lock`` runs the specification's settings for a direct
       path at 40 dB-Hz only. A weaker direct path than the host assumed
       (35 dB-Hz against settings for 40) leaves true locks without code
       lock and without the flag, and no trial measures that.
   * - Ambiguity-valid flag
     - The flag is watched in ``TRACK_DE`` and ``TRACK_BJ`` only while
       ``FL_THR`` is not 0, so software that turns the false-lock monitor
       off gets no flag there. In ``TRACK_CONV`` with ``BOC_RATIO`` 0 the
       flag says only that there is no subcarrier ambiguity.
   * - Dump records with slow write responses
     - The record FIFO rides out a 1 us write hold at the densest dump
       pattern only while write responses return within 128 cycles of
       their burst, because each ring writer keeps at most eight bursts
       outstanding. A slower response path lowers the hold it rides out.
       No test delays responses by more than 24 cycles, and
       ``top_dump_burst`` starts its hold only at the first record of a
       burst.
   * - Symbol synchronization on overlay codes
     - At low C/N0 the search is slow on long overlays, because every
       misfit at the right alignment restarts the count of ``SYM_COUNT
       OVL_LEN`` dumps, and a false slip costs up to ``OVL_LEN`` more
       alignments. At 35 dB-Hz with ``OVL_LEN`` 100 and ``SYM_COUNT`` 2,
       ``lock_symsync_noise`` took 10,301 dumps (about 10 s at 1 ms) for
       a search with one false slip. On data, a code whose shifted copies
       change sign only twice a period can still pass a wrong alignment
       with a probability of about ``2^-SYM_COUNT``. The engine testbench
       sends no slips, so a slip discarded for its version, or one
       meeting an epoch-crossing code step at the same pass start, is
       checked only by the assertions of ``grd_pass_setup``.
   * - BOC ratios above 2 in acquisition
     - The engine searches at most four decimated samples a chip, and a BOC
       code needs two samples a sub-chip, so it refuses every request with
       ``BOC_RATIO`` above 2 with status ``BOC``. Such signals must be handed
       over from another signal. A reacquisition entry for a BOC(1,1) channel
       is refused in the same way while ``ACQ_CODE`` gives ``SPC_LOG2`` below
       2, and the channel then waits for the host's ``GO``.
   * - Noise floor with a strong signal
     - The bands leave out only each peak's own row. Code self-noise
       (about ``P0 / LEN`` per cell) and Doppler leakage into other rows
       stay in the floor, so the floor reads high next to a strong signal
       (for example 15,424 at 45 dB-Hz and 25,903 at 60 dB-Hz in the
       small build's BPSK case of ``acq_strong``).
   * - Strong-signal tracking at 45 dB-Hz at the top
     - ``top_acq_strong_*`` check the START and every record of the 45
       dB-Hz channel, but not its lock, because its pull-in takes longer
       than the run.
   * - Notch filter settings while samples flow
     - A change of ``NOTCH_CFG`` reaches the filter a few cycles after the
       write, at an undefined sample. Tests set a notch before its port comes
       up, or compare only after a clear.
   * - Notch filter form
     - Each notch is a complex notch with one zero and one pole, which is
       second order as a real system (two real states). It removes a tone at
       its signed frequency without a mirror notch.
   * - Command ring
     - The acquisition hand-off has strict priority over the ring, so a
       long run of hand-offs delays the ring's commands.
   * - CI time
     - ``make ci`` aims at half an hour and misses it. The last ``bash
       .ci/run`` on a clean clone (eight cores, seven jobs, nothing else
       running) took 72.0 minutes: lint 0.6, the simulator's tests 65.3 and
       the Verilator runs with coverage 63.9 side by side on the seven job
       slots, then the formal proofs 3.8 and the mutants 3.0. Most of it is
       the Verilator runs of the top-level tests with coverage on, of which
       the longest, ``top_array_lock`` and ``top_array_lock_raw``, took
       about 18 minutes each. Reaching the half hour needs shorter
       Verilator top-level runs or fewer of them, which was not done.
   * - Formal proofs that are bounded, missing or simulation only
     - ``make formal`` proves the asynchronous FIFO's order in full at two
       entries of one bit, and only to 44 steps at four entries, where PDR does
       not close. The ring writer's room rule is proved up to the first change
       of ``SIZE_LOG2`` and checked after it in simulation only. The token
       merge's passage is proved at two channels on two engines. With four
       engines its time bound is checked in simulation only, and the loop
       fields that the merge writes into a snapshot are left out of the proof.
       The closing record bound is checked at three channels with an
       eight-record buffer to 36 steps by BMC in CI. PDR proves it in full at
       that size in four of five runs outside CI (83 s to 342 s), but one
       beside another proof and one in ``bash .ci/run`` were still open at
       their limits, so the full proof is not part of CI. The closing record's
       counts and order at the writer are checked in simulation only. The full
       proof of the asynchronous FIFO was not shown to fail on a planted fault.
       The proof of the buffer's up state runs on the small front end with
       array mode off. Its cut task frees the notch filters, buffer RAMs,
       histograms and FIFOs, and its FIFO task keeps the real FIFOs and
       sample clocks. Array mode's up state is checked in simulation only.
   * - Mutant rows without a kill or a full-size proof
     - M104 is the table's one waived row. The reset value of the NCO's
       carrier base never reaches a valid vector, but the sequential proof of
       ``dv/mutants/equiv.sh`` also compares the vectors whose valid bit is
       low, so it cannot close. The other 108 rows are killed (91) or proved
       equivalent (17), as ``make mutants J=3`` measured in 10 minutes. M02,
       M72, M99 and M105 are out of the table because their copies do not
       build. ``make ci`` does not run the equivalence proofs again, and
       ``dv/mutants/reprove.sh`` does (see the verification plan).
   * - Layout estimate of the tops
     - Synthesis's layout estimate, which ``make synth`` prints, misses
       2.5 ns by 371 ps for the small top and 388 ps for the large top, on
       the paths from the sample-domain reset inputs ``i_smp_rst_n`` to the
       first flop of their synchronizers, whose input delay in the
       constraints leaves little of the period. The front end's
       estimate was the same before the drift check was added (370 ps
       against 369 ps by ``make synth UNIT=grd_frontend SIZE=small``). ``grd_frontend``, which carries these inputs, meets setup at
       both corners when laid out. The tops are not laid out whole, so the
       estimate has not been checked against a layout of either.
   * - Tops' margin before layout
     - The last ``make synth UNIT=grd_gnss_small SIZE=small`` meets 2.5 ns
       by 162.9 ps, on the array's weight update, and ``make synth
       UNIT=grd_gnss_large SIZE=large`` by 15.2 ps, on an engine's rate
       setup (``hand_loop_parts_r``), whose RTL did not change. A run of the
       small top one change earlier missed by 81.2 ps at the acquisition
       finish's band exclusion, whose operands are now registered a step
       ahead, and the large top met by 137.3 ps in that run. One run of the
       large top before the false-lock monitor's products were split missed
       by 6.8 ps at those products. Such paths move by 60 to 250 ps between
       nearly equal netlists, so the tops' margin is thin.
   * - Layouts not run
     - Only ``grd_meas_merge``, ``grd_code_ram`` and ``grd_frontend`` are laid
       out at the large build's sizes. ``grd_host`` at the large size has more
       pins than fit the die that 40% utilization gives, ``grd_loop`` at its
       large size was laid out alone and does not route clean (below), and
       ``grd_chan``, ``grd_acq`` and ``grd_engine`` at their large sizes were
       left out for time. The tops are laid out unit by unit, so paths between
       units are covered only by the port budgets of 20% of the period. The
       late latency of each corner's port virtual clock is the latest early
       arrival of its tree, so output hold may be a few ps optimistic. The
       equivalence proofs say nothing about the clock-domain crossings. The
       gate-level runs take the netlist before layout, without delays, with
       seed 1 only, and the large top is not simulated at gate level.
   * - Tests left out of the Verilator runs
     - ``make test-verilator`` and ``make coverage`` run the first seed
       of each test. The tests of the large top (``perf_*``,
       ``top_commit_race_large``, ``top_large_range``,
       ``top_acq_time_large``, ``top_acq_strong_bpsk_large``,
       ``top_acq_strong_boc_large``, ``top_meas_large``,
       ``top_dump_burst_large``, ``top_meas_write_hold_large``,
       ``top_meas_hold_period_large``, ``top_port_reset_large``,
       ``top_core_reset_large``, ``top_e2e_reset_large``,
       ``props_top_meas_large``, ``top_meas_drift_slow_large``,
       ``top_port_drift_fast_large``, ``top_port_drift_gap_large``,
       ``top_port_drift_burst_large``, ``top_track_bj_antiphase_large``,
       ``top_track_bj_antiphase_code_large``, ``top_port_lost_reset_large``,
       ``top_port_relost_large``, ``top_port_reedge_restart_large``,
       ``top_port_reedge_one_edge_large`` and the array tests of the
       large build) run on the
       simulator only, because Verilator takes about ten minutes to build
       the large top, so ``grd_gnss_large`` gets no coverage of its own.
       So do the strong-signal top runs (``top_acq_strong_bpsk``,
       ``top_acq_strong_boc``), which take 10 to 17 minutes each under
       Verilator with coverage, and the three longest other top-level
       runs (``top_vector_filter``, ``top_vector_blended``,
       ``top_lock_reacq``). These five stay out until a full ``make ci``
       with the shared coverage builds shows that they fit in the half
       hour.
   * - PPS at a reference failover
     - A failover can move the time base by one sample either way, so a PPS
       edge at that moment can move by a cycle.
   * - Power-up order of the resets
     - The specification requires each port's reset and the core reset to
       overlap on at least one sample-clock edge at power-up (Resets,
       Power-up). A system that breaks that rule leaves the FIFO's reset
       handshake unknown in four-state simulation, and no test powers up
       without the overlap.
   * - Time from a sample reset to the port reading down
     - The specification gives no bound. With array mode off the buffer
       has a port down about five core cycles after its reset is asserted,
       and the tests read at 60 cycles. While the array head is enabling, a port lost
       then reads up for up to about 45 cycles, until the enabling's own
       port down, which no test measures.
   * - Time mark during an erasure backlog
     - A time mark on a sample dropped at a full FIFO is lost, and after a
       long burst the FIFO keeps dropping for a few hundred sample periods.
   * - Random initial state on the simulator
     - Verilator starts every run from a random state. The simulator's random
       start is not selected from ``tests.list`` and was only run by hand.
   * - Verilator and assertions in generate loops
     - Verilator 5.052 fails a concurrent assertion using ``$past`` or
       ``|=>`` inside a generate loop of more than one iteration, so such
       assertions sit in a module instantiated per iteration.
   * - Checks missing at the top level
     - No test reaches a time base value above 2^32 samples, because the
       counter cannot be preset, so the carry into its upper half is checked
       only by reading. Two tics 100 ms apart are not run (top_timebase checks
       the 100 ms setting by one tic). The side-peak test at the top runs on
       the simulator only.
   * - Closing records behind a long queue
     - A closing record waits for the member records queued ahead of it. In the
       large build, about sixty tics closing back to back with every channel a
       member could queue more than 64 records ahead of one, past the
       specification's bound. Tics are at least a block (about 3,100 cycles)
       apart, so this cannot arise in operation, and no proof covers that size.
   * - Register files at the large size
     - The router could not reach the pins of the four 128 x 64 register
       files that held the measurement loop fields of ``grd_meas_merge`` at
       the large size cleanly, so those fields are now kept in flops.
       ``grd_meas`` is laid out at the small build's size only, where its
       record buffer takes 8 register files. At the large size it takes 16
       of 128 x 64, which were not laid out and may meet the same problem.
   * - Loop engine layout at the large size
     - ``make pnr UNIT=grd_loop SIZE=large`` leaves 3,417 router DRC
       violations at 40% utilization, 3,015 of them on M4 and 2,209 against a
       supply net, in a few columns (412 shorts, 1,314 metal spacing, 1,273
       end-of-line and 418 corner and cut spacing). Extraction then refuses the layout, so it
       has no timing or equivalence result. The unit's synthesis at that size
       meets 2.5 ns by 83.8 ps, and it routes clean at the small build's size.
       A lower utilization has not been tried, and we have not checked
       whether the violations sit at the pins of the unit's RAM macros, as
       they did in ``grd_meas_merge`` before its loop fields moved to flops.
       That run was made once, before the loop engine's done record was
       read a stage early, and was not repeated.
   * - Array pairing outside the integration rule
     - Pairing follows each element's count of its sample-clock edges. A
       sample clock that stops, skips or adds edges on one element while
       the others run, or element resets released on different edges, is
       not detected. That element's samples are then paired with the other
       elements' samples of another instant until every element is reset
       together. A stop longer than a FIFO's depth leaves every later round
       erased, with ``DROP_COUNT`` of the other elements rising, and no
       pairing error is raised.
   * - Element reset alone before a core reset
     - A core reset clears ``UNPAIRED``, but each element's count of its
       sample-clock edges runs on through it. After a reset of one element
       alone, a core reset therefore leaves the counts apart by the lone
       reset while the array reads as paired. Array mode enabled after it
       pairs that element's samples with the others' samples of another
       instant, or leaves the element dropping at a full FIFO when the tags
       differ by more than the FIFO holds. These are the faults that
       ``UNPAIRED`` is there to prevent. Software that cannot tell must reset
       every element together after a core reset before it enables array
       mode, as ``top_array_more_core_reset`` does. This follows from the
       specification and was not run in simulation.
   * - Core reset into the element write side
     - Each element's FIFO write-side reset is formed in ``grd_ingest_wr``
       from the sample reset and the core reset with logic only. The core
       reset's release passes a two-flop synchronizer in the sample domain,
       but its assertion reaches the write side asynchronously. The
       Crossings section of the architecture does not list this path, and no
       constraint or exception covers it yet.
   * - Forced stimulus in the array's fast-rate tests
     - ``top_array_fix_stale_first`` makes its pairing errors by forcing a
       tag one behind on the victim's write side, and
       ``top_array_fix_restart_disable`` forces a restart mark onto the head of
       the victim's FIFO for the decision at which ``EN`` is first seen
       cleared, because the pins cannot place one on that decision. The second
       test therefore covers the decision, not the write side's restart mark.
   * - Element reset within a core reset
     - The core sees no sample reset while it is itself in reset, so a reset
       of one element alone that lies within a core reset, or overlaps its
       end, leaves ``UNPAIRED`` clear.
   * - Array count at a failover
     - When the counting element changes, the count goes on with the new
       element's samples, so ``T`` can move one sample more or less than a
       count of the old element would, as at a port failover in array-off
       mode. While every element is in reset, which is the only way to clear
       ``UNPAIRED``, ``T`` holds and the tic and PPS wait.
   * - Beam commit dump flag
     - The engines keep only the last commit of each port. When two commits
       of one beam come less than 1,024 samples apart, a dump whose
       integration spans only the earlier one can miss ``BEAM_COMMIT``.
       Commits armed from the tic interrupt are a tic period apart, so this
       needs arms made with ``TIC_NEXT`` already passed or while ``TIC_EN``
       is clear.
   * - Arm close to a tic
     - The arm's target is ``TIC_NEXT`` when the write is accepted, and
       rounds reach the combiner a few rounds before the time base counts
       them. An arm accepted less than 64 samples before ``TIC_NEXT`` can
       find the tic's round already past the combiner and commit at the
       next round instead. The specification makes the 64 samples a rule.
   * - Reduced samples in the adaptation
     - The update and the power estimate use the elements rounded to 2^-2
       level and the beam at unit gain clamped to 128 levels. A beam whose
       unit-gain output passes 128 levels (weights near 2 on strong inputs)
       adapts on a clamped error, and elements far below a level rms are
       resolved coarsely. Neither case was measured.
   * - Spread of the nulling figures
     - ``make nulling`` measures 4 ms after the 1 ms of adaptation, to keep
       each run to a few minutes in CI. At J/N 40 dB the elements' 4-bit
       quantization noise sits some 23 dB above the thermal noise, so even
       the double-precision beam gives about -5 dB per 1 ms dump, and the
       spread of each SNR estimate over 4 ms is 0.3 to 2.3 dB against the
       0.2 dB that targets 1 and 2 ask for. At 12 ms
       (``make nulling NULLING_MS=12``, run for one and three wideband
       jammers) the spreads were 0.34 to 1.9 dB, so 0.2 dB needs about
       35 ms for the best-placed satellites and several hundred ms for
       those near a jammer's null. No such run was made. The
       ``top_array_null_*`` runs of targets 1 and 2 therefore end on the
       verdict ``MISSED spread``, which is their only accepted failure. In
       ``top_array_null_wb3_large`` one satellite also loses 1.46 dB over
       4 ms (spread 0.95 dB), and 0.44 dB over 12 ms, so that run ends on
       ``MISSED within-spread``. A loss or gain that misses its limit by its
       spread or more fails these runs.
   * - Array tests not written
     - A pairing error and a FIFO overflow on one element cannot be produced
       at the pins under the integration rule, because every element runs
       from one sample clock. ``top_array_review_pairing`` and the other
       pairing cases write one entry of an element with its tag one behind,
       and ``top_array_review_overflow`` holds an element's write side off
       for six samples, both by forcing signals inside the design.
       ``top_array_fast_array`` raises a pairing error from the pins only by
       running one element's sample clock past the integration rule, until
       its drop run saturates and its restart mark reaches the head. In
       ``top_array_review_snapshot`` the channels on every beam start from
       one START and run open loop, so their snapshots share the code phase
       whatever the beams carry. The alignment of the beams there rests on
       the dumps, which are compared with the model. The power average is
       not checked after a core reset (``top_array_more_core_reset``).
       ``top_array_extra_edge``, ``top_array_fast_off``,
       ``top_array_fast_array`` and ``top_array_enable_abort`` run on the
       small build only, and the large build's array tests are not run under
       Verilator.
   * - Lower limit of the automatic gain
     - An automatic gain never steps below -7 with four elements, or -6
       with two. At those gains even full-scale elements through weights
       near 2 keep the beam's power average below the level that steps the
       gain down, so the limit flag at -8 cannot be raised, and
       ``array_edges_gain`` checks the flag at the upper limit only.
