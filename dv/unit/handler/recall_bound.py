"""Recall timing at the device link port against the bound of the specification."""

from dataclasses import dataclass, field

from cocotb.triggers import ReadOnly, RisingEdge

from model import defs
from model.flit import Flit, Header

ANSWER_KINDS = {defs.KIND_DAT: "dat", defs.KIND_RSP: "rsp"}

# The link layer takes a flit two cycles before it shows on m_phy_flit
LEAVE_LEAD = 2
AFTER_LEAVE = 3
AFTER_PICK = 5


@dataclass
class PendingRecall:
    region: int
    picked: int
    counts: dict
    others: int = 0
    not_ready: int = 0
    ready_cycle: int = -1
    region_answers: list = field(default_factory=list)


class RecallBound:
    """Follows the answers the link port takes and sends, and every Recall from pick to offer.

    Each Recall's offer on SNP must come no earlier than the last answer it
    follows has left, and no later than 3 cycles after that or 5 cycles after
    its pick, whichever is later, plus one cycle for each other Recall offered
    in between and each cycle SNP was offered a Recall and not ready.
    """

    def __init__(self, dut, region_of_tag):
        self.dut = dut
        self.port = dut.u_device.u_link_port
        self.filter = dut.u_device.u_filter
        self.region_of_tag = region_of_tag
        self.cycle = 0
        self.taken = {"dat": 0, "rsp": 0}
        self.left = {"dat": [], "rsp": []}
        self.dat_in_packet = False
        self.snp_was_valid = False
        self.pending = {}
        self.recall_left = {}
        self.offered = []
        self.checked = []
        self.failures = []
        self.running = True

    async def run(self):
        while self.running:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(self.dut.dev_rst_n.value):
                self.sample()

    def _answer_taken(self, channel, header):
        self.taken[channel] += 1
        region = self.region_of_tag(Header.decode(header).tag)
        for recall in self.pending.values():
            if region == recall.region:
                recall.counts = dict(self.taken)
                recall.region_answers.append(self.cycle)

    def sample(self):
        port = self.port
        if int(port.s_dat_valid.value) and int(port.s_dat_ready.value):
            if not self.dat_in_packet:
                self._answer_taken("dat", int(port.s_dat_header.value))
            self.dat_in_packet = not int(port.s_dat_last.value)
        if int(port.s_rsp_valid.value) and int(port.s_rsp_ready.value):
            self._answer_taken("rsp", int(port.s_rsp_header.value))

        if int(self.filter.m_snap_valid.value):
            region = int(self.filter.m_snap_region.value)
            self.pending[region] = PendingRecall(region, self.cycle, dict(self.taken))

        if int(self.dut.u_device.m_phy_valid.value):
            flit = Flit.decode(int(self.dut.u_device.m_phy_flit.value))
            if flit.word.sequenced:
                for index, kind in enumerate(flit.word.kinds):
                    if kind in ANSWER_KINDS:
                        self.left[ANSWER_KINDS[kind]].append(self.cycle - LEAVE_LEAD)
                    elif kind == defs.KIND_SNP:
                        region = Header.decode(flit.slot(index)).line >> 3
                        self.recall_left.setdefault(region, []).append(self.cycle - LEAVE_LEAD)

        valid = int(port.s_snp_valid.value)
        header = Header.decode(int(port.s_snp_header.value)) if valid else None
        if valid and not self.snp_was_valid and header.opcode == defs.OP_RECALL:
            self._offered(header.line >> 3)
        if valid and not int(port.s_snp_ready.value):
            for recall in self.pending.values():
                recall.not_ready += 1
        self.snp_was_valid = valid and not int(port.s_snp_ready.value)

    def _offered(self, region):
        for other in self.pending.values():
            if other.region != region:
                other.others += 1
        recall = self.pending.pop(region, None)
        if recall is None:
            self.failures.append(f"cycle {self.cycle}: Recall of region {region:#x} offered with no pick seen")
            return
        self.offered.append((region, recall.picked, self.cycle))
        recall.ready_cycle = self.cycle
        self.checked.append(recall)

    def check(self):
        """Check every offered Recall once the answers it follows have all left."""
        for recall in self.checked:
            leaves = []
            for channel in ("dat", "rsp"):
                count = recall.counts[channel]
                if count == 0:
                    continue
                if len(self.left[channel]) < count:
                    self.failures.append(f"Recall of region {recall.region:#x}: {channel.upper()} answer {count} "
                                         f"never left the device")
                    continue
                leaves.append(self.left[channel][count - 1])
            last_leave = max(leaves, default=-AFTER_LEAVE)
            bound = max(last_leave + AFTER_LEAVE, recall.picked + AFTER_PICK) + recall.others + recall.not_ready
            if recall.ready_cycle > bound:
                self.failures.append(
                    f"Recall of region {recall.region:#x} picked at cycle {recall.picked} offered at cycle "
                    f"{recall.ready_cycle}, bound {bound} (last answer it follows left at {last_leave}, "
                    f"{recall.others} other Recalls, {recall.not_ready} cycles not ready)")
            if leaves and recall.ready_cycle < last_leave:
                self.failures.append(f"Recall of region {recall.region:#x} offered at cycle {recall.ready_cycle}, "
                                     f"before the answer it follows left at {last_leave}")
            left = [cycle for cycle in self.recall_left.get(recall.region, ()) if cycle >= recall.ready_cycle]
            if not left:
                self.failures.append(f"Recall of region {recall.region:#x} offered at cycle {recall.ready_cycle} "
                                     f"never left the device")
            elif leaves and left[0] < last_leave:
                self.failures.append(f"Recall of region {recall.region:#x} left at cycle {left[0]}, before an "
                                     f"answer it follows left at {last_leave}")
        return self.failures
