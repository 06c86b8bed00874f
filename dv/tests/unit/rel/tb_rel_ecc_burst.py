"""More than seven SECDED reads of kh_rel in one cycle."""

import cocotb

from rel_model import NACK_FAULT, OWN_PKT, ST_OK
from tb_rel_ecc import EccEnv, finish, flip, flip_store, launch_wait

ECC_FIELD_MAX = 7  # the count fields of the ECC report are three bits wide


class BurstEnv(EccEnv):
    """EccEnv that also notes the cycles of the count reads and the corrected carry."""

    def __init__(self, dut, seed, **kwargs):
        super().__init__(dut, seed, **kwargs)
        self.seen = {"free": [], "teardown": [], "launch": []}
        self.carried = []

    def sample_outputs(self):
        super().sample_outputs()
        count = self.dut.u_pipe.u_count
        for name, signal in (("free", count.i_free), ("teardown", count.td_read_r),
                             ("launch", count.launch_r)):
            if int(signal.value):
                self.seen[name].append(self.cycle)
        if int(self.dut.carry_r.value):
            self.carried.append(self.cycle)


def take_tag(env, out):
    env.tag_want["pkt"].append(lambda index, gen: out.append((index, gen)))


async def one_round(env, flips, acked_vi, torn_vi, launch_vi, slot, gen):
    """One message packet of acked_vi is ACKed, a teardown of torn_vi reads its copies, and a
    packet of launch_vi is launched, lined up so that the three count reads and the ACK's
    stage reads fall in one cycle when the latencies of the first round hold. Returns the
    cycles of the count reads that followed the ACK."""
    dut = env.dut
    (index, tag_gen), = await launch_wait(env, acked_vi, slot, 1)

    # The final writes the record, and the resend after a NACK writes the dynamic word, so
    # both are read by the ACK that follows
    env.push(env.final_q, 2, {"slot": slot, "gen": gen, "count": 1})
    env.answer(4, index, tag_gen, 0, nack=1, code=NACK_FAULT)
    await env.run_until(lambda: (index, tag_gen, 1) in env.departed, 1500)
    await env.run(8)
    tags = []
    take_tag(env, tags)
    await env.run_until(lambda: tags, 100)
    await env.run(4)

    if flips:
        flip_store(dut, "u_static_ram", index, [5])
        flip_store(dut, "u_dyn_ram", index, [9])
        flip_store(dut, "u_depart_ram", index, [2])
        flip_store(dut, "u_msg_ram", slot, [3])
        flip(dut, "u_freed", acked_vi, [4])
        flip(dut, "u_launched_td", torn_vi, [1])
        flip(dut, "u_freed_td", torn_vi, [6])
        flip(dut, "u_launched", launch_vi, [0])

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
    await env.run_until(lambda: not env.td_busy and (slot, gen, ST_OK) in env.msg_done, 400)
    await env.run(20)
    return {name: list(cycles) for name, cycles in env.seen.items()}, ack_at


@cocotb.test()
async def ecc_burst_corrected(dut):
    """Single-bit errors in eight words read in one cycle: the tracking, dynamic and departure
    words and the message record read by an ACK, the freed count it updates, both teardown
    copies and the launched count of a new launch. A first round without errors measures when
    each count read follows its stimulus. The report carries the count over the following
    cycles, and the totals equal the number of flipped words."""
    env = BurstEnv(dut, seed=91)
    await env.start()
    acked_vi, torn_vi, launch_vi = 4, 9, 13

    # Every VI has launched and freed before, so its count words have been written
    for vi in (acked_vi, torn_vi, launch_vi):
        entries = await launch_wait(env, vi, 20 + vi % 8, 1)
        env.answer(4, *entries[0], 0)
        env.push(env.final_q, 4, {"slot": 20 + vi % 8, "gen": 1, "count": 1})
        await env.run(60)

    # Latencies, measured in a round with zero leads
    env.lead = {"free": 0, "teardown": 0, "launch": 0}
    seen, ack_at = await one_round(env, False, acked_vi, torn_vi, launch_vi, 2, 1)
    assert all(seen.values()), f"count reads not seen: {seen}"
    env.lead = {"free": seen["free"][0] - ack_at, "teardown": seen["teardown"][0] - ack_at,
                "launch": seen["launch"][0] - ack_at}
    assert env.totals() == (0, 0), f"ECC reports {env.reports}"

    env.reports.clear()
    env.carried.clear()
    seen, _ = await one_round(env, True, acked_vi, torn_vi, launch_vi, 3, 1)
    free_cycle = seen["free"][0]
    assert seen["teardown"][0] == free_cycle and seen["launch"][0] == free_cycle, \
        f"count reads did not meet: {seen}"
    assert env.carried, f"no cycle passed {ECC_FIELD_MAX}: {env.reports}"
    assert env.totals() == (8, 0), f"ECC reports {env.reports}"
    assert max(r["corrected"] for _, r in env.reports) <= ECC_FIELD_MAX
    assert all(r["ram"] == 0 and not r["disable_vi"] for _, r in env.reports)
    await finish(env)
