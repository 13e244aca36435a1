Gridley-GNSS architecture
=========================

Gridley-GNSS is a tracking baseband for a multi-band GNSS receiver. Samples
from up to four front ends cross into the 400 MHz core clock, are cleaned and
requantized, and are written into a small circular buffer per port. A few
correlator engines share the channels between them and visit each channel in
passes of 256 samples. Between passes a channel's whole state sits in SRAM, so
one engine serves 24 channels and every channel moves through the buffer at
its own pace. Dumps go to memory through an AXI4 master, and software reaches
the registers through an AXI4-Lite slave.

What is seen at the ports and registers is specified in
``doc/interface.rst``, and the signals between the units in
``doc/units.rst``. This document explains how the pieces fit and why they are
sized as they are.

.. code-block:: text

     i_smp_clk[p], 4-bit I/Q, i_time_mark
          |
   +------v------------------------ grd_frontend -----------------------+
   | async FIFO -> DC removal -> blanking -> notch x2 -> requantize      |
   | 16 per port   one pipeline, four-slot round robin       histograms  |
   |                               |                                     |
   | sample buffer, 1,024 samples per port   time base, tic, PPS, mark   |
   +-------------------------------+-------------------------------------+
                                   | 16-sample words, engine e in slot e
                                   v
   +------ grd_chan ------+ pass +-- grd_engine x E --+ code +--------------+
   | scheduler, contexts, |----->| NCOs, replica,     |<-----| grd_code_ram |
   | configuration,       |<-----| wipe-off, 8 taps   |      +--------------+
   | commands             | done +--------------------+             ^
   +----------------------+               | dumps                   |
      ^           ^                       v                         |
      |           +-- loop updates -- loop engine --> grd_dma --> AXI4 master
      |                                                             |
   grd_host: AXI4-Lite slave, registers, o_irq ----- host window ---+

Builds
------

One top module, ``grd_gnss``, takes the port, channel, engine and FFT sizes as
parameters, and two wrappers set them. The large build has four ports, 96
channels and four engines. The small build has two ports, 24 channels and one
engine. Channel ``c`` always runs on engine ``c mod NUM_ENGINES``, so every
engine owns 24 channels in both builds and a channel is never wanted by two
engines at once.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - Front end
     - ``grd_frontend``
     - ``grd_ingest`` (FIFOs, DC removal, blanking, requantization,
       histograms), ``grd_sbuf`` (sample buffer) and ``grd_timebase``
   * - Channel control
     - ``grd_chan``
     - Scheduler, context store, configuration store with shadows, command
       checks and queues, commit
   * - Correlator engine
     - ``grd_engine``
     - NCOs, code and subcarrier replica, carrier wipe-off, eight complex
       taps, dump FIFO
   * - Code RAM
     - ``grd_code_ram``
     - 64 code slots of 16,384 chips and the arbiter
   * - Host
     - ``grd_host``
     - AXI4-Lite slave, global registers, sticky status, interrupt
   * - DMA
     - ``grd_dma``
     - AXI4 master, record rings, command ring reader (``grd_cmd_reader``)
       and the command-source arbiter (``grd_cmd_src``)
   * - Loop engine
     - ``grd_loop``
     - Discriminators, loop filters, double estimator and bump-jumping, and
       the lock supervisor
   * - Acquisition engine
     - ``grd_acq``
     - Decimator, capture, FFT code search with cached code spectra, peak
       search and hand-off
   * - Measurements
     - ``grd_meas_merge``, ``grd_meas``
     - Tic tokens from the engines, the loop fields of each channel, and the
       assembler of each tic's record set

The loop engine, the command path, the acquisition engine and the
measurements are described at the end.

Dataflow
--------

Each port's samples arrive on their own clock and go through a 16-entry
asynchronous FIFO. In the core one pipeline serves all ports in a fixed
four-slot round robin, one sample per cycle, so every port's recursive filters
(the DC estimate and the notches) get four cycles per sample. The pipeline
removes the DC offset, blanks pulses above a programmed magnitude, runs two
adaptive notch filters and requantizes to the 4-bit codes of the buffer. A
histogram of the raw input codes is kept beside it for the external AGC.

Each notch (``grd_notch``) is a complex one-pole notch whose zero sits on the
unit circle at the tracked frequency, with the pole at a programmed radius
inside it. It is run as a tone estimator: the estimate, rotated by the
coefficient, predicts the next sample, the prediction is subtracted, and a
gradient step on the product of output and prediction moves the frequency. The
estimate recursion (multiply, prediction sum, estimate sum, rounding) takes
exactly the port's four cycles, so each port keeps its own estimate, frequency
and coefficients in registers and the multipliers are shared. Turning the
frequency into a coefficient (a quarter-wave sine table with first-order
interpolation, ``grd_notch_coef``) takes four more stages. The coefficient is
therefore handed back through two registers that only processed samples move,
and a sample always uses the frequency of three samples earlier. That keeps the
filter exact per sample whatever the gaps between a port's samples. The
specification's overflow and limit-cycle argument rests on two choices: the
recursion rounds once and toward zero, and the coefficient's magnitude stays
below ``1 + 2^-15``. Each notch adds three cycles of latency to the ingest
pipeline, also when it is disabled. When the FIFO overflows, the write side counts the
dropped samples and the read side writes one erased sample for each, so the
buffer's index still counts sample periods.

Ingest collects 16 samples and writes them as one word into the port's sample
buffer. The buffer holds four blocks of 256 samples. Engines read it in
time-division slots. In core cycle ``t`` only engine ``t mod 4`` may read, and
it reads one 16-sample word from the port of its current channel. An engine
therefore sees four samples per cycle on average, and each port's RAM gets at
most one read per cycle.

``grd_chan`` hands each engine one pass at a time, with the channel's context,
its active configuration, and any command, commit or loop update due in that
pass. The engine streams the block through its NCOs and correlators and
returns the updated context at the end of the pass. A dump leaves through the
engine's dump FIFO. The loop engine takes dumps from the engines round robin,
answers each with a loop update, which ``grd_chan`` holds until the channel's
next pass, and hands the completed record to ``grd_dma`` for the dump ring.

Passes
------

A pass is one channel over one block. For each engine, ``grd_chan`` keeps the
engine's 24 channels in round robin and starts the next one that is eligible.
A channel is eligible when it is running, its next block is complete in the
buffer, its loop update has returned, and it is not already in flight in the
engine. The last rule matters for a channel with a backlog. Without it the
scheduler could prefetch the channel's next pass before the current one has
written its context back and run block ``k + 1`` from stale state.

While a pass streams, the engine can already hold the next one, so the context
load is hidden and a pass costs its 64 streaming cycles plus a short bubble.
At the end the new context comes back on ``o_done`` and is written into the
context store, and only then is the channel eligible again.

Inside the engine the NCO datapath produces four sample phases per cycle. It
adds the rate and precomputed multiples of it to a base phase, so every phase
is an exact integer and nothing accumulates. The chip, epoch and carrier-cycle
counters run one cycle behind the 48-bit phase adders on registered carries,
because an adder, a counter and a compare against the code length do not fit
one 2.5 ns cycle in series. The epoch flag is delayed to match.

For each sample and tap the replica is the code chip at the tap's code offset,
times the overlay bit of the current epoch, times the subcarrier sign at the
tap's subcarrier offset. Each of the eight taps is placed independently in
code delay and in subcarrier delay, which is what the double estimator needs
("Advanced Receiver Design for Modernised GNSS Signals", section 2.4.5). In
conventional and bump-jumping modes the subcarrier is slaved to the code
phase, so it follows code steps exactly. In double-estimator mode it has its
own rate.

The carrier is wiped off with a 32-entry sine and cosine table of values from
-15 to 15, indexed by the top five bits of the carrier phase. The four
products of a vector are summed per tap and added into the accumulator, scaled
by the channel's ``SHIFT``. Accumulators are 31 bits wide with seven
fractional bits, so a shift of up to 7 loses nothing, and the dump reports the
top 24 bits. Saturation clamps and sets a flag in the dump.

An integration closes on the code epoch that completes ``INT_EPOCHS`` epochs.
Epochs fall anywhere, often inside a four-sample vector. The engine then adds
the samples before the epoch to the closing integration and starts the next
one from the epoch on.

As an example, take a GPS L1 C/A channel at 32.736 Msps. The code rate is
exactly 1/32 chip per sample, and an epoch comes every 32,736 samples, which is
127.875 blocks. Suppose an epoch falls at offset 245 of a block. The vector at
offsets 244 to 247 then adds sample 244 to the closing integration and samples
245 to 247 to the new one. The dump reports index ``256 b + 245`` and the NCO
state at that sample.

Because code lengths are at least 256 chips and code rates below half a chip
per sample, an epoch comes at most once every 512 samples and a pass closes at
most one integration, even with two steps of two chips. The engine therefore
checks the code rate in use at every pass start and RATE target. At half a
chip per sample or more the channel stops with a configuration error, and the
pass gives no dump.

Code phase steps (from a RATE command or a loop update, at most two chips)
move the chip and epoch counters together. A dump is taken when the epoch
count first passes the count at which the integration began, so a backward
step never repeats a dump and a forward step across an epoch dumps at the
step.

Changes to a channel
--------------------

Every change to a channel takes effect at a defined sample, so the reference
model can predict each dump exactly.

A START or RATE command names a target sample index, a multiple of 4. The
command is checked when it arrives, against the current write index of the
channel's port, and is either queued in the channel's two-entry queue or
rejected and counted. Nothing ever waits on a channel, so neither the register
bus nor the command ring can block behind a stopped channel. Because an
accepted target is never in the past, the pass holding it always finds the
command queued. STOP takes its own path, flushes the queue and stops the
channel at its next pass boundary.

A configuration commit lets the host change a running channel without tearing
an integration. The host writes the shadow and arms the channel. At the next
tic the shadow is frozen, and further writes to it are refused with SLVERR. The
new configuration becomes active at the switch sample, the first sample at or
after the tic at which an integration closes. With ``ALIGN_EN`` set it is
instead the first epoch whose overlay index equals ``ALIGN_RES``, which lets a
long integration start on a data bit edge. The dump closed at the switch
carries ``COMMIT``.

Dumps and loop updates carry a two-bit configuration version. An update
produced from the last dump before a switch arrives after the switch. When its
version is stale it still sets the carrier and code loop rates, but its
subcarrier terms and phase steps are dropped, because they were computed for
the old tap layout.

Memories
--------

Every memory sits behind ``grd_ram_1rw`` or ``grd_ram_1r1w``. Arrays up to
4,096 bits are built from flops, and larger ones are tiled from the ASAP7
fakeram and fakeregfile macros with the smallest footprint. The loop fields of
the measurements are kept in flops all the same. In the large build each of
their two banks would take two register files of 128 x 64, and the router could
not reach the pins of those four macros cleanly beside the supply straps, so
each bank is split by channel into arrays of 32 entries that stay under the
limit, and the group is selected after the read. No logic relies on RAM
contents after reset. START writes a channel's whole context, and the code RAM
keeps its contents through a core reset.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization (large build)
     - Ports
   * - Sample buffer
     - 4 ports x 64 words x 144 bits (16 samples of 9 bits)
     - 1R1W
   * - Code RAM
     - 16 macros of 256 x 256 bits, 1 Mbit
     - 1RW, arbitrated
   * - Context store
     - 4 banks x 24 contexts x 1,084 bits
     - 1RW per bank
   * - Configuration store
     - 96 x 417 bits, active and shadow
     - 1RW
   * - Async FIFOs
     - 4 x 16 entries, flops
     - one write and one read clock
   * - Loop state
     - 96 entries, one per channel (integrators, angles, counters, lock state)
     - 1R1W
   * - Dump record FIFO
     - 128 x 2,072 bits, 33 register files of 128 x 64
     - 1R1W
   * - Measurement record buffer
     - 194 x 512 bits, 16 register files of 128 x 64
     - 1R1W
   * - Measurement loop fields
     - 2 banks x 96 x 112 bits, flops in groups of 32 channels
     - 1R1W
   * - Acquisition capture, spectrum cache, accumulators, FFT delay lines
     - about 2.30 Mbit
     - 1RW and 1R1W

The sample buffer word carries an erased flag per sample, which is why a
sample takes 9 bits. The code RAM is arbitrated round robin between the engines
and the acquisition engine, and the host window is served at least once every
eight cycles. A host write is a read-modify-write of the 256-bit word.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Logic
   * - Core
     - ``i_clk``, 400 MHz
     - ``i_rst_n``
     - Everything except the items below
   * - Sample, per port
     - ``i_smp_clk[p]``, 32.736 MHz nominal
     - ``i_smp_rst_n[p]``
     - FIFO write side, drop-run counter, time-mark synchronizer, reset link

Every reset is synchronous and active low, and the integrator synchronizes
each one to its own clock. Between a sample domain and the core the only
crossing is the port's asynchronous FIFO, whose gray-coded pointers and reset
handshake pass through ``grd_sync``. The asynchronous time mark is
synchronized with two flops in each port's sample domain and then travels
through the FIFO as a flag on its sample, so the core needs no synchronizer of
its own for it.

A reset of either side of a FIFO is passed to the other side as a flush
request (``grd_async_fifo_link``). A side flushes only on its own reset or on
its partner's request, and comes back up only after both requests have fallen
and four more cycles have passed. The pointers cross through three flops and
the requests through two, so a flush request always arrives no later than the
pointer jump it causes. The FIFO therefore comes back empty even after a
one-cycle reset. A side may accept entries for up to three of its own clocks
after its partner's reset begins, before it notices, and those entries are
flushed.

A sample-domain reset of one port takes that port down. Its channels stop with
reason ``PORT`` at their next pass boundary, the time base fails over to the
lowest-numbered live port if this was the reference, and the tic and PPS keep
running. A port whose FIFO delivers nothing for 2,048 core cycles is also
taken down, which covers a stopped sample clock whose reset stays high. When
samples arrive again, the port's write index is set to the time base, so it is
aligned to within one sample.

Every sample clock comes from one frequency reference, but a front end that
is off frequency or takes a burst of fast edges must not leave its channels,
or a tic, waiting on a port that has drifted. Each port's write side in
``grd_sbuf_port`` therefore compares its write index with the time base over
two cycles, and the ingest takes the port down when they are more than one
block apart (not the reference, and not in array mode). The port comes back
re-aligned with its next sample, and ``DRIFT`` tells software why. Channel
control keeps the write index at which each port last came up, and a START
pass whose target lies below it is handed to the engine marked, so that it
overruns instead of reading buffer places that the port jumped over.

A port re-aligned back, from ahead of the time base, has already written the
places of its earlier blocks. ``grd_sbuf_port`` therefore keeps a mark of the
highest block its write index has reached. The mark follows the index a cycle
late, holds from a re-aligned sample on, and follows again once a compare in
two halves finds the index at or above it. ``grd_sbuf`` checks each read
against both the index and the mark, in the same split compare, so a pass
that stalled across the re-alignment still overruns.

A core reset stops every channel and empties every core queue. The AXI4-Lite
slave holds its ready signals low and the AXI4 master drives no valid. Each
port's write side drops samples while the core is in reset. Both AXI
interfaces take a transfer in the first cycle after the reset ends.

Budgets
-------

The figures below are for the large build at the nominal clocks.

.. list-table::
   :header-rows: 1

   * - Item
     - Arithmetic
     - Figure
   * - Core cycles per sample
     - 400 / 32.736
     - 12.22
   * - Block period
     - 256 x 12.22
     - 3,128 cycles
   * - Streaming per pass
     - 256 samples / 4 per cycle
     - 64 cycles
   * - Demand
     - 96 channels x 32.736 Msps
     - 3.14 G channel-samples/s
   * - Capacity
     - 4 engines x 4 samples x 400 MHz
     - 6.4 G channel-samples/s (49% used)
   * - Engine load per block period
     - 24 passes x (64 + 16 bubble)
     - 1,920 cycles (61% of 3,128)
   * - Buffer slack
     - block complete at ``W = 256 (b + 1)``, overwritten at
       ``W = 256 (b + 4)``, 3 x 3,128
     - 9,384 cycles
   * - Worst wait for a pass
     - 24 passes x 80 + loop update under 1,700
     - under 3,620 cycles
   * - Ingest rate
     - 400 MHz / 4 slots
     - 100 Msps per port
   * - Loop engine
     - 96 dumps x 16 cycles
     - 1,536 cycles per block period
   * - Dump record FIFO
     - 96 dumps of one block, plus 400 / 16 in a 1 us write stall
     - 121 of 128 records
   * - Measurement record buffer
     - 2 slots x (96 members + closing record)
     - 194 records
   * - Port watchdog
     - 2,048 / 12.22
     - about 168 sample periods
   * - Largest vector sum per tap
     - 4 samples x 15 x (12 + 10)
     - 1,320
   * - Full-scale vectors to fill 24 bits at ``SHIFT`` 0
     - 2^23 / 1,320
     - 6,355 (0.78 ms)
   * - Throughput run
     - 10 ms x 400 MHz
     - 4,000,000 core cycles

The bubble of 16 cycles per pass is an allowance, not a measured figure. The
worst wait assumes a channel just missed its turn and must also wait for its
loop update, which leaves more than 5,700 cycles of the buffer slack in hand.
Every stage is sized for the 2.5 ns cycle at the slow corner, which allows one
48-bit add or one 16 x 16 multiply per stage.

Loop engine
-----------

``grd_loop`` closes every channel's loops in hardware. It is one pipelined
datapath shared by all channels. It takes a dump from the engines' dump FIFOs
in round robin at most once every 16 cycles, which is 1,536 cycles for 96
dumps against a block period of 3,128. The update leaves about 70 cycles
later, and the completed record goes to the dump ring's writer through a
record FIFO of 128 records (32 in the small build), which holds every
record of a block in which all channels dump, with room for a 1 us write
stall on top. When the AXI side is slower still the FIFO fills and records
are dropped and counted, but updates never wait, so a slow memory costs
records and never tracking.

All eight taps go through one 24-stage CORDIC in vectoring mode, eight of the
16 slots of a dump, for their magnitudes and the prompt's angle. Each stage
keeps its rotation direction in two registers of its own, one for the selects
of x and one for those of y, set from the sign bits of the two candidate sums
of y. We keep them apart from the y register and from each other because one
net that drives all 56 selects in front of the next stage's carry chain misses
the clock in the synthesis of the tops. The Costas
discriminator folds the prompt angle by half a cycle, and the FLL
discriminator is the folded difference of consecutive prompt angles, which is
the cross and dot arctangent without its two products. Dot-product and
envelope early-minus-late discriminators are normalized by a pipelined
restoring divider. Wide products are built from 8 x 8 byte products over
several stages, and a 48-bit sum takes two stages, because the synthesized
carry chains do not fit a 48-bit add in one 2.5 ns cycle with margin.

The gains come from eight global loop profiles, so channels of one signal type
share one set of registers, and each dump carries the loop words, the BOC
ratio, the code length and the tap offsets of the configuration that its
integration used. A dump closed at a commit switch is therefore processed with
the old configuration, and its update, which carries the old version, loses
its steps in channel control.

In double-estimator mode the DLL and the SLL close on their own taps, and the
difference between the subcarrier estimate and the code estimate is filtered.
When it passes half a sub-chip, the subcarrier is stepped onto the code
estimate and the tap spacing is reset to wide ("Advanced Receiver Design for
Modernised GNSS Signals", sections 7.4 and 7.5). The spacing then narrows
through a first-order filter quantized to power-of-two steps of the tap table,
and the engine applies it to taps 1 to 4 from the next pass. The four-point
discriminators use taps 1 to 4 as the corners in code and subcarrier (same
document, section 7.7). To compare the two estimates at all, the slaved
subcarrier is defined on the epoch-extended code phase, so the 16-bit sub-chip
count runs on consistently across code epochs. In bump-jumping mode the
very-early and very-late magnitudes are compared with the prompt, and an up
and down counter pair jumps the code by one sub-chip (section 2.4.4).

The per-channel loop state (integrators, previous angle, counters, filters and
the lock supervisor's fields) sits in a 1R1W RAM. It is written in full for
the first dump after START without being read, and no forwarding is needed,
because channel control never schedules a channel whose update is
outstanding.

The lock supervisor is the last part of the same pipeline. It estimates C/N0
as the ratio of prompt power to the power of a noise correlator on tap 7
("SoC-Based Real-Time Vector Tracking GPS Receiver", section 4.5), keeps
phase- and code-lock indicators with hysteresis, finds the data bit edge from
a histogram of prompt sign changes and the overlay alignment by trial, and
watches the channel for a false lock. Side taps 5 and 6 sit early and late
in code and subcarrier together, where the true peak lies when the channel
holds a false lock (about 0.8 chip in double-estimator mode and one chip in
bump-jumping mode), and in bump-jumping mode the very-early and very-late taps
join them. The monitor measures each of these taps in phase with the prompt
and compares the two sides: a side hits when one of its taps comes near the
prompt, or when its taps together exceed the other side's by a programmed
share of the prompt. A lock on the main peak of a BOC correlation sees equal
side lobes on both sides, while at a false lock the main peak lies on one
side. The comparison of the sides catches the multipath false locks in which
a ray makes the prompt larger than every tap around it, where the
bump-jumping counters never jump ("Advanced Receiver Design for Modernised
GNSS Signals", section 5.5.2). Each side has its own hit counter, and a
detected false lock forces a re-jump towards the side with more hits.
Repeated failed re-jumps or a loss of lock end the channel with reason
``LOCK`` and raise a reacquisition request. The ambiguity-valid flag needs
positive evidence: neither side may hit, with code lock held, on a
programmed number of dumps more than not, with no jump, correction or
suspicion in between, because a range one subcarrier cycle wrong must never
be taken for a good one. Code lock matters at a lock a chip or more off,
where the prompt holds almost none of the direct path and the side ratios
are mostly noise. The specification states the multipath under which this
evidence separates true from false locks. Without the side taps the flag is never set in
double-estimator and bump-jumping modes. The
symbol search slips the overlay only on sign changes inside two different
symbols, so one wrong sign at the right alignment does not throw it off.

Command path
------------

Commands reach the checks in channel control from three sources. The register
path goes first, then the acquisition hand-off, then the command ring. The
command ring reader (``grd_cmd_reader``) owns the AXI4 master's read channels
and fetches one 64-byte command per burst, with up to four bursts in flight.
It issues a burst only when it has a free slot for the command, so it never
holds back the read data channel, and it advances ``RPTR`` as each verdict
comes back. The record writers use the write channels only, so reads and
writes never wait for each other. The acquisition hand-off and the ring meet
in ``grd_cmd_src`` in front of the checks.

Acquisition
-----------

``grd_acq`` decimates one port's samples by 8 to 4.092 Msps into a capture RAM
and searches code phase with one radix-2^2 single-delay-feedback FFT that runs
forward and inverse transforms at one point per cycle. Codes longer than half
the FFT are split into segments whose spectra are kept in a four-segment
cache, and segments beyond it are recomputed on each use. Doppler is searched
by shifting the data spectrum by whole bins and rotating the capture by
fractions of a bin. Each segment product is multiplied by ``(-1)^(k m)`` for
bin shift ``k`` and segment ``m``, because without that sign the segments
cancel at odd bins. The coherent sum enters the inverse transform shifted by
a block exponent taken from its largest component, and the inverse transform
halves at every stage, so a strong signal never clips. Powers are shifted back
by twice the exponent before the non-coherent sum, which keeps every cell on
one scale. The engine keeps the four strongest peaks and a noise floor that
leaves out the cells within a chip of each peak in its own row, tests the best
peak for a BOC side peak, writes a result record to the acquisition ring, and
can start a channel through the command path's hand-off source. The request
checks refuse a BOC code at fewer than two samples a sub-chip, from the host
or from the reacquisition queue, because there the best peak can sit on a side
lobe and the hand-off would start the channel one sub-chip off.

Measurements
------------

At each tic every member channel delivers exactly one token, its snapshot or a
note that says why it has none, and the assembler (``grd_meas``) writes the
record set when all have arrived. Whether a stopped channel is a member
depends on the time base when channel control takes the stop. A stop by the
host, a port or a commit after the time base passed the tic gives a note, and
an earlier one leaves the channel out. Channel control gathers the possible
members once every port that is up and the time base have passed the tic's
index, and holds passes over the tic's block until then. An accepted START is
never below its port's write index, and a port comes up at the time base, so
once the time base has passed the tic no later START can reach it. When every
port is down the time base stands still, so the gathering goes ahead without
it and the tic closes with the notes it has, usually none. A run started on a
port that comes back after that may pass through the tic, but it is no member.
The engine takes the snapshot in the channel's own pass over the tic's block,
at the first sample of the tic's vector, so all snapshots of a tic share one
sample index whatever order the engines reach it in. A channel takes one
snapshot per pass, so a tic that fires in the block of a tic still open is
skipped. ``grd_meas_merge`` queues the tokens of each engine, adds the loop
fields of the channel's last dump before the tic's block, and feeds the
assembler one token a cycle. The assembler's record buffer holds every
member and closing record of its two slots, and a tic keeps its slot until
the ring's writer has taken its closing record, so a held write channel
delays measurement records but never drops one while the ring has room.

Array mode
----------

In array mode the ports become the elements of one antenna array, and each
port's buffer holds a beam instead of its own samples. The ingest pairs the
elements' samples by the tag that each FIFO entry carries and hands them on in
rounds, element ``k`` in slot ``k`` of one turn of the four slots, every
element of a round with the round's index. Everything behind the buffer is
unchanged, so a channel on port ``j`` simply tracks beam ``j``.

The combiner ``grd_array`` sits between blanking and the notches, so each beam
still has its port's notches and requantizer, and the histograms keep counting
each element's raw codes for the external AGC. It holds a round until its last
element is in and then forms one beam per slot,
``z_j = sum_k conj(W[j][k]) x_k``, with 16-bit weights against the 16-bit
blanking output. The sum is exact, and the power-of-two gain is a shift with
rounding, so identity weights at unit gain give each beam its element bit for
bit. The beams leave exactly 12 cycles after their elements, a whole number of
slot turns, so each beam lands in its own port's slot.

An adaptive beam minimizes its own power with the weight of its reference
element held (power inversion). We run the LMS step on reduced samples, the
elements at 8 bits and the beam at 16, which keeps the update products at
8 x 16 bits, and we hold the weights with 16 more fraction bits so that small
steps still move them. The update of a round is computed two rounds later in
the slots that the beams of a new round take anyway, and lands before the next
round. Its delay is therefore two rounds however far apart the rounds are, and
a model that counts rounds can follow the weights bit for bit. A delayed LMS
is stable only while ``mu lambda`` stays below ``2 sin(pi / 10) = 0.618``, and
a jammer can raise ``lambda`` far faster than a leaky power average follows.
The step is therefore divided by the larger of the average and the round's own
power, taken as a power of two, which keeps ``mu lambda`` under ``2^-STEP``
from the first round of a jammer or pulse. ``STEP = 1`` is the largest
stable step.

Nulling can leave a beam 30 dB or more below its elements, so each beam has a
power-of-two gain, fixed or following its own output power with 7.8 dB of
hysteresis. The host never writes live weights: it writes a shadow and arms
it, and the shadow is applied at the first round at or after the next tic, so
a beam never runs on a torn weight vector. Dumps whose integration spans a
commit carry a flag. At each tic's round the weights, gains and power estimate
are copied for the host, and a double-buffered covariance of the elements over
a programmed window lets software compute weights of its own.

Layout and timing
-----------------

The tops are too large to lay out in one piece (``make synth`` gives about
520,000 cells for the small build and 1.1 million for the large one), so each
unit that ``grd_gnss`` instantiates is laid out on its own, at the parameters
that the build gives it (``syn/units.list``). ``make pnr UNIT=... SIZE=...``
synthesizes the unit and places and routes that netlist at the slow (WC) and
fast (BC) ASAP7 corners. A unit passes when every net is routed, the router
leaves no DRC violation, setup and hold slack are zero or more at both corners,
and the routed netlist is proved equal to the unit's RTL. The README lists the
units laid out, with their figures. Hold is repaired to a margin of 20 ps,
because the routed wires take back a few picoseconds of what repair sees on
its estimates. Every unit is placed at 40% utilization with a placement
density of 0.55.

A unit's ports face other units rather than the pins of the chip. Input and
output delays are shares of the core period (up to 20% and at least 2%), given
on a virtual clock that layout moves with the latency of the core clock tree,
because the flops on the far side of a port hang off the same tree. Timed
against the ideal clock instead, every input of ``grd_dma`` missed hold by the
tree's latency of about 140 ps.

Crossings
~~~~~~~~~

The only paths between clock domains are those of each port's asynchronous
FIFO (gray-coded pointers, flush requests and the entries), the port's reset,
and the time mark into its synchronizer. The clocks have no fixed phase, but
the wires still matter: if layout spread the bits of one gray pointer over
more than a sample period, the far side could take a code that was never sent.
Every path from one domain to another is therefore held to one core period
(2.5 ns), with the clock latency left out, and hold is not checked between
domains. Asynchronous clock groups are not used, because the timer lets them
outrank a path delay and the bound would then never be checked. The
synchronizer inputs are listed with their delay in each layout's report, and
``make pnr`` fails if one misses the bound.

A port's reset enters the core through a two-flop synchronizer, and its bound
adds the sender's delay on the sample clock, which the port's input delay
already counts.

Gate level
~~~~~~~~~~

The synthesized small top runs ``top_e2e`` with the platform's cell models
(``make gate-e2e``), and a testbench starts it from unknown values, resets it,
and checks in every cycle after the reset that ``o_irq``, ``o_pps`` and every
AXI valid and ready are known (``make gate-xstart``). These runs take the
netlist before layout, in which every register starts unknown.
