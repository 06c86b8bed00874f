kh_tx RDMA transmit engine
==========================

Design
------

``kh_tx`` turns descriptor rings into packets for ``kh_fmt``. It fetches
descriptors, keeps one table entry per active message or served read job,
cuts each one into packets, reads the source into a landing buffer, rotates the
bytes to destination alignment and streams descriptor and payload beats with
no bubble between packets. It has fourteen modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kh_tx_db``
     - context and ring pointer RAMs, ``DB_TAIL`` and ``DB_HEAD``, VI pick,
       CQ slot reservation, descriptor reads retired in fetch order, ASID
       lookups for served jobs
   * - ``kh_tx_msg``
     - table RAM (``kh_ram_ecc_1r1w``), free message entry pick, new entry
       contents, table ECC check
   * - ``kh_tx_ent``
     - per-entry flags, kind and VI of the table, pipe counts, the work and
       housekeeping requests and the teardown compares
   * - ``kh_tx_count``
     - per-entry generation, packet count, issued and launched counts
   * - ``kh_tx_sched``
     - scheduler stage 0 with the work and housekeeping picks, stop, done
       and final events, chunk numbers for READ_REQ resends
   * - ``kh_tx_job``
     - served job intake and ASID lookup, free job entry pick, reply word
       RAM
   * - ``kh_tx_dead``
     - deadline RAM, armed bits and the deadline sweep of messages and jobs
   * - ``kh_tx_plan``
     - scheduler stages 1 to 3 (packet geometry), plan and CQ record build,
       plan, record and log queues
   * - ``kh_tx_src``
     - source read bursts, landing buffer, packet queue, landing space of
       new packets, fault retry queue
   * - ``kh_tx_resend``
     - resend slots of both VCs, their allocation, age order and launch
       pick, resend plan RAM
   * - ``kh_tx_launch``
     - launch decision between the staged resend and the queue head, room
       and tag checks, rotator job, cancel, retry and launch events
   * - ``kh_tx_rotate``
     - landing buffer reads of launched packets, rotator, payload beat queue
   * - ``kh_tx_out``
     - descriptor and cancel output queues, room claims to ``kh_fmt``,
       teardown drain counts
   * - ``kh_tx``
     - teardown tracking and wiring

Entries
-------

Entries 0 to ``NUM_MSG - 1`` are messages and ``NUM_MSG`` to
``NUM_MSG + NUM_SERVED - 1`` are served jobs. The entry index is the
``owner.slot`` and the message record index in ``kh_rel``. Each allocation
advances the entry's 16-bit generation, which travels as ``msg_gen``.

A table entry holds the VA that cuts the packets (destination of a WRITE or a
served job, local VA of a READ), the other VA, the length, the header
fields and the cycle of its allocation (see Faults and resends). Packet or chunk ``n`` starts at ``n * 2^S - (cut_va mod 2^S)`` for
``n > 0``, with ``S`` 10 for packets and 16 for read chunks, so the geometry
needs one subtract and two adds and no multiply. The count of packets is
``((cut_va mod 2^S) + len + 2^S - 1) >> S``.

Entry state
-----------

The table holds 192 entries in the large build, so its per-entry logic is
kept to what each entry needs alone:

- Every writer's index is decoded once into a one-hot enable. An entry's
  next state depends only on its own enables, and an allocation takes
  precedence over every other writer of the same entry.
- The generation, issued and launched counts share one incrementer per
  writer, fed by a read at that writer's index. Only the two 6-bit pipe
  counts are stepped in every entry.
- A bit per entry records that packets are left to issue. It is set at
  allocation when the packet count is not zero and recomputed on each issue
  from one compare at the picked entry.
- The status of an immediate entry is kept as a 2-bit code.
- Stage 0 chooses its source first and then reads the generation, kind, VI
  and ECC flag at that one entry.

``kh_tx_ent``, ``kh_tx_count`` and ``kh_tx_sched`` are separate modules so
that synthesis maps each one on its own, because ABC takes more than half an
hour over one module that holds the whole table.

Flow
----

- ``kh_tx_db`` picks a VI whose doorbell pending bit is set through
  ``kh_prio_enc2`` and reads its context and pointer words. In the next
  cycle the reservation is shown on ``o_rsv_*`` if the ring holds a
  descriptor. If ``kh_cq`` takes it, the fetch pointer advances and the
  descriptor read is issued a cycle later, otherwise the VI comes round
  again. Four descriptor reads can be in flight and they are handed on in
  fetch order. A pick needs a free message entry for each read in flight.
- A descriptor with a bad opcode, remote VI or node, a descriptor read that
  faulted (``SRC_FAULT``) and a zero length take an entry marked immediate,
  which writes its CQ record and frees without traffic. The entry of a
  faulted read keeps only the descriptor index, so its record has a zero
  cookie, opcode and length.
- The scheduler takes one item per cycle, in this order: a resend,
  ``i_msg_done``, housekeeping (final counts, immediate records, frees after
  a teardown), then a new packet of the next entry in round robin. Three
  stages read the table and compute the geometry into the plan queue.
  Resends and cancels go into a resend plan queue for each VC, with credits
  of their own.
- ``kh_tx_src`` splits each payload into at most two bursts that neither pass
  16 beats nor cross 4 KiB, taking landing lines per burst (see Landing
  buffer). A packet
  launches from the head of a 32-entry queue once all its bursts have landed.
  The tag is taken then, so a packet that faults never holds a tag.
- Resends pass new packets everywhere inside the unit (see Resend lane).
- The rotator reads one source line per cycle. When the source offset in the
  line is at or above the destination offset the first line only primes it,
  so a 1 KiB packet takes 16 or 17 cycles, which is no more than its 17
  flits at the port.

Landing buffer
--------------

The landing buffer is one ``kh_ram_1r1w`` of 716 lines of 64 bytes. New
packets and their retries land in a ring of lines 0 to 239. Lines 240 to 715
hold the 28 resend slots, 17 lines each, so slot n owns lines
``240 + 17 * n`` to ``256 + 17 * n``, which is one packet at any source
offset. The buffer is not a power of two deep, so its write and read enables
are held low in reset.

- A burst of a new packet takes its lines at the allocation pointer of the
  ring. It waits while the ring has fewer free lines than the burst.
- A resend burst lands in the lines of its own slot and never waits for
  lines.
- The rotator frees a packet's lines once it has read the last of them. A
  packet that is dropped, cancelled or sent to the retry queue passes
  through the rotator as a skip job that frees its lines in one cycle.
- The lines of a new packet are contiguous and wrap at line 240. Every
  landing, rotator and pointer address is a 10-bit sum from which 240 is
  subtracted once it passes the end of the ring (``lb_line`` in
  ``kh_tx_pkg``). The lines of a slot never reach the end of the buffer.

The ring frees its lines in the order they were allocated, because the
packet queue pops in order and the rotator takes jobs in pop order. An
allocation therefore never overlaps lines that are still to be read.
Assertions check every burst against the free lines of the ring, every free
against the free pointer, and the count against the pointers. Resend slots
launch in any order, so their lines are tied to the slot instead (see Resend
lane). Assertions check that no two held slots share a line, that every
landing beat falls inside the lines of its packet, and that no slot is
allocated while it is held.

The 240 lines of the ring are what new packets need in flight for the
goodput target at 200-cycle read latency. Copies at line rate through a
200-cycle read keep the 14 slots of their VC held (see Resend lane).

Resends do not land in the ring of new packets. They leave ahead of older
new packets, so a shared ring would not free in order, and a new packet held
at the queue head for want of a tag could have its lines taken by a later
burst (``landing_held_head``). A second ring freed in allocation order would
force resends to launch in order, so each slot owns its lines instead.

The lines and queue slots of new packets in the retry queue stay reserved
while they back off. A new packet is loaded only when its lines fit beside
the lines in use and those of the queued retries, and when the queue count
plus the retry count is below 32. A due retry therefore always loads at
once. Without the reservation, new packets could fill the region and the
queue while a faulting head waited for room in a full retry queue, and
neither would move (``retry_queue_full``).

Per-VI state
------------

Every per-VI field wider than one bit sits in one of two ``kh_ram_ecc_1r1w``
RAMs with ``OUT_REG`` 0, one word per VI.

.. list-table::
   :header-rows: 1

   * - RAM
     - Word
     - Writers
   * - context
     - ``PDID``, ``ASID``, ring base bits 47:6, ``DESC_LOG2`` (79 bits)
     - context line writes
   * - pointers
     - ``DB_TAIL``, fetch pointer (64 bits)
     - ``DB_TAIL`` commits, fetches, ``ENABLE`` rising

Only three bit vectors stay in flops: ``ENABLE``, doorbell pending and
written-since-reset, 768 flops in the large build.

Both RAMs are served by one read-modify-write path with one operation per
cycle. Stage 0 issues the reads and stage 1 merges, decides and writes back.
Stage 0 takes, in this order:

- a register beat for the VI's doorbell line or a context line write, which
  can never wait,
- the ASID lookup of a served job,
- a fetch pick, which waits while either of the above uses the cycle.

Because stage 1 holds one operation, the writers of the pointer word never
meet in one cycle, so ``DB_TAIL`` and the fetch pointer share a word. A read in the
cycle of a write returns the old word, so the word written in the previous
cycle is forwarded into stage 1 when the VI matches. Older writes are
already in the RAM, so a forward depth of one is enough. A fetch needs
stage 1 for one cycle and is followed by its descriptor read stage, so
fetches come at most one per three cycles, which is well above the rate of
descriptors that the packet path can use (a descriptor carries at least one
packet of two flits). Register beats to the doorbell and context regions in
every cycle hold fetches off for as long as they last.

The fetch pointer passes a descriptor at its reservation, but ``DB_HEAD``
must not pass it before its bytes are held, because software may then
rewrite the slot. Stage 1 counts the busy descriptor slots of its VI, and a
register read returns the fetch pointer less that count as ``DB_HEAD``. A
slot is busy from its reservation until it is handed to ``kh_tx_msg`` (or
dropped after a teardown), which is after its read has landed. Reads can
land out of order across AXI IDs, but slots retire in fetch order, so
``DB_HEAD`` passes a descriptor only once it and every earlier descriptor
of the VI are held. The ``DB_TAIL`` range check uses the same ``DB_HEAD``,
and it also refuses a tail behind the fetch pointer, which would otherwise
let the fetch run past the tail. The slots and the pointer word change at
the same clock edges, so stage 1 sees both as of the previous cycle. The
count holds no fetch back, so the fetch rate and order do not change.
``ENABLE`` can only rise after a teardown has ended, so no slot of the VI
is busy then, which an assertion checks.

The pick clears the VI's pending bit. The fetch sets it again in stage 1 if
the ring still holds a descriptor after it, and a ``DB_TAIL`` commit sets it.
A set and a clear in one cycle leave it set. A ``DB_TAIL`` write in stage 1
while the same VI is picked is seen by that fetch through the forward.

The written bit is set by the first write of either word, and that write
writes both words whole (a context write with zero pointers, a ``DB_TAIL``
commit with a zero context word). A word of a VI whose bit is clear reads as
zero and its ECC verdict is ignored. ``ENABLE`` rising writes the pointer
word as zero and clears the pending bit.

Served jobs get their owner's ASID from the context RAM. ``kh_tx_job`` holds
up to two taken jobs, issues one lookup per cycle and writes the job entry
when the answer comes back a cycle later. ``o_job_ready`` stays high while
the free job entries outnumber the jobs held.

Resend lane
-----------

Resends and cancels take a lane of their own, so a resend never waits behind
the new packets that are queued for the port. The lane is split by VC from
the ``kh_rel`` offer to the landing slots, so a resend never waits for the
resends or slots of the other VC either. READ_RESP resends (owner kind
``OWN_SERVED``) use the VC1 side and every other resend or cancel the VC0
side (``resend_vc`` in ``kh_tx_pkg``).

- ``kh_tx_sched`` takes every resend from ``kh_rel`` into the 24-entry queue
  of its VC in the cycle it is offered. Each queue holds 24 because
  ``kh_rel`` has at most 24 resends out, all of which can be of one VC. The
  entry keeps the low 25 bits of ``TIME`` of that cycle, which go out as
  ``req_time`` in the descriptor for the copy age bound in ``kh_net``.
- Stage 0 picks a resend ahead of every other item when the resend plan queue
  of its VC has credit. When the heads of both VCs can go, the VCs take turns.
- ``kh_tx_plan`` pushes resends and cancels into the 4-entry resend plan queue
  of their VC. Only resends of that VC in the stages count against its
  credits.
- The intake of ``kh_tx_src`` loads a due fault retry first, then a resend
  plan whose VC has a free slot (the VCs take turns when both have one), then
  a new packet. A new packet is loaded only when its lines are free in the
  region of new packets and the 32-entry queue has a slot, so it never holds
  the intake while it waits for space. A due retry always has both (see
  Landing buffer).
- A resend or cancel takes one of the 14 slots of its VC with its first
  burst, or at once when it reads nothing. Slots 0 to 13 belong to VC0 and
  14 to 27 to VC1. Its plan is written to a 28-word ``kh_ram_1r1w`` at the
  slot number. The slots follow the 32 queue slots in the landing
  bookkeeping, and the slot number on the memory tag is 6 bits wide.
- Resend slots launch out of order. Each cycle the oldest landed slot of
  each VC whose room is there is a candidate. When both VCs have one, the
  VC whose resend did not launch last goes first. The staged candidate's plan
  is read for the next cycle, and at the launch stage the staged resend or
  cancel goes ahead of the queue head.

A slot is free, pending or held:

- Free slots form a mask. The next slot of each VC is the lowest free one of
  that VC, chosen a cycle ahead and kept until it is taken, because it goes
  out on the memory tag of a first burst that can wait for its AR handshake.
- A pending slot waits for its bursts to land. It can be staged once every
  burst has landed, at once when it reads nothing, and always when it is a
  cancel or its read faulted, because those push no descriptor.
- Age comes from a 14 x 14 matrix for each VC, in which a row is set for
  every slot of the VC taken after it. Among the slots of a VC that can be
  staged, the one with no older slot among them is the candidate, and a
  ``kh_first_set`` for each VC encodes it.
- A staged resend that loses the room of its VC leaves the stage in the same
  cycle, so a younger slot of the other VC can be staged at once.
- The queue head does not launch on a VC for which a slot that needs room is
  picked in the same cycle. Otherwise the head could take the room in the
  cycle before the resend is staged, each time the room came back. With that
  race the top-level ``test_landing_ack_loss`` held resends up to 735 cycles
  past the resend bound while new packets of their VC left.
- A launched slot is held until the rotator has read its lines, because its
  lines are those of the slot. A slot with no lines (READ_REQ, cancel or no
  payload) returns to the mask at launch.

A resend that reads nothing, such as a READ_REQ, therefore passes resends
whose source reads are still out, and a resend of one VC passes a resend of
the other VC that has no room. Resends of one VC keep their due order up to
the slots. The 32-entry queue of new packets stays in order.

A VC whose room stays away keeps its landed resends in its own slots, and
its later resends wait in its own plan and scheduler queues. With 16 slots
and every queue shared, landed resends of the VC without room could hold all
16 slots, and the resend at the intake waited for a slot with the resends of
the other VC behind it, so the top-level ``test_landing_credits_held`` and
``test_landing_ack_blackout`` had late resends of the VC with room. On that
RTL ``vc1_resends_past_held_vc0`` and ``vc0_resends_past_held_vc1`` sent no
resend of the VC with room within 2,000 cycles. In ``make test`` each of
their six resends leaves 224 to 226 cycles after its offer, which is its
200-cycle source read and the lane.

The VCs take turns at launch, because with one age order over all slots the
VC whose room returns would send every landed resend first. A READ_RESP
resend that lands as VC0 room comes back would then wait behind up to 14
older WRITE resends and pass its bound.

The source reads of resends are issued back to back as the intake takes them,
like those of new packets, and they overlap up to the reads that
``kh_axi_m`` grants the source read client. We sized the lane so that 1 KiB
WRITE or READ_RESP copies can leave one every 17 cycles (17 flits each)
through the longest memory read, taken as 200 cycles from AR to the last R
beat:

.. list-table::
   :header-rows: 1

   * - Resource
     - Held by a resend
     - Needed at line rate
     - Size
   * - resend slot in ``kh_tx_src``, with its 17 landing lines
     - from its first burst until the rotator has read its last line, 200
       cycles of read, about 7 of landing, staging and launch, and 17 of
       rotator reads
     - 224 / 17, so 14 for each VC, because either VC can have the port
       alone while the other waits for room
     - 14 for each VC
   * - resend cap in ``kh_rel``
     - from the timer pop to its departure event: about 15 cycles in
       ``kh_rel`` and the scheduler, the read and launch (206), at most 64
       flits staged ahead of it in ``kh_net``, its own 17 flits and the
       departure queue
     - about 305 / 17, so 18
     - 24
   * - ``kh_tx_sched`` resend queue
     - from the offer to the stage 0 pick
     - every resend at once, so the cap, for each VC
     - 24 for each VC

The resend plan queue of a VC is not a limit. The intake takes a resend
plan at least every third cycle while a slot of its VC is free (one load and
at most two bursts), and the four credits pass a plan through the three
stages in five cycles. A deeper plan queue would only move the wait out of
the ``kh_tx_sched`` queue.

A side for each VC costs about 5,700 flops and 13 KiB of landing buffer
more than one shared lane of 16 slots:

- the second 24-entry scheduler queue, 3,048 flops (127 bits an entry),
- the second 4-entry plan queue, about 1,940 flops,
- 12 more slots in ``kh_tx_src`` with their landing bookkeeping and two
  14 x 14 age matrices in place of one 16 x 16, about 670 flops, and 204
  landing lines.

The picks between the VCs are small. Stage 0 and the intake each choose
between two queue heads with a turn flop, which adds a 2:1 mux after the
credit compare of stage 0 and an AND of two registered valids in the intake.
At launch the age picks of the two VCs run side by side over 14 slots each,
one 14-input AND per slot, and a 2:1 mux on the two encoded candidates picks
by the turn flop (the VC1 candidate gets a 4-bit add of 14 on the way). From
the registered room flags of ``kh_fmt`` to the staging flop this is about the
depth of one 16-slot age pick plus that add and mux. ``make synth`` times it
with the whole block (see the synthesis notes).

New packets can take most of the 28 reads that ``kh_axi_m`` leaves to bulk
clients. A resend burst then waits for the bursts of a new packet already in
the intake and for the next ID to come back, about 8 cycles each at 200-cycle
latency, because the intake serves resends first. This wait comes before the
AR, so it is not part of the source read in the resend bound and uses the
request slack.

Resends pass new packets at the intake and at launch, and new packets are
still bounded. Every resend belongs to a tracked packet of this unit that has
already left, and each such packet has at most ``RETRY_LIMIT - 1`` resends.
While a new packet waits, no new packet of the unit is tracked, so at most
``NUM_TRACK * (RETRY_LIMIT - 1)`` resends can pass it. In practice the port
sends new packets during every source read of a resend, because the launch
stage takes a landed new packet whenever no landed resend is waiting.

A resend then waits for its own source read, for older resends of its VC
that have landed, and for the descriptors already in the two-entry output
queue. Against the RTL before the resend queues were sized,
``resend_burst_bound`` failed with 15 of the 20 copies past the bound, the
last by 489 cycles, and 21 of the 62 resends of the top-level
``test_recovery`` were late. With the sizes above every copy of
``resend_burst_bound`` leaves inside the bound in ``make test`` (see
Verification for its slack), and no resend of ``test_recovery`` is late.

Output to kh_fmt
----------------

Descriptors and payload beats of both VCs leave through one descriptor
stream (the two-entry queue of ``kh_tx_out``) and one beat stream (the
rotator). A packet enters them only when ``kh_fmt`` has room for all of it
in the staging ring of its VC, so every packet in the streams drains at one
flit per cycle and never waits there for credits of either VC:

- ``i_vc_room[vc]`` shows that the ring of the VC can take one more packet
  of any size. READ_RESP and READ_ERR use VC1, the rest VC0.
- The launch stage needs the room of the head's VC for every branch that
  pushes a descriptor (new packet, READ_REQ, resend, READ_ERR). A cancel, a
  stop and a faulted source read push none and do not look at it.
- When the packet is pushed, ``kh_tx_out`` claims its flits in that ring
  (``o_claim_valid``, ``o_claim_vc``, ``o_claim_flits``, 1 plus
  ``payload_flits`` for WRITE and READ_RESP, 1 otherwise). ``kh_fmt``
  counts the claim at once, so the room shown in the next cycle already
  covers it.
- The staged resend goes ahead of the packet queue head, except when its VC
  has no room and the queue head's VC has. The queue head then launches
  first. A cancel or faulted resend counts as having room.

The flag is registered in ``kh_fmt``, so the launch decision sees it from a
flop. A claim is made at launch, some cycles before the head reaches the
ring, and the rings hold 40 flits instead of 35 to cover that lead at line
rate.

A packet that has launched therefore waits behind packets of the other VC
only while they pass through the streams, at most the two queued
descriptors and the packet being sent, about 51 cycles for three 1 KiB
packets. The resend bound (Reliability in the interface specification)
allows for the flit alternation of the two VCs at the port, but it does not
name this wait.

A new packet at the head of the packet queue of ``kh_tx_src`` waits there
for the room of its VC and holds the new packets of the other VC behind it.
Resends are kept apart by VC from the ``kh_rel`` offer to launch (see Resend
lane), so a resend waits only for the room and the resends of its own VC.

Message completion
------------------

Launches are counted when the tag is taken. ``o_final`` goes out once no new
packet of the entry is left inside the unit and either every packet is
launched or the entry has stopped (``i_msg_stop``, a source fault or a
teardown). A READ counts one launch per chunk opened on ``o_open``, and the
READ_REQ leaves in the same cycle as the open.

A stop taken in cycle t halts the entry from cycle t + 1. A packet that takes
its tag in cycle t is launched and counted, and packets of the entry that reach
the queue head later are dropped without a tag. The count is loaded only after
the launch events of every packet of the entry have been applied, so
``o_final`` is valid no earlier than cycle t + 2 and counts every tag assigned
before it.

``i_msg_done`` writes the CQ record of a message with the status from
``kh_rel``, or ``SRC_FAULT`` when a source fault came before any stop, and
frees the entry. For a served job a status other than OK sends one READ_ERR
(tag 0) and frees the job.

Deadlines
---------

A message or served job whose record and generation copy were both lost in
``kh_rel`` gets no done event, so ``kh_tx_dead`` keeps a deadline for every
entry whose final count has gone out. The deadline starts in the cycle the
final count is taken by ``kh_rel``. Until then a message can legally run for
as long as its source reads and launches take, so it is not timed.

- An armed bit per entry is set by that handshake and cleared when the entry
  is freed. The start time (``TIME`` bits 31:8) goes into a
  ``kh_ram_ecc_1r1w`` of ``NUM_ENT`` words of 24 bits with its own ports.
  The pointer, the limit register and the read and verdict stages are the
  common ``kh_deadline_sweep``, shared with ``kh_pkt_dead``. The armed bits,
  the done request and the pointer control stay in ``kh_tx_dead``.
- A pointer reads one entry per cycle. A cycle later an entry that is still
  armed, allocated and not torn down, that was not armed in the read cycle,
  and whose age in units of 256 cycles is above ``(OP_DEADLINE >> 8) + 1``,
  loads a done request with its slot, its current generation and status
  ``ECC``. The pointer waits while the request is held. An expired verdict
  that finds the request held sends the pointer back to its entry, so that
  entry is judged again once the request has gone.
- The request goes to the scheduler on the ``i_msg_done`` path only in
  cycles when ``kh_rel`` offers no done. It then takes the same way as a
  done from ``kh_rel``: a message writes its CQ record (``ECC``, or
  ``SRC_FAULT`` after an earlier source fault) and a job sends one READ_ERR
  and frees its slot.
- The scheduler's check of allocation and generation drops whichever of the
  two comes second. A done from ``kh_rel`` in the cycle of the request wins
  because the request waits, and a request for an entry that has been freed
  or reused meanwhile matches nothing.
- A word is used only for an armed entry. A corrected word is counted. An
  uncorrectable word is reported with ``ECC_RAM_TX_DEAD`` (``0x23``) and the
  entry, and written again with the current time, which restarts the
  deadline. The arming write takes the port first, and a repair that loses
  is found on the next pass.

``dv/tests/unit/tx/test_tx_dead.py`` runs four cocotb tests on the small
build with ``OP_DEADLINE`` 2,000 and ``kh_rel`` done events held back. All
four pass.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``message_deadline``
     - a WRITE with no done gets one CQ record ``ECC`` with its cookie more
       than 2,000 cycles after the final count was taken, within
       ``2 * 256 + NUM_ENT + 204``. A WRITE whose done comes keeps ``OK``. A
       late done and a stale done after the slot is reused are dropped
   * - ``job_deadline``
     - a served job with no done sends one READ_ERR ``ECC`` to its
       initiator in the same window and frees its slot, a late done is
       dropped, and the other job ends by its done
   * - ``deadline_meets_done``
     - a done driven in the cycle the deadline request is raised, for a
       message and for a job: one CQ record ``OK``, no READ_ERR, every
       entry freed
   * - ``deadline_word_ecc``
     - one bad bit in a deadline word corrected at each visit, two bad bits
       reported once with ``0x23`` and the entry, that deadline restarted

A job whose table word and reply word have both failed has nobody to send
its READ_ERR to. It is freed without one at its done or deadline, and the
initiator's read chunk closes at its read timeout, which is then the bound
of the READ.

.. list-table::
   :header-rows: 1

   * - Build
     - RAM bits
     - Flops
   * - large (192 entries)
     - 5,760 (192 words of 30 bits)
     - 192 armed bits and 88 others (pointer, three entry stages, limit 24,
       read and verdict bits, request valid and generation, report)
   * - small (48 entries)
     - 1,440 (48 words of 30 bits)
     - 48 armed bits and 78 others

Faults and resends
------------------

- A page fault on a source read of a new packet goes to a four-entry retry
  queue and is read again after
  ``BACKOFF_BASE << min(attempt - 1, BACKOFF_MAX)`` cycles. At
  ``RETRY_LIMIT`` attempts, and on any other fault, the entry stops with a
  source fault and its landing space is released.
- A resend re-reads the packet from the table and packet number and leaves
  with ``i_resend.tag``, ``retransmit`` and the path to avoid. For
  ``OWN_CHUNK`` the READ_REQ is rebuilt from the chunk's table index and the
  low 16 bits of its generation, kept in ``owner.number`` (see below). A resend of a stopped or free entry, or one
  whose re-read fails, is answered with ``o_cancel``.
- A resend of an earlier occupant of the entry is cancelled in the same way.
  ``kh_rel`` sends no message generation with a resend, but it sends the
  cycle the packet's first copy left, and a packet of an earlier occupant
  left before the current one was allocated. Stage 1 compares that cycle
  with the allocation cycle in the table word and turns the resend into a
  cancel when it is earlier. Stage 0 has already counted the resend in the
  entry's resend pipe count, so the cancel gives the count back two cycles
  later. A READ_REQ resend also needs its chunk fields, which
  ``kh_tx_sched`` keeps per read-table index from the newest open of the
  index. It also keeps the entry and generation of the message that made
  that open, and stage 0 cancels a READ_REQ resend when they are not those
  of the resend's entry as it stands, or when the open's generation does not
  end in the 16 bits of the resend's owner number. The index has then been
  opened again since the resend's chunk, by another message or by a later
  chunk of the same READ, and the chunk of the resend has closed. A READ
  whose READ_REQ lost its ACK can complete on its data. Its entry is then
  free or has a later occupant, so its resend is always cancelled. Times compare modulo 2^32, and a word
  known to be bad is not judged. When ``kh_rel`` has lost a packet's
  departure record, it sends an older cycle, so a live resend can then be
  cancelled, which ends the packet with TIMEOUT.
- A resend whose source read returns a page fault can be staged as soon as
  its bursts have landed. Its lines are skipped through the rotator
  and ``o_cancel`` goes out with ``page_fault`` set. The entry sees no fault,
  because ``kh_rel`` counts the attempt, backs off and resends, and fails the
  packet with ``SRC_FAULT`` at ``RETRY_LIMIT``. The resend never enters the
  retry queue, so it holds neither its resend slot nor its slot in the
  ``kh_rel`` resend cap through the backoff.
- A permission or other fault on a resend, and a page fault on a resend of a
  stopped entry, are cancelled with ``page_fault`` clear. The permission or
  other fault also stops the entry with a source fault.

Teardown
--------

The teardown pulse clears the VI's enable, marks its entries and stops new
launches from the next cycle. Entries are freed once nothing of them is left
inside the unit, without a final count or a CQ record, and records already
queued for the VI are dropped at the output. ``o_td_busy`` stays high until no
entry, fetch or queued record of the VI remains.

A served job of the VI that is still in the table when its launch pipeline
drains sends one READ_ERR with status ``PROT`` to its initiator as it is freed,
so the initiator's READ does not wait for its read timeout. A zero-length job
sends nothing. These READ_ERRs leave after the pulse, so ``kh_tx`` counts every
READ_ERR from the table to ``o_desc`` and holds ``o_td_busy`` until that count
is zero.

Packets already launched can still sit in the descriptor and cancel queues or
be streaming their payload after their entry has been freed. These queues do
not keep the VI, so ``kh_tx_src`` counts the descriptors, cancels and payload
packets that were in them at the teardown pulse, and ``o_td_busy`` also stays
high until all of those have left. Other VIs' packets among them make the wait
a little longer than needed, but it is bounded by the queue depths.

A packet in these queues holds its tag, but ``kh_rel`` sees its launch only
when ``kh_fmt`` takes the descriptor. The same drain counts therefore leave
``kh_tx`` as ``o_td_hold``, which keeps the teardown of ``kh_rel`` running
until every such launch has reached it and been fenced. This covers WRITE,
READ_REQ and served READ_RESP packets alike, because all of them pass these
queues, and launches of the VI stop one cycle after the pulse.

SECDED
------

``o_ecc`` adds the corrected and uncorrectable reads of the context,
pointer, table and reply RAMs whose data is used. A read of an unwritten VI
word, a forwarded word, a table read for a cancel and a table word already
known to be bad are not counted. The RAM code and index are those of the
context RAM (VI) when it failed in that cycle, otherwise those of the table.
The index is the entry for ``ECC_RAM_TX_MSG`` and the job (entry less
``NUM_MSG``) for ``ECC_RAM_TX_JOB``.

Every served job also has a reply word in ``kh_tx_job``, a second
``kh_ram_ecc_1r1w`` with one 88-bit word per job (``NUM_SERVED`` words). It
holds the fields that address a READ_ERR: the initiator's node, VI and
incarnation, the PDID and the read tag. It is written with the table word
when the job is taken and read only for a READ_ERR, in the same cycle as the
table word. The READ_ERR is built from the reply word and the owner VI in
the entry flops. The table word is checked for it, and used, only when the
reply word fails, so one READ_ERR is lost only when both words of the job
have failed. Both RAMs report under ``ECC_RAM_TX_JOB`` with the same job
index, and a cycle in which both fail counts two uncorrectable reads. The
request path of the job is not kept, because ``kh_net`` picks the path of
every packet.

.. list-table::
   :header-rows: 1

   * - RAM
     - Action on an uncorrectable read
   * - context or pointers (``ECC_RAM_TX_CTX``)
     - ``ENABLE`` of the VI is cleared in stage 1 and ``disable_vi`` is set.
       A fetch is not reserved, a ``DB_TAIL`` write has no effect and is not
       refused, a register read returns zero and a served job is taken as
       one for a disabled VI. An event of a VI disabled meanwhile reports
       nothing. A context line write over a bad word merges into zeros and
       is counted without ``disable_vi``, because the VI is disabled.
   * - table, message entry (``ECC_RAM_TX_MSG``)
     - the entry is halted like a stop. Plans already built from the bad
       word go on with no payload and are dropped at launch, so the final
       count is the launch count kept in flops. The CQ record has status
       ``ECC``, the VI and opcode from the entry flops and zero cookie,
       index and length.
   * - table, served job (``ECC_RAM_TX_JOB``)
     - the job is halted like a message. Its final count is the launch
       count, and the done event from ``kh_rel`` sends one READ_ERR with
       status ``ECC`` from the reply word and frees the job
   * - reply word (``ECC_RAM_TX_JOB``)
     - the READ_ERR is built from the table word instead. If that word has
       failed too, no READ_ERR is sent, it leaves the teardown count, and
       the initiator's READ ends at its read timeout
   * - deadline word (``ECC_RAM_TX_DEAD``)
     - written again with the current time, so the deadline restarts

A served job of a VI torn down with ``ecc`` set ends with a READ_ERR of
status ``ECC`` instead of ``PROT``.

A halted job's slot is never reused while a source read of the job is
outstanding. The final count goes out only when no new packet of the job
is left inside the unit, and a plan leaves the unit only at the queue head
after all its bursts have landed, including plans that are dropped there.
``kh_rel`` sends the done event only after the final count, and plans built
after the error carry no length, so they issue no source read. An assertion
checks that a job entry is freed only with no new or resent packet of it
inside the unit.

Deviations and open points
--------------------------

- For ``OWN_CHUNK`` packets ``owner.number`` carries the read-table index of
  the chunk in bits 7:0 and the low 16 bits of the chunk generation in bits
  23:8, rather than the chunk number, so a READ_REQ resend can find its read
  tag and tell its own chunk from a later open of the index. ``kh_rel``
  returns the same bits in its chunk abort. The generation is matched modulo
  2^16, so a resend or abort would be taken for a later open only after
  65,536 opens of one index within the life of one READ_REQ.
- ``o_rsv_valid`` and ``o_rec_valid`` can fall without a transfer (a dropped
  pick, a record of a torn-down VI).
- Every valid and ready output is low in reset. ``o_msg_stop_ready``,
  ``o_resend_ready`` and ``o_msg_done_ready`` are gated with ``i_rst_n`` for
  this, like the ``kh_fifo`` input ready.
- The packet queue of ``kh_tx_src`` holds the new packets of both VCs in
  one order, so a new packet without room in its VC holds the new packets
  of the other VC behind it (see Output to kh_fmt). Resends do not share
  this order.
- Plans already in the scheduler stages or the plan queue still issue their
  source reads after a stop or a teardown. They are dropped at the queue head
  once they land, and ``o_td_busy`` covers them.
- ``o_rsv_valid`` is decided in stage 1 from the decoded pointer word. The
  longest path of the fetch runs from the pointer RAM output through the
  SECDED decoder, the forward mux and the 32-bit fetch pointer to
  ``DB_TAIL`` compare to ``o_rsv_valid``, then through the room check in
  ``kh_cq`` back on ``i_rsv_ready`` to the pointer write enable of the same
  RAM. It meets the clock in ``make synth`` of both builds. A register on
  ``o_rsv_valid`` would cost no latency target, but the pointer write would
  move to a third stage and the forward would have to cover two writes, so
  the path is left unregistered.

Synthesis
---------

``make synth`` synthesizes and times ``kh_tx`` with the whole block, and
both builds meet the clock. The synthesis notes give its cells and flops in
both builds and the RTL choices on the path from the ``kh_fmt`` room flags
through the launch decision.

The resend checks of earlier occupants add 32 bits to every table word, 24
flops for each read-table index in ``kh_tx_sched`` (1,536 in the large
build), a 32-bit compare in stage 1, an entry and generation compare in
stage 0 and a third decrement of the resend pipe counts. The ``DB_HEAD``
count adds a four-way count and a subtract on the register read path of
``kh_tx_db``.

Verification
------------

``python3 -m pytest dv/tests/unit/tx`` runs the cocotb tests below on the
small build, besides the four deadline tests. ECC
errors are injected by flipping bits of the RAM model's array
(``u_ram.g_behav.mem_r``). Register outcomes come from a doorbell model of
the specification, and served job packets, READ_ERRs and ECC reports from a
served job model. The bench
models ``kh_rel`` (tag offers, final counts checked against the packets sent,
done events), ``kh_cq`` (reservations with one VI full), ``kh_rx`` (chunk
offers, jobs), the ``kh_fmt`` sink with random backpressure and room on
both VCs, and a memory read model with per-page faults, one R beat per cycle and an optional limit on
outstanding source reads.

On the RTL before the landing regions, ``landing_held_head`` failed on the
payload of the first held packet, ``resend_page_fault`` on a faulting resend
cancelled without ``page_fault`` after its retries, and ``retry_queue_full``
hung. On the RTL with the in-order resend queue,
``resend_past_blocked_resend`` sent no resend in 400 cycles, and in
``read_req_resend_past_reads`` the READ_REQ resend left last, 363 cycles
after the offer. In ``make test`` it leaves 28 cycles after the offer, and
the first WRITE resend 225 cycles after it. The seven cases of reused
slots (``ring_slot_rewrite`` to ``read_req_resend_after_chunk_reuse``) each
failed on the RTL before their fix. ``DB_HEAD`` read 1 with the read of
descriptor 0 out, the faulted record carried the data's cookie, and each
resend of an earlier occupant left with the new occupant's fields.

The bench's ``kh_rel`` gives a resend the first departure of its packet, as
``kh_rel`` does, where a case names none.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``write_segments``
     - 14 WRITEs of 1 B to 5 KiB at mixed offsets, zero length, three bad
       descriptors, a full CQ, packet heads, boundaries and payload bytes
   * - ``read_chunks``
     - 25 READs of 1 B to 200 KiB at local offsets 0x0, 0x10, 0x30, 0x200,
       0x3C0, chunk cuts, READ_REQ fields and ``o_open``
   * - ``served_jobs``
     - READ_RESP geometry and payload, final counts, one READ_ERR
   * - ``resend_and_stop``
     - resend re-read and fields, stop count, cancel after a stop
   * - ``resend_passes_queue``
     - a 192 KiB READ and a 64 KiB WRITE with the payload port taking a beat
       every other cycle. Once the queue holds landed packets, a READ_REQ and
       a WRITE are resent. At most 3 new packets leave ahead of the READ_REQ
       resend and 6 ahead of the WRITE resend, whose payload is checked
   * - ``resend_burst_bound``
     - 20 WRITE resends offered within 300 cycles at 200-cycle read latency,
       with at most 28 source reads out and a 64 KiB WRITE of new packets
       queued. Each copy leaves within its request plus 64 cycles, 18 for
       each other resend offered within 31 cycles, the longest source read
       that started after the request and ended before it left, and at most
       64 flits of other packets. Payloads and both messages are checked
   * - ``source_faults``
     - page fault retried, permission and exhausted retries end in SRC_FAULT
   * - ``landing_held_head``
     - the four packets of a 4 KiB WRITE held at the queue head with no tag
       offered while 36 resends of 1 KiB land and leave, at most six out at
       once: payload bytes of the held packets and of every resend, both
       records
   * - ``resend_page_fault``
     - 20 WRITE resends as in ``resend_burst_bound``, five of them reading a
       source page that faults: each of the five is cancelled with
       ``page_fault`` set, its resend tag and no copy, the other 15 copies
       leave with their payload, and every copy or cancel keeps the bound of
       ``resend_burst_bound``. Both records are ``OK``
   * - ``retry_queue_full``
     - a 20 KiB WRITE whose first eight packets read two pages that always
       fault, so the retry queue fills while later packets fill the landing
       region: the record is ``SRC_FAULT``, no packet of the faulting pages
       is sent, and the packets sent are whole
   * - ``doorbell_registers``
     - reason-9 refusal, ``DB_TAIL`` and ``DB_HEAD`` read-back
   * - ``goodput``
     - 64 KiB WRITE at 200-cycle latency, source offset 0x10
   * - ``reset_mid_traffic``
     - reset during a 30,000-byte WRITE with every input handshake offered
       in reset and every valid and ready output checked low, then a new ring
   * - ``stop_around_tag``
     - a stop in each cycle from 3 before to 7 after the first tag given out
       to a backlog of WRITE packets and of READ chunks: the final count is
       valid after the stop, equals the tags taken and no tag follows the stop
   * - ``teardown_in_flight``
     - teardown of a VI with WRITEs in flight, descriptor reads outstanding and
       a served job, against a second VI with WRITEs, a READ and a job: no CQ
       record of the VI after the pulse, busy until its reads and packets are
       gone, one READ_ERR PROT for the VI's served job before busy falls,
       nothing else of it after busy, the other VI complete and correct,
       the VI enabled again and working
   * - ``teardown_after_launch``
     - teardown right after a packet took its tag, with the payload port slow:
       busy until the last launched packet has left
   * - ``doorbell_back_to_back``
     - 20 ``DB_TAIL`` writes of one VI in consecutive cycles, one out of
       range and two with partial strobes: refusals, every descriptor once
   * - ``doorbell_meets_fetch``
     - 90 ``DB_TAIL`` writes at random gaps, at least three in a cycle with
       the VI's reservation shown: every descriptor once, pointers read back
   * - ``teardown_meets_doorbell``
     - ten teardowns, each pulse in the cycle of a ``DB_TAIL`` write and at
       least one with a fetch of the VI in stage 1: no record after the
       pulse, no descriptor read after busy, ``DB_TAIL`` kept, a new ring
       after enabling
   * - ``vc0_launch_past_full_vc1``
     - no VC1 room while a READ_RESP resend has landed: the four packets of a
       4 KiB WRITE claim VC0 room and leave past it, no VC1 claim is made,
       and the resend leaves with its payload once VC1 has room
   * - ``resend_past_blocked_head``
     - no VC1 room while the READ_RESPs of a served job wait at the packet
       queue head: a WRITE resend launches past them, and they follow with
       correct payload once VC1 has room
   * - ``resend_past_blocked_resend``
     - no VC1 room while a READ_RESP resend and then a WRITE resend are
       offered: only the WRITE resend leaves within 400 cycles, and both
       leave with correct payload once VC1 has room
   * - ``resend_keeps_returning_room``
     - VC0 room for one packet every 40 cycles, taken away by the claim,
       while landed WRITEs fill the queue and a WRITE resend has landed: the
       resend takes the first or second room. The RTL before the queue head
       left the room to a picked resend sent eight new packets first
   * - ``read_req_resend_past_reads``
     - eight WRITE resends and then a READ_REQ resend offered at 200-cycle
       read latency: the READ_REQ resend leaves first and within 120 cycles
       of the offer, and the WRITE payloads and both records are correct
   * - ``vc1_resends_past_held_vc0``
     - no VC0 room while 18 WRITE resends land at 200-cycle read latency,
       then six READ_RESP resends offered 60 cycles apart: each leaves
       within its offer plus 64 cycles, its longest source read and at most
       64 flits ahead of it, and every payload is correct once VC0 has room
   * - ``vc0_resends_past_held_vc1``
     - the same with VC1 held, 18 READ_RESP resends waiting and six WRITE
       resends checked
   * - ``ecc_context_word``
     - one bit: four corrected reads, records and packets unchanged. Two
       bits: one report with ``disable_vi``, no fetch, then an ECC teardown
       and a whole-line rewrite that works
   * - ``ecc_pointer_word``
     - one bit: three corrected reads until a ``DB_TAIL`` write rewrites the
       word. Two bits during reservation retries: one report, no fetch
   * - ``ecc_message_table``
     - one bit: one corrected read, record unchanged. Two bits mid-message:
       the message stops, the final count matches the packets sent and the
       record has status ``ECC``
   * - ``ecc_job_table``
     - one bit in every job word before a 5,000-byte job is scheduled: one
       corrected read per packet, READ_RESP geometry, fields and payload
       unchanged. Two bits in a 64 KiB job after three packets, with every
       job slot busy, one more job waiting and source reads in flight: one
       report with ``ECC_RAM_TX_JOB`` and the job index, one READ_ERR
       ``ECC`` with the initiator's fields, the final count equal to the
       packets sent, the slot taken again only after the last source beat of
       the job returned, every other job complete and correct
   * - ``ring_slot_rewrite``
     - a one-descriptor ring at 170-cycle read latency, polled until
       ``DB_HEAD`` passes descriptor 0, then the slot rewritten with
       descriptor 1: no ``DB_HEAD`` of 1 while the read is out, both
       records and packets with their own fields, two descriptor reads
   * - ``ring_reads_out_of_order``
     - the memory swaps the answers of two descriptor reads of one VI:
       ``DB_HEAD`` passes neither before descriptor 0's read returned, and
       both records and packets are correct
   * - ``descriptor_read_fault``
     - descriptor reads answered with fault codes 1, 2 and 3: records
       ``SRC_FAULT`` with the index and zero cookie, opcode and length, no
       packet, then a descriptor without a fault completes
   * - ``write_resend_after_reuse``
     - a resend of a WRITE packet after its entry was taken by the next
       WRITE: one cancel with its tag, no copy, the next WRITE whole
   * - ``job_resend_after_reuse``
     - the same for a READ_RESP of a served job, and a resend of the new
       job's READ_RESP that leaves with its fields and payload
   * - ``read_req_resend_after_done``
     - a READ_REQ resend after its READ completed and the next READ took
       the entry: one cancel, no copy with the new READ's range
   * - ``read_req_resend_after_chunk_reuse``
     - a READ of two chunks held open while 15 one-chunk READs take the
       other read-table indexes and then chunk 0's again: the resend of
       chunk 0's READ_REQ is cancelled, and chunk 1's leaves with chunk 1's
       fields
   * - ``read_req_resend_after_own_chunk_reuse``
     - a READ of 17 chunks whose last chunk opens the first one's index
       again: the resend of the first chunk's READ_REQ is cancelled instead
       of leaving with the last chunk's range and read tag, and the last
       chunk's leaves with its own fields

Goodput measured by the ``goodput`` test under ``make test``: 1,024 payload
beats in 1,089 cycles (94.0% of the data channel, which is 16 beats per 17
cycles).

In ``make test``, ``resend_burst_bound`` keeps 47 cycles of slack on its
closest copy and ``resend_page_fault`` keeps 30 cycles on its closest copy or
cancel. Their 20 WRITE resends share the 14 slots of VC0 while their source
reads take up to 396 cycles.
