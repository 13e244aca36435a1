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
   * - Loop engine not built
     - It comes after the one-engine top level, epoch splitting and context
       switching, so no loop is closed in hardware yet.
   * - Lock supervisor not built
     - It runs in the loop engine's pipeline and waits for it.
   * - Measurements not built
     - The tic snapshot and its assembler come with the lock supervisor, so
       no measurement record is written.
   * - Acquisition engine not built
     - It is built last, so channels start only by a START from the host.
   * - Notch filters not built
     - They are built after the tracking path, and samples pass them
       unchanged whatever ``NOTCH_EN`` holds.
   * - Command ring reader not built
     - The DMA rings come last, so commands are issued only through the
       command registers.
   * - Measurement and acquisition rings not built
     - There are no measurement or acquisition records to carry yet.
   * - Loop words in dump records are zero
     - They are written by the loop engine.
   * - Every loop update is empty
     - The top answers each dump with an empty update until the loop engine
       exists, so loop terms stay zero in every control mode.
   * - Loop accuracy and false-lock recovery targets not measured
     - Both need the loop engine.
   * - Line and branch coverage and formal proofs not run
     - They join the checks once every unit runs at the top level.
   * - Timing of the engine before layout
     - After two attempts ``make synth UNIT=grd_gnss_small SIZE=small`` gives
       -86.3 ps on 21 endpoints at 2.5 ns before layout repair, all in the
       engine (pass setup and replica index stages), and
       ``make synth UNIT=grd_engine SIZE=large`` gives -99.6 ps. The large
       top was last synthesized before the engine's timing changes, at
       -316 ps. Trial layouts of every unit and of the small top, from earlier
       RTL, met 2.5 ns at the slow corner. The large top has not been laid
       out.
   * - Mutant rows M26 and M29 survive
     - M29 changes a reset value that no pass ever uses, which makes it a
       third equivalent row where the rule allows two waivers, and eqy cannot
       prove a changed reset value. M26 delays an overlay fetch of the new
       configuration after a commit. ``engine_commit_ovl`` steps back across
       the switch epoch under a changed overlay and still does not catch it,
       and the row is neither killed nor shown equivalent. Both are marked
       known in the table and do not fail ``make mutants``.
   * - ``ENGINE_STALLS`` not read by any test
     - The register was added late, and no test stalls an engine's dump
       FIFO at the top level and reads it back.
   * - ``make pnr``, equivalence of routed netlists and gate-level simulation
       not run
     - The layout trials were run by hand from ``syn/config.mk``. A release
       target, the equivalence check of each routed netlist and a netlist simulation from an
       unknown state are still to be added.
   * - SNR loss of short dumps
     - ``make snr`` measures 1 ms dumps. With 64 us dumps at 160 Hz Doppler one
       seed's 200 dumps showed 0.22 dB, because the sine table's phase error
       changes from dump to dump and the estimate counts it as noise.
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
   * - Commit built just before its tic
     - A pass set up just before the tic that freezes a commit carries no
       commit, so the switch moves one integration later. It needs ports that
       differ by a sample.
   * - Random initial state on the simulator
     - Verilator starts every run from a random state. The simulator's random
       start is not selected from ``tests.list`` and was only run by hand.
   * - Verilator and assertions in generate loops
     - Verilator 5.052 fails a concurrent assertion using ``$past`` or
       ``|=>`` inside a generate loop of more than one iteration, so such
       assertions sit in a module instantiated per iteration.
   * - Out-of-range reads in synthesis
     - Synthesis warns that reads in ``grd_sched``, ``grd_cfg_store``,
       ``grd_vtrk`` and ``grd_chan`` can pass the end of their arrays.
       Simulation gives X there and the netlist any value. The indexes are
       not checked further.
