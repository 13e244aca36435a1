# Gridley-GNSS

Gridley-GNSS is a GNSS tracking and acquisition baseband in SystemVerilog for
a 400 MHz core clock on ASAP7. It takes 4-bit complex samples from up to four
front ends at 32.736 Msps, cleans them of DC, pulses and CW tones, keeps them
in a short circular buffer per port, and runs up to 96 tracking channels of
eight complex correlators each on shared correlator engines, one pass of 256
samples at a time. A shared loop engine closes every channel's carrier, code
and subcarrier loops in hardware, with the double estimator or bump-jumping
for BOC signals and a lock supervisor. A processor can instead steer the
channels through NCO commands with target sample indexes, from registers or a
command ring in memory. An FFT acquisition engine searches code phase and
Doppler and can start a channel itself. Records go to memory rings through an
AXI4 master, and the registers sit behind an AXI4-Lite slave. At every tic
each running channel is snapshot at the tic's sample index, and the tic's
record set goes to a measurement ring. In array mode the ports become the
elements of one antenna array, and each port's buffer carries a beam formed
from every element with adaptive power-inversion weights, to null jammers.

```
 4 x (i_smp_clk, 4-bit I/Q)       i_time_mark          o_pps
        |                              |                  ^
 +------v------------------------------v------------------+-----+
 | grd_frontend: async FIFOs, pairing, DC removal, blanking,     |
 | array combiner, 2 notches, requantization, histograms,        |
 | sample buffer, time base                                      |
 +------+-----------------------+--------------------------------+
        | written samples       | 16-sample words
        v                       v
 +------------+  +--------------+   pass  +-----------------+ code +--------------+
 | grd_acq    |  | grd_chan     |-------->| grd_engine x E  |<-----| grd_code_ram |
 | decimator, |  | scheduler,   |<--------| NCOs, replica,  |      +--------------+
 | FFT search |  | contexts,    |  done   | 8 complex taps  |            ^
 +--+------+--+  | commands     |         +--------+--------+            |
    |      |     +--------------+                  | dumps               |
    |      |       ^    ^    ^ loop updates        v                     |
    |      |       |    |    +----------- grd_loop: discriminators,      |
    |      |       |    |                 filters, lock supervisor       |
    |      |       |    | hand-off, ring commands  | dump records        |
    |      +-------+----+----------------- grd_dma, grd_cmd_reader <-> AXI4 master
    | acq records                                                        |
    +---------------------> grd_dma                                      |
 grd_host: AXI4-Lite slave, registers, o_irq ----------- host window ----+
```

## Builds

| Build | Ports | Channels | Engines | FFT points |
|---|---|---|---|---|
| `grd_gnss_large` | 4 | 96 | 4 | 8,192 |
| `grd_gnss_small` | 2 | 24 | 1 | 2,048 |

## Features

| Feature | State |
|---|---|
| Per-port asynchronous FIFO, erased samples on overflow, port watchdog, a drift check that takes a port more than a block off the time base down and brings it back re-aligned (`DRIFT`), a port that comes up only with a sample taken after its last down and never while its reset is seen | built |
| DC-offset removal, pulse blanking, requantization, 16-bin histograms | built |
| Two adaptive notch filters per port | built |
| Sample buffer with a stale check against the highest block written, 64-bit time base, tic, PPS, time mark | built |
| Scheduler and context store, passes of 256 samples | built |
| Correlator engines with NCOs, code and subcarrier replica, eight taps, epoch inside a vector, adaptive tap spacing, subcarrier hand-over from the code on entry to the double estimator | built |
| Code RAM of 64 codes of 16,384 chips, overlay codes | built |
| START, RATE and STOP with arrival checks, configuration commit, a START below its port's come-up index overruns | built |
| Loop engine: Costas PLL, FLL with handover, second- and third-order carrier filters, dot-product and normalized code and subcarrier discriminators, double estimator with DLL-to-SLL correction, adaptive spacing and four-point discriminators, bump-jumping, scalar, vector and blended control | built |
| Lock supervisor: C/N0, phase and code lock, bit synchronization, symbol synchronization on overlay codes with slips on misfits in two symbols and the symbol start in `LOCK_SYNC`, false-lock monitor in both BOC tracking modes that compares the prompt's two sides in phase (`FL_RATIO`, `FL_SKEW`), with re-jump, stop and reacquisition request, ambiguity-valid flag on that evidence and code lock, cleared on the dump that spans a host code step (`HOST_STEP`) | built |
| Command ring reader with an idle bit and a write-pointer range check, and command sources (registers, acquisition hand-off, ring) | built |
| FFT acquisition engine with cached code spectra, block-exponent scaling, hand-off and reacquisition queue; BOC searches below two samples a sub-chip refused with status `BOC` | built |
| AXI4-Lite registers and interrupts, dump and acquisition rings, a dump record FIFO that rides out a 1 us write stall | built |
| Tic measurements: snapshots at the tic's sample index, membership in sample time, stop notes, assembler with a record buffer for every member of the open tics, and measurement ring | built |
| Array mode: element pairing by sample-clock edge tags with unpaired tracking and pairing errors, one index a round, a time base that keeps its period while the array is down | built |
| Array combiner: one beam per port, fixed, adaptive (delayed-LMS power inversion) or frozen, with a peak-holding power estimate, saturating weights, fixed or automatic power-of-two beam gains, covariance over a window, and host shadows committed at a tic with `BEAM_COMMIT` on the spanning dumps | built |

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | Self-checking unit and top-level tests on the simulator, with the loop and false-lock targets |
| `make test-verilator` | The first seed of each test on Verilator, from a random initial state; the large top's tests, the strong-signal acquisition runs at the top and three other long top-level runs are left to the simulator |
| `make coverage` | The Verilator tests with line, branch and cover-point coverage, checked against 90% and the test plan's cover points |
| `make elab` | Synthesis reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of ordering, loss, ownership and progress in the FIFOs, command sources, ring writer, DMA, scheduler, measurement assembler and token merge, of one tag and one index in every slot of an array round, and of the sample buffer's up state against the ingest's |
| `make mutants` | Deliberate one-line RTL faults run against the tests that must catch them |
| `make snr` | Correlator SNR loss against a double-precision NumPy correlation |
| `make loop-accuracy` | Loop jitter and bias on the correlation-level plant against the same loops in double precision, with the ambiguity-valid flag checked on every dump |
| `make false-lock` | False-lock recovery on the correlation-level plant, 200 seeded trials in each BOC tracking mode and 200 double-estimator trials with four-point discriminators, with the ambiguity-valid flag checked on every dump |
| `make nulling` | Beam 0's post-correlation SNR against a double-precision power-inversion beam of the same samples, its gain over the reference element and its settling after a jammer switches on; `NULLING_MS=N` measures N ms instead of 4 |
| `make synth UNIT=<module> SIZE=small\|large` | Synthesis and timing at 2.5 ns on ASAP7 |
| `make pnr UNIT=<module> SIZE=small\|large` | Synthesis, placement and routing of one unit at the WC and BC corners of ASAP7, the layout checks and the equivalence of the routed netlist with its RTL; without UNIT, every unit at its small-build size and `grd_meas_merge`, `grd_code_ram` and `grd_frontend` at their large-build size (14 layouts) |
| `make gate-xstart` | The synthesized small top reset from unknown values, every control output checked in each cycle after reset |
| `make gate-e2e` | `top_e2e` on the synthesized small top with the platform's cell models |
| `make ci` | `make lint`, `make test`, `make coverage`, `make elab`, `make formal` and `make mutants`, as run by CI: the two test steps share `J` job slots beside lint and synthesis lint, then the proofs and the mutants follow, with each step's log, its wall-clock time and the total |

CI runs `bash .ci/run`, which installs what the checks use and runs `make ci`.

The tools that run each step, with their versions, are listed in
[tools/README.rst](tools/README.rst).

## Release 1.0 and array mode

This is release 1.0 of the block with the array mode added. Every feature in
the table above is built and checked at the top level. The known issues
list no data loss, corruption or hang inside the specification's rules,
but array mode pairs the elements wrongly, with no status, when one
element's sample clock breaks the integration rule or when a core reset
follows a lone element reset without every element then being reset
together. Both tops meet 2.5 ns before layout,
and each of the 14 layouts of `make pnr` passes every check with its routed
netlist proved equal to its RTL. The array mode misses the spread condition
of two of its targets: over the 4 ms that `make nulling` measures, the SNR
estimates spread by more than the 0.2 dB that targets 1 and 2 ask for, so
those runs end on their own verdict, `MISSED spread`, the only failure that
the known-failure list accepts for them (see the known issues).

Every sample clock must come from one frequency reference. The
specification's Ports section gives that rule, and its Sample path and
Resets sections give what a port does when a clock breaks it.

What was run on this RTL:

- `bash .ci/run` on a clean clone (`make ci`) of the tree before the last
  documentation changes took 72.0 minutes and passed: lint, elab, the
  simulator's tests and the Verilator runs with coverage, the formal proofs
  and the mutants. Of 775 test runs on the two simulators, 767 passed and 8
  were the nulling runs' known failures.
- `make synth` of both tops, `make pnr UNIT=<unit> SIZE=<build>` of
  `grd_frontend` at both sizes and of `grd_acq`, `make gate-xstart` and
  `make gate-e2e`, on the same RTL. The other eleven layouts of `make pnr`
  are of units whose RTL is unchanged since they were laid out. `make pnr`
  without UNIT runs the 14 layouts in turn and was not run as one command.
- `make mutants MUTANTS=dv/mutants/fixes.tsv`: the old lines of the fixes,
  F01 to F15, all killed.

What was not run: layouts of the other units at the large build's sizes
(`grd_loop` at its large size was laid out once and does not route clean,
see the known issues) and of the tops whole, and gate-level runs of the
large top. The equivalence proofs of the mutant table (`dv/mutants/reprove.sh`)
were not rerun, and are not part of `make ci`.

## Results

| Figure | Result | Measured by |
|---|---|---|
| Dumps, loop updates and records against the model | bit-exact in every engine, loop engine and top-level test that passes | `make test` |
| Post-correlation SNR loss, 200 random dumps of 512 samples to 20 ms | 0.011 dB (limit 0.15 dB) | `make snr` |
| Code jitter against double precision, 35, 40 and 45 dB-Hz, 20,000 updates | within 0.022 dB in every case (limit 0.5 dB) | `make loop-accuracy` |
| Double-estimator bias without multipath | at most 0.00028 chips (limit 0.002) | `make loop-accuracy` |
| False-lock recovery, BOCs(1,1), 200 trials per mode over five one-path multipath cases (+0.5 at 0.45, 0.6, 0.7 and 0.85 chip, -0.5 at 0.75 chip), starts 0.5 to 1 chip off, the specification's monitor settings | double estimator 97.5%, bump-jumping 97.0% corrected within 200 updates (target 95% each, seed 1); no dump with the ambiguity-valid flag set half a sub-chip or more off, at a direct path of 40 dB-Hz | `make false-lock` |
| The same double-estimator trials with four-point discriminators | 97.5% corrected within 200 updates (printed, not held to a target); no dump with the ambiguity-valid flag set half a sub-chip or more off | `make false-lock` |
| Bump-jumping channels started 0.55 to 0.85 chip late under a second path of -0.5 at 0.75 chip | the ambiguity-valid flag is never set on a range half a sub-chip or more off, in both builds | `make test T=top_track_bj_antiphase,top_track_bj_antiphase_large,top_track_bj_antiphase_recommended` |
| A port 6% fast, a port 6% slow at a tic, a burst of fast edges | the port goes down with `DRIFT` and comes back re-aligned, channels started on it afterwards run without overrun, and the other port's channels at the tic do not overrun, in both builds | `make test T=top_port_drift_fast,top_meas_drift_slow,top_port_drift_burst` (and `_large`) |
| A START that waited across its port's down and up, target below the come-up index | the pass overruns, no dump, in both builds | `make test T=top_port_drift_gap,top_port_drift_gap_large` |
| Bump-jumping channel given a one-chip code step in mid-track | the ambiguity-valid flag is clear on the dump that spans the step, and the monitor re-jumps to the right peak | `make test T=top_track_bj_code_step` |
| BOC(1,1) search at two samples a chip | refused with status `BOC` in both builds, by `GO` and by a reacquisition entry | `make test T=top_acq_boc_rule,top_acq_boc_rule_large` |
| Symbol synchronization at 35 dB-Hz, overlays of 25 and 100 | every search within the specification's bound; 4 false slips in 19,305 counting dumps at the right alignment (specification's figure 19.8) | `make test T=lock_symsync_noise` |
| Large build, 96 channels for 10 ms with the loops closed | no overrun, no drop, worst wait for a pass 1,506 cycles (budget 3,620) | `make test T=perf_loop_10ms` |
| CW tone on one port, notch at radius 6 | 37.9 dB down, as the double-precision model | `make test T=top_notch_one` |
| Acquisition search time, C/A-like code | 199,994 cycles small, 107,140 large, inside the specification's formula | `make test T=top_acq_time,top_acq_time_large` |
| Acquisition of strong signals, BPSK and BOC(1,1) at 45, 55 and 60 dB-Hz | no clipped cell, code phase and Doppler found, side-peak test passed on the BOC main peak, in both builds | `make test T=acq_strong,acq_strong_large` |
| Records under write backpressure, write channel held for a 1 ms tic period | every snapshot and dump record delivered, in both builds | `make test T=top_meas_hold_period,top_meas_hold_period_large,top_dump_burst,top_dump_burst_large` |
| Nulling target 1: SNR of beam 0 against the double-precision power-inversion beam, 1 ms after identity weights, every 45 dB-Hz satellite 30 degrees or more from the jammers | **missed on the estimate spread**: losses -0.37 to 0.90 dB for one and two wideband jammers and CW jammers at J/N 30 and 40 dB, and up to 1.46 dB for three wideband jammers (0.44 dB over 12 ms), within 1 dB but with spreads of 0.4 to 2.9 dB over 4 ms against the 0.2 dB asked for | `make nulling` (4 ms), `make nulling NULLING_MS=12` |
| Nulling target 2: gain over the reference element, one wideband jammer at J/N 40 dB | 15.7 to 22.0 dB over the four satellites (target 15 dB), **missed on the estimate spread** (0.7 to 2.3 dB over 4 ms) | `make nulling` |
| Nulling target 3: beam 0's output power after a jammer at J/N 40 dB switches on | within 1 dB of its final value 0.031 ms after the switch (target 1 ms) | `make nulling` |
| Channel at 50 dB-Hz through a jammer at J/N 30 dB switched on mid-track | keeps code and phase lock on an adaptive beam 0 and loses them on the raw element, in both builds | `make test T=top_array_lock,top_array_lock_raw,top_array_lock_large,top_array_lock_raw_large` |
| Worst setup slack at 2.5 ns before layout, small top | +162.9 ps, no failing endpoint, 564,319 cells (worst path in the array's weight update) | `make synth UNIT=grd_gnss_small SIZE=small` |
| Worst setup slack at 2.5 ns before layout, large top | +15.2 ps, no failing endpoint, 1,276,454 cells (worst path in an engine's rate setup, see the known issues) | `make synth UNIT=grd_gnss_large SIZE=large` |
| Gate level, small top from unknown values | 13 control outputs known in each of 4,096 cycles after reset | `make gate-xstart` |
| Gate level, `top_e2e` on the synthesized small top | passes, 67 dump records checked, 198,677 core cycles (seed 1) | `make gate-e2e` |
| Layout of the units at WC and BC | all 14 layouts pass every check, with every routed netlist proved equal to its RTL (table below) | `make pnr UNIT=<unit> SIZE=<build>` |
| Formal proofs at small sizes | 30 tasks pass: 16 full proofs (among them the sample buffer's up state against the ingest's, with cut and with real FIFOs, the asynchronous FIFO at two entries, the scheduler on two ports, the token merge's passage at two channels on two engines and one tag and one index in every slot of an array round), 2 bounded (the four-entry asynchronous FIFO to 44 steps, the closing record's 64-cycle bound at three channels to 36 steps), 12 cover tasks | `make formal` |
| Line and branch coverage of the Verilator runs | 98.5% of lines (9,637 of 9,782), 98.2% of branches (2,727 of 2,776), goal 90%, all 40 cover points hit, over all 252 runs | `make coverage` |
| Mutants (deliberate test bugs) | 109 rows: 91 killed, 17 proved equivalent, 1 waived, none surviving | `make mutants` |
| CI time, eight cores, seven jobs | 72.0 minutes (aim 30), every step passed | `make ci` |

### Layout of the units

The tops are too large to lay out whole, so each unit that `grd_gnss`
instantiates is laid out on its own at its build's parameters
(`syn/units.list`), at the slow (WC) and fast (BC) ASAP7 corners with a
2.5 ns core clock, each corner timed in a mode of its own. Every row was
measured by `make pnr UNIT=<unit> SIZE=<build>` with the constraints and
settings of `syn/`, the rows of `grd_frontend` and `grd_acq` on this RTL
and the others on the same RTL of their units. `grd_chan` takes a 5 um halo around its context macros, which
its global routing needed. Cells are synthesized and routed, the routed count
without fill and tap cells. Slacks are in ps. Only `grd_meas_merge`,
`grd_code_ram` and `grd_frontend` are laid out at the large build's sizes.

| Unit | Build | Cells | WC setup | WC hold | BC setup | BC hold | Routing and DRC | Crossings | Equivalence |
|---|---|---|---|---|---|---|---|---|---|
| `grd_cmd_src` | small | 1,232 / 2,905 | +1329.7 | +59.2 | +1389.5 | +20.2 | all routed, 0 | none | proved |
| `grd_meas` | small | 6,234 / 8,667 | +313.4 | +41.8 | +874.2 | +16.2 | all routed, 0 | none | proved |
| `grd_host` | small | 6,439 / 10,719 | +1285.5 | +65.9 | +1381.3 | +17.3 | all routed, 0 | none | proved |
| `grd_dma` | small | 18,632 / 23,737 | +238.4 | +53.8 | +864.9 | +21.6 | all routed, 0 | none | proved |
| `grd_code_ram` | small | 4,160 / 7,621 | +1046.9 | +65.6 | +1297.8 | +24.2 | all routed, 0 | none | proved |
| `grd_meas_merge` | small | 30,432 / 34,045 | +843.6 | +51.1 | +1317.9 | +21.4 | all routed, 0 | none | proved |
| `grd_frontend` | small | 72,671 / 81,384 | +482.1 | +50.1 | +1252.5 | +16.0 | all routed, 0 | 30 inputs, longest 695.8 of 2,500 | proved |
| `grd_chan` | small | 67,446 / 83,502 | +553.3 | +43.8 | +1171.6 | +16.6 | all routed, 0 | none | proved |
| `grd_acq` | small | 81,569 / 90,227 | +546.6 | +36.9 | +1202.0 | +16.2 | all routed, 0 | none | proved |
| `grd_engine` | small | 133,195 / 153,956 | +469.4 | +45.9 | +1156.1 | +13.9 | all routed, 0 | none | proved |
| `grd_loop` | small | 155,252 / 177,526 | +403.1 | +44.8 | +1195.3 | +16.8 | all routed, 0 | none | proved |
| `grd_meas_merge` | large | 112,604 / 124,456 | +687.1 | +47.0 | +1153.8 | +19.6 | all routed, 0 | none | proved |
| `grd_code_ram` | large | 4,967 / 10,833 | +686.7 | +50.8 | +1162.1 | +25.0 | all routed, 0 | none | proved |
| `grd_frontend` | large | 122,017 / 143,069 | +494.7 | +49.6 | +1250.0 | +17.1 | all routed, 0 | 60 inputs, longest 931.6 of 2,500 | proved |

The crossing check allows a synchronizer path's required time 20 ps past the
2,500 ps bound, for the capture flop's setup time, which the slow corner
gives as negative for some flops. No path of the last layouts needed it.

The targets, the make target that measures each one and its result are in
[doc/verification.rst](doc/verification.rst). Missing features and unmet
checks, each with its reason, are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Documents

| Document | Contents |
|---|---|
| [doc/interface.rst](doc/interface.rst) | Ports, registers, formats, records, commands, loop engine, lock supervisor, acquisition |
| [doc/units.rst](doc/units.rst) | Interfaces between the units |
| [doc/architecture.rst](doc/architecture.rst) | How the design works, memories, clocks, budgets |
| [doc/design_review.rst](doc/design_review.rst) | Failing cases found in review and their fixes |
| [doc/verification.rst](doc/verification.rst) | Test plan, cover points, targets |
| [doc/known_issues.rst](doc/known_issues.rst) | Missing features and unmet checks |
