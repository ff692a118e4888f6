"""Cover points of the client tests."""

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section  # noqa: F401

from dv.model import defs

EVENTS = [
    "snp_shared_vs_rd_shared_in_flight", "snp_shared_vs_rd_unique_in_flight",
    "snp_invalid_vs_rd_shared_in_flight", "snp_invalid_vs_rd_unique_in_flight",
    "snp_shared_vs_writeback_in_flight", "snp_invalid_vs_writeback_in_flight",
    "stale_writeback", "fill_with_dirty_sectors", "fill_with_extra_sectors", "data_loss_case",
    "mshrs_full", "writeback_buffer_full", "dat_backpressure", "rsp_backpressure",
    "credits_used_up_req", "credits_used_up_rsp", "credits_used_up_dat",
    "no_credit_snp_in", "no_credit_rsp_in", "no_credit_dat_in",
    "read_error", "write_done", "comp", "partial_hit", "follow_up_same_tag",
    "reset_in_traffic", "access_first_cycle_after_reset", "link_down_in_traffic",
    "rd_unique_keeps_other_dirty_sectors",
    "write_hit", "write_upgrade", "write_rd_unique_partial", "upgrade_vs_snp_shared", "upgrade_vs_snp_invalid",
    "partial_hit_vs_snoop", "request_before_comp_ack", "comp_error", "read_error_waiters", "write_error",
    "error_leaves_line", "poison_read_error", "poison_write_error", "poison_cleared",
    "snoop_vs_full_writeback_buffer", "snoop_without_request_credits", "snoop_vs_full_mshrs",
    "hold_read_data_ready", "hold_response_ready", "hold_read_sectors", "hold_write_sectors",
    "hold_request_credits", "hold_response_credits", "hold_data_credits", "hold_snoops_in",
    "hold_responses_in", "hold_data_in", "snoop_data_waits", "write_back_data_waits",
]

# Bins that the client group itself must hit. The full-MSHR bins belong to client_large.
# The client takes a response in every cycle one is offered, so the home never runs out
# of response credits, and that bin is recorded but not required.
GROUP_EVENTS = [name for name in EVENTS if name not in ("mshrs_full", "snoop_vs_full_mshrs", "no_credit_rsp_in")]
REQUESTS = ["rd_shared", "rd_unique", "rd_unique_upgrade", "write_back"]
SNOOPS = ["snp_shared", "snp_invalid"]
STATES = list(defs.MOESI_NAMES)

event_cover = coverage_section(
    CoverPoint("client.event", xf=lambda name: name, bins=EVENTS),
)

request_cover = coverage_section(
    CoverPoint("client.fabric.request", xf=lambda name: name, bins=REQUESTS),
)

snoop_cover = coverage_section(
    CoverPoint("client.fabric.snoop", xf=lambda kind, state: kind, bins=SNOOPS),
    CoverPoint("client.fabric.snoop_directory_state", xf=lambda kind, state: defs.MOESI_NAMES[state], bins=STATES),
    CoverCross("client.fabric.snoop_x_state",
               items=["client.fabric.snoop", "client.fabric.snoop_directory_state"]),
)

read_cover = coverage_section(
    CoverPoint("client.read.sectors", xf=lambda mask: bin(mask).count("1"), bins=list(range(1, 9))),
)


def _write_kind(packet):
    return "partial" if packet.partial else "full"


write_cover = coverage_section(
    CoverPoint("client.write.sectors", xf=lambda packet: bin(packet.mask).count("1"), bins=list(range(1, 9))),
    CoverPoint("client.write.kind", xf=_write_kind, bins=["full", "partial"]),
    CoverCross("client.write.sectors_x_kind", items=["client.write.sectors", "client.write.kind"]),
)

FILL_RACE_SNOOPS = ["snp_invalid", "snp_invalid_then_store", "snp_shared"]
FILL_RACE_AFTER_COMP_ACK = list(range(1, 8))

fill_race_cover = coverage_section(
    CoverPoint("client.fill_race.snoop", xf=lambda snoop, after, first: snoop, bins=FILL_RACE_SNOOPS),
    CoverPoint("client.fill_race.after_comp_ack", xf=lambda snoop, after, first: after, bins=FILL_RACE_AFTER_COMP_ACK),
    CoverPoint("client.fill_race.first", xf=lambda snoop, after, first: first,
               bins=["snoop_first", "read_data_first"]),
    CoverCross("client.fill_race.snoop_x_first", items=["client.fill_race.snoop", "client.fill_race.first"]),
)


@event_cover
def event(name):
    pass


@request_cover
def request(name):
    pass


@snoop_cover
def snoop(kind, state):
    pass


@read_cover
def read(mask):
    pass


@write_cover
def write(packet):
    pass


@fill_race_cover
def fill_race(snoop, after, first):
    pass


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))
