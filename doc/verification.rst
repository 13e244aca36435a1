Verification plan
=================

The tests check the block against one transaction-level reference model,
written in SystemVerilog classes from the interface specification. The model
predicts every dump record, pass result, loop update and register response bit
for bit, and every test compares the design's outputs with it. Double-precision
NumPy and SciPy give the bounds for the accuracy targets. Expected values never
come from the design.

Tests run on fixed seeds with assertions on, under the simulator and under
Verilator, which also gives line and branch coverage. ``make test`` runs them
all, and ``make ci`` runs ``make lint``, ``make test``, ``make elab`` and
``make mutants``. Most of the tests below are still being written, and no
result is recorded here yet.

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
own. Everything else is tested at the top level, ``grd_gnss`` in both builds.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Device under test
     - Test
     - Checks
   * - Engine
     - ``grd_engine``
     - planned
     - Random passes from the model, including epochs at every vector
       position, commands, commits, loop updates and code steps. Dumps and
       pass results bit-exact to the model. The same dumps feed the SNR
       measurement of ``make snr``.
   * - Asynchronous FIFO
     - ``grd_async_fifo``
     - ``async_fifo``
     - Order, nothing lost or duplicated, full and empty on unrelated
       clocks, a reset of either side in mid-traffic and the flush that
       follows.
   * - RAM wrappers
     - ``grd_ram_1rw``, ``grd_ram_1r1w``
     - planned
     - Random reads and writes against a plain array, for flop and macro
       tilings, including a read and a write of one address in one cycle.
   * - Loop engine
     - not built yet
     - 
     - Updates against the model, and the loop accuracy and false-lock
       targets on the correlation-level plant.

.. list-table::
   :header-rows: 1

   * - Top-level test
     - Checks
   * - Sample path
     - Generated 4-bit samples through DC removal, blanking, requantization,
       histograms and the buffer, FIFO overflow from a fast sample clock,
       time base, tic, PPS and time mark.
   * - Command checks
     - Every reject reason from the register path, SLVERR and counters, the
       two-entry queue, STOP flushing it, and the access after a rejection.
   * - End-to-end dumps
     - START, RATE, STOP and commits on several channels and ports, dump
       records read from the ring in an AXI memory with latency,
       backpressure and error responses, all against the model.
   * - Resets
     - Each port's reset alone and the core reset, in mid-traffic, with an
       access in the first cycle after each reset ends.
   * - Random initial state
     - Every flop and RAM starts random. After reset every control output is
       known and the design runs as from a clean start.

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

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Epoch at each of the four vector positions
     - engine testbench, end-to-end dumps
   * - Command on the vector that holds the epoch
     - engine testbench, end-to-end dumps
   * - Doppler through zero
     - engine testbench, end-to-end dumps
   * - Data transition inside a coherent integration
     - engine testbench
   * - Mode switch mid-track, each direction
     - engine testbench, end-to-end dumps
   * - FIFO overflow
     - sample path
   * - Each reject reason (1 to 6)
     - command checks
   * - Each stop reason (``HOST``, ``OVERRUN``, ``PORT``, ``CONFIG``,
       ``LOCK``)
     - end-to-end dumps, resets (``LOCK`` needs the loop engine)
   * - Ring full
     - end-to-end dumps
   * - Ring error response
     - end-to-end dumps
   * - Reset of each port alone
     - resets
   * - Core reset
     - resets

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
     - none yet
   * - Correlator accuracy, SNR
     - At most 0.15 dB post-correlation SNR loss against a double-precision
       NumPy correlation of the same samples, over 200 random dumps
     - ``make snr``
     - none yet
   * - Loop accuracy
     - At 35, 40 and 45 dB-Hz with 1 ms updates over 20,000 updates, code
       jitter within 0.5 dB of double precision and double-estimator bias
       without multipath below 0.002 chips
     - none, the loop engine is not built
     - not measured
   * - False-lock recovery
     - BOCs(1,1) with the false-lock multipath cases, starting 0.5 to 1 chip
       off, corrected within 200 updates in at least 95% of 200 seeded trials,
       misses printed
     - none, the loop engine is not built
     - not measured
   * - Throughput
     - Large build, all 96 channels at full rate for 10 ms, no sample-buffer
       overrun
     - a 10 ms run of the large build (about 4 million core cycles), with no
       make target yet
     - not yet run

Not run yet
-----------

Line and branch coverage, with its 90% goal and the cover points above, is not
collected yet. The formal proofs are not written. They will cover ordering and
nothing lost or duplicated in the asynchronous FIFO and the command queues,
one pass at a time per channel, and the closing of every tic, each at a stated
depth and each also written as a concurrent assertion.

The 30 mutants are deliberate test bugs, one-line faults applied to a copy of
the RTL and run against the test named for each. A unit's share runs once its
own tests pass. The mutants of units that have not landed have not been run.
Synthesis of the full design and place and route are not run yet.
