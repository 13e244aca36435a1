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
  subcarrier terms and phase steps are discarded. In ``CTRL_VECTOR`` the loop terms are held at zero. The loop
  engine is not built yet: every update is returned at once with no change, so
  loop terms stay zero.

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
   * - 0x30 to 0x3C
     - ``CFG_LOOP0`` to ``3``
     - Loop gains and thresholds, stored for the loop engine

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

Dump record (8 beats, 128 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
     - Loop word 1: [15:0] code discriminator, [31:16] carrier discriminator

The loop words are written by the loop engine and are 0 until it is built.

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
the ring ignore the responses of records still in flight. For the command
ring, ``RPTR``, ``RING_STATUS`` and ``RING_DROPS`` read 0 until its reader is
built.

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
  The reader fetches 64-byte commands from ``RPTR`` up to the software
  ``WPTR`` (``arid`` 3, INCR bursts of 4 beats) and advances ``RPTR`` after
  each command has been checked. Rejected ring commands are counted and set
  ``IRQ_CMD_REJECT``. Not built yet.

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
     - Re-jump, or stop with ``LOCK`` and ``IRQ_REACQ`` (loop engine, not
       built yet)
