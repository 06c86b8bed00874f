"""kh_fmt RX counting when both VCs drop a packet in every cycle."""

import cocotb

import fmt_model as fm
from tb_fmt_test import start

BURST = 16


@cocotb.test()
async def rx_both_vcs_bad_crc_burst(dut):
    """One-flit packets with a bad CRC on both VCs at full rate, so both VCs end a packet on the
    same counter in every cycle of the burst. Every dropped packet is counted once."""
    env = await start(dut, 15)
    env.consumer_ready_p = {"rx0": 1.0, "rx1": 1.0, "mbx": 1.0}
    for src in env.rx_src:
        src.stall = 0.0
    for vc, opcode in ((0, fm.READ_REQ), (1, fm.ACK)):
        for _ in range(BURST):
            head = env.good_head(vc, opcode)
            env.add_rx_flits(vc, fm.seal(head, fm.place(opcode, head["va"], b""), bad_crc=True))
    await env.drain(40)
    env.check_rx()
