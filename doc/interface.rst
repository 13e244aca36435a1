Gridley-GNSS interface specification
====================================

This document describes everything that is visible at the ports and registers
of ``grd_gnss``. It is written so that a reference model can be built from it
alone. Widths and field positions are repeated as constants in
``rtl/grd_pkg.sv`` and, for software, in ``sw/grd_regs.h``.

Builds
------

The block is one module, ``grd_gnss``, with four parameters. Two build
wrappers set them.

.. list-table::
   :header-rows: 1

   * - Parameter
     - ``grd_gnss_large``
     - ``grd_gnss_small``
   * - ``NUM_PORTS``
     - 4
     - 2
   * - ``NUM_CHANNELS``
     - 96
     - 24
   * - ``NUM_ENGINES``
     - 4
     - 1
   * - ``FFT_POINTS``
     - 8,192
     - 2,048

Channel ``c`` always runs on engine ``c mod NUM_ENGINES``.

Ports
-----

All ports other than the sample ports belong to the core clock ``i_clk``
(400 MHz). Each sample port ``p`` has its own clock ``i_smp_clk[p]``
(32.736 MHz nominal) and reset. Every reset is synchronous and active low and
must be synchronous to its own clock. The integrator supplies reset
synchronizers.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Core clock.
   * - ``i_rst_n``
     - in
     - 1
     - Core reset.
   * - ``i_smp_clk``
     - in
     - ``NUM_PORTS``
     - Sample clock of each front-end port.
   * - ``i_smp_rst_n``
     - in
     - ``NUM_PORTS``
     - Reset of each sample domain.
   * - ``i_smp_i``, ``i_smp_q``
     - in
     - ``NUM_PORTS`` x 4
     - Sample codes, captured on every rising edge of the port's sample clock
       while its reset is high. One sample per edge.
   * - ``i_time_mark``
     - in
     - 1
     - Asynchronous time-mark input. Its rising edge is captured to the sample.
       It must stay high and low for at least two sample periods.
   * - ``o_pps``
     - out
     - 1
     - Pulse-per-second output, registered in the core clock domain.
   * - ``i_s_aw*``, ``i_s_w*``, ``o_s_b*``, ``i_s_ar*``, ``o_s_r*``
     - 
     - 
     - AXI4-Lite slave: 16-bit address, 32-bit data. ``awprot`` and ``arprot``
       are ignored.
   * - ``o_m_aw*``, ``o_m_w*``, ``i_m_b*``, ``o_m_ar*``, ``i_m_r*``
     - 
     - 
     - AXI4 master: 32-bit address, 128-bit data, 4-bit ID.
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, registered.

The AXI4-Lite slave signals are ``i_s_awvalid``, ``o_s_awready``,
``i_s_awaddr[15:0]``, ``i_s_awprot[2:0]``, ``i_s_wvalid``, ``o_s_wready``,
``i_s_wdata[31:0]``, ``i_s_wstrb[3:0]``, ``o_s_bvalid``, ``i_s_bready``,
``o_s_bresp[1:0]``, ``i_s_arvalid``, ``o_s_arready``, ``i_s_araddr[15:0]``,
``i_s_arprot[2:0]``, ``o_s_rvalid``, ``i_s_rready``, ``o_s_rdata[31:0]`` and
``o_s_rresp[1:0]``.

The AXI4 master signals are ``o_m_awvalid``, ``i_m_awready``,
``o_m_awid[3:0]``, ``o_m_awaddr[31:0]``, ``o_m_awlen[7:0]``,
``o_m_awsize[2:0]``, ``o_m_awburst[1:0]``, ``o_m_awcache[3:0]``,
``o_m_awprot[2:0]``, ``o_m_wvalid``, ``i_m_wready``, ``o_m_wdata[127:0]``,
``o_m_wstrb[15:0]``, ``o_m_wlast``, ``i_m_bvalid``, ``o_m_bready``,
``i_m_bid[3:0]``, ``i_m_bresp[1:0]``, ``o_m_arvalid``, ``i_m_arready``,
``o_m_arid[3:0]``, ``o_m_araddr[31:0]``, ``o_m_arlen[7:0]``,
``o_m_arsize[2:0]``, ``o_m_arburst[1:0]``, ``o_m_arcache[3:0]``,
``o_m_arprot[2:0]``, ``i_m_rvalid``, ``o_m_rready``, ``i_m_rid[3:0]``,
``i_m_rdata[127:0]``, ``i_m_rresp[1:0]`` and ``i_m_rlast``.

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Input sample code
     - 4-bit unsigned code ``c`` per component, level ``2c - 15``
       (odd-symmetric, -15 to +15).
   * - Buffer sample
     - 9 bits: erased flag (bit 8), I code (bits 7:4), Q code (bits 3:0). The
       level of an erased sample is 0 in both components, otherwise
       ``2c - 15``.
   * - DC estimate, filtered sample ``y``
     - Signed, units of 2^-10 level (``y = 1024`` is one level).
   * - Carrier phase
     - 32-bit signed whole-cycle count and 48-bit fraction (2^48 = one cycle).
   * - Carrier rate
     - Signed 48-bit, cycles per sample times 2^48.
   * - Code phase
     - Epoch count (32 bits, wraps), chip count (0 to length - 1) and 48-bit
       fraction (2^48 = one chip).
   * - Code rate
     - Unsigned 48-bit, chips per sample times 2^48, below 2^47
       (half a chip per sample).
   * - Subcarrier phase
     - 16-bit sub-chip count (wraps) and 48-bit fraction (2^48 = one
       sub-chip, half a subcarrier cycle).
   * - Subcarrier rate
     - Unsigned 48-bit, sub-chips per sample times 2^48.
   * - Tap code offset
     - Signed 12-bit, units of 2^-8 chip (-8 to +7.996 chips).
   * - Tap subcarrier offset
     - Signed 12-bit, units of 2^-8 sub-chip.
   * - Accumulator
     - Signed 31-bit, of which the low 7 bits are fractional. A dumped tap
       value is the top 24 bits.

Sample path
-----------

Each port's samples cross into the core clock through an asynchronous FIFO of
16 entries. In the core, one pipeline serves the ports in a fixed four-slot
round robin (slot ``t mod 4`` belongs to port ``t mod 4``, and slots of absent
ports stay idle). The chain per sample is DC-offset removal, pulse blanking,
two notch filters, requantization and the write into the sample buffer. A
histogram of the input codes is kept beside it.

Sample index
  Every port has a 64-bit write index ``W[p]``, the index that the next sample
  written into its buffer will get. Samples are written in order, one index
  apart.

FIFO overflow
  When the FIFO is full on a sample clock edge, the write side drops the sample
  and counts the run of drops (16 bits). The count travels with the next
  accepted sample. The read side then writes one erased sample per dropped
  sample ahead of it, so ``W[p]`` keeps counting sample periods. Each drop adds
  one to ``DROP_COUNT``, sets the port's sticky ``OVERFLOW`` status and sets
  ``IRQ_FIFO_OVERFLOW``. A run that reaches 65,535 drops takes the port down,
  and the port comes up again at once, re-aligned, with the sample that ended
  the run. A time mark on a dropped sample is lost.

DC-offset removal
  Per port and component, with the input level ``x``:
  ``e = 1024 x - dc``, the output is ``y = e``, then
  ``dc = dc + (e >>> DC_SHIFT)`` (arithmetic shift, 16-bit signed ``dc``).
  With ``DC_EN`` clear, ``dc`` is held at zero and ``y = 1024 x``. Erased
  samples pass as erased and do not update ``dc``.

Pulse blanking
  With ``BLANK_EN`` set, a sample with ``|yI| >= BLANK_THR`` or
  ``|yQ| >= BLANK_THR`` is replaced by an erased sample and counted in
  ``BLANK_COUNT``.

Notch filters
  Two adaptive second-order notch filters per port follow the blanking stage.
  Each port's recursion gets the four cycles of its round-robin period. They
  are not built yet and pass ``y`` unchanged, whatever ``NOTCH_EN`` holds.

Requantization
  ``code = clamp(floor((y + 16384) / 2048), 0, 15)``. With ``DC_EN`` and
  ``BLANK_EN`` clear the chain is the identity on codes.

Histogram
  Each port counts the input codes (before DC removal) of I and Q into 16 bins,
  two counts per sample, over a window of ``HIST_WINDOW`` real samples. At the
  end of each window the 16 counts are copied to the host bank, ``HIST_SEQ``
  is incremented and counting restarts from zero. Inserted erased samples are
  not counted. ``HIST_WINDOW = 0`` stops the histogram.

Port up and down
  A port is down after reset and whenever its sample domain is in reset, when
  its FIFO has delivered nothing for 2,048 consecutive core cycles (a stopped
  sample clock), or after a drop run of 65,535. Going down sets the sticky
  ``DISCONTINUITY`` status, increments ``DOWN_COUNT`` and sets
  ``IRQ_PORT_DOWN``. Every running channel on the port is stopped with reason
  ``PORT`` at its next pass boundary. Samples already in the buffer stay
  readable. A down port comes up when its FIFO next delivers a sample, and
  ``W[p]`` is then set to the time base's current value, so its index is
  aligned to the time base to within one sample.

Sample buffer
  Each port keeps the last 1,024 samples (four blocks of 256). Block ``b``
  holds indexes ``256b`` to ``256b + 255``. It is complete once
  ``W[p] >= 256(b + 1)``. A channel reading block ``b`` after ``W[p]`` has
  reached ``256(b + 4)`` reads overwritten data: this is an overrun.

Time base
---------

The time base ``T`` is the write index of the active reference port. The host
selects the reference (``REF_PORT``, port 0 after reset). While it is down the
lowest-numbered port that is up is used, and while no port is up ``T`` holds
its value.

Tic
  With ``TIC_EN`` set, a tic fires when ``T`` reaches ``TIC_NEXT`` (it is
  signalled two core cycles later). The tic's index is the value of ``TIC_NEXT``.
  ``TIC_NEXT`` then advances by ``TIC_PERIOD``, ``TIC_COUNT`` is incremented and
  ``IRQ_TIC`` is set. ``TIC_PERIOD`` must be a multiple of 4 from 32,736 to
  3,273,600. A write of any other value is refused with SLVERR and changes
  nothing. ``TIC_NEXT`` must be a multiple of 4; its two low bits are forced to
  zero. A ``TIC_NEXT`` already reached fires at once, and fires again every
  four core cycles, one period further each time, until it passes ``T``.

PPS
  With ``PPS_EN`` set, ``o_pps`` is high while
  ``PPS_NEXT <= T < PPS_NEXT + PPS_WIDTH``. When ``T`` reaches
  ``PPS_NEXT + PPS_WIDTH``, ``PPS_NEXT`` advances by 32,736,000, whether
  ``PPS_EN`` is set or not. ``o_pps`` follows ``T`` with a fixed latency of at
  most 4 core cycles.

Time mark
  Each port synchronizes ``i_time_mark`` with two flops in its own sample
  domain. If the first flop samples the mark high at edge ``k`` (and low at
  edge ``k - 1``), the sample captured at edge ``k + 2`` carries a mark flag.
  When a marked sample of the active reference port is written, its index is
  stored in ``MARK``, ``MARK_COUNT`` is incremented and ``IRQ_TIME_MARK`` is
  set.

Channels
--------

A channel is either stopped or running. While running it consumes its port's
samples in passes of one block, in order, each sample exactly once. Its
configuration is the active copy. The host writes a shadow copy, which
becomes active at START or through a commit.

Correlation
  For every processed sample ``n`` the channel holds its carrier phase
  ``P(n)``, code phase (epoch ``E(n)``, chip ``k(n)``, fraction ``f(n)``),
  subcarrier phase ``S(n)`` and overlay index ``o(n)``. The replica of tap
  ``j`` for sample ``n`` is ``r_j(n) = 1 - 2 (a XOR b XOR s)``, where

  * ``a`` is bit ``(k(n) + floor((f(n) + CODE_OFS_j * 2^40) / 2^48)) mod LEN``
    of the code in ``CODE_SLOT``;
  * ``b`` is bit ``(o(n) + OVL_OFFSET) mod OVL_LEN`` of the code in
    ``OVL_SLOT`` when ``OVL_EN`` is set, and 0 otherwise. Every tap uses the
    overlay bit of the prompt's epoch;
  * ``s`` is 0 when ``BOC_RATIO`` is 0. Otherwise, with
    ``S_j = S(n) + SC_OFS_j * 2^40`` as a 64-bit sub-chip phase, ``s`` is bit
    48 of ``S_j`` for sine phasing and bit 48 XOR bit 47 for cosine phasing.

  The carrier is wiped off with the table below, indexed by
  ``i = P(n)[47:43]``: ``yI = I COS[i] + Q SIN[i]`` and
  ``yQ = Q COS[i] - I SIN[i]``, with ``I`` and ``Q`` the sample's levels.
  ``COS[i] = round(15 cos(2 pi (i + 0.5) / 32))`` and
  ``SIN[i] = round(15 sin(2 pi (i + 0.5) / 32))``:

  .. list-table::
     :header-rows: 1

     * - i
       - 0..7
       - 8..15
       - 16..23
       - 24..31
     * - COS
       - 15 14 13 12 10 7 4 1
       - -1 -4 -7 -10 -12 -13 -14 -15
       - -15 -14 -13 -12 -10 -7 -4 -1
       - 1 4 7 10 12 13 14 15
     * - SIN
       - 1 4 7 10 12 13 14 15
       - 15 14 13 12 10 7 4 1
       - -1 -4 -7 -10 -12 -13 -14 -15
       - -15 -14 -13 -12 -10 -7 -4 -1

Accumulation
  Samples are taken in vectors of four, aligned to multiples of 4 in the
  port's index. For each tap the sum ``V`` over the vector's samples that
  belong to the current integration of ``yI r_j`` (and ``yQ r_j``) is added as
  ``A = sat(A + V * 2^(7 - SHIFT))``, where ``sat`` clamps to the 31-bit signed
  range and sets the integration's saturation flag when it clamps. A dump
  reports ``A >>> 7`` (24 bits) and clears ``A``. When an integration closes
  inside a vector, the samples before the closing sample are added as a partial
  vector to the closing integration and those from it on start the next one.

NCO recursion
  From sample ``n`` to ``n + 1`` the carrier phase (80 bits) advances by the
  sign-extended carrier rate, the code phase by the code rate with carries into
  the chip count (wrapping at ``LEN`` into the epoch count), and the subcarrier
  phase by the subcarrier rate. Each rate in use is its command term plus its
  loop term, modulo 2^48. In conventional (``TRACK_CONV``) and bump-jumping
  (``TRACK_BJ``) modes with ``BOC_RATIO = R``, the subcarrier is slaved:
  ``S(n) = R * (k(n) * 2^48 + f(n))`` modulo 2^64, which makes it follow code
  steps too. In double-estimator mode (``TRACK_DE``) it runs on its own. The
  overlay index counts epochs modulo ``OVL_LEN`` (it stays 0 while
  ``OVL_LEN = 0``): it is incremented when ``E`` is incremented and decremented
  when a backward code step decrements ``E``.

Dumps
  An epoch occurs at sample ``n`` when ``E(n) > E(n - 1)``, with ``E(n)``
  taken after any step applied at ``n``. For the first sample of a pass,
  ``E(n - 1)`` is recovered from the stored state: the code phase wrapped into
  ``n`` when the stored chip count is 0 and the stored fraction is below the
  code rate in use before the pass (command plus loop term). No context bit
  is needed, because the code rate is below half a chip and the code at least
  256 chips long. The channel keeps
  the epoch count ``D`` at which its current integration began. The
  integration closes before the first sample ``n`` with
  ``E(n) - D >= INT_EPOCHS`` (32-bit signed difference), and ``D`` becomes
  ``E(n)``. A backward code step therefore never repeats a dump, and a forward
  step across an epoch dumps at the step. The dump record reports sample ``n``
  and the channel's state at ``n``.

  An integration must span at least 512 samples, so at most one dump occurs
  per pass. Code lengths of at least 256 chips and a code rate in use below
  half a chip per sample guarantee it: a second epoch needs 256 chips of
  motion, against at most 128 chips plus two steps of two chips in one pass.
  The code rate in use (command plus loop term) is therefore checked at every
  pass start, for the pass's first sample, and at every RATE target. When it
  is 2^47 or more, the channel is stopped there with reason ``CONFIG`` and
  ``IRQ_CFG_ERROR``, the pass gives no dump and the open integration is
  discarded. A commit switch before a RATE-target stop still happens.
  ``CONFIG`` takes precedence over ``OVERRUN`` in the same pass, and
  ``CH_EPOCH`` then shows the epoch count at the stop point.

START
  Takes effect at its target sample ``t``. The shadow configuration becomes
  active (as it is when the pass holding ``t`` starts) and the configuration
  version is incremented. The state at ``t`` is: carrier cycles 0 and fraction
  ``CARR_PHASE``, code phase ``CODE_PHASE`` (chip count times 2^48 plus
  fraction), epoch 0, ``D = 0``, overlay index 0, subcarrier phase
  ``SC_PHASE`` in ``TRACK_DE`` (slaved otherwise), command rates from the
  command, loop terms zero, accumulators zero. Samples of the block before
  ``t`` are not processed. The first dump after START carries ``FIRST``. A
  START for a running channel ends the old run at the start of the block
  holding ``t``. The old open integration is discarded. A commit frozen for
  the channel is applied by the START, which already makes the shadow
  active.

RATE
  Takes effect at its target sample ``t``. The state at ``t`` is first reached
  with the old rates, then the enabled phase steps are added (carrier: 80-bit
  sign-extended add; code: signed, at most two chips, carrying into chip and
  epoch counts and the overlay index; subcarrier: only in ``TRACK_DE``). From
  ``t`` on the new command rates are used (the subcarrier rate only when
  ``SC_RATE_EN`` is set). Epoch detection at ``t`` uses the stepped phase.

STOP
  Takes its own path. It flushes the channel's command queue and takes effect
  at the channel's next pass boundary: a pass already under way completes,
  with its dump, and the channel is then stopped with reason ``HOST``. The open
  integration is discarded.

Loop updates
  Every dump goes to the loop engine, which returns one loop update per dump.
  The channel is not scheduled again until the update has returned. An update
  is applied at the start of the channel's next pass: it replaces the loop rate
  terms and adds its phase steps. An update carries the configuration version
  of its dump. When that version is no longer the channel's current one, its
  subcarrier terms, phase steps and spacing are discarded. In ``CTRL_VECTOR``
  the loop terms are held at zero. The loop engine below makes the updates.

Configuration commit
  The host arms channels in ``COMMIT_ARM``. At the next tic each armed running
  channel's shadow is frozen, with the tic's index ``K``. A host write to a
  frozen shadow is refused with SLVERR, counted in ``FROZEN_WRITES`` and sets
  ``IRQ_FROZEN_WRITE``. An armed channel that is stopped at the tic copies
  its shadow to the active copy at once, with no change of version. The frozen shadow becomes active at
  the switch sample ``n``, the first sample at or after ``K`` at which either

  * ``ALIGN_EN`` of the new configuration is clear and an integration closes,
    or
  * ``ALIGN_EN`` is set, an epoch occurs and ``o(n) = ALIGN_RES`` of the new
    configuration.

  If no integration was due at ``n``, one is closed there and its dump carries
  ``SHORT``. The dump closed at ``n`` carries ``COMMIT`` and the old version;
  samples from ``n`` on use the new configuration (tap offsets, shift, mode,
  overlay, integration length), and the version is incremented. The control
  mode is the exception: like every change of the loop terms it applies from
  the next pass start, where ``CTRL_VECTOR`` clears the loop terms. The dump
  closed at ``n`` reports the old tracking and control modes. ``PORT``,
  ``CODE_SLOT``, ``LEN`` and ``OVL_LEN`` are not meant to change through a
  commit: they take effect at the first pass start after ``n``, so the
  integration begun at ``n`` would mix old and new values. Change them with
  STOP and START. On entry to a slaved mode the subcarrier
  phase is forced to ``R`` times the code phase at ``n``. On entry to
  ``TRACK_DE`` it continues from the slaved phase. A commit whose shadow
  is invalid (see START rejections) stops the channel with reason ``CONFIG``
  at the tic. A channel stopped while frozen copies its shadow when it stops.

Changes to a channel take effect as follows:

.. list-table::
   :header-rows: 1

   * - Change
     - From
     - Takes effect at
   * - START
     - host, command ring, acquisition hand-off
     - its target sample; the channel is scheduled from the block holding it
   * - RATE
     - host, command ring
     - its target sample
   * - loop update
     - loop engine
     - the channel's next pass start
   * - configuration commit
     - host arms, next tic freezes
     - the switch sample (above)
   * - STOP
     - host, port down, errors
     - the next pass boundary

Command checks
--------------

Every command is checked when it arrives and is either queued or rejected.
Each channel has a two-entry queue. Checks are made in this order, and the
first that fails gives the reason:

.. list-table::
   :header-rows: 1

   * - Reason
     - Code
     - Condition
   * - ``MALFORMED``
     - 6
     - Unknown opcode, channel not below ``NUM_CHANNELS``, code rate not below
       2^47, a code step above two chips (2^49) in magnitude, or for START a
       shadow that is invalid: ``LEN`` outside 256 to 16,384, ``INT_EPOCHS``
       zero, ``BOC_RATIO * LEN`` odd, ``OVL_EN`` with ``OVL_LEN`` zero,
       ``ALIGN_RES`` not below ``OVL_LEN`` with ``ALIGN_EN``, or a code phase
       not below ``LEN`` chips.
   * - ``MISALIGNED``
     - 1
     - Target not a multiple of 4.
   * - ``STOPPED``
     - 4
     - Anything but START for a channel that is neither running nor has a
       START queued or under way.
   * - ``LATE``
     - 2
     - Target below the write index of the channel's port (the shadow's port
       for START), or that port is down.
   * - ``ORDER``
     - 3
     - Target block not above the block of the channel's newest queued or
       applied target since its last START or STOP.
   * - ``FULL``
     - 5
     - Two commands already queued.

STOP is never rejected except as ``MALFORMED``. A channel that stops for any
reason (STOP, port down, overrun, configuration error) has its queue flushed
when the stop is decided, and the ``ORDER`` check starts afresh. A STOP for a
stopped channel only flushes its queue and leaves the last stop reason as it
was. A START queued while its port goes down waits for the port to come up,
and its pass then overruns if the target's block has been overwritten. A rejected command changes
nothing, is counted in its reason's counter, sets ``IRQ_CMD_REJECT`` and, on
the register path, answers the ``CMD_ISSUE`` write with SLVERR. No command
source ever waits for a channel. Because an accepted target is never below the
write index, the pass that holds it always finds the command queued.

Loop engine
-----------

Every dump passes through the loop engine before it reaches the dump ring. The
loop engine forms the carrier, code and subcarrier discriminators from the
dump's eight taps, runs the loop filters of the dump's channel, returns one
loop update to channel control and completes the dump record with its results.
It takes dumps from the engines' dump FIFOs in round robin, at most one every
16 core cycles. A channel never has two dumps in the loop engine, because it is
not scheduled again until its update has returned.

A dump carries the loop words (``CFG_LOOP0`` to ``3``), ``BOC_RATIO`` and the
configured tap code offsets of the configuration that its integration used, so
each dump is processed with the configuration of its own version. The gains
come from one of eight global loop profiles, selected by ``PROFILE``.

When the record path cannot take a record (the AXI master is busy), the loop
engine stops taking dumps, so the engines' dump FIFOs fill and the engines
stall as described under Dumps. The loop engine never drops a dump.

Tap roles
~~~~~~~~~

The host places the taps through the tap table. The loop engine reads them in
these roles. An early tap has a positive ``CODE_OFS`` (or ``SC_OFS``), so its
replica leads the prompt.

.. list-table::
   :header-rows: 1

   * - Tap
     - ``TRACK_CONV``
     - ``TRACK_BJ``
     - ``TRACK_DE``
     - ``TRACK_DE`` with ``FOUR_POINT``
   * - 0
     - prompt
     - prompt
     - prompt
     - prompt
   * - 1
     - early
     - early
     - code early
     - code early, subcarrier early
   * - 2
     - late
     - late
     - code late
     - code early, subcarrier late
   * - 3
     - not used
     - very early (one sub-chip)
     - subcarrier early
     - code late, subcarrier early
   * - 4
     - not used
     - very late (one sub-chip)
     - subcarrier late
     - code late, subcarrier late

Taps 5 to 7 are free for the host and are only reported. A positive code or
subcarrier discriminator means that the received signal leads the prompt
replica, and a positive loop term advances the replica.

Notation
~~~~~~~~

Every quantity is an integer and every operation is exact unless stated.
``x >>> k`` is the arithmetic right shift (the floor of ``x / 2^k``).
``sat_N(x)`` clamps ``x`` to the ``N``-bit signed range. ``bitlen(x)`` of
``x >= 0`` is the number of bits needed to write ``x`` (``bitlen(0) = 0``). A
gain ``G`` is a 16-bit signed mantissa ``m`` and a 5-bit signed exponent
``k`` (-16 to 15), and ``g(G, e) = m e 2^k`` for ``k >= 0`` and
``(m e) >>> -k`` for ``k < 0``. ``T_j = (I_j, Q_j)`` is the dumped value of
tap ``j`` (24 bits signed). Results of step ``n`` below are used by the later
steps of the same dump. ``state`` is the channel's loop state before the dump.

Steps per dump
~~~~~~~~~~~~~~

1. Loop state. For a dump with ``FIRST`` the state is initialized and nothing
   is read: ``FLL = FLL_PULLIN``, the lock count, all four integrators
   (``W1``, ``W2``, ``U``, ``V``), the difference filter ``F`` and both jump
   counters are 0, the previous angle is invalid, the spacing filter is
   ``WIDE 2^16`` and the stored tracking mode is the dump's. Otherwise, when
   the dump's tracking mode differs from the stored one (a commit has switched
   it), the entry is handed over: on entry to ``TRACK_DE``, ``V = 0``,
   ``F = 0`` and the spacing filter is ``WIDE 2^16``; on entry to ``TRACK_BJ``
   both jump counters are 0; everything else carries over.
   ``WIDE = min(|CODE_OFS_1|, 2047)`` from the dump's tap code offsets.

2. Magnitudes and angles. Each tap goes through a CORDIC in vectoring mode.
   The start is ``x = -4 I``, ``y = -4 Q``, ``z = 2^31`` when ``I < 0``, and
   ``x = 4 I``, ``y = 4 Q``, ``z = 0`` otherwise. For ``i = 0`` to 23: when
   ``y >= 0``, ``x, y, z = x + (y >>> i), y - (x >>> i), z + A_i``,
   otherwise ``x, y, z = x - (y >>> i), y + (x >>> i), z - A_i``, with ``z``
   modulo 2^32 and ``A_i = round(2^32 atan(2^-i) / (2 pi))`` (536,870,912,
   316,933,406, 167,458,907, 85,004,756, and so on down to 81 for ``i = 23``).
   ``x`` and ``y`` fit 28 bits signed. The magnitude is ``M_j = x`` at the
   end (about 6.587 times ``|T_j|``) and the angle ``theta_j = z``, in units of
   2^-32 cycle. Only ``theta_0`` is used.

3. Prescaling for products. ``ns = max(0, bitlen(M_0) - 17)`` and
   ``t_j = (sat_16(I_j >>> ns), sat_16(Q_j >>> ns))`` for every tap, so the
   prompt ``p = t_0`` fits 15 bits and the other taps keep a factor of 1.6 of
   headroom before they clamp.

4. Carrier discriminators. ``fold(a)`` of a 32-bit angle is
   ``((a + 2^30) mod 2^31) - 2^30``, which removes data bit flips. The Costas
   arctangent is ``e_p = fold(theta_0) >>> 15``. The FLL discriminator is the
   cross and dot arctangent ``atan2(cross, dot)`` of consecutive prompts,
   which is the difference of their angles, so it is formed without products:
   ``e_f = fold((theta_0 - theta_prev) mod 2^32) >>> 15`` when the previous
   angle is valid and 0 otherwise. Both are 16 bits signed in units of 2^-17
   cycle. The state keeps ``theta_prev = theta_0``, now valid.

5. Code and subcarrier discriminators. ``div(n, d)`` is 0 for ``d = 0`` and
   otherwise ``s min(floor(|n| 2^14 / d), 32767)`` with ``s`` the sign of
   ``n`` (+1 for 0). For an early tap ``a`` and a late tap ``b`` the dot form
   is ``div((a_I - b_I) p_I + (a_Q - b_Q) p_Q, p_I^2 + p_Q^2)`` on the
   prescaled taps and the envelope form is ``div(M_a - M_b, M_a + M_b)``.
   ``NORM`` selects the envelope form (set) or the dot form (clear).

   * ``TRACK_CONV`` and ``TRACK_BJ``: ``D_code`` from taps 1 and 2,
     ``D_sc = 0``.
   * ``TRACK_DE``: ``D_code`` from taps 1 and 2, ``D_sc`` from taps 3 and 4.
   * ``TRACK_DE`` with ``FOUR_POINT``: the code pair is (taps 1 + 2, taps
     3 + 4) and the subcarrier pair is (taps 1 + 3, taps 2 + 4). The dot form
     is ``div((a - b) . p, 2 (p_I^2 + p_Q^2))`` with ``a`` and ``b`` the sums
     of the prescaled taps, and the envelope form is
     ``div(M_a - M_b, M_a + M_b)`` with the sums of the magnitudes.

6. Carrier filter. In FLL mode (``FLL`` set) ``W1 = sat_48(W1 + g(KF0,
   e_f))``, ``W2 = 0`` and the carrier loop rate is ``r_c = W1``. The lock
   count is incremented (up to 255) when ``|e_f| <= FLL_THR`` and cleared
   otherwise, and ``FLL`` is cleared once the count reaches ``FLL_COUNT``, so
   the next dump runs the PLL from the frequency that the FLL reached. In PLL
   mode the second-order filter is ``W1 = sat_48(W1 + g(KP2, e_p) + g(KF1,
   e_f))`` and ``r_c = sat_48(W1 + g(KP1, e_p))``. With ``CARR_ORDER3`` it is
   preceded by ``W2 = sat_48(W2 + g(KP3, e_p) + g(KF2, e_f))``, and the new
   ``W2`` is added into ``W1`` as well. ``KF1`` and ``KF2`` give the FLL-assisted
   PLL, and zero gains give a pure PLL. Each sum is formed in full and
   saturated once.

7. Carrier aiding. ``a_k = (r_c AID_CODE) >>> (16 + AID_SHIFT)`` with
   ``AID_CODE`` unsigned, the ratio of the chip rate to the carrier
   frequency (for GPS L1 C/A, ``AID_SHIFT = 10`` and
   ``AID_CODE = round(2^26 / 1540) = 43,577``). The subcarrier aiding is
   ``a_s = sat_48(BOC_RATIO a_k)``.

8. Code and subcarrier filters. The DLL gives ``r_k = sat_48(a_k +
   g(KD1, D_code))``, or with ``CODE_ORDER2`` first ``U = sat_48(U + g(KD2,
   D_code))`` and then ``r_k = sat_48(a_k + U + g(KD1, D_code))``. In
   ``TRACK_DE`` the SLL gives ``r_s`` from ``a_s``, ``D_sc``, ``KS1``, ``KS2``
   and ``V`` in the same way. In the other modes ``r_s = 0`` and ``V = 0``,
   because the engine slaves the subcarrier to the code.

9. Code and subcarrier difference, combined range. With the dump's code phase
   ``C = chip 2^48 + fraction``, subcarrier phase
   ``S = count 2^48 + fraction`` and ``R = BOC_RATIO``, the difference is
   ``delta = (S - R C) mod 2^64`` read as signed, in units of 2^-48 sub-chip.
   The nearest whole number of sub-chips is ``n = (delta + 2^47) >>> 48``,
   and the combined range is ``rho = (S - n 2^48) mod 2^64`` for ``R > 0``
   (the subcarrier estimate moved by whole sub-chips to within half a sub-chip
   of the code estimate) and ``rho = C`` for ``R = 0``. In the slaved modes
   ``delta`` is 0 and ``rho = S``. ``delta_14 = sat_16((delta + 2^33) >>> 34)``
   is the difference in units of 2^-14 sub-chip.

10. DLL-to-SLL correction (``TRACK_DE``). The difference filter is
    ``F = sat_32(F + (delta_14 - (F >>> 16)) ALPHA)``, a first-order filter
    with ``ALPHA`` in units of 2^-16 (the reference's coefficient of 0.01 is
    655). With ``DE_CORR`` set and ``|F >>> 16| >= 2^13`` (half a sub-chip) a
    correction is made: the subcarrier step is ``-delta``, which puts the
    subcarrier onto the code estimate, ``F`` becomes 0 and the spacing filter
    is reset to ``WIDE 2^16``. This is the improved DLL-to-SLL correction of
    "Advanced Receiver Design for Modernised GNSS Signals", section 7.4. In
    the other modes ``F = 0``.

11. Adaptive spacing (``TRACK_DE`` with ``ADAPT``). Without a correction the
    spacing filter moves towards ``NARROW``:
    ``SF = SF + (NARROW - (SF >>> 16)) BETA``, with ``BETA`` in units of
    2^-16 (0.02 is 1,311). The filtered spacing ``q = SF >>> 16`` is quantized
    to steps of ``2^STEP_LOG2`` above ``NARROW``:
    ``spacing = NARROW`` when ``q <= NARROW`` and otherwise
    ``NARROW + (((q - NARROW) >>> STEP_LOG2) << STEP_LOG2)``. The update
    carries it with ``spacing_en`` set, and the engine applies it to taps 1 to
    4 from the next pass start (see Loop updates). This is the adaptive
    spacing of section 7.5 of the same document, quantized to tap-table steps.
    Without ``ADAPT`` or outside ``TRACK_DE`` no spacing is sent and ``SF`` is
    kept.

12. Bump-jumping (``TRACK_BJ``). With the magnitudes of taps 0, 3 and 4: when
    ``M_3 > M_0`` and ``M_3 >= M_4`` the early counter is incremented (up to
    255) and the late counter decremented (down to 0); otherwise when
    ``M_4 > M_0`` the late counter is incremented and the early counter
    decremented; otherwise both are decremented. When ``BJ_THR`` is not 0 and
    the early counter reaches it, the channel jumps early by the code step
    ``CODE_OFS_3 2^40`` (one sub-chip as the host placed the very early tap),
    and when the late counter reaches it, by ``CODE_OFS_4 2^40``. Both
    counters are then 0. The subcarrier follows the code, since it is slaved.
    In the other modes the counters are 0.

13. Control mode. In ``CTRL_SCALAR`` and ``CTRL_BLENDED`` the update carries
    ``r_c``, ``r_k`` and ``r_s`` as loop rate terms and the steps of steps 10
    and 12 (the blended mode differs only in the command rates that the host
    adds). In ``CTRL_VECTOR`` every step above is still made and reported, and
    a jump or correction still clears its counters or filter, but the
    integrators ``W1``, ``W2``, ``U`` and ``V`` are set to 0 after the dump and
    the update carries zero rates and no steps. The host sees the jump or
    correction in the record and applies it with a RATE step. A change of
    control mode therefore starts the loops from zero integrators, added to
    whatever the commands hold.

14. Update. The update carries the dump's channel and configuration version,
    ``rate_en`` set, the three loop rates, ``step_en`` when it holds a step
    (code step from a jump, subcarrier step from a correction, carrier step
    always 0) and the spacing. The loop state is written back in full.

The update returns to channel control within 200 core cycles after the dump
left its engine's FIFO, when the record path is free.

Loop update application
~~~~~~~~~~~~~~~~~~~~~~~

Channel control applies an update at the channel's next pass start, as stated
under Loop updates. The spacing rule of the engine is part of it. The channel
context holds a spacing (11 bits, units of 2^-8 chip), set to 0 at START and
at a commit switch. An update with ``spacing_en`` and a current configuration
version sets it from that pass start on (an update of an old version loses it
with its steps and subcarrier terms). While the configuration in use has
``TRACK_DE`` and the spacing is not 0, each of taps 1 to 4 whose configured
``CODE_OFS`` is not 0 uses ``+spacing`` (positive ``CODE_OFS``) or ``-spacing``
(negative) as its code offset. Every other offset comes from the tap table. A
spacing change inside an integration therefore mixes two spacings in that one
integration, for at most the samples of one pass.

Registers
---------

All registers are 32 bits wide at word-aligned addresses, and address bits
[1:0] are ignored. Writes must have all four strobes set. Any other strobe
pattern is refused with SLVERR at every address and writes nothing. Reads of unmapped addresses return 0 with OKAY, and writes to
unmapped or read-only addresses are ignored with OKAY. Only the cases named
here answer SLVERR. Access types are RO (read only), RW, W1C (write one to
clear), W1S (write one to set) and WO (write only, reads 0).

Global (0x0000)
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x47524430
     - Block identifier.
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [3:0] ports, [11:4] channels, [15:12] engines, [19:16] log2 FFT points.
   * - 0x00C
     - ``SCRATCH``
     - RW
     - 0
     - Free for software.
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [13:0] interrupt causes (table below).
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [13:0] enables. ``o_irq`` is the OR of status AND enable, one cycle
       after the cause.
   * - 0x020 + 4e
     - ``ENGINE_STALLS``
     - RO
     - 0
     - Core cycles engine ``e`` stalled on its full dump FIFO, wraps

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - ``DUMP_RING``: dump ring fill reached its threshold
   * - 1
     - ``MEAS_RING``: measurement ring fill reached its threshold
   * - 2
     - ``ACQ_RING``: acquisition ring fill reached its threshold
   * - 3
     - ``TIC``
   * - 4
     - ``ACQ_DONE``
   * - 5
     - ``REACQ``: reacquisition request
   * - 6
     - ``OVERRUN``: a channel was stopped by a buffer overrun
   * - 7
     - ``FIFO_OVERFLOW``
   * - 8
     - ``CMD_REJECT``
   * - 9
     - ``AXI_ERROR``: an error response stopped a ring
   * - 10
     - ``CFG_ERROR``
   * - 11
     - ``PORT_DOWN``
   * - 12
     - ``TIME_MARK``
   * - 13
     - ``FROZEN_WRITE``

A cause that is set by the hardware in the cycle in which the host clears it
stays set.

Ports (0x0100 + 0x40 p)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``PORT_CTRL``
     - RW
     - 0
     - [0] ``DC_EN``, [7:4] ``DC_SHIFT``, [8] ``BLANK_EN``, [9] ``NOTCH_EN``
   * - 0x04
     - ``BLANK_THR``
     - RW
     - 0
     - [15:0] threshold, units of 2^-10 level
   * - 0x08
     - ``HIST_WINDOW``
     - RW
     - 0
     - [23:0] window in samples
   * - 0x0C
     - ``PORT_STATUS``
     - RO, W1C
     - 0
     - [0] ``UP`` (RO), [1] ``OVERFLOW`` (W1C), [2] ``DISCONTINUITY`` (W1C)
   * - 0x10
     - ``DROP_COUNT``
     - RO
     - 0
     - Dropped samples, wraps
   * - 0x14
     - ``BLANK_COUNT``
     - RO
     - 0
     - Blanked samples, wraps
   * - 0x18
     - ``DC_EST``
     - RO
     - 0
     - [15:0] I estimate, [31:16] Q estimate
   * - 0x1C
     - ``HIST_SEQ``
     - RO
     - 0
     - Published histogram windows
   * - 0x20
     - ``DOWN_COUNT``
     - RO
     - 0
     - [15:0] times the port went down

Histogram bin ``k`` of port ``p`` is read at ``0x0200 + 0x40 p + 4 k`` (RO).

Time base (0x0300)
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300
     - ``TB_NOW_LO``
     - RO
     - 0
     - ``T[31:0]``; the read latches ``T[63:32]`` for ``TB_NOW_HI``
   * - 0x304
     - ``TB_NOW_HI``
     - RO
     - 0
     - Latched ``T[63:32]``
   * - 0x308
     - ``TB_CTRL``
     - RW
     - 0
     - [1:0] ``REF_PORT``, [4] ``TIC_EN``, [5] ``PPS_EN``
   * - 0x30C
     - ``TB_STATUS``
     - RO
     - 0
     - [1:0] active reference, [2] ``LIVE`` (some port up)
   * - 0x310
     - ``TIC_PERIOD``
     - RW
     - 32,736
     - [21:0] samples
   * - 0x314
     - ``TIC_NEXT_LO``
     - RW
     - 32,736
     - Staged until ``TIC_NEXT_HI`` is written
   * - 0x318
     - ``TIC_NEXT_HI``
     - RW
     - 0
     - The write loads the 64-bit value
   * - 0x31C
     - ``TIC_COUNT``
     - RO
     - 0
     - Tics fired, wraps
   * - 0x320
     - ``PPS_NEXT_LO``
     - RW
     - 0
     - Staged until ``PPS_NEXT_HI`` is written
   * - 0x324
     - ``PPS_NEXT_HI``
     - RW
     - 0
     - The write loads the 64-bit value
   * - 0x328
     - ``PPS_WIDTH``
     - RW
     - 3,273,600
     - [23:0] samples
   * - 0x330
     - ``MARK_LO``
     - RO
     - 0
     - Index of the last time mark; the read latches ``MARK_HI``
   * - 0x334
     - ``MARK_HI``
     - RO
     - 0
     - Latched high word
   * - 0x338
     - ``MARK_COUNT``
     - RO
     - 0
     - Time marks captured

Reads of ``TIC_NEXT_LO``/``HI`` and ``PPS_NEXT_LO``/``HI`` return the live
values.

Rings (0x0400 + 0x20 r)
~~~~~~~~~~~~~~~~~~~~~~~

Ring ``r`` is 0 for dumps, 1 for measurements, 2 for acquisition results and
3 for vector commands.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``RING_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``CLEAR`` (WO: zeroes both pointers while disabled),
       [12:8] ``SIZE_LOG2`` (12 to 24)
   * - 0x04
     - ``RING_BASE``
     - RW
     - 0
     - Byte address, aligned to the ring size
   * - 0x08
     - ``RING_WPTR``
     - RO (RW for ring 3)
     - 0
     - Byte offset of the next record to write
   * - 0x0C
     - ``RING_RPTR``
     - RW (RO for ring 3)
     - 0
     - Byte offset of the next record to read
   * - 0x10
     - ``RING_THRESH``
     - RW
     - 0
     - Fill in bytes that sets the ring's interrupt cause (0: never)
   * - 0x14
     - ``RING_STATUS``
     - RO
     - 0
     - [0] ``ERROR``, [1] ``FULL``, [3:2] last error response
   * - 0x18
     - ``RING_DROPS``
     - RO
     - 0
     - Records dropped, wraps

Commands (0x0500)
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x500 to 0x53C
     - ``CMD_DATA0`` to ``CMD_DATA15``
     - RW
     - 0
     - The command, in the command format below
   * - 0x540
     - ``CMD_ISSUE``
     - WO
     - 
     - Any write checks and issues the command; SLVERR if rejected
   * - 0x544
     - ``CMD_LAST``
     - RO
     - 0
     - [2:0] reason of the last register-path command (0 accepted),
       [14:8] its channel
   * - 0x548 to 0x55C
     - ``REJ_COUNT1`` to ``REJ_COUNT6``
     - RO
     - 0
     - Rejections per reason code 1 to 6, all sources
   * - 0x560
     - ``ACCEPT_COUNT``
     - RO
     - 0
     - Commands accepted, all sources

Commit (0x0600)
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x600 to 0x60C
     - ``COMMIT_ARM0`` to ``3``
     - W1S
     - 0
     - Bit ``c mod 32`` of word ``c / 32`` arms channel ``c``; reads show
       armed channels
   * - 0x610 to 0x61C
     - ``COMMIT_FROZEN0`` to ``3``
     - RO
     - 0
     - Channels whose shadow is frozen
   * - 0x620
     - ``FROZEN_WRITES``
     - RO
     - 0
     - Refused writes to frozen shadows

Code RAM window (0x0700)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x700
     - ``CODE_ADDR``
     - RW
     - 0
     - [14:0] word address
   * - 0x704
     - ``CODE_DATA``
     - RW
     - 
     - Reads or writes the word at ``CODE_ADDR``, then increments it

The code RAM holds 64 slots of 16,384 chips. Word ``w`` holds chips ``32w`` to
``32w + 31`` of the RAM, chip ``32w + b`` in bit ``b``, and slot ``s`` starts
at word ``512 s``. A chip bit of 1 is the replica value -1. Code RAM contents
are undefined after power-up and are kept through a core reset.

Loop profiles (0x0800 + 0x40 k)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Eight profiles, ``k`` = 0 to 7, hold the gains and thresholds of the loop
engine. All fields are RW with reset value 0. A gain word holds the mantissa
in [15:0] (signed) and the exponent in [20:16] (signed, -16 to 15). A profile
written while a channel uses it takes effect from some dump on; the order is
free, so change a profile only while no running channel selects it.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00, 0x04, 0x08
     - ``KP1``, ``KP2``, ``KP3``
     - PLL gains (gain words)
   * - 0x0C
     - ``KF0``
     - FLL gain in FLL mode
   * - 0x10, 0x14
     - ``KF1``, ``KF2``
     - FLL assist gains in PLL mode
   * - 0x18, 0x1C
     - ``KD1``, ``KD2``
     - DLL gains
   * - 0x20, 0x24
     - ``KS1``, ``KS2``
     - SLL gains
   * - 0x28
     - ``LOOP_FLL``
     - [15:0] ``FLL_THR``, [23:16] ``FLL_COUNT``
   * - 0x2C
     - ``LOOP_DE``
     - [15:0] ``ALPHA``, [31:16] ``BETA``
   * - 0x30
     - ``LOOP_SPACING``
     - [10:0] ``NARROW``, [18:16] ``STEP_LOG2``
   * - 0x34
     - ``LOOP_BJ``
     - [7:0] ``BJ_THR``
   * - 0x38, 0x3C
     - 
     - Reserved for the lock supervisor, RW

Channel status (0x1000 + 0x10 c)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0
     - ``CH_STATE``
     - RO, W1C
     - 0
     - [0] running (set by the pass that applies START, clear until then),
       [3:1] last stop reason, [4] armed, [5] frozen,
       [7:6] configuration version, [9:8] queued commands,
       [10] ``OVERRUN`` (W1C)
   * - 0x4
     - ``CH_EPOCH``
     - RO
     - 0
     - Epoch count after the last pass
   * - 0x8
     - ``CH_DUMPS``
     - RO
     - 0
     - Dumps taken, wraps
   * - 0xC
     - ``CH_BLOCK``
     - RO
     - 0
     - Low 32 bits of the next block to process (the block after the one
       under way while a pass runs)

Stop reasons: 0 none, 1 ``HOST``, 2 ``OVERRUN``, 3 ``PORT``, 4 ``CONFIG``,
5 ``LOCK``.

Channel configuration shadow (0x2000 + 0x40 c)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All fields are RW with reset value 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``CFG_MODE``
     - [1:0] ``TRACK`` (0 conventional, 1 double estimator, 2 bump-jumping),
       [3:2] ``CTRL`` (0 scalar, 1 vector, 2 blended), [8:4] ``BOC_RATIO``
       (sub-chips per chip, 0 for BPSK), [9] ``BOC_COS``, [12:10] ``SHIFT``,
       [14:13] ``PORT``, [15] ``OVL_EN``, [16] ``ALIGN_EN``
   * - 0x04
     - ``CFG_CODE``
     - [5:0] ``CODE_SLOT``, [13:8] ``OVL_SLOT``, [29:16] ``OVL_OFFSET``
   * - 0x08
     - ``CFG_LEN``
     - [14:0] ``LEN`` (code length in chips), [30:16] ``OVL_LEN``
   * - 0x0C
     - ``CFG_INT``
     - [9:0] ``INT_EPOCHS``, [29:16] ``ALIGN_RES``
   * - 0x10 to 0x2C
     - ``CFG_TAP0`` to ``7``
     - [11:0] ``CODE_OFS``, [27:16] ``SC_OFS``
   * - 0x30
     - ``CFG_LOOP0``
     - [2:0] ``PROFILE``, [3] ``FLL_PULLIN``, [4] ``NORM``, [5] ``FOUR_POINT``,
       [6] ``ADAPT``, [7] ``CARR_ORDER3``, [8] ``CODE_ORDER2``, [9] ``DE_CORR``
   * - 0x34
     - ``CFG_LOOP1``
     - [15:0] ``AID_CODE``, [19:16] ``AID_SHIFT``
   * - 0x38, 0x3C
     - ``CFG_LOOP2``, ``CFG_LOOP3``
     - Stored and carried with the dumps, reserved for the lock supervisor

Command format
--------------

A command is 64 bytes, sixteen little-endian 32-bit words, the same in
``CMD_DATA`` and in the command ring. 48-bit fields take the low word and bits
[15:0] of the next.

.. list-table::
   :header-rows: 1

   * - Words
     - Field
   * - 0
     - [3:0] opcode (1 START, 2 RATE, 3 STOP), [14:8] channel,
       [16] ``CARR_STEP_EN``, [17] ``CODE_STEP_EN``, [18] ``SC_STEP_EN``,
       [19] ``SC_RATE_EN``
   * - 1
     - Reserved, 0
   * - 2, 3
     - Target sample index (64 bits)
   * - 4, 5
     - Carrier rate (signed 48 bits)
   * - 6, 7
     - Code rate (48 bits)
   * - 8, 9
     - Subcarrier rate (48 bits)
   * - 10, 11
     - Carrier phase: START fraction, RATE signed step (48 bits)
   * - 12, 13
     - Code phase: START ``chip * 2^48 + fraction``, RATE signed step
       (64 bits)
   * - 14, 15
     - Subcarrier phase: START ``count * 2^48 + fraction``, RATE signed step
       (64 bits)

Records
-------

Records are written as 128-bit beats, beat 0 at the lowest address; within a
beat, bit 0 is the lowest bit of the lowest byte. Fields not listed are 0.

Dump record (16 beats, 256 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [63:0]
     - Sample index ``n`` at which the integration closed
   * - 0
     - [95:64]
     - Epoch count ``E(n)``
   * - 0
     - [102:96]
     - Channel
   * - 0
     - [111:104]
     - Flags: [0] ``SAT``, [1] ``FIRST``, [2] ``SHORT``, [3] ``COMMIT``
   * - 0
     - [113:112]
     - Configuration version of the integration
   * - 0
     - [115:114], [117:116]
     - Tracking mode, control mode
   * - 1 to 4
     - 
     - Tap ``j`` in beat ``1 + j / 2``: I in [31:0] and Q in [63:32] for even
       ``j``, I in [95:64] and Q in [127:96] for odd ``j``; 24-bit values
       sign-extended to 32
   * - 5
     - [61:0]
     - Code phase at ``n``: ``chip * 2^48 + fraction``
   * - 5
     - [111:64]
     - Carrier phase fraction at ``n``
   * - 5
     - [127:112]
     - Subcarrier sub-chip count at ``n``
   * - 6
     - [31:0]
     - Carrier cycle count at ``n``
   * - 6
     - [45:32]
     - Overlay index ``o(n)``
   * - 6
     - [95:48]
     - Subcarrier phase fraction at ``n``
   * - 6
     - [127:96]
     - Loop word 0: [9:0] C/N0 in 0.1 dB-Hz, [10] phase lock, [11] code lock,
       [12] frequency lock, [13] ambiguity valid, [14] false-lock suspect,
       [15] bit sync
   * - 7
     - [47:0]
     - Carrier rate in use at ``n``
   * - 7
     - [95:48]
     - Code rate in use at ``n``
   * - 7
     - [127:96]
     - Loop word 1: [15:0] code discriminator ``D_code``, [31:16] carrier
       discriminator ``e_p``
   * - 8
     - [63:0]
     - Combined range ``rho``
   * - 8
     - [79:64], [95:80], [111:96], [127:112]
     - ``D_code``, ``D_sc``, ``e_p``, ``e_f``
   * - 9
     - [47:0], [95:48], [127:96]
     - ``r_c``, ``r_k``, prompt angle ``theta_0``
   * - 10
     - [47:0], [63:48], [95:64]
     - ``r_s``, ``delta_14``, difference filter ``F`` after the dump
   * - 10
     - [123:96], [127:124]
     - Prompt magnitude ``M_0``, prescale ``ns``
   * - 11
     - [63:0], [127:64]
     - Code step and subcarrier step of the update
   * - 12
     - [27:0], [59:32], [91:64], [123:96]
     - ``M_1`` to ``M_4``
   * - 13
     - [27:0], [59:32], [91:64]
     - ``M_5`` to ``M_7``
   * - 13
     - [103:96], [111:104], [119:112]
     - Early and late jump counters, FLL lock count, after the dump
   * - 13
     - [124:120]
     - Flags: [0] ``FLL`` after the dump, [1] jump, [2] correction,
       [3] ``spacing_en``, [4] vector control
   * - 14
     - [10:0], [63:32]
     - Spacing of the update, spacing filter ``SF`` after the dump

The loop engine writes loop word 0 bit 12 (frequency lock, the inverse of
``FLL`` after the dump), loop word 1 and beats 8 to 14. The other loop word 0
fields and beat 15 belong to the lock supervisor and are 0 until it is built.
The quantities are those of the steps under Loop engine.

Measurement record (4 beats, 64 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One record per channel running at a tic, then one closing record with channel
127. Not built yet.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [63:0], [95:64], [102:96]
     - Tic index, tic count, channel
   * - 0
     - [111:104]
     - Flags: [0] snapshot valid, [1] stopped before the tic,
       [2] ambiguity valid, [3] code lock, [4] phase lock
   * - 1
     - [61:0], [95:64], [109:96]
     - Code phase, epoch count, overlay index at the tic
   * - 2
     - [47:0], [79:48], [95:80]
     - Carrier fraction, carrier cycles, sub-chip count
   * - 2
     - [127:96]
     - Carrier rate bits [31:0]
   * - 3
     - [47:0], [111:48]
     - Subcarrier fraction; combined range (chips times 2^48, ``TRACK_DE``:
       subcarrier phase with the sub-chip ambiguity resolved by the code
       phase; other modes: the code phase)

``ambiguity valid`` is cleared at START, at each jump and on false-lock
suspicion, and set only after the false-lock monitor's confirmation period.
Software must not use the combined range of a record without it.

Acquisition result record (4 beats, 64 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Not built yet. Beat 0 holds the request tag, port, code slot, status and the
noise floor; beats 1 to 3 hold the top four peaks (code phase in decimated
samples, Doppler in units of 2^-8 bin, magnitude) and the BOC side-peak test
result. With segmented codes the coherent sum of segment products multiplies
segment ``m``, starting at decimated sample ``n0 = m N / 2``, by
``exp(-j 2 pi k n0 / N)`` for a bin shift of ``k``, which is ``(-1)^(k m)``.

Rings
-----

A ring is a region of ``2^SIZE_LOG2`` bytes at ``RING_BASE``. ``WPTR`` and
``RPTR`` are byte offsets. The ring is empty when they are equal and full when
one more record would make them equal, so one record slot always stays free.

``SIZE_LOG2`` reads back as written. A value outside 12 to 24 acts as the
nearer limit. ``FULL`` is live: it is set while the next record would be
dropped for lack of room, counting records in flight. ``CLEAR`` also makes
the ring ignore the responses of records still in flight.

Record rings
  A record is written at ``RING_BASE + WPTR`` as one INCR burst of its beats
  (``awsize`` 4, ``awlen`` beats - 1, ``awcache`` 0011, ``awprot`` 000,
  ``awid`` the ring number, all strobes set). ``WPTR`` advances past the
  record only after the burst's OKAY response. Several bursts may be
  outstanding and ``WPTR`` advances in record order. Records issued but not
  yet answered count as occupied. A record that meets a full or disabled ring
  is dropped and counted in ``RING_DROPS``. Dump records are written in the
  order the engines produced them (across engines, in the order the dump path
  took them). When the fill after an advance is at least ``RING_THRESH``, the
  ring's interrupt cause is set.

Errors
  A SLVERR or DECERR response sets ``ERROR``, records the response, clears
  ``ENABLE`` and sets ``IRQ_AXI_ERROR``. The failing record and those behind
  it do not advance ``WPTR``. Records already issued still complete on the
  bus, and responses still outstanding are collected and ignored. Setting ``ENABLE`` again clears ``ERROR``.

Command ring
  Software writes 64-byte commands (the command format below) into the ring
  and then advances ``WPTR``, whose bits below 6 are ignored. While
  ``ENABLE`` is set and ``RPTR`` differs from ``WPTR``, the reader fetches the
  commands from ``RING_BASE + RPTR`` on the read channel, one command per
  burst (``arlen`` 3, ``arsize`` 4, INCR, ``arcache`` 0011, ``arprot`` 000,
  ``arid`` 3), with up to four bursts outstanding. Since the ring size is a
  power of two of at least 4,096 bytes, a burst never crosses the ring end.
  The read channel belongs to the reader alone, and the record writers share
  the write channels, so reads and writes never wait for each other. Each
  command whose four beats arrive with OKAY is checked exactly like a
  register command, and ``RPTR`` advances by 64 (modulo the ring size) when
  its verdict is given. A rejected ring command is counted in its reason's
  ``REJ_COUNT``, in ``RING_DROPS`` of ring 3, and sets ``IRQ_CMD_REJECT``.
  ``CMD_LAST`` reports register commands only. Nothing is ever held back by a
  channel, because the checks never wait.

Command sources
  Commands reach the checks from three sources: the register path
  (``CMD_ISSUE``), the acquisition hand-off and the command ring. One command
  is checked every two core cycles at most. When several are waiting, the
  register path goes first, then the acquisition hand-off, then the ring. Each
  command is checked against the state left by the ones before it, so for
  two commands to one channel the order of the check decides (for example
  ``ORDER`` or ``FULL``). A command is checked only against the write index
  of its port and the channel's queue, never against the progress of the
  channel's passes, so the cycle on which it arrives relative to a dump or a
  loop update of its channel does not matter. A RATE whose target lies in the
  vector holding an epoch follows the rule under Order of meeting requests.

Command ring errors
  A SLVERR or DECERR on any beat of a command stops the ring: ``ENABLE`` is
  cleared, ``ERROR`` and the response are recorded, ``IRQ_AXI_ERROR`` is set,
  and neither that command nor any command behind it is checked, so ``RPTR``
  stays at the failing command. Clearing ``ENABLE`` stops the fetch in the
  same way without an error: bursts already issued complete on the bus and
  their data is discarded. Setting ``ENABLE`` again clears ``ERROR`` and
  fetches from ``RPTR`` again. ``CLEAR`` zeroes ``RPTR`` and ``WPTR``.

Resets
------

Core reset (``i_rst_n``)
  Every core register returns to its reset value, every channel is stopped
  and every queue and FIFO in the core is emptied. The AXI4-Lite slave
  accepts nothing while it is low (all ready signals low), and the AXI4 master
  drives every valid low. In-flight AXI transactions are abandoned, so the
  interconnect must be reset with the core. Each port's write side drops
  samples and counts nothing. Samples captured in the first three sample
  clocks after the core reset begins may be taken into the FIFO before the
  write side notices, and are flushed. After the reset every port is down and comes up
  when its FIFO next delivers a sample. The first port up starts at ``W = T``
  with ``T = 0``. Both AXI interfaces can take a transfer in the first cycle
  after the reset ends. The code RAM keeps its contents.

Sample-domain reset of port ``p`` alone
  The port goes down as above. Its FIFO is flushed logically: the entries
  captured before the reset are discarded, and the sample captured at the
  first edge after the release is the first one written. Other ports, the time
  base (through failover if ``p`` was the reference), the tic, PPS and every
  register keep running. When the reset ends and samples arrive again, the
  port comes up re-aligned to the time base.

Order of meeting requests
-------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A command whose target equals the port's write index in the cycle it is
       checked
     - Accepted or rejected as ``LATE``; the order is free. Either outcome is
       safe.
   * - RATE on the vector that holds an epoch
     - The step and new rates apply first. The epoch is found from the
       stepped phase, and the dump reports the new rates.
   * - RATE and a loop update in the same pass
     - Both apply, the update at the pass start and the RATE at its target.
       Steps add.
   * - STOP while a command is queued
     - The queue is flushed. A command accepted after the STOP is queued anew
       (START only, since the channel is stopping or stopped).
   * - START for a running channel
     - The old run ends at the start of the target's block.
   * - Shadow write after START was issued and before its pass
     - The order is free: write the shadow before issuing START.
   * - Commit arm in the cycle of the tic
     - Taken by that tic or the next; the order is free.
   * - Shadow write in the cycle of the freeze
     - Written or refused with SLVERR; the order is free.
   * - Host write to a code slot in use
     - The order with the engines' reads is free; rewrite a code only while
       no channel uses it.
   * - ``RPTR`` write and a ``WPTR`` advance in one cycle
     - Either value may be used for the full check; no record is lost except
       by the full rule.
   * - Interrupt set by hardware and cleared by the host in one cycle
     - It stays set.
   * - Counter read in the cycle it changes
     - Either value.
   * - Histogram read while a window is published
     - Read ``HIST_SEQ`` before and after the bins; equal values mean one
       window.
   * - Port down while a pass of one of its channels is under way
     - The pass completes from buffered samples, and the channel stops at its
       end.
   * - Two engines reading one port's buffer
     - Cannot meet: each engine reads only in its own slot of four.

Errors
------

.. list-table::
   :header-rows: 1

   * - Error
     - Effect
   * - FIFO overflow
     - Erased samples in place of the lost ones, ``DROP_COUNT``,
       ``OVERFLOW``, ``IRQ_FIFO_OVERFLOW``
   * - Port down (reset, stopped clock, long drop run)
     - Channels on the port stopped with ``PORT``, ``DISCONTINUITY``,
       ``IRQ_PORT_DOWN``, time-base failover, re-alignment on return
   * - Core reset
     - Ports drop and hold, the AXI slave accepts nothing
   * - Buffer overrun
     - The pass gives no dump, channel stopped with ``OVERRUN``, its
       ``OVERRUN`` flag and ``IRQ_OVERRUN``
   * - Rejected command
     - Counted per reason, SLVERR on the register path, ``IRQ_CMD_REJECT``
   * - Write to a frozen shadow
     - SLVERR, ``FROZEN_WRITES``, ``IRQ_FROZEN_WRITE``
   * - Code rate in use of half a chip per sample or more, invalid commit
     - Channel stopped with ``CONFIG``, ``IRQ_CFG_ERROR``
   * - Accumulator saturation
     - Clamped, ``SAT`` in the dump
   * - Ring full or disabled
     - Record dropped and counted
   * - AXI error response
     - Ring stopped, ``ERROR``, ``IRQ_AXI_ERROR``
   * - False lock, loss of lock
     - Re-jump, or stop with ``LOCK`` and ``IRQ_REACQ`` (lock supervisor, not
       built yet)
