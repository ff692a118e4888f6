"""Cover points of the remote filter tests."""

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section

EVENTS = [
    "insert", "victim_recall", "drain_recall", "victim_queue", "parked_recalling", "parked_full",
    "parked_behind_snap", "wake_replay", "granted_in_snap_cycle",
    "recall_blocked", "recall_waits_for_sent", "duplicate_ack", "write_untrusted", "write_uncovered",
    "write_covered", "untrusted_lookup", "reset_in_traffic", "access_first_cycle_after_reset",
    "link_down_resend", "drain_done", "lookup_behind_insert", "lookup_in_walk_hold",
    "lookups_through_drain",
]

DISTANCES = [1, 2, 3, 4, "more"]

hop_cover = coverage_section(
    CoverPoint("filter.hop.result", xf=lambda write, result: result, bins=["GRANTED", "PARKED", "UNCOVERED"]),
    CoverPoint("filter.hop.write", xf=lambda write, result: write, bins=[True, False]),
    CoverCross("filter.hop.write_x_result", items=["filter.hop.write", "filter.hop.result"],
               ign_bins=[(True, "PARKED"), (False, "UNCOVERED")]),
)

lookup_cover = coverage_section(
    CoverPoint("filter.lookup.latency", xf=lambda latency, held: min(latency, 9), bins=list(range(1, 10))),
    CoverPoint("filter.lookup.held", xf=lambda latency, held: held, bins=[True, False]),
)

distance_cover = coverage_section(
    CoverPoint("filter.bypass.distance", xf=lambda kind, distance: distance if distance in (1, 2, 3, 4) else "more",
               bins=DISTANCES),
    CoverPoint("filter.bypass.kind", xf=lambda kind, distance: kind, bins=["hop", "lookup"]),
    CoverCross("filter.bypass.kind_x_distance", items=["filter.bypass.kind", "filter.bypass.distance"]),
)

event_cover = coverage_section(
    CoverPoint("filter.event", xf=lambda name: name, bins=EVENTS),
)


@hop_cover
def hop(write, result):
    pass


@lookup_cover
def lookup(latency, held):
    pass


@distance_cover
def distance(kind, distance):
    pass


@event_cover
def event(name):
    pass


def hits(name):
    return coverage_db[name].detailed_coverage


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))
