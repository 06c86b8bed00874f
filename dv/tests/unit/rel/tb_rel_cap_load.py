"""Directed case of kh_rel: the held-VC case of tb_rel_cap with an answer on every cycle."""

import itertools

import cocotb

from rel_model import OWN_PKT, OWN_SERVED
from tb_rel import FMT_DELAY, NUM_MSG
from tb_rel_cap import HELD, PER_PACKET, SERVED, WINDOW, cap_env, vc1_late
from tb_rel_cases import take_tags


@cocotb.test()
async def resend_cap_answer_stream(dut):
    """The hold of resend_cap_per_vc with 60 VC0 packets due, while stale answers arrive on
    every cycle that the VC1 hold allows, from 100 cycles before the four VC1 deadlines to the
    end of their window. Each VC1 resend must still be requested within its window."""
    env = await cap_env(dut, 82)
    timeout = env.cfg["timeout"]
    held = await take_tags(env, 2 * HELD, "pkt")
    for number, (index, gen) in enumerate(held):
        env.launch(index, gen, OWN_PKT, number // 4, number % 4)
    await env.run(400)
    served = await take_tags(env, SERVED, "tx")
    for job, (index, gen) in enumerate(served):
        env.launch(index, gen, OWN_SERVED, 1, 1, 0, (NUM_MSG + job, 1))
    await env.run(20)
    first_due = min(env.depart_time[(index, gen, 0)][0] for index, gen in served) + timeout
    last_due = max(env.depart_time[(index, gen, 0)][0] for index, gen in served) + timeout
    await env.run(first_due - 100 - env.cycle)

    # Stale answers, one per cycle
    stale = itertools.cycle(held)
    end = last_due + WINDOW + PER_PACKET * SERVED
    while env.cycle < end:
        if len(env.answer_q) < 4:
            index, gen = next(stale)
            env.answer(FMT_DELAY, index, (gen + 7) & 0xFFFF, 0)
        await env.step()
    late = vc1_late(env, served)
    delays = [env.resent_at.get(index, -1) - env.depart_time[(index, gen, 0)][0] - timeout
              for index, gen in served]
    dut._log.info("VC1 resend delays %s under the answer stream", delays)
    assert not late, f"VC1 resends late under an answer stream (index, deadline, requested): {late}"
