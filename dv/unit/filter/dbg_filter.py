import cocotb
import filter_scenarios as scenarios
from filter_env import FilterEnv

@cocotb.test(timeout_time=300, timeout_unit="us")
async def random_traffic(dut):
    env = FilterEnv(dut, 8192)
    await env.start(True)
    log = []
    target = 0x15cf6 >> 3
    def hook(env):
        d = env.dut
        if int(d.s_hop_valid.value) and int(d.s_hop_ready.value) and int(d.s_hop_line.value) >> 3 == target:
            log.append((env.cycle, "hop", hex(int(d.s_hop_line.value)), int(d.s_hop_write.value), int(d.s_hop_tracker.value)))
        if int(d.m_hop_valid.value):
            log.append((env.cycle, "result", int(d.m_hop_tracker.value), int(d.m_hop_result.value)))
        if int(d.m_snap_valid.value) and int(d.m_snap_region.value) == target:
            log.append((env.cycle, "snap", int(d.m_snap_recall.value)))
        if int(d.s_lookup_valid.value) and int(d.s_lookup_ready.value) and int(d.s_lookup_line.value) >> 3 == target:
            log.append((env.cycle, "lookup", hex(int(d.s_lookup_line.value)), int(d.s_lookup_id.value)))
        if int(d.m_lookup_valid.value):
            log.append((env.cycle, "answer", int(d.m_lookup_id.value), int(d.m_lookup_host_held.value)))
    env.cycle_hooks.append(hook)
    try:
        await scenarios.random_mixed(env, rounds=12, sets=6, regions_per_set=11, drain_every=4)
    finally:
        ids = set()
        for e in log:
            if e[1] == "lookup": ids.add(e[3])
        trackers = set(e[4] for e in log if e[1] == "hop")
        for e in log:
            if e[1] in ("hop", "snap", "lookup") or (e[1] == "answer" and e[2] in ids) or (e[1] == "result" and e[2] in trackers):
                print(e)
        print("history", env.model.history.get(0x15cf6), env.model.trusted_cycle)
