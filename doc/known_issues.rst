Known issues
============

The block is not complete yet. Each row is a missing feature or an unmet
check, with its reason. A test that is known to fail is listed here and in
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
   * - Coverage, formal and the 30 mutants not complete
     - Coverage and formal join once every unit runs at the top level, and a
       unit's mutants run only once its own tests pass.
   * - Large-build throughput run not yet timed
     - It needs the large build to simulate end to end.
   * - Place and route not yet run
     - It runs for a release, outside the per-landing checks.
