# Khabarovsk-NIC

Khabarovsk-NIC is a user-level, virtualized network interface for a 128-core
RISC-V HPC chiplet. Processes drive it from user space through protected
virtual interfaces (VIs), and it moves their data over a 512-bit credit-based
fabric port with hardware reliability. It is written in SystemVerilog for one
400 MHz clock on ASAP7.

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
- Packetizer writes and 64-byte mailbox messages launched by one store.
- Mailbox delivery with a 4-way dedup table, ordered tail publication and
  fault rollback, so a message is enqueued once or reported failed.
- Reliability in hardware: tags with generation and attempt, selective
  retransmission, exponential backoff on NACK, retry limit, multipath spray
  with path failure and probes, and incarnation checks across resets.
- CRC-32 over every packet, receive checks with drop counters, and an error
  log.

The full feature list, registers and packet format are in the interface
specification (doc/interface.rst). The inter-unit design is in the
microarchitecture notes.

## Builds

| Parameter | Large | Small |
|---|---|---|
| VIs | 256 | 32 |
| tracked packets | 1,024 | 128 |
| fabric paths | 16 | 4 |
| dedup entries | 4,096 | 512 |

`rtl/kh_nic_large.f` and `rtl/kh_nic_small.f` list the sources of each build.

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, cocotb 2.1 and
cocotbext-axi 0.1.28. `.ci/run` installs the Python and Debian packages.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make test` | unit and top-level cocotb tests (`python3 -m pytest -n 8 dv/tests`) |
| `make elab` | Yosys elaboration of both builds, failing on a latch, loop, undriven or multiply driven net, or an initial value |
| `make model` | the two Murphi models under rumur (outside CI) |
| `make mutants` | one-line RTL mutants against their unit tests |

## Measured results

Results are filled in by the tests that measure them and are listed with the
make target that ran them.

## Known issues

See the list below. Each line has its reason.
