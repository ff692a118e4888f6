"""Drivers, scoreboard and watchdog of the register block testbench."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

import regs_cover
from model import defs
from regs_model import COUNTERS, INPUTS, RegisterModel, register_name

CLOCK_NS = 2.5
WATCHDOG_CYCLES = 200
SIDES = {"dev": defs.ID_DEVICE, "host": defs.ID_HOST}


class TestbenchError(AssertionError):
    pass


class Profile:
    """Pulse rates of one stimulus phase."""

    def __init__(self, flit=0.0, slots=0.0, crc=0.0, replay=0.0, link_down=0.0, protocol=0.0, status_toggle=0.0):
        self.flit = flit
        self.slots = slots
        self.crc = crc
        self.replay = replay
        self.link_down = link_down
        self.protocol = protocol
        self.status_toggle = status_toggle


IDLE = Profile()
SPARSE = Profile(flit=0.3, slots=0.3, crc=0.01, replay=0.01, link_down=0.005, protocol=0.01, status_toggle=0.02)
DENSE = Profile(flit=0.9, slots=0.9, crc=0.3, replay=0.3, link_down=0.2, protocol=0.3, status_toggle=0.2)
SATURATED = Profile(flit=1.0, slots=1.0, crc=1.0, replay=1.0, link_down=1.0, protocol=1.0, status_toggle=0.5)


class Side:
    """One register block instance: APB master, input driver, model and scoreboard."""

    def __init__(self, env, prefix, id_value):
        self.env = env
        self.dut = env.dut
        self.prefix = prefix
        self.log = logging.getLogger(f"cocotb.regs.{prefix}")
        self.model = RegisterModel(id_value)
        self.apb = ApbMaster(ApbBus.from_prefix(self.dut, f"{prefix}_apb"), self.dut.clk,
                             timeout_max=WATCHDOG_CYCLES, seednum=random.getrandbits(24))
        self.apb.log.setLevel(logging.WARNING)
        # The scoreboard checks pslverr, so the master must not raise on it in its own task
        self.apb.pslverr_present = False
        self.profile = IDLE
        self.held = dict.fromkeys(INPUTS, 0)
        self.outstanding = 0
        self.idle_cycles = 0
        self.transfers = 0
        self.reads = []
        self.setup_state = None
        self.pready_in_reset = 0
        self.first_cycle_accesses = 0
        self.in_reset = False
        self.writes_in_reset = 0
        for name in INPUTS:
            self.signal(name).value = 0

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    # APB access through the master, counted for the watchdog

    async def read(self, address):
        self.outstanding += 1
        try:
            await self.apb.read(address)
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
        if random.random() < profile.status_toggle:
            values["link_up"] ^= 1
        if random.random() < profile.status_toggle:
            values["filter_trusted"] ^= 1
        values["evt_link_down"] = int(random.random() < profile.link_down)
        values["evt_protocol_error"] = int(random.random() < profile.protocol)
        values["evt_error_code"] = random.randint(defs.ERR_SLVERR, defs.ERR_PROTOCOL)
        values["stat_flit_tx"] = int(random.random() < profile.flit)
        values["stat_slots_tx"] = random.randint(1, 7) if random.random() < profile.slots else 0
        values["stat_data_slots_tx"] = random.randint(1, 7) if random.random() < profile.slots else 0
        values["stat_flit_rx"] = int(random.random() < profile.flit)
        values["stat_crc_error"] = int(random.random() < profile.crc)
        values["stat_replay"] = int(random.random() < profile.replay)
        return values

    def drive(self, values):
        self.held = values
        for name in INPUTS:
            self.signal(name).value = values[name]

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
        inputs = {name: int(self.signal(name).value) for name in INPUTS}
        psel = int(self.signal("apb_psel").value)
        penable = int(self.signal("apb_penable").value)
        pwrite = int(self.signal("apb_pwrite").value)
        paddr = int(self.signal("apb_paddr").value)
        pwdata = int(self.signal("apb_pwdata").value)
        pready = int(self.signal("apb_pready").value)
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

        if model.known:
            granule = int(self.signal("cfg_granule").value)
            if granule != model.granule():
                self.fail(f"cfg_granule {granule} expected {model.granule()}")
            irq = int(self.signal("irq").value)
            if irq != model.irq():
                self.fail(f"irq {irq} expected {model.irq()} (IRQ_STATUS {model.irq_status:#x}, "
                          f"IRQ_ENABLE {model.irq_enable:#x})")
            if access and not pready:
                self.fail("pready low in an access phase, the block has zero wait states")

        if psel and not penable:
            self.setup_state = (model.snapshot(), inputs) if model.known else None
        if access and pready:
            self.transfers += 1
            self.idle_cycles = 0
            if pwrite:
                write = (paddr, pwdata)
                regs_cover.access(paddr, True, inputs, model)
            else:
                regs_cover.access(paddr, False, inputs, model)
                if self.setup_state is None:
                    regs_cover.event("read_setup_unknown")
                else:
                    self.check_read(paddr, inputs)
        elif self.outstanding:
            self.idle_cycles += 1
            if self.idle_cycles > WATCHDOG_CYCLES:
                self.stop(f"watchdog: no APB transfer completed for {WATCHDOG_CYCLES} cycles "
                          f"with {self.outstanding} accesses waiting")

        if model.known:
            regs_cover.cycle(inputs, write, model)
            irq_before = model.irq()
            model.step(inputs, write)
            if model.irq() != irq_before:
                regs_cover.event("irq_rise" if model.irq() else "irq_fall")
        else:
            model.step(inputs, write)

    def check_read(self, address, inputs):
        """A read returns the state of its setup cycle, STATUS included."""
        prdata = int(self.signal("apb_prdata").value)
        pslverr = int(self.signal("apb_pslverr").value)
        setup_model, setup_inputs = self.setup_state
        expected, error = setup_model.read(address, setup_inputs)
        name = register_name(address)
        self.reads.append((address, prdata))
        if address in COUNTERS and setup_inputs[COUNTERS[address]]:
            regs_cover.event("counter_read_while_counting")
        if address == defs.REG_STATUS and setup_model.read(address, inputs)[0] != expected:
            regs_cover.event("status_read_after_toggle")
        if prdata != expected:
            access_value, _ = self.model.read(address, inputs)
            self.fail(f"read {name}: {prdata:#x}, expected {expected:#x} "
                      f"(the access cycle would give {access_value:#x})")
        if pslverr != int(error):
            self.fail(f"read {name}: pslverr {pslverr}, expected {int(error)}")


class RegsEnv:
    """Both instances on one clock and one reset."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.errors = []
        self.sides = {prefix: Side(self, prefix, id_value) for prefix, id_value in SIDES.items()}
        self.reset_cycles_left = 0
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

    async def reset(self, cycles):
        """Hold rst_n low for the given number of edges, from the next edge on."""
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        self.dut.rst_n.value = 1

    def finish(self):
        for side in self:
            side.log.info("%d transfers, %d reads checked, pready high in reset %d times (%d writes)",
                          side.transfers, len(side.reads), side.pready_in_reset, side.writes_in_reset)
        if self.errors:
            raise TestbenchError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")
