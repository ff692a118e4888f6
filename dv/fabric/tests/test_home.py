"""Self-tests of the home and CPU caches against the memory model, with a simple client."""

import pytest

from dv.fabric.home import CLIENT, DEVICE_FIRST_LINE, SNOOP_DATA_LIMIT, AgentReq, AgentRsp, DataBeat, FabricError, Home
from dv.fabric.sched import Scheduler
from dv.model import defs
from dv.model.memory import MemoryModel


class SimpleClient:
    """A whole-line client that reads, writes and answers snoops at once."""

    def __init__(self, home):
        self.home = home
        self.lines = {}
        self.fills = 0
        self.errors = []

    def step(self):
        home = self.home
        while home.snp_out:
            snoop = home.snp_out.popleft()
            state, image = self.lines.get(snoop.line, (defs.MOESI_I, None))
            dirty = state in (defs.MOESI_M, defs.MOESI_O)
            if snoop.op == defs.FAB_SNP_INVALID:
                new_state = defs.MOESI_I
                self.lines.pop(snoop.line, None)
            else:
                new_state = {defs.MOESI_M: defs.MOESI_O, defs.MOESI_E: defs.MOESI_S}.get(state, state)
                if state != defs.MOESI_I:
                    self.lines[snoop.line] = (new_state, image)
            home.on_rsp(AgentRsp(defs.FAB_SNP_RESP, snoop.txn, snoop.line, new_state, int(dirty), 0))
            if dirty:
                for half in (0, 1):
                    data = int.from_bytes(bytes(image[64 * half:64 * half + 64]), "little")
                    home.on_dat(DataBeat(defs.FAB_DAT_SNP, snoop.txn, snoop.line, half, 0xF, 0xF, data))
        while home.rsp_out:
            rsp = home.rsp_out.popleft()
            if rsp.op == defs.FAB_COMP and rsp.err:
                self.errors.append(rsp)
                home.on_rsp(AgentRsp(defs.FAB_COMP_ACK, rsp.txn, 0, 0, 0, 0))
            elif rsp.op == defs.FAB_COMP:
                beats = [home.dat_out.popleft() for _ in range(sum(1 for h in (0, 1) if (rsp.mask >> (4 * h)) & 0xF))]
                line = beats[0].line
                image = bytearray(128)
                for beat in beats:
                    image[64 * beat.half:64 * beat.half + 64] = beat.data.to_bytes(64, "little")
                self.lines[line] = (rsp.state, image)
                observed = {i: image[i] for i in range(128)}
                home.model.check(home.model.bound_now(line, include_pending=False), observed, "client fill")
                self.fills += 1
                home.on_rsp(AgentRsp(defs.FAB_COMP_ACK, rsp.txn, line, 0, 0, 0))


def test_cpu_caches_and_client_stay_coherent():
    sched = Scheduler()
    model = MemoryModel(seed=9)
    home = Home(sched, model, seed=9, ddr_latency=5, extra_sector_rate=0.0)
    lines = list(range(0x100, 0x108))
    home.start_cpus(lines, operations=300, store_lines=lines, think=4)
    client = SimpleClient(home)
    txn = 0
    for cycle in range(20000):
        if cycle % 37 == 0:
            txn = (txn + 1) % 128
            home.on_req(AgentReq(defs.FAB_RD_SHARED, txn, lines[cycle % len(lines)], 0xFF))
        sched.step()
        client.step()
    assert client.fills > 100
    assert sum(cpu.stores for cpu in home.cpus) > 100
    assert sum(cpu.loads for cpu in home.cpus) > 100
    assert home.stats["snoops"] > 0


def run_until(sched, client, condition, limit=2000):
    for _ in range(limit):
        if condition():
            return
        sched.step()
        client.step()
    raise AssertionError("condition not reached")


def test_error_comp_has_no_fill():
    sched = Scheduler()
    model = MemoryModel(seed=3)
    home = Home(sched, model, seed=3, ddr_latency=5, extra_sector_rate=1.0)
    client = SimpleClient(home)
    line = 0x200
    home.entry(line).poisoned = True
    model.poison(line)
    for op, txn in ((defs.FAB_RD_SHARED, 1), (defs.FAB_RD_UNIQUE, 2)):
        home.on_req(AgentReq(op, txn, line, 0x0F))
        run_until(sched, client, lambda: len(client.errors) == txn and not home.entry(line).busy)
        comp = client.errors[-1]
        assert (comp.err, comp.mask, comp.state) == (defs.ERR_POISON, 0, defs.MOESI_I)
        assert not home.dat_out
        assert home.client_state(line) == defs.MOESI_I
    assert client.fills == 0


def snoop_setup(seed=4):
    sched = Scheduler()
    model = MemoryModel(seed=seed)
    home = Home(sched, model, seed=seed, ddr_latency=5, extra_sector_rate=0.0)
    line = 0x300
    home.entry(line).holders[CLIENT] = defs.MOESI_M
    done = home.request("cpu0", defs.FAB_RD_SHARED, line, defs.FULL_MASK)
    for _ in range(3):
        sched.step()
    snoop = home.snp_out.popleft()
    return sched, home, line, snoop, done


def snoop_beat(home, snoop, half, sectors, image=None):
    image = image or bytes(home.image(snoop.line))
    data = int.from_bytes(image[64 * half:64 * half + 64], "little") if sectors else 0
    home.on_dat(DataBeat(defs.FAB_DAT_SNP, snoop.txn, snoop.line, half, sectors, sectors, data))


def snoop_resp(home, snoop, data):
    home.on_rsp(AgentRsp(defs.FAB_SNP_RESP, snoop.txn, snoop.line, defs.MOESI_O, data, 0))


def test_snoop_data_ends_with_an_empty_half_one_beat():
    sched, home, line, snoop, done = snoop_setup()
    snoop_resp(home, snoop, 1)
    snoop_beat(home, snoop, 0, 0x3)
    # nothing ends the data before the half-1 beat, however long the channel is quiet
    for _ in range(100):
        sched.step()
    assert not done.fired
    snoop_beat(home, snoop, 1, 0)
    for _ in range(20):
        sched.step()
    assert done.fired
    assert home.entry(line).holders[CLIENT] == defs.MOESI_O


def test_snoop_data_may_come_before_the_response():
    sched, home, line, snoop, done = snoop_setup()
    snoop_beat(home, snoop, 1, 0x8)
    snoop_resp(home, snoop, 1)
    for _ in range(20):
        sched.step()
    assert done.fired


def test_snoop_data_without_half_one_fails():
    sched, home, line, snoop, done = snoop_setup()
    snoop_resp(home, snoop, 1)
    snoop_beat(home, snoop, 0, 0xF)
    with pytest.raises(FabricError, match="no half-1 beat"):
        for _ in range(SNOOP_DATA_LIMIT + 10):
            sched.step()


@pytest.mark.parametrize("case", ["after_close", "empty_half_zero", "no_data_response", "no_sector"])
def test_snoop_data_violations(case):
    sched, home, line, snoop, done = snoop_setup()
    with pytest.raises(FabricError):
        if case == "after_close":
            snoop_resp(home, snoop, 1)
            snoop_beat(home, snoop, 1, 0x1)
            snoop_beat(home, snoop, 1, 0x1)
        elif case == "empty_half_zero":
            snoop_resp(home, snoop, 1)
            snoop_beat(home, snoop, 0, 0)
        elif case == "no_data_response":
            snoop_resp(home, snoop, 0)
            snoop_beat(home, snoop, 1, 0)
        else:
            snoop_resp(home, snoop, 1)
            snoop_beat(home, snoop, 1, 0)
            for _ in range(20):
                sched.step()


def test_client_reset_drops_its_transactions():
    sched = Scheduler()
    model = MemoryModel(seed=5)
    home = Home(sched, model, seed=5, ddr_latency=50, extra_sector_rate=0.0)
    read_line, wb_line = 0x400, 0x401
    home.entry(wb_line).holders[CLIENT] = defs.MOESI_M
    home.on_req(AgentReq(defs.FAB_RD_SHARED, 1, read_line, 0xFF))
    home.on_req(AgentReq(defs.FAB_WRITE_BACK, 0x80, wb_line, 0x0F))
    for _ in range(10):
        sched.step()
    home.client_reset()
    # the read's DDR access and the WriteBack's missing data must both end quietly
    for _ in range(5000):
        sched.step()
    assert not home.rsp_out and not home.dat_out
    assert not home.entry(read_line).busy and not home.entry(wb_line).busy
    assert home.entry(wb_line).poisoned and model.order(wb_line).poisoned
    assert not home.entry(read_line).poisoned
    assert home.stats["client_transactions_dropped"] == 2
    # after the reset the client is served again, and the lost line answers POISON
    client = SimpleClient(home)
    home.on_req(AgentReq(defs.FAB_RD_SHARED, 2, read_line, 0xFF))
    home.on_req(AgentReq(defs.FAB_RD_SHARED, 3, wb_line, 0xFF))
    run_until(sched, client, lambda: client.fills == 1 and len(client.errors) == 1)
    assert client.errors[0].txn == 3


def test_device_flush_beside_a_read_keeps_its_snooped_data():
    """A CPU read snoops the client's dirty data and waits on its MemRd when a device flush takes
    the line. The MemRd was sent first, so its answer lacks the flush's write, and the CPU must
    still get the snooped data."""
    sched = Scheduler()
    model = MemoryModel(seed=6)
    home = Home(sched, model, seed=6, ddr_latency=5, extra_sector_rate=0.0)
    client = SimpleClient(home)
    line = DEVICE_FIRST_LINE + 0x94
    stale = bytes(model.image(line))
    written = {offset: stale[offset] ^ 0x5A for offset in range(16, 32)}
    model.store(line, written)
    client.lines[line] = (defs.MOESI_M, bytearray(model.image(line)))
    home.entry(line).holders[CLIENT] = defs.MOESI_M
    done = home.request("cpu1", defs.FAB_RD_SHARED, line, defs.FULL_MASK)

    sent = []

    def proxy_step():
        while home.req_out:
            request = home.req_out.popleft()
            home.on_req_sent(request)
            sent.append(request)
            if request.op == defs.FAB_MEM_WR:
                home.on_rsp(AgentRsp(defs.FAB_MEM_WR_ACCEPT, request.txn, line, 0, 0, 0))
        home.dat_out.clear()

    run_until(sched, client, lambda: (proxy_step(), any(r.op == defs.FAB_MEM_RD for r in sent))[1])
    home.on_rsp(AgentRsp(defs.FAB_DEV_FLUSH_REQ, 0, 0, 0, 0, 0))
    run_until(sched, client, lambda: (proxy_step(), any(r.op == defs.FAB_MEM_WR for r in sent))[1])

    # the MemRd left the proxy ahead of the MemWr and returns GPU memory without it
    read = next(r for r in sent if r.op == defs.FAB_MEM_RD)
    for half in (0, 1):
        data = int.from_bytes(stale[64 * half:64 * half + 64], "little")
        home.on_dat(DataBeat(defs.FAB_DAT_MEM_READ, read.txn, line, half, 0xF, 0, data))
    run_until(sched, client, lambda: (proxy_step(), done.fired)[1])
    home.cpu_by_name["cpu1"].load_now(line)
    assert home.stats["flushes_beside_proxy_wait"] == 1
