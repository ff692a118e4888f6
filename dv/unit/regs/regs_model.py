"""Cycle model of the agent register map."""

from model import defs

WORD_MASK = 0xFFFF_FFFF
GRANULE_MASK = 0x3
IRQ_LINK_DOWN = 1 << 0
IRQ_LINK_ERROR = 1 << 1
IRQ_PROTOCOL_ERROR = 1 << 2
IRQ_MASK = IRQ_LINK_DOWN | IRQ_LINK_ERROR | IRQ_PROTOCOL_ERROR

# Counter offsets and the input that feeds each one
COUNTERS = {
    defs.REG_CNT_FLITS_TX: "stat_flit_tx",
    defs.REG_CNT_SLOTS_TX: "stat_slots_tx",
    defs.REG_CNT_DATA_TX: "stat_data_slots_tx",
    defs.REG_CNT_FLITS_RX: "stat_flit_rx",
    defs.REG_CNT_CRC_ERR: "stat_crc_error",
    defs.REG_CNT_REPLAY: "stat_replay",
}

REGISTERS = {
    defs.REG_ID: "ID",
    defs.REG_VERSION: "VERSION",
    defs.REG_CONTROL: "CONTROL",
    defs.REG_STATUS: "STATUS",
    defs.REG_IRQ_STATUS: "IRQ_STATUS",
    defs.REG_IRQ_ENABLE: "IRQ_ENABLE",
    defs.REG_ERROR_LOG: "ERROR_LOG",
    defs.REG_CNT_FLITS_TX: "CNT_FLITS_TX",
    defs.REG_CNT_SLOTS_TX: "CNT_SLOTS_TX",
    defs.REG_CNT_DATA_TX: "CNT_DATA_TX",
    defs.REG_CNT_FLITS_RX: "CNT_FLITS_RX",
    defs.REG_CNT_CRC_ERR: "CNT_CRC_ERR",
    defs.REG_CNT_REPLAY: "CNT_REPLAY",
}

INPUTS = (
    "link_up", "filter_trusted", "evt_link_down", "evt_protocol_error", "evt_error_code",
    "stat_flit_tx", "stat_slots_tx", "stat_data_slots_tx", "stat_flit_rx", "stat_crc_error", "stat_replay",
)


def register_name(address):
    return REGISTERS.get(address, f"undefined {address:#05x}")


class RegisterModel:
    """Register state between two clock edges.

    step() takes the inputs and the APB write of one cycle and moves the state
    across the edge that ends it. The state is unknown until the first edge
    with rst_n low.
    """

    def __init__(self, id_value):
        self.id_value = id_value
        self.known = False
        self.reset()
        self.known = False

    def reset(self):
        self.known = True
        self.control = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.error_log = 0
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.link_up = 0
        self.filter_trusted = 0

    def read(self, address, inputs):
        """(data, pslverr) of a read in this cycle, with STATUS taken from this cycle's inputs."""
        if address == defs.REG_ID:
            return self.id_value, False
        if address == defs.REG_VERSION:
            return defs.VERSION, False
        if address == defs.REG_CONTROL:
            return self.control, False
        if address == defs.REG_STATUS:
            return inputs["link_up"] | inputs["filter_trusted"] << 1, False
        if address == defs.REG_IRQ_STATUS:
            return self.irq_status, False
        if address == defs.REG_IRQ_ENABLE:
            return self.irq_enable, False
        if address == defs.REG_ERROR_LOG:
            return self.error_log, False
        if address in self.counters:
            return self.counters[address], False
        return 0, True

    def snapshot(self):
        """A copy of the state, for a read that returns the value of an earlier cycle."""
        copy = RegisterModel(self.id_value)
        copy.__dict__.update(self.__dict__)
        copy.counters = dict(self.counters)
        return copy

    def irq(self):
        return int(bool(self.irq_status & self.irq_enable))

    def granule(self):
        return self.control & GRANULE_MASK

    def step(self, inputs, write=None, reset=False):
        """Advance one edge. write is (address, data) of a write that completes at it."""
        if reset:
            self.reset()
            return
        if write is not None:
            address, data = write
            if address == defs.REG_CONTROL:
                self.control = data & GRANULE_MASK
            elif address == defs.REG_IRQ_ENABLE:
                self.irq_enable = data & IRQ_MASK
            elif address == defs.REG_IRQ_STATUS:
                self.irq_status &= ~data & IRQ_MASK

        # Events land after the clear, so an event in the clearing cycle stays set
        if inputs["evt_protocol_error"]:
            if not self.irq_status & IRQ_PROTOCOL_ERROR:
                self.error_log = inputs["evt_error_code"]
            self.irq_status |= IRQ_PROTOCOL_ERROR
        elif not self.irq_status & IRQ_PROTOCOL_ERROR:
            self.error_log = 0
        if inputs["evt_link_down"]:
            self.irq_status |= IRQ_LINK_DOWN
        if inputs["stat_crc_error"]:
            self.irq_status |= IRQ_LINK_ERROR

        for address, name in COUNTERS.items():
            self.counters[address] = (self.counters[address] + inputs[name]) & WORD_MASK
