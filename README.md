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
  retransmission from a work-conserving resend lane with a side for each VC,
  ahead of new packets, that launches resends out of order by age and VC
  room, exponential backoff
  on NACK and on a resend's source page fault, retry limit, a drain wait after the last copy
  without an answer, an age bound on every copy at the port, multipath spray
  with path failure and probes, and incarnation checks across resets.
- VI teardown that fences in-flight packets: done is reported only once no
  copy of the VI can still land.
- An operation deadline (`OP_DEADLINE`) kept by the owner of every channel,
  RDMA message and served read job, which ends an operation with status
  `ECC` when two uncorrectable errors have destroyed both copies of its
  tracking state.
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
round trip. Every simulation starts from random flop and RAM values.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| TX latency, launching store to head flit | at most 12 cycles | 12 cycles worst over 354 launches on an idle port | `test_sizes_alignments` |
| RX latency, last flit of a mailbox packet to its AWVALID | at most 10 cycles | 8 cycles worst on every packet, also directly behind a 1 KiB write | `test_rx_latency`, mailbox tests |
| Goodput, 64 KiB RDMA writes one way | at least 85% | 94.1% | `test_goodput_one_way` |
| Goodput, both directions at once | reported | 88.9% each way | `test_goodput_both_ways` |
| Recovery: 1% drops, 0.1% corruption, one path lost, 0.5% receive page faults | at least 60% of clean goodput | 0.71 of clean (56.0% against 79.1%, 9,147 cycles against 6,474) | `test_recovery` |
| Recovery, sustained run of 42 operations | at least 60% of clean goodput | 0.86 of clean (73.4% against 85.1%, 29,289 cycles against 25,266) | `test_recovery_sustained` |

Both recovery runs set `DRAIN` to 3,072, within the specification's software
rule `D > 2 * (W + H + M)`, and pass the fabric model's check of every
resend against the bound of the specification (51 and 163 resends, none
late). At the earlier `DRAIN` of 1,536, which broke the rule, the short run
measured 0.81. The difference is the drain after the last packet's lost
first copy (see the test plan, Recovery time by cause).

| Check | Result |
|---|---|
| `make lint` | clean on both builds |
| `make test` | 166 passed, 2 strict expected failures (`test_rel_cap`, `test_rel_cap_answer_stream`, listed below) |
| `make elab` | clean on both builds |
| `make coverage` | 99.97% of lines (5,764 of 5,766), 99.9% of branches (2,342 of 2,344), every bound cover point and every test-level cover point hit |
| `make formal` | 16 of 16 proofs pass, each unbounded (depths and engines in the formal notes) |
| `make mutants` | 29 of 30 killed and row 1 proved equivalent by eqy under `make formal`, no waiver (row 11 left the table when its line was rewritten, and row 38 replaced it) |

`.ci/run` ran on a clean clone of the final tree with an empty HOME, on 8
cores shared with two layouts, and its test step took 31 minutes.
`make model` was not run in this release, and `make flops` was not run
again.

Synthesis (`make synth`, before placement, after `repair_design`, slow corner
for setup, hold with ideal clocks):

| Figure | Small build, macros over 4,096 bits | Small build, macros over 2,048 bits | Large build | Large build |
|---|---|---|---|---|
| RTL | tree at the start of the previous release's review | the same with the new RAM threshold | previous release's final tree | this release before the per-VC resend lane and the kh_net fix |
| cells | 1,030,757 | 868,794 | 1,255,222 | 1,256,015 |
| flops | 164,412 | 133,534 | 166,064 | 165,769 |
| area | 167,842 um2 | 147,811 um2 | 283,599 um2 | 283,652 um2 |
| macros | 123 | 149 | 461 | 461 |
| setup WNS / TNS | +233.6 ps / 0 | +188.4 ps / 0 | +112.0 ps / 0 | -48.2 ps / -372.6 ps |
| hold WNS, slow / fast corner | 47.8 / -2.0 ps | 47.8 / -2.0 ps | 47.8 / -2.0 ps | 47.8 / -2.0 ps |
| netlist check | passed | passed | passed | passed |

The synthesis notes give flops per unit, the 20 largest flop groups and the
paths. Arrays between 2,048 and 4,096 bits now sit on fakeregfile tiles
(the RAM wrapper's threshold was 4,096 bits), which took 30,878 flops and
12% of the area out of the small build.

Layout (`make pnr`, layout parameter set of 16 VIs, 32 tracked packets and 2
paths, WC and BC corners at 400 MHz): kh_axi_m (18,240 cells), kh_err
(27,069 cells), kh_net (43,082 cells), kh_mbx_wr (15,203 cells), kh_mbx_ptr
(16,224 cells), kh_rx_vc1 (17,967 cells), kh_rel_wheel (18,712 cells),
kh_tx_db (26,651 cells) and kh_rel_issue (24,288 cells, second attempt) are
routed with no DRC violation and no negative setup or hold slack. The other
units and large submodules were not laid out.

## Known issues

This release is not 1.0: the large build was last timed before a fix and
failed setup by 48.2 ps on one path, most units have not been through
layout, the netlist simulations have not run on the final tree, and a VC
held without credits can still hold back the other VC's resends in kh_rel.

- Timing: `make synth` of the large build on the tree before this release's
  per-VC resend lane fails setup by 48.2 ps (17 endpoints, TNS -372.6 ps) on
  one path from a kh_tx_src register through kh_fmt's transmit side, kh_net
  and back into the CRC data term of a kh_fmt transmit ring. The same path
  had +112.0 ps on the previous release's tree. kh_net now picks paths from
  registered state, which takes about 475 ps off the path (kh_net alone at
  the large build), but the whole block was not synthesized again.
  The small build was last synthesized on the tree at the start of the
  previous release's review (+188.4 ps). The per-VC resend lane was timed
  only with kh_tx_src and kh_tx_sched alone (+128.7 and +531.8 ps). Hold is
  negative at the fast corner before clock tree synthesis (-2.0 ps, into a
  macro's write data).
- `make pnr` has passed for kh_axi_m, kh_err, kh_net, kh_mbx_wr, kh_mbx_ptr,
  kh_rx_vc1, kh_rel_wheel, kh_tx_db and kh_rel_issue (the synthesis notes
  say from which tree). kh_rel_issue failed fast-corner hold by 2.2 ps on
  its first attempt and passed on its second, with hold now repaired with
  20 ps of margin. On the first attempt of kh_rx_wr the detailed router
  was killed by the kernel at 11.1 GB while a test run shared the machine,
  so it has no result.
  A layout of kh_host_if reached detailed routing and its router process
  ended without a report (first attempt). The other units and large
  submodules were not laid out.
  The layout set cannot go below 16 VIs, because kh_tx picks VIs and message
  slots in groups of 16. At that set the whole block is still about 850,000
  cells, so five units are laid out as their submodules.
- The netlist simulations have not run on a netlist of the final tree (the
  layout synthesis takes about 70 minutes and the two-NIC Icarus run 15 GB).
  On a layout netlist of the tree at the start of the previous release, the
  two-NIC test of `make netlist_test` passed in Icarus from X, and
  `make netlist_reset` passed with kh_axi_m's netlist from its fixed RTL.
- kh_rel's cap of 24 resends out is shared by both VCs. With one VC held and
  more than 24 of its packets due, resends of the other VC are not offered
  until the hold ends (`test_rel_cap` and `test_rel_cap_answer_stream`,
  strict expected failures). A cap per VC with a relinked capped pop passed
  them but let later-due resends of the capped VC leave first, so it was
  taken out. A parked list per VC in due order is needed.
- In `test_landing_ack_blackout` the source read of one READ_RESP resend
  started 393 cycles after its due time while six new READ_RESPs left. The
  copy met the bound because VC1 was short of credits, but the check does
  not bound when a source read starts, and the wait is not traced.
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
- Coverage leaves two lines and two branches unhit. The arms of
  `source_lines` in kh_tx_src are reached, but Verilator does not count a
  `return` inside an `if`. The VC turn of kh_tx_sched's stage 0, where
  resends of both VCs can go in one cycle, is not reached by any test.
- Three coverage tests reach their branch only with today's timing
  (`teardown_before_done`, `ecc_scan_meets_error`, `ecc_corrected_pileup`),
  and the first two do not check that they still reach it.
- Several top modules pass 600 lines with their port lists and instance
  wiring (`kh_rx.sv`, `kh_mbx.sv`, `kh_pkt.sv`, `kh_tx_msg.sv`).
- A corrected ECC error is not written back, so a word with a stuck bit is
  counted at every read until it is rewritten.
- While answers arrive on every cycle, kh_rel gives timer pops one issue
  slot in 16 (a timer-link rescue at once).
- A failed CQ record write leaves the old record in its slot, so software
  that polls the phase bit stops there and must read the error log.
- The protocol model leaves out two own mailbox messages at once, teardown,
  paths and the served-read table (see the protocol check notes).
