"""Cycle model of the agent register maps of both builds."""

import copy

from regs_map import H

WORD_MASK = 0xFFFF_FFFF
COUNT_MAX = WORD_MASK
LINE_MASK = (1 << 45) - 1
RING_INDEX_MASK = H.RING_INDEX_MASK

# Counters of both builds: offset, register name and the input that feeds it
LINK_COUNTERS = (
    (H.REG_CNT_FLITS_TX, "CNT_FLITS_TX", "stat_flit_tx"),
    (H.REG_CNT_SLOTS_TX, "CNT_SLOTS_TX", "stat_slots_tx"),
    (H.REG_CNT_DATA_TX, "CNT_DATA_TX", "stat_data_slots_tx"),
    (H.REG_CNT_FLITS_RX, "CNT_FLITS_RX", "stat_flit_rx"),
    (H.REG_CNT_CRC_ERR, "CNT_CRC_ERR", "stat_crc_error"),
    (H.REG_CNT_REPLAY, "CNT_REPLAY", "stat_replay"),
    (H.REG_CNT_IDLE_TX, "CNT_IDLE_TX", "stat_idle_tx"),
    (H.REG_CNT_CYCLES, "CNT_CYCLES", "link_up"),
    (H.REG_CNT_SLOTS_RX, "CNT_SLOTS_RX", "stat_slots_rx"),
    (H.REG_CNT_DATA_RX, "CNT_DATA_RX", "stat_data_slots_rx"),
)

DEVICE_COUNTERS = (
    (H.REG_CNT_READS, "CNT_READS", "stat_read"),
    (H.REG_CNT_READS_MERGED, "CNT_READS_MERGED", "stat_read_merged"),
    (H.REG_CNT_FOLLOWUPS, "CNT_FOLLOWUPS", "stat_followup"),
    (H.REG_CNT_READ_REQS, "CNT_READ_REQS", "stat_read_req"),
    (H.REG_CNT_SECTORS_REQ, "CNT_SECTORS_REQ", "stat_sectors_req"),
    (H.REG_CNT_SECTORS_RX, "CNT_SECTORS_RX", "stat_sectors_rx"),
    (H.REG_CNT_SECTORS_DISCARDED, "CNT_SECTORS_DISCARDED", "stat_sectors_discarded"),
    (H.REG_CNT_WRITES, "CNT_WRITES", "stat_write"),
    (H.REG_CNT_RECALLS, "CNT_RECALLS", "stat_recall"),
    (H.REG_CNT_RECALLS_DONE, "CNT_RECALLS_DONE", "stat_recall_done"),
    (H.REG_CNT_VICTIM_WAITS, "CNT_VICTIM_WAITS", "stat_victim_wait"),
    (H.REG_CNT_HOST_REQS, "CNT_HOST_REQS", "stat_host_req"),
    (H.REG_CNT_HOST_PARKED, "CNT_HOST_PARKED", "stat_parked"),
)

HOST_COUNTERS = (
    (H.REG_CNT_CLIENT_HITS, "CNT_CLIENT_HITS", "stat_hit"),
    (H.REG_CNT_CLIENT_MISSES, "CNT_CLIENT_MISSES", "stat_miss"),
    (H.REG_CNT_SNOOPS, "CNT_SNOOPS", "stat_snoop"),
    (H.REG_CNT_WRITEBACKS, "CNT_WRITEBACKS", "stat_writeback"),
    (H.REG_CNT_PROXY_READS, "CNT_PROXY_READS", "stat_proxy_read"),
    (H.REG_CNT_PROXY_CLAIMS, "CNT_PROXY_CLAIMS", "stat_proxy_claim"),
    (H.REG_CNT_PROXY_WRITES, "CNT_PROXY_WRITES", "stat_proxy_write"),
    (H.REG_CNT_RECALLS_RX, "CNT_RECALLS_RX", "stat_recall_rx"),
    (H.REG_CNT_RECALL_LINES, "CNT_RECALL_LINES", "stat_recall_line"),
    (H.REG_CNT_POISON, "CNT_POISON", "evt_poison_error"),
)

# Error-log classes: event input, code (an input name or a constant) and address input
LOG_CLASSES = {
    H.LOG_PROTOCOL: ("protocol", "evt_protocol_count", "evt_protocol_code", "evt_protocol_addr"),
    H.LOG_LINK: ("link", "stat_crc_error", H.ERR_LINK, "stat_crc_seq"),
    H.LOG_MEMORY: ("memory", "evt_memory_error", "evt_memory_code", "evt_memory_line"),
    H.LOG_RING: ("ring", "evt_ring_error", "evt_ring_cause", "evt_ring_index"),
    H.LOG_POISON: ("poison", "evt_poison_error", H.ERR_POISON, "evt_poison_line"),
}

# Interrupt bits and the input that sets each
IRQ_EVENTS = (
    (H.IRQ_LINK_DOWN, "evt_link_down"),
    (H.IRQ_LINK_ERROR, "stat_crc_error"),
    (H.IRQ_PROTOCOL_ERROR, "evt_protocol_count"),
    (H.IRQ_RING_COMPLETE, "evt_ring_complete"),
    (H.IRQ_RING_ERROR, "evt_ring_error"),
    (H.IRQ_MEMORY_ERROR, "evt_memory_error"),
    (H.IRQ_POISON, "evt_poison_error"),
)

# Every input of one instance, with its width
INPUT_WIDTHS = {
    "link_up": 1, "evt_link_down": 1, "filter_trusted": 1,
    "stat_flit_tx": 1, "stat_slots_tx": 3, "stat_data_slots_tx": 3, "stat_flit_rx": 1,
    "stat_crc_error": 1, "stat_crc_seq": 8, "stat_replay": 1, "stat_idle_tx": 1,
    "stat_slots_rx": 3, "stat_data_slots_rx": 3,
    "stat_read": 1, "stat_read_merged": 1, "stat_followup": 1, "stat_read_req": 1,
    "stat_sectors_req": 4, "stat_sectors_rx": 4, "stat_sectors_discarded": 4, "stat_write": 1,
    "filter_valid_count": 14, "stat_recall": 1, "stat_recall_done": 1, "stat_victim_wait": 1,
    "stat_host_req": 1, "stat_parked": 1,
    "stat_hit": 1, "stat_miss": 1, "stat_snoop": 1, "stat_writeback": 1, "stat_proxy_read": 1,
    "stat_proxy_claim": 1, "stat_proxy_write": 1, "stat_recall_rx": 1, "stat_recall_line": 1,
    "recalls_in_flight": 6,
    "evt_protocol_count": 3, "evt_protocol_code": 3, "evt_protocol_addr": 45,
    "evt_memory_error": 1, "evt_memory_code": 3, "evt_memory_line": 45,
    "evt_poison_error": 1, "evt_poison_line": 45,
    "ring_head": 16, "ring_done": 16, "ring_busy": 1, "ring_stopped": 1,
    "evt_ring_complete": 1, "evt_ring_error": 1, "evt_ring_cause": 4, "evt_ring_index": 16,
}
INPUTS = tuple(INPUT_WIDTHS)


class RegisterMap:
    """Offsets, names and kinds of one build's registers."""

    def __init__(self, device):
        self.device = device
        self.id_value = H.ID_DEVICE if device else H.ID_HOST
        self.irq_mask = H.IRQ_DEVICE_MASK if device else H.IRQ_HOST_MASK
        self.counters = {offset: (name, source) for offset, name, source in
                         LINK_COUNTERS + (DEVICE_COUNTERS if device else HOST_COUNTERS)}
        if device:
            self.gauges = {H.REG_FILTER_VALID: "FILTER_VALID", H.REG_FILTER_HIGH: "FILTER_HIGH",
                           H.REG_RECALLS_IN_FLIGHT: "RECALLS_IN_FLIGHT"}
            self.recalls_offset = H.REG_RECALLS_IN_FLIGHT
            self.log_classes = (H.LOG_PROTOCOL, H.LOG_LINK, H.LOG_MEMORY, H.LOG_RING)
        else:
            self.gauges = {H.REG_HOST_RECALLS_IN_FLIGHT: "HOST_RECALLS_IN_FLIGHT"}
            self.recalls_offset = H.REG_HOST_RECALLS_IN_FLIGHT
            self.log_classes = (H.LOG_PROTOCOL, H.LOG_LINK, H.LOG_MEMORY, H.LOG_POISON)

        self.names = {
            H.REG_ID: "ID", H.REG_VERSION: "VERSION", H.REG_CONTROL: "CONTROL", H.REG_STATUS: "STATUS",
            H.REG_IRQ_STATUS: "IRQ_STATUS", H.REG_IRQ_ENABLE: "IRQ_ENABLE", H.REG_ERROR_LOG: "ERROR_LOG",
            H.REG_CNT_CONTROL: "CNT_CONTROL",
        }
        for offset, (name, _) in self.counters.items():
            self.names[offset] = name
        self.names.update(self.gauges)
        for offset in self.statistics():
            self.names[offset + H.REG_SNAPSHOT_OFFSET] = self.names[offset] + " shadow"
        if device:
            self.names.update({
                H.REG_RING_BASE_LO: "RING_BASE_LO", H.REG_RING_BASE_HI: "RING_BASE_HI",
                H.REG_RING_SIZE: "RING_SIZE", H.REG_RING_TAIL: "RING_TAIL", H.REG_RING_HEAD: "RING_HEAD",
                H.REG_RING_DONE: "RING_DONE", H.REG_RING_CONTROL: "RING_CONTROL",
                H.REG_RING_ERROR: "RING_ERROR",
            })
        for log_class in self.log_classes:
            base = H.log_code(log_class)
            label = LOG_CLASSES[log_class][0]
            for step, part in enumerate(("CODE", "ADDR_LO", "ADDR_HI", "COUNT")):
                self.names[base + 4 * step] = f"{label} log {part}"

        self.writable = [H.REG_CONTROL, H.REG_IRQ_STATUS, H.REG_IRQ_ENABLE, H.REG_CNT_CONTROL]
        self.writable += [H.log_code(log_class) for log_class in self.log_classes]
        if device:
            self.writable += [H.REG_RING_BASE_LO, H.REG_RING_BASE_HI, H.REG_RING_SIZE,
                              H.REG_RING_TAIL, H.REG_RING_CONTROL]
        self.defined = sorted(self.names)
        self.undefined = [offset for offset in range(0, 1 << 12, 4) if offset not in self.names]

    def statistics(self):
        """Offsets of every counter and gauge, which have a shadow."""
        return sorted(list(self.counters) + list(self.gauges))

    def name(self, offset):
        return self.names.get(offset, f"undefined {offset:#05x}")


DEVICE_MAP = RegisterMap(True)
HOST_MAP = RegisterMap(False)


class Log:
    def __init__(self):
        self.valid = 0
        self.code = 0
        self.addr = 0
        self.count = 0

    def step(self, errors, code, addr, clear):
        """errors is how many errors the class reports in this cycle; each one counts."""
        if clear or (errors and not self.valid):
            self.valid = int(bool(errors))
            self.code = code if errors else 0
            self.addr = addr if errors else 0
            self.count = errors - 1 if errors else 0
        elif errors:
            self.count = min(COUNT_MAX, self.count + errors)


class RegisterModel:
    """Register state between two clock edges.

    step() takes the inputs and the APB write of one cycle and moves the state
    across the edge that ends it. The state is unknown until the first edge
    with rst_n low. Statistics inputs are staged for one edge and added at the
    next, so an event of cycle t is in a read whose setup cycle is t + 2.
    """

    def __init__(self, register_map):
        self.map = register_map
        self.id_value = register_map.id_value
        self.reset()
        self.known = False

    def reset(self):
        self.known = True
        self.control = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.error_log = 0
        self.staged = dict.fromkeys(self.map.counters, 0)
        self.counters = dict.fromkeys(self.map.counters, 0)
        self.shadows = dict.fromkeys(self.map.statistics(), 0)
        self.filter_valid = 0
        self.filter_high = 0
        self.recalls = 0
        self.logs = {log_class: Log() for log_class in self.map.log_classes}
        self.ring_base_lo = 0
        self.ring_base_hi = 0
        self.ring_size = H.RING_SIZE_MIN
        self.ring_tail = 0
        self.ring_enable = 0
        self.ring_error = (0, 0, 0)

    def snapshot(self):
        """A copy of the state, for a read that returns the value of an earlier cycle."""
        return copy.deepcopy(self)

    # Reads

    def gauge(self, offset):
        if offset == H.REG_FILTER_VALID and self.map.device:
            return self.filter_valid
        if offset == H.REG_FILTER_HIGH and self.map.device:
            return self.filter_high
        return self.recalls

    def read(self, address, inputs):
        """(data, pslverr) of a read whose setup cycle has this state and these inputs."""
        device = self.map.device
        if address not in self.map.names:
            return 0, True
        if address == H.REG_ID:
            return self.id_value, False
        if address == H.REG_VERSION:
            return H.VERSION_1_0, False
        if address == H.REG_CONTROL:
            return self.control, False
        if address == H.REG_STATUS:
            status = H.STATUS_LINK_UP if inputs["link_up"] else 0
            if device and inputs["filter_trusted"]:
                status |= H.STATUS_FILTER_TRUSTED
            if device and inputs["ring_busy"]:
                status |= H.STATUS_RING_BUSY
            return status, False
        if address == H.REG_IRQ_STATUS:
            return self.irq_status, False
        if address == H.REG_IRQ_ENABLE:
            return self.irq_enable, False
        if address == H.REG_ERROR_LOG:
            return self.error_log, False
        if address == H.REG_CNT_CONTROL:
            return 0, False
        if address in self.counters:
            return self.counters[address], False
        if address in self.map.gauges:
            return self.gauge(address), False
        if address - H.REG_SNAPSHOT_OFFSET in self.shadows:
            return self.shadows[address - H.REG_SNAPSHOT_OFFSET], False
        if H.REG_LOG_BASE <= address < H.log_code(H.LOG_CLASSES):
            log = self.logs[(address - H.REG_LOG_BASE) // H.REG_LOG_STRIDE]
            part = (address - H.REG_LOG_BASE) % H.REG_LOG_STRIDE
            return (log.code | (H.LOG_CODE_VALID if log.valid else 0), log.addr & WORD_MASK,
                    log.addr >> 32, log.count)[part // 4], False
        return self.read_ring(address, inputs), False

    def read_ring(self, address, inputs):
        if address == H.REG_RING_BASE_LO:
            return self.ring_base_lo
        if address == H.REG_RING_BASE_HI:
            return self.ring_base_hi
        if address == H.REG_RING_SIZE:
            return self.ring_size
        if address == H.REG_RING_TAIL:
            return self.ring_tail
        if address == H.REG_RING_HEAD:
            return inputs["ring_head"]
        if address == H.REG_RING_DONE:
            return inputs["ring_done"]
        if address == H.REG_RING_CONTROL:
            return self.ring_enable | (H.RING_STOPPED if inputs["ring_stopped"] else 0)
        valid, cause, index = self.ring_error
        return (H.RING_ERROR_VALID if valid else 0) | cause << H.RING_ERROR_CAUSE_SHIFT | index

    # Outputs

    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def granule(self):
        return self.control & H.CONTROL_GRANULE_MASK

    def ring_outputs(self):
        return {
            "cfg_ring_base": self.ring_base_hi << 32 | self.ring_base_lo,
            "cfg_ring_log_size": self.ring_size,
            "cfg_ring_tail": self.ring_tail,
            "cfg_ring_enable": self.ring_enable,
        }

    def ring_pulses(self, write, inputs):
        """(ring_restart, ring_clear) in the access cycle of this write."""
        if write is None or not self.map.device:
            return 0, 0
        address, data = write
        idle = not self.ring_enable and not inputs["ring_busy"]
        restart = int(address == H.REG_RING_CONTROL and bool(data & H.RING_RESTART))
        size = data & H.RING_SIZE_MASK
        clear = idle and (address in (H.REG_RING_BASE_LO, H.REG_RING_BASE_HI)
                          or (address == H.REG_RING_SIZE and H.RING_SIZE_MIN <= size <= H.RING_SIZE_MAX))
        return restart, int(clear)

    # One edge

    def step(self, inputs, write=None, reset=False):
        """Advance one edge. write is (address, data) of a write that completes at it."""
        if reset:
            self.reset()
            return
        snapshot = clear = False
        irq_clear = 0
        log_clear = None
        restart, ring_clear = self.ring_pulses(write, inputs)
        if write is not None and write[0] in self.map.names:
            address, data = write
            if address == H.REG_CONTROL:
                self.control = data & H.CONTROL_GRANULE_MASK
            elif address == H.REG_IRQ_ENABLE:
                self.irq_enable = data & self.map.irq_mask
            elif address == H.REG_IRQ_STATUS:
                irq_clear = data & self.map.irq_mask
            elif address == H.REG_CNT_CONTROL:
                snapshot = bool(data & H.CNT_SNAPSHOT)
                clear = bool(data & H.CNT_CLEAR)
            elif H.REG_LOG_BASE <= address < H.log_code(H.LOG_CLASSES):
                if (address - H.REG_LOG_BASE) % H.REG_LOG_STRIDE == 0:
                    log_clear = (address - H.REG_LOG_BASE) // H.REG_LOG_STRIDE
            elif self.map.device:
                self.write_ring(address, data, ring_clear)

        # Interrupts: the clear lands first, so an event in the clearing cycle stays set
        self.irq_status &= ~irq_clear
        protocol_clear = irq_clear & H.IRQ_PROTOCOL_ERROR
        if inputs["evt_protocol_count"]:
            if protocol_clear or not self.irq_status & H.IRQ_PROTOCOL_ERROR:
                self.error_log = inputs["evt_protocol_code"]
        elif protocol_clear:
            self.error_log = 0
        for bit, name in IRQ_EVENTS:
            if inputs[name]:
                self.irq_status |= bit
        self.irq_status &= self.map.irq_mask

        # Counters
        for offset, (_, source) in self.map.counters.items():
            total = (self.counters[offset] + self.staged[offset]) & WORD_MASK
            if snapshot:
                self.shadows[offset] = total
            self.counters[offset] = 0 if clear else total
            self.staged[offset] = inputs[source]

        # Gauges
        filter_valid = inputs["filter_valid_count"] if self.map.device else 0
        filter_high = max(self.filter_high, filter_valid)
        if snapshot:
            self.shadows[self.map.recalls_offset] = inputs["recalls_in_flight"]
            if self.map.device:
                self.shadows[H.REG_FILTER_VALID] = filter_valid
                self.shadows[H.REG_FILTER_HIGH] = filter_high
        self.filter_valid = filter_valid
        self.filter_high = filter_valid if clear else filter_high
        self.recalls = inputs["recalls_in_flight"]

        # Error logs
        for log_class, log in self.logs.items():
            _, event, code, addr = LOG_CLASSES[log_class]
            code_value = inputs[code] if isinstance(code, str) else code
            log.step(inputs[event], code_value, inputs[addr], log_class == log_clear)

        # Ring error: a new error wins over a restart
        if self.map.device:
            if inputs["evt_ring_error"]:
                self.ring_error = (1, inputs["evt_ring_cause"], inputs["evt_ring_index"])
            elif restart:
                self.ring_error = (0,) + self.ring_error[1:]

    def write_ring(self, address, data, ring_clear):
        if address == H.REG_RING_BASE_LO and ring_clear:
            self.ring_base_lo = data & H.RING_BASE_LO_MASK
        elif address == H.REG_RING_BASE_HI and ring_clear:
            self.ring_base_hi = data & H.RING_BASE_HI_MASK
        elif address == H.REG_RING_SIZE and ring_clear:
            self.ring_size = data & H.RING_SIZE_MASK
        elif address == H.REG_RING_TAIL:
            self.ring_tail = data & RING_INDEX_MASK & ((1 << self.ring_size) - 1)
        elif address == H.REG_RING_CONTROL:
            self.ring_enable = data & H.RING_ENABLE
        if ring_clear:
            self.ring_tail = 0
