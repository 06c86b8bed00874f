Khabarovsk-NIC interface specification
======================================

Khabarovsk-NIC connects one processor chiplet to a scale-out fabric. Software
on the host drives it through one AXI4 slave, the NIC reads and writes host
memory through one AXI4 master with ACE-Lite signals, and packets leave and
arrive on one credit-based flit port with two virtual channels. Everything
runs on one clock (400 MHz target) with one synchronous active-low reset.

This document specifies what is seen at these ports and in the registers. A
reference model and the tests are written from it alone. Where it states a
number, verification uses that number. Names in ``CAPITALS`` are registers,
fields and codes defined here, with the same names in ``kh_pkg`` and in the
software header ``include/kh_nic_regs.h``.

Builds
------

The design has one parameter set per build. Both builds share every width,
format and register offset.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Meaning
   * - ``NUM_VI``
     - 256
     - 32
     - virtual interfaces (VIs)
   * - ``NUM_TRACK``
     - 1,024
     - 128
     - tracked packets in flight
   * - ``NUM_PATH``
     - 16
     - 4
     - fabric paths
   * - ``NUM_DEDUP``
     - 4,096
     - 512
     - mailbox dedup entries (4 ways)
   * - ``NUM_MSG``
     - 128
     - 32
     - active RDMA messages
   * - ``NUM_RCHUNK``
     - 64
     - 16
     - local read chunks in flight
   * - ``NUM_SERVED``
     - 64
     - 16
     - served read jobs

Fixed widths: node ID 16 bits, VI 8 bits, PDID 16 bits, ASID 16 bits, virtual
address (VA) 48 bits, incarnation 16 bits, memory AXI ID 5 bits.

The specification assumes two environment figures, and the performance
targets are measured at them: a memory read latency of up to 200 cycles from
AR to the first R beat, and a fabric credit round trip of up to 24 cycles.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - the only clock, for host, memory and fabric
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low. ``i_rst_n`` must be held low for at
       least two consecutive cycles.

Host slave
~~~~~~~~~~

A 512-bit AXI4 slave, ports ``i_s_*`` and ``o_s_*``. Only the signals below
exist. AxLOCK, AxCACHE, AxQOS and AxREGION are not used by the NIC and are
left at the interconnect.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
     - Notes
   * - AW
     - ``awvalid awready awid[7:0] awaddr[31:0] awlen[7:0] awsize[2:0] awburst[1:0] awprot[2:0]``
     - ``awprot[0]`` set marks a privileged access
   * - W
     - ``wvalid wready wdata[511:0] wstrb[63:0] wlast``
     -
   * - B
     - ``bvalid bready bid[7:0] bresp[1:0]``
     - OKAY or SLVERR
   * - AR
     - ``arvalid arready arid[7:0] araddr[31:0] arlen[7:0] arsize[2:0] arburst[1:0] arprot[2:0]``
     -
   * - R
     - ``rvalid rready rid[7:0] rdata[511:0] rresp[1:0] rlast``
     - OKAY or SLVERR per beat

The slave accepts INCR, FIXED and WRAP bursts and narrow transfers. Each beat
is an access to the 64-byte line that holds its address, with the beat's byte
strobes for a write. Only address bits 20:0 are decoded. Bits 31:21 are
ignored, so the 2 MiB window repeats. Responses of one kind are returned in
the order the requests were accepted, whatever their IDs. A write burst gets
SLVERR in B when any of its beats was refused, and the beats that were not
refused take effect. A read beat that is refused returns zero data with
SLVERR.

Memory master
~~~~~~~~~~~~~

A 512-bit AXI4 master with ACE-Lite signals, ports ``o_m_*`` and ``i_m_*``.
Addresses are virtual. The system MMU translates them with the ASID carried
on AxUSER.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
     - Value driven by the NIC
   * - AW
     - ``awvalid awready awid[4:0] awaddr[47:0] awlen[7:0] awsize[2:0] awburst[1:0] awlock awcache[3:0] awprot[2:0] awqos[3:0] awdomain[1:0] awsnoop[2:0] awbar[1:0] awuser[15:0]``
     - size 6 (64 bytes), INCR, lock 0, cache ``4'b1111``, prot ``3'b010``, domain ``2'b01`` (inner shareable), snoop WriteUnique ``3'b000`` or WriteLineUnique ``3'b001``, bar 0, user = ASID
   * - W
     - ``wvalid wready wdata[511:0] wstrb[63:0] wlast``
     -
   * - B
     - ``bvalid bready bid[4:0] bresp[1:0] buser[1:0]``
     - ``bready`` is held high
   * - AR
     - ``arvalid arready arid[4:0] araddr[47:0] arlen[7:0] arsize[2:0] arburst[1:0] arlock arcache[3:0] arprot[2:0] arqos[3:0] ardomain[1:0] arsnoop[3:0] arbar[1:0] aruser[15:0]``
     - as AW, snoop ReadOnce ``4'b0000``
   * - R
     - ``rvalid rready rid[4:0] rdata[511:0] rresp[1:0] rlast ruser[1:0]``
     - ``rready`` is held high

Rules at this port:

- Every address is 64-byte aligned and every burst is INCR of 64-byte beats.
  No burst crosses a 4 KiB boundary, and no burst is longer than 16 beats.
- At most 32 reads and 32 writes are outstanding. IDs are reused only after
  their response. Responses may return in any order across IDs.
- WriteLineUnique is used only for a burst whose every beat has all 64
  strobes set. Every other write is WriteUnique.
- ``awqos`` and ``arqos`` are 1 for the control class (descriptor fetches,
  mailbox slots, CQ records) and 0 for bulk data.
- W beats of a burst are sent on consecutive cycles once the first is
  accepted, unless ``wready`` is low. ``AWVALID`` is raised no later than the
  ``WVALID`` of the burst's first beat. W bursts are sent in AW order, and an
  AW can be sent while the W beats of earlier bursts are still to come.
- ``ruser`` and ``buser`` carry the SMMU's fault code: 0 none, 1 page fault,
  2 permission fault, 3 other. A response of SLVERR or DECERR with code 0 is
  taken as code 3. For a read, the code of any beat of a burst applies to the
  whole burst. For a write, the code in B applies to the whole burst, and the
  NIC makes no assumption about which of its beats landed.

Fabric port
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_tx_valid``
     - out
     - 1
     - a flit is sent this cycle
   * - ``o_tx_vc``
     - out
     - 1
     - its virtual channel
   * - ``o_tx_head``, ``o_tx_tail``
     - out
     - 1 each
     - first and last flit of a packet (both set on a one-flit packet)
   * - ``o_tx_data``
     - out
     - 512
     - flit
   * - ``i_tx_credit``
     - in
     - 2
     - bit v returns one credit for VC v
   * - ``i_rx_valid``, ``i_rx_vc``, ``i_rx_head``, ``i_rx_tail``, ``i_rx_data``
     - in
     - as TX
     - received flit
   * - ``o_rx_credit``
     - out
     - 2
     - bit v returns one credit for VC v to the link partner

There is no ready signal. The NIC sends a flit on VC v only while it holds a
credit for VC v, one credit per flit. It starts with 64 credits per VC after
reset and starts a packet only when it holds credits for every flit of it. The
link partner may send up to 64 flits per VC beyond the credits returned, and
the NIC returns a credit for each flit as it leaves the NIC's ingress buffer.
At most one credit per VC is returned in a cycle, so when two VC1 flits leave
together the second credit follows in a later cycle.
Flits of the two VCs may interleave at flit level in both directions. Within
one VC the flits of a packet are contiguous. On the TX side an ACK or NACK
goes first, unless VC1 is inside a data packet, and otherwise data flits of
VC0 and VC1 alternate while both VCs have one ready with credits.

The fabric may drop, reorder or corrupt a packet but never delivers one
twice, and the drain rule under Reliability is safe only under that.

VC0 carries WRITE, MBX and READ_REQ. VC1 carries READ_RESP, READ_ERR, ACK and
NACK, so acknowledgements never wait behind requests. The NIC never makes VC1
input wait for VC1 output. Answers (ACK and NACK) are taken from the VC1
ingress buffer as they arrive, one per cycle, also while READ_RESP or
READ_ERR packets wait in it for the NIC's memory writes, and none is dropped
inside the NIC. While the NIC's answer queue is near full it takes no VC1 flit and so
returns no VC1 credit. Processing an answer never waits on VC1 output, so
the hold ends within a few cycles.

Reset
-----

The whole NIC is one reset domain. While ``i_rst_n`` is low every valid and
ready output is low, ``o_rx_credit`` is zero and every other output is at a
known value. The valid and ready outputs and ``o_rx_credit`` follow
``i_rst_n`` itself, so they are low from the fall of ``i_rst_n``, also when
it falls between clock edges.

``i_rst_n`` is registered inside the NIC, so the logic behind every port
leaves reset one cycle after ``i_rst_n`` rises. In the first cycle with
``i_rst_n`` high every ready output of the host slave is low and no valid
output is high, and a flit that the link partner sends in that cycle is
taken. From the second cycle with ``i_rst_n`` high the NIC may accept a
transfer on any port (AW, W or AR on the host slave, a flit on the fabric
port). That second cycle is the first cycle after reset wherever this
document counts cycles from reset. After reset:

- every VI is disabled and every channel is IDLE,
- global registers hold the reset values given below,
- counters are zero and the error log is empty,
- the NIC holds 64 credits per VC for its link partner,
- every table (tracking, dedup, read, served, message) is empty.

The memory interconnect and the fabric link partner are reset with the NIC. A
response for a transaction issued before reset is never delivered after it,
and flits in flight on the link are lost. Peers that were not reset keep
running. They see the reset NIC's packets stop, and the incarnation rule below
keeps answers from before the reset from matching anything after it.

Software must write a new ``INCARNATION`` after each reset of the NIC, before
enabling a VI. Mailbox packets that arrive after reset are dropped without an
answer until ``LIFETIME`` cycles after the first write of ``LIFETIME`` since
reset (counter ``MBX_QUIET_DROP``), so a retry of a message that was delivered
before the reset is never enqueued again. The period is counted with the value
that this first write leaves in ``LIFETIME``, and a later write of
``LIFETIME`` does not move its end.

Host window
-----------

The host window is 2 MiB. The user area holds one 4 KiB page per VI, and the
privileged area starts at ``0x100000``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Content
     - Access
   * - ``0x000000 + VI * 0x1000``
     - 4 KiB
     - user page of the VI
     - user or privileged
   * - ``0x100000 + VI * 0x40``
     - 64 B
     - context line of the VI
     - privileged
   * - ``0x108000``
     - 4 KiB
     - global registers
     - privileged
   * - ``0x109000``
     - 4 KiB
     - teardown control
     - privileged
   * - ``0x10A000``
     - 4 KiB
     - error log
     - privileged
   * - ``0x10B000``
     - 4 KiB
     - event counters
     - privileged

Registers are 64-bit words, little-endian, named by their byte offset. A
field that is not listed reads as zero and ignores writes. A write with
strobes on part of a register updates only the written bytes, except where a
rule below says otherwise.

User page
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x000 + C * 0x100``
     - ``CH_PAYLOAD``
     - write only, reads zero
     - 64-byte payload line of channel C (C = 0..3)
   * - ``0x040 + C * 0x100``
     - ``CH_DST_VA``
     - write only, reads zero
     - bits 47:0 destination VA
   * - ``0x048 + C * 0x100``
     - ``CH_LAUNCH``
     - write only, reads zero
     - bits 15:0 destination node, 23:16 destination VI, 30:24 size in bytes
       (1 to 64), 31 mailbox (1) or memory (0)
   * - ``0x080 + C * 0x100``
     - ``CH_STATUS``
     - read only
     - bits 2:0 state, 15:8 status code, 31:16 launch count
   * - ``0x400``
     - ``DB_TAIL``
     - read and write
     - descriptor ring tail, 32-bit free-running count. A write below the
       last value withdraws the descriptors past it whose fetch has not
       started, with no CQ record. A later write past them fetches them as
       they then stand
   * - ``0x408``
     - ``DB_HEAD``
     - read only
     - descriptors fetched, 32-bit free-running count
   * - ``0x440``
     - ``MBX_HEAD``
     - read and write
     - mailbox slots consumed by software, 32-bit free-running
   * - ``0x448``
     - ``MBX_TAIL``
     - read only
     - published mailbox tail, 32-bit free-running
   * - ``0x480``
     - ``CQ_HEAD``
     - read and write
     - CQ records consumed by software, 32-bit free-running
   * - ``0x488``
     - ``CQ_TAIL``
     - read only
     - published CQ tail, 32-bit free-running

``CH_DST_VA`` and ``CH_LAUNCH`` share the command line at ``0x040``, and the
payload line and the command line can each be written by one 64-byte store.

Privileged context line
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Field
     - Content
   * - ``0x00``
     - ``CTX_CTRL``
     - bit 0 ``ENABLE``, bits 31:16 ``PDID``, bits 47:32 ``ASID``
   * - ``0x08``
     - ``CTX_DESC_BASE``
     - descriptor ring base VA, bits 47:6 (64-byte aligned)
   * - ``0x10``
     - ``CTX_SIZES``
     - bits 4:0 ``DESC_LOG2``, 12:8 ``MBX_LOG2``, 20:16 ``CQ_LOG2`` (ring
       entries as a power of two, 0 to 16). Software must keep ``DESC_LOG2``
       and ``MBX_LOG2`` at 16 or below.
   * - ``0x18``
     - ``CTX_MBX_BASE``
     - mailbox ring base VA, bits 47:6
   * - ``0x20``
     - ``CTX_CQ_BASE``
     - CQ ring base VA, bits 47:5

The context line of a VI may be written only while the VI is disabled and no
teardown of it is in progress. Writing ``ENABLE`` as 1 enables the VI with
the fields of the line as they stand after that write. Enabling sets the VI's
ring counters (``DB_TAIL``, ``DB_HEAD``, ``MBX_HEAD``, ``MBX_TAIL``,
``CQ_HEAD``, ``CQ_TAIL``) to zero and every channel of the VI to IDLE with a
launch count of zero. It also sets ``CH_DST_VA`` and ``CH_LAUNCH`` of every
channel of the VI to zero, and a write to a command line while its VI is
disabled has no effect. A VI is disabled only by a teardown.

Global registers
~~~~~~~~~~~~~~~~

Times are in clock cycles.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Reset
     - Content
   * - ``0x000``
     - ``NODE_ID``
     - 15:0
     - 0
     - this node's ID
   * - ``0x008``
     - ``INCARNATION``
     - 15:0
     - 0
     - this node's incarnation
   * - ``0x010``
     - ``TIMEOUT``
     - 23:0
     - 16384
     - retransmission timeout
   * - ``0x018``
     - ``BACKOFF_BASE``
     - 23:0
     - 4096
     - first backoff after NACK FAULT, FULL or BUSY
   * - ``0x020``
     - ``BACKOFF_MAX``
     - 3:0
     - 4
     - largest backoff shift
   * - ``0x028``
     - ``RETRY_LIMIT``
     - 3:0
     - 8
     - attempts per packet, including the first (1 to 15)
   * - ``0x030``
     - ``LIFETIME``
     - 31:0
     - 1048576
     - dedup lifetime L
   * - ``0x038``
     - ``FABRIC_LAT``
     - 23:0
     - 4096
     - worst one-way fabric latency W, including the time a packet waits in
       the fabric for the receiving NIC's ingress credits, so it is sized
       with the receivers' M
   * - ``0x040``
     - ``RX_HOLD``
     - 23:0
     - 2048
     - receive hold bound H
   * - ``0x048``
     - ``READ_TIMEOUT``
     - 31:0
     - 4194304
     - local read chunk timeout
   * - ``0x050``
     - ``PATH_FAIL_CNT``
     - 7:0
     - 4
     - consecutive timeouts that fail a path
   * - ``0x058``
     - ``PATH_HOLDDOWN``
     - 23:0
     - 65536
     - time a failed path is avoided before its probe
   * - ``0x060``
     - ``PATH_ENABLE``
     - 15:0
     - all paths
     - paths that may be used (bit per path ID)
   * - ``0x068``
     - ``PATH_STATUS``
     - 15:0
     - 0
     - read only, failed paths
   * - ``0x070``
     - ``STATUS``
     - 1:0
     - bit 0 set
     - read only, bit 0 mailbox quiet period running (it also covers the
       dedup table clear after reset), bit 1 teardown busy
   * - ``0x078``
     - ``BUILD``
     - 63:0
     - build
     - read only, 15:0 ``NUM_VI``, 31:16 ``NUM_TRACK``, 39:32 ``NUM_PATH``,
       55:40 ``NUM_DEDUP``
   * - ``0x080``
     - ``TIME``
     - 31:0
     - 0
     - read only, free-running cycle counter
   * - ``0x088``
     - ``DRAIN``
     - 23:0
     - 20480
     - quiet time D after the last unanswered copy of a tracked packet, and
       after reset (see Reliability)
   * - ``0x090``
     - ``OP_DEADLINE``
     - 30:0
     - 33554432
     - operation deadline (see Operation deadline)

``L``, ``W``, ``H`` and ``D`` must be equal on every node. Software must keep
``L > W + H``, ``D > 2 * (W + H + M)`` where M is the longest memory read or write time, and ``TIMEOUT`` and
``BACKOFF_BASE`` at least ``2 * NUM_TRACK`` cycles (see Timers below).

Software must also keep ``OP_DEADLINE`` above the longest time that a normal
operation can take from the start of its deadline to its completion, with T
for ``TIMEOUT``, B for ``BACKOFF_BASE``, R for ``RETRY_LIMIT`` and X for
``BACKOFF_MAX``::

  OP_DEADLINE > READ_TIMEOUT + M + 2 * D + min(T, B) + 4096 + 4 * NUM_TRACK
                + R * (T + D / 2 + (R + 1) * B * 2^X + 32 * NUM_TRACK
                       + NUM_TRACK / 8 * (D / 2 + M))

Each of the R attempts of a packet waits at most ``D / 2`` before its copy
leaves, ``T`` for its answer and one backoff, and the resend of a WRITE or
READ_RESP adds up to R backoffs of its source read. ``32 * NUM_TRACK``
covers the resend request under answer load, and ``NUM_TRACK / 8 * (D / 2 +
M)`` its wait for a free resend slot, since at least 8 resends may be out at
once and each leaves or is cancelled within ``D / 2 + M``. ``D + min(T, B)`` covers
the drain and the wheel visit after the last copy, ``4096 + 4 * NUM_TRACK``
a lost timer link, a further ``D`` the quiet time after reset, and
``READ_TIMEOUT + M`` the close of a read chunk whose data never comes. At
the reset values the right side is ``19,927,040 + 1,025 * M`` in the large
build and ``10,519,040 + 129 * M`` in the small build, below the reset value
of ``OP_DEADLINE`` for M up to 3,000 cycles. The reset values also keep the
rules on ``L``, ``D``, ``TIMEOUT`` and ``BACKOFF_BASE`` for M up to 3,000
cycles. Times against ``OP_DEADLINE`` are compared modulo ``2^32`` in units
of 256 cycles, which is why the register has 31 bits.

Teardown, error log and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x109000``
     - ``TD_START``
     - write
     - bits 7:0 VI to tear down
   * - ``0x109008``
     - ``TD_STATUS``
     - read
     - bit 0 busy, bit 1 done, bit 2 the last teardown was started by an
       uncorrectable ECC error, bits 15:8 VI of the last teardown
   * - ``0x10A000``
     - ``LOG_POP``
     - read
     - the oldest record, removed by the read: bit 63 valid, 55:48 code,
       47:32 node, 31:24 VI, 7:0 type
   * - ``0x10A008``
     - ``LOG_TAG``
     - read
     - tag of the record returned by the same read (bits 31:0)
   * - ``0x10A010``
     - ``LOG_OVERFLOW``
     - read
     - records lost to a full log, and uncorrectable errors that got no record (see ECC), saturating at ``2^32 - 1``
   * - ``0x10B000 + 8 * N``
     - ``COUNTER[N]``
     - read, write clears
     - event counter N (bits 31:0), saturating. A write with any strobe in
       its 8 bytes clears the whole counter.

A read of the line at ``0x10A000`` returns ``LOG_POP`` and ``LOG_TAG`` of one
record together and removes it. A read of an empty log returns valid 0. The
log holds 32 records.

Every event is counted. Events of one counter that meet in a cycle can be
added over the following cycles, so a counter read can miss events of the
last 131 cycles for counters 5 to 11 (``RX_PACKETS`` to
``RX_BAD_FRAMING``) and of the last five cycles for ``ECC_CORRECTED`` and
``ECC_UNCORRECTED``. A clear removes the events added before it. Events of
the last 131 cycles for counters 5 to 11, of the last five cycles for
``ECC_CORRECTED`` and ``ECC_UNCORRECTED``, and of the clear's own cycle for
every other counter may still be added after it.

Access rules
~~~~~~~~~~~~

An access is privileged when ``AxPROT[0]`` is set. Each beat is checked
alone. A refused beat gets SLVERR, has no effect, increments
``HOST_SLVERR`` and logs a ``HOST_SLVERR`` record with the VI and the reason
as its code. The record's VI is the page's VI for a user page, the line's VI
for a privileged context-line access, bits 7:0 of the written data for a
privileged write with byte 0 of its line strobed anywhere in the teardown page
at ``0x109000``, and 0 for every other access, including a user access to the
privileged area.

.. list-table::
   :header-rows: 1

   * - Reason code
     - Refused beat
   * - 1
     - a user access to the privileged area
   * - 2
     - a user access to the page of a VI that is disabled or not below ``NUM_VI``
   * - 3
     - an access to a line that holds no register (for example user page
       offset ``0x0C0``, a VI page at or above ``NUM_VI`` for a privileged
       access, or a counter above the last)
   * - 4
     - a write to a line with no writable register (``CH_STATUS``, ``LOG_POP``)
   * - 5
     - a user write to the payload or command line of a channel that is ONGOING
   * - 6
     - a write to a context line while its VI is enabled or being torn down
   * - 7
     - ``TD_START`` while a teardown is busy, or for a disabled VI
   * - 8
     - a write to ``CH_LAUNCH`` whose strobes do not cover bytes ``0x48`` to
       ``0x4B``
   * - 9
     - a ring pointer write out of range (``DB_TAIL`` with ``TAIL - HEAD``
       over the ring size or behind a descriptor whose fetch has started,
       ``MBX_HEAD`` or ``CQ_HEAD`` beyond the tail or behind the head, all
       modulo ``2^32``)
   * - 10
     - a read of a context line whose stored copy has an uncorrectable ECC
       error (the read returns zero data)

Privileged accesses to user pages of enabled or disabled VIs below
``NUM_VI`` are allowed and follow the same line rules (3, 4, 8, 9).

When several reasons apply to one beat, the lowest number is reported. A
write touches ``CH_LAUNCH`` when any strobe of bytes ``0x48`` to ``0x4F`` is
set, and then rule 8 applies. ``TD_START`` takes effect only with the strobe
of its byte 0 set. A ``HOST_SLVERR`` log record carries node 0 and the
beat's window offset as its tag.

Packetizer
----------

Each VI has four packetizer channels. A channel sends one message of 1 to 64
bytes to memory at ``{node, VI, VA}`` or to the mailbox of ``{node, VI}``.

- Software writes the payload line (any strobes) and ``CH_DST_VA``, then
  ``CH_LAUNCH``. The write beat that carries ``CH_LAUNCH`` is the launching
  store. ``CH_DST_VA`` written in the same beat is used.
- The payload is bytes 0 to size - 1 of the payload line as last written. For
  memory, byte i is written to ``VA + i`` at the destination. For a mailbox,
  the message is the first size bytes of one slot.
- The channel state becomes ONGOING and the launch count advances by one.
  The PDID and source VI in the packet are those of the sending VI's context.
- The state becomes ACKED when the destination acknowledges, NACKED with the
  NACK's status code when the packet fails on a NACK, or TIMEOUT when the
  retries run out without an answer or the mailbox retry stop is reached.
  A channel still ONGOING at its deadline becomes NACKED with code ``ECC``
  (see Operation deadline).
- While the channel is ONGOING, user writes to its payload and command lines
  are refused (reason 5), so the payload is held until the final state.
- A launch with size 0 or above 64, destination VI at or above ``NUM_VI``, or
  destination node ``0xFFFF`` sends nothing. The state becomes NACKED with
  code ``BAD_DESC`` in the same way as a real completion. The launch count
  still advances, and the launch counts in ``PKT_BAD_CMD``, not in
  ``PKT_LAUNCH``.
- A privileged write to the payload or command line of an ONGOING channel is
  not refused. It changes the stored line, but a launch on an ONGOING
  channel sends nothing. Privileged software must not change the payload of
  an ONGOING channel, because a retransmission reads it.
- If the stored command line of a channel has an uncorrectable ECC error, a
  launch sends nothing and the channel ends NACKED with code ``ECC``, or
  ``BAD_DESC`` if the launch also fails the command checks. The command line
  and the launch count become zero, the error is logged with RAM ``0x0A`` and
  index ``VI * 4 + C``, and the VI stays enabled. A write to the line that
  does not launch is dropped, and a retransmission is not sent. After such
  an error software writes ``CH_DST_VA`` in full with the next launch.

Channel states and codes:

.. list-table::
   :header-rows: 1

   * - State
     - Value
     - Code field
   * - IDLE
     - 0
     - 0
   * - ONGOING
     - 1
     - 0
   * - ACKED
     - 2
     - ``OK``
   * - NACKED
     - 3
     - ``PROT``, ``FAULT``, ``FULL``, ``BUSY``, ``BAD_DESC`` or ``ECC``
   * - TIMEOUT
     - 4
     - ``TIMEOUT``

The TX latency is counted from the cycle in which the launching store's W beat
is accepted (``wvalid`` and ``wready`` high) to the cycle in which the packet's
head flit is valid on ``o_tx_*``. It is at most 12 cycles when the fabric port
is idle and holds credits.

Mailbox
-------

Each VI has a mailbox ring of ``2^MBX_LOG2`` slots of 64 bytes at
``CTX_MBX_BASE``. Slot ``i`` is at ``CTX_MBX_BASE + (i mod 2^MBX_LOG2) * 64``.
A slot holds the message's payload in bytes 0 to size - 1 and zeros in the
rest. The NIC keeps a reserved tail, the published tail ``MBX_TAIL`` and the
user head ``MBX_HEAD``.

A mailbox packet whose CRC checks is taken through these steps in order:

#. Dropped without an answer while the post-reset quiet period runs
   (``MBX_QUIET_DROP``), or when its accept decision comes more than ``H``
   cycles after its head flit arrived (``MBX_HOLD_DROP``). The decision
   comes 6 cycles after the head arrival at the earliest, so with ``RX_HOLD``
   below 6 every mailbox packet is dropped.
#. NACK PROT when the destination VI is disabled or the packet's PDID differs
   from the VI's ``PDID``.
#. Dedup lookup on {source node, incarnation, tag index, tag generation}. A
   hit on a delivered entry whose age at the packet's head arrival is at most
   ``L`` is ACKed again without a write (``MBX_DUP``). A hit on a pending
   entry is dropped without an answer (``MBX_DUP``), because the original's
   answer carries the same tag.
#. NACK BUSY when the mailbox is recovering from a slot fault, or when the
   dedup set holds four live entries, pending entries counted as live.
#. NACK FULL when the reserved tail less ``MBX_HEAD`` equals the ring size.
#. Otherwise a slot is reserved, a pending dedup entry is made and the slot is
   written with one 64-byte burst.

``MBX_TAIL`` advances over a contiguous run of slots whose writes have B
responses without a fault. A message becomes delivered, with the time of its
head arrival as its timestamp, and is ACKed only when ``MBX_TAIL`` has passed
its slot. So no ACK leaves for a message that is not visible.

From a faulted B response on, ``MBX_TAIL`` of that mailbox does not advance,
and every message not yet published is NACKed FAULT, also one whose own write
later completes without a fault. A message whose B response came before the
fault can still be published in the cycle after the faulted B response. The
NACKs are sent once every outstanding slot write of the mailbox has its B
response. Each removes its pending dedup entry, and the reserved tail then
returns to ``MBX_TAIL``. The mailbox answers NACK BUSY until the last of these
NACKs and takes new messages after it. Nothing past ``MBX_TAIL`` is ever
visible, and no slot is written by two messages at once.

The dedup table has ``NUM_DEDUP / 4`` sets of 4 ways. The set of a message is
``(tag.index ^ tag.gen ^ src_node ^ inc) mod (NUM_DEDUP / 4)``, each term
taken as a 16-bit value. A delivered entry whose age is over ``L`` no longer
hits, but its way becomes free only when its age is over ``L + H``, both in
the full-set check and for the write at delivery. The hit age is taken at the
packet's head arrival. The way age is taken when the set is read, 4 cycles
after the head arrival when VC0 input does not wait, later by the time the
packet waits behind earlier VC0 packets, and no later than ``H`` after the
head arrival for a packet that is not dropped. A way is therefore free for
every message whose head arrives ``L + H - 3`` or more cycles after the
entry's timestamp. Otherwise a new message could take the way while a
duplicate of the old one is still held in the receiver. A pending entry keeps
its way until it is delivered or removed, and a delivered entry stays visible
to every lookup that started before it was written to the table.

The RX latency from the cycle the last flit of a mailbox packet is on
``i_rx_*`` to the cycle the slot write's AWVALID rises is at most 10 cycles
while the NIC takes every VC0 packet ahead of it as it arrives, that is while
the memory takes the receive writes ahead of it as fast as their flits arrive
and takes the slot write's AW at once. VC0 packets are taken in arrival
order. The NIC holds at most four received WRITEs whose beats have not yet
gone to the memory port and at most 12 WRITEs waiting for B responses, so
beyond that a mailbox packet first waits for the memory to take the beats and
return the B responses of the WRITEs ahead of it. Its latency grows by that
wait, up to the hold bound ``H`` at which it is dropped.

RDMA
----

Each VI has a descriptor ring of ``2^DESC_LOG2`` 64-byte descriptors at
``CTX_DESC_BASE``. Software writes descriptors and then ``DB_TAIL``. The NIC
fetches descriptors in ring order, one VI's descriptors starting in that
order. A descriptor is fetched only after a CQ slot has been reserved for its
completion. ``DB_HEAD`` passes a descriptor only once the reads of that
descriptor and of every descriptor before it have returned and their bytes
are held inside the NIC, so software can write a new descriptor into a slot
that ``DB_HEAD`` has passed without changing what the NIC executes.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - opcode: 1 WRITE, 2 READ
   * - 4..7
     - length in bytes (0 to ``2^32 - 1``)
   * - 8..15
     - local VA (bits 47:0): source of a WRITE, destination of a READ
   * - 16..23
     - remote VA (bits 47:0)
   * - 24..25
     - remote node
   * - 26
     - remote VI
   * - 32..39
     - cookie, returned in the CQ record

Other bytes are ignored. An RDMA WRITE copies ``length`` bytes from the local
VA to the remote {node, VI, VA}. An RDMA READ copies ``length`` bytes from
the remote {node, VI, VA} to the local VA. The remote VI's PDID must equal
the sending VI's PDID.

- A WRITE is sent as packets that end at destination 1 KiB boundaries. Every
  packet but the first and the last carries exactly 1 KiB.
- A READ is sent as READ_REQ chunks cut at 64 KiB boundaries of the local VA.
  The owner answers each with READ_RESP packets cut at the initiator's 1 KiB
  boundaries. When a READ_REQ fails (NACK PROT, or a retry limit), its chunk
  closes with that status as soon as its accepted writes have drained, and
  the READ completes with the first error once every chunk has closed.
- An opcode other than 1 or 2, a remote VI at or above ``NUM_VI`` or a remote
  node ``0xFFFF`` completes with ``BAD_DESC`` and sends nothing. A length of
  zero completes at once with ``OK``.
- A page fault on a source read is retried after backoff up to
  ``RETRY_LIMIT``. A permission or other fault, or retries that run out, end
  the operation with ``SRC_FAULT``. For a resend (see Reliability) the retry
  is the packet's next attempt.

Completion queue
~~~~~~~~~~~~~~~~

Each VI has a CQ ring of ``2^CQ_LOG2`` 32-byte records at ``CTX_CQ_BASE``.
Record ``i`` is at ``CTX_CQ_BASE + (i mod 2^CQ_LOG2) * 32``.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0..7
     - cookie
   * - 8..11
     - descriptor index (the ``DB_HEAD`` count before its fetch, so the first
       descriptor after enabling is 0)
   * - 12
     - opcode
   * - 13
     - status code
   * - 14
     - bit 0 phase: 1 on the first pass of the ring, then alternating
   * - 16..19
     - length

Bytes 15 and 20 to 31 are zero. A record is written only after all of the operation's data is visible: every
packet ACKed for a WRITE, every local write's B response for a READ. Records
take their indices in completion order, and their writes may reach memory in
any order. Operations of one VI can complete out of descriptor order.
``CQ_TAIL`` advances over a contiguous run of records whose writes
have their B responses.

A record write that returns a page fault is tried again after
``BACKOFF_BASE`` cycles, up to ``RETRY_LIMIT`` attempts in all. When a
permission or other fault ends it, or the attempts run out, the slot is not
written, ``CQ_TAIL`` still advances over it so later records are not held,
and a log record of type 8 carries the VI, the record index as its tag and
the fault code. Software that polls the phase bit stops at such a slot and
must read the error log. ``CQ_LOG2`` values above 16 are taken as 16.

A fault on a descriptor read completes that descriptor with ``SRC_FAULT``.
Its record carries the descriptor index, and its cookie, opcode and length
are zero, because the bytes of a faulted read are not the descriptor.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - done
   * - 1
     - ``PROT``
     - PDID mismatch, disabled VI or permission fault at the destination
   * - 2
     - ``FAULT``
     - page fault at the destination, retries exhausted
   * - 3
     - ``SRC_FAULT``
     - fault reading the local source
   * - 4
     - ``TIMEOUT``
     - no answer within the retry bound, or the mailbox retry stop
   * - 5
     - ``FULL``
     - mailbox full, retries exhausted
   * - 6
     - ``BUSY``
     - dedup set or served-read table full, retries exhausted
   * - 7
     - ``BAD_DESC``
     - descriptor or command rejected before sending
   * - 9
     - ``ECC``
     - an uncorrectable memory error ended the operation

Packet format
-------------

A packet is one 64-byte head flit followed by 0 to 16 payload flits. Byte N
of a flit is bits ``8N+7:8N`` of the data bus. Multi-byte fields are
little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Content
   * - 0
     - ``opcode``
     - 1 WRITE, 2 MBX, 3 READ_REQ, 4 READ_RESP, 5 READ_ERR, 6 ACK, 7 NACK
   * - 1
     - ``nack``
     - NACK code, or the status code of a READ_ERR
   * - 2..3
     - ``dst_node``
     -
   * - 4..5
     - ``src_node``
     -
   * - 6
     - ``dst_vi``
     -
   * - 7
     - ``src_vi``
     -
   * - 8..9
     - ``pdid``
     - the sending VI's PDID (for answers, zero)
   * - 10
     - ``path``
     - path ID, below ``NUM_PATH``
   * - 11
     - ``flags``
     - zero
   * - 12..15
     - ``tag``
     - bits 11:0 index, 27:12 generation, 31:28 attempt
   * - 16..23
     - ``va``
     - destination VA of WRITE and READ_RESP, the owner's source VA of
       READ_REQ, zero otherwise
   * - 24..31
     - ``aux_va``
     - READ_REQ only: the initiator's destination VA
   * - 32..35
     - ``len``
     - payload bytes, or the requested bytes of a READ_REQ
   * - 36..37
     - ``inc``
     - incarnation of the node that owns the tag
   * - 38..39
     - ``peer_inc``
     - READ_RESP and READ_ERR only: the initiator's incarnation from the READ_REQ
   * - 40..43
     - ``read_tag``
     - READ_REQ, READ_RESP, READ_ERR: bits 7:0 chunk index, 31:8 chunk generation
   * - 44..59
     - reserved
     - zero
   * - 60..63
     - ``crc``
     - CRC-32

.. list-table::
   :header-rows: 1

   * - Opcode
     - VC
     - Payload bytes
     - Answered by
   * - WRITE
     - 0
     - 1 to 1,024
     - ACK or NACK
   * - MBX
     - 0
     - 1 to 64
     - ACK or NACK
   * - READ_REQ
     - 0
     - none (``len`` 1 to 65,536)
     - ACK when the owner takes it, or NACK
   * - READ_RESP
     - 1
     - 1 to 1,024
     - ACK or NACK
   * - READ_ERR
     - 1
     - none
     - nothing
   * - ACK, NACK
     - 1
     - none
     - nothing

Payload byte i travels in payload flit ``((VA mod 64) + i) / 64``, byte
``(VA + i) mod 64``, and every other byte of a payload flit is zero. A
mailbox packet has ``va`` zero, so its payload starts at byte 0 of its one
payload flit. The number of payload flits is ``ceil(((VA mod 64) + len) / 64)``
and is at most 16.

The CRC is zlib's CRC-32 (IEEE polynomial, reflected, initial value and
final XOR ``0xFFFFFFFF``) over the 64 bytes of the head flit with bytes 60 to
63 zero, followed by all 64 bytes of every payload flit. It is stored
little-endian in bytes 60 to 63.

Answers
~~~~~~~

An ACK or NACK is sent to the requester's node on the path ID of the packet
it answers. It carries that packet's ``tag`` and ``inc``, its ``src_vi`` as
``dst_vi``, and for a NACK the code:

.. list-table::
   :header-rows: 1

   * - NACK code
     - Name
     - Cause
     - Retried
   * - 1
     - ``PROT``
     - PDID mismatch, VI disabled, or permission fault at the destination
     - never
   * - 2
     - ``FAULT``
     - page fault at the destination
     - after backoff
   * - 3
     - ``FULL``
     - mailbox ring full
     - after backoff
   * - 4
     - ``BUSY``
     - dedup set full, mailbox recovering, or served-read table full
     - after backoff
   * - 5
     - ``STALE``
     - READ_RESP for a read chunk that is no longer open
     - never, the packet is finished

A READ_RESP carries the owner's tag and incarnation in ``tag`` and ``inc``,
which its ACK or NACK echoes, and the initiator's incarnation in
``peer_inc``, which the initiator checks.

Receive checks
~~~~~~~~~~~~~~

A received packet is dropped without an answer, and counted, when:

.. list-table::
   :header-rows: 1

   * - Condition
     - Counter
   * - the CRC does not match
     - ``RX_CRC_ERR``
   * - the opcode is not 1 to 7, or arrives on the wrong VC
     - ``RX_BAD_OPCODE``
   * - ``len`` is outside the opcode's range, or the flit count does not
       match ``len`` and ``va``
     - ``RX_BAD_LEN``
   * - ``dst_node`` is not ``NODE_ID``
     - ``RX_BAD_NODE``
   * - ``dst_vi`` is not below ``NUM_VI``
     - ``RX_BAD_VI``
   * - a flit without head arrives outside a packet, or a head arrives inside
       one
     - ``RX_BAD_FRAMING``
   * - an answer's ``inc`` differs from this node's ``INCARNATION``
     - ``STALE_INCARNATION``
   * - an answer matches no live tracking entry
     - ``STALE_ANSWER``

Each dropped packet is counted once, under the first check it fails in this
order: framing (including a packet of more than 17 flits), CRC, opcode,
length, node, VI. Answers are then checked for incarnation and a live entry.
A packet is held whole until its CRC has checked. Nothing of a packet with a
bad CRC reaches memory or changes any state.

Reliability
-----------

Every WRITE, MBX, READ_REQ and READ_RESP gets a tracking entry when it is
first sent. Its tag is {index, generation, attempt}. The generation advances
each time the entry is allocated, and the attempt advances on each
retransmission. The incarnation in ``inc`` is the sender's ``INCARNATION``.

- An ACK matches an entry on index, generation and incarnation, so the ACK of
  any attempt proves delivery. A NACK acts on the outcome only when it carries
  the latest attempt, which advances when a resend is requested. A NACK of an
  older attempt is counted as stale and changes no backoff count or outcome,
  because the newer attempt answers for itself. This includes a NACK of the
  newest copy that has left when it arrives after that copy's resend was
  requested, and such a NACK still answers that copy for the drain below. An
  answer that matches no live entry is dropped and counted. A late ACK after a
  retransmission, followed by a duplicate ACK, therefore finishes the packet
  once.
- A receiver answers a WRITE or READ_RESP, with an ACK or a NACK, only after
  every memory write of the packet that it issued has its B response, and it
  ACKs only when none of them returned a fault. A page fault on any write of
  the packet, including one after earlier beats were written, gets NACK FAULT.
  A permission or other fault gets NACK PROT. No write of a packet can
  therefore land after its answer has left. On an idle port, with no other
  answer queued, the answer's head flit is on ``o_tx_*`` 8 cycles after the
  packet's last B response, and 7 cycles after it for a mailbox packet,
  counted from the last B response of its own slot and of the older
  unpublished slots of its mailbox. Slots published in one cycle are answered
  one per cycle in slot order. While both VCs are busy with data the answer
  can also wait for a VC1 data packet that has started, up to 32 cycles more.
- Retransmission is selective. Only the packet that timed out or was NACKed is
  sent again, with the same index and generation and the next attempt, on
  another healthy path when there is one. A READ_REQ resend requested after
  its READ has completed, or after its chunk has closed and its chunk index
  has been opened again by the same READ or another one, is cancelled. One
  requested earlier can still leave after the READ's completion, within
  ``D / 2`` of its request, and a READ_RESP that it draws gets NACK STALE. A
  cancelled resend's tracking entry ends as after any cancel (TIMEOUT unless
  an ACK of an earlier copy has come, freed by the drain rule) without
  changing the READ's completion or any other chunk. Every copy of a
  READ_REQ carries the fields and read tag of its own chunk.
- A packet with no answer is sent again ``TIMEOUT`` cycles after its last
  copy left. After NACK FAULT, FULL or BUSY it is sent again after
  ``BACKOFF_BASE * 2^n`` cycles, where n is the number of such NACKs before
  this one, capped at ``BACKOFF_MAX``. A retransmission leaves no earlier than
  these times. Its resend is normally requested within 64 cycles after them.
  An answer whose head flit arrives at least 5 cycles before that time
  prevents the resend. The margin grows by one cycle for each answer ahead of
  it in the NIC and for each timer event let ahead of the answers, and an
  answer that arrives later may lose to the timer.
  A WRITE or READ_RESP copy then reads its payload from memory again and is
  held whole for its CRC before its head flit leaves (Packet format), so it
  leaves one source read and one cycle for each of its own flits later (17
  cycles for a 1 KiB payload). While answers arrive on every cycle, the
  timers get one issue slot in 16, and a resend can come up to 18 cycles
  later for each packet due in the same 32 cycles. A resend is not queued
  behind the new packets that wait inside the NIC, so apart from that source
  read and its own flits its copy waits only for credits, for answers on
  VC1, for at most 64 flits of its VC that were staged for the fabric port
  before it, and for the copies of other resends of its VC that fell due
  before it or less than 32 cycles after it, one cycle for each of their
  flits. Because data flits of the two VCs alternate at the port (Fabric
  port), the copy can also wait for one data flit of the other VC beside each
  flit of its own VC that it waits for or sends, its own flits included.
- A WRITE or READ_RESP resend whose source read returns a page fault is not
  sent. It counts as an attempt without a copy, and the packet is sent again
  after the backoff of a NACK FAULT, so a faulting source read never holds
  back other resends. The fault counts in n like such a NACK. A packet whose
  message has stopped is not sent again and fails with ``SRC_FAULT``, and one
  that had an ACK of an earlier copy before the fault finishes with OK.
- When a packet's attempts reach ``RETRY_LIMIT``, the packet fails with
  ``TIMEOUT``, with the code of its last NACK, or with ``SRC_FAULT`` when its
  last resend met a source page fault. NACK PROT fails it at once.
- A mailbox packet also fails with ``TIMEOUT``, without a further copy, once
  ``L - W - H`` cycles have passed since its first copy left. This is checked
  as each copy's head flit is about to leave the NIC, so no copy leaves after
  that time however long it waited inside the sender (counter
  ``MBX_EXPIRED``).
- A copy of any tracked packet leaves no later than ``D / 2`` cycles (rounded
  down) after it was requested. For a first copy that is the cycle in which it
  is staged for the fabric port, which is also the cycle its tracking entry is
  taken, so a launch's wait before that (in the packetizer backlog for a free
  entry, or for staging room behind packets that wait for credits) is not
  counted. For a later copy it is its resend request, so the age of a WRITE or
  READ_RESP resend includes its source read. A copy that would leave later is
  dropped as its head flit is about to leave, also while it waits for credits.
  A dropped copy counts as sent and lost, so the packet times out and is sent
  again within ``RETRY_LIMIT``. A first copy held by the quiet time after
  reset counts its age from the end of the quiet time. Register accesses to
  the packetizer's lines go ahead of its resends and queued launches, but once
  such work has waited 8 cycles behind them the host port takes no beat until
  the work has read its line. A packetizer resend therefore waits for register
  accesses at most 16 cycles for itself and for each packetizer resend or
  queued launch ahead of it, whatever the register load, and register beats
  keep at least two thirds of the cycles meanwhile. An ACK that has reached
  ``kh_rel`` before a cancel of its packet is always applied first, also while
  it waits in the answer queue. A lost tracking word ends its packet ``D``
  cycles after a time later than every request of it, so with ``D > 2 * (W + H
  + M)`` a copy that leaves has landed before that completion. The age is kept
  modulo ``2^25`` cycles, so a copy held upstream of the port for more than
  ``2^24`` cycles (a resend whose source read backs off that long) can leave
  past the bound. Such a packet's completion still waits until its resend has
  left or been cancelled, also after its tracking word is lost.
- A receiver drops without an answer a WRITE, MBX or READ_RESP packet whose
  accept decision comes more than ``H`` cycles after its head flit arrived
  (``RX_HOLD_DROP`` or ``MBX_HOLD_DROP``).
- A copy that has had an answer (an ACK or NACK carrying its attempt) can no
  longer land, because a receiver answers only once the packet's writes have
  landed or been refused, and the fabric never duplicates a packet. A tracked
  packet therefore finishes no earlier than ``D`` cycles after the departure
  of its last copy that has had no answer, so no delayed copy can land or be
  enqueued after the operation's completion is reported. An ACK that arrives
  during the wait turns the packet's failure into OK.
- For the drain, a copy counts as answered by an ACK or NACK that carries its
  attempt while it is the newest copy whose departure has been recorded, also
  one that is stale for the outcome, and answers to older copies are ignored.
  The wait therefore ends ``D`` cycles after the later of two departures: the
  newest copy that has left, unless it has been answered, and the newest of
  the older copies that still had no answer when the next copy left. A copy
  that never left (cancelled, or dropped as expired) does not count. An answer
  to the newest copy during the wait moves its end earlier. The completion
  comes at most ``min(TIMEOUT, BACKOFF_BASE) + 64`` cycles after the later of
  the end of the wait and the decision of the packet's outcome, and at most
  ``min(TIMEOUT, BACKOFF_BASE) + 100`` while answers arrive on every cycle and
  the timers keep up. Under such a stream the timers take two packets in 32
  cycles, and every tracked packet in flight takes one of them about once per
  ``min(TIMEOUT, BACKOFF_BASE, 4096)`` cycles, so they keep up with up to
  ``min(TIMEOUT, BACKOFF_BASE, 4096) / 16 - 2`` packets in flight. Beyond that
  the timers fall behind, by 16 cycles for each visit over two in 32 cycles,
  for as long as the stream lasts.
- A packet failure of an RDMA message stops the message when the failure is
  decided, also when the packet still waits out ``D``. From then no further
  packet of the message is launched, beyond at most three already staged
  for the fabric port. The message completes with the first error once every
  launched packet has finished, even if an ACK during a drain turns the
  failed packet into OK.
- A mailbox packet that fails after one of its copies still had no answer
  when the next copy's departure was recorded reports ``TIMEOUT``, not the
  NACK's code, because that copy may have been enqueued. When every earlier
  copy was NACKed before the next copy's departure was recorded, no copy was
  enqueued, and the packet reports the code of its last NACK.
- No tracked packet leaves the NIC within ``D`` cycles after reset, so a copy
  sent before the reset cannot land after a newer write has completed.
  Counting the first cycle after reset as cycle 0, a tracked packet offered
  then leaves in cycle ``D``. ``DRAIN`` is read as it stands, so writing a
  smaller value ends the wait sooner. Once the wait has ended, a later
  ``DRAIN`` write does not start it again. Answers and untracked packets are
  not held.
- A packet whose retransmission has been requested but whose copy has not yet
  left is not finished by an ACK that arrives meanwhile. It finishes when that
  copy leaves, is cancelled or is dropped at the mailbox retry stop, so a
  payload or source buffer is never read after its completion is reported.
  Having had the ACK, it finishes with OK in each case.
- The departure of a first copy is recorded in the cycle its head flit leaves.
  The departure of a later copy is queued behind answers. With no answer
  waiting it is recorded one cycle after its head flit, plus a cycle for each
  departure queued ahead of it and up to 3 cycles while another event of the
  same packet is being processed. While answers arrive on every cycle it is
  recorded within 16 cycles for itself, for each departure queued ahead of it
  (at most 47) and for each timer pop that waits meanwhile. An answer can
  therefore overtake the record of its own copy. A NACK that carries the
  attempt of a requested copy whose departure has not been recorded yet is
  kept, and takes effect when the departure is recorded, as if it had arrived
  just after it. An ACK taken before the record finishes the packet with OK
  when the departure is recorded, but it is not that copy's answer for the
  drain, so the completion still waits ``D`` after that copy.

Timers
~~~~~~

Retransmission times are kept on a lazy timer wheel. An entry is never
linked further ahead than the shorter of ``TIMEOUT`` and ``BACKOFF_BASE``,
so an entry that is popped before its deadline is linked again, and a NACK
that brings a deadline forward takes effect within that interval. Each
tracked packet in flight is therefore visited at least once per
``min(TIMEOUT, BACKOFF_BASE)`` cycles, which is why both registers must be at
least ``2 * NUM_TRACK``. A backoff longer than ``2^30`` cycles is cut to
``2^30``.

When a packet of a message fails, the message stops when the failure is
decided, as given under Reliability, even if an ACK during the drain later
turns the packet into OK. Packets of it that have not been sent are dropped,
packets in flight are no longer retransmitted, and the message completes with
the first error once every sent packet is finished.
Each operation produces exactly one completion: a channel state or one CQ
record.

Operation deadline
~~~~~~~~~~~~~~~~~~

An uncorrectable error can take a tracking word and its owner copy, or a
message record and its generation copy, together. Such an entry no longer
knows its owner, so ``kh_rel`` drains it and frees it without reporting to
anyone. The owner of every open operation therefore keeps a deadline of its
own, in a RAM that the lost words do not share, and ends the operation with
status ``ECC`` when the deadline passes.

- A packetizer channel starts its deadline when its packet enters the send
  stage. That is at most 3 cycles after the launching store for a launch
  that goes straight out, and when the launch leaves the backlog otherwise,
  so it lies between the launching store and the departure of the first
  copy. A channel still ONGOING at its deadline becomes NACKED with code
  ``ECC``.
- An RDMA message or a served read job starts its deadline when its final
  count goes to ``kh_rel``, after its last packet took its tag or after it
  stopped. A long message can legally run for any time before that, so
  nothing is counted earlier. A message still open at its deadline completes
  with a CQ record of status ``ECC``, or ``SRC_FAULT`` when a source fault
  stopped it first, as for a done from ``kh_rel``. The record carries the
  cookie, descriptor index and length of its descriptor (zeros after an
  error in its table word, as for RAM code ``0x21``). A served job still
  open sends one READ_ERR of status ``ECC`` to its initiator, or
  ``SRC_FAULT`` after a source fault, and is freed.
- An operation ends at its deadline more than ``OP_DEADLINE`` cycles after
  the deadline started and no more than ``OP_DEADLINE + 512 + S`` cycles
  after it, where S is ``4 * NUM_VI + 4`` for a channel and
  ``NUM_MSG + NUM_SERVED + 4`` for a message or job. A message or job whose
  completion then waits for the RDMA scheduler can be later by as many cycles
  as the scheduler spends on ``kh_rel`` events and resends first.
- A channel of a disabled VI, a channel waiting in the backlog and a message
  or job of a VI that is being torn down have no deadline. A teardown ends
  them as given under Teardown.
- A READ whose READ_REQ entry is lost with its owner copy still ends
  through ``kh_rel``: its chunk closes at its read timeout with ``TIMEOUT``,
  or with its data if the owner served the request, before the deadline.
  The owner's job then ends at its own deadline, and its READ_ERR finds the
  chunk closed.

The rule on ``OP_DEADLINE`` under Global registers makes the deadline longer
than the retry bound plus ``D``, so every operation whose tracking state
survives completes through ``kh_rel`` first. For the same reason every copy
of a packet of an operation that ends at its deadline has landed, been
refused or been lost before that completion: ``kh_rel`` holds an ownerless
entry for ``D`` after its last copy, and the deadline is later still.

An operation has exactly one completion also when the two meet:

- After the deadline has ended an operation, a completion for it from
  ``kh_rel`` is dropped. A channel takes a completion only while it is
  ONGOING. A message or job takes one only while its entry is allocated
  with the generation that the completion carries.
- After ``kh_rel`` has completed an operation, its deadline is void.
- When both come in the same cycle, the completion from ``kh_rel`` wins and
  the deadline is dropped, so the channel state or the CQ record carries
  the status from ``kh_rel``.

A resend carries the low 6 bits of the launch count of its packet, and the
packetizer cancels a resend whose bits differ from the channel's launch count,
so a resend never carries the payload of a later launch. A completion carries
no such bits, so one that reached a channel after a new launch would end the
new launch. This can only happen when ``OP_DEADLINE`` breaks the rule above.

An uncorrectable error in a deadline word restarts that deadline from the
cycle it was found (RAM codes ``0x0B`` and ``0x23``), so the operation ends
later but never early.

Paths
~~~~~

New packets and resends take paths from one round-robin pointer over the paths
that are enabled in ``PATH_ENABLE`` and not failed, and each pick moves the
pointer past the path it takes. A resend takes the next usable path instead of
the path of its last copy when another usable path exists. A path whose
packets time out ``PATH_FAIL_CNT`` times in a row, with no answer received on
it in between, is failed and shows in ``PATH_STATUS`` (counter
``PATH_FAILED``). After ``PATH_HOLDDOWN`` cycles it gets one packet as a
probe. An answer on that path returns it to use, a timeout fails it again. If
every enabled path is failed, all enabled paths are used.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two channels of one VI, or two VIs, send to one address
     - the order in which the writes land is free
   * - two senders to one mailbox
     - each message gets exactly one slot, in accept order, and that order is free
   * - a host write to the payload or command line of an ONGOING channel
     - refused with SLVERR (reason 5), no effect
   * - a ``CH_STATUS`` read in the cycle the channel finishes
     - returns either the old or the new state
   * - a ``DB_TAIL`` write while a descriptor of the same VI is being fetched
     - the fetch completes, later descriptors are fetched in ring order, none
       twice and none skipped
   * - RDMA writes to overlapping addresses
     - bytes written by operations that are in flight together may land in
       any order. An operation posted after another's completion lands after it
   * - completions of one VI
     - CQ record indices in completion order, which may differ from descriptor
       order. The record writes may reach memory in any order
   * - ``MBX_HEAD`` write and an arriving message
     - the full check uses ``MBX_HEAD`` as it stands at the accept decision
   * - teardown and traffic of the VI
     - from the cycle ``TD_START`` is accepted, the VI's host writes are
       refused and its incoming packets get NACK PROT

Teardown
--------

A write of ``TD_START`` disables the VI at once. Its user accesses are refused,
incoming packets for it get NACK PROT, nothing new is launched for it, its
tracking entries are fenced, its served read jobs end, and its memory
accesses drain. A READ_RESP for the VI gets NACK PROT like any other
packet, even when its read chunk was closed by the teardown. A served read
job of the VI ends with a READ_ERR of status ``PROT`` to its initiator, so
the initiator's READ ends with ``PROT`` without waiting for its read timeout.
``TD_STATUS`` shows busy until nothing of the VI remains, then done. Once it
shows done, no packet that this node sent for the VI can still land anywhere.
A packet of the VI launched before ``TD_START`` that still waits inside the
NIC for room at the fabric port (a packetizer launch, an RDMA WRITE or
READ_REQ, or a READ_RESP of a served job) is fenced like a tracked packet,
and ``TD_STATUS`` stays busy until it has left and drained.
No channel state changes and no CQ record is accepted for the VI after
``TD_START``. Records that the CQ had already accepted are still written.

A fenced tracking entry is not retransmitted, its answers are counted in
``STALE_ANSWER``, and it posts no channel state, message result or chunk
abort. It is freed by the drain rule of Reliability, like any other tracked
packet: no earlier than ``D`` after the departure of its last copy that has
had no answer, and not while a requested copy has neither left nor been
cancelled. An answer to its newest copy counts for that rule as for any
entry, so an entry whose copies were all answered is freed within a few
cycles of the last answer. Once its copies have left, a fenced entry is
freed within ``min(TIMEOUT, BACKOFF_BASE) + 64`` cycles after the later of
the teardown and the end of its drain. ``TD_STATUS`` shows done 6 cycles
after the last fenced entry of the VI is freed (7 after an uncorrectable
error in the VI's launched and freed counts or in a tracking word with its
owner copy), unless a memory access, mailbox NACK or CQ record write of the
VI ends later, and then it follows the last of them.

A mailbox message of the VI that was accepted but whose slot is not yet
published gets NACK PROT once every slot write of the VI has its B response.
Its slot is never published, so its sender never sees an ACK for a message
that software cannot find.

A teardown can also be started by an uncorrectable ECC error in a word that
holds the VI's context or ring pointers (see Errors and counters). It runs as
one started by ``TD_START`` and sets ``TD_STATUS`` bit 2, with these
differences. Every channel of the VI that is ONGOING becomes NACKED with
status ``ECC`` in the cycle the teardown takes effect, and a completion in
that cycle is overridden. Open read chunks of the VI end with ``ECC``, and a
served read job of the VI ends with a READ_ERR of status ``ECC``. Such a
teardown starts when no other teardown is busy. A ``TD_START`` that meets it
starts after it ends.

Errors and counters
-------------------

Every RAM that holds control state carries SECDED. Payload and data
buffers do not, because the packet CRC covers them end to end. A single-bit
error is corrected in the data that is used and counted in
``ECC_CORRECTED``. A double-bit error is counted in ``ECC_UNCORRECTED`` and
logged as a record of type 6 with code ``ECC`` (9), ``NODE_ID`` as its node,
the VI when the error tears the VI down and 0 otherwise, and in its tag the
RAM code (bits 23:16) and the word index (bits 15:0). Only reads whose data
is used are counted, so a word that has not been written since reset never
reports an error. When one unit finds several uncorrectable errors in a
cycle, or a second one before its first has entered the log, one record is
kept and the others are counted in ``LOG_OVERFLOW``. More than seven in one
cycle are reported over that cycle and the next ones, and each report keeps
a record of an error that no earlier report named, so records and
``LOG_OVERFLOW`` still add up to ``ECC_UNCORRECTED``. The two words of a
protected pair (a tracking word and its owner copy, a message record and its
generation copy) may be found in one cycle or in two, so when both fail, the
pair counts two errors, at least one record and the rest in
``LOG_OVERFLOW``. A corrected word is not
written back, so it is counted again at each read until it is rewritten.

An uncorrectable error in a word that holds a VI's context copy or ring
pointers tears the VI down (see Teardown). The event that read the word is
handled as one for a disabled VI: an incoming packet gets NACK PROT, a
launch sends nothing and ends its channel NACKED with ``ECC``, no descriptor
is fetched, and a CQ record of the VI is dropped as after a teardown. A
register access that reads such a word answers as the table below gives.
After an error in a context word software must write the whole context line
again before it sets ``ENABLE``, because bytes that a partial write does not
cover may read as zero.

.. list-table:: ECC RAM codes and actions
   :header-rows: 1

   * - Code
     - RAM
     - Index
     - Action on an uncorrectable read
   * - ``0x01``
     - privileged context lines
     - VI
     - a read answers SLVERR (reason 10) with zero data and tears the VI down
       if it is enabled. A context write is never refused. It merges into
       zeros, and a write of the whole line does not read
   * - ``0x08``
     - packetizer PDID copy
     - VI
     - teardown. A launch sends nothing, its channel ends NACKED with ``ECC``
   * - ``0x09``
     - packetizer completion codes
     - VI
     - ``CH_STATUS`` returns the correct state with code ``ECC``
   * - ``0x0A``
     - packetizer command lines
     - ``VI * 4 + C``
     - the launch sends nothing, its channel ends NACKED with ``ECC`` and the
       VI stays enabled (see Packetizer)
   * - ``0x0B``
     - packetizer launch times
     - ``VI * 4 + C``
     - the deadline of the ONGOING channel restarts from the cycle of the
       read (see Operation deadline)
   * - ``0x10``
     - tracking words and their owner copy
     - entry
     - the packet fails with ``ECC`` and its channel or message ends with
       ``ECC``, no earlier than ``D`` after the failure or after its last copy
       left. When the owner copy is lost too, the owner is unknown: the
       packet is not retransmitted, its answers are stale, and it is freed
       no earlier than ``D`` after the later of the failure and its last
       copy's departure, with no completion, message result, stop or chunk
       abort. Its tag is not reused, so one tag is lost until reset. Its
       owner ends the operation by its own deadline. Every later
       teardown, until reset, stays busy until every packet tracked at its
       start has finished
   * - ``0x11``
     - departure times
     - entry
     - a mailbox copy waiting for a resend expires, so its channel reports
       ``TIMEOUT``. Timeouts and drains use the current time
   * - ``0x12``
     - free list
     - list slot
     - one tag is lost until reset
   * - ``0x13``
     - timer links
     - entry
     - a retransmission or timeout can be delayed by up to ``4096 + 4 * NUM_TRACK``
       cycles
   * - ``0x14``
     - message records
     - message
     - the message ends once with ``ECC`` after its last tracked packet is
       freed. Its stop may come first. When the record's generation copy is
       lost too, the record takes the generation of the event that read it
       and posts a stop for it but no done. The stop is posted by the first
       event that finds the record while the stop and done queues have room,
       and no done of the slot is posted before it. That stop is marked dead and
       applies to the message open on the slot, whatever its generation,
       which then completes with ``ECC`` and a zero cookie, descriptor index
       and length, whether a done or the owner's deadline ends it. A dead
       stop that finds the slot free is dropped. Later events of the dead
       record's generation or an older one are stale, and a newer generation
       starts the record afresh
   * - ``0x15``
     - per-VI launched and freed counts
     - VI
     - teardown. The teardown stays busy until every entry that was live at
       its start is free
   * - ``0x16``
     - path of the last copy
     - entry
     - the resend avoids the path read from the bad word, and that timeout is
       not counted against a path
   * - ``0x17``
     - parked resends
     - ``VC * NUM_TRACK`` plus list slot
     - the resends waiting in the lists are queued again, not in due order,
       and a retransmission can be delayed by up to ``19 * NUM_TRACK`` cycles
       beyond its wait for earlier resends of its VC
   * - ``0x18``
     - receive PDID and ASID copy
     - VI
     - teardown. The packet gets NACK PROT
   * - ``0x19``
     - read chunk table
     - chunk
     - the READ_RESP gets NACK STALE, the chunk ends with ``ECC`` once its
       accepted writes have landed, and later READ_RESP get NACK STALE
   * - ``0x20``
     - descriptor ring context and pointers
     - VI
     - teardown. A ``DB_TAIL`` or ``DB_HEAD`` access that reads the word has
       no effect: a write is not refused and changes nothing, a read returns
       zero
   * - ``0x21``
     - RDMA message table
     - message
     - the message stops and completes with ``ECC`` and a zero cookie,
       descriptor index and length once its launched packets have finished,
       or at its deadline if ``kh_rel`` has lost its record too
   * - ``0x22``
     - served read jobs
     - job (0 to ``NUM_SERVED - 1``)
     - the job ends with one READ_ERR of status ``ECC`` to its initiator, at
       the done from ``kh_rel`` or at its deadline. Its slot is reused only
       after every source read of the job has returned. The initiator's
       fields are held in two separately protected words, and only if both
       fail is no READ_ERR sent. A READ_ERR without them could reach the
       wrong initiator or end a later READ, so the job is then freed without
       one, and the READ closes that chunk with ``TIMEOUT`` at its read
       timeout
   * - ``0x23``
     - RDMA message and job deadlines
     - entry (messages, then jobs)
     - the deadline of the message or job restarts from the cycle of the
       read (see Operation deadline)
   * - ``0x28``
     - mailbox context copy
     - VI
     - teardown. The packet gets NACK PROT
   * - ``0x29``
     - mailbox ring pointers
     - VI
     - teardown. The packet gets NACK PROT, an ``MBX_HEAD`` or ``MBX_TAIL``
       access answers SLVERR (reason 9) with zero data and writes nothing
   * - ``0x2A`` to ``0x2D``
     - dedup ways 0 to 3
     - set
     - the set is poisoned. Every message that maps to it gets NACK BUSY
       until ``L + H`` after the error, when the bad way is cleared. Up to
       four sets are held poisoned at once. A further bad set answers NACK
       BUSY at each lookup until it can be held
   * - ``0x30`` to ``0x35``
     - CQ context, ``CQ_HEAD`` (two copies), ``CQ_TAIL``, next record index,
       reservation count
     - VI
     - teardown. A ``CQ_HEAD`` or ``CQ_TAIL`` access answers SLVERR (reason
       9) with zero data and changes nothing

Event counters, at ``0x10B000 + 8 * N``:

.. list-table::
   :header-rows: 1

   * - N
     - Name
     - Counts
   * - 0
     - ``HOST_SLVERR``
     - refused host beats
   * - 1
     - ``PKT_LAUNCH``
     - packetizer launches
   * - 2
     - ``PKT_BAD_CMD``
     - launches rejected before sending
   * - 3
     - ``TX_PACKETS``
     - packets sent
   * - 4
     - ``TX_FLITS``
     - flits sent
   * - 5
     - ``RX_PACKETS``
     - packets that pass every receive check
   * - 6
     - ``RX_CRC_ERR``
     - CRC errors
   * - 7
     - ``RX_BAD_OPCODE``
     -
   * - 8
     - ``RX_BAD_LEN``
     -
   * - 9
     - ``RX_BAD_NODE``
     -
   * - 10
     - ``RX_BAD_VI``
     -
   * - 11
     - ``RX_BAD_FRAMING``
     -
   * - 12
     - ``ACK_RX``
     - ACKs that finish a packet, that turn a failure into OK during its
       drain, or that arrive while a requested resend of the packet has
       neither been recorded as departed nor been cancelled. In that last
       case the ACKs of the earlier copy and of the resend both count
   * - 13
     - ``NACK_RX``
     - NACKs matched
   * - 14
     - ``STALE_ANSWER``
     - answers that matched no live entry or an older attempt, and every
       other answer to a packet that waits out its drain
   * - 15
     - ``RETRANSMIT``
     - retransmissions requested
   * - 16
     - ``TIMEOUT``
     - timer expiries of unanswered packets
   * - 17
     - ``RETRY_EXHAUSTED``
     - packets failed at the retry limit, except a packet of an RDMA message
       that has already stopped
   * - 18
     - ``MBX_EXPIRED``
     - mailbox copies stopped at ``L - W - H``
   * - 19
     - ``WRITE_RX``
     - WRITE packets ACKed
   * - 20
     - ``NACK_PROT_TX``
     - NACK PROT sent for WRITE and READ traffic
   * - 21
     - ``NACK_FAULT_TX``
     - NACK FAULT sent for WRITE and READ traffic
   * - 22
     - ``MBX_RX``
     - mailbox packets with a good CRC
   * - 23
     - ``MBX_DELIVERED``
     -
   * - 24
     - ``MBX_DUP``
     - duplicates ACKed again or dropped
   * - 25 to 28
     - ``MBX_NACK_PROT``, ``FULL``, ``BUSY``, ``FAULT``
     - mailbox NACKs sent, by code
   * - 29
     - ``MBX_QUIET_DROP``
     -
   * - 30
     - ``MBX_HOLD_DROP``
     -
   * - 31
     - ``RX_HOLD_DROP``
     -
   * - 32
     - ``PATH_FAILED``
     - paths marked failed
   * - 33
     - ``RESP_NO_ACK_SLOT``
     - READ_RESP dropped for want of an answer slot
   * - 34
     - ``READ_STALE``
     - READ_RESP for a closed chunk
   * - 35
     - ``RDMA_DONE``
     - CQ records written
   * - 36
     - ``ECC_CORRECTED``
     -
   * - 37
     - ``ECC_UNCORRECTED``
     -
   * - 38
     - ``STALE_INCARNATION``
     - answers dropped on incarnation
   * - 39
     - ``SERVED_BUSY``
     - READ_REQ refused with NACK BUSY
   * - 40
     - ``ANSWER_DROPPED``
     - never counts. No answer is dropped inside the NIC, because VC1 ingress
       is held while the answer queue could fill. The counter keeps its
       number so that software sees zero

Error log record types: 1 host SLVERR, 2 receive drop, 3 NACK sent, 4
packet failed, 5 mailbox slot fault, 6 uncorrectable ECC, 7 path failed, 8
message failed. Types 1, 6 and 8 are given under Access rules, above and
under Completion queue. The others are written as below.

.. list-table::
   :header-rows: 1

   * - Type
     - Event
     - VI
     - Node
     - Tag
     - Code
   * - 2
     - a packet dropped by a receive check (counters 6 to 11), a WRITE or
       READ_RESP dropped at the hold bound (``RX_HOLD_DROP``), or a
       READ_RESP dropped for want of an answer slot (``RESP_NO_ACK_SLOT``).
       A mailbox packet dropped by ``kh_mbx`` writes no record
     - the packet's ``dst_vi`` as received
     - the packet's ``src_node`` as received
     - the packet's ``tag`` as received
     - index of the counter that counts the drop
   * - 3
     - a NACK PROT or NACK FAULT sent for a WRITE, READ_REQ or READ_RESP
       (``NACK_PROT_TX``, ``NACK_FAULT_TX``). Other NACKs write no record
     - the packet's ``dst_vi``
     - the packet's ``src_node``
     - the packet's ``tag``
     - the NACK code
   * - 4
     - a tracked packet that finishes with a status other than OK, when it
       finishes, or for a READ_REQ whose chunk abort has to wait, when its
       failure is decided. A packet fenced by a teardown writes no record
     - the sending VI
     - source node of the answer that ended the packet, 0 when a timer
       ended it
     - the packet's tag with its latest attempt
     - the status code
   * - 5
     - a mailbox slot write whose B response carries a fault, one record
       per faulted B response
     - the mailbox's VI
     - the message's source node
     - the message's ``tag``
     - the fault code of the B response (1 to 3)
   * - 7
     - a path marked failed (``PATH_FAILED``)
     - 0
     - 0
     - the path ID
     - 0
