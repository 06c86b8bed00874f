"""Directed cases of kh_rel, one per protocol model counterexample that reaches the tracker."""

import cocotb

from rel_model import (CFG, CTR_NACK_RX, CTR_STALE_ANSWER, NACK_BUSY, NACK_FAULT, NACK_FULL,
                       NACK_PROT, NACK_STALE, OWN_CHUNK, OWN_MSG, OWN_PKT, OWN_SERVED, ST_FAULT,
                       ST_FULL, ST_OK, ST_PROT,
                       ST_SRC_FAULT, ST_TIMEOUT,
                       TAG, pack, unpack)
from tb_rel import INC, NUM_MSG, NUM_TRACK, RESEND_BOUND, Env

DIRECTED_CFG = {"timeout": 600, "backoff_base": 300, "backoff_max": 2, "retry_limit": 4,
                "drain": 2000}
CTR_RETRANSMIT, CTR_STALE_INCARNATION = 15, 38
HORIZON = 300  # min(TIMEOUT, BACKOFF_BASE): a drain end moved earlier is found within this


# HELPERS
def directed_env(dut, seed, cfg=None, inc=INC):
    """An environment where the test places every departure, answer and resend copy."""
    env = Env(dut, seed, cfg=dict(DIRECTED_CFG, **(cfg or {})), slack=RESEND_BOUND, inc=inc)
    env.backpressure = 0.0
    env.cancel_share = 0.0
    env.on_depart = lambda index, gen, attempt: None
    env.resends = []
    env.resend_hook = None

    def record(port, resend):
        tag = unpack(TAG, resend["tag"])
        key = (tag["index"], tag["gen"], tag["attempt"])
        entry = env.model.resend(*key, resend["avoid_path"], env.now(), env.slack)
        item = (port, key, resend, entry)
        env.resends.append(item)
        if env.resend_hook:
            env.resend_hook(item)

    env.on_resend = record
    return env


async def restart(env_old, seed, cfg=None, inc=INC, rewind=False):
    """Reset the unit in place under a fresh environment. With rewind set, time starts again
    from zero, so a trial repeats an earlier one cycle for cycle."""
    env = directed_env(env_old.dut, seed, cfg, inc)
    env.cycle = 0 if rewind else env_old.cycle
    env.dut.i_cfg.value = pack(CFG, env.cfg)
    env.dut.i_time.value = env.now()
    await env.reset(5)
    return env


def send_copy(env, item, delay, expired=0, path=1):
    """The launcher sends the requested copy, which leaves (or is stopped) one cycle later."""
    _, (index, gen, attempt), resend, entry = item
    fields = {"tag": resend["tag"], "first": 0, "path": path, "owner": resend["owner"],
              "msg_gen": entry.msg[1] if entry.msg else 0, "mbx": entry.mbx, "vi": entry.vi}
    entry.path = path

    def action(t):
        env.push(env.depart_q, 1, (index, gen, attempt, expired))

    env.push(env.launch_q, delay, (fields, action))


def cancel_copy(env, item, delay, fault=0):
    port, key, _, _ = item
    env.push(env.cancel_q[port], delay, (*key, fault))


async def take_tags(env, count, port):
    got = []
    for _ in range(count):
        env.tag_want[port].append(lambda index, gen: got.append((index, gen)))
    await env.run_until(lambda: len(got) == count, 100 + 4 * count)
    return got


async def wait_departed(env, keys, limit=200):
    await env.run_until(lambda: all(key in env.depart_time for key in keys), limit)
    return [env.depart_time[key][0] for key in keys]


def chan_result(env, vi, chan):
    found = [(code, entry) for key, code, entry in env.chan_done if key == (vi, chan)]
    assert len(found) == 1, f"channel {vi}/{chan}: {len(found)} completions"
    return found[0]


# RULE 1: DRAIN
@cocotb.test()
async def proto_write_no_drain(dut):
    """A WRITE whose first copy is held while its resend is ACKed completes only DRAIN after the
    held copy left, the last copy without an answer, and the held copy's ACK in the drain is
    stale."""
    env = directed_env(dut, 31)
    await env.start()
    drain = env.cfg["drain"]
    (m_index, m_gen), = await take_tags(env, 1, "tx")
    env.launch(m_index, m_gen, OWN_MSG, 1, 1, 0, (2, 1))
    (p_index, p_gen), = await take_tags(env, 1, "pkt")
    env.launch(p_index, p_gen, OWN_PKT, 0, 0, 0)
    env.push(env.final_q, 2, {"slot": 2, "gen": 1, "count": 1})
    await env.run_until(lambda: len(env.resends) == 2, 1000)
    for item in env.resends:
        send_copy(env, item, 5)
    keys = [(m_index, m_gen, 1), (p_index, p_gen, 1)]
    await wait_departed(env, keys)
    m_held, p_held = await wait_departed(env, [(m_index, m_gen, 0), (p_index, p_gen, 0)])
    for index, gen, _ in keys:
        env.answer(20, index, gen, 1)
        env.answer(400, index, gen, 0)
    await env.run_until(lambda: (2, 1) in env.msg_done_at and env.chan_done, drain + 500)
    assert env.msg_done == [(2, 1, ST_OK)], env.msg_done
    assert m_held + drain <= env.msg_done_at[(2, 1)] <= m_held + drain + HORIZON + 64, \
        "message not done at the end of the drain"
    code, entry = chan_result(env, 0, 0)
    assert code == ST_OK and p_held + drain <= entry.done_time <= p_held + drain + HORIZON + 64
    await env.run(100)
    env.check_counters()


@cocotb.test()
async def proto_mbx_no_drain(dut):
    """A mailbox packet sent once and stopped at its retry stop waits DRAIN after its only copy.
    A slow ACK of that copy during the wait turns the TIMEOUT into OK, and since the copy has
    its answer the packet completes at once."""
    env = directed_env(dut, 32)
    await env.start()
    drain = env.cfg["drain"]
    tags = await take_tags(env, 2, "pkt")
    for chan, (index, gen) in enumerate(tags):
        env.launch(index, gen, OWN_PKT, 0, chan, 1)
    await env.run_until(lambda: len(env.resends) == 2, 1000)
    for item in env.resends:
        send_copy(env, item, 5, expired=1)
    stopped = await wait_departed(env, [(index, gen, 1) for index, gen in tags])
    env.answer(50, *tags[1], 0)
    ack_at = env.cycle + 50
    await env.run_until(lambda: len(env.chan_done) == 2, drain + 500)
    for chan, ((index, gen), want) in enumerate(zip(tags, (ST_TIMEOUT, ST_OK))):
        left = env.depart_time[(index, gen, 0)][0]
        code, entry = chan_result(env, 0, chan)
        assert stopped[chan] < left + drain, "the retry stop came after the drain"
        assert code == want, f"channel {chan} status {code}"
        if chan == 0:
            assert entry.done_time >= left + drain, f"channel {chan} done inside the drain"
        else:
            assert ack_at <= entry.done_time <= ack_at + 16, "answered copy still drained"
    env.check_counters()


@cocotb.test()
async def proto_mbx_short_drain(dut):
    """Mailbox packets failing at the retry stop at staggered times: each completion lands at
    or after DRAIN from its copy, never a cycle early, and within RESEND_BOUND of it."""
    env = directed_env(dut, 33, cfg={"drain": 1013})
    await env.start()
    drain = env.cfg["drain"]
    tags = []
    for k in range(8):
        (index, gen), = await take_tags(env, 1, "pkt")
        env.launch(index, gen, OWN_PKT, k // 4, k % 4, 1)
        tags.append((index, gen))
        await env.run(7)
    env.resend_hook = lambda item: send_copy(env, item, 3, expired=1)
    await env.run_until(lambda: len(env.chan_done) == 8, drain + 1000)
    lags = []
    for k, (index, gen) in enumerate(tags):
        code, entry = chan_result(env, k // 4, k % 4)
        assert code == ST_TIMEOUT
        lags.append(entry.done_time - env.depart_time[(index, gen, 0)][0] - drain)
    dut._log.info("completion past the drain end: %s cycles", lags)
    assert all(0 <= lag <= RESEND_BOUND for lag in lags), lags
    env.check_counters()


# RULE 3: RESEND HOLD
@cocotb.test()
async def proto_write_no_resend_hold(dut):
    """An ACK of the first copy while the resend waits for credits: no completion until the copy
    leaves (then DRAIN) or is cancelled (then at once)."""
    env = directed_env(dut, 34)
    await env.start()
    drain = env.cfg["drain"]
    (p_index, p_gen), = await take_tags(env, 1, "pkt")
    env.launch(p_index, p_gen, OWN_PKT, 0, 0, 0)
    (m_index, m_gen), = await take_tags(env, 1, "tx")
    env.launch(m_index, m_gen, OWN_MSG, 1, 1, 0, (3, 1))
    env.push(env.final_q, 2, {"slot": 3, "gen": 1, "count": 1})
    await env.run_until(lambda: len(env.resends) == 2, 1000)
    by_index = {item[1][0]: item for item in env.resends}
    env.answer(10, p_index, p_gen, 0)
    env.answer(12, m_index, m_gen, 0)
    await env.run(300)
    assert not env.chan_done and not env.msg_done, "completion while a resend was pending"

    send_copy(env, by_index[p_index], 1)
    cancel_copy(env, by_index[m_index], 1)
    await env.run_until(lambda: env.msg_done, 100)
    cancelled_at = env.now()
    p_left, = await wait_departed(env, [(p_index, p_gen, 1)])
    await env.run_until(lambda: env.chan_done, drain + 200)
    assert env.msg_done == [(3, 1, ST_OK)], env.msg_done
    assert env.msg_done_at[(3, 1)] <= cancelled_at
    code, entry = chan_result(env, 0, 0)
    assert code == ST_OK and entry.done_time >= p_left + drain
    env.check_counters()


# RULE 8: RETRY STOP AT DEPARTURE
@cocotb.test()
async def proto_mbx_no_stop_at_depart(dut):
    """A mailbox resend waits past the retry stop and is stopped as it departs: TIMEOUT, no
    further copy, and DRAIN after the first copy, whose ACK was lost."""
    env = directed_env(dut, 35)
    await env.start()
    drain = env.cfg["drain"]
    (index, gen), = await take_tags(env, 1, "pkt")
    env.launch(index, gen, OWN_PKT, 2, 0, 1)
    await env.run_until(lambda: env.resends, 1000)
    send_copy(env, env.resends[0], 400, expired=1)
    await env.run_until(lambda: env.chan_done, drain + 1000)
    await env.run(1500)
    code, entry = chan_result(env, 2, 0)
    assert code == ST_TIMEOUT
    assert entry.done_time >= env.depart_time[(index, gen, 0)][0] + drain
    assert len(env.resends) == 1 and env.ctr.get(CTR_RETRANSMIT, 0) == 1, "copy after the stop"
    env.check_counters()


# RULE 9: INCARNATION ECHO
@cocotb.test()
async def proto_mbx_no_inc_echo(dut):
    """After a sender reset the same index and generation are reused: the old ACK, carrying the
    old incarnation, is dropped and the new packet completes only on its own ACK."""
    env = directed_env(dut, 36)
    await env.start()
    old, = await take_tags(env, 1, "pkt")
    env.launch(*old, OWN_PKT, 0, 0, 1)
    await wait_departed(env, [(*old, 0)])
    env = await restart(env, 37, inc=INC ^ 0x0101)
    new, = await take_tags(env, 1, "pkt")
    assert new == old, f"tag {new} after reset, {old} before"
    env.launch(*new, OWN_PKT, 0, 0, 1)
    await wait_departed(env, [(*new, 0)])
    env.answer(5, *old, 0, inc=INC)
    await env.run(150)
    assert not env.chan_done, "the old incarnation's ACK completed the new packet"
    assert env.ctr.get(CTR_STALE_INCARNATION, 0) == 1
    env.answer(5, *new, 0)
    await env.run_until(lambda: env.chan_done, 100)
    code, _ = chan_result(env, 0, 0)
    assert code == ST_OK
    await env.run(10)
    env.check_counters()


# RULE 14: MAILBOX NACK AFTER A RESEND
@cocotb.test()
async def proto_mbx_no_nack_unknown(dut):
    """Mailbox packets sent twice that fail on NACK FAULT at the retry limit report TIMEOUT after
    DRAIN from the unanswered first copy, or OK when the first copy's ACK comes in the drain. A
    WRITE keeps FAULT, and a mailbox packet NACKed PROT on its only copy fails at once."""
    env = directed_env(dut, 38, cfg={"retry_limit": 2})
    await env.start()
    drain = env.cfg["drain"]
    tags = await take_tags(env, 4, "pkt")
    kinds = [1, 1, 1, 0]  # mailbox A, B, C, then a WRITE
    for chan, ((index, gen), mbx) in enumerate(zip(tags, kinds)):
        env.launch(index, gen, OWN_PKT, 4, chan, mbx)
    c_left, = await wait_departed(env, [(*tags[2], 0)])
    env.answer(30, *tags[2], 0, 1, NACK_PROT)
    await env.run_until(lambda: len(env.resends) == 3, 1000)
    for item in env.resends:
        send_copy(env, item, 5)
    twice = (tags[0], tags[1], tags[3])
    await wait_departed(env, [(index, gen, 1) for index, gen in twice])
    first = [env.depart_time[(index, gen, 0)][0] for index, gen in twice]
    for index, gen in twice:
        env.answer(20, index, gen, 1, 1, NACK_FAULT)
    env.answer(220, *tags[1], 0)
    await env.run_until(lambda: len(env.chan_done) == 4, drain + 500)
    code, entry = chan_result(env, 4, 2)
    assert code == ST_PROT and entry.done_time <= c_left + 30 + 20, "PROT on one copy waited"
    for chan, left, want in zip((0, 1, 3), first, (ST_TIMEOUT, ST_OK, ST_FAULT)):
        code, entry = chan_result(env, 4, chan)
        assert code == want, f"channel {chan} status {code}, expected {want}"
        assert left + drain <= entry.done_time <= left + drain + HORIZON + 64, \
            f"channel {chan} done at {entry.done_time}, drain from {left}"
    env.check_counters()


# RULE 15: MESSAGE KEY
@cocotb.test()
async def pipe_no_msg_fwd(dut):
    """The ACK of a message's first packet and its final count on nearby cycles, in both orders:
    the message completes once with both packets counted."""
    env = directed_env(dut, 39)
    await env.start()
    offsets = range(-3, 4)
    for step, offset in enumerate(offsets):
        slot = 2 + step
        tags = await take_tags(env, 2, "tx")
        for number, (index, gen) in enumerate(tags):
            env.launch(index, gen, OWN_MSG, 1, number + 1, 0, (slot, 1))
        await wait_departed(env, [(index, gen, 0) for index, gen in tags])
        env.answer(5, *tags[1], 0)
        await env.run(20)
        env.answer(10, *tags[0], 0)
        env.push(env.final_q, 10 + offset, {"slot": slot, "gen": 1, "count": 2})
        await env.run_until(lambda slot=slot: (slot, 1) in env.msg_done_at, 300)
    await env.run(50)
    await env.collect_all_tags()
    for step in range(len(offsets)):
        slot = 2 + step
        dones = [done for done in env.msg_done if done[:2] == (slot, 1)]
        assert dones == [(slot, 1, ST_OK)], dones
        assert env.model.messages[(slot, 1)]["statuses"] == [ST_OK, ST_OK]
    env.check_counters()


# RULE 16: LINK NO FURTHER THAN THE SHORTEST WAIT
@cocotb.test()
async def pipe_no_link_min(dut):
    """Packets linked at a long timeout and then NACKed BUSY with a shorter backoff are resent
    within RESEND_BOUND of the backoff deadline, at eight phases of the wheel."""
    env = directed_env(dut, 40, cfg={"timeout": 3000, "backoff_base": 300, "backoff_max": 0,
                                     "drain": 700})
    await env.start()
    env.resend_hook = lambda item: send_copy(env, item, 2)
    env.on_depart = lambda index, gen, attempt: attempt and env.answer(10, index, gen, attempt)
    tags = await take_tags(env, 8, "pkt")
    for k, (index, gen) in enumerate(tags):
        env.launch(index, gen, OWN_PKT, 5 + k // 4, k % 4, 0)
    await wait_departed(env, [(index, gen, 0) for index, gen in tags])
    for k, (index, gen) in enumerate(tags):
        env.answer(13 + 37 * k, index, gen, 0, 1, NACK_BUSY)
    await env.run_until(lambda: len(env.chan_done) == 8, 2500)
    assert len(env.resends) == 8
    assert all(code == ST_OK for _, code, _ in env.chan_done)
    dut._log.info("largest resend delay after a short backoff: %d cycles", env.model.max_late)
    await env.run(4)
    env.check_counters()


# RULE 17: FREE POP AND ALLOCATION IN ONE CYCLE
async def drop_first_trial(env, alloc_at):
    """Free entry X while its timer link is still on the wheel and take X from the free list
    again. Without alloc_at, return the cycle in which the wheel drops the old link. Otherwise
    allocate X in cycle alloc_at, lose the new packet's first copy and check that it is resent.
    Returns the drop cycle (None if X was live by then) and whether the drop met the allocation."""
    dut = env.dut
    env.resend_hook = lambda item: send_copy(env, item, 2)
    env.on_depart = lambda index, gen, attempt: attempt and env.answer(10, index, gen, attempt)
    (index, gen), = await take_tags(env, 1, "pkt")
    env.launch(index, gen, OWN_PKT, 0, 0, 0)
    await wait_departed(env, [(index, gen, 0)])
    env.answer(10, index, gen, 0)
    await env.run_until(lambda: env.chan_done, 100)

    # Indices never used are offered first, so take them all until X comes back
    taken = []
    while (index, gen + 1) not in taken:
        for port in ("pkt", "tx"):
            if not env.tag_want[port]:
                env.tag_want[port].append(lambda i, g: taken.append((i, g)))
        assert len(taken) <= 200, "X never offered again"
        await env.step()
    env.tag_want["pkt"].clear()
    env.tag_want["tx"].clear()

    if alloc_at is not None:
        assert alloc_at > env.cycle, "X came back too late for this trial"
        env.launch(index, gen + 1, OWN_PKT, 0, 1, 0, delay=alloc_at - env.cycle)
    drop_at, met = None, False
    limit = env.cycle + 1000
    while alloc_at is None and drop_at is None or alloc_at is not None and env.cycle <= alloc_at:
        assert env.cycle < limit, "watchdog: the wheel never dropped X"
        await env.step()
        # Both probes belong to the clock edge that takes the inputs driven in this step
        if int(dut.u_pipe.pop_drop.value) and int(dut.u_pipe.i_pop_index.value) == index:
            drop_at = env.cycle - 1
            met = bool(int(dut.u_pipe.alloc.value))
    if alloc_at is None:
        return drop_at, met

    await env.run_until(lambda: len(env.chan_done) == 2, 3000)
    code, _ = chan_result(env, 0, 1)
    assert code == ST_OK
    assert [item[1] for item in env.resends] == [(index, gen + 1, 1)], "new packet not resent"
    env.check_counters()
    return drop_at, met


@cocotb.test()
async def pipe_no_drop_first(dut):
    """The wheel drops a freed entry in the cycle the entry is allocated again, swept over the
    cycles around the drop: the new packet is still linked, times out and is resent."""
    cfg = {"drain": 700}
    env = directed_env(dut, 41, cfg)
    await env.start()
    drop_at, _ = await drop_first_trial(env, None)
    assert drop_at is not None
    for offset in range(-3, 4):
        env = await restart(env, 41, cfg, rewind=True)
        seen, met = await drop_first_trial(env, drop_at + offset)
        dut._log.info("allocation %+d cycles from the drop: drop at %s, same cycle %s", offset,
                      seen, met)
        if offset >= 0:
            assert seen == drop_at, "the trial did not repeat the calibration"
        assert met == (offset == 0), "allocation and drop did not meet as planned"


@cocotb.test()
async def reuse_old_ack(dut):
    """An ACK of an entry's previous generation reaches the tracker -1 to +2 cycles from the
    launch that allocates the entry again. It is stale every time, and the new packet finishes
    only on its own ACK."""
    cfg = {"drain": 700}
    env = directed_env(dut, 43, cfg)
    await env.start()
    waited = 0
    for offset in range(-1, 3):
        env = await restart(env, 43, cfg)
        (index, gen), = await take_tags(env, 1, "pkt")
        env.launch(index, gen, OWN_PKT, 0, 0, 0)
        await wait_departed(env, [(index, gen, 0)])
        env.answer(10, index, gen, 0)
        await env.run_until(lambda: env.chan_done, 100)

        # Indices never used are offered first, so take them all until the index comes back
        taken = []
        while (index, gen + 1) not in taken:
            for port in ("pkt", "tx"):
                if not env.tag_want[port]:
                    env.tag_want[port].append(lambda i, g: taken.append((i, g)))
            assert len(taken) <= 200, "index never offered again"
            await env.step()
        env.tag_want["pkt"].clear()
        env.tag_want["tx"].clear()

        env.launch(index, gen + 1, OWN_PKT, 0, 1, 0, delay=5)
        env.answer(5 + offset, index, gen, 0)
        for _ in range(12):
            await env.step()
            issue = dut.u_pipe.u_issue
            if int(dut.u_pipe.wr_valid_r.value) and int(issue.ans_valid.value) and \
                    int(dut.u_pipe.wr_idx.value) == index:
                waited += 1
        left, = await wait_departed(env, [(index, gen + 1, 0)])
        env.answer(40, index, gen + 1, 0)
        await env.run_until(lambda: len(env.chan_done) == 2, 200)
        code, entry = chan_result(env, 0, 1)
        assert code == ST_OK and entry.done_time >= left + 40, "finished by the old ACK"
        await env.run(50)
        env.check_counters()
    assert waited, "no old ACK met the allocation write"


# DRAIN FROM THE LAST UNANSWERED COPY


async def lose_first_copy(env, vi, chan):
    """Launch a packetizer packet whose first copy gets no answer, and send its resend as soon
    as it is requested. Returns the tag and both departure times."""
    count = len(env.resends)
    (index, gen), = await take_tags(env, 1, "pkt")
    env.launch(index, gen, OWN_PKT, vi, chan, 0)
    first, = await wait_departed(env, [(index, gen, 0)])
    await env.run_until(lambda: len(env.resends) > count, 1000)
    send_copy(env, env.resends[-1], 5)
    second, = await wait_departed(env, [(index, gen, 1)])
    return index, gen, first, second


def done_between(env, vi, chan, code, low, high):
    got, entry = chan_result(env, vi, chan)
    assert got == code, f"channel {vi}/{chan} ended {got}"
    assert low <= entry.done_time <= high, \
        f"channel {vi}/{chan} done at {entry.done_time}, expected {low} to {high}"


@cocotb.test()
async def drain_late_ack_duplicate(dut):
    """A late ACK of the first copy after the resend left, a duplicate of it, then the ACK of
    the resend during the drain. The late ACK finishes the packet OK with the resend still
    unanswered, the duplicate is stale, and the resend's ACK leaves only the first copy to
    wait for, so the channel completes no earlier than DRAIN after the first copy left."""
    env = directed_env(dut, 44)
    await env.start()
    drain = env.cfg["drain"]
    index, gen, first, second = await lose_first_copy(env, 0, 0)
    env.answer(10, index, gen, 0)
    env.answer(14, index, gen, 0)
    env.answer(300, index, gen, 1)
    await env.run_until(lambda: env.chan_done, 2 * drain)
    done_between(env, 0, 0, ST_OK, first + drain, first + drain + HORIZON + 64)
    # A duplicate after the completion finds the entry free
    env.answer(5, index, gen, 0)
    await env.run(100)
    env.check_counters()


@cocotb.test()
async def drain_old_attempt_answer(dut):
    """Answers to the first copy after the resend left. A NACK of it is stale and changes
    nothing, so the resend's ACK still leaves DRAIN after the first copy to wait out. An ACK of
    it finishes the packet OK, which then waits DRAIN after the unanswered resend."""
    env = directed_env(dut, 45)
    await env.start()
    drain = env.cfg["drain"]
    a_index, a_gen, a_first, a_second = await lose_first_copy(env, 0, 0)
    env.answer(10, a_index, a_gen, 0, 1, NACK_FAULT)
    env.answer(20, a_index, a_gen, 1)
    b_index, b_gen, b_first, b_second = await lose_first_copy(env, 0, 1)
    env.answer(10, b_index, b_gen, 0)
    await env.run_until(lambda: len(env.chan_done) == 2, 3 * drain)
    done_between(env, 0, 0, ST_OK, a_first + drain, a_first + drain + HORIZON + 64)
    done_between(env, 0, 1, ST_OK, b_second + drain, b_second + drain + HORIZON + 64)
    await env.run(100)
    env.check_counters()


@cocotb.test()
async def drain_newest_answered(dut):
    """The ACK of the newest copy while an older copy is unanswered. With one lost copy before
    it the packet completes DRAIN after that copy left, not earlier. With two lost copies it
    drains from the second. When the earlier copy was NACKed instead, every copy has an answer
    and the packet completes at the ACK."""
    env = directed_env(dut, 46)
    await env.start()
    drain = env.cfg["drain"]

    index, gen, first, second = await lose_first_copy(env, 0, 0)
    env.answer(20, index, gen, 1)
    await env.run_until(lambda: env.chan_done, 2 * drain)
    done_between(env, 0, 0, ST_OK, first + drain, first + drain + HORIZON + 64)

    (index, gen), = await take_tags(env, 1, "pkt")
    env.launch(index, gen, OWN_PKT, 0, 1, 0)
    await wait_departed(env, [(index, gen, 0)])
    for attempt in (1, 2):
        await env.run_until(lambda: len(env.resends) == attempt + 1, 1000)
        send_copy(env, env.resends[-1], 5)
        left, = await wait_departed(env, [(index, gen, attempt)])
        if attempt == 1:
            second = left
    env.answer(20, index, gen, 2)
    await env.run_until(lambda: len(env.chan_done) == 2, 2 * drain)
    done_between(env, 0, 1, ST_OK, second + drain, second + drain + HORIZON + 64)

    (index, gen), = await take_tags(env, 1, "pkt")
    env.launch(index, gen, OWN_PKT, 0, 2, 0)
    await wait_departed(env, [(index, gen, 0)])
    env.answer(10, index, gen, 0, 1, NACK_FAULT)
    await env.run_until(lambda: len(env.resends) == 4, 1000)
    send_copy(env, env.resends[-1], 5)
    await wait_departed(env, [(index, gen, 1)])
    env.answer(20, index, gen, 1)
    ack_at = env.cycle + 20
    await env.run_until(lambda: len(env.chan_done) == 3, 500)
    done_between(env, 0, 2, ST_OK, ack_at, ack_at + 16)
    await env.run(100)
    env.check_counters()


@cocotb.test()
async def drain_teardown(dut):
    """A teardown of the VI while its packet drains: the entry is fenced and freed at the end
    of its drain with no completion, busy drops, and the index comes back."""
    env = directed_env(dut, 47)
    await env.start()
    index, gen, first, second = await lose_first_copy(env, 3, 0)
    env.answer(20, index, gen, 1)
    await env.run(200)
    assert index in env.model.live and env.model.live[index].draining
    env.teardown_vi = 3
    await env.step()
    await env.run_until(lambda: not env.td_busy, HORIZON + 200)
    assert not env.chan_done, env.chan_done
    await env.run(100)
    await env.collect_all_tags()
    env.check_counters()


async def step_frees(env, frees):
    """One cycle, noting the cycle of every entry freed in it."""
    await env.step()
    pipe = env.dut.u_pipe
    if int(pipe.o_free_valid.value):
        frees.setdefault(int(pipe.o_free.value) >> 16, env.cycle)


@cocotb.test()
async def teardown_drain(dut):
    """A teardown fences the packets of its VI, and each is freed by the drain rule with no
    completion. A first copy left unanswered holds its entry, and busy, until DRAIN after it
    left. A copy ACKed or NACKed after the teardown frees its entry within 20 cycles, since
    no copy of it is left unanswered. An entry whose resend was requested before the teardown
    waits for the resend to leave and then drains from it."""
    env = directed_env(dut, 49)
    await env.start()
    drain = env.cfg["drain"]
    (r_index, r_gen), = await take_tags(env, 1, "pkt")
    env.launch(r_index, r_gen, OWN_PKT, 3, 3)
    await env.run(200)
    tags = await take_tags(env, 3, "pkt")
    for chan, (index, gen) in enumerate(tags):
        env.launch(index, gen, OWN_PKT, 3, chan)
    left = await wait_departed(env, [(index, gen, 0) for index, gen in tags])
    # The first packet times out and the launcher holds its resend
    await env.run_until(lambda: env.resends, 1000)
    assert [key for _, key, _, _ in env.resends] == [(r_index, r_gen, 1)], env.resends
    env.teardown_vi = 3
    frees = {}
    await step_frees(env, frees)
    td_at = env.cycle
    env.answer(30, *tags[1], 0)
    env.answer(40, *tags[2], 0, nack=1, code=NACK_FAULT)
    answer_at = {tags[1][0]: td_at + 30, tags[2][0]: td_at + 40}
    send_copy(env, env.resends[0], 500)
    resent = None
    while tags[0][0] not in frees or r_index not in frees:
        assert env.cycle - td_at < 2 * drain + HORIZON + 500, f"watchdog: frees {frees}"
        await step_frees(env, frees)
        if resent is None and (r_index, r_gen, 1) in env.depart_time:
            resent = env.depart_time[(r_index, r_gen, 1)][0]
        if tags[0][0] not in frees or r_index not in frees:
            assert env.td_busy, f"busy dropped at cycle {env.cycle} with fenced entries live"
    for index, at in answer_at.items():
        assert at <= frees[index] <= at + 20, f"answered entry {index} freed at {frees[index]}"
    assert left[0] + drain <= frees[tags[0][0]] <= left[0] + drain + HORIZON + 64, \
        f"unanswered entry freed at {frees[tags[0][0]]}, its copy left at {left[0]}"
    assert resent is not None
    assert resent + drain <= frees[r_index] <= resent + drain + HORIZON + 64, \
        f"resent entry freed at {frees[r_index]}, its resend left at {resent}"
    await env.run_until(lambda: not env.td_busy, 20)
    assert not env.chan_done, env.chan_done
    await env.run(100)
    await env.collect_all_tags()
    env.check_counters()


@cocotb.test()
async def nack_stale_ok(dut):
    """NACK STALE answers a READ_RESP whose read is no longer open, and there is no STALE
    status. A served READ_RESP and a channel packet NACKed STALE on their only copy each finish
    with OK within 20 cycles: the served job's record is done with OK and gets no stop, the
    channel becomes ACKED, and both NACKs count in NACK_RX."""
    env = directed_env(dut, 50)
    await env.start()
    slot = NUM_MSG + 1
    (s_index, s_gen), = await take_tags(env, 1, "tx")
    env.launch(s_index, s_gen, OWN_SERVED, 2, 0, 0, (slot, 1))
    env.push(env.final_q, 2, {"slot": slot, "gen": 1, "count": 1})
    (p_index, p_gen), = await take_tags(env, 1, "pkt")
    env.launch(p_index, p_gen, OWN_PKT, 2, 0, 0)
    await wait_departed(env, [(s_index, s_gen, 0), (p_index, p_gen, 0)])
    env.answer(20, s_index, s_gen, 0, nack=1, code=NACK_STALE)
    env.answer(20, p_index, p_gen, 0, nack=1, code=NACK_STALE)
    nack_at = env.cycle + 20
    await env.run_until(lambda: env.msg_done and env.chan_done, 200)
    assert env.msg_done == [(slot, 1, ST_OK)], env.msg_done
    assert nack_at <= env.msg_done_at[(slot, 1)] <= nack_at + 20
    assert not env.msg_stop, env.msg_stop
    code, entry = chan_result(env, 2, 0)
    assert code == ST_OK and nack_at <= entry.done_time <= nack_at + 20, (code, entry.done_time)
    await env.run(100)
    assert env.ctr.get(CTR_NACK_RX, 0) == 2, env.ctr
    env.check_counters()


@cocotb.test()
async def expired_after_ack(dut):
    """A mailbox packet whose resend is requested, then the late ACK of its first copy, then the
    resend stopped at the retry stop (an expired departure). The ACK proves delivery and was
    remembered in RESEND, so the packet ends OK within 20 cycles of the expired departure."""
    env = directed_env(dut, 51)
    await env.start()
    (index, gen), = await take_tags(env, 1, "pkt")
    env.launch(index, gen, OWN_PKT, 0, 0, 1)
    await env.run_until(lambda: env.resends, 1000)
    env.answer(10, index, gen, 0)
    send_copy(env, env.resends[0], 60, expired=1)
    stopped, = await wait_departed(env, [(index, gen, 1)])
    await env.run_until(lambda: env.chan_done, 200)
    code, entry = chan_result(env, 0, 0)
    assert code == ST_OK, f"ended {code}"
    assert stopped <= entry.done_time <= stopped + 20, (stopped, entry.done_time)
    await env.run(50)
    env.check_counters()


@cocotb.test()
async def drain_reset(dut):
    """A reset of the unit, and so of every owner, while a packet drains: no completion comes
    after the reset, the ACK of its first copy with the old incarnation is counted stale, and
    every index comes back at generation 0."""
    env = directed_env(dut, 48)
    await env.start()
    index, gen, first, second = await lose_first_copy(env, 0, 0)
    env.answer(20, index, gen, 1)
    await env.run(200)
    assert env.model.live[index].draining
    env = await restart(env, 48, inc=INC ^ 0x4000)
    env.answer(10, index, gen, 0, inc=INC)
    await env.run(env.cfg["drain"] + HORIZON + 100)
    assert not env.chan_done, env.chan_done
    assert env.ctr.get(CTR_STALE_INCARNATION, 0) == 1, env.ctr
    await env.collect_all_tags()
    env.check_counters()


# RULE 18: FINAL COUNT AFTER THE STOP
@cocotb.test()
async def pipe_final_after_stop(dut):
    """A PROT NACK for one packet of a message while kh_tx takes the tag of a further packet on
    nearby cycles: the final count includes it, and the message completes once, with PROT,
    only after that packet is ACKed or has timed out and drained."""
    env = directed_env(dut, 42, cfg={"drain": 700})
    await env.start()
    drain = env.cfg["drain"]
    stops = {}
    counts = {}
    env.on_stop = lambda slot, gen: stops.setdefault((slot, gen), env.cycle)
    for step, delay in enumerate(range(0, 8)):
        slot = 2 + step
        msg = (slot, 1)
        tags = await take_tags(env, 3, "tx")
        for number, (index, gen) in enumerate(tags):
            env.launch(index, gen, OWN_MSG, 1, number + 1, 0, msg)
        await wait_departed(env, [(index, gen, 0) for index, gen in tags])
        env.answer(10, *tags[0], 0, 1, NACK_PROT)
        nack_cycle = env.cycle + 10
        env.answer(12, *tags[1], 0)
        env.answer(14, *tags[2], 0)
        await env.run_until(lambda: env.cycle >= nack_cycle + delay, 50)

        # kh_tx takes a fourth tag unless it has already seen the stop
        fourth = []
        if msg not in stops:
            env.tag_want["tx"].append(lambda i, g: fourth.append((i, g)))
            await env.step()
            assert fourth, "tag not taken"
            env.launch(*fourth[0], OWN_MSG, 1, 4, 0, msg)
        await env.run_until(lambda: msg in stops, 100)
        env.push(env.final_q, 1, {"slot": slot, "gen": 1, "count": 3 + len(fourth)})
        last = None
        if fourth:
            index, gen = fourth[0]
            left, = await wait_departed(env, [(index, gen, 0)])
            if step % 2:
                env.answer(30, index, gen, 0)
                last = left + 30
            else:
                last = left + drain
        await env.run_until(lambda: msg in env.msg_done_at, 2 * drain)
        dones = [done for done in env.msg_done if done[:2] == msg]
        assert dones == [(slot, 1, ST_PROT)], dones
        assert last is None or env.msg_done_at[msg] >= last, "message done before its packet"
        counts[msg] = 3 + len(fourth)
        dut._log.info("tag taken %d cycles after the NACK: in the final count %s", delay,
                      bool(fourth))
    await env.run(100)
    await env.collect_all_tags()
    for msg, count in counts.items():
        statuses = env.model.messages[msg]["statuses"]
        assert len(statuses) == count and ST_PROT in statuses, (msg, statuses)
    assert len(counts) > sum(count == 3 for count in counts.values()) > 0, counts
    env.check_counters()


@cocotb.test()
async def drain_nack_before_departure(dut):
    """The NACK of the last allowed copy is taken before that copy's departure report. Once the
    report arrives after the NACK, and once it waits in the departure queue behind a stream
    of answers while the NACK passes it. The packet ends with the NACK's outcome, not TIMEOUT,
    and drains from the lost first copy."""
    env = directed_env(dut, 47, cfg={"retry_limit": 2})
    await env.start()
    drain = env.cfg["drain"]
    fill = iter(range(10_000))
    cases = [(NACK_PROT, ST_PROT, False), (NACK_FAULT, ST_FAULT, False),
             (NACK_STALE, ST_OK, False), (NACK_PROT, ST_PROT, True),
             (NACK_FAULT, ST_FAULT, True)]
    for vi, (code, want, stream) in enumerate(cases):
        count = len(env.resends)
        (index, gen), = await take_tags(env, 1, "pkt")
        env.launch(index, gen, OWN_PKT, vi, 0, 0)
        first, = await wait_departed(env, [(index, gen, 0)])
        await env.run_until(lambda: len(env.resends) > count, 1000)
        if stream:
            # Stale answers on every cycle keep the departure queued until a boost
            for delay in range(2, 40):
                env.answer(delay, NUM_TRACK + next(fill) % NUM_TRACK, 0, 0)
            send_copy(env, env.resends[-1], 5)
            env.answer(9, index, gen, 1, 1, code)
        else:
            env.answer(5, index, gen, 1, 1, code)
            send_copy(env, env.resends[-1], 20)
        await wait_departed(env, [(index, gen, 1)])
        await env.run_until(lambda: len(env.chan_done) == vi + 1, 2 * drain)
        done_between(env, vi, 0, want, first + drain, first + drain + HORIZON + 64)
    await env.run(100)
    env.check_counters()


@cocotb.test()
async def mbx_full_every_copy(dut):
    """With a retry limit of 2, a mailbox packet whose two copies are both NACKed FULL was never
    enqueued and ends FULL at the second NACK. One whose first copy was lost and whose second
    is NACKed FULL ends TIMEOUT, DRAIN after the lost copy."""
    env = directed_env(dut, 48, cfg={"retry_limit": 2})
    await env.start()
    drain = env.cfg["drain"]
    env.resend_hook = lambda item: send_copy(env, item, 5)

    (index, gen), = await take_tags(env, 1, "pkt")
    env.launch(index, gen, OWN_PKT, 2, 0, 1)
    await wait_departed(env, [(index, gen, 0)])
    env.answer(10, index, gen, 0, 1, NACK_FULL)
    await wait_departed(env, [(index, gen, 1)], 1000)
    env.answer(10, index, gen, 1, 1, NACK_FULL)
    nack_at = env.cycle + 10
    await env.run_until(lambda: env.chan_done, 200)
    done_between(env, 2, 0, ST_FULL, nack_at, nack_at + 16)

    (index, gen), = await take_tags(env, 1, "pkt")
    env.launch(index, gen, OWN_PKT, 2, 1, 1)
    first, = await wait_departed(env, [(index, gen, 0)])
    await wait_departed(env, [(index, gen, 1)], 1000)
    env.answer(10, index, gen, 1, 1, NACK_FULL)
    await env.run_until(lambda: len(env.chan_done) == 2, 2 * drain)
    done_between(env, 2, 1, ST_TIMEOUT, first + drain, first + drain + HORIZON + 64)
    await env.run(100)
    env.check_counters()


def jump_time(env, cycles):
    """Move the cycle counter ahead, and the wheel's cursor with it, as if the wheel had
    walked that far with nothing due. Only a deadline that passes in the jump notices."""
    env.time0 += cycles
    env.dut.i_time.value = env.now()
    wheel = env.dut.u_wheel
    for name in ("cursor_time_r", "cursor_end_r"):
        reg = getattr(wheel, name)
        reg.value = (int(reg.value) + cycles) & 0xFFFFFFFF


@cocotb.test()
async def drain_time_wrap(dut):
    """With BACKOFF_BASE and DRAIN at 2^24 - 1, a backoff cap of 6 and a retry limit of 10,
    the first copy is lost and copies 1 to 8 are NACKed FAULT. The backoffs take the cycle
    counter about 3.2e9 cycles past the lost copy, which the tracker must forget once it is
    DRAIN old, or its time reads as ahead modulo 2^32. The time jumps to 1,000 cycles before
    each backoff deadline. The ACK of copy 9 completes the packet at once."""
    cfg = {"timeout": 600, "backoff_base": 0xFFFFFF, "backoff_max": 6, "retry_limit": 10,
           "drain": 0xFFFFFF}
    env = directed_env(dut, 49, cfg=cfg)
    await env.start()
    index, gen, first, _ = await lose_first_copy(env, 3, 0)
    for attempt in range(1, 9):
        env.answer(10, index, gen, attempt, 1, NACK_FAULT)
        nack_at = env.now() + 10
        await env.run(30)
        deadline = nack_at + (cfg["backoff_base"] << min(attempt - 1, cfg["backoff_max"]))
        jump_time(env, deadline - 1000 - env.now())
        await env.run_until(lambda: len(env.resends) == attempt + 1, 1200)
        send_copy(env, env.resends[-1], 5)
        await wait_departed(env, [(index, gen, attempt + 1)])
    assert env.now() - first > (1 << 31) + cfg["drain"], "the time did not pass 2^31 + DRAIN"
    env.answer(10, index, gen, 9)
    ack_at = env.now() + 10
    await env.run_until(lambda: env.chan_done, 2000)
    done_between(env, 3, 0, ST_OK, ack_at, ack_at + 16)
    await env.run(100)
    env.check_counters()


# STOP WHEN THE FAILURE IS DECIDED
@cocotb.test()
async def stop_at_failure(dut):
    """A message packet whose failure waits out DRAIN stops its message when the failure is
    decided, and the message completes only after the drain: once at a timer failure at the
    retry limit, once at a NACK PROT of a resent copy, whose lost first copy it drains from."""
    env = directed_env(dut, 43, cfg={"retry_limit": 2})
    await env.start()
    drain, timeout = env.cfg["drain"], env.cfg["timeout"]
    stops = {}
    env.on_stop = lambda slot, gen: stops.setdefault((slot, gen), env.cycle)
    env.resend_hook = lambda item: send_copy(env, item, 5)

    # Both copies of the first packet are lost, the second packet is ACKed
    msg = (3, 1)
    tags = await take_tags(env, 2, "tx")
    for number, (index, gen) in enumerate(tags):
        env.launch(index, gen, OWN_MSG, 1, number + 1, 0, msg)
    await wait_departed(env, [(index, gen, 0) for index, gen in tags])
    env.answer(10, *tags[1], 0)
    env.push(env.final_q, 1, {"slot": msg[0], "gen": msg[1], "count": 2})
    resent, = await wait_departed(env, [(*tags[0], 1)], timeout + 200)
    await env.run_until(lambda: msg in stops, timeout + 200)
    deadline = resent + timeout
    dut._log.info("timer failure: stop %d cycles after the deadline", stops[msg] - deadline)
    assert deadline <= stops[msg] <= deadline + RESEND_BOUND, (deadline, stops[msg])
    await env.run_until(lambda: msg in env.msg_done_at, drain + 500)
    assert env.msg_done == [(3, 1, ST_TIMEOUT)], env.msg_done
    assert env.msg_done_at[msg] >= resent + drain, "message done inside the drain"

    # The resent copy of a one-packet message is NACKed PROT
    msg = (4, 1)
    (index, gen), = await take_tags(env, 1, "tx")
    env.launch(index, gen, OWN_MSG, 1, 1, 0, msg)
    env.push(env.final_q, 1, {"slot": msg[0], "gen": msg[1], "count": 1})
    await wait_departed(env, [(index, gen, 1)], timeout + 200)
    first = env.depart_time[(index, gen, 0)][0]
    env.answer(10, index, gen, 1, 1, NACK_PROT)
    nack_at = env.cycle + 10
    await env.run_until(lambda: msg in stops, 100)
    dut._log.info("NACK PROT of a resent copy: stop %d cycles after the NACK",
                  stops[msg] - nack_at)
    assert stops[msg] - nack_at <= 16, (nack_at, stops[msg])
    await env.run_until(lambda: msg in env.msg_done_at, drain + 500)
    assert env.msg_done[-1] == (4, 1, ST_PROT), env.msg_done
    assert env.msg_done_at[msg] >= first + drain, "message done inside the drain"
    await env.run(100)
    await env.collect_all_tags()
    env.check_counters()


# CANCEL BEHIND A QUEUED ANSWER
@cocotb.test()
async def cancel_behind_answer(dut):
    """The ACK of a lost first copy waits in the answer queue behind duplicates of one stale
    index when the launcher cancels the resend. The cancel waits for that ACK, so the packet
    ends OK, and a second packet cancelled with no ACK ends TIMEOUT."""
    env = directed_env(dut, 41, cfg={"drain": 300})
    await env.start()
    tags = await take_tags(env, 2, "pkt")
    for chan, (index, gen) in enumerate(tags):
        env.launch(index, gen, OWN_PKT, 3, chan, 0)
    await env.run_until(lambda: len(env.resends) == 2, 1000)
    by_index = {item[1][0]: item for item in env.resends}
    stale = NUM_TRACK - 1
    for delay in range(1, 13):
        env.answer(delay, stale, 0, 0)
    env.answer(13, tags[0][0], tags[0][1], 0)
    cancel_copy(env, by_index[tags[0][0]], 16)
    cancel_copy(env, by_index[tags[1][0]], 16)
    waited = []

    def watch():
        issue = dut.u_pipe.u_issue
        if int(dut.i_pkt_cancel_valid.value) and int(issue.pkt_cancel_behind.value):
            waited.append(env.cycle)

    for _ in range(200):
        watch()
        await env.step()
    assert waited, "no cancel waited behind its answer"
    code, _ = chan_result(env, 3, 0)
    assert code == ST_OK, code
    code, _ = chan_result(env, 3, 1)
    assert code == ST_TIMEOUT, code
    await env.collect_all_tags()
    env.check_counters()


# SOURCE PAGE FAULT OF A RESEND
@cocotb.test()
async def src_fault_cancel(dut):
    """Resends of four message packets, all with their first copy lost, meet source page faults.
    One faults on every resend: each next resend comes BACKOFF_BASE * 2^n after its cancel,
    and the third fault fails it with SRC_FAULT at the retry limit, stopping its message at once
    and completing it DRAIN after the lost copy. One was ACKed on its first copy before the
    fault and ends OK at once. One faults once and is then sent and ACKed, and still waits
    DRAIN after the lost copy. One is fenced by a teardown before its fault, is freed with no
    completion, and its busy flag drops. The resend cap is free again at the end."""
    env = directed_env(dut, 61)
    await env.start()
    drain = env.cfg["drain"]
    stops = {}
    env.on_stop = lambda slot, gen: stops.setdefault((slot, gen), env.cycle)
    plan = {5: ("fault", 1, OWN_MSG), 6: ("acked", 1, OWN_SERVED), 7: ("once", 1, OWN_MSG),
            8: ("fenced", 4, OWN_MSG)}
    tags = await take_tags(env, len(plan), "tx")
    index_of = {}
    for (slot, (_, vi, kind)), (index, gen) in zip(plan.items(), tags):
        env.launch(index, gen, kind, vi, 0, 0, (slot, 1))
        env.push(env.final_q, 2, {"slot": slot, "gen": 1, "count": 1})
        index_of[slot] = (index, gen)
    slot_of = {index: slot for slot, (index, _) in index_of.items()}
    cancels = {}

    def react(item):
        _, (index, gen, attempt), _, _ = item
        slot = slot_of[index]
        what = plan[slot][0]
        if what == "fault" or (what == "once" and attempt == 1):
            cancel_copy(env, item, 30, fault=1)
            cancels[(slot, attempt)] = env.cycle + 30
        elif what == "once":
            send_copy(env, item, 5)
            env.answer(40, index, gen, attempt)
        elif what == "acked":
            env.answer(5, index, gen, 0)
            cancel_copy(env, item, 30, fault=1)
            cancels[(slot, attempt)] = env.cycle + 30
        elif what == "fenced":
            env.teardown_vi = 4
            cancel_copy(env, item, 30, fault=1)

    env.resend_hook = react
    await env.run_until(lambda: all((slot, 1) in env.msg_done_at for slot in (5, 6, 7)),
                        5 * drain)
    await env.run_until(lambda: not env.td_busy, drain)
    first = {slot: env.depart_time[(*index_of[slot], 0)][0] for slot in plan}

    # The model checks each resend against the backoff deadline of its fault count
    attempts = {slot: sorted(key[2] for _, key, _, _ in env.resends if slot_of[key[0]] == slot)
                for slot in plan}
    assert attempts == {5: [1, 2, 3], 6: [1], 7: [1, 2], 8: [1]}, attempts
    assert env.msg_done_at[(5, 1)] >= first[5] + drain
    assert (5, 1) in stops and stops[(5, 1)] - cancels[(5, 3)] <= 16, (stops, cancels)
    assert (6, 1) not in stops and env.msg_done_at[(6, 1)] - cancels[(6, 1)] <= 16
    assert env.msg_done_at[(7, 1)] >= first[7] + drain
    assert (8, 1) not in env.msg_done_at
    done = {(slot, gen): status for slot, gen, status in env.msg_done}
    assert done == {(5, 1): ST_SRC_FAULT, (6, 1): ST_OK, (7, 1): ST_OK}, done
    assert int(dut.u_pipe.u_issue.resend_out_r.value) == 0
    await env.run(100)
    await env.collect_all_tags()
    env.check_counters()


# STALE_ANSWER
@cocotb.test()
async def stale_answers_only(dut):
    """A READ_REQ loses its only copy while kh_rx closes its chunk and the final count completes
    the read. With RETRY_LIMIT 1 its timer expiry fails it with TIMEOUT and finds the record
    done, and a second chunk completion of the closed read finds it done too. Neither event is
    an answer, so STALE_ANSWER stays at zero. An ACK of an older generation of the entry then
    counts once."""
    env = directed_env(dut, 63, cfg={"retry_limit": 1})
    await env.start()
    slot = 9
    (index, gen), = await take_tags(env, 1, "tx")
    env.launch(index, gen, OWN_CHUNK, 1, 3, 0, (slot, 1))
    first, = await wait_departed(env, [(index, gen, 0)])
    env.push(env.chunk_q, 5, {"slot": slot, "gen": 1, "status": ST_OK})
    env.push(env.final_q, 10, {"slot": slot, "gen": 1, "count": 1})
    await env.run_until(lambda: (slot, 1) in env.msg_done_at, 200)
    await env.run(first + env.cfg["timeout"] + 200 - env.cycle)
    assert not env.resends, env.resends
    assert env.ctr.get(CTR_STALE_ANSWER, 0) == 0, "the timer expiry counted as a stale answer"
    env.push(env.chunk_q, 1, {"slot": slot, "gen": 1, "status": ST_OK})
    await env.run(50)
    assert env.ctr.get(CTR_STALE_ANSWER, 0) == 0, "a chunk completion counted as a stale answer"
    env.answer(1, index, (gen - 1) & 0xFFFF, 0)
    await env.run(50)
    assert env.ctr.get(CTR_STALE_ANSWER, 0) == 1, env.ctr
    await env.collect_all_tags()
    env.check_counters()


# CANCELLED READ_REQ
@cocotb.test()
async def read_req_cancel_quiet(dut):
    """READ_REQ A0 of a live read loses its ACK while its chunk closes OK, and the read's second
    READ_REQ A1 opens a later chunk on the same read-table index. kh_tx cancels A0's resend. The
    entry ends with TIMEOUT after the drain and posts an abort naming its own chunk generation,
    but the read is neither stopped nor failed: A1 is ACKed, its chunk closes OK and the read
    completes OK."""
    env = directed_env(dut, 64)
    await env.start()
    slot, drain = 11, env.cfg["drain"]
    first_gen, later_gen = 0x1234, 0x1235
    (a0, a0_gen), = await take_tags(env, 1, "tx")
    env.launch(a0, a0_gen, OWN_CHUNK, 1, first_gen << 8 | 3, 0, (slot, 1))
    depart, = await wait_departed(env, [(a0, a0_gen, 0)])
    env.push(env.chunk_q, 5, {"slot": slot, "gen": 1, "status": ST_OK})
    (a1, a1_gen), = await take_tags(env, 1, "tx")
    env.launch(a1, a1_gen, OWN_CHUNK, 1, later_gen << 8 | 3, 0, (slot, 1))
    await wait_departed(env, [(a1, a1_gen, 0)])
    env.answer(10, a1, a1_gen, 0)
    env.push(env.final_q, 2, {"slot": slot, "gen": 1, "count": 2})

    await env.run_until(lambda: any(key[0] == a0 for _, key, _, _ in env.resends), env.cfg["timeout"] + 200)
    item = next(item for item in env.resends if item[1][0] == a0)
    cancel_copy(env, item, 3)
    await env.run_until(lambda: env.aborts or env.msg_stop, drain + 500)
    assert not env.msg_stop, f"the cancel stopped the read: {env.msg_stop}"
    assert depart + drain <= env.aborts[0][0], f"abort at {env.aborts[0][0]} before the drain end"
    assert [item[1:] for item in env.aborts] == [(3, first_gen, slot, 1, ST_TIMEOUT)], env.aborts
    env.push(env.chunk_q, 5, {"slot": slot, "gen": 1, "status": ST_OK})
    await env.run_until(lambda: (slot, 1) in env.msg_done_at, 300)
    assert env.msg_done == [(slot, 1, ST_OK)], env.msg_done
    await env.run(100)
    await env.collect_all_tags()
    env.check_counters()
