"""kh_rel corner cases of the register settings."""

import cocotb

from rel_model import ECC_RAM_REL_TRACK, NACK_FAULT, ST_ECC, ST_TIMEOUT, TAG, unpack
from tb_rel_cases import directed_env, done_between, lose_first_copy, send_copy, wait_departed
from tb_rel_ecc import EccEnv, finish, flip_store, launch_pkts, uncorrected_reports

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


@cocotb.test()
async def track_ecc_resend_unsent(dut):
    """A static word lost while the entry's resend has not left, found by a late ACK of the first
    copy. One resend is cancelled, and the other's copy is dropped as expired at the port, so no
    second copy leaves, and both channels end with ECC."""
    env = EccEnv(dut, seed=58)
    env.expire_share = 0.0
    await env.start()
    entries = await launch_pkts(env, 6, [0, 1])
    held = {}
    env.on_resend = lambda port, fields: held.setdefault(unpack(TAG, fields["tag"])["index"], (port, fields))
    await env.run_until(lambda: len(held) == 2, 1500)

    for index, gen in entries:
        port, fields = held[index]
        env.model.resend(index, gen, 1, fields["avoid_path"], env.now(), env.slack)
        flip_store(dut, "u_static_ram", index, [6, 20])
        env.model.track_lost(index)
        env.answer(1, index, gen, 0)

    # Cancelled resend
    (cancel_index, cancel_gen), (expire_index, expire_gen) = entries
    env.push(env.cancel_q[held[cancel_index][0]], 40, (cancel_index, cancel_gen, 1, 0))

    # Resend copy dropped as expired
    fields = {"tag": held[expire_index][1]["tag"], "first": 0, "path": 0,
              "owner": held[expire_index][1]["owner"], "vi": 6}
    env.push(env.launch_q, 40, (fields, lambda t: env.push(env.depart_q, 2, (expire_index, expire_gen, 1, 1))))

    await env.run_until(lambda: len(env.chan_done) == 2, 3000)
    bad = sorted(uncorrected_reports(env))
    assert bad == sorted([(ECC_RAM_REL_TRACK, index, 0) for index, _ in entries]), f"ECC reports {env.reports}"
    assert sorted(code for _, code, _ in env.chan_done) == [ST_ECC, ST_ECC], env.chan_done
    await finish(env)
