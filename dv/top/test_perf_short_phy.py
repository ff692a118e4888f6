"""Target (a) at the loopback's default PHY delay of 6 cycles, with the round trip at the device kept at 320."""

import cocotb

from test_perf_stream import TARGET_BUSY, TIMEOUT_US, stream_full_lines

SHORT_DELAY = 6


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def full_line_stream_short_phy(dut):
    """Both PHY delays at 6 cycles; the DDR latency makes up the rest of the 320-cycle round trip."""
    busy, lowest = await stream_full_lines(dut, SHORT_DELAY)
    print(f"FIGURE device_bound_link_busy_short_phy {busy:.3f} target {TARGET_BUSY:.2f}", flush=True)
    print(f"FIGURE dat_credits_lowest_short_phy {lowest}", flush=True)
    assert busy >= TARGET_BUSY, f"device-bound link busy {busy:.3f} at PHY delays of {SHORT_DELAY}, target {TARGET_BUSY}"
