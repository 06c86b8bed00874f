"""kh_rel cases of launches that reach the tracker after TD_START of their VI."""

import cocotb

from rel_model import OWN_PKT
from tb_rel_cases import HORIZON, directed_env, take_tags, wait_departed

VI = 3
HOLD = 100  # cycles the launcher keeps the launch after TD_START


def launch_fenced(env, index, gen, chan, delay=1):
    """Launch the entry, and fence it in the model as the teardown that is still running does."""
    env.launch(index, gen, OWN_PKT, VI, chan, delay=delay)
    position = max(range(len(env.launch_q)), key=lambda n: env.launch_q[n][1])
    at, seq, (fields, action) = env.launch_q[position]

    def fenced(t):
        action(t)
        env.model.live[index].fenced = True

    env.launch_q[position] = (at, seq, (fields, fenced))


@cocotb.test()
async def late_launch_fenced(dut):
    """A launch that took its tag before TD_START reaches kh_rel HOLD cycles after it, while the
    launcher still holds it. Busy lasts through the hold and until DRAIN after the copy left,
    the entry is never resent and posts no channel state."""
    env = directed_env(dut, 61)
    await env.start()
    drain = env.cfg["drain"]
    (index, gen), = await take_tags(env, 1, "pkt")
    dut.i_td_hold.value = 1
    env.teardown_vi = VI
    await env.step()
    td_at = env.cycle
    for _ in range(HOLD):
        await env.step()
        assert env.td_busy, f"busy dropped at cycle {env.cycle} while the launcher holds a launch"
    # Inputs written after a step are sampled with that step's, so the hold ends a cycle after
    # the launch
    launch_fenced(env, index, gen, 0)
    await env.run(3)
    dut.i_td_hold.value = 0
    left, = await wait_departed(env, [(index, gen, 0)])
    # No answer comes, so the entry waits out TIMEOUT and then DRAIN after its copy left
    while env.td_busy:
        assert env.cycle - td_at < HOLD + drain + HORIZON + 200, "watchdog: teardown still busy"
        await env.step()
    done = env.now()
    assert done >= left + drain, f"busy dropped at {done}, less than DRAIN after the copy left at {left}"
    assert not env.resends, f"fenced entry resent: {env.resends}"
    assert not env.chan_done, env.chan_done
    await env.run(100)
    await env.collect_all_tags()
    env.check_counters()


@cocotb.test()
async def late_launch_at_hold_end(dut):
    """Two launches of the VI reach kh_rel in back-to-back cycles, the second in the first cycle
    with the hold low. Both are fenced and counted, so busy waits for both entries."""
    env = directed_env(dut, 62)
    await env.start()
    drain = env.cfg["drain"]
    tags = await take_tags(env, 2, "pkt")
    dut.i_td_hold.value = 1
    env.teardown_vi = VI
    await env.step()
    await env.run(20)
    launch_fenced(env, *tags[0], 0, delay=1)
    launch_fenced(env, *tags[1], 1, delay=2)
    await env.run(3)
    dut.i_td_hold.value = 0
    lefts = await wait_departed(env, [(index, gen, 0) for index, gen in tags])
    while env.td_busy:
        assert env.cycle < lefts[1] + drain + HORIZON + 400, "watchdog: teardown still busy"
        await env.step()
    done = env.now()
    assert done >= max(lefts) + drain, f"busy dropped at {done}, copies left at {lefts}"
    assert not env.resends and not env.chan_done
    await env.run(100)
    await env.collect_all_tags()
    env.check_counters()
