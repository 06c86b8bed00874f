import logging
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotb_bus.bus import Bus
from cocotbext.axi import AxiBus, AxiMaster, AxiProt
from cocotbext.axi.axi_channels import AxiARBus, AxiAWBus, AxiBBus, AxiRBus, AxiWBus

from .fabric import ProtocolError

OKAY = 0
SLVERR = 2
PROT_PRIVILEGED = 1

# cocotbext-axi name -> kh_nic slave port
HOST_CHANNELS = {
    AxiAWBus: {
        "awvalid": "i_s_awvalid",
        "awready": "o_s_awready",
        "awid": "i_s_awid",
        "awaddr": "i_s_awaddr",
        "awlen": "i_s_awlen",
        "awsize": "i_s_awsize",
        "awburst": "i_s_awburst",
        "awprot": "i_s_awprot",
    },
    AxiWBus: {
        "wvalid": "i_s_wvalid",
        "wready": "o_s_wready",
        "wdata": "i_s_wdata",
        "wstrb": "i_s_wstrb",
        "wlast": "i_s_wlast",
    },
    AxiBBus: {
        "bvalid": "o_s_bvalid",
        "bready": "i_s_bready",
        "bid": "o_s_bid",
        "bresp": "o_s_bresp",
    },
    AxiARBus: {
        "arvalid": "i_s_arvalid",
        "arready": "o_s_arready",
        "arid": "i_s_arid",
        "araddr": "i_s_araddr",
        "arlen": "i_s_arlen",
        "arsize": "i_s_arsize",
        "arburst": "i_s_arburst",
        "arprot": "i_s_arprot",
    },
    AxiRBus: {
        "rvalid": "o_s_rvalid",
        "rready": "i_s_rready",
        "rid": "o_s_rid",
        "rdata": "o_s_rdata",
        "rresp": "o_s_rresp",
        "rlast": "o_s_rlast",
    },
}


class _PinEntity:
    """Looks like a cocotb entity whose signals are the resolved kh_nic pins."""

    def __init__(self, pins, names, label):
        self._name = label
        self._log = logging.getLogger(f"cocotb.{label}")
        for name in names:
            setattr(self, name, pins(name))


def host_bus(pins, label="host"):
    """AxiBus for the kh_nic slave port, whose signals carry i_/o_ prefixes."""
    names = [name for channel in HOST_CHANNELS.values() for name in channel.values()]
    entity = _PinEntity(pins, names, label)
    channels = {}
    for cls, mapping in HOST_CHANNELS.items():
        bus = cls.__new__(cls)
        Bus.__init__(bus, entity, None, mapping)
        bus._optional_signals = []
        channels[cls] = bus
    return AxiBus.from_channels(
        channels[AxiAWBus], channels[AxiWBus], channels[AxiBBus], channels[AxiARBus], channels[AxiRBus]
    )


@dataclass
class Launch:
    """A store whose W beat acceptance was timed."""

    resp: int  # OKAY, SLVERR, or None when a reset flushed it
    w_cycle: int  # cycle in which its last W beat was accepted


class HostPort:
    """CPU stores and loads on the kh_nic host slave, with AxPROT and the response code returned."""

    def __init__(self, clock, pins, reset=None, period_ps=2500, strict=True, name="host"):
        self.clock = clock
        self.pins = pins
        self.reset_signal = reset
        self.period_ps = period_ps
        self.strict = strict
        self.violations = []
        self.log = logging.getLogger(f"cocotb.{name}")
        self.bus = host_bus(pins, name)
        self.axi = AxiMaster(self.bus, clock, reset, reset_active_level=False)
        self._aw = [pins(name) for name in ("i_s_awvalid", "o_s_awready", "i_s_awid")]
        self._w = [pins(name) for name in ("i_s_wvalid", "o_s_wready", "i_s_wlast")]
        self._id_count = 1 << len(self._aw[2])
        self._next_id = 0
        self._ids_busy = set()  # AWIDs of stores not yet answered
        self._aw_ids = deque()  # accepted AWs not yet matched to a WLAST
        self._w_lasts = deque()  # WLAST acceptance cycles not yet matched to an AW
        self._w_last_cycle = {}  # AWID -> acceptance of its last WLAST
        self._claim = None  # list that takes the AWID of the next store
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._monitor())
        return self

    def cycle(self):
        return int(get_sim_time("ps")) // self.period_ps

    # ACCESSES

    async def write(self, addr, data, prot=0):
        """Store bytes. Returns OKAY, SLVERR, or None when a reset flushed the store."""
        # Every store in flight holds an AWID of its own, so that its WLAST can be
        # told from those of overlapping stores
        claim, self._claim = self._claim, None
        while len(self._ids_busy) == self._id_count:
            await RisingEdge(self.clock)
        while self._next_id in self._ids_busy:
            self._next_id = (self._next_id + 1) % self._id_count
        awid = self._next_id
        self._next_id = (awid + 1) % self._id_count
        self._ids_busy.add(awid)
        self._w_last_cycle.pop(awid, None)
        if claim is not None:
            claim.append(awid)
        try:
            result = await self.axi.write(addr, bytes(data), awid=awid, prot=self._prot(prot))
        finally:
            self._ids_busy.discard(awid)
        return None if result is None else int(result.resp)

    async def read(self, addr, size, prot=0):
        """Load bytes. Returns (data, resp), data None when a reset flushed the load."""
        result = await self.axi.read(addr, size, prot=self._prot(prot))
        if result is None:
            return None, None
        return bytes(result.data), int(result.resp)

    async def write64(self, addr, value, prot=0):
        return await self.write(addr, int(value).to_bytes(8, "little"), prot)

    async def read64(self, addr, prot=0):
        data, resp = await self.read(addr, 8, prot)
        return (int.from_bytes(data, "little") if data is not None else None), resp

    async def launch(self, addr, data, prot=0):
        """Store and report the cycle in which its last W beat was accepted."""
        # The store goes through write(), which a subclass may extend, so its AWID
        # comes back through a claim that write() takes before its first wait
        claim = []
        self._claim = claim
        resp = await self.write(addr, data, prot)
        w_cycle = self._w_last_cycle.get(claim[0]) if resp is not None and claim else None
        return Launch(resp, w_cycle)

    def idle(self):
        return self.axi.idle()

    # INTERNALS

    @staticmethod
    def _prot(prot):
        # Bit 1 is the non-secure bit, which the slave ignores
        return AxiProt(int(prot) & 0x7)

    def _violation(self, text):
        message = f"host cycle {self.cycle()}: {text}"
        self.violations.append(message)
        self.log.error(message)
        if self.strict:
            raise ProtocolError(message)

    async def _monitor(self):
        edge = RisingEdge(self.clock)
        in_reset = False
        while True:
            await edge
            if self.reset_signal is not None and not int(self.reset_signal.value):
                # Outputs settle low one edge after reset is first sampled
                for name in ("o_s_awready", "o_s_wready", "o_s_bvalid", "o_s_arready", "o_s_rvalid"):
                    if in_reset and int(self.pins(name).value):
                        self._violation(f"{name} high during reset")
                in_reset = True
                self._next_id = 0
                self._aw_ids.clear()
                self._w_lasts.clear()
                self._w_last_cycle.clear()
                continue
            in_reset = False

            # AXI4 W bursts follow AW order, so the n-th WLAST closes the n-th AW
            awvalid, awready, awid = self._aw
            if int(awvalid.value) and int(awready.value):
                self._aw_ids.append(int(awid.value))
            wvalid, wready, wlast = self._w
            if int(wvalid.value) and int(wready.value) and int(wlast.value):
                self._w_lasts.append(self.cycle())
            while self._aw_ids and self._w_lasts:
                self._w_last_cycle[self._aw_ids.popleft()] = self._w_lasts.popleft()
