import random

import cocotb
from rdma_tb import asid_of, data_va
from recovery_tb import RULE_GLOBALS, RecoveryBench, tag_key

from env.fabric import DUE_WINDOW, PER_DUE, REQUEST_SLACK
from khmodel import packet as pk
from khmodel import regs as R
from khmodel.rdma import DESC_READ, DESC_WRITE

SERVER = 0
READER = 1
PKT_VIS = (1, 2, 3, 4)
WRITE_VIS = (5, 6)
WRITE_BYTES = 16 << 10
READ_BYTES = 2500
HOLD_PAST_DUE = 1500  # VC0 credits stay with the link partner this long after the READ_RESP fell due
FLITS_1K = 17


async def launch_writes(bench, rng):
    """Four packetizer writes of 64 bytes from each VI, to the same VI of the other node."""
    for vi in PKT_VIS:
        for chan in range(4):
            asid = asid_of(READER, vi)
            va = data_va(vi, 0x30000 + 0x100 * chan, half=1)
            payload = rng.randbytes(64)
            bench.memory(READER).map(asid, va, len(payload))
            bench.model.expect_launch(SERVER, READER, vi, asid, va, payload)
            word = R.launch_word(bench.model.node_ids[READER], vi, 64, False)
            command = va.to_bytes(8, "little") + word.to_bytes(4, "little")
            resp = await bench.host(SERVER).write(R.chan_addr(vi, chan, R.CH_PAYLOAD), payload + command)
            assert resp == 0, f"launch on VI {vi} chan {chan} refused"


async def channels_final(bench, timeout):
    """Wait until every packetizer channel of the server has left ONGOING. Returns the states that are not ACKED."""
    wrong = []
    deadline = bench.cycle + timeout
    for vi in PKT_VIS:
        for chan in range(4):
            while True:
                value, resp = await bench.host(SERVER).read64(R.chan_addr(vi, chan, R.CH_STATUS))
                assert resp == 0
                if value & 7 != R.ONGOING:
                    break
                assert bench.cycle < deadline, f"channel {vi}.{chan} still ONGOING at cycle {bench.cycle}"
                await bench.h.cycles(128)
            if (value & 7, (value >> 8) & 0xFF) != (R.ACKED, R.ST_OK):
                wrong.append(f"{vi}.{chan} {R.STATE_NAMES[value & 7]} code {(value >> 8) & 0xFF}")
    return wrong


@cocotb.test()
async def test_vc1_resend_vc0_held(dut):
    bench = RecoveryBench(dut, seed=1701, watchdog=200000)
    rng = random.Random(1701)
    await bench.setup(vis=PKT_VIS + WRITE_VIS, globals_=RULE_GLOBALS)
    fabric = bench.fabric
    # A late resend fails the test after the checks below have named the case
    fabric.resend.defer = True
    timeout = bench.settings["TIMEOUT"]

    # Every first VC0 copy of the server and its first READ_RESP copy are lost
    lost_response = []

    def intercept(packet):
        head = packet.head
        if packet.src != SERVER or head["tag_attempt"]:
            return None
        if head["opcode"] == pk.WRITE:
            return "drop"
        if head["opcode"] == pk.READ_RESP and not lost_response:
            lost_response.append(packet)
            return "drop"
        return None

    fabric.intercept = intercept
    writes = [bench.post_pair(SERVER, vi, vi, DESC_WRITE, WRITE_BYTES, rng) for vi in WRITE_VIS]
    for vi in WRITE_VIS:
        await bench.ring(SERVER, vi)
    await launch_writes(bench, rng)
    expected_first = 16 + 2 * WRITE_BYTES // 1024
    await bench.h.wait_for(
        lambda: len([p for p in fabric.sent(src=SERVER, opcode=pk.WRITE) if p.complete]) >= expected_first,
        20000,
        "every first VC0 copy of the server",
    )

    # The link partner keeps every VC0 credit from here on, then the reader asks for data on VC1
    fabric.withhold_credits(SERVER, vcs=(0,))
    held_from = bench.cycle
    read = bench.post_pair(READER, 1, 1, DESC_READ, READ_BYTES, rng)
    await bench.ring(READER, 1)
    await bench.h.wait_for(lambda: lost_response and lost_response[0].complete, 10000, "the first READ_RESP copy")
    first = lost_response[0]
    key = tag_key(first.head)
    due = first.head_cycle + timeout
    await bench.h.until(due + HOLD_PAST_DUE)

    # What the port did from the due time to the end of the hold
    copies = bench.requests[(SERVER,) + key]
    resent = [p for p in copies if p.head["tag_attempt"]]
    state = fabric.ports[SERVER]
    vc1_low = min([held for cycle, held in state.credit_log[1] if due <= cycle] + [state.credits[1]])
    waiting = [
        p
        for p in fabric.sent(src=SERVER)
        if p.opcode == pk.WRITE and p.head["tag_attempt"] == 0 and p.head_cycle < held_from
    ]
    vc0_after = sum(1 for p in fabric.sent(src=SERVER, after=due) if p.vc == 0)
    vc1_after = [p for p in fabric.sent(src=SERVER, after=due) if p.vc == 1]
    track = (SERVER, state.epoch, first.head["inc"]) + key
    others = fabric.resend._others_due(SERVER, track, due - DUE_WINDOW + 1, due + DUE_WINDOW - 1)
    idle_bound = due + REQUEST_SLACK + PER_DUE * others + 200 + FLITS_1K
    case = (
        f"READ_RESP tag {key} of node {SERVER}: first copy left at {first.head_cycle} and was lost, due at {due};"
        f" {len(waiting)} first VC0 copies lost before the link partner kept VC0 credits from cycle {held_from};"
        f" from the due time to cycle {bench.cycle} node {SERVER} held at least {vc1_low} VC1 credits, sent"
        f" {len(vc1_after)} VC1 packets and {vc0_after} VC0 packets"
    )
    bench.log.info("VC1 resend under a VC0 hold: %s", case)
    problems = []
    if not resent:
        problems.append(
            f"its resend had not left by cycle {bench.cycle}, {bench.cycle - due} cycles after its due time, against"
            f" about {idle_bound - due} on an idle port (due + {REQUEST_SLACK} + {PER_DUE} x {others} others due +"
            " a source read of 200 + its 17 flits)"
        )
    else:
        judged = [r for r in fabric.resend.seen if r.port == SERVER and r.head["tag"] == resent[0].head["tag"]]
        if judged and judged[0].verdict == "late":
            record = judged[0]
            problems.append(
                f"its resend left at {record.depart}, {record.depart - record.due} cycles after its due time and"
                f" {record.late_by} cycles past the bound ({fabric.resend.details(record)})"
            )

    # Credits back, then everything must complete
    fabric.give_credits(SERVER)
    await bench.wait_ops(writes + [read], 100000)
    wrong = await channels_final(bench, 60000)
    await bench.finish(timeout=60000)
    assert not wrong, f"packetizer channels not ACKED: {wrong}"
    assert vc1_low >= FLITS_1K, f"case not reached, node {SERVER} ran short of VC1 credits: {case}"
    assert len(waiting) >= 24, f"case not reached, only {len(waiting)} VC0 packets lost: {case}"
    if resent:
        depart = resent[0].head_cycle
        bench.log.info("READ_RESP resend left at %d, %d cycles after its due time", depart, depart - due)
    assert not problems, "VC1 resend held back by VC0: " + "; ".join(problems) + f". Case: {case}"
    fabric.resend.check()
