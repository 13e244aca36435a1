# Gridley-GNSS

Gridley-GNSS is a GNSS tracking baseband in SystemVerilog for a 400 MHz core
clock on ASAP7. It takes 4-bit complex samples from up to four front ends at
32.736 Msps, keeps them in a short circular buffer per port, and runs up to 96
tracking channels of eight complex correlators each on shared correlator
engines, one pass of 256 samples at a time. Codes are loaded into RAM by
software, the subcarrier can be tracked on its own for BOC signals, and NCO
commands carry a target sample index so that a processor can steer the
channels directly. Dumps are written to memory rings through an AXI4 master,
and the registers sit behind an AXI4-Lite slave. Hardware loop closure, lock
supervision, measurements and FFT acquisition are part of the design but not
built yet.

```
 4 x (i_smp_clk, 4-bit I/Q)       i_time_mark          o_pps
        |                              |                  ^
 +------v------------------------------v------------------+-----+
 | grd_frontend: async FIFOs, DC removal, blanking, notches,     |
 | requantization, histograms, sample buffer, time base          |
 +------------------------------+--------------------------------+
                                | 16-sample words
 +----------------+  pass  +----v--------------+  code  +--------------+
 | grd_chan       |------->| grd_engine x E    |<-------| grd_code_ram |
 | scheduler,     |<-------| NCOs, replica,    |        +--------------+
 | contexts,      |  done  | 8 complex taps    |
 | commands       |        +---------+---------+
 +----------------+                  | dumps
      ^        ^                     v
      |        +---- loop updates -- loop engine --> grd_dma --> AXI4 master
      |
 grd_host: AXI4-Lite slave, registers, o_irq
```

## Builds

| Build | Ports | Channels | Engines | FFT points |
|---|---|---|---|---|
| `grd_gnss_large` | 4 | 96 | 4 | 8,192 |
| `grd_gnss_small` | 2 | 24 | 1 | 2,048 |

## Features

| Feature | State |
|---|---|
| Per-port asynchronous FIFO, erased samples on overflow, port watchdog | built |
| DC-offset removal, pulse blanking, requantization, 16-bin histograms | built |
| Adaptive notch filters | not built yet |
| Sample buffer, 64-bit time base, tic, PPS, time mark | built |
| Scheduler and context store, passes of 256 samples | built |
| Correlator engines with NCOs, code and subcarrier replica, eight taps, epoch inside a vector | built |
| Code RAM of 64 codes of 16,384 chips, overlay codes | built |
| START, RATE and STOP commands with arrival checks, configuration commit | built |
| AXI4-Lite registers and interrupts | built |
| Dump ring through the AXI4 master | built |
| Command ring, measurement ring, acquisition ring | not built yet |
| Loop engine (discriminators, loop filters, double estimator, bump-jumping) | not built yet |
| Lock supervisor and tic measurements | not built yet |
| FFT acquisition engine | not built yet |

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | Self-checking unit and top-level tests on the simulator |
| `make test-verilator` | The same tests on Verilator, from a random initial state |
| `make elab` | Synthesis reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | Deliberate one-line RTL faults run against the tests that must catch them |
| `make snr` | Correlator SNR loss against a double-precision NumPy correlation |
| `make synth UNIT=<module> SIZE=small\|large` | Synthesis and timing at 2.5 ns on ASAP7 |
| `make ci` | `make lint`, both test targets, `make elab` and `make mutants`, as run by CI |

CI runs `bash .ci/run`, which installs what the checks use and runs `make ci`.

The tools that run each step, with their versions, are listed in
[tools/README.rst](tools/README.rst).

## Results

| Figure | Result | Measured by |
|---|---|---|
| Dumps against the model | bit-exact in every engine and end-to-end test | `make test` |
| Post-correlation SNR loss, 200 random 1 ms dumps | 0.064 dB (limit 0.15 dB) | `make snr` |
| Large build, 96 channels for 10 ms | no overrun, no drop, largest backlog one block | `make test T=perf_large_10ms` |
| Worst setup slack at 2.5 ns before layout, small top | -86.3 ps, 21 endpoints, all in the engine | `make synth UNIT=grd_gnss_small SIZE=small` |
| Worst setup slack at 2.5 ns before layout, engine at large-build sizes | -99.6 ps | `make synth UNIT=grd_engine SIZE=large` |
| Mutants | 30 rows: 24 killed, 2 proved equivalent, 2 waived, 2 known survivors | `make mutants` |

Loop accuracy and false-lock recovery wait for the loop engine. The targets,
the make target that measures each one and its result are in
[doc/verification.rst](doc/verification.rst).
Missing features and unmet checks, each with its reason, are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Documents

| Document | Contents |
|---|---|
| [doc/interface.rst](doc/interface.rst) | Ports, registers, formats, records and commands |
| [doc/units.rst](doc/units.rst) | Interfaces between the units |
| [doc/architecture.rst](doc/architecture.rst) | How the design works, memories, clocks, budgets |
| [doc/design_review.rst](doc/design_review.rst) | Failing cases found in review and their fixes |
| [doc/verification.rst](doc/verification.rst) | Test plan, cover points, targets |
| [doc/known_issues.rst](doc/known_issues.rst) | Missing features and unmet checks |
