"""Cover points of the proxy and recall tests."""

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverPoint, coverage_db, coverage_section

EVENTS = [
    "device_rd", "device_claim", "device_wr", "device_read_error", "device_write_error", "home_mem_error",
    "home_write_error", "recall_ack", "recall_after_answers", "recall_writeback", "recall_ack_after_write_done",
    "device_flush_done", "three_flushes_unanswered", "host_reset", "device_reset", "device_link_down", "tags_exhausted",
    "out_req", "out_recall", "out_rsp", "out_dat", "in_req", "in_dat", "client_mshrs_full", "recall_snoops_client", "stale_write_back",
    "recall_tag_reused",
]

event_cover = coverage_section(
    CoverPoint("proxy.event", xf=lambda name: name, bins=EVENTS),
)


@event_cover
def event(name):
    pass


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))
