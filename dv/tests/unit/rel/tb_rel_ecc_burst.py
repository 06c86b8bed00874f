"""More than seven SECDED reads of kh_rel in one cycle."""

import cocotb

from rel_model import (ECC_RAM_REL_DEPART, ECC_RAM_REL_MSG, ECC_RAM_REL_TRACK, ECC_RAM_REL_VI, NACK_FAULT, OWN_PKT,
                       ST_OK)
from tb_rel_ecc import EccEnv, finish, flip, flip_store, launch_wait

ECC_FIELD_MAX = 7  # the count fields of the ECC report are three bits wide


class BurstEnv(EccEnv):
    """EccEnv that also notes the cycles of the count reads and of the carries."""

    def __init__(self, dut, seed, **kwargs):
        super().__init__(dut, seed, **kwargs)
        self.expire_share = 0.0
        self.fault_share = 0.0
        self.seen = {"free": [], "teardown": [], "launch": []}
        self.carried = []

    def sample_outputs(self):
        super().sample_outputs()
        count = self.dut.u_pipe.u_count
        for name, signal in (("free", count.i_free), ("teardown", count.td_read_r),
                             ("launch", count.launch_r)):
            if int(signal.value):
                self.seen[name].append(self.cycle)
        if int(self.dut.carry_r.value) or int(self.dut.lost_carry_r.value):
            self.carried.append(self.cycle)


def take_tag(env, out):
    env.tag_want["pkt"].append(lambda index, gen: out.append((index, gen)))


async def one_round(env, vis, slot, gen, flips=None, settled=None):
    """One message packet of the first VI is ACKed, a teardown of the second reads its copies,
    and a packet of the third is launched, lined up so that the three count reads and the ACK's
    stage reads fall in one cycle when the latencies of the first round hold. flips(index), when
    given, flips bits before the ACK. Returns the cycles of the count reads that followed the ACK
    and the cycle in which the ACK's reads were due."""
    dut = env.dut
    acked_vi, torn_vi, launch_vi = vis
    (index, tag_gen), = await launch_wait(env, acked_vi, slot, 1)

    # The final writes the record, and the resend after a NACK writes the dynamic word, so
    # both are read by the ACK that follows
    env.push(env.final_q, 2, {"slot": slot, "gen": gen, "count": 1})
    env.answer(4, index, tag_gen, 0, nack=1, code=NACK_FAULT)
    await env.run_until(lambda: (index, tag_gen, 1) in env.departed, 4000)
    await env.run(8)
    tags = []
    take_tag(env, tags)
    await env.run_until(lambda: tags, 100)
    await env.run(4)
    if flips:
        flips(index)

    ack_at = env.cycle + 40 + env.lead["free"]
    free_at = ack_at + env.lead["free"]
    teardown_at = free_at - env.lead["teardown"]
    launch_at = free_at - env.lead["launch"]
    for seen in env.seen.values():
        seen.clear()

    env.answer(ack_at - env.cycle, index, tag_gen, 1)
    new_index, new_gen = tags[0]
    env.launch(new_index, new_gen, OWN_PKT, launch_vi, 3, delay=launch_at - env.cycle)
    while env.cycle <= free_at + 4:
        if env.cycle == teardown_at:
            env.teardown_vi = torn_vi
        await env.step()
    env.answer(8, new_index, new_gen, 0)
    settled = settled or (lambda: (slot, gen, ST_OK) in env.msg_done)
    await env.run_until(lambda: not env.td_busy and settled(), 2000)
    await env.run(20)
    return {name: list(cycles) for name, cycles in env.seen.items()}, free_at


async def calibrate(env, vis):
    """Every VI launches and frees once, so its count words have been written. Then a round
    with zero leads measures when each count read follows its stimulus."""
    for vi in vis:
        entries = await launch_wait(env, vi, 20 + vi % 8, 1)
        env.answer(4, *entries[0], 0)
        env.push(env.final_q, 4, {"slot": 20 + vi % 8, "gen": 1, "count": 1})
        await env.run(60)
    env.lead = {"free": 0, "teardown": 0, "launch": 0}
    seen, ack_at = await one_round(env, vis, 2, 1)
    assert all(seen.values()), f"count reads not seen: {seen}"
    env.lead = {name: cycles[0] - ack_at for name, cycles in seen.items()}
    assert env.totals() == (0, 0), f"ECC reports {env.reports}"
    env.reports.clear()


@cocotb.test()
async def ecc_burst_corrected(dut):
    """Single-bit errors in eight words read in one cycle: the tracking, dynamic and departure
    words and the message record read by an ACK, the freed count it updates, both teardown
    copies and the launched count of a new launch. The report carries the count over the
    following cycles, and the totals equal the number of flipped words."""
    env = BurstEnv(dut, seed=91)
    await env.start()
    vis = acked_vi, torn_vi, launch_vi = 4, 9, 13
    await calibrate(env, vis)
    slot = 3

    def flips(index):
        flip_store(dut, "u_static_ram", index, [5])
        flip_store(dut, "u_dyn_ram", index, [9])
        flip_store(dut, "u_depart_ram", index, [2])
        flip_store(dut, "u_msg_ram", slot, [3])
        flip(dut, "u_freed", acked_vi, [4])
        flip(dut, "u_launched_td", torn_vi, [1])
        flip(dut, "u_freed_td", torn_vi, [6])
        flip(dut, "u_launched", launch_vi, [0])

    env.carried.clear()
    seen, due = await one_round(env, vis, slot, 1, flips)
    assert all(cycles[0] == due for cycles in seen.values()), f"count reads did not meet: {seen}"
    assert env.carried, f"no cycle passed {ECC_FIELD_MAX}: {env.reports}"
    assert env.totals() == (8, 0), f"ECC reports {env.reports}"
    assert max(r["corrected"] for _, r in env.reports) <= ECC_FIELD_MAX
    assert all(r["ram"] == 0 and not r["disable_vi"] for _, r in env.reports)
    await finish(env)


@cocotb.test()
async def ecc_burst_uncorrected(dut):
    """Double-bit errors in eight words read in one cycle: the tracking, dynamic and departure
    words, the message record and its generation copy read by an ACK, both teardown copies and
    the launched count of a new launch. The packet fails and the record is written dead. The
    burst is reported over two cycles, seven and one, the launch VI named first with
    disable_vi and then a word of the ACK's entry, so no read is named twice."""
    env = BurstEnv(dut, seed=92)
    await env.start()
    vis = acked_vi, torn_vi, launch_vi = 5, 10, 14
    await calibrate(env, vis)
    slot, gen = 3, 1
    entry = []

    def flips(index):
        entry.append(index)
        flip_store(dut, "u_static_ram", index, [1, 9])
        flip_store(dut, "u_dyn_ram", index, [3, 8])
        flip_store(dut, "u_depart_ram", index, [3, 17])
        flip_store(dut, "u_msg_ram", slot, [0, 11])
        flip_store(dut, "u_msg_tag_ram", slot, [2, 5])
        flip(dut, "u_launched_td", torn_vi, [0, 5])
        flip(dut, "u_freed_td", torn_vi, [1, 6])
        flip(dut, "u_launched", launch_vi, [2, 7])
        env.model.track_lost(index)
        env.model.msg_lost((slot, gen), dead=True)

    env.carried.clear()
    seen, due = await one_round(env, vis, slot, gen, flips,
                                settled=lambda: (slot, gen) in env.msg_stop)
    assert seen["teardown"][0] == due and seen["launch"][0] == due, \
        f"count reads did not meet: {seen}"
    index = entry[0]
    burst = [(r["uncorrected"], r["ram"], r["index"], r["disable_vi"])
             for cycle, r in env.reports if due < cycle <= due + 4 and r["uncorrected"]]
    assert sum(count for count, *_ in burst) == 8, f"ECC reports {env.reports}"
    assert burst[0] == (ECC_FIELD_MAX, ECC_RAM_REL_VI, launch_vi, 1), burst
    stage_words = {(ECC_RAM_REL_TRACK, index), (ECC_RAM_REL_DEPART, index), (ECC_RAM_REL_MSG, slot)}
    assert len(burst) == 2 and burst[1][0] == 1 and burst[1][1:3] in stage_words \
        and burst[1][3] == 0, burst
    assert env.msg_stop_dead == [(slot, gen)], env.msg_stop_dead
    assert not any(key == (slot, gen) for key in env.msg_done), env.msg_done
    await finish(env)
