"""kh_rel corner cases of the register settings."""

import cocotb

from rel_model import NACK_FAULT, ST_TIMEOUT
from tb_rel_cases import directed_env, done_between, lose_first_copy, send_copy, wait_departed

RESEND_LATE = 64


@cocotb.test()
async def short_timer_horizon(dut):
    """TIMEOUT 96 and BACKOFF_BASE 64, so the wheel links an entry at most two slots ahead. The
    model holds each resend between its deadline and 64 cycles after it, and the packet fails
    TIMEOUT once its third and last copy goes unanswered."""
    cfg = {"timeout": 96, "backoff_base": 64, "backoff_max": 1, "retry_limit": 3, "drain": 400}
    env = directed_env(dut, 71, cfg=cfg)
    await env.start()
    drain = env.cfg["drain"]
    horizon = min(cfg["timeout"], cfg["backoff_base"])

    # Lost first copy, NACKed second copy
    index, gen, _first, _second = await lose_first_copy(env, 3, 1)
    count = len(env.resends)
    env.answer(6, index, gen, 1, 1, NACK_FAULT)
    await env.run_until(lambda: len(env.resends) > count, 400)

    # Lost last copy
    send_copy(env, env.resends[-1], 5)
    third, = await wait_departed(env, [(index, gen, 2)])
    await env.run_until(lambda: env.chan_done, 4 * drain)
    done_between(env, 3, 1, ST_TIMEOUT, third + drain, third + drain + horizon + RESEND_LATE)
    await env.run(100)
    env.check_counters()
