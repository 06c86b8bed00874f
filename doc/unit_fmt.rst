kh_fmt packet formatter
=======================

``kh_fmt`` sits between the launchers and ``kh_net``. On the TX side it takes
packet descriptors and payload beats from ``kh_pkt`` and ``kh_tx``, and answer
requests from ``kh_rx`` and ``kh_mbx``, builds each head flit, runs the CRC
over head and payload and stages whole packets until their head can leave. On
the RX side it runs one pipeline for VC0 and two for VC1 (data packets and
answers), each of which parses each head as it arrives,
forwards good packets flit by flit into the consumer's own buffer, and gives
each forwarded packet a verdict once its CRC has been checked.

The unit is split into ``kh_fmt_tx`` (descriptor pick and head build),
``kh_fmt_tx_ring`` (staging of one stream), ``kh_fmt_tx_ans`` (ACK and NACK),
``kh_fmt_rx`` (consumer ports, counters, log) and ``kh_fmt_rx_vc`` (one
pipeline).

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``NUM_VI``
     - 256
     - RX check ``dst_vi < NUM_VI``
   * - ``NUM_PATH``
     - 16
     - assertion on the path returned by ``kh_net``

``kh_fmt_tx`` also has ``VC0_FLITS`` (40), ``VC1_FLITS`` (40) and
``ANS_DEPTH`` (4), which are left at their defaults by ``kh_fmt``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Notes
   * - standard
     - ``i_clk``, ``i_rst_n``, ``i_cfg``, ``i_time``, ``o_ctr``,
       ``o_log_valid``, ``i_log_ready``, ``o_log``, ``o_log_lost``
     - ``i_cfg`` gives ``node_id`` and ``incarnation``
   * - packetizer
     - ``i_pkt_desc_*``, ``o_pkt_desc_ready``, ``i_pkt_data_*``,
       ``o_pkt_data_ready``
     - WRITE and MBX only
   * - RDMA engine
     - ``i_tx_desc_*``, ``o_tx_desc_ready``, ``i_tx_data_*``,
       ``o_tx_data_ready``
     - WRITE, READ_REQ, READ_RESP, READ_ERR
   * - RDMA room
     - ``o_tx_room[2]``, ``i_tx_claim_valid``, ``i_tx_claim_vc``,
       ``i_tx_claim_flits``
     - a claim needs ``o_tx_room`` of its VC in the same cycle
   * - answers to send
     - ``i_ans_rx_*``, ``o_ans_rx_ready``, ``i_ans_mbx_*``,
       ``o_ans_mbx_ready``
     - ``kh_answer_t``
   * - launch
     - ``o_launch_valid``, ``o_launch``
     - no ready, one per accepted tracked descriptor
   * - path
     - ``o_path_req``, ``o_path_avoid_valid``, ``o_path_avoid``,
       ``i_path_id``
     - ``i_path_id`` is combinational in the cycle of ``o_path_req``
   * - TX streams
     - ``o_ans_*``, ``o_vc0_*``, ``o_vc1_*`` (valid, ready, flit, side)
     - side is valid with the head flit
   * - RX input
     - ``i_rx_valid[2]``, ``o_rx_ready[2]``, ``i_rx_flit[2]``,
       ``i_rx_arrival[2]``, ``i_rx_answer_valid``, ``o_rx_answer_ready``,
       ``i_rx_answer_flit``
     - VC0, VC1 data packets, VC1 answers
   * - consumers
     - ``o_rx0_*``, ``o_rx1_*``, ``o_mbx_*`` (valid, ready, flit, arrival,
       verdict_valid, verdict_ok)
     - rx0: WRITE, READ_REQ; rx1: READ_RESP, READ_ERR; mbx: MBX
   * - answers received
     - ``o_rel_ans_valid``, ``o_rel_ans``
     - to ``kh_rel``, no ready

The answer output to ``kh_rel`` is named ``o_rel_ans_*`` because ``o_ans_*``
is already the ACK/NACK stream to ``kh_net``.

TX path
-------

One descriptor is accepted per cycle, because ``kh_net`` answers one path
request and ``kh_rel`` takes one launch event per cycle. ``kh_pkt`` and
``kh_tx`` are picked round-robin among the sources whose target stream can
start a packet (see Staging room below). The path request, the head build and the launch event all
happen in the accept cycle. The path ID goes into the head and through the
CRC engine in that cycle, and it depends on the descriptor only through
``o_path_avoid``, which ``kh_net`` uses last to pick between two paths it
has already found. The head goes straight into the stream's CRC
engine and into its staging FIFO, and the payload beats follow on the
source's data channel, one per cycle. A descriptor is taken only while its
source has no beats outstanding and its stream is not assembling another
packet, so each CRC engine sees one packet at a time. The beat count comes
from ``payload_flits`` (``va`` 0 for MBX), and the source's ``last`` flag is
checked against it by an assertion.

The side of every data packet carries ``req_time`` for the copy age bound in
``kh_net``. A first copy gets the low 25 bits of ``TIME`` in its accept
cycle, which is also the time stamp of its launch event, and a resend keeps
the ``req_time`` of its descriptor, the cycle its launcher took the request.

Each data stream (VC0, VC1) has its own staging FIFO (``kh_fifo_ram`` of
``kh_flit_t``), CRC engine and packet-info FIFO. Heads are stored with a zero
CRC field. When the CRC engine finishes a packet, its CRC and side info are
queued, and the head is released with bytes 60..63 replaced by the CRC. The
info FIFO is bypassed when empty, so a head can leave in the cycle its CRC is
known.

- VC0 holds 40 flits: two 17-flit packets, plus the lead of a claim from
  ``kh_tx`` over the arrival of its head and beats (see below). This is what
  lets back-to-back 1 KiB packets leave with no bubble.
- VC1 has its own 40 flits, so VC0 traffic can never block READ_RESP or
  READ_ERR, and served reads stream back to back like writes.
- Answers have their own path. An answer is stored compact and rebuilt into
  its head at the output.

Staging room
~~~~~~~~~~~~

``kh_tx`` sends the packets of both VCs through one descriptor stream and
one payload stream, so a packet that waited in that stream for room would
hold every packet behind it, whatever their VC. We therefore reserve room
for a whole packet before it enters a stream:

- Each data stream counts the flits reserved in it, staged or still to come,
  and the packets reserved whose head has not left. A flit leaving gives one
  flit back, a head leaving gives its packet back.
- The registered room flag of a stream is set while at most
  ``DEPTH - 17`` flits and fewer than four packets are reserved, so one more
  packet of any size fits.
- ``kh_pkt`` reserves its flits in VC0 in the cycle its descriptor is taken.
- ``kh_tx`` claims the flits of a packet in its VC (``i_tx_claim_*``) in the
  cycle it launches it, at least one cycle before its head reaches
  ``kh_fmt``. ``o_tx_room`` is the room flag.
- VC0 shows ``kh_tx`` no room while a ``kh_pkt`` descriptor waits, so two
  reservations never meet in one cycle. The first cycle with VC0 room after
  a ``kh_pkt`` reservation is the turn of ``kh_tx`` instead, and ``kh_pkt``
  waits in it. Neither source can then take every VC0 room while the other
  waits.
- A ``kh_tx`` descriptor is then taken as soon as its stream is not
  assembling another packet, and its beats are always accepted. The
  descriptor and payload streams from ``kh_tx`` therefore always drain, and
  a packet waits behind a packet of the other VC only for its transfer at one
  flit per cycle.

The claim carries the packet's flit count (1 plus ``payload_flits`` for
WRITE and READ_RESP, 1 otherwise). Assertions in ``kh_fmt_tx_ring`` check
that no flit is written beyond the reserved count and that no reservation is
made without room.

Latency and throughput, as measured by the unit test under ``make test``:

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - descriptor accepted at t, one or two payload beats from t+1
     - head valid on ``o_vc0`` at t+4 or earlier
   * - back-to-back 17-flit WRITEs from ``kh_tx``
     - no idle cycle on ``o_vc0`` over 12 packets
   * - back-to-back 2-flit WRITEs from ``kh_pkt``
     - no idle cycle on ``o_vc0`` over 40 packets

A READ_ERR head carries the status code of its descriptor (``err_code``) in
its ``nack`` byte.

RX path
-------

Each input has its own pipeline and CRC engine, so VC1 never waits on VC0.
``kh_net`` keeps VC1 answers in a queue of their own, and they go through a
third pipeline (``FORWARD`` 0), which checks them like any packet but
forwards nothing, so it takes a flit in every cycle except the one that
closes a broken packet. An answer therefore never waits for ``kh_rx`` to take
a READ_RESP or READ_ERR. An accepted flit is placed in a one-flit output register and offered to its
consumer in the next cycle. Good heads are forwarded by opcode. Heads that
fail a check, and ACK/NACK packets, are not forwarded. The checks are made
on the head as it arrives:

- opcode: WRITE, MBX and READ_REQ on VC0, READ_RESP, READ_ERR, ACK and NACK
  on VC1,
- length: WRITE and READ_RESP 1..1024 with ``va[5:0] + len <= 1024``, MBX
  1..64, READ_REQ 1..65536, the rest 0,
- node: ``dst_node == NODE_ID``,
- VI: ``dst_vi < NUM_VI``.

The flit count (``1 + payload_flits(va, len)``, MBX with ``va`` 0) is
checked when the packet ends. A dropped packet is counted once, at the first
failed check in this order: framing, CRC, opcode, length (range or count),
node, VI. ``RX_PACKETS`` counts every packet that passes them all. Every
dropped packet also sends a ``LOG_RX_DROP`` record with the packet's VI,
source node and tag, and the counter index as its code.

Framing
~~~~~~~

- A flit without head outside a packet starts a stray run, counted once as
  ``RX_BAD_FRAMING``. Flits are then dropped silently up to and including
  the next tail, or until the next head.
- A head inside a packet ends the broken packet, which is counted as
  ``RX_BAD_FRAMING``. The new head is held on the input for one cycle. In
  that cycle the CRC engine gets a dummy end beat and, if the broken packet
  was being forwarded, the consumer gets a zero flit with ``tail`` set and
  then verdict 0. The new head is taken in the next cycle.
- An 18th flit ends the packet as ``RX_BAD_FRAMING``, and the rest of it is
  dropped as above without a second count.
- A forwarded packet is cut at the flit count its head announces. If that
  flit has no tail, it is forwarded with ``tail`` set and gets verdict 0, and
  the rest of the packet is dropped, so a consumer never receives more flits
  than it reserved for.

Every packet a consumer receives therefore starts with a head and ends with
exactly one tail, followed by one verdict.

Verdicts and answers
~~~~~~~~~~~~~~~~~~~~

The CRC result comes two cycles after the last flit was taken from
``kh_net``. The verdict is given in that cycle, one cycle after the tail
reached the consumer. A one-flit packet (READ_REQ, READ_ERR) can wait in the
output register while its consumer's ready is low. Its verdict then waits
until the flit has been taken and is given in the following cycle. Verdicts
are in packet order per consumer.

A good ACK or NACK is sent to ``kh_rel`` as ``kh_answer_rx_t`` in the cycle
of its CRC result, with ``path`` and ``src_node`` from the head. Nothing on
VC1 waits for it, and it waits for no VC1 data packet.

Consumer rule
~~~~~~~~~~~~~

A consumer lowers ready only before a head flit, when it has no room for a
whole packet. Once it has taken a head, it keeps ready high until it has
taken the tail. The RX pipeline asserts this (``a_consumer_keeps_ready``),
and the testbench consumer model follows it.

Counters and log
~~~~~~~~~~~~~~~~

The three pipelines can end a packet in the same cycle. A second or third
event on the same counter is held in a backlog per counter and pulsed in a
later cycle, one per cycle. The backlog grows only in a cycle where more
than one pipeline ends a packet on that counter, and every such packet takes
at least one flit. The link delivers one flit per cycle, so the backlog can
outgrow what has been drained only by the flits already inside the NIC when
it started to grow. These are at most 64 per VC in the ingress buffers (the
link partner's credit limit) plus one open packet per pipeline, whose end is
counted without a flit of its own when a new head breaks it. The bound is
therefore ``2 * 64 + 3`` = 131 events, and the backlog is 8 bits wide.
``a_backlog_bound`` checks the bound, so no count is ever lost. A counter
can thus lag its events by up to 131 cycles. The log FIFO holds four
records. When it is full, or when more than one pipeline drops a packet in
the same cycle, a record is dropped and ``o_log_lost`` pulses once for that
cycle.

Reset
-----

Every valid and ready output is gated with ``i_rst_n``, and every control
register is reset. Descriptors, answers and RX flits are taken in the first
cycle after reset.

Verification
------------

``dv/tests/unit/fmt`` runs nine cocotb tests on the small build
(``NUM_VI`` 32, ``NUM_PATH`` 4) through ``tb_fmt.sv``, which flattens the RX
arrays and models the path choice of ``kh_net`` (round-robin, skipping the
avoided path). VC1 flits are split between the data and answer inputs by the
opcode of their head, as ``kh_net`` does, and each input has its own model. Its ``kh_tx`` source claims room for each packet when
``o_tx_room`` shows it, in packet order, and presents the descriptor from the
next cycle on. Packing, payload placement and the CRC in ``fmt_model.py``
are written from the interface specification, with ``zlib.crc32`` for the
CRC.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``tx_random``
     - 300 random packets from both sources (1 to 1,024 bytes, every
       alignment, a quarter retransmitted) and 150 answers, with random
       source stalls and backpressure on the three streams. Every flit, every
       side record, every launch event and every path request.
   * - ``tx_line_rate``
     - no bubble for back-to-back 17-flit and 2-flit packets, head latency
       of 4 cycles or less for one- and two-beat packets
   * - ``rx_random``
     - 440 good and bad packets across both VCs (CRC, opcode, length, count,
       node, VI, stray flits, cut packets, over-long packets) with consumer
       backpressure. Every forwarded flit, its one-cycle forwarding latency,
       every verdict and its timing, counter totals, answers and log records.
   * - ``rx_full_rate``
     - both VCs at full rate with consumers always ready
   * - ``reset_mid_traffic``
     - reset during TX and RX traffic, every valid and ready low in reset,
       a transfer on every input in the first cycle after reset, then an
       exact clean run
   * - ``tx_vc0_past_full_vc1``
     - VC1 output held. Two 17-flit READ_RESPs take the VC1 room, the next
       two get no claim, and a WRITE offered behind them claims VC0 room and
       leaves whole on VC0 within 60 cycles while VC1 stays full. Every
       packet is exact once VC1 is released.
   * - ``tx_vc0_sources_share``
     - an MBX from ``kh_pkt`` offered into a line-rate stream of 1 KiB
       WRITEs from ``kh_tx`` is taken within 38 cycles (20 in ``make test``),
       and a ``kh_tx`` WRITE is taken after at most two of 40 back-to-back
       ``kh_pkt`` packets.
   * - ``rx_answers_past_stalled_rx1``
     - ``kh_rx`` takes no VC1 packet while three 17-flit READ_RESPs and 24
       answers (one in five with a bad CRC) are offered. Every good answer
       reaches ``kh_rel`` within 32 cycles while no READ_RESP flit is taken,
       then the READ_RESPs drain and the run is exact.
   * - ``rx_both_vcs_bad_crc_burst``
     - 16 one-flit packets with a bad CRC on each VC back to back, so both
       VCs end a packet on ``RX_CRC_ERR`` in each of 16 cycles. The counter
       totals 32.

The large build (``NUM_VI`` 256, ``NUM_PATH`` 16) passes lint. The unit tests
do not run on it, to keep the unit run under 90 seconds.
