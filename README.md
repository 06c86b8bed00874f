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
| Recovery: 1% drops, 0.1% corruption, one path lost, 0.5% receive page faults | at least 60% of clean goodput | 88% over 42 operations (74.6% against 85.2% clean, about 25,000 clean cycles) | `test_recovery_sustained` |
| Recovery, short run of 10 operations | at least 60% of clean goodput | 54% (43.1% against 79.2% clean), missed | `test_recovery` |

`make mutants` kills 29 of the 30 mutants. The survivor (row 1) is waived
with its reason in the mutation notes. `make model` passes both protocol
models in 7 minutes 50 seconds (state counts are in the protocol check
notes). `make flops` counts 7,828 per-VI flops in the large build against a
budget of 8,192.

Synthesis (`make synth`, both builds whole from one tree, before placement,
after `repair_design`, slow corner for setup):

| Figure | Small build | Large build |
|---|---|---|
| cells | 995,371 | 1,176,625 |
| flops | 156,915 | 155,816 |
| area | 162,346 um2 | 262,641 um2 |
| macros | fakeregfile 128x64: 40, 64x64: 58, 32x46: 24 | fakeregfile 128x64: 340, fakeregfile 32x46: 20, fakeregfile 64x64: 54 |
| setup WNS / TNS | -389.3 ps / -35,050 ps (114 endpoints) | -271.0 ps / -8,091 ps (127 endpoints) |
| hold WNS, slow / fast corner | 47.8 ps / -2.0 ps | 47.8 / -2.0 ps |

The small build's 20 worst endpoints all end one path, from a kh_tx_src flop
through kh_fmt, kh_rel's issue select and kh_tx's scheduler pick into
`err_left_r` of kh_tx (-389.3 to -366.1 ps, 7 bits) and the served-job reply
RAM's read register (-348.9 ps, 13 bits). In the large build the same path fails at -271.0 ps (79 endpoints in
kh_tx, also the work pick and the message table's read enables), and a
second one from the same kh_tx_src flop through kh_fmt into kh_rel's
allocation write to the static tracking RAM fails at -118.3 ps (48
endpoints). The synthesis
notes give flops per unit and the paths in full.

## Known issues

- Timing at 400 MHz is not shown closed at the chip level. This was the
  second attempt at the clock. The last whole-chip runs (`make synth`, both
  builds) fail setup on one path that crosses kh_tx, kh_fmt and kh_rel, at
  -389.3 ps in the small build and -271.0 ps in the large build. kh_tx now
  loads a final count only into an empty register, which takes kh_rel's
  ready off that path, but neither build was synthesized again after the
  change. The large build also fails on a second path, from the same
  kh_tx_src flop through kh_fmt into kh_rel's allocation write to its static
  tracking RAM, at -118.3 ps, which is not fixed. The netlist check of the
  small build found one kh_pkt report flop tied to a constant, cut in the
  RTL since and not re-synthesized. `make pnr` has not been run.
- The large build's ABC spends 18 minutes on kh_tx_count, and the whole
  `make synth` of the large build takes about 1 hour 50 minutes on 8 cores.
- The short recovery run (`test_recovery`) measures 54% of clean on its
  seed and stays an expected failure on that assertion only. Its clean run
  is about 6,500 cycles, and its last packet loses its first copy and then
  meets one receive page fault twice. The timeout, two backoffs and the
  drain (4,096 cycles by the timers alone) add about 2,300 cycles. The
  sustained run over 42 operations measures 88%.
- An RDMA resend reads its source again only once it is due, so on an idle
  port the copy leaves 242 to 316 cycles after its timeout or backoff (one
  200-cycle memory read in the testbench). The specification now bounds the
  resend request by 64 cycles and lets the copy leave one source read later.
  Reading ahead would need a payload buffer per waiting resend. In the
  recovery runs three READ_REQ resends, which read no source, left about
  500 cycles after their due time on a loaded port. This was seen in the
  fabric records and is not explained yet.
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
- Top-level ECC injection reaches every RAM code. It does not reach the
  other words behind codes 0x10, 0x13, 0x14, 0x15 and 0x22 (owner copy and
  dynamic tracking word, second timer link RAM, message generation copy,
  launched counts, teardown copies, served-job reply word), which only unit
  tests inject. At the top level, the 0x16 rule that the timeout is not
  counted against a path and the 0x22 rule that a job slot is reused only
  after its source reads return are not checked.
- kh_rel_free_fifo repeats the pointers, count and output buffer of
  kh_fifo_ram around a SECDED RAM. An ECC option in kh_fifo_ram would remove
  the copy.
- While answers arrive on every cycle, kh_rel gives timer pops one issue
  slot in 16 (a timer-link rescue at once). The wheel keeps up while at most
  two pops per 32 cycles fall due, and beyond that retransmissions are late
  by the backlog. A timer-link rescue adds at most 4,096 + 4 x `NUM_TRACK`
  cycles while the wheel keeps up.
- A failed CQ record write leaves the old record in its slot, so software that
  polls the phase bit stops there and must read the error log.
- The protocol model leaves out two own mailbox messages at once, a fabric
  that duplicates packets, teardown, paths and the served-read table (see the
  protocol check notes).
- One mutant survives (row 1) and is waived with its reason. No eqy or mcy
  proof was made.
- CI takes about 35 minutes on 8 cores while two synthesis runs share the
  machine (the top-level tests alone 24 minutes), over its 10-minute aim.
- Formal proofs and line and branch coverage are not set up yet.
