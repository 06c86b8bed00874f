import random
import sys
import zlib
from pathlib import Path

DV = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(DV))
sys.path.insert(0, str(DV / "model"))

from env import packet as env_packet  # noqa: E402
from khmodel import NicModel, regs as R  # noqa: E402
from khmodel import packet as pk  # noqa: E402

NODE_A = 0x0A
NODE_B = 0x0B


def bring_up(model, node, vi=1, pdid=0x77, asid=5, mbx_log2=2, mbx_base=0x40000, desc_log2=0):
    model.write(R.global_addr("NODE_ID"), node.to_bytes(8, "little"), privileged=True)
    model.write(R.global_addr("INCARNATION"), (0x100 + node).to_bytes(8, "little"), privileged=True)
    for name, value in (("TIMEOUT", 1024), ("BACKOFF_BASE", 512), ("FABRIC_LAT", 256), ("RX_HOLD", 256)):
        model.write(R.global_addr(name), value.to_bytes(8, "little"), privileged=True)
    model.write(R.global_addr("LIFETIME"), (5000).to_bytes(8, "little"), privileged=True, now=0)
    line = bytearray(64)
    line[0:8] = (1 | pdid << 16 | asid << 32).to_bytes(8, "little")
    line[0x10:0x18] = (desc_log2 | mbx_log2 << 8).to_bytes(8, "little")
    line[0x18:0x20] = mbx_base.to_bytes(8, "little")
    resp, _ = model.write(R.ctx_addr(vi), bytes(line), privileged=True)
    assert resp == 0
    return model


def launch(model, vi, chan, payload, dst_node, dst_vi, va=0, mailbox=False, now=10):
    model.write(R.chan_addr(vi, chan, R.CH_PAYLOAD), payload)
    command = va.to_bytes(8, "little") + R.launch_word(dst_node, dst_vi, len(payload), mailbox).to_bytes(4, "little")
    resp, beats = model.write(R.chan_addr(vi, chan, R.CH_COMMAND), command, now=now)
    assert resp == 0
    return beats[0].launch


def send(model, launch_, index, gen, attempt, now, path=None):
    fields = launch_.expected_head()
    fields.pop("reserved")
    path = attempt % 4 if path is None else path
    fields.update(src_node=model.g("NODE_ID"), path=path, tag=pk.make_tag(index, gen, attempt))
    flits = pk.build(fields, launch_.payload)
    head, payload, ok = pk.parse(flits)
    assert ok
    model.on_tx_request(head, payload, now)
    return flits


def answer(opcode, request_flits, code=0, attempt=None):
    head = pk.parse(request_flits)[0]
    tag = head["tag"]
    if attempt is not None:
        index, gen, _ = pk.tag_fields(tag)
        tag = pk.make_tag(index, gen, attempt)
    fields = {
        "opcode": opcode,
        "nack": code,
        "dst_node": head["src_node"],
        "src_node": head["dst_node"],
        "dst_vi": head["src_vi"],
        "path": head["path"],
        "tag": tag,
        "inc": head["inc"],
    }
    return pk.build(fields)


# PACKET BUILDER


def test_crc_is_zlib_over_head_and_payload():
    rng = random.Random(11)
    for _ in range(300):
        va = rng.randrange(1 << 48)
        length = rng.randint(1, 1024 - va % 64)
        payload = rng.randbytes(length)
        flits = pk.build({"opcode": pk.WRITE, "dst_node": 3, "va": va, "tag": rng.getrandbits(32)}, payload)
        head = bytearray(flits[0])
        stored = int.from_bytes(head[60:64], "little")
        head[60:64] = bytes(4)
        assert stored == zlib.crc32(bytes(head) + b"".join(flits[1:]))
        assert len(flits) == 1 + (va % 64 + length + 63) // 64


def test_builder_agrees_with_testbench_packets():
    rng = random.Random(12)
    for opcode in (pk.WRITE, pk.MBX, pk.READ_REQ, pk.ACK, pk.NACK):
        for _ in range(50):
            fields = {
                "opcode": opcode,
                "dst_node": rng.getrandbits(16),
                "src_node": rng.getrandbits(16),
                "dst_vi": rng.getrandbits(8),
                "src_vi": rng.getrandbits(8),
                "pdid": rng.getrandbits(16),
                "path": rng.randrange(4),
                "tag": rng.getrandbits(32),
                "va": rng.randrange(1 << 48),
                "inc": rng.getrandbits(16),
            }
            payload = b""
            if opcode == pk.WRITE:
                payload = rng.randbytes(rng.randint(1, 1024 - fields["va"] % 64))
            elif opcode == pk.MBX:
                payload = rng.randbytes(rng.randint(1, 64))
            elif opcode == pk.READ_REQ:
                fields["len"] = rng.randint(1, 65536)
            ours = pk.as_ints(pk.build(fields, payload))
            theirs = env_packet.build_packet(fields, payload)
            assert ours == theirs


def test_spec_placement_example():
    # Payload byte i sits in flit ((VA mod 64) + i) / 64 at byte (VA + i) mod 64
    va = 0x1000 + 0x3E
    payload = bytes(range(1, 6))
    flits = pk.build({"opcode": pk.WRITE, "va": va}, payload)
    assert len(flits) == 3
    assert flits[1][0x3E:] == b"\x01\x02" and flits[1][:0x3E] == bytes(0x3E)
    assert flits[2][:3] == b"\x03\x04\x05" and flits[2][3:] == bytes(61)
    mailbox = pk.build({"opcode": pk.MBX, "va": 0}, b"hi")
    assert mailbox[1] == b"hi" + bytes(62)
    assert pk.parse(flits)[1] == payload


def test_head_field_bytes():
    head = pk.encode_head({"opcode": pk.NACK, "nack": pk.N_FULL, "dst_node": 0x1234, "tag": pk.make_tag(5, 0xBEEF, 3)})
    assert head[0] == 7 and head[1] == 3 and head[2:4] == b"\x34\x12"
    assert int.from_bytes(head[12:16], "little") == (3 << 28) | (0xBEEF << 12) | 5


# REGISTER ACCESS RULES


def test_slverr_reasons():
    m = bring_up(NicModel(name="a"), NODE_A)
    user_write = lambda addr, data=bytes(8): m.write(addr, data)[1][0].reason  # noqa: E731
    priv_write = lambda addr, data=bytes(8): m.write(addr, data, privileged=True)[1][0].reason  # noqa: E731
    assert user_write(R.global_addr("NODE_ID")) == R.R_PRIV_AREA
    assert user_write(R.user_addr(2, R.MBX_HEAD)) == R.R_USER_PAGE
    assert user_write(R.user_addr(40, R.MBX_HEAD)) == R.R_USER_PAGE
    assert user_write(R.user_addr(1, 0x0C0)) == R.R_NO_REGISTER
    assert priv_write(R.user_addr(40, R.MBX_HEAD)) == R.R_NO_REGISTER
    assert priv_write(R.COUNTER_BASE + 0x180) == R.R_NO_REGISTER
    assert user_write(R.chan_addr(1, 2, R.CH_STATUS)) == R.R_READ_ONLY
    assert priv_write(R.LOG_POP) == R.R_READ_ONLY
    assert priv_write(R.ctx_addr(1)) == R.R_CTX_ENABLED
    assert priv_write(R.TD_START, bytes([3]) + bytes(7)) == R.R_TEARDOWN
    assert user_write(R.chan_addr(1, 0, R.CH_LAUNCH), bytes(2)) == R.R_LAUNCH_STROBE
    assert user_write(R.user_addr(1, R.MBX_HEAD), (1).to_bytes(8, "little")) == R.R_RING_RANGE
    assert user_write(R.user_addr(1, R.DB_TAIL), (2).to_bytes(8, "little")) == R.R_RING_RANGE
    launch(m, 1, 3, b"x", NODE_B, 0)
    assert user_write(R.chan_addr(1, 3, R.CH_PAYLOAD)) == R.R_ONGOING
    assert user_write(R.chan_addr(1, 3, R.CH_COMMAND)) == R.R_ONGOING
    assert m.counters[R.COUNTER_INDEX["HOST_SLVERR"]] == 15
    assert [record[1] for record in m.log] == [1, 2, 2, 3, 3, 3, 4, 4, 6, 7, 8, 9, 9, 5, 5]


def test_db_tail_range_follows_db_head():
    m = bring_up(NicModel(name="a"), NODE_A, desc_log2=2)
    tail = R.user_addr(1, R.DB_TAIL)
    head = R.user_addr(1, R.DB_HEAD)

    def post(count):
        return m.write(tail, count.to_bytes(8, "little"))

    # Four descriptors fit a ring of four while nothing is fetched
    assert post(4)[0] == 0
    assert post(5)[0] == 2

    # Two descriptors fetched and passed make room for two more
    m.on_desc_read(1, 2)
    m.on_desc_returned(1, 2)
    m.on_db_head(1, 2)
    assert m.read_word(head)[0] == 2
    assert post(6)[0] == 0
    assert post(7)[0] == 2
    assert m.read_word(tail)[0] == 6

    # A tail behind a descriptor whose fetch has started
    m.on_desc_read(1, 5)
    assert post(4)[0] == 2

    # Reads of descriptor 2 returned, DB_HEAD not yet seen past it
    m.on_desc_returned(1, 3)
    assert m.read_word(head)[0] is None
    resp, beats = post(7)
    assert resp is None and beats[0].open_reason == R.R_RING_RANGE
    assert m.read_word(tail)[0] == 6
    m.resolve(beats, 0)
    assert m.read_word(tail)[0] == 7
    assert post(8)[0] == 2

    # DB_HEAD can never pass a descriptor whose reads are still out
    assert not m.errors
    m.on_db_head(1, 4)
    assert m.errors and "DB_HEAD" in m.errors[-1]
    assert m.ctx[1].db_head == 2


def test_dst_va_alone_does_not_launch_and_reads():
    m = bring_up(NicModel(name="a"), NODE_A)
    resp, beats = m.write(R.chan_addr(1, 0, R.CH_DST_VA), (0x1234).to_bytes(8, "little"))
    assert resp == 0 and beats[0].launch is None
    assert m.read_word(R.chan_addr(1, 0, R.CH_STATUS))[0] == 0
    assert m.read_word(R.global_addr("DRAIN"), privileged=True)[0] == 20480
    assert m.read_word(R.global_addr("BUILD"), privileged=True)[0] == 32 | 128 << 16 | 4 << 32 | 512 << 40


def test_bad_launch_is_nacked_bad_desc():
    m = bring_up(NicModel(name="a"), NODE_A)
    for dst_node, dst_vi, size in ((NODE_B, 0, 0), (NODE_B, 32, 4), (0xFFFF, 0, 4)):
        m.write(R.chan_addr(1, 0, R.CH_COMMAND), bytes(8) + R.launch_word(dst_node, dst_vi, 1, False).to_bytes(4, "little"))
        word = R.launch_word(dst_node, dst_vi, size, False)
        _, beats = m.write(R.chan_addr(1, 1, R.CH_LAUNCH), word.to_bytes(4, "little"))
        assert beats[0].launch.bad
        assert m.chan[1][1].state == R.NACKED and m.chan[1][1].code == R.ST_BAD_DESC


# SENDER


def test_launch_head_and_ack():
    a = bring_up(NicModel(name="a"), NODE_A)
    x = launch(a, 1, 0, b"hello", NODE_B, 3, va=0x2001)
    flits = send(a, x, 7, 1, 0, now=12)
    head = pk.parse(flits)[0]
    assert head["opcode"] == pk.WRITE and head["va"] == 0x2001 and head["pdid"] == 0x77 and head["inc"] == 0x10A
    a.on_rx_packet(answer(pk.ACK, flits), 1, 40)
    assert a.chan[1][0].state == R.ACKED and not a.errors


def test_late_ack_then_duplicate_finishes_once():
    a = bring_up(NicModel(name="a"), NODE_A)
    x = launch(a, 1, 0, b"m" * 10, NODE_B, 3, mailbox=True)
    first = send(a, x, 9, 4, 0, now=12)
    a.tick(12 + a.g("TIMEOUT"))
    assert x.resend_due is not None
    second = send(a, x, 9, 4, 1, now=14 + a.g("TIMEOUT"))
    a.on_rx_packet(answer(pk.ACK, first), 1, 20000)
    a.on_rx_packet(answer(pk.ACK, second), 1, 20010)
    assert x.final == (R.ACKED, R.ST_OK)
    assert a.counters[R.COUNTER_INDEX["ACK_RX"]] == 1
    assert a.counters[R.COUNTER_INDEX["STALE_ANSWER"]] == 1
    assert not a.errors


def test_nack_backoff_then_retry_limit():
    a = bring_up(NicModel(name="a"), NODE_A)
    a.globals["RETRY_LIMIT"] = 3
    x = launch(a, 1, 2, b"z", NODE_B, 3, va=0x5000)
    now = 12
    for attempt in range(3):
        flits = send(a, x, 1, 1, attempt, now=now)
        a.on_rx_packet(answer(pk.NACK, flits, pk.N_FAULT), 1, now + 30)
        if attempt < 2:
            assert x.resend_due == now + 30 + (a.g("BACKOFF_BASE") << attempt) - 2
            now = x.resend_due + 5
    assert x.final == (R.NACKED, R.ST_FAULT)
    assert a.counters[R.COUNTER_INDEX["RETRY_EXHAUSTED"]] == 1 and not a.errors


def test_stale_nack_and_incarnation():
    a = bring_up(NicModel(name="a"), NODE_A)
    x = launch(a, 1, 0, b"q", NODE_B, 3, va=0x40)
    first = send(a, x, 2, 2, 0, now=12)
    a.tick(12 + a.g("TIMEOUT"))
    send(a, x, 2, 2, 1, now=14 + a.g("TIMEOUT"))
    a.on_rx_packet(answer(pk.NACK, first, pk.N_FAULT), 1, 20000)
    assert a.counters[R.COUNTER_INDEX["STALE_ANSWER"]] == 1 and x.final is None
    wrong = answer(pk.ACK, first)
    head = pk.parse(wrong)[0]
    head.pop("reserved")
    head.update(inc=0x999)
    a.on_rx_packet(pk.build(head), 1, 20001)
    assert a.counters[R.COUNTER_INDEX["STALE_INCARNATION"]] == 1 and x.final is None


# RECEIVER


def mailbox_packet(src, dst_vi, payload, index, gen=1, pdid=0x77, inc=0x10A, attempt=0):
    return pk.build(
        {
            "opcode": pk.MBX,
            "dst_node": NODE_B,
            "src_node": src,
            "dst_vi": dst_vi,
            "src_vi": 1,
            "pdid": pdid,
            "tag": pk.make_tag(index, gen, attempt),
            "inc": inc,
        },
        payload,
    )


def test_mailbox_accept_publish_dup_full():
    b = bring_up(NicModel(name="b"), NODE_B, vi=3, mbx_log2=1)
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"one", 1), 0, 100) == "quiet"
    now = 6000
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"one", 1), 0, now) == "accept"
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"two", 2), 0, now + 2) == "accept"
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"three", 3), 0, now + 4) == "full"
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"one", 1, attempt=1), 0, now + 6) == "dup_drop"
    b.on_slot_aw(3)
    b.on_slot_aw(3)
    # Slot 1 completes first: nothing is published yet
    b.on_slot_bresp(3, 1, b"two" + bytes(61), False, now + 40)
    assert b.ctx[3].mbx_tail == 0 and [a["opcode"] for a in b.expected_answers] == [pk.NACK]
    b.on_slot_bresp(3, 0, b"one" + bytes(61), False, now + 50)
    assert b.ctx[3].mbx_tail == 2
    assert [a["opcode"] for a in b.expected_answers] == [pk.NACK, pk.ACK, pk.ACK]
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"one", 1, attempt=1), 0, now + 60) == "dup_ack"
    assert b.read_word(R.user_addr(3, R.MBX_TAIL))[0] == 2
    assert not b.errors


def test_mailbox_fault_rolls_back():
    b = bring_up(NicModel(name="b"), NODE_B, vi=3, mbx_log2=3)
    now = 6000
    for k in range(3):
        assert b.on_rx_packet(mailbox_packet(NODE_A, 3, bytes([k + 1]), 10 + k), 0, now + k) == "accept"
        b.on_slot_aw(3)
    b.on_slot_bresp(3, 1, bytes([2]) + bytes(63), False, now + 20)
    b.on_slot_bresp(3, 0, bytes([1]) + bytes(63), True, now + 21)
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"late", 20), 0, now + 22) == "busy"
    b.on_slot_bresp(3, 2, bytes([3]) + bytes(63), False, now + 30)
    codes = [(a["opcode"], a["nack"]) for a in b.expected_answers]
    assert codes == [(pk.NACK, pk.N_BUSY)] + [(pk.NACK, pk.N_FAULT)] * 3
    assert b.ctx[3].mbx_tail == 0 and b.mbx[3].reserved == 0
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, bytes([1]), 10, attempt=1), 0, now + 40) == "accept"
    assert not b.errors


def test_dedup_set_full_is_busy():
    b = bring_up(NicModel(name="b"), NODE_B, vi=3, mbx_log2=4)
    sets = b.build.num_dedup // 4
    now = 6000
    # Same set: index ^ gen stays constant
    for k in range(4):
        assert b.on_rx_packet(mailbox_packet(NODE_A, 3, bytes([k]), k * sets, gen=k * sets), 0, now + k) == "accept"
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"x", 7 * sets, gen=7 * sets), 0, now + 9) == "busy"
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"y", 1, gen=0), 0, now + 10) == "accept"


def test_prot_and_receive_drops():
    b = bring_up(NicModel(name="b"), NODE_B, vi=3)
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"p", 1, pdid=0x78), 0, 6000) == "prot"
    assert b.on_rx_packet(mailbox_packet(NODE_A, 4, b"p", 2), 0, 6001) == "prot"
    bad = mailbox_packet(NODE_A, 3, b"p", 3)
    bad[1] = b"q" + bad[1][1:]
    assert b.on_rx_packet(bad, 0, 6002) == "crc"
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"p", 4), 1, 6003) == "opcode"
    assert b.on_rx_packet(mailbox_packet(NODE_A, 40, b"p", 5), 0, 6004) == "vi"
    assert [b.counters[R.COUNTER_INDEX[n]] for n in ("MBX_NACK_PROT", "RX_CRC_ERR", "RX_BAD_OPCODE", "RX_BAD_VI")] == [2, 1, 1, 1]


def test_write_fault_answers():
    faults = {0x3000: (R.MF_PAGE, False), 0x5000: (R.MF_PERM, False)}
    b = bring_up(NicModel(name="b", fault_of=lambda asid, va: faults.get(va, (R.MF_NONE, False))), NODE_B, vi=3)

    def write(va, size):
        return pk.build(
            {"opcode": pk.WRITE, "dst_node": NODE_B, "src_node": NODE_A, "dst_vi": 3, "pdid": 0x77, "va": va, "tag": va},
            bytes(size),
        )

    assert b.on_rx_packet(write(0x2FF0, 64), 0, 10) == "fault"
    assert b.on_rx_packet(write(0x4FF0, 64), 0, 10) == "prot"
    assert b.on_rx_packet(write(0x1000, 64), 0, 10) == "ack"


def test_full_decision_racing_head_write():
    b = bring_up(NicModel(name="b"), NODE_B, vi=3, mbx_log2=0)
    now = 6000
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"first", 1), 0, now) == "accept"
    b.on_slot_aw(3)
    b.on_slot_bresp(3, 0, b"first" + bytes(59), False, now + 20)
    b.on_tx_answer(pk.parse(answer(pk.ACK, mailbox_packet(NODE_A, 3, b"first", 1)))[0] | {"src_node": NODE_B}, now + 25)
    b.write(R.user_addr(3, R.MBX_HEAD), (1).to_bytes(8, "little"), now=now + 30)
    # Delivered right after the head store: the NIC may still see the old head and answer FULL
    assert b.on_rx_packet(mailbox_packet(NODE_A, 3, b"second", 2), 0, now + 35) == "accept_or_full"
    nack = pk.parse(answer(pk.NACK, mailbox_packet(NODE_A, 3, b"second", 2), pk.N_FULL))[0]
    b.on_tx_answer(dict(nack, src_node=NODE_B), now + 40)
    assert b.mbx[3].reserved == 1 and not b.mbx[3].pending and not b.expected_answers
    assert b.counters[R.COUNTER_INDEX["MBX_NACK_FULL"]] == 1 and not b.errors


def test_resend_avoids_the_failed_path_and_paths_fail():
    a = bring_up(NicModel(name="a"), NODE_A)
    x = launch(a, 1, 0, b"p", NODE_B, 3, va=0x80)
    send(a, x, 3, 3, 0, now=12, path=2)
    a.tick(12 + a.g("TIMEOUT"))
    send(a, x, 3, 3, 1, now=14 + a.g("TIMEOUT"), path=2)
    assert any("again while another path" in e for e in a.errors)
    a.path_timeouts[1] = a.g("PATH_FAIL_CNT") - 1
    a._path_timeout(1)
    assert a.failed_paths == {1} and a.counters[R.COUNTER_INDEX["PATH_FAILED"]] == 1
    assert a.usable_paths() == {0, 2, 3}


def test_resent_mailbox_failing_on_nack_reports_timeout_and_drain_ack():
    a = bring_up(NicModel(name="a"), NODE_A)
    a.globals["RETRY_LIMIT"] = 2
    x = launch(a, 1, 0, b"mb", NODE_B, 3, mailbox=True)
    first = send(a, x, 4, 4, 0, now=12)
    a.on_rx_packet(answer(pk.NACK, first, pk.N_FULL), 1, 50)
    second = send(a, x, 4, 4, 1, now=x.resend_due + 3)
    a.on_rx_packet(answer(pk.NACK, second, pk.N_FULL), 1, x.copies[-1][1] + 40)
    assert x.final == (R.TIMEOUT, R.ST_TIMEOUT)
    # An ACK of the first copy inside the drain wait turns the failure into OK
    a.on_rx_packet(answer(pk.ACK, first), 1, x.copies[-1][1] + 100)
    assert x.final == (R.ACKED, R.ST_OK) and a.chan[1][0].state == R.ACKED and not a.errors
