"""Register values after the power-up reset, read before the link can come up."""

import cocotb
from cocotb.utils import get_sim_time

from dv.model import defs, error_logs

LINK_COUNTERS = ("CNT_FLITS_TX", "CNT_SLOTS_TX", "CNT_DATA_TX", "CNT_FLITS_RX", "CNT_CRC_ERR", "CNT_REPLAY",
                 "CNT_IDLE_TX", "CNT_CYCLES", "CNT_SLOTS_RX", "CNT_DATA_RX")
DEVICE_COUNTERS = ("CNT_READS", "CNT_READS_MERGED", "CNT_FOLLOWUPS", "CNT_READ_REQS", "CNT_SECTORS_REQ",
                   "CNT_SECTORS_RX", "CNT_SECTORS_DISCARDED", "CNT_WRITES", "FILTER_VALID", "FILTER_HIGH",
                   "CNT_RECALLS", "CNT_RECALLS_DONE", "RECALLS_IN_FLIGHT", "CNT_VICTIM_WAITS", "CNT_HOST_REQS",
                   "CNT_HOST_PARKED")
HOST_COUNTERS = ("CNT_CLIENT_HITS", "CNT_CLIENT_MISSES", "CNT_SNOOPS", "CNT_WRITEBACKS", "CNT_PROXY_READS",
                 "CNT_PROXY_CLAIMS", "CNT_PROXY_WRITES", "CNT_RECALLS_RX", "CNT_RECALL_LINES",
                 "HOST_RECALLS_IN_FLIGHT", "CNT_POISON")
RING_REGISTERS = ("RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "RING_TAIL", "RING_HEAD", "RING_DONE",
                  "RING_CONTROL", "RING_ERROR")
LOG_CLASSES = {"device": (error_logs.PROTOCOL, error_logs.LINK, error_logs.MEMORY, error_logs.RING),
               "host": (error_logs.PROTOCOL, error_logs.LINK, error_logs.MEMORY, error_logs.POISON)}
LOG_REGISTERS = ("CODE", "ADDR_LO", "ADDR_HI", "COUNT")
ALL_BITS = 0xFFFFFFFF


def reset_values(regs, agent):
    """(name, offset, expected, compared bits) of every register of one build, in two lists: those that
    the link's bring-up can change, and the rest."""

    def named(names, value=0):
        return [(name, regs.offset(name), value, ALL_BITS) for name in names]

    def log(log_class):
        code = error_logs.LOG_BASE + error_logs.LOG_STRIDE * log_class
        return [(f"{error_logs.NAMES[log_class]} log {field}", code + 4 * index, 0, ALL_BITS)
                for index, field in enumerate(LOG_REGISTERS)]

    # LINK_DOWN is set once after reset when bring-up starts, so it may or may not be set yet
    irq_bits = ALL_BITS & ~regs.field("IRQ_LINK_DOWN", 1)
    early = named(["STATUS"]) + [("IRQ_STATUS", regs.offset("IRQ_STATUS"), 0, irq_bits)]
    early += named(LINK_COUNTERS) + log(error_logs.LINK)

    counters = LINK_COUNTERS + (DEVICE_COUNTERS if agent == "device" else HOST_COUNTERS)
    shadow = regs.values["REG_SNAPSHOT_OFFSET"]
    late = named(["ID"], defs.ID_DEVICE if agent == "device" else defs.ID_HOST) + named(["VERSION"], defs.VERSION)
    late += named(["CONTROL", "IRQ_ENABLE", "ERROR_LOG", "CNT_CONTROL"])
    late += named(counters[len(LINK_COUNTERS):])
    late += [(f"{name} shadow", regs.offset(name) + shadow, 0, ALL_BITS) for name in counters]
    if agent == "device":
        late += named(name for name in RING_REGISTERS if name != "RING_SIZE")
        late += named(["RING_SIZE"], 1)
    for log_class in LOG_CLASSES[agent]:
        if log_class != error_logs.LINK:
            late += log(log_class)
    return early, late


async def read_agent(agent, regs, released_ps, clock_ps):
    """Mismatches of one agent, the registers that bring-up can change read inside the quiet time."""
    early, late = reset_values(regs, agent)
    mismatches = []

    async def compare(registers):
        for name, offset, expected, bits in registers:
            value = await regs.read_offset(offset)
            if value & bits != expected & bits:
                masked = "" if bits == ALL_BITS else f" in bits {bits:#010x}"
                mismatches.append(f"{agent} {name} ({offset:#05x}) read {value:#010x}, "
                                  f"expected {expected:#010x}{masked}")

    await compare(early)

    # A read returns here in the cycle after its setup cycle, counted from the first cycle out of reset
    setup_cycle = int((get_sim_time("ps") - released_ps) // clock_ps) - 1
    if setup_cycle >= defs.LINK_QUIET:
        mismatches.append(f"{agent}: the last link register was read in cycle {setup_cycle}, "
                          f"after the quiet time of {defs.LINK_QUIET} cycles")

    await compare(late)
    return mismatches


async def check_reset_values(dev_regs, host_regs, released_ps, clock_ps):
    """Both agents' registers against their reset values, read in parallel. Call in the cycle that the
    resets end, before any APB write."""
    device = cocotb.start_soon(read_agent("device", dev_regs, released_ps, clock_ps))
    host = cocotb.start_soon(read_agent("host", host_regs, released_ps, clock_ps))
    mismatches = await device + await host
    if mismatches:
        raise AssertionError("registers after the power-up reset: " + "; ".join(mismatches))
