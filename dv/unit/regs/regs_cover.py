"""Cover points of the register block tests."""

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db, coverage_section

from regs_map import H
from regs_model import DEVICE_MAP, HOST_MAP, LOG_CLASSES

MAPS = {"dev": DEVICE_MAP, "host": HOST_MAP}
OFFSET_BINS = {prefix: register_map.defined + ["undefined"] for prefix, register_map in MAPS.items()}
LOG_NAMES = [name for name, *_ in LOG_CLASSES.values()]

EVENTS = [
    "clear_with_event_link_down", "clear_with_event_link_error", "clear_with_event_protocol_error",
    "clear_with_event_ring_complete", "clear_with_event_ring_error", "clear_with_event_memory_error",
    "clear_with_event_poison",
    "error_while_logged", "error_after_clear", "irq_rise", "irq_fall", "counter_read_while_counting",
    "status_read_after_toggle", "write_undefined", "write_read_only", "transfer_offered_in_reset",
    "access_first_cycle_after_reset", "reset_mid_traffic",
    "snapshot", "clear", "snapshot_and_clear", "clear_with_count_pending", "shadow_read_after_snapshot",
    "filter_high_above_valid", "filter_high_cleared_below", "gauge_read_after_change",
    "other_build_offset_read", "ring_pointer_write_while_enabled", "ring_pointer_write_while_busy",
    "ring_size_out_of_range", "ring_clear", "ring_restart", "ring_tail_masked", "ring_error_with_restart",
    "ring_head_read_after_change",
] + [f"log_{name}_first" for name in LOG_NAMES] + [f"log_{name}_counted" for name in LOG_NAMES] + [
    f"log_{name}_clear_with_error" for name in LOG_NAMES]

IRQ_NAMES = {
    H.IRQ_LINK_DOWN: "link_down", H.IRQ_LINK_ERROR: "link_error", H.IRQ_PROTOCOL_ERROR: "protocol_error",
    H.IRQ_RING_COMPLETE: "ring_complete", H.IRQ_RING_ERROR: "ring_error", H.IRQ_MEMORY_ERROR: "memory_error",
    H.IRQ_POISON: "poison",
}
IRQ_INPUTS = {
    H.IRQ_LINK_DOWN: "evt_link_down", H.IRQ_LINK_ERROR: "stat_crc_error",
    H.IRQ_PROTOCOL_ERROR: "evt_protocol_count", H.IRQ_RING_COMPLETE: "evt_ring_complete",
    H.IRQ_RING_ERROR: "evt_ring_error", H.IRQ_MEMORY_ERROR: "evt_memory_error", H.IRQ_POISON: "evt_poison_error",
}


def offset_bin(side, address):
    return address if address in side.map.names else "undefined"


def access_section(prefix):
    return coverage_section(
        CoverPoint(f"regs.{prefix}.access.offset", xf=lambda side, address, write: offset_bin(side, address),
                   bins=OFFSET_BINS[prefix]),
        CoverPoint(f"regs.{prefix}.access.write", xf=lambda side, address, write: write, bins=[True, False]),
        CoverCross(f"regs.{prefix}.access.offset_x_write",
                   items=[f"regs.{prefix}.access.offset", f"regs.{prefix}.access.write"]),
    )


def cycle_section(prefix):
    mask = MAPS[prefix].irq_mask
    bits = [bit for bit in IRQ_NAMES if bit & mask]
    return coverage_section(
        CoverPoint(f"regs.{prefix}.irq_status", xf=lambda model, inputs: model.irq_status,
                   rel=lambda value, bit: bool(value & bit), bins=bits, inj=False),
        CoverPoint(f"regs.{prefix}.irq_enable", xf=lambda model, inputs: model.irq_enable,
                   rel=lambda value, bit: bool(value & bit), bins=bits, inj=False),
        CoverPoint(f"regs.{prefix}.granule", xf=lambda model, inputs: model.granule(), bins=list(range(4))),
        CoverPoint(f"regs.{prefix}.error_code",
                   xf=lambda model, inputs: inputs["evt_protocol_code"] if inputs["evt_protocol_count"] else None,
                   bins=list(range(H.ERR_SLVERR, H.ERR_PROTOCOL + 1))),
        CoverPoint(f"regs.{prefix}.slots_tx", xf=lambda model, inputs: inputs["stat_slots_tx"], bins=list(range(8))),
        CoverPoint(f"regs.{prefix}.data_slots_tx", xf=lambda model, inputs: inputs["stat_data_slots_tx"],
                   bins=list(range(8))),
        CoverPoint(f"regs.{prefix}.sectors_rx", xf=lambda model, inputs: inputs["stat_sectors_rx"],
                   bins=list(range(9))),
    )


ACCESS = {prefix: access_section(prefix)(lambda side, address, write: None) for prefix in MAPS}
CYCLE = {prefix: cycle_section(prefix)(lambda model, inputs: None) for prefix in MAPS}


@coverage_section(CoverPoint("regs.event", xf=lambda name: name, bins=EVENTS))
def event(name):
    pass


def access(side, address, write, inputs, model):
    ACCESS[side.prefix](side, address, write)
    if not write:
        return
    if address not in side.map.names:
        event("write_undefined")
        return
    if address not in side.map.writable:
        event("write_read_only")
    if side.device and address in (H.REG_RING_BASE_LO, H.REG_RING_BASE_HI, H.REG_RING_SIZE):
        if model.ring_enable:
            event("ring_pointer_write_while_enabled")
        elif inputs["ring_busy"]:
            event("ring_pointer_write_while_busy")


def cycle(side, inputs, write, model):
    CYCLE[side.prefix](model, inputs)
    if write is not None:
        written(side, inputs, write, model)
    if inputs["evt_protocol_count"]:
        event("error_while_logged" if model.irq_status & H.IRQ_PROTOCOL_ERROR else "error_after_clear")
    for log_class, log in model.logs.items():
        name, valid = LOG_CLASSES[log_class][:2]
        if inputs[valid]:
            event(f"log_{name}_counted" if log.valid else f"log_{name}_first")
    if side.device and model.filter_high > model.filter_valid:
        event("filter_high_above_valid")


def written(side, inputs, write, model):
    address, data = write
    if address == H.REG_IRQ_STATUS:
        cleared = data & model.irq_status
        for bit, name in IRQ_NAMES.items():
            if cleared & bit and inputs[IRQ_INPUTS[bit]]:
                event(f"clear_with_event_{name}")
    elif address == H.REG_CNT_CONTROL:
        snapshot = bool(data & H.CNT_SNAPSHOT)
        clear = bool(data & H.CNT_CLEAR)
        if snapshot and clear:
            event("snapshot_and_clear")
        elif snapshot:
            event("snapshot")
        elif clear:
            event("clear")
        if clear and any(model.staged.values()):
            event("clear_with_count_pending")
        if clear and side.device and inputs["filter_valid_count"] < model.filter_high:
            event("filter_high_cleared_below")
    elif address in [H.log_code(log_class) for log_class in side.map.log_classes]:
        log_class = (address - H.REG_LOG_BASE) // H.REG_LOG_STRIDE
        name, valid = LOG_CLASSES[log_class][:2]
        if inputs[valid]:
            event(f"log_{name}_clear_with_error")
    if side.device:
        restart, clear = model.ring_pulses(write, inputs)
        if restart:
            event("ring_restart")
            if inputs["evt_ring_error"]:
                event("ring_error_with_restart")
        if clear:
            event("ring_clear")
        if address == H.REG_RING_SIZE and not H.RING_SIZE_MIN <= data & H.RING_SIZE_MASK <= H.RING_SIZE_MAX:
            event("ring_size_out_of_range")
        if address == H.REG_RING_TAIL and data & H.RING_INDEX_MASK >= 1 << model.ring_size:
            event("ring_tail_masked")


def read(side, address, setup_model, setup_inputs, access_inputs):
    counters = side.map.counters
    if address in counters and setup_model.staged[address]:
        event("counter_read_while_counting")
    if address == H.REG_STATUS and setup_model.read(address, access_inputs)[0] != setup_model.read(address, setup_inputs)[0]:
        event("status_read_after_toggle")
    if address - H.REG_SNAPSHOT_OFFSET in setup_model.shadows and setup_model.read(address, setup_inputs)[0]:
        event("shadow_read_after_snapshot")
    if address in side.map.gauges:
        recalls = setup_inputs["recalls_in_flight"] != setup_model.recalls
        if recalls or setup_inputs["filter_valid_count"] != setup_model.filter_valid:
            event("gauge_read_after_change")
    if side.device and address in (H.REG_RING_HEAD, H.REG_RING_DONE):
        if setup_inputs["ring_head"] != access_inputs["ring_head"] or setup_inputs["ring_done"] != access_inputs["ring_done"]:
            event("ring_head_read_after_change")
    other = MAPS["host" if side.device else "dev"]
    if address in other.names and address not in side.map.names:
        event("other_build_offset_read")


def export(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path(".")
    coverage_db.export_to_yaml(str(folder / f"coverage_{name}.yml"))


def missing():
    """Bins of the event point not hit so far."""
    point = coverage_db["regs.event"]
    return [name for name in EVENTS if not point.detailed_coverage.get(name)]
