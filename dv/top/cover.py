"""Cover points of the top-level tests."""

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section

from dv.model import defs

SIZE_BINS = [16, 32, 48, 64, 80, 96, 112, 128]

read_cover = coverage_section(
    CoverPoint("top.read.bytes", xf=lambda burst, accepted, granule: min(128, 16 * defs.popcount(burst.sector_mask())),
               bins=SIZE_BINS),
    CoverPoint("top.read.burst", xf=lambda burst, accepted, granule: burst.burst, bins=[0, 1, 2]),
    CoverPoint("top.read.accepted", xf=lambda burst, accepted, granule: accepted, bins=[True, False]),
    CoverPoint("top.read.granule", xf=lambda burst, accepted, granule: granule, bins=[0, 1, 2, 3]),
    CoverCross("top.read.bytes_x_granule", items=["top.read.bytes", "top.read.granule"]),
)

write_cover = coverage_section(
    CoverPoint("top.write.bytes", xf=lambda burst, accepted, partial: min(128, 16 * defs.popcount(burst.sector_mask())),
               bins=SIZE_BINS),
    CoverPoint("top.write.partial", xf=lambda burst, accepted, partial: partial, bins=[True, False]),
    CoverPoint("top.write.accepted", xf=lambda burst, accepted, partial: accepted, bins=[True, False]),
)

link_cover = coverage_section(
    CoverPoint("top.link.followup", xf=lambda followup: followup, bins=[True, False]),
)

epoch_cover = coverage_section(
    CoverPoint("top.read.after_write_same_line", xf=lambda pending: pending, bins=[True, False]),
)

event_cover = coverage_section(
    CoverPoint("top.event", xf=lambda name: name, bins=[
        "read_slverr_link_down", "write_slverr_link_down", "crc_error_to_host", "crc_error_to_device",
        "crc_error_three_packets", "replay_to_host", "replay_to_device", "snoop_with_client_request_queued",
        "stale_writeback", "device_reset_in_traffic", "host_reset_in_traffic",
        "access_first_cycle_after_device_reset", "access_first_cycle_after_host_reset",
        "sectors_discarded_granule",
    ]),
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


class Coverage:
    """Hooks that the model calls as it sees transactions."""

    def __init__(self):
        self.granule = 0

    def read(self, burst, accepted):
        sample_read(burst, accepted, self.granule)

    def write(self, burst, accepted, written):
        sectors = {offset // 16 for offset in written}
        partial = any(sum(1 for o in written if o // 16 == s) < 16 for s in sectors)
        sample_write(burst, accepted, partial)

    def read_error(self, record):
        sample_event("read_slverr_link_down")

    def link_request(self, header, followup):
        sample_link_request(followup)

    def event(self, name):
        sample_event(name)

    def epoch(self, pending):
        sample_epoch(pending)


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))
