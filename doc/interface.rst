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

Every sample clock must be derived from one frequency reference. The ports
may differ in phase but not in frequency, because one time base counts the
samples of all of them. A port whose count departs from the time base anyway
is brought back by the drift check (see Sample path).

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
  Two adaptive notch filters per port follow the blanking stage, notch 0 and
  then notch 1, so notch 1 works on what notch 0 leaves and two tones can be
  removed. With notch 0 disabled, notch 1 takes ``y``. Each is a complex notch
  with its zero ``u = exp(j w)`` on the unit circle and its pole at
  ``rho u``, ``H(z) = (1 - u/z) / (1 - rho u/z)``, applied to
  ``x = xI + j xQ``. We use the complex form because the samples
  are complex: one zero removes a tone at its signed frequency without a
  mirror notch at ``-w``, and its two real states (I and Q) are rotated and
  scaled by ``rho`` each sample, which gives the overflow and limit-cycle
  bounds below. The filter is run as a tone estimator ``t`` and a prediction
  ``p = u t[n-1]``: ``e[n] = x[n] - p`` and
  ``t[n] = rho p + (1 - rho) x[n]``, which is the transfer function above.
  The frequency ``w`` is adapted by a gradient step on the notch's own output,
  ``w += mu Im(e conj(p))``.

  Each notch has its own ``NOTCH_CFG`` (enable ``EN``, radius ``RADIUS``,
  step ``STEP``) and ``NOTCH_FREQ`` register. ``rho = 1 - 2^-R`` with
  ``R = RADIUS`` (0 to 12) and ``mu`` is a right shift by ``STEP`` (0 to 31).
  The frequency ``W`` is a signed count of ``2^-24`` cycles per sample and is
  kept in ``[-W_MAX, W_MAX]`` with ``W_MAX = 7 * 2^20`` (0.4375 cycles per
  sample, 14.32 MHz at 32.736 Msps). A value outside that range, written or
  adapted, is clamped to it.

  .. list-table::
     :header-rows: 1

     * - Quantity
       - Format
     * - Notch input ``X`` and output ``E`` (per component)
       - Signed, units of 2^-10 level, within ``+-32767``. The blanking output
         always lies within ``+-30720``.
     * - Coefficient ``C``, ``S`` (``u = (C + j S) / 2^15``)
       - Signed 16-bit.
     * - Tone estimate ``T`` (per component)
       - Signed 22-bit, units of 2^-15 level (five bits below ``X``).
     * - Prediction ``P`` (per component)
       - Signed 17-bit, units of 2^-10 level.
     * - Frequency ``W``
       - Signed 24-bit, ``2^-24`` cycles per sample.

  Coefficients. ``Q[j] = floor(2^17 sin(2 pi (j + 0.5) / 1024) + 0.5)`` for
  ``j = 0..255`` is extended to a full period by
  ``TAB[i] = Q[i mod 256]`` for ``i`` in 0..255 and 512..767 with the sign
  ``+1`` and ``-1`` respectively, and ``TAB[i] = Q[255 - (i mod 256)]`` for
  ``i`` in 256..511 and 768..1023 with the sign ``+1`` and ``-1``
  (``TAB[i]`` is ``2^17 sin(2 pi (i + 0.5) / 1024)`` rounded). For a frequency
  ``W``, ``theta = (W >>> 6) mod 2^18``, ``i = theta >> 8``,
  ``f = (theta mod 256) - 128``, ``b = (f * 51472) >>> 9``,
  ``s0 = TAB[i]`` and ``c0 = TAB[(i + 256) mod 1024]``. Then
  ``C = sat16((c0 * 2^22 - b * s0 + 2^23) >>> 24)`` and
  ``S = sat16((s0 * 2^22 + b * c0 + 2^23) >>> 24)``, where ``sat16`` clamps
  to -32768..32767. This is a first-order interpolation of the table, and over
  all ``W``, ``|u|`` lies between ``1 - 2^-15`` and ``1 + 0.9 * 2^-15``.

  Per processed sample ``n`` with input ``(XI, XQ)``, in this order:

  #. ``(C, S)`` is the coefficient of ``W[n-3]``, where ``W[k]`` is the
     frequency after processed sample ``k`` (the coefficient path is three
     samples deep, so the frequency update is a delayed gradient step).
  #. ``PF_I = C TI - S TQ`` and ``PF_Q = C TQ + S TI``, exact, from the
     current ``T``. ``P = PF >>> 20`` per component.
  #. ``E = sat(X - P)`` per component, with ``sat`` clamping to
     ``+-32767``. ``E`` is the notch output.
  #. ``V = PF * 2^R - PF + X * 2^20`` per component, exact, and
     ``T = trunc(V / 2^(15 + R))``, where ``trunc`` rounds toward zero. This
     is ``rho u t + (1 - rho) x`` with a single rounding.
  #. ``G = XQ PI - XI PQ``, exact. It equals ``Im(e conj(p))`` in units of
     2^-20 level squared, because ``X - P`` is exact before the clamp.
  #. ``W = clamp(W + ((G + H) >>> STEP), -W_MAX, W_MAX)`` with
     ``H = 2^(STEP - 1)`` for ``STEP > 0`` and 0 otherwise. The step is
     rounded to nearest, because a floored step drifts by half an LSB per
     sample under noise and walks an idle notch off to the range limit.

  A processed sample is a sample of the port that is not erased while the
  notch is enabled. An erased sample passes as erased and changes no notch
  state, like the DC estimate. With ``EN`` clear the notch passes ``X``
  unchanged.

  Clearing sets ``T = 0``, sets ``W`` to the start value of ``NOTCH_FREQ`` and
  marks the next three processed samples as warm-up samples. A warm-up sample
  passes ``X`` unchanged and leaves ``T = 0`` and ``W`` at the start value, so
  ``W[n-3]`` for the first filtered sample is the start value. The notch state
  is cleared at core reset, while ``EN`` is clear, while the port is down, and
  before the first sample after the port comes up (also when a drop run of
  65,535 restarts the port, and also when that sample is erased). A write to
  ``NOTCH_FREQ`` sets the start value only, which the live frequency takes at
  the next clear. A read returns the live ``W``. A change of ``NOTCH_CFG``
  reaches the filter a few core cycles after the write, so the first sample
  that sees it is not defined. A test therefore changes ``EN``, ``RADIUS`` and
  ``STEP`` while no samples flow, or compares only samples after the change.

  Range and limit cycles. ``TAB`` and the interpolation keep ``|u|`` below
  ``1 + 2^-15``, so ``rho |u| < 1`` for every ``R`` up to 12. Because the
  recursion rounds once and toward zero, ``|t[n]| <= rho |u| |t[n-1]| +
  (1 - rho) |x[n]|`` for the complex magnitudes, and by induction
  ``|t| <= 1.13 max|x| < 53,000`` in units of 2^-10 level, since
  ``|x| <= sqrt(2) * 32767``. ``T`` therefore never leaves its 22 bits and
  ``P`` its 17 bits, on any input, with any coefficient sequence. With zero
  input, ``|t|`` falls by at least the factor ``rho |u|`` every sample and
  reaches exactly zero, so there is no zero-input limit cycle. ``E`` is
  clamped to ``+-32767`` only for the next stage. The clamp changes no
  requantized code, because codes saturate at ``+-14336``. ``G`` fits 33
  bits and ``V`` 49 bits.

  Adaptation and figures. For a tone of amplitude ``A`` levels near the notch,
  ``G >>> STEP`` moves ``w`` toward the tone with a time constant of about
  ``2^(STEP + 4 - R) / (2 pi A^2)`` samples. This holds, and the loop is well
  damped, while the time constant is several times ``2^R`` samples. The loop
  pulls in from a start value within about one notch width of the tone (the
  3 dB width is about ``2^-R fs / pi``, 163 kHz at ``R = 6``).

  With ``RADIUS = 6`` and ``STEP = 18`` on notch 0 (notch 1 disabled), a
  4-bit ADC input of complex Gaussian noise of 3 levels rms per
  component plus a tone of 8 levels at +2.000 MHz, and a start value of
  1.900 MHz, the live frequency first comes within 2 kHz of the tone within
  1,500 samples and stays within 10 kHz of it from sample 2,000 on. From
  sample 10,000 to 20,000 the tone's power in the requantized codes is at
  least 30 dB below its power in the input codes. A NumPy run of this
  definition over five noise seeds gives 600 to 680 samples, 4.3 kHz, and 39
  to 41 dB (51 to 55 dB at the notch output before requantization).

Requantization
  ``code = clamp(floor((z + 16384) / 2048), 0, 15)``, with ``z`` the output
  of notch 1 (``z = y`` with both notches disabled). With ``DC_EN``,
  ``BLANK_EN`` and both ``EN`` clear the chain is the identity on codes.

Histogram
  Each port counts the input codes (before DC removal) of I and Q into 16 bins,
  two counts per sample, over a window of ``HIST_WINDOW`` real samples. At the
  end of each window the 16 counts are copied to the host bank, ``HIST_SEQ``
  is incremented and counting restarts from zero. Inserted erased samples are
  not counted. ``HIST_WINDOW = 0`` stops the histogram.

Port up and down
  A port is down after reset and whenever its sample domain is in reset, when
  its FIFO has delivered nothing for 2,048 consecutive core cycles (a stopped
  sample clock), after a drop run of 65,535, or when the drift check below
  takes it down. Going down sets the sticky ``DISCONTINUITY`` status,
  increments ``DOWN_COUNT`` and sets ``IRQ_PORT_DOWN``. Every running channel
  on the port is stopped with reason ``PORT`` at its next pass boundary, also
  when the port has come up again before that boundary. Samples already in
  the buffer stay readable. A down port comes up when its FIFO next delivers
  a sample. That sample is written at the time base's current value ``T``,
  so the port's index is aligned to the time base to within one sample, and
  its index is the port's come-up index ``U[p]``. Drops that the sample
  carries and that were not yet replaced by erased samples are counted in
  ``DROP_COUNT`` (with ``OVERFLOW`` and ``IRQ_FIFO_OVERFLOW``) but not written,
  except for a restart mark, which is not counted. A sample that the ingest
  took before the port went down can still be written after the down, but
  only a sample taken after the port's last down brings it up. A port lost
  within a few cycles of its come-up sample therefore goes down twice, with
  both downs counted, and may never read up in between.

Drift check
  With array mode off, a port that is up and is not the active reference
  (the port that the time base follows) is taken down when ``W[p]`` and
  ``T`` differ by more than 256 samples (``|W[p] - T| > 256``, one block). It
  goes down within 4 core cycles of the first cycle in which they do, with
  the effects of any port down, and the sticky ``DRIFT`` status is set as
  well. The port then comes up with its next sample, re-aligned to ``T``.
  The check is off while the head is in any array state other than off
  (enabling, down, up, disabling), because array mode aligns the beams
  itself.

  A port whose clock is off frequency therefore goes down and comes back
  re-aligned every time it has gained or lost one block against the time
  base. Software sees ``DRIFT`` and the ``PORT`` stops and can restart the
  channels. For example, a front end 20 ppm fast against the reference
  drifts one block in about 0.4 s. A burst of fast edges that overflows the
  FIFO adds erased samples for its drops, so the port can go down several
  times during the burst and then runs on at its last re-alignment. On a
  port other than the active reference, the drift check therefore takes the
  port down long before a drop run can reach 65,535. The
  limit of 256 keeps a port within the buffer's margin. A pass over block
  ``b`` waits for ``T >= 256 (b + 1)``, so a port up to one block ahead of
  ``T`` loses at most one of its four blocks to that wait, and a tic's
  membership point waits for a slow port for at most one block. A stopped
  sample clock takes its port down through the watchdog first (2,048 core
  cycles are about 168 samples) only while the port is within about 88
  samples of ``T``. When the reference's clock stops, ``T`` stops with it,
  so another port more than about 88 samples ahead of ``T`` drifts down
  first.

Sample buffer
  Each port keeps the last 1,024 samples (four blocks of 256). Block ``b``
  holds indexes ``256b`` to ``256b + 255``. It is complete once
  ``W[p] >= 256(b + 1)``. A channel reading block ``b`` after ``W[p]`` has
  reached ``256(b + 4)`` reads overwritten data: this is an overrun. The
  check uses the highest value that ``W[p]`` has reached since reset, not its
  present value, because a port re-aligned back to ``T`` has already
  overwritten the places of its earlier blocks. For example, a port at
  ``W[p] = 3,000`` that comes up again at ``T = 2,600`` overruns a read of
  block 7 (indexes 1,792 to 2,047), although ``W[p]`` is then below
  ``256 × 11``.

  A pass never integrates an index that its port has not written since the
  port last came up. When a port comes up, the word holding ``U[p]`` is
  started with erased samples in its lanes below ``U[p]``. The buffer places
  of the indexes that the port jumped over still hold older samples, so a
  START whose target lies below ``U[p]`` when its pass is issued overruns (see
  Command checks). A running channel never reaches below ``U[p]``, because
  the port down stops it at its next pass boundary.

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

Array mode
----------

In array mode the ports become the elements of one antenna array, and each
port's sample buffer holds a beam formed from every element instead of the
port's own samples. Every port of the build is an element (four in the large
build, two in the small one), and beam ``j`` is written to port ``j``.

Pairing
~~~~~~~

Beams need every element's sample of one instant. Array mode therefore has
an integration rule: every port must run from one sample clock, and every
port's sample reset must be released on one edge of it.

Each port's write side counts the edges of its sample clock from the release
of its sample reset. The sample captured at edge ``k`` (``k = 0`` at the first
edge at which ``i_smp_rst_n[p]`` is sampled high) carries the tag
``k mod 256`` (8 bits) in its FIFO entry. Every edge counts, whether its
sample is written, dropped at a full FIFO or dropped while the core is in
reset. The tag is carried in array-off mode too, where nothing uses it.

The next sample of an element is found from the entry at the head of its
FIFO, with tag ``t`` and drop run ``d`` (0 to 65,534), of which ``r`` have
already been replaced by erased samples. While ``r < d`` the next sample is an
erased sample with tag ``(t - d + r) mod 256``. Otherwise it is the entry
itself, with tag ``t``. An entry with ``d = 65,535`` is a restart mark and
gives no next sample (see Array up and down). An element whose FIFO is empty
has no next sample.

In array mode the head decides for all elements at once, once per frame of
four core cycles. A round is taken when every element has a next sample and
all their tags are equal. The round's samples enter the pipeline in the
following frame, element ``k`` in slot ``k``, and every one of them carries
the round's index (see Array index and time base). A round that contains an
erased sample, inserted for a drop, is erased in every beam by the combiner.
Rounds are taken only while the array is up.

Aligning
  While the array is coming up, a decision at which every element has a next
  sample but the tags differ discards samples instead. Each element's offset
  from element 0 is ``o_k = ((t_k - t_0 + 128) mod 256) - 128``, and every
  element with ``o_k`` below the largest offset gives up its next sample. The
  others keep theirs. For example, next tags 17, 18, 17 and 16 discard the
  samples of elements 0, 2 and 3. The next tags are then 18, 18, 18 and 17,
  so element 3 discards again, and with 18 everywhere the first round is
  taken. Each frame discards at most one sample of an element, and an
  element delivers one every 12.2 cycles, so any skew that the FIFOs can
  hold is removed within a few frames.

Pairing state
  Tags are comparable only while every element's count started on one edge.
  The core follows each element's sample reset through a two-flop
  synchronizer and keeps the status bit ``UNPAIRED``. An element's reset has
  met every element when, at some cycle from its start to its end as the
  core sees them, every element was in reset. ``UNPAIRED`` is set in the
  cycle in which an element's reset ends without having met every element,
  and cleared in any cycle in which every element is in reset. The tracking
  runs in array-off mode too, so ``UNPAIRED`` can already be set when array
  mode is enabled.

  Core reset clears ``UNPAIRED``, and an element that is still in reset when
  the core reset ends counts as having met every element, which is what the
  power-up rule needs. The core sees no sample reset while it is itself in
  reset, so a reset of one element alone that lies within a core reset, or
  overlaps its end, is not detected. The integration rule forbids it.

Pairing error
  While the array is up, a decision at which every element has a next sample
  and the tags differ is a pairing error. No sample is taken. The error is
  counted, the array goes down and it comes back up through aligning from
  the next decision on. A restart mark (a drop run of 65,535) at the head of
  an element's FIFO while the array is up is also a pairing error, and the
  entry is discarded. A decision at which ``EN`` is seen cleared is never a
  pairing error. It takes the array to disabling, and neither a tag mismatch
  nor a restart mark at it is counted. Tags show only what the FIFOs carry.
  A sample clock that adds or loses an edge on one element shifts that
  element's count for good and gives no pairing error. The element's samples
  are then paired with the other elements' samples of the instant before or
  after, which the integration rule excludes.

FIFO overflow
  A sample dropped at a full FIFO is replaced by an erased sample with its
  own tag, as the rules above give. It pairs with the other elements'
  samples of the same tag, and that round is erased in every beam. The
  element's port counts the drop in ``DROP_COUNT`` and sets ``OVERFLOW`` and
  ``IRQ_FIFO_OVERFLOW`` as in array-off mode. For example, if element 2 drops
  the samples of tags 40 and 41, the rounds with tags 40 and 41 are erased
  in every beam and the round with tag 42 is normal. A restart mark that the
  head discards, at a pairing error or while draining, is counted by the
  element's port as in array-off mode, so ``DROP_COUNT`` rises by 65,535 and
  ``OVERFLOW`` and ``IRQ_FIFO_OVERFLOW`` are set.

Array index and time base
~~~~~~~~~~~~~~~~~~~~~~~~~

In array mode the array is aligned as one port. Every beam of a round is
written at one index, the round's index, and the time base counts rounds.
While the array is down the time base counts the samples of one element
instead, so the tic and PPS keep their period.

Live element
  An element is live once its FIFO has delivered an entry after the element
  went down. That entry is discarded. After a reset of the element's sample
  domain, the entries captured before the reset are discarded first, as in
  array-off mode, and the restart mark is the entry that makes the element
  live. An element stops being live when its sample domain is seen in reset,
  when its FIFO is flushed because the write side is in reset, or when its
  FIFO has delivered nothing for 2,048 consecutive core cycles.

Array count
  The head keeps a 64-bit count ``A``. The counting element is the element
  of the reference port (``REF_PORT``) while it is live, and otherwise the
  lowest-numbered live element. Every sample of the counting element that
  the head takes, whether in a round, discarded while aligning or drained
  while the array is down, and whether an entry, a discarded restart mark or
  an erased sample inserted for a drop, adds one to ``A``. The entry that
  makes an element live is not counted. ``A`` holds while no element is
  live. When array mode is enabled, ``A`` is loaded with ``T`` at the end of
  the enabling state, whichever state follows it (see Array up and down). A
  failover from one counting element to another continues the count with the
  new element's samples, so it can differ by one sample from a count of the
  old element, as a port failover does in array-off mode. When the counting
  element's sample domain goes into reset, its entries that the head has not taken by the cycle in which the
  core sees the reset are discarded uncounted. They are at most two, because
  the head takes one sample of every element per frame while the element is
  live. For example, when every element is reset together, the count (and
  ``T``) holds from that cycle, between zero and two samples short of the
  counting element's edges before its reset.

Round index
  A round's index is the value of ``A`` at its decision, before the round's
  own sample of the counting element is added. Beam ``j`` of the round is
  written to port ``j``'s buffer at that index, and ``W[j]`` becomes the
  index plus one. The first round after the array comes up re-aligns every
  beam. ``W[j]`` is set to the round's index and the word is started with
  erased samples, as for a re-aligned sample in array-off mode. Later rounds
  follow one index apart, because a round is taken for every sample of the
  counting element while the array is up.

Time base
  From the end of enabling until the array is up, and while disabling, ``T``
  follows ``A`` a few cycles late, as it follows ``W`` in array-off mode.
  ``TB_STATUS`` then reports the counting element as the active reference,
  and ``LIVE`` is set while some element is live. When
  the array comes up, ``T`` holds the first round's index until that round's
  beams are written, and then follows ``W`` of the active reference port as in
  array-off mode. While every element is down, for example while every
  element is in reset to clear ``UNPAIRED``, ``T`` holds and the tic and PPS
  wait, as in array-off mode with every port down.

  For example, with ``REF_PORT = 0`` and ``T = 1,000,000``, a reset of
  element 3 alone takes the array down and ``T`` goes on counting element 0's
  samples, so a tic at 1,032,736 fires on time although no beam is written.
  When every element has then been reset together and the array is back up,
  the first round takes the index that ``A`` has reached, and every beam
  resumes from it.

  Because ``T`` counts the counting element's samples as the head takes
  them, a tic whose index lies at or below the first round's index of an up
  period fires before that round enters the combiner. No snapshot is taken
  for such a tic, nor for a tic that fires while the array is down, because
  ``TIC_NEXT`` has moved on before a round with the tic's index enters the
  combiner. ``SNAP_SEQ`` then keeps its value.

  ``T`` never steps back in array mode, across enabling, array down and up,
  and disabling. The hold at the first round's index ends only when that
  round's beams are written, also when the previous up period ended within
  a few cycles of its own first round.

  While the array is up, a sample clock that stops on any element stops the
  rounds, and with them ``T``, the tic and PPS, until that element stops being
  live after 2,048 cycles and the array goes down. ``T`` then catches up as the
  head drains the samples that waited in the other elements' FIFOs. The
  integration rule excludes a stopped clock, so the tic and PPS keep their
  period only for the resets described in Resets in array mode.

Time mark
  Beam ``j`` carries element ``j``'s time mark, so a mark on the active
  reference element is captured with the round's index. A mark on a sample
  taken while the array is down is lost.

Array up and down
~~~~~~~~~~~~~~~~~

The head has five array states: off, enabling, down, up and disabling. In
the off state it is the array-off head of Sample path, and ``ARRAY_CTRL.EN``
moves it between the states.

.. list-table::
   :header-rows: 1

   * - From
     - Event
     - To
     - Effect
   * - off
     - ``EN`` set
     - enabling
     - The head takes nothing, so that the last samples of array-off mode
       are written and counted in ``T`` before ``A`` is loaded.
   * - enabling
     - The end of the first frame that ends 16 or more core cycles after
       ``EN`` was seen set
     - down, or disabling if ``EN`` is seen cleared there
     - ``A`` is loaded with ``T``, and every port goes down.
   * - down
     - A round is taken while ``EN`` is set, ``UNPAIRED`` is clear and every
       element is live
     - up
     - The first round re-aligns every beam.
   * - up
     - An element stops being live, a pairing error, or ``UNPAIRED`` set
     - down
     - Every port goes down.
   * - down or up
     - The end of a frame with ``EN`` seen cleared
     - disabling
     - Every port goes down. For 32 core cycles the head goes on draining
       and counting as in the down state.
   * - disabling
     - 32 cycles passed
     - off
     - Each port comes up at its next sample, re-aligned to ``T``, as after a
       port down in array-off mode.

A port that goes down does so as after a port reset. ``DISCONTINUITY`` is
set, ``DOWN_COUNT`` is incremented, ``IRQ_PORT_DOWN`` is set and every running
channel on the port is stopped with reason ``PORT`` at its next pass boundary.
Samples in the buffer stay readable. The port down travels down the pipeline
behind the last round taken before it, so a port goes down only after its
beam of that round is written, and no channel runs across a change of what
its port carries. Every change of state that takes the ports down is made at
the end of a frame, at which no round is taken, so no round is taken in the
frame of the change. In the down state the ports stay down, and they come up
again when the first round of the next up period is written.

In the down state and while disabling, the head drains every element. At
each decision every element with a next sample gives it up, and the samples
are discarded. An element that is not live discards entries as Live element
describes. A restart mark at the head of a live element's FIFO is discarded
too. When ``EN`` is set, ``UNPAIRED`` is clear and every element is live, the
decision aligns instead, as Pairing describes, and takes the first round
once the tags agree. A pairing error therefore brings the array back up
within a few frames, and a down caused by an element's stopped clock ends
when that element is live again. A reset of one element alone leaves the
array unpaired.

The array going from up to down while ``EN`` stays set, and ``UNPAIRED``
being set while ``EN`` is set, set ``IRQ_ARRAY_DOWN``. A write that sets
``EN`` while ``UNPAIRED`` is set is refused by the array registers (see Array
(0x4000)). If ``UNPAIRED`` is set while ``EN`` is set, the array stays down
and comes up by itself once every element has been in reset together.

Only the samples of rounds pass DC removal and blanking, so samples drained
or discarded update no DC estimate, are not counted in the histograms and
are never blanked. An erased sample inserted for a drop is counted in the
element's ``DROP_COUNT`` whether it is drained or part of a round.

Array mode adds the decision frame and the combiner to the pipeline. A
round's samples reach the buffer ``ARRAY_LAT`` plus 0 to 8 core cycles later
than an element's sample would in array-off mode, or later while the round
waits for its last element, and array-off mode keeps its latency cycle for
cycle.

Combiner
~~~~~~~~

The combiner (``grd_array``) sits between pulse blanking and notch 0. It
collects the blanking outputs ``x_k = (XI_k, XQ_k)`` of one round, one element
per slot, and then forms one beam per slot,
``z_j = sum_k conj(W[j][k]) x_k``, scaled by the beam's gain. Beam ``j``
leaves in port ``j``'s slot, exactly ``ARRAY_LAT = 12`` core cycles (three
turns of the four slots) after element ``j`` of the same round entered, and goes on
through port ``j``'s notches, requantization and sample buffer. It carries the
round's index and the time mark, realign and up flags of element ``j``'s slot.
The blanking output always lies within ``+-30720``, so every ``XI_k`` and
``XQ_k`` fits 16 signed bits.

Each weight is held as two signed 32-bit values ``WR`` and ``WI`` with 30
fraction bits (``W = (WR + j WI) / 2^30``, each part from -2 to just under 2).
The products use the top 16 bits, ``wr = WR >>> 16`` and ``wi = WI >>> 16``
(14 fraction bits, identity 16384 + j0). For beam ``j`` with gain exponent
``g`` (see Beam gain):

#. ``AR_k = wr_k XI_k + wi_k XQ_k`` and ``AI_k = wr_k XQ_k - wi_k XI_k`` for
   every element ``k``, exact.
#. ``SR = sum_k AR_k`` and ``SI = sum_k AI_k``, exact (34 bits, units of
   2^-24 level).
#. With ``s = 14 - g`` (2 to 22), ``ZR = sat(floor((SR + 2^(s-1)) / 2^s))``
   and likewise ``ZI`` from ``SI``, where ``sat`` clamps to ``+-32767``.
   ``ZR`` and ``ZI`` are the I and Q of the beam sample that goes to the
   notches.

With identity weights and ``g = 0``, ``SR = 2^14 XI_j``, so ``ZR = XI_j``
exactly and the beam is its element bit for bit. Array mode with fixed
identity weights therefore writes the same buffer samples as array mode off in
every round in which no element is erased or blanked. Array-off mode erases
only the affected port's sample, while array mode erases the whole round, as
the next paragraph states.

A round in which any element is erased or blanked is erased in every beam
(``erased`` set, both components 0). It still counts as a round for the
index, the commit and the snapshot, but it changes neither the power
estimate, the weights, the automatic gains nor the covariance.

In the small build the slots of ports 2 and 3 stay idle, and the sums run over
elements 0 and 1 only.
Adaptation
~~~~~~~~~~

Each beam has a mode. A fixed beam keeps the weights of its last commit. An
adaptive beam minimizes its own output power with the weight of its reference
element (``REF``) held at its committed value (power inversion). A frozen beam
holds whatever weights it has. With ``P`` elements an adaptive beam can null up
to ``P - 1`` interferers.

The adaptation works on reduced samples. For every element and component,
``xa = (X + 2^7) >>> 8`` (units of 2^-2 level, -120 to 120). For every beam,
``YR = sat16(floor((SR + 2^15) / 2^16))`` and likewise ``YI`` from ``SI``
(units of 2^-8 level, the beam at unit gain), where ``sat16`` clamps to
``+-32767``. The beam's gain does not enter the adaptation.

Power estimate. For each round ``n`` that is not erased,
``pw(n) = sum_k (xaI_k^2 + xaQ_k^2)`` (at most 115,200) and, with
``S = PWR_SHIFT``, the leaky average is
``A(n) = A(n-1) - (A(n-1) >> S) + pw(n)`` (unsigned 32 bits, 0 after core
reset). The estimate is ``Pe(n) = max(A(n) >> S, pw(n))`` and its exponent is
``E(n) = bitlen(Pe(n))`` (0 to 17), so ``2^E(n)`` is the estimate as a power of
two, rounded up. The current round's term lets the estimate rise at once,
while the average lets it fall with a time constant of ``2^S`` rounds. An
erased round leaves ``A`` and ``E`` unchanged.

Update. For each round ``n`` that is not erased and each adaptive beam ``j``
with step ``STEP``, for every element ``k`` other than ``REF``:

#. ``PR = xaI_k YR_j + xaQ_k YI_j`` and ``PI = xaQ_k YR_j - xaI_k YI_j``, exact
   (``x_k conj(y_j)``).
#. With ``t = 24 - STEP - E(n)`` (-8 to 24), ``DR = sat32(floor(PR 2^t))`` and
   ``DI = sat32(floor(PI 2^t))``, where ``sat32`` clamps to the signed 32-bit
   range.
#. ``WR[j][k] = sat32(WR[j][k] - DR)`` and ``WI[j][k] = sat32(WI[j][k] - DI)``.

This is ``W -= mu x conj(y)`` with ``mu = 2^-STEP / 2^E`` in units of
``(2^-2 level)^-2``. A clamp in step 2 or 3 of an update that lands sets the
beam's ``WEIGHT_SAT`` flag, and an update that a commit discards sets
nothing.

Delay. The update formed from round ``n`` is added after the beams of round
``n + D`` have been formed and is first used by round ``n + D + 1``, with
``D = 2`` (delayed LMS). Rounds are counted whether or not they are erased, and
the delay holds whatever the spacing of the rounds in time, also across array
down and up and across ``EN`` cleared and set again. The round history and
the updates and gain steps in flight carry over, so the updates of the last
two rounds before ``EN`` was cleared land at the first two rounds after it is
set. Updates of one beam from successive rounds are added in round order. A
commit of the beam discards its updates that have not landed by the commit
round (see Commit and snapshot).

Largest stable step. The weight error of each eigenvector of the input
covariance ``R`` (eigenvalue ``lambda``) follows
``v(n + 1) = v(n) - a v(n - D)`` with ``a = mu lambda``. This recursion is
stable exactly for ``0 < a < 2 sin(pi / (2 (2D + 1)))``, which is 0.618 for
``D = 2``. Every ``lambda`` is at most the trace of ``R``, the mean of ``pw``,
and ``2^E`` exceeds both the average and the current round's ``pw``, so
``a < 2^-STEP``. The largest stable step is therefore ``STEP = 1``
(``a < 0.5``), and ``STEP = 0`` can diverge under one strong interferer.
Because the current round's power enters the estimate, a jammer or pulse that
switches on at full scale cannot push ``a`` past ``2^-STEP`` while the average
catches up. The excess output power from gradient noise is about
``2^-(STEP + 1)`` of the minimum, so ``STEP`` of 4 or more is normal for
tracking, and a smaller ``STEP`` converges in fewer rounds.
Beam gain
~~~~~~~~~

Each beam has a gain ``2^g`` with a signed exponent ``g`` from
``GAIN_MIN = -8`` to ``GAIN_MAX = 12``, applied in step 3 of the combiner. A
beam's power after nulling can be 30 dB or more below an element's, and the
requantizer's scale is fixed, so the gain restores its loading. With
``GAIN_AUTO`` clear the gain is the committed ``GAIN``, clamped to the range.
With ``GAIN_AUTO`` set the committed ``GAIN`` (clamped) is the start value and
the gain then follows the beam's output power.

Automatic gain. For each round ``n`` that is not erased, with the beam's output
``(ZR, ZI)``: ``q = (ZR >>> 8)^2 + (ZI >>> 8)^2`` (units of 2^-4 level
squared, at most 32,768) and ``AG = AG - (AG >> 8) + q`` (unsigned 24 bits).
Then:

* If ``AG >= GAIN_HIGH = 196,608`` and ``g > GAIN_MIN``, ``g`` falls by one and
  ``AG = AG >> 2``.
* Else if ``AG < GAIN_LOW = 32,768`` and ``g < GAIN_MAX``, ``g`` rises by one
  and ``AG = AG << 2``.
* Else nothing changes.

``AG / 256`` follows the mean of ``q`` over about 256 rounds. The two
thresholds are 7.8 dB apart, more than the 6 dB of one step, which gives the
hysteresis. They hold the beam between 2 and 4.9 levels rms per component,
below the best loading of the 16-level requantizer for Gaussian noise (about 6
levels rms, ``q`` near 1,150). We load lower because a beam's residual after
nulling a wideband jammer is heavy-tailed (the elements' converters clip on
the jammer's peaks, and the beam does not cancel that), and the requantizer
then loses less at a lower loading. For Gaussian noise the requantizer loses
at most 0.35 dB anywhere in the band. The rescale of ``AG`` at each step keeps
the average consistent with the new gain.
Each automatic step adds one to the beam's ``GAIN_CHANGES`` (16 bits, wraps),
and a commit that sets another gain is not counted. A round
in which ``AG`` asks for a step past ``GAIN_MIN`` or ``GAIN_MAX`` sets the
beam's ``GAIN_LIMIT`` flag. A commit sets ``AG = GAIN_START = 65,536`` (the
average of a beam in the middle of the band).

The gain step formed from round ``n`` has the same delay as a weight update:
it is applied after the beams of round ``n + 2`` and first used by round
``n + 3``, with the ``q`` of round ``n``.
Covariance
~~~~~~~~~~

The combiner accumulates the sample covariance of the reduced element samples
for the host, which can use it for calibration and for weights of its own (for
example a minimum-variance solution written to a fixed beam). For each round
that is not erased, and each pair ``k <= l``:

* ``CR[k][l] += xaI_k xaI_l + xaQ_k xaQ_l``
* ``CI[k][l] += xaQ_k xaI_l - xaI_k xaQ_l`` (``x_k conj(x_l)``, 0 for
  ``k = l``)

The sums are signed 32 bits. The pairs are numbered in the order (0,0), (0,1),
(0,2), (0,3), (1,1), (1,2), (1,3), (2,2), (2,3), (3,3) in the large build (10
pairs) and (0,0), (0,1), (1,1) in the small one (3 pairs).

A window holds ``COV_WINDOW`` rounds that are not erased (1 to 65,535, so no
sum can overflow). After the round that completes a window, the sums
(including that round) are copied to the host bank, ``COV_SEQ`` is incremented
and the running sums restart from zero. ``COV_WINDOW = 0`` stops the
accumulation and holds the running sums at zero. A write of ``COV_WINDOW``
restarts the running sums and the round count from zero. The host bank and
``COV_SEQ`` keep their values until the next window completes, so software
reads ``COV_SEQ`` before and after the sums, and equal values mean one window.
The running sums carry on across array down and up, because only rounds
count.
Commit and snapshot
~~~~~~~~~~~~~~~~~~~

The host never writes a live weight. Each beam has a shadow (the weights,
``BEAM_CFG`` with the mode, ``KEEP``, ``REF``, ``STEP``, ``GAIN_AUTO`` and
``GAIN``) that the host writes and then arms by writing 1 to the beam's bit of
``ARRAY_ARM``. Several beams armed in one write commit together.

Arm and target. The arm's target is the value of ``TIC_NEXT`` in the cycle
the arm write is accepted. The armed shadow is applied in one step at the
commit round, the first round that enters the combiner with an index at or
above the target. Because a round enters the combiner a few rounds before the
time base counts it, an arm must be accepted while ``T`` is at least 64
samples below ``TIC_NEXT``, which holds when the host arms from its tic
interrupt with any allowed tic period. An arm takes part in a round's commit
decision when it was accepted at least two core cycles before the round's last
element enters the combiner's input register. An arm whose target has already
passed is therefore applied at the first round that meets this. While ``EN`` of
``ARRAY_CTRL`` is clear the shadow is applied two core cycles after the arm is
accepted, so the beams can be set up before array mode starts. A beam that is
still armed when ``EN`` is cleared is applied in the same way as soon as the
clear takes effect. Neither of these commits is reported to the channels.
While the array is enabled but down, an armed shadow waits for the first round
at or above its target.

Commit. At the commit round ``c`` of beam ``j``:

* The weights become the shadow weights (``WR = 2^16 wr``, ``WI = 2^16 wi``),
  unless ``KEEP`` is set, in which case the weights stay as they are. A beam
  that stops adapting is frozen with ``KEEP``, and a frozen or fixed beam
  resumes adapting from its own weights the same way.
* The mode, ``REF``, ``STEP``, ``GAIN_AUTO`` and the gain (``GAIN`` clamped)
  take the shadow's values, and ``AG = GAIN_START``.
* The beam's updates and gain steps formed from rounds ``c - 2`` and
  ``c - 1``, which have not landed, are discarded. Those of earlier rounds
  have landed, so a commit with ``KEEP`` keeps them in the weights. The update
  of round ``c - 3`` lands before the commit even when round ``c`` follows
  round ``c - 1`` in the next frame, and a clamp in it sets ``WEIGHT_SAT``
  also when the commit replaces the weights. For a commit made while ``EN`` is
  clear, ``c - 2`` and ``c - 1`` are the last two rounds before the commit.
* Round ``c``'s beam ``j`` is formed with the new settings. The first update
  from round ``c`` is first used by round ``c + 3``.
* The beam's armed bit clears and its commit is reported to the channels of
  port ``j`` (see below).

A write to the shadow of an armed beam (its weights or ``BEAM_CFG``) is refused
with SLVERR, changes nothing and is counted in ``ARRAY_REFUSED``. An
``ARRAY_ARM`` write with a bit set for a beam that is already armed is refused
the same way and arms none of the beams in it. A shadow write without an arm
changes nothing in the live beam.

Dump flag. A dump of a channel on port ``j`` carries ``BEAM_COMMIT`` (flag bit
4) when a commit of beam ``j`` has its round index ``c`` with ``s < c < e``,
where ``e`` is the dump's index and ``s`` is the index of the channel's
previous dump (its START target for the first dump), so the integration mixes
two weight sets. The engines keep only the last commit of each port, so when
two commits of one beam come less than 1,024 samples apart, a dump that spans
only the earlier one may go unflagged. Commits armed from the tic interrupt
are a tic period apart.

Snapshot. The round whose index equals ``TIC_NEXT`` when it enters the combiner
is the snapshot round. For it the combiner copies, for every beam, the 16-bit
weights ``wr`` and ``wi`` it used for that round (``SNAP_W``) and the gain
exponent it used (``SNAP_GAIN``), and the power average ``A`` and exponent
``E`` as that round left them (``SNAP_POWER``, ``SNAP_POWER_EXP``). The round's
index is stored in ``SNAP_INDEX`` and ``SNAP_SEQ`` is incremented. Every
snapshot register and ``SNAP_SEQ`` change together in one core cycle, eight
core cycles after the snapshot round's last element enters the combiner's
input register. Software reads ``SNAP_SEQ`` before and after the snapshot
registers, and equal values mean one snapshot. A commit round that is also the
snapshot round shows the committed settings.
Resets in array mode
~~~~~~~~~~~~~~~~~~~~

Core reset
  ``EN`` and ``UNPAIRED`` are cleared, so the block leaves reset in array-off
  mode with the array paired, and everything else is as in Resets. Each
  element's write side keeps counting its edges through the core reset,
  so the tags stay comparable and the array can be enabled at once.

Sample-domain reset of one element alone
  The element stops being live and the array goes down (every port down,
  ``IRQ_ARRAY_DOWN``). If the element was the counting element, the count
  fails over to the lowest-numbered live element, so ``T``, the tic and PPS
  go on. When the reset ends, ``UNPAIRED`` is set and ``IRQ_ARRAY_DOWN`` is set
  again. The array stays down and the head keeps draining every element
  until every element's sample domain has been in reset at one time. No beam
  is written meanwhile.

Sample-domain reset of every element together
  ``UNPAIRED`` is cleared while every element is in reset, and ``T`` holds
  because no element is live. When the resets end (on one edge, by the
  integration rule), every element becomes live at its restart mark, the
  head aligns, and the array comes up with the first round at the index
  that ``A`` had reached. Every beam resumes from that index.

First access after a reset
  The array registers take an access in the first cycle after a core reset.
  A sample-domain reset has no effect on the register path.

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
    overlay bit of the prompt's epoch. ``OVL_LEN`` is at most 16,384,
    the size of a code slot, and START and a commit refuse a larger value;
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
  (``TRACK_BJ``) modes with ``BOC_RATIO = R``, the subcarrier is slaved to the
  epoch-extended code phase ``C_ext(n) = (E(n) LEN + k(n)) 2^48 + f(n)``:
  ``S(n) = R C_ext(n)`` modulo 2^64, which makes it follow code steps too.
  Because ``R LEN`` is even, the epoch term never changes a replica bit. It
  keeps the 16-bit sub-chip count consistent with the code phase across
  epochs, so the loop engine can compare an independent subcarrier with the
  code. In double-estimator mode (``TRACK_DE``) it runs on its own. The
  overlay index counts epochs modulo ``OVL_LEN`` (it stays 0 while
  ``OVL_LEN = 0``): it is incremented when ``E`` is incremented and decremented
  when a backward code step decrements ``E``. An overlay slip of a loop update
  moves it on by one without moving ``E`` (see Loop updates).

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
  ``CONFIG`` takes precedence over ``OVERRUN`` in the same pass, so the
  overrun flag of ``CH_STATE`` and ``IRQ_OVERRUN`` stay clear, and
  ``CH_EPOCH`` then shows the epoch count at the stop point. The measurement
  token of such a pass is still an ``OVERRUN`` note (see Measurements).

START
  Takes effect at its target sample ``t``. The shadow configuration becomes
  active (as it is when the pass holding ``t`` starts) and the configuration
  version is incremented. The state at ``t`` is: carrier cycles 0 and fraction
  ``CARR_PHASE``, code phase ``CODE_PHASE`` (chip count times 2^48 plus
  fraction), epoch 0, ``D = 0``, overlay index 0, carrier and code command
  rates from the command, loop terms zero, accumulators zero. The subcarrier
  is handed over from the code (see Subcarrier hand-over under Loop update
  application): its phase is ``(R CODE_PHASE) mod 2^64`` and its command
  rate ``(R CODE_RATE) mod 2^48``, with ``R = BOC_RATIO``. With
  ``SC_STEP_EN`` set, ``SC_PHASE`` is added to that phase as a signed step,
  and with ``SC_RATE_EN`` set, ``SC_RATE`` replaces that command rate, so
  software can start the subcarrier off the code on purpose in ``TRACK_DE``.
  In ``TRACK_CONV`` and ``TRACK_BJ`` the phase is then slaved and the
  subcarrier terms are not used. Samples of the
  block before ``t`` are not processed. The first dump after START carries
  ``FIRST``. A START for a running channel ends the old run at the start of
  the block holding ``t``. The old open integration is discarded. A commit frozen for
  the channel is applied by the START, which already makes the shadow
  active.

RATE
  Takes effect at its target sample ``t``. The state at ``t`` is first reached
  with the old rates, then the enabled phase steps are added (carrier: 80-bit
  sign-extended add; code: signed, at most two chips, carrying into chip and
  epoch counts and the overlay index; subcarrier: only in ``TRACK_DE``). From
  ``t`` on the new command rates are used (the subcarrier rate only when
  ``SC_RATE_EN`` is set). Epoch detection at ``t`` uses the stepped phase.
  When ``CODE_STEP_EN`` or ``SC_STEP_EN`` is set, the first dump closed after
  ``t`` carries ``HOST_STEP``, because its integration contains sample ``t``
  (a dump closed at ``t`` ends before the step). The flag is set from the
  enables alone, in every tracking mode and for a step of zero, and the lock
  supervisor clears the ambiguity on it.

STOP
  Takes its own path. It flushes the channel's command queue and takes effect
  at the channel's next pass boundary: a pass already under way completes,
  with its dump, and the channel is then stopped with reason ``HOST``. The open
  integration is discarded.

Loop updates
  Every dump goes to the loop engine, which returns one loop update per dump.
  The channel is not scheduled again until the update has returned. An update
  is applied at the start of the channel's next pass: it replaces the loop rate
  terms, adds its phase steps and applies its overlay slip. An update carries
  the configuration version of its dump. When that version is no longer the
  channel's current one, its phase steps, spacing and overlay slip are
  discarded, and so is its subcarrier loop term. In ``TRACK_DE`` that term is
  then taken as ``(R l) mod 2^48`` instead, with ``R = BOC_RATIO`` and ``l``
  the update's code loop term (see Subcarrier hand-over). An update with a
  stop request stops the channel with reason ``LOCK`` (see Lock supervisor).

  An update with ``slip`` set and a current version moves the overlay index
  on by one before the pass's first sample: the stored index ``o`` becomes
  ``o + 1``, or 0 when ``o + 1 >= OVL_LEN``, with the ``OVL_LEN`` of the
  configuration in use. ``E`` does not change. The update's code step then
  carries into the new index as usual, and every later sample, dump and
  snapshot sees it, so the channel wipes from then on as if it had been
  started with ``OVL_OFFSET + 1``. A slip is applied in every control mode,
  because it is not a loop term or step.
  In ``CTRL_VECTOR``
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
  STOP and START. On entry to a slaved mode the subcarrier phase is forced
  to its slaved value ``R C_ext(n)`` and its rate follows the code. On entry
  to ``TRACK_DE`` the subcarrier is handed over from the code at ``n``, phase
  and both rate terms (see Subcarrier hand-over under Loop update
  application). A commit whose shadow
  is invalid (see START rejections) stops the channel with reason ``CONFIG``
  at the tic. A channel stopped while frozen copies its shadow when it stops.
  So that the switch sample never depends on when a pass is set up, a pass
  over block ``b`` starts only once the time base has also reached the end of
  the block (``T >= 256 (b + 1)``), which means that every tic inside or
  before the block has frozen its commits first. A port that runs ahead of the
  time base therefore waits for it.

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
     - host, port down, errors, lock supervisor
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
       ``OVL_LEN`` above 16,384, ``ALIGN_RES`` not below ``OVL_LEN`` with
       ``ALIGN_EN``, ``TRACK`` or ``CTRL`` of 3 (reserved), or a code phase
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
was. A START queued while its port goes down waits for the port to come up.
When its pass is issued, a target below the port's come-up index ``U[p]``
makes the pass overrun exactly as a pass over an overwritten block does (no
dump, the channel stopped with ``OVERRUN``, its ``OVERRUN`` flag and
``IRQ_OVERRUN``), whether or not the target's block has been overwritten. A
target at or above ``U[p]`` is unaffected, because samples of the block below
the target are never processed. For example, a START for target 10,240 is
accepted while ``W[p]`` is 9,600. The port goes down at ``W[p] = 9,700``
and comes up at ``U[p] = 10,600``, so the pass overruns, although the
target's buffer place still holds the samples of block 36 and was never
overwritten. A rejected command changes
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

A dump carries the loop words (``CFG_LOOP0`` to ``3``), ``BOC_RATIO``,
``BOC_COS``, ``LEN``, ``PORT``, ``CODE_SLOT``, ``OVL_EN``, ``OVL_LEN``,
``OVL_OFFSET`` and the configured tap code offsets of the configuration that
its integration used (the old one for a ``COMMIT`` dump), so
each dump is processed with the configuration of its own version. The gains
come from one of eight global loop profiles, selected by ``PROFILE``.

The loop engine never waits for the memory. Completed records wait in a
record FIFO for the dump ring's writer. It holds 128 records in the large
build and 32 in the small build (the channel count plus eight, rounded up to
a power of two), so a write channel that the AXI interconnect holds back for
up to 1 us (400 core cycles) costs no record while the dump ring has room,
whatever the dump pattern. Each channel dumps at most once in 512 samples
(two block periods, 6,256 cycles), and the loop engine takes at most one dump
every 16 cycles, so the densest pattern is every channel dumping in the same
block: 96 records within 1,536 cycles in the large build, 24 in the small
one. The FIFO takes such a burst whole even when the writer takes none of it.
While the write channel runs, the writer needs 18 cycles for a dump record
and 6 for each measurement or acquisition record written in between, so a
burst held up for 1 us is written within about 3,000 cycles, well inside the
two block periods after which its channels can dump again. This assumes that
each write response comes back within 128 cycles of its burst, because the
writer keeps at most eight bursts outstanding.

A record that finds the FIFO full is dropped and counted in ``RING_DROPS`` of
ring 0, like a record that meets a full ring, and its update is returned all
the same. A write channel held for much longer therefore costs dump records,
never tracking. The engines' dump FIFOs back up only while dumps arrive
faster than one every 16 cycles.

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
   it), the entry is handed over: on entry to ``TRACK_DE``,
   ``V = sat_48(BOC_RATIO U)`` with the dump's ``BOC_RATIO`` and the stored
   ``U``, ``F = 0`` and the spacing filter is ``WIDE 2^16``; on entry to
   ``TRACK_BJ`` both jump counters are 0; everything else carries over.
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
   count is incremented (up to 255) when the previous angle was valid and
   ``|e_f| <= FLL_THR``, kept when the previous angle was invalid, and cleared
   otherwise. ``FLL`` is cleared once the count is at least ``FLL_COUNT``, so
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
   ``C = chip 2^48 + fraction``, its epoch-extended form
   ``C_ext = (epoch LEN + chip) 2^48 + fraction`` (modulo 2^64, with the
   dump's ``LEN``), the subcarrier phase ``S = count 2^48 + fraction`` and
   ``R = BOC_RATIO``, the difference is ``delta = (S - R C_ext) mod 2^64``
   read as signed, in units of 2^-48 sub-chip. Only the low 16 bits of
   ``epoch LEN + chip`` matter.
   The nearest whole number of sub-chips is ``n = (delta + 2^47) >>> 48``,
   and the range residual is ``rho = delta - n 2^48`` for ``R > 0`` and 0 for
   ``R = 0``, a signed value of at most half a sub-chip in units of 2^-48
   sub-chip. It is what the subcarrier estimate adds to the code estimate once
   its sub-chip ambiguity has been resolved by the code, so the combined range
   in chips is ``C_ext 2^-48 + rho 2^-48 / R``, formed by software from the
   record. In the slaved modes ``delta`` and ``rho`` are 0.
   ``delta_14 = sat_16((delta + 2^33) >>> 34)`` is the difference in units of
   2^-14 sub-chip.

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
    the early counter is at least ``BJ_THR``, the channel jumps early by the
    code step ``CODE_OFS_3 2^40`` (one sub-chip as the host placed the very
    early tap), and otherwise when the late counter is at least ``BJ_THR``, by
    ``CODE_OFS_4 2^40``. The step is clamped to two chips (``+-2^49``), the
    limit of a code step. Both counters are then 0. The subcarrier follows the code, since it is slaved.
    In the other modes the counters are 0.

    Jumps and corrections on a commit dump: a dump with ``COMMIT`` carries the
    old configuration version, so channel control discards the steps of its
    update. On such a dump the counters and ``F`` are updated as above, but no
    jump or correction is decided, so the counters and ``F`` keep their values
    for the next dump and the spacing filter is not reset.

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
    always 0), the spacing, and ``slip`` and ``stop`` from the lock supervisor.
    The loop state is written back in full.

The update returns to channel control within 200 core cycles after the dump
left its engine's FIFO, whatever the state of the record path.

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

Subcarrier hand-over
  In the slaved modes the subcarrier phase is ``R C_ext(n)`` and the engine
  does not use the subcarrier rate terms. On entry to ``TRACK_DE`` the
  hardware starts the independent subcarrier exactly on the code, so software
  keeps no rule for the subcarrier command rate. At the switch sample ``n`` of
  a commit into ``TRACK_DE``, with ``R`` the ``BOC_RATIO`` of the configuration
  before the switch (the slaved subcarrier's own, which a commit is not meant
  to change together with the mode):

  * the subcarrier phase is ``R C_ext(n)`` modulo 2^64, as it was slaved;
  * the subcarrier command term is ``(R c) mod 2^48``, with ``c`` the code
    command term in use at ``n`` (after a RATE with target ``n``);
  * the subcarrier loop term is ``(R l) mod 2^48``, with ``l`` the code loop
    term in use at ``n`` (0 in ``CTRL_VECTOR``).

  Every product is exact, so nothing is rounded, and the subcarrier rate in
  use is then ``R`` times the code rate in use modulo 2^48. That is exact
  while ``R`` times the code rate in use is below 2^48 (one sub-chip per
  sample), which every subcarrier below half the sample rate meets. A RATE
  whose target lies after ``n`` in the same pass (the pass that holds ``n``)
  sets the subcarrier command term to ``R`` times its code rate, whatever
  ``SC_RATE_EN`` says, and its subcarrier step applies as in ``TRACK_DE``.
  From the next pass start on, RATE sets the subcarrier command term as
  usual. The update of the ``COMMIT`` dump carries the old version, so its
  subcarrier loop term is taken as ``R`` times its code loop term, and the
  subcarrier's loop term keeps following the code's until the first update of
  the new version. The loop engine starts the SLL's integrator at
  ``V = sat_48(R U)`` on entry (step 1), so that first update continues the
  rate. START hands over in the same way at its target (see START), with the
  loop terms 0.

  The return to a slaved mode is the same hand-over the other way. From the
  switch sample on, the subcarrier phase is ``R C_ext`` with the new
  configuration's ``R``, so it follows every code step and rate change
  exactly, the engine does not use the subcarrier terms, and the loop engine
  sets ``V`` to 0 and sends ``r_s = 0``.

  For example, a BOCs(1,1) channel (``R = 2``) tracking in ``TRACK_BJ`` with a
  code command term of 2^43 and a code loop term of -5,000 is committed into
  ``TRACK_DE``. From the switch sample on its subcarrier runs at a command
  term of 2^44 and a loop term of ``2^48 - 10,000``, from twice the code phase
  at that sample, whatever ``SC_RATE`` the channel's last command held.

Lock supervisor
---------------

The lock supervisor is the last part of the loop engine's pipeline. For every
dump it estimates the channel's C/N0, keeps phase- and code-lock indicators,
finds bit and symbol synchronization, watches the channel for a false lock of
its subcarrier ambiguity and keeps the ambiguity-valid flag that the
measurements carry. It can change the loop update in three ways: a forced
re-jump of code and subcarrier, an overlay slip that tries the next alignment
of the overlay code, and a stop request that ends the channel with reason
``LOCK`` and raises a reacquisition request. The results go into loop word 0
and beat 15 of the dump record and into ``LOCK_STATUS`` and ``LOCK_SYNC``.

It uses the quantities of the loop engine's steps of the same dump (the
prescale ``ns``, ``t_j``, ``M_j``, ``e_p``, ``FLL`` after step 6, the
correction of step 10, the jump and the counters of step 12) and runs after
step 13. Step 14 then sends the update as changed below. With every lock field
of the profile and of ``CFG_LOOP2`` and ``CFG_LOOP3`` at 0, the update is the
one that the loop engine alone would send. The notation is that of the loop
engine, ``min`` and ``max`` are taken on integers and ``lock`` is the
channel's lock state before the dump.

Lock state
~~~~~~~~~~

The lock state is part of the channel's loop state. A dump with ``FIRST``
starts from all fields 0. When step 1 hands the state over to a new tracking
mode, ``FLC_E``, ``FLC_L``, ``RJ``, ``AC`` and ``AV`` are 0 and the other
fields carry over.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Contents
   * - ``SP``, ``SN``
     - 64, unsigned
     - Prompt and noise power sums of the C/N0 estimator
   * - ``PF``
     - 24, unsigned
     - Phase error sum of the phase-lock indicator
   * - ``PL``, ``CL``
     - 1 each
     - Phase lock, code lock
   * - ``LC``
     - 12
     - Dumps since code lock was last set
   * - ``FLC_E``, ``FLC_L``
     - 8 each
     - False-lock counters of the early and late sides of the monitor in
       ``TRACK_DE`` and ``TRACK_BJ``
   * - ``RJ``
     - 4
     - Re-jumps since the ambiguity was last confirmed
   * - ``AC``, ``AV``
     - 10, 1
     - Confirmation count, ambiguity valid
   * - ``H_0`` to ``H_19``
     - 6 each
     - Bit transition histogram
   * - ``BS``, ``BR``
     - 1, 14
     - Bit sync found, its overlay index residue
   * - ``SS``
     - 1
     - Symbol sync found
   * - ``SQ``
     - 23
     - Counting dumps of the symbol search since its last misfit
   * - ``MF``, ``MS``
     - 2, 1
     - Symbols with a misfit at the current alignment (0 to 2), and the
       current symbol has had its misfit counted
   * - ``SO``
     - 14
     - Overlay slips sent since ``FIRST``, modulo ``OVL_LEN``
   * - ``SL``
     - 1
     - The previous dump sent an overlay slip
   * - ``PV``, ``PS``, ``PE``, ``PO``
     - 1, 1, 8, 14
     - Previous dump usable, sign of its ``I_0``, ``E(n) mod 256`` and
       ``o(n)`` of the previous dump

Fields
~~~~~~

The profile (``PROFILE`` of ``CFG_LOOP0``) holds the thresholds, and the
channel's ``CFG_LOOP2`` and ``CFG_LOOP3`` hold what depends on the signal and
the tap placement. The dump carries the loop words of its own configuration
version, as for the loop engine.

.. list-table::
   :header-rows: 1

   * - Field
     - Place
     - Meaning
   * - ``CN0_LOG2``
     - ``LOCK0`` [3:0]
     - C/N0 averaging length ``2^K`` dumps, ``K = min(CN0_LOG2, 10)``
   * - ``PL_LOG2``
     - ``LOCK0`` [7:4]
     - Phase error averaging length ``2^KP`` dumps, ``KP = min(PL_LOG2, 8)``
   * - ``PL_ON``, ``PL_OFF``
     - ``LOCK0`` [15:8], [23:16]
     - Phase-lock thresholds, units of 2^-9 cycle
   * - ``CONFIRM``
     - ``LOCK0`` [31:24]
     - Confirmation period of the ambiguity, units of 4 dumps
   * - ``CL_ON``, ``CL_OFF``
     - ``LOCK1`` [7:0], [15:8]
     - Code-lock thresholds, dB-Hz
   * - ``FL_THR``
     - ``LOCK1`` [23:16]
     - False-lock threshold of ``FLC_E`` and ``FLC_L`` (0 turns the
       false-lock monitor off, and with it the ambiguity flag in ``TRACK_DE``
       and ``TRACK_BJ``)
   * - ``RJ_LIMIT``
     - ``LOCK1`` [27:24]
     - Failed re-jumps before a stop (0 never stops on re-jumps)
   * - ``CN0_OFS``
     - ``CFG_LOOP2`` [11:0]
     - C/N0 offset ``10 log10(1 / T)`` for an integration time of ``T``
       seconds, plus any loss the host corrects, signed, units of 0.1 dB
   * - ``BIT_LEN``
     - ``CFG_LOOP2`` [16:12]
     - Epochs per data bit for bit synchronization, 2 to 20 (other values turn
       it off)
   * - ``BIT_COUNT``
     - ``CFG_LOOP2`` [22:17]
     - Transitions in one bin that declare bit sync (0 never declares)
   * - ``LOSS_LIMIT``
     - ``CFG_LOOP2`` [31:24]
     - Loss of lock after ``16 LOSS_LIMIT`` dumps without code lock (0 never)
   * - ``FL_RATIO``
     - ``CFG_LOOP3`` [7:0]
     - Ratio of a monitor tap to the prompt, in phase, units of 1/64
   * - ``FL_SKEW``
     - ``CFG_LOOP3`` [23:16]
     - Difference of the monitor's side sums against the prompt, in phase,
       units of 1/64 (0 turns the comparison of the sides off)
   * - ``SYM_COUNT``
     - ``CFG_LOOP3`` [15:8]
     - Overlay periods without a misfit that confirm symbol sync (0 turns the
       search off)

For a 1 ms integration ``CN0_OFS`` is 300, and for 20 ms it is 170.

Steps per dump
~~~~~~~~~~~~~~

1. C/N0 averages. The estimator is the power ratio of the prompt against a
   noise correlator, as in "SoC-Based Real-Time Vector Tracking GPS
   Receiver", section 4.5. The host places tap 7 as the noise correlator, at
   least two chips away from the prompt in code (``|CODE_OFS_7| >= 512``). With ``t_7``
   prescaled like the other taps (step 3), the prompt power is
   ``P = (p_I^2 + p_Q^2) 2^(2 ns)`` and the noise power
   ``N = (t7_I^2 + t7_Q^2) 2^(2 ns)``, both below 2^54. The sums are
   ``SP = SP - (SP >> K) + P`` and ``SN = SN - (SN >> K) + N``. They hold
   ``2^K`` times an exponential average with a time constant of ``2^K``
   dumps and never exceed 2^64.

2. C/N0. For ``x >= 1`` the log is ``lg(x) = 256 e + LOG2T[f]`` with
   ``e = bitlen(x) - 1`` and ``f = ((x 2^8) >> e) - 256``, the eight bits
   below the leading one (zeros below bit 0 when ``e < 8``), and
   ``LOG2T[f] = round(256 log2(1 + f / 256))`` for ``f`` = 0 to 255 (0, 1,
   3, 4, 6, 7, 9, 10, 11, 13, and so on up to 255; ``f = 32``, at 43.5008,
   is the only entry within 10^-3 of a half, and rounds to 44). ``lg`` is in
   units of 2^-8 octave and below 2^14. With
   ``D = SP - SN``, the estimate is ``cn0 = 0`` when ``SN = 0`` or
   ``D <= 0``. Otherwise ``d = lg(D) - lg(SN)`` and
   ``cn0 = clamp(((7706 d + 2^15) >>> 16) + CN0_OFS, 0, 1023)`` in units of
   0.1 dB-Hz, where ``7706 = round(2^16 100 log10(2) / 256)``. It rests on
   ``|P|^2 = A^2 + 2 sigma^2`` and ``|N|^2 = 2 sigma^2`` for a prompt of
   amplitude ``A``, so ``D / SN`` estimates ``C/N0 T``. ``rtl/loop/gen_log_table.py``
   writes the table.

3. Phase lock. ``PF = PF - (PF >> KP) + |e_p|`` (``|e_p|`` at most 2^15) and
   ``m = PF >> (KP + 8)``, the average of ``|e_p|`` in units of 2^-9 cycle.
   While ``FLL`` is set after step 6 of the loop engine, ``PL = 0``.
   Otherwise ``PL`` is set when it was clear and ``m <= PL_ON``, cleared
   when it was set and ``m > PL_OFF``, and kept in any other case.

4. Code lock and loss of lock. ``CL`` is set when it was clear and
   ``cn0 >= 10 CL_ON``, cleared when it was set and ``cn0 < 10 CL_OFF``, and
   kept otherwise. ``LC`` is 0 when ``CL`` is now set and
   ``min(LC + 1, 4095)`` otherwise. A loss of lock is found when
   ``LOSS_LIMIT`` is not 0 and ``LC >= 16 LOSS_LIMIT``. Because the averages
   start from 0 at START, ``16 LOSS_LIMIT`` must cover the pull-in, for
   example at least ``4 2^K`` dumps.

5. False-lock monitor. In ``TRACK_DE`` and ``TRACK_BJ`` the host places taps
   5 and 6 as side taps, 5 early and 6 late, each moved in code and
   subcarrier together (``SC_OFS = R CODE_OFS``) to about where the true
   correlation peak lies when the channel holds a false lock. For BOCs(1,1)
   under the multipath of "Advanced Receiver Design for Modernised GNSS
   Signals", sections 5.5 and 6.9, that is about 0.8 chip in ``TRACK_DE``
   (``CODE_OFS`` of 208 and -208, ``SC_OFS`` of 416 and -416) and about one
   chip in ``TRACK_BJ`` (``CODE_OFS`` of 256 and -256, ``SC_OFS`` of 512 and
   -512). The joint placement matters. The correction of step 10 keeps the
   subcarrier within about half a sub-chip of ``R`` times the code, so a
   wrong lock lies along that direction, and a side tap that kept the
   prompt's subcarrier phase sees almost nothing when the channel sits in
   quadrature to the true peak.

   The monitor compares the two sides of the prompt. Its early side is tap 5
   and its late side tap 6 in ``TRACK_DE``. In ``TRACK_BJ`` the very early
   and very late taps join them, so the early side is taps 3 and 5 and the
   late side taps 4 and 6. Each monitor tap ``j`` is measured in phase with
   the prompt, on the prescaled taps of step 3:
   ``y_j = |t_j,I p_I + t_j,Q p_Q|`` against ``P2 = p_I^2 + p_Q^2``. The side
   sums ``S_E`` and ``S_L`` add ``y_j`` over the taps of the early and of the
   late side. Every product and sum is exact (``y_j`` below 2^32, ``P2``
   below 2^31).

   The early side hits when ``64 y_j > FL_RATIO P2`` for one of its taps, or
   when ``FL_SKEW`` is not 0 and ``64 (S_E - S_L) > FL_SKEW P2``. The late
   side hits in the same way with its own taps and
   ``64 (S_L - S_E) > FL_SKEW P2``. The first test finds a false lock whose
   true peak lies close to one monitor tap. The second finds one whose true
   peak lies between the taps of one side, where a ray can make the prompt
   larger than each of them. A tap whose sign is opposite to the prompt's
   counts by its size, because the side lobes of a BOC correlation and the
   main peak seen from a side lobe have the opposite sign. In ``TRACK_DE``
   each side has one tap, so an ``FL_SKEW`` at or above ``FL_RATIO`` adds
   nothing. For BOCs(1,1) with the placements above we use ``FL_RATIO`` 48,
   ``FL_SKEW`` 0 and ``FL_THR`` 12 in ``TRACK_DE``, and ``FL_RATIO`` 56,
   ``FL_SKEW`` 48 and ``FL_THR`` 16 in ``TRACK_BJ``, both with ``CONFIRM`` 5
   and the code-lock settings of step 7.

   Each side has its own counter, ``FLC_E`` for the early side and ``FLC_L``
   for the late side, incremented on a hit of its side (up to 255) and
   decremented otherwise (down to 0). With ``m = max(FLC_E, FLC_L)``, the
   monitor detects a false lock when ``FL_THR`` is not 0, ``m >= FL_THR``,
   the dump has no ``COMMIT``, step 10 made no correction and step 12 made no
   jump. It makes the channel suspect when ``FL_THR`` is not 0 and
   ``m >= (FL_THR + 1) >> 1``. Its re-jump goes to the side with more
   accumulated hits, ``s = 5`` when ``FLC_E >= FLC_L`` and ``s = 6``
   otherwise, so one noisy dump near the threshold cannot turn the jump away
   from the side that has been seeing the peak.

   The modes combine the evidence as follows.

   .. list-table::
      :header-rows: 1

      * - Mode
        - False lock detected
        - Channel suspect
        - The dump wins
      * - ``TRACK_DE``
        - by the monitor
        - by the monitor
        - neither side hits, ``CL`` is set (step 4) and
          ``|delta_14| < 2^12`` (step 9)
      * - ``TRACK_BJ``
        - step 12 makes a jump, or by the monitor
        - step 12 makes a jump, or ``BJ_THR`` is not 0 and either jump
          counter after step 12 is at least ``(BJ_THR + 1) >> 1``, or by the
          monitor
        - neither side hits and ``CL`` is set
      * - ``TRACK_CONV``
        - never
        - never
        - always

   In ``TRACK_CONV`` ``FLC_E`` and ``FLC_L`` are 0. The monitor yields to a
   jump of step 12, so a dump detects a false lock at most once.

6. Re-jump and stop. When a false lock is detected and ``RJ_LIMIT`` is not 0
   and ``RJ >= RJ_LIMIT``, the re-jumps have failed and the update carries a
   stop request. Otherwise a detected false lock is a re-jump,
   ``RJ = min(RJ + 1, 15)`` and ``FLC_E`` and ``FLC_L`` become 0. A re-jump
   on a jump of step 12 is that jump. A re-jump that the monitor detected
   is forced: the code step is ``c = CODE_OFS_s 2^40`` clamped to
   ``+-2^49``. In ``TRACK_DE`` the subcarrier step is ``R c``
   (``R = BOC_RATIO``, 64 bits), so the sub-chip count moves with the code
   and ``delta`` of step 9 is unchanged. In ``TRACK_BJ`` the subcarrier step
   is 0, because the engine slaves the subcarrier to the code, and both jump
   counters of step 12 become 0 (in the loop state and in beat 13 of the
   record), so that counts gathered at the old position cannot jump the
   channel straight back. A loss of lock (step 4) also gives a stop request.
   Step 13 applies to a forced re-jump as to a jump: in ``CTRL_VECTOR`` it is
   decided and reported but not sent.

7. Ambiguity. The ambiguity is watched in ``TRACK_DE`` and ``TRACK_BJ``
   while ``FL_THR`` is not 0, and in ``TRACK_CONV`` while ``R`` is 0.
   Wherever it is not watched, ``AV`` and ``AC`` are 0 after every dump.
   Bump-jumping alone therefore never confirms the ambiguity, because in a
   multipath false lock the prompt can beat both of its taps.

   The flag is cleared (``AV = 0``, ``AC = 0``) by a dump with ``FIRST`` or
   ``HOST_STEP``, by a hand-over to a new tracking mode, by a jump of step 12,
   a correction of step 10, a re-jump and a suspect channel. A host or
   command-ring code step can move a confirmed lock onto a wrong sub-chip
   without any jump of the loop, so the flag then needs the same fresh
   confirmation as after a jump. On any other dump of a watched
   channel the confirmation count follows the evidence of step 5:
   ``AC = min(AC + 1, 1023)`` when the dump wins and ``AC = max(AC - 1, 0)``
   otherwise. ``AV`` is set once ``AC >= 4 CONFIRM`` and then stays set
   until the next clear. A dump that sets ``AV`` clears ``RJ``, because the
   last re-jump has then been confirmed.

   The flag therefore needs the two sides of the prompt to look alike on
   ``4 CONFIRM`` more dumps than not. That is what a lock on the main peak
   of a BOC correlation looks like: the correlation is even, so taps at
   equal offsets on either side see equal side lobes, and every one of them
   is well below the peak. At a lock off by half a sub-chip or more, the
   main peak lies on one side, between or near that side's taps, and raises
   one tap or the side's sum above the other side's. A ray makes the two
   sides of a true lock unlike too, and ``FL_SKEW`` must lie between the
   two. Without noise this holds for BOCs(1,1) in ``TRACK_BJ`` with taps 1
   to 6 moved in code and subcarrier together, one eighth, one half and one
   chip out, ``FL_RATIO`` of 56 and ``FL_SKEW`` of 48, under one static
   second path of relative amplitude +0.5 or -0.5 at any delay from 0.1 to
   1.0 chip. Every stable point of the code loop 0.25 chip or more off then
   hits on one side, and the point near the true delay hits on neither. At
   a true lock no single tap exceeds 0.78 ``P2`` and the side sums differ by
   at most 0.68 ``P2``, while at every false point they differ by at least
   0.80 ``P2``. ``TRACK_DE`` has no such sweep.

   With noise a dump decides by chance, and the flag rests on the drift of
   ``AC``. A dump at a wrong lock that wins with a probability ``w`` below
   one half sets ``AV`` with a probability of about
   ``(w / (1 - w))^(4 CONFIRM)`` each time ``AC`` starts again from 0, so a
   larger ``CONFIRM`` buys safety with confirmation time. A lock a chip or
   more off holds almost none of the direct path in its prompt, and its
   ratios are then mostly noise, so its dumps win about half the time. Code
   lock keeps such dumps from confirming, which needs ``CL_OFF`` above the
   C/N0 that the channel reads at such a lock and ``CL_ON`` below what it
   reads at a true one. For a direct path at 40 dB-Hz and one ray of half
   its amplitude we use ``CL_ON`` 34 and ``CL_OFF`` 32 with ``CN0_LOG2`` 4.
   A true lock must win on more than half of
   its dumps, and hold code lock, to confirm at all, which a weak signal
   under a strong ray may not do. The rule gives no guarantee where a ray is
   stronger than half the direct path, where several rays add, or where the
   composite peak itself moves half a sub-chip or more from the direct path.
   A channel that has lost the signal, where every tap is noise, makes both
   sides hit often, and with the code-lock thresholds above it also loses
   code lock, so it never confirms.

   In ``TRACK_DE`` the taps alone let one wrong state through. After a start
   about a sub-chip off in code and subcarrier together, the SLL can hold a
   wrong sub-chip while the DLL is still pulling the code in, and the sides
   can then look alike. As the DLL moves, the two estimates drift
   apart, so a dump wins only while they agree within a quarter sub-chip
   (``|delta_14| < 2^12``). At a settled lock the correction of step 10
   keeps ``delta`` near 0, and the test rarely fails there.

8. Bit synchronization. It is meant for ``INT_EPOCHS = 1`` and ``OVL_LEN``
   equal to ``BIT_LEN`` (for GPS L1 C/A an all-zero overlay of 20 with
   ``OVL_EN`` clear, or the real overlay code where the signal has one). A
   dump counts when ``BIT_LEN`` is 2 to 20, the symbol search of step 9 is
   not armed, ``BS`` is clear, ``PV`` is set, the dump has neither ``FIRST``
   nor ``SHORT``, ``E(n) mod 256 = PE + 1`` (mod 256), ``PO < BIT_LEN`` and
   ``PL`` is set after step 3. When such a dump's sign of ``I_0`` (set when
   ``I_0 < 0``) differs from ``PS``, the data changed at the epoch with
   overlay index ``PO``, the first of this dump's integration, so
   ``H_PO = min(H_PO + 1, 63)``. When ``BIT_COUNT`` is not 0 and ``H_PO``
   reaches ``BIT_COUNT``, ``BS`` is set and ``BR = PO``. The histogram then
   stands still until the next ``FIRST``. ``BR`` is the overlay index of the
   first epoch of a bit, which is the ``ALIGN_RES`` that the host commits
   with ``ALIGN_EN`` to align a long coherent integration to the data.

   The histogram only sees the prompt as the engine wipes it. On a signal
   with an overlay code, with ``OVL_EN`` clear or a wrong ``OVL_OFFSET``, the
   prompt also changes sign at overlay chip edges, so a bin can reach
   ``BIT_COUNT`` and ``BS`` can be set at a ``BR`` that is no symbol
   boundary. The supervisor cannot tell this apart. On such a channel the
   host must therefore arm the symbol search of step 9, which holds the
   histogram off, and use bit synchronization alone only where the overlay
   is absent or its ``OVL_OFFSET`` is known to be right.

9. Symbol synchronization. The search finds the alignment of the overlay
   code by trial. It is meant for ``INT_EPOCHS = 1`` on a signal whose data
   symbol spans exactly one overlay period, or on a pilot. The search is
   armed for a dump when ``SYM_COUNT`` is not 0, ``OVL_EN`` is set and
   ``OVL_LEN`` is at least 2 in the dump's configuration. With
   ``L = OVL_LEN`` and ``F = OVL_OFFSET`` of the dump's configuration, the
   engine wipes the epoch with overlay index ``B = (L - (F mod L)) mod L``
   with chip 0 of the overlay code. Once the alignment is right, that epoch
   is the first of a symbol, and the wiped prompt can change sign there
   only. On a pilot it never changes sign.

   A dump counts for the search when the search is armed, ``SS`` is clear,
   ``PV`` is set, the dump has neither ``FIRST`` nor ``SHORT``,
   ``E(n) mod 256 = PE + 1`` (mod 256) and ``PL`` is set after step 3. Such a
   dump is a misfit when its sign of ``I_0`` differs from ``PS`` and
   ``PO`` is not ``B``, because the sign then changed inside a symbol, which
   only a wrong alignment explains, or a wrong sign.

   One misfit is not enough for a slip. A single wrong sign at the right
   alignment (noise, or a half-cycle slip of the carrier loop counted while
   ``PL`` is set) gives one too, so the slip waits for misfits in two
   different symbols. A symbol here runs from an epoch with overlay index
   ``B`` to the next one, and a counting dump with ``PO = B`` is the first of
   a symbol. ``MF`` counts the symbols with a misfit at the current
   alignment, and ``MS`` is set once the current symbol has had its misfit
   counted. A counting dump acts as follows.

   * When ``PO = B``, ``MS = 0``. Such a dump is never a misfit.
   * On a misfit, ``SQ = 0``. When ``MS`` is clear, ``MF = min(MF + 1, 2)``
     and ``MS = 1``. When ``MF`` is then 2 and the dump has no ``COMMIT``,
     its update carries ``slip``, ``SO`` becomes ``SO + 1``, or 0 when
     ``SO + 1 >= L``, and ``MF`` and ``MS`` become 0. A ``COMMIT`` dump sends
     no slip, because channel control would discard it with the old
     configuration version, and it leaves ``MF`` at 2, so the next misfit
     slips.
   * On any other counting dump, ``SQ = SQ + 1``. When the new ``SQ`` is at
     least ``L``, ``MF = 0``, because a whole overlay period has passed
     without a misfit. When the new ``SQ`` is at least ``SYM_COUNT L``,
     symbol sync is found: ``SS`` and ``BS`` are set and ``BR = B``.
   * A dump that does not count keeps ``SQ``, ``SO``, ``SS``, ``MF`` and
     ``MS``.

   A single wrong sign at dump ``k`` changes the sign at ``k`` and back at
   ``k + 1``. Both changes lie in one symbol, or one of them is at ``B``, so
   the pair adds 1 to ``MF`` at most.

   After ``SS`` the search stands still until the next ``FIRST``, and no
   further slip is sent. The slip is sent in every control mode.

   The dump that follows a slip was integrated partly at the old alignment
   (the engine applies the slip at the first pass start after the dump,
   inside the next integration), so it does not count and its sign is not
   used as a reference. The rule for ``PV`` below does this: the dump with
   the slip clears ``PV`` and sets ``SL``, the dump after it clears ``PV``
   again because ``SL`` is set, and the third dump is the first that can
   count, against the sign of the second.

   Every dump then sets ``PV`` when it has no ``SHORT``, sends no slip and
   ``SL`` is clear, and clears it otherwise. It sets ``SL`` when it sends a
   slip and clears it otherwise, and sets ``PS`` to its sign of ``I_0``,
   ``PE`` to ``E(n) mod 256`` and ``PO`` to ``o(n)``.

   For example, with ``OVL_LEN = 4``, ``OVL_OFFSET = 1`` and
   ``SYM_COUNT = 2``, ``B = 3``. A sign change between two counting dumps is
   accepted only when the later dump's ``PO`` is 3, and sync is found on the
   eighth counting dump since the last misfit, with ``BR = 3``. Misfits on
   counting dumps with ``PO`` of 1 and 2 count once (``MF = 1``). A further
   misfit at ``PO = 1`` after a counting dump with ``PO = 3`` is in the next
   symbol and slips, unless four fits have come in between and cleared
   ``MF``.

Symbol search procedure
~~~~~~~~~~~~~~~~~~~~~~~

The host starts the channel with ``OVL_EN`` set, the overlay code in
``OVL_SLOT``, ``OVL_LEN``, any ``OVL_OFFSET`` below ``OVL_LEN`` (0 will do),
``INT_EPOCHS = 1``, ``ALIGN_EN`` clear and ``SYM_COUNT`` not 0. The
supervisor slips the overlay one epoch at a time until ``SYM_COUNT`` whole
overlay periods of counting dumps pass without a misfit, which takes at most
``OVL_LEN`` alignments. Each wrong alignment costs at least five dumps,
because its misfits must come from two symbols, and typically one to two
overlay periods. ``SS`` then shows in ``LOCK_STATUS``, ``LOCK_SYNC`` and loop
word 0.

The search time has a bound on a pilot whose overlay code ``c`` differs from
each of its cyclic shifts and their negations (``c(n + s)`` is not ``c(n)``
or ``-c(n)`` for any shift ``s`` from 1 to ``OVL_LEN - 1``). Take a search
with no wrong sign, no ``COMMIT`` and ``PL`` set, in which every dump counts
except the two after each slip. A wrong alignment then shows a misfit at the
same overlay index in every period, so its slip comes on or before its
``2 OVL_LEN``-th counting dump. Each slip moves the alignment by one epoch,
and a search that starts ``k`` slips before the right alignment finds sync
within ``k (2 OVL_LEN + 2) + SYM_COUNT OVL_LEN`` dumps, counting from its
first counting dump. Each false slip adds up to ``OVL_LEN`` slips.

To align a long coherent integration to the data without a restart, the host
then writes the shadow with ``ALIGN_EN`` set, ``ALIGN_RES = BR`` and the new
``INT_EPOCHS`` (a multiple of ``OVL_LEN``), and arms the commit. The
integration then begins at the first epoch at or after the tic whose overlay
index is ``BR``, the first epoch of a symbol. The commit must keep
``OVL_OFFSET``, ``OVL_LEN`` and ``OVL_SLOT`` as they are, because the slips
are held in the overlay index ``o(n)``: writing the slipped offset as well
would count them twice. ``BR`` is read whole from ``LOCK_SYNC`` or beat 15,
for every ``OVL_LEN`` up to 16,384.

``SO`` in loop word 0 gives the alignment found in terms of ``OVL_OFFSET``.
Every epoch with overlay index ``o`` is wiped with chip
``(o + OVL_OFFSET) mod OVL_LEN``, and since START ``o`` has run ``SO``
epochs ahead of the epoch count, so an epoch with count ``E`` is wiped with
chip ``(E + OVL_OFFSET + SO) mod OVL_LEN``. The channel therefore wipes as if
it had been started with ``OVL_OFFSET' = (OVL_OFFSET + SO) mod OVL_LEN``
(this holds while ``E`` has not wrapped at 2^32, or when ``OVL_LEN`` is a
power of two). A restart with STOP and START loses the slips, because START
sets ``o`` to 0. The host then writes as ``OVL_OFFSET`` the chip that the
old run would have wiped at the epoch that the new START makes epoch 0. For
the epoch that the old run counted as ``E`` that is
``(E + OVL_OFFSET + SO) mod OVL_LEN``, and the new run can leave
``SYM_COUNT`` at 0.

A wrong sign at the right alignment gives a false slip only when another
wrong sign follows in another symbol before ``OVL_LEN`` counting dumps have
passed without a misfit. Take wrong signs that occur independently with a
probability ``p`` on each counting dump, which is ``Q(sqrt(2 C/N0 T))`` for
a coherent integration of ``T`` seconds: about ``6 10^-3`` at 35 dB-Hz and
``4 10^-6`` at 40 dB-Hz with 1 ms. A counting dump at the right alignment
then sends a false slip with a probability of at most about
``(OVL_LEN + 1) p^2``, against about ``p`` if every misfit slipped. For an
overlay of 20 at 35 dB-Hz that is ``7 10^-4`` per counting dump, so a search
with ``SYM_COUNT = 2`` that has reached the right alignment passes its 40
dumps without a false slip with a probability of at least 0.97. A false slip costs
up to ``OVL_LEN`` further alignments. ``PL`` keeps the search off while the
carrier loop is out of lock, and a half-cycle slip of the carrier loop
changes the sign once, which counts as one symbol only.

The opposite error is possible too. A wrong alignment shows only where the
overlay times its shifted copy changes sign inside a symbol, and a data edge
at the same epoch hides such a change. With a code whose shifted product
changes sign only twice a period, a wrong alignment can pass when every one
of the ``SYM_COUNT`` periods has a data edge in that place, which happens
with a probability of about ``2^-SYM_COUNT`` for random data. A larger
``SYM_COUNT`` is then needed. Such an alignment slips only after two
periods in a row without that data edge.

Stop and reacquisition
~~~~~~~~~~~~~~~~~~~~~~

An update with a stop request carries ``stop`` set. Channel control applies
it when the update arrives, which is a pass boundary, because the channel is
not scheduled while its update is outstanding. It applies it whatever the
update's configuration version. The channel is stopped with reason ``LOCK``
like a ``STOP`` from the host, its queue is flushed and its open integration
is discarded. A stop for another reason decided in the same cycle takes
precedence and keeps its own reason. A channel that is already stopped is
left as it is.

The loop engine raises the reacquisition request in the cycle in which it
sends the update with the stop request. The request sets ``IRQ_REACQ`` and
carries the channel with the port, code slot, ``LEN``, ``BOC_RATIO`` and
``BOC_COS`` of the stopping dump's configuration, which the dump carries. It
goes to the acquisition engine's reacquisition queue (see Acquisition,
Reacquisition), which serves it while ``REACQ_EN`` is set. Otherwise the host
serves it from ``LOCK_STATUS`` and ``CH_STATE`` with a ``GO``.

``LOCK_STATUS`` and ``LOCK_SYNC`` of each channel (read-only at
``0x0C00 + 4 c`` and ``0x0E00 + 4 c``, 0 after core reset) hold the results
of the channel's last dump. Both are written by the same dump, but the host
reads them one at a time, so a dump can fall between the two reads.

.. list-table:: ``LOCK_STATUS``
   :header-rows: 1

   * - Bits
     - Field
   * - [15:0]
     - Loop word 0 of the dump record, bits [15:0]
   * - [24:21]
     - ``RJ`` after the dump
   * - [25]
     - Loss of lock found
   * - [26]
     - Stop request for failed re-jumps
   * - [27]
     - Re-jump made
   * - [28]
     - ``SS`` after the dump
   * - [29]
     - Overlay slip sent

.. list-table:: ``LOCK_SYNC``
   :header-rows: 1

   * - Bits
     - Field
   * - [13:0]
     - ``BR``
   * - [14]
     - ``BS``
   * - [15]
     - ``SS``
   * - [29:16]
     - ``SO``
   * - [31:30]
     - ``MF``

Every field is the value after the dump.

Record fields
~~~~~~~~~~~~~

Loop word 0 (beat 6 [127:96]) holds ``cn0`` in [9:0], ``PL`` in [10],
``CL`` in [11], the frequency lock of the loop engine in [12], ``AV`` in
[13], the suspect flag in [14], ``BS`` in [15], ``SO`` in [29:16] and
``SS`` in [30], all after the dump, and in [31] whether the update carries
an overlay slip. Beat 15 holds:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [23:0]
     - ``PF``
   * - [31:24]
     - ``FLC_E``
   * - [35:32]
     - ``RJ``
   * - [47:36]
     - ``LC``
   * - [57:48]
     - ``AC``
   * - [59:58], [60]
     - ``MF``, ``MS``
   * - [70:64]
     - Flags: [0] stop request, [1] loss of lock, [2] false lock detected,
       [3] re-jump, [4] a clearing event of step 7 in this dump, whether or
       not the ambiguity is watched, [5] the dump wins
       (step 5), [6] forced re-jump (detected by the monitor)
   * - [79:72]
     - ``FLC_L``
   * - [95:80]
     - ``lg(SN)`` (0 when ``SN = 0``)
   * - [111:96]
     - ``lg(D)`` (0 when ``D <= 0``)
   * - [125:112]
     - ``BR``

Every field is the value after the dump. The C/N0 difference ``d`` of step 2
is ``lg(D) - lg(SN)`` when ``SN`` is not 0 and ``D > 0``. The update of step
14 returns within the loop engine's 200 cycles.

Measurements
------------

At every measured tic each channel that runs at the tic's index ``K`` is
sampled at ``K`` itself. Because ``K`` is a multiple of 4, the sample is the
first of a vector, and the snapshot is taken in the channel's own pass over
the block ``b_K = floor(K / 256)`` that holds it. Each such channel hands one
token to the measurement assembler, either its snapshot or a note that says
why it has none. When every member of the tic has delivered, the assembler
closes the tic, and the tic's records go to the measurement ring (ring 1):
one record per member, then a closing record with channel 127. All
snapshots of one tic therefore share one sample index, whatever the order
and time in which the engines reach it.

Snapshot
~~~~~~~~

The snapshot is the channel's state at sample ``K`` as a dump closing at
``K`` would report it: the state before sample ``K`` is accumulated and after
everything that takes effect at ``K`` (a START with target ``K``, the steps
and new rates of a RATE with target ``K``, a commit switch at ``K``, and a
loop update applied at the pass start when ``K`` is the first sample of the
block). The carrier rate is the rate in use from ``K`` on (command plus loop
term). In the slaved modes the subcarrier phase is ``R C_ext(K)``. Each phase
of the snapshot therefore equals the phase at the channel's START plus the sum
of its increments and steps up to ``K``.

The loop fields (``cn0``, the lock bits, ``AV`` and ``rho``) come from the
channel's last dump that closed in a block before ``b_K``, which the loop
engine has always finished before the pass over ``b_K`` starts. A dump that
closes inside ``b_K`` counts for the next tic. When the current run has no
such dump (the channel was started in ``b_K`` or in a block with no dump
since), ``LOOP`` is clear and the loop fields are 0. The loop fields are
taken from each dump record as the loop engine forms it, ahead of its record
FIFO, so a record that the FIFO or the dump ring drops still counts.

Membership
~~~~~~~~~~

Membership is decided in sample time, against the time base ``T``. A channel
is a member of tic ``K`` when its run reaches ``K``, or when a stop taken
after ``T`` passed ``K`` ends its run before it gets there. The exception is
a run whose START was accepted after the gathering (below), or was still
queued while its port was down at or after the gathering. Such a run is no
member, even when it reaches ``K``. Every member delivers exactly one token,
at the first of the events below. Its pass over
``b_K`` is the pass that covers the block as a running channel, or the pass
that applies a START with a target in ``b_K``.

.. list-table::
   :header-rows: 1

   * - Event
     - Token
   * - The pass over ``b_K`` applies a START above ``K`` for a channel that
       was not running
     - None, the channel is no member
   * - The pass over ``b_K`` overruns (it read an overwritten word, or its
       START lies below the come-up index, see Command checks)
     - Note ``OVERRUN``
   * - The pass over ``b_K`` stops the channel on the code rate check at or
       before the vector of ``K``
     - Note ``CONFIG``
   * - The pass over ``b_K`` applies a START above ``K`` for a running
       channel (a restart)
     - Note ``START``
   * - Any other pass over ``b_K``, in which the channel runs at ``K``
     - Snapshot
   * - The channel stops before its pass over ``b_K``, with reason ``HOST``,
       ``PORT`` or (from a commit) ``CONFIG``, and ``T > K`` in the cycle in
       which channel control takes the stop or in an earlier cycle since the
       tic was signalled
     - Note with the stop reason
   * - The channel stops before its pass over ``b_K`` in any other way
     - None, the channel is no member

An overrun takes precedence over the code rate check for the token, although
the channel records ``CONFIG`` as its stop reason when both happen in the same
pass. That keeps a pass that read overwritten data from ever looking like a
valid configuration stop at ``K``.

Channel control takes a STOP in the cycle after its verdict, a port's going
down in the cycle in which the port goes down, and the ``CONFIG`` stop of a
commit in the cycle after the tic that freezes the commit. Because ``T = K``
while a measured tic is signalled, a commit refused at tic ``K`` itself stops
its channel before ``K``, and one refused at a later tic while tic ``K`` is
still open gives a ``CONFIG`` note. The other stops never give a note. A
``LOCK`` stop takes effect at the pass after its dump, and an overrun or a
code rate stop in a pass over an earlier block ends the run in that block, so
each of them lies before ``K`` whenever it ends the run before ``b_K``. A
failover of the time base can take ``T`` back below ``K`` for a while (for
example to a port whose sample clock has stopped but that is still up), and a
stop taken then still counts as after ``K``. When two stops meet at one pass
boundary, the reason that the channel records (see ``CH_STATE``) decides the
token. A STOP that reaches a running channel before its pass over ``b_K`` is
under way ends it before ``b_K``, and one that arrives later ends it after
the snapshot.

A queued START that a STOP flushes makes no member, and neither does one
whose port is down at the gathering or goes down after it while the START
still waits. A pass that applies such a START later delivers nothing for the
tic, even when the port has come back and the run reaches ``K``. A channel
that is restarted by a START in a block after ``b_K`` runs its old run
through ``K`` and delivers the snapshot of the old run. A START in ``b_K``
with a target at or below ``K``, or in an earlier block, gives the snapshot
of the new run. A stop that follows the member's token changes nothing for
that tic.

Channel control gathers the tic's possible members once every port that is
up has passed ``K`` and either the time base has passed ``K`` or no port is
up. It waits a few cycles more, so that every command checked before has
reached its queue. The possible members are the channels that run, have a
START pass under way or have a START queued for ``b_K`` or an earlier block
on a port that is up, and the channels that have already stopped with a note.
Passes over ``b_K`` and later blocks are held back until the gathering. An
accepted START is never below its port's write index, and a port that comes
up takes the time base as its write index, so once ``T`` has passed ``K`` no
START accepted later can reach ``K``. A possible member that turns out not to
be a member delivers a withdrawal in place of a token, which makes no record
and is not counted.

A tic is never left open by a stopped sample clock. The port goes down within
2,048 core cycles, so it holds the gathering back for no longer than that. Its
running channels stop at their next pass boundary (after their snapshot when
they are in the pass over ``b_K``), with ``PORT`` notes when ``T`` had passed
``K``, and its queued STARTs are withdrawn.

When every port is down, ``T`` holds its value and the gathering does not wait
for it. If ``T`` has not passed ``K`` at that point, no channel can have
reached ``K``, because a pass over ``b_K`` waits for ``T`` to pass the end of
the block. The members are then exactly the channels whose stop gave a note
(which needs ``T`` to have passed ``K`` earlier and a failover to have taken
it back), and every other gathered channel withdraws when its stop is taken.
The tic closes once its notes are in and every other gathered channel has
stopped, which is at once when nothing was gathered. Its closing record
counts the notes as its members, no snapshots, and the skipped tics as
usual. For example, when the sample clocks of both ports of the small build
stop right after the tic fires, ``T`` holds at ``K``, every running channel
stops with ``PORT`` and no note, and the tic closes with zero members, zero
snapshots and zero notes. A tic that is signalled while every port is
already down (``TIC_NEXT`` written equal to the held ``T``) closes the same
way.

A port that comes back after such a gathering comes up at the held ``T``, at
or below ``K``, so a START accepted then can have a target at or below ``K``
and its run can pass through ``K``. That run began after the gathering, so it
is no member, and its pass over ``b_K`` delivers nothing for the tic, whether
the tic has closed by then or not. The next tic fires when ``T`` reaches
``TIC_NEXT`` as usual.

A core reset ends every open tic without a closing record.

Measured and skipped tics
~~~~~~~~~~~~~~~~~~~~~~~~~

A tic is measured when, at the cycle it is signalled, ``ENABLE`` of ring 1 is
set, the time base has not passed the tic (``T <= K``), fewer than two tics
hold a slot of the assembler (see Records and order) and no open tic lies in
the same block (``b_K``). Every other tic is skipped: it has no members and
writes no record, and the closing record of the next measured tic counts it. A tic fired late because ``TIC_NEXT`` was
written below ``T`` is therefore skipped, because channels may already have
passed its sample. A channel takes at most one snapshot per pass, so a second
tic in the block of an open one is skipped too. That needs ``TIC_NEXT`` to
be written into the block of the tic that has just fired (for example tics
at ``256 b + 40`` and ``256 b + 200``, where the second is skipped while the
first is open). With measurements off
(``TIC_EN`` clear or ring 1 disabled) no tic is measured, no record is offered
to ring 1 and nothing else in the block changes.

A measured tic takes one of the assembler's two slots when it is signalled.
It is open, and waits for tokens, until its closing record has entered the
assembler's record buffer, and it keeps its slot until the measurement ring's
writer has taken that closing record. Two tics can therefore be open at once
only when a tic fires while the one before it still waits for a token, which
needs a tic period shorter than the time a member can lag (about four block
periods) and does not happen at the specified tic periods. A tic that fires
before the writer has taken the closing record of the tic before it finds
that slot still held, and a tic fired while two tics hold slots is skipped.

Records and order
~~~~~~~~~~~~~~~~~

Each token becomes one member record, formed when the token is taken and
offered to the measurement ring's writer in token order. A tic's closing
record follows every record of its members, and closing records follow tic
order: when the later of two open tics has all its tokens first, it closes
only after the earlier one. Member records of a later tic may come before
the closing record of an earlier one. The order of the member records within
a tic is free; software sorts them by channel.

The assembler keeps the records in a record buffer of
``2 x (NUM_CHANNELS + 1)`` records (194 in the large build, 50 in the small
build), enough for every member and the closing record of both slots. Every
record in the buffer belongs to a tic that holds a slot, so a token always
finds room and no member record is dropped on its way to the writer. The
tokens of a pass over ``b_K`` are never held back, because the engines never
wait. Notes taken before that pass (``HOST``, ``PORT`` and commit ``CONFIG``)
wait in channel control while the buffer is nearly full, which delays them
but costs no record.

Records are written by the measurement ring's writer under the rules of
Rings, except that a closing record waits while ring 1 is enabled and
``FULL``, so it is never dropped for a full ring. A member record that meets
a full or disabled ring is dropped and counted in ``RING_DROPS`` of ring 1,
and it still counts for its tic. The closing record counts the members, their
snapshots and notes and the skipped tics, so software can tell a complete tic
from one that lost records to a full ring. The closing record of a tic is
offered to the writer within 64 core cycles of its last token, when the ring
takes records without waiting. Tokens that arrive meanwhile never hold it
back: a tic closes once it has all its tokens and is the oldest open tic, and
its closing record goes to the writer right after the member records that
entered the buffer before it. For example, when the 96 tokens of the next tic
of the large build arrive back to back from the cycle after the last token of
a complete tic, that tic's closing record is offered within a few cycles,
ahead of most of them.

A write channel that the AXI interconnect holds back therefore delays a tic's
records but never drops one while ring 1 has room. It can only cost a whole
tic, which is then skipped and counted in the next closing record, and only
when the writer has not taken the closing record of the tic two tics before.
For example, with a tic every millisecond, a write channel held for 1 ms
from just after a tic keeps that tic's records in the buffer, the next tic
takes the second slot, and both are written in full once the channel runs
again. A ring 1 that stays full keeps a closing record waiting, so its tic
keeps its slot and later tics are skipped until software makes room.

Acquisition
-----------

The acquisition engine searches one signal at a time on one port. It captures
a span of the port's requantized samples, decimated by 8 to 4.092 Msps, and
correlates the capture with the code at every code phase and at a grid of
Doppler hypotheses, using one FFT pipeline for both directions. It reports the
four best peaks and a noise floor in a record on the acquisition ring and,
when asked, starts a channel on the best peak through the command checks.

In what follows ``N`` is ``FFT_POINTS`` with ``n = log2 N`` (13 in the large
build, 11 in the small one), ``L = N / 2`` is the segment and lag-window
length, and ``CAP`` is the capture size, 65,536 decimated samples in the large
build and 32,768 in the small one. Every quantity is an integer and every
operation is exact unless stated. ``sat_b(x)`` clamps ``x`` to the ``b``-bit
signed range, ``x >>> k`` is the arithmetic right shift and
``rnd_k(x) = (x + 2^(k-1)) >>> k`` for ``k >= 1`` (``rnd_0(x) = x``).
``bitrev(t)`` reverses the ``n`` bits of ``t``, and ``bitlen(z)`` is the
number of bits of ``z >= 0`` (``floor(log2 z) + 1``, and 0 for 0).

Request
~~~~~~~

A search is requested by writing ``GO`` to ``ACQ_CMD`` or by a reacquisition
request (below). The request takes the values of the acquisition registers at
that moment, so they can be rewritten for the next request while a search
runs. The code parameters are:

* ``LEN`` chips of the code in ``CODE_SLOT``, sampled at ``SPC = 2^SPC_LOG2``
  decimated samples per chip, so one code period is ``S = LEN * SPC``
  samples (1.023 Mchip/s codes use ``SPC_LOG2 = 2``);
* ``BOC_RATIO`` sub-chips per chip (0 for BPSK) and ``BOC_COS``;
* ``COH`` code periods summed coherently, so the coherent code is
  ``C * S`` samples long with ``C = COH``;
* ``NONCOH`` coherent sums added in power, ``P = NONCOH``;
* ``DOP_MIN`` (signed, in bins), ``DOP_BINS`` and ``FINE_LOG2``, giving
  ``F = 2^FINE_LOG2`` fine steps per bin and ``ND = DOP_BINS * F`` Doppler
  hypotheses;
* the capture start index ``START`` (64 bits, an index of the port).

From these the engine derives ``W = ceil(S / L)`` lag windows,
``M = ceil(C S / L)`` code segments and the capture length
``NEED = (W + M) L + (P - 1) C S``.

The engine is busy (``BUSY`` in ``ACQ_STATUS``) from the cycle after it takes
a request, a ``GO`` write or a queue entry, until the cycle after the
request's record is handed to the ring writer. A ``GO`` refused by its checks
keeps it busy for five cycles only. A ``GO`` that arrives while the engine is
busy is refused at once, and its write is answered as quickly as a write to
any other acquisition register, without waiting for the checks.

A request is checked in this order, and the first check that fails gives the
status. A refused ``GO`` write is answered with SLVERR, writes no record,
leaves ``REFUSE`` in ``ACQ_STATUS`` and is counted in ``ACQ_REFUSED``. A
refused reacquisition request writes a record with the status, raises
``IRQ_ACQ_DONE`` and is counted in ``ACQ_REFUSED`` too. Neither searches nor
issues a START.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Condition
   * - ``BUSY``
     - 1
     - The engine is busy in the cycle the ``GO`` write arrives (``GO``
       only; reacquisition requests wait).
   * - ``PARAM``
     - 2
     - ``PORT`` not below ``NUM_PORTS``, ``LEN`` outside 256 to 16,384,
       ``SPC_LOG2`` above 2, ``COH`` 0, ``NONCOH`` 0 or above 32,
       ``DOP_BINS`` 0, or ``DOP_MIN + DOP_BINS - 1`` above 127.
   * - ``BOC``
     - 8
     - A BOC code with fewer than two samples a sub-chip: ``BOC_RATIO`` is
       not 0 and ``SPC < 2 BOC_RATIO``. BOC(1,1) (``BOC_RATIO = 2``) must
       be searched at ``SPC_LOG2 = 2``, and a ``BOC_RATIO`` above 2 is always
       refused.
   * - ``LONG``
     - 3
     - The code is longer than half the capture: ``S > CAP / 2``.
   * - ``SPAN``
     - 4
     - ``NEED > CAP``.
   * - ``PORT``
     - 5
     - The port is down.
   * - ``LATE``
     - 6
     - ``START`` is below the port's write index ``W[p]`` in the cycle of the
       check. When it equals it, the sample has not been written yet and the
       request is accepted.

A code of up to ``CAP / 2`` samples always passes ``SPAN`` with
``COH = NONCOH = 1``. Galileo E1 (4,092 chips, ``S = 16,368``) is searched in
both builds, with ``NONCOH`` up to 3 in the large build. GPS C/A
(``S = 4,092``) with ``COH = 1`` allows ``NONCOH`` up to 15 in the large
build and 7 in the small one. Status 0 (``DONE``) means the search ran to
its end, and status 7 (``ABORT``) that the host wrote ``ABORT``.

The code is copied from the code RAM into the engine when the request is
accepted, so a write to the slot after that does not affect the search.

Decimation and capture
~~~~~~~~~~~~~~~~~~~~~~

The engine watches the samples written into the port's sample buffer. With
``x[i]`` the level of the port's buffer sample of index ``i`` per component
(``2c - 15``, and 0 for an erased sample), decimated sample ``c`` is

``v[c] = sum over t = 0..14 of h[t] x[START + 8c + t]``, with
``h[t] = 8 - |t - 7|`` (1, 2, ..., 8, ..., 2, 1, sum 64),

per component, and is stored as the code
``clamp((v[c] >>> QSHIFT) + 8, 0, 15)``, whose level is again ``2c - 15``. The
filter is two boxcars of 8 in series, so decimated sample ``c`` is centred on
port index ``START + 8c + 7``. The capture holds ``c = 0`` to ``NEED - 1`` and
is complete when the sample of index ``START + 8 NEED + 6`` has been written.
While the engine waits for ``START`` or captures, the port must stay up. A port
that goes down in that time ends the request with status ``PORT``, because its
index would jump at the re-alignment. Once the capture is complete the port
state no longer matters.

Code samples
~~~~~~~~~~~~

Code sample ``q`` (0 to ``S - 1``) belongs to chip ``ch = q >> SPC_LOG2`` at
``j = q mod SPC`` within it. With ``a`` the chip's bit in the code RAM and
``H = 2 BOC_RATIO ch + floor(2 BOC_RATIO j / SPC)`` the count of half
sub-chips, the subcarrier bit is ``s = (H >> 1) mod 2`` for sine phasing and
``s = ((H >> 1) XOR H) mod 2`` for cosine phasing, and ``s = 0`` when
``BOC_RATIO`` is 0. The sample value is ``64 (1 - 2 (a XOR s))``. This is the
channel's replica of the chip phase ``q / SPC`` (see Correlation).

Segment ``m`` (0 to ``M - 1``) is the FFT input ``g_m[i] = value of sample
(m L + i) mod S`` for ``i < L`` and ``m L + i < C S``, and 0 otherwise (the
second half is always zero padding).

FFT
~~~

One pipeline computes every transform. It takes one point per core cycle in
natural order and delivers one point per cycle in bit-reversed order: output
``t`` of a transform is bin ``bitrev(t)``. It is a radix-2^2 single-delay
feedback pipeline, and its arithmetic is defined here as the equivalent
in-place computation on an array ``x`` of ``N`` complex values with 16-bit
signed components.

Stages ``s = 0`` to ``n - 1`` each act on blocks of ``B = N / 2^s`` elements,
element ``i`` of a block being at local position ``i``. Stages are grouped in
pairs ``(s, s + 1)`` for even ``s``. When ``n`` is odd (both builds), the last
stage ``n - 1`` stands alone with ``B = 2``.

* Even stage ``s`` (BF I): for ``i < B / 2``, with ``a = x[i]`` and
  ``b = x[i + B/2]`` of the block, ``x[i] = a + b`` and
  ``x[i + B/2] = a - b``.
* Odd stage ``s`` (BF II), inside each half of the block of the stage before:
  for local position ``i < B / 2`` of a block of size ``B``, with
  ``a = x[i]`` and ``b = x[i + B/2]``, ``b`` is first replaced by ``-j b``
  (``(br, bi)`` becomes ``(bi, -br)``) when the block is the second half
  (positions ``B`` to ``2B - 1``) of its stage ``s - 1`` block. Then
  ``x[i] = a + b`` and ``x[i + B/2] = a - b``.
* Rounding of every butterfly output component ``v`` (17 bits): when bit
  ``s`` of the transform's scale mask is set, ``v = sat_16((v + 1) >>> 1)``,
  otherwise ``v = sat_16(v)``.
* Twiddles after each odd stage ``s`` whose pair has ``B0 = N / 2^(s-1) >= 8``:
  the element at local position ``p = b1 B0/2 + b2 B0/4 + r`` of its stage
  ``s - 1`` block (``b1``, ``b2`` bits, ``r < B0 / 4``) is multiplied by
  ``w^e`` with ``e = (r (b1 + 2 b2) N / B0) mod N``.
* The standalone last stage is a BF I without twiddle.

A twiddle ``w^e = exp(-2 pi j e / N)`` is the table pair
``TC[e] = rnda(2^14 cos(2 pi e / N))`` and ``TS[e] = rnda(2^14 sin(2 pi e / N))``,
with ``rnda`` rounding half away from zero. For ``(a, b)`` the product is
``(sat_16(rnd_14(a TC + b TS)), sat_16(rnd_14(b TC - a TS)))``. The value
``w^0 = (16384, 0)`` leaves a value unchanged. ``rtl/acq/gen_twiddle.py``
writes the table.

This is a decimation-in-frequency FFT: without rounding, output ``t`` equals
``X[bitrev(t)] = sum over i of x[i] exp(-2 pi j i bitrev(t) / N)`` times
``2^-(number of scale bits set)``. Data and code transforms take their scale
masks from registers, bit ``s`` for stage ``s``. The inverse transform scales
at every stage (a mask of all ones), because its input is normalized by a
block exponent (see Doppler search).

.. list-table::
   :header-rows: 1

   * - Transform
     - Register
     - Reset value, large build
     - Reset value, small build
   * - Data (capture to data spectrum)
     - ``ACQ_SCALE_DATA``
     - 0x00AA (4 shifts)
     - 0x002A (3 shifts)
   * - Code (segment to code spectrum)
     - ``ACQ_SCALE_CODE``
     - 0x02AA (5 shifts)
     - 0x00AA (4 shifts)

The error against a double-precision FFT of the same input, scaled by
2^-(number of scale bits set), is a property of this definition. For inputs of
complex Gaussian noise with 600 LSB rms per component, clipped to 4,095, and
the data masks above, the error per output component is at most 10 LSB rms
and at most 250 LSB in any output (a NumPy run of the definition gives 6.2
and 76 in the small build, 7.4 and 160 in the large one, against outputs of
about 3,400 rms).

Code spectra and cache
~~~~~~~~~~~~~~~~~~~~~~

The code spectrum of segment ``m`` is the code transform of ``g_m``, each
component saturated to 12 bits, ``K_m[bitrev(t)] = sat_12(output t)``. A
cache holds the spectra of segments 0 to 3 with a tag of ``CODE_SLOT``,
``LEN``, ``SPC_LOG2``, ``BOC_RATIO``, ``BOC_COS``, ``COH`` and
``ACQ_SCALE_CODE``. When a request's tag equals the cache's and the cache is
valid, segments 0 to ``min(M, 4) - 1`` are reused. Otherwise they are computed
while the capture runs and the cache takes the new tag. Core reset and
``FLUSH`` invalidate the cache. The cache does not see host writes to the code
RAM, so software writes ``FLUSH`` after it rewrites a slot that was searched.
Segments 4 and above are recomputed in a fifth slot on each use, just before
the data transform that needs them.

Doppler search
~~~~~~~~~~~~~~

Doppler hypothesis ``d`` (0 to ``ND - 1``) is the whole-bin shift
``k = DOP_MIN + floor(d / F)`` plus the fine step ``r = d mod F``, a Doppler
of ``(k + r / F)`` bins, with one bin of ``4.092 MHz / N`` (499.5 Hz in the
large build, 1,998 Hz in the small one). It is reported as
``dop = 256 k + 256 r / F`` in units of 2^-8 bin.

The fine step is removed from the capture before the data transform. Capture
sample ``c`` with levels ``(I, Q)`` enters the transform as
``(I CR[q] + Q SR[q], Q CR[q] - I SR[q])`` with
``q = floor(c r / 2^(n + FINE_LOG2 - 6)) mod 64``,
``CR[q] = round(127 cos(2 pi q / 64))`` and ``SR[q] = round(127 sin(2 pi q / 64))``.
The whole bins are applied by shifting the code spectrum against the data
spectrum.

The search runs over lag windows ``w`` (outer loop, 0 to ``W - 1``), then
Doppler hypotheses ``d``, then periods ``p`` (0 to ``P - 1``). For each
``(w, d, p)`` and each segment ``m`` the data transform takes capture samples
``c = w L + p C S + m L + i`` for ``i = 0`` to ``N - 1``, rotated as above,
and gives ``D_m``. The segment product, its rounding and the coherent sum are,
for each output position ``t`` with ``b = bitrev(t)``:

* ``K = K_m[(b - k) mod N]``;
* ``Pr = rnd_Q(Dr Kr + Di Ki)`` and ``Pi = rnd_Q(Di Kr - Dr Ki)`` with
  ``Q = PROD_SHIFT``;
* ``(Pr, Pi)`` negated when ``k m`` is odd, the factor ``(-1)^(k m)`` that
  puts segment ``m``, which starts ``m L = m N / 2`` samples later, in phase
  at an odd bin shift;
* ``Y[t] = sat_20(P)`` for ``m = 0`` and ``Y[t] = sat_20(Y[t] + P)`` after,
  per component.

A strong signal concentrates the whole coherent sum into a few lags, so the
inverse transform is scaled automatically by a block exponent ``e`` of the
group. With ``mag(v) = v`` for ``v >= 0`` and ``mag(v) = -v - 1`` otherwise,
``Z`` is the largest ``mag`` over both components of every ``Y[t]`` after the
last segment, and

``e = max(0, bitlen(Z) - 14)``,

so ``e`` lies in 0 to 5. The inverse transform then takes, for ``i = 0`` to
``N - 1`` in this order, ``(rnd_e(Yr[bitrev(i)]), rnd_e(-Yi[bitrev(i)]))``,
the conjugate of the coherent sum in natural bin order, and it halves at every
stage. Its input components lie in ``-2^14`` to ``2^14``, and a stage that
halves never raises the largest magnitude by more than its rounding, so no
inverse output comes near the 16-bit limit (a magnitude of at most about
23,200), whatever the signal's strength. The coherent sum ``Y`` saturates at
20 bits only when ``PROD_SHIFT`` is set several steps below its reset value.
For example a noise-only group with ``Z = 5,000`` has ``e = 0``, and a strong
signal whose sum reaches ``Z = 38,000`` has ``e = 2``, its inverse input
being ``Y`` rounded by 2 bits and its powers multiplied by 16.

The inverse transform is the forward transform of the conjugate, whose output
is the conjugate of ``N`` times the inverse transform, so its magnitude is
that of the correlation. Output ``t`` with ``u = bitrev(t) < L`` is lag ``u``
of window ``w``, code phase ``tau = w L + u``. Its power ``re^2 + im^2``
(below 2^30) is brought back to the common scale of the search, ``pw = (re^2 + im^2) 2^(2e)``, and added into the accumulator of lag
``u``: ``A[u] = pw`` for ``p = 0`` and ``A[u] = A[u] + pw`` after (45 bits,
never saturates). Every cell is therefore on one scale, whatever the
exponents of its periods, and cells of different hypotheses compare directly.
Outputs with ``u >= L`` hold wrapped lags and are dropped. A peak at code
phase ``tau`` means that a code period starts within half a sample of the
start of decimated sample ``tau``'s interval, which begins half a sample
(4 port samples) before its centre. Each code sample stands for a whole
interval of the chip, so the correlation peaks when the sample centres fall
in mid-interval.

After the last period of a window and hypothesis, its cells
``(tau, dop, A[u])`` are final. They are scanned in the order in which the last
inverse transform delivers them (``t`` ascending), and only cells with
``tau < S`` are scanned. The accumulators are then reused by the next
hypothesis, so a lag window is finished before the next begins.

Peaks, noise floor and side-peak test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine keeps a list of at most four peaks sorted by power, largest first.
Two code phases belong to one peak when their circular distance modulo ``S``
is at most ``SPC`` samples (one chip), whatever their Doppler. Each scanned
cell ``v`` is treated as follows:

#. If an entry of the list lies within one chip of ``v`` (the first such entry
   in list order), ``v`` replaces it when ``v``'s power is strictly larger,
   and is dropped otherwise.
#. Otherwise ``v`` is inserted when the list has fewer than four entries or
   ``v``'s power is strictly larger than the last entry's, and the last entry
   falls out of a full list.

An entry that is replaced or inserted takes its place after every entry whose
power is at least its own, so on equal powers the earlier cell stays ahead.
Empty entries are reported as zero.

The noise floor leaves out the cells around the reported peaks, because a
strong signal also raises the cells within a chip of its peak. An entry's band
is the set of cells of the row its cell came from (the same window and
hypothesis) whose lag ``u`` satisfies ``|u - u0| <= SPC``, ``0 <= u < L`` and
``w L + u < S``, with ``u0`` the entry's lag. When the scan of a row ends, the
entries whose cell came from that row (inserted or replaced by one of its
cells, and still in the list) take the sum ``B`` and the count ``c`` of their
band's final powers, in list order. Lags within one chip of an entry of the
same row ahead in the list (``|u - u1| <= SPC`` with ``u1`` that entry's lag)
are left out of a later entry's band, so no cell is counted twice. An entry
keeps ``B`` and ``c`` while it stays in the list, and a cell of a later row
that replaces it brings its own band. With ``SUM`` the sum of the final powers
of every scanned cell (``ND S`` cells) and ``B`` and ``c`` summed over the
entries at the end of the search (0 for empty entries), the noise floor is

``NF = floor((SUM - sum of B) / (ND S - sum of c))``,

computed by a sequential divider. The denominator is at least ``ND S - 36``.
For a search without a signal the bands hold about 36 of many thousand cells,
so the threshold keeps its meaning.

The side-peak test checks the best peak of a BOC search. With
``D = SPC / BOC_RATIO``, it is made when ``BOC_RATIO`` is 1, 2 or 4 and
divides ``SPC``, and when both side lags ``u0 - D`` and ``u0 + D`` of the
best peak (lag ``u0`` in window ``w0``, at Doppler hypothesis ``d0``) lie in
0 to ``L - 1``. ``P-`` and ``P+`` are the final powers of those two cells of
the same window and hypothesis (they may lie beyond ``S``). The test passes
(``SIDE_OK``) when ``256 max(P-, P+) <= SIDE_THR P0``, with ``P0`` the best
peak's power. For a clean BOC(1,1) main peak the side cells hold about a
quarter of its power, and for a peak on a side lobe one of them holds about
four times as much.

A BOC code is searched with at least two samples a sub-chip (four a
subcarrier cycle), and a request below that is refused with status ``BOC``.
At one sample a sub-chip (``SPC = BOC_RATIO``) a code period that falls
midway between two samples gives the nearest sample and the side lag equal
power. The best peak could then sit on a side lobe, and the hand-off would
start the channel one sub-chip off, which is worse than no start. With two
samples a sub-chip, an ideal BOC(1,1) correlation keeps at least 0.39 of the
peak power on the main peak's nearest sample against at most 0.14 on either
side lag.

The search detects a signal (``DETECT``) when the list is not empty and
``16 P0 >= THRESH NF``.

Hand-off
~~~~~~~~

When ``HANDOFF_EN`` is set and the search detects a signal, the engine issues
a START through the command checks, on the acquisition source (see Command
sources). The command is:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - channel
     - ``HANDOFF_CH`` (a reacquisition search: the request's channel)
   * - target
     - ``T = (W[p] + MARGIN + 3)`` with the two low bits cleared, ``W[p]``
       taken when the command is formed
   * - carrier rate
     - ``dop 2^(37 - n)``, sign-extended to 48 bits (``dop`` of the best
       peak)
   * - code rate
     - ``R = (CODE_RATE + ((carrier rate * AID_CODE) >>> (16 + AID_SHIFT)))
       mod 2^48``
   * - subcarrier rate
     - ``(BOC_RATIO R) mod 2^48``
   * - carrier phase
     - 0
   * - code phase
     - ``Phi = ((T - E) R) mod (LEN 2^48)`` with ``E = START + 8 tau + 3``
       the port index of the code period found (``tau`` of the best peak),
       half a decimated sample before the centre of sample ``tau``
   * - subcarrier phase
     - ``(BOC_RATIO Phi) mod 2^64``
   * - step and rate enables
     - 0

``CODE_RATE`` is the nominal code rate in chips per port sample times 2^48
(2^43 for 1.023 Mchip/s at 32.736 Msps), and ``AID_CODE`` and ``AID_SHIFT``
are the code-to-carrier ratio as in the loop engine's carrier aiding. The
product ``(T - E) R`` is formed only when ``T - E < 2^32``, otherwise no START
is issued and ``HANDOFF`` stays clear.

START applies the channel's shadow configuration, so the host prepares it
before the search: ``PORT``, ``CODE_SLOT``, ``LEN``, ``BOC_RATIO`` and
``BOC_COS`` as in the request, ``FLL_PULLIN`` set in ``CFG_LOOP0`` so that the
first dump starts the carrier loop in FLL mode, and a wide tap table (for
example early and late at plus and minus half a chip) with the spacing to use
while the loop pulls in. The loop engine resets the spacing filter to the
wide spacing at the first dump. Because ``FLL_PULLIN`` is read only at the
first dump after a START, a shadow kept in this form also serves the
reacquisition of a tracked channel. The command is checked like any other
(it can be refused, for example as ``LATE`` when ``MARGIN`` is too short).
Its verdict is written into the record.

Reacquisition
~~~~~~~~~~~~~

A reacquisition request (``i_reacq`` of ``grd_acq``, from the lock supervisor)
names a channel with its port, code slot, length and BOC parameters. Every
request sets ``IRQ_REACQ``. While ``REACQ_EN`` is set, requests go into a
queue of four in arrival order, and a request that finds the queue full is
dropped and counted in ``ACQ_REACQ_DROPS`` (it still sets ``IRQ_REACQ``).
While ``REACQ_EN`` is clear, requests are not queued, because the host serves
them itself with a ``GO``. Entries queued before ``REACQ_EN`` was cleared wait
until it is set again. While ``REACQ_EN`` is set, the oldest entry is taken in
the first cycle in which the engine is not busy, unless a ``GO`` write arrives
in that cycle, which goes first. It is served as a request that takes these
fields from the entry and the others from the registers, with
``START = W[p] + 16`` at the check and the hand-off to the entry's channel
under the same ``HANDOFF_EN`` rule. In ``grd_gnss`` the requests come from
the lock supervisor (see Lock supervisor).

The entry is checked like a ``GO``. Because ``SPC_LOG2`` comes from the
registers, an entry for a BOC channel is refused with status ``BOC`` while
``SPC_LOG2`` gives fewer than two samples a sub-chip for the entry's
``BOC_RATIO``. Its record carries the reacquisition flag and the status, it
is counted in ``ACQ_REFUSED``, and the channel stays stopped until the host
starts it again, for example after a ``GO`` with ``SPC_LOG2 = 2``.

Record and interrupt
~~~~~~~~~~~~~~~~~~~~

Every accepted request and every refused reacquisition request ends with one
acquisition result record to the acquisition ring (ring 2), under the same
rules as the other records: a record that meets a full or disabled ring is
dropped and counted. ``IRQ_ACQ_DONE`` is set when the record is handed to the
ring writer, whether or not it is dropped. When a START is issued, the record
waits for its verdict.

``ABORT`` stops the capture and the search at once. The record with status
``ABORT`` and no peaks follows once the FFT pipeline has drained, which takes
``2 N + 64`` cycles. An ``ABORT`` while idle, or after the search has ended
and the record or the hand-off is being formed, has no effect. ``FLUSH`` while
busy is refused with SLVERR and ``REFUSE = BUSY``. A port that goes down while
the engine waits for ``START`` or captures ends the request in the same way,
with status ``PORT``. A core reset stops the engine, empties the reacquisition queue and
invalidates the cache, and no record is written for a search that it cuts
short.

Search time
~~~~~~~~~~~

The search, from the cycle after the capture completes to the record, runs in
groups ``(w, d, p)``. Each group streams ``M`` data transforms, ``Rc =
max(0, M - 4)`` recomputed code transforms and one inverse transform through
the pipeline at one point per cycle, and waits once for the pipeline to
drain before the inverse transform, because the coherent sum must be complete.
With ``G = W ND P`` groups the search takes

``T = G ((M + Rc + 2) N + K_G) + N + K_E`` core cycles,

with ``0 <= K_G <= 80`` and ``0 <= K_E <= 1,024``, plus the time the command
checks take to answer a hand-off START. ``K_G`` is the pipeline latency beyond
``N`` plus a few cycles, about 61 in the small build and 71 in the large one,
and ``K_E`` about 680. The block exponent and the noise-floor bands add no
group time, and the bands of the last row are part of ``K_E``.
``ACQ_CYCLES`` reports ``T`` of the last search (without the verdict wait).
Cache fills run during the capture, which takes ``8 NEED + 7`` port samples (``NEED`` times 8 / 32.736 us). For
example GPS C/A with ``COH = 1``, ``NONCOH = 8``, 21 bins and ``F = 2`` in the
large build (``W = M = 1``) is ``G = 336`` groups of 3 ``N``, about 8.3 M
cycles or 21 ms, after a capture of 9 ms. Galileo E1 in the small build
(``W = M = 16``, ``Rc = 12``) with 5 bins and ``F = 4`` is ``G = 320``
groups of 30 ``N``, about 19.7 M cycles or 49 ms.

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Memory
     - Large build
     - Small build
   * - Capture (8 bits a sample)
     - 65,536 x 8
     - 32,768 x 8
   * - Code spectra, four cached and one recomputed segment (12-bit I and Q)
     - 5 x 8,192 x 24
     - 5 x 2,048 x 24
   * - Coherent sum (20-bit I and Q)
     - 8,192 x 40
     - 2,048 x 40
   * - Accumulators
     - 4,096 x 45
     - 1,024 x 45
   * - FFT delay lines (16-bit I and Q)
     - 8,191 x 32
     - 2,047 x 32
   * - Code copy
     - 16,384 x 1
     - 16,384 x 1
   * - Total
     - about 2.30 Mbit
     - about 0.72 Mbit

Registers
---------

All registers are 32 bits wide at word-aligned addresses, and address bits
[1:0] are ignored. Writes must have all four strobes set. Any other strobe
pattern is refused with SLVERR at every address and writes nothing. Reads of
unmapped addresses return 0 with OKAY, and writes to unmapped or read-only
addresses are ignored with OKAY. A read or write of the channel status or
configuration words of a channel number at or above ``NUM_CHANNELS`` (96 to
127 in the large build, 24 to 127 in the small one) answers SLVERR and changes
nothing. Only the cases named here answer SLVERR. Access types are RO (read only), RW, W1C (write one to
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
     - [15:0] interrupt causes (table below).
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [15:0] enables. ``o_irq`` is the OR of status AND enable, one cycle
       after the cause.
   * - 0x020 + 4e
     - ``ENGINE_STALLS``
     - RO
     - 0
     - Core cycles engine ``e`` stalled on its full dump FIFO (four dumps):
       cycles in which the engine holds a dump that the full FIFO cannot
       take, wraps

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
     - ``AXI_ERROR``: an error response, or a command ring ``WPTR`` out of
       range, stopped a ring
   * - 10
     - ``CFG_ERROR``
   * - 11
     - ``PORT_DOWN``
   * - 12
     - ``TIME_MARK``
   * - 13
     - ``FROZEN_WRITE``
   * - 14
     - ``ARRAY_DOWN``
   * - 15
     - ``ARRAY_LIMIT``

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
     - [0] ``DC_EN``, [7:4] ``DC_SHIFT``, [8] ``BLANK_EN``. Bit 9 is
       reserved and reads 0; the notch enables are in ``NOTCH_CFG``.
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
     - [0] ``UP`` (RO), [1] ``OVERFLOW`` (W1C), [2] ``DISCONTINUITY`` (W1C),
       [3] ``DRIFT`` (W1C): the drift check took the port down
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
   * - 0x24 + 8k
     - ``NOTCH_CFG`` (notch ``k``)
     - RW
     - 0x1260
     - [0] ``EN``, [7:4] ``RADIUS`` (a write above 12 stores 12),
       [12:8] ``STEP``
   * - 0x28 + 8k
     - ``NOTCH_FREQ`` (notch ``k``)
     - RW
     - 0
     - Write: start frequency, signed 32-bit, clamped to ``+-W_MAX``.
       Read: live frequency ``W``, sign-extended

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
     - Byte offset of the next record to write (ring 3: all 32 bits read back
       as written)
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
     - 0 (ring 3: 0x10)
     - [0] ``ERROR``, [1] ``FULL``, [3:2] last error response, [4] ``IDLE``
       (ring 3), [5] ``WPTR_ERROR`` (ring 3)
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
   * - 0x38
     - ``LOCK0``
     - [3:0] ``CN0_LOG2``, [7:4] ``PL_LOG2``, [15:8] ``PL_ON``,
       [23:16] ``PL_OFF``, [31:24] ``CONFIRM`` (see Lock supervisor)
   * - 0x3C
     - ``LOCK1``
     - [7:0] ``CL_ON``, [15:8] ``CL_OFF``, [23:16] ``FL_THR``,
       [27:24] ``RJ_LIMIT``

Lock status (0x0C00 + 4 c) and lock synchronization (0x0E00 + 4 c)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``LOCK_STATUS`` and ``LOCK_SYNC`` of channel ``c`` are read-only, 0 after
core reset, and hold the lock supervisor's results of the channel's last dump
(see Lock supervisor, Stop and reacquisition). Addresses of channels at or
above ``NUM_CHANNELS`` read 0.

Acquisition (0x0A00)
~~~~~~~~~~~~~~~~~~~~

The request fields are read when a request is accepted. ``ACQ_SCALE_DATA`` and
``ACQ_SCALE_CODE`` reset to the build's values in the FFT table under
Acquisition. Offset 0xA44 holds no register (it reads 0), because the inverse
transform scales itself.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0xA00
     - ``ACQ_CTRL``
     - RW
     - 0
     - [0] ``HANDOFF_EN``, [1] ``REACQ_EN``
   * - 0xA04
     - ``ACQ_CMD``
     - WO
     - 
     - [0] ``GO``, [1] ``ABORT``, [2] ``FLUSH``. A refused ``GO`` or
       ``FLUSH`` answers SLVERR. A write with more than one bit set does
       nothing and answers SLVERR.
   * - 0xA08
     - ``ACQ_STATUS``
     - RO
     - 0
     - [0] ``BUSY``, [7:4] status of the last record, [11:8] ``REFUSE``
       (status code of the last refused ``GO`` or ``FLUSH``), [12] cache
       valid, [18:16] reacquisition requests queued
   * - 0xA0C
     - ``ACQ_CODE``
     - RW
     - 0x2000
     - [5:0] ``CODE_SLOT``, [9:8] ``PORT``, [13:12] ``SPC_LOG2``,
       [20:16] ``BOC_RATIO``, [21] ``BOC_COS``, [31:24] ``TAG`` (copied into
       the record)
   * - 0xA10
     - ``ACQ_LEN``
     - RW
     - 0
     - [14:0] ``LEN``, chips
   * - 0xA14
     - ``ACQ_DOPPLER``
     - RW
     - 0
     - [7:0] ``DOP_MIN`` (signed bins), [15:8] ``DOP_BINS``,
       [17:16] ``FINE_LOG2``
   * - 0xA18
     - ``ACQ_COUNT``
     - RW
     - 0x0101
     - [3:0] ``COH``, [13:8] ``NONCOH``
   * - 0xA1C, 0xA20
     - ``ACQ_START_LO``, ``ACQ_START_HI``
     - RW
     - 0
     - ``START``, low and high words
   * - 0xA24
     - ``ACQ_HANDOFF``
     - RW
     - 0
     - [6:0] ``HANDOFF_CH``, [31:16] ``THRESH`` (units of 1/16 of the noise
       floor)
   * - 0xA28
     - ``ACQ_MARGIN``
     - RW
     - 4,096
     - [23:0] ``MARGIN``, port samples from the write index to the hand-off
       target
   * - 0xA2C, 0xA30
     - ``ACQ_CODE_RATE_LO``, ``ACQ_CODE_RATE_HI``
     - RW
     - 0, 0x0800
     - ``CODE_RATE`` [31:0] and [47:32] (reset 2^43)
   * - 0xA34
     - ``ACQ_AID``
     - RW
     - 0
     - [15:0] ``AID_CODE``, [19:16] ``AID_SHIFT``
   * - 0xA38
     - ``ACQ_SCALE``
     - RW
     - 0x800905
     - [3:0] ``QSHIFT``, [12:8] ``PROD_SHIFT``, [23:16] ``SIDE_THR``
       (units of 1/256)
   * - 0xA3C
     - ``ACQ_SCALE_DATA``
     - RW
     - build
     - [12:0] scale mask of data transforms
   * - 0xA40
     - ``ACQ_SCALE_CODE``
     - RW
     - build
     - [12:0] scale mask of code transforms
   * - 0xA48
     - ``ACQ_REFUSED``
     - RO
     - 0
     - Refused ``GO`` and ``FLUSH`` writes and refused reacquisition
       requests, wraps
   * - 0xA4C
     - ``ACQ_REACQ_DROPS``
     - RO
     - 0
     - Reacquisition requests dropped at a full queue, wraps
   * - 0xA50
     - ``ACQ_CYCLES``
     - RO
     - 0
     - Core cycles ``T`` of the last search
   * - 0xA54
     - ``ACQ_RECORDS``
     - RO
     - 0
     - Records handed to the ring writer, wraps

Scale mask bits at or above ``n`` are stored and ignored.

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
     - ``CFG_LOOP2``: [11:0] ``CN0_OFS``, [16:12] ``BIT_LEN``,
       [22:17] ``BIT_COUNT``, [31:24] ``LOSS_LIMIT``. ``CFG_LOOP3``:
       [7:0] ``FL_RATIO``, [15:8] ``SYM_COUNT``, [23:16] ``FL_SKEW``, the rest stored and
       ignored (see Lock supervisor)

Array (0x4000)
~~~~~~~~~~~~~~

The array registers sit in the window 0x4000 to 0x4FFF. Beam ``j`` has its
block at 0x4100 + 0x40 ``j``. Blocks and weights of beams or elements at or
above ``NUM_PORTS`` are unmapped. A shadow register of an armed beam refuses
writes (see Commit and snapshot). Weight words hold ``wr`` in bits [15:0] and
``wi`` in bits [31:16], each signed with 14 fraction bits.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ARRAY_CTRL``
     - RW
     - 0x80
     - [0] ``EN`` (array mode), [7:4] ``PWR_SHIFT``. A write with ``EN``
       set while ``UNPAIRED`` is refused with SLVERR, changes nothing, sets
       ``REFUSED``, is counted in ``ARRAY_REFUSED`` and sets
       ``IRQ_ARRAY_DOWN``
   * - 0x004
     - ``ARRAY_STATUS``
     - RO
     - 0
     - [0] ``UP``, [1] ``UNPAIRED``, [11:8] ``ARMED`` (one bit per beam)
   * - 0x008
     - ``ARRAY_FLAGS``
     - W1C
     - 0
     - [3:0] ``WEIGHT_SAT``, [7:4] ``GAIN_LIMIT`` (one bit per beam),
       [8] ``REFUSED`` (enable refused while ``UNPAIRED``), [9]
       ``PAIR_ERROR`` (set by each pairing error)
   * - 0x00C
     - ``ARRAY_DOWNS``
     - RO
     - 0
     - Times the array went from up to down while ``EN`` stayed set, or
       became unpaired while ``EN`` was set (32 bits, wraps). Each also sets
       ``IRQ_ARRAY_DOWN``.
   * - 0x010
     - ``PAIR_ERRORS``
     - RO
     - 0
     - Pairing errors (32 bits, wraps)
   * - 0x014
     - ``ARRAY_REFUSED``
     - RO
     - 0
     - Refused shadow writes, arms and enables (32 bits, wraps)
   * - 0x018
     - ``ARRAY_ARM``
     - W1S
     - 0
     - [3:0] arm beam ``j``; reads the ``ARMED`` bits
   * - 0x020, 0x024
     - ``SNAP_INDEX_LO``, ``SNAP_INDEX_HI``
     - RO
     - 0
     - Index of the last snapshot round
   * - 0x028
     - ``SNAP_SEQ``
     - RO
     - 0
     - Snapshots taken (32 bits, wraps)
   * - 0x02C
     - ``SNAP_POWER``
     - RO
     - 0
     - ``A`` of the snapshot round
   * - 0x030
     - ``SNAP_POWER_EXP``
     - RO
     - 0
     - [4:0] ``E`` of the snapshot round
   * - 0x040
     - ``COV_WINDOW``
     - RW
     - 0
     - [15:0] rounds per window, 0 stops
   * - 0x044
     - ``COV_SEQ``
     - RO
     - 0
     - Windows completed (32 bits, wraps)
   * - 0x080 + 8 i, 0x084 + 8 i
     - ``COV_RE``, ``COV_IM`` of pair ``i``
     - RO
     - 0
     - Host bank of pair ``i`` (0 to 9 large, 0 to 2 small), signed
   * - 0x100 + 0x40 j + 4 k
     - ``W_SHADOW`` ``k`` of beam ``j``
     - RW
     - 0x4000 for ``k = j``, else 0
     - [15:0] ``wr``, [31:16] ``wi``
   * - 0x110 + 0x40 j
     - ``BEAM_CFG``
     - RW
     - ``REF = j``
     - [1:0] ``MODE`` (0 fixed, 1 adaptive, 2 frozen, 3 reads as written
       and acts as frozen), [2] ``KEEP``, [5:4] ``REF``, [11:8] ``STEP``,
       [12] ``GAIN_AUTO``, [20:16] ``GAIN`` (signed)
   * - 0x114 + 0x40 j
     - ``GAIN_STATUS``
     - RO
     - 0
     - [4:0] gain exponent in use (signed), [31:16] ``GAIN_CHANGES``
   * - 0x118 + 0x40 j
     - ``SNAP_GAIN``
     - RO
     - 0
     - [4:0] gain exponent of the snapshot round (signed)
   * - 0x120 + 0x40 j + 4 k
     - ``SNAP_W`` ``k`` of beam ``j``
     - RO
     - 0
     - [15:0] ``wr``, [31:16] ``wi`` of the snapshot round

The live settings after core reset are those of the shadow's reset values:
identity weights, fixed, gain exponent 0. In the small build only bit 4 of
``REF`` is stored, and bit 5 reads as 0.

``IRQ_ARRAY_LIMIT`` is set whenever a bit of ``WEIGHT_SAT`` or ``GAIN_LIMIT``
that was clear is set, so a beam that stays at its limit raises it once until
the host clears the flag.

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
     - Flags: [0] ``SAT``, [1] ``FIRST``, [2] ``SHORT``, [3] ``COMMIT``,
       [4] ``BEAM_COMMIT`` (see Commit and snapshot under Array mode),
       [5] ``HOST_STEP``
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
       [15] bit sync, [29:16] overlay slips ``SO``, [30] symbol sync,
       [31] overlay slip sent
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
     - Range residual ``rho`` (signed)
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
     - Code step and subcarrier step as decided in steps 10 and 12 (in
       ``CTRL_VECTOR`` they are decided and reported but not sent)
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
``FLL`` after the dump), loop word 1 and beats 8 to 14. The lock supervisor
writes the other loop word 0 fields and beat 15, and its forced re-jump
appears in beat 11 with the steps of the loop engine.
The quantities are those of the steps under Loop engine.

Measurement record (4 beats, 64 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One member record per member of a measured tic, then one closing record with
channel 127 (see Measurements). Beat 0 has the same layout in both. Quantities
are at the tic's index ``K``.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [63:0]
     - Tic index ``K``
   * - 0
     - [95:64]
     - Tic count: ``TIC_COUNT`` after this tic fired (wraps)
   * - 0
     - [102:96]
     - Channel (127 in the closing record)
   * - 0
     - [111:104]
     - Flags: [0] ``SNAP`` snapshot, [1] ``NOTE`` no snapshot, [2] ``CLOSE``
       closing record, [3] ``LOOP`` loop fields valid, [4] ambiguity valid
       ``AV``, [5] code lock ``CL``, [6] phase lock ``PL``
   * - 0
     - [114:112]
     - Note reason: 1 ``HOST``, 2 ``OVERRUN``, 3 ``PORT``, 4 ``CONFIG``,
       6 ``START`` (0 in a snapshot). Value 5 (``LOCK``) is never written,
       because a ``LOCK`` stop always lies before ``K``
   * - 0
     - [117:116], [119:118]
     - Configuration version, tracking mode in use at ``K`` (snapshot only)
   * - 1
     - [61:0]
     - Code phase ``k(K) 2^48 + f(K)``
   * - 1
     - [95:64]
     - Epoch count ``E(K)``
   * - 1
     - [109:96]
     - Overlay index ``o(K)``
   * - 1
     - [127:112]
     - Subcarrier sub-chip count
   * - 2
     - [47:0]
     - Carrier phase fraction
   * - 2
     - [79:48]
     - Carrier cycle count
   * - 2
     - [127:80]
     - Carrier rate in use from ``K`` (Doppler, signed)
   * - 3
     - [47:0]
     - Subcarrier phase fraction
   * - 3
     - [63:48]
     - Loop word 0 of the loop dump: [9:0] ``cn0``, [10] ``PL``, [11] ``CL``,
       [12] frequency lock, [13] ``AV``, [14] false-lock suspect, [15] ``BS``
   * - 3
     - [127:64]
     - Range residual ``rho`` of the loop dump (signed, 2^-48 sub-chip)

A note record carries only beat 0 with ``NOTE`` and its reason. The closing
record carries ``CLOSE`` in beat 0 and in beat 1 [7:0] the number of members,
[15:8] the snapshots, [23:16] the notes and [31:24] the tics skipped
between the previous measured tic and this one (saturating at 255). The flags
``AV``, ``CL`` and ``PL`` repeat bits of loop word 0 and are 0 when ``LOOP`` is clear.

The combined range in chips is ``C_ext 2^-48 + rho 2^-48 / R`` with the code
phase of beat 1 extended by the epoch count, as in step 9 of the loop engine.
The code phase is that of ``K`` and ``rho`` that of the loop dump, which is
at most one tic period older. ``AV`` is cleared at START, at each jump and on
false-lock suspicion, and set only after the false-lock monitor's
confirmation period. Software must not use the combined range of a record
without ``AV``.

Acquisition result record (4 beats, 64 bytes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One record per accepted request and per refused reacquisition request. The
quantities are those of the Acquisition section. Powers are reported on the
record's own scale: the 45-bit values are shifted right by the power shift
``x = max(0, bitlen(P0) - 32)``, so the best peak fills at most 32 bits, and
a side power that would still exceed 32 bits reads 0xFFFFFFFF. A record
without peaks has ``x = 0``.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [63:0]
     - Capture start index ``START``
   * - 0
     - [127:64]
     - Hand-off target ``T`` (0 when no START was issued)
   * - 1
     - [7:0], [9:8], [15:10], [19:16]
     - ``TAG``, ``PORT``, ``CODE_SLOT``, status
   * - 1
     - [25:20]
     - Flags: [0] reacquisition request, [1] ``DETECT``, [2] START issued,
       [3] side-peak test made, [4] ``SIDE_OK``, [5] cache hit
   * - 1
     - [34:28], [38:36]
     - Hand-off channel, verdict of the START (0 accepted, otherwise the
       reason code of Command checks)
   * - 1
     - [43:40]
     - Power shift ``x``
   * - 1
     - [95:64]
     - Noise floor ``NF >> x``
   * - 1
     - [127:96]
     - ``max(P-, P+) >> x`` (0 when the test was not made)
   * - 2
     - [63:0], [127:64]
     - Peaks 0 and 1
   * - 3
     - [63:0], [127:64]
     - Peaks 2 and 3

Each peak is 64 bits: [15:0] code phase ``tau`` in decimated samples,
[31:16] Doppler ``dop`` (signed, 2^-8 bin) and [63:32] power ``>> x``. A
record with a status other than ``DONE`` has no peaks, no noise floor and no
hand-off.

Rings
-----

A ring is a region of ``2^SIZE_LOG2`` bytes at ``RING_BASE``. ``WPTR`` and
``RPTR`` are byte offsets. The ring is empty when they are equal and full when
one more record would make them equal, so one record slot always stays free.

``SIZE_LOG2`` reads back as written. A value outside 12 to 24 acts as the
nearer limit. ``FULL`` is live: it is set while the next record would be
dropped for lack of room, counting records in flight. ``CLEAR`` also makes
the ring ignore the responses of records still in flight. ``CLEAR`` acts when
``ENABLE`` was clear before the write, so one write that sets both clears the
pointers and enables the ring. The ``RPTR`` of a record ring is taken modulo
the ring size (bits at and above ``SIZE_LOG2`` are ignored). The ``WPTR`` of
the command ring is not: a value at or above the ring size is an error (see
Command ring errors).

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
  ``ENABLE`` is set and the reader's fetch position differs from ``WPTR``, the
  reader fetches the commands from ``RING_BASE`` plus that position on the
  read channel, one command per burst (``arlen`` 3, ``arsize`` 4, INCR,
  ``arcache`` 0011, ``arprot`` 000, ``arid`` 3), with up to four bursts
  outstanding. The fetch position starts at ``RPTR`` and runs ahead of it by
  the commands in flight and waiting for their checks. The reader never reads
  at or past ``WPTR``, and software may rewrite a slot once ``RPTR`` has passed
  it. Since the ring size is a power of two of at least 4,096 bytes, a burst
  never crosses the ring end. The read channel belongs to the reader alone,
  and the record writers share the write channels, so reads and writes never
  wait for each other. The reader holds four commands. It issues a burst only
  while the commands already buffered and the bursts in flight leave a slot
  for it, so ``rready`` is always high and the read data channel is never
  held back by the checks. Each command whose four beats arrive with OKAY is
  checked exactly like a register command, and ``RPTR`` advances by 64 (modulo
  the ring size) when its verdict is given. A rejected ring command is counted
  in its reason's ``REJ_COUNT``, in ``RING_DROPS`` of ring 3, and sets
  ``IRQ_CMD_REJECT``. ``CMD_LAST`` reports register commands only. Nothing is
  ever held back by a channel, because the checks never wait. ``FULL`` and
  ``RING_THRESH`` have no meaning for ring 3, and ``FULL`` reads 0.

  ``IDLE`` is set while the reader holds nothing: no read burst outstanding
  (discarded ones included) or waiting for its address, no command buffered,
  in the input register or being checked, and, while the ring runs
  (``ENABLE`` set and ``ERROR`` clear), ``RPTR`` equal to ``WPTR`` with its
  bits below 6 cleared. With the ring running, ``IDLE`` therefore means that
  every command written so far has been checked (a rejected command counts as
  checked). After software clears ``ENABLE``, or the ring stops on an error,
  ``IDLE`` tells it that the reader has settled and ``RPTR`` will not move
  again, so the ring's memory, ``RING_BASE`` and ``SIZE_LOG2`` can then be
  changed safely.

Command sources
  Commands reach the checks from three sources: the register path
  (``CMD_ISSUE``), the acquisition hand-off and the command ring. One command
  is checked every two core cycles at most. When several are waiting, the
  register path goes first, then the acquisition hand-off, then the ring. The
  hand-off and the ring share one input register in front of the checks,
  which holds one command at a time. Each command is checked against the
  state left by the ones before it, so for two commands to one channel the
  order of the check decides (for example ``ORDER`` or ``FULL``). Software
  does not see when a ring command starts to wait, so the order between a
  register command and a ring command for the same channel is free. To fix
  it, software waits for the verdict of the first (the ``CMD_ISSUE`` response,
  or ``RPTR`` passing the ring command) before it issues the second. Commands
  within the ring are checked in ring order. A command is checked only
  against the write index of its port and the channel's queue, never against
  the progress of the channel's passes, so the cycle on which it arrives
  relative to a dump or a loop update of its channel does not matter. A RATE
  whose target lies in the vector holding an epoch follows the rule under
  Order of meeting requests.

Command ring errors
  A SLVERR or DECERR on any beat of a command stops the ring: ``ENABLE`` is
  cleared, ``ERROR`` and the response are recorded, ``IRQ_AXI_ERROR`` is set,
  and neither that command nor any command behind it is checked, so ``RPTR``
  stops at the failing command. Commands ahead of it that had already arrived
  are still checked, so ``RPTR`` can reach the failing command a few cycles
  after ``ERROR`` is set. Clearing ``ENABLE`` stops the fetch in the same way
  without an error. Commands that had arrived whole are still checked, so
  ``RPTR`` can advance by up to six commands after ``ENABLE`` is cleared (four
  buffered in the reader, one in the input register and one being checked).
  Bursts already issued complete on the bus and their data is discarded, and
  an error response in discarded data is ignored. Setting ``ENABLE`` again
  clears ``ERROR`` and fetches again from the first command that had not
  arrived whole, which is ``RPTR`` once the commands already received have
  been checked. ``CLEAR`` zeroes ``RPTR`` and ``WPTR`` and
  discards the buffered commands. A command already handed to the checks at
  that moment is still checked and counted, but it does not move ``RPTR``. A
  core reset leaves the ring disabled with both pointers at 0, whatever was
  in flight.

  A ``WPTR`` at or above the ring size (``2^SIZE_LOG2``, with ``SIZE_LOG2``
  limited to 12 to 24) also stops the ring. It is checked at every write of
  ``RING_CTRL`` or ``RING_WPTR`` of ring 3 that leaves ``ENABLE`` set, with
  the values after the write. Such a write leaves ``ENABLE`` clear, sets
  ``ERROR`` and ``WPTR_ERROR`` and sets ``IRQ_AXI_ERROR``, and the last error
  response keeps its value. The reader then stops as after a cleared
  ``ENABLE``: nothing more is fetched, and commands that had arrived whole are
  still checked. A write that sets ``ENABLE`` with a ``WPTR`` in range clears
  ``ERROR`` and ``WPTR_ERROR``. For example, with ``SIZE_LOG2 = 12`` a write
  of 0x1000 to ``WPTR`` stops the ring.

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
  write side notices, and are flushed. After the reset, and at power-up, the
  captures of up to 12 sample clocks after the later release of the core reset
  and the port's reset are dropped while the FIFO's reset handshake ends. They
  are not counted. Every port is down and comes up with the first capture that
  its FIFO delivers. The first port up starts at ``W = T`` with ``T = 0``.
  Both AXI interfaces can take a transfer in the first cycle after the reset
  ends. The code RAM keeps its contents.

Sample-domain reset of port ``p`` alone
  The port goes down as above. Its FIFO is flushed logically: the entries
  still in it when the core sees the reset were captured before the reset and
  are discarded, and the sample captured at the first edge after the release
  is the first one written. Drops that the discarded entries carry and that
  were not yet replaced by erased samples are not counted in ``DROP_COUNT``.
  Other ports, the time base (through failover if ``p`` was the reference),
  the tic, PPS and every register keep running. When the reset ends and
  samples arrive again, the port comes up re-aligned to the time base.

  The core discards one entry in each of the port's slots, so the flush needs
  the reset to be seen for 65 core cycles when the FIFO is full. A full FIFO
  needs sample edges faster than the ingest serves them, which the rule of
  Ports forbids. If the FIFO is full and the core sees the reset for fewer
  than 65 cycles, a restart mark from an earlier release can remain. The
  port then comes up with that older sample and restarts at the new restart
  mark, with a second port down and 65,535 added to ``DROP_COUNT``.

Core reset in array mode
  The array registers, shadows and live beams return to their reset values
  (array mode off, identity weights, fixed beams, gain exponent 0), the power
  average, the automatic-gain averages, the pending updates and the covariance
  sums are cleared, and ``ARRAY_ARM`` is clear.

Sample-domain reset of one element
  The combiner keeps its weights, gains, averages, pending updates and
  covariance sums, and an armed shadow stays armed. Rounds stop while the array
  is down, and when they resume the pending updates land by the round count
  of Adaptation.

Power-up
  At power-up each port's reset and the core reset must be asserted together
  for at least one edge of that port's sample clock, so that the FIFO's reset
  handshake between the two domains starts from a known state. After that
  first overlap, each reset may be asserted alone at any time.

Array mode
  In array mode a reset acts on the ports as above and on the array as
  Resets in array mode describes.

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
   * - ``TIC_NEXT`` written, or ``TIC_EN`` cleared, while ``T`` reaches the
       old ``TIC_NEXT``
     - The old tic fires or not; the order is free. After a write,
       ``TIC_NEXT`` holds the written value.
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
       end, also when the port comes up again before the pass ends.
   * - Drift check and another cause of a port down in one cycle
     - The port goes down once (``DOWN_COUNT`` plus one) and ``DRIFT`` is
       set.
   * - A command arriving in the cycle in which a stop of its channel is
       decided (overrun, port, configuration)
     - Accepted and then flushed with the queue, or rejected as ``STOPPED``;
       the order is free. Either way the command has no effect.
   * - Two engines reading one port's buffer
     - Cannot meet: each engine reads only in its own slot of four.
   * - ``GO`` while a search runs, or in the cycle a reacquisition request is
       taken
     - Refused with ``BUSY`` when the search was under way. A ``GO`` in the
       cycle in which a queued reacquisition request would be taken goes
       first, and the request waits.
   * - Host write to a code slot while the acquisition engine copies it
     - The order is free; rewrite a code only while no search uses it, then
       write ``FLUSH``.
   * - Acquisition hand-off START and a ring command in the same cycle
     - The hand-off goes first (see Command sources).
   * - ``EN`` cleared, or an element's reset seen, in the frame of a round
       decision
     - The round is taken or not; the order is free. Either way every port
       goes down after the last round taken has been written.
   * - Sample resets of every element that overlap by fewer than 3 core
       cycles
     - The synchronizers may or may not see every element in reset at once,
       so ``UNPAIRED`` may stay set; the order is free. Resets meant to pair
       the array must overlap by more.
   * - ``REF_PORT`` written while the array is down
     - The counting element changes at the next decision, and the count goes
       on with the new element's samples, to within one sample.
   * - The array comes up in the cycle of a tic
     - A tic is decided on ``T`` alone. A tic whose index is at or below the
       first round's index fires before that round enters the combiner.
   * - Shadow write or arm of a beam in the cycle of its commit
     - Written, or refused with SLVERR because the beam is still armed; the
       order is free. Arm from the tic interrupt to avoid it.
   * - Arm write in the cycle in which ``TIC_NEXT`` advances
     - Either value is the target; the order is free. Arm at least 64
       samples before ``TIC_NEXT``.
   * - Snapshot or covariance read while a snapshot or window is published
     - Read ``SNAP_SEQ`` or ``COV_SEQ`` before and after; equal values mean
       one snapshot or window.
   * - ``COV_WINDOW`` or ``PWR_SHIFT`` written while rounds flow
     - The round at which the change takes effect is not defined. Discard the
       first window after a ``COV_WINDOW`` write, and change ``PWR_SHIFT``
       while array mode is off.
   * - ``ARRAY_FLAGS`` bit set by the hardware and cleared by the host in one
       cycle
     - It stays set.
   * - Weight update and commit of one beam in the same round
     - The commit's weights are used from the commit round on. The beam's
       updates from the two rounds before it are discarded, and earlier
       ones have landed (see Commit and snapshot).

Errors
------

.. list-table::
   :header-rows: 1

   * - Error
     - Effect
   * - FIFO overflow
     - Erased samples in place of the lost ones, ``DROP_COUNT``,
       ``OVERFLOW``, ``IRQ_FIFO_OVERFLOW``
   * - Port down (reset, stopped clock, long drop run, drift)
     - Channels on the port stopped with ``PORT``, ``DISCONTINUITY``,
       ``IRQ_PORT_DOWN``, time-base failover, re-alignment on return, and
       ``DRIFT`` for a drift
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
   * - AXI error response, command ring ``WPTR`` at or past the ring size
     - Ring stopped, ``ERROR`` (and ``WPTR_ERROR``), ``IRQ_AXI_ERROR``
   * - False lock, loss of lock
     - Re-jump, or stop with ``LOCK`` and ``IRQ_REACQ`` (see Lock supervisor)
   * - Acquisition request invalid, a BOC code below two samples a sub-chip,
       too long for the capture, late, on a down port, or while busy
     - ``GO`` refused with SLVERR and counted in ``ACQ_REFUSED``, no record; a
       reacquisition request writes a record with the status and is counted
       in ``ACQ_REFUSED``
   * - Port down while the acquisition engine waits for its start index or
       captures
     - Search ended, record with status ``PORT``, ``IRQ_ACQ_DONE``
   * - Reacquisition queue full
     - Request dropped, counted in ``ACQ_REACQ_DROPS``
   * - Pairing error in array mode (tags differ in a round, or a drop run of
       65,535 while the array is up)
     - Counted, ``IRQ_ARRAY_DOWN``, every port down, the array back up
       through aligning
   * - Reset of one element's sample domain alone in array mode
     - Every port down, ``UNPAIRED`` and ``IRQ_ARRAY_DOWN``, the array down
       until every element has been in reset together, time-base failover
   * - FIFO overflow on an element in array mode
     - Erased samples with their tags, each round holding one erased in
       every beam, the element's ``DROP_COUNT``, ``OVERFLOW`` and
       ``IRQ_FIFO_OVERFLOW``
   * - Array enable while ``UNPAIRED``
     - Refused by the array registers
   * - Weight or update step clamped in adaptation
     - Clamped, the beam's ``WEIGHT_SAT`` and ``IRQ_ARRAY_LIMIT``
   * - Automatic gain asking for a step past its range
     - Gain held at the limit, the beam's ``GAIN_LIMIT`` and
       ``IRQ_ARRAY_LIMIT``
   * - Write to an armed beam shadow, or arm of an armed beam
     - SLVERR, ``ARRAY_REFUSED``, nothing changes
