import cocotb

from env.packet import RX_CREDITS
from top_tb import NODES, PDID, PRIV, Bench, R, asid_of, mailbox_payload, pk, write_va

LOG_TYPE_SLVERR = 1


@cocotb.test()
async def test_protection_nacks(dut):
    bench = Bench(dut, seed=401)
    await bench.setup()
    # VI 7 has another PDID, VI 12 is disabled, and VI 2's page at 0x5000 has a permission fault
    bench.memory(1).set_fault(asid_of(1, 2), write_va(2, 0x5000), R.MF_PERM, "w")
    cases = [
        (7, 0, dict(dst_vi=2, va=write_va(2, 0x40))),
        (7, 1, dict(dst_vi=3, mailbox=True)),
        (1, 0, dict(dst_vi=12, va=0x1000)),
        (1, 1, dict(dst_vi=12, mailbox=True)),
        (1, 2, dict(dst_vi=2, va=write_va(2, 0x5010))),
    ]
    for vi, chan, kwargs in cases:
        await bench.launch(0, vi, chan, mailbox_payload(f"p{vi}{chan}", 20), **kwargs)
    for vi, chan, _ in cases:
        assert await bench.wait_channel(0, vi, chan) == (R.NACKED, R.ST_PROT)
    await bench.finish()
    for vi, chan, _ in cases:
        launch = bench.models[0].chan[vi][chan].launch
        assert len(launch.copies) == 1, f"{launch}: NACK PROT must not be retried"


@cocotb.test()
async def test_slverr_reasons(dut):
    bench = Bench(dut, seed=402)
    await bench.setup()
    ongoing = await bench.launch(0, 1, 3, b"to nowhere", dst_vi=1, va=0x40, dst_node=0x0C)
    cases = [
        (R.R_PRIV_AREA, R.global_addr("TIMEOUT"), 0, True),
        (R.R_USER_PAGE, R.user_addr(20, R.MBX_HEAD), 0, True),
        (R.R_USER_PAGE, R.user_addr(40, R.DB_TAIL), 0, False),
        (R.R_NO_REGISTER, R.user_addr(1, 0x0C0), 0, True),
        (R.R_NO_REGISTER, R.user_addr(40, R.MBX_HEAD), PRIV, True),
        (R.R_NO_REGISTER, R.COUNTER_BASE + 0x180, PRIV, False),
        (R.R_NO_REGISTER, 0x10C000, PRIV, True),
        (R.R_READ_ONLY, R.chan_addr(1, 0, R.CH_STATUS), 0, True),
        (R.R_READ_ONLY, R.LOG_POP, PRIV, True),
        (R.R_ONGOING, R.chan_addr(1, 3, R.CH_PAYLOAD), 0, True),
        (R.R_ONGOING, R.chan_addr(1, 3, R.CH_DST_VA), 0, True),
        (R.R_CTX_ENABLED, R.ctx_addr(1, R.CTX_SIZES), PRIV, True),
        (R.R_TEARDOWN, R.TD_START, PRIV, True),
        (R.R_LAUNCH_STROBE, R.chan_addr(1, 0, R.CH_LAUNCH), 0, True),
        (R.R_RING_RANGE, R.user_addr(1, R.MBX_HEAD), 0, True),
    ]
    payloads = {R.R_TEARDOWN: bytes([20]) + bytes(7), R.R_LAUNCH_STROBE: bytes(2), R.R_RING_RANGE: (5).to_bytes(8, "little")}
    # Drain the log first, so each refusal is the next record
    while True:
        data, _ = await bench.host(0).read(R.LOG_POP, 64, PRIV)
        if not data[7] & 0x80:
            break
    bench.models[0].log.clear()
    for reason, addr, prot, write in cases:
        data = payloads.get(reason, bytes(8))
        if write:
            resp = await bench.write(0, addr, data, prot)
            assert resp == 2, f"write {addr:#x} not refused"
        else:
            await bench.read64(0, addr, prot)
        record, resp = await bench.host(0).read(R.LOG_POP, 16, PRIV)
        word = int.from_bytes(record[0:8], "little")
        assert resp == 0 and word >> 63, f"no log record after reason {reason}"
        assert word & 0xFF == LOG_TYPE_SLVERR and (word >> 48) & 0xFF == reason, f"log word {word:#x}, reason {reason}"
        if addr < R.PRIV_BASE and (addr >> 12) < 32:
            assert (word >> 24) & 0xFF == addr >> 12, f"log word {word:#x} names the wrong VI"
    # A refused read returns zero data
    data, resp = await bench.host(0).read(R.global_addr("NODE_ID"), 8, 0)
    bench.models[0].refuse(0, R.R_PRIV_AREA)
    assert resp == 2 and data == bytes(8)
    assert ongoing.final is None or ongoing.final[0] == R.TIMEOUT
    await bench.finish(timeout=12000)


@cocotb.test()
async def test_slverr_doorbell_range(dut):
    bench = Bench(dut, seed=407)
    await bench.setup()
    # Ring of one descriptor: a tail two ahead of the head is out of range
    resp = await bench.write(0, R.user_addr(1, R.DB_TAIL), (2).to_bytes(8, "little"))
    assert resp == 2
    await bench.finish()


@cocotb.test()
async def test_bad_launch(dut):
    bench = Bench(dut, seed=403)
    await bench.setup()
    cases = [dict(size=0, dst_vi=2), dict(size=65, dst_vi=2), dict(dst_vi=40), dict(dst_vi=2, dst_node=0xFFFF)]
    for chan, kwargs in enumerate(cases):
        await bench.launch(0, 1, chan, b"bad", va=write_va(2), **kwargs)
    for chan in range(4):
        assert await bench.wait_channel(0, 1, chan) == (R.NACKED, R.ST_BAD_DESC)
    assert not bench.fabric.sent(src=0)
    await bench.finish()


@cocotb.test()
async def test_corrupt_dropped_and_resent(dut):
    bench = Bench(dut, seed=404)
    await bench.setup()
    corrupted = []

    def corrupt_first_copies(packet):
        head = packet.head
        if head["tag_attempt"] == 0 and len(corrupted) < 6 and packet.src is not None:
            if head["opcode"] in (pk.WRITE, pk.MBX) or (head["opcode"] == pk.ACK and len(corrupted) >= 4):
                corrupted.append(packet)
                return "corrupt"
        return None

    bench.fabric.intercept = corrupt_first_copies
    for chan in range(4):
        if chan % 2:
            await bench.launch(0, 1, chan, mailbox_payload(f"c{chan}", 64), dst_vi=3, mailbox=True)
        else:
            await bench.launch(0, 1, chan, bytes(range(chan, chan + 64)), dst_vi=2, va=write_va(2, 0x100 * chan + 7))
    for chan in range(2):
        await bench.launch(1, 2, chan, mailbox_payload(f"d{chan}", 17), dst_vi=4, mailbox=True)
    await bench.finish(timeout=20000)
    for k in range(2):
        assert all(launch.final == (R.ACKED, R.ST_OK) for _, launch in bench.launches)
    crc_errors = sum(model.counters[R.COUNTER_INDEX["RX_CRC_ERR"]] for model in bench.models)
    assert crc_errors == len(corrupted) == 6


def injected(opcode, dst_node=None, dst_vi=3, payload=b"", vc=None, **fields):
    head = {
        "opcode": opcode,
        "dst_node": NODES[1] if dst_node is None else dst_node,
        "src_node": 0x0C,
        "dst_vi": dst_vi,
        "pdid": PDID,
        "tag": pk.make_tag(1, 1),
        "inc": 5,
    }
    head.update(fields)
    return pk.as_ints(pk.build(head, payload))


def head_only(opcode, length, **fields):
    """A head that announces payload flits and arrives alone, with a CRC that checks."""
    flits = pk.build(dict(injected_fields(opcode, **fields), len=length), bytes(length))[:1]
    head = bytearray(flits[0])
    head[60:64] = pk.crc32(head, []).to_bytes(4, "little")
    return pk.as_ints([bytes(head)])


def injected_fields(opcode, dst_node=None, dst_vi=3, **fields):
    head = {
        "opcode": opcode,
        "dst_node": NODES[1] if dst_node is None else dst_node,
        "src_node": 0x0C,
        "dst_vi": dst_vi,
        "pdid": PDID,
        "tag": pk.make_tag(1, 1),
        "inc": 5,
    }
    head.update(fields)
    return head


@cocotb.test()
async def test_malformed_dropped(dut):
    bench = Bench(dut, seed=405)
    await bench.setup()
    cases = [
        (injected(9), 1),  # unknown opcode
        (injected(pk.MBX, payload=b"vc"), 1),  # request on VC1
        (head_only(pk.MBX, 64), 0),  # head alone, len needs a payload flit
        (injected(pk.MBX, payload=bytes(64), len=65), 0),  # len beyond a mailbox
        (injected(pk.WRITE, payload=b"n", va=0x1000, dst_node=0x33), 0),  # another node
        (injected(pk.MBX, payload=b"v", dst_vi=200), 0),  # VI out of range
    ]
    for n, (flits, vc) in enumerate(cases):
        bench.fabric.inject(1, flits, vc=vc, delay=5 + 30 * n)
    await bench.h.cycles(400)
    await bench.launch(0, 1, 0, mailbox_payload("after", 30), dst_vi=3, mailbox=True)
    assert await bench.wait_channel(0, 1, 0) == (R.ACKED, R.ST_OK)
    await bench.finish()
    model = bench.models[1]
    for name, count in (("RX_BAD_OPCODE", 2), ("RX_BAD_LEN", 2), ("RX_BAD_NODE", 1), ("RX_BAD_VI", 1)):
        assert model.counters[R.COUNTER_INDEX[name]] == count, f"model {name} {model.counters[R.COUNTER_INDEX[name]]}"
    assert not bench.fabric.sent(src=1, pred=lambda p: p.head["dst_node"] == 0x0C)


@cocotb.test()
async def test_late_ack_then_duplicate(dut):
    bench = Bench(dut, seed=406)
    await bench.setup()
    timeout = bench.models[0].g("TIMEOUT")
    delayed = []

    def delay_answers(packet):
        head = packet.head
        if head["opcode"] == pk.ACK and packet.src == 1:
            # The first copy's ACK arrives after the resend, the resend's ACK later still
            delayed.append(head["tag_attempt"])
            return ("delay", timeout + 150) if head["tag_attempt"] == 0 else ("delay", 400)
        return None

    bench.fabric.intercept = delay_answers
    mailbox = await bench.launch(0, 1, 0, mailbox_payload("late", 40), dst_vi=3, mailbox=True)
    write = await bench.launch(0, 1, 1, bytes(range(64)), dst_vi=2, va=write_va(2, 0x200))
    await bench.finish(timeout=20000)
    for launch in (mailbox, write):
        assert launch.final == (R.ACKED, R.ST_OK)
        assert [copy[0] for copy in launch.copies] == [0, 1], f"{launch}: copies {launch.copies}"
        assert [answer[3] for answer in launch.answers] == [0], f"{launch}: answers {launch.answers}"
    model = bench.models[0]
    assert model.counters[R.COUNTER_INDEX["ACK_RX"]] == 2
    assert model.counters[R.COUNTER_INDEX["STALE_ANSWER"]] == 2


def long_packet(opcode, length, extra, **fields):
    """A packet with extra zero payload flits beyond its len, its CRC taken over every flit sent."""
    flits = pk.build(injected_fields(opcode, **fields), bytes(n & 0xFF for n in range(length)))
    flits = flits + [bytes(64)] * extra
    head = bytearray(flits[0])
    head[60:64] = pk.crc32(head, flits[1:]).to_bytes(4, "little")
    return pk.as_ints([bytes(head)] + flits[1:])


async def framing_traffic(bench, tag, vis=(1, 2)):
    """One write and one message from each VI of node 0 to node 1, each ACKed."""
    for vi in vis:
        await bench.ready_channel(0, vi, 0)
        await bench.ready_channel(0, vi, 1)
        await bench.launch(0, vi, 0, bytes((vi * 7 + n) & 0xFF for n in range(50)), dst_vi=vi, va=write_va(vi, 0x300 + vi))
        await bench.launch(0, vi, 1, mailbox_payload(f"{tag}{vi}", 40), dst_vi=vi, mailbox=True)
    for vi in vis:
        for chan in (0, 1):
            assert await bench.wait_channel(0, vi, chan) == (R.ACKED, R.ST_OK)


@cocotb.test()
async def test_framing_dropped(dut):
    bench = Bench(dut, seed=408)
    await bench.setup()
    model = bench.models[1]
    await framing_traffic(bench, "before")

    # Raw flits that no check of the model sees: the model counts them here
    write = pk.as_ints(pk.build(injected_fields(pk.WRITE, va=write_va(3, 0x10)), bytes(100)))
    body = pk.as_ints([bytes(64)])[0]
    oversize = long_packet(pk.WRITE, 1024, 1, va=write_va(3, 0x400))
    raw = [
        (write[:2], [(1, 0), (0, 0)]),  # head inside a packet: the next head cuts this one
        ([body], [(0, 1)]),  # a flit with no head before it
        (oversize, [(1, 0)] + [(0, 0)] * 16 + [(0, 1)]),  # 18 flits
    ]
    assert len(oversize) == 18
    at = 10
    for flits, marks in raw:
        bench.fabric.inject_raw(1, 0, flits, marks, delay=at)
        at += len(flits) + 1
        if marks[-1] == (0, 0):
            # The packet that cuts it in is well framed and taken as usual
            bench.fabric.inject(1, fake_mailbox(3, 90, mailbox_payload("cutter", 33)), delay=at)
            at += 3
        model.count("RX_BAD_FRAMING")

    # Framed packets with a bad VC or length: the model judges these as they are delivered
    framed = [
        (injected(pk.ACK, tag=pk.make_tag(5, 5)), 0),  # answer on VC0
        (injected(pk.WRITE, payload=b"vc1", va=write_va(3, 0x20)), 1),  # request on VC1
        (long_packet(pk.MBX, 30, 2), 0),  # three payload flits for 30 bytes
        (injected(pk.WRITE, va=write_va(3, 0x40)), 0),  # len 0
        (injected(pk.READ_REQ, len=65537, va=0x1000, aux_va=0x2000), 0),  # len beyond 64 KiB
    ]
    for flits, vc in framed:
        bench.fabric.inject(1, flits, vc=vc, delay=at)
        at += len(flits) + 20
    await bench.h.cycles(at + 100)
    await framing_traffic(bench, "after")
    await bench.finish()

    counts = {name: model.counters[R.COUNTER_INDEX[name]] for name in ("RX_BAD_FRAMING", "RX_BAD_OPCODE", "RX_BAD_LEN")}
    assert counts == {"RX_BAD_FRAMING": 3, "RX_BAD_OPCODE": 2, "RX_BAD_LEN": 3}, f"model counts {counts}"
    port = bench.fabric.ports[1]
    assert port.gate == [RX_CREDITS, RX_CREDITS], f"node 1 kept credits: buffer space {port.gate}"
    acks = [p for p in bench.fabric.sent(src=1, opcode=pk.ACK) if p.head["dst_node"] == 0x0C]
    assert len(acks) == 1, f"{len(acks)} ACKs for the message that cut a packet"
    assert not [p for p in bench.fabric.sent(src=1, opcode=pk.NACK) if p.head["dst_node"] == 0x0C]


def fake_mailbox(dst_vi, index, payload):
    flits = pk.build(injected_fields(pk.MBX, dst_vi=dst_vi, tag=pk.make_tag(index, 3), path=1), payload)
    return pk.as_ints(flits)
