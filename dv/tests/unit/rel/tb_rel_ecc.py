"""Per-VI live counts of kh_rel: back-to-back updates, teardown busy and SECDED errors."""

import cocotb

from rel_model import ECC_RAM_REL_VI, ECC_RPT, OWN_MSG, TEARDOWN, pack, unpack
from tb_rel import NUM_VI, Env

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
