kh_net fabric port
==================

kh_net owns the TX side of the fabric port (VC arbitration, credits, the
mailbox retry stop), path choice and path health, and the RX ingress buffers.

TX
--

Each stream (answers, VC0 data, VC1 data) enters a two-entry flop FIFO, and
the arbiter picks one flit per cycle from the FIFO heads into the output
register, so a head offered at cycle t leaves at t+2 on an idle port. A
packet starts only when its VC holds credits for ``nflits``, and those credits
are reserved when its head leaves. The rest of the packet then follows without
another check. Credits start at 64 per VC.

Answers go first, but only when VC1 is not inside a data packet. Otherwise
VC0 and VC1 data flits alternate when both are ready.

After reset no tracked packet (``side.tracked``) leaves for ``DRAIN``
cycles. Counting the first cycle after reset as cycle 0, a tracked head is held
at the arbiter while its departure would fall before cycle ``DRAIN``, so a
tracked packet offered in cycle 0 leaves in cycle ``DRAIN`` (in cycle 2 when
``DRAIN`` is below 2). The count is compared with ``i_cfg.drain`` as it stands
each cycle, so lowering the register shortens the quiet time. Once the quiet
time has ended, raising ``DRAIN`` does not start it again. Answers and
untracked packets are not held, but an untracked packet queued behind a held
tracked one in the same stream waits with it. An expired mailbox copy is still
dropped while held, because it never reaches the port, and a held copy is
judged on its age at its real departure.

For a tracked mailbox copy that is not the first, the deadline
``first_time + L - W - H`` is computed as the head enters its FIFO. A head
picked at cycle a leaves at a+1, so the copy is dropped when a is at or past
the deadline. A dropped packet is consumed from the stream without using the
port and is reported on ``o_depart`` with ``expired`` set. Every tracked
packet sent reports ``o_depart`` with the cycle its head flit leaves.

Copy age bound
~~~~~~~~~~~~~~

Every tracked copy, first or later, on VC0 and VC1, must leave within
``DRAIN / 2`` cycles of its request. The side carries the request time as the
low 25 bits of ``TIME`` (``req_time``). ``kh_fmt`` stamps a first copy with
its launch cycle, and a resend keeps the cycle in which its launcher took the
request from ``kh_rel``, which is one cycle after ``kh_rel`` posted it,
because both launchers take every resend at once. A register holds the
current cycle less ``DRAIN / 2`` modulo 2^25, made from ``DRAIN`` as it
stands, and a head picked in a cycle in which that value is at or past its
``req_time`` is dropped like an expired mailbox copy. The packet is consumed
without using the port or a credit, and ``o_depart`` reports it as a
departure with ``expired`` clear, so ``kh_rel`` takes the copy as lost in the
fabric and sends the packet again after its timeout.
Only the mailbox retry stop sets ``expired``, and ``MBX_EXPIRED`` counts only
those drops.

We report a plain departure rather than an expired copy for two reasons.
``kh_rel`` acts on an expired report only for an entry in RESEND, so an
expired first copy would leave its entry waiting for a departure that never
comes. And an expired later copy ends its packet with TIMEOUT at once, so a
credit hold longer than ``D / 2`` would fail operations that a retry
completes. As a departure the drain also counts from the drop, which can
only delay a completion.

We chose ``D / 2`` because it needs no register beyond ``DRAIN``. When
``kh_rel`` loses a tracking word it writes the packet back as DRAIN with
status ``ECC`` and a deadline ``D`` ahead, at an event that comes after every
request of the packet. A copy that leaves does so at most ``D / 2`` after its
request, and it is written at the receiver ``W + H + M`` later. Software keeps
``D > 2 * (W + H + M)``, so the write lands before the completion. The bound
does not rely on ``kh_rel`` seeing the departure during the drain. A WRITE or
READ_RESP resend spends one source read of its age inside ``kh_tx``, which is
why M in that rule covers reads as well as writes.

The modulo compare is exact while a copy is younger than 2^24 cycles (about
42 ms at 400 MHz). ``DRAIN`` is 24 bits, so the bound is below 2^23, and a
head that waits at the arbiter is judged in every cycle, so it is dropped as
soon as it passes the bound. A copy is judged wrongly only when it spends
more than 2^24 cycles inside the launchers and ``kh_fmt`` before it reaches
``kh_net``, for example after source reads that fault again and again with
long backoffs. We accept this, since the path already waits for
``BACKOFF_BASE`` times up to ``2^BACKOFF_MAX`` per fault.

A first copy held by the quiet time after reset must not be dropped when the
quiet time ends. A second flag (``grace_r``) stays high until
``DRAIN + DRAIN / 2`` cycles after reset, and no copy is dropped for its age
while it is high. Only a first copy can wait through the quiet time, because
a resend needs a departure, so this counts its age from the end of the quiet
time and spares no resend that is past the bound.

The departure check adds a 25-bit subtract on the arbiter path, parallel to
the 32-bit subtract of the mailbox stop. The cycle less the bound and the
grace limit are registered.

Paths
-----

``o_path_id`` is combinational. Paths that are enabled and not failed are
used round-robin from a pointer that moves past the chosen path on
``i_path_req``. The avoided path is skipped when another usable path exists,
and every enabled path is used when all of them have failed. A path in PROBE
is taken before the round robin, lowest ID first, while some enabled path is
not failed.

.. list-table::
   :header-rows: 1

   * - State
     - Entered
     - Left
   * - OK
     - reset, answer during PROBING
     - ``PATH_FAIL_CNT`` timeouts in a row
   * - FAILED
     - failure, timeout during PROBING
     - after ``PATH_HOLDDOWN`` cycles
   * - PROBE
     - end of hold-down
     - next path request that may use it
   * - PROBING
     - probe sent
     - answer or timeout

A report is judged on the state before the cycle it arrives in, so a timeout
that arrives in the cycle the probe is chosen does not fail the probe. Each
failure pulses ``PATH_FAILED`` and logs a ``LOG_PATH_FAILED`` record with the
path in the tag field.

The avoided path is the late input. It comes from the descriptor queue of
``kh_tx`` through the descriptor pick of ``kh_fmt``, and ``o_path_id`` goes
back into the head of the packet and the CRC engine of its ring in the same
cycle. The searches therefore run on the pointer, the path states and
``PATH_ENABLE`` alone. The round robin finds the first two usable paths from
the pointer, and the probe search the two lowest enabled paths in PROBE. The
avoided path only selects the second of a pair when it equals the first,
which gives exactly the choice of a search that leaves it out. With the
whole search behind ``i_path_avoid``, the loop through ``kh_fmt`` and
``kh_net`` would miss the clock at the large build.

``PATH_ENABLE`` comes in on ``i_cfg``, so the whole search still lies
between ``i_cfg`` and ``o_path_id``. In the block ``i_cfg`` comes from the
register flops of ``kh_host_if``, so it arrives early. The synthesis notes
give the figures of ``kh_net`` in ``make synth`` and ``make pnr``.

RX
--

Received flits are registered and stored with the arrival time of their
head. VC0 has a 64-entry ``kh_fifo_ram``. VC1 has two queues in one 64-slot
buffer (``kh_net_vc1_ingress``): one for ACK and NACK packets and one for
everything else, so an answer is never stuck behind a READ_RESP or READ_ERR
that ``kh_rx`` has no slot for. A VC1 head is classed by its opcode, and the
flits after it follow its class until the next head. Flits that come before
the first head after reset go to the data queue.

In ``kh_net_vc1_ingress`` each queue is a ``kh_fifo`` of slot numbers in
front of a two-entry output buffer, as in ``kh_fifo_ram``. A flit is written
into the lowest free slot (``kh_first_set`` over a 64-bit free mask), and the
slot is freed when it is read back. A flit skips the RAM when its queue has
nothing in the RAM and room in its output buffer. The one read port of the
``kh_ram_1r1w`` serves the answer queue first, and the data queue in any cycle
the answer queue does not need it. The two queues offer their flits to
``kh_fmt`` on ``o_rx_*[1]`` and ``o_rx_answer_*``.

A flit reaches ``o_rx_valid`` or ``o_rx_answer_valid`` two cycles after it
was on ``i_rx_*`` when its queue is empty. A credit is returned one cycle
after each flit leaves a buffer, one per VC per cycle. The two VC1 queues can
each give up a flit in the same cycle, and the second credit then waits in a
count of owed credits and is returned in a later cycle. The count stays
below 64, because the buffer and the owed credits together never hold more
than the partner's 64 flits. A slot is held only while the flit is in the
RAM, and credits return only as flits leave the output buffers, so a legal
partner always finds a free slot. Assertions check both.

We accept that a truncated data packet followed only by answers stays open
in ``kh_fmt`` until the next VC1 data head closes it, because answers do not
pass through the data pipeline. It is then counted as ``RX_BAD_FRAMING``
and gets verdict 0.

The valid flag of the input register is reset by ``i_rx_rst_n``, which kh_nic
ties to its reset port, while the rest of the unit takes kh_nic's registered
copy. The register therefore leaves reset a cycle before the buffers and
keeps a flit that arrives in the first cycle with the port's reset high.

``i_vc1_hold`` comes from ``kh_rel`` when its answer queue has room only for
the answers already past ``kh_net``. While it is high no new flit of either
VC1 queue is offered to ``kh_fmt``, so no VC1 credit returns for a flit taken
during the hold and the fabric stops sending on VC1 once its credits run out.
A flit that was offered and not taken in the previous cycle stays offered,
because ``kh_fmt`` expects an offer to be held, so at most one flit per
queue leaves during a hold. Only the answer queue feeds ``kh_rel``, so a
data flit that leaves during a hold does not enter its count of answers past
``kh_net``. VC0 is not affected. The
hold can stop a packet between its flits.

Verification
------------

``dv/tests/unit/net`` runs at ``NUM_PATH`` 4 and 16 against a fabric partner
model with a 24-cycle credit round trip and credit holds. The ten tests cover
random traffic on the three streams with reset in mid-traffic (framing,
contiguity, credits, order, departures, counters), answer priority and
alternation, TX latency, the mailbox stop at ages ``L-W-H-1``, ``L-W-H`` and
``L-W-H+1`` and behind held credits, the copy age bound, path spray and
health against a Python model, the RX buffers with random ready, latency and
credit return, answers passing held VC1 data, and the VC1 hold. The RX model
queues VC1 flits by the opcode of their head, and checks order per queue.
All ten pass at both builds. Unless a test
sets it, ``DRAIN`` is 0 during
each reset, so the quiet time ends at once, and 2^22 from the second cycle
after it, so the age bound stays out of the way.

``tx_age_bound`` runs with ``DRAIN`` 400. On an idle port it offers tracked
3-flit copies on VC0 and VC1 whose age at departure is 199, 200, 201 and 240,
each followed by an untracked packet, and first copies on VC0 at the same
ages. The first two of each set leave, the others are dropped, every one
reports a departure in the same cycle with ``expired`` clear, and the packet
behind each one leaves whole. Then every VC0 credit is
held: a tracked copy at the head is dropped at age 201 while no credit has
returned, and the copy behind it, offered 51 cycles later, leaves once
credits return, at an age between 161 and 200. ``MBX_EXPIRED`` stays zero.

``rx_answers_pass_held_data`` takes no VC1 data flit while three 17-flit
READ_RESP-like packets, twelve one-flit ACKs and NACKs and short data packets
between them arrive. Every answer leaves two cycles after it arrived, in
order, no data flit leaves, and the partner holds exactly the credits of the
waiting data flits. Mixed traffic then drains in order with every credit
back.

``rx_vc1_hold`` sends random packets on both VCs with random ready and holds
VC1 three times for 300 cycles. During each hold at most one flit of each VC1
queue leaves (one offered before the hold), no VC1 credit returns beyond
those flits and the credits owed when the hold began, the partner runs out
of VC1 credits and more than 100 VC0 flits pass. VC1 resumes after
each hold. Short holds on random cycles follow until the buffers drain, every
flit arrives in order and both VCs end with all 64 credits.

``tx_quiet_after_reset`` resets in mid-traffic and offers packets in the first
cycle after reset. It checks that a tracked VC0 head leaves in exactly cycle
``DRAIN`` (300 and 17), a tracked VC1 head no earlier, and an answer and an
untracked VC1 packet at once. It also covers ``DRAIN`` from 0 to 4, ``DRAIN``
lowered from 5000 to 90 during the quiet time, and a held mailbox copy whose
age at cycle ``DRAIN`` is ``L-W-H-1``, ``L-W-H`` (both sent) and ``L-W-H+1``
(dropped as expired). The tracked copies in this test wait through the whole
quiet time, longer than ``DRAIN / 2``, and none is dropped for its age.
