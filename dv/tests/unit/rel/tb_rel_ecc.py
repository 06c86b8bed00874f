"""SECDED errors in kh_rel: per-VI live counts, tracking words and message records."""

import cocotb

from rel_model import (ECC_RAM_REL_DEPART, ECC_RAM_REL_FREE, ECC_RAM_REL_MSG, ECC_RAM_REL_NEXT,
                       ECC_RAM_REL_PATH, ECC_RAM_REL_TRACK, ECC_RAM_REL_VI, ECC_RPT, NACK_FAULT, OWN_MSG, OWN_PKT, ST_ECC, ST_OK,
                       ST_TIMEOUT, TAG, TEARDOWN, pack, unpack)
from tb_rel import NUM_TRACK, NUM_VI, RESEND_BOUND, Env, FullLoad, drain_load, pkt_traffic

BUSY_LATENCY = 16  # an answer driven into kh_rel has freed its entry and cleared busy by then
COUNT_RAMS = ("u_launched", "u_freed", "u_launched_td", "u_freed_td")


class EccEnv(Env):
    """Env with the ECC report sampled and a teardown that may carry the ecc bit."""

    def __init__(self, dut, seed, **kwargs):
        super().__init__(dut, seed, **kwargs)
        self.backpressure = 0.0
        self.cancel_share = 0.0
        self.reports = []  # (cycle, report) of every cycle with a count
        self.teardown_ecc = False
        self.departed = []
        self.on_depart = lambda index, gen, attempt: self.departed.append((index, gen, attempt))

    def sample_outputs(self):
        super().sample_outputs()
        rpt = unpack(ECC_RPT, int(self.dut.o_ecc.value))
        if rpt["corrected"] or rpt["uncorrected"]:
            self.reports.append((self.cycle, rpt))

    def drive_inputs(self):
        vi = self.teardown_vi
        super().drive_inputs()
        if vi is not None and self.teardown_ecc:
            self.dut.i_teardown.value = pack(TEARDOWN, {"ecc": 1, "valid": 1, "vi": vi})
            self.teardown_ecc = False

    def totals(self):
        return (sum(r["corrected"] for _, r in self.reports),
                sum(r["uncorrected"] for _, r in self.reports))


def flip(dut, ram, vi, bits):
    """Flip code bits of one word in the behavioural array behind a count RAM."""
    word = getattr(dut.u_pipe.u_count, ram).u_ram.g_behav.mem_r[vi]
    value = int(word.value)
    for bit in bits:
        value ^= 1 << bit
    word.value = value


def launch_on(env, vi, slot, count, out):
    """Queue count message packets of one VI, one tag per cycle as the offers allow."""
    for _ in range(count):
        def take(index, gen):
            env.launch(index, gen, OWN_MSG, vi, len(out), msg=(slot, 1), delay=1)
            out.append((index, gen))
        env.tag_want["pkt"].append(take)


async def launch_wait(env, vi, slot, count):
    out = []
    launch_on(env, vi, slot, count, out)
    await env.run_until(lambda: len(out) == count and not env.launch_q and not env.depart_q,
                        100 + 2 * count)
    await env.run(2)
    return out


def ack_all(env, entries, spacing=1, start=4):
    """ACK the first copy of each entry, one per spacing cycles."""
    for n, (index, gen) in enumerate(entries):
        env.answer(start + n * spacing, index, gen, 0)


async def watch_busy(env, pending, limit=4000):
    """Busy stays up while the model has an undecided entry in pending(), and drops within
    BUSY_LATENCY cycles of the last one being decided."""
    clear_at = None
    start = env.cycle
    await env.run(2)
    while True:
        left = pending()
        if left:
            clear_at = None
            assert env.td_busy, f"busy dropped at cycle {env.cycle} with {len(left)} entries left"
        elif clear_at is None:
            clear_at = env.cycle
        if clear_at is not None and not env.td_busy:
            return env.cycle - clear_at
        assert clear_at is None or env.cycle - clear_at <= BUSY_LATENCY, \
            f"busy still up {BUSY_LATENCY} cycles after the last entry was decided"
        assert env.cycle - start < limit, "watchdog: teardown did not finish"
        await env.step()


async def finish(env):
    await env.run(200)
    await env.collect_all_tags()
    env.check_counters()


# TESTS
@cocotb.test()
async def count_after_reset(dut):
    """Launches of one VI from the first cycle after reset, the first ones freeing at once, and
    a teardown a few cycles in. Busy follows the model's open entries of the VI."""
    env = EccEnv(dut, seed=40)
    await env.start()
    entries = []
    launch_on(env, 2, 1, 6, entries)
    await env.run(4)
    env.teardown_vi = 2
    await env.run_until(lambda: len(entries) == 6 and not env.launch_q, 100)
    ack_all(env, entries[:3], spacing=1, start=1)
    ack_all(env, entries[3:], spacing=9, start=NUM_VI)
    await watch_busy(env, lambda: env.model.open_entries(2))
    assert env.totals() == (0, 0), f"ECC reports {env.reports}"
    await finish(env)


@cocotb.test()
async def count_back_to_back(dut):
    """Launches and frees of one VI on every cycle, often in the same cycle, then a teardown
    that meets them. Busy follows the model's open entries of the VI."""
    env = EccEnv(dut, seed=41)
    await env.start()
    for round_ in range(3):
        vi = 9 + round_
        launched = []
        acked = 0
        cycles = 0
        launch_on(env, vi, 3 + round_, 120, launched)
        # Each entry is ACKed 12 cycles after its copy left, so frees of the VI run beside
        # its launches. The teardown comes in the middle of the stream, with no answer in
        # flight, because the model fences at the teardown and the tracker a few cycles on.
        while len(launched) < 120 or env.launch_q:
            while acked < len(env.departed) and not 40 <= cycles <= 62:
                index, gen, attempt = env.departed[acked]
                env.answer(12, index, gen, attempt)
                acked += 1
            if cycles == 60:
                env.teardown_vi = vi
            cycles += 1
            await env.step()
        assert env.ctr.get(12, 0) > 0
        while acked < len(env.departed) or env.depart_q:
            if acked < len(env.departed):
                index, gen, attempt = env.departed[acked]
                env.answer(12, index, gen, attempt)
                acked += 1
            await env.step()
        await watch_busy(env, lambda vi=vi: env.model.open_entries(vi))
        env.departed.clear()
    assert env.totals() == (0, 0), f"ECC reports {env.reports}"
    await finish(env)


@cocotb.test()
async def count_ecc_single(dut):
    """One flipped bit in each count RAM of a VI is corrected and counted once, and the
    teardown still ends when the VI's last entry is freed."""
    env = EccEnv(dut, seed=42)
    await env.start()
    vi = 5
    entries = await launch_wait(env, vi, 1, 6)
    flip(dut, "u_launched", vi, [3])
    flip(dut, "u_freed", vi, [1])
    entries += await launch_wait(env, vi, 1, 1)
    ack_all(env, entries[:1])
    await env.run(30)
    flip(dut, "u_launched_td", vi, [0])
    flip(dut, "u_freed_td", vi, [6])
    env.teardown_vi = vi
    ack_all(env, entries[1:], spacing=5, start=30)
    await watch_busy(env, lambda: env.model.open_entries(vi))
    assert env.totals() == (4, 0), f"ECC reports {env.reports}"
    assert all(r["ram"] == 0 and not r["disable_vi"] for _, r in env.reports)
    await finish(env)


@cocotb.test()
async def count_ecc_double(dut):
    """Two flipped bits in a count word: reported with the RAM code and VI, the VI is torn
    down with ecc set, and busy holds until every entry live at the teardown is freed."""
    env = EccEnv(dut, seed=43)
    await env.start()
    vi, other = 6, 7
    mine = await launch_wait(env, vi, 1, 5)
    theirs = await launch_wait(env, other, 2, 4)
    flip(dut, "u_launched", vi, [2, 7])
    mine += await launch_wait(env, vi, 1, 1)
    bad = [r for _, r in env.reports if r["uncorrected"]]
    assert len(bad) == 1, f"ECC reports {env.reports}"
    assert (bad[0]["ram"], bad[0]["index"], bad[0]["disable_vi"]) == (ECC_RAM_REL_VI, vi, 1)

    # kh_err answers the report with a teardown that has ecc set
    env.teardown_vi = vi
    env.teardown_ecc = True
    await env.step()
    at_teardown = list(env.model.open_entries())
    ack_all(env, mine, spacing=4, start=10)
    ack_all(env, theirs, spacing=4, start=200)
    await watch_busy(env, lambda: [e for e in at_teardown if e.expect is None])

    # The count of the VI stays lost, and a later teardown waits the same way
    again = await launch_wait(env, vi, 1, 3)
    env.teardown_vi = vi
    await env.step()
    at_teardown = list(env.model.open_entries())
    ack_all(env, again, spacing=6, start=10)
    await watch_busy(env, lambda: [e for e in at_teardown if e.expect is None])
    assert env.totals() == (0, 1), f"ECC reports {env.reports}"
    await finish(env)


@cocotb.test()
async def count_ecc_teardown_copy(dut):
    """Two flipped bits in the teardown copy: reported without disable_vi, and the busy flag
    waits for every entry live at the teardown."""
    env = EccEnv(dut, seed=44)
    await env.start()
    vi, other = 8, 12
    mine = await launch_wait(env, vi, 1, 3)
    theirs = await launch_wait(env, other, 2, 3)
    flip(dut, "u_freed_td", vi, [0, 5])
    env.teardown_vi = vi
    await env.step()
    at_teardown = list(env.model.open_entries())
    ack_all(env, mine, spacing=4, start=10)
    ack_all(env, theirs, spacing=4, start=120)
    await watch_busy(env, lambda: [e for e in at_teardown if e.expect is None])
    bad = [r for _, r in env.reports if r["uncorrected"]]
    assert len(bad) == 1, f"ECC reports {env.reports}"
    assert (bad[0]["ram"], bad[0]["index"], bad[0]["disable_vi"]) == (ECC_RAM_REL_VI, vi, 0)

    # The copy is rewritten by the next launch, so the next teardown counts again
    more = await launch_wait(env, vi, 1, 2)
    env.teardown_vi = vi
    ack_all(env, more, spacing=4, start=10)
    await watch_busy(env, lambda: env.model.open_entries(vi))
    assert env.totals() == (0, 1), f"ECC reports {env.reports}"
    await finish(env)


# TRACKING WORDS AND MESSAGE RECORDS
def flip_store(dut, ram, index, bits):
    """Flip code bits of one word in the behavioural array behind a tracking or record RAM."""
    word = getattr(dut.u_pipe.u_stages.u_store, ram).u_ram.g_behav.mem_r[index]
    value = int(word.value)
    for bit in bits:
        value ^= 1 << bit
    word.value = value


async def launch_pkts(env, vi, chans, mbx=0):
    """One packetizer packet per channel, waited for until every first copy has left."""
    out = []
    for chan in chans:
        def take(index, gen, chan=chan):
            env.launch(index, gen, OWN_PKT, vi, chan, mbx=mbx, delay=1)
            out.append((index, gen))
        env.tag_want["pkt"].append(take)
    await env.run_until(lambda: len(out) == len(chans) and not env.launch_q and not env.depart_q,
                        100)
    await env.run(2)
    return out


def uncorrected_reports(env):
    return [(r["ram"], r["index"], r["disable_vi"]) for _, r in env.reports if r["uncorrected"]]


async def resend_departed(env, index, gen, limit=1500):
    """Wait for the second copy of an entry to leave, then ACK it."""
    await env.run_until(lambda: (index, gen, 1) in env.departed, limit)
    env.answer(4, index, gen, 1)


@cocotb.test()
async def track_ecc_single(dut):
    """One flipped bit in a static word, a dynamic word and a message record: each read is
    corrected and counted, and every packet and message ends as the model says. A bad owner copy
    is not read while its static word is good, so it reports nothing."""
    env = EccEnv(dut, seed=45)
    await env.start()
    pkts = await launch_pkts(env, 3, [0, 1, 2])
    msg = await launch_wait(env, 1, 4, 2)

    flip_store(dut, "u_static_ram", pkts[0][0], [5])
    flip_store(dut, "u_owner_ram", pkts[1][0], [3])
    ack_all(env, pkts[:2], spacing=3, start=2)
    env.answer(2, *pkts[2], 0, nack=1, code=NACK_FAULT)
    await env.run(12)
    flip_store(dut, "u_dyn_ram", pkts[2][0], [7])

    env.answer(2, *msg[0], 0)
    await env.run(20)
    flip_store(dut, "u_msg_ram", 4, [2])
    env.answer(2, *msg[1], 0)
    env.push(env.final_q, 20, {"slot": 4, "gen": 1, "count": 2})
    await resend_departed(env, *pkts[2])
    await env.run_until(lambda: env.msg_done, 500)

    corrected, uncorrected = env.totals()
    assert uncorrected == 0 and corrected >= 3, f"ECC reports {env.reports}"
    assert env.msg_done == [(4, 1, ST_OK)], env.msg_done
    assert all(code == ST_OK for _, code, _ in env.chan_done), env.chan_done
    await finish(env)
    assert len(env.chan_done) == 3


@cocotb.test()
async def track_ecc_double(dut):
    """Two flipped bits in a static word, in a dynamic word and in a message packet's static
    word. Each is reported once with ECC_RAM_REL_TRACK and its index, the packet fails with ECC
    after DRAIN from the failure, its channel or message ends with ECC, and every index comes
    back to the free list."""
    env = EccEnv(dut, seed=46)
    await env.start()
    pkts = await launch_pkts(env, 3, [0, 1, 2])
    msg = await launch_wait(env, 1, 5, 4)
    (a_idx, a_gen), (b_idx, b_gen), (c_idx, c_gen) = pkts

    # Static word lost, owner copy corrected
    flip_store(dut, "u_static_ram", a_idx, [1, 9])
    flip_store(dut, "u_owner_ram", a_idx, [4])
    env.model.track_lost(a_idx)
    env.answer(2, a_idx, a_gen, 0)
    env.answer(3, b_idx, b_gen, 0)

    # Dynamic word lost while the entry backs off
    env.answer(2, c_idx, c_gen, 0, nack=1, code=NACK_FAULT)
    await env.run(12)
    flip_store(dut, "u_dyn_ram", c_idx, [0, 30])
    env.model.track_lost(c_idx, "dynamic")
    env.answer(2, c_idx, c_gen, 0)

    # A message packet lost: the message stops and ends with ECC
    flip_store(dut, "u_static_ram", msg[1][0], [2, 40])
    env.model.track_lost(msg[1][0])
    ack_all(env, msg, spacing=2, start=2)
    env.push(env.final_q, 20, {"slot": 5, "gen": 1, "count": 4})
    await env.run_until(lambda: env.msg_done, 2000)

    bad = uncorrected_reports(env)
    want = [(ECC_RAM_REL_TRACK, a_idx, 0), (ECC_RAM_REL_TRACK, c_idx, 0),
            (ECC_RAM_REL_TRACK, msg[1][0], 0)]
    assert bad == want, f"ECC reports {env.reports}"
    # The owner copy stands in for the static word at every later read of the entry
    corrected, uncorrected = env.totals()
    assert uncorrected == 3 and corrected >= 1, f"ECC reports {env.reports}"
    assert env.msg_done == [(5, 1, env.model.msg_status((5, 1)))], env.msg_done
    assert env.msg_done[0][2] == ST_ECC
    assert env.msg_stop == [(5, 1)], env.msg_stop
    await finish(env)
    codes = sorted((key[1], code) for key, code, _ in env.chan_done)
    assert codes == [(0, ST_ECC), (1, ST_OK), (2, ST_ECC)], codes


@cocotb.test()
async def track_ecc_resend(dut):
    """A static word lost while the entry's resend has not left: the late ACK that finds it is
    stale, and the packet ends with ECC no earlier than DRAIN after the resend leaves. A dynamic
    word lost while a resend waits: the entry drains from the failure, and the resend that
    leaves later moves the end of the drain."""
    env = EccEnv(dut, seed=55)
    env.expire_share = 0.0
    await env.start()
    (wait_idx, wait_gen), (lost_idx, lost_gen) = await launch_pkts(env, 4, [0, 1])
    held = {}
    resend = env.on_resend
    env.on_resend = lambda port, fields: held.setdefault(unpack(TAG, fields["tag"])["index"],
                                                         (port, fields))
    await env.run_until(lambda: len(held) == 2, 1500)

    # Static word lost: the launcher takes the resend, and the late ACK comes before it leaves
    flip_store(dut, "u_static_ram", wait_idx, [6, 20])
    env.model.track_lost(wait_idx)
    resend(*held[wait_idx])
    env.answer(1, wait_idx, wait_gen, 0)

    # Dynamic word lost: the failure drains from now, and the resend leaves 300 cycles later
    env.model.resend(lost_idx, lost_gen, 1, held[lost_idx][1]["avoid_path"], env.now(), env.slack)
    flip_store(dut, "u_dyn_ram", lost_idx, [3, 8])
    env.model.track_lost(lost_idx, "dynamic")
    env.answer(1, lost_idx, lost_gen, 0)
    fields = {"tag": held[lost_idx][1]["tag"], "first": 0, "path": 0,
              "owner": held[lost_idx][1]["owner"], "vi": 4}
    env.push(env.launch_q, 300, (fields, lambda t: env.push(env.depart_q, 2,
                                                            (lost_idx, lost_gen, 1, 0))))
    await env.run_until(lambda: len(env.chan_done) == 2, 3000)
    bad = sorted(uncorrected_reports(env))
    assert bad == sorted([(ECC_RAM_REL_TRACK, wait_idx, 0), (ECC_RAM_REL_TRACK, lost_idx, 0)]), \
        f"ECC reports {env.reports}"
    assert sorted(code for _, code, _ in env.chan_done) == [ST_ECC, ST_ECC], env.chan_done
    await finish(env)


@cocotb.test()
async def drain_ecc_resend_late(dut):
    """A dynamic word lost while the entry's resend waits in its launcher for longer than
    DRAIN, as an RDMA WRITE resend does whose source re-read faults and backs off. The ECC
    drain does not end while the resend is out. One resend leaves 2 * DRAIN after the loss and
    its channel ends ECC no earlier than DRAIN after it. The other is cancelled then and its
    channel ends ECC within 100 cycles of the cancel."""
    env = EccEnv(dut, seed=56)
    env.expire_share = 0.0
    await env.start()
    drain = env.cfg["drain"]
    (left_idx, left_gen), (gone_idx, gone_gen) = await launch_pkts(env, 5, [0, 1])
    held = {}
    env.on_resend = lambda port, fields: held.setdefault(unpack(TAG, fields["tag"])["index"],
                                                         (port, fields))
    await env.run_until(lambda: len(held) == 2, 1500)
    for index, gen in ((left_idx, left_gen), (gone_idx, gone_gen)):
        env.model.resend(index, gen, 1, held[index][1]["avoid_path"], env.now(), env.slack)
        flip_store(dut, "u_dyn_ram", index, [3, 8])
        env.model.track_lost(index, "dynamic")
        env.answer(1, index, gen, 0)
        await env.run(8)

    fields = {"tag": held[left_idx][1]["tag"], "first": 0, "path": 0,
              "owner": held[left_idx][1]["owner"], "vi": 5}
    env.push(env.launch_q, 2 * drain, (fields, lambda t: env.push(env.depart_q, 2,
                                                                  (left_idx, left_gen, 1, 0))))
    env.push(env.cancel_q[held[gone_idx][0]], 2 * drain, (gone_idx, gone_gen, 1, 0))
    cancel_at = env.now() + 2 * drain
    await env.run_until(lambda: len(env.chan_done) == 2, 4 * drain)
    done = {key: entry for key, _, entry in env.chan_done}
    assert [code for _, code, _ in env.chan_done] == [ST_ECC, ST_ECC], env.chan_done
    assert (left_idx, left_gen, 1) in env.depart_time, "completion before the resend left"
    left = env.depart_time[(left_idx, left_gen, 1)][0]
    assert done[(5, 0)].done_time >= left + drain, \
        f"completion at {done[(5, 0)].done_time}, copy left at {left}"
    assert cancel_at <= done[(5, 1)].done_time <= cancel_at + 100, \
        f"completion at {done[(5, 1)].done_time}, cancel at {cancel_at}"
    await finish(env)


@cocotb.test()
async def drain_ecc_double(dut):
    """Two flipped bits in the dynamic word of a packet that waits out its drain after its
    resend was ACKed, found by a duplicate of that ACK. The duplicate is stale, the packet fails
    with ECC no earlier than DRAIN after the read, and one report names the entry."""
    env = EccEnv(dut, seed=56, cfg={"drain": 3000})
    env.expire_share = 0.0
    await env.start()
    drain = env.cfg["drain"]
    (index, gen), = await launch_pkts(env, 2, [0])
    await resend_departed(env, index, gen)
    await env.run(100)
    entry = env.model.live[index]
    assert entry.draining and entry.expect[0] == ST_OK, "the packet is not draining"
    flip_store(dut, "u_dyn_ram", index, [5, 17])
    env.model.track_lost(index, "dynamic")
    env.answer(2, index, gen, 1)
    read_at = env.now() + 2
    await env.run_until(lambda: env.chan_done, 2 * drain)
    (_, code, entry), = env.chan_done
    assert code == ST_ECC and entry.done_time >= read_at + drain, (code, entry.done_time, read_at)
    assert uncorrected_reports(env) == [(ECC_RAM_REL_TRACK, index, 0)], f"ECC reports {env.reports}"
    await finish(env)


@cocotb.test()
async def msg_ecc_double(dut):
    """Two flipped bits in an open message's record, one in its generation copy. The record is
    reported once with ECC_RAM_REL_MSG, rebuilt as poisoned with one stop, and the message ends
    once with ECC after its last packet is answered. The slot then takes a new generation."""
    env = EccEnv(dut, seed=47)
    await env.start()
    slot = 6
    msg = await launch_wait(env, 1, slot, 4)
    entries = [env.model.live[index] for index, _ in msg]
    env.answer(2, *msg[0], 0)
    await env.run(20)
    flip_store(dut, "u_msg_ram", slot, [0, 11])
    flip_store(dut, "u_msg_tag_ram", slot, [2])
    env.model.msg_lost((slot, 1))
    env.answer(2, *msg[1], 0)
    env.answer(100, *msg[2], 0)
    env.answer(300, *msg[3], 0)
    env.push(env.final_q, 150, {"slot": slot, "gen": 1, "count": 4})
    await env.run_until(lambda: env.msg_done, 1500)
    await env.run(600)

    assert uncorrected_reports(env) == [(ECC_RAM_REL_MSG, slot, 0)], f"ECC reports {env.reports}"
    assert env.totals() == (1, 1), f"ECC reports {env.reports}"
    assert env.msg_done == [(slot, 1, env.model.msg_status((slot, 1)))], env.msg_done
    assert env.msg_done[0][2] == ST_ECC
    assert env.msg_stop == [(slot, 1)], env.msg_stop
    done_at = env.msg_done_at[(slot, 1)]
    decided = [entry.expect[1] for entry in entries]
    assert all(done_at > t for t in decided), f"done at {done_at}, packets decided at {decided}"

    # The slot is reused with a new generation
    again = []
    for _ in range(2):
        def take(index, gen):
            env.launch(index, gen, OWN_MSG, 1, len(again), msg=(slot, 2), delay=1)
            again.append((index, gen))
        env.tag_want["pkt"].append(take)
    await env.run_until(lambda: len(again) == 2 and not env.launch_q and not env.depart_q, 100)
    ack_all(env, again, spacing=2, start=3)
    env.push(env.final_q, 10, {"slot": slot, "gen": 2, "count": 2})
    await env.run_until(lambda: len(env.msg_done) == 2, 500)
    assert env.msg_done[1] == (slot, 2, ST_OK), env.msg_done
    await finish(env)


@cocotb.test()
async def track_ecc_ownerless(dut):
    """Two flipped bits in the static word and two in the owner copy of a channel packet and of
    a message packet. Each is reported once with ECC_RAM_REL_TRACK, its answer is stale, and
    the entry is freed no earlier than DRAIN after the read with no channel completion, no
    message unit and no stop. A teardown of the channel packet's VI then waits for every entry
    live at its start and ends once they are freed. Neither index is offered again while
    packet traffic cycles the free list three times."""
    env = EccEnv(dut, seed=55)
    await env.start()
    slot = 8
    pkts = await launch_pkts(env, 3, [0, 1])
    msg = await launch_wait(env, 1, slot, 2)
    for index in (pkts[0][0], msg[0][0]):
        flip_store(dut, "u_static_ram", index, [1, 9])
        flip_store(dut, "u_owner_ram", index, [2, 7])
        env.model.ownerless(index)
    ack_all(env, pkts + msg, spacing=3, start=2)
    env.push(env.final_q, 30, {"slot": slot, "gen": 1, "count": 2})
    read_at = env.cycle + 2
    frees = {}
    while pkts[0][0] not in frees or msg[0][0] not in frees:
        assert env.cycle - read_at < env.cfg["drain"] + 600, f"watchdog: frees {frees}"
        await env.step()
        pipe = dut.u_pipe
        if int(pipe.o_free_valid.value):
            frees.setdefault(int(pipe.o_free.value) >> 16, env.cycle)
    for index in (pkts[0][0], msg[0][0]):
        assert frees[index] >= read_at + env.cfg["drain"], f"entry {index} freed at {frees}"
    assert uncorrected_reports(env) == [(ECC_RAM_REL_TRACK, pkts[0][0], 0),
                                        (ECC_RAM_REL_TRACK, msg[0][0], 0)], env.reports
    assert env.totals()[1] == 4, f"ECC reports {env.reports}"
    assert [(key, code) for key, code, _ in env.chan_done] == [((3, 1), ST_OK)], env.chan_done
    await env.run(300)
    assert not env.msg_done and not env.msg_stop, (env.msg_done, env.msg_stop)

    # The freed entry's VI count stays one high, so a teardown of it waits for every entry
    # live at its start instead
    other = await launch_pkts(env, 5, [0])
    env.teardown_vi = 3
    await env.step()
    at_teardown = list(env.model.open_entries())
    assert at_teardown, "no entry live at the teardown"
    env.answer(200, *other[0], 0)
    await watch_busy(env, lambda: [e for e in at_teardown if e.expect is None])

    # Cycle the free list
    lost = {pkts[0][0], msg[0][0]}
    assert env.model.lost_indices == lost, env.model.lost_indices
    env.offers_seen = set()
    await pkt_traffic(env, 3 * NUM_TRACK, vis=range(8, 16))
    assert not lost & env.offers_seen, f"lost index offered again: {lost & env.offers_seen}"
    # One index waits on the kh_tx tag port, which this traffic does not use
    assert len(env.offers_seen) == NUM_TRACK - len(lost) - 1, f"{len(env.offers_seen)} offered"
    await finish(env)


@cocotb.test()
async def msg_ecc_dead(dut):
    """Two flipped bits in an open message's record and two in its generation copy. The record
    is reported once with ECC_RAM_REL_MSG and written dead under the generation of the event
    that read it: one stop, no done, and every packet of it is stale, though the final count
    had come before the loss. The slot then completes a new generation with OK."""
    env = EccEnv(dut, seed=56)
    await env.start()
    slot = 9
    msg = await launch_wait(env, 1, slot, 4)
    env.push(env.final_q, 2, {"slot": slot, "gen": 1, "count": 4})
    await env.run(20)
    flip_store(dut, "u_msg_ram", slot, [0, 11])
    flip_store(dut, "u_msg_tag_ram", slot, [2, 5])
    env.model.msg_lost((slot, 1), dead=True)
    env.answer(2, *msg[0], 0)
    env.answer(4, *msg[1], 0)
    env.answer(100, *msg[2], 0)
    env.answer(300, *msg[3], 0)
    await env.run(1500)

    assert uncorrected_reports(env) == [(ECC_RAM_REL_MSG, slot, 0)], f"ECC reports {env.reports}"
    assert env.totals()[1] == 2, f"ECC reports {env.reports}"
    assert not env.msg_done, env.msg_done
    assert env.msg_stop == [(slot, 1)], env.msg_stop
    assert env.msg_stop_dead == [(slot, 1)], "the stop does not carry the dead record bit"

    again = []
    for _ in range(2):
        def take(index, gen):
            env.launch(index, gen, OWN_MSG, 1, len(again), msg=(slot, 2), delay=1)
            again.append((index, gen))
        env.tag_want["pkt"].append(take)
    await env.run_until(lambda: len(again) == 2 and not env.launch_q and not env.depart_q, 100)
    ack_all(env, again, spacing=2, start=3)
    env.push(env.final_q, 10, {"slot": slot, "gen": 2, "count": 2})
    await env.run_until(lambda: env.msg_done, 500)
    assert env.msg_done == [(slot, 2, ST_OK)], env.msg_done
    await finish(env)


@cocotb.test()
async def depart_path_ecc_single(dut):
    """One flipped bit in a departure word and in a path word of two lost copies: both resends
    come on time with the right path to avoid, and the reads are counted as corrected."""
    env = EccEnv(dut, seed=48)
    await env.start()
    pkts = await launch_pkts(env, 2, [0, 1])
    flip_store(dut, "u_depart_ram", pkts[0][0], [4])
    flip_store(dut, "u_path_ram", pkts[1][0], [1])
    await resend_departed(env, *pkts[0])
    await resend_departed(env, *pkts[1])
    await env.run(100)
    corrected, uncorrected = env.totals()
    assert uncorrected == 0 and corrected >= 2, f"ECC reports {env.reports}"
    await finish(env)
    assert sorted(code for _, code, _ in env.chan_done) == [ST_OK, ST_OK], env.chan_done


@cocotb.test()
async def depart_path_ecc_double(dut):
    """Two flipped bits in the departure word of a lost mailbox copy and in the path word of a
    lost packet. The mailbox resend carries an age that is already past the retry stop, so the
    copy is dropped as expired and the channel ends TIMEOUT after the drain. The other resend
    avoids any path and is ACKed. Each word is reported once with its RAM code and index."""
    env = EccEnv(dut, seed=49)
    await env.start()
    (mbx_idx, mbx_gen), = await launch_pkts(env, 2, [0], mbx=1)
    (path_idx, path_gen), = await launch_pkts(env, 2, [1])
    flip_store(dut, "u_depart_ram", mbx_idx, [3, 17])
    flip_store(dut, "u_path_ram", path_idx, [0, 2])
    env.model.live[path_idx].path_lost = True

    cfg = env.cfg
    limit = cfg["lifetime"] - cfg["fabric_lat"] - cfg["rx_hold"]
    ages = []
    resend = env.on_resend

    def on_resend(port, fields):
        tag = unpack(TAG, fields["tag"])
        if tag["index"] == mbx_idx:
            # kh_net drops a mailbox copy once first_time + limit is not in the future
            late = (env.now() - fields["first_time"] - limit) & 0xFFFFFFFF
            ages.append(late)
            env.model.live[mbx_idx].first_time = fields["first_time"]
            env.expire_share = 1.0 if late < (1 << 31) else 0.0
        resend(port, fields)

    env.on_resend = on_resend
    await resend_departed(env, path_idx, path_gen)
    await env.run_until(lambda: env.chan_done and len(env.chan_done) == 2, 4000)

    assert len(ages) == 1 and ages[0] < (1 << 31), f"mailbox resend age {ages}"
    bad = sorted(uncorrected_reports(env))
    assert bad == [(ECC_RAM_REL_DEPART, mbx_idx, 0), (ECC_RAM_REL_PATH, path_idx, 0)], \
        f"ECC reports {env.reports}"
    await finish(env)
    codes = sorted((key[1], code) for key, code, _ in env.chan_done)
    assert codes == [(0, ST_TIMEOUT), (1, ST_OK)], codes


@cocotb.test()
async def msg_ecc_owed(dut):
    """A record lost while kh_tx holds the stop and done ports low: the stop is owed, the done
    that follows replaces it, and once the ports open the message ends exactly once with ECC."""
    env = EccEnv(dut, seed=54)
    await env.start()
    slot = 7
    msg = await launch_wait(env, 1, slot, 3)
    env.answer(2, *msg[0], 0)
    await env.run(20)
    env.hold_msg = True
    flip_store(dut, "u_msg_ram", slot, [4, 9])
    env.model.msg_lost((slot, 1))
    env.answer(2, *msg[1], 0)
    env.answer(40, *msg[2], 0)
    env.push(env.final_q, 10, {"slot": slot, "gen": 1, "count": 3})
    await env.run(1000)
    assert not env.msg_done and not env.msg_stop
    env.hold_msg = False
    await env.run_until(lambda: env.msg_done, 200)
    await env.run(300)
    assert uncorrected_reports(env) == [(ECC_RAM_REL_MSG, slot, 0)], f"ECC reports {env.reports}"
    assert env.msg_done == [(slot, 1, env.model.msg_status((slot, 1)))], env.msg_done
    assert env.msg_done[0][2] == ST_ECC
    assert len(env.msg_stop) <= 1, env.msg_stop
    await finish(env)


# FREE LIST AND TIMER NEXT POINTERS
async def take_tags(env, count, limit=4000):
    """Take count tags from both offers and return the indices."""
    got = []

    def take(index, gen):
        got.append(index)

    for _ in range(count):
        env.tag_want["pkt"].append(take)
        env.tag_want["tx"].append(take)
    await env.run_until(lambda: len(got) >= count, limit)
    await env.run(20)
    env.tag_want["pkt"].clear()
    env.tag_want["tx"].clear()
    return got


async def free_ecc(env, bits):
    """Free four packetizer entries, flip bits in the free list word that holds the third, and
    take every tag. Returns the index of the third entry and the list slot flipped."""
    dut = env.dut
    await env.start()
    pkts = await launch_pkts(env, 1, [0, 1, 2, 3])
    ack_all(env, pkts[:2], spacing=5, start=2)
    await env.run(30)
    # The two first frees wait in the output buffer, later ones go to the RAM in order
    slot = int(dut.u_free.u_fifo.wr_ptr_r.value)
    ack_all(env, pkts[2:], spacing=10, start=2)
    await env.run(40)
    word = dut.u_free.u_fifo.u_ram.g_behav.mem_r[slot]
    value = int(word.value)
    for bit in bits:
        value ^= 1 << bit
    word.value = value
    return pkts[2][0], slot


@cocotb.test()
async def free_ecc_single(dut):
    """One flipped bit in a free list word: corrected once, and every index comes back with its
    next generation."""
    env = EccEnv(dut, seed=50)
    await free_ecc(env, [6])
    got = await take_tags(env, NUM_TRACK)
    assert sorted(got) == list(range(NUM_TRACK)), "free list lost an index"
    assert env.totals() == (1, 0), f"ECC reports {env.reports}"
    env.check_counters()


@cocotb.test()
async def free_ecc_double(dut):
    """Two flipped bits in a free list word: the word is dropped and reported with
    ECC_RAM_REL_FREE and its list slot, the entry never comes back, and every other does."""
    env = EccEnv(dut, seed=51)
    leaked, slot = await free_ecc(env, [2, 13])
    got = await take_tags(env, NUM_TRACK - 1)
    await env.run(200)
    assert sorted(got) == [index for index in range(NUM_TRACK) if index != leaked], \
        "free list offered the dropped index or lost another"
    assert uncorrected_reports(env) == [(ECC_RAM_REL_FREE, slot, 0)], f"ECC reports {env.reports}"
    assert env.totals() == (0, 1), f"ECC reports {env.reports}"
    env.check_counters()


async def next_ecc(env, bits, load=None):
    """Eight packets launched together and never answered, so their entries share a timer list.
    Bits are flipped in the next pointer of the fourth, and every packet must still be resent
    within its deadline plus the slack, then ACKed. A FullLoad given here runs from the flip
    until every packet has ended."""
    dut = env.dut
    await env.start()
    pkts = await launch_pkts(env, 1, [0, 1, 2, 3], mbx=0)
    pkts += await launch_pkts(env, 2, [0, 1, 2, 3], mbx=0)
    target = pkts[3][0]
    word = dut.u_wheel.g_next[0].u_next.u_ram.g_behav.mem_r[target]
    value = int(word.value)
    for bit in bits:
        value ^= 1 << bit
    word.value = value
    if load is not None:
        load.on = True
    acked = set()
    while len(acked) < len(pkts) or (load is not None and
                                     any(index in env.model.live for index, _ in pkts)):
        for index, gen, attempt in env.departed:
            if attempt == 1 and (index, gen) not in acked:
                acked.add((index, gen))
                env.answer(4, index, gen, 1)
        if load is not None:
            load.tick()
        await env.step()
        assert env.cycle < 12_000, f"resends missing, ECC reports {env.reports}"
    if load is not None:
        await drain_load(env, load)
        load.report()
    await env.run(100)
    return target, pkts


@cocotb.test()
async def next_ecc_single(dut):
    """One flipped bit in a next pointer: corrected, and every resend comes within the usual
    bound."""
    env = EccEnv(dut, seed=52, slack=200)
    await next_ecc(env, [1])
    corrected, uncorrected = env.totals()
    assert uncorrected == 0 and corrected >= 1, f"ECC reports {env.reports}"
    await finish(env)


@cocotb.test()
async def next_ecc_double(dut):
    """Two flipped bits in a next pointer: reported once with ECC_RAM_REL_NEXT and the entry,
    the entries behind it are popped again after one turn of the wheel, and each is resent
    once, no later than its deadline plus one turn (4,096 cycles) and the usual bound."""
    env = EccEnv(dut, seed=53, slack=4096 + 200)
    target, _ = await next_ecc(env, [1, 5])
    assert uncorrected_reports(env) == [(ECC_RAM_REL_NEXT, target, 0)], \
        f"ECC reports {env.reports}"
    await finish(env)


@cocotb.test()
async def next_ecc_full_load(dut):
    """The same lost pointer while every issue source is busy on every cycle. The entries cut
    off are still rescued, each resent no later than its deadline plus one turn of the wheel,
    4 * NUM_TRACK scan cycles and RESEND_BOUND, and each ends within that plus DRAIN."""
    bound = 4096 + 4 * NUM_TRACK + RESEND_BOUND
    env = EccEnv(dut, seed=54, slack=bound)
    load = FullLoad(env)
    target, pkts = await next_ecc(env, [1, 5], load)
    assert uncorrected_reports(env) == [(ECC_RAM_REL_NEXT, target, 0)], \
        f"ECC reports {env.reports}"
    # A resent packet ends DRAIN after its last copy, which was ACKed at once
    ends = {(e.index, e.gen): e for e in env.model.completions}
    late = []
    for key in pkts:
        entry = ends[key]
        assert entry.status == ST_OK, (key, entry.status)
        late.append(entry.done_time - (entry.first_time + env.cfg["timeout"]))
    dut._log.info("packets ended this long after their first deadline: %s", sorted(late))
    assert env.model.max_late > 2048, "no entry was cut off, so nothing was rescued"
    assert max(late) <= bound + env.cfg["drain"] + 100, f"an entry ended {max(late)} cycles late"
    await finish(env)


@cocotb.test()
async def msg_ecc_dead_full(dut):
    """A record and its generation copy go bad, after the final count of four packets wrote
    the record, while kh_tx holds the stop and done ports low and six dones fill the done
    queue. A chunk of the previous generation finds the record dead first, then two ACKs
    of the open message. None of them has queue room, so none writes
    the record, and the first ACK after the ports open posts the one dead stop. The open message
    gets no done, and every other message its done."""
    env = EccEnv(dut, seed=57)
    await env.start()
    slot = 9
    msg = []
    for _ in range(4):
        def take(index, gen):
            env.launch(index, gen, OWN_MSG, 1, len(msg), msg=(slot, 2), delay=1)
            msg.append((index, gen))
        env.tag_want["pkt"].append(take)
    await env.run_until(lambda: len(msg) == 4 and not env.launch_q and not env.depart_q, 100)
    env.push(env.final_q, 2, {"slot": slot, "gen": 2, "count": 4})
    await env.run(20)
    env.hold_msg = True
    fillers = []
    for filler in range(6):
        out = []
        def take(index, gen, filler=filler, out=out):
            env.launch(index, gen, OWN_MSG, 2, 0, msg=(16 + filler, 1), delay=1)
            out.append((index, gen))
        env.tag_want["pkt"].append(take)
        fillers.append(out)
    await env.run_until(lambda: all(fillers), 200)
    for filler, out in enumerate(fillers):
        env.push(env.final_q, 2, {"slot": 16 + filler, "gen": 1, "count": 1})
        env.answer(20 + filler, *out[0], 0)
    await env.run_until(lambda: not int(dut.msg_room.value), 300)

    flip_store(dut, "u_msg_ram", slot, [0, 11])
    flip_store(dut, "u_msg_tag_ram", slot, [2, 5])
    env.model.msg_lost((slot, 2), dead=True)
    env.push(env.chunk_q, 2, {"slot": slot, "gen": 1, "status": ST_OK})
    env.answer(10, *msg[0], 0)
    env.answer(14, *msg[1], 0)
    await env.run(200)
    assert not int(dut.msg_room.value), "the done queue drained before the dead reads"
    assert not env.msg_stop and not env.msg_done

    env.hold_msg = False
    await env.run(40)
    env.answer(2, *msg[2], 0)
    env.answer(30, *msg[3], 0)
    await env.run(500)
    assert env.msg_stop_dead == [(slot, 2)], env.msg_stop
    assert env.msg_stop == [(slot, 2)], env.msg_stop
    assert sorted(env.msg_done) == [(16 + filler, 1, ST_OK) for filler in range(6)], env.msg_done
    assert {(ram, index) for ram, index, _ in uncorrected_reports(env)} == {(ECC_RAM_REL_MSG, slot)}
    await finish(env)


@cocotb.test()
async def src_fault_ecc(dut):
    """Two message packets whose first copies are lost get source fault cancels of their
    resends after their tracking words went bad: the static word and owner copy of one, the
    static word alone of the other. The cancel fails both with ECC instead of backing off. The
    ownerless one is freed DRAIN after the cancel with nothing posted and its index kept out of
    the free list, the other stops its message with ECC and is freed DRAIN after the cancel.
    Neither is resent again, and the resend cap count is zero at the end."""
    env = EccEnv(dut, seed=58)
    await env.start()
    slot = 10
    resends = []

    def hold(port, resend):
        tag = unpack(TAG, resend["tag"])
        env.model.resend(tag["index"], tag["gen"], tag["attempt"], resend["avoid_path"],
                         env.now(), env.slack)
        resends.append((port, tag))

    env.on_resend = hold
    msg = await launch_wait(env, 1, slot, 2)
    env.push(env.final_q, 2, {"slot": slot, "gen": 1, "count": 2})
    await env.run_until(lambda: len(resends) == 2, env.cfg["timeout"] + 400)
    flip_store(dut, "u_static_ram", msg[0][0], [1, 9])
    flip_store(dut, "u_owner_ram", msg[0][0], [2, 7])
    env.model.ownerless(msg[0][0])
    flip_store(dut, "u_static_ram", msg[1][0], [3, 8])
    env.model.track_lost(msg[1][0])
    for port, tag in resends:
        env.push(env.cancel_q[port], 4, (tag["index"], tag["gen"], tag["attempt"], 1))
    cancel_at = env.cycle + 4
    frees = {}
    while len(frees) < 2:
        assert env.cycle - cancel_at < env.cfg["drain"] + 600, f"watchdog: frees {frees}"
        await env.step()
        pipe = dut.u_pipe
        if int(pipe.o_free_valid.value):
            frees.setdefault(int(pipe.o_free.value) >> 16, env.cycle)
    for index, _ in msg:
        assert frees[index] >= cancel_at + env.cfg["drain"], f"entry {index} freed at {frees}"
    await env.run(200)
    assert len(resends) == 2, resends
    assert env.msg_stop == [(slot, 1)] and not env.msg_done, (env.msg_stop, env.msg_done)
    assert {ram for ram, _, _ in uncorrected_reports(env)} == {ECC_RAM_REL_TRACK}, env.reports
    assert env.model.lost_indices == {msg[0][0]}, env.model.lost_indices
    assert int(dut.u_pipe.u_issue.resend_out_r.value) == 0
    await finish(env)
