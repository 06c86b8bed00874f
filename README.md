# Khabarovsk-NIC

Khabarovsk-NIC is a user-level, virtualized network interface for a 128-core
RISC-V HPC chiplet. Processes drive it from user space through protected
virtual interfaces (VIs), and it moves their data over a 512-bit credit-based
fabric port with reliability in hardware. It is written in SystemVerilog for
one 400 MHz clock on ASAP7.

```
 host AXI4 slave (512)                                   memory AXI4 master (512, ACE-Lite)
        |                                                             ^
   kh_host_if ==== register bus (config writes, status reads) ===    |
     |     |                                                      kh_axi_m
     |   doorbells                       control: descriptors, mailbox slots, CQ records
  kh_pkt   |                             bulk:    source reads, receive writes
     |   kh_tx <---- resends, served reads ---- kh_rel        ^   ^   ^
     |     |                                      ^  |        |   |   |
     v     v                                      |  +--> kh_cq   |   |
   kh_fmt TX: stage, head, CRC-32                 |               |   |
     |                                            |               |   |
   kh_net TX: VC arbitration, credits, paths ---> fabric TX       |   |
   kh_net RX: ingress buffers, credit return <--- fabric RX       |   |
     |                                                            |   |
   kh_fmt RX: checks, dispatch --> ACK/NACK --> kh_rel            |   |
                               --> WRITE, READ --> kh_rx ----------+   |
                               --> MBX --> kh_mbx ---------------------+
   kh_err: counters, error log, teardown
```

## Features

- 256 VIs (32 in the small build), each with a user page of four packetizer
  channels, an RDMA doorbell, a mailbox ring and a completion queue, and a
  privileged context line that stamps the PDID and ASID.
- Packetizer writes and 64-byte mailbox messages launched by one store, with
  the channel state readable as ongoing, acknowledged, negatively
  acknowledged or timed out.
- RDMA write and read with descriptor rings, unaligned source and
  destination, 1 KiB packets, reads served at the data's owner as writes, and
  per-VI completion queues written only after their data is visible.
- Mailbox delivery with a 4-way dedup table, ordered tail publication and
  slot-fault rollback, so a message is enqueued once or reported failed.
- Reliability in hardware: tags with generation and attempt, selective
  retransmission from a work-conserving resend lane with a side and a cap for
  each VC, ahead of new packets, that launches resends out of order by age and
  VC room, exponential backoff on NACK and on a resend's source page fault,
  retry limit, a drain wait after the last copy without an answer, an age
  bound on every copy at the port, multipath spray with path failure and
  probes, and incarnation checks across resets.
- VI teardown that fences in-flight packets, also launches still queued for
  the port when it starts: done is reported only once no copy of the VI can
  still land.
- An operation deadline (`OP_DEADLINE`) kept by the owner of every channel,
  RDMA message and served read job, which ends an operation with status
  `ECC` when two uncorrectable errors have destroyed both copies of its
  tracking state.
- Answers taken one per cycle, none dropped inside the NIC: they have a queue
  of their own in the VC1 ingress buffer, so they pass READ_RESPs whose memory
  writes wait, and VC1 ingress is held, with its credits, while the answer
  queue could fill.
- One reset port, registered once for each unit so that every reset tree is a
  timed path, with every valid and ready output gated low from the fall of
  `i_rst_n`. The port also drives kh_net's RX capture flop, so that a flit in
  the first cycle after reset is kept.
- Per-VI context copies and ring pointers in 1R1W RAMs with their own
  read-modify-write paths, and SECDED on every context and tracking RAM.
  A corrected error is counted, and an uncorrectable one is logged with its
  RAM and index and handled as the specification gives for that RAM (for a
  context word, the VI is torn down).
- CRC-32 over every packet, receive checks with drop counters, 41 event
  counters, an error log and VI teardown.

The registers, packet format and every rule seen at the ports are in the
interface specification (doc/interface.rst). The inter-unit design is in the
microarchitecture notes, and each unit has its own note.

## Builds

| Parameter | Large | Small |
|---|---|---|
| VIs | 256 | 32 |
| tracked packets | 1,024 | 128 |
| fabric paths | 16 | 4 |
| dedup entries | 4,096 | 512 |
| active RDMA messages | 128 | 32 |

`rtl/kh_nic_large.f` and `rtl/kh_nic_small.f` list the sources of each build.
The RAM wrappers map arrays over 2,048 bits to the ASAP7 fakeregfile macros
under `SYNTHESIS`. Four larger arrays stay in flops: kh_rel_pipe's message
index per tracking entry (8,192 bits in the large build) and the three FIFOs
that the synthesis notes name under Settings.

## Running

The tools are Verilator 5.052 (the one on the PATH, which `.ci/run` checks
for but does not install), slang, Yosys with read_slang, SymbiYosys and
eqy, cocotb 2.1 and cocotbext-axi 0.1.28, rumur for the protocol models, and
the OpenROAD flow for synthesis and layout. `.ci/run` installs the Python and
Debian packages and runs lint, test, elab, coverage, formal and mutants. It
sets `KH_COVERAGE=1`, so the one test run also leaves the counts that
`make coverage` reports.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make test` | every unit and top-level cocotb test: `python3 -m pytest -q -p no:cacheprovider -n $(nproc) dv/tests`, with coverage counters when `KH_COVERAGE=1` |
| `make elab` | Yosys elaboration of both builds, failing on a latch, a loop, an undriven or multiply driven net, or an initial value |
| `make coverage` | line, branch and cover-point report of the last coverage test run, failing below 90%. Called without `KH_COVERAGE=1` it first runs `make test KH_COVERAGE=1` |
| `make formal` | every SymbiYosys and eqy proof under `dv/formal` |
| `make mutants` | the 30 one-line RTL mutants against their unit tests |
| `make model` | the two Murphi models under rumur (outside CI) |
| `make synth` | OpenROAD synthesis and timing of the large build, `SYN_BUILD=small` for the small one (outside CI) |
| `make pnr` | layout of each unit or large submodule at the layout parameter set, each run checked (outside CI) |
| `make netlist_reset`, `make netlist_test` | gate-level simulation of the layout-size netlist in Icarus (outside CI) |
| `make flops` | per-VI flops of the large build by unit (Yosys, outside CI) |

## Measured results

Figures from `make test` (printed at its end under "measured figures"), on
the small build with a 200-cycle memory read latency and a 24-cycle credit
round trip. Every simulation starts its first test from random flop and RAM
values.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| TX latency, launching store to head flit | at most 12 cycles | 11 cycles worst over 354 launches on an idle port | `test_sizes_alignments` |
| RX latency, last flit of a mailbox packet to its AWVALID | at most 10 cycles | 8 cycles worst on every packet while the memory takes the receive writes as they come, also for trains of up to 12 mailbox packets directly behind 1 KiB writes | `test_rx_latency`, `test_mailbox_behind`, mailbox tests |
| Goodput, 64 KiB RDMA writes one way | at least 85% | 94.1% | `test_goodput_one_way` |
| Goodput, both directions at once | reported | 88.9% each way | `test_goodput_both_ways` |
| Recovery: 1% drops, 0.1% corruption, one path lost, 0.5% receive page faults | at least 60% of clean goodput | 0.71 of clean (56.1% against 79.1%, 9,125 cycles against 6,474) | `test_recovery` |
| Recovery, sustained run of 42 operations | at least 60% of clean goodput | 0.86 of clean (73.5% against 85.1%, 29,253 cycles against 25,278) | `test_recovery_sustained` |

Both recovery runs set `DRAIN` to 3,072, within the specification's software
rule `D > 2 * (W + H + M)`, and pass the fabric model's check of every
resend against the bound of the specification (51 and 159 resends in
`make test`, none late). Recovery goodput depends on `DRAIN`, because a packet
whose last copy is lost waits out the drain (test plan, Recovery time by
cause).

| Check | Result |
|---|---|
| `make lint` | clean on both builds |
| `make test` | 206 passed, no expected failure |
| `make elab` | clean on both builds |
| `make coverage` | 99.9% of lines (5,973 of 5,978), 99.9% of branches (2,438 of 2,440), every bound cover point and every test-level cover point hit |
| `make formal` | 17 of 17 proofs pass, each unbounded (depths and engines in the formal notes) |
| `make mutants` | 29 of 30 killed, and row 1 is a listed survivor proved equivalent by eqy under `make formal` at the small build's 32 VIs, no waiver. The target fails on any survivor that is not listed |

`.ci/run` passed on a clean clone of the final RTL with an empty HOME, in
22 minutes on 8 cores that the placement of five layout runs shared (its
test step 14 minutes).
`make model` was not run in this release, and `make flops` was not run on
the final RTL.

Synthesis (`make synth`, before placement, after `repair_design`, slow corner
for setup, hold with ideal clocks), on the final RTL. `i_rst_n` is registered
once for each unit, and every path from the port is timed.

| Figure | Small build | Large build |
|---|---|---|
| cells | 1,051,702 | 1,406,064 |
| flops | 162,458 | 187,679 |
| area | 183,274 um2 | 312,987 um2 |
| macros | 194 | 495 |
| setup WNS / TNS | +119.7 ps / 0 | +97.8 ps / 0 |
| setup WNS without the paths from the reset stage flops | +119.7 ps | +127.3 ps |
| hold WNS, slow / fast corner | +21.8 / -2.0 ps | +21.8 / -2.0 ps |
| netlist check | passed, 11 reset stage flops | passed, 11 reset stage flops |

The fast-corner hold figure is a flop into a macro's write data pin with
ideal clocks, repaired in layout. The synthesis notes give the worst paths
and the per-unit figures.

Layout (`make pnr`, layout parameter set of 16 VIs, 32 tracked packets and 2
paths, WC and BC corners at 400 MHz), each unit from RTL whose logic in that
unit is the same as the final tree's. These routed with no DRC violation and
no negative setup or hold slack: kh_axi_m, kh_err, kh_host_if, kh_net, kh_cq,
kh_mbx_wr, kh_mbx_ptr, kh_mbx_dedup, kh_mbx_pend (with 16 pending messages),
kh_rel_wheel, kh_rel_issue, kh_rel_store, kh_rx_vc1, kh_rx_wr, kh_tx_db,
kh_tx_plan, kh_tx_sched, kh_tx_rotate, kh_pkt_engine, kh_pkt_cmd, kh_fmt_tx
and kh_fmt_rx. kh_tx_src (84,185 cells after placement) is too large to route
in 24 GB and has no layout beyond its submodule kh_tx_rotate. The synthesis
notes give each unit's figures. The netlist of `make synth SYN_BUILD=layout`
of the final RTL passes `make netlist_reset` and `make netlist_test` in Icarus
from X.

## Known issues

Both builds meet the clock in `make synth` and the netlist simulations
pass, but kh_tx_src cannot be routed on a machine of 24 GB, so `make pnr`
does not pass as a whole, and the glue logic of the split units has no
layout. This is not the 1.0 release.

- Layout: kh_tx_src (84,185 cells after placement in `make pnr`) needs more
  memory in detailed routing than a machine of 24 GB has (kh_net, at 56,000
  cells, peaked at 20.9 GB). After two attempts it is listed here as a miss
  with its best figure, setup +62.5 ps at the slow corner after detailed
  placement. Its largest submodule, kh_tx_rotate, passes
  `make pnr` alone. The rest of kh_tx_src, and the logic of kh_rx, kh_tx,
  kh_tx_msg, kh_rel, kh_mbx, kh_pkt and kh_fmt outside their laid-out
  submodules (among it kh_rx_rtab), have no layout, and their timing rests
  on `make synth`.
- Layout at reduced size: kh_mbx_pend is laid out with 16 pending messages
  instead of 32, because at 32 it has about 66,000 cells and no submodule
  to split. Its 32-entry selects and compares are timed in `make synth`
  only.
- The pre-placement hold figure of synthesis (-2.0 ps at the fast corner,
  ideal clocks, into a macro's write data) is repaired in layout only.
- Pre-placement setup times each reset tree as one unbuffered net from its
  stage flop. Both builds meet the clock that way, and the unit layouts
  time the buffered trees from each unit's reset port.
- A READ_ERR decided for a read-table entry in the cycle between its open
  and the open's apply is dropped by kh_rx_rtab. At kh_nic it cannot
  happen, because the READ_REQ leaves after the open, but only the READ_RESP
  look-up has an assertion for it.
- In a run outside the test suite, with several descriptors rung on each of
  six VIs at once, each VI's READ_REQs left 3 to 5 cycles apart but
  consecutive VIs' groups about 200 cycles (one memory read latency) apart. The specification sets no rate
  for that case, and the cause was not looked into.
- The specification does not say when a read chunk's timeout starts, so
  the read-timeout test checks only the status. It also does not say when
  a READ counts as launched for a teardown: a READ_REQ whose descriptor
  read returned up to 8 cycles before `TD_START` still leaves, fenced.
- kh_rel's parked resend lists: a parked entry that has since been freed is
  not dropped at issue and takes a pipeline slot, a teardown or stop starts
  a scan of `NUM_TRACK` cycles that costs a slot per parked entry, an entry
  that still has an old node in a list is relinked one wheel slot later and
  can land behind later-due resends of its VC, and after a lost list word
  entries are parked again in index order. The delay of RAM code 0x17 is
  worked out from the design, not measured, and the ECC cover has no bin
  for it.
- kh_tx cancels a resend whose packet first left before its entry was
  allocated, from the departure time kh_rel returns. If kh_rel has lost
  that time to an uncorrectable error it sends an older one, a live resend
  can be cancelled, and the packet ends with `TIMEOUT`. Times are compared
  modulo 2^32, and a READ_REQ's chunk generation on 16 bits, so a resend
  could be judged wrongly only after 65,536 opens of one read-table index
  in its life. Out-of-order descriptor reads are tested at unit level only.
- The VC1 ingress: a truncated VC1 data packet followed only by answers
  stays open in kh_fmt until the next VC1 data head closes it, and a VC1
  credit can trail its flit by several cycles after a run of two pops in a
  cycle. The slot rules of the VC1 ingress are proved at 4 slots only (the
  checker runs at 64 in simulation). The kh_net unit case of the VC1 hold
  allows one held flit per VC1 queue, two in all, because the buffer now
  has two queues.
- kh_axi_m's order FIFO of eight bursts bounds how many control AWs can go
  ahead of their W beats. Mailbox latency was measured with up to twelve
  packets behind two 1 KiB WRITEs, not with more bulk W queued than that.
- The register hold of kh_pkt_engine: a resend whose turn went to a backlog
  head waiting for a tag waits until a tag comes back. Under a store on
  every cycle, the host valids were high on 97 to 98% of cycles once holds
  came in `make test`, and the test accepts 97%.
- The reference model takes no descriptor fetch events from the top-level
  benches, so its `DB_HEAD` bounds stay at zero there, and the DB_TAIL range
  rule is checked against `DB_HEAD` only in the model's own test.
- At the reset values the quiet time after reset and the drain of every
  tracked packet are 20,480 cycles, so throughput with the reset values is
  low. Every test writes its own values. The reset-value rule test reads the
  small build only.
- The reference model counts a delivered dedup way as held while the
  packet's tail arrival is within `L + H` of its stamp, while the design
  frees it for a head that arrives `L + H - 3` or more cycles after the
  stamp (the age is taken at the set read, 4 cycles after the head when
  nothing waits). A top-level message that landed in that window of about
  three cycles would be judged BUSY by the model and accepted by the design.
  No test has hit it.
- The kh_mbx unit bench checks that its outputs are low from the first
  falling edge of reset, before a clock edge has applied the reset, so it
  fails at once from some initial states (`KH_INIT_SEED` 2, 3 and 6 of 1 to
  6, in all four of its tests, in runs of the unit benches outside
  `make test`). The per-test seeds of `make test` pass. The reset checks of
  the other unit benches pass for seeds 1 to 6 on the small build, and the
  large parametrizations were not run with other seeds.
- Three fixes of the design review have no directed test: a launch in the
  cycle that the deadline sweep reads its line or the cycle after (E7), a
  final count held in kh_tx's output register while a teardown frees its
  entry (E8), and kh_pkt's 24-entry resend queue seen full (E14).
- On an earlier tree of this release, a READ_RESP resend's source read
  started 393 cycles after its due time in `test_landing_ack_blackout` while
  new READ_RESPs left. The copy met its bound, but the check does not bound
  when a source read starts, no test logs it, and the final RTL has not been
  checked for it.
- A new packet without room at the head of kh_tx's main queue holds new
  packets of the other VC behind it. The specification bounds only resends.
- A completion from kh_rel carries no launch bits, so with an `OP_DEADLINE`
  that breaks its software rule a late completion can end the next launch of
  the same channel.
- kh_rel's two ECC carry limits (15 corrected, 7 uncorrectable) are
  asserted, not derived: errors in nearly every word read could keep more
  than seven a cycle coming.
- A served read job whose table word and reply word both fail sends no
  READ_ERR, and the initiator's READ ends at its read timeout. The
  specification gives the reason: without those words a READ_ERR could reach
  the wrong initiator.
- An ownerless tracking entry (tracking word and owner copy both lost) makes
  every later teardown wait for all entries live at its start, until reset,
  and its index is lost until reset.
- The drain rule is safe only if the fabric never delivers a packet twice.
  The specification states it as a condition on the fabric, and the protocol
  model shows the failure with a duplicating fabric.
- Verilator 5.052 gives every word of an array the same random start value,
  and only the first cocotb test of a simulation starts from random state,
  so a fault that needs two unwritten words to differ is not found.
- `make coverage` leaves five lines and two branches unhit. The arms of
  `source_lines` in kh_tx_src are reached, but Verilator does not count a
  `return` inside an `if`. kh_rel_decide's relink of a due resend whose
  entry still has a node in a parked list, or whose list is full, is reached
  by no test.
- Three coverage tests reach their branch only with today's timing
  (`teardown_before_done`, `ecc_scan_meets_error`, `ecc_corrected_pileup`),
  and the first two do not check that they still reach it.
- Fourteen RTL files pass 600 lines, most of them with port lists and
  instance wiring: `kh_nic.sv` (923), `kh_net.sv`, `kh_mbx.sv`, `kh_pkt.sv`,
  `kh_host_if.sv`, `kh_rel_decide.sv`, `kh_cq_ctx.sv`, `kh_rel_issue.sv`,
  `kh_rel_pipe.sv`, `kh_pkg.sv`, `kh_rx.sv`, `kh_rel.sv`, `kh_tx_msg.sv` and
  `kh_tx_src.sv` (621). By a rough count of logic lines alone (without
  blank lines, comments, port lists and port connections) none passes 600,
  and kh_rel_decide is the longest at about 560.
- Four queues of control items sit in RAM wrappers without ECC:
  kh_pkt_engine's backlog of channel lines, kh_tx_resend's plan RAM,
  kh_tx_src's plan queue and kh_rel_issue's answer FIFO. An upset bit in one
  of them is caught by no check, because the packet CRC is computed over the
  header built from it.
- A corrected ECC error is not written back, so a word with a stuck bit is
  counted at every read until it is rewritten.
- While answers arrive on every cycle, kh_rel gives timer pops one issue
  slot in 16 (a timer-link rescue at once).
- A failed CQ record write leaves the old record in its slot, so software
  that polls the phase bit stops there and must read the error log.
- The protocol model leaves out two own mailbox messages at once, teardown,
  paths and the served-read table (see the protocol check notes).
