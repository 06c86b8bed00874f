"""Directed case of kh_rel: resends of one VC held without credits while the other VC falls due."""

import cocotb

from rel_model import ECC_RAM_REL_PARK, ECC_RPT, OWN_PKT, OWN_SERVED, ST_OK, TAG, unpack
from tb_rel import NUM_MSG, NUM_TRACK
from tb_rel_cases import directed_env, send_copy, take_tags

HELD = 30  # VC0 packets whose copies are held, more than the 24 resends one VC can have out
SERVED = 4
WINDOW = 64  # a resend is requested within 64 cycles of its deadline
PER_PACKET = 18  # and up to 18 cycles later for each packet due in the same 32 cycles


def vc1_late(env, served):
    """Served resends requested outside their window, or missing, as (index, deadline, time)."""
    timeout = env.cfg["timeout"]
    due = {index: env.depart_time[(index, gen, 0)][0] + timeout for index, gen in served}
    held_due = [env.depart_time[key][0] + timeout for key in env.depart_time if key[2] == 0]
    late = []
    for index, deadline in due.items():
        others = sum(1 for other in held_due if abs(other - deadline) < 32) - 1
        limit = deadline + WINDOW + PER_PACKET * others
        got = env.resent_at.get(index)
        if got is None or got > limit:
            late.append((index, deadline, got))
    return late


async def release_hold(env, finished):
    """Send a copy of each resend as it is requested and ACK it once it has left, until finished(acked)."""
    sent = set()
    acked = set()
    while not finished(acked):
        for item in env.resends:
            key = item[1]
            if key not in sent:
                sent.add(key)
                send_copy(env, item, 5)
        for key in list(sent):
            if key in env.depart_time and key[:2] not in acked:
                acked.add(key[:2])
                env.answer(10, *key)
        assert env.cycle < 20_000, f"packets left unfinished: {len(env.chan_done)} channels done"
        await env.step()


async def cap_env(dut, seed):
    """A started directed bench that records the time of each first resend request."""
    env = directed_env(dut, seed)
    env.slack = None
    env.resent_at = {}
    await env.start()

    def record(item):
        _, (index, _, attempt), _, _ = item
        if attempt == 1:
            env.resent_at.setdefault(index, env.now())

    env.resend_hook = record
    return env


@cocotb.test()
async def resend_cap_per_vc(dut):
    """Thirty packetizer packets (VC0) time out while the testbench withholds every departure of
    their resends, as a VC0 without credits would. Four served READ_RESP packets (VC1) launched
    400 cycles later then time out, and each of their resends must be requested within its
    window. The VC0 copies then leave, every copy is ACKed, and every packet ends OK."""
    env = await cap_env(dut, 81)
    timeout = env.cfg["timeout"]

    # VC0 packets, copies held
    held = await take_tags(env, HELD, "pkt")
    for number, (index, gen) in enumerate(held):
        env.launch(index, gen, OWN_PKT, number // 4, number % 4)
    await env.run(400)

    # VC1 packets
    served = await take_tags(env, SERVED, "tx")
    for job, (index, gen) in enumerate(served):
        env.launch(index, gen, OWN_SERVED, 1, 1, 0, (NUM_MSG + job, 1))
    await env.run(20)
    last_due = max(env.depart_time[(index, gen, 0)][0] for index, gen in served) + timeout
    await env.run(last_due + WINDOW + PER_PACKET * (SERVED + HELD) - env.cycle)

    late = vc1_late(env, served)
    vc0_out = sum(1 for item in env.resends if item[1][0] in dict(held))
    delays = [env.resent_at.get(index, -1) - env.depart_time[(index, gen, 0)][0] - timeout
              for index, gen in served]
    dut._log.info("VC1 resend delays %s with %d VC0 resends out", delays, vc0_out)
    assert not late, f"VC1 resends late or missing (index, deadline, requested): {late}, " \
        f"with {vc0_out} VC0 resends out"

    # Hold ends
    keys = set(held + served)
    await release_hold(env, lambda acked: len(env.chan_done) >= HELD and len(acked) >= len(keys))
    codes = {code for _, code, _ in env.chan_done}
    assert codes == {ST_OK}, env.chan_done
    assert all(unpack(TAG, item[2]["tag"])["attempt"] == 1 for item in env.resends)
    await env.run(100)
    env.check_counters()



@cocotb.test()
async def resend_cap_due_order(dut):
    """Forty packetizer packets (VC0) are launched 16 cycles apart and every copy is lost. The
    testbench withholds the departures of their resends until all forty have fallen due, so 24
    resends fill the VC0 cap and the others wait. It then lets one resend leave every 30 cycles.
    A packet whose deadline is at least one wheel slot (32 cycles) before another's must have
    its resend requested first, and every packet ends OK."""
    env = await cap_env(dut, 83)
    timeout = env.cfg["timeout"]
    count = 40
    tags = []
    for number in range(count):
        got = await take_tags(env, 1, "pkt")
        index, gen = got[0]
        env.launch(index, gen, OWN_PKT, number // 4, number % 4)
        tags.append((index, gen))
        await env.run(16)
    await env.run_until(lambda: all((index, gen, 0) in env.depart_time for index, gen in tags), 100)
    due = {index: env.depart_time[(index, gen, 0)][0] + timeout for index, gen in tags}
    await env.run(max(due.values()) + 200 - env.cycle)
    assert len(env.resends) == 24, f"{len(env.resends)} resends out with the copies held"

    # One resend leaves every 30 cycles
    sent = set()
    acked = set()
    while len(env.chan_done) < count:
        waiting = [item for item in env.resends if item[1] not in sent]
        if waiting and env.cycle % 30 == 0:
            item = waiting[0]
            sent.add(item[1])
            send_copy(env, item, 5)
        for key in list(sent):
            if key in env.depart_time and key[:2] not in acked:
                acked.add(key[:2])
                env.answer(10, *key)
        assert env.cycle < 30_000, f"packets left unfinished: {len(env.chan_done)} channels done"
        await env.step()

    order = sorted(due, key=lambda index: due[index])
    swapped = [(early, late) for early in order for late in order
               if due[early] + 32 <= due[late] and env.resent_at[early] > env.resent_at[late]]
    dut._log.info("resends requested %d to %d cycles after their deadlines",
                  min(env.resent_at[i] - due[i] for i in due), max(env.resent_at[i] - due[i] for i in due))
    assert not swapped, "VC0 resends out of due order (earlier, later): " \
        f"{[(e, due[e], env.resent_at[e], l, due[l], env.resent_at[l]) for e, l in swapped[:5]]}"
    codes = {code for _, code, _ in env.chan_done}
    assert codes == {ST_OK}, env.chan_done
    await env.run(100)
    env.check_counters()


@cocotb.test()
async def park_ecc_double(dut):
    """The held VC0 copies of resend_cap_per_vc with no VC1 packets, so six due resends wait in
    the VC0 parked list, four of them in its RAM. Two bits are flipped in the RAM word of the
    last one. When the copies are let go, that word is dropped and reported once with
    ECC_RAM_REL_PARK and its list slot, the listed entries are offered again, and every packet
    is still resent exactly once and ends OK."""
    env = await cap_env(dut, 84)
    timeout = env.cfg["timeout"]
    lost = []
    sample = env.sample_outputs

    def sample_ecc():
        sample()
        rpt = unpack(ECC_RPT, int(dut.o_ecc.value))
        if rpt["uncorrected"]:
            lost.append((rpt["ram"], rpt["index"], rpt["uncorrected"]))

    env.sample_outputs = sample_ecc
    held = await take_tags(env, HELD, "pkt")
    for number, (index, gen) in enumerate(held):
        env.launch(index, gen, OWN_PKT, number // 4, number % 4)
    await env.run_until(lambda: all((index, gen, 0) in env.depart_time for index, gen in held), 200)
    last_due = max(env.depart_time[(index, gen, 0)][0] for index, gen in held) + timeout
    await env.run(last_due + 200 - env.cycle)
    assert len(env.resends) == 24, f"{len(env.resends)} resends out with the copies held"
    fifo = dut.u_pipe.u_issue.u_park.g_park[0].u_park
    assert int(fifo.count_r.value) == HELD - 24, int(fifo.count_r.value)
    slot = (int(fifo.wr_ptr_r.value) - 1) % NUM_TRACK
    word = fifo.u_ram.g_behav.mem_r[slot]
    word.value = int(word.value) ^ (1 << 1) ^ (1 << 7)

    # Hold ends
    await release_hold(env, lambda acked: len(env.chan_done) >= HELD)
    assert lost == [(ECC_RAM_REL_PARK, slot, 1)], lost
    keys = sorted(item[1] for item in env.resends)
    assert keys == sorted((index, gen, 1) for index, gen in held), keys
    codes = {code for _, code, _ in env.chan_done}
    assert codes == {ST_OK}, env.chan_done
    await env.run(100)
    env.check_counters()


@cocotb.test()
async def park_teardown(dut):
    """The held VC0 copies of resend_cap_per_vc with no VC1 packets, so six resends wait in the
    VC0 parked list and VC0 never has room. The two packets of VI 7 are launched 100 cycles
    after the others, so they are among them, and VI 7 is torn down. Its parked entries are fenced, drain from their lost first copies
    and are freed without a resend, so its busy flag drops within 200 cycles after DRAIN from
    those copies while every VC0 copy is still held. The copies then go, and every other packet
    ends OK."""
    env = await cap_env(dut, 85)
    timeout = env.cfg["timeout"]
    drain = env.cfg["drain"]
    held = await take_tags(env, HELD, "pkt")
    for number, (index, gen) in enumerate(held):
        if number == 28:
            await env.run(100)
        env.launch(index, gen, OWN_PKT, number // 4, number % 4)
    await env.run_until(lambda: all((index, gen, 0) in env.depart_time for index, gen in held), 200)
    last_due = max(env.depart_time[(index, gen, 0)][0] for index, gen in held) + timeout
    await env.run(last_due + 200 - env.cycle)
    assert len(env.resends) == 24, f"{len(env.resends)} resends out with the copies held"
    torn = [key for number, key in enumerate(held) if number // 4 == 7]
    assert not {item[1][:2] for item in env.resends} & set(torn), "a resend of VI 7 was out"
    env.teardown_vi = 7
    await env.run(2)
    assert env.td_busy, "the teardown of VI 7 was not busy"
    end = max(env.depart_time[(index, gen, 0)][0] for index, gen in torn) + drain + 200
    await env.run_until(lambda: not env.td_busy, end - env.cycle)
    assert not {item[1][:2] for item in env.resends} & set(torn), "a fenced entry was resent"

    # Hold ends
    await release_hold(env, lambda acked: len(env.chan_done) >= HELD - len(torn))
    codes = {code for _, code, _ in env.chan_done}
    assert codes == {ST_OK}, env.chan_done
    await env.run(100)
    env.check_counters()
