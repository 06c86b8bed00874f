kh_rx receive engine
====================

Design
------

``kh_rx`` takes WRITE and READ_REQ packets from ``kh_fmt`` on VC0, holds
each whole packet until its CRC verdict, decides it, writes the payload of an
accepted WRITE to host memory through the bulk write client of ``kh_axi_m``,
and answers once every burst of the packet has its B response. VC1 packets
(READ_RESP, READ_ERR) are taken and dropped without a count until the read
path is built.

The unit has three parts:

- ``kh_rx`` holds the intake, the per-slot head fields, the verdict and
  decision order, the answer FIFO, the counters and the log FIFO.
- ``kh_rx_ctx`` keeps the receive copy of ``ENABLE``, ``PDID`` and ``ASID``
  per VI in flops, written by snooping ``RB_CONTEXT`` writes byte by byte.
- ``kh_rx_wr`` holds the packet buffer RAM, the burst split, the AW and W
  queues and the table of packets waiting for B responses.

Packet buffer
-------------

The buffer is one ``kh_ram_1r1w`` of 64 beats, four slots of 16 payload
flits. A head is taken only when a slot is free, and ``o_rx0_ready`` then
stays high to the packet's tail. Head fields go to flops beside the slot, with
the VI's PDID and ASID as they stand at the head. A context write to that VI
while the packet waits updates the slot's copy, so the decision sees the
context of its own cycle. A slot is freed when its last beat has been read
for W, or at the decision when nothing is written.

Decision
--------

Packets are decided in arrival order, at most one per cycle, once their
verdict is in.

.. list-table::
   :header-rows: 1

   * - Case, first that applies
     - Result
     - Counter
   * - bad verdict, or an opcode other than WRITE and READ_REQ
     - dropped
     -
   * - WRITE decided ``RX_HOLD`` or more cycles after its head arrived
     - dropped, ``RX_DROP`` log record
     - ``RX_HOLD_DROP``
   * - VI disabled, torn down this cycle, or PDID differs
     - NACK PROT, ``NACK_SENT`` log record
     - ``NACK_PROT_TX``
   * - READ_REQ
     - NACK BUSY (the served-read table is not built yet)
     - ``SERVED_BUSY``
   * - WRITE
     - accepted, written, answered after its B responses
     -

An accepted WRITE takes one of 16 in-flight entries. The entry index is the
memory tag, so the B responses find it. A decision that has an answer or a
log record waits while a completion is being pushed, because the answer and
log FIFOs take one record per cycle.

Writes
------

Beats are written from the 64-byte line of ``va`` upward, with the strobes of
the first beat from ``va mod 64`` and of the last beat up to
``(va + len - 1) mod 64``. A packet that crosses a 4 KiB boundary becomes two
bursts. The beat feeder reads the buffer only with room in the four-entry W
FIFO, so a burst once started reaches the client port on consecutive cycles.
A burst's AW is queued when its first beat is read and is offered only beside
valid W data, which is the kh_axi_m client rule. ``o_aw_full`` is set for a
burst whose every beat has all strobes.

The B responses of a packet fold into its entry. The answer is:

- ACK when every burst returned code 0 (``WRITE_RX``),
- NACK PROT when any burst returned code 2 or 3, because a retry cannot help,
- NACK FAULT when a burst returned code 1 and none returned 2 or 3.

Bursts that returned no fault have landed by then. Done entries are answered
lowest index first, so answers can leave in any order.

Teardown
--------

A teardown pulse clears ``ENABLE`` at once, so later decisions for the VI
answer NACK PROT. Entries of the VI that are already writing are fenced. Their
writes drain and then they are answered NACK PROT. ``o_td_busy`` is high while
a fenced entry remains. It rises in the cycle after the pulse.

Ports added
-----------

``o_aw_full`` (output, 1 bit) is added beside the write client, for the
WriteLineUnique choice in ``kh_axi_m``.

Verification
------------

The testbench (``dv/tests/unit/rx``) runs ``kh_rx`` behind the real
``kh_axi_m`` with the shared memory model and its SMMU, drives packets,
verdicts, context writes and teardown pulses from Python, and checks every
answer field, counter and log record. Every byte of every page that a packet
touched is compared with the reference: payload where the packet was ACKed,
zero where it was never to be written, and either where it was NACKed on a
fault or lost to a reset. An ACK is also checked against memory at the
cycle it leaves.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``random_writes``
     - 420 packets, WRITE of 1 to 1,024 bytes at every alignment, 4 KiB
       crossings, bad verdicts, PDID misses, a disabled VI, READ_REQ, page,
       permission and other faults, answer and log backpressure, memory
       stalls
   * - ``fault_on_later_burst``
     - a fault on the second burst of a crossing packet gives NACK FAULT or
       PROT after the first burst has landed
   * - ``hold_bound``
     - late writes dropped without answer, counted and logged
   * - ``teardown_drains``
     - teardown with slow B responses: busy while writes drain, NACK PROT
       for the VI, other VIs unaffected
   * - ``reset_in_traffic``
     - reset with packets at every stage, a head taken in the first cycle
       after reset
   * - ``line_rate``
     - 60 aligned 1 KiB writes with B responses 50 to 70 cycles away take one
       flit per cycle (large build as well)
