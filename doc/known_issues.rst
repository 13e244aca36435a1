Known issues
============

The block is not complete yet. Each row is a missing feature, an unmet check
or a weakness, with its reason. A test that is known to fail is listed here and in
``dv/known_failing.list``, and it stays in the suite without failing CI.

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
   * - Snapshot tokens and a stalled measurement ring
     - Notes wait in channel control for room in the assembler, so they are
       never dropped. The tokens of a pass over the tic's block cannot wait,
       and one is dropped when it finds the eight-record queue full, which
       needs the ring's writer to stall (for example on a held AXI write
       channel) while the engines deliver them.
   * - Bump-jumping false-lock recovery
     - ``make false-lock`` corrects 197 of 200 double-estimator trials
       (98.5%) within 200 updates, which meets the 95% target. Its monitor
       settings were tuned on seeds 2 to 7 of the trials and not on the
       measured seed 1. Bump-jumping, which the target does not cover,
       corrects only 149 of 200 (74.5%). Every trial that it misses starts
       0.64 to 1 chip early, and most settle on the delayed path, where
       neither the very early nor the very late tap (one sub-chip out) beats
       the prompt, so the counters never jump.
   * - Ambiguity-valid flag in bump-jumping
     - In ``make false-lock`` no double-estimator dump has the flag set on a
       combined range more than half a sub-chip off. Three bump-jumping
       trials end with the flag set about 0.9 to 1.2 chip off, on the
       delayed path of the case above, because there the prompt beats both
       bump-jumping taps. Software must not rely on the flag in
       ``TRACK_BJ`` under strong multipath.
   * - Reacquisition after failed re-jumps
     - The request's fields are checked at the loop engine for every stop
       (``lock_*``). At the top, ``top_lock_reacq`` runs a loss of lock
       through the search and the hand-off START, and
       ``top_acq_reacq_queue`` fills the queue from losses of lock. A stop
       after failed re-jumps is checked at the loop engine only, and a core
       reset with entries queued and a ``GO`` in the cycle that an entry is
       taken are not tested at the top.
   * - Symbol synchronization on overlay codes
     - ``LOCK_STATUS`` and beat 15 of the dump record have only five bits for
       ``BR``, so for an overlay longer than 32 the host computes the symbol
       start from ``OVL_OFFSET`` and ``OVL_LEN``. The search trusts a single sign change: one false change at
       the right alignment costs up to ``OVL_LEN`` slips, and a code whose
       shifted copies change sign only twice a period can pass a wrong
       alignment with a probability of about ``2^-SYM_COUNT``. The engine
       testbench sends no slips, so a slip discarded for its version, or one
       meeting an epoch-crossing code step at the same pass start, is checked
       only by the assertions of ``grd_pass_setup``.
   * - Acquisition with strong signals
     - With the default scaling a strong signal saturates the search (for
       example a BOC(1,1) signal at about 54 dB-Hz over a 1.25 ms code). The
       best cells clip, the side-peak test can fail on the main peak, and the
       best code phase can land on a side lobe. The noise floor is the mean
       of all cells, the signal's included, so it reads slightly high.
   * - ``top_e2e_single`` no longer reaches its case
     - Its stimulus built a backlog of two blocks on one channel by holding
       loop updates back through memory backpressure, which the loop engine's
       record FIFO now absorbs. ``top_e2e_backlog`` still covers the backlog.
   * - Notch filter settings while samples flow
     - A change of ``NOTCH_CFG`` reaches the filter a few cycles after the
       write, at an undefined sample. Tests set a notch before its port comes
       up, or compare only after a clear.
   * - Notch filter form
     - Each notch is a complex notch with one zero and one pole, which is
       second order as a real system (two real states). It removes a tone at
       its signed frequency without a mirror notch.
   * - Commit race test
     - ``top_commit_race`` passes, but it does not reproduce the late switch
       on the design from before the fix either, so it shows the specified
       effect point and not the fault.
   * - Command ring
     - Software has no bit that says the reader is idle, and the acquisition
       hand-off has strict priority over the ring. A ``WPTR`` past the ring
       size is taken modulo the size but not tested.
   * - Subcarrier rate on entry to the double estimator
     - The engine ignores the subcarrier rate terms in the slaved modes, so
       software must keep the subcarrier command rate at ``BOC_RATIO`` times
       the code command rate for a commit into ``TRACK_DE``.
   * - CI time
     - ``make ci`` aims at half an hour. Its last full run took 50 minutes
       on 8 cores (seven jobs) while other work loaded the machine: the
       simulator's tests 10 minutes, the Verilator runs with coverage 36,
       then synthesis lint, the formal proofs and the mutants. The builds of ``tb_acq`` and
       ``tb_top_acq`` are the longest part, because these testbenches still
       hold their cases as module tasks, which Verilator inlines into one
       function.
   * - Formal proofs that are bounded, missing or simulation only
     - ``make formal`` proves the asynchronous FIFO's order only to 44
       steps, which covers a few entries through one reset session. The ring
       writer's room rule is proved up to the first change of ``SIZE_LOG2``
       and checked after it in simulation only. The token merge's passage
       (every token out once, unchanged and in time) settled neither by PDR
       nor by BMC and runs in simulation only. The specification's 64-cycle
       bound on a tic's closing record is neither proved nor checked by a
       property. The scheduler is proved with two channels on one port.
   * - ``make pnr``, equivalence of routed netlists and gate-level simulation
       not run
     - Both tops meet 2.5 ns before layout (``make synth``), but no layout
       was run this time. A release target, the equivalence check of each
       routed netlist and a netlist simulation from an unknown state are
       still to be added.
   * - Tests left out of the Verilator runs
     - ``make test-verilator`` and ``make coverage`` run the first seed of
       each test. The tests of the large top (``perf_*``,
       ``top_commit_race_large``, ``top_large_range``,
       ``top_acq_time_large``, ``top_meas_large``) run on the simulator
       only, because Verilator takes about ten minutes to build the large
       top, so ``grd_gnss_large`` gets no coverage of its own. So do the
       acquisition engine's large-build unit tests (``acq_*_large`` on
       ``tb_acq_large.f``), whose testbench, like the measurement testbench
       before its cases moved into a class, inlines every case into one
       function and took half an hour to build with coverage, and the five
       longest top-level runs (``props_top_acq_handoff``,
       ``top_vector_filter``, ``top_vector_blended``, ``top_lock_reacq``,
       ``top_acq_reacq``), which take 5 to 15 minutes each under Verilator
       with coverage. The same builds of ``tb_acq`` and ``tb_top_acq`` still
       take 12 to 30 minutes.
   * - PPS at a reference failover
     - A failover can move the time base by one sample either way, so a PPS
       edge at that moment can move by a cycle.
   * - Power-up order of the resets
     - Each port's reset and the core reset must overlap on at least one
       sample-clock edge at power-up. Otherwise the FIFO's reset handshake
       stays unknown in four-state simulation.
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
