"""Reference rules of the mailbox, written from the interface specification."""

# SECDED RAM codes of the mailbox (interface specification, error log)
ECC_RAM_MBX_CTX = 0x28
ECC_RAM_MBX_PTR = 0x29
ECC_RAM_MBX_WAY0 = 0x2A


def key_payload(key, size, salt=0):
    """A payload that names its message, so a slot image identifies the message."""
    src_node, inc, index, gen = key
    head = b"".join(v.to_bytes(2, "little") for v in (src_node, inc, index, gen))
    body = bytes(((salt + i * 7) & 0xFF) or 1 for i in range(64))
    return (head + body)[:max(size, 8)]


def key_of_slot(image):
    return tuple(int.from_bytes(image[i:i + 2], "little") for i in range(0, 8, 2))


class RingModel:
    """One VI's mailbox: reserved slots in order, published tail and fault rollback."""

    def __init__(self, base, log2):
        self.base = base
        self.size = 1 << log2
        self.ptail = 0
        self.entries = []  # reserved past ptail: [key, addr, state] state None, "ok", "fault"
        self.recovering = False
        self.torn = False  # torn down: every unpublished message ends with NACK PROT

    def slot_addr(self, count):
        return self.base + (count % self.size) * 64

    def reserve(self, key, addr):
        expected = self.slot_addr(self.ptail + len(self.entries))
        assert addr == expected, f"slot write at {addr:#x}, expected {expected:#x}"
        self.entries.append([key, addr, None])

    def teardown(self):
        if self.entries:
            self.torn = True

    def response(self, addr, fault):
        """Apply one B response; return (delivered keys, NACKed keys, NACK code)."""
        for entry in self.entries:
            if entry[1] == addr and entry[2] is None:
                entry[2] = "fault" if fault else "ok"
                break
        else:
            raise AssertionError(f"B response for {addr:#x} matches no outstanding slot")
        if self.torn:
            if all(entry[2] is not None for entry in self.entries):
                rolled = [entry[0] for entry in self.entries]
                self.entries = []
                self.torn = False
                self.recovering = False
                return [], rolled, 1
            return [], [], 1
        delivered = []
        while not self.recovering and self.entries and self.entries[0][2] == "ok":
            delivered.append(self.entries.pop(0)[0])
            self.ptail += 1
        if fault:
            self.recovering = True
        rolled = []
        if self.recovering and all(entry[2] is not None for entry in self.entries):
            rolled = [entry[0] for entry in self.entries]
            self.entries = []
            self.recovering = False
        return delivered, rolled, 2


class Scoreboard:
    """Checks slot writes, ACK order and exactly-once delivery against the rules."""

    def __init__(self, bench):
        self.bench = bench
        self.rings = {}
        self.payloads = {}
        self.delivered = set()
        self.ack_due = {}
        self.nack_due = {}
        self.acks = {}
        self.errors = []
        bench.observers.append(self.observe)

    def add_ring(self, vi, base, log2, asid):
        self.rings[vi] = (RingModel(base, log2), asid)

    def forget(self, key):
        """The dedup entry of key is past L, so a copy of it is a new message again."""
        self.delivered.discard(key)

    def ring_of(self, addr):
        for vi, (ring, asid) in self.rings.items():
            if ring.base <= addr < ring.base + ring.size * 64:
                return vi, ring, asid
        raise AssertionError(f"write at {addr:#x} outside every ring")

    def observe(self, kind, item):
        if kind == "tail":
            self.payloads.setdefault(item.key, item.slot_image())
        elif kind == "write":
            vi, ring, asid = self.ring_of(item["addr"])
            key = key_of_slot(item["data"])
            assert item["asid"] == asid, "slot write with the wrong ASID"
            assert item["data"] == self.payloads.get(key), f"slot data of {key} wrong"
            assert key not in self.delivered, f"{key} written again after delivery"
            ring.reserve(key, item["addr"])
        elif kind == "teardown":
            if item in self.rings:
                self.rings[item][0].teardown()
        elif kind == "b":
            _tag, fault, addr = item
            _vi, ring, _asid = self.ring_of(addr)
            delivered, rolled, code = ring.response(addr, fault)
            for key in delivered:
                assert key not in self.delivered, f"{key} delivered twice"
                self.delivered.add(key)
                self.ack_due[key] = self.ack_due.get(key, 0) + 1
            for key in rolled:
                self.nack_due[(key, code)] = self.nack_due.get((key, code), 0) + 1
        elif kind == "answer":
            key = (item["dst_node"], item["inc"], item["index"], item["gen"])
            if not item["nack"]:
                assert key in self.delivered, f"ACK for {key} before its slot is published"
                if self.ack_due.get(key):
                    self.ack_due[key] -= 1
            elif item["code"] == 2:
                assert self.nack_due.get((key, 2)), f"NACK FAULT for {key} not rolled back"
                self.nack_due[(key, 2)] -= 1
            elif item["code"] == 1 and self.nack_due.get((key, 1)):
                self.nack_due[(key, 1)] -= 1

    def check_done(self):
        assert not any(self.ack_due.values()), f"ACKs missing: {self.ack_due}"
        assert not any(self.nack_due.values()), f"NACK FAULT missing: {self.nack_due}"
        for vi, (ring, _asid) in self.rings.items():
            assert not ring.entries, f"VI {vi} has slots without an answer"
