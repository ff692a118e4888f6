"""Corner cases of the filter, recall and proxy at the loopback top, with a 64-entry filter."""

import cocotb

from env import CPU_BASE_LINE, Loopback, scale
from test_gpu_memory import FILTER_ENTRIES, filter_entries
from test_ring import RING_LINE, PageReads, check_flush, wait_trusted
from ring import Ring, page_flush
from dv.model import defs

TIMEOUT_US = 4000


async def cpu_read(env, cpu, line):
    result = []
    done = env.home.cpu_read(cpu, line, result)
    await env.wait_until(lambda: done.fired, 30000, f"{cpu} read of line {line:#x}")
    return result[0]


async def cpu_write(env, cpu, line, written):
    done = env.home.cpu_write(cpu, line, written)
    await env.wait_until(lambda: done.fired, 30000, f"{cpu} write of line {line:#x}")


async def cpu_flush(env, cpu, line):
    done = env.home.cpu_flush(cpu, line)
    await env.wait_until(lambda: done.fired, 30000, f"{cpu} eviction of line {line:#x}")


def random_bytes(env, count, offset=0):
    return {offset + i: env.rng.getrandbits(8) for i in range(count)}


async def gpu_op_done(env, op, what):
    await env.wait_until(lambda: op.done or (op.path == "link" and op.line not in env.l1.busy), 30000, what)


async def start(dut, **options):
    env = Loopback(dut, **options)
    await env.start()
    assert filter_entries(dut) == FILTER_ENTRIES, f"top built with {filter_entries(dut)} filter entries"
    return env


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def victim_being_written_back(dut):
    """A full filter set whose lines are all dirty in CPU caches: every line's eviction (a posted MemWr
    through the proxy) starts together with a read of a ninth region, so the recall of the victim meets
    its own write-back. GPU and CPU reads afterwards return the CPU data."""
    env = await start(dut)
    cpus = [cpu.name for cpu in env.home.cpus]
    for round_index in range(int(4 * scale())):
        set_index = round_index % 8
        lines = env.set_lines(FILTER_ENTRIES, set_index, 8 + 1, first_region=2 * round_index)
        owned, extra = lines[:8], lines[8]
        for index, line in enumerate(owned):
            await cpu_write(env, cpus[index % 4], line, random_bytes(env, 16, 16 * (index % 8)))
        flushes = [env.home.cpu_flush(cpus[index % 4], line) for index, line in enumerate(owned)]
        result = []
        read = env.home.cpu_read(cpus[(round_index + 1) % 4], extra, result)
        await env.wait_until(lambda: read.fired and all(f.fired for f in flushes), 40000, "evictions and the read")
        for line in owned:
            await gpu_op_done(env, env.l1.read(line), f"GPU read of line {line:#x}")
            await cpu_read(env, cpus[round_index % 4], line)
    await env.settle()
    env.filter.check_quiet()
    assert env.filter.recalls_done >= 4, f"only {env.filter.recalls_done} recalls"
    env.finish("victim_being_written_back")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def snoop_hits_client_line_in_flight(dut):
    """GPU sector reads of GPU-memory lines through the link leave them partly in the client cache, and
    CPU RdUniques put ahead of its misses snoop it while sectors are in flight."""
    env = await start(dut)
    env.snoop_before_client(0.4)
    lines = env.gpu_lines(24, base=0x1000)
    await env.set_granule(0)
    for _ in range(int(200 * scale())):
        line = env.rng.choice(lines)
        sector = env.rng.randrange(8)
        env.read((line << defs.LINE_SHIFT) + 16 * sector, 1, 4)
        await env.wait_cycles(env.rng.randint(2, 12))
    await env.drain(limit=60000)
    await env.settle()
    env.check_link_quiet()
    env.filter.check_quiet()
    forced = sum(v for k, v in env.home.stats.items() if k.startswith("snoops_forced_before_op"))
    assert forced >= 8, f"only {forced} snoops were put ahead of client misses"
    env.finish("snoop_hits_client_line_in_flight")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def flush_races_coalesced_read(dut):
    """A read MSHR with four waiters and a follow-up outstanding when the flush of its page starts; the
    flush completes only after all of them have their data."""
    env = await start(dut, ddr_latency=1500, watchdog_cycles=12000)
    await wait_trusted(env)
    ring = Ring(env, RING_LINE, 3)
    await ring.setup()
    # the ring line is brought into a CPU cache now, so the real post below stores at once
    await ring.store(0, page_flush(0))
    await env.set_granule(0)
    page_line = CPU_BASE_LINE + 0x5000
    line = page_line + 3
    first_reads = [env.read(line << defs.LINE_SHIFT, 1, 4) for _ in range(4)]
    await env.wait_cycles(40)
    env.read((line << defs.LINE_SHIFT) + 64, 1, 4)
    await env.wait_cycles(40)
    reads = PageReads(env, page_line, defs.CMD_SIZE_4K, lines_used=4, gap=40)
    started = env.cycle
    await ring.post(page_flush(page_line << defs.LINE_SHIFT))
    await env.wait_until(lambda: int(dut.dev_irq.value), 15000, "flush completion")
    completion = env.cycle
    reads.running = False
    await reads.task
    await env.drain(limit=60000)
    assert all(event.is_set() for event in first_reads)
    check_flush(env, reads, completion, page_line, defs.CMD_SIZE_4K, started)
    records = [r for r in env.gpu.finished_reads if r.burst.line == line and r.cycle < started]
    assert len(records) >= 5 and all(r.done_cycle <= completion for r in records), \
        "the coalesced reads did not all finish before completion"
    assert env.link.read_requests >= 2
    env.finish("flush_races_coalesced_read")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def req_credits_exhausted_during_recall(dut):
    """Every client MSHR and the device's REQ credits are taken by GPU reads of GPU-memory lines whose
    MemRd waits behind recalls of a full filter set held dirty by the CPUs; the recalls must complete
    on SNP and every read finish. GPU writes that miss in the client are mixed in, and must not hold
    back the MemReadData the home waits for."""
    env = await start(dut, watchdog_cycles=20000)
    cpus = [cpu.name for cpu in env.home.cpus]
    owned = env.set_lines(FILTER_ENTRIES, 0, 8)
    for index, line in enumerate(owned):
        await cpu_write(env, cpus[index % 4], line, random_bytes(env, 32))
    targets = env.set_lines(FILTER_ENTRIES, 0, 48, lines_per_region=8, first_region=8)
    writes = env.cpu_lines(32, base=0x7000)
    for index, line in enumerate(targets[:int(384 * scale())]):
        env.read(line << defs.LINE_SHIFT, 2, 6)
        if index % 12 == 6:
            target = writes[index // 12]
            env.write((target << defs.LINE_SHIFT) + 8, bytes(env.rng.getrandbits(8) for _ in range(24)))
    await env.drain(limit=120000)
    await env.settle()
    env.check_link_quiet()
    env.filter.check_quiet()
    assert env.failed_reads() == 0, f"{env.failed_reads()} reads failed"
    assert env.filter.recalls_done >= 8
    env.finish("req_credits_exhausted_during_recall")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def recall_overtakes_proxy_answer(dut):
    """Four CPUs read, claim and write lines of twelve regions of one filter set at once, so recalls
    leave right behind MemReadData and MemClaimDone; no CPU may keep a line the filter lost."""
    env = await start(dut)
    lines = env.set_lines(FILTER_ENTRIES, 3, 12, lines_per_region=2)
    env.home.claim_rate = 0.4
    env.home.start_cpus(lines, operations=int(80 * scale()), store_lines=lines[::2], think=4)
    await env.settle(limit=120000)
    env.filter.check_quiet()
    stats = env.home.stats
    assert stats[f"proxy_op{defs.FAB_MEM_CLAIM}"] and stats[f"proxy_op{defs.FAB_MEM_RD}"]
    assert env.filter.recalls_done >= 10, f"only {env.filter.recalls_done} recalls"
    env.finish("recall_overtakes_proxy_answer")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def recall_meets_home_forwarded_data(dut):
    """The client holds sector 0 of X dirty after a GPU write through the link. A read of a ninth region
    makes the device recall X's region, and a CPU then asks for X: the home's transaction takes the dirty
    sector and sends MemRd, which the device parks behind the recall. The home holds RecallLine of X until
    that MemRd waits, so the recall meets the waiting transaction every round and writes the sector back
    through the proxy."""
    env = await start(dut)
    cpus = [cpu.name for cpu in env.home.cpus]
    rounds = 3
    for round_index in range(rounds):
        lines = env.set_lines(FILTER_ENTRIES, 5, 9, first_region=9 * round_index)
        target = lines[0]
        for line in lines[:8]:
            await cpu_read(env, cpus[0], line)
            await cpu_flush(env, cpus[0], line)
        data = bytes(env.rng.getrandbits(8) for _ in range(8))
        write = env.write(target << defs.LINE_SHIFT, data)
        await env.wait_until(write.is_set, 30000, "GPU write through the link")

        # the other regions are used again, so the pseudo-LRU victim is X's region
        for line in lines[1:8]:
            await cpu_read(env, cpus[0], line)
            await cpu_flush(env, cpus[0], line)
        before = env.home.stats["recalls_beside_proxy_wait"]
        entry = env.home.entry(target)
        deadline = {"cycle": None}

        def gate(line, target=target, entry=entry, deadline=deadline):
            if line != target or entry.proxy_wait is not None:
                return True
            if deadline["cycle"] is None:
                deadline["cycle"] = env.home.sched.cycle + 20000
            return env.home.sched.cycle >= deadline["cycle"]

        env.home.recall_gate = gate
        region = target // defs.REGION_LINES
        other = env.home.cpu_read(cpus[2], lines[8], [])
        await env.wait_until(lambda: any(r[0] == region for r in env.filter.recalls.values()),
                             30000, "recall of X's region")
        taken = env.home.cpu_write(cpus[1], target, random_bytes(env, 4, 64))
        await env.wait_until(lambda: taken.fired and other.fired, 40000, "CPU ownership and read")
        env.home.recall_gate = lambda line: True
        image = await cpu_read(env, cpus[3], target)
        assert image is not None and bytes(image[:8]) == data, \
            f"round {round_index}: sector 0 of X reads {bytes(image[:8]).hex()}, the GPU wrote {data.hex()}"
        await cpu_flush(env, cpus[3], target)
        assert env.home.stats["recalls_beside_proxy_wait"] > before, \
            f"round {round_index}: the recall of X did not meet the transaction waiting on its MemRd"
    await env.settle()
    env.filter.check_quiet()
    env.finish("recall_meets_home_forwarded_data")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def gpu_write_order_through_client_cache(dut):
    """W1 to a host-held line goes through the client cache while a recall of its region runs; W2 to the
    same bytes waits for W1's response and must end up in the line."""
    env = await start(dut)
    cpus = [cpu.name for cpu in env.home.cpus]
    for round_index in range(int(6 * scale())):
        lines = env.set_lines(FILTER_ENTRIES, 6, 9, first_region=9 * round_index)
        for line in lines[:8]:
            await cpu_read(env, cpus[0], line)
            await cpu_flush(env, cpus[0], line)
        target = lines[round_index % 8]
        first = env.l1.write(target, 0, bytes(env.rng.getrandbits(8) for _ in range(8)))
        read = env.home.cpu_read(cpus[1], lines[8], [])
        second_data = bytes(env.rng.getrandbits(8) for _ in range(8))
        second = env.l1.write(target, 0, second_data)
        await env.wait_until(lambda: read.fired, 40000, "CPU read of the ninth region")
        await env.settle()
        assert first.path == "link", f"W1 took the {first.path} path, the line was not host-held"
        image = await cpu_read(env, cpus[2], target)
        assert image is not None and image[:8] == second_data, \
            f"round {round_index}: line {target:#x} holds {bytes(image[:8]).hex()}, W2 wrote {second_data.hex()}"
        await cpu_flush(env, cpus[2], target)
    env.filter.check_quiet()
    env.finish("gpu_write_order_through_client_cache")
