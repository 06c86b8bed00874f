from . import packet as pk
from . import regs as R


class Scoreboard:
    """Feeds what the testbench sees to one NicModel per fabric port and collects mismatches."""

    def __init__(self, models, fabric=None, memories=None):
        self.models = list(models)
        self.errors = []
        self.tx_latency = []  # (launch, cycles)
        self.rx_latency = []  # (nic, vi, cycles)
        self.packets = []
        if fabric is not None:
            fabric.on_send.append(self.on_send)
            fabric.on_deliver.append(self.on_deliver)
        for index, memory in enumerate(memories or []):
            memory.on_aw.append(lambda req, k=index: self.on_aw(k, req))
            memory.on_bresp.append(lambda req, now, k=index: self.on_bresp(k, req, now))

    # FABRIC

    @staticmethod
    def original_flits(packet):
        flits = list(packet.flits)
        if getattr(packet, "corrupted", False) and packet.corrupt_flit < len(flits):
            flits[packet.corrupt_flit] ^= 1 << packet.corrupt_bit
        return flits

    def on_send(self, packet):
        if packet.src is None:
            return
        model = self.models[packet.src]
        flits = self.original_flits(packet)
        head, payload, ok = pk.parse(flits)
        model.count("TX_PACKETS")
        model.count("TX_FLITS", len(flits))
        if not ok:
            self.errors.append(f"{model.name}: sent a packet with a bad CRC")
        if head["opcode"] in (pk.ACK, pk.NACK):
            model.on_tx_answer(head, packet.head_cycle)
        elif head["opcode"] in (pk.WRITE, pk.MBX):
            launch = model.on_tx_request(head, payload, packet.head_cycle)
            if launch is not None and len(launch.copies) == 1:
                self.tx_latency.append((launch, packet.head_cycle - launch.cycle))
        else:
            self.errors.append(f"{model.name}: sent unmodelled opcode {head['opcode']}")

    def on_deliver(self, packet):
        model = self.models[packet.dst]
        # A packet cut short by a sender reset arrives padded, with no delivered tail
        tail = packet.deliver_cycles[-1]
        verdict = model.on_rx_packet(packet.flits, packet.vc, tail, head_cycle=packet.delivered_head_cycle)
        packet.verdict = verdict
        self.packets.append(packet)

    # MEMORY

    def on_aw(self, index, req):
        model = self.models[index]
        found = model.mailbox_of(req.asid, req.addr)
        if found is None:
            return
        vi, _ = found
        model.on_slot_aw(vi)
        if req.qos != 1 or req.len != 0:
            self.errors.append(f"{model.name}: slot write qos {req.qos} len {req.len}")

    def on_bresp(self, index, req, now):
        model = self.models[index]
        found = model.mailbox_of(req.asid, req.addr)
        if found is None:
            return
        vi, position = found
        data, strobe = req.beats[0]
        raw = int(data).to_bytes(64, "little")
        if strobe != (1 << 64) - 1:
            self.errors.append(f"{model.name}: slot write with strobe {strobe:#x}")
        message = model.on_slot_bresp(vi, position, raw, req.fault != R.MF_NONE, now)
        if message is not None:
            self.rx_latency.append((index, vi, req.valid_cycle - message.tail))

    # TIME

    # The lazy timer wheel visits an entry once per min(TIMEOUT, BACKOFF_BASE), so a resend can be that late
    RESEND_WINDOW = 600

    def tick(self, now):
        for model in self.models:
            model.tick(now)
            for launch in model.resend_overdue(now, self.RESEND_WINDOW):
                self.errors.append(f"{model.name}: {launch} resend due at {launch.resend_due} not sent by {now}")
                launch.resend_due = now

    # RESULTS

    def all_errors(self):
        out = list(self.errors)
        for model in self.models:
            out += model.errors
        return out

    def settled(self):
        """True when no model expects a packet or an answer."""
        return all(not m.live and not m.expected_answers for m in self.models)

    def outstanding(self):
        out = []
        for model in self.models:
            out += [f"{model.name}: {launch} still live" for launch in model.live.values()]
            out += [f"{model.name}: answer {a['opcode']}/{a['nack']} tag {pk.tag_fields(a['tag'])} not sent" for a in model.expected_answers]
        return out

    def check(self):
        problems = self.all_errors()
        assert not problems, "\n".join(problems[:30])
