"""Directed case of kh_rel: the ACK of a packet's first copy arrives as its resend is requested."""

import cocotb

from rel_model import OWN_PKT, ST_OK
from tb_rel_cases import chan_result, directed_env, send_copy, take_tags, wait_departed


@cocotb.test()
async def resend_meets_ack(dut):
    """Two packetizer channels time out. The first copy's ACK of each arrives with its resend
    request and three cycles after it. The resend still leaves and is ACKed, and each channel
    ends OK once."""
    env = directed_env(dut, 77)
    await env.start()
    tags = await take_tags(env, 2, "pkt")
    for chan, (index, gen) in enumerate(tags):
        env.launch(index, gen, OWN_PKT, 0, chan)
    delays = {tags[0][0]: 0, tags[1][0]: 3}

    def meet(item):
        _, (index, gen, attempt), _, _ = item
        env.answer(delays[index], index, gen, attempt - 1)

    env.resend_hook = meet
    await env.run_until(lambda: len(env.resends) == 2, 2000)
    for item in env.resends:
        send_copy(env, item, 5)
    keys = [item[1] for item in env.resends]
    await wait_departed(env, keys)
    for index, gen, attempt in keys:
        env.answer(20, index, gen, attempt)
    await env.run_until(lambda: len(env.chan_done) == 2, env.cfg["drain"] + 2000)
    for chan in range(2):
        code, _ = chan_result(env, 0, chan)
        assert code == ST_OK, f"channel {chan} ended with code {code}"
    await env.run(100)
    env.check_counters()
