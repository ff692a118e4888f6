"""Drivers, scoreboard and watchdog of the register block testbench."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

import regs_cover
from regs_model import DEVICE_MAP, HOST_MAP, INPUT_WIDTHS, INPUTS, RegisterModel

CLOCK_NS = 2.5
WATCHDOG_CYCLES = 200
SIDES = {"dev": DEVICE_MAP, "host": HOST_MAP}
FILTER_ENTRIES = 8192
RECALL_TRACKERS = 32

LEVELS = ("link_up", "filter_trusted", "ring_busy", "ring_stopped")
PULSES = ("stat_flit_tx", "stat_flit_rx", "stat_replay", "stat_idle_tx", "stat_read", "stat_read_merged",
          "stat_followup", "stat_read_req", "stat_write", "stat_recall", "stat_recall_done", "stat_victim_wait",
          "stat_host_req", "stat_parked", "stat_hit", "stat_miss", "stat_snoop", "stat_writeback",
          "stat_proxy_read", "stat_proxy_claim", "stat_proxy_write", "stat_recall_rx", "stat_recall_line")
SLOT_COUNTS = ("stat_slots_tx", "stat_data_slots_tx", "stat_slots_rx", "stat_data_slots_rx")
SECTOR_COUNTS = ("stat_sectors_req", "stat_sectors_rx", "stat_sectors_discarded")
ERRORS = ("evt_protocol_count", "evt_memory_error", "evt_poison_error", "evt_ring_error")
ERROR_FIELDS = ("evt_protocol_code", "evt_protocol_addr", "evt_memory_code", "evt_memory_line",
                "evt_poison_line", "evt_ring_cause", "evt_ring_index", "stat_crc_seq")
ONE_CYCLE = ("evt_link_down", "stat_crc_error", "evt_ring_complete") + ERRORS + PULSES + SLOT_COUNTS + SECTOR_COUNTS


class TestbenchError(AssertionError):
    pass


class Profile:
    """Rates of one stimulus phase."""

    def __init__(self, flit=0.0, slots=0.0, crc=0.0, replay=0.0, link_down=0.0, protocol=0.0, status_toggle=0.0,
                 errors=None, gauge_step=None):
        self.flit = flit
        self.slots = slots
        self.crc = crc
        self.replay = replay
        self.link_down = link_down
        self.protocol = protocol
        self.status_toggle = status_toggle
        self.errors = protocol if errors is None else errors
        self.gauge_step = status_toggle if gauge_step is None else gauge_step


IDLE = Profile()
SPARSE = Profile(flit=0.3, slots=0.3, crc=0.01, replay=0.01, link_down=0.005, protocol=0.01, status_toggle=0.02)
DENSE = Profile(flit=0.9, slots=0.9, crc=0.3, replay=0.3, link_down=0.2, protocol=0.3, status_toggle=0.2)
SATURATED = Profile(flit=1.0, slots=1.0, crc=1.0, replay=1.0, link_down=1.0, protocol=1.0, status_toggle=0.5)


def error_code():
    return random.randint(1, 5)


class Side:
    """One register block instance: APB master, input driver, model and scoreboard."""

    def __init__(self, env, prefix, register_map):
        self.env = env
        self.dut = env.dut
        self.prefix = prefix
        self.map = register_map
        self.device = register_map.device
        self.log = logging.getLogger(f"cocotb.regs.{prefix}")
        self.model = RegisterModel(register_map)
        self.apb = ApbMaster(ApbBus.from_prefix(self.dut, f"{prefix}_apb"), self.dut.clk,
                             timeout_max=WATCHDOG_CYCLES, seednum=random.getrandbits(24))
        self.apb.log.setLevel(logging.WARNING)
        # The scoreboard checks pslverr, so the master must not raise on it in its own task
        self.apb.pslverr_present = False
        self.profile = IDLE
        self.held = dict.fromkeys(INPUTS, 0)
        self.handles = {name: getattr(self.dut, f"{prefix}_{name}") for name in INPUTS}
        self.outputs = {name: getattr(self.dut, f"{prefix}_{name}") for name in
                        ("cfg_granule", "irq", "cfg_ring_base", "cfg_ring_log_size", "cfg_ring_tail",
                         "cfg_ring_enable", "ring_restart", "ring_clear")}
        self.apb_signals = {name: getattr(self.dut, f"{prefix}_apb_{name}") for name in
                            ("psel", "penable", "pwrite", "paddr", "pwdata", "prdata", "pready", "pslverr")}
        self.outstanding = 0
        self.idle_cycles = 0
        self.transfers = 0
        self.reads = []
        self.setup_state = None
        self.pready_in_reset = 0
        self.first_cycle_accesses = 0
        self.in_reset = False
        self.writes_in_reset = 0
        self.totals = dict.fromkeys(INPUTS, 0)
        for handle in self.handles.values():
            handle.value = 0

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    # APB access through the master, counted for the watchdog

    async def read(self, address):
        self.outstanding += 1
        try:
            return await self.apb.read(address)
        finally:
            self.outstanding -= 1

    async def write(self, address, data):
        self.outstanding += 1
        try:
            await self.apb.write(address, data & 0xFFFF_FFFF)
        finally:
            self.outstanding -= 1

    # Input stimulus

    def draw_inputs(self):
        profile = self.profile
        values = dict(self.held)
        for name in LEVELS:
            if random.random() < profile.status_toggle:
                values[name] ^= 1
        values["evt_link_down"] = int(random.random() < profile.link_down)
        values["stat_crc_error"] = int(random.random() < profile.crc)
        values["stat_replay"] = int(random.random() < profile.replay)
        for name in PULSES:
            if name != "stat_replay":
                values[name] = int(random.random() < profile.flit)
        for name in SLOT_COUNTS:
            values[name] = random.randint(1, 7) if random.random() < profile.slots else 0
        for name in SECTOR_COUNTS:
            values[name] = random.randint(1, 8) if random.random() < profile.slots else 0
        for name in ERRORS:
            values[name] = int(random.random() < profile.errors)
        if values["evt_protocol_count"] and random.random() < 0.3:
            values["evt_protocol_count"] = random.choice((2, 3, 5))
        values["evt_ring_complete"] = int(random.random() < profile.errors)
        if values["evt_protocol_count"] or values["evt_memory_error"] or random.random() < 0.1:
            values["evt_protocol_code"] = error_code()
            values["evt_memory_code"] = error_code()
            values["evt_ring_cause"] = random.choice((1, 2, random.getrandbits(4)))
            for name in ("evt_protocol_addr", "evt_memory_line", "evt_poison_line"):
                values[name] = random.choice((random.getrandbits(45), random.getrandbits(12), (1 << 45) - 1))
            values["evt_ring_index"] = random.getrandbits(16)
            values["stat_crc_seq"] = random.getrandbits(8)
        if random.random() < profile.gauge_step:
            self.step_gauges(values)
        return values

    def step_gauges(self, values):
        """Move the gauges and ring pointers: mostly small steps, now and then a jump."""
        count = values["filter_valid_count"]
        if random.random() < 0.1:
            count = random.choice((0, FILTER_ENTRIES, random.randint(0, FILTER_ENTRIES)))
        else:
            count = min(FILTER_ENTRIES, max(0, count + random.randint(-3, 4)))
        values["filter_valid_count"] = count
        values["recalls_in_flight"] = random.randint(0, RECALL_TRACKERS)
        values["ring_head"] = random.getrandbits(16)
        values["ring_done"] = random.getrandbits(16)

    def drive(self, values):
        for name in INPUTS:
            if values[name] != self.held[name]:
                self.handles[name].value = values[name]
        self.held = values

    # Scoreboard, run once per cycle in the read-only phase

    def fail(self, text):
        """Record a mismatch and go on, so one fault does not hide the checks after it."""
        message = f"{self.prefix} cycle {self.env.cycle}: {text}"
        self.env.errors.append(message)
        self.log.error(message)

    def stop(self, text):
        message = f"{self.prefix} cycle {self.env.cycle}: {text}"
        self.env.errors.append(message)
        raise TestbenchError(message)

    def sample(self, rst_n):
        inputs = self.held
        apb = {name: int(handle.value) for name, handle in self.apb_signals.items() if name != "prdata"}
        psel, penable, pwrite, paddr = apb["psel"], apb["penable"], apb["pwrite"], apb["paddr"]
        pready = apb["pready"]
        model = self.model
        write = None
        access = psel and penable

        if not rst_n:
            if access:
                regs_cover.event("transfer_offered_in_reset")
            if access and pready:
                self.pready_in_reset += 1
                if pwrite:
                    self.writes_in_reset += 1
            model.step(inputs, reset=True)
            self.setup_state = None
            self.in_reset = True
            return

        if self.in_reset and psel and not penable:
            self.first_cycle_accesses += 1
            regs_cover.event("access_first_cycle_after_reset")
        self.in_reset = False

        if access and pready and pwrite:
            write = (paddr, apb["pwdata"])

        if model.known:
            self.check_outputs(model, write, inputs)
            if access and not pready:
                self.fail("pready low in an access phase, the block has zero wait states")

        if psel and not penable:
            self.setup_state = (model.snapshot(), dict(inputs)) if model.known else None
        if access and pready:
            self.transfers += 1
            self.idle_cycles = 0
            regs_cover.access(self, paddr, bool(pwrite), inputs, model)
            if self.setup_state is None:
                regs_cover.event("read_setup_unknown")
            else:
                self.check_response(paddr, bool(pwrite), inputs)
        elif self.outstanding:
            self.idle_cycles += 1
            if self.idle_cycles > WATCHDOG_CYCLES:
                self.stop(f"watchdog: no APB transfer completed for {WATCHDOG_CYCLES} cycles "
                          f"with {self.outstanding} accesses waiting")

        for name in ONE_CYCLE:
            self.totals[name] += inputs[name]
        self.totals["link_up"] += inputs["link_up"]

        if model.known:
            regs_cover.cycle(self, inputs, write, model)
            irq_before = model.irq()
            model.step(inputs, write)
            if model.irq() != irq_before:
                regs_cover.event("irq_rise" if model.irq() else "irq_fall")
        else:
            model.step(inputs, write)

    def check_outputs(self, model, write, inputs):
        outputs = {name: int(handle.value) for name, handle in self.outputs.items()}
        if outputs["cfg_granule"] != model.granule():
            self.fail(f"cfg_granule {outputs['cfg_granule']} expected {model.granule()}")
        if outputs["irq"] != model.irq():
            self.fail(f"irq {outputs['irq']} expected {model.irq()} (IRQ_STATUS {model.irq_status:#x}, "
                      f"IRQ_ENABLE {model.irq_enable:#x})")
        restart, clear = model.ring_pulses(write, inputs)
        if (outputs["ring_restart"], outputs["ring_clear"]) != (restart, clear):
            self.fail(f"ring_restart {outputs['ring_restart']} ring_clear {outputs['ring_clear']}, "
                      f"expected {restart} {clear}")
        if self.device:
            for name, expected in model.ring_outputs().items():
                if outputs[name] != expected:
                    self.fail(f"{name} {outputs[name]:#x} expected {expected:#x}")

    def check_response(self, address, write, inputs):
        """A read returns the state of its setup cycle, STATUS included, and pslverr marks undefined offsets."""
        pslverr = int(self.apb_signals["pslverr"].value)
        setup_model, setup_inputs = self.setup_state
        expected, error = setup_model.read(address, setup_inputs)
        name = self.map.name(address)
        if pslverr != int(error):
            self.fail(f"{'write' if write else 'read'} {name}: pslverr {pslverr}, expected {int(error)}")
        if write:
            return
        prdata = int(self.apb_signals["prdata"].value)
        self.reads.append((address, prdata))
        regs_cover.read(self, address, setup_model, setup_inputs, inputs)
        if prdata != expected:
            access_value, _ = self.model.read(address, inputs)
            self.fail(f"read {name}: {prdata:#x}, expected {expected:#x} "
                      f"(the access cycle would give {access_value:#x})")


class RegsEnv:
    """Both instances on one clock and one reset."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.errors = []
        self.sides = {prefix: Side(self, prefix, register_map) for prefix, register_map in SIDES.items()}
        self.stimulus_on = True

    def __iter__(self):
        return iter(self.sides.values())

    async def start(self, reset_cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self._run())
        await self.cycles(reset_cycles)
        dut.rst_n.value = 1

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if self.stimulus_on:
                for side in self:
                    side.drive(side.draw_inputs())
            await ReadOnly()
            rst_n = int(dut.rst_n.value)
            for side in self:
                side.sample(rst_n)
            self.cycle += 1

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def set_profile(self, profile):
        for side in self:
            side.profile = profile

    def finish(self):
        for side in self:
            side.log.info("%d transfers, %d reads checked, pready high in reset %d times (%d writes)",
                          side.transfers, len(side.reads), side.pready_in_reset, side.writes_in_reset)
        if self.errors:
            raise TestbenchError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")


def quiet(values):
    """Inputs with every one-cycle event and count at zero, levels and gauges kept."""
    return {**values, **dict.fromkeys(ONE_CYCLE, 0)}


def all_inputs_zero():
    return dict.fromkeys(INPUT_WIDTHS, 0)
