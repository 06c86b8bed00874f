import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

from . import cover
from .fabric import Fabric
from .host import OKAY, HostPort
from .memory import MemoryModel

PERIOD_PS = 2500
MAX_NICS = 3

# Timer registers that the fabric's resend check follows: (offset in the global line, width)
GLOBAL_BASE = 0x108000
WINDOW_MASK = 0x1FFFFF
TIMER_REGISTERS = {
    0x010: ("TIMEOUT", 24),
    0x018: ("BACKOFF_BASE", 24),
    0x020: ("BACKOFF_MAX", 4),
    0x030: ("LIFETIME", 32),
    0x038: ("FABRIC_LAT", 24),
    0x040: ("RX_HOLD", 24),
    0x088: ("DRAIN", 24),
}
NUM_TRACK = 128  # small build, the one every testbench top instantiates

# Error log and ECC counters
LOG_POP = 0x10A000
LOG_ECC = 6
LOG_DEPTH = 32
ECC_COUNTERS = {"ECC_CORRECTED": 0x10B000 + 8 * 36, "ECC_UNCORRECTED": 0x10B000 + 8 * 37}


def nic_pins(dut, index):
    """Port resolver for one kh_nic of a testbench top.

    The top's own signals n<k>_<port> or nic<k>_<port> come first, because
    Verilator lets cocotb drive those reliably. Otherwise the port of instance
    u_nic<k> is used.
    """
    cache = {}

    def resolve(name):
        if name not in cache:
            handle = None
            for prefix in (f"n{index}_", f"nic{index}_"):
                handle = getattr(dut, prefix + name, None)
                if handle is not None:
                    break
            if handle is None and hasattr(dut, f"u_nic{index}"):
                handle = getattr(getattr(dut, f"u_nic{index}"), name, None)
            if handle is None:
                raise AttributeError(f"{dut._name} has no port {name} for NIC {index}")
            cache[name] = handle
        return cache[name]

    return resolve


def count_nics(dut):
    """NUM_NICS of the top when it has one, else the NICs whose ports are found."""
    if hasattr(dut, "NUM_NICS"):
        return int(dut.NUM_NICS.value)
    count = 0
    while count < MAX_NICS and any(
        hasattr(dut, name) for name in (f"n{count}_o_tx_valid", f"nic{count}_o_tx_valid", f"u_nic{count}")
    ):
        count += 1
    return count


class Watchdog(AssertionError):
    pass


class SnoopedHost(HostPort):
    """HostPort that hands accepted privileged writes of the timer registers to a listener."""

    def __init__(self, *args, on_timer=None, current=None, **kwargs):
        super().__init__(*args, **kwargs)
        self.on_timer = on_timer
        self.current = current

    async def write(self, addr, data, prot=0):
        resp = await super().write(addr, data, prot)
        if resp == OKAY and prot & 1 and self.on_timer is not None:
            self._snoop(addr, bytes(data))
        return resp

    def _snoop(self, addr, data):
        for offset, (name, width) in TIMER_REGISTERS.items():
            first = GLOBAL_BASE + offset
            start = addr & WINDOW_MASK
            lanes = [(first + k - start, k) for k in range(8) if 0 <= first + k - start < len(data)]
            if not lanes:
                continue
            raw = bytearray(self.current(name).to_bytes(8, "little"))
            for position, k in lanes:
                raw[k] = data[position]
            self.on_timer(name, int.from_bytes(raw, "little") & ((1 << width) - 1))


class Nic:
    """Models attached to one kh_nic."""

    def __init__(self, index, pins, reset, host, memory):
        self.index = index
        self.pins = pins
        self.reset = reset
        self.host = host
        self.memory = memory


class Harness:
    """Clock, resets, and host, memory and fabric models for two or three kh_nic instances."""

    def __init__(
        self,
        dut,
        num_nics=None,
        seed=1,
        node_ids=None,
        clock="i_clk",
        fabric_args=None,
        memory_args=None,
        strict=True,
    ):
        self.dut = dut
        self.log = logging.getLogger("cocotb.harness")
        self.rng = random.Random(seed)
        self.clock = getattr(dut, clock)
        count = num_nics if num_nics is not None else count_nics(dut)
        assert count >= 1, "no kh_nic found in the testbench top"
        self.nics = []
        for index in range(count):
            pins = nic_pins(dut, index)
            reset = self._reset_of(pins, dut)
            host = SnoopedHost(
                self.clock,
                pins,
                reset,
                PERIOD_PS,
                strict,
                name=f"host{index}",
                on_timer=lambda name, value, k=index: self.fabric.resend.set_register(k, name, value),
                current=lambda name, k=index: self.fabric.resend.register(k, name),
            )
            memory = MemoryModel(
                self.clock,
                pins,
                reset,
                seed=self.rng.randrange(1 << 30),
                strict=strict,
                period_ps=PERIOD_PS,
                name=f"memory{index}",
                **(memory_args or {}),
            )
            self.nics.append(Nic(index, pins, reset, host, memory))
        self.fabric = Fabric(
            self.clock,
            [nic.pins for nic in self.nics],
            node_ids=node_ids,
            resets=[nic.reset for nic in self.nics],
            seed=self.rng.randrange(1 << 30),
            strict=strict,
            period_ps=PERIOD_PS,
            **(fabric_args or {}),
        )
        self._watchdog = None
        self._open_reads = {nic.index: {} for nic in self.nics}
        for nic in self.nics:
            nic.memory.on_ar.append(lambda req, k=nic.index: self._note_read(k, req))

    def _note_read(self, index, req):
        reads = self.fabric.resend.reads.setdefault(index, [])
        reads.append([req.valid_cycle, None])
        self._open_reads[index].setdefault(req.id, []).append(reads[-1])

    async def _watch_reads(self, nic):
        """Cycle of the last R beat of every read, for the source read of a resend."""
        edge = RisingEdge(self.clock)
        pins = [nic.pins(name) for name in ("i_m_rvalid", "o_m_rready", "i_m_rlast", "i_m_rid")]
        while True:
            await edge
            if nic.reset is not None and not int(nic.reset.value):
                self._open_reads[nic.index] = {}
                continue
            valid, ready, last, rid = pins
            if int(valid.value) and int(ready.value) and int(last.value):
                waiting = self._open_reads[nic.index].get(int(rid.value))
                if waiting:
                    waiting.pop(0)[1] = self.cycle

    @staticmethod
    def _reset_of(pins, dut):
        # A top with one shared reset cannot reset one NIC alone
        try:
            return pins("i_rst_n")
        except AttributeError:
            return getattr(dut, "i_rst_n", None)

    # SHORTCUTS

    def host(self, index):
        return self.nics[index].host

    def memory(self, index):
        return self.nics[index].memory

    @property
    def cycle(self):
        """Index of the current rising edge, counted from time zero as every model counts it."""
        return int(get_sim_time("ps")) // PERIOD_PS

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clock)

    async def until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.clock)

    async def wait_for(self, pred, timeout, what="condition"):
        """Poll pred() each cycle, failing after timeout cycles."""
        deadline = self.cycle + timeout
        while not pred():
            if self.cycle >= deadline:
                raise Watchdog(f"{what} not met within {timeout} cycles")
            await RisingEdge(self.clock)

    # START AND RESET

    async def start(self, reset_cycles=8, watchdog=None):
        """Start the clock, reset every NIC, attach the models."""
        # Inputs start from random values. The clock is held low and reset is
        # driven high and then low before the clock starts, because the NIC's
        # reset stage clears on the falling edge of reset. Written at once, so
        # no clock edge comes from a random start value first.
        self.clock.value = Immediate(0)
        for nic in self.nics:
            if nic.reset is not None:
                nic.reset.value = Immediate(1)
        await Timer(1, unit="ps")
        for nic in self.nics:
            if nic.reset is not None:
                nic.reset.value = Immediate(0)
        await Timer(1, unit="ps")
        Clock(self.clock, PERIOD_PS, unit="ps").start(start_high=True)
        await RisingEdge(self.clock)
        for nic in self.nics:
            nic.memory.start()
            nic.host.start()
        self.fabric.start()
        for nic in self.nics:
            cocotb.start_soon(self._watch_reads(nic))
        if watchdog is not None:
            self.watchdog(watchdog)
        await self.cycles(reset_cycles)
        await self.release()

    async def release(self, indices=None):
        """Take the selected NICs out of reset, changing the reset value after an edge."""
        for index in self._indices(indices):
            if self.nics[index].reset is not None:
                self.nics[index].reset.value = 1

    async def reset(self, indices=None, cycles=8):
        """Reset the selected NICs (all by default) with their memory and link partner."""
        await RisingEdge(self.clock)
        for index in self._indices(indices):
            self.nics[index].reset.value = 0
        await self.cycles(cycles)
        await self.release(indices)

    def _indices(self, indices):
        if indices is None:
            return range(len(self.nics))
        if isinstance(indices, int):
            return [indices]
        return indices

    # WATCHDOG

    def watchdog(self, max_cycles):
        """Fail the test when max_cycles more cycles have passed."""
        if self._watchdog is not None:
            self._watchdog.cancel()
        self._watchdog = cocotb.start_soon(self._watch(self.cycle + max_cycles))

    async def _watch(self, deadline):
        while self.cycle < deadline:
            await RisingEdge(self.clock)
        raise Watchdog(f"watchdog: test still running at cycle {self.cycle}")

    def software_rules(self):
        """The DRAIN register rules that the run's own settings and memory times break, one line per node."""
        lines = []
        for nic in self.nics:
            value = lambda name, k=nic.index: self.fabric.resend.register(k, name)  # noqa: E731
            reads = [end - start for start, end in self.fabric.resend.reads.get(nic.index, []) if end is not None]
            writes = [w.cycle - w.aw_valid_cycle for w in nic.memory.writes]
            longest = max(reads + writes, default=0)
            limit = value("FABRIC_LAT") + value("RX_HOLD")
            broken = []
            if value("LIFETIME") <= limit:
                broken.append(f"L {value('LIFETIME')} <= W + H {limit}")
            if value("DRAIN") <= 2 * (limit + longest):
                broken.append(f"D {value('DRAIN')} <= 2 * (W + H + M) {2 * (limit + longest)}")
            for name in ("TIMEOUT", "BACKOFF_BASE"):
                if value(name) < 2 * NUM_TRACK:
                    broken.append(f"{name} {value(name)} < 2 * NUM_TRACK")
            lines.append(
                f"nic{nic.index} W + H {limit}, M {longest} (read {max(reads, default=0)}, write"
                f" {max(writes, default=0)}): " + ("; ".join(broken) if broken else "within the rules")
            )
        return lines

    async def check_ecc_quiet(self):
        """In a run without injected errors, fail on any ECC count or type 6 record of any node.

        The runner passes +kh_ecc_quiet to such runs. The log is read out, so
        this goes last among the end checks.
        """
        if "kh_ecc_quiet" not in cocotb.plusargs:
            return
        problems = []
        for nic in self.nics:
            for name, addr in ECC_COUNTERS.items():
                value, resp = await nic.host.read64(addr, 1)
                assert resp == OKAY, f"nic{nic.index} {name} read refused"
                if value & 0xFFFF_FFFF:
                    problems.append(f"nic{nic.index} {name} = {value & 0xFFFF_FFFF}")

            # One more read than the log holds, so an empty read ends it
            for _ in range(LOG_DEPTH + 1):
                data, resp = await nic.host.read(LOG_POP, 16, 1)
                assert resp == OKAY, f"nic{nic.index} LOG_POP read refused"
                word = int.from_bytes(data[0:8], "little")
                if not word >> 63:
                    break
                if word & 0xFF == LOG_ECC:
                    tag = int.from_bytes(data[8:12], "little")
                    problems.append(
                        f"nic{nic.index} log record type 6, VI {(word >> 24) & 0xFF},"
                        f" RAM {(tag >> 16) & 0xFF:#04x} index {tag & 0xFFFF}"
                    )
        assert not problems, "ECC errors in a run without injected errors: " + "; ".join(problems)

    def check(self):
        """Fail on any protocol violation recorded by a model in non-strict mode, or a late resend."""
        cover.sample_fabric(self.fabric)
        self.log.info("resend bound: %s", self.fabric.resend.summary())
        for line in self.software_rules():
            self.log.info("software rules: %s", line)
        if not self.fabric.resend.defer:
            self.fabric.resend.check()
        problems = list(self.fabric.violations)
        for nic in self.nics:
            problems += nic.memory.violations + nic.host.violations
        assert not problems, "\n".join(problems[:20])
