import bisect
import logging
import os
import re
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from env.report import figure
from env.harness import Harness, Watchdog  # noqa: E402
from khmodel import SMALL, NicModel, Scoreboard  # noqa: E402
from khmodel import packet as pk  # noqa: E402
from khmodel import regs as R  # noqa: E402

NODES = (0x0A, 0x0B)
INCARNATIONS = (0x1A1, 0x2B2)
PRIV = 1
PDID = 0x55
ODD_PDID = 0x66  # VI 7 of each node, for mismatch tests
TEST_VIS = range(8)
WRITE_BASE = 0x1000_0000
MBX_BASE = 0x4000_0000
VI_STRIDE = 0x10_0000
TX_LATENCY_MAX = 12
RX_LATENCY_MAX = 10

# Short timers keep retries inside a test. L > W + H, and D > 2 * (W + H + M) with M up to 200 cycles
TEST_GLOBALS = {
    "TIMEOUT": 1024,
    "BACKOFF_BASE": 512,
    "BACKOFF_MAX": 2,
    "RETRY_LIMIT": 4,
    "FABRIC_LAT": 200,
    "RX_HOLD": 200,
    "DRAIN": 1200,
    "LIFETIME": 6000,
}


def pdid_of(vi):
    return ODD_PDID if vi == 7 else PDID


def asid_of(node_index, vi):
    return 0x100 * (node_index + 1) + vi


def write_va(vi, offset=0):
    return WRITE_BASE + vi * VI_STRIDE + offset


def mbx_va(vi):
    return MBX_BASE + vi * VI_STRIDE


class Bench:
    """Two kh_nic instances with their host, memory and fabric models, one NicModel each and a scoreboard."""

    def __init__(self, dut, seed=1, memory_args=None, fabric_args=None, watchdog=60000):
        self.dut = dut
        self.log = logging.getLogger("cocotb.bench")
        self.h = Harness(dut, num_nics=2, seed=seed, node_ids=NODES, memory_args=memory_args, fabric_args=fabric_args)
        self.fabric = self.h.fabric
        self.models = [
            NicModel(SMALL, name=f"nic{k}", fault_of=self._fault_of(self.h.memory(k))) for k in range(2)
        ]
        self.sb = Scoreboard(self.models, self.fabric, [self.h.memory(k) for k in range(2)])
        self.watchdog_cycles = watchdog
        self.launches = []
        self.mbx_log2 = {}
        self.epoch = [0, 0]  # resets of each node, so launches cut off by a reset are skipped at the end

    @staticmethod
    def _fault_of(memory):
        def fault_of(asid, va):
            entry = memory.smmu.entry(asid, va)
            if entry is None:
                return R.MF_PAGE, False
            return entry.write_fault, entry.fault_until is not None

        return fault_of

    @property
    def cycle(self):
        return self.h.cycle

    def host(self, k):
        return self.h.host(k)

    def memory(self, k):
        return self.h.memory(k)

    # START AND SETUP

    async def start(self):
        await self.h.start(watchdog=self.watchdog_cycles)
        cocotb.start_soon(self._tick())

    async def _tick(self):
        # Timeouts are judged as windows, so every 8 cycles is fine enough
        while True:
            await self.h.cycles(8)
            self.sb.tick(self.cycle)

    async def program(self, k, vis=TEST_VIS, mbx_log2=3, globals_=None, wait_quiet=True, incarnation=None):
        """Node ID, incarnation, timers and contexts with mailbox rings, then the quiet period."""
        model = self.models[k]
        await self.write(k, R.global_addr("NODE_ID"), NODES[k].to_bytes(8, "little"), PRIV)
        incarnation = INCARNATIONS[k] if incarnation is None else incarnation
        await self.write(k, R.global_addr("INCARNATION"), incarnation.to_bytes(8, "little"), PRIV)
        settings = dict(TEST_GLOBALS, **(globals_ or {}))
        lifetime = settings.pop("LIFETIME")
        for name, value in settings.items():
            await self.write(k, R.global_addr(name), value.to_bytes(8, "little"), PRIV)
        for vi in vis:
            log2 = mbx_log2[vi] if isinstance(mbx_log2, dict) else mbx_log2
            await self.enable_vi(k, vi, log2)
        await self.write(k, R.global_addr("LIFETIME"), lifetime.to_bytes(8, "little"), PRIV)
        model.lifetime_written = self.cycle
        if wait_quiet:
            await self.wait_quiet(k)

    async def enable_vi(self, k, vi, mbx_log2=3, pdid=None, asid=None):
        pdid = pdid_of(vi) if pdid is None else pdid
        asid = asid_of(k, vi) if asid is None else asid
        line = bytearray(64)
        line[0:8] = (1 | pdid << 16 | asid << 32).to_bytes(8, "little")
        line[0x10:0x18] = (mbx_log2 << 8).to_bytes(8, "little")
        line[0x18:0x20] = mbx_va(vi).to_bytes(8, "little")
        memory = self.memory(k)
        memory.map(asid, mbx_va(vi), 64 << mbx_log2)
        memory.map(asid, write_va(vi), 0x10000)
        self.mbx_log2[(k, vi)] = mbx_log2
        resp = await self.write(k, R.ctx_addr(vi), bytes(line), PRIV)
        assert resp == 0, f"context write of VI {vi} refused"

    async def wait_quiet(self, k, timeout=None):
        """Wait for STATUS bit 0 to clear, and check it cleared one lifetime after the LIFETIME write."""
        model = self.models[k]
        lifetime = model.g("LIFETIME")
        deadline = self.cycle + (timeout or lifetime + 2000)
        while True:
            value, _ = await self.host(k).read64(R.global_addr("STATUS"), PRIV)
            if not value & 1:
                break
            if self.cycle > deadline:
                raise Watchdog(f"nic{k} quiet period still running at cycle {self.cycle}")
            await self.h.cycles(64)
        elapsed = self.cycle - model.lifetime_written
        assert elapsed >= lifetime - 8, f"nic{k} quiet period ended after {elapsed} cycles, LIFETIME {lifetime}"
        # The model drops until the NIC's own end of the quiet period
        model.quiet_until = min(model.quiet_until, self.cycle)

    async def setup(self, **kwargs):
        await self.start()
        for k in range(2):
            await self.program(k, wait_quiet=False, **kwargs)
        for k in range(2):
            await self.wait_quiet(k)

    # HOST ACCESS

    async def write(self, k, addr, data, prot=0):
        """Store through the host port, checked against the model's response."""
        resp, _ = await self.write_beats(k, addr, data, prot)
        return resp

    async def write_beats(self, k, addr, data, prot=0):
        model = self.models[k]
        want, beats = model.write(addr, data, privileged=bool(prot & 1), now=self.cycle)
        result = await self.host(k).launch(addr, data, prot)
        if result.resp is None:
            # A reset of the node flushed the store
            return None, beats
        for beat in beats:
            if beat.launch is not None:
                beat.launch.w_cycle = result.w_cycle
                beat.launch.epoch = self.epoch[k]
                self.launches.append((k, beat.launch))
        assert result.resp == want, (
            f"nic{k} write {addr:#x} got resp {result.resp}, model {want} (reasons {[b.reason for b in beats]})"
        )
        return result.resp, beats

    async def read64(self, k, addr, prot=0, check=True):
        value, resp = await self.host(k).read64(addr, prot)
        want, reason = self.models[k].read_word(addr, privileged=bool(prot & 1))
        if reason:
            self.models[k].refuse(addr >> 12 if addr < R.PRIV_BASE else 0, reason)
        assert resp == (2 if reason else 0), f"nic{k} read {addr:#x} resp {resp}, model reason {reason}"
        if check and want is not None:
            assert value == want, f"nic{k} read {addr:#x} = {value:#x}, model {want:#x}"
        return value

    async def launch(self, k, vi, chan, payload, dst_vi, va=0, mailbox=False, dst_node=None, size=None):
        """Payload line and command line in one two-beat store. Returns the model's launch."""
        dst_node = NODES[1 - k] if dst_node is None else dst_node
        size = len(payload) if size is None else size
        line = bytes(payload) + bytes(64 - len(payload))
        command = va.to_bytes(8, "little") + R.launch_word(dst_node, dst_vi, size, mailbox).to_bytes(4, "little")
        resp, beats = await self.write_beats(k, R.chan_addr(vi, chan, R.CH_PAYLOAD), line + command)
        assert resp in (0, None), f"launch store of {vi}.{chan} refused"
        return beats[-1].launch

    async def ready_channel(self, k, vi, chan, timeout=20000):
        """Before reusing a channel, wait for the NIC to show its last launch finished."""
        if self.models[k].chan[vi][chan].launch is not None:
            await self.wait_channel(k, vi, chan, timeout)

    async def wait_channel(self, k, vi, chan, timeout=20000):
        """Poll CH_STATUS until the channel leaves ONGOING. Returns (state, code)."""
        deadline = self.cycle + timeout
        while True:
            value, resp = await self.host(k).read64(R.chan_addr(vi, chan, R.CH_STATUS))
            assert resp == 0
            if value & 7 != R.ONGOING:
                return value & 7, (value >> 8) & 0xFF
            if self.cycle > deadline:
                raise Watchdog(f"nic{k} channel {vi}.{chan} still ONGOING")
            await self.h.cycles(16)

    # SETTLING AND END CHECKS

    async def settle(self, timeout=30000):
        """Wait until the models expect nothing and the fabric is empty."""
        deadline = self.cycle + timeout
        while not (self.sb.settled() and self.fabric.quiet()):
            if self.cycle > deadline:
                raise Watchdog("not settled:\n" + "\n".join(self.sb.outstanding()[:20]))
            self._raise_errors()
            await self.h.cycles(16)
        await self.h.cycles(64)

    def _raise_errors(self):
        problems = self.sb.all_errors()
        assert not problems, "\n".join(problems[:30])

    async def check_channels(self):
        for k, launch in self.launches:
            channel = self.models[k].chan[launch.vi][launch.chan]
            if channel.launch is not launch:
                continue
            state, code = await self.wait_channel(k, launch.vi, launch.chan)
            want = launch.final
            assert (state, code) == want, f"nic{k} {launch}: channel {R.STATE_NAMES[state]} code {code}, model {want}"
            await self.read64(k, R.chan_addr(launch.vi, launch.chan, R.CH_STATUS))

    async def check_counters(self, k):
        data, resp = await self.host(k).read(R.COUNTER_BASE, 8 * len(R.COUNTERS), PRIV)
        assert resp == 0
        model = self.models[k]
        wrong = []
        for index, name in enumerate(R.COUNTERS):
            value = int.from_bytes(data[8 * index : 8 * index + 4], "little")
            if name in model.loose:
                continue
            if value != model.counters[index]:
                wrong.append(f"{name} = {value}, model {model.counters[index]}")
        assert not wrong, f"nic{k} counters: " + ", ".join(wrong)

    def cut_off(self, k, launch):
        """True for a launch whose node was reset before it finished."""
        return launch.final is None and launch.epoch != self.epoch[k]

    def check_memory(self):
        for k, launch in self.launches:
            if launch.mailbox or launch.bad or self.cut_off(k, launch):
                continue
            dst = NODES.index(launch.dst_node) if launch.dst_node in NODES else None
            if dst is None:
                continue
            dst_model = self.models[dst]
            asid = dst_model.ctx[launch.dst_vi].asid
            seen = self.memory(dst).read(asid, launch.va, launch.size)
            if launch.final == (R.ACKED, R.ST_OK):
                assert seen == launch.payload, f"{launch}: memory {seen.hex()} != {launch.payload.hex()}"
                continue
            for i in range(launch.size):
                page = (launch.va + i) >> 12
                code, _ = dst_model.fault_of(asid, page << 12)
                allowed = {0} if (code != R.MF_NONE or launch.final[1] == R.ST_PROT) else {0, launch.payload[i]}
                assert seen[i] in allowed, f"{launch}: byte {i} is {seen[i]:#x} after {launch.final}"

    async def check_mailboxes(self):
        delivered = {}
        for k, model in enumerate(self.models):
            for vi, ctx in enumerate(model.ctx):
                if not ctx.enabled:
                    continue
                await self.read64(k, R.user_addr(vi, R.MBX_TAIL))
                size = 1 << ctx.log2(8)
                box = model.mbx[vi]
                for position in range(max(0, ctx.mbx_tail - size), ctx.mbx_tail):
                    message = box.ring[position]
                    seen = self.memory(k).read(ctx.asid, ring_base(ctx) + (position % size) * 64, 64)
                    want = message.payload + bytes(64 - len(message.payload))
                    assert seen == want, f"nic{k} VI {vi} slot {position}: {seen.hex()} != {want.hex()}"
            for message in model.history:
                node, inc, index, gen = message.key
                delivered[(node, inc, index, gen)] = delivered.get((node, inc, index, gen), 0) + 1
        for k, launch in self.launches:
            if not launch.mailbox or launch.bad or launch.index is None:
                continue
            if self.cut_off(k, launch):
                assert delivered.get((NODES[k], launch.inc, launch.index, launch.gen), 0) <= 1
                continue
            times = delivered.get((NODES[k], launch.inc, launch.index, launch.gen), 0)
            if launch.final == (R.ACKED, R.ST_OK):
                assert times == 1, f"nic{k} {launch}: ACKED and enqueued {times} times"
            elif launch.final[0] == R.TIMEOUT:
                assert times <= 1, f"nic{k} {launch}: enqueued {times} times"
            else:
                assert times == 0, f"nic{k} {launch}: {launch.final} yet enqueued {times} times"

    def tx_latency(self):
        """(launch, cycles, idle) for every first copy. Idle: no other flit left the node from 12 cycles
        before the launching store to the head flit, which is when the 12-cycle target applies."""
        flits = {k: sorted(c for p in self.fabric.sent(src=k) for c in p.send_cycles) for k in range(2)}
        out = []
        for k, launch in self.launches:
            if not launch.copies or launch.w_cycle is None:
                continue
            head = launch.copies[0][1]
            first = bisect.bisect_left(flits[k], launch.w_cycle - TX_LATENCY_MAX)
            idle = first >= len(flits[k]) or flits[k][first] >= head
            out.append((launch, head - launch.w_cycle, idle))
        return out

    def report_latency(self):
        tx = self.tx_latency()
        idle = [cycles for _, cycles, quiet in tx if quiet]
        # The runner passes the test name as a regular expression
        test = (re.findall(r"\w+", os.environ.get("COCOTB_TEST_FILTER", "")) or [""])[-1]
        if tx:
            figure(
                self.log,
                f"TXLAT {test}: {len(idle)} launches with an idle port, worst "
                f"{max(idle) if idle else '-'} cycles (target {TX_LATENCY_MAX}); worst of all "
                f"{len(tx)} launches {max(cycles for _, cycles, _ in tx)}",
            )
        rx = self.sb.rx_latency
        if rx:
            worst = max(cycles for _, _, cycles in rx)
            figure(
                self.log,
                f"RXLAT {test}: {len(rx)} mailbox packets, worst {worst} cycles (target {RX_LATENCY_MAX})",
            )
        self._save_latency(tx, rx)
        return tx, rx

    def _save_latency(self, tx, rx):
        # One line per test next to the results file, for the report
        results = os.environ.get("COCOTB_RESULTS_FILE")
        if not results:
            return
        idle = [cycles for _, cycles, quiet in tx if quiet]
        line = (
            f"{os.environ.get('COCOTB_TEST_FILTER', '')} tx_idle {len(idle)} worst {max(idle, default=-1)}"
            f" tx_all {len(tx)} worst {max((c for _, c, _ in tx), default=-1)}"
            f" rx {len(rx)} worst {max((c for _, _, c in rx), default=-1)}\n"
        )
        with open(Path(results).parent / "latency.txt", "a") as out:
            out.write(line)

    def check_latency(self, rx=True, min_idle=1):
        tx, rx_seen = self.report_latency()
        over = [f"{launch}: {cycles}" for launch, cycles, idle in tx if idle and cycles > TX_LATENCY_MAX]
        assert not over, "TX latency over target: " + "; ".join(over[:10])
        assert sum(idle for _, _, idle in tx) >= min_idle, "no launch saw an idle port"
        if rx:
            over = [f"nic{k} VI {vi}: {cycles}" for k, vi, cycles in rx_seen if cycles > RX_LATENCY_MAX]
            assert not over, "RX latency over target: " + "; ".join(over[:10])
            assert rx_seen, "no mailbox packet was measured"

    async def finish(self, counters=True, timeout=30000):
        await self.settle(timeout)
        self._raise_errors()
        await self.check_channels()
        self.check_memory()
        await self.check_mailboxes()
        if counters:
            for k in range(2):
                await self.check_counters(k)
        self.h.check()
        self._raise_errors()
        await self.h.check_ecc_quiet()


def ring_base(ctx):
    return ctx.mbx_base & ((1 << 48) - 64)


def mailbox_payload(tag, size=24):
    """Unique payload, so each slot write names its message."""
    text = f"{tag}:".encode()
    return (text * (size // len(text) + 1))[:size]


__all__ = ["Bench", "NODES", "PRIV", "PDID", "R", "pk", "mailbox_payload", "write_va", "mbx_va", "asid_of", "ring_base"]
