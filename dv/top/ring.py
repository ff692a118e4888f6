"""Driver side of the maintenance command ring: commands written by CPU stores, registers by APB."""

from cocotb.triggers import FallingEdge, ReadOnly

from dv.model import defs

IRQ_RING_COMPLETE = 1 << 3
IRQ_RING_ERROR = 1 << 4
RING_ENABLE = 1 << 0
RING_RESTART = 1 << 1
RING_STOPPED = 1 << 2
STATUS_FILTER_TRUSTED = 1 << 1
STATUS_RING_BUSY = 1 << 2


def command(opcode, address=0, limit=0, size=0, irq=False, reserved=0):
    """The 32 bytes of one command, little-endian."""
    value = opcode | (int(irq) << 8) | (size << 16) | (address << 64) | (limit << 128) | reserved
    return value.to_bytes(defs.CMD_BYTES, "little")


def page_flush(page_address, size=defs.CMD_SIZE_4K, irq=True):
    return command(defs.CMD_PAGE_FLUSH, address=page_address, size=size, irq=irq)


def filter_drain(first, limit, irq=True):
    return command(defs.CMD_FILTER_DRAIN, address=first, limit=limit, irq=irq)


def fence(irq=True):
    return command(defs.CMD_FENCE, irq=irq)


class Ring:
    """A ring of 2^log_size commands at a GPU-memory line, posted as a driver on the CPU would."""

    def __init__(self, env, base_line, log_size, cpu="cpu0"):
        self.env = env
        self.regs = env.dev_regs
        self.base = base_line << defs.LINE_SHIFT
        self.log_size = log_size
        self.size = 1 << log_size
        self.cpu = cpu
        self.tail = 0
        self.irq_cycles = []
        self.complete_bit = self.regs.field("IRQ_RING_COMPLETE", IRQ_RING_COMPLETE)
        self.error_bit = self.regs.field("IRQ_RING_ERROR", IRQ_RING_ERROR)
        self.enable_bit = self.regs.field("RING_ENABLE", RING_ENABLE)
        self.restart_bit = self.regs.field("RING_RESTART", RING_RESTART)
        self.stopped_bit = self.regs.field("RING_STOPPED", RING_STOPPED)

    async def setup(self, enable=True, irq_enable=True):
        await self.regs.write("RING_CONTROL", 0)
        await self.regs.write("RING_BASE_LO", self.base & 0xFFFFFFC0)
        await self.regs.write("RING_BASE_HI", self.base >> 32)
        await self.regs.write("RING_SIZE", self.log_size)
        if irq_enable:
            await self.regs.write("IRQ_ENABLE", self.complete_bit | self.error_bit)
        self.tail = 0
        if enable:
            await self.regs.write("RING_CONTROL", self.enable_bit)

    def slot_address(self, index):
        return self.base + defs.CMD_BYTES * (index % self.size)

    async def store(self, index, data):
        """Write one command into ring memory through a CPU cache."""
        address = self.slot_address(index)
        line = address >> defs.LINE_SHIFT
        offset = address & (defs.LINE_BYTES - 1)
        written = {offset + i: value for i, value in enumerate(data)}
        done = self.env.home.cpu_write(self.cpu, line, written)
        await self.env.wait_until(lambda: done.fired, 20000, f"CPU store of ring command {index}")

    async def post(self, *commands):
        """Store the commands at the tail, then move the tail register once."""
        for data in commands:
            await self.store(self.tail, data)
            self.tail = (self.tail + 1) % self.size
        await self.regs.write("RING_TAIL", self.tail)

    async def done_index(self):
        return await self.regs.read("RING_DONE") & 0xFFFF

    async def wait_done(self, index, limit=15000, poll=16):
        """Poll RING_DONE until it reaches index (mod the ring size)."""
        for _ in range(limit // poll):
            if await self.done_index() == index % self.size:
                return self.env.cycle
            await self.env.wait_cycles(poll)
        control = await self.regs.read("RING_CONTROL")
        raise AssertionError(f"RING_DONE never reached {index % self.size} in {limit} cycles "
                             f"(RING_DONE {await self.done_index()}, RING_HEAD {await self.regs.read('RING_HEAD')}, "
                             f"RING_CONTROL {control:#x}; {self.env.summary()})")

    async def fetch_beat(self, limit=20000):
        """Return in the read-only phase of the cycle in which a command fetch's data beat is offered and
        taken on m_axi, so the edge that ends this cycle takes it."""
        dut = self.env.dut
        for _ in range(limit):
            await FallingEdge(dut.clk)
            await ReadOnly()
            if (int(dut.dev_rst_n.value) and int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value)
                    and int(dut.m_axi_rid.value) >= defs.MEM_ID_MAINT):
                return
        raise AssertionError(f"no command fetch answered on m_axi within {limit} cycles ({self.env.summary()})")

    async def clear_irq(self):
        await self.regs.write("IRQ_STATUS", self.complete_bit | self.error_bit)

    async def watch_irq(self, on_rise=None):
        """Note every cycle in which the device's irq rises, calling on_rise in that cycle."""
        dut = self.env.dut
        previous = 0
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            level = int(dut.dev_irq.value) if int(dut.dev_rst_n.value) else 0
            if level and not previous:
                self.irq_cycles.append(self.env.cycle)
                if on_rise is not None:
                    on_rise(self.env.cycle)
            previous = level
