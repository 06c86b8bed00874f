kh_pkt packetizer
=================

The packetizer keeps four channels per VI. Each channel owns one line of a
1R1W payload RAM (``NUM_VI * 4`` lines of 512 bits, no ECC, covered by the
packet CRC) and one command word of 96 bits that holds ``CH_DST_VA``, the last
``CH_LAUNCH`` word and the launch count. The command words, the PDID copy of
each VI and the completion code of each channel sit in SECDED RAMs. Only the
channel states and two bits per VI stay in flops.

The unit is split into seven modules, with its types in ``kh_pkt_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kh_pkt``
     - register bus stages B and C, payload RAM and its forward, code RAM,
       counters, ECC report
   * - ``kh_pkt_state``
     - channel state and ``ENABLE`` flops, their write decode and read
       multiplexers
   * - ``kh_pkt_engine``
     - backlog, resend and backlog turns, tags and spare queue, send stage,
       cancel queue, teardown busy counting
   * - ``kh_pkt_send``
     - payload mask and rotation, descriptor and data output queues
   * - ``kh_pkt_cmd``
     - command words, one SECDED RAM per channel, strobe merge
   * - ``kh_pkt_pdid``
     - PDID copy of each VI and its written-since-reset flops
   * - ``kh_pkt_dead``
     - launch time RAM and the deadline sweep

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
     - region decode, reason 5 check, launch check, payload and command word
       read, PDID read and tag taken for a direct launch, code and command
       word read for a status read
   * - C
     - t+2
     - strobe merge and write, PDID merge and write, response, direct launch
       enters the send stage

The ASAP7 macros have no write mask, so every payload or command write is
read-modify-write: the line or word is read in stage B and merged with the
strobes in stage C. We chose this over byte-lane banks because 64 banks of 8
bits would each map onto a whole fakeregfile macro. A write and a read of the
same line in one cycle return old data from the wrapper, so the written line
is forwarded to the next read. A status read fetches the launch count from
the command word.

The read addresses of the payload RAM and the command words drive the address
pins of every tile, which is a heavy load before placement. They are therefore
selected from the stage B region decode and the engine turn alone, not from
the state and ``ENABLE`` lookups that decide whether the read happens. The
two addresses are separate nets, and the payload forward compares the line
before the address multiplexer.

Launch
------

A launch whose channel is not ONGOING, whose VI is enabled and whose command
passes the checks goes straight to the send stage when a tag is at hand and
the output queues have room. It then reaches ``o_desc`` and its first beat at
t+3. Otherwise the channel is put in the backlog (a RAM FIFO of channel
numbers). A direct launch may pass launches waiting in the backlog, because
the backlog and the resend port get the read ports only in cycles that
stage B leaves free. Otherwise two-beat launches at one per cycle would fill
the queues, and the data channel would idle while the backlog waited for the
port. The order in which channels are sent is free, so no rule
is broken. Under unbroken register traffic the backlog and the resends get
their cycles from the register hold below.

Register hold
~~~~~~~~~~~~~

The register bus has no ready of its own, so free cycles are made at the host
port. The engine counts the cycles in which a live resend or a backlog launch
would read (its turn, a tag for a launch, room in the output queues and room
for a cancel) but stage B holds the ports. Work that could not read in a free
cycle does not count, so a backlog head that waits for a tag never holds the
port. After 8 such cycles it raises ``o_rb_hold``, a flop, and keeps it
up until the waiting work has read. ``kh_host_if`` takes no AXI beat in a
held cycle, so stage B is empty three cycles later and the engine reads then.
A resend therefore waits at most 16 cycles for register traffic, and the
three gaps already on their way when it reads serve the work queued behind
it. Register beats keep at least 8 of every 12 cycles while work waits, and
their order and answers are unchanged.

Resends and backlog launches take turns when both wait. The send stage masks
the payload to the size, rotates it to ``VA mod 64`` (offset 0 for a mailbox)
and pushes the descriptor and one or two beats into four-entry output queues.

A bad command (size 0 or above 64, destination VI at or above ``NUM_VI``,
node ``0xFFFF``) sets NACKED with ``BAD_DESC`` and advances the launch count.
A privileged launch on an ONGOING channel, or a launch on a disabled VI,
updates the command line and launches nothing.

Channel state
-------------

Each channel has a 3-bit state in flops. Five values are the states of the
specification. Three more fold local facts into the same bits:

- QUEUED marks a launch waiting in the backlog and reads as ONGOING. A
  backlog entry is sent only if its channel is still QUEUED and its VI is
  live, so a teardown needs no per-channel clear.
- BAD_DESC and ECC read as NACKED with those codes. They are the only codes
  that the packetizer decides itself.

Codes delivered on ``i_done`` go to the code RAM (``NUM_VI * 4`` words of 4
bits), whose only writer is ``i_done``. A status read fetches the code in
stage B and uses it only for ACKED, NACKED and TIMEOUT, which only
``i_done`` can enter, so every used word was written and no written bits are
kept. A status read in the cycle of a completion sees the old state and
ignores the code.

The launch count is zero in the IDLE state, which only reset and ``ENABLE``
rising enter. So ``ENABLE`` rising needs no RAM write.

The states and the ``ENABLE`` bits sit in ``kh_pkt_state``. Every writer is
decoded once into a VI one-hot and a four-bit channel enable that carries its
valid, and each line takes its next state from those enables. When writers
meet on one line, the later one in this list wins:

- completion (``i_done``),
- launch in stage B (ONGOING, QUEUED or BAD_DESC),
- backlog launch (ONGOING),
- ``ENABLE`` rising (IDLE on all four channels of the VI),
- uncorrectable command word in stage C, uncorrectable PDID or command word
  in the send stage, a teardown with ``ecc`` set on an ONGOING or QUEUED
  channel, and the deadline of an ONGOING channel (all ECC).

The deadline is raised only for a line that has no completion in the same
cycle, so a completion and a deadline that meet leave the completion's
state.

A context write with the ``ENABLE`` strobe writes the bit, and a bad PDID in
the send stage or a teardown of the VI clears it, winning over the write.
The reads are plain multiplexers: four on the states (stage B, completion,
resend and backlog head) and six on ``ENABLE``. The states are not written
as indexed assignments in one process, because that gives every line a
priority chain per writer and makes ABC slow on kh_pkt at the large build.

Command words
-------------

The command words sit in ``kh_pkt_cmd``, one ``kh_ram_ecc_1r1w`` per channel
(``OUT_REG`` 0, ``NUM_VI`` words of 96 data bits and 8 check bits). The word
holds the VA in bits 47:0, the ``CH_LAUNCH`` word in bits 79:48 and the launch
count in bits 95:80. Stage B reads it for a command write of a live VI and for
a status read, and the engine reads it with the payload line for a backlog
launch or a resend. The decoded word is merged with the strobes in stage C,
and a direct launch sends the merged word, so the latency stays at t+3.

ENABLE rising writes zero into the four words of the VI in its stage C, using
one write of all four RAMs at the VI address. A command write to a VI that is
not live is dropped without a read. So every word that a used read can reach
was written since reset, and no valid bits are needed:

- a live VI has had ENABLE rise, which wrote its words,
- a status read uses the count only when the channel is not IDLE, and a
  channel leaves IDLE only by a launch, which writes the word.

The write port has three users that never meet. Stage C writes merged words
and the zeros of ENABLE rising, which come from different register beats. The
engine writes zero into a word it finds uncorrectable, and it reads only in
cycles whose stage B beat writes nothing in stage C (the ENABLE rising beat
also holds the engine off). The read port goes to stage B first. The forward
holds the last write, with a VI compare and a channel compare that the zeros
of ENABLE rising skip.

PDID copy
---------

The PDID of each VI sits in a ``kh_ram_ecc_1r1w`` (``OUT_REG`` 0, one
16-bit word per VI) inside ``kh_pkt_pdid``. A direct launch reads it in
stage B, and a backlog launch or a resend reads it with its line. The word is
therefore decoded in the send stage, as the line is.

A context write with both PDID strobes writes the word blind in stage C. A
write of one PDID byte reads the old word in stage B, merges it in stage C
and writes it in the same stage. The send engine yields the read port in that
cycle. A read in the cycle of a write to the same word gets the written word
forwarded, which covers an ``ENABLE`` write followed by launches in the next
beats. Only the last write is forwarded, as the decoded word comes one cycle
after the read.

A flop per VI records whether the word was written since reset. A read of an
unwritten word returns zero and its verdict is ignored, and a byte write to it
merges into zero. The vector is needed because a VI can be enabled without a
PDID strobe, and a read of such a word would see RAM contents left from
before reset.

Per-VI flops
~~~~~~~~~~~~

These are the per-VI flops of the large build (256 VIs, 1,024 channels). The
command words sit in RAM and need none.

.. list-table::
   :header-rows: 1

   * - Flops
     - Bits each
     - Count
   * - channel state
     - 3 per channel
     - 3,072
   * - ``ENABLE``
     - 1 per VI
     - 256
   * - PDID written since reset
     - 1 per VI
     - 256
   * - total
     -
     - 3,584

Port priorities
~~~~~~~~~~~~~~~

- Stage B owns the line and PDID read ports whenever it needs them. The
  register bus has no ready, so the send engine waits, and holds the host
  port when it has waited too long (see Register hold).
- ``i_done`` has no ready and is the only writer of the code RAM. Status
  reads are its only reader.
- Context writes are the only writer of the PDID RAM.
- The command word RAMs follow the rules in Command words. The engine waits
  for stage B on the read port and writes only the zero of an uncorrectable
  word.

ECC errors
----------

Every PDID read is used, so every verdict counts in ``o_ecc``. A code read
counts only when the status shows the code. Reports are registered, one cycle
after the read.

.. list-table::
   :header-rows: 1

   * - Read
     - Action on an uncorrectable word
   * - PDID for a launch
     - nothing is sent, the channel ends NACKED with ``ECC``, ``ENABLE`` of
       the VI is cleared, the report has ``disable_vi`` set. The tag goes to
       a two-entry spare queue and the next launch takes it ahead of a new
       offer
   * - PDID for a resend
     - the resend is cancelled, ``ENABLE`` of the VI is cleared, the report
       has ``disable_vi`` set
   * - PDID for a byte write
     - the write is dropped, so the word stays bad and the next launch of the
       VI finds it. Merging into zero would send packets with a PDID that
       may belong to another domain
   * - code for a status read
     - the code field reads as ``ECC``. The state is in flops and is correct
   * - command word for a launch in stage C, direct or queued
     - nothing is sent, the channel ends NACKED with ``ECC`` in stage C (one
       cycle after the launch decision, as a completion), the word is written
       as zero, launch count included. A direct launch gives its tag to the
       spare queue. A launch that fails the command checks still ends
       ``BAD_DESC``
   * - command word for a backlog launch
     - as above, with the zero written by the engine in the send stage
   * - command word for a resend
     - the resend is cancelled and the word is written as zero. The channel
       stays ONGOING until ``kh_rel`` completes it, which it does after the
       cancel, so the zero word is never sent
   * - command word for a write that does not launch
     - the write is dropped and the word stays bad, so the next launch finds
       it. Merging the bytes into zero would leave a good word with a wrong
       VA
   * - command word for a status read
     - the count field reads as zero
   * - launch time for the deadline sweep
     - the word is written again with the current time, so the deadline
       restarts. Reported with ``0x0B`` and the line

A command word error never disables the VI. The line is written by the user
through its own page, so a bad word says nothing about the privileged context,
and the failure stays with the one channel. Software sees NACKED with ``ECC``
and launches again, writing ``CH_DST_VA`` in full, because the word was set to
zero.

A launch or resend that finds an uncorrectable PDID or command word for a VI
that is no longer live ends as above but reports nothing, because the error
that disabled the VI was reported already or the VI is being torn down.
``ECC_RAM_PKT_CTX`` names the PDID RAM with the VI as index,
``ECC_RAM_PKT_CODE`` (``0x09``) the code RAM and ``ECC_RAM_PKT_CMD``
(``0x0A``) the command words, both with the channel line (VI * 4 + channel)
as index. When two RAMs fail in one cycle, the PDID error is logged ahead of
the command word, and the command word ahead of the code. The count says
two. The launch time RAM (``ECC_RAM_PKT_TIME``, ``0x0B``) is logged last.
Four reads can report in one cycle. A word that a non-launching write left
bad is reported again by the launch that finds it.

Deadline
--------

Every ONGOING channel has a deadline, so that a launch whose tracking word
and owner copy were both lost in ``kh_rel`` still ends. ``kh_pkt_dead``
holds the launch time of each channel in a ``kh_ram_ecc_1r1w`` (``OUT_REG``
0, ``NUM_VI * 4`` words of 24 bits, ``TIME`` bits 31:8, with 6 check bits).
The pointer, the limit register and the read and verdict stages around that
RAM are the common ``kh_deadline_sweep``, which ``kh_tx_dead`` uses as well.
The word is written when the channel becomes ONGOING: by a direct launch in
stage B and by a backlog launch in the engine read cycle. The engine reads
only in cycles that stage B leaves free, and a launch reads in stage B, so
the two writes never meet.

A pointer visits one line per cycle on the RAM's own read port, so a pass
takes ``NUM_VI * 4`` cycles and waits for nothing (the hold and rewind inputs
of the sweep are tied low). The verdict comes a cycle after the read, against
the state and ``ENABLE`` of that cycle. The channel ends NACKED with ``ECC``
when it is ONGOING, its VI is live, no completion for the line comes in the
same cycle, the line was not written in the read cycle, and
``(now - stamp) mod 2^24 > (OP_DEADLINE >> 8) + 1`` in units of 256 cycles.
The ``+ 1`` makes up for the two rounded stamps, so the channel never ends
before ``OP_DEADLINE`` has passed, and it ends at most 512 cycles and one pass
later. A write in the read cycle returns the old word, which is why the
written line is compared and skipped. That channel is visited again a pass
later.

A word is used only for an ONGOING channel, and every way into ONGOING
writes it, so no unwritten word is read for a verdict. A corrected word is
counted. An uncorrectable word is counted, reported with RAM ``0x0B`` and
the line, and written again with the current time, which restarts the
deadline. A launch write takes the port first, and a repair that loses is
found again on the next pass.

Cost, against the flop budget of the large build:

.. list-table::
   :header-rows: 1

   * - Build
     - RAM bits
     - Flops
   * - large (1,024 channels)
     - 30,720 (1,024 words of 30 bits)
     - 68 (pointer and two line stages of 10, limit 24, 6 verdict and
       read bits, 2 more ECC count bits, 6 launch bits of a resend)
   * - small (128 channels)
     - 3,840 (128 words of 30 bits)
     - 59

The deadline keeps no flop per channel or per VI. We chose the RAM over an
epoch count per channel because even two bits per channel would add 2,048
flops in the large build.

The owner number of a packet carries the low 6 bits of the launch count
above the channel, and ``kh_rel`` returns them with every resend. The send
stage compares them with the count of the command word it reads for the
resend and cancels a resend of an earlier launch, so a resend never sends a
later payload under an old tag.

A completion carries no such bits. One that arrives after the deadline has
ended the channel is dropped because the channel is not ONGOING, but one that
arrives after a new launch would end that launch. ``kh_rel`` posts no
completion for an ownerless entry, and the register rule on ``OP_DEADLINE``
makes every other completion come before the deadline, so this needs software
that breaks the rule.

Resend, completion and teardown
-------------------------------

A resend reads the channel line again and sends the same packet with the
resend tag, ``retransmit`` and ``avoid_valid`` set. A resend whose VI is
disabled, or whose channel is not ONGOING, is answered on ``o_cancel``.
Resends from ``kh_rel`` first enter a 24-entry queue, which takes each one in
the cycle it is offered and keeps the low 25 bits of ``TIME`` of that cycle.
The descriptor carries that value as ``req_time``, from which ``kh_net``
judges the copy's age. ``kh_rel`` has at most 24 resends out, so the queue
never refuses one, and the liveness check is made when the resend leaves the
queue.

A dead resend (VI disabled or channel not ONGOING) is cancelled at the head
of the queue even while stage B holds the read ports, because a cancel reads
nothing. A live resend always gets its read, however long the register
traffic lasts (see Register hold).
``i_done`` sets the final state of an ONGOING channel of an enabled VI.

A teardown clears ``ENABLE`` of the VI. Packets that already hold a tag are
still sent and are fenced by ``kh_rel``. A teardown with ``ecc`` set also
ends every ONGOING or QUEUED channel of the VI as NACKED with ``ECC`` in the
pulse cycle, overriding a completion of the same cycle.

``o_td_busy`` stays high until every packet, cancel and backlog entry queued
at the time of the teardown has left. Waiting for the backlog entries means
that no stale entry is left when the VI is enabled again. A packet of the VI
in the output queues holds a tag but reaches ``kh_rel`` only when ``kh_fmt``
takes its descriptor, which can be long after the teardown while VC0 is
full. ``o_td_busy`` therefore also goes to ``kh_rel`` as a hold, and the
tracker fences and counts the launches that arrive while it lasts.

Synthesis
---------

Each payload address bit drives 64 tile pins (320 fF). Before placement the
net hangs on the single gate that ABC sizes for a light load, so setup of
kh_pkt is judged only after the electrical repair of ``repair_design``, run
without wire load, as ``make synth`` does for the whole block. The synthesis
notes give the figures of kh_pkt in ``make synth`` and those of its laid-out
submodules in ``make pnr``.

Verification
------------

``dv/tests/unit/pkt`` runs a register bus model, a tag source and a sink with
random backpressure at ``NUM_VI`` 32 and 256. The reference model decides
each request in its stage B cycle, so a teardown pulse stops the request it
meets. ECC errors are injected by flipping bits of the RAM model array, and
the model knows which words are bad.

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
     - pass
   * - PDID byte writes into an unwritten word and ``ENABLE`` followed by
       launches in the next beats, byte writes of another VI between backlog
       launches, teardown and ``ENABLE`` with a new PDID
     - pass
   * - teardown pulse between the launches that follow ``ENABLE``, plain and
       with ``ecc``
     - pass
   * - single-bit PDID error: corrected and counted on four launches and two
       resends, packets unchanged
     - pass
   * - double-bit PDID error found by a launch, a resend and a byte write,
       ``ecc`` teardown, tag reuse
     - pass
   * - command words never written since reset read by status reads, writes
       to a disabled VI and partial VA writes, no report. Single-bit command
       word error corrected and counted on status reads, launches that take
       the VA from the stored word, resends and a backlog launch, packets
       unchanged
     - pass
   * - double-bit command word error found by a direct launch, a VA write, a
       status read, a bad command, a resend and a backlog launch, reported
       with ``0x0A`` and the line, no teardown, tag reuse, relaunch sent
     - pass
   * - deadline (``OP_DEADLINE`` 1,500): channels with no completion end
       NACKED ``ECC`` more than ``OP_DEADLINE`` after the store and within
       ``OP_DEADLINE + 2 * 256 + 4 * NUM_VI + 4``, completed channels keep
       their state, late completions are dropped, a resend of the ended
       launch is cancelled and the relaunch completes normally
     - pass
   * - a completion in the cycle of the deadline verdict wins, and one a
       cycle after it is dropped
     - pass
   * - launch time words: one bad bit corrected at each visit, two reported
       once with ``0x0B`` and the line and the deadline restarted
     - pass
   * - a resend held by a status read or payload write in every cycle is
       cancelled ``DRAIN / 2 + 1`` to ``DRAIN / 2 + 8`` cycles after its
       offer, nothing sent, the channel still ONGOING
     - pass

kh_pkt writes no error log records.
