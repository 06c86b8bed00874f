"""kh_cq unit tests: record order and placement, phase, tail publication, reservations, retries, teardown, reset."""

import cocotb
from cocotb import plusargs

from cq_bench import Bench
from cq_model import FAULT_NONE, FAULT_OTHER, FAULT_PAGE, FAULT_PERM, M32

SEED = 5


def num_vi():
    return int(plusargs.get("num_vi", 32))


class Consumer:
    """Software that polls CQ_TAIL, checks the new slots and hands them back through CQ_HEAD."""

    def __init__(self, bench, vis, period=(10, 40), bad_writes=0.2):
        self.bench = bench
        self.vis = list(vis)
        self.period = period
        self.bad_writes = bad_writes
        self.next_poll = {vi: 0 for vi in self.vis}
        self.waiting = set()
        self.seen = 0
        self.resets = bench.resets
        self.heads_moved = 0
        self.bad_sent = 0
        bench.observers.append(self.observe)

    def observe(self, now):
        bench, model, rng = self.bench, self.bench.model, self.bench.rng
        if bench.resets != self.resets:
            self.resets = bench.resets
            self.waiting.clear()
        for when, vi, tail in bench.tail_reads[self.seen:]:
            self.seen += 1
            if vi not in self.waiting:
                continue
            self.waiting.discard(vi)
            ring = model.rings[vi]
            if not ring.enabled_at(now):
                continue
            if tail != ring.head:
                bench.check_slots(vi, ring.head, tail)
                target = ring.head + rng.randint(1, (tail - ring.head) & M32)
                bench.write_head(vi, target & M32)
                self.heads_moved += 1
            if rng.random() < self.bad_writes:
                bad = rng.choice([ring.head - 1 - rng.randrange(4), ring.head + ring.size + 1 + rng.randrange(8)])
                bench.write_head(vi, bad & M32)
                self.bad_sent += 1
            self.next_poll[vi] = now + rng.randint(*self.period)
        for vi in self.vis:
            if vi not in self.waiting and now >= self.next_poll[vi] and model.rings[vi].enabled_at(now):
                bench.read_cq(vi)
                self.waiting.add(vi)


def tx_sources(bench, vis, rsv_p=0.5, rec_p=0.6, stray_rsv=0.02):
    """kh_tx as the CQ sees it: reserve for enabled VIs, post records only into reserved slots."""
    model, rng = bench.model, bench.rng
    state = {"on": True}

    def rsv(now):
        if not state["on"] or rng.random() >= rsv_p:
            return None
        if rng.random() < stray_rsv:
            return rng.randrange(bench.num_vi)
        live = [vi for vi in vis if model.rings[vi].enabled_at(now)]
        return rng.choice(live) if live else None

    def rec(now):
        if not state["on"] or rng.random() >= rec_p:
            return None
        ready = [vi for vi in vis if model.rings[vi].enabled_at(now) and model.may_post(vi)]
        return bench.new_record(rng.choice(ready)) if ready else None

    bench.rsv_source, bench.rec_source = rsv, rec
    return state


def random_faults(bench, page=0.1, perm=0.02, other=0.01):
    rng = bench.rng

    def policy(record, attempt):
        roll = rng.random()
        if roll < page:
            return FAULT_PAGE
        if roll < page + perm:
            return FAULT_PERM
        if roll < page + perm + other:
            return FAULT_OTHER
        return FAULT_NONE

    bench.fault_policy = policy


async def setup(dut, seed=SEED, **kwargs):
    bench = Bench(dut, seed, num_vi(), **kwargs)
    bench.start()
    bench.limit = 200000
    await bench.reset()
    return bench


async def enable(bench, vi, log2, split=False):
    base = 0x1000_0000 + vi * 0x10_0000 + bench.rng.randrange(64) * 32
    bench.context(vi, asid=0x100 + vi, base=base, log2=log2, split=split)
    await bench.run(4)


async def drain(bench, vis, cycles=20000):
    """Stop the sources, wait for every record to finish, and check the final tails and totals."""
    model = bench.model
    bench.rsv_source = None
    bench.rec_source = None
    await bench.wait_for(lambda: bench.rec_current is None, 200, "the last record to be taken")
    await bench.wait_for(lambda: all(not model.outstanding(vi) for vi in range(bench.num_vi)) and not bench.b_pending,
                         cycles, "every record to finish")
    await bench.run(8)
    for vi in vis:
        if not model.rings[vi].enabled_at(bench.cycle):
            continue
        bench.read_cq(vi)
        await bench.run(3)
        tail = [t for _, v, t in bench.tail_reads if v == vi][-1]
        assert tail == len(model.rings[vi].records), f"VI {vi} CQ_TAIL {tail}, {len(model.rings[vi].records)} records"
        bench.check_slots(vi, model.rings[vi].head, tail)
    await bench.run(4)
    assert bench.ctr_done == model.done_ok, f"RDMA_DONE {bench.ctr_done}, {model.done_ok} records written"
    assert bench.logs + bench.logs_lost == len(model.failed), (
        f"{bench.logs} logged and {bench.logs_lost} lost, {len(model.failed)} failed")
    assert not bench.expected_logs


@cocotb.test()
async def traffic(dut):
    """Random reservations, records and head writes on small rings, with stalls, out-of-order B and faults."""
    bench = await setup(dut, retry_limit=3, backoff_base=40)
    bench.aw_ready_p, bench.w_ready_p, bench.log_ready_p = 0.7, 0.7, 0.6
    random_faults(bench)
    vis = [0, 1, 5, 9, bench.num_vi - 1]
    for vi, log2 in zip(vis, [0, 1, 2, 3, 4]):
        await enable(bench, vi, log2, split=(vi == 5))
    Consumer(bench, vis)
    tx_sources(bench, vis)
    # A region that kh_cq does not own answers zero
    bench.read_other(1)
    await bench.run(3000)
    await drain(bench, vis)
    wraps = [vi for vi in vis if len(bench.model.rings[vi].records) > 2 * bench.model.rings[vi].size]
    assert len(wraps) == len(vis), f"only VIs {wraps} wrapped their rings twice"
    assert bench.model.failed and bench.rb_errors.count(1) > 0
    dut._log.info("traffic: %d records, %d failed, %d head writes refused", bench.rec_accepted,
                  len(bench.model.failed), bench.rb_errors.count(1))


@cocotb.test()
async def reserve_to_full(dut):
    """Reservations stop exactly at the ring size and resume as CQ_HEAD frees slots."""
    bench = await setup(dut)
    vi = 3
    await enable(bench, vi, 3)
    model, ring = bench.model, bench.model.rings[3]
    bench.rsv_source = lambda now: vi
    await bench.wait_for(lambda: ring.reserved == ring.size, 50, "the ring to fill with reservations")
    # Held request with ready low
    await bench.run(20)
    assert ring.reserved == ring.size
    bench.rec_source = lambda now: bench.new_record(vi) if model.may_post(vi) else None
    await bench.wait_for(lambda: len(ring.records) == ring.size, 100, "eight records")
    await bench.wait_for(lambda: not model.outstanding(vi), 200, "eight writes")
    await bench.run(4)
    bench.read_cq(vi)
    await bench.run(3)
    assert ring.tail_seen == ring.size
    # Partial strobes: byte 0 only moves the head to 5, freeing five slots three cycles on
    bench.write_head(vi, 0x05, strobe=0x1)
    await bench.run(3)
    assert ring.head == 5
    await bench.wait_for(lambda: ring.reserved == ring.size + 5, 20, "five more reservations")
    await bench.run(10)
    assert ring.reserved == ring.size + 5
    # Beyond the tail and behind the head are refused
    bench.write_head(vi, 9)
    bench.write_head(vi, 4)
    bench.write_head(vi, 8)
    await bench.run(6)
    assert bench.rb_errors[-3:] == [1, 1, 0]
    await bench.wait_for(lambda: ring.reserved == 2 * ring.size, 20, "three more reservations")
    bench.rsv_source = None
    await drain(bench, [vi])


@cocotb.test()
async def retries_and_failures(dut):
    """Page faults retry after the backoff up to RETRY_LIMIT, other faults fail at once, and the tail moves on."""
    bench = await setup(dut, retry_limit=4, backoff_base=100)
    vis = [1, 2, 4]
    for vi in vis:
        await enable(bench, vi, 4)

    def policy(record, attempt):
        if record.vi == 1:
            return FAULT_PAGE  # every attempt
        if record.vi == 2 and record.index % 3 == 0:
            return FAULT_PERM if attempt == 1 else FAULT_NONE
        if record.vi == 4 and record.index % 2 == 0:
            return FAULT_PAGE if attempt < 3 else FAULT_NONE
        return FAULT_NONE

    bench.fault_policy = policy
    bench.log_ready_p = 0.3
    Consumer(bench, vis, period=(50, 120), bad_writes=0.0)
    state = tx_sources(bench, vis, rsv_p=0.3, rec_p=0.3)
    await bench.run(1500)
    state["on"] = False
    await drain(bench, vis)
    model = bench.model
    for record in model.rings[1].records:
        assert record.final == "failed" and record.attempts == 4 and record.fault == FAULT_PAGE
    for record in model.rings[2].records:
        assert record.attempts == 1
        assert record.final == ("failed" if record.index % 3 == 0 else "ok")
    for record in model.rings[4].records:
        assert record.final == "ok" and record.attempts == (3 if record.index % 2 == 0 else 1)


@cocotb.test()
async def teardown_drain(dut):
    """Teardown under traffic: accepted records are written, later ones dropped, busy until the writes drain."""
    bench = await setup(dut, retry_limit=3, backoff_base=30)
    bench.aw_ready_p, bench.w_ready_p = 0.5, 0.8
    bench.b_latency = (20, 60)
    random_faults(bench, page=0.2, perm=0.0, other=0.0)
    vis = [0, 2, 6, 7]
    for vi in vis:
        await enable(bench, vi, 3)
    Consumer(bench, vis)
    tx_sources(bench, vis, rsv_p=0.6, rec_p=0.8)
    await bench.run(400)
    victim = 6
    model = bench.model
    await bench.wait_for(lambda: len(model.outstanding(victim)) >= 3, 500, "records of the victim in flight")
    # A record of the victim offered in the teardown cycle itself is dropped
    source = bench.rec_source
    bench.rec_source = None
    await bench.wait_for(lambda: bench.rec_current is None, 100, "the record port to be free")
    kept = len(model.rings[victim].records)
    dropped = bench.rec_dropped
    bench.rec_current = bench.new_record(victim)
    bench.teardown(victim)
    await bench.step()
    assert bench.rec_current is None and bench.rec_dropped == dropped + 1
    assert len(model.rings[victim].records) == kept
    bench.rec_source = source
    await bench.run(2)
    # kh_tx may still post records and reservations for the torn-down VI
    for _ in range(20):
        if bench.rec_current is None:
            bench.rec_current = bench.new_record(victim)
        await bench.step()
    assert len(model.rings[victim].records) == kept and bench.rec_dropped > 0
    busy_cycles = 0
    for _ in range(3000):
        await bench.step()
        busy = int(dut.o_td_busy.value)
        busy_cycles += busy
        if not busy:
            break
    assert not int(dut.o_td_busy.value), "o_td_busy stuck"
    assert not model.outstanding(victim)
    assert busy_cycles > 0
    assert all(r.final for r in model.rings[victim].records)
    await drain(bench, [vi for vi in vis if vi != victim])


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with writes and responses in flight, transfers in the first cycle after it, then clean traffic."""
    bench = await setup(dut, retry_limit=2, backoff_base=20)
    bench.aw_ready_p, bench.w_ready_p = 0.6, 0.6
    random_faults(bench, page=0.1, perm=0.02, other=0.0)
    vis = [0, 3, 4]
    for vi in vis:
        await enable(bench, vi, 2)
    Consumer(bench, vis)
    tx_sources(bench, vis)
    await bench.run(300)
    for _ in range(2):
        await bench.wait_for(lambda: len(bench.b_pending) >= 2 and int(dut.o_aw_valid.value), 300,
                             "traffic in flight")
        await bench.reset(cycles=3)
        # First cycle out of reset: a reservation of a disabled VI, a record and a register read
        bench.rsv_source = lambda now: 0
        bench.rec_source = None
        bench.rec_current = bench.new_record(1)
        bench.read_cq(0)
        reservations, dropped = bench.reservations, bench.rec_dropped
        await bench.step()
        assert bench.reservations == reservations + 1 and bench.rec_dropped == dropped + 1
        await bench.run(4)
        assert bench.tail_reads[-1][2] == 0
        for vi in vis:
            await enable(bench, vi, 2)
        tx_sources(bench, vis)
        await bench.run(300)
    await drain(bench, vis)


@cocotb.test()
async def full_rate(dut):
    """One record per cycle across VIs with a free memory port."""
    bench = await setup(dut)
    bench.b_latency = (2, 12)
    vis = list(range(8))
    for vi in vis:
        await enable(bench, vi, 8)
    order = iter([vi for _ in range(40) for vi in vis])
    bench.rsv_source = lambda now: next(order, None)
    await bench.run(330)
    records = iter([vi for _ in range(30) for vi in vis])
    bench.rec_source = lambda now: (lambda vi: bench.new_record(vi) if vi is not None else None)(next(records, None))
    start = bench.cycle
    await bench.wait_for(lambda: bench.rec_accepted == 240, 400, "240 records")
    elapsed = bench.cycle - start
    assert elapsed <= 245, f"240 records took {elapsed} cycles"
    dut._log.info("full_rate: 240 records accepted in %d cycles", elapsed)
    await drain(bench, vis)


def one_shot(value):
    """A source that offers value once, at the next drive."""
    state = {"left": 1}

    def source(now):
        if state["left"]:
            state["left"] -= 1
            return value
        return None

    return source


async def fill(bench, vi, reservations, records):
    """Reserve back to back, then post records back to back into the reserved slots."""
    model = bench.model
    ring = model.rings[vi]
    target = ring.reserved + reservations
    bench.rsv_source = lambda now: vi if ring.reserved < target else None
    await bench.wait_for(lambda: ring.reserved == target, 4 * reservations + 8, "reservations")
    bench.rsv_source = None
    wanted = len(ring.records) + records
    bench.rec_source = lambda now: bench.new_record(vi) if len(ring.records) + (bench.rec_current is not None) < wanted \
        else None
    await bench.wait_for(lambda: len(ring.records) == wanted, 4 * records + 8, "records")
    bench.rec_source = None
    await bench.wait_for(lambda: not model.outstanding(vi) and not bench.b_pending, 400, "record writes")
    await bench.run(4)
    bench.read_cq(vi)
    await bench.run(4)


@cocotb.test()
async def same_vi_meetings(dut):
    """Back-to-back records of one VI, CQ_HEAD writes and a teardown meeting its reservations and records."""
    bench = await setup(dut)
    model = bench.model
    vi = 3
    ring = model.rings[vi]
    await enable(bench, vi, 3)

    # Reservations stop at exactly eight, records go in on consecutive cycles
    bench.rsv_source = lambda now: vi
    await bench.run(14)
    assert ring.reserved == 8
    bench.rsv_source = None
    records = [bench.new_record(vi) for _ in range(8)]
    bench.rec_source = lambda now: records.pop(0) if records else None
    start = bench.cycle
    await bench.wait_for(lambda: len(ring.records) == 8, 20, "eight records")
    assert bench.cycle - start == 8, f"eight records took {bench.cycle - start} cycles"
    bench.rec_source = None
    await bench.wait_for(lambda: not model.outstanding(vi) and not bench.b_pending, 300, "record writes")
    await bench.run(4)
    bench.read_cq(vi)
    await bench.run(4)
    assert ring.tail_seen == 8

    # A head write meeting a reservation and a record of the VI in one cycle
    bench.write_head(vi, 2)
    await bench.run(4)
    bench.rsv_source = one_shot(vi)
    await bench.step()
    assert ring.reserved == 9
    bench.write_head(vi, 5)
    bench.rsv_source = one_shot(vi)
    bench.rec_current = bench.new_record(vi)
    await bench.step()
    assert ring.reserved == 10 and len(ring.records) == 9 and ring.head == 5
    # Ready for the VI is checked in every cycle while it keeps asking
    bench.rsv_source = lambda now: vi
    await bench.run(10)
    assert ring.reserved == 13
    bench.rsv_source = None
    await bench.run(2)

    # A head write in the cycle a record is taken and a reservation is counted, then drain
    bench.write_head(vi, 7)
    bench.rec_current = bench.new_record(vi)
    await bench.step()
    await bench.wait_for(lambda: not model.outstanding(vi) and not bench.b_pending, 300, "record writes")

    # A teardown meeting a reservation and a record of the VI: the record is dropped
    dropped = bench.rec_dropped
    bench.teardown(vi)
    bench.rsv_source = one_shot(vi)
    bench.rec_current = bench.new_record(vi)
    await bench.step()
    assert bench.rec_dropped == dropped + 1 and len(ring.records) == 10
    bench.rsv_source = lambda now: vi
    await bench.run(6)
    bench.rsv_source = None
    await drain(bench, [vi])


# ECC RAM codes and the path that reads each RAM
ECC_RAMS = {
    "u_ctx_ram": (0x30, "record"),
    "u_head_ram": (0x31, "register"),
    "u_head_rsv_ram": (0x32, "reservation"),
    "u_tail_ram": (0x33, "register"),
    "u_index_ram": (0x34, "record"),
    "u_rsv_ram": (0x35, "reservation"),
}


def flip(dut, ram, vi, bits):
    """Flip code bits of one word in the behavioural array behind the ECC wrapper."""
    def inject():
        word = getattr(dut.u_ctx, ram).u_ram.g_behav.mem_r[vi]
        value = int(word.value)
        for bit in bits:
            value ^= 1 << bit
        word.value = value
    return inject


async def trigger(bench, vi, path, bad=False):
    """Start one event that reads the VI's word on the given path. Returns its cycle and record."""
    record = None
    if path == "record":
        record = bench.new_record(vi)
        bench.rec_current = record
    elif path == "reservation":
        bench.rsv_source = one_shot(vi)
    else:
        bench.rb_queue.append(("read_bad", vi) if bad else ("read", vi))
    await bench.step()
    if path == "record":
        assert bench.rec_current is None
    return bench.cycle, record


@cocotb.test()
async def ecc_single_and_double(dut):
    """Per CQ RAM: a single-bit error is corrected and counted, a double-bit error disables the VI."""
    bench = await setup(dut)
    model = bench.model
    for number, (ram, (code, path)) in enumerate(ECC_RAMS.items()):
        vi = 4 + number
        ring = model.rings[vi]
        await enable(bench, vi, 3)
        await fill(bench, vi, 4, 2)

        # Single-bit error: corrected, counted, nothing else changes
        bench.inject = flip(dut, ram, vi, [5])
        when, _record = await trigger(bench, vi, path)
        # Undone before any write of the word, after its read
        bench.inject = flip(dut, ram, vi, [5])
        await bench.run(3)
        reports = [r for r in bench.ecc_reports if r[0] == when + 2]
        assert reports and reports[0][1] >= 1 and reports[0][2] == 0, (ram, reports)
        await fill(bench, vi, 1, 1)

        # Double-bit error: reported with the RAM and VI, the VI is disabled, the event dropped
        bench.inject = flip(dut, ram, vi, [3, 9])
        when, record = await trigger(bench, vi, path, bad=True)
        if path != "register":
            model.ecc_disable(vi, when, record)
        await bench.run(3)
        reports = [r for r in bench.ecc_reports if r[0] == when + 2]
        assert reports, ram
        _cycle, corrected, uncorrected, got_code, index, disable = reports[0]
        assert (uncorrected, got_code, index, disable) == (1, code, vi, 1), (ram, reports[0])
        assert not any(r[5] for r in bench.ecc_reports if r[0] > when + 2), "VI reported twice"

        # Afterwards the VI takes reservations without effect and drops records
        dropped = bench.rec_dropped
        bench.rsv_source = lambda now: vi
        bench.rec_current = bench.new_record(vi)
        await bench.run(6)
        bench.rsv_source = None
        assert bench.rec_dropped == dropped + 1 and not ring.enable
        await drain(bench, [vi])
    corrected = sum(r[1] for r in bench.ecc_reports)
    uncorrected = sum(r[2] for r in bench.ecc_reports)
    assert uncorrected == len(ECC_RAMS) and corrected >= len(ECC_RAMS)


@cocotb.test()
async def ecc_two_vis_at_once(dut):
    """Double-bit errors of two VIs found in one cycle: one named now, the other reported by the scan."""
    bench = await setup(dut)
    model = bench.model
    first, second = 11, 12
    for vi in (first, second):
        await enable(bench, vi, 3)
        await fill(bench, vi, 3, 1)

    def both():
        flip(dut, "u_index_ram", first, [2, 7])()
        flip(dut, "u_rsv_ram", second, [1, 4])()

    bench.inject = both
    record = bench.new_record(first)
    bench.rec_current = record
    bench.rsv_source = one_shot(second)
    await bench.step()
    when = bench.cycle
    model.ecc_disable(first, when, record)
    model.ecc_disable(second, when)
    await bench.run(2 * bench.num_vi + 8)
    named = [r for r in bench.ecc_reports if r[0] == when + 2]
    assert named and named[0][2:] == (2, 0x34, first, 1), named
    later = [r for r in bench.ecc_reports if r[0] > when + 2 and r[5]]
    assert [(r[2], r[4]) for r in later] == [(0, second)], later
    for vi in (first, second):
        assert not model.rings[vi].enable
    await drain(bench, [first, second])
