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
        "request_in_receive_buffer_at_link_down",
        "memwrite_waiting_at_link_down",
        "sectors_discarded_granule",
    ]),
)

gpu_memory_cover = coverage_section(
    CoverPoint("top.gpu_memory.event", xf=lambda name: name, bins=[
        "lookup_held", "lookup_not_held", "gpu_l1_hit", "gpu_direct_read", "gpu_direct_write",
        "gpu_read_through_link", "gpu_write_through_link", "cpu_read_proxy", "cpu_claim_proxy",
        "cpu_write_back_proxy", "recall", "recall_with_dirty_data", "recall_beside_proxy_wait",
        "line_invalidation", "page_invalidation", "device_flush", "posted_write_lost",
        "proxy_request_resent", "poisoned_read",
    ]),
)

ring_cover = coverage_section(
    CoverPoint("top.ring.opcode", xf=lambda opcode, irq: opcode, bins=[1, 2, 3]),
    CoverPoint("top.ring.irq", xf=lambda opcode, irq: irq, bins=[True, False]),
    CoverCross("top.ring.opcode_x_irq", items=["top.ring.opcode", "top.ring.irq"]),
)

flush_cover = coverage_section(
    CoverPoint("top.flush.granule", xf=lambda granule, size: granule, bins=[0, 1, 2, 3]),
    CoverPoint("top.flush.size", xf=lambda granule, size: size, bins=[0, 1]),
    CoverCross("top.flush.granule_x_size", items=["top.flush.granule", "top.flush.size"]),
)

ring_event_cover = coverage_section(
    CoverPoint("top.ring.event", xf=lambda name: name, bins=[
        "wrap_around", "full_ring", "malformed", "fetch_error", "restart", "completion_irq",
        "drain_under_traffic", "fence_after_flush", "device_reset_mid_flush", "host_reset_mid_flush",
        "reads_in_flight_at_flush", "ring_line_recalled",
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


@gpu_memory_cover
def sample_gpu_memory(name):
    pass


@ring_cover
def sample_ring_command(opcode, irq):
    pass


@flush_cover
def sample_flush(granule, size):
    pass


@ring_event_cover
def sample_ring_event(name):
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

    def gpu_memory(self, name):
        sample_gpu_memory(name)

    def ring_command(self, opcode, irq):
        sample_ring_command(opcode, irq)

    def flush(self, granule, size):
        sample_flush(granule, size)

    def ring_event(self, name):
        sample_ring_event(name)


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))
