"""Reference model of the host window and its access rules."""

PAYLOAD, COMMAND, STATUS, DOORBELL, MBX, CQ = 1, 2, 3, 4, 5, 6
CONTEXT, GLOBAL, TEARDOWN, ERRLOG, COUNTER = 7, 8, 9, 10, 11

NUM_COUNTERS = 41
NUM_GLOBAL_WORDS = 19
MASK64 = (1 << 64) - 1

# Global registers: (word, width, reset), writable ones only
GLOBALS = {
    "node_id": (0, 16, 0),
    "incarnation": (1, 16, 0),
    "timeout": (2, 24, 16384),
    "backoff_base": (3, 24, 4096),
    "backoff_max": (4, 4, 4),
    "retry_limit": (5, 4, 8),
    "lifetime": (6, 32, 1048576),
    "fabric_lat": (7, 24, 4096),
    "rx_hold": (8, 24, 2048),
    "read_timeout": (9, 32, 4194304),
    "path_fail_cnt": (10, 8, 4),
    "path_holddown": (11, 24, 65536),
    "path_enable": (12, 16, None),
    "drain": (17, 24, 20480),
    "op_deadline": (18, 31, 33554432),
}

# kh_cfg_t from its most significant field down
CFG_FIELDS = [
    ("op_deadline", 31), ("node_id", 16), ("incarnation", 16), ("timeout", 24), ("backoff_base", 24),
    ("backoff_max", 4), ("retry_limit", 4), ("lifetime", 32), ("fabric_lat", 24),
    ("rx_hold", 24), ("read_timeout", 32), ("path_fail_cnt", 8), ("path_holddown", 24),
    ("path_enable", 16), ("drain", 24), ("lifetime_written", 1),
]

CTX_MASKS = [0x0000FFFFFFFF0001, 0x0000FFFFFFFFFFC0, 0x00000000001F1F1F,
             0x0000FFFFFFFFFFC0, 0x0000FFFFFFFFFFE0]


def unpack_cfg(value):
    out = {}
    for name, width in reversed(CFG_FIELDS):
        out[name] = value & ((1 << width) - 1)
        value >>= width
    return out


def beat_addresses(addr, length, size, burst):
    """Byte address of every beat of an AXI burst."""
    nbytes = 1 << size
    beats = length + 1
    aligned = addr & ~(nbytes - 1)
    out = [addr]
    if burst == 0:
        return [addr] * beats
    if burst == 2:
        total = nbytes * beats
        low = addr & ~(total - 1)
        cur = addr
        for _ in range(1, beats):
            cur = ((cur & ~(nbytes - 1)) + nbytes)
            if cur >= low + total:
                cur = low
            out.append(cur)
        return out
    for n in range(1, beats):
        out.append(aligned + n * nbytes)
    return out


class HostModel:
    """Access rules, context lines and global registers as the specification states them."""

    def __init__(self, num_vi, num_track, num_path, num_dedup):
        self.num_vi = num_vi
        self.build = num_vi | (num_track << 16) | (num_path << 32) | (num_dedup << 40)
        self.num_path = num_path
        self.reset()

    def reset(self):
        self.enabled = set()
        self.td_busy = False
        self.td_vi = 0
        self.ctx = {}
        self.glob = {}
        for name, (word, width, reset) in GLOBALS.items():
            self.glob[word] = ((1 << self.num_path) - 1) if reset is None else reset
        self.lifetime_written = 0

    def cfg(self):
        out = {name: self.glob[word] for name, (word, _w, _r) in GLOBALS.items()}
        out["lifetime_written"] = self.lifetime_written
        return out

    def decode(self, addr, priv, write, strb=0, data=0):
        """Return (reason, region, vi, chan, line) for one beat."""
        a = addr & 0x1FFFFF
        line = (a >> 6) & 0x3F
        if a < 0x100000:
            vi = a >> 12
            off = a & 0xFFF
            chan = (off >> 8) & 3
            region = None
            if off < 0x400:
                region = {0x00: PAYLOAD, 0x40: COMMAND, 0x80: STATUS}.get(off & 0xC0)
            else:
                region = {0x400: DOORBELL, 0x440: MBX, 0x480: CQ}.get(off & ~0x3F)
            if not priv and (vi >= self.num_vi or vi not in self.enabled):
                return 2, region, vi, chan, line
            if vi >= self.num_vi or region is None:
                return 3, region, vi, chan, line
            if write and region == STATUS:
                return 4, region, vi, chan, line
            if write and region == COMMAND and (strb >> 8) & 0xFF and (strb >> 8) & 0xF != 0xF:
                return 8, region, vi, chan, line
            return 0, region, vi, chan, line
        if not priv:
            return 1, None, 0, 0, line
        off = a - 0x100000
        block = off >> 12
        if off < 0x4000:
            vi = off >> 6
            if vi >= self.num_vi:
                return 3, CONTEXT, vi, 0, line
            if write and (vi in self.enabled or (self.td_busy and self.td_vi == vi)):
                return 6, CONTEXT, vi, 0, line
            return 0, CONTEXT, vi, 0, line
        if block == 8:
            return (3 if line * 8 >= NUM_GLOBAL_WORDS else 0), GLOBAL, 0, 0, line
        if block == 9:
            if line != 0:
                return 3, TEARDOWN, 0, 0, line
            if write and strb & 1:
                target = data & 0xFF
                if self.td_busy or target not in self.enabled:
                    return 7, TEARDOWN, target, 0, line
                return 0, TEARDOWN, target, 0, line
            return 0, TEARDOWN, 0, 0, line
        if block == 10:
            if line != 0:
                return 3, ERRLOG, 0, 0, line
            return (4 if write else 0), ERRLOG, 0, 0, line
        if block == 11:
            return (3 if line * 8 >= NUM_COUNTERS else 0), COUNTER, 0, 0, line
        return 3, None, 0, 0, line

    def commit(self, region, vi, line, strb, data):
        """Apply an accepted write to the state this unit owns."""
        if region == CONTEXT:
            words = self.ctx.setdefault(vi, [0] * 5)
            for w in range(5):
                for b in range(8):
                    if strb >> (w * 8 + b) & 1:
                        mask = (0xFF << (8 * b)) & CTX_MASKS[w]
                        val = (data >> (64 * w)) & MASK64
                        words[w] = (words[w] & ~mask) | (val & mask)
            if strb & 1 and data & 1:
                self.enabled.add(vi)
        elif region == GLOBAL:
            for name, (word, width, _r) in GLOBALS.items():
                if word // 8 != line:
                    continue
                slot = word % 8
                old = self.glob[word]
                for b in range(8):
                    if strb >> (slot * 8 + b) & 1:
                        byte = (data >> (slot * 64 + b * 8)) & 0xFF
                        old = (old & ~(0xFF << (8 * b))) | (byte << (8 * b))
                        if name == "lifetime":
                            self.lifetime_written = 1
                self.glob[word] = old & ((1 << width) - 1)
        elif region == TEARDOWN and strb & 1:
            self.enabled.discard(data & 0xFF)

    def ctx_lost(self, vi):
        """An uncorrectable context line: a partial write merges into zero."""
        self.ctx[vi] = [0] * 5

    def read_own(self, region, vi, line, path_status=0, status=0, time_now=None):
        """Line value this unit returns for its own regions, None where it does not own them."""
        if region == CONTEXT:
            words = list(self.ctx.get(vi, [0] * 5))
            words[0] = (words[0] & ~1) | (1 if vi in self.enabled else 0)
            return sum(w << (64 * i) for i, w in enumerate(words))
        if region == GLOBAL:
            value = 0
            for slot in range(8):
                word = line * 8 + slot
                if word >= NUM_GLOBAL_WORDS:
                    continue
                if word == 13:
                    v = path_status
                elif word == 14:
                    v = status
                elif word == 15:
                    v = self.build
                elif word == 16:
                    v = 0 if time_now is None else time_now
                else:
                    v = self.glob.get(word, 0)
                value |= v << (64 * slot)
            return value
        return None
