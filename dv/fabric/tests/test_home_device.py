"""Self-tests of the home's GPU-memory transactions against a simple proxy and GDDR."""

from collections import deque

from dv.fabric.home import DEVICE_FIRST_LINE, I, M, AgentReq, AgentRsp, DataBeat, Home
from dv.fabric.sched import Scheduler
from dv.model import defs
from dv.model.memory import MemoryModel, initial_image

SEED = 5
LINE = DEVICE_FIRST_LINE + 0x40


class SimpleProxy:
    """Answers the home's MemRd, MemClaim and MemWr after a delay; `hold` keeps reads of a line waiting."""

    def __init__(self, home, delay=6):
        self.home = home
        self.delay = delay
        self.memory = {}
        self.pending = deque()
        self.writes = {}
        self.hold = set()
        self.requests = []
        self.cycle = 0

    def image(self, line):
        return self.memory.setdefault(line, bytearray(initial_image(SEED, line)))

    def step(self):
        home = self.home
        self.cycle += 1
        while home.req_out:
            req = home.req_out.popleft()
            home.on_req_sent(req)
            self.requests.append(req)
            if req.op == defs.FAB_MEM_WR:
                self.writes[req.txn] = [req, []]
            else:
                self.pending.append((self.cycle + self.delay, req))
        kept = deque()
        while home.dat_out:
            beat = home.dat_out.popleft()
            if beat.kind != defs.FAB_DAT_MEM_WRITE:
                kept.append(beat)
                continue
            req, beats = self.writes[beat.txn]
            beats.append(beat)
            halves = sum(1 for h in (0, 1) if (req.mask >> (4 * h)) & 0xF)
            if len(beats) == halves:
                image = self.image(req.line)
                for part in beats:
                    for index in range(4):
                        if (part.sectors >> index) & 1:
                            sector = 4 * part.half + index
                            data = (part.data >> (128 * index)) & ((1 << 128) - 1)
                            image[16 * sector:16 * sector + 16] = data.to_bytes(16, "little")
                home.on_rsp(AgentRsp(defs.FAB_MEM_WR_ACCEPT, req.txn, req.line, 0, 0, 0))
                self.pending.append((self.cycle + self.delay, req))
                del self.writes[beat.txn]
        home.dat_out.extend(kept)
        waiting = deque()
        while self.pending:
            due, req = self.pending.popleft()
            if due > self.cycle or (req.line in self.hold and req.op != defs.FAB_MEM_WR):
                waiting.append((due, req))
                continue
            if req.op == defs.FAB_MEM_RD:
                image = self.image(req.line)
                for half in (0, 1):
                    data = int.from_bytes(bytes(image[64 * half:64 * half + 64]), "little")
                    home.on_dat(DataBeat(defs.FAB_DAT_MEM_READ, req.txn, req.line, half, 0xF, 0, data))
            elif req.op == defs.FAB_MEM_CLAIM:
                home.on_rsp(AgentRsp(defs.FAB_MEM_CLAIM_DONE, req.txn, req.line, 0, 0, 0))
            else:
                home.on_rsp(AgentRsp(defs.FAB_MEM_WR_RETIRED, req.txn, req.line, 0, 0, 0))
        self.pending = waiting


def setup():
    sched = Scheduler()
    model = MemoryModel(seed=SEED)
    home = Home(sched, model, seed=SEED, ddr_latency=5, extra_sector_rate=0.0)
    return sched, model, home, SimpleProxy(home)


def run(sched, proxy, until, limit=2000):
    for _ in range(limit):
        proxy.step()
        sched.step()
        if until():
            return
    raise AssertionError("home did not finish")


def test_cpu_read_write_and_eviction_through_the_proxy():
    sched, model, home, proxy = setup()
    result = []
    done = home.cpu_read("cpu0", LINE, result)
    run(sched, proxy, lambda: done.fired)
    assert result[0] == initial_image(SEED, LINE)
    written = {3: 0xAB, 100: 0xCD}
    done = home.cpu_write("cpu1", LINE, written)
    run(sched, proxy, lambda: done.fired)
    assert home.cpu_by_name["cpu0"].state(LINE) == I
    done = home.cpu_flush("cpu1", LINE)
    run(sched, proxy, lambda: done.fired and home.proxy_idle())
    assert proxy.memory[LINE][3] == 0xAB and proxy.memory[LINE][100] == 0xCD
    result = []
    done = home.cpu_read("cpu2", LINE, result)
    run(sched, proxy, lambda: done.fired)
    assert result[0][100] == 0xCD
    ops = [req.op for req in proxy.requests]
    assert ops == [defs.FAB_MEM_RD, defs.FAB_MEM_WR, defs.FAB_MEM_RD]


def test_claim_needs_no_data():
    sched, model, home, proxy = setup()
    done = home.cpu_store_line("cpu0", LINE)
    run(sched, proxy, lambda: done.fired)
    assert [req.op for req in proxy.requests] == [defs.FAB_MEM_CLAIM]
    assert home.cpu_by_name["cpu0"].state(LINE) == M


def test_recall_writes_dirty_data_back():
    sched, model, home, proxy = setup()
    done = home.cpu_write("cpu0", LINE, {5: 0x11})
    run(sched, proxy, lambda: done.fired)
    home.on_req(AgentReq(defs.FAB_RECALL_LINE, 0xA0, LINE, 0, 1))
    run(sched, proxy, lambda: any(r.op == defs.FAB_RECALL_DONE for r in home.rsp_out))
    assert home.cpu_by_name["cpu0"].state(LINE) == I
    assert proxy.memory[LINE][5] == 0x11
    assert not home.device_lines_held()


def test_recall_goes_ahead_of_a_parked_read():
    """A CPU read waits on a MemRd that the device parks behind the recall, so the recall must not wait
    for that transaction."""
    sched, model, home, proxy = setup()
    proxy.hold.add(LINE)
    result = []
    reading = home.cpu_read("cpu0", LINE, result)
    run(sched, proxy, lambda: home.entry(LINE).proxy_wait is not None)
    home.on_req(AgentReq(defs.FAB_RECALL_LINE, 0xA1, LINE, 0, 1))
    run(sched, proxy, lambda: any(r.op == defs.FAB_RECALL_DONE for r in home.rsp_out))
    assert not reading.fired
    proxy.hold.clear()
    run(sched, proxy, lambda: reading.fired)
    assert result[0] == initial_image(SEED, LINE)
    assert home.stats["recalls_beside_proxy_wait"] == 1


def test_device_flush_and_lost_posted_write():
    sched, model, home, proxy = setup()
    for index, name in enumerate(("cpu0", "cpu1")):
        done = home.cpu_write(name, LINE + index, {index: 0x22})
        run(sched, proxy, lambda: done.fired)
    home.on_rsp(AgentRsp(defs.FAB_DEV_FLUSH_REQ, 7, 0, 0, 0, 0))
    run(sched, proxy, lambda: any(r.op == defs.FAB_DEV_FLUSH_DONE for r in home.rsp_out))
    assert not home.device_lines_held()
    assert proxy.memory[LINE + 1][1] == 0x22

    done = home.cpu_write("cpu2", LINE, {9: 0x33})
    run(sched, proxy, lambda: done.fired)
    proxy.delay = 500
    done = home.cpu_flush("cpu2", LINE)
    run(sched, proxy, lambda: done.fired)
    home.client_reset()
    assert home.entry(LINE).poisoned and model.order(LINE).poisoned
    result = []
    done = home.cpu_read("cpu3", LINE, result)
    run(sched, proxy, lambda: done.fired)
    assert result == [None]
