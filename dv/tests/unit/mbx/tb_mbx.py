"""kh_mbx unit tests: ring rules, dedup, fault rollback, latency, quiet period and reset."""

import cocotb

from mbx_model import (ECC_RAM_MBX_CTX, ECC_RAM_MBX_PTR, ECC_RAM_MBX_WAY0, Scoreboard, key_of_slot,
                       key_payload)
from mbx_tb import CTR, RX_BUDGET, Bench, Packet, set_of

SEED = 7
LIFETIME = 4000
RX_HOLD = 600
BASE = {1: 0x10000, 2: 0x20000, 3: 0x30000}
PDID = {1: 0x111, 2: 0x222, 3: 0x333}
ASID = {1: 0x51, 2: 0x52, 3: 0x53}
TEST_CYCLES = 20000


def num_sets(dut):
    return int(dut.NUM_DEDUP.value) // 4


async def bring_up(dut, log2=(2, 3, 4), seed=SEED, lifetime=LIFETIME, rx_hold=RX_HOLD):
    bench = Bench(dut, seed, num_sets(dut))
    bench.limit = TEST_CYCLES
    bench.start()
    bench.set_cfg(lifetime, rx_hold, 0)
    await bench.reset()
    bench.set_cfg(lifetime, rx_hold, 1)
    board = Scoreboard(bench)
    for vi, size in zip((1, 2, 3), log2):
        bench.rb_write_context(vi, 1, PDID[vi], ASID[vi], BASE[vi], size)
        board.add_ring(vi, BASE[vi], size, ASID[vi])
    await bench.wait_for(lambda: not int(dut.o_quiet.value), lifetime + 2000, "quiet end")
    return bench, board


class Keys:
    def __init__(self):
        self.index = 0
        self.payloads = {}
        self.set_use = {}

    def packet(self, vi, src_node=5, inc=9, size=40, attempt=0, key=None, pdid=None, **kwargs):
        if key is None:
            self.index += 1
            gen = (self.index * 0x9E37) & 0xFFFF
            # New keys fill no set of the small table past three, so only chosen tests see BUSY
            while self.set_use.get(set_of((src_node, inc, self.index & 0xFFF, gen), 128), 0) >= 3:
                gen = (gen + 1) & 0xFFFF
            key = (src_node, inc, self.index & 0xFFF, gen)
            self.set_use[set_of(key, 128)] = self.set_use.get(set_of(key, 128), 0) + 1
        payload = self.payloads.setdefault(key, key_payload(key, size, self.index))
        pdid = PDID[vi] if pdid is None else pdid
        return Packet(key[0], key[1], key[2], key[3], attempt, vi, 4, pdid, 1, payload, **kwargs)


def answers_for(bench, key):
    return [a for a in bench.answers
            if (a["dst_node"], a["inc"], a["index"], a["gen"]) == tuple(key)]


async def read_pointers(bench, vi):
    bench.rb_read(vi)
    count = len(bench.rb_results)
    await bench.wait_for(lambda: len(bench.rb_results) > count, 20, "register read")
    _req, _err, data = bench.rb_results[-1]
    return data & 0xFFFFFFFF, (data >> 64) & 0xFFFFFFFF


async def write_head(bench, vi, head):
    bench.rb_write_head(vi, head)
    count = len(bench.rb_results)
    await bench.wait_for(lambda: len(bench.rb_results) > count, 20, "register write")
    return bench.rb_results[-1][1]


@cocotb.test()
async def ring_wrap_full_and_head(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    first = [keys.packet(1) for _ in range(4)]
    for packet in first:
        bench.send(packet)
    await bench.drain()
    addrs = [w["addr"] for w in bench.writes]
    assert addrs == [BASE[1] + 64 * i for i in range(4)], f"slots {addrs}"
    for packet in first:
        got = answers_for(bench, packet.key)
        assert len(got) == 1 and not got[0]["nack"], f"{packet.key}: {got}"
        assert got[0]["dst_vi"] == 4 and got[0]["src_vi"] == 1 and got[0]["path"] == 1
    assert await read_pointers(bench, 1) == (0, 4)

    extra = keys.packet(1)
    bench.send(extra)
    await bench.drain()
    got = answers_for(bench, extra.key)
    assert len(got) == 1 and got[0]["nack"] and got[0]["code"] == 3, f"full ring: {got}"

    # Head must stay between the head and the published tail
    assert await write_head(bench, 1, 5) == 1, "head beyond the tail accepted"
    assert await write_head(bench, 1, 2) == 0
    assert await write_head(bench, 1, 1) == 1, "head moved backwards"
    assert await read_pointers(bench, 1) == (2, 4)

    wrap = [keys.packet(1) for _ in range(2)]
    for packet in wrap:
        bench.send(packet)
    await bench.drain()
    assert [w["addr"] for w in bench.writes[4:]] == [BASE[1], BASE[1] + 64], "ring did not wrap"
    assert await read_pointers(bench, 1) == (2, 6)
    assert bench.counters["MBX_NACK_FULL"] == 1
    assert bench.counters["MBX_DELIVERED"] == 6
    board.check_done()


@cocotb.test()
async def protection(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    disabled = keys.packet(1)
    disabled.dst_vi = 7
    wrong = keys.packet(2)
    wrong.pdid = 0x999
    good = keys.packet(2)
    for packet in (disabled, wrong, good):
        bench.send(packet)
    await bench.drain()
    for packet in (disabled, wrong):
        got = answers_for(bench, packet.key)
        assert len(got) == 1 and got[0]["nack"] and got[0]["code"] == 1, f"PROT: {got}"
    assert len(bench.writes) == 1
    assert bench.counters["MBX_NACK_PROT"] == 2
    board.check_done()


@cocotb.test()
async def duplicates(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    original = keys.packet(2)
    bench.send(original)
    await bench.drain()
    retry = keys.packet(2, key=original.key, attempt=1)
    bench.send(retry)
    await bench.drain()
    got = answers_for(bench, original.key)
    assert [a["attempt"] for a in got] == [0, 1] and not any(a["nack"] for a in got), got
    assert len(bench.writes) == 1, "duplicate written"

    # A copy that finds its original still pending gets no answer
    bench.b_hold = True
    pending = keys.packet(2)
    bench.send(pending)
    await bench.wait_for(lambda: bench.b_held, 200, "held write")
    bench.send(keys.packet(2, key=pending.key, attempt=1))
    await bench.run(30)
    assert not answers_for(bench, pending.key), "pending duplicate answered"
    bench.b_hold = False
    bench.release_b(bench.held_addresses()[0])
    await bench.drain()
    got = answers_for(bench, pending.key)
    assert len(got) == 1 and got[0]["attempt"] == 0 and not got[0]["nack"], got
    assert len(bench.writes) == 2
    assert bench.counters["MBX_DUP"] == 2
    board.check_done()


def same_set_keys(count, sets, src_node=5, inc=9, start=0x40):
    """Keys whose index ^ gen is constant, so they share one dedup set."""
    keys = []
    for n in range(count):
        index = start + n
        gen = index ^ 0x1234
        keys.append((src_node, inc, index, gen))
    assert len({set_of(k, sets) for k in keys}) == 1
    return keys


@cocotb.test()
async def set_full_with_pending(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    same = same_set_keys(6, num_sets(dut))
    for key in same[:3]:
        bench.send(keys.packet(3, key=key))
    await bench.drain()
    assert len(bench.writes) == 3

    # Two messages back to back into a set with three live entries
    bench.b_hold = True
    bench.send(keys.packet(3, key=same[3]))
    bench.send(keys.packet(3, key=same[4]))
    await bench.wait_for(lambda: answers_for(bench, same[4]), 200, "second answer")
    got = answers_for(bench, same[4])
    assert got[0]["nack"] and got[0]["code"] == 4, f"set full: {got}"
    assert len(bench.writes) == 4 and key_of_slot(bench.writes[3]["data"]) == same[3]
    bench.b_hold = False
    bench.release_b(bench.held_addresses()[0])
    await bench.drain()
    assert not answers_for(bench, same[3])[0]["nack"]
    assert bench.counters["MBX_NACK_BUSY"] == 1
    board.check_done()


@cocotb.test()
async def retry_races_delivery(dut):
    bench, board = await bring_up(dut, log2=(2, 6, 4))
    keys = Keys()
    for offset in range(-2, 9):
        bench.b_hold = True
        original = keys.packet(2)
        bench.send(original)
        await bench.wait_for(lambda: bench.b_held, 200, f"held write, offset {offset} {bench.answers[-3:]}")
        retry = keys.packet(2, key=original.key, attempt=1)
        release = {}

        def on_tail(kind, item, retry=retry, release=release):
            if kind == "tail" and item is retry:
                release["cycle"] = item.head_cycle + offset

        bench.observers.append(on_tail)
        if offset < 0:
            release["cycle"] = bench.cycle + 4 + offset
        bench.send(retry)
        await bench.wait_for(lambda: release and bench.cycle >= release["cycle"], 200, "race")
        bench.b_hold = False
        bench.release_b(bench.held_addresses()[0])
        await bench.drain()
        bench.observers.remove(on_tail)
        got = answers_for(bench, original.key)
        writes = [w for w in bench.writes if key_of_slot(w["data"]) == original.key]
        assert len(writes) == 1, f"offset {offset}: written {len(writes)} times"
        assert all(not a["nack"] for a in got), f"offset {offset}: {got}"
        assert [a["attempt"] for a in got].count(0) == 1, f"offset {offset}: {got}"
        assert len(got) <= 2
    board.check_done()


@cocotb.test()
async def fault_after_later_response(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    bench.b_hold = True
    msgs = [keys.packet(2) for _ in range(3)]
    for packet in msgs:
        bench.send(packet)
    await bench.wait_for(lambda: len(bench.b_held) == 3, 200, "three writes")
    bench.release_b(BASE[2] + 64)
    await bench.run(10)
    bench.release_b(BASE[2], fault=1)
    await bench.run(10)
    assert not any(not a["nack"] for a in bench.answers), "ACK before the tail passed its slot"
    bench.b_hold = False
    bench.release_b(BASE[2] + 128)
    await bench.drain()
    for packet in msgs:
        got = answers_for(bench, packet.key)
        assert len(got) == 1 and got[0]["nack"] and got[0]["code"] == 2, f"{packet.key}: {got}"
    assert await read_pointers(bench, 2) == (0, 0)
    assert bench.logs and bench.logs[0]["kind"] == 5 and bench.logs[0]["vi"] == 2

    again = keys.packet(2, key=msgs[0].key, attempt=1)
    bench.send(again)
    await bench.drain()
    assert bench.writes[-1]["addr"] == BASE[2]
    assert not answers_for(bench, again.key)[-1]["nack"]
    board.check_done()


@cocotb.test()
async def fault_in_middle(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    bench.b_hold = True
    msgs = [keys.packet(2) for _ in range(3)]
    for packet in msgs:
        bench.send(packet)
    await bench.wait_for(lambda: len(bench.b_held) == 3, 200, "three writes")
    bench.release_b(BASE[2])
    bench.release_b(BASE[2] + 64, fault=1)
    await bench.run(10)
    during = keys.packet(2)
    bench.send(during)
    await bench.wait_for(lambda: answers_for(bench, during.key), 200, "answer in recovery")
    assert answers_for(bench, during.key)[0]["code"] == 4, "no NACK BUSY while recovering"
    assert len(bench.writes) == 3, "slot reserved while recovering"
    bench.b_hold = False
    bench.release_b(BASE[2] + 128)
    await bench.drain()
    assert not answers_for(bench, msgs[0].key)[0]["nack"]
    for packet in msgs[1:]:
        got = answers_for(bench, packet.key)
        assert len(got) == 1 and got[0]["code"] == 2 and got[0]["nack"], got
    assert await read_pointers(bench, 2) == (0, 1)
    after = keys.packet(2)
    bench.send(after)
    await bench.drain()
    assert bench.writes[-1]["addr"] == BASE[2] + 64
    assert bench.counters["MBX_NACK_FAULT"] == 2
    board.check_done()


@cocotb.test()
async def burst_latency(dut):
    bench, board = await bring_up(dut, log2=(6, 6, 6))
    keys = Keys()
    bench.b_latency = (5, 40)
    sent = []
    for n in range(40):
        packet = keys.packet(1 + n % 2, src_node=(5, 9)[n % 2])
        sent.append(packet)
        bench.send(packet)
    await bench.drain()
    by_key = {p.key: p for p in sent}
    worst = 0
    for write in bench.writes:
        packet = by_key[key_of_slot(write["data"])]
        latency = write["aw_valid_cycle"] - packet.tail_cycle
        worst = max(worst, latency)
        assert latency <= RX_BUDGET, f"{packet.key}: tail to AW {latency} cycles"
    nacks = [a for a in bench.answers if a["nack"]]
    assert len(bench.writes) == 40 and not nacks, f"NACKs in burst: {nacks}"
    span = sent[-1].tail_cycle - sent[0].head_cycle
    assert span <= 2 * 40 + 4, f"burst took {span} cycles"
    dut._log.info("burst of 40: worst tail-to-AW latency %d cycles", worst)
    board.check_done()


@cocotb.test()
async def aw_ahead_of_held_w(dut):
    """With W held, as behind a long write at the memory port, each slot's AW still rises in time."""
    bench, board = await bring_up(dut, log2=(6, 6, 6))
    keys = Keys()
    bench.w_ready_p = 0.0
    sent = []
    for n in range(8):
        packet = keys.packet(1 + n % 2, src_node=5)
        sent.append(packet)
        bench.send(packet)
    await bench.wait_for(lambda: len(bench.aw_fifo) == len(sent), 200, "every AW taken while W is held")
    assert not bench.w_fifo, "a W beat was taken while W was held"
    for packet, (_, aw) in zip(sent, bench.aw_fifo):
        latency = aw["valid_cycle"] - packet.tail_cycle
        assert latency <= RX_BUDGET, f"{packet.key}: tail to AW {latency} cycles with W held"
    bench.w_ready_p = 1.0
    await bench.drain()
    assert len(bench.writes) == len(sent)
    for packet, write in zip(sent, bench.writes):
        assert key_of_slot(write["data"]) == packet.key, "slot data out of AW order"
    board.check_done()


@cocotb.test()
async def hold_bound(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    late = keys.packet(1)
    late.arrival = bench.cycle - RX_HOLD - 5
    bench.send(late)
    await bench.drain()
    fresh = keys.packet(1)
    fresh.arrival = bench.cycle - RX_HOLD + 40
    bench.send(fresh)
    await bench.drain()
    assert not answers_for(bench, late.key) and bench.counters["MBX_HOLD_DROP"] == 1
    assert len(bench.writes) == 1 and not answers_for(bench, fresh.key)[0]["nack"]
    board.check_done()


@cocotb.test()
async def quiet_period(dut):
    bench = Bench(dut, SEED, num_sets(dut))
    bench.limit = TEST_CYCLES
    bench.start()
    bench.set_cfg(300, RX_HOLD, 0)
    await bench.reset()
    board = Scoreboard(bench)
    bench.rb_write_context(1, 1, PDID[1], ASID[1], BASE[1], 3)
    board.add_ring(1, BASE[1], 3, ASID[1])
    keys = Keys()
    await bench.run(10)
    assert int(dut.o_quiet.value)
    bench.send(keys.packet(1))
    await bench.run(600)
    assert int(dut.o_quiet.value), "quiet ended before LIFETIME was written"
    bench.set_cfg(300, RX_HOLD, 1)
    await bench.run(100)
    bench.send(keys.packet(1))
    await bench.run(100)
    assert bench.counters["MBX_QUIET_DROP"] == 2 and not bench.answers
    await bench.run(150)
    assert not int(dut.o_quiet.value), "quiet still running after LIFETIME"
    accepted = keys.packet(1)
    bench.send(accepted)
    await bench.drain()
    assert len(bench.writes) == 1 and not answers_for(bench, accepted.key)[0]["nack"]
    board.check_done()


@cocotb.test()
async def teardown_drain(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    bench.b_hold = True
    first = keys.packet(3)
    bench.send(first)
    await bench.wait_for(lambda: bench.b_held, 200, "held write")
    bench.teardown = 3
    await bench.run(3)
    assert int(dut.o_td_busy.value), "teardown not busy with a slot write out"
    late = keys.packet(3)
    bench.send(late)
    await bench.wait_for(lambda: answers_for(bench, late.key), 200, "PROT answer")
    assert answers_for(bench, late.key)[0]["code"] == 1
    bench.b_hold = False
    bench.release_b(BASE[3])
    await bench.drain()
    assert not int(dut.o_td_busy.value)
    got = answers_for(bench, first.key)
    assert [(a["nack"], a["code"]) for a in got] == [(1, 1)], f"accepted before teardown: {got}"
    board.check_done()


async def random_phase(bench, board, keys, count, reset_at=None):
    """Random traffic to three VIs with duplicates, bad CRCs and head updates."""
    rng = bench.rng
    sent = []
    for n in range(count):
        vi = rng.choice((1, 2, 3))
        if sent and rng.random() < 0.2:
            old = rng.choice(sent)
            packet = keys.packet(old.dst_vi, key=old.key, attempt=(old.attempt + 1) & 0xF)
        else:
            packet = keys.packet(vi, src_node=rng.choice((5, 9, 11)), size=rng.randint(1, 64))
        packet.verdict_ok = rng.random() > 0.1
        sent.append(packet)
        bench.send(packet)
    for _ in range(count * 6):
        await bench.step()
        if reset_at is not None and bench.cycle == reset_at:
            return sent
        if rng.random() < 0.05:
            for vi in (1, 2, 3):
                bench.rb_read(vi)
        if rng.random() < 0.02 and bench.rb_results:
            for req, _err, data in bench.rb_results[-3:]:
                if req[1] == 0:
                    bench.rb_write_head(req[3], (data >> 64) & 0xFFFFFFFF)
    await bench.drain(4000)
    return sent


@cocotb.test()
async def random_traffic_and_reset(dut):
    bench, board = await bring_up(dut, log2=(2, 3, 5), seed=SEED + 1)
    keys = Keys()
    bench.ans_ready_p = 0.7
    bench.aw_ready_p = 0.8
    bench.w_ready_p = 0.8
    bench.rx_gap = 0.3
    bench.b_latency = (1, 30)
    for addr in (BASE[3] + 64 * 3, BASE[2] + 64 * 5, BASE[3] + 64 * 9):
        bench.fault_slots[addr] = 1
    await random_phase(bench, board, keys, 150)
    board.check_done()
    assert bench.counters["MBX_NACK_FAULT"] >= 1 and bench.counters["MBX_DUP"] >= 1

    # Reset in mid-traffic, then an access in the first cycle after it
    await random_phase(bench, board, keys, 60, reset_at=bench.cycle + 40)
    await bench.reset()
    first = keys.packet(1)
    bench.send(first)
    await bench.step()
    assert first.head_cycle == bench.cycle, "head not taken in the first cycle after reset"
    await bench.run(10)
    assert bench.counters["MBX_QUIET_DROP"] >= 1
    bench, board = bench, Scoreboard(bench)
    bench.observers[:] = [board.observe]
    bench.writes.clear()
    bench.answers.clear()
    bench.set_cfg(LIFETIME, RX_HOLD, 1)
    for vi, size in zip((1, 2, 3), (2, 3, 5)):
        bench.rb_write_context(vi, 1, PDID[vi], ASID[vi], BASE[vi], size)
        board.add_ring(vi, BASE[vi], size, ASID[vi])
    await bench.wait_for(lambda: not int(dut.o_quiet.value), LIFETIME + 2000, "quiet end")
    await random_phase(bench, board, keys, 80)
    board.check_done()


# DEDUP AGE MARGIN
# Short L and H keep the waits for an entry to age within the cycle budget.
SHORT_L = 400
SHORT_H = 300


async def wait_until(bench, cycle):
    await bench.wait_for(lambda: bench.cycle >= cycle, TEST_CYCLES, f"cycle {cycle}")


def age_now(bench, packet):
    return bench.cycle - packet.arrival


@cocotb.test()
async def way_free_after_margin(dut):
    bench, board = await bring_up(dut, log2=(5, 5, 5), lifetime=SHORT_L, rx_hold=SHORT_H)
    keys = Keys()

    # Set A: one old entry, three younger ones
    set_a = same_set_keys(6, num_sets(dut))
    oldest = keys.packet(1, key=set_a[0])
    bench.send(oldest)
    await bench.drain()
    await bench.run(60)
    younger = [keys.packet(1, key=key) for key in set_a[1:4]]
    for packet in younger:
        bench.send(packet)
    await bench.drain()
    assert len(bench.writes) == 4

    # Every way aged between L and L + H: a new message and a copy of the oldest both get BUSY
    await wait_until(bench, younger[-1].arrival + SHORT_L + 10)
    newcomer = keys.packet(1, key=set_a[4])
    copy = keys.packet(1, key=oldest.key, attempt=1)
    bench.send(newcomer)
    bench.send(copy)
    await bench.drain()
    assert SHORT_L < age_now(bench, younger[-1]) and age_now(bench, oldest) < SHORT_L + SHORT_H
    for packet in (newcomer, copy):
        got = answers_for(bench, packet.key)[-1]
        assert got["nack"] and got["code"] == 4, f"{packet.key}: {got}"
    assert len(bench.writes) == 4, "a way between L and L + H was reused"

    # Once the oldest is over L + H its way, and only its way, is free
    await wait_until(bench, oldest.arrival + SHORT_L + SHORT_H + 10)
    assert age_now(bench, younger[0]) <= SHORT_L + SHORT_H - 20
    retry = keys.packet(1, key=newcomer.key, attempt=1)
    bench.send(retry)
    await bench.drain()
    got = answers_for(bench, retry.key)[-1]
    assert not got["nack"] and got["attempt"] == 1, f"not accepted past L + H: {got}"
    another = keys.packet(1, key=set_a[5])
    bench.send(another)
    await bench.drain()
    got = answers_for(bench, another.key)[-1]
    assert got["nack"] and got["code"] == 4, f"more than one way freed: {got}"
    assert len(bench.writes) == 5

    # Set B: a copy of an entry between L and L + H misses, and that way stays held
    set_b = same_set_keys(4, num_sets(dut), inc=10)
    first = [keys.packet(2, key=key) for key in set_b[:3]]
    for packet in first:
        bench.send(packet)
    await bench.drain()
    await wait_until(bench, first[-1].arrival + SHORT_L + 10)
    board.forget(first[0].key)
    stale_copy = keys.packet(2, key=first[0].key, attempt=1)
    bench.send(stale_copy)
    await bench.drain()
    got = answers_for(bench, stale_copy.key)
    assert [(a["nack"], a["attempt"]) for a in got] == [(0, 0), (0, 1)], f"stale copy: {got}"
    assert key_of_slot(bench.writes[-1]["data"]) == first[0].key, "stale copy not a new message"
    fourth = keys.packet(2, key=set_b[3])
    bench.send(fourth)
    await bench.drain()
    got = answers_for(bench, fourth.key)[-1]
    assert got["nack"] and got["code"] == 4, f"old way of the stale copy reused: {got}"
    assert bench.counters["MBX_DUP"] == 0
    board.check_done()


# PROTOCOL MODEL COUNTEREXAMPLES
@cocotb.test()
async def proto_dedup_no_way_margin(dut):
    bench, board = await bring_up(dut, log2=(5, 5, 5), lifetime=SHORT_L, rx_hold=SHORT_H)
    keys = Keys()
    same = same_set_keys(4, num_sets(dut))
    original = keys.packet(1, key=same[0])
    bench.send(original)
    await bench.drain()
    others = [keys.packet(1, key=key) for key in same[1:3]]
    for packet in others:
        bench.send(packet)
    await bench.drain()

    # A foreign message past the original's L is delivered while a copy stamped at L - 1 waits
    await wait_until(bench, original.arrival + SHORT_L + 10)
    foreign = keys.packet(1, key=same[3], src_node=7)
    bench.send(foreign)
    await bench.drain()
    assert not answers_for(bench, foreign.key)[-1]["nack"]
    copy = keys.packet(1, key=original.key, attempt=1)
    copy.arrival = original.arrival + SHORT_L - 1
    bench.send(copy)
    await bench.drain()
    got = answers_for(bench, original.key)
    assert [(a["nack"], a["attempt"]) for a in got] == [(0, 0), (0, 1)], f"copy: {got}"
    assert sum(key_of_slot(w["data"]) == original.key for w in bench.writes) == 1
    assert bench.counters["MBX_DUP"] == 1
    board.check_done()


@cocotb.test()
async def proto_mbx_no_sweep_margin(dut):
    bench, board = await bring_up(dut, log2=(5, 5, 5), lifetime=SHORT_L, rx_hold=SHORT_H)
    keys = Keys()
    original = keys.packet(3)
    bench.send(original)
    await bench.drain()

    # Stamped at L - 1 and held almost H, so the sweep passes the set meanwhile
    stamp = original.arrival + SHORT_L - 1
    await wait_until(bench, stamp + SHORT_H - 15)
    copy = keys.packet(3, key=original.key, attempt=1)
    copy.arrival = stamp
    bench.send(copy)
    await bench.drain()
    got = answers_for(bench, original.key)
    assert [(a["nack"], a["attempt"]) for a in got] == [(0, 0), (0, 1)], f"copy: {got}"
    assert len(bench.writes) == 1 and bench.counters["MBX_HOLD_DROP"] == 0
    board.check_done()


@cocotb.test()
async def proto_mbx_no_rx_quiet(dut):
    bench, board = await bring_up(dut, lifetime=SHORT_L, rx_hold=SHORT_H)
    keys = Keys()
    original = keys.packet(1)
    bench.send(original)
    await bench.drain()
    assert len(bench.writes) == 1

    # Receiver reset with the ACK lost, then the resend
    await bench.reset()
    bench.set_cfg(SHORT_L, SHORT_H, 1)
    board = Scoreboard(bench)
    bench.observers[:] = [board.observe]
    bench.writes.clear()
    bench.answers.clear()
    bench.rb_write_context(1, 1, PDID[1], ASID[1], BASE[1], 2)
    board.add_ring(1, BASE[1], 2, ASID[1])
    await bench.run(20)
    assert int(dut.o_quiet.value)
    bench.send(keys.packet(1, key=original.key, attempt=1))
    await bench.drain()
    assert not bench.writes and not bench.answers, "resend taken during the quiet period"
    assert bench.counters["MBX_QUIET_DROP"] == 1
    await bench.wait_for(lambda: not int(dut.o_quiet.value), SHORT_L + 2000, "quiet end")
    fresh = keys.packet(1)
    bench.send(fresh)
    await bench.drain()
    assert len(bench.writes) == 1 and not answers_for(bench, fresh.key)[0]["nack"]
    board.check_done()


@cocotb.test()
async def proto_mbx_no_inc_echo(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    before = keys.packet(2, inc=9)
    bench.send(before)
    await bench.drain()

    # The sender restarts with a new incarnation and reuses index and generation
    after = keys.packet(2, key=(before.src_node, 10, before.index, before.gen))
    bench.send(after)
    late = keys.packet(2, key=before.key, attempt=1)
    bench.send(late)
    await bench.drain()
    assert len(bench.writes) == 2, "new incarnation taken as a duplicate"
    got_after = answers_for(bench, after.key)
    assert len(got_after) == 1 and not got_after[0]["nack"] and got_after[0]["inc"] == 10
    got_before = answers_for(bench, before.key)
    assert [a["attempt"] for a in got_before] == [0, 1] and all(a["inc"] == 9 for a in got_before)
    board.check_done()


@cocotb.test()
async def proto_mbx_no_nack_unknown(dut):
    bench, board = await bring_up(dut)
    keys = Keys()
    first = keys.packet(2)
    second = keys.packet(2, key=first.key, attempt=1)

    # The resend lands first and its slot write faults, then the first copy is taken
    bench.fault_slots[BASE[2]] = 1
    bench.send(second)
    await bench.drain()
    bench.send(first)
    await bench.drain()
    got = answers_for(bench, first.key)
    assert [(a["nack"], a["code"], a["attempt"]) for a in got] == [(1, 2, 1), (0, 0, 0)], got
    assert [w["addr"] for w in bench.writes] == [BASE[2], BASE[2]]
    assert await read_pointers(bench, 2) == (0, 1)
    board.check_done()


# CONTEXT WRITES UNDER TRAFFIC
def rb_write_context_bytes(bench, vi, offset, value, count):
    """Write count bytes of the context line at a byte offset, other strobes off."""
    data = value << (8 * offset)
    strobes = ((1 << count) - 1) << offset
    bench.rb_queue.append((1, 7, vi, data, strobes))


@cocotb.test()
async def context_write_under_traffic(dut):
    bench, board = await bring_up(dut, log2=(6, 3, 4))
    keys = Keys()
    vi = 6
    for round_index in range(8):
        pdid = 0x600 + round_index
        base = 0x60000 + round_index * 0x1000
        asid = 0x60 + round_index
        held = round_index % 2 == 1

        # Even rounds move the writes across a stream that mixes in an enabled VI. Odd rounds
        # fill the answer FIFO with PROT so that later packets wait undecided across the writes.
        bench.ans_ready_p = 0.0 if held else 1.0
        packets = [keys.packet(vi, pdid=pdid) for _ in range(8)]
        others = [keys.packet(1) for _ in range(4)]
        stream = packets if held else [p for pair in zip(packets[::2], packets[1::2], others)
                                       for p in pair]
        for packet in stream:
            bench.send(packet)
        await bench.run(30 if held else round_index // 2 + 3)

        # Whole line with a wrong PDID, then PDID bytes, then ENABLE, on consecutive cycles
        bench.rb_write_context(vi, 0, 0xDEAD, asid, base, 4)
        rb_write_context_bytes(bench, vi, 2, pdid, 2)
        rb_write_context_bytes(bench, vi, 0, 1, 1)
        board.rings.pop(vi, None)
        board.add_ring(vi, base, 4, asid)
        await bench.wait_for(lambda: not bench.rb_queue and not bench.rb_inflight, 50, "writes")
        await bench.run(10)
        bench.ans_ready_p = 1.0
        await bench.drain()

        # Packets decided before the enable get PROT, every later one is taken
        outcome = []
        for packet in packets:
            got = answers_for(bench, packet.key)
            assert len(got) == 1, f"round {round_index}: {packet.key} answered {got}"
            outcome.append("PROT" if got[0]["nack"] and got[0]["code"] == 1 else
                           "ACK" if not got[0]["nack"] else f"NACK {got[0]['code']}")
        prot = outcome.count("PROT")
        assert outcome == ["PROT"] * prot + ["ACK"] * (8 - prot), f"round {round_index}: {outcome}"
        assert 0 < prot < 8, f"round {round_index}: {outcome}"
        if held:
            assert prot == 4, f"round {round_index}: waiting packets not forwarded: {outcome}"
        if not held:
            for packet in others:
                got = answers_for(bench, packet.key)
                assert len(got) == 1 and not got[0]["nack"], f"round {round_index}: {got}"

        bench.teardown = vi
        await bench.run(3)
        await bench.wait_for(lambda: not int(dut.o_td_busy.value), 200, "teardown")
    board.check_done()


# RING POINTERS IN RAM
def check_latency(bench, sent):
    """Last flit to AWVALID on every written packet; returns the worst case."""
    by_key = {p.key: p for p in sent}
    worst = 0
    for write in bench.writes:
        packet = by_key.get(key_of_slot(write["data"]))
        if packet is None:
            continue
        latency = write["aw_valid_cycle"] - packet.tail_cycle
        worst = max(worst, latency)
        assert latency <= RX_BUDGET, f"{packet.key}: last flit to AWVALID {latency} cycles"
    return worst


@cocotb.test()
async def same_vi_back_to_back(dut):
    bench, board = await bring_up(dut, log2=(6, 6, 6))
    keys = Keys()
    bench.b_latency = (3, 30)
    sent = [keys.packet(1) for _ in range(40)]
    for packet in sent:
        bench.send(packet)
    await bench.drain()
    assert [w["addr"] for w in bench.writes] == [BASE[1] + 64 * i for i in range(40)]
    assert not any(a["nack"] for a in bench.answers), "NACK in a burst to one VI"
    worst = check_latency(bench, sent)
    span = sent[-1].tail_cycle - sent[0].head_cycle
    assert span <= 2 * 40 + 4, f"burst took {span} cycles"
    assert await read_pointers(bench, 1) == (0, 40)
    dut._log.info("one VI, 40 back to back: worst last flit to AWVALID %d cycles", worst)
    board.check_done()


async def fill_ring(bench, keys, vi, count):
    sent = [keys.packet(vi) for _ in range(count)]
    for packet in sent:
        bench.send(packet)
    await bench.drain()
    return sent


@cocotb.test()
async def head_write_meets_accept(dut):
    """A head write lands across the decision of a message of the same VI.

    A head write requested in cycle q is used by decisions from q + 3 on, and a decision comes
    two cycles after the last flit when the unit is idle.
    """
    bench, board = await bring_up(dut, log2=(2, 3, 4))
    keys = Keys()
    vi = 1
    outcomes = set()
    for delay in range(8):
        # Full ring, then a message whose decision meets a head write that frees one slot
        head, tail = await read_pointers(bench, vi)
        await fill_ring(bench, keys, vi, 4 - (tail - head))
        head, tail = await read_pointers(bench, vi)
        assert tail - head == 4
        packet = keys.packet(vi)
        bench.send(packet)
        await bench.run(delay)
        bench.rb_write_head(vi, head + 1)
        await bench.drain()
        req = [r for r in bench.rb_results if r[0][1] == 1 and r[0][2] == 5][-1]
        assert req[1] == 0, f"delay {delay}: head write refused"
        expect_accept = req[0][0] + 3 <= packet.tail_cycle + 2
        outcomes.add(expect_accept)
        got = answers_for(bench, packet.key)
        assert len(got) == 1, f"delay {delay}: {got}"
        if expect_accept:
            assert not got[0]["nack"], f"delay {delay}: head write not used: {got}"
        else:
            assert got[0]["nack"] and got[0]["code"] == 3, f"delay {delay}: {got}"
        offset = delay

        # Both updates stand: the next message fits exactly when the head write was used
        head2, tail2 = await read_pointers(bench, vi)
        assert head2 == head + 1 and tail2 == tail + int(expect_accept), (head2, tail2)
        probe = keys.packet(vi)
        bench.send(probe)
        await bench.drain()
        got = answers_for(bench, probe.key)
        if expect_accept:
            assert got[0]["nack"] and got[0]["code"] == 3, f"offset {offset}: probe {got}"
        else:
            assert not got[0]["nack"], f"offset {offset}: probe {got}"
    assert outcomes == {True, False}, "the head write did not straddle the decision"
    board.check_done()


@cocotb.test()
async def teardown_meets_accept_and_head(dut):
    """Teardown, a head write and a message decision of one VI in neighbouring cycles."""
    bench, board = await bring_up(dut, log2=(3, 3, 3))
    keys = Keys()
    vi = 2
    for offset in range(-3, 4):
        bench.b_hold = True
        early = keys.packet(vi)
        bench.send(early)
        await bench.wait_for(lambda: bench.b_held, 200, "held write")
        packet = keys.packet(vi)
        marks = {}

        def on_tail(kind, item, packet=packet, marks=marks):
            if kind == "tail" and item is packet:
                marks["cycle"] = item.tail_cycle + 2 + offset

        bench.observers.append(on_tail)
        bench.send(packet)
        await bench.wait_for(lambda: "cycle" in marks and bench.cycle + 1 >= marks["cycle"], 100,
                             "decision cycle")
        bench.rb_write_head(vi, 0)
        bench.teardown = vi
        await bench.run(4)
        bench.b_hold = False
        for address in bench.held_addresses():
            bench.release_b(address)
        await bench.drain()
        bench.observers.remove(on_tail)
        await bench.wait_for(lambda: not int(dut.o_td_busy.value), 200, "teardown done")
        for message in (early, packet):
            got = answers_for(bench, message.key)
            assert len(got) == 1 and got[0]["nack"] and got[0]["code"] == 1, \
                f"offset {offset}: {message.key} {got}"

        # Enabled again, the ring starts over at slot 0
        bench.rb_write_context(vi, 1, PDID[vi], ASID[vi], BASE[vi], 3)
        board.rings.pop(vi)
        board.add_ring(vi, BASE[vi], 3, ASID[vi])
        await bench.run(6)
        assert await read_pointers(bench, vi) == (0, 0)
        after = keys.packet(vi)
        bench.send(after)
        await bench.drain()
        assert bench.writes[-1]["addr"] == BASE[vi] and not answers_for(bench, after.key)[0]["nack"]
        bench.rb_write_head(vi, 1)
        await bench.run(4)
        bench.teardown = vi
        await bench.run(4)
        bench.rb_write_context(vi, 1, PDID[vi], ASID[vi], BASE[vi], 3)
        board.rings.pop(vi)
        board.add_ring(vi, BASE[vi], 3, ASID[vi])
        await bench.run(6)
    board.check_done()


# SECDED
# Bits are flipped in the behavioural array behind each ECC wrapper, one flip per word and time
# step, because a write through the simulator interface lands at the end of the step. One flip
# is corrected and two are detected.
def ecc_ram(dut, name, way=0):
    if name == "ctx":
        return dut.u_ctx.u_ram
    if name == "way":
        return dut.u_dedup.g_way[way].u_ram
    return getattr(dut.u_ptr, f"u_{name}_ram")


def flip(dut, name, index, bits, way=0):
    word = ecc_ram(dut, name, way).u_ram.g_behav.mem_r[index]
    value = int(word.value)
    for bit in bits:
        value ^= 1 << bit
    word.value = value


PACKET_RAMS = ("ctx", "head_look", "rtail")
REGISTER_RAMS = ("head_rb", "ptail")


def ram_code(name):
    return ECC_RAM_MBX_CTX if name == "ctx" else ECC_RAM_MBX_PTR


@cocotb.test()
async def ecc_single_bit(dut):
    """One flipped bit in every protected RAM is corrected, counted once and changes nothing."""
    bench, board = await bring_up(dut, log2=(4, 4, 4))
    keys = Keys()
    vi = 3
    for name in PACKET_RAMS + REGISTER_RAMS:
        await bench.run(4)  # reports of the previous step are registered
        before = bench.ecc_corrected
        if name in PACKET_RAMS:
            flip(dut, name, vi, [5])
            packet = keys.packet(vi)
            bench.send(packet)
            await bench.drain()
            got = answers_for(bench, packet.key)
            assert len(got) == 1 and not got[0]["nack"], f"{name}: {got}"
            if name != "rtail":
                flip(dut, name, vi, [5])  # the accept rewrote only the reserved tail
        else:
            expected = await read_pointers(bench, vi)
            await bench.run(4)
            assert bench.ecc_corrected - before == 0, f"{name}: clean read counted"
            flip(dut, name, vi, [5])
            assert await read_pointers(bench, vi) == expected, f"{name}: pointers changed"
            flip(dut, name, vi, [5])
            await bench.run(4)
        assert bench.ecc_corrected - before == 1, f"{name}: {bench.ecc_corrected - before} counted"
    assert bench.ecc_uncorrected == 0

    # A dedup way of a set that a new message maps to
    for way in range(4):
        packet = keys.packet(vi)
        target = set_of(packet.key, num_sets(dut))
        await bench.run(4)
        before = bench.ecc_corrected
        flip(dut, "way", target, [6], way=way)
        bench.send(packet)
        await bench.drain()
        assert not answers_for(bench, packet.key)[0]["nack"], f"way {way}"
        assert bench.ecc_corrected - before == 1, f"way {way}: {bench.ecc_corrected - before}"
        copy = keys.packet(vi, key=packet.key, attempt=1)
        bench.send(copy)
        await bench.drain()
        got = answers_for(bench, packet.key)
        assert [a["attempt"] for a in got] == [0, 1] and not any(a["nack"] for a in got), got
        if way:
            flip(dut, "way", target, [6], way=way)  # the delivery took way 0
    assert bench.ecc_uncorrected == 0 and not bench.ecc_logged
    board.check_done()


@cocotb.test()
async def ecc_double_bit_packet_path(dut):
    """An uncorrectable context or pointer word: NACK PROT, VI disabled, pending messages PROT."""
    bench, board = await bring_up(dut, log2=(4, 4, 4))
    keys = Keys()
    for vi, name in zip((1, 2, 3), PACKET_RAMS):
        # One message accepted and held, so the disable meets a pending slot write
        bench.b_hold = True
        pending = keys.packet(vi)
        bench.send(pending)
        await bench.wait_for(lambda: bench.b_held, 200, "held write")
        flip(dut, name, vi, [0, 1])
        logged = len(bench.ecc_logged)
        board.rings[vi][0].teardown()
        hit = keys.packet(vi)
        bench.send(hit)
        await bench.wait_for(lambda: answers_for(bench, hit.key), 200, "answer")
        got = answers_for(bench, hit.key)
        assert got[0]["nack"] and got[0]["code"] == 1, f"{name}: {got}"
        assert bench.ecc_logged[logged:] and \
            [entry[1:] for entry in bench.ecc_logged[logged:]] == [(ram_code(name), vi, 1)], \
            f"{name}: {bench.ecc_logged[logged:]}"
        later = keys.packet(vi)
        bench.send(later)
        bench.b_hold = False
        for address in bench.held_addresses():
            bench.release_b(address)
        await bench.drain()
        assert answers_for(bench, later.key)[0]["code"] == 1, "VI still enabled"
        got = answers_for(bench, pending.key)
        assert [(a["nack"], a["code"]) for a in got] == [(1, 1)], f"{name}: pending {got}"
        assert len(bench.ecc_logged) == logged + 1, f"{name}: reported again"
        assert sum(key_of_slot(w["data"]) in (hit.key, later.key) for w in bench.writes) == 0
    assert bench.ecc_uncorrected == 3
    board.check_done()


@cocotb.test()
async def ecc_double_bit_register_path(dut):
    """An uncorrectable pointer word read by a register access: SLVERR and the VI disabled."""
    bench, board = await bring_up(dut, log2=(4, 4, 4))
    keys = Keys()
    for vi, name in zip((1, 2), REGISTER_RAMS):
        await fill_ring(bench, keys, vi, 2)
        flip(dut, name, vi, [0, 1])
        logged = len(bench.ecc_logged)
        bench.rb_read(vi)
        count = len(bench.rb_results)
        await bench.wait_for(lambda: len(bench.rb_results) > count, 20, "register read")
        _req, err, data = bench.rb_results[-1]
        assert err == 1 and data == 0, f"{name}: err {err} data {data:#x}"
        await bench.run(4)
        assert [entry[1:] for entry in bench.ecc_logged[logged:]] == [(ECC_RAM_MBX_PTR, vi, 1)]
        packet = keys.packet(vi)
        bench.send(packet)
        await bench.drain()
        assert answers_for(bench, packet.key)[0]["code"] == 1, f"{name}: VI still enabled"
    assert bench.ecc_uncorrected == 2
    board.check_done()


@cocotb.test()
async def ecc_double_bit_dedup_way(dut):
    """An uncorrectable way poisons its set for L + H: BUSY for all, no duplicate, then reuse."""
    bench, board = await bring_up(dut, log2=(5, 5, 5), lifetime=SHORT_L, rx_hold=SHORT_H)
    keys = Keys()
    sets = num_sets(dut)
    for way in range(4):
        same = same_set_keys(3, sets, inc=20 + way)
        target = set_of(same[0], sets)

        # Deliver one message per way up to the target way, then break that way
        first = [keys.packet(1, key=key) for key in same[:1]]
        for packet in first:
            bench.send(packet)
        await bench.drain()
        logged = len(bench.ecc_logged)
        flip(dut, "way", target, [0, 1], way=way)
        poisoned_at = bench.cycle
        copy = keys.packet(1, key=first[0].key, attempt=1)
        fresh = keys.packet(1, key=same[1])
        bench.send(copy)
        bench.send(fresh)
        await bench.drain()
        for packet in (copy, fresh):
            got = answers_for(bench, packet.key)[-1]
            assert got["nack"] and got["code"] == 4, f"way {way}: {packet.key} {got}"
        reports = bench.ecc_logged[logged:]
        assert reports and all(r[1:] == (ECC_RAM_MBX_WAY0 + way, target, 0) for r in reports), \
            f"way {way}: {reports}"
        assert sum(key_of_slot(w["data"]) == first[0].key for w in bench.writes) == 1

        # Still poisoned just before L + H, taken after it with the bad way cleared
        await wait_until(bench, poisoned_at + SHORT_L + SHORT_H - 60)
        again = keys.packet(1, key=same[1], attempt=1)
        bench.send(again)
        await bench.drain()
        assert answers_for(bench, again.key)[-1]["code"] == 4, f"way {way}: poison lifted early"
        await wait_until(bench, bench.cycle + 200)
        board.forget(first[0].key)
        last = keys.packet(1, key=same[1], attempt=2)
        bench.send(last)
        await bench.drain()
        got = answers_for(bench, last.key)[-1]
        assert not got["nack"], f"way {way}: set not reused after L + H: {got}"
    board.check_done()
