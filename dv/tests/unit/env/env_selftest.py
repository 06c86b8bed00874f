import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import NullTrigger, RisingEdge
from cocotbext.axi import AxiRam

from env.fabric import NUM_VC, Fabric
from env.harness import PERIOD_PS, nic_pins
from env.host import HostPort, host_bus
from env.memory import MemoryModel
from env.packet import (
    FLIT_BYTES,
    RX_CREDITS,
    MemFault,
    Opcode,
    build_packet,
    opcode_vc,
    parse_packet,
    tag_pack,
)

WATCHDOG = 20000
NODES = (0x10, 0x21, 0x32)


def loop_pins(dut, index):
    """Models see the loopback ports. NIC outputs come from their _drv stimulus inputs."""
    return nic_pins(dut, index)


def stim(dut, index, name):
    return getattr(dut, f"nic{index}_{name}_drv")


async def setup(dut, resets=(0, 1, 2)):
    for index in resets:
        getattr(dut, f"nic{index}_i_rst_n").value = 0
    for name in dir(dut):
        if name.endswith("_drv"):
            getattr(dut, name).value = 0
    Clock(dut.i_clk, PERIOD_PS, unit="ps").start(start_high=True)
    await RisingEdge(dut.i_clk)


async def watchdog(dut, cycles):
    for _ in range(cycles):
        await RisingEdge(dut.i_clk)
    raise AssertionError(f"watchdog: still running after {cycles} cycles")


def cycle_now():
    return int(cocotb.utils.get_sim_time("ps")) // PERIOD_PS


# FAKE NIC ON THE FABRIC PORT


class FakeNic:
    """Sends packets with credits and drains its RX buffer with random delay."""

    def __init__(self, dut, index, seed, drain=(1, 6)):
        self.dut = dut
        self.index = index
        self.rng = random.Random(seed)
        self.drain = drain
        self.credits = [RX_CREDITS] * NUM_VC
        self.queue = [deque() for _ in range(NUM_VC)]
        self.current = [None] * NUM_VC
        self.last_vc = 0
        self.sent = []  # (flits, head cycle)
        self.buffered = [0] * NUM_VC
        self.release = [deque() for _ in range(NUM_VC)]
        self.open = [None] * NUM_VC
        self.received = []  # (flits, head cycle, tail cycle)
        self.rx_cycles = []
        self.errors = []
        self.ignore_credits = False
        self.raw = deque()  # (vc, head, tail, data) sent ahead of everything

    def pin(self, name):
        return getattr(self.dut, f"nic{self.index}_{name}")

    def send(self, flits):
        head = parse_packet(flits)[0]
        self.queue[opcode_vc(head["opcode"])].append(list(flits))

    def idle(self):
        return not any(self.queue) and all(c is None for c in self.current)

    async def run(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            now = cycle_now()
            if not int(self.pin("i_rst_n").value):
                self.credits = [RX_CREDITS] * NUM_VC
                self.current = [None] * NUM_VC
                self.buffered = [0] * NUM_VC
                self.release = [deque() for _ in range(NUM_VC)]
                self.open = [None] * NUM_VC
                stim(self.dut, self.index, "o_tx_valid").value = 0
                stim(self.dut, self.index, "o_rx_credit").value = 0
                continue
            pulses = int(self.pin("i_tx_credit").value)
            for vc in range(NUM_VC):
                self.credits[vc] += (pulses >> vc) & 1
                if self.credits[vc] > RX_CREDITS:
                    self.errors.append(f"nic{self.index} VC{vc} holds {self.credits[vc]} credits")
            self._receive(now)
            self._transmit(now)
            self._return_credits(now)

    def _transmit(self, now):
        if self.raw:
            vc, head, tail, data = self.raw.popleft()
            for name, value in (("valid", 1), ("vc", vc), ("head", head), ("tail", tail), ("data", data)):
                stim(self.dut, self.index, f"o_tx_{name}").value = value
            return
        choice = None
        for vc in (1 - self.last_vc, self.last_vc):
            if self.current[vc] is None and self.queue[vc]:
                need = len(self.queue[vc][0])
                if self.ignore_credits or self.credits[vc] >= need:
                    self.current[vc] = [self.queue[vc].popleft(), 0]
            if self.current[vc] is not None and (self.ignore_credits or self.credits[vc] > 0):
                choice = vc
                break
        if choice is None:
            stim(self.dut, self.index, "o_tx_valid").value = 0
            return
        flits, position = self.current[choice]
        self.last_vc = choice
        self.credits[choice] -= 1
        stim(self.dut, self.index, "o_tx_valid").value = 1
        stim(self.dut, self.index, "o_tx_vc").value = choice
        stim(self.dut, self.index, "o_tx_head").value = int(position == 0)
        stim(self.dut, self.index, "o_tx_tail").value = int(position == len(flits) - 1)
        stim(self.dut, self.index, "o_tx_data").value = flits[position]
        if position == 0:
            self.sent.append((flits, now + 1))
        self.current[choice][1] += 1
        if position == len(flits) - 1:
            self.current[choice] = None

    def _receive(self, now):
        if not int(self.pin("i_rx_valid").value):
            return
        self.rx_cycles.append(now)
        vc = int(self.pin("i_rx_vc").value)
        head = int(self.pin("i_rx_head").value)
        tail = int(self.pin("i_rx_tail").value)
        data = int(self.pin("i_rx_data").value)
        self.buffered[vc] += 1
        if self.buffered[vc] > RX_CREDITS:
            self.errors.append(f"nic{self.index} VC{vc} buffer overflow")
        self.release[vc].append(now + self.rng.randint(*self.drain))
        if head:
            if self.open[vc] is not None:
                self.errors.append(f"nic{self.index} VC{vc} head inside packet")
            self.open[vc] = ([], now)
        elif self.open[vc] is None:
            self.errors.append(f"nic{self.index} VC{vc} body outside packet")
            return
        self.open[vc][0].append(data)
        if tail:
            flits, start = self.open[vc]
            self.received.append((flits, start, now))
            self.open[vc] = None

    def _return_credits(self, now):
        value = 0
        for vc in range(NUM_VC):
            if self.release[vc] and self.release[vc][0] <= now:
                self.release[vc].popleft()
                self.buffered[vc] -= 1
                value |= 1 << vc
        stim(self.dut, self.index, "o_rx_credit").value = value


def random_packet(rng, src, dst, path_count=4, opcode=None):
    opcode = opcode if opcode is not None else rng.choice(list(Opcode)[1:])
    fields = {
        "opcode": opcode,
        "src_node": NODES[src],
        "dst_node": NODES[dst],
        "src_vi": rng.randrange(256),
        "dst_vi": rng.randrange(256),
        "path": rng.randrange(path_count),
        "tag": tag_pack(rng.randrange(4096), rng.randrange(1 << 16), rng.randrange(16)),
        "va": rng.randrange(1 << 48),
    }
    payload = b""
    if opcode in (Opcode.WRITE, Opcode.READ_RESP):
        room = 16 * FLIT_BYTES - fields["va"] % FLIT_BYTES
        payload = rng.randbytes(rng.randint(1, min(room, 1024)))
    elif opcode == Opcode.MBX:
        payload = rng.randbytes(rng.randint(1, 64))
    elif opcode == Opcode.READ_REQ:
        fields["len"] = rng.randint(1, 1 << 20)
    elif opcode == Opcode.NACK:
        fields["nack"] = rng.randint(1, 5)
    return build_packet(fields, payload)


async def start_fabric(dut, seed, **kwargs):
    await setup(dut)
    pins = [loop_pins(dut, k) for k in range(3)]
    resets = [getattr(dut, f"nic{k}_i_rst_n") for k in range(3)]
    fabric = Fabric(dut.i_clk, pins, node_ids=NODES, resets=resets, seed=seed, **kwargs).start()
    nics = [FakeNic(dut, k, seed * 10 + k) for k in range(3)]
    for nic in nics:
        cocotb.start_soon(nic.run())
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    for k in range(3):
        getattr(dut, f"nic{k}_i_rst_n").value = 1
    return fabric, nics


async def drain(dut, fabric, nics, limit):
    for _ in range(limit):
        await RisingEdge(dut.i_clk)
        if all(n.idle() for n in nics) and all(p.complete for p in fabric.packets) and not any(
            p.fate == "in flight" for p in fabric.packets
        ):
            break
    # Let the last credits come home
    for _ in range(limit):
        await RisingEdge(dut.i_clk)
        if fabric.quiet():
            break
    for _ in range(fabric.round_trip + 16):
        await RisingEdge(dut.i_clk)


def check_credits_home(nics):
    for nic in nics:
        assert nic.credits == [RX_CREDITS] * NUM_VC, f"nic{nic.index} ends with credits {nic.credits}"
        assert not nic.errors, nic.errors[:5]


# FABRIC TESTS


@cocotb.test()
async def fabric_routes_in_order(dut):
    """Clean fabric: every packet arrives once, intact, in path order, one flit per cycle."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    rng = random.Random(11)
    fabric, nics = await start_fabric(dut, 11)
    fabric.path_delay = {0: 0, 1: 30, 2: 5, 3: 60}
    fabric.path_jitter = {2: 8}
    for _ in range(150):
        src = rng.randrange(3)
        dst = rng.choice([k for k in range(3) if k != src])
        nics[src].send(random_packet(rng, src, dst))
    await drain(dut, fabric, nics, 15000)

    sent = sum(len(n.sent) for n in nics)
    received = sum(len(n.received) for n in nics)
    assert sent == 150 and received == 150, f"sent {sent} received {received}"
    assert len(fabric.delivered()) == 150
    reordered = 0
    for packet in fabric.packets:
        assert packet.crc_ok and not packet.corrupted
        dst_nic = nics[packet.dst]
        matches = [r for r in dst_nic.received if r[0] == packet.flits]
        assert len(matches) == 1, f"{packet} delivered {len(matches)} times"
        assert matches[0][1] == packet.delivered_head_cycle
        assert packet.head["dst_node"] == NODES[packet.dst]
    # Order within one path, and some reordering across paths
    for src in range(3):
        by_key = {}
        for packet in fabric.sent(src=src):
            by_key.setdefault((packet.dst, packet.path, packet.vc), []).append(packet)
        for packets in by_key.values():
            starts = [p.delivered_head_cycle for p in packets]
            assert starts == sorted(starts), "packets on one path were reordered"
        ordered = sorted(fabric.sent(src=src), key=lambda p: p.head_cycle)
        arrivals = [p.delivered_head_cycle for p in ordered]
        reordered += sum(1 for a, b in zip(arrivals, arrivals[1:]) if b < a)
    assert reordered > 0, "path delays produced no reordering"
    for nic in nics:
        assert len(nic.rx_cycles) == len(set(nic.rx_cycles))
    # Query helpers
    first = fabric.first_tx_head(0, 0)
    assert first == min(c for _, c in nics[0].sent)
    check_credits_home(nics)
    assert not fabric.violations


@cocotb.test()
async def fabric_credit_round_trip(dut):
    """One sender streaming to a prompt receiver sees the configured credit round trip."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    rng = random.Random(12)
    fabric, nics = await start_fabric(dut, 12, round_trip=40)
    nics[1].drain = (0, 0)
    for _ in range(40):
        nics[0].send(random_packet(rng, 0, 1, opcode=Opcode.MBX))
    await drain(dut, fabric, nics, 5000)
    # 64 single-credit flits per 40-cycle loop: two-flit packets stall after 64 flits
    heads = [c for _, c in nics[0].sent]
    assert heads[32] - heads[0] >= 40, "credits returned faster than the round trip"
    check_credits_home(nics)


@cocotb.test()
async def fabric_faults(dut):
    """Drop, corrupt, kill a path and hold a receiver. Credits still all come back."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    rng = random.Random(13)
    fabric, nics = await start_fabric(dut, 13)
    fabric.drop_prob = {"request": 0.2, "answer": 0.3, "read": 0.0}
    fabric.corrupt_prob = 0.2
    kill_cycle = cycle_now() + 60
    fabric.kill_path(3, kill_cycle)
    for _ in range(200):
        src = rng.randrange(3)
        dst = rng.choice([k for k in range(3) if k != src])
        nics[src].send(random_packet(rng, src, dst))
    for _ in range(500):
        await RisingEdge(dut.i_clk)
    hold_start = cycle_now()
    fabric.hold(2, 200)
    await drain(dut, fabric, nics, 15000)

    fates = {}
    for packet in fabric.packets:
        fates[packet.fate] = fates.get(packet.fate, 0) + 1
        received = [r for r in nics[packet.dst].received if r[1] == packet.delivered_head_cycle]
        if packet.fate == "delivered":
            assert len(received) == 1
            flits = received[0][0]
            _, _, crc_ok = parse_packet(flits)
            assert crc_ok != packet.corrupted, f"{packet} corrupted {packet.corrupted} crc {crc_ok}"
            assert not (packet.path == 3 and packet.head_cycle >= kill_cycle)
            if packet.dst == 2:
                for cycle in packet.deliver_cycles:
                    assert not hold_start < cycle <= hold_start + 200, "delivered during a hold"
        else:
            assert not packet.deliver_cycles
            if packet.fate == "killed":
                assert packet.path == 3 and packet.head_cycle >= kill_cycle
            if packet.fate == "dropped":
                assert packet.head["opcode"] not in (Opcode.READ_RESP, Opcode.READ_ERR)
    dut._log.info("fates %s", fates)
    assert fates.get("dropped", 0) > 10 and fates.get("killed", 0) > 5
    assert sum(p.corrupted for p in fabric.delivered()) > 10
    check_credits_home(nics)


@cocotb.test()
async def fabric_intercept(dut):
    """A test can drop, delay or duplicate chosen packets."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    rng = random.Random(14)
    fabric, nics = await start_fabric(dut, 14)

    def intercept(packet):
        if packet.opcode == Opcode.ACK:
            return ("delay", 300)
        if packet.opcode == Opcode.MBX:
            return "duplicate"
        if packet.opcode == Opcode.NACK:
            return "drop"
        return None

    fabric.intercept = intercept
    nics[0].send(random_packet(rng, 0, 1, opcode=Opcode.ACK))
    nics[0].send(random_packet(rng, 0, 1, opcode=Opcode.MBX))
    nics[0].send(random_packet(rng, 0, 1, opcode=Opcode.NACK))
    nics[0].send(random_packet(rng, 0, 1, opcode=Opcode.READ_ERR))
    await drain(dut, fabric, nics, 3000)
    got = [parse_packet(r[0])[0]["opcode"] for r in nics[1].received]
    assert sorted(got) == [Opcode.MBX, Opcode.MBX, Opcode.READ_ERR, Opcode.ACK], got
    assert got[-1] == Opcode.ACK, "the delayed ACK was not last"
    mailbox = [r for r in nics[1].received if parse_packet(r[0])[0]["opcode"] == Opcode.MBX]
    assert mailbox[0][0] == mailbox[1][0]
    assert [p.duplicate_of for p in fabric.packets if p.src is None] == [2]
    check_credits_home(nics)


@cocotb.test()
async def fabric_reset_one_node(dut):
    """A node reset in mid-traffic: its link partner resets and credits stay exact."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    rng = random.Random(15)
    fabric, nics = await start_fabric(dut, 15)
    nics[1].drain = (5, 40)
    for _ in range(300):
        src = rng.randrange(3)
        dst = rng.choice([k for k in range(3) if k != src])
        nics[src].send(random_packet(rng, src, dst))
    for _ in range(150):
        await RisingEdge(dut.i_clk)
    dut.nic1_i_rst_n.value = 0
    nics[1].queue = [deque(), deque()]
    for _ in range(10):
        await RisingEdge(dut.i_clk)
    dut.nic1_i_rst_n.value = 1
    await drain(dut, fabric, nics, 15000)
    fates = {}
    for packet in fabric.packets:
        fates[packet.fate] = fates.get(packet.fate, 0) + 1
    dut._log.info("fates %s", fates)
    assert fates.get("reset", 0) + fates.get("truncated", 0) > 0
    check_credits_home(nics)
    assert not fabric.violations


@cocotb.test()
async def fabric_catches_violations(dut):
    """Credit overrun, broken framing and a bad CRC are reported."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    rng = random.Random(16)
    fabric, nics = await start_fabric(dut, 16, strict=False)
    nics[0].ignore_credits = True
    fabric.hold(1, 2000)
    for _ in range(40):
        nics[0].send(random_packet(rng, 0, 1, opcode=Opcode.WRITE))
    bad = random_packet(rng, 2, 0, opcode=Opcode.MBX)
    bad[1] ^= 1
    nics[2].send(bad)
    for _ in range(1500):
        await RisingEdge(dut.i_clk)
    text = "\n".join(fabric.violations)
    assert "without a credit" in text, text[:500]
    assert "bad CRC" in text, text[:500]

    # Body flit with no head, and a head inside a packet
    count = len(fabric.violations)
    body = random_packet(rng, 2, 0, opcode=Opcode.MBX)
    nics[2].raw.extend([(0, 0, 1, body[1]), (0, 1, 0, body[0]), (0, 1, 1, body[0])])
    for _ in range(10):
        await RisingEdge(dut.i_clk)
    text = "\n".join(fabric.violations[count:])
    assert "outside a packet" in text and "head flit inside packet" in text, text


# MEMORY TESTS


class FakeMaster:
    """Drives the memory port of a pretend NIC: AW, W in AW order, AR, and collects responses."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.aw = deque()
        self.w = deque()
        self.ar = deque()
        self.b = []
        self.r = {}
        self.r_beats = []
        self.snoop = 0

    def s(self, name):
        return stim(self.dut, 0, name)

    def p(self, name):
        return getattr(self.dut, f"nic0_{name}")

    def write(self, id, addr, asid, beats, snoop=0, domain=1, size=6, cache=0b1111):
        self.aw.append(
            dict(id=id, addr=addr, len=len(beats) - 1, user=asid, snoop=snoop, domain=domain, size=size, cache=cache)
        )
        for k, (data, strobe) in enumerate(beats):
            self.w.append((data, strobe, int(k == len(beats) - 1)))

    def read(self, id, addr, asid, beats, size=6):
        self.ar.append(dict(id=id, addr=addr, len=beats - 1, user=asid, snoop=0, domain=1, size=size))

    async def run(self):
        self.s("o_m_bready").value = 1
        self.s("o_m_rready").value = 1
        aw_valid = w_valid = ar_valid = False
        while True:
            await RisingEdge(self.dut.i_clk)
            now = cycle_now()
            if aw_valid and int(self.p("i_m_awready").value):
                self.aw.popleft()
                aw_valid = False
            if w_valid and int(self.p("i_m_wready").value):
                self.w.popleft()
                w_valid = False
            if ar_valid and int(self.p("i_m_arready").value):
                self.ar.popleft()
                ar_valid = False
            if int(self.p("i_m_bvalid").value):
                self.b.append((int(self.p("i_m_bid").value), int(self.p("i_m_buser").value), now))
            if int(self.p("i_m_rvalid").value):
                beat = (
                    int(self.p("i_m_rid").value),
                    int(self.p("i_m_rdata").value),
                    int(self.p("i_m_ruser").value),
                    int(self.p("i_m_rlast").value),
                    now,
                )
                self.r_beats.append(beat)
            aw_valid = self._drive_req("aw", self.aw)
            ar_valid = self._drive_req("ar", self.ar)
            if self.w:
                data, strobe, last = self.w[0]
                self.s("o_m_wvalid").value = 1
                self.s("o_m_wdata").value = data
                self.s("o_m_wstrb").value = strobe
                self.s("o_m_wlast").value = last
                w_valid = True
            else:
                self.s("o_m_wvalid").value = 0

    def _drive_req(self, prefix, queue):
        if not queue:
            self.s(f"o_m_{prefix}valid").value = 0
            return False
        req = queue[0]
        self.s(f"o_m_{prefix}valid").value = 1
        for field in ("id", "addr", "len", "user", "snoop", "domain", "size"):
            self.s(f"o_m_{prefix}{field}").value = req[field]
        self.s(f"o_m_{prefix}burst").value = 1
        self.s(f"o_m_{prefix}cache").value = req.get("cache", 0b1111)
        self.s(f"o_m_{prefix}prot").value = 0b010
        return True


async def start_memory(dut, seed, **kwargs):
    await setup(dut, resets=(0,))
    memory = MemoryModel(dut.i_clk, loop_pins(dut, 0), reset=dut.nic0_i_rst_n, seed=seed, **kwargs).start()
    master = FakeMaster(dut, random.Random(seed))
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.nic0_i_rst_n.value = 1
    cocotb.start_soon(master.run())
    return memory, master


async def wait_until(dut, pred, limit):
    for _ in range(limit):
        if pred():
            return
        await RisingEdge(dut.i_clk)
    raise AssertionError("condition not met")


@cocotb.test()
async def memory_write_read_faults(dut):
    """Translated writes and reads, out-of-order B, read latency and fault codes per page."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    rng = random.Random(21)
    memory, master = await start_memory(
        dut, 21, read_latency=(200, 220), b_latency=(5, 60), aw_stall=0.3, w_stall=0.3, ar_stall=0.3
    )
    landed = []
    memory.on_write.append(landed.append)
    asid = 7
    base = 0x5_0000_0000
    memory.map(asid, base, 24 * 4096)
    memory.map(9, base, 4096)
    expect = {}

    # 20 writes of random strobes under IDs 0..7, one page each, since
    # writes under different IDs may land in any order
    for n in range(20):
        beats = []
        va = base + (4 + n) * 4096 + rng.randrange(48) * 64
        count = rng.randint(1, min(16, (4096 - va % 4096) // 64))
        for k in range(count):
            data = rng.randbytes(64)
            strobe = rng.getrandbits(64)
            beats.append((int.from_bytes(data, "little"), strobe))
            for i in range(64):
                if (strobe >> i) & 1:
                    expect[va + 64 * k + i] = data[i]
        master.write(n, va, asid, beats)
    await wait_until(dut, lambda: len(master.b) == 20, 5000)
    assert all(fault == 0 for _, fault, _ in master.b)
    ids = [bid for bid, _, _ in master.b]
    assert sorted(ids) == list(range(20)) and ids != list(range(20)), "B never reordered"
    for va, byte in expect.items():
        assert memory.read(asid, va, 1)[0] == byte
    assert memory.read(9, base, 64) == bytes(64), "ASIDs share a page"
    assert len(landed) == sum(1 for _ in landed) and landed[0].asid == asid

    # A burst never crosses 4 KiB, so a faulting page faults every beat of it
    memory.set_fault(asid, base + 4096, MemFault.PERM, access="r")
    start = cycle_now()
    master.read(3, base + 4096 - 128, asid, 2)
    master.read(4, base + 4096, asid, 4)
    await wait_until(dut, lambda: len(master.r_beats) == 6, 2000)
    assert min(b[4] for b in master.r_beats) - start >= 200, "read latency below the configured 200 cycles"
    beats = sorted(master.r_beats, key=lambda b: (b[0], b[4]))
    assert [b[2] for b in beats] == [0, 0] + [MemFault.PERM] * 4
    assert [b[3] for b in beats] == [0, 1, 0, 0, 0, 1]
    for k in range(2):
        va = base + 4096 - 128 + 64 * k
        assert beats[k][1] == int.from_bytes(memory.read(asid, va, 64), "little")

    # Write into a faulting page: BUSER has the code and nothing lands
    memory.set_fault(asid, base + 2 * 4096, MemFault.PAGE, access="w")
    before = memory.read(asid, base + 2 * 4096 - 128, 256)
    landed.clear()
    full = (1 << 64) - 1
    master.write(4, base + 2 * 4096 - 128, asid, [(int.from_bytes(bytes([k + 1]) * 64, "little"), full) for k in range(2)])
    master.write(5, base + 2 * 4096, asid, [(int.from_bytes(bytes([k + 3]) * 64, "little"), full) for k in range(2)])
    await wait_until(dut, lambda: len(master.b) == 22, 2000)
    assert sorted((b[0], b[1]) for b in master.b[-2:]) == [(4, 0), (5, MemFault.PAGE)]
    assert memory.read(asid, base + 2 * 4096 - 128, 128) == bytes([1]) * 64 + bytes([2]) * 64
    assert memory.read(asid, base + 2 * 4096, 128) == before[128:]
    assert sorted(w.va for w in landed) == [base + 2 * 4096 - 128, base + 2 * 4096 - 64]

    # A transient fault clears after its time
    memory.set_fault(asid, base + 3 * 4096, MemFault.PAGE, access="w", cycles=100)
    master.write(6, base + 3 * 4096, asid, [(7, full)])
    await wait_until(dut, lambda: len(master.b) == 23, 2000)
    assert master.b[-1][1] == MemFault.PAGE
    for _ in range(120):
        await RisingEdge(dut.i_clk)
    master.write(6, base + 3 * 4096, asid, [(7, full)])
    await wait_until(dut, lambda: len(master.b) == 24, 2000)
    assert master.b[-1][1] == MemFault.NONE and memory.read(asid, base + 3 * 4096, 1) == b"\x07"
    assert not memory.violations


@cocotb.test()
async def memory_catches_violations(dut):
    """Bad size, 4 KiB crossing, domain, partial WriteLineUnique and too many reads are reported."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    memory, master = await start_memory(dut, 22, strict=False, read_latency=400)
    memory.map(1, 0x1000, 8 * 4096)
    full = (1 << 64) - 1
    master.write(0, 0x1000, 1, [(0, full)], size=5)
    master.write(1, 0x1FC0, 1, [(0, full), (0, full)])
    master.write(2, 0x3000, 1, [(0, full)], domain=2)
    master.write(3, 0x4000, 1, [(0, full), (0, full >> 1)], snoop=1)
    master.write(4, 0x6010, 1, [(0, full)])
    master.write(5, 0x7000, 1, [(0, full)] * 17)
    master.write(6, 0x7000, 1, [(0, full)], cache=0b0011)
    for n in range(33):
        master.read(n % 32, 0x5000, 1, 1)
    await wait_until(dut, lambda: not master.ar and not master.aw and not master.w, 1000)
    await wait_until(dut, lambda: len(master.b) == 7, 1000)

    # W ahead of any AW, and a pause inside a burst, driven by hand
    master.w.append((0, full, 0))
    await wait_until(dut, lambda: not master.w, 100)
    master.s("o_m_wvalid").value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    text = "\n".join(memory.violations)
    for expected in (
        "size 5",
        "crosses 4 KiB",
        "domain 2",
        "WriteLineUnique",
        "33 reads outstanding",
        "reused before its response",
        "not 64-byte aligned",
        "burst of 17 beats",
        "cache 0x3",
        "W beat sent before its AW",
        "W burst paused",
    ):
        assert expected in text, f"{expected!r} not reported:\n{text}"


@cocotb.test()
async def memory_reset_drops_outstanding(dut):
    """A reset drops every outstanding transaction and nothing is answered after it."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    memory, master = await start_memory(dut, 23, read_latency=100, b_latency=(50, 50))
    memory.map(1, 0x8000, 4096)
    master.write(0, 0x8000, 1, [(5, (1 << 64) - 1)])
    master.read(1, 0x8000, 1, 2)
    await wait_until(dut, lambda: memory.outstanding() == (1, 1), 100)
    master.s("o_m_bready").value = 0
    master.s("o_m_rready").value = 0
    dut.nic0_i_rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.i_clk)
    dut.nic0_i_rst_n.value = 1
    for _ in range(200):
        await RisingEdge(dut.i_clk)
    assert memory.outstanding() == (0, 0)
    assert not master.b and not master.r_beats
    assert memory.read(1, 0x8000, 1) == b"\0", "a write landed after its reset"


# HOST TEST


@cocotb.test()
async def host_store_load_and_launch(dut):
    """Host stores and loads through the pin adapter, with the W acceptance cycle timed."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    await setup(dut, resets=(0,))

    def slave_pin(name):
        # The RAM stands in for the NIC, so it drives the _drv side of NIC outputs
        return stim(dut, 0, name) if name.startswith("o_") else getattr(dut, f"nic0_{name}")

    ram = AxiRam(host_bus(slave_pin, "ram"), dut.i_clk, dut.nic0_i_rst_n, reset_active_level=False, size=1 << 16)
    # The RAM is no NIC and keeps its ready high in reset, so that check is off
    host = HostPort(dut.i_clk, loop_pins(dut, 0), dut.nic0_i_rst_n, strict=False).start()
    w_seen = []

    async def watch_w():
        while True:
            await RisingEdge(dut.i_clk)
            if int(dut.nic0_i_s_wvalid.value) and int(dut.nic0_o_s_wready.value):
                w_seen.append(cycle_now())

    cocotb.start_soon(watch_w())
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.nic0_i_rst_n.value = 1
    await RisingEdge(dut.i_clk)

    data = bytes(range(100))
    assert await host.write(0x1010, data, prot=1) == 0
    read, resp = await host.read(0x1010, 100)
    assert read == data and resp == 0
    assert ram.read(0x1010, 100) == data
    assert await host.write64(0x2000, 0x1122334455667788) == 0
    assert (await host.read64(0x2000))[0] == 0x1122334455667788
    launch = await host.launch(0x3040, bytes(64))
    assert launch.resp == 0 and launch.w_cycle == w_seen[-1], (launch, w_seen[-3:])


@cocotb.test()
async def host_launch_overlapping_stores(dut):
    """Launches from several tasks at once, the first in the cycle reset is released, each get the W cycle of their own last beat."""
    cocotb.start_soon(watchdog(dut, WATCHDOG))
    await setup(dut, resets=(0,))

    def slave_pin(name):
        return stim(dut, 0, name) if name.startswith("o_") else getattr(dut, f"nic0_{name}")

    ram = AxiRam(host_bus(slave_pin, "ram"), dut.i_clk, dut.nic0_i_rst_n, reset_active_level=False, size=1 << 17)
    rng = random.Random(11)
    ram.write_if.w_channel.set_pause_generator(iter(lambda: rng.random() < 0.5, None))
    ram.write_if.aw_channel.set_pause_generator(iter(lambda: rng.random() < 0.3, None))
    host = HostPort(dut.i_clk, loop_pins(dut, 0), dut.nic0_i_rst_n, strict=False).start()

    # Pair the W bursts at the pins with their AWs in AW order
    aw_addrs, last_beats, w_last_at = deque(), deque(), {}

    async def watch_pins():
        while True:
            await RisingEdge(dut.i_clk)
            if int(dut.nic0_i_s_awvalid.value) and int(dut.nic0_o_s_awready.value):
                aw_addrs.append(int(dut.nic0_i_s_awaddr.value))
            if int(dut.nic0_i_s_wvalid.value) and int(dut.nic0_o_s_wready.value) and int(dut.nic0_i_s_wlast.value):
                last_beats.append(cycle_now())
            while aw_addrs and last_beats:
                w_last_at[aw_addrs.popleft()] = last_beats.popleft()

    cocotb.start_soon(watch_pins())

    # Stores of 1 to 12 beats from six tasks, each store in its own 1 KiB slot
    results = []
    in_flight = [0, 0]

    async def storer(index):
        for n in range(12):
            addr = 0x400 * (12 * index + n) + rng.randrange(64)
            data = rng.randbytes(rng.randint(1, 12 * 64 - 63))
            in_flight[0] += 1
            in_flight[1] = max(in_flight)
            launch = await host.launch(addr, data)
            in_flight[0] -= 1
            results.append((addr, launch))
            assert launch.resp == 0 and ram.read(addr, len(data)) == data
            for _ in range(rng.choice((0, 0, 1, 3))):
                await RisingEdge(dut.i_clk)
            for _ in range(rng.randrange(4)):
                await NullTrigger()

    # The host port still sees reset in this cycle, while the master already takes the first store
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    dut.nic0_i_rst_n.value = 1
    tasks = [cocotb.start_soon(storer(index)) for index in range(1, 6)]
    await storer(0)
    for task in tasks:
        await task

    assert in_flight[1] >= 4, f"only {in_flight[1]} stores overlapped"
    wrong = [(hex(addr), launch.w_cycle, w_last_at.get(addr)) for addr, launch in results if launch.w_cycle != w_last_at.get(addr)]
    assert not wrong, f"{len(wrong)} of {len(results)} launches timed from another store, first {wrong[:3]}"
