"""kh_tx cases of the teardown hold that keeps kh_rel's teardown running."""

import cocotb

from tx_cases import Ring, setup

VI = 2
STALL = 150  # cycles kh_fmt takes no descriptor after the pulse


@cocotb.test()
async def td_hold_until_launches_taken(dut):
    """Teardown while kh_fmt takes no descriptor. Every packet of the VI that took its tag up to
    the pulse is taken later with o_td_hold high in its cycle, and the hold then ends."""
    bench = await setup(dut, seed=61)
    ring = Ring(bench, VI)
    ring.post(1, 16384, 0x60_0000, 0xD0_0000)
    state = {"td": None, "end": None, "late": [], "taken": 0}

    def arm():
        if state["td"] is None and len(bench.tag_cycles) == 6:
            bench.desc_ready_p = 0.0
            bench.td_pending = VI
            state["td"] = bench.cycle + 1
        elif state["td"] is not None and bench.cycle == state["td"] + STALL:
            bench.desc_ready_p = 1.0

    def watch():
        if state["td"] is None or bench.cycle <= state["td"]:
            return
        hold = int(dut.o_td_hold.value)
        for packet in bench.packets[state["taken"]:]:
            key = (packet.tag["index"], packet.tag["gen"])
            if bench.tag_cycles.get(key, bench.cycle) <= state["td"] and not hold:
                state["late"].append((bench.cycle, key))
        state["taken"] = len(bench.packets)
        if state["end"] is None and not hold:
            state["end"] = bench.cycle

    bench.hooks += [arm, watch]
    await bench.wait(lambda: state["end"] is not None, 20000, "hold end")
    await bench.wait(lambda: bench.cycle > state["end"] + 300, 400, "quiet time")
    before = [p for p in bench.packets if bench.tag_cycles.get((p.tag["index"], p.tag["gen"]), 0) <= state["td"]]
    dut._log.info("teardown at %d, hold until %d, packets taken at %s", state["td"], state["end"],
                  [p.cycle for p in bench.packets])
    assert state["end"] > state["td"] + STALL, f"hold ended at {state['end']} while kh_fmt took nothing"
    assert not state["late"], f"packets from before the teardown taken with the hold low: {state['late']}"
    assert all(p.cycle <= state["end"] for p in before), "a packet from before the teardown left after the hold"
    tagged = [key for key, cycle in bench.tag_cycles.items() if cycle <= state["td"]]
    assert len(before) == len(tagged), f"{len(tagged)} tags taken up to the pulse, {len(before)} packets sent"
