"""Cover points of the GPU port unit tests."""

import os
from pathlib import Path

from cocotb.triggers import ReadOnly, RisingEdge
from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section

from dv.model import defs

SIZE_BINS = [16, 32, 48, 64, 80, 96, 112, 128]
EVENTS = [
    "read_merged", "read_followup", "mshrs_full", "waiters_full", "read_error_answer",
    "answer_held_others_arrived", "rejected_read", "rejected_write", "read_slverr_link_down",
    "write_slverr_link_down", "read_while_link_down", "reset_in_traffic", "access_first_cycle_after_reset",
    "r_backpressure", "b_backpressure", "req_backpressure", "wrt_backpressure", "read_after_write_same_id_line",
    "sectors_discarded", "older_request_new_mshr", "write_held_link_down", "rejected_write_late_data",
    "rejected_write_then_write", "rejected_write_then_write_same_id", "write_closed_mshrs", "overlap_new_mshr",
    "error_with_followup_held", "mshrs_full_with_writes", "aw_ahead_of_w", "followup_after_granule_change",
    "walker_reappend_then_attach", "read_after_return_stale_mshr", "sector_zero_back_to_back",
    "read_data_and_error_one_mshr", "read_error_in_data_stream",
]

# Meetings of WriteDones, reads, error answers and link downs, as the ports show them
MEETINGS = [
    "r_last_with_b", "r_last_with_b_same_id", "r_successor_near_last_beat", "b_successor_near_b",
    "write_done_pair_in_order", "write_done_pair_reversed", "write_done_overtakes_same_id", "write_done_burst",
    "write_done_error", "write_done_in_link_down_cycle", "write_done_cycle_before_link_down",
    "write_done_b_owed_at_abort", "waiters_full", "waiter_reused_after_r_and_b",
]

read_cover = coverage_section(
    CoverPoint("gpu_port.read.bytes", xf=lambda burst, accepted, granule: 16 * defs.popcount(burst.sector_mask()),
               bins=SIZE_BINS),
    CoverPoint("gpu_port.read.burst", xf=lambda burst, accepted, granule: burst.burst, bins=[0, 1, 2]),
    CoverPoint("gpu_port.read.size", xf=lambda burst, accepted, granule: burst.size, bins=list(range(8))),
    CoverPoint("gpu_port.read.accepted", xf=lambda burst, accepted, granule: accepted, bins=[True, False]),
    CoverPoint("gpu_port.read.granule", xf=lambda burst, accepted, granule: granule, bins=[0, 1, 2, 3]),
    CoverCross("gpu_port.read.bytes_x_granule", items=["gpu_port.read.bytes", "gpu_port.read.granule"]),
)

write_cover = coverage_section(
    CoverPoint("gpu_port.write.bytes", xf=lambda burst, accepted, partial: 16 * defs.popcount(burst.sector_mask()),
               bins=SIZE_BINS),
    CoverPoint("gpu_port.write.partial", xf=lambda burst, accepted, partial: partial, bins=[True, False]),
    CoverPoint("gpu_port.write.accepted", xf=lambda burst, accepted, partial: accepted, bins=[True, False]),
)

link_cover = coverage_section(
    CoverPoint("gpu_port.link.followup", xf=lambda followup: followup, bins=[True, False]),
)

epoch_cover = coverage_section(
    CoverPoint("gpu_port.read.after_write_same_line", xf=lambda pending: pending, bins=[True, False]),
)

event_cover = coverage_section(
    CoverPoint("gpu_port.event", xf=lambda name: name, bins=EVENTS),
)


meeting_cover = coverage_section(
    CoverPoint("gpu_port.meeting", xf=lambda name: name, bins=MEETINGS),
)


@read_cover
def sample_read(burst, accepted, granule):
    pass


@write_cover
def sample_write(burst, accepted, partial):
    pass


@link_cover
def sample_link_request(followup):
    pass


@epoch_cover
def sample_epoch(pending):
    pass


@event_cover
def sample_event(name):
    pass


@meeting_cover
def sample_meeting(name):
    pass


class Coverage:
    """Hooks that the shared model and the testbench call as transactions pass."""

    def __init__(self):
        self.granule = 0

    def read(self, burst, accepted):
        sample_read(burst, accepted, self.granule)

    def write(self, burst, accepted, written):
        sectors = {offset // defs.SECTOR_BYTES for offset in written}
        partial = any(sum(1 for o in written if o // defs.SECTOR_BYTES == s) < defs.SECTOR_BYTES for s in sectors)
        sample_write(burst, accepted, partial)

    def read_error(self, record):
        sample_event("read_slverr_link_down")

    def link_request(self, header, followup):
        sample_link_request(followup)
        if followup:
            sample_event("read_followup")

    def event(self, name):
        sample_event(name)

    def meeting(self, name):
        sample_meeting(name)

    def epoch(self, pending):
        sample_epoch(pending)


class ReappendThenAttach:
    """Counts attaches that join a wait list behind the walker's re-append of the cycle before.

    In the cycle of the re-append, the order unit reads the wait-list tail of
    the next attach's MSHR and forwards the re-appended waiter into it, unless
    an attach to that MSHR wins the forward. In the next cycle, the attach
    appends through that tail when the list is still there and the walker is
    not appending to the same MSHR again.
    """

    def __init__(self, dut, coverage):
        self.dut = dut
        self.order = dut.u_distributor.u_order
        self.coverage = coverage
        self.hits = 0

    async def run(self):
        order = self.order
        forwarded = None
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.rst_n.value):
                forwarded = None
                continue

            # attach through the forwarded tail
            attach_mshr = int(order.wt_mshr.value)
            appends = int(order.attach_wait_append.value)
            if (forwarded == attach_mshr and appends and int(order.attach_base_nonempty.value)
                    and not int(order.append_same_mshr.value)):
                self.hits += 1
                self.coverage.event("walker_reappend_then_attach")

            # re-append forwarded to the next attach
            lookup_mshr = int(order.lookup_mshr.value)
            forwarded = None
            if (int(order.check_reappend.value) and int(order.check_mshr_reg.value) == lookup_mshr
                    and not (appends and attach_mshr == lookup_mshr)):
                forwarded = lookup_mshr


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))
