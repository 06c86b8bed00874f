import copy
import logging
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from .fabric import ProtocolError
from .packet import FLIT_BYTES, PAGE_BYTES, MemFault

PAGE_SHIFT = 12
AXSIZE_64B = 6
BURST_INCR = 1
DOMAIN_INNER = 1
SNOOP_WRITE_UNIQUE = 0
SNOOP_WRITE_LINE_UNIQUE = 1
SNOOP_READ_ONCE = 0
MAX_READS = 32
MAX_WRITES = 32
MAX_BEATS = 16
CACHE_WRITE_BACK = 0b1111
PROT_DATA = 0b010
FULL_STROBE = (1 << FLIT_BYTES) - 1

MEMORY_PORTS = (
    "o_m_awvalid",
    "i_m_awready",
    "o_m_awid",
    "o_m_awaddr",
    "o_m_awlen",
    "o_m_awsize",
    "o_m_awburst",
    "o_m_awlock",
    "o_m_awcache",
    "o_m_awqos",
    "o_m_awprot",
    "o_m_awdomain",
    "o_m_awsnoop",
    "o_m_awbar",
    "o_m_awuser",
    "o_m_wvalid",
    "i_m_wready",
    "o_m_wdata",
    "o_m_wstrb",
    "o_m_wlast",
    "i_m_bvalid",
    "o_m_bready",
    "i_m_bid",
    "i_m_bresp",
    "i_m_buser",
    "o_m_arvalid",
    "i_m_arready",
    "o_m_arid",
    "o_m_araddr",
    "o_m_arlen",
    "o_m_arsize",
    "o_m_arburst",
    "o_m_arlock",
    "o_m_arcache",
    "o_m_arqos",
    "o_m_arprot",
    "o_m_ardomain",
    "o_m_arsnoop",
    "o_m_arbar",
    "o_m_aruser",
    "i_m_rvalid",
    "o_m_rready",
    "i_m_rid",
    "i_m_rdata",
    "i_m_rresp",
    "i_m_rlast",
    "i_m_ruser",
)


# SMMU AND BACKING STORE


@dataclass
class PageEntry:
    pa: int  # physical page base
    read_fault: int = MemFault.NONE
    write_fault: int = MemFault.NONE
    fault_until: int = None  # cycle at which a transient fault clears


class Smmu:
    """Per-ASID page tables of 4 KiB pages with per-page fault codes."""

    def __init__(self, pa_base=0x1_0000_0000):
        self.tables = {}
        self.next_pa = pa_base

    def map(self, asid, va, size=PAGE_BYTES, pa=None):
        """Map every page that [va, va + size) touches. Returns the PA of va."""
        first = va >> PAGE_SHIFT
        last = (va + max(size, 1) - 1) >> PAGE_SHIFT
        table = self.tables.setdefault(asid, {})
        for page in range(first, last + 1):
            if page in table:
                continue
            if pa is not None:
                base = (pa & ~(PAGE_BYTES - 1)) + ((page - first) << PAGE_SHIFT)
            else:
                base = self.next_pa
                self.next_pa += PAGE_BYTES
            table[page] = PageEntry(pa=base)
        return table[first].pa | (va & (PAGE_BYTES - 1))

    def unmap(self, asid, va, size=PAGE_BYTES):
        table = self.tables.get(asid, {})
        for page in range(va >> PAGE_SHIFT, ((va + max(size, 1) - 1) >> PAGE_SHIFT) + 1):
            table.pop(page, None)

    def set_fault(self, asid, va, code, access="rw", size=PAGE_BYTES, until=None):
        """Mark mapped pages faulting for reads, writes or both. code NONE clears."""
        table = self.tables.get(asid, {})
        for page in range(va >> PAGE_SHIFT, ((va + max(size, 1) - 1) >> PAGE_SHIFT) + 1):
            entry = table.get(page)
            if entry is None:
                raise KeyError(f"asid {asid} va {page << PAGE_SHIFT:#x} is not mapped")
            if "r" in access:
                entry.read_fault = code
            if "w" in access:
                entry.write_fault = code
            entry.fault_until = until

    def clear_fault(self, asid, va, size=PAGE_BYTES):
        self.set_fault(asid, va, MemFault.NONE, "rw", size)

    def entry(self, asid, va):
        return self.tables.get(asid, {}).get(va >> PAGE_SHIFT)

    def translate(self, asid, va, write, now=None):
        """(pa, fault code). An unmapped page is a page fault."""
        entry = self.entry(asid, va)
        if entry is None:
            return None, MemFault.PAGE
        if entry.fault_until is not None and now is not None and now >= entry.fault_until:
            entry.read_fault = entry.write_fault = MemFault.NONE
            entry.fault_until = None
        fault = entry.write_fault if write else entry.read_fault
        return entry.pa | (va & (PAGE_BYTES - 1)), fault


class SparseMemory:
    """Byte store by physical page."""

    def __init__(self):
        self.pages = {}

    def _page(self, pa):
        return self.pages.setdefault(pa >> PAGE_SHIFT, bytearray(PAGE_BYTES))

    def write(self, pa, data, strobe=None):
        for i, byte in enumerate(data):
            if strobe is None or (strobe >> i) & 1:
                self._page(pa + i)[(pa + i) & (PAGE_BYTES - 1)] = byte

    def read(self, pa, size):
        out = bytearray()
        for i in range(size):
            page = self.pages.get((pa + i) >> PAGE_SHIFT)
            out.append(page[(pa + i) & (PAGE_BYTES - 1)] if page is not None else 0)
        return bytes(out)


# EVENTS SEEN BY TESTS


@dataclass
class MemRequest:
    """One AW or AR as accepted."""

    write: bool
    id: int
    addr: int
    len: int
    asid: int
    size: int
    burst: int
    snoop: int
    domain: int
    bar: int
    cache: int
    prot: int
    lock: int
    qos: int  # 1 for the control class
    valid_cycle: int  # first cycle with AxVALID high
    accept_cycle: int
    beats: list = None
    fault: int = MemFault.NONE
    ready_cycle: int = 0
    sent: int = 0
    forced_fault: int = MemFault.NONE  # read fault chosen by a test for this burst alone


@dataclass
class MemWrite:
    """One write beat landing in memory, at the cycle its B response is issued."""

    cycle: int
    asid: int
    va: int  # 64-byte aligned beat address
    pa: int
    data: bytes
    strobe: int
    id: int
    aw_valid_cycle: int

    def bytes_written(self):
        """{va: byte} of the strobed bytes."""
        return {self.va + i: self.data[i] for i in range(FLIT_BYTES) if (self.strobe >> i) & 1}


# AXI MEMORY MODEL


class MemoryModel:
    """AXI4 memory with ACE-Lite checks behind a per-ASID SMMU, on one kh_nic master port."""

    def __init__(
        self,
        clock,
        pins,
        reset=None,
        seed=1,
        smmu=None,
        store=None,
        read_latency=200,
        b_latency=(8, 32),
        b_reorder=True,
        aw_stall=0.0,
        w_stall=0.0,
        ar_stall=0.0,
        r_gap=0.0,
        fault_resp=0,
        strict=True,
        period_ps=2500,
        name="memory",
    ):
        self.clock = clock
        self.pins = {name: pins(name) for name in MEMORY_PORTS}
        self.reset_signal = reset
        self.rng = random.Random(seed)
        self.smmu = smmu if smmu is not None else Smmu()
        self.store = store if store is not None else SparseMemory()
        self.read_latency = read_latency
        self.b_latency = b_latency
        self.b_reorder = b_reorder
        self.aw_stall = aw_stall
        self.w_stall = w_stall
        self.ar_stall = ar_stall
        self.r_gap = r_gap
        self.fault_resp = fault_resp  # BRESP/RRESP sent with a fault code
        self.strict = strict
        self.period_ps = period_ps
        self.log = logging.getLogger(f"cocotb.{name}")
        self.violations = []

        # Transient receive faults
        self.transient_fault_prob = 0.0
        self.transient_fault_cycles = 2000
        self.transient_fault_filter = None

        self.on_aw = []
        self.on_ar = []
        self.on_read = []  # (req, cycle) at the last R beat of a burst
        self.read_faults = []  # req -> fault code or None, asked once per AR
        self.fault_data = None  # (req, beat) -> data of a faulted R beat, zero when None
        self.on_write = []
        self.on_bresp = []
        self.writes = []  # every MemWrite, in landing order
        self.requests = []  # every accepted MemRequest
        self.keep_log = True
        self.b_hold_until = 0  # no B response is issued before this cycle
        self.aw_hold_until = 0  # AWREADY low before this cycle
        self._task = None
        self._in_reset = False
        self._clear()

    def _clear(self):
        self._aw_wait = deque()  # AWs waiting for W beats
        self._w_beats = deque()  # W beats ahead of their AW
        self._b_wait = []  # complete writes waiting for B
        self._b_current = None
        self._r_wait = []
        self._r_current = None
        self._reads_out = 0
        self._writes_out = 0
        self._aw_since = None
        self._ar_since = None
        self._w_open = False
        self._ready = {"aw": 0, "w": 0, "ar": 0}

    # TEST API

    def cycle(self):
        return int(get_sim_time("ps")) // self.period_ps

    def map(self, asid, va, size=PAGE_BYTES, pa=None):
        return self.smmu.map(asid, va, size, pa)

    def set_fault(self, asid, va, code, access="rw", size=PAGE_BYTES, cycles=None):
        until = None if cycles is None else self.cycle() + cycles
        self.smmu.set_fault(asid, va, code, access, size, until)

    def clear_fault(self, asid, va, size=PAGE_BYTES):
        self.smmu.clear_fault(asid, va, size)

    def write(self, asid, va, data):
        """Backdoor write through the page tables, mapping pages on demand."""
        data = bytes(data)
        self.smmu.map(asid, va, len(data))
        for i in range(len(data)):
            pa, _ = self.smmu.translate(asid, va + i, True)
            self.store.write(pa, data[i : i + 1])

    def read(self, asid, va, size):
        """Backdoor read through the page tables. Unmapped bytes read as zero."""
        out = bytearray()
        for i in range(size):
            entry = self.smmu.entry(asid, va + i)
            out += self.store.read(entry.pa | ((va + i) & (PAGE_BYTES - 1)), 1) if entry else b"\0"
        return bytes(out)

    def snapshot(self):
        """Deep copy of page tables and store, for comparing after a run."""
        return copy.deepcopy((self.smmu.tables, self.store.pages))

    def outstanding(self):
        return self._reads_out, self._writes_out

    def hold_b(self, cycles):
        """Issue no B response for the given number of cycles, then release the held ones at the usual rate."""
        self.b_hold_until = max(self.b_hold_until, self.cycle() + cycles)

    def hold_aw(self, cycles):
        self.aw_hold_until = max(self.aw_hold_until, self.cycle() + cycles)

    def idle(self):
        return not (self._reads_out or self._writes_out or self._w_beats)

    def reset(self):
        """Drop every outstanding transaction, as the interconnect does with the NIC."""
        self._clear()
        self._drive_idle()

    def start(self):
        self._drive_idle()
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    # CHECKS

    def _violation(self, text):
        message = f"memory cycle {self.cycle()}: {text}"
        self.violations.append(message)
        self.log.error(message)
        if self.strict:
            raise ProtocolError(message)

    def _check_request(self, req):
        kind = "AW" if req.write else "AR"
        if req.size != AXSIZE_64B:
            self._violation(f"{kind} id {req.id} size {req.size}, expected 64-byte beats")
        if req.burst != BURST_INCR:
            self._violation(f"{kind} id {req.id} burst type {req.burst}, expected INCR")
        if req.addr % FLIT_BYTES:
            self._violation(f"{kind} id {req.id} addr {req.addr:#x} is not 64-byte aligned")
        if req.len + 1 > MAX_BEATS:
            self._violation(f"{kind} id {req.id} burst of {req.len + 1} beats")
        first = req.addr & ~(FLIT_BYTES - 1)
        if (first & (PAGE_BYTES - 1)) + (req.len + 1) * FLIT_BYTES > PAGE_BYTES:
            self._violation(f"{kind} id {req.id} addr {req.addr:#x} len {req.len} crosses 4 KiB")
        if req.lock or req.cache != CACHE_WRITE_BACK or req.prot != PROT_DATA:
            self._violation(f"{kind} id {req.id} lock {req.lock} cache {req.cache:#x} prot {req.prot:#x}")
        outstanding = [r.id for r in self._aw_wait] + [r.id for r in self._b_wait] if req.write else []
        if req.write and self._b_current is not None:
            outstanding.append(self._b_current.id)
        if not req.write:
            outstanding = [r.id for r in self._r_wait]
            if self._r_current is not None:
                outstanding.append(self._r_current.id)
        if req.id in outstanding:
            self._violation(f"{kind} id {req.id} reused before its response")
        if req.domain != DOMAIN_INNER:
            self._violation(f"{kind} id {req.id} domain {req.domain}, expected inner shareable")
        if req.bar != 0:
            self._violation(f"{kind} id {req.id} barrier {req.bar}")
        if req.write and req.snoop not in (SNOOP_WRITE_UNIQUE, SNOOP_WRITE_LINE_UNIQUE):
            self._violation(f"AW id {req.id} snoop {req.snoop}")
        if not req.write and req.snoop != SNOOP_READ_ONCE:
            self._violation(f"AR id {req.id} snoop {req.snoop}, expected ReadOnce")

    def _check_quiet(self):
        for name in ("o_m_awvalid", "o_m_wvalid", "o_m_arvalid", "o_m_bready", "o_m_rready"):
            if int(self.pins[name].value):
                self._violation(f"{name} high during reset")

    # MAIN LOOP

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            now = self.cycle()
            if self.reset_signal is not None and not int(self.reset_signal.value):
                # Outputs settle low one edge after reset is first sampled
                if self._in_reset:
                    self._check_quiet()
                self._in_reset = True
                self.reset()
                continue
            self._in_reset = False
            self._sample_aw(now)
            self._sample_w(now)
            self._sample_b(now)
            self._sample_ar(now)
            self._sample_r(now)
            self._drive(now)

    def _request(self, prefix, write, since, now):
        p = self.pins
        return MemRequest(
            write=write,
            id=int(p[f"o_m_{prefix}id"].value),
            addr=int(p[f"o_m_{prefix}addr"].value),
            len=int(p[f"o_m_{prefix}len"].value),
            asid=int(p[f"o_m_{prefix}user"].value),
            size=int(p[f"o_m_{prefix}size"].value),
            burst=int(p[f"o_m_{prefix}burst"].value),
            snoop=int(p[f"o_m_{prefix}snoop"].value),
            domain=int(p[f"o_m_{prefix}domain"].value),
            bar=int(p[f"o_m_{prefix}bar"].value),
            cache=int(p[f"o_m_{prefix}cache"].value),
            prot=int(p[f"o_m_{prefix}prot"].value),
            lock=int(p[f"o_m_{prefix}lock"].value),
            qos=int(p[f"o_m_{prefix}qos"].value),
            valid_cycle=since,
            accept_cycle=now,
            beats=[],
        )

    def _sample_aw(self, now):
        if not int(self.pins["o_m_awvalid"].value):
            self._aw_since = None
            return
        if self._aw_since is None:
            self._aw_since = now
        if not self._ready["aw"]:
            return
        req = self._request("aw", True, self._aw_since, now)
        self._aw_since = None
        self._check_request(req)
        self._writes_out += 1
        if self._writes_out > MAX_WRITES:
            self._violation(f"{self._writes_out} writes outstanding")
        if self.keep_log:
            self.requests.append(req)
        for hook in self.on_aw:
            hook(req)
        self._aw_wait.append(req)
        self._match_w(now)

    def _sample_w(self, now):
        valid = int(self.pins["o_m_wvalid"].value)
        if self._w_open and self._ready["w"] and not valid:
            self._violation("W burst paused with wready high")
        if not (valid and self._ready["w"]):
            return
        beat = (
            int(self.pins["o_m_wdata"].value),
            int(self.pins["o_m_wstrb"].value),
            int(self.pins["o_m_wlast"].value),
        )
        if not self._w_open and not self._aw_wait and not self._w_beats and not int(self.pins["o_m_awvalid"].value):
            self._violation("W beat sent before its AW")
        self._w_open = not beat[2]
        self._w_beats.append(beat)
        self._match_w(now)

    def _match_w(self, now):
        while self._aw_wait and self._w_beats:
            req = self._aw_wait[0]
            data, strobe, last = self._w_beats.popleft()
            index = len(req.beats)
            if bool(last) != (index == req.len):
                self._violation(f"W beat {index} of AW id {req.id} len {req.len} has wlast {last}")
            if req.snoop == SNOOP_WRITE_LINE_UNIQUE and strobe != FULL_STROBE:
                self._violation(f"WriteLineUnique id {req.id} beat {index} strobe {strobe:#x}")
            req.beats.append((data, strobe))
            if index == req.len:
                self._aw_wait.popleft()
                self._complete_write(req, now)

    def _complete_write(self, req, now):
        first = req.addr & ~(FLIT_BYTES - 1)
        if self.transient_fault_prob:
            for page in sorted({(first + k * FLIT_BYTES) >> PAGE_SHIFT for k in range(req.len + 1)}):
                va = page << PAGE_SHIFT
                entry = self.smmu.entry(req.asid, va)
                if entry is None or entry.write_fault != MemFault.NONE:
                    continue
                if self.transient_fault_filter is not None and not self.transient_fault_filter(req.asid, va):
                    continue
                if self.rng.random() < self.transient_fault_prob:
                    self.smmu.set_fault(req.asid, va, MemFault.PAGE, "w", until=now + self.transient_fault_cycles)
        req.fault = MemFault.NONE
        req.landing = []
        for k, (data, strobe) in enumerate(req.beats):
            va = first + k * FLIT_BYTES
            pa, fault = self.smmu.translate(req.asid, va, True, now)
            if fault != MemFault.NONE:
                req.fault = fault
                break
            req.landing.append((va, pa, data, strobe))
        req.ready_cycle = now + self._pick(self.b_latency)
        self._b_wait.append(req)

    def _sample_b(self, now):
        current = self._b_current
        if current is None:
            return
        if not int(self.pins["o_m_bready"].value):
            self._violation("bready low while a B response waits")
            return
        self._b_current = None
        self._writes_out -= 1
        for hook in self.on_bresp:
            hook(current, now)

    def _sample_ar(self, now):
        if not int(self.pins["o_m_arvalid"].value):
            self._ar_since = None
            return
        if self._ar_since is None:
            self._ar_since = now
        if not self._ready["ar"]:
            return
        req = self._request("ar", False, self._ar_since, now)
        self._ar_since = None
        self._check_request(req)
        self._reads_out += 1
        if self._reads_out > MAX_READS:
            self._violation(f"{self._reads_out} reads outstanding")
        if self.keep_log:
            self.requests.append(req)
        for hook in self.on_ar:
            hook(req)
        for choose in self.read_faults:
            code = choose(req)
            if code:
                req.forced_fault = code
                break
        req.ready_cycle = now + self._pick(self.read_latency)
        self._r_wait.append(req)

    def _sample_r(self, now):
        current = self._r_current
        if current is None or not current.presenting:
            return
        if not int(self.pins["o_m_rready"].value):
            self._violation("rready low while read data waits")
            return
        current.presenting = False
        current.sent += 1
        if current.sent > current.len:
            self._r_current = None
            self._reads_out -= 1
            for hook in self.on_read:
                hook(current, now)

    # RESPONSES

    def _pick(self, value):
        if isinstance(value, tuple):
            return self.rng.randint(value[0], value[1])
        return value

    def _next_in_order(self, waiting, now):
        """Oldest per ID among the ready ones, so one ID never passes itself."""
        seen = set()
        ready = []
        for req in waiting:
            if req.id in seen:
                continue
            seen.add(req.id)
            if req.ready_cycle <= now:
                ready.append(req)
        return ready

    def _land(self, req, now):
        for va, pa, data, strobe in req.landing:
            raw = data.to_bytes(FLIT_BYTES, "little")
            self.store.write(pa, raw, strobe)
            event = MemWrite(now, req.asid, va, pa, raw, strobe, req.id, req.valid_cycle)
            if self.keep_log:
                self.writes.append(event)
            for hook in self.on_write:
                hook(event)

    def _drive(self, now):
        p = self.pins
        for channel, stall in (("aw", self.aw_stall), ("w", self.w_stall), ("ar", self.ar_stall)):
            self._ready[channel] = int(not (stall and self.rng.random() < stall))
            if channel == "aw" and now < self.aw_hold_until:
                self._ready[channel] = 0
            p[f"i_m_{channel}ready"].value = self._ready[channel]

        # Write response
        if self._b_current is None and self._b_wait and now >= self.b_hold_until:
            if self.b_reorder:
                ready = self._next_in_order(self._b_wait, now)
                choice = self.rng.choice(ready) if ready else None
            else:
                choice = self._b_wait[0] if self._b_wait[0].ready_cycle <= now else None
            if choice is not None:
                self._b_wait.remove(choice)
                self._b_current = choice
                self._land(choice, now)
        if self._b_current is not None:
            req = self._b_current
            p["i_m_bvalid"].value = 1
            p["i_m_bid"].value = req.id
            p["i_m_bresp"].value = self.fault_resp if req.fault else 0
            p["i_m_buser"].value = int(req.fault)
        else:
            p["i_m_bvalid"].value = 0

        # Read data, one burst at a time
        if self._r_current is None and self._r_wait:
            ready = self._next_in_order(self._r_wait, now)
            if ready:
                choice = min(ready, key=lambda r: r.ready_cycle)
                self._r_wait.remove(choice)
                choice.fault_from = None
                choice.presenting = False
                self._r_current = choice
        req = self._r_current
        if req is not None and (req.presenting or not (self.r_gap and self.rng.random() < self.r_gap)):
            if not req.presenting:
                req.presenting = True
                req.beat = self._read_beat(req, req.sent, now)
            data, fault = req.beat
            p["i_m_rvalid"].value = 1
            p["i_m_rid"].value = req.id
            p["i_m_rdata"].value = data
            p["i_m_rresp"].value = self.fault_resp if fault else 0
            p["i_m_ruser"].value = int(fault)
            p["i_m_rlast"].value = int(req.sent == req.len)
        else:
            p["i_m_rvalid"].value = 0

    def _read_beat(self, req, index, now):
        va = (req.addr & ~(FLIT_BYTES - 1)) + index * FLIT_BYTES
        if req.forced_fault and req.fault_from is None:
            req.fault_from = index
            req.fault = req.forced_fault
        if req.fault_from is None:
            pa, fault = self.smmu.translate(req.asid, va, False, now)
            if fault == MemFault.NONE:
                return int.from_bytes(self.store.read(pa, FLIT_BYTES), "little"), MemFault.NONE
            req.fault_from = index
            req.fault = fault
        data = self.fault_data(req, index) if self.fault_data is not None else 0
        return data, req.fault

    def _drive_idle(self):
        p = self.pins
        for name in ("i_m_awready", "i_m_wready", "i_m_arready", "i_m_bvalid", "i_m_rvalid"):
            p[name].value = 0
        for name in ("i_m_bid", "i_m_bresp", "i_m_buser", "i_m_rid", "i_m_rdata", "i_m_rresp", "i_m_rlast", "i_m_ruser"):
            p[name].value = 0
        self._ready = {"aw": 0, "w": 0, "ar": 0}
