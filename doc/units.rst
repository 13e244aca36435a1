Unit interfaces
===============

The top level ``grd_gnss`` is built from six units that meet at the
interfaces below. Types are those of ``rtl/grd_pkg.sv``. Everything runs on
``i_clk`` with the synchronous active-low ``i_rst_n``, except the sample side
of the front end. ``P`` is ``NUM_PORTS`` and ``E`` is ``NUM_ENGINES``.

.. code-block:: text

   smp ports -> grd_frontend --(sbuf read, slot)--> grd_engine[E] --dumps--> grd_dma -> AXI4
                     |  W[p], port up/down, tic            ^   |
                     v                                     |   v pass done
                  grd_chan  --------- pass start ----------+
                     ^   reg bus                     grd_code_ram <- host window
                  grd_host (AXI4-Lite, registers, interrupts)

Front end (``grd_frontend``)
----------------------------

Contains ``grd_ingest``, ``grd_sbuf`` and ``grd_timebase``. The ingest is
made of one ``grd_ingest_port`` per port (write side, FIFO, head state,
counters, DC estimate and histogram), the array head ``grd_array_pair``, the
shared DC-removal and blanking stages, the combiner ``grd_array`` and the
notch and requantization tail ``grd_ingest_tail``.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_smp_clk``, ``i_smp_rst_n``, ``i_smp_i``, ``i_smp_q``,
       ``i_time_mark``
     - as the top
     - Sample ports
   * - ``i_port_cfg``
     - ``port_cfg_t [P]``
     - Ingest settings from the registers
   * - ``i_tb_cfg``
     - ``tb_cfg_t``
     - Time-base settings; ``tic_next_wr`` and ``pps_next_wr`` are one-cycle
       load strobes for ``tic_next`` and ``pps_next``
   * - ``o_port_status``
     - ``port_status_t [P]``
     - Levels and counters; ``overflow`` is the live drop indication
   * - ``o_hist``
     - ``[P][16][32]``
     - Published histogram banks
   * - ``o_tb_status``
     - ``tb_status_t``
     - Time base, tic and mark state
   * - ``o_pps``
     - 1
     - PPS output
   * - ``o_wr_index``
     - ``[P][64]``
     - ``W[p]``
   * - ``o_port_up``, ``o_port_down``
     - ``[P]``
     - Port state, and a one-cycle pulse when a port goes down (also for a
       drift, flagged in ``o_port_status``)
   * - ``o_tic``, ``o_tic_index``
     - 1, 64
     - One-cycle tic pulse and the tic's index
   * - ``o_evt_overflow``, ``o_evt_mark``
     - ``[P]``, 1
     - One-cycle event pulses for the interrupt causes
   * - ``o_slot``
     - 2
     - Read slot; engine ``e`` reads only when ``o_slot == e``
   * - ``i_sbuf_req``, ``o_sbuf_rsp``
     - ``sbuf_rd_req_t [E]``, ``sbuf_rd_rsp_t [E]``
     - Buffer read. A request in the engine's slot returns its word
       ``SBUF_RD_LAT`` (2) cycles later. ``stale`` is set when
       ``W[port] >= 256 (block + 4)`` in the request cycle. Sample ``k`` of the
       word is at bits ``[9k + 8 : 9k]``.
   * - ``i_arr_reg_req``, ``o_arr_reg_rsp``
     - ``reg_req_t``, ``reg_rsp_t``
     - The 0x4000 window, passed to ``grd_array``
   * - ``o_arr_commit``, ``o_arr_commit_index``
     - ``[P]``, ``[P][64]``
     - Beam commits from ``grd_array``, for the dump flag
   * - ``o_irq_array_down``, ``o_irq_array_limit``
     - 1, 1
     - One-cycle causes for ``IRQ_ARRAY_DOWN`` and ``IRQ_ARRAY_LIMIT``

Array head. In array mode ``grd_array_pair`` replaces the ports' own head
slots. In the cycle of slot 2 it registers every element's next sample (tag,
whether it is an erased sample for a drop, whether one is there at all), and
in the cycle of slot 3 it decides: a round, discards while aligning, a drain,
or nothing. The decision drives every port's pop, insertion and state update
in that cycle, and the round's samples enter stage 1 in slots 0 to ``P - 1``
of the next frame with the round's index. The ports' down pulses of the array
are made only in a slot-3 cycle and pass a delay line of ``ARRAY_LAT + 12``
(24) cycles, so that they reach the buffer after the last beam of the round
before them (written ``ARRAY_LAT + 14`` cycles after its decision) and before
the first beam of the next up period (``ARRAY_LAT + 15`` cycles after a
decision at least a frame later). The array count goes to ``grd_timebase``
with a valid bit while the array is down or its first round is not yet
written, and the buffer writes a beam at the index it carries.

Array combiner (``grd_array``)
------------------------------

``grd_array`` sits inside ``grd_ingest`` between pulse blanking and notch 0
and is used only in array mode. Types are those of
``rtl/frontend/grd_array_pkg.sv``. It contains the beam former
(``grd_array_beam``), the weights and their delayed LMS update
(``grd_array_lms``), the beam gains (``grd_array_gain``), the covariance
(``grd_array_cov``) and the registers of the 0x4000 window
(``grd_array_regs``).

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_smp``, ``o_smp``
     - ``arr_smp_t``
     - Element ``k`` of a round in slot ``k`` in, beam ``j`` in slot ``j``
       out exactly ``ARRAY_LAT`` (12) cycles later, with the same index and
       the flags of slot ``j``
   * - ``i_array_up``, ``i_link``
     - 1, ``arr_link_t``
     - Array state and one-cycle events from the ingest's head
   * - ``i_tic_next``
     - 64
     - ``TIC_NEXT`` of the time base, for the arm target and the snapshot
   * - ``i_reg_req``, ``o_reg_rsp``, ``o_ctrl``
     - ``reg_req_t``, ``reg_rsp_t``, ``arr_ctrl_t``
     - Register window (word address) answered one cycle later, and
       ``ARRAY_CTRL.EN`` for the ingest
   * - ``o_commit``, ``o_commit_index``
     - ``[P]``, ``[P][64]``
     - One-cycle pulse when beam ``j`` commits, and the commit round's index
       (held until the next commit)
   * - ``o_irq_down``, ``o_irq_limit``
     - 1, 1
     - One-cycle causes for ``IRQ_ARRAY_DOWN`` and ``IRQ_ARRAY_LIMIT``

Schedule. A round is taken in the cycle ``b`` in which its last element
reaches the input register. Beam ``j`` is issued at ``b + 1 + j``. Its weights,
and the history operands of its update, are picked at ``b + j`` from the
weights' next values, so the products start from registers. Each product is
formed as two partial products, against the weight's signed upper byte and
unsigned lower byte. The partial products, the terms (which add the halves
back), two adder levels, the gain shift and the rounding take one stage each,
and a delay line brings the beam to the fixed latency. In the same issue
slot the update of round ``m - 2`` (for round ``m`` taken at ``b``) runs for
beam ``j`` from a history of four rounds (reduced samples, power exponent,
reduced beams and output powers): products, sums, the normalizing shift and the
weight add, one stage each, written at ``b + 4 + j``. The automatic gain step
runs in two stages beside it. Both land before the beam's next issue, which
comes no earlier than ``b + 5 + j`` because rounds are at least four cycles
apart. A commit is decided in cycle ``b`` from a target compare registered in
the cycle before, and loads beam ``j``'s weights and settings at the end of
``b + j``, after the beam's update from round ``m - 3`` has been written. The
power estimate runs in six stages after ``b``, one for each shift, add and
compare, and the covariance in three.

Engine (``grd_engine``)
-----------------------

One engine runs one pass at a time and can hold the next pass while it
streams. Its parameters are ``ENGINE`` (its number, which selects its read
slot) and ``NUM_ENGINES``. The held pass is prepared by ``grd_pass_setup``,
which contains ``grd_pass_setup_rate`` (rates, subcarrier hand-over and rate
multiples), ``grd_pass_setup_phase`` (NCO state at the first sample) and
``grd_pass_setup_epoch`` (closing epoch, commit vector and overlay picks).

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_slot``
     - 2
     - Read slot from the front end
   * - ``i_pass_valid``, ``o_pass_ready``, ``i_pass``
     - ``pass_in_t``
     - Next pass; taken when valid and ready are both high. A pass with
       ``unwritten`` set (a START below its port's come-up index) counts as
       stale from its start.
   * - ``o_done_valid``, ``o_done``
     - ``pass_out_t``
     - One-cycle pulse at the end of each pass with the context to write back;
       always accepted
   * - ``o_sbuf_req``, ``i_sbuf_rsp``
     - 
     - Buffer read port
   * - ``o_code_req``, ``i_code_gnt``, ``i_code_rsp``
     - ``code_rd_req_t``, 1, ``code_rd_rsp_t``
     - Code RAM read; a request is held until granted, and its 256-bit word
       arrives ``CODE_RD_LAT`` (2) cycles after the grant
   * - ``o_dump_valid``, ``i_dump_ready``, ``o_dump``
     - ``dump_t``
     - Output of the engine's dump FIFO
   * - ``i_beam_commit``, ``i_beam_commit_index``
     - ``[4]``, ``[4][64]``
     - One-cycle pulse of a beam commit on each port and the commit round's
       index, for the ``BEAM_COMMIT`` dump flag (zero outside array mode)
   * - ``o_stall_count``
     - 32
     - Cycles stalled on a full dump FIFO

Pass contents. The pass processes samples ``256 block + start_ofs`` to
``256 block + 255``. ``ctx`` and ``cfg`` are the channel's state and active
configuration. With ``cmd_valid``, ``cmd`` is the one command whose target
lies in the block. For START, ``cfg`` is already the new configuration,
``ctx`` is zero except ``cfg_ver``, which carries the channel's current version
for the engine to increment, ``start_ofs`` is the target's offset, and no loop
update is carried. ``cfg.port`` and ``cfg_new.port`` always hold the port the
pass reads. With
``commit_valid``, ``cfg_new`` is the frozen shadow and ``commit_tic`` its tic
index. With ``upd_valid``, ``upd`` is the loop update to apply at the pass
start. The engine reports in ``pass_out_t`` the new context, whether it
dumped, applied the commit or the command, and a stop reason
(``STOP_OVERRUN`` or ``STOP_CONFIG``). A pass with an overrun gives no dump,
so the engine holds its dump until the pass's last read has been checked.
With ``snap_valid``, the pass is the channel's pass over the block of an open
tic, and ``snap_vec`` is the tic's vector (``K[7:2]``). The engine then
returns ``snap_valid`` and ``snap_slot`` as given, ``snap_taken`` when the
channel ran at the vector's first sample, ``snap_late`` when the pass started
after it, and in ``snap`` the state at that sample as the Measurements section
of the specification defines it.

Code RAM (``grd_code_ram``)
---------------------------

Sixteen 256 x 256 one-port macros, 4,096 words of 256 chips. Word
``64 s + w`` holds chips ``256 w`` to ``256 w + 255`` of slot ``s``. Clients
are the engines and the acquisition engine (``i_req [E+1]``, ``o_gnt``,
``o_rsp``), served round robin, and the host window (``i_host_req`` of
``code_host_req_t``, ``o_host_rsp`` of ``reg_rsp_t``), which is served at
least once every eight cycles. A host write is a read-modify-write of the
256-bit word. After a reset, client 0 counts as the last client granted, so
when several clients ask in the first cycle after reset, client 1 is served
first.

Channel control (``grd_chan``)
------------------------------

Contains the scheduler, context store, configuration store and the
vector-tracking command port.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_reg_req``, ``o_reg_rsp``
     - ``reg_req_t``, ``reg_rsp_t``
     - Register window 0x0500 to 0x06FF and 0x1000 to 0x3FFF. ``addr`` is
       the byte address bits [13:2]. A one-cycle request gets exactly one
       response within 8 cycles; ``error`` answers SLVERR.
   * - ``i_wr_index``, ``i_port_up``, ``i_port_down``
     - 
     - From the front end
   * - ``i_tic``, ``i_tic_index``, ``i_time``
     - 
     - From the front end; ``i_time`` is the time base ``T``
   * - ``o_pass_valid``, ``i_pass_ready``, ``o_pass``
     - ``[E]``
     - Pass start to each engine
   * - ``i_done_valid``, ``i_done``
     - ``[E]``
     - Pass end from each engine
   * - ``i_upd_valid``, ``i_upd``
     - ``loop_upd_t``
     - Loop updates, one per dump
   * - ``i_ext_cmd_valid``, ``o_ext_cmd_ready``, ``i_ext_cmd``,
       ``o_ext_cmd_rsp``
     - ``cmd_t``, ``cmd_rsp_t``
     - Commands from the command ring and the acquisition hand-off; the
       verdict follows acceptance
   * - ``i_meas_open``, ``i_meas_open_slot``, ``i_meas_open_index``
     - 1, 1, 64
     - A measured tic opened in a slot, with its index ``K``
   * - ``o_member_valid``, ``o_member_count``
     - ``[2]``
     - Count of a slot's possible members, once per tic, a few cycles after
       they are gathered
   * - ``o_token_valid``, ``o_token``, ``i_token_room``
     - ``[E]``, ``meas_token_t``
     - Tokens of each engine's channels; a pass token is always sent, a note
       only with room
   * - ``o_start``
     - ``[NUM_CHANNELS]``
     - A channel's START pass was decided
   * - ``o_evt_overrun``, ``o_evt_cfg_error``, ``o_evt_cmd_reject``,
       ``o_evt_frozen_write``
     - 1
     - One-cycle event pulses

Each scheduler keeps, in ``grd_sched_tokens``, one bit per open tic and
channel for the token the channel still owes. ``grd_chan`` tells the
schedulers when to gather a tic's possible members. That is three cycles
after every port that is up has passed the tic's index ``K`` and the time base
has too, or, while no port is up, without waiting for the time base, which
holds then. The bits are set at that point for the channels that run, have a
START pass in flight or a START queued for the tic's block or an earlier one
on a port that is up. A pass over the tic's block of a channel that owes a
token carries ``snap_valid`` and turns its pass end into the token. A stop of
a member before that pass turns into a note when the time base had passed
``K`` by the time the stop was taken, and into a withdrawal otherwise. The
loss of the queued START that made it a member is a withdrawal. A channel
that stops after the time base passed ``K`` but before the gathering sends
its note at once. Until the gathering, passes over the tic's block and later
ones are held back.

Measurements (``grd_meas_merge``, ``grd_meas``)
-----------------------------------------------

``grd_meas_merge`` gives every engine a four-entry token queue, takes one
token a cycle in round robin and adds the loop fields of snapshots from
``grd_meas_loop``. That table is written from the dump records as the dump
ring's writer takes them, and cleared by ``o_start``. ``grd_meas`` opens a
slot for each measured tic, turns tokens into member records, closes the
oldest slot when all its members have delivered and offers the records to
``grd_dma``'s measurement input (``i_meas_valid``, ``o_meas_ready``,
``i_meas``, ``i_meas_drop``). Its record buffer (parameter ``NUM_CHANNELS``)
holds ``2 x (NUM_CHANNELS + 1)`` records: the member records of both slots in
``grd_fifo``, and one closing record per slot, which is built from the slot's
own fields. The oldest slot closes in the cycle after its last token or its
member count arrives, even while tokens of the other slot arrive. It notes how many member records are queued at
that point, and its closing record goes out as soon as those have gone, ahead
of every member record queued later. A slot is free again once the writer has
taken its closing record.

Loop engine (``grd_loop``)
--------------------------

Parameters ``NUM_ENGINES`` and ``NUM_CHANNELS``.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_dump_valid``, ``o_dump_ready``, ``i_dump``
     - ``[E]``, ``[E]``, ``dump_t [E]``
     - Outputs of the engines' dump FIFOs, taken round robin, at most one
       every 16 cycles
   * - ``o_upd_valid``, ``o_upd``
     - 1, ``loop_upd_t``
     - One update per dump, a one-cycle pulse, always accepted
   * - ``o_rec_valid``, ``i_rec_ready``, ``o_rec``
     - 1, 1, ``dump_rec_t``
     - Completed dump record to the dump ring's writer
   * - ``o_rec_drop``
     - 1
     - A record dropped at the full record FIFO, counted in ring 0's
       ``RING_DROPS``
   * - ``o_reacq_valid``, ``o_reacq_ch``, ``o_reacq``
     - 1, ``CH_W``, ``acq_reacq_t``
     - Reacquisition request, in the cycle of the stopping update
   * - ``i_reg_req``, ``o_reg_rsp``
     - ``reg_req_t``, ``reg_rsp_t``
     - Loop profile window 0x0800 to 0x09FF and the ``LOCK_STATUS`` and
       ``LOCK_SYNC`` windows 0x0C00 to 0x0FFF, as for ``grd_chan``

Inside the loop engine, ``grd_loop_admit`` takes the dumps in round robin and
carries each one's stage and slot through the schedule, and ``grd_loop`` keeps
the slots and feeds the CORDIC, the discriminators and the filters from them.
``grd_loop_context`` holds the loop state RAM and loads the state and the
profile of a dump just before the late stages start, and ``grd_loop_update``
forms the update, the state write-back, the lock status and the record when
the dump is done.

The lock supervisor (``grd_loop_lock``) starts at the context window with the
other late stages and makes its decisions in the cycle in which the carrier
filter's frequency lock is out. Bit and symbol synchronization sit in
``grd_loop_sync``. It needs ``B = (OVL_LEN - (OVL_OFFSET mod OVL_LEN)) mod
OVL_LEN``, which we get from a serial remainder of one bit a cycle (14 cycles)
right after the context window, because a divide does not fit the clock and
the next dump takes the same registers 16 cycles later. Everything that does
not depend on the phase lock is held for the decision cycle, where only a few
gates remain. The dump carries ``OVL_EN``, ``OVL_LEN`` and ``OVL_OFFSET`` of
its configuration for this. The update's overlay slip is applied by
``grd_pass_setup`` in its first step, as a compare and a select on the stored
index, before the code window and the overlay picks read it.

Acquisition engine (``grd_acq``)
--------------------------------

Parameters ``NUM_PORTS`` and ``FFT_POINTS``.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_reg_req``, ``o_reg_rsp``
     - ``reg_req_t``, ``reg_rsp_t``
     - Acquisition window 0x0A00 to 0x0AFF
   * - ``i_smp_valid``, ``i_smp_port``, ``i_smp``, ``i_smp_index``
     - 1, ``PORT_W``, ``smp_t``, 64
     - Every sample the front end writes into the sample buffer, with its
       port and index
   * - ``i_wr_index``, ``i_port_up``, ``i_port_down``
     - 
     - From the front end
   * - ``o_code_req``, ``i_code_gnt``, ``i_code_rsp``
     - 
     - The code RAM's acquisition client
   * - ``i_reacq_valid``, ``i_reacq``
     - 1, ``acq_reacq_t``
     - Reacquisition requests from the loop engine
   * - ``o_handoff_valid``, ``i_handoff_ready``, ``o_handoff_cmd``,
       ``i_handoff_rsp``
     - ``cmd_t``, ``cmd_rsp_t``
     - START commands of the hand-off, to the command sources
   * - ``o_rec_valid``, ``i_rec_ready``, ``o_rec``
     - 1, 1, 4 beats
     - Result records to the acquisition ring's writer
   * - ``o_evt_done``, ``o_evt_reacq``
     - 1
     - Interrupt events

Host (``grd_host``) and DMA (``grd_dma``)
-----------------------------------------

``grd_host`` is the AXI4-Lite slave, the register file for everything not
behind ``grd_chan``, the loop engine, the acquisition engine or the code RAM,
the sticky status bits and the interrupt output. ``grd_dma`` takes the
completed dump records from the loop engine and the acquisition records,
writes them to their rings and counts the records dropped before it
(``i_dump_drop``, ``i_meas_drop``). Its command ring reader,
``grd_cmd_reader``, owns the AXI4 master's read channels and passes each
command it has fetched to ``grd_cmd_src``. That arbiter sits in front of
``grd_chan``'s external command port, gives the acquisition hand-off priority
over the ring, and routes each verdict back to its source.

The register file ``grd_regs`` decodes every address window in one place. The
groups held in the host are modules of their own: ``grd_regs_global`` (global,
interrupt and time base pages), ``grd_regs_port`` (port and histogram pages)
and ``grd_regs_ring`` (the four rings and the command ring's WPTR check). The
windows of other units (channel status, configuration, commands and commit,
loop engine, acquisition and the code RAM data word) go through
``grd_regs_forward``, which registers the access on the unit's ``reg_req_t``
port and waits for its ``reg_rsp_t`` answer. A new group takes a window in
that decode, and then either a module whose read data joins the read
multiplexer of ``grd_regs`` or, when another unit holds its registers, a bit
of the forwarded windows with a request and an answer port of its own.
