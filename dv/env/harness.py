import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from .fabric import Fabric
from .host import HostPort
from .memory import MemoryModel

PERIOD_PS = 2500
MAX_NICS = 3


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
            host = HostPort(self.clock, pins, reset, PERIOD_PS, strict, name=f"host{index}")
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
        for nic in self.nics:
            if nic.reset is not None:
                nic.reset.value = 0
        Clock(self.clock, PERIOD_PS, unit="ps").start(start_high=True)
        await RisingEdge(self.clock)
        for nic in self.nics:
            nic.memory.start()
            nic.host.start()
        self.fabric.start()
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

    def check(self):
        """Fail on any protocol violation recorded by a model in non-strict mode."""
        problems = list(self.fabric.violations)
        for nic in self.nics:
            problems += nic.memory.violations + nic.host.violations
        assert not problems, "\n".join(problems[:20])
