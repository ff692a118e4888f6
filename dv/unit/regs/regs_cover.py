"""Cover points of the register block tests."""

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section

from model import defs
from regs_model import IRQ_MASK, REGISTERS

OFFSETS = sorted(REGISTERS) + ["undefined"]

EVENTS = [
    "clear_with_event_link_down", "clear_with_event_link_error", "clear_with_event_protocol_error",
    "error_while_logged", "error_after_clear", "irq_rise", "irq_fall", "counter_read_while_counting",
    "status_read_after_toggle", "write_undefined", "write_read_only", "transfer_offered_in_reset",
    "access_first_cycle_after_reset", "reset_mid_traffic",
]


def offset_bin(address):
    return address if address in REGISTERS else "undefined"


access_cover = coverage_section(
    CoverPoint("regs.access.offset", xf=lambda address, write, inputs, model: offset_bin(address), bins=OFFSETS),
    CoverPoint("regs.access.write", xf=lambda address, write, inputs, model: write, bins=[True, False]),
    CoverCross("regs.access.offset_x_write", items=["regs.access.offset", "regs.access.write"]),
)

cycle_cover = coverage_section(
    CoverPoint("regs.irq_status", xf=lambda inputs, write, model: model.irq_status, bins=list(range(IRQ_MASK + 1))),
    CoverPoint("regs.irq_enable", xf=lambda inputs, write, model: model.irq_enable, bins=list(range(IRQ_MASK + 1))),
    CoverPoint("regs.granule", xf=lambda inputs, write, model: model.granule(), bins=list(range(4))),
    CoverPoint("regs.error_code", xf=lambda inputs, write, model: inputs["evt_error_code"] if inputs["evt_protocol_error"] else None,
               bins=list(range(defs.ERR_SLVERR, defs.ERR_PROTOCOL + 1))),
    CoverPoint("regs.slots_tx", xf=lambda inputs, write, model: inputs["stat_slots_tx"], bins=list(range(8))),
    CoverPoint("regs.data_slots_tx", xf=lambda inputs, write, model: inputs["stat_data_slots_tx"], bins=list(range(8))),
)

event_cover = coverage_section(
    CoverPoint("regs.event", xf=lambda name: name, bins=EVENTS),
)


@access_cover
def _access(address, write, inputs, model):
    pass


@cycle_cover
def _cycle(inputs, write, model):
    pass


@event_cover
def event(name):
    pass


def access(address, write, inputs, model):
    _access(address, write, inputs, model)
    if write and address not in REGISTERS:
        event("write_undefined")
    if write and address in (defs.REG_ID, defs.REG_VERSION, defs.REG_STATUS, defs.REG_ERROR_LOG) + tuple(range(0x40, 0x58, 4)):
        event("write_read_only")


def cycle(inputs, write, model):
    _cycle(inputs, write, model)
    if write is not None and write[0] == defs.REG_IRQ_STATUS:
        cleared = write[1] & model.irq_status
        if cleared & 1 and inputs["evt_link_down"]:
            event("clear_with_event_link_down")
        if cleared & 2 and inputs["stat_crc_error"]:
            event("clear_with_event_link_error")
        if cleared & 4 and inputs["evt_protocol_error"]:
            event("clear_with_event_protocol_error")
    if inputs["evt_protocol_error"]:
        event("error_while_logged" if model.irq_status & 4 else "error_after_clear")


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))


def missing():
    """Bins of the event point not hit so far."""
    point = coverage_db["regs.event"]
    return [name for name in EVENTS if not point.detailed_coverage.get(name)]
