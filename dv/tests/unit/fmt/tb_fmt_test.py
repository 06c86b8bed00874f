"""kh_fmt unit tests: TX packing, CRC and staging, RX checks, dispatch and verdicts."""

import random
import zlib
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import fmt_model as fm

NODE_ID = 0x1234
INCARNATION = 0x5A5A
NUM_CTR = 40
ANSWERS = 2  # RX input of the VC1 answer queue


def bits(value):
    return int(value)


class Source:
    """Valid/ready source that holds its item until taken, with random stalls."""

    def __init__(self, rng, stall):
        self.rng = rng
        self.stall = stall
        self.queue = deque()
        self.cur = None

    def present(self):
        if self.cur is None and self.queue and self.rng.random() >= self.stall:
            self.cur = self.queue.popleft()
        return self.cur

    def taken(self):
        item = self.cur
        self.cur = None
        return item

    def idle(self):
        return self.cur is None and not self.queue

    def clear(self):
        self.queue.clear()
        self.cur = None


class Env:
    def __init__(self, dut, seed, num_vi=32, num_path=4):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_vi = num_vi
        self.num_path = num_path
        self.cycle = 0
        self.limit = 0
        self.fresh()

    def fresh(self):
        rng = self.rng
        self.pkt_desc = Source(rng, 0.3)
        self.pkt_data = Source(rng, 0.2)
        self.tx_desc = Source(rng, 0.3)
        self.tx_data = Source(rng, 0.2)
        # kh_tx model: a packet is presented only after its room was claimed
        self.tx_unclaimed = deque()
        self.claim_stall = 0.2
        self.claims = []  # (cycle, vc)
        self.ans_src = {"rx": Source(rng, 0.3), "mbx": Source(rng, 0.3)}
        # RX inputs from kh_net: VC0, VC1 data packets, VC1 answers
        self.rx_src = [Source(rng, 0.2), Source(rng, 0.2), Source(rng, 0.2)]
        self.rx_index = [0, 0, 0]
        self.rx_taken = [[], [], []]  # cycle each input flit was taken
        self.models = [fm.RxModel(vc, NODE_ID, self.num_vi) for vc in (0, 1, 1)]
        self.vc1_answer = False  # VC1 packet being queued is an ACK or NACK
        self.sink_ready_p = {"ans": 0.7, "vc0": 0.7, "vc1": 0.7}
        self.expect = {"ans": deque(), "vc0": deque(), "vc1": deque()}
        self.got_packets = {"ans": 0, "vc0": 0, "vc1": 0}
        self.cur = {"ans": None, "vc0": None, "vc1": None}
        self.stream_log = {"ans": [], "vc0": [], "vc1": []}  # handshake cycles
        self.consumer_ready_p = {"rx0": 0.7, "rx1": 0.7, "mbx": 0.7}
        self.consumer_open = {"rx0": False, "rx1": False, "mbx": False}
        self.consumer_ready = {"rx0": 1, "rx1": 1, "mbx": 1}
        self.consumer_flits = {"rx0": [], "rx1": [], "mbx": []}  # (head, tail, data, cycle)
        self.consumer_first_valid = {"rx0": None, "rx1": None, "mbx": None}
        self.verdicts = {"rx0": [], "rx1": [], "mbx": []}  # (ok, cycle)
        self.rel_answers = []
        self.counters = [0] * NUM_CTR
        self.logs = []
        self.log_lost = 0
        self.log_ready_p = 0.8
        self.launches = []
        self.head_first_valid = []  # (cycle) head offered on vc0
        self.accepts = []  # (source, cycle, desc)
        self.path_r = 0

    # STIMULUS
    def cfg(self):
        return fm.pack(fm.CFG, {"node_id": NODE_ID, "incarnation": INCARNATION})

    def add_tx_packet(self, source, desc, payload):
        """Queue a descriptor and its placed payload beats on the pkt or tx source."""
        flits = fm.place(desc["opcode"], desc["va"], payload) if desc["opcode"] in fm.PAYLOAD_OPS else []
        if desc["opcode"] == fm.MBX:
            assert desc["va"] == 0
        beats = [{"data": fm.to_int(flit), "last": int(k == len(flits) - 1)} for k, flit in enumerate(flits)]
        if source == "tx":
            self.tx_unclaimed.append((dict(desc, _flits=flits), beats))
            return
        self.pkt_desc.queue.append(dict(desc, _flits=flits))
        self.pkt_data.queue.extend(beats)

    def claim(self):
        """Claim room for the next kh_tx packet when its VC has room, as the kh_tx launch does."""
        dut = self.dut
        dut.i_tx_claim_valid.value = 0
        if not self.tx_unclaimed or self.rng.random() < self.claim_stall:
            return
        desc, beats = self.tx_unclaimed[0]
        vc = int(desc["opcode"] in fm.VC1_OPS)
        if not (bits(dut.o_tx_room.value) >> vc) & 1:
            return
        self.tx_unclaimed.popleft()
        dut.i_tx_claim_valid.value = 1
        dut.i_tx_claim_vc.value = vc
        dut.i_tx_claim_flits.value = 1 + len(beats)
        self.claims.append((self.cycle, vc))
        self.tx_desc.queue.append(desc)
        self.tx_data.queue.extend(beats)

    def random_desc(self, source):
        rng = self.rng
        if source == "pkt":
            op = rng.choice([fm.WRITE, fm.MBX])
        else:
            op = rng.choice([fm.WRITE, fm.WRITE, fm.READ_REQ, fm.READ_RESP, fm.READ_RESP, fm.READ_ERR])
        retransmit = rng.random() < 0.25
        desc = {
            "opcode": op, "dst_node": rng.randrange(1 << 16), "dst_vi": rng.randrange(256),
            "src_vi": rng.randrange(256), "pdid": rng.randrange(1 << 16),
            "tag": rng.randrange(1 << 32), "va": rng.randrange(1 << 48), "aux_va": 0,
            "len": 0, "read_tag": 0, "peer_inc": 0,
            "owner": rng.randrange(1 << 34), "msg_gen": rng.randrange(1 << 16),
            "retransmit": int(retransmit), "avoid_valid": int(retransmit),
            "avoid_path": rng.randrange(self.num_path) if retransmit else 0,
            "first_time": rng.randrange(1 << 32) if retransmit else 0,
            "req_time": rng.randrange(1 << 25) if retransmit else 0,
        }
        if op == fm.MBX:
            desc["va"] = 0
            desc["len"] = rng.randint(1, 64)
        elif op == fm.WRITE and source == "pkt":
            desc["len"] = rng.randint(1, 64)
        elif op in (fm.WRITE, fm.READ_RESP):
            lane = desc["va"] % 64
            desc["len"] = rng.choice([rng.randint(1, 1024 - lane), 1024 - lane, rng.randint(1, 64)])
        elif op == fm.READ_REQ:
            desc["len"] = rng.randint(1, 65536)
            desc["aux_va"] = rng.randrange(1 << 48)
            desc["read_tag"] = rng.randrange(1 << 32)
        if op in (fm.READ_RESP, fm.READ_ERR):
            desc["read_tag"] = rng.randrange(1 << 32)
            desc["peer_inc"] = rng.randrange(1 << 16)
        if op == fm.READ_ERR:
            desc["va"] = 0
        payload = bytes(rng.randrange(256) for _ in range(desc["len"])) if op in fm.PAYLOAD_OPS else b""
        return desc, payload

    def random_answer(self):
        rng = self.rng
        nack = rng.random() < 0.4
        return {"nack": int(nack), "code": rng.randint(1, 5) if nack else 0, "dst_node": rng.randrange(1 << 16),
                "dst_vi": rng.randrange(256), "src_vi": rng.randrange(256), "path": rng.randrange(self.num_path),
                "tag": rng.randrange(1 << 32), "inc": rng.randrange(1 << 16)}

    def add_rx_flits(self, vc, flits):
        """kh_net queues a VC1 head by its opcode, and the flits after it follow it."""
        for flit in flits:
            stream = vc
            if vc == 1:
                if flit[0]:
                    self.vc1_answer = (flit[2] & 0xFF) in (fm.ACK, fm.NACK)
                stream = ANSWERS if self.vc1_answer else 1
            self.rx_src[stream].queue.append(flit)

    # EXPECTED TX PACKETS
    def expected_data_packet(self, desc, path, now):
        fields = {
            "opcode": desc["opcode"], "dst_node": desc["dst_node"], "src_node": NODE_ID, "dst_vi": desc["dst_vi"],
            "src_vi": desc["src_vi"], "pdid": desc["pdid"], "path": path, "tag": desc["tag"], "va": desc["va"],
            "aux_va": desc["aux_va"], "len": desc["len"], "inc": INCARNATION, "peer_inc": desc["peer_inc"],
            "read_tag": desc["read_tag"],
        }
        flits = fm.seal(fields, desc["_flits"])
        side = {"nflits": len(flits), "tracked": int(desc["opcode"] in fm.TRACKED_OPS), "tag": desc["tag"],
                "mbx": int(desc["opcode"] == fm.MBX), "first_time": desc["first_time"],
                "first": int(not desc["retransmit"]),
                "req_time": desc["req_time"] if desc["retransmit"] else now % (1 << 25)}
        return {"flits": flits, "side": side}

    def expected_answer_packet(self, ans):
        fields = {"opcode": fm.NACK if ans["nack"] else fm.ACK, "nack": ans["code"] if ans["nack"] else 0,
                  "dst_node": ans["dst_node"], "src_node": NODE_ID, "dst_vi": ans["dst_vi"],
                  "src_vi": ans["src_vi"], "path": ans["path"], "tag": ans["tag"], "inc": ans["inc"]}
        flits = fm.seal(fields, [])
        side = {"nflits": 1, "tracked": 0, "tag": ans["tag"], "mbx": 0, "first_time": 0, "first": 0, "req_time": 0}
        return {"flits": flits, "side": side}

    def predict_path(self, avoid_valid, avoid):
        path = self.path_r
        if avoid_valid and path == avoid:
            path = (path + 1) % self.num_path
        self.path_r = (path + 1) % self.num_path
        return path

    # ONE CYCLE
    async def step(self, rst_n=1):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        assert self.cycle <= self.limit, f"watchdog: {self.limit} cycles"
        dut.i_rst_n.value = rst_n

        # Drive sources
        presented = {}
        for name, src, spec in (("pkt_desc", self.pkt_desc, fm.TX_DESC), ("tx_desc", self.tx_desc, fm.TX_DESC),
                                ("pkt_data", self.pkt_data, fm.BEAT), ("tx_data", self.tx_data, fm.BEAT)):
            item = src.present()
            presented[name] = item
            getattr(dut, f"i_{name}_valid").value = int(item is not None)
            if item is not None:
                getattr(dut, f"i_{name}").value = fm.pack(spec, item)
        for name in ("rx", "mbx"):
            item = self.ans_src[name].present()
            presented[f"ans_{name}"] = item
            getattr(dut, f"i_ans_{name}_valid").value = int(item is not None)
            if item is not None:
                getattr(dut, f"i_ans_{name}").value = fm.pack(fm.ANSWER, item)
        rx_valid = 0
        for stream in (0, 1, ANSWERS):
            item = self.rx_src[stream].present()
            presented[f"rx{stream}"] = item
            if item is not None:
                rx_valid |= 1 << stream
                getattr(dut, f"i_rx_flit{stream}").value = fm.pack(fm.FLIT, {"head": item[0], "tail": item[1],
                                                                             "data": item[2]})
                if stream != ANSWERS:
                    getattr(dut, f"i_rx_arrival{stream}").value = self.cycle & 0xFFFFFFFF
        dut.i_rx_valid.value = rx_valid & 3
        dut.i_rx_answer_valid.value = rx_valid >> ANSWERS

        # Sink readiness
        sink_ready = {s: int(self.rng.random() < p) for s, p in self.sink_ready_p.items()}
        for s, r in sink_ready.items():
            getattr(dut, f"i_{s}_ready").value = r
        for c in ("rx0", "rx1", "mbx"):
            if not self.consumer_open[c]:
                self.consumer_ready[c] = int(self.rng.random() < self.consumer_ready_p[c])
            getattr(dut, f"i_{c}_ready").value = self.consumer_ready[c]
        log_ready = int(self.rng.random() < self.log_ready_p)
        dut.i_log_ready.value = log_ready

        await Timer(1, unit="ns")
        if not rst_n:
            dut.i_tx_claim_valid.value = 0
            self.check_quiet()
            await RisingEdge(dut.i_clk)
            return
        self.claim()

        # TX descriptors
        pkt_take = presented["pkt_desc"] is not None and bits(dut.o_pkt_desc_ready.value)
        tx_take = presented["tx_desc"] is not None and bits(dut.o_tx_desc_ready.value)
        assert not (pkt_take and tx_take), "two descriptors in one cycle"
        path_req = bits(dut.o_path_req.value)
        assert path_req == int(pkt_take or tx_take), "path request without a descriptor accept"
        launch_valid = bits(dut.o_launch_valid.value)
        if pkt_take or tx_take:
            desc = (self.pkt_desc if pkt_take else self.tx_desc).taken()
            path = self.predict_path(desc["avoid_valid"], desc["avoid_path"])
            assert bits(dut.o_path_id.value) == path
            stream = "vc1" if desc["opcode"] in fm.VC1_OPS else "vc0"
            self.expect[stream].append(self.expected_data_packet(desc, path, bits(dut.o_time.value)))
            self.accepts.append(("pkt" if pkt_take else "tx", self.cycle, desc))
            tracked = desc["opcode"] in fm.TRACKED_OPS
            assert launch_valid == int(tracked), "launch event mismatch"
            if tracked:
                got = fm.unpack(fm.LAUNCH, bits(dut.o_launch.value))
                want = {"tag": desc["tag"], "first": int(not desc["retransmit"]), "path": path,
                        "owner": desc["owner"], "msg_gen": desc["msg_gen"], "mbx": int(desc["opcode"] == fm.MBX),
                        "vi": desc["src_vi"], "time_stamp": bits(dut.o_time.value)}
                assert got == want, f"launch {got} != {want}"
                self.launches.append(self.cycle)
        else:
            assert not launch_valid, "launch without accept"

        # TX data beats
        for name in ("pkt_data", "tx_data"):
            if presented[name] is not None and bits(getattr(dut, f"o_{name}_ready").value):
                getattr(self, name).taken()

        # Answers to send
        for name in ("rx", "mbx"):
            if presented[f"ans_{name}"] is not None and bits(getattr(dut, f"o_ans_{name}_ready").value):
                ans = self.ans_src[name].taken()
                self.expect["ans"].append(self.expected_answer_packet(ans))

        # TX streams
        for s in ("ans", "vc0", "vc1"):
            valid = bits(getattr(dut, f"o_{s}_valid").value)
            if s == "vc0" and valid:
                flit = fm.unpack(fm.FLIT, bits(dut.o_vc0_flit.value))
                if flit["head"]:
                    self.head_first_valid.append(self.cycle)
            if valid and sink_ready[s]:
                self.check_stream_flit(s)

        # RX input
        ready = bits(dut.o_rx_ready.value) | bits(dut.o_rx_answer_ready.value) << ANSWERS
        for stream in (0, 1, ANSWERS):
            if presented[f"rx{stream}"] is not None and (ready >> stream) & 1:
                flit = self.rx_src[stream].taken()
                self.rx_taken[stream].append(self.cycle)
                self.models[stream].step(flit, self.rx_index[stream])
                self.rx_index[stream] += 1

        # Consumers
        for c in ("rx0", "rx1", "mbx"):
            valid = bits(getattr(dut, f"o_{c}_valid").value)
            if valid and self.consumer_first_valid[c] is None:
                self.consumer_first_valid[c] = self.cycle
            if valid and self.consumer_ready[c]:
                flit = fm.unpack(fm.FLIT, bits(getattr(dut, f"o_{c}_flit").value))
                if not flit["head"]:
                    assert self.consumer_open[c], f"{c}: flit outside a packet"
                else:
                    assert not self.consumer_open[c], f"{c}: head inside a packet"
                self.consumer_flits[c].append((flit["head"], flit["tail"], flit["data"],
                                               self.consumer_first_valid[c], self.cycle))
                self.consumer_first_valid[c] = None
                self.consumer_open[c] = not flit["tail"]
            if bits(getattr(dut, f"o_{c}_verdict_valid").value):
                self.verdicts[c].append((bits(getattr(dut, f"o_{c}_verdict_ok").value), self.cycle))

        if bits(dut.o_rel_ans_valid.value):
            self.rel_answers.append(fm.unpack(fm.ANSWER_RX, bits(dut.o_rel_ans.value)))
        ctr = bits(dut.o_ctr.value)
        if ctr:
            for index in range(NUM_CTR):
                if (ctr >> index) & 1:
                    self.counters[index] += 1
        if bits(dut.o_log_valid.value) and log_ready:
            self.logs.append(fm.unpack(fm.LOG_REC, bits(dut.o_log.value)))
        self.log_lost += bits(dut.o_log_lost.value)

        await RisingEdge(dut.i_clk)

    def check_quiet(self):
        dut = self.dut
        for name in ("o_pkt_desc_ready", "o_pkt_data_ready", "o_tx_desc_ready", "o_tx_data_ready",
                     "o_ans_rx_ready", "o_ans_mbx_ready", "o_launch_valid", "o_rel_ans_valid", "o_path_req",
                     "o_ans_valid", "o_vc0_valid", "o_vc1_valid", "o_rx_ready", "o_rx0_valid", "o_rx1_valid",
                     "o_mbx_valid", "o_rx0_verdict_valid", "o_rx1_verdict_valid", "o_mbx_verdict_valid",
                     "o_log_valid", "o_log_lost", "o_ctr", "o_tx_room"):
            assert bits(getattr(dut, name).value) == 0, f"{name} active in reset"

    def check_stream_flit(self, s):
        dut = self.dut
        if self.cur[s] is None:
            assert self.expect[s], f"{s}: unexpected flit"
            self.cur[s] = {"packet": self.expect[s].popleft(), "index": 0}
        cur = self.cur[s]
        want = cur["packet"]["flits"][cur["index"]]
        got = fm.unpack(fm.FLIT, bits(getattr(dut, f"o_{s}_flit").value))
        if got["data"] != want[2]:
            gh = fm.head_fields(fm.to_bytes(got["data"]))
            wh = fm.head_fields(fm.to_bytes(want[2]))
            raise AssertionError(f"{s} flit {cur['index']} data differs: got {gh} want {wh}")
        assert (got["head"], got["tail"]) == want[:2], f"{s} flit {cur['index']} framing {got['head'], got['tail']}"
        if want[0]:
            side = fm.unpack(fm.SIDE, bits(getattr(dut, f"o_{s}_side").value))
            assert side == cur["packet"]["side"], f"{s} side {side} != {cur['packet']['side']}"
        self.stream_log[s].append(self.cycle)
        cur["index"] += 1
        if cur["index"] == len(cur["packet"]["flits"]):
            self.cur[s] = None
            self.got_packets[s] += 1

    # PHASES
    async def reset(self, cycles=4):
        self.dut.i_cfg.value = self.cfg()
        for _ in range(cycles):
            await self.step(rst_n=0)
        self.path_r = 0

    def tx_idle(self):
        return (self.pkt_desc.idle() and self.pkt_data.idle() and self.tx_desc.idle() and self.tx_data.idle()
                and not self.tx_unclaimed
                and all(src.idle() for src in self.ans_src.values())
                and not any(self.expect.values()) and all(cur is None for cur in self.cur.values()))

    def rx_idle(self):
        return all(src.idle() for src in self.rx_src)

    async def drain(self, extra=20):
        while not (self.tx_idle() and self.rx_idle()):
            await self.step()
        for _ in range(extra):
            await self.step()

    def check_rx(self):
        for c in ("rx0", "rx1", "mbx"):
            want = [m.out[c] for m in self.models]
            want = want[0] if c in ("rx0", "mbx") else want[1]
            got = self.consumer_flits[c]
            assert len(got) == len(want), f"{c}: {len(got)} flits forwarded, expected {len(want)}"
            vc = 1 if c == "rx1" else 0
            for k, (g, w) in enumerate(zip(got, want)):
                assert g[:3] == w[:3], f"{c} flit {k}: got {g[:2]}, expected {w[:2]}"
                if w[3] is not None:
                    assert g[3] == self.rx_taken[vc][w[3]] + 1, f"{c} flit {k}: offered {g[3]}, taken in at " \
                        f"{self.rx_taken[vc][w[3]]}"
            wv = self.models[vc].verdicts[c]
            gv = self.verdicts[c]
            assert [v for v, _ in gv] == wv, f"{c} verdicts {[v for v, _ in gv]} != {wv}"
            tails = [g[4] for g in got if g[1]]
            assert len(tails) == len(gv)
            for tail_cycle, (_, verdict_cycle) in zip(tails, gv):
                assert tail_cycle < verdict_cycle <= tail_cycle + 2, f"{c}: verdict at {verdict_cycle}, " \
                    f"tail at {tail_cycle}"
        counts = {}
        for m in self.models:
            for k, v in m.counts.items():
                counts[k] = counts.get(k, 0) + v
        for index in range(fm.RX_PACKETS, fm.RX_BAD_FRAMING + 1):
            assert self.counters[index] == counts.get(index, 0), \
                f"counter {index}: {self.counters[index]} != {counts.get(index, 0)}"
        assert not self.models[1].answers, "an answer went to the VC1 data pipeline"
        assert self.rel_answers == self.models[ANSWERS].answers, "answers to kh_rel differ"
        drops = [drop for model in self.models for drop in model.drops]
        pending = list(drops)
        for rec in self.logs:
            assert rec in pending, f"unexpected log record {rec}"
            pending.remove(rec)
        assert len(self.logs) + self.log_lost >= 1 if drops else True

    # RX TRAFFIC
    def good_head(self, vc, op=None):
        rng = self.rng
        op = op or rng.choice([fm.WRITE, fm.MBX, fm.READ_REQ] if vc == 0 else [fm.READ_RESP, fm.READ_ERR, fm.ACK,
                                                                             fm.NACK])
        head = {"opcode": op, "dst_node": NODE_ID, "src_node": rng.randrange(1 << 16),
                "dst_vi": rng.randrange(self.num_vi), "src_vi": rng.randrange(256), "pdid": rng.randrange(1 << 16),
                "path": rng.randrange(self.num_path), "tag": rng.randrange(1 << 32), "va": 0, "len": 0,
                "inc": rng.randrange(1 << 16)}
        if op in (fm.WRITE, fm.READ_RESP):
            head["va"] = rng.randrange(1 << 48)
            lane = head["va"] % 64
            head["len"] = rng.choice([rng.randint(1, 1024 - lane), 1024 - lane, rng.randint(1, 100)])
        elif op == fm.MBX:
            head["len"] = rng.randint(1, 64)
        elif op == fm.READ_REQ:
            head["va"] = rng.randrange(1 << 48)
            head["len"] = rng.randint(1, 65536)
        elif op == fm.NACK:
            head["nack"] = rng.randint(1, 5)
        return head

    def rx_unit(self, vc, kind):
        rng = self.rng
        head = self.good_head(vc)
        payload = bytes(rng.randrange(256) for _ in range(head["len"])) if head["opcode"] in fm.PAYLOAD_OPS else b""
        flits_raw = fm.place(head["opcode"], head["va"], payload)
        bad_crc = False
        if kind == "crc":
            bad_crc = True
        elif kind == "opcode":
            head["opcode"] = rng.choice([0, 8, 200] + ([fm.READ_RESP, fm.ACK] if vc == 0 else [fm.WRITE, fm.MBX]))
        elif kind == "len":
            op = head["opcode"]
            if op in (fm.WRITE, fm.READ_RESP):
                head["len"] = rng.choice([0, 1025, 1024 - (head["va"] % 64) + 1]) if head["va"] % 64 else 0
            elif op == fm.MBX:
                head["len"] = rng.choice([0, 65])
            elif op == fm.READ_REQ:
                head["len"] = rng.choice([0, 65537])
            else:
                head["len"] = rng.randint(1, 9)
        elif kind == "node":
            head["dst_node"] = NODE_ID ^ (1 << rng.randrange(16))
        elif kind == "vi" and self.num_vi < 256:
            head["dst_vi"] = rng.randrange(self.num_vi, 256)
        elif kind == "count":
            if flits_raw and rng.random() < 0.5:
                flits_raw = flits_raw[:-1]
            else:
                flits_raw = flits_raw + [bytes(rng.randrange(256) for _ in range(64))]
        flits = fm.seal(head, flits_raw, bad_crc=bad_crc)
        if kind == "stray":
            n = rng.randint(1, 3)
            return [(0, int(k == n - 1 and rng.random() < 0.5), rng.randrange(1 << 512)) for k in range(n)]
        if kind == "cut":
            full = fm.seal(self.good_head(vc, fm.WRITE if vc == 0 else fm.READ_RESP),
                           [bytes(64)] * 16)
            k = rng.randint(1, 16)
            return [(h, 0, d) for h, _, d in full[:k]]
        if kind == "long":
            head = self.good_head(vc, fm.WRITE if vc == 0 else fm.READ_RESP)
            head["va"] = 0
            head["len"] = 1024
            full = fm.seal(head, [bytes(rng.randrange(256) for _ in range(64)) for _ in range(16)])
            extra = [(0, 0, rng.randrange(1 << 512)) for _ in range(rng.randint(1, 3))]
            body = full[:-1] + [(0, 0, full[-1][2])] + extra
            body[-1] = (0, 1, body[-1][2])
            return body
        return flits


async def start(dut, seed):
    # The first clock edge comes before scheduled writes, so reset is written at once
    dut.i_rst_n.value = Immediate(0)
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    env = Env(dut, seed, int(dut.NUM_VI.value), int(dut.NUM_PATH.value))
    env.limit = 60000
    for name in ("i_pkt_desc_valid", "i_pkt_data_valid", "i_tx_claim_valid", "i_tx_desc_valid", "i_tx_data_valid",
                 "i_ans_rx_valid", "i_ans_mbx_valid", "i_rx_valid", "i_rx_answer_valid"):
        getattr(dut, name).value = 0
    await env.reset()
    return env


# TESTS
@cocotb.test()
async def tx_random(dut):
    """Random packets from both sources and answers, random backpressure on the three streams."""
    env = await start(dut, 11)
    for _ in range(300):
        source = env.rng.choice(["pkt", "tx"])
        env.add_tx_packet(source, *env.random_desc(source))
    for _ in range(150):
        env.ans_src[env.rng.choice(["rx", "mbx"])].queue.append(env.random_answer())
    await env.drain()
    assert not any(env.expect.values())
    dut._log.info(f"tx_random: {env.got_packets} packets in {env.cycle} cycles")
    assert env.got_packets["vc0"] > 100 and env.got_packets["vc1"] > 30 and env.got_packets["ans"] == 150


@cocotb.test()
async def tx_line_rate(dut):
    """Back-to-back 17-flit and 2-flit packets leave vc0 with no bubble, and the head latency holds."""
    env = await start(dut, 12)
    for src in (env.pkt_desc, env.pkt_data, env.tx_desc, env.tx_data):
        src.stall = 0.0
    env.claim_stall = 0.0
    env.sink_ready_p = {"ans": 1.0, "vc0": 1.0, "vc1": 1.0}
    for _ in range(12):
        desc, payload = env.random_desc("tx")
        desc.update(opcode=fm.WRITE, va=desc["va"] & ~63, len=1024, retransmit=0, avoid_valid=0, avoid_path=0,
                    first_time=0)
        env.add_tx_packet("tx", desc, bytes(env.rng.randrange(256) for _ in range(1024)))
    await env.drain()
    cycles = env.stream_log["vc0"]
    assert len(cycles) == 12 * 17
    gaps = [b - a for a, b in zip(cycles, cycles[1:]) if b - a != 1]
    assert not gaps, f"17-flit packets: bubbles {gaps}"

    env.stream_log["vc0"] = []
    for _ in range(40):
        desc, _ = env.random_desc("pkt")
        desc.update(opcode=fm.WRITE, va=desc["va"] & ~63, len=env.rng.randint(1, 64))
        env.add_tx_packet("pkt", desc, bytes(env.rng.randrange(256) for _ in range(desc["len"])))
    await env.drain()
    cycles = env.stream_log["vc0"]
    assert len(cycles) == 80
    gaps = [b - a for a, b in zip(cycles, cycles[1:]) if b - a != 1]
    assert not gaps, f"2-flit packets: bubbles {gaps}"

    # Latency of an isolated 1-beat and 2-beat packet
    for lane, length in ((0, 64), (40, 64), (0, 1), (63, 2)):
        env.accepts = []
        env.head_first_valid = []
        desc, _ = env.random_desc("pkt")
        desc.update(opcode=fm.WRITE, va=(desc["va"] & ~63) | lane, len=length)
        env.add_tx_packet("pkt", desc, bytes(env.rng.randrange(256) for _ in range(length)))
        await env.drain()
        accept = env.accepts[0][1]
        head = env.head_first_valid[0]
        assert head - accept <= 4, f"head {head - accept} cycles after the descriptor (lane {lane}, len {length})"


@cocotb.test()
async def rx_random(dut):
    """Good and bad packets on both VCs with consumer backpressure: forwarding, verdicts, counters, answers."""
    env = await start(dut, 13)
    kinds = ["good"] * 10 + ["crc", "opcode", "len", "node", "vi", "count", "stray", "cut", "long"] * 2
    for vc in (0, 1):
        for _ in range(220):
            env.add_rx_flits(vc, env.rx_unit(vc, env.rng.choice(kinds)))
        env.add_rx_flits(vc, env.rx_unit(vc, "good"))
    await env.drain(40)
    env.check_rx()
    dut._log.info(f"rx_random: counters {env.counters[5:12]}, answers {len(env.rel_answers)}")
    for index in range(fm.RX_PACKETS, fm.RX_BAD_FRAMING + 1):
        if index != fm.RX_BAD_VI or env.num_vi < 256:
            assert env.counters[index] > 0, f"counter {index} never hit"


@cocotb.test()
async def rx_full_rate(dut):
    """Consumers always ready: every flit leaves one cycle after it was taken, both VCs at once."""
    env = await start(dut, 14)
    env.consumer_ready_p = {"rx0": 1.0, "rx1": 1.0, "mbx": 1.0}
    for src in env.rx_src:
        src.stall = 0.0
    for vc in (0, 1):
        for _ in range(120):
            env.add_rx_flits(vc, env.rx_unit(vc, env.rng.choice(["good"] * 6 + ["crc", "count"])))
    await env.drain(40)
    env.check_rx()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset in the middle of TX and RX traffic, then a clean run that must be exact."""
    env = await start(dut, 15)
    for _ in range(80):
        source = env.rng.choice(["pkt", "tx"])
        env.add_tx_packet(source, *env.random_desc(source))
    for vc in (0, 1):
        for _ in range(40):
            env.add_rx_flits(vc, env.rx_unit(vc, env.rng.choice(["good", "good", "crc", "cut"])))
    for _ in range(40):
        env.ans_src["rx"].queue.append(env.random_answer())
    for _ in range(env.rng.randint(150, 250)):
        await env.step()
    await env.reset(3)
    env.fresh()

    # First cycle after reset: every source is taken at once
    env.pkt_desc.stall = env.tx_desc.stall = 0.0
    for src in env.rx_src:
        src.stall = 0.0
    env.ans_src["mbx"].stall = 0.0
    env.add_tx_packet("pkt", *env.random_desc("pkt"))
    env.ans_src["mbx"].queue.append(env.random_answer())
    env.add_rx_flits(0, env.rx_unit(0, "good"))
    env.add_rx_flits(1, env.rx_unit(1, "good"))
    await env.step()
    assert env.accepts and env.accepts[0][1] == env.cycle, "descriptor not taken in the first cycle after reset"
    vc1_taken = env.rx_taken[1] + env.rx_taken[ANSWERS]
    assert env.rx_taken[0] == [env.cycle] and vc1_taken == [env.cycle], "RX flit not taken after reset"
    assert len(env.expect["ans"]) == 1, "answer not taken in the first cycle after reset"

    for _ in range(60):
        source = env.rng.choice(["pkt", "tx"])
        env.add_tx_packet(source, *env.random_desc(source))
    for vc in (0, 1):
        for _ in range(40):
            env.add_rx_flits(vc, env.rx_unit(vc, env.rng.choice(["good", "good", "crc", "cut", "stray"])))
        env.add_rx_flits(vc, env.rx_unit(vc, "good"))
    await env.drain(40)
    env.check_rx()


@cocotb.test()
async def tx_vc0_past_full_vc1(dut):
    """With VC1 stalled, READ_RESPs fill its ring, and a kh_tx WRITE still claims VC0 room and leaves."""
    env = await start(dut, 16)
    env.claim_stall = 0.0
    env.tx_desc.stall = env.tx_data.stall = 0.0
    env.sink_ready_p = {"ans": 1.0, "vc0": 1.0, "vc1": 0.0}
    for _ in range(4):
        desc, _ = env.random_desc("tx")
        desc.update(opcode=fm.READ_RESP, va=desc["va"] & ~63, len=1024)
        env.add_tx_packet("tx", desc, bytes(env.rng.randrange(256) for _ in range(1024)))
    for _ in range(60):
        await env.step()
    vc1_claims = [cycle for cycle, vc in env.claims if vc == 1]
    assert len(vc1_claims) == 2 and len(env.tx_unclaimed) == 2, f"VC1 claims {vc1_claims}, {len(env.tx_unclaimed)} left"
    assert not (bits(dut.o_tx_room.value) >> 1) & 1, "VC1 shows room with its ring full"
    assert (bits(dut.o_tx_room.value) & 1), "VC0 shows no room"

    # A WRITE behind the two waiting READ_RESPs in the kh_tx order, as kh_tx_src picks it by room
    desc, _ = env.random_desc("tx")
    desc.update(opcode=fm.WRITE, va=desc["va"] & ~63, len=1024)
    env.add_tx_packet("tx", desc, bytes(env.rng.randrange(256) for _ in range(1024)))
    env.tx_unclaimed.appendleft(env.tx_unclaimed.pop())
    start_cycle = env.cycle
    while env.got_packets["vc0"] == 0:
        assert env.cycle - start_cycle < 60, "WRITE did not leave on VC0 while VC1 was full"
        await env.step()
    assert env.got_packets["vc1"] == 0 and len(env.tx_unclaimed) == 2
    dut._log.info(f"WRITE left VC0 {env.cycle - start_cycle} cycles after it was offered, VC1 still full")

    env.sink_ready_p["vc1"] = 0.7
    await env.drain()
    assert env.got_packets == {"ans": 0, "vc0": 1, "vc1": 4}


@cocotb.test()
async def tx_vc0_sources_share(dut):
    """A packetizer packet is taken within two kh_tx packets of a VC0 stream at line rate, and kh_tx
    still claims VC0 room while the packetizer offers a packet in every cycle."""
    env = await start(dut, 17)
    for src in (env.pkt_desc, env.pkt_data, env.tx_desc, env.tx_data):
        src.stall = 0.0
    env.claim_stall = 0.0
    env.sink_ready_p = {"ans": 1.0, "vc0": 1.0, "vc1": 1.0}
    for _ in range(16):
        desc, _ = env.random_desc("tx")
        desc.update(opcode=fm.WRITE, va=desc["va"] & ~63, len=1024)
        env.add_tx_packet("tx", desc, bytes(env.rng.randrange(256) for _ in range(1024)))
    for _ in range(50):
        await env.step()
    desc, _ = env.random_desc("pkt")
    desc.update(opcode=fm.MBX, va=0, len=64)
    env.add_tx_packet("pkt", desc, bytes(env.rng.randrange(256) for _ in range(64)))
    offered = env.cycle
    while not [a for a in env.accepts if a[0] == "pkt"]:
        await env.step()
    waited = env.cycle - offered
    assert waited <= 2 * 17 + 4, f"packetizer descriptor taken {waited} cycles after it was offered"
    await env.drain()

    env.accepts = []
    for _ in range(40):
        desc, _ = env.random_desc("pkt")
        desc.update(opcode=fm.WRITE, va=desc["va"] & ~63, len=64)
        env.add_tx_packet("pkt", desc, bytes(env.rng.randrange(256) for _ in range(64)))
    for _ in range(4):
        desc, _ = env.random_desc("tx")
        desc.update(opcode=fm.WRITE, va=desc["va"] & ~63, len=1024)
        env.add_tx_packet("tx", desc, bytes(env.rng.randrange(256) for _ in range(1024)))
    await env.drain()
    order = [a[0] for a in env.accepts]
    first_tx = order.index("tx")
    assert first_tx <= 2, f"kh_tx packet taken after {first_tx} packetizer packets: {order}"
    dut._log.info(f"packetizer waited {waited} cycles, accept order {''.join(o[0] for o in order)}")


@cocotb.test()
async def rx_answers_past_stalled_rx1(dut):
    """kh_rx takes no READ_RESP, so the VC1 data pipeline stops. ACKs and NACKs on the answer input
    are still checked and reach kh_rel at one per cycle, then the data drains exactly."""
    env = await start(dut, 17)
    env.consumer_ready_p["rx1"] = 0.0
    for src in env.rx_src:
        src.stall = 0.0
    for _ in range(3):
        head = env.good_head(1, fm.READ_RESP)
        payload = bytes(env.rng.randrange(256) for _ in range(head["len"]))
        env.add_rx_flits(1, fm.seal(head, fm.place(fm.READ_RESP, head["va"], payload)))
    answers = 24
    for index in range(answers):
        head = env.good_head(1, env.rng.choice((fm.ACK, fm.NACK)))
        env.add_rx_flits(1, fm.seal(head, [], bad_crc=index % 5 == 4))
    good = answers - answers // 5
    for _ in range(answers + 8):
        await env.step()
    assert not env.consumer_flits["rx1"], "kh_rx took a flit while not ready"
    assert len(env.rel_answers) == good, f"{len(env.rel_answers)} of {good} answers reached kh_rel"
    env.consumer_ready_p["rx1"] = 0.7
    await env.drain(40)
    env.check_rx()
