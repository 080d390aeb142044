import cocotb

import calibration as cal
from test_loader import other_calibration, ready, views_until


@cocotb.test()
async def test_third_load_under_traffic(dut):
    """Two reloads under traffic, so that each epoch is the shadow once after carrying pixels."""
    tb, active, stream = await ready(dut, seed=31)
    tb.set_input_gaps(0.1, burst=5)
    tb.set_backpressure(0.1, burst=5)
    for _ in range(2):
        stream.view(256)

    for seed in (32, 33):
        following = other_calibration(tb, active, seed)
        commits = await tb.start_list(cal.table_list(following), following.params())
        await views_until(tb, stream, lambda: tb.commits_seen > commits)
        stream.calibration = following
        for _ in range(2):
            stream.view(256)
        status = await tb.wait_list_end()
        assert (status >> 8) & 0xF == 0, f"list with seed {seed} ended with error {(status >> 8) & 0xF}"
        active = following

    await tb.finish()
