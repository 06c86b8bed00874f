import logging

import cocotb
from cocotb.triggers import RisingEdge
from top_tb import NODES, TEST_GLOBALS, Bench, R, pk, write_va

SENDER_VI, LOAD_VI, DST_VI = 0, 1, 2
LOAD_DEPTH = 24  # accesses of the load kept outstanding
NACK_DELAY = 20
# A resend is requested within 64 cycles of its due time, and on an idle port waits at most for 64 staged
# flits and its own two, plus the packetizer's TX latency of 12
RESEND_BOUND = 64 + 64 + 2 + 12


def busy_nack(copy):
    """NACK BUSY from node 1 for a copy that node 1 never saw."""
    head = copy.head
    fields = {
        "opcode": pk.NACK,
        "nack": pk.N_BUSY,
        "dst_node": head["src_node"],
        "src_node": head["dst_node"],
        "dst_vi": head["src_vi"],
        "src_vi": head["dst_vi"],
        "path": head["path"],
        "tag": head["tag"],
        "inc": head["inc"],
    }
    return pk.as_ints(pk.build(fields))


class RegisterLoad:
    """Software of LOAD_VI on node 0 reading its own CH_STATUS, or writing its own payload lines, as fast as the port takes them."""

    def __init__(self, bench, kind):
        self.bench = bench
        self.kind = kind
        self.host = bench.host(0)
        self.pins = bench.h.nics[0].pins
        self.running = False
        self.tasks = []
        self.refused = 0
        self.accesses = 0
        self.cycles = 0
        self.busy_cycles = 0  # cycles with ARVALID, or AWVALID and WVALID, high

    def start(self):
        self.running = True
        self.tasks = [cocotb.start_soon(self._access(n)) for n in range(LOAD_DEPTH)]
        self.tasks.append(cocotb.start_soon(self._watch()))

    async def stop(self):
        self.running = False
        for task in self.tasks[:-1]:
            await task
        self.tasks[-1].cancel()

    async def _access(self, n):
        while self.running:
            if self.kind == "read":
                _, resp = await self.host.read64(R.chan_addr(LOAD_VI, n % 4, R.CH_STATUS))
            else:
                line = bytes((n + k) & 0xFF for k in range(64))
                resp = await self.host.write(R.chan_addr(LOAD_VI, n % 4, R.CH_PAYLOAD), line)
            self.accesses += 1
            self.refused += resp != 0

    async def _watch(self):
        if self.kind == "read":
            signals = [self.pins("i_s_arvalid")]
        else:
            signals = [self.pins("i_s_awvalid"), self.pins("i_s_wvalid")]
        # The first accesses need a few cycles to reach the port
        await self.bench.h.cycles(4)
        while self.running:
            await RisingEdge(self.bench.h.clock)
            self.cycles += 1
            self.busy_cycles += all(int(s.value) for s in signals)

    def summary(self):
        share = self.busy_cycles / max(self.cycles, 1)
        return f"{self.kind} load: {self.accesses} accesses, {self.refused} refused, valid on {share:.1%} of {self.cycles} cycles"


async def resend_under_load(dut, seed, kind):
    bench = Bench(dut, seed=seed, watchdog=60000)
    # One log line per load access would swamp the run's log
    logging.getLogger("cocotb.host0").setLevel(logging.WARNING)
    await bench.setup()
    fabric = bench.fabric
    held = {}

    def drop_first(packet):
        head = packet.head
        if packet.src == 0 and head["opcode"] == pk.WRITE and head["src_vi"] == SENDER_VI and "copy" not in held:
            held["copy"] = packet
            return "drop"
        return None

    def answer_busy(packet):
        if packet is held.get("copy") and "nack" not in held:
            held["nack"] = fabric.inject(0, busy_nack(packet), vc=1, delay=NACK_DELAY)

    fabric.intercept = drop_first
    fabric.on_send.append(answer_busy)
    payload = bytes(range(7, 47))
    await bench.launch(0, SENDER_VI, 0, payload, dst_vi=DST_VI, va=write_va(DST_VI, 0x140))
    await bench.h.wait_for(lambda: "nack" in held and held["nack"].fate == "delivered", 2000, "NACK BUSY at node 0")
    fabric.intercept = None

    # Register load from the NACK on
    load = RegisterLoad(bench, kind)
    load.start()
    nack_cycle = held["nack"].delivered_tail_cycle
    due = nack_cycle + TEST_GLOBALS["BACKOFF_BASE"]
    key = (held["copy"].head["tag_index"], held["copy"].head["tag_gen"])

    def resends():
        return [
            p
            for p in fabric.sent(src=0, opcode=pk.WRITE, after=nack_cycle)
            if (p.head["tag_index"], p.head["tag_gen"]) == key
        ]

    # The design drops a copy held for D / 2, so nothing can leave later than this
    give_up = due + 64 + TEST_GLOBALS["DRAIN"]
    while not resends() and bench.cycle < give_up:
        await bench.h.cycles(8)
    await load.stop()
    bench.log.info("%s", load.summary())
    assert load.refused == 0, f"{load.refused} load accesses refused"
    assert load.busy_cycles >= 0.95 * load.cycles, f"the load was not applied: {load.summary()}"

    state, code = await bench.wait_channel(0, SENDER_VI, 0)
    copies = resends()
    left = copies[0].head_cycle if copies else None
    bench.log.info("NACK BUSY at %d, resend due %d, resend left at %s, channel %s code %d", nack_cycle, due, left, R.STATE_NAMES[state], code)
    problems = []
    if left is None:
        problems.append(f"no resend left by cycle {give_up}")
    elif left > due + RESEND_BOUND:
        problems.append(f"resend left at {left}, {left - due} cycles after it fell due")
    if (state, code) != (R.ACKED, R.ST_OK):
        problems.append(f"channel {SENDER_VI}.0 ended {R.STATE_NAMES[state]} code {code}, expected ACKED")
    if problems:
        raise AssertionError(
            f"packetizer WRITE of VI {SENDER_VI} to node {NODES[1]:#x}, first copy NACKed BUSY at cycle {nack_cycle}"
            f" (resend due {due}), under a {kind} load of VI {LOAD_VI} ({load.summary()}): " + "; ".join(problems)
        )
    await bench.finish()


@cocotb.test()
async def test_resend_under_status_reads(dut):
    await resend_under_load(dut, 1201, "read")


@cocotb.test()
async def test_resend_under_payload_writes(dut):
    await resend_under_load(dut, 1202, "write")
