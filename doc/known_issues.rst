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
   * - Tic measurements not built
     - The specification (section Measurements and the measurement record)
       and the assembler ``grd_meas`` with its loop-field table
       ``grd_meas_loop`` exist, but the engine's snapshot at the tic's vector,
       the membership point, the stop notes and the wiring in ``grd_gnss`` do
       not. No measurement record is written, and ``top_meas_*`` fail: they
       find no closing record.
   * - False-lock recovery target missed
     - ``make false-lock`` corrects 142 of 200 double-estimator trials (71.0%)
       within 200 updates, against the 95% required, and bump-jumping 149 of
       200. The design and the model agree on every update, so the shortfall
       is in the specified monitor. It picks the re-jump side from the single
       dump that crosses the threshold, which near the noise floor often jumps
       away from the truth, and its side taps share the prompt's subcarrier
       phase, so when the code is 0.6 to 0.9 chip off every tap is weak and
       some false locks are never seen. The settings were tuned on seed 1
       only.
   * - Ambiguity-valid flag set on a wrong range
     - In ``make false-lock``, 38 of the 58 double-estimator trials that are
       not corrected end with the ambiguity-valid flag set while the combined
       range is still more than a quarter sub-chip off (for example 0.73 chip),
       and bump-jumping trials that never jump do the same. The flag only
       waits for a period without a jump, correction or suspicion, so a false
       lock that the monitor never suspects is confirmed. This is the case the
       flag exists to prevent, so software must not rely on it until the
       monitor is improved.
   * - Reacquisition request contents
     - The loop engine's request now carries the port, code slot, ``LEN`` and
       BOC parameters of the stopping dump to the acquisition engine's queue,
       but no test checks those fields or a search started from the lock
       supervisor's request.
   * - Symbol synchronization on overlay codes
     - The lock supervisor finds the data bit edge, but it does not search the
       overlay code's phase. Software finds ``OVL_OFFSET`` from the prompt
       signs in the dump records.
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
   * - Mutant rows M34, M43 and M55 survive
     - M34 looks equivalent (it changes an absolute value only at zero), but
       eqy did not finish within 25 minutes. M43 changes the side-peak test
       only for a best peak within one lag of the last usable lag, which no
       search places there. M55 drops bit 63 of a ring command's target, and
       no test sends such a target. Each is marked known in the table.
   * - Line and branch coverage and formal proofs not run
     - They join the checks once every unit runs at the top level, which
       waits for the measurements.
   * - ``make pnr``, equivalence of routed netlists and gate-level simulation
       not run
     - Both tops meet 2.5 ns before layout (``make synth``), but no layout
       was run this time. A release target, the equivalence check of each
       routed netlist and a netlist simulation from an unknown state are
       still to be added.
   * - Large-build tests on Verilator
     - Building the large top takes longer than the 900 s test limit under
       load, so ``perf_large``, ``perf_large_10ms``, ``perf_loop``,
       ``perf_loop_10ms``, ``top_commit_race_large``, ``top_large_range``,
       ``top_acq_time_large`` and ``top_meas_large`` run on the simulator
       only.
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
