"""cocotb driver of the host agent's credit-based fabric channels."""

import random

from cocotb.triggers import FallingEdge, ReadOnly

from dv.model import defs

from .home import AgentReq, AgentRsp, DataBeat

FABRIC_BUFFER = defs.FAB_CREDIT_INIT


def value_of(signal):
    value = signal.value
    if not value.is_resolvable:
        raise AssertionError(f"{signal._name} is {value} out of reset")
    return int(value)


class FabricPort:
    """Moves beats between the Python home and the host agent's fabric ports.

    Beats into the agent go only with a credit. Credits for beats from the
    agent are returned one per cycle, each after a random hold that gives the
    agent random back-pressure.
    """

    OUT_FIELDS = {
        "snp": ("op", "txn", "line"),
        "rsp": ("op", "txn", "state", "mask", "err"),
        "dat": ("kind", "txn", "line", "half", "sectors", "dirty", "data"),
        "req": ("op", "txn", "line", "mask"),
    }

    def __init__(self, dut, home, scheduler, seed, hold_rate=0.2, send_gap_rate=0.1):
        self.dut = dut
        self.home = home
        self.sched = scheduler
        self.rng = random.Random(seed + 5)
        self.hold_rate = hold_rate
        # hold rates of single channels, in place of hold_rate
        self.channel_hold = {}
        self.send_gap_rate = send_gap_rate
        self.queues = {"snp": home.snp_out, "rsp": home.rsp_out, "dat": home.dat_out, "req": home.req_out}
        self.in_reset = True
        self.reset_credits()
        self.beats_in = 0
        self.beats_out = 0

    def reset_credits(self):
        self.credits = {name: 0 for name in self.queues}
        self.owed = {"req": FABRIC_BUFFER, "recall": FABRIC_BUFFER, "rsp": FABRIC_BUFFER, "dat": FABRIC_BUFFER}
        # credits the agent holds for its outbound channels, as given by our pulses
        self.agent_credits = {name: 0 for name in self.owed}
        self.pulsed = []

    def idle_inputs(self):
        dut = self.dut
        for name, fields in self.OUT_FIELDS.items():
            getattr(dut, f"s_fab_{name}_valid").value = 0
            for field in fields:
                getattr(dut, f"s_fab_{name}_{field}").value = 0
        dut.m_fab_req_credit.value = 0
        dut.m_fab_req_recall_credit.value = 0
        dut.m_fab_rsp_credit.value = 0
        dut.m_fab_dat_credit.value = 0

    async def run(self):
        dut = self.dut
        self.idle_inputs()
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.host_rst_n.value):
                if not self.in_reset:
                    self.home.client_reset()
                self.in_reset = True
                self.reset_credits()
                self.idle_inputs()
                self.sched.step()
                continue
            self.in_reset = False
            self.drive()
            await ReadOnly()
            self.sample()
            self.sched.step()

    def drive(self):
        dut = self.dut
        for name, queue in self.queues.items():
            valid = getattr(dut, f"s_fab_{name}_valid")
            if queue and self.credits[name] > 0 and self.rng.random() >= self.send_gap_rate:
                beat = queue.popleft()
                self.credits[name] -= 1
                valid.value = 1
                for field in self.OUT_FIELDS[name]:
                    getattr(dut, f"s_fab_{name}_{field}").value = getattr(beat, field)
                self.beats_out += 1
                if name == "req":
                    self.home.on_req_sent(beat)
            else:
                valid.value = 0
        self.pulsed = []
        for name, signal in (("req", dut.m_fab_req_credit), ("recall", dut.m_fab_req_recall_credit),
                             ("rsp", dut.m_fab_rsp_credit), ("dat", dut.m_fab_dat_credit)):
            if self.owed[name] > 0 and self.rng.random() >= self.channel_hold.get(name, self.hold_rate):
                self.owed[name] -= 1
                self.pulsed.append(name)
                signal.value = 1
            else:
                signal.value = 0

    def spend(self, name):
        """The agent sent a beat, so it must hold a credit of that class.

        A credit pulsed in this cycle reaches the agent only at the next edge,
        after the beat was sent, so it is counted once the beats are sampled.
        """
        if self.agent_credits[name] <= 0:
            raise AssertionError(f"host agent sent a {name} beat with no credit")
        self.agent_credits[name] -= 1

    def sample(self):
        dut = self.dut
        for name in self.queues:
            if value_of(getattr(dut, f"s_fab_{name}_credit")):
                self.credits[name] += 1
        if value_of(dut.m_fab_req_valid):
            recall = value_of(dut.m_fab_req_recall)
            self.spend("recall" if recall else "req")
            self.owed["recall" if recall else "req"] += 1
            self.beats_in += 1
            self.home.on_req(AgentReq(value_of(dut.m_fab_req_op), value_of(dut.m_fab_req_txn),
                                      value_of(dut.m_fab_req_line), value_of(dut.m_fab_req_mask), recall))
        if value_of(dut.m_fab_rsp_valid):
            self.spend("rsp")
            self.owed["rsp"] += 1
            self.beats_in += 1
            self.home.on_rsp(AgentRsp(value_of(dut.m_fab_rsp_op), value_of(dut.m_fab_rsp_txn),
                                      value_of(dut.m_fab_rsp_line), value_of(dut.m_fab_rsp_state),
                                      value_of(dut.m_fab_rsp_data), value_of(dut.m_fab_rsp_err)))
        if value_of(dut.m_fab_dat_valid):
            self.spend("dat")
            self.owed["dat"] += 1
            self.beats_in += 1
            self.home.on_dat(DataBeat(value_of(dut.m_fab_dat_kind), value_of(dut.m_fab_dat_txn),
                                      value_of(dut.m_fab_dat_line), value_of(dut.m_fab_dat_half),
                                      value_of(dut.m_fab_dat_sectors), value_of(dut.m_fab_dat_dirty),
                                      value_of(dut.m_fab_dat_data)))
        for name in self.pulsed:
            self.agent_credits[name] += 1
