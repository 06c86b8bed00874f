kh_pkt packetizer
=================

The packetizer keeps four channels per VI. Each channel owns one line of a
1R1W RAM (``NUM_VI * 4`` lines of 608 bits) that holds the 64-byte payload,
``CH_DST_VA``, the last ``CH_LAUNCH`` word and the launch count. Channel state
and status code, the backlog flags and the per-VI ``ENABLE`` and ``PDID``
copies sit in flops.

Register bus pipeline
---------------------

Every request goes through three stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - A
     - t
     - request registered
   * - B
     - t+1
     - region decode, reason 5 check, launch check, line read, tag taken for a direct launch
   * - C
     - t+2
     - strobe merge and line write, response, direct launch enters the send stage

The ASAP7 macros have no write mask, so every payload or command write is
read-modify-write: the line is read in stage B and merged with the strobes in
stage C. We chose this over byte-lane banks because 64 banks of 8 bits would
each map onto a whole fakeregfile macro. A write and a read of the same line
in one cycle return old data from the wrapper, so the written line is
forwarded to the next read. A status read uses the same read to fetch the
launch count.

Launch
------

A launch whose channel is not ONGOING, whose VI is enabled and whose command
passes the checks takes a tag in stage B when the backlog is empty, a tag is
offered and the output queues have room. It then reaches ``o_desc`` and its
first beat at t+3. Otherwise the channel is put in the backlog (a RAM FIFO of
channel numbers, one entry per channel at most). The backlog and the resend
port share the RAM read port whenever stage B does not use it, and take turns
when both wait. The send stage masks the payload to the size, rotates it to
``VA mod 64`` (offset 0 for a mailbox) and pushes the descriptor and one or two
beats into four-entry output queues.

A bad command (size 0 or above 64, destination VI at or above ``NUM_VI``,
node ``0xFFFF``) sets NACKED with ``BAD_DESC`` and advances the launch count.
A privileged launch on an ONGOING channel, or a launch on a disabled VI,
updates the command line and launches nothing.

Resend, completion and teardown
-------------------------------

A resend reads the channel line again and sends the same packet with the
resend tag, ``retransmit`` and ``avoid_valid`` set. A resend whose VI is
disabled, or whose channel is not ONGOING, is answered on ``o_cancel``.
``i_done`` sets the final state of an ONGOING channel of an enabled VI.
Teardown clears ``ENABLE`` and the backlog flags of the VI. Packets that
already hold a tag are still sent and are fenced by ``kh_rel``.
``o_td_busy`` stays high until every packet and cancel queued at the time of
the teardown has left.

Verification
------------

``dv/tests/unit/pkt`` runs a register bus model, a tag source and a sink with
random backpressure at ``NUM_VI`` 32 and 256.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - launches with partial strobes, status reads, reason 5, completions
     - pass
   * - bad commands, latency t+3
     - pass
   * - resends, teardown cancels, reset in mid-traffic
     - pass
   * - one-beat launches, one per cycle, no data bubble
     - pass
   * - payload and command interleaved, two-beat packets, no data bubble
     - pass
   * - command-only launches, one per cycle, two-beat packets, no data bubble
     - expected failure (known issue)

The last case idles the data channel for about six cycles, because the output
queues fill and the backlog waits for the read port that the command writes
hold. kh_pkt writes no error log records.
