Khabarovsk-NIC microarchitecture
================================

The NIC is built from eleven units around one register bus, one TX packet
path, one RX dispatch and one memory arbiter. Every datapath moves one 64-byte
beat per cycle, and every unit takes a new beat or event each cycle. Types are
in ``kh_pkg``. Every handshake below is valid/ready unless it says otherwise,
with the payload held stable while valid is high and not ready.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Owns
   * - ``kh_host_if``
     - host slave, address decode and access rules, register bus, master copy
       of the context lines (read-back) and the global registers
   * - ``kh_pkt``
     - channel state, payload RAM, command registers
   * - ``kh_fmt``
     - TX staging per VC, head build, CRC, RX parse, CRC check and dispatch
   * - ``kh_net``
     - TX VC arbitration, credits, path choice and health, RX ingress buffers
       and credit return, mailbox retry stop at departure
   * - ``kh_rel``
     - tracking table, free list, timer wheel, message records, answer
       matching
   * - ``kh_rx``
     - WRITE, READ_REQ, READ_RESP and READ_ERR receive, read table
   * - ``kh_mbx``
     - mailbox receive, dedup table, ring pointers
   * - ``kh_tx``
     - doorbells, descriptor fetch, message table, segmentation, source
       reads, served jobs
   * - ``kh_cq``
     - CQ ring pointers and record writes
   * - ``kh_axi_m``
     - memory master, ID pool, control over bulk
   * - ``kh_err``
     - counters, error log, teardown control, ECC reports

Register bus
------------

``kh_host_if`` decodes each host beat into one ``kh_rb_req_t`` and broadcasts
it to every unit. There is no ready. Only beats that pass the access rules
that ``kh_host_if`` can judge (reasons 1, 2, 3, 4, 6, 7 and 8) reach the bus.
Every unit answers each request with a ``kh_rb_rsp_t`` exactly
``RB_LATENCY`` (2) cycles later. A unit that does not own the region answers
zero. ``kh_host_if`` ORs the answers. ``err`` refuses the beat (reasons 5 and
9), and the owner must then not have changed any state: the owner decides
``err`` in the cycle it would commit the write.

.. list-table::
   :header-rows: 1

   * - Region
     - Owner
     - Snooped by
   * - ``RB_PAYLOAD``, ``RB_COMMAND``, ``RB_STATUS``
     - ``kh_pkt``
     -
   * - ``RB_DOORBELL``
     - ``kh_tx``
     -
   * - ``RB_MBX``
     - ``kh_mbx``
     -
   * - ``RB_CQ``
     - ``kh_cq``
     -
   * - ``RB_CONTEXT``
     - ``kh_host_if`` (read-back)
     - every unit that keeps a copy of context fields
   * - ``RB_GLOBAL``
     - ``kh_host_if``
     - none, ``kh_host_if`` drives ``kh_cfg_t`` to every unit
   * - ``RB_TEARDOWN``, ``RB_ERRLOG``, ``RB_COUNTER``
     - ``kh_err``
     -

``kh_rb_req_t.line`` is the 64-byte line within the 4 KiB privileged block
(global registers, counters). ``vi`` and ``chan`` carry the decoded VI and
channel for user pages and context lines. Context-line writes reach the bus
only while the VI is disabled. A unit applies ``ENABLE`` rising as the reset
of the VI's own state (ring counters, channels).

Teardown is a ``kh_teardown_t`` pulse from ``kh_err`` to every unit. Each unit
disables the VI in the same cycle, fences what it holds of it, and drives its
bit of the teardown busy vector until nothing of the VI remains.

TX path
-------

Launchers (``kh_pkt``, ``kh_tx``) take a free tag from their own
``kh_tag_offer_t`` port of ``kh_rel`` (valid/ready, one per cycle each),
then send ``kh_tx_desc_t`` to ``kh_fmt`` on their own descriptor channel,
followed by the packet's payload beats (``kh_beat_t``) on their own data
channel, already placed at destination alignment. ``kh_fmt`` computes the
beat count from ``va`` and ``len``.

``kh_fmt`` asks ``kh_net`` for a path (``i_path_req``, ``avoid_valid``,
``avoid_path``; the answer ``o_path_id`` is combinational in the same cycle),
builds the head flit, runs the CRC over head and payload, and stages the
packets of each VC in a 40-flit FIFO of its own. In the cycle it accepts a
descriptor it sends ``kh_launch_t`` to ``kh_rel`` (no ready): a blind-write allocation when ``first`` is set,
otherwise a path and attempt update. Staged packets are offered to ``kh_net``
on three flit streams (answers, VC0 data, VC1 data), each flit with head,
tail, the packet's flit count on the head, and the sideband needed at
departure (tag, mailbox flag, first departure time).

Answers to send (ACK and NACK) come to ``kh_fmt`` as ``kh_answer_t`` from
``kh_rx`` and ``kh_mbx`` on separate valid/ready ports.

``kh_net`` reports each departure of a tracked packet to ``kh_rel`` as
``kh_depart_t`` (no ready), always after the launch event of the same copy,
because a packet spends at least two cycles in ``kh_fmt`` after its
descriptor is accepted. A mailbox copy whose first departure time is
more than ``L - W - H`` cycles old is not sent. ``kh_net`` drops it and
reports it with ``expired`` set.

RX path
-------

``kh_net`` holds a 64-flit ingress buffer per VC and returns a credit when a
flit leaves it towards ``kh_fmt``. The VC1 buffer keeps two queues in its 64
slots, one for answers (ACK, NACK) and one for the other VC1 packets, so an
answer passes a READ_RESP or READ_ERR whose consumer has no room. ``kh_fmt``
checks answers in a pipeline of their own. ``kh_fmt`` parses each head flit as it
arrives, drops malformed packets itself, and forwards each packet into its
consumer's own packet buffer as its flits arrive (``kh_rx_head_t`` with the
head flit, then ``kh_rx_flit_t`` payload flits), then a CRC verdict a fixed
number of cycles after the tail. Consumers reserve room for a whole packet
before they take its head. The consumers are ``kh_rx`` VC0 (WRITE,
READ_REQ), ``kh_rx`` VC1 (READ_RESP, READ_ERR) and ``kh_mbx`` (MBX). Answers
(ACK, NACK) are held in ``kh_fmt`` until their CRC verdict and then delivered
to ``kh_rel`` as ``kh_answer_rx_t`` with no ready.

Reliability events
------------------

``kh_rel`` owns the tracking table. Allocation is a blind write from
``kh_launch_t``. Every event that reads and changes an entry or a message
record (answer, timer pop, departure, cancel, teardown fence, final count,
chunk completion) passes one in-order read-modify-write pipeline at one event
per cycle. An event waits while its entry is in the pipeline ahead of it.
The message record is not a hazard key. Each event takes it forwarded from
the writes ahead of it, so events of one message issue on consecutive
cycles. Answers have priority over every other event, except that a source
refused for 15 cycles, and a timer-link rescue at once, is put ahead of them
for one issue.

``kh_rel`` drives to ``kh_pkt`` resend requests (``kh_resend_t``) and
channel completions (``kh_chan_done_t``), and to ``kh_net`` path reports
(``kh_path_rpt_t``). Launchers send ``kh_cancel_t`` when a requested resend
will not be sent.

Memory clients
--------------

Each client of ``kh_axi_m`` has its own request channel (``kh_mem_req_t``
valid/ready) and, for writes, a data channel (``kh_mem_wbeat_t``) that must
deliver the burst's beats on consecutive cycles once ``kh_axi_m`` takes the
first. Read data (``kh_mem_rbeat_t``) and write responses
(``kh_mem_bresp_t``) return with the client's own tag and have no ready: a
client issues a request only when it can take every response. Addresses are
64-byte aligned, and no request crosses 4 KiB or exceeds 16 beats.

A write client raises its request only while its data channel shows the
burst's own first beat or a beat of one of its own earlier granted bursts.
Once a burst starts, its beats follow on consecutive cycles while
``o_w_ready`` is high. A client marks a burst whose every beat has all 64
strobes set (``aw_full``), and only such a burst is sent as WriteLineUnique.

Counters and error log
----------------------

Each unit drives a ``kh_ctr_vec_t`` with a one-cycle pulse per event on the
counters it owns (``kh_pkg`` names the owner of each) and zeros elsewhere.
``kh_nic`` ORs the vectors into ``kh_err``. Each unit sends error log records
(``kh_log_rec_t``) through a valid/ready port into ``kh_err``. A unit that
cannot wait drops the record and pulses its lost output, which ``kh_err``
adds to ``LOG_OVERFLOW``.

RDMA
----

``kh_tx`` reserves a CQ slot before each descriptor fetch with
``o_rsv_valid`` and ``o_rsv_vi``. ``kh_cq`` drives ``o_rsv_ready`` from the
named VI's room flop, and holds it low in a cycle with a context-line write
on the register bus, and ``kh_tx`` may drop a request that was
not taken and try another VI. Completion records go to ``kh_cq`` on a
valid/ready channel (``kh_cq_rec_t``).

Message records in ``kh_rel`` are indexed by ``owner.slot``. ``kh_tx`` uses
slots 0 to ``NUM_MSG - 1`` for its messages and ``NUM_MSG`` plus the job
number for served read jobs. ``kh_tx`` reuses a slot only after it has taken
that slot's ``o_msg_done``, and advances the slot's generation at each reuse.
For a READ_REQ (``OWN_CHUNK``), ``owner.number`` is the chunk's read-table
index with the low 16 bits of the chunk generation above it, so a resend can
rebuild its read tag and is cancelled once the index has been opened again.

``kh_rx`` owns the read table. It offers free entries to ``kh_tx``
(``kh_chunk_offer_t``), ``kh_tx`` opens one per chunk (``kh_chunk_open_t``),
and ``kh_rx`` reports each closed chunk to ``kh_rel`` as one finished unit of
its message (``kh_msg_done_t``). When a READ_REQ entry fails, ``kh_rel``
sends ``kh_rx`` a chunk abort (``kh_chunk_abort_t``, valid/ready) with the
read-table index, chunk generation bits, message slot, generation and status.
``kh_rx`` closes the entry like a READ_ERR if it is open under that chunk
generation for that message and generation, and ignores the abort otherwise. Served read jobs go from ``kh_rx`` to
``kh_tx`` as ``kh_served_job_t``. A failed job sends one untracked READ_ERR,
whose descriptor has ``va``, ``len``, ``tag`` and ``owner.number`` zero,
``owner`` kind ``OWN_SERVED`` with the job's record index, and the status in
``err_code``. ``kh_tx`` holds ``o_job_ready`` high only
while it has a free job slot, independent of ``o_job_valid``, and ``kh_rx``
refuses a READ_REQ with NACK BUSY while it is low.

The protocol model fixes three timing rules between units. ``kh_tx`` sends a
message's final count no earlier than the cycle after it sees the stop, and
counts every tag assigned up to then. A timer pop that drops a free entry in
the cycle that entry is allocated must leave the new allocation linked, so
the allocation sees the linked bit already cleared. A read chunk closes only
when no accepted write into it is waiting for its B response.

Per-VI state in RAM
-------------------

Every per-VI field wider than one bit sits in a 1R1W RAM behind
``kh_ram_ecc_1r1w``, one word per VI. Only bit vectors that a unit must see
for every VI at once stay in flops: ``ENABLE``, doorbell pending, the
packetizer channel states, the CQ room bits and the few bits per VI that
mark a word as not yet written. In the large build these come to at most
8,192 flops across the block, allotted as below. ``make flops`` counts them,
and the synthesis notes list them by unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Per-VI flops allowed (large build)
   * - ``kh_pkt``
     - 3,584 (3,072 of them channel states)
   * - ``kh_tx``, ``kh_mbx``, ``kh_cq``
     - 768 each
   * - ``kh_host_if``, ``kh_rx``, ``kh_rel``
     - 512 each
   * - ``kh_err``
     - 256

Storage and reset
~~~~~~~~~~~~~~~~~

- Fields are grouped into RAM words by event stream. Two events that can
  update fields of different VIs in the same cycle (a mailbox accept and a
  slot publish, a launch and a free, a CQ reservation and a record publish,
  a user register write and a datapath update) never share a RAM, because a
  RAM has one write port. The register bus carries one beat per cycle, so a
  context write and a user register write never meet.
- RAM arrays are not reset, and a read of a word that holds no written data
  never counts as an ECC error. Each RAM states how it avoids such reads:
  context words are trusted only while ``ENABLE`` is set, which needs a
  context write first. Pointer words are either marked fresh when ``ENABLE``
  rises and read as zero until they are rewritten (kh_rel counts), or
  written as zero in the cycle of the enabling context write while the
  datapath waits (kh_mbx, kh_cq, kh_pkt command lines). RAMs read by hash or by slot
  (dedup ways, free list, timer slot heads) are cleared by a sweep after
  reset, and their unit refuses or quietly drops the events that need them
  until the sweep has finished.
- A RAM whose words are read only after they were written (tracking entries
  that the free bits show allocated, message records of an open message)
  needs neither, and its unit note says why.

Read-modify-write
~~~~~~~~~~~~~~~~~

Each unit owns one read-modify-write path per RAM. The read is issued one
stage ahead of the use, the decoded word is merged with the update in the
next stage, and the write goes out in the same stage. ``kh_ram_ecc_1r1w``
with ``OUT_REG`` 0 returns corrected data in the cycle after the read, and
with ``OUT_REG`` 1 a cycle later.

- A following read of the same VI issued while an update of it is still
  between its read and its write must see the update. The unit either
  forwards the written words into the merge stage (the default, and required
  wherever the datapath takes an event per cycle) or stalls the second
  update until the write has happened. A RAM read in the cycle of the write
  returns the old word, so the forward holds as many writes as the read
  latency (one with ``OUT_REG`` 0, two with ``OUT_REG`` 1), each with its
  own VI compare.
- Events with no ready (B responses, ``kh_launch_t``, answers) take the RAM
  ports first. A register access takes the read port over a datapath stage
  that can stall, because the register bus has no ready and answers at a
  fixed latency. The datapath stage waits. Each unit note gives the priority
  on every RAM.
- A user register write and a datapath update of the same VI in the same
  cycle keep the outcome that the specification gives. The datapath decision
  that reads the register field (the mailbox full check against
  ``MBX_HEAD``, the CQ room check against ``CQ_HEAD``) uses the value as it
  stands in its read stage, with the forward applied. A stale head can only
  refuse, never overfill.
- A teardown clears the VI's ``ENABLE`` flop in its pulse cycle. An update of
  the VI already past its read stage completes its write, and every later
  event of the VI sees ``ENABLE`` low. The merge stage checks ``ENABLE`` again,
  so an event of a VI disabled meanwhile is handled as one for a disabled VI.
  On a teardown every accepted mailbox message of the VI whose tail is not
  yet published gets NACK PROT and loses its pending dedup entry.

Doorbells
~~~~~~~~~

A ``DB_TAIL`` write stores the tail and sets the VI's pending bit. Head and
tail share one pointer word, because both pass the one read-modify-write
stage of ``kh_tx_db`` and so are never written in the same cycle. ``kh_tx``
picks among pending VIs whose ``ENABLE`` is set, clears the pending bit at
the pick, and reads the pointer word. When the
forwarded head still differs from the forwarded tail it sets the pending bit
again and fetches. A ``DB_TAIL`` write in any cycle from the pick on sets the
bit too, so a tail written while the fetcher compares is never lost. No
256-way compare of heads and tails is needed.

CQ reservations
~~~~~~~~~~~~~~~

``o_rsv_ready`` is answered in the request cycle from a per-VI room bit in
flops. ``kh_cq`` keeps it exact from the reservations, record publishes and
``CQ_HEAD`` writes that pass its read-modify-write paths.

SECDED
------

Every context and tracking RAM is protected by ``kh_ram_ecc_1r1w``:
the privileged context lines, every unit's context copy and ring pointers,
the ``kh_rel`` tracking words, departure times, free list, timer next
pointers, message records and per-VI live counts, the read chunk table, the
message and served job tables and the dedup ways. Payload and data buffers
(packetizer payload, staging, landing and ingress buffers, RX packet
buffers) are covered end to end by the packet CRC and have no ECC. Four
queues of control items have none either: the backlog of ``kh_pkt_engine``,
the plan RAM of ``kh_tx_resend``, the plan queue of ``kh_tx_src`` and the
answer FIFO of ``kh_rel_issue``.

Reports
~~~~~~~

Each unit drives one ``kh_ecc_rpt_t`` per cycle into ``kh_err``. It carries
the number of corrected and of uncorrectable reads of the cycle across all
the unit's RAMs, and the RAM code (``ECC_RAM_*``) and word index of one
uncorrectable read. Only reads whose data is used count. ``kh_err`` adds the
counts to ``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` and logs each reported
uncorrectable error as a ``LOG_ECC_UNCORR`` record with the RAM code and
index in the tag field. It holds one pending record per source, and a
second report from a source whose record is still pending is counted in
``LOG_OVERFLOW``.

A report with ``disable_vi`` set asks ``kh_err`` to tear the VI down. The
reporting unit stops using the word at once: it handles the event as one
for a disabled VI, clears its own ``ENABLE`` bit for the VI, and forwards the
error to a following event of the same VI, so one bad word is reported once.
``kh_err`` keeps a per-VI request vector and issues a teardown pulse with
``ecc`` set for one requested VI whenever no other teardown is busy, then
clears that VI's request. The teardown runs as one started by ``TD_START``,
and ``TD_STATUS`` shows it.

Actions
~~~~~~~

The action for each RAM is chosen so that no uncorrectable error hangs an
operation, enqueues a mailbox message twice, loses one silently, or lets
data reach another VI or a wrong address.

.. list-table::
   :header-rows: 1

   * - RAM
     - Action on an uncorrectable read
   * - context lines in ``kh_host_if``
     - a read gets SLVERR with zero data and the VI is torn down with
       ``ecc`` set. A partial context write merges into zeros (the VI is
       disabled, so no teardown is needed) and software must write the
       whole line again. A write with every strobe set does not read
   * - context copies and ring pointers in ``kh_pkt``, ``kh_tx``, ``kh_rx``,
       ``kh_mbx``, ``kh_cq``
     - the VI is torn down with ``ecc`` set. The event that read the word is
       treated as one for a disabled VI: an incoming packet gets NACK PROT, a
       launch ends its channel NACKED with ``ECC``, a descriptor fetch is not
       issued, a CQ record of the VI is dropped as after a teardown
   * - ``kh_rel`` tracking words
     - the packet fails with ``ECC``, and its message or channel ends with
       ``ECC``. The fields that name the owner are held in two separately
       protected words, so one bad word still names the owner
   * - ``kh_rel`` departure times
     - for the mailbox retry stop the oldest possible time is used, so the
       copy is dropped as expired and the message reports TIMEOUT. For the
       drain the current time is used, which can only delay its end
   * - ``kh_rel`` free list
     - the word is discarded and the entry leaks until reset (counted and
       logged), because handing out an index that may be live is worse
   * - ``kh_rel`` timer next pointers
     - the rest of the slot list is cut off. Every entry records the slot it
       is armed in, and after the cut slot has been walked, a sweep in
       reserved pipeline slots relinks the live entries armed in it. The
       delay is bounded and added to the retry bound in the kh_rel note
   * - ``kh_rel`` message records
     - the record is rewritten whole as poisoned, and the message ends with
       ``ECC`` once no live tracking entry of it remains, within a bound the
       kh_rel note gives
   * - ``kh_rel`` per-VI live counts
     - the VI is torn down with ``ecc`` set, and its teardown busy bit stays
       up until every entry of the VI is free, found from the entries' own
       words
   * - ``kh_rx`` read chunk table
     - the chunk closes with ``ECC`` once every accepted write into it has its
       B response, and its message ends with ``ECC``. The outstanding write
       count is held apart from the bad word. Later READ_RESP for the chunk
       get NACK STALE
   * - ``kh_tx`` message table
     - the message is stopped and ends with ``ECC`` once its launched
       packets have finished. The count of assigned tags is held apart from
       the bad word, so the final count stays exact
   * - ``kh_tx`` served job table
     - the job ends with a READ_ERR of status ``ECC`` to its initiator. Its
       slot is reused only after every source read of the job has returned
   * - ``kh_mbx`` dedup ways
     - the set is poisoned: every message that maps to it gets NACK BUSY
       until one lifetime ``L + H`` has passed, then the bad way is cleared.
       A set that cannot be read never takes a message as new
