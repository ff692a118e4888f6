"""Cover points of the host-request handler tests."""

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverPoint, coverage_db, coverage_section

EVENTS = [
    "gddr_rd", "gddr_wr", "mem_error", "write_error", "recall", "host_reset", "answer_before_recall_checked",
    "out_of_order_response", "parked_reads", "writes_past_parked", "partial_write", "orphan_finishes_locally",
    "write_data_ahead", "command_fetch", "page_invalidation", "fetch_between_bursts",
]

event_cover = coverage_section(
    CoverPoint("handler.event", xf=lambda name: name, bins=EVENTS),
)


@event_cover
def event(name):
    pass


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))
