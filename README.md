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
  retransmission, exponential backoff on NACK, retry limit, a drain wait after
  resent packets, multipath spray with path failure and probes, and
  incarnation checks across resets.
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

The tools are Verilator 5.052, slang, Yosys with read_slang, cocotb 2.1 and
cocotbext-axi 0.1.28, rumur for the protocol models, and the OpenROAD flow for
synthesis. `.ci/run` installs the Python and Debian packages and runs lint,
test, elab and mutants.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make test` | every unit and top-level cocotb test: `python3 -m pytest -q -p no:cacheprovider -n $(nproc) dv/tests` |
| `make elab` | Yosys elaboration of both builds, failing on a latch, a loop, an undriven or multiply driven net, or an initial value |
| `make mutants` | the 30 one-line RTL mutants against their unit tests |
| `make model` | the two Murphi models under rumur (outside CI) |
| `make synth` | OpenROAD synthesis and timing of the large build, `SYN_BUILD=small` for the small one (outside CI) |
| `make flops` | per-VI flops of the large build by unit (Yosys, outside CI) |

## Measured results

Figures from `make test` (printed at its end under "measured figures"), on
the small build with a 200-cycle memory read latency and a 24-cycle credit
round trip.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| TX latency, launching store to head flit | at most 12 cycles | 12 cycles worst over 354 launches on an idle port | `test_sizes_alignments` |
| RX latency, last flit of a mailbox packet to its AWVALID | at most 10 cycles | 8 cycles worst on every packet, also directly behind a 1 KiB write | `test_rx_latency`, mailbox tests |
| Goodput, 64 KiB RDMA writes one way | at least 85% | 94.1% | `test_goodput_one_way` |
| Goodput, both directions at once | reported | 88.9% each way | `test_goodput_both_ways` |
| Recovery: 1% drops, 0.1% corruption, one path lost, 0.5% receive page faults | at least 60% of clean goodput | 54% (43.1% against 79.2% clean, same workload), missed | `test_recovery` |

`make mutants` kills 29 of the 30 mutants. The survivor (row 1) is waived
with its reason in the mutation notes. `make model` passes both protocol
models in 5 minutes 27 seconds (state counts are in the protocol check
notes). `make flops` counts 7,828 per-VI flops in the large build against a
budget of 8,192.

Synthesis (`make synth SYN_BUILD=small`, before the last kh_rx and kh_tx
fixes) gives 1,000,283 cells, 160,744 flops and 162,989 um2, with setup WNS
-125.6 ps and TNS -89,022 ps at the slow corner over 1,599 endpoints, all on
one kh_rx path, and hold WNS -2.3 ps before clock tree synthesis. kh_rx alone
now meets the clock with 21 ps of slack. The synthesis notes give the tables.

## Known issues

- Timing at 400 MHz is not closed at the chip level. The small build's
  full-chip synthesis failed setup by 125.6 ps on one kh_rx path (READ_RESP
  decision into the read chunk bitmap). After two RTL changes kh_rx alone
  meets 2,500 ps with 21 ps of slack, but neither build has been synthesized
  whole again. The large build's `make synth` did not
  finish: after 2 hours 25 minutes ABC was still mapping kh_tx_msg, having
  spent about 50 minutes on kh_pkt, whose 1,024 channel states sit in flops
  behind eleven indexed writers. `make pnr` has not been run.
- The netlist check of the small build's synthesis found 8 kh_tx flops tied
  to a constant (report index and stage-register bits above their widths,
  left by hierarchical synthesis). The RTL now cuts them, not yet checked by
  a new synthesis run.
- Recovery goodput is 54% of clean on the test's seed, under the 60% target
  (`test_recovery`, kept as an expected failure on that assertion only). The
  lossy run's last packet draws a page fault on two resends in a row, and
  the two backoffs and the drain add about 2,200 cycles to a run of about
  9,700. Debug runs outside the suite, with the kh_rel answer-path change
  undone and at other seeds, found no RTL cause (they are not make targets
  and their figures are not results). An RDMA resend also takes about 250
  cycles from request to departure, because it reads the source again.
- Files with more than 600 lines of logic are gone, but several top modules
  pass 600 lines with their port lists and instance wiring (`kh_rx.sv`,
  `kh_mbx.sv`, `kh_pkt.sv`, `kh_tx_msg.sv`, `kh_rel_pipe.sv`).
- A corrected ECC error is not written back, so a word with a stuck bit is
  counted at every read until it is rewritten.
- A served read job whose two protected words both fail sends no READ_ERR,
  so the initiator's READ ends at its read timeout.
- A second uncorrectable error in the owner copy of a lost kh_rel tracking
  word, or in the generation copy of a lost message record, is counted but
  not handled.
- If kh_rel loses a dynamic tracking word while a resend copy waits in
  kh_net longer than `DRAIN`, the completion can come before that copy
  leaves.
- A delivery into a poisoned dedup set takes its way out of the later clear.
  This has no directed test.
- Timer-link rescue in kh_rel has no reserved pipeline slot. It shares the
  lowest priority with timer pops, so its delay bound (4,096 + `NUM_TRACK`
  cycles beyond the retry bound) assumes spare slots.
- A retransmission leaves up to 38 cycles after its deadline at light load,
  and several hundred cycles late when many entries expire together.
- A failed CQ record write leaves the old record in its slot, so software that
  polls the phase bit stops there and must read the error log.
- The protocol model leaves out two own mailbox messages at once, a fabric
  that duplicates packets, teardown, paths and the served-read table (see the
  protocol check notes).
- One mutant survives (row 1) and is waived with its reason. No eqy or mcy
  proof was made.
- CI takes about 21 minutes on 8 cores, over its 10-minute aim, mostly in
  the top-level tests and the mutant runs.
- Formal proofs and line and branch coverage are not set up yet.
