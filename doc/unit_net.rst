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

Paths
-----

``o_path_id`` is combinational. Paths that are enabled and not failed are
used round-robin from a pointer that moves past the chosen path on
``i_path_req``. The avoided path is skipped when another usable path exists,
and every enabled path is used when all of them have failed.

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

RX
--

Received flits are registered, then written into a 64-entry ``kh_fifo_ram``
per VC with the arrival time of their head. A flit reaches ``o_rx_valid`` two
cycles after it was on ``i_rx_*`` when its buffer is empty. A credit is
returned one cycle after each flit leaves a buffer. An assertion checks that
no flit arrives at a full buffer.

``i_vc1_hold`` comes from ``kh_rel`` when its answer queue has room only for
the answers already past ``kh_net``. While it is high no new VC1 flit is
offered to ``kh_fmt``, so no VC1 credit returns and the fabric stops sending
on VC1 once its credits run out. A flit that was offered and not taken in the
previous cycle stays offered, because ``kh_fmt`` expects an offer to be held.
VC0 is not affected. The hold can stop a packet between its flits.

Verification
------------

``dv/tests/unit/net`` runs at ``NUM_PATH`` 4 and 16 against a fabric partner
model with a 24-cycle credit round trip and credit holds. All eight tests pass
(about 60 s for both builds, Verilator builds included):
random traffic on the three streams with reset in mid-traffic (framing,
contiguity, credits, order, departures, counters), answer priority and
alternation, TX latency, the mailbox stop at ages ``L-W-H-1``, ``L-W-H`` and
``L-W-H+1`` and behind held credits, path spray and health against a Python
model, the RX buffers with random ready, latency and credit return, and the
VC1 hold.

``rx_vc1_hold`` sends random packets on both VCs with random ready and holds
VC1 three times for 300 cycles. During each hold at most one VC1 flit leaves
(one offered before the hold), at most one VC1 credit returns, the partner
runs out of VC1 credits and more than 100 VC0 flits pass. VC1 resumes after
each hold. Short holds on random cycles follow until the buffers drain, every
flit arrives in order and both VCs end with all 64 credits.

``tx_quiet_after_reset`` resets in mid-traffic and offers packets in the first
cycle after reset. It checks that a tracked VC0 head leaves in exactly cycle
``DRAIN`` (300 and 17), a tracked VC1 head no earlier, and an answer and an
untracked VC1 packet at once. It also covers ``DRAIN`` from 0 to 4, ``DRAIN``
lowered from 5000 to 90 during the quiet time, and a held mailbox copy whose
age at cycle ``DRAIN`` is ``L-W-H-1``, ``L-W-H`` (both sent) and ``L-W-H+1``
(dropped as expired). The other tests run with ``DRAIN`` 0.
