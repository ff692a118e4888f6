"""Cover points of the link port tests."""

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section

from link_model import CHANNELS, DATA_CHANNELS

EVENTS = [
    "crc_error_ab", "crc_error_ba", "crc_error_both_directions", "crc_error_three_packets",
    "crc_error_credit_return", "crc_error_ack", "crc_error_replay_request", "replay_buffer_full",
    "credits_exhausted", "other_channel_progress", "rx_backpressure", "link_down_a", "link_down_b",
    "offered_first_cycle_a", "offered_first_cycle_b", "dropped_while_down", "credit_balance",
    "source_pause_in_packet", "empty_slot_after_pause", "packet_cut_by_reset", "rx_packet_cut",
    "ack_during_replay", "crc_error_three_responses", "ack_in_dropped_flit", "replay_request_in_dropped_flit",
    "replay_resend_corrupted", "replay_request_repeated", "four_request_headers", "tail_whole_head",
    "partial_without_sectors", "replay_restarted", "flit_after_quiet_time",
]

packet_cover = coverage_section(
    CoverPoint("link.packet.channel", xf=lambda packet: CHANNELS[packet.channel], bins=list(CHANNELS)),
    CoverPoint("link.packet.data_slots", xf=lambda packet: len(packet.slots) if packet.channel in DATA_CHANNELS else 0,
               bins=list(range(10))),
    CoverPoint("link.packet.partial", xf=lambda packet: bool((packet.header >> 77) & 1) if packet.channel == 1 else None,
               bins=[True, False]),
    CoverCross("link.packet.channel_x_slots", items=["link.packet.channel", "link.packet.data_slots"],
               ign_bins=[(channel, slots) for channel in ("req", "snp", "rsp") for slots in range(1, 10)]
               + [(channel, 0) for channel in ("wrt", "dat")] + [("dat", 9)]),
)

event_cover = coverage_section(
    CoverPoint("link.event", xf=lambda name: name, bins=EVENTS),
)


@packet_cover
def packet(packet):
    pass


@event_cover
def event(name):
    pass


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))
