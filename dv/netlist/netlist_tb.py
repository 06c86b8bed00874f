import cocotb

import top_tb
from khmodel import Build
from netlist import layout_sizes
from top_tb import PRIV, Bench, R, mailbox_payload, write_va

NETLIST_VIS = range(4)

# A short dedup lifetime keeps the quiet period after programming brief, and
# still exceeds the fabric latency plus the receive hold
NETLIST_GLOBALS = {"LIFETIME": 1000}


def layout_build():
    sizes = layout_sizes()
    return Build(sizes["NUM_VI"], sizes["NUM_TRACK"], sizes["NUM_PATH"], sizes["NUM_DEDUP"])


@cocotb.test()
async def test_netlist_traffic(dut):
    # The models take the layout sizes, so the BUILD word and the VI range match the netlist
    top_tb.SMALL = layout_build()
    bench = Bench(dut, seed=901, watchdog=60000)
    await bench.setup(vis=NETLIST_VIS, globals_=NETLIST_GLOBALS)

    for k in range(2):
        await bench.read64(k, R.global_addr("BUILD"), PRIV)

    # RDMA writes through the packetizer and mailbox messages, both ways
    for k in range(2):
        await bench.launch(k, 1, 0, bytes(range(1, 65)), dst_vi=2, va=write_va(2, 0x200 + 0x40 * k))
        await bench.launch(k, 1, 1, bytes(range(7, 30)), dst_vi=3, va=write_va(3, 0x13 + 0x80 * k))
        await bench.launch(k, 2, 0, mailbox_payload(f"net{k}", 64), dst_vi=3, mailbox=True)
        await bench.launch(k, 3, 2, mailbox_payload(f"gate{k}", 17), dst_vi=1, mailbox=True)

    for k in range(2):
        for vi, chan in ((1, 0), (1, 1), (2, 0), (3, 2)):
            state, code = await bench.wait_channel(k, vi, chan)
            assert (state, code) == (R.ACKED, R.ST_OK), f"nic{k} channel {vi}.{chan} ended {state}/{code}"
    await bench.finish()
