"""kh_tx deadlines: messages and served jobs whose done from kh_rel never comes."""

import cocotb

import tx_models as m
from tx_bench import Bench
from tx_cases import PDID, Ring

NUM_MSG, NUM_SERVED = 32, 16
NUM_ENT = NUM_MSG + NUM_SERVED
TICK = 256
DEADLINE = 2000
ECC_RAM_TX_DEAD = 0x23
# After the deadline: two rounded stamps, one sweep pass, the verdict stages and the way out
# through the scheduler, the plan stages and a CQ or descriptor handshake at random readiness
LATE = 2 * TICK + NUM_ENT + 4 + 200


async def setup(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    bench.cfg(op_deadline=DEADLINE)
    bench.auto_done = False
    bench.arms = {}  # (slot, gen) -> cycle kh_rel took the final count

    def arms():
        for fin in bench.finals:
            bench.arms.setdefault((fin["slot"], fin["gen"]), bench.cycle)

    bench.hooks.append(arms)
    return bench


def done(bench, fin, status=m.ST_OK, cycle=None):
    word = m.MSG_DONE.pack(slot=fin["slot"], gen=fin["gen"], status=status)
    bench.done_queue.append((bench.cycle if cycle is None else cycle, word))


def job(index, read_tag, length=3000):
    return dict(src_va=0x70_0000 + index * 0x2_0000, dst_va=0xA0_0000 + index * 0x2_0000 + 0x40, len=length,
                peer_node=44, peer_vi=6, vi=5, pdid=PDID[5], peer_inc=0x99, read_tag=read_tag, path=1)


def read_errs(bench, read_tag):
    return [p for p in bench.packets if p.desc["opcode"] == m.OP_READ_ERR and p.desc["read_tag"] == read_tag]


@cocotb.test()
async def message_deadline(dut):
    """A message with no done completes with ECC after OP_DEADLINE from its final count, a message
    whose done comes keeps its status, and a done after the deadline is dropped."""
    bench = await setup(dut, seed=51)
    ring = Ring(bench, 0)
    ring.post(1, 3000, 0x20_0000, 0x80_0000)
    ring.post(1, 5000, 0x24_0000, 0x84_0100)
    await bench.wait(lambda: len(bench.finals) == 2, 20000, "final counts")
    first, second = sorted(bench.finals, key=lambda fin: bench.arms[(fin["slot"], fin["gen"])])
    done(bench, second, cycle=bench.cycle + DEADLINE // 2)
    await bench.wait(lambda: len(bench.recs) == 2, DEADLINE + LATE + 100, "CQ records")
    recs = {r["desc_index"]: r for r in bench.recs}
    assert [recs[d["index"]]["cookie"] for d in ring.posted] == [d["cookie"] for d in ring.posted]
    ended = next(r for r in bench.recs if r["status"] == m.ST_ECC)
    kept = next(r for r in bench.recs if r["status"] == m.ST_OK)
    arm = bench.arms[(first["slot"], first["gen"])]
    assert DEADLINE < ended["cycle"] - arm <= DEADLINE + LATE, f"ECC record {ended['cycle'] - arm} cycles after the arm"
    assert kept["cycle"] < arm + DEADLINE + LATE

    # The late done of the ended message meets a free entry, then a new message in its slot
    done(bench, first, status=m.ST_PROT)
    await bench.wait(lambda: not bench.done_queue, 200, "late done taken")
    ring.post(1, 64, 0x28_0000, 0x88_0000)
    await bench.wait(lambda: len(bench.finals) == 3, 20000, "final count")
    third = bench.finals[2]
    done(bench, first, status=m.ST_PROT)
    await bench.wait(lambda: not bench.done_queue, 200, "stale done taken")
    done(bench, third)
    await bench.wait(lambda: len(bench.recs) == 3, 2000, "record of the new message")
    assert bench.recs[2]["status"] == m.ST_OK and bench.recs[2]["desc_index"] == 2
    await bench.wait(lambda: bench.cycle > arm + 2 * DEADLINE + LATE, 3 * DEADLINE, "quiet")
    assert len(bench.recs) == 3, "a message completed twice"
    assert not bench.ecc


@cocotb.test()
async def job_deadline(dut):
    """A served job with no done sends one READ_ERR ECC to its initiator after OP_DEADLINE and frees
    its slot. A later done for it is dropped."""
    bench = await setup(dut, seed=52)
    Ring(bench, 5)
    await bench.wait(lambda: bench.cycle > 20)
    jobs = [job(0, 0x301), job(1, 0x302)]
    for item in jobs:
        bench.job_queue.append(m.JOB.pack(**item))
    await bench.wait(lambda: len(bench.finals) == 2, 20000, "final counts")
    by_tag = {}
    for fin in bench.finals:
        pkt = next(p for p in bench.packets if p.desc["opcode"] == m.OP_READ_RESP and p.owner["slot"] == fin["slot"])
        by_tag[pkt.desc["read_tag"]] = fin
    done(bench, by_tag[0x302], cycle=bench.cycle + 100)
    await bench.wait(lambda: read_errs(bench, 0x301), DEADLINE + LATE + 100, "READ_ERR")
    err = read_errs(bench, 0x301)[0]
    arm = bench.arms[(by_tag[0x301]["slot"], by_tag[0x301]["gen"])]
    assert DEADLINE < err.cycle - arm <= DEADLINE + LATE, f"READ_ERR {err.cycle - arm} cycles after the arm"
    desc = err.desc
    assert desc["err_code"] == m.ST_ECC and desc["dst_node"] == 44 and desc["dst_vi"] == 6, desc
    assert desc["peer_inc"] == 0x99 and desc["src_vi"] == 5 and desc["pdid"] == PDID[5], desc

    # The late done is dropped, and the freed slot takes a new job
    done(bench, by_tag[0x301], status=m.ST_PROT)
    bench.job_queue.append(m.JOB.pack(**job(2, 0x303, length=64)))
    await bench.wait(lambda: len(bench.finals) == 3, 20000, "final count of the new job")
    done(bench, bench.finals[2])
    await bench.wait(lambda: bench.cycle > arm + 2 * DEADLINE + LATE, 3 * DEADLINE, "quiet")
    assert len(read_errs(bench, 0x301)) == 1 and not read_errs(bench, 0x302) and not read_errs(bench, 0x303)
    assert not bench.recs and not bench.ecc


@cocotb.test()
async def deadline_meets_done(dut):
    """A done from kh_rel in the cycle the deadline request is raised wins. The message keeps the
    done's status and the request is dropped, and the same holds for a served job."""
    bench = await setup(dut, seed=53)
    ring = Ring(bench, 1)
    Ring(bench, 5)
    ring.post(1, 2000, 0x30_0000, 0x90_0000)
    bench.job_queue.append(m.JOB.pack(**job(3, 0x304)))
    await bench.wait(lambda: len(bench.finals) == 2, 20000, "final counts")
    dead = dut.u_msg.u_dead
    met = []

    def meet():
        # A verdict that fires now raises the request in the next cycle, with the done beside it
        if int(dead.check_fire.value) and not int(dead.req_valid_r.value):
            slot = int(dead.check_ent_r.value)
            fin = next(f for f in bench.finals if f["slot"] == slot)
            bench.done_queue.appendleft((bench.cycle + 1, m.MSG_DONE.pack(slot=slot, gen=fin["gen"], status=m.ST_OK)))
            met.append((bench.cycle + 1, slot))

    def same_cycle():
        if met and met[-1][0] == bench.cycle:
            assert int(dead.req_valid_r.value) and int(dut.i_msg_done_valid.value), "request and done apart"

    bench.hooks += [meet, same_cycle]
    await bench.wait(lambda: len(met) == 2 and bench.cycle > met[-1][0] + 50, DEADLINE + LATE + 200, "both met")
    await bench.wait(lambda: bench.cycle > met[-1][0] + 4 * NUM_ENT, 1000, "quiet")
    assert len(bench.recs) == 1 and bench.recs[0]["status"] == m.ST_OK, bench.recs
    assert not [p for p in bench.packets if p.desc["opcode"] == m.OP_READ_ERR], "the job sent a READ_ERR"
    assert int(dut.u_msg.alloc.value) == 0, "an entry is still held"


@cocotb.test()
async def deadline_word_ecc(dut):
    """A deadline word with two bad bits is reported with RAM 0x23 and the entry and written again,
    so the message ends later than its first deadline. One bad bit is corrected at each visit."""
    bench = await setup(dut, seed=54)
    ring = Ring(bench, 2)
    ring.post(1, 1000, 0x40_0000, 0xA0_0000)
    ring.post(1, 1000, 0x44_0000, 0xA4_0000)
    await bench.wait(lambda: len(bench.finals) == 2, 20000, "final counts")
    await bench.wait(lambda: bench.cycle > max(bench.arms.values()) + 4, 100, "arms")
    words = dut.u_msg.u_dead.u_stamp.u_ram.g_behav.mem_r
    single, double = bench.finals
    m.flip(words, single["slot"], [11])
    m.flip(words, double["slot"], [4, 19])
    flipped = bench.cycle
    await bench.wait(lambda: any(e["uncorrected"] for _, e in bench.ecc), NUM_ENT + 8, "report")
    found = next(cycle for cycle, e in bench.ecc if e["uncorrected"])
    bad = [e for _, e in bench.ecc if e["uncorrected"]]
    assert [(e["ram"], e["index"], e["uncorrected"]) for e in bad] == [(ECC_RAM_TX_DEAD, double["slot"], 1)], bad
    await bench.wait(lambda: len(bench.recs) == 2, DEADLINE + 2 * LATE, "CQ records")
    ends = {r["desc_index"]: r["cycle"] for r in bench.recs}
    assert all(r["status"] == m.ST_ECC for r in bench.recs)
    assert ends[1] - found > DEADLINE - 4, f"restarted deadline ended {ends[1] - found} cycles after the repair"
    visits = (ends[0] - flipped) // NUM_ENT
    corrected = sum(e["corrected"] for _, e in bench.ecc)
    assert visits - 2 <= corrected <= visits + 1, f"{corrected} corrected in {visits} passes"
