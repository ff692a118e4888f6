"""Home agent with a directory, four CPU caches and DDR, on the host agent's fabric ports."""

import random
from collections import defaultdict, deque
from dataclasses import dataclass, field

from dv.model import defs
from dv.model.memory import initial_image

from .sched import Event

I, S, E, O, M = defs.MOESI_I, defs.MOESI_S, defs.MOESI_E, defs.MOESI_O, defs.MOESI_M
OWNER_STATES = (E, O, M)
CLIENT = "client"
SNOOP_DATA_LIMIT = 2000
STORE_WAIT_LIMIT = 100
DEVICE_FIRST_LINE = 1 << 40
DEVICE_END_LINE = 1 << 45
CPU_EVICT = "cpu_evict"
CPU_CLAIM = "cpu_claim"


class FabricError(AssertionError):
    pass


@dataclass
class AgentReq:
    op: int
    txn: int
    line: int
    mask: int
    recall: int = 0


@dataclass
class AgentRsp:
    op: int
    txn: int
    line: int
    state: int
    data: int
    err: int


@dataclass
class DataBeat:
    kind: int
    txn: int
    line: int
    half: int
    sectors: int
    dirty: int
    data: int


@dataclass
class HomeSnp:
    op: int
    txn: int
    line: int


@dataclass
class HomeRsp:
    op: int
    txn: int
    state: int
    mask: int
    err: int


@dataclass
class HomeReq:
    op: int
    txn: int
    line: int
    mask: int


@dataclass
class ProxyRequest:
    number: int
    op: int
    txn: int
    line: int
    mask: int
    data: bytes = None
    sent: bool = False
    beats: list = field(default_factory=list)
    answered: bool = False
    accepted: bool = False
    retired: bool = False
    err: int = 0
    image: bytes = None


@dataclass
class DirEntry:
    holders: dict = field(default_factory=dict)
    queue: deque = field(default_factory=deque)
    busy: bool = False
    removing: bool = False
    poisoned: bool = False
    # dirty sectors a transaction took from snooped caches while it waits on its MemRd
    proxy_wait: dict = None


def sector_bytes(image, sector):
    return bytes(image[16 * sector:16 * sector + 16])


def beats_for(kind, txn, line, image, sectors, dirty_mask=0):
    """Data beats of a message: one per half with a sector, in half order."""
    beats = []
    for half in (0, 1):
        present = (sectors >> (4 * half)) & 0xF
        if not present:
            continue
        data = 0
        for index in range(4):
            if (present >> index) & 1:
                sector = 4 * half + index
                data |= int.from_bytes(sector_bytes(image, sector), "little") << (128 * index)
        beats.append(DataBeat(kind, txn, line, half, present, (dirty_mask >> (4 * half)) & 0xF, data))
    return beats


class CpuCache:
    """One CPU cache: whole lines, per-sector dirty bits, random loads, stores and evictions."""

    def __init__(self, name, home, rng):
        self.name = name
        self.home = home
        self.rng = rng
        self.lines = {}
        self.loads = 0
        self.stores = 0
        self.stores_held = 0
        self.misses = 0
        self.claims = 0
        self.claim_data = {}
        self.pending_stores = {}
        self.failed_stores = 0

    def state(self, line):
        entry = self.lines.get(line)
        return entry[0] if entry else I

    def snoop(self, invalidate):
        """Called by the home. Returns (new state, {sector: bytes} of dirty data)."""
        raise NotImplementedError

    def take_snoop(self, line, invalidate):
        entry = self.lines.get(line)
        if entry is None:
            return I, {}
        state, image, dirty = entry
        data = {s: sector_bytes(image, s) for s in dirty} if state in (M, O) else {}
        if invalidate:
            del self.lines[line]
            return I, data
        new_state = {M: O, E: S, O: O, S: S}[state]
        self.lines[line] = [new_state, image, set() if new_state == S else dirty]
        return new_state, data

    def fill(self, line, state, image, dirty):
        self.lines[line] = [state, bytearray(image), set(dirty)]

    def run(self, lines, operations, store_lines, think):
        model = self.home.model
        for _ in range(operations):
            yield self.rng.randint(1, think)
            line = self.rng.choice(lines)
            store = bool(store_lines) and line in store_lines and self.rng.random() < 0.5
            if self.rng.random() < 0.1 and line in self.lines and not self.home.entry(line).busy:
                self.home.cpu_evict(self, line)
                continue
            state = self.state(line)
            if store and self.home.is_device(line) and state not in (M, E) and self.rng.random() < self.home.claim_rate:
                yield from self.store_whole_line(line)
                continue
            if store and state not in (M, E):
                self.misses += 1
                done = self.home.request(self.name, defs.FAB_RD_UNIQUE, line, defs.FULL_MASK)
                yield done
            elif not store and state == I:
                self.misses += 1
                done = self.home.request(self.name, defs.FAB_RD_SHARED, line, defs.FULL_MASK)
                yield done
            entry = self.lines.get(line)
            if entry is None or (store and entry[0] not in (M, E)):
                continue
            if store and self.home.stores_skip_gpu_writes and model.order(line).pending:
                # a store between a GPU write's AW and B has no place in the model's order, so it
                # waits a while for the B and is made a load if none comes
                self.stores_held += 1
                until = self.home.sched.cycle + STORE_WAIT_LIMIT
                yield lambda line=line, until=until: (not model.order(line).pending
                                                      or self.home.sched.cycle >= until)
                entry = self.lines.get(line)
                if entry is None:
                    continue
                store = entry[0] in (M, E) and not model.order(line).pending
            if store:
                offset = self.rng.randrange(defs.LINE_BYTES)
                length = self.rng.randint(1, min(16, defs.LINE_BYTES - offset))
                self.store_now(line, {offset + i: self.rng.getrandbits(8) for i in range(length)})
            else:
                self.load_now(line)

    def store_now(self, line, written):
        entry = self.lines[line]
        for position, value in written.items():
            entry[1][position] = value
            entry[2].add(position // 16)
        entry[0] = M
        self.home.model.store(line, written)
        self.stores += 1

    def load_now(self, line):
        model = self.home.model
        entry = self.lines[line]
        observed = {i: entry[1][i] for i in range(defs.LINE_BYTES)}
        model.check(model.bound_now(line, include_pending=False), observed, f"{self.name} load of line {line:#x}")
        self.loads += 1
        return bytes(entry[1])

    def store_whole_line(self, line):
        """Ownership without data (MemClaim when no host cache holds the line) and a store of every byte.

        The home performs the store in the step that grants ownership, because
        until then the line holds no data a snoop could take.
        """
        self.misses += 1
        self.claim_data[line] = {offset: self.rng.getrandbits(8) for offset in range(defs.LINE_BYTES)}
        yield self.home.request(self.name, CPU_CLAIM, line, defs.FULL_MASK)
        self.claims += 1

    def write(self, line, written):
        """Directed store of the given bytes. Without ownership, the home performs the store in the
        step that grants it, so CPUs storing to one line cannot take it from each other in turn."""
        if self.state(line) in (M, E):
            self.store_now(line, written)
            return
        # stores waiting on one grant are merged in program order
        self.pending_stores.setdefault(line, {}).update(written)
        yield self.home.request(self.name, defs.FAB_RD_UNIQUE, line, defs.FULL_MASK)
        if self.pending_stores.pop(line, None) is not None:
            self.failed_stores += 1

    def take_pending_store(self, line):
        written = self.pending_stores.pop(line, None)
        if written is not None and self.state(line) in (M, E):
            self.store_now(line, written)

    def read(self, line, result):
        while self.state(line) == I:
            yield self.home.request(self.name, defs.FAB_RD_SHARED, line, defs.FULL_MASK)
            if self.state(line) == I and self.home.entry(line).poisoned:
                result.append(None)
                return
        result.append(self.load_now(line))


class Home:
    """Directory home for CPU memory, serializing each line.

    Requests from the host agent and from the CPU caches queue per line. A
    transaction with the host agent holds its line from the first snoop until
    the agent's CompAck, so no snoop of that line reaches the agent between
    Comp and CompAck.
    """

    def __init__(self, scheduler, model, seed, ddr_latency=20, cpu_count=4, extra_sector_rate=0.25,
                 device_lines=(DEVICE_FIRST_LINE, DEVICE_END_LINE)):
        self.sched = scheduler
        self.model = model
        self.seed = seed
        self.rng = random.Random(seed + 17)
        self.ddr_latency = ddr_latency
        self.extra_sector_rate = extra_sector_rate
        self.entries = {}
        self.memory = {}
        self.cpus = [CpuCache(f"cpu{i}", self, random.Random(seed * 31 + i)) for i in range(cpu_count)]
        self.cpu_by_name = {cpu.name: cpu for cpu in self.cpus}
        self.snp_out = deque()
        self.rsp_out = deque()
        self.dat_out = deque()
        self.req_out = deque()
        self.comp_acks = {}
        self.snoop_answers = {}
        self.data_in = defaultdict(list)
        self.snoop_txn = 0
        self.stats = defaultdict(int)
        self.client_reset_count = 0
        self.device_lines = device_lines
        self.stores_skip_gpu_writes = False
        self.claim_rate = 0.2
        self.recall_gate = lambda line: True
        self.proxy = {}
        self.proxy_number = 0
        self.proxy_txn = 0
        self.proxy_errors = []
        self.retired_writes = []
        self.flushes_done = 0

    # state

    def entry(self, line):
        entry = self.entries.get(line)
        if entry is None:
            entry = DirEntry()
            self.entries[line] = entry
        return entry

    def image(self, line):
        image = self.memory.get(line)
        if image is None:
            image = bytearray(initial_image(self.model.seed, line))
            self.memory[line] = image
        return image

    def client_state(self, line):
        return self.entry(line).holders.get(CLIENT, I)

    def is_device(self, line):
        return self.device_lines[0] <= line < self.device_lines[1]

    def device_lines_held(self):
        """Device lines that some host cache, the client included, may hold."""
        return {line for line, entry in self.entries.items()
                if entry.holders and self.is_device(line) and any(s != I for s in entry.holders.values())}

    def unpoison(self, line):
        entry = self.entry(line)
        if entry.poisoned:
            entry.poisoned = False
            self.model.order(line).poisoned = False
            self.stats["poison_cleared"] += 1

    # inbound from the host agent

    def on_req(self, req):
        self.stats[f"req_op{req.op}"] += 1
        if req.op in (defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE, defs.FAB_WRITE_BACK, defs.FAB_EVICT):
            if req.recall:
                raise FabricError(f"request op {req.op} in the recall class")
            self.request(CLIENT, req.op, req.line, req.mask, req.txn)
        elif req.op == defs.FAB_RECALL_LINE:
            if not req.recall:
                raise FabricError("RecallLine outside the recall class")
            if not self.is_device(req.line):
                raise FabricError(f"RecallLine of line {req.line:#x} outside the device range")
            self.stats["recall_lines"] += 1
            self.sched.spawn(self._recall_line(req.line, req.txn))
        else:
            raise FabricError(f"undefined request op {req.op}")

    def on_rsp(self, rsp):
        if rsp.op == defs.FAB_COMP_ACK:
            event = self.comp_acks.pop(rsp.txn, None)
            if event is None:
                raise FabricError(f"CompAck for txn {rsp.txn} with no Comp outstanding")
            event.set(rsp)
        elif rsp.op == defs.FAB_SNP_RESP:
            pending = self.snoop_answers.get(rsp.txn)
            if pending is None:
                raise FabricError(f"SnpResp for txn {rsp.txn} with no snoop outstanding")
            if pending["line"] != rsp.line:
                raise FabricError(f"SnpResp txn {rsp.txn} names line {rsp.line:#x}, snoop was {pending['line']:#x}")
            if pending["rsp"] is not None:
                raise FabricError(f"second SnpResp for snoop txn {rsp.txn}")
            if not rsp.data and self.data_in.get((defs.FAB_DAT_SNP, rsp.txn)):
                raise FabricError(f"SnpResp txn {rsp.txn} says no data, and snoop data came")
            pending["rsp"] = rsp
        elif rsp.op == defs.FAB_DEV_FLUSH_REQ:
            self.stats["device_flushes"] += 1
            self.sched.spawn(self._until_client_reset(self._device_flush(rsp.txn)))
        elif rsp.op in (defs.FAB_MEM_CLAIM_DONE, defs.FAB_MEM_WR_ACCEPT, defs.FAB_MEM_WR_RETIRED,
                        defs.FAB_MEM_ERROR):
            self._proxy_answer(rsp)
        else:
            self.stats[f"rsp_op{rsp.op}"] += 1

    def on_dat(self, beat):
        if beat.dirty & ~beat.sectors:
            raise FabricError(f"data beat kind {beat.kind} txn {beat.txn} marks absent sectors dirty")
        if beat.kind == defs.FAB_DAT_MEM_READ:
            self._proxy_data(beat)
            return
        if beat.kind == defs.FAB_DAT_SNP:
            self._snoop_beat(beat)
        elif beat.sectors == 0:
            raise FabricError(f"data beat kind {beat.kind} txn {beat.txn} with no sector")
        self.data_in[(beat.kind, beat.txn)].append((self.sched.cycle, beat))

    def _snoop_beat(self, beat):
        """Snoop data ends with its half-1 beat, which may carry no sector."""
        what = f"snoop data txn {beat.txn} half {beat.half}"
        pending = self.snoop_answers.get(beat.txn)
        if pending is None:
            raise FabricError(f"{what} with no snoop outstanding")
        if pending["rsp"] is not None and not pending["rsp"].data:
            raise FabricError(f"{what} after a SnpResp without data")
        if pending["closed"]:
            raise FabricError(f"{what} after the closing half-1 beat")
        earlier = self.data_in.get((beat.kind, beat.txn), [])
        if beat.half == 0 and (earlier or beat.sectors == 0):
            raise FabricError(f"{what}: a second half-0 beat or one with no sector")
        pending["closed"] = beat.half == 1

    # requests

    def request(self, requester, op, line, mask, txn=None):
        done = Event()
        entry = self.entry(line)
        entry.queue.append((requester, op, line, mask, txn, done))
        if not entry.busy:
            entry.busy = True
            self.sched.spawn(self._serve_line(line))
        return done

    def _serve_line(self, line):
        entry = self.entry(line)
        while entry.queue:
            requester, op, _, mask, txn, done = entry.queue.popleft()
            transaction = self._transaction(requester, op, line, mask, txn)
            if requester == CLIENT:
                yield from self._until_client_reset(transaction)
            else:
                yield from transaction
            entry.proxy_wait = None
            done.set()
        entry.busy = False

    def _transaction(self, requester, op, line, mask, txn):
        entry = self.entry(line)
        if op in (defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE) and self.is_device(line):
            yield from self._device_read(requester, op, line, mask, txn)
        elif op in (defs.FAB_RD_SHARED, defs.FAB_RD_UNIQUE):
            yield from self._read(requester, op, line, mask, txn)
        elif op == CPU_CLAIM:
            yield from self._claim(requester, line)
        elif op == CPU_EVICT:
            yield from self._device_evict(requester, line)
        elif op == defs.FAB_WRITE_BACK:
            yield from self._write_back(line, mask, txn)
        elif op == defs.FAB_EVICT:
            if entry.holders.get(CLIENT, I) in (S, E):
                entry.holders.pop(CLIENT, None)
            self.rsp_out.append(HomeRsp(defs.FAB_WB_ACK, txn, I, 0, 0))

    def _until_client_reset(self, transaction):
        """Run one of the client's transactions, and drop it if the client is reset.

        A dropped transaction sends nothing more, so no Comp, fill or WbAck
        reaches the agent after its reset, and data it never sent is not
        waited for. The lines it owned were poisoned at the reset.
        """
        count = self.client_reset_count
        while True:
            if self.client_reset_count != count:
                transaction.close()
                self.stats["client_transactions_dropped"] += 1
                return
            try:
                condition = next(transaction)
            except StopIteration:
                return
            if isinstance(condition, Event):
                yield lambda condition=condition: condition.fired or self.client_reset_count != count
            elif callable(condition):
                yield lambda condition=condition: condition() or self.client_reset_count != count
            else:
                yield condition

    def _snoop_client(self, line, invalidate):
        self.snoop_txn = (self.snoop_txn + 1) % 256
        if len(self.snoop_answers) >= 256:
            yield lambda: len(self.snoop_answers) < 256
        txn = self.snoop_txn
        while txn in self.snoop_answers:
            txn = (txn + 1) % 256
        pending = {"line": line, "rsp": None, "closed": False}
        self.snoop_answers[txn] = pending
        self.snp_out.append(HomeSnp(defs.FAB_SNP_INVALID if invalidate else defs.FAB_SNP_SHARED, txn, line))
        self.stats["snoops"] += 1
        if any(item[0] == CLIENT for item in self.entry(line).queue):
            self.stats["snoops_with_client_request_queued"] += 1
        reset_count = self.client_reset_count
        yield lambda: pending["rsp"] is not None or self.client_reset_count != reset_count
        if pending["rsp"] is None:
            del self.snoop_answers[txn]
            return I, {}
        rsp = pending["rsp"]
        data = {}
        key = (defs.FAB_DAT_SNP, txn)
        if rsp.data:
            start = self.sched.cycle
            yield lambda: (pending["closed"] or self.client_reset_count != reset_count
                           or self.sched.cycle - start > SNOOP_DATA_LIMIT)
            if self.client_reset_count != reset_count:
                del self.snoop_answers[txn]
                return I, {}
            if not pending["closed"]:
                seen = [f"half {beat.half} sectors {beat.sectors:#x}" for _, beat in self.data_in.get(key, [])]
                raise FabricError(f"SnpResp txn {txn} line {line:#x} state {rsp.state} promised data, and no "
                                  f"half-1 beat came in {SNOOP_DATA_LIMIT} cycles (beats: {seen or 'none'})")
        del self.snoop_answers[txn]
        if rsp.data:
            beats = self.data_in.pop(key, [])
            if not any(beat.sectors for _, beat in beats):
                raise FabricError(f"SnpResp txn {txn} line {line:#x} promised data, and its beats carry no sector")
            for _, beat in beats:
                if beat.line != line:
                    raise FabricError(f"snoop data txn {txn} names line {beat.line:#x}, snoop was {line:#x}")
                for index in range(4):
                    if (beat.sectors >> index) & 1:
                        sector = 4 * beat.half + index
                        data[sector] = ((beat.data >> (128 * index)) & ((1 << 128) - 1)).to_bytes(16, "little")
        if invalidate and rsp.state != I:
            raise FabricError(f"SnpInvalid of line {line:#x} answered with state {rsp.state}")
        if not invalidate and rsp.state in (M, E):
            raise FabricError(f"SnpShared of line {line:#x} answered with state {defs.MOESI_NAMES[rsp.state]}")
        return rsp.state, data

    def _collect_from(self, holder, line, invalidate):
        if holder == CLIENT:
            result = yield from self._snoop_client(line, invalidate)
            return result
        return self.cpu_by_name[holder].take_snoop(line, invalidate)

    def _merge(self, line, dirty, source):
        image = self.image(line)
        for sector, data in dirty.items():
            image[16 * sector:16 * sector + 16] = data
        self._check_dirty(line, dirty, source)

    def _check_dirty(self, line, dirty, source):
        if dirty:
            observed = {}
            for sector, data in dirty.items():
                for index, value in enumerate(data):
                    observed[16 * sector + index] = value
            self.model.check(self.model.bound_now(line, include_pending=False), observed,
                             f"dirty data of line {line:#x} from {source}")

    def _read(self, requester, op, line, mask, txn):
        entry = self.entry(line)
        unique = op == defs.FAB_RD_UNIQUE
        own_state = entry.holders.get(requester, I)
        from_owner = False
        dirty_moved = {}
        for holder, state in list(entry.holders.items()):
            if holder == requester or state == I:
                continue
            if unique:
                new_state, dirty = yield from self._collect_from(holder, line, True)
                entry.holders.pop(holder, None)
                dirty_moved.update(dirty)
            elif state in OWNER_STATES:
                new_state, dirty = yield from self._collect_from(holder, line, False)
                entry.holders[holder] = new_state
                if new_state == I:
                    entry.holders.pop(holder, None)
                if dirty:
                    from_owner = True
                    if new_state in (O, M):
                        # the owner keeps its dirty data, memory takes a copy
                        pass
            else:
                continue
            self._merge(line, dirty, holder)
            if dirty:
                from_owner = True
        if not from_owner:
            yield self.ddr_latency
        others = any(h != requester and s != I for h, s in entry.holders.items())
        if unique:
            new_state = M if (dirty_moved or own_state in (M, O)) else E
        elif own_state in (M, O):
            new_state = O if others else own_state
            if new_state == M:
                new_state = O
        elif own_state == E:
            new_state = E if not others else S
        else:
            new_state = S if others else E
        if requester == CLIENT:
            ack = Event()
            self.comp_acks[txn] = ack
            if entry.poisoned:
                # an error Comp has no fill, and the agent keeps the line as it was
                self.rsp_out.append(HomeRsp(defs.FAB_COMP, txn, own_state, 0, defs.ERR_POISON))
                self.stats["comp_error"] += 1
            else:
                image = bytes(self.image(line))
                sectors = mask
                if unique:
                    sectors |= self._sector_mask(dirty_moved)
                elif self.rng.random() < self.extra_sector_rate:
                    sectors |= self.rng.getrandbits(8)
                dirty_mask = self._sector_mask(dirty_moved) if unique else 0
                entry.holders[CLIENT] = new_state
                self.rsp_out.append(HomeRsp(defs.FAB_COMP, txn, new_state, sectors, defs.ERR_OK))
                for beat in beats_for(defs.FAB_DAT_FILL, txn, line, image, sectors, dirty_mask):
                    self.dat_out.append(beat)
                self.stats["comp_unique" if unique else "comp_shared"] += 1
            yield ack
        else:
            # a CPU that held the line keeps its own copy, which may be dirty although the
            # directory still shows E, because a store turns E into M silently
            cpu = self.cpu_by_name[requester]
            existing = cpu.lines.get(line)
            if existing is not None:
                image = bytearray(existing[1])
                for sector, data in dirty_moved.items():
                    image[16 * sector:16 * sector + 16] = data
                dirty = existing[2] | set(dirty_moved)
            else:
                image = self.image(line)
                dirty = set(dirty_moved)
            if dirty and new_state == E:
                new_state = M
            cpu.fill(line, new_state, image, dirty)
            entry.holders[requester] = new_state
            cpu.take_pending_store(line)

    def _write_back(self, line, mask, txn):
        entry = self.entry(line)
        key = (defs.FAB_DAT_WRITE_BACK, txn)
        halves = {h for h in (0, 1) if (mask >> (4 * h)) & 0xF}
        start = self.sched.cycle
        yield lambda: {b.half for _, b in self.data_in[key]} >= halves or self.sched.cycle - start > 4000
        beats = self.data_in.pop(key, [])
        if {b.half for _, b in beats} != halves:
            raise FabricError(f"WriteBack txn {txn} line {line:#x}: data halves {sorted(b.half for _, b in beats)} for mask {mask:#04x}")
        data = {}
        for _, beat in beats:
            if beat.line != line:
                raise FabricError(f"WriteBack txn {txn} data names line {beat.line:#x}")
            for index in range(4):
                sector = 4 * beat.half + index
                if (beat.sectors >> index) & 1:
                    data[sector] = ((beat.data >> (128 * index)) & ((1 << 128) - 1)).to_bytes(16, "little")
        if self._sector_mask(data) != mask:
            raise FabricError(f"WriteBack txn {txn} line {line:#x}: sectors {self._sector_mask(data):#04x}, mask {mask:#04x}")
        if entry.holders.get(CLIENT, I) in (M, O, E) and self.is_device(line):
            self._check_dirty(line, data, "client write-back")
            entry.holders.pop(CLIENT, None)
            self.stats["writebacks"] += 1
            yield from self._proxy_write(line, data)
        elif entry.holders.get(CLIENT, I) in (M, O, E):
            self._merge(line, data, "client write-back")
            entry.holders.pop(CLIENT, None)
            self.stats["writebacks"] += 1
        else:
            self.stats["writebacks_stale"] += 1
        self.rsp_out.append(HomeRsp(defs.FAB_WB_ACK, txn, I, 0, 0))

    # device range

    def _cpu_copy(self, line):
        for holder, state in self.entry(line).holders.items():
            if holder != CLIENT and state != I:
                cached = self.cpu_by_name[holder].lines.get(line)
                if cached is not None:
                    return bytes(cached[1])
        return None

    def _device_read(self, requester, op, line, mask, txn):
        """RdShared or RdUnique of a GPU-memory line, with data from a CPU copy or from the proxy."""
        entry = self.entry(line)
        unique = op == defs.FAB_RD_UNIQUE
        if entry.poisoned:
            yield from self._poisoned_answer(requester, line, txn)
            return
        copy = self._cpu_copy(line)
        moved = {}
        taken = {}
        written_back = {}
        for holder, state in list(entry.holders.items()):
            if holder == requester or state == I:
                continue
            if unique:
                _, dirty = yield from self._collect_from(holder, line, True)
                entry.holders.pop(holder, None)
                moved.update(dirty)
            elif state in OWNER_STATES:
                new_state, dirty = yield from self._collect_from(holder, line, False)
                if new_state == I:
                    entry.holders.pop(holder, None)
                    written_back.update(dirty)
                else:
                    entry.holders[holder] = new_state
            else:
                continue
            self._check_dirty(line, dirty, holder)
            taken.update(dirty)
        if written_back:
            yield from self._proxy_write(line, written_back)
        if copy is None:
            entry.proxy_wait = {"moved": moved, "taken": taken}
            request = yield from self._proxy_read(line)
            entry.proxy_wait = None
            if request.err:
                yield from self._failed_answer(requester, line, txn, request.err)
                return
            image = bytearray(request.image)
        else:
            image = bytearray(copy)
        for sector, data in taken.items():
            image[16 * sector:16 * sector + 16] = data

        own_state = entry.holders.get(requester, I)
        others = any(h != requester and s != I for h, s in entry.holders.items())
        if unique:
            new_state = M if (moved or own_state in (M, O)) else E
        elif own_state in (M, O):
            new_state = O
        elif own_state == E:
            new_state = S if others else E
        else:
            new_state = S if others else E
        if requester == CLIENT:
            ack = Event()
            self.comp_acks[txn] = ack
            sectors = mask | self._sector_mask(moved)
            if not unique and self.rng.random() < self.extra_sector_rate:
                sectors |= self.rng.getrandbits(8)
            entry.holders[CLIENT] = new_state
            self.rsp_out.append(HomeRsp(defs.FAB_COMP, txn, new_state, sectors, defs.ERR_OK))
            for beat in beats_for(defs.FAB_DAT_FILL, txn, line, image, sectors, self._sector_mask(moved)):
                self.dat_out.append(beat)
            self.stats["device_comp_unique" if unique else "device_comp_shared"] += 1
            yield ack
        else:
            cpu = self.cpu_by_name[requester]
            existing = cpu.lines.get(line)
            dirty = set(moved)
            if existing is not None:
                image = bytearray(existing[1])
                dirty |= existing[2]
            if dirty and new_state == E:
                new_state = M
            cpu.fill(line, new_state, image, dirty)
            entry.holders[requester] = new_state
            cpu.take_pending_store(line)
            self.stats["device_cpu_fills"] += 1

    def _poisoned_answer(self, requester, line, txn):
        self.stats["poisoned_reads"] += 1
        yield from self._failed_answer(requester, line, txn, defs.ERR_POISON)

    def _failed_answer(self, requester, line, txn, err):
        if requester != CLIENT:
            self.stats["cpu_reads_failed"] += 1
            return
        ack = Event()
        self.comp_acks[txn] = ack
        self.rsp_out.append(HomeRsp(defs.FAB_COMP, txn, self.client_state(line), 0, err))
        self.stats["comp_error"] += 1
        yield ack

    def _claim(self, requester, line):
        """A CPU takes a GPU-memory line to write all of it. No data is needed, and the
        proxy is asked (MemClaim) only when no host cache holds the line."""
        entry = self.entry(line)
        held = any(state != I for state in entry.holders.values())
        for holder, state in list(entry.holders.items()):
            if holder == requester or state == I:
                continue
            _, dirty = yield from self._collect_from(holder, line, True)
            entry.holders.pop(holder, None)
            self._check_dirty(line, dirty, holder)
        if not held:
            entry.proxy_wait = {"moved": {}, "taken": {}}
            yield from self._proxy_read(line, claim=True)
            entry.proxy_wait = None
        cpu = self.cpu_by_name[requester]
        existing = cpu.lines.get(line)
        image = existing[1] if existing is not None else bytes(defs.LINE_BYTES)
        cpu.fill(line, M, image, set(range(defs.SECTORS)))
        entry.holders[requester] = M
        cpu.store_now(line, cpu.claim_data.pop(line))
        self.unpoison(line)
        self.stats["cpu_claims"] += 1

    def _device_evict(self, requester, line):
        entry = self.entry(line)
        cpu = self.cpu_by_name[requester]
        cached = cpu.lines.pop(line, None)
        entry.holders.pop(requester, None)
        if cached is not None and cached[0] in (M, O) and cached[2]:
            dirty = {s: sector_bytes(cached[1], s) for s in cached[2]}
            self._check_dirty(line, dirty, requester)
            self.stats["device_evictions_dirty"] += 1
            yield from self._proxy_write(line, dirty)

    def _recall_line(self, line, txn):
        count = self.client_reset_count
        # a test can hold RecallLine at the home, as a busy home would
        if not self.recall_gate(line):
            yield lambda: self.recall_gate(line) or self.client_reset_count != count
        yield from self._remove_line(line, count)
        if self.client_reset_count != count:
            self.stats["client_transactions_dropped"] += 1
            return
        self.rsp_out.append(HomeRsp(defs.FAB_RECALL_DONE, txn, I, 0, 0))
        self.stats["recall_done"] += 1

    def _remove_line(self, line, count, recall=True):
        """Take a GPU-memory line out of every host cache, its dirty data to GPU memory.

        The line's own transaction finishes first, unless it waits on its
        MemRd or MemClaim, which the device may have parked behind this very
        recall. Then we go ahead, and dirty data that transaction took from
        a snooped cache is written back here and dropped there. A device
        flush parks nothing, so the MemRd may be answered before our write
        lands. The flush therefore writes that data back and leaves it with
        the transaction too.

        A host-agent reset drops the request that asked for the removal. If
        that comes before we start, nothing is done. Once we have started,
        we finish, because dirty data taken from a CPU cache has no other
        way back to GPU memory, and the line is not poisoned.
        """
        entry = self.entry(line)
        yield lambda: ((not entry.removing and (not entry.busy or entry.proxy_wait is not None))
                       or self.client_reset_count != count)
        if self.client_reset_count != count:
            return
        owner = not entry.busy
        entry.busy = True
        entry.removing = True
        try:
            dirty_all = {}
            if not owner and entry.proxy_wait is not None:
                dirty_all.update(entry.proxy_wait["moved"])
                if recall:
                    entry.proxy_wait["moved"].clear()
                    entry.proxy_wait["taken"].clear()
                self.stats["recalls_beside_proxy_wait"] += 1
            for holder in list(entry.holders):
                # a host-agent reset takes the client out of the holders
                if entry.holders.get(holder, I) == I:
                    entry.holders.pop(holder, None)
                    continue
                _, dirty = yield from self._collect_from(holder, line, True)
                entry.holders.pop(holder, None)
                self._check_dirty(line, dirty, holder)
                dirty_all.update(dirty)
            if dirty_all:
                self.stats["recalls_with_dirty_data"] += 1
                yield from self._proxy_write(line, dirty_all)
        finally:
            entry.removing = False
            if owner:
                if entry.queue:
                    self.sched.spawn(self._serve_line(line))
                else:
                    entry.busy = False

    def _device_flush(self, txn):
        """DevFlushReq: every GPU-memory line out of every host cache, then DevFlushDone.

        Lines still being removed for a request that a host-agent reset dropped
        are taken too, so DevFlushDone waits for their write-back.
        """
        count = self.client_reset_count
        removing = {line for line, entry in self.entries.items() if entry.removing}
        done = []
        for line in sorted(self.device_lines_held() | removing):
            event = Event()
            done.append(event)
            self.sched.spawn(self._signal_when_done(self._remove_line(line, count, recall=False), event))
        yield lambda: all(event.fired for event in done)
        self.rsp_out.append(HomeRsp(defs.FAB_DEV_FLUSH_DONE, txn, I, 0, 0))
        self.flushes_done += 1

    def _signal_when_done(self, generator, event):
        count = self.client_reset_count
        yield from generator
        if self.client_reset_count == count:
            event.set()

    # proxy requests on s_fab_req

    def _proxy_send(self, op, line, mask, data=None):
        txn = self.proxy_txn
        while txn in self.proxy:
            txn = (txn + 1) % 256
        self.proxy_txn = (txn + 1) % 256
        self.proxy_number += 1
        request = ProxyRequest(self.proxy_number, op, txn, line, mask, data)
        self.proxy[txn] = request
        self.req_out.append(HomeReq(op, txn, line, mask))
        self.stats[f"proxy_op{op}"] += 1
        return request

    def on_req_sent(self, req):
        """The port drove a request beat; a MemWr's data follows it."""
        request = self.proxy.get(req.txn)
        if request is None or request.sent:
            return
        request.sent = True
        if request.op == defs.FAB_MEM_WR:
            for beat in beats_for(defs.FAB_DAT_MEM_WRITE, request.txn, request.line, request.data, request.mask):
                self.dat_out.append(beat)

    def _proxy_txn_free(self):
        # 256 transaction numbers; beyond that a request waits for one to retire
        if len(self.proxy) >= 256:
            yield lambda: len(self.proxy) < 256

    def _proxy_read(self, line, claim=False):
        yield from self._proxy_txn_free()
        request = self._proxy_send(defs.FAB_MEM_CLAIM if claim else defs.FAB_MEM_RD, line, defs.FULL_MASK)
        yield lambda: request.answered
        if request.err:
            self.proxy_errors.append(request)
        return request

    def _proxy_write(self, line, sectors):
        image = bytearray(defs.LINE_BYTES)
        for sector, data in sectors.items():
            image[16 * sector:16 * sector + 16] = data
        yield from self._proxy_txn_free()
        request = self._proxy_send(defs.FAB_MEM_WR, line, self._sector_mask(sectors), bytes(image))
        yield lambda: request.accepted
        return request

    def _proxy_answer(self, rsp):
        request = self.proxy.get(rsp.txn)
        names = {defs.FAB_MEM_CLAIM_DONE: "MemClaimDone", defs.FAB_MEM_WR_ACCEPT: "MemWrAccept",
                 defs.FAB_MEM_WR_RETIRED: "MemWrRetired", defs.FAB_MEM_ERROR: "MemError"}
        what = f"{names[rsp.op]} txn {rsp.txn}"
        if request is None or not request.sent:
            raise FabricError(f"{what} with no such proxy request outstanding")
        expected = {defs.FAB_MEM_CLAIM_DONE: defs.FAB_MEM_CLAIM, defs.FAB_MEM_WR_ACCEPT: defs.FAB_MEM_WR,
                    defs.FAB_MEM_WR_RETIRED: defs.FAB_MEM_WR, defs.FAB_MEM_ERROR: defs.FAB_MEM_RD}[rsp.op]
        if request.op != expected:
            raise FabricError(f"{what} answers request op {request.op:#x} of line {request.line:#x}")
        if rsp.line != request.line and rsp.op != defs.FAB_MEM_WR_RETIRED:
            self.stats["proxy_answers_other_line_field"] += 1
        if rsp.op == defs.FAB_MEM_WR_ACCEPT:
            if request.accepted:
                raise FabricError(f"second {what}")
            request.accepted = True
            return
        if rsp.op == defs.FAB_MEM_WR_RETIRED:
            if not request.accepted:
                raise FabricError(f"{what} before MemWrAccept")
            request.retired = True
            request.err = rsp.err
            self.retired_writes.append((self.sched.cycle, request))
        elif rsp.op == defs.FAB_MEM_ERROR:
            if rsp.err == defs.ERR_OK:
                raise FabricError(f"{what} with err OK")
            request.err = rsp.err
            request.answered = True
        else:
            request.err = rsp.err
            request.answered = True
        del self.proxy[rsp.txn]

    def _proxy_data(self, beat):
        request = self.proxy.get(beat.txn)
        what = f"MEM_READ data txn {beat.txn} half {beat.half}"
        if request is None or not request.sent or request.op != defs.FAB_MEM_RD:
            raise FabricError(f"{what} with no MemRd outstanding under that txn")
        if beat.line != request.line:
            raise FabricError(f"{what} names line {beat.line:#x}, MemRd was {request.line:#x}")
        if beat.sectors != 0xF or beat.dirty:
            raise FabricError(f"{what}: sectors {beat.sectors:#x} dirty {beat.dirty:#x}, all four clean expected")
        if any(earlier.half == beat.half for earlier in request.beats) or (beat.half == 1) != bool(request.beats):
            raise FabricError(f"{what} out of half order")
        request.beats.append(beat)
        if len(request.beats) < 2:
            return
        image = bytearray(defs.LINE_BYTES)
        for part in request.beats:
            image[64 * part.half:64 * part.half + 64] = part.data.to_bytes(64, "little")
        request.image = bytes(image)
        request.answered = True
        del self.proxy[beat.txn]

    def read_passed_by_write(self, line):
        """A MemRd or MemClaim of the line is open and older than an open MemWr of it, which the
        proxy lets pass a read waiting for a tag."""
        reads = [r.number for r in self.proxy.values() if r.line == line and r.op != defs.FAB_MEM_WR]
        writes = [r.number for r in self.proxy.values() if r.line == line and r.op == defs.FAB_MEM_WR]
        return bool(reads and writes) and min(reads) < max(writes)

    def proxy_idle(self):
        return not self.proxy and not self.req_out

    def cpu_evict(self, cpu, line):
        if self.is_device(line):
            self.request(cpu.name, CPU_EVICT, line, 0)
            return
        state, image, dirty = cpu.lines.pop(line)
        entry = self.entry(line)
        if state in (M, O):
            self._merge(line, {s: sector_bytes(image, s) for s in dirty}, cpu.name)
        entry.holders.pop(cpu.name, None)

    @staticmethod
    def _sector_mask(sectors):
        mask = 0
        for sector in sectors:
            mask |= 1 << sector
        return mask

    # host-agent reset

    def client_reset(self):
        """The host agent was reset: its lines are lost, and those it owned are poisoned."""
        self.client_reset_count += 1
        for line, entry in self.entries.items():
            state = entry.holders.pop(CLIENT, I)
            if state in (M, O, E):
                entry.poisoned = True
                self.model.poison(line)
        self.snp_out.clear()
        self.rsp_out.clear()
        self.dat_out.clear()
        self.data_in.clear()
        # posted writes the proxy took and never retired are lost; every other request is sent again
        self.req_out.clear()
        for request in sorted(self.proxy.values(), key=lambda r: r.number):
            if request.op == defs.FAB_MEM_WR and request.accepted:
                del self.proxy[request.txn]
                self.entry(request.line).poisoned = True
                self.model.poison(request.line)
                self.stats["posted_writes_lost"] += 1
                continue
            request.sent = False
            request.beats = []
            self.req_out.append(HomeReq(request.op, request.txn, request.line, request.mask))
            self.stats["proxy_requests_resent"] += 1
        for txn in list(self.comp_acks):
            self.comp_acks.pop(txn)
        for entry in self.entries.values():
            entry.queue = deque(item for item in entry.queue if item[0] != CLIENT)
        self.stats["client_resets"] += 1

    def cpu_write(self, name, line, written):
        """A store of the given bytes by one CPU cache. Returns an Event."""
        return self._directed(self.cpu_by_name[name].write(line, written))

    def cpu_read(self, name, line, result):
        """A load by one CPU cache; the line image (or None if poisoned) is appended to result."""
        return self._directed(self.cpu_by_name[name].read(line, result))

    def cpu_store_line(self, name, line):
        """A store of every byte of a line, with ownership taken by MemClaim where no cache holds it."""
        return self._directed(self.cpu_by_name[name].store_whole_line(line))

    def cpu_flush(self, name, line):
        """One CPU cache gives up a line, writing it back if dirty."""
        cpu = self.cpu_by_name[name]
        if line not in cpu.lines:
            event = Event()
            event.set()
            return event
        if self.is_device(line):
            return self.request(name, CPU_EVICT, line, 0)
        self.cpu_evict(cpu, line)
        event = Event()
        event.set()
        return event

    def _directed(self, generator):
        event = Event()

        def run():
            yield from generator
            event.set()

        self.sched.spawn(run())
        return event

    def start_cpus(self, lines, operations, store_lines=(), think=20, skip_gpu_writes=False):
        """Start the CPU caches. With skip_gpu_writes, a store to a line that a GPU
        write has open waits for its B or becomes a load, so GPU writes and CPU stores can share lines."""
        store_lines = set(store_lines)
        self.stores_skip_gpu_writes = skip_gpu_writes
        for cpu in self.cpus:
            self.sched.spawn(cpu.run(list(lines), operations, store_lines, think))
