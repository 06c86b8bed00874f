"""kh_rel corner cases: a short timer horizon, a lost tracking word before a resend leaves, and a rescue held up."""

import itertools

import cocotb

from rel_model import ECC_RAM_REL_NEXT, ECC_RAM_REL_TRACK, NACK_FAULT, ST_ECC, ST_TIMEOUT, TAG, unpack
from tb_rel import FMT_DELAY, NUM_TRACK, RESEND_BOUND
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


@cocotb.test()
async def next_ecc_rescue_blocked(dut):
    """Two bad bits in the next pointer of the first entry of a timer list of eight launched
    together, so the seven behind it are cut off. From just before the rescue scan, answers with a stale
    generation for those seven entries arrive on every cycle, so a held rescue waits behind an
    answer of its own entry while the scan finds the next. Each packet is still resent once, no
    later than its deadline plus one turn, 4 * NUM_TRACK scan cycles and RESEND_BOUND, then
    ACKed."""
    bound = 4096 + 4 * NUM_TRACK + RESEND_BOUND
    env = EccEnv(dut, seed=59, slack=bound)
    await env.start()
    pkts = await launch_pkts(env, 1, [0, 1, 2, 3], mbx=0)
    pkts += await launch_pkts(env, 2, [0, 1, 2, 3], mbx=0)
    # Each list takes new entries at its head, so the last one launched is first
    target = pkts[-1][0]
    word = dut.u_wheel.g_next[0].u_next.u_ram.g_behav.mem_r[target]
    word.value = int(word.value) ^ 0b100010
    rescue = dut.u_rescue
    cut = itertools.cycle(pkts[:-1])

    acked = set()
    while len(acked) < len(pkts):
        if int(rescue.scan_r.value) or int(rescue.turns_r.value) == 1:
            index, gen = next(cut)
            env.answer(FMT_DELAY, index, (gen + 1) & 0xFFFF, 0)
        for index, gen, attempt in env.departed:
            if attempt == 1 and (index, gen) not in acked:
                acked.add((index, gen))
                env.answer(4, index, gen, 1)
        await env.step()
        assert env.cycle < 12_000, f"resends missing, ECC reports {env.reports}"
    await env.run(100)
    assert uncorrected_reports(env) == [(ECC_RAM_REL_NEXT, target, 0)], f"ECC reports {env.reports}"
    assert env.model.max_late > 2048, "no entry was cut off, so nothing was rescued"
    await finish(env)
