import cocotb

from top_tb import PRIV, Bench, R, mailbox_payload, write_va


@cocotb.test()
async def test_bringup(dut):
    bench = Bench(dut, seed=101)
    await bench.setup()

    # Registers as programmed
    for k in range(2):
        for name in ("NODE_ID", "INCARNATION", "TIMEOUT", "RETRY_LIMIT", "LIFETIME", "BUILD", "PATH_ENABLE", "DRAIN"):
            await bench.read64(k, R.global_addr(name), PRIV)
        for offset in (R.CTX_CTRL, R.CTX_SIZES, R.CTX_MBX_BASE):
            await bench.read64(k, R.ctx_addr(3, offset), PRIV)
        await bench.read64(k, R.chan_addr(3, 0, R.CH_STATUS))

    # One packetizer write and one mailbox message each way
    for k in range(2):
        await bench.launch(k, 1, 0, bytes(range(1, 41)), dst_vi=2, va=write_va(2, 0x100 + 8 * k))
        await bench.launch(k, 1, 1, mailbox_payload(f"up{k}", 33), dst_vi=3, mailbox=True)
    for k in range(2):
        for chan in (0, 1):
            state, code = await bench.wait_channel(k, 1, chan)
            assert (state, code) == (R.ACKED, R.ST_OK), f"nic{k} channel 1.{chan} ended {state}/{code}"
    await bench.finish()
    bench.check_latency()
