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
  retransmission from a resend lane ahead of new packets, exponential backoff
  on NACK, retry limit, a drain wait after the last copy without an answer, an
  age bound on every copy at the port, multipath spray with path failure and
  probes, and incarnation checks across resets.
- Answers taken one per cycle, none dropped inside the NIC: VC1 ingress is
  held, and its credits with it, while the answer queue could fill.
- Per-VI context copies and ring pointers in 1R1W RAMs with their own
  read-modify-write paths, and SECDED on every RAM that holds control state.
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
Arrays over 4,096 bits sit behind RAM wrappers that map them to the ASAP7
fakeram and fakeregfile macros under `SYNTHESIS`.

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and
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
| `make coverage` | line, branch and cover-point report of the last coverage test run (runs the tests first without `KH_COVERAGE=1`), failing below 90% |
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
round trip.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| TX latency, launching store to head flit | at most 12 cycles | 12 cycles worst over 354 launches on an idle port | `test_sizes_alignments` |
| RX latency, last flit of a mailbox packet to its AWVALID | at most 10 cycles | 8 cycles worst on every packet, also directly behind a 1 KiB write | `test_rx_latency`, mailbox tests |
| Goodput, 64 KiB RDMA writes one way | at least 85% | 93.7% | `test_goodput_one_way` |
| Goodput, both directions at once | reported | 88.9% each way | `test_goodput_both_ways` |
| Recovery: 1% drops, 0.1% corruption, one path lost, 0.5% receive page faults | at least 60% of clean goodput | 0.71 of clean (56.5% against 79.4%, 9,054 cycles against 6,449) | `test_recovery` |
| Recovery, sustained run of 42 operations | at least 60% of clean goodput | 0.86 of clean (73.4% against 85.1%, 29,280 cycles against 25,270) | `test_recovery_sustained` |

Both recovery runs now set `DRAIN` 3,072, within the specification's
software rule. Their figures are from that value with the resend lane and
kh_rel fence changes, where both also pass the resend bound. At the earlier
1,536 they were 0.81 and 0.91 of clean (0.69 for `test_recovery` at 3,072 on
the release tree). The drain after the last packet's lost first copy makes
up most of the difference (see the test plan, Recovery time by cause).

| Check | Result | Wall time in CI |
|---|---|---|
| `make lint` | clean on both builds | 17 s |
| `make test` | 138 passed, 5 expected failures (listed below) | 8 min 45 s |
| `make elab` | clean on both builds | 36 s |
| `make coverage` | 99.2% of lines (5,392 of 5,434), 97.3% of branches (2,164 of 2,223), every bound cover point hit; the test-level bins came later and were not in this run | 2 s |
| `make formal` | 16 of 16 proofs pass, each unbounded (depths and engines in the formal notes) | 67 s |
| `make mutants` | 29 of 30 killed, row 1 proved equivalent by eqy under `make formal`, no waiver | 3 min 17 s |

The CI figures are from one `.ci/run` on 8 cores, 14 minutes 9 seconds in
all. `make model` passes both protocol models in 5 minutes 9 seconds
(state counts are in the protocol check notes). `make flops` counted 7,828
per-VI flops in the large build against a budget of 8,192 before this
release and was not run again.

Synthesis (`make synth`, before placement, after `repair_design`, slow corner
for setup, hold with ideal clocks):

| Figure | Small build | Large build | Large build, later tree |
|---|---|---|---|
| RTL | release start | release start with the kh_rel allocation register | also the drain rule, the resend lane and the copy age bound |
| cells | 995,608 | 1,179,747 | 1,212,137 |
| flops | 156,914 | 155,906 | 163,057 |
| area | 162,377 um2 | 262,832 um2 | 270,270 um2 |
| setup WNS / TNS | +151.5 ps / 0 | +23.8 ps / 0 | -18.5 ps / -18.5 ps (1 endpoint) |
| hold WNS, slow / fast corner | 47.8 / -2.0 ps | 47.8 / -2.0 ps | 47.8 / -2.0 ps |
| netlist check | passed | passed | one constant flop in kh_rel, cut in the RTL since |

The layout parameter set of the final tree, synthesized whole by
`make synth SYN_BUILD=layout`, meets setup with +235.4 ps (870,979 cells).

The one failing endpoint runs from kh_rel's registered allocation index
through the issue select's allocation wait into the live-bit lookup of stage
1 (`u_rel/u_pipe/s1_live`). Neither build was synthesized on the final tree.
The synthesis notes give flops per unit, the 20 largest flop groups and the
paths.

Layout (`make pnr`, layout parameter set of 16 VIs, 32 tracked packets and 2
paths, WC and BC corners at 400 MHz): kh_axi_m (18,240 cells), kh_err
(27,069 cells) and kh_net (43,082 cells) are routed with no DRC violation
and no negative setup or hold slack. The other units and the large
submodules were not laid out.

## Known issues

- Timing at 400 MHz is not closed on the final tree. The large build on the
  tree with the drain rule, the resend lane and the copy age bound fails
  setup by 18.5 ps on one kh_rel path (allocation index to the stage-1 live
  bit). The review fixes in kh_rel that came after were synthesized only as
  a unit alone (worst 96.6 ps at the large build). Hold is negative at the
  fast corner before clock tree synthesis (-2.0 ps, into a macro's write
  data).
- `make pnr` has finished only for kh_axi_m, kh_err and kh_net. The layout set
  cannot go below 16 VIs, because kh_tx picks VIs and message slots in
  groups of 16. At that set the whole block is still 845,890 cells, so five
  units are laid out as their submodules.
- `make netlist_test` fails and is an expected failure: in two gate-level
  NICs in Icarus, `o_m_awvalid` of one NIC goes unknown during the first
  launches. The cause is not found. `make netlist_reset` passes on the
  final tree after kh_host_if was changed to drive the AXI slave responses
  to zero while no beat is offered.
- Some resends are still late. In `test_b_hold_reads_both_ways` a WRITE
  resend waits behind READ_RESPs in kh_tx's single output stream, and the
  fabric model, which checks every resend, keeps the test a strict expected
  failure. At `DRAIN` 1,536 `test_recovery_sustained` also showed one WRITE
  resend 5 cycles past the bound on an idle port, from the NIC's own latency
  around its source read. At 3,072 that run has no late resend, so no test
  fails on that latency now.
- Two bits in a kh_rel tracking word and its owner copy, or in a message
  record and its generation copy, leave the operation without a completion
  (`test_ecc_double_copies`, a strict expected failure). This is a hang, so
  it blocks a release.
- The drain rule is safe only if the fabric never delivers a packet twice.
  The specification states it as a condition on the fabric, and the protocol
  model shows the failure with a duplicating fabric.
- Four top-level tests set `DRAIN` below the specification's software rule
  `D > 2 * (W + H + M)`, because their stimulus is a memory hold longer than
  the M that software would plan for (`test_ecc_served_reuse`,
  `test_mailbox_hold_drop` and the two B-hold tests). The test plan says
  what each of them checks that a setting within the rule would hide.
- The 20 largest flop groups of the small build are listed in the synthesis
  notes, 12 of them storage that a RAM would hold more cheaply (35,616
  flops). None was moved yet.
- Coverage leaves 43 lines and 62 branches unhit, with no test or waiver
  yet.
- Several top modules pass 600 lines with their port lists and instance
  wiring (`kh_rx.sv`, `kh_mbx.sv`, `kh_pkt.sv`, `kh_tx_msg.sv`,
  `kh_rel_pipe.sv`).
- A corrected ECC error is not written back, so a word with a stuck bit is
  counted at every read until it is rewritten.
- A served read job whose two protected words both fail sends no READ_ERR,
  so the initiator's READ ends at its read timeout.
- While answers arrive on every cycle, kh_rel gives timer pops one issue
  slot in 16 (a timer-link rescue at once).
- A failed CQ record write leaves the old record in its slot, so software
  that polls the phase bit stops there and must read the error log.
- The protocol model leaves out two own mailbox messages at once, teardown,
  paths and the served-read table, and finishes a NACK STALE with status
  STALE where kh_rel finishes it OK (see the protocol check notes).
