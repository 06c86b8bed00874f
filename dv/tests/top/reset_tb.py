import random

import cocotb
from cocotb.triggers import ReadOnly, ReadWrite, RisingEdge, Timer
from env.harness import PERIOD_PS

from top_tb import INCARNATIONS, NODES, PDID, PRIV, Bench, R, mailbox_payload, pk, write_va


async def traffic(bench, k, vi, count, rng, stop):
    """Mailbox messages and writes from one VI until count or a reset of its own node."""
    for n in range(count):
        if stop.get(k):
            return
        chan = n % 4
        try:
            await bench.ready_channel(k, vi, chan, timeout=8000)
        except AssertionError:
            return
        if stop.get(k):
            return
        if n % 2:
            await bench.launch(k, vi, chan, mailbox_payload(f"r{k}.{vi}.{n}", 48), dst_vi=vi, mailbox=True)
        else:
            await bench.launch(k, vi, chan, rng.randbytes(32), dst_vi=vi, va=write_va(vi, 0x40 * n + 0x1000 * k))
        await bench.h.cycles(rng.randint(5, 60))


async def reset_node(bench, k, new_incarnation):
    """Reset node k with its memory and link partner, access it in the first cycle after, then reprogram."""
    await RisingEdge(bench.h.clock)
    bench.h.nics[k].reset.value = 0
    await bench.h.cycles(8)
    bench.models[k].reset(bench.cycle)
    bench.epoch[k] += 1
    bench.h.nics[k].reset.value = 1
    # First cycle after reset: the store must be accepted and must take effect
    resp = await bench.write(k, R.global_addr("NODE_ID"), NODES[k].to_bytes(8, "little"), PRIV)
    assert resp == 0
    await bench.read64(k, R.global_addr("NODE_ID"), PRIV)
    await bench.program(k, wait_quiet=False, incarnation=new_incarnation)


async def reset_in_traffic(dut, victim, seed):
    bench = Bench(dut, seed=seed, watchdog=90000)
    await bench.setup()
    rng = random.Random(seed)
    stop = {}
    tasks = [cocotb.start_soon(traffic(bench, k, vi, 16, rng, stop)) for k in range(2) for vi in (1, 2, 3)]
    await bench.h.cycles(700)
    stop[victim] = True
    launches_before = len(bench.launches)
    await reset_node(bench, victim, INCARNATIONS[victim] ^ 0x8000)
    for task in tasks:
        await task
    await bench.wait_quiet(victim)
    # Traffic after the quiet period must flow again both ways
    for k in range(2):
        await bench.launch(k, 5, 0, mailbox_payload(f"after{k}", 20), dst_vi=5, mailbox=True)
        assert await bench.wait_channel(k, 5, 0) == (R.ACKED, R.ST_OK)
    await bench.finish(timeout=30000)
    assert launches_before > 4
    quiet_drops = bench.models[victim].counters[R.COUNTER_INDEX["MBX_QUIET_DROP"]]
    bench.log.info("node %d reset: %d mailbox packets dropped in its quiet period", victim, quiet_drops)


@cocotb.test()
async def test_reset_receiver_in_traffic(dut):
    await reset_in_traffic(dut, 1, 501)


@cocotb.test()
async def test_reset_sender_in_traffic(dut):
    await reset_in_traffic(dut, 0, 502)


# RESET OF ONE NODE WITH ONE PORT BUSY, AND AN ACCESS ON EVERY PORT IN THE FIRST CYCLE AFTER

RAW_ID = 0xA5  # host AXI ID that the host model never picks
FIRST_TIMEOUT = 0x1357
STRANGER = 0x0C  # node with no port: answers to it are seen on the fabric and go nowhere


def first_flit():
    """A READ_REQ to a VI that reset has disabled, addressed to NODE_ID 0 as reset leaves it."""
    head = {
        "opcode": pk.READ_REQ,
        "dst_node": 0,
        "src_node": STRANGER,
        "dst_vi": 3,
        "src_vi": 4,
        "pdid": PDID,
        "tag": pk.make_tag(7, 7),
        "va": 0x1000,
        "aux_va": 0x2000,
        "len": 64,
        "inc": 9,
        "path": 0,
    }
    return head, pk.as_ints(pk.build(head))[0]


def busy(bench, k, port):
    """True while the named port of node k is in the middle of a transfer."""
    pins = bench.h.nics[k].pins
    if port == "host":
        return int(pins("o_s_rvalid").value) and not int(pins("o_s_rlast").value)
    if port == "memory":
        reads, writes = bench.memory(k).outstanding()
        return reads + writes > 0 and (int(pins("o_m_wvalid").value) or int(pins("o_m_awvalid").value))
    fabric = bench.fabric.ports[k]
    return any(fabric.open) and any(fabric.active)


async def drive_first_cycle(bench, k):
    """Release node k's reset and present a host write and a flit in the first cycle with i_rst_n high.

    Returns the problems seen at the ports in that cycle.
    """
    pins = bench.h.nics[k].pins
    host = bench.host(k)
    head, flit = first_flit()
    await RisingEdge(bench.h.clock)
    bench.h.nics[k].reset.value = 1
    released = bench.cycle
    # After every model has driven for this edge, so these values stand for the whole cycle
    await ReadWrite()
    host.axi.write_if.active_id[RAW_ID] += 1
    line = bytearray(64)
    line[0x10:0x18] = FIRST_TIMEOUT.to_bytes(8, "little")
    values = {
        "i_s_awvalid": 1,
        "i_s_awid": RAW_ID,
        "i_s_awaddr": R.global_addr("NODE_ID"),
        "i_s_awlen": 0,
        "i_s_awsize": 6,
        "i_s_awburst": 1,
        "i_s_awprot": PRIV,
        "i_s_wvalid": 1,
        "i_s_wdata": int.from_bytes(line, "little"),
        "i_s_wstrb": 0xFF << 0x10,
        "i_s_wlast": 1,
    }
    for name, value in values.items():
        pins(name).value = value
    bench.fabric.drive_now(k, 0, flit)

    await RisingEdge(bench.h.clock)
    problems = []
    # The logic behind the slave is still in reset in the first cycle, so it takes nothing
    for name in ("o_s_awready", "o_s_wready", "o_s_arready", "o_m_awvalid", "o_m_wvalid", "o_m_arvalid", "o_tx_valid"):
        if int(pins(name).value):
            problems.append(f"{name} high in the first cycle after reset")
    await ReadWrite()
    await RisingEdge(bench.h.clock)
    # The slave may take W only after its AW, so the second cycle is judged on AW
    if not int(pins("o_s_awready").value):
        problems.append("o_s_awready low in the second cycle after reset")
    aw_done = bool(int(pins("o_s_awready").value))
    w_done = bool(int(pins("o_s_wready").value))
    await ReadWrite()
    # A beat the NIC did not take is held until it is, as AXI requires
    while not (aw_done and w_done):
        pins("i_s_awvalid").value = int(not aw_done)
        pins("i_s_wvalid").value = int(not w_done)
        await RisingEdge(bench.h.clock)
        aw_done |= bool(int(pins("o_s_awready").value))
        w_done |= bool(int(pins("o_s_wready").value))
        await ReadWrite()
    pins("i_s_awvalid").value = 0
    pins("i_s_wvalid").value = 0
    bench.log.info("first-cycle write: W taken %d cycles after the reset ended", bench.cycle - released)

    # The host model takes the B response of the raw write: hand it back
    manager = host.axi.write_if.tag_context_manager
    await bench.h.wait_for(lambda: RAW_ID in manager._context_mapping, 200, "B response of the first-cycle write")
    context = manager._context_mapping[RAW_ID]
    await bench.h.wait_for(lambda: not context._resp_queue.empty(), 10, "B response queued")
    response = context._resp_queue.get_nowait()
    host.axi.write_if.active_id[RAW_ID] -= 1
    manager._set_idle(context)
    if int(response.bresp) != 0:
        problems.append(f"first-cycle host write got BRESP {int(response.bresp)}")
    return head, problems


async def reset_port_busy(dut, victim, port, seed):
    bench = Bench(dut, seed=seed, watchdog=90000)
    await bench.setup()
    rng = random.Random(seed)
    stop = {}
    tasks = [cocotb.start_soon(traffic(bench, k, vi, 16, rng, stop)) for k in range(2) for vi in (1, 2, 3)]
    await bench.h.cycles(300)
    if port == "host":
        # A 16-beat read of the counter page, cut by the reset
        cocotb.start_soon(bench.host(victim).read(R.COUNTER_BASE, 1024, PRIV))
    await bench.h.wait_for(lambda: busy(bench, victim, port), 20000, f"node {victim} {port} port busy")
    stop[victim] = True
    bench.log.info("node %d reset with its %s port busy at cycle %d", victim, port, bench.cycle)

    await RisingEdge(bench.h.clock)
    bench.h.nics[victim].reset.value = 0
    await bench.h.cycles(8)
    model = bench.models[victim]
    model.reset(bench.cycle)
    bench.epoch[victim] += 1
    head, problems = await drive_first_cycle(bench, victim)
    assert not problems, "; ".join(problems)

    # The write took effect, and the flit was taken and answered with NACK PROT
    model.write(R.global_addr("TIMEOUT"), FIRST_TIMEOUT.to_bytes(8, "little"), privileged=True, now=bench.cycle)
    model.count("RX_PACKETS")
    model.count("NACK_PROT_TX")
    model._answer(head, pk.NACK, pk.N_PROT)
    await bench.read64(victim, R.global_addr("TIMEOUT"), PRIV)
    await bench.h.wait_for(
        lambda: bench.fabric.sent(src=victim, opcode=pk.NACK, pred=lambda p: p.head["dst_node"] == STRANGER),
        400,
        "NACK PROT for the first-cycle flit",
    )

    # Nothing reaches the node while NODE_ID and INCARNATION change, because the model cannot tell
    # on which side of each write a packet was judged
    bench.fabric.hold(victim, 1 << 30)
    await bench.program(victim, wait_quiet=False, incarnation=INCARNATIONS[victim] ^ 0x4000)
    bench.fabric.release(victim)
    for task in tasks:
        await task
    await bench.wait_quiet(victim)
    for k in range(2):
        await bench.launch(k, 5, 0, mailbox_payload(f"after{k}", 20), dst_vi=5, mailbox=True)
        await bench.launch(k, 5, 1, rng.randbytes(40), dst_vi=5, va=write_va(5, 0x2000 + 0x100 * k))
        assert await bench.wait_channel(k, 5, 0) == (R.ACKED, R.ST_OK)
        assert await bench.wait_channel(k, 5, 1) == (R.ACKED, R.ST_OK)
    await bench.finish(timeout=30000)


@cocotb.test()
async def test_reset_host_busy(dut):
    await reset_port_busy(dut, 1, "host", 503)


@cocotb.test()
async def test_reset_memory_busy(dut):
    await reset_port_busy(dut, 1, "memory", 504)


@cocotb.test()
async def test_reset_fabric_busy(dut):
    await reset_port_busy(dut, 0, "fabric", 505)


# A FALL OF I_RST_N BETWEEN CLOCK EDGES

# Every valid and ready output of kh_nic, and the credit return
HANDSHAKE_OUTPUTS = (
    "o_s_awready",
    "o_s_wready",
    "o_s_bvalid",
    "o_s_arready",
    "o_s_rvalid",
    "o_m_awvalid",
    "o_m_wvalid",
    "o_m_bready",
    "o_m_arvalid",
    "o_m_rready",
    "o_tx_valid",
    "o_rx_credit",
)


async def fall_between_edges(dut, victim, target, seed):
    """Drop i_rst_n a quarter cycle after an edge at which target is high, and look at once."""
    bench = Bench(dut, seed=seed, watchdog=90000)
    await bench.setup()
    rng = random.Random(seed)
    stop = {}
    tasks = [cocotb.start_soon(traffic(bench, k, vi, 16, rng, stop)) for k in range(2) for vi in (1, 2, 3)]
    await bench.h.cycles(200)
    pins = bench.h.nics[victim].pins
    deadline = bench.cycle + 20000
    while True:
        await RisingEdge(bench.h.clock)
        await ReadOnly()
        if int(pins(target).value):
            break
        assert bench.cycle < deadline, f"node {victim} {target} never high"
    stop[victim] = True
    await Timer(PERIOD_PS // 4, unit="ps")
    bench.h.nics[victim].reset.value = 0
    await Timer(PERIOD_PS // 8, unit="ps")
    high = [name for name in HANDSHAKE_OUTPUTS if int(pins(name).value)]
    bench.log.info("node %d reset between edges with %s high: %s still high", victim, target, high or "nothing")
    assert not high, f"high a few ps after i_rst_n fell: {', '.join(high)}"

    await bench.h.cycles(8)
    bench.models[victim].reset(bench.cycle)
    bench.epoch[victim] += 1
    bench.h.nics[victim].reset.value = 1
    await bench.program(victim, wait_quiet=False, incarnation=INCARNATIONS[victim] ^ 0x2000)
    for task in tasks:
        await task
    await bench.wait_quiet(victim)
    for k in range(2):
        await bench.launch(k, 5, 0, mailbox_payload(f"after{k}", 20), dst_vi=5, mailbox=True)
        assert await bench.wait_channel(k, 5, 0) == (R.ACKED, R.ST_OK)
    await bench.finish(timeout=30000)


@cocotb.test()
async def test_reset_fall_memory_w(dut):
    await fall_between_edges(dut, 1, "o_m_wvalid", 506)


@cocotb.test()
async def test_reset_fall_memory_aw(dut):
    await fall_between_edges(dut, 1, "o_m_awvalid", 507)


@cocotb.test()
async def test_reset_fall_fabric_tx(dut):
    await fall_between_edges(dut, 0, "o_tx_valid", 508)


@cocotb.test()
async def test_reset_fall_rx_credit(dut):
    await fall_between_edges(dut, 1, "o_rx_credit", 509)


@cocotb.test()
async def test_reset_fall_host_r(dut):
    await fall_between_edges(dut, 0, "o_s_rvalid", 510)
