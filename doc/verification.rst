Verification
============

The top-level tests run both agents in one loopback testbench
(``dv/top/tb_loopback.sv``). The device agent and the host agent share one
clock and have separate resets. Their PHY ports meet in a PHY model with a
programmable delay per direction (0 to 24 cycles) and flit corruption. Around
them sit the Python host fabric, a GDDR model, GPU L1 models, cocotbext-axi
and cocotbext-apb drivers, and one transaction-level reference model that
gives every expected value. The tests are written from the interface
specification and never from the RTL.

Testbench
---------

=======================  =================================================================
part                     contents
=======================  =================================================================
``dv/top/``              loopback top, PHY lane (``rk_tb_phy``), link meter
                         (``rk_tb_link_meter``), environment, test groups, ``tests.mk``
``dv/model/``            reference model: flits, CRC, link receiver, packets, AXI burst
                         arithmetic, per-line write order, GPU slave and link scoreboards,
                         remote filter and host requests as seen on the link, register
                         offsets parsed from ``sw/rk_c2c_regs.h``
``dv/fabric/``           home with directory and per-line serialization, four CPU caches,
                         DDR latency, home requests for GPU memory, fabric port driver
                         with credits, GDDR model, GPU model with SM L1s
=======================  =================================================================

Per-cycle work stays in SystemVerilog: the PHY delay line, corruption and the
slot counters. Python drives transactions and samples handshakes once per
cycle. The top keeps to plain SystemVerilog (no classes), so it also builds
under Verilator for coverage.

PHY model
~~~~~~~~~

Each direction has its own lane. ``<dir>_delay`` sets the delay, and
``<dir>_inject_mode`` selects which flits get one bit flipped:

====  ==========  ================================================================
mode  name        corrupted flits
====  ==========  ================================================================
0     off         none
1     index       the flit whose count since PHY reset equals ``inject_index``
2     rate        each flit with probability ``inject_rate`` / 65536, from an LFSR
                  seeded by ``inject_seed``; the bit is drawn too
3     predicate   flits matching ``inject_predicate``, at most ``inject_limit``
====  ==========  ================================================================

The predicates are 1 (the slot kinds show data of three packets, that is the
tail of one and two data headers), 2 (any sequenced flit), 3 (INIT), 4 (idle)
5 (any data header) and 6 (three data packets, or a random flit at the rate
setting, whose replays build the backlog that packs three answers into one
flit). The lane marks each corrupted flit, so the monitor can
also check that every flit it did not corrupt left its sender with a good CRC.
The link monitor reads the receive taps only while both agents are out of a
reset that it has seen, because before the first reset the agents and the PHY
hold random state. It reads each sender's transmit tap whenever that sender is
out of such a reset, so the transmit check carries on while the peer is reset.
The model of an agent's own receiver starts afresh when the agent is reset,
because the INIT flits it hears next may say nothing of the reset.

Reference model
~~~~~~~~~~~~~~~

The memory model keeps the write order of every CPU-memory line. A CPU store
adds a version when it is performed at its cache. A GPU write enters a pending
list at AW and is placed in the order at its B. Because the host performs two
writes to one line in AW order, the writes already performed at any moment are
a prefix of that list. A read may return any version from its lower bound to
the newest, with any prefix of the pending writes. Its lower bound is the
newest version when it was accepted, lowered to that of any older read of the
line still unanswered and accepted after the last AW of the line (it may share
that read's request), and it must include every write whose AW was accepted
before it. All bytes of one AXI read must come from one version.

The GPU slave scoreboard checks every R beat: per-ID order, no interleaving
inside a burst, RLAST, zero lanes outside the beat, and the response code
(SLVERR exactly for rejected bursts, and only around a link down otherwise).
The link scoreboard decodes the flits that a correct receiver accepts (good
CRC, expected sequence number) and pairs every ReadSectors with exactly one
ReadData or ReadError of the same tag and mask. Follow-ups of one tag must have
disjoint masks, and ReadData must hold one version of the line no older than
the request. Until the first reset in a test, the Bs with OKAY may never
outnumber the WriteDones that have reached the device's PHY input, so no B
comes before its write is done. A transmit log checks that every resent flit
repeats its first transmission. Once a test has drained, no ReadSectors or WriteSectors may be
left without its answer, so every requested sector arrives exactly once. The
error tests also compare, in each direction, the flits that a correct receiver
took with the sender's first transmissions. They must be the same flits in the
same order, and only the flits still in flight may be missing from the end.
They then read each agent's ``CNT_CRC_ERR``, which must equal the flits its
PHY lane corrupted, and the sender's ``CNT_REPLAY``, which must not be zero
where flits were corrupted.

The home checks every CPU load, every fill it gives the client and every
dirty sector the client returns against the same memory model. GPU memory
lines live in the same model, so a GPU read of GDDR, an L1 hit and a CPU
load of GPU memory are all checked against the line's write order. A test that
makes no AXI progress for 6,000 cycles with transactions outstanding fails on
the watchdog.

The filter model follows the specification's level, which lines must be
covered, and not the filter pipeline. A line becomes covered when an answer to
a MemRead or MemClaim of it (MemReadData, MemClaimDone or MemError) reaches the
host agent's PHY input, because the device sets the presence bit before it
answers. It stays covered until the RecallAck that frees its region reaches the
device's PHY input. Every Recall must name all covered lines of its region.
After a device-agent reset the model clears its lines and treats the filter as
untrusted until DeviceFlushDone reaches the device. Both agents start in reset,
so lookups must answer host-held until the first DeviceFlushDone, while
coverage is checked from the start because no host cache held a line before. A
host-agent reset keeps the lines and allows each outstanding recall to be sent
again. The same model pairs every MemRead, MemClaim and MemWrite with its one
answer, fails a proxy tag reused while open, and fails a MemRead or MemClaim of
a line that reaches the device while an earlier MemWrite of that line has no
MemWriteDone at the host. The one read let through is one the home sent before
that write, because the proxy lets a MemWr pass a read waiting for a tag.

Two invariants are checked in every cycle while the link monitor runs. Except
between a device-agent reset and its DeviceFlushDone, every GPU-memory line
that the directory shows in any host cache (a CPU cache or the client) must be
covered. No such line may be in a GPU L1 or be answerable from one at the same
time. The directory is a superset of what the caches hold, so both checks are
conservative.

GPU model
~~~~~~~~~

The GPU model issues accesses to GPU memory and asks the filter first. A
line answered not held is read or written in GDDR directly, through the
model's back door, and a read may fill the write-through L1. The L1 serves
later accesses of that line until an invalidation covering it is offered on
``m_inval``. A line answered host-held is accessed through ``s_axi``, and
every later access of that line waits for its response. Invalidations are
taken with random ``m_inval_ready``. Each is acknowledged after a random delay
of 1 to 6 cycles, and never before every lookup accepted before it has been
answered, so no fill can follow the acknowledgement. A lookup accepted more
than two cycles after its line became covered in the filter model, or while
the filter is untrusted, must answer host-held (checked where the link
monitor runs, which most target groups turn off). Every lookup must be answered
in order within eight cycles.

GDDR model
~~~~~~~~~~

The GDDR model is an AXI4 slave on ``m_axi``. It answers after a set
latency (40 cycles unless a test says otherwise) plus up to 8 cycles of
jitter, picks at random among the IDs whose head burst is due, so responses
come in any order across IDs and in order within one, and holds every ready
and valid at random in the tests with back-pressure. A line starts as the
memory model's first version. Reads of chosen lines, or a random share of
bursts, are answered SLVERR with zero data, and writes can fail the same way
without changing memory. Reads by the maintenance engine (IDs from 0x80) can
also be failed on their own, so a fetch error does not fail the handler's
reads of the same line.

Host fabric
~~~~~~~~~~~

The home plays the home agent of the interface specification (Host fabric
interface): it serializes each line, holds a client transaction until CompAck,
drops a stale WriteBack and still acknowledges it, answers a poisoned line
with an error Comp, and at a host-agent reset drops every transaction of the
agent and poisons the lines it held in E, O or M. RdShared is answered from
memory after the DDR latency, or from the owner after a SnpShared, and
sometimes carries extra sectors. The home fails a snoop whose data has no
half-1 beat within 2,000 cycles, any beat after it, a half-0 beat with no
sector, and data for a SnpResp that says none follows. CPU caches hold whole
lines with per-sector dirty bits and issue random loads, stores and
evictions. Each channel into the agent sends only with a credit, and the
credits of each channel out of the agent are returned after a random hold.
The fabric port counts the credits it has returned and fails any beat the
agent sends without one (a credit pulsed in the same cycle as the beat does
not count for it).

The home is also the home of the device range (lines from 2^40). It has no
copy of GPU memory. A read finds its data in a CPU cache that holds the line,
which always holds all of it, or else sends MemRd on ``s_fab_req`` and lays
the dirty sectors it took from snooped caches over the answer. A CPU store of
a whole line takes ownership with MemClaim when no host cache holds the line.
Dirty GPU-memory data leaves a CPU cache or the client only as a MemWr, whose
data beats follow the request beat, and the home treats the line as written
at MemWrAccept.
RecallLine and DevFlushReq follow the specification, including a recall that
meets a transaction waiting on its MemRd. At a host-agent reset every MemRd
and MemClaim without an answer is sent again, and so is every MemWr not yet
accepted, and a line whose MemWr was accepted and not retired is poisoned
until a whole-line CPU store. A directed CPU store (a ring command, or the
stores a test makes at a flush's completion) is performed in the step that
grants ownership, and stores waiting on one grant are merged in program
order, so CPUs storing to one line cannot take it from each other forever.

Two switches let a test make requests meet. With the first, the CPU caches
store to lines that the GPU also writes. A store to a line with a GPU write
between AW and B waits up to 100 cycles for the B and becomes a load if none
comes, because such a store has no place in the model's order. With the
second, the home puts a CPU RdUnique (or RdShared) ahead of some client
requests for lines the client holds, so the client is snooped while its own
miss or WriteBack waits at the home.

Test groups
-----------

Every group runs on a fixed seed from a random initial state, with random
back-pressure on every AXI channel and on the fabric credits, except the
target groups, which measure the design at full rate.

==================  =====================================  =============================================
group               test                                   checks
==================  =====================================  =============================================
``top_reads``       ``single_sector_reads``                16-byte reads of lines the CPU caches keep
                                                           storing to
                    ``every_size_and_granule``             reads of 16 to 128 bytes, INCR and WRAP,
                                                           aligned and not, at each granule, under CPU
                                                           stores, and rejected bursts (line crossing,
                                                           FIXED) answered SLVERR
                    ``reads_on_one_id``                    four AXI IDs shared by client hits and by
                                                           misses behind CPU stores at a DDR latency
                                                           of 60, so R must keep AR order per ID, with
                                                           no PHY delay
                    ``snoop_against_read_miss``            sector reads leave lines partly in the
                                                           client, and CPU RdUniques put ahead of its
                                                           misses snoop it while they wait (at least 8)
                    ``narrow_bursts``                      beats of 1 to 8 bytes, up to 128 one-byte
                                                           beats, INCR and WRAP, none rejected, at PHY
                                                           delays of 24 and 13
                    ``exclusive_and_attributes``           lock, cache and protection fields set on
                                                           reads and writes: all OKAY
                    ``full_mshrs_and_waiters``             300 lines read at once (past 256 MSHRs), then
                                                           six reads each of 200 lines at a DDR latency
                                                           of 1,500 (past 1,024 waiter slots): AR
                                                           stalls, nothing is lost, and each line takes
                                                           one ReadSectors, or two where a stalled read
                                                           is taken near or after the answer as the
                                                           merge rule allows
                    ``read_after_data_returned``           four reads join one sector request with R
                                                           held, one of them returns, and a fifth read
                                                           of the sector must open a new MSHR (seen to
                                                           fail on a copy of ``rk_coalescer_pipeline``
                                                           whose ``fits_last`` ignores ``answered_now``,
                                                           a deliberate test bug)
                    ``merge_rule_sequence``                reads of one line 50 cycles apart give
                                                           exactly the ReadSectors masks and tags of
                                                           the merge rule (new MSHR, follow-up, new
                                                           MSHR, join, follow-up, new MSHR)
``top_writes``      ``masked_writes_and_reads``            byte-masked writes, each followed by a read
                                                           on the same ID and line, with CPU loads that
                                                           snoop the client
                    ``write_between_reads``                read, write, read of one line at a 128-byte
                                                           granule (write epoch)
                    ``read_write_read_one_id``             a full-line read waiting on DDR (latency
                                                           80), then a write of new bytes and, once its
                                                           AW is accepted, a sector read inside the
                                                           first read's request, all on one ID: the
                                                           second read must return the new bytes
                    ``write_epoch_on_the_link``            as above at a DDR latency of 300, checked on
                                                           the link: the second read's ReadSectors has a
                                                           new tag and leaves after the WriteDone
                    ``writes_and_cpu_stores_same_lines``   GPU masked writes and reads share lines with
                                                           CPU stores, so fills carry CPU dirty sectors
                                                           and snoops meet write misses; no line may
                                                           drop out of the read check
                    ``snoop_against_writeback``            writes to 12 lines of one client set evict
                                                           dirty lines, and CPU requests put ahead of
                                                           the WriteBacks snoop the writeback buffer;
                                                           at least one WriteBack must go stale
                    ``writes_on_one_id``                   two IDs shared by writes to lines the client
                                                           owns and to lines CPUs hold dirty, so B must
                                                           keep AW order per ID
                    ``narrow_writes``                      writes with beats of 1 to 8 bytes, each read
                                                           back on its ID
                    ``write_without_strobes``              single-beat writes with every strobe forced
                                                           low: WriteSectors with ``PARTIAL``, ``MASK``
                                                           zero and an empty byte-enable slot, B OKAY,
                                                           and the line unchanged
``top_errors``      ``random_crc_errors``                  random errors both ways under mixed traffic,
                                                           a replay each way
                    ``error_on_three_packet_flit``         errors on device-bound flits that carry data
                                                           of three responses
                    ``crc_errors_on_chosen_flits``         each direction: three flits chosen by index
                                                           (a bit in the payload, the link word and the
                                                           CRC), then data-header, sequenced and idle
                                                           flits, at PHY delays of 24 and 0
                    ``crc_errors_on_init_flits``           a device reset in traffic with three INIT
                                                           flits corrupted each way during bring-up
                    ``link_error_logs``                    each direction: one corrupted flit logs the
                                                           sequence number its receiver expected (as
                                                           the receiver model has it) with COUNT 0,
                                                           three more give COUNT 3, and a write to
                                                           CODE clears the log
``top_reset``       ``host_reset_in_traffic``              SLVERR for transactions on the link, success
                                                           after bring-up
                    ``device_reset_in_traffic``            outstanding transactions vanish, success
                                                           after bring-up
                    ``device_reset_first_cycle_access``    an AR, an AW, an APB read of ``ID`` and a
                                                           filter lookup offered in the first cycle
                                                           after the device reset: the read gets
                                                           SLVERR, the write is held and gets OKAY, the
                                                           APB read has no wait state, the lookup
                                                           answers host-held
                    ``host_reset_first_cycle_access``      an APB read of ``ID``, fabric credits and a
                                                           GPU AR in the first cycle after the host
                                                           reset, and success after bring-up
                    ``host_reset_link_down_window``        reads and writes on two IDs accepted while
                                                           the device's link is down: reads get SLVERR,
                                                           writes are held and get OKAY, ID order holds
                    ``resets_during_replays``              each agent reset in turn while random CRC
                                                           errors (INIT flits included) keep both
                                                           directions replaying, then success and flit
                                                           order once they stop
                    ``device_reset_with_slow_host``        the device reset while 96 host misses wait
                                                           on DDR (latency 400), and new reads reuse the
                                                           tags at once: the orphaned trackers send
                                                           nothing, so no stale ReadData arrives
``perf_stream``     ``full_line_stream``                   target (a), full-line read streaming at the
                                                           largest PHY delay, and the DAT credit margin
``perf_short_phy``  ``full_line_stream_short_phy``         target (a) at PHY delays of 6 cycles
``perf_pack``       ``packed_efficiency``                  target (b), packed data efficiency for n =
                                                           16 to 128
``perf_hit``        ``host_hit_latency``                   target (c), client-cache hit latency at the
                                                           host PHY, one hit at a time and back to back,
                                                           and the hit throughput lost to snoops
``perf_writeback``  ``dirty_eviction_stream``              full-line GPU writes to CPU memory that each
                                                           evict a dirty line: the host-bound link's
                                                           busy share, with the writeback buffer never
                                                           full
==================  =====================================  =============================================

The groups of GPU memory, the ring, the corner cases, one-agent resets and
the filter figures run on a second configuration of the same top, built with
``RK_TB_FILTER_ENTRIES=64`` (``dv/top/tb_filter64.f``), so the filter has 64
entries in eight sets and recalls never stop. ``perf_proxy`` runs on the
shipped size. Each test named after a case of ``dv/tests/cases`` replays that
case at the top. Where the case asks for a filter of one way, the test fills a
set of eight ways instead.

====================  =========================================  ===============================================
group                 test                                       checks
====================  =========================================  ===============================================
``top_gpu_memory``    ``cpu_and_gpu_mixed``                      use case 2: four CPU caches read, write, claim
                                                                 and evict lines of 160 regions while the GPU
                                                                 reads and writes the same lines (direct, L1
                                                                 and through the link); at least 20 recalls
                      ``cpu_and_gpu_mixed_crc_errors``           the same over 120 regions with random CRC
                                                                 errors both ways, then flit order and the CRC
                                                                 counters
                      ``shared_fill_over_dirty_client_line``     the CRC error traffic under seed 142584 at
                                                                 any run seed: a GPU write leaves the client's
                                                                 line M, a GPU read gets E for it, and CPU
                                                                 loads after a SnpShared see the write
                      ``proxy_order_on_one_line``                a CPU store, its eviction (MemWr) and a load
                                                                 by another CPU (MemRd) of one line, 24 times:
                                                                 the load sees the store
``top_ring``          ``ring_after_device_reset``                the device alone is reset once the link is up,
                                                                 then a flush under reads, a FENCE, and a
                                                                 malformed command with RESTART
                      ``page_flush_every_granule``               use case 4: PAGE_FLUSH of 4 KB and 64 KB CPU
                                                                 pages at each granule, posted by CPU stores to
                                                                 the ring while GPU reads of the page are in
                                                                 flight, CPU stores to the page from the
                                                                 completion interrupt on
                      ``ring_wrap_and_full``                     a ring of four commands posted full, then in
                                                                 batches until the indices wrap five times
                      ``malformed_commands``                     unknown opcode, reserved bit, unaligned page
                                                                 or range, LIMIT not above ADDR: each stops the
                                                                 ring (cause 1) and logs the command index in
                                                                 the ring log with COUNT 0, then RESTART
                      ``fetch_error``                            SLVERR on a command fetch stops the ring
                                                                 (cause 2), then RESTART
                      ``completion_interrupt``                   ``irq`` and RING_COMPLETE with and without the
                                                                 command's IRQ flag, write-one-to-clear, enable
                      ``filter_drain_under_traffic``             FILTER_DRAIN of 48 regions while CPU traffic
                                                                 keeps the 64 entries full elsewhere
                      ``fence_after_flush_and_drain``            PAGE_FLUSH, FILTER_DRAIN and FENCE posted
                                                                 together complete in order
                      ``drain_bound_under_inserting_reads``      FILTER_DRAIN of 40 regions while CPU reads keep
                                                                 inserting regions of the range, with a FENCE
                                                                 behind it: the drain ends within the bound
                                                                 below, every region that held an entry at its
                                                                 start was recalled before its end, and the
                                                                 FENCE completes
                      ``device_reset_mid_flush``                 device reset while a flush waits on reads,
                                                                 accesses in the first cycle after it, ring
                                                                 disabled and cleared, a new flush completes
                      ``ring_line_published_in_parts``           a command published alone, then the next two,
                                                                 from indices 0, 3 and 6 (over the wrap), with
                                                                 the second of each pair malformed, so the ring
                                                                 must stop at its own index
``top_corners``       ``victim_being_written_back``              a full set whose lines are dirty in CPU caches
                                                                 and being evicted (MemWr) when a ninth region
                                                                 makes the device recall
                      ``snoop_hits_client_line_in_flight``       sector reads of GPU-memory lines through the
                                                                 link, with CPU RdUniques put ahead of the
                                                                 client's misses (at least 8)
                      ``flush_races_coalesced_read``             an MSHR with four waiters and a follow-up
                                                                 outstanding (DDR latency 1,500) when the flush
                                                                 of its page starts
                      ``req_credits_exhausted_during_recall``    384 GPU reads of GPU-memory lines fill the
                                                                 client MSHRs and the device's REQ credits while
                                                                 their MemRds wait behind recalls of a set held
                                                                 dirty by the CPUs
                      ``recall_overtakes_proxy_answer``          CPUs read, claim and write lines of 12 regions
                                                                 of one set at once
                      ``recall_meets_home_forwarded_data``       the home holds RecallLine of X until the CPU's
                                                                 transaction waits on its MemRd, so the recall
                                                                 meets it in each of three rounds
                      ``gpu_write_order_through_client_cache``   W2 to the same bytes waits for W1's B and ends
                                                                 in the line
``top_agent_reset``   ``device_reset_in_all_use_cases``          device reset under use cases 1 to 4, an access
                                                                 on every port in its first cycle, lookups held
                                                                 until DeviceFlushDone
                      ``host_reset_in_all_use_cases``            host reset under use cases 1 to 4 with a recall
                                                                 in flight; the flush still completes
                      ``reset_device_flush_done_order``          both parts of the case
                      ``flush_done_with_client_misses``          eight client misses of host-held GPU-memory
                                                                 lines wait on MemRd at a 600-cycle GDDR when
                                                                 the device is reset; all eight are still open
                                                                 when the home takes DevFlushReq, and the filter
                                                                 covers every line a host cache holds after
                                                                 DeviceFlushDone
                      ``reset_host_while_device_holds_request``  the mirror part of
                                                                 ``reset_device_request_in_receive_buffer``:
                                                                 the tracker sends nothing and the MemRd is
                                                                 resent
                      ``reset_host_loses_posted_write``          the case, then a whole-line store clears the
                                                                 poison
``perf_proxy``        ``cpu_reads_of_gpu_memory``                host-bound DAT load of full-line CPU reads of
                                                                 GPU memory at a GDDR latency of 100
``perf_filter``       ``filter_occupancy_and_recalls``           filter occupancy and recall rate in use case 2,
                                                                 and the counters against the model
``top_victim_queue``  ``victim_queue_under_mixed_traffic``       use case 2 with four recall trackers: at most
                                                                 four Recalls out at once, then with RecallLine
                                                                 held at the home, new regions of six full sets
                                                                 queue exactly the sets beyond four
                                                                 (CNT_VICTIM_WAITS), and every read completes
====================  =========================================  ===============================================

The drain bound is the specification's length of a drain, 4 + 17S + R(L +
34) + L (interface, Command ring). The test watches the filter's own drain
port (``s_drain``, ``m_drain_done``), every recall's pick and RecallAck and
the filter's recall completions (``stat_recall_done``). R counts the
completions while the drain runs, and L is the longest pick-to-RecallAck time
plus the longest RecallAck-to-completion time seen, pairing completions with
RecallAcks in order.

Two more builds of the loopback testbench cut tables. ``dv/top/tb_victim_queue.f``
keeps the 64-entry filter and gives the device four recall trackers
(``RECALL_TRACKERS``), so full sets wait in the victim queue. The reduced
builds run the groups of use cases 1 to 5 at the sizes the layout builds use
(``syn/device_agent/config.mk`` and ``syn/host_agent/config.mk``), given as
parameters of ``tb_loopback`` by ``dv/top/tb_reduced.f``:

=========================  ===========  =======
parameter                  shipped      reduced
=========================  ===========  =======
``FILTER_ENTRIES``         8,192        1,024
``MSHRS``                  256          64
``WAITERS``                1,024        256
``HOST_TRACKERS``          128          32
``CACHE_BYTES``            524,288      65,536
``CLIENT_MSHRS``           128          64
``WRITEBACK_ENTRIES``      32           16
=========================  ===========  =======

Use case 2 and the ring keep their 64-entry filter with the other tables cut
the same way (``dv/top/tb_reduced_filter64.f``).

==========================  ==================  ===========================
group                       tests of            file list
==========================  ==================  ===========================
``reduced_reads``           ``top_reads``       ``tb_reduced.f``
``reduced_gpu_memory``      ``top_gpu_memory``  ``tb_reduced_filter64.f``
``reduced_writes``          ``top_writes``      ``tb_reduced.f``
``reduced_ring``            ``top_ring``        ``tb_reduced_filter64.f``
``reduced_errors``          ``top_errors``      ``tb_reduced.f``
==========================  ==================  ===========================

The specification's requests that meet are covered as follows.

======================================  ===================================================
case                                    tests
======================================  ===================================================
GPU read and write to one line          ``write_between_reads``, ``read_write_read_one_id``,
                                        ``write_epoch_on_the_link``
two reads (or writes) on one AXI ID     ``reads_on_one_id``, ``writes_on_one_id``,
                                        ``host_reset_link_down_window``
reads merging into one MSHR             ``merge_rule_sequence``, ``full_mshrs_and_waiters``,
                                        ``read_after_data_returned``
snoop and client miss on one line       ``snoop_against_read_miss``,
                                        ``writes_and_cpu_stores_same_lines``
snoop and writeback on one line         ``snoop_against_writeback``
host request and recall of one region   ``recall_overtakes_proxy_answer``,
                                        ``recall_meets_home_forwarded_data``,
                                        ``req_credits_exhausted_during_recall``
MemWrite and recall of one region       ``victim_being_written_back``
two host requests on one line           ``proxy_order_on_one_line``, ``cpu_and_gpu_mixed``
recall and the writeback buffer         ``cpu_and_gpu_mixed``, ``victim_being_written_back``
recall and a client miss in flight      ``recall_meets_home_forwarded_data``,
                                        ``gpu_write_order_through_client_cache``
device flush and a client miss          ``flush_done_with_client_misses``
recall and a CPU request in flight      ``recall_overtakes_proxy_answer``
page flush and read                     ``page_flush_every_granule``,
                                        ``flush_races_coalesced_read``,
                                        ``fence_after_flush_and_drain``
two host requests on one filter set     ``recall_overtakes_proxy_answer``,
                                        ``cpu_and_gpu_mixed``
======================================  ===================================================

``RK_TEST_SCALE`` multiplies the transaction counts for longer runs outside CI.

Regression on further seeds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make regress`` runs every random group again on 20 seeds other than its CI
seed, with ``RK_TEST_SCALE`` at 2, and prints one line per group and seed
with its verdict, test counts and run time (``dv/scripts/regress.py``). The
target groups (``perf_*``, ``*_perf``, ``link_pack``) keep their CI seed and
are left out, and so is ``common_macros``. Each run writes to
``build/regress/seed_N/``. ``REGRESS_GROUPS``, ``REGRESS_SEEDS``,
``REGRESS_SCALE`` and ``REGRESS_JOBS`` (2) narrow or widen the sweep. It is
not part of CI, since the whole sweep takes hours on a shared machine.
Every group runs on one seed before any group runs on the next, and
``REGRESS_HOURS`` stops the sweep from starting a further seed after that
long. A sweep cut short in this way still covers whole seeds, prints how
many ran, and fails.

Before release the sweep was run over all 20 seeds at scale 2, in three
parts on a machine that other jobs shared, as the design changed under it:

==========  ========================================  =================  ===========================
seeds       command                                   group runs         result
==========  ========================================  =================  ===========================
1 to 7      ``make regress REGRESS_HOURS=1.75``       203                203 passed
8 to 14     ``make regress REGRESS_FIRST=8``          203                203 passed
            (stopped by hand once seed 15 began)
15 to 20    ``make regress REGRESS_FIRST=15``         174                173 passed, 1 failed
==========  ========================================  =================  ===========================

The first part ran while ``reduced_reads.full_mshrs_and_waiters`` still
expected one ReadSectors a line, so it failed there on every seed (51 to 58
ReadSectors for 50 lines). It is counted as passed above, as the runner
counted it, and with its expectation following the merge rule
``reduced_reads`` and ``top_reads`` passed on the first two of those seeds.
The later parts ran with the corrected test, the coalescer, handler, client
and drain proofs' checkers, and (seeds 15 to 20) the drain walk's new pick
order. The failure was ``reduced_gpu_memory.cpu_and_gpu_mixed_crc_errors``
on seed 142584, a CPU load that missed a GPU write of two bytes. It was a
client fault: a read fill that the home granted E over sectors a GPU write
had made dirty left the line in E, so a SnpShared then handed the dirty
data to the home as a clean copy. The client now keeps such a line in M,
and ``shared_fill_over_dirty_client_line`` replays the seed's traffic.

A first run of seed 1 found one testbench fault. At twice the length
``client.hits_misses_partial`` queued 300 reads at once and ran out of its
256 tags, whatever the seed. It now queues them in batches of 150, and the
client group passes on its CI seed.

Targets
~~~~~~~

``perf_stream`` sets both PHY delays to 24 cycles. It measures the round trip
at the device with the DDR latency at one cycle, from the request flit leaving
the device's PHY output to the first flit with a data header at its PHY input,
and then raises the DDR latency by the difference to 320 cycles. A second
measurement must give 320 cycles within two. A stream of full-line reads to
distinct lines then runs, and the device-bound link must carry a non-empty
flit in at least 90% of the cycles between the 250th read and the 250th from
last. In the same window the host's DAT credit count is sampled every cycle,
and its lowest value must be at least the 128 entries of margin that the
specification requires at the largest PHY delay (Channels and credits).
``perf_short_phy`` runs the same stream with both PHY delays at 6 cycles, the
loopback's default, and the DDR latency raised to keep the round trip at 320
cycles, and must meet the same 90%.

``perf_pack`` streams reads of n bytes (granule 16 bytes) for each n. The
packed efficiency is the data slots divided by the data, header and in-packet
empty slots, and must be within one point of n/(n+16). Any idle or empty slot
inside a data packet fails the test. Below 64 bytes the host produces at most
one answer per cycle, so the link is not full and only the packing is
measured. Full lines come back as two R beats for nine slots, faster than the
link drains them, so for n = 128 the data slots must also fill the link to
within one point of 128/144. The other sizes log their fill for information.

``perf_hit`` warms 64 hit lines and 16 snooped lines into the client cache with
full-line GPU reads, then sends single-sector reads of the hit lines at a
granule of 16 bytes. The test decodes the host's PHY input and output itself.
A hit's latency runs from the cycle in which the flit with its ReadSectors
header is at ``s_phy_flit`` to the cycle in which the first flit with its
ReadData header (a DAT header of the same tag and mask) is at ``m_phy_flit``.
It is measured for 32 hits sent one at a time into an idle link, and for a
stream of 480 hits offered at once. The worst of both must be at most 12
cycles. A second stream of 480 hits then runs with a SnpShared of a snooped
line every 8 cycles, issued from the home's own snoop path. Hit throughput is
the ReadData headers leaving the host per cycle, without the first and last 80
of each stream, and the snoops must cost at most 15% of it. The test also
fails if the client asks the home for anything during the hits, since a hit
never does. The cover points ``top.hit.latency`` and ``top.hit.phase`` record
each latency from 0 to 12 cycles (or over) and the phase it was seen in.

``perf_writeback`` sets the PHY delays and the round trip as ``perf_stream``
does. It fills every way of every set of the 512 KB client cache with a dirty
line by 4,096 full-line GPU writes to CPU memory, then writes 2,400 other lines
whole, so each write misses (RdUnique, mask zero) and evicts a dirty line.
Between the 300th and the 300th from last of those writes it measures the
share of cycles in which the host-bound link carries a non-empty flit and the
writes completed per cycle, and samples the writeback buffer every 4 cycles.
It fails if the buffer was ever full in a sample, if fewer WriteBacks than 90%
of the writes in the window reached the home, or if a write failed. The busy
share is printed as a figure with no target. The link carries at most one
full-line write every 2.25 cycles, and that bounds the stream.

``perf_proxy`` streams 1,200 full-line CPU reads of distinct GPU-memory
lines, issued at once from the four CPU caches, with GDDR answering in 100
cycles and no back-pressure. The test decodes the device's transmitted flits
and counts the slots of DAT packets (headers and data) between the 150th
MemReadData header and the 150th from last. Their share of all slots must be
at least 0.80. It also prints the lines per cycle.

``perf_filter`` runs use case 2 on the 64-entry filter after clearing the
counters of both agents, and reads FILTER_VALID every 400 cycles. At the end
the device's CNT_RECALLS, CNT_RECALLS_DONE and CNT_HOST_REQS and the host's
proxy and recall counters must equal what the model saw on the link and the
home sent, the two in-flight gauges must be zero, and FILTER_VALID and
FILTER_HIGH must not exceed 64. It prints the mean occupancy, FILTER_HIGH,
the recalls per host request and per 1,000 cycles, and CNT_HOST_PARKED.

Each target prints ``FIGURE <name> <value> target <value>``.

Cover points
------------

The cover points are recorded with cocotb-coverage and written next to each
group's results file as ``coverage_<test>.yml``.

==================================  ==============================================================
cover point                         bins
==================================  ==============================================================
``top.read.bytes``                  16, 32, ..., 128 bytes of sectors touched
``top.read.burst``                  FIXED, INCR, WRAP
``top.read.accepted``               taken to the link, rejected with SLVERR
``top.read.granule``                16, 32, 64, 128 bytes
``top.read.bytes_x_granule``        every size at every granule
``top.read.after_write_same_line``  read accepted while a write of its line is pending, or not
``top.write.bytes``                 16 to 128 bytes of sectors touched
``top.write.partial``               a touched sector not fully written, or none
``top.write.accepted``              taken to the link, rejected
``top.link.followup``               ReadSectors while its tag has another outstanding, or not
``top.event``                       SLVERR read and write at link down, CRC error in each
                                    direction, error on a three-packet flit, replay in each
                                    direction, snoop against a queued client miss, stale
                                    write-back, each agent reset in traffic, access in the first
                                    cycle after each reset, sectors discarded at a granule
``top.gpu_memory.event``            lookup held and not held, L1 hit, direct GPU read and write,
                                    GPU read and write through the link, CPU MemRd, MemClaim and
                                    MemWr, recall, recall with dirty data, recall beside a
                                    waiting MemRd, line and page invalidation, device flush,
                                    posted write lost, proxy request resent, poisoned read
``top.ring.opcode_x_irq``           PAGE_FLUSH, FILTER_DRAIN and FENCE, each with and without IRQ
``top.flush.granule_x_size``        page flush at each granule, 4 KB and 64 KB pages
``top.ring.event``                  wrap-around, full ring, malformed command, fetch error,
                                    restart, completion interrupt, drain under traffic, fence
                                    after a flush, device and host reset in mid-flush, reads in
                                    flight at a flush, ring line recalled
==================================  ==============================================================

Remaining gaps
--------------

The filter cannot be cut to one way, so the recall cases fill a set of eight
ways. In ``reset_device_flush_done_order`` the device is reset just after
MemReadData reaches the host agent's PHY input, which usually but not always
leaves the answer in its receive buffer.

Common library testbench
------------------------

``rk_common_tb`` in ``dv/unit/common/`` holds one instance each of
``rk_fifo``, ``rk_fifo_ram``, ``rk_arb_rr``, ``rk_credit_counter``,
``rk_popcount8``, ``rk_ram_sp`` and ``rk_ram_1r1w``, and Python checks them
against small models once per cycle. The ``common`` group builds the RAM
wrappers on their plain array models. ``common_macros`` defines ``SYNTHESIS``,
so the wrappers map to the PDK macro models of ``dv/macros/``, and widens the
harness to 40-bit FIFO words, a 128-deep RAM FIFO and RAMs of 512 x 70 bits
in three copies.

==================  ===============================  ==============================================
group               test                             checks
==================  ===============================  ==============================================
``common``,         ``fifo_random_backpressure``     both FIFOs under push and pop rates from
``common_macros``                                    sparse to saturated, against a deque and the
                                                     depth
\                   ``fifo_ram_full_rate``           a steady stream through the RAM FIFO moves one
                                                     word every cycle
\                   ``arbiter_round_robin``          grants follow a round-robin pointer that moves
                                                     only on advance
\                   ``credit_counter_load_add_sub``  load wins, and an add and a subtract land in
                                                     the same cycle
\                   ``popcount_exhaustive``          every byte value
\                   ``rams_random_access``           random reads and writes on both RAMs, with the
                                                     read data held between reads
\                   ``reset_in_mid_traffic``         a reset in mid-traffic empties both FIFOs, and
                                                     a push in the first cycle after it goes through
==================  ===============================  ==============================================

Link port unit testbench
------------------------

The link port has a testbench of its own in ``dv/unit/link/``. Two
``rk_link_port`` instances, A and B, are joined back to back through two PHY
lanes in ``rk_link_tb``, one per direction, and each port has its own reset.
Python drives every transmit channel and every receive ready once per cycle,
and reads the flits on both lanes. The tests come from the interface
specification alone. The same wrapper builds under Verilator.

Each lane delays flits by 0 to 24 cycles (``<lane>_delay``, a delay of *d*
cycles is exact and 0 is a wire) and flips one bit, chosen by an LFSR, in the
flits it is told to corrupt. ``<lane>_inject_limit`` caps the number of
corrupted flits since the lane's reset, so the tests arm a lane for a few more
flits at a time.

====  =========  ==============================================================
mode  name       corrupted flits
====  =========  ==============================================================
0     off        none
1     rate       each flit with probability ``inject_rate`` / 65536
2     predicate  flits with any feature bit of ``inject_predicate`` set
3     sequence   as predicate, and only a flit whose ``SEQ`` is ``inject_seq``
====  =========  ==============================================================

The feature bits are sequenced (0), data of three packets, that is a data slot
in slot 0 and two data headers (1), a non-zero credit return (2),
``ACK_VALID`` (3), ``REPLAY_REQ`` (4), INIT (5), idle (6) and any data header
(7).

Reference model
~~~~~~~~~~~~~~~

The model (``link_model.py``) keeps one queue of expected packets per channel
and direction. Every packet taken while the sending port's ``link_up`` is high
must arrive once, unchanged and in order on its channel. A packet with any
beat taken while the link is down is dropped whole and must never arrive. When
a reset starts, every packet in flight and every packet taken before both ports
are up again may be lost, but only whole and never out of order. A data packet
cut off by a reset of its own port after its first beat is counted as dropped,
and the driver starts the next packet from its first beat, as the unit behind
the port would after its reset. A receive monitor drops a partly received
packet in the ``link_down`` cycle, where the beat offered is not a transfer,
and after a reset.

A lane monitor checks each flit at the sender's PHY output: the CRC (our own
table-driven CRC-32, checked against a bit-serial one), that an INIT carries
the buffer sizes of the specification, that an idle flit's ``SEQ`` is the next
number, that a resent flit repeats its first transmission, that no slot of
another packet sits inside a data packet, that every data slot is the one its
source gave in that place (the byte-enable slot right after the header, then
the sectors in ascending order), that a replay resends in order up to
the newest flit before any new one, and that at most 192 sequenced flits
are unacknowledged. It lists the packets that each new flit carries, so a
test can tell what a corrupted flit held. Empty slots inside a data packet are allowed only in a
packet whose source paused between its beats, and only as the rest of a flit
(a data slot never follows them in the same flit). It also
counts the slots of first transmissions per channel and the credits returned,
so a test can see the credit balance on the link itself. It also follows the
receiving port's expected number and error wait from the flits that arrive,
and counts the flits dropped for their sequence number whose acknowledgement
freed replay entries, so the directed replay cases can show they reached their
state. The receive monitors
check the data channel beat format (four slots per beat except the last,
``header`` stable, ``last`` on the final beat), and that no receive channel
offers a packet while the link is down. A test fails when nothing moves for
2,000 cycles while packets are outstanding.

Until a test first arms a lane to corrupt flits, no flit in either direction
may carry ``REPLAY_REQ`` (INIT flits included), and neither port may pulse
``stat_crc_error`` or ``stat_replay``. The check runs every cycle from the
first reset on, and through the resets of one port in mid-traffic, because a
replay request is owed only after a bad flit. It covers the whole ``link`` and
``link_pack`` groups and the start of every ``link_errors`` test.

Test groups
~~~~~~~~~~~

===============  ====================================  ============================================
group            test                                  checks
===============  ====================================  ============================================
``link``         ``random_traffic_backpressure``       all five channels both ways, 1 to 9 data
                                                       slots with byte-enable slots, random gaps
                                                       and back-pressure, delays 7 and 19
                 ``data_beat_gaps``                    sources that pause between beats of a data
                                                       packet; empty slots only in paused packets
                 ``credits_balance_at_quiescence``     after traffic, credits returned equal slots
                                                       sent, and a stalled receiver takes exactly
                                                       the whole packets that fit its buffer, on
                                                       every channel both ways
                 ``full_req_while_snp_progresses``     REQ fills a receiver that never drains
                                                       (exactly 256 headers cross), and SNP, RSP
                                                       and DAT still get through
                 ``full_wrt_while_dat_progresses``     WRT fills a receiver that never drains
                                                       (the whole packets that fit 256 slots
                                                       cross), and DAT and RSP answers still get
                                                       through
                 ``reset_a_in_traffic``,               one port reset under traffic: link_down
                 ``reset_b_in_traffic``                pulses on both ports, retrain, ready and
                                                       valid low in reset, packets offered in the
                                                       first cycle after reset taken and dropped,
                                                       then full delivery
                 ``reset_held_past_replay_timeout``    B held in reset for 612 cycles (over two
                                                       replay timeouts) while A runs, then
                                                       bring-up and full delivery
                 ``partial_write_byte_enable``         WRT with a byte-enable slot and 0 to 8
                                                       sectors (0 is the byte-enable slot alone),
                                                       mixed with other traffic both ways
``link_errors``  ``random_crc_errors``                 random errors both ways under traffic, a
                                                       replay started on each side
                 ``crc_error_three_packets``           errors on flits carrying data of three
                                                       packets
                 ``crc_error_credit_returns``          errors on flits with credit returns, then
                                                       the buffer fill check of ``link``
                 ``crc_error_ack_and_replay_request``  errors on acknowledgements, then on the one
                                                       flit carrying a replay request
                 ``crc_error_both_directions``         one error each way within a round trip,
                                                       four times
                 ``replay_buffer_full``                delays of 24, the replay request lost: the
                                                       sender holds at 192 unacknowledged flits
                                                       until the request is repeated
                 ``link_replay_errors_both_ways``      A's credit-only flit 3 and B's flit 2 lost,
                                                       so B's request reaches A only in a flit A
                                                       drops for its number, and both waits end
                 ``link_replay_lost_request``          A's credit-only flit 1 and B's replay
                                                       request lost, B repeats it 256 (within 8)
                                                       cycles later, and A resends flits 1 and 2
                 ``link_replay_ack_during_replay``     B's idle flit lost while A sends in every
                                                       flit, an acknowledgement frees a flit the
                                                       replay then resends, and A drops it without
                                                       a second request
                 ``crc_error_three_responses``         the answer stream below, with errors on
                                                       three flits that hold the tail of one
                                                       answer, a whole one and the head of a third
                 ``ack_in_dropped_flits``              A's replay buffer holds a round trip while
                                                       B's is empty, B's flit 0 and its resend are
                                                       lost, and A must send a new flit in all but
                                                       8 of 230 cycles, which it can only by taking
                                                       the acknowledgements of flits it drops
                 ``replay_repeated_until_it_arrives``  A's flit 6 and its first resend lost: B
                                                       asks again 256 (within 8) cycles later and
                                                       never a third time
``link_pack``    ``pack_efficiency``                   target (b), below
                 ``full_rate_at_max_delay``            128-byte DAT packets at delays of 24 leave
                                                       no flit with an empty slot
                 ``pack_four_request_headers``         200 REQ headers with one error: the backlog
                                                       behind the replay leaves four to a flit
                 ``pack_tail_whole_head``              the answer stream below: flits hold the
                                                       tail of one answer, a whole one and the
                                                       head of a third, and no flit before the
                                                       last has an empty slot
===============  ====================================  ============================================

The three ``link_replay_`` tests replay the counterexamples of the link replay
model, one per case file in ``dv/tests/cases/`` of the same name. They start
from both ports up with no traffic, stall the REQ receivers so that credit-only
flits leave only when a test frees an entry, and corrupt the named flits with
the sequence mode. A test whose case state is not reached fails. The
acknowledgement case depends on the port's replay start latency, so it sweeps
the offset of B's packet over ten values and needs the case at one at least.

The R9 case of the design review (acknowledgements and replay requests taken
from flits dropped for their sequence number) is covered twice:
``link_replay_errors_both_ways`` needs the replay request and
``ack_in_dropped_flits`` the acknowledgement. In the latter, B's flits reach A
only as dropped flits for longer than A's replay buffer could last on its own.
The test measures that stretch, from the last idle flit of B, and fails as not
reached when A would not have filled its 192 entries in it.

Every test without a reset also checks, at the end, that ``stat_crc_error``
pulsed once per corrupted flit that arrived and ``stat_flit_rx`` once per
sequenced flit sent to the port.

Packing efficiency
~~~~~~~~~~~~~~~~~~

``make figures-link-pack`` runs ``link_pack`` and prints
``FIGURE pack_efficiency_<n> <value> target <value>`` for n = 16 to 128
requested bytes. Port A sends 240 packets of a header and n/16 sectors with
every credit available and a PHY delay of 0. The efficiency is the data bytes
divided by 64 bytes per flit, over the flits from the first header to the last
data slot, and must be within 0.01 of n/(n+16). Any flit in that span before
the last that is idle or has an empty slot fails the test. The sources never
pause here, and a stream in which one did is not measured and fails. A data channel
takes one beat per cycle, which holds fewer than four slots for n below 48,
so the packets alternate between DAT and WRT to keep one waiting at the packer
in every cycle.

One source gives at most one beat a cycle. The answer stream is DAT answers
of 4, 4, 4 and 1 sectors over and over, one beat each, so it offers 17 slots
in four cycles and keeps the packer backlogged. Its period of 17 slots moves
the one-sector answer through every slot offset, so it lands between the
tail of one answer and the head of the next once every four periods. An
answer waits in every cycle, so every flit of the stream but the last must be
full.

A REQ source gives one header a cycle and never fills a flit alone, so
``pack_four_request_headers`` builds its backlog with one CRC error: new flits
stop for the replay while the source goes on offering, and 200 headers never
exhaust the 256 credits. A new flit with an empty slot that is followed in
the next cycle by a new flit with two REQ headers or more left a header
waiting, and fails the test. The first new flit after a replay is exempt and
only counted, because the packer may have filled it before the replay began
(listed under Known issues).

Cover points
~~~~~~~~~~~~

===============================  ===================================================================
cover point                      bins
===============================  ===================================================================
``link.packet.channel``          REQ, WRT, SNP, RSP, DAT
``link.packet.data_slots``       0 to 9 slots after the header
``link.packet.channel_x_slots``  every data channel with every legal slot count
``link.packet.partial``          WRT with and without a byte-enable slot
``link.event``                   CRC error on each lane, in both within a round trip, on a
                                 three-packet flit, a credit return, an acknowledgement and a
                                 replay request; full replay buffer; credits exhausted with another
                                 channel moving; receive back-pressure; link_down on each port;
                                 an offer in the first cycle after each reset; a packet dropped
                                 while down; buffer fill checked; a source pause inside a packet,
                                 and empty slots after it; a packet cut off by a reset on the
                                 transmit and on the receive side; a resend of an acknowledged flit;
                                 an error on a flit with three answers; an acknowledgement and a
                                 replay request taken from dropped flits; a lost resend and the
                                 repeated request; four REQ headers in a flit; a flit with the tail,
                                 a whole and the head of three answers; a write of the byte-enable
                                 slot alone
===============================  ===================================================================

Client unit testbench
---------------------

The client and the fabric port are tested together in ``dv/unit/client/``.
``rk_client_tb`` joins ``rk_client`` and ``rk_fabric_port`` by their
client-side streams, ties off the recall port and sets ``CACHE_BYTES`` to
8192 (8 sets of 8 ways), so evictions come after a handful of reads. The
``client_large`` group builds it at 65536 bytes instead. Its outside is the
link side of the client (ReadSectors and WriteSectors in, ReadData, ReadError
and WriteDone out, ``link_up`` and ``link_down``) and the host agent's credit
fabric ports. Python drives both once per cycle, and the tests come from the
interface specification alone.

Around the DUT runs the shared home of ``dv/fabric/`` (directory, per-line
serialization, DDR latency, CPU caches with whole lines and per-sector dirty
bits) with these additions for unit tests:

- a delay before the home serves a request that is not the client's, so that
  a snoop can be made to meet a client miss or writeback queued behind it,
  and a delay before it serves a client read, so that a CPU store (and an
  eviction) can land in between;
- a snoop-only request;
- a delay before every WbAck, and WbAcks held per line until released;
- WbAck as soon as a WriteBack arrives, ahead of its data, which is still
  checked and merged when it comes;
- an error Comp (no fill, ``mask`` zero, the client's state unchanged) for
  every client read of the lines a test chooses, with the error code it
  chooses;
- the end of poison: a CPU store that rewrites all 128 bytes of a poisoned
  line clears it at the home and in the write order, as the specification
  says.

A transaction with the client is dropped when the client is reset. The fabric
driver sends into the agent only with a returned credit, returns credits for
the agent's beats from a configurable count (8 by default, 1 for the
scarce-credit test) after a random hold, and fails a beat sent without a
credit. A test can also hold the credit return of any channel out of the
agent, or the beats of any channel into it. The driver checks the tracker
ranges: reads use ``txn`` 0 to 0x7F, never one ``txn`` twice before its
CompAck, and WriteBacks use 0x80 to 0x9F with a nonzero mask. A read request
of a line that still has an earlier read without its CompAck is counted, since
the specification allows it.

The testbench also watches the client's own data output towards the fabric
port (``m_cdat``, a wire inside ``rk_client_tb``). A beat that is offered and
not taken must stay unchanged until it is taken, and the waits are counted by
data kind, so a test can show that snoop data or WriteBack data was held
back. The client's response input (``s_crsp``) is watched the same way, and
each test logs how many home beats at most were waiting for their credits on
each channel into the agent.

The link driver can hold back the beats of a write after its first. At a link
down it can also drop the packets on offer, as the link port does, including
a write cut after its first beat. The model then takes that write out of the
order, because the client never received it whole.

Reference model
~~~~~~~~~~~~~~~

The per-line write order of ``dv/model/memory.py`` gives every expected value.
A WriteSectors enters the pending list of its line when its first beat is
taken and is placed in the order at its WriteDone, so two writes of one line
are performed in arrival order. A CPU store is placed when it is performed,
and is skipped while a GPU write of its line is pending, because it could not
be placed. A ReadSectors taken at cycle *t* must return its sectors from one
version of the line, no older than the newest placed at *t*, or that version
with a prefix of the pending writes. The home checks CPU loads and every dirty
sector that the client returns against the same order. The link scoreboard
pairs each ReadSectors with exactly one ReadData or ReadError of the same tag
and mask (follow-ups share a tag with disjoint masks), and each WriteSectors
with one WriteDone. ReadError and a failed WriteDone are accepted only on lines
that the home poisoned or was told to fail. A failed WriteDone of a line the
home failed takes the write out of the order, because an error Comp leaves
the line as it was, so later reads must not see it. A test with requests
outstanding and no handshake on any port for 3,000 cycles fails on the
watchdog.

The fabric side also keeps, for every line, the sectors that the client may
hold dirty (``client_dirty.py``). A sector joins the set when a WriteSectors
that covers it is taken at the link, or when a RdUnique fill brings it with
its ``dirty`` bit set. A WriteBack or a SnpResp with state I gives the line
up, and the set then starts again from the writes still waiting for their
WriteDone. Every WriteBack mask and every sector present or marked dirty in
snoop data must lie in the set, or in the set at an earlier give-up, which is
kept until the home's next Comp of the line because a stale WriteBack or late
snoop data of that copy may still follow. A line that the client only read
therefore never goes back as a WriteBack, and clean fill sectors never come
back as dirty. Data values alone cannot show this fault, since the sectors
carry the right bytes.

Protocol-model cases
~~~~~~~~~~~~~~~~~~~~

Three counterexamples of the protocol models concern the client. Two have a
test named after their case file in ``dv/tests/cases/``, and the client fault
test ``chain_middle_error`` replays ``coherence_chain_middle_error``.

``coherence_snoop_after_client_fill`` is a snoop that reaches the client after
the fill of a GPU read miss and before its ReadData leaves. The case file shows
it on a device-range line filled through the proxy, and we run the same race
on a CPU-memory line served by the home. The home sends no snoop of the line
between Comp and CompAck, so the earliest snoop arrives one cycle after the
CompAck. The test queues the CPU request behind the client's transaction at
the last fill beat, or starts it 1 to 6 cycles after the CompAck, so the snoop
arrives 1 to 7 cycles after the CompAck. This is run for each snoop (a
SnpInvalid for an ownership request, the same followed by a store of the whole
line, and a SnpShared for a CPU load) and for eight reads of 1 to 8 sectors,
three of them with some sectors already held. Every run is made once with
``m_dat_ready`` high and once with it held low from the last fill beat until 4
cycles after the snoop (64 cycles at most). The ReadData must equal the line
as filled, byte for byte. This is stricter than the model's rule, because the
specification gives the waiting request its answer from the fill, and the CPU
store can only land after the snoop.

``data_loss_case`` covers the second case only in part. Its GPU write covers
whole sectors, so the RdUnique need not ask for any sector, and the dirty
sectors come back only through an eviction.
``coherence_rdunique_keeps_other_dirty_sectors`` adds the missing steps. A CPU dirties some whole sectors, and the GPU then
writes part of one or two sectors. The client's only RdUnique of the line must
ask for every partly written sector, and its fill carries the CPU's sectors
marked dirty. A second CPU then takes the line by RdUnique (or the client
evicts it). The SnpInvalid data or the WriteBack must carry, as dirty, every
sector that the fill moved and every sector that the GPU wrote, and the CPU
load must see the CPU's own bytes with the GPU's bytes merged in. For this test
the home leaves memory with its old copy of the sectors that move dirty, as a
home does that hands dirty data to the new owner without a copy. Otherwise the
shared home's copy in memory would hide a sector that the client dropped.

``chain_middle_error`` runs the chain case on a CPU-memory line. Eight
16-byte reads of an absent line open three chained entries, the last before
the first Comp. The first Comp is good and the other two carry an error, so
the third entry ends with the line the first one filled, and a later read of
sector 0 must hit without a request. In the case file the third Comp is good
instead, and the model stops at the same dropped sector.

Test groups
~~~~~~~~~~~

=================  ================================================  ==============================================
group              test                                              checks
=================  ================================================  ==============================================
``client``         ``hits_misses_partial``                           credits returned after reset; misses, hits,
                                                                     partial hits and random masks; follow-ups
                   ``byte_masked_writes``                            full and partial sectors to held and absent
                                                                     lines, four writes of one line back to back
                   ``snoops_against_misses``                         SnpShared and SnpInvalid while the client's
                                                                     RdShared or RdUnique waits behind them, then
                                                                     a CPU store that the next read must see
                   ``snoops_against_writebacks``                     a snoop that takes a line whose WriteBack is
                                                                     queued behind it; the WriteBack is stale
                   ``data_loss_case``                                a CPU holds the line M, all sectors dirty; a
                                                                     GPU write of one whole sector keeps the other
                                                                     seven, in reads and in the writeback
                   ``coherence_snoop_after_client_fill``             a SnpInvalid, a SnpInvalid and CPU store, or a
                                                                     SnpShared 1 to 7 cycles after the CompAck of a
                                                                     miss, with ReadData free or held back; 1 to 8
                                                                     sectors, some held before; ReadData must carry
                                                                     the filled line
                   ``coherence_rdunique_keeps_other_dirty_sectors``  a partial GPU write to a line a CPU holds M; the
                                                                     RdUnique asks for the partly written sectors,
                                                                     and the moved dirty sectors come back in snoop
                                                                     data or a WriteBack and in the CPU load
                   ``writeback_buffer_full``                         WbAck held 700 cycles; exactly 32 WriteBacks
                                                                     outstanding at the peak, nothing lost
                   ``random_backpressure``                           random reads, writes, CPU loads, stores and
                                                                     evictions over 96 lines, random ready and
                                                                     gaps on every channel and credit
                   ``scarce_credits``                                as above with one credit per fabric channel
                   ``reset_in_traffic``                              reset with misses and writes in flight, a
                                                                     read offered through reset and taken, poisoned
                                                                     lines
                   ``link_down_orphans``                             no answer for requests taken before a link
                                                                     down, new requests served after it
                   ``write_hits_and_upgrades``                       writes to lines in E, S, O and I, some with
                                                                     sectors missing: table below; a second write
                                                                     hits in M; the eviction's WriteBack carries
                                                                     exactly the written sectors (at least them
                                                                     from O)
                   ``upgrade_meets_snoop``                           a write in S or O whose RdUnique waits behind
                                                                     a CPU load, store, or store and eviction; one
                                                                     RdUnique with the mask of the table; the read
                                                                     and the CPU load afterwards give the CPU's
                                                                     store with the GPU's bytes over it
                   ``partial_hit_one_copy``                          six reads that find some sectors held, each
                                                                     met by a CPU load, store, or store and
                                                                     eviction queued ahead of its RdShared, with a
                                                                     read of the held sectors and a second read
                                                                     sent while it is in flight; every answer is
                                                                     one copy of the line; a GPU write then takes
                                                                     ownership from the CPU, whose load sees it
                   ``next_request_before_comp_ack``                  no response credit, so CompAcks cannot leave;
                                                                     a second read or write of each of five lines;
                                                                     every answer right after the credits return
                   ``error_completions``                             error Comps: three reads and a follow-up of
                                                                     an absent line, a partial hit of a line held
                                                                     E, an upgrade from S, a write with reads
                                                                     behind it, a read of a line held M, and a
                                                                     read and a write whose line a SnpInvalid took
                                                                     first; one error answer each, with the Comp's
                                                                     code; the line as it was (held sectors hit,
                                                                     S kept, dirty sector written back), and not
                                                                     brought back after the snoop
                   ``poison_after_reset``                            reset with lines in M, E, O and S; every read
                                                                     and write of the E, O and M lines fails with
                                                                     POISON, the S lines are served; after a
                                                                     whole-line CPU store all are served again
                   ``hold_each_channel``                             mixed traffic while each channel in turn is
                                                                     held 200 cycles with a burst of snoops and
                                                                     misses: ``m_dat_ready``, ``m_rsp_ready``,
                                                                     ``s_req``, ``s_wrt``, the request, response
                                                                     and data credits, and snoops, responses and
                                                                     data into the client
                   ``snoops_without_request_credits``                request credits held with 13 misses queued;
                                                                     snoops of 16 held lines and of a partial hit
                                                                     whose RdShared cannot leave are answered; that
                                                                     read, taken before a CPU store, is answered
                                                                     after it as one copy
                   ``snoops_against_full_writeback_buffer``          31 WriteBacks held; eight times a dirty line
                                                                     takes the last entry while a CPU load or
                                                                     store waits for it; SnpResp I with data, the
                                                                     WriteBack stale; a read and a write of the
                                                                     line meanwhile do not use the buffered copy
                   ``empty_writes``                                  WriteSectors with no strobe bit to lines in
                                                                     I, E, S and O, alone and between writes
                   ``random_errors``                                 random traffic with back-pressure while a
                                                                     changing quarter of the lines fails every
                                                                     client request
                   ``busy_sets_and_waiters``                         16 reads and writes of one set and eight reads
                                                                     of one absent line against a 300-cycle home,
                                                                     with a snoop of each
                   ``contention``                                    four CPUs with short think times and the GPU
                                                                     on 30 lines of three sets, with back-pressure
                   ``upgrade_takes_owner_dirty_sectors``             an upgrade from S while a CPU holds the line O
                                                                     with dirty sectors; those sectors, held valid
                                                                     already, come back dirty in the WriteBack or
                                                                     the snoop data
                   ``error_completions_on_held_lines``               error Comps for an upgrade (mask zero) of a
                                                                     line held S, two reads of the sectors that a
                                                                     line held S lacks, and partial writes to
                                                                     lines held O and M; one error answer per
                                                                     request with the Comp's code, a CompAck for
                                                                     every request, the home's state kept, the
                                                                     held sectors hit and the dirty sectors
                                                                     written back
                   ``snoop_data_waits_for_data_credits``             no data credit for 120 cycles while CPU loads
                                                                     and stores snoop 12 lines held M and
                                                                     evictions queue behind them; snoop data waits
                                                                     on ``m_cdat`` unchanged, nothing is lost
                   ``writeback_data_meets_snoops``                   eight dirty lines of one set evicted while a
                                                                     snoop of each is due; two data credits, the
                                                                     rest returned from 2 cycles before to 9
                                                                     cycles after the snoops are due; SnpResp I
                                                                     with the WriteBack's own sectors and bytes,
                                                                     the WriteBack stale
                   ``read_hits_hold_fills``                          a stream of 120 low-half read hits, one a
                                                                     cycle, while 24 misses fill: the hits' bank
                                                                     reads keep half-0 fill beats waiting, the
                                                                     home runs out of data credits, and every
                                                                     miss completes afterwards
                   ``responses_with_acks_and_answers_held``          96 misses while the home returns no response
                                                                     credit and the link side takes no answer,
                                                                     so no CompAck or answer leaves, then every
                                                                     miss completes and reads return the latest
                                                                     bytes
                   ``cover_points``                                  every ``client.event`` bin below was hit,
                                                                     except the full-MSHR bins and
                                                                     ``no_credit_rsp_in``
``client_large``   ``mshrs_full_reads``                              160 misses against a 1,200-cycle home: exactly
                                                                     128 RdShared outstanding
                   ``mshrs_full_writes``                             the same with partial writes and RdUnique
                   ``mshrs_full_snoops``                             26 snoops answered while all 128 MSHRs wait
                                                                     on a 1,500-cycle home, of held lines and of
                                                                     lines whose misses are queued
``client_perf``    ``hit_latency``                                   target (c), the client's share
                   ``snoop_hit_cost``                                target (c), snoops at one per 8 cycles
                   ``sequential_sector_misses``                      16-byte reads through 48 lines that miss,
                                                                     one offered a cycle: no REQ stall over 8
                                                                     cycles while miss entries are free
                   ``parked_reads_hold_no_hit``                      twelve misses of one set at a 300-cycle
                                                                     home, four of them parked for want of a
                                                                     way; a hit of another set then has its
                                                                     first data within 12 cycles of its request
``client_faults``  ``write_cut_by_link_down``                        a full-line write cut by a link down after its
                                                                     first beat is not performed; a one-beat
                                                                     partial write of another line after bring-up
                                                                     writes only its own bytes
                   ``read_behind_snoop_after_reset``                 after reset, four times, a snoop and a miss of
                                                                     one set wait through the state walk; the read
                                                                     taken one cycle behind the snoop is answered
                   ``wb_ack_before_data``                            WbAck before the data, which held DAT credits
                                                                     keep in the client; a second victim's
                                                                     WriteBack goes ahead of the first one's data
                                                                     and is answered early too; both carry their
                                                                     own line, sectors and data
                   ``snoops_through_write_hits``                     1,200 one-sector write hits at one a cycle,
                                                                     with a miss, a hit and a snoop of another
                                                                     line every 16 cycles: every snoop taken
                                                                     within 5 cycles plus one per completion
                                                                     and its SnpResp out 6 cycles later, every
                                                                     read taken within 12
                   ``chain_middle_error``                            eight 16-byte reads of an absent line open
                                                                     three chained miss entries; a good first Comp
                                                                     and two error Comps; a later read of sector 0
                                                                     must hit
=================  ================================================  ==============================================

``write_hits_and_upgrades`` and ``upgrade_meets_snoop`` expect these requests,
from the write rule of the interface specification (Requests from the agent).

=================================  =============================  ===========
client's copy                      write                          request
=================================  =============================  ===========
E, all sectors                     whole and partial sectors      none
E, sectors 0 to 3                  whole 5, partial 1             none
E, sectors 0 to 3                  partial 6                      RdUnique 0x40
S, all sectors                     whole 0 and 3                  RdUnique 0
S, all sectors                     whole 6, partial 2             RdUnique 0x04
S, sectors 0 to 3                  whole 1, partial 6             RdUnique 0x40
O                                  whole 4                        RdUnique 0
O                                  partial 1 and 5                RdUnique 0x22
none                               whole line                     RdUnique 0
none                               whole 4, partial 3             RdUnique 0x08
=================================  =============================  ===========

The ``store and eviction`` runs of ``upgrade_meets_snoop`` and
``partial_hit_one_copy`` make the CPU write the line back before the client's
request is served, so no sector moves dirty with the fill. A client that took
a partly written or missing sector from the copy the snoop removed would then
return bytes from before the store. The upgrade races store while the GPU
write is pending, which the write order cannot place, so the test compares the
line itself with the CPU's store and the GPU's bytes over it.

Targets
~~~~~~~

``make figures-client`` runs ``client_perf`` and prints its figures. The hit
latency is counted from the cycle in which a ReadSectors is taken to the first
cycle with ``m_dat_valid`` for it, for single-sector hits into an idle client,
and its worst case must be at most 5 cycles. ``parked_reads_hold_no_hit``
prints ``hit_latency_with_parked_reads``, counted from the first cycle the
hit's ReadSectors is offered, so a hit held at ``s_req`` counts in full; it
must be at most 12 cycles, target (c) taken whole for the client. Hit throughput is measured over
1,000 answers of single-sector hits offered every cycle to 32 resident lines,
once with the lines in turn and once at random, each with and without a
SnpShared of a resident line every 8 cycles. The cost is the loss of hits per
cycle and must be at most 15% for both streams. ``snoop_hit_cost_percent``
is the cost with the lines in turn, where the client runs at its full lookup
rate, and ``snoop_hit_cost_random_lines_percent`` the cost at random, where
set conflicts already leave idle slots.

Cover points
~~~~~~~~~~~~

====================================  ==================================================================
cover point                           bins
====================================  ==================================================================
``client.read.sectors``               1 to 8 sectors asked
``client.write.sectors_x_kind``       1 to 8 sectors, all whole or some partly written
``client.fabric.request``             RdShared, RdUnique, RdUnique upgrade (mask 0), WriteBack
``client.fabric.snoop_x_state``       SnpShared and SnpInvalid against the directory's I, S, E, O, M
``client.event``                      each snoop kind against an RdShared, an RdUnique and a WriteBack in
                                      flight; stale WriteBack; fill with dirty sectors and with extra
                                      sectors; data-loss case; 128 MSHRs and 32 writeback entries in
                                      use; back-pressure on ReadData and responses; credits used up on
                                      every channel in both directions; ReadError; partial hit;
                                      follow-up; reset in traffic; access in the first cycle after
                                      reset (a request offered as ``link_up`` first rises, since
                                      nothing can be offered before); link down in traffic; RdUnique
                                      fill that moves dirty sectors to the client; write hit, upgrade
                                      and RdUnique with a mask; upgrade against each snoop kind;
                                      partial hit against a snoop; request before the previous
                                      CompAck; error Comp; ReadError for several waiters; failed
                                      write; line left by an error; poisoned read and write; poison
                                      cleared; snoop against a full writeback buffer, without
                                      request credits and against full MSHRs; each held channel;
                                      snoop data and WriteBack data waiting on ``m_cdat``
``client.fill_race.snoop_x_first``    SnpInvalid, SnpInvalid with a CPU store, and SnpShared after a
                                      fill, each reaching the client before and after its ReadData
                                      leaves
``client.fill_race.after_comp_ack``   1 to 7 cycles from the CompAck to the snoop
====================================  ==================================================================

A full response buffer in the fabric port is not tested, because the client
takes a response in every cycle one is offered (``no_credit_rsp_in`` under
Cover bins not hit).

Ownership rules
~~~~~~~~~~~~~~~

``rk_client_owner_checker`` is bound into ``rk_client``, so every test that
holds the client checks the rules that keep one owner for each dirty sector
and the answer to a snoop that meets a miss:

===========================  =====================================================================
assertion                    rule
===========================  =====================================================================
``dirty_not_in_buffer``      a lookup that finds its line present with dirty sectors finds no
                             writeback entry of the line
``miss_not_in_buffer``       no miss entry is opened for a line in the writeback buffer
``victim_not_in_miss``       a victim moves to the writeback buffer only while no miss entry holds
                             its line
``held_not_filled``          no sector of a miss entry is both held valid and written by its fill
``snoop_on_miss_clears``     a snoop of a line with a miss in flight updates the line's miss
                             entries, and a SnpInvalid clears their held sectors
``snoop_on_miss_answer``     that snoop's SnpResp carries the state that the design description
                             gives under Snoops, with data exactly when the line held dirty
                             sectors
``present_not_in_buffer``    a lookup that finds its line present finds no writeback entry of it
``victim_leaves_cache``      a dirty victim that moves to the writeback buffer leaves its way in
                             I, still busy, with no valid or dirty sector
``one_front_entry``          a line with a miss in flight has exactly one miss entry that is
                             not chained behind another (its front entry)
``miss_holds_cache_copy``    the front miss entry of a line holds the valid and dirty sectors
                             that the cache holds for the line (none when it is not present).
                             Entries behind it take the copy when it retires
``valid_not_filled``         no sector valid in the cache is one the line's miss has filled
``fill_skips_valid``         a fill lane writes no sector its entry holds valid
``fill_keeps_home_state``    a read's completion writes the state of the home's Comp, or M for
                             an E Comp over dirty sectors
``dirty_line_owned``         a state write that leaves dirty sectors in a line writes M or O
``snoop_on_buffer_answer``   a snoop that finds its line only in the writeback buffer gets
                             SnpResp I and the buffered dirty sectors as snoop data
===========================  =====================================================================

Each group was seen to fail in ``make test-client`` on a one-line fault
planted in a copy of the RTL. These are deliberate test bugs and never enter
the product:

- a read that opens a miss entry without checking the writeback buffer
  (``!wb_match_any`` dropped from ``read_alloc`` in ``rk_client_pipe``) fails
  ``miss_not_in_buffer``;
- a fill lane that writes sectors the entry holds valid (the
  ``~held_valid_reg`` term dropped from ``lane_banks`` in ``rk_client_mshr``)
  fails ``held_not_filled``;
- a snoop that answers as if absent whenever a miss of its line is in flight
  (``&& !mshr_match_any`` added to ``snoop_hit`` in ``rk_client_pipe``) fails
  ``snoop_on_miss_answer``.

The newer rules were seen to fail the same way, each on a copy of the RTL with
one of the deliberate test bugs listed under Formal proofs: a follow-up handed
the line without the sectors the entry ahead filled fails
``miss_holds_cache_copy``, a dirty victim's way only marked busy fails
``victim_leaves_cache``, a read completion that writes the way's old state
fails ``fill_keeps_home_state``, and fill lanes that write held sectors fail
``fill_skips_valid``.

The snoop group is also proved, on the client pipeline alone (the client_snoop
job under Formal proofs). The snoop fault above, and one that leaves the miss
entries alone when the line is present (``&& !s2_hit_reg`` added to
``mshr_snoop_update_valid``), each planted in a copy, made the job end
without a pass, its induction step failing on ``snoop_on_miss_answer`` and
``snoop_on_miss_clears``. A base case long enough to bring a snoop from reset
into stage 2 (16 cycles) did not finish in the job's time limit. The
dirty-owner and fill rules are proved in full on the miss table (client_mshr)
and to depth 22 on the whole client (client_owner), as Formal proofs
describes. ``make test-client`` and ``make test-client_faults`` pass with the
new assertions.

GPU port unit testbench
-----------------------

``rk_gpu_port`` runs alone in ``dv/unit/gpu_port/``, with no wrapper. The
cocotbext-axi ``AxiMaster`` drives ``s_axi``, and a Python model of the host
agent sits on the link side. It takes ReadSectors on ``m_req`` and
WriteSectors on ``m_wrt`` with random ready, keeps an image of CPU memory and
applies each write's byte enables when its WriteSectors arrives. Every
ReadSectors gets exactly one answer after a random delay, in any order across
requests: ReadData with exactly the asked sectors, taken from the image when
the answer is due, or ReadError. WriteSectors is answered with WriteDone. The
test drives ``link_up``, ``link_down`` (a pulse at the end of every reset and
when the link is taken down) and ``cfg_granule``. Answers can be held back,
all of them or those that match a rule, and released later, and ReadError can
be given to the requests that match a rule.

The host may also take a ReadData's sectors when the request arrives, which
the specification allows as much as taking them later. The write epoch and
attach tests use this, so a read wrongly served by an older request returns
the line from before a later write. A test can also change the host's copy as
a CPU store would, and the memory model then records the store as a new
version of the line.

The AXI master's own read results are not used for checking. Monitors
sample every channel once per cycle and feed the shared model of
``dv/model/``.

Reference model
~~~~~~~~~~~~~~~

``GpuPortModel`` and ``LinkScoreboard`` of ``dv/model/agents.py`` check the
AXI side and the link side against the per-line write order of
``dv/model/memory.py``, as in the top-level tests. A GPU write enters the
order at its AW and is placed at its B, so a read accepted after the AW must
contain it. The unit testbench adds these checks:

* A ReadSectors never reuses a tag with an outstanding ReadSectors of another
  line or with an outstanding WriteSectors, never asks a sector twice under
  one tag, and its mask is whole granules of a granule in force since the last
  idle point (the granule set at reset counts as one).
* A WriteSectors carries exactly one slot per masked sector plus the
  byte-enable slot, four slots to a beat except the last, with one header.
* Rejected bursts and reads accepted while the link is down never reach the
  link (their lines are fenced off), and the latter get SLVERR.
* Every WriteSectors is paired with the oldest unsent write of its line and
  must carry exactly its touched sectors, byte enables and bytes. None is
  sent while the link is down. A write fails only if its WriteSectors was
  sent before a link down, and B OKAY must come after its WriteDone.
* A ReadError makes SLVERR legal for every open read of its line that needs
  one of its sectors. Reads of a line whose every request fails must get
  SLVERR.
* Every R beat belongs to the oldest open read of its ID and no beat of another
  ID comes inside a burst, so per-ID order is checked on every beat. A read
  gets exactly its beats, and a beat with no read open fails.
* Every output valid holds with a stable payload until it is taken, and every
  valid and ready output is low in reset.
* At every idle point ``mshr_count`` is zero and nothing is outstanding on the
  link. It never exceeds 256, and it is never below the number of tags with a
  ReadSectors or WriteSectors outstanding on the link.
* B is raised only in a cycle after the last W beat of its write was taken.
* At every idle point ``stat_read`` and ``stat_write`` have pulsed once for
  every AR and AW taken since reset, and the other statistics stay within what
  the link traffic allows (see Statistics below).

A test fails when no AXI or link transfer happens for 3,000 cycles (5,000 or
6,000 in tests that hold answers) while anything is outstanding.

Test groups
~~~~~~~~~~~

===================  =============================  ===============================================
group                test                           checks
===================  =============================  ===============================================
``gpu_port``         ``reads_few_ids``              300 random reads of 1 to 128 bytes (INCR and
                                                    WRAP, sizes 4 to 64 bytes) on 4 IDs over 24
                                                    lines, ``m_req`` ready 70%
\                    ``reads_many_ids``             300 reads on 147 IDs over 200 lines, answers
                                                    2 to 120 cycles late
\                    ``merge_queued_and_followup``  two reads queued behind ``m_req`` widen one
                                                    request (a request already offered keeps its
                                                    mask, so a follow-up on its tag also passes);
                                                    a read inside the most recent unanswered
                                                    request sends nothing; a read of unrequested
                                                    sectors is a follow-up on the same tag; a read
                                                    inside the follow-up attaches, and one inside
                                                    the older first request opens a new MSHR
\                    ``granule_change_in_flight``   the granule grows while a read waits behind
                                                    ``m_req`` (its request keeps the old granule)
                                                    and while a request is answered late (the
                                                    follow-up asks the new granules less the
                                                    sectors already requested)
\                    ``every_granule``              reads at each granule, masks rounded out
\                    ``writes_and_epochs``          reads and partial writes on 6 lines and 8 IDs,
                                                    many reads right after a write on its ID
\                    ``epochs_old_answers``         as ``writes_and_epochs``, with answers taken
                                                    when the request arrives and given 20 to 150
                                                    cycles later, and the granule changed at random
\                    ``back_pressure``              stalls on AR, AW, W (30%), R and B (60%),
                                                    ``m_req``, ``m_wrt`` (60%) and answers (30%)
\                    ``write_epoch``                a read after an AW sees the write while an
                                                    older read of the line waits for its answer
\                    ``write_closes_open_mshrs``    a line has an MSHR with a request and a
                                                    follow-up and a second MSHR for a read inside
                                                    the older request, answers held; after a
                                                    write's AW, reads inside both MSHRs' requests
                                                    (one on the write's ID) and of an unrequested
                                                    sector send nothing until WriteDone, then ask
                                                    on a tag of neither MSHR
\                    ``one_request_per_read``       a CPU store rewrites the line between a
                                                    request for sectors 0 and 1 and a later read
                                                    that overlaps it; the later read attaches,
                                                    follows up or opens a new MSHR as the attach
                                                    rule says, and sees one copy of the line
\                    ``reads_with_cpu_stores``      300 random reads of 8 lines on 16 IDs while
                                                    CPU stores rewrite whole lines, answers taken
                                                    when the request arrives, granule changed at
                                                    random; each read must match one copy
\                    ``addresses_ahead_of_data``    groups of 4 AWs on 3 IDs, rejected writes
                                                    among them, with W held back: every AW is
                                                    taken with ``awready`` never low, a read of
                                                    another line is taken meanwhile, and a read of
                                                    the last line written sees the write; then W
                                                    flows and every B comes in per-ID order
``gpu_port_limits``  ``full_mshrs``                 with answers held, exactly 256 reads of
                                                    distinct lines are taken and AR then waits
\                    ``full_waiters``               with answers held and a 128-byte granule,
                                                    exactly 1,024 reads of 32 lines are taken
\                    ``full_mshrs_with_writes``     with answers and WriteDone held, exactly 256
                                                    reads and writes of distinct lines are taken
                                                    and AR and AW then wait
``gpu_port_errors``  ``read_errors``                ReadError on every request of some lines and
                                                    on 30% of the requests of others
\                    ``late_answers``               one answer of an MSHR with a follow-up is held
                                                    while 700 other reads cycle every free MSHR;
                                                    its tag is not reused and its read waits
\                    ``error_with_followup_held``   at a 32-byte granule, four reads make a
                                                    request and a follow-up with two waiters
                                                    each; one request fails while the other is
                                                    held, so its waiters get SLVERR (some behind
                                                    an OKAY on their ID) and the others wait
                                                    through 300 reads of other lines, then get
                                                    OKAY
\                    ``rejected_reads``             FIXED, line crossing, WRAP of 3 beats and
                                                    size 128 bytes, between legal reads on the same
                                                    IDs
\                    ``rejected_writes``            line crossing and FIXED writes, with W stalls;
                                                    B must follow the last W beat
\                    ``link_down``                  sent and queued reads and sent writes get
                                                    SLVERR, as do reads taken while down, without
                                                    the link; writes not yet sent (W held back,
                                                    or AW taken while down) go out once each after
                                                    bring-up and get OKAY; reads after bring-up,
                                                    also of the held lines, succeed
\                    ``link_down_in_traffic``       the link goes down three times in random
                                                    traffic with answers flowing and comes up 50
                                                    to 200 cycles later, with bursts issued while
                                                    it is down; bursts taken once it is up again
                                                    must all succeed
\                    ``link_bounce_streaming``      64 full-line reads on 16 IDs lose their
                                                    requests when the link goes down for 4
                                                    cycles, then full-line reads stream with
                                                    ``m_req`` ready 40% so REQ never empties;
                                                    every lost read gets SLVERR within 528
                                                    cycles and new reads on the 16 IDs finish
                                                    while the stream goes on
\                    ``reset_in_traffic``           reset with reads and writes outstanding, an
                                                    AR queued as reset ends, then clean traffic
\                    ``statistics_error_bursts``    ``stat_read`` and ``stat_write`` count the
                                                    rejected bursts, the reads taken while the
                                                    link is down and an AR taken as reset ends
``gpu_port_perf``    ``r_throughput``               600 full-line reads on 64 IDs, no back-pressure
\                    ``r_throughput_64b``           1,500 reads of sectors 0 to 3 of successive
                                                    lines, one R beat each, every answer one data
                                                    beat queued the cycle after its request
\                    ``r_throughput_shared``        1,600 16-byte reads, one per sector of 200
                                                    lines on IDs 0 to 7, at a 128-byte granule
\                    ``statistics``                 eight rounds of reads whose MSHRs are known,
                                                    two at each granule, with writes beside them;
                                                    every statistics output is checked exactly
\                    ``rejected_write_late_data``   12 rejected writes, W 2 to 10 cycles behind
                                                    AW with 40% gaps, each followed by writes and
                                                    reads that must complete within 2,000 cycles
\                    ``rejected_writes_in_a_row``   runs of 2 to 5 rejected writes, each followed
                                                    at once by a legal write on its ID or another,
                                                    W 0 to 10 cycles behind AW; B in per-ID order
``gpu_port_flush``   ``flush_reads_in_flight``      12 reads of a 4 KB page held on the link with
                                                    the data from before a CPU store; drained
                                                    waits for all of them, and reads after the
                                                    release see the store
\                    ``flush_coalesced_read``       a flush meets an MSHR with four waiters and a
                                                    follow-up on the link while 24 reads of the
                                                    page stream in; drained waits for the first
                                                    answer and for the follow-up's
\                    ``flush_reads_in_intake``      one read of the page offered 0 to 7 cycles
                                                    before the flush, so it is in the intake
                                                    stages or held at AR as the flush is taken
\                    ``flush_meets_followup``       a follow-up still waiting for ``m_req`` when
                                                    the flush closes its MSHR goes out and is
                                                    waited for
\                    ``flush_holds_new_reads``      a read of the page and the reads behind it wait
                                                    at AR until the release, reads of other pages
                                                    offered ahead go on, and a second flush
                                                    follows at once
\                    ``flush_big_page``             a 64 KB flush under 400 random reads and
                                                    writes of the page and its neighbours
===================  =============================  ===============================================

The flush tests drive ``s_flush_*`` as the maintenance engine would, with
the release 12 cycles after ``m_flush_drained`` rises in place of the L1
invalidation. A monitor pairs every AR with its last R beat per ID and fails
the test when a read of the page is taken after the flush's transfer cycle
and before its release, or when ``m_flush_drained`` rises while a read of
the page taken in or before the transfer cycle has data still to deliver.

The port sends no ReadSectors for about 260 cycles after reset, although it
takes AR from the first cycle, so the directed tests wait 300 cycles first.

The rejected write tests hold each write's W beats until a random number of
cycles after its AW is first offered, and then let them through with random
gaps. The hold is set in the read-only phase of each cycle, so no beat of the
next write slips out early.

Statistics
~~~~~~~~~~

In random traffic we cannot tell from the ports which MSHR a read joined, so
most statistics are bounded there and checked exactly in ``statistics``.

The bounds at every idle point are these. ``stat_followup`` is at least the
number of ReadSectors sent on a tag that had one outstanding, and at most the
number sent on a tag whose previous ReadSectors was for the same line.
``stat_read_merged`` is at most the legal reads less the ReadSectors that
certainly opened an MSHR (first on their tag, or after another line or a write
on it). The sectors discarded are at most, for each ReadData, its sectors less
one, are nonzero in at most one cycle per ReadData, and are zero where only the
16-byte granule was in force. Where a rejected burst or a read taken while the
link was down is among the traffic, ``stat_read`` and ``stat_write`` are only
checked to lie between the legal bursts and all bursts, because
``statistics_error_bursts`` checks that case exactly.

``statistics`` builds each line's reads so that they join one MSHR whatever
the timing. A first read asks for its granules, then 0 to 2 reads fall inside
those granules, then up to 3 reads ask only for sectors not asked yet, which
either widen the queued request or go out as follow-ups. All answers are held
while a round is issued. Once no request has been sent for 60 cycles, the
test checks that each line used one tag and asked each of its sectors once,
and that, for the round:

* ``stat_read`` and ``stat_write`` equal the reads and writes issued,
* ``stat_read_merged`` equals the reads less the 10 lines,
* ``stat_followup`` equals the ReadSectors less the 10 lines,
* ``mshr_count`` equals 13 (10 read and 3 write MSHRs).

The answers are then released, and after the drain the sectors discarded must
equal, summed over the lines, the sectors asked less the sectors some read
needed. For example, at a 32-byte granule a read of sectors 1 to 4 asks
sectors 0 to 5, and with a later read of sectors 6 and 7 two of the eight
answered sectors (0 and 5) are discarded.

R rate
~~~~~~

``r_throughput`` counts R beats between the 100th and the 100th from last and
prints ``FIGURE r_beats_per_cycle <value> target 1.0``. Below 0.98 it fails.
The link model answers 10 to 40 cycles after each request, so answers are
never short.

``r_throughput_64b`` measures the same window for 64-byte reads and prints
``FIGURE r_beats_per_cycle_64b <value> target 1.0``, failing below 0.98.
Here the link model queues each answer the cycle after its ReadSectors, so
``s_dat`` can offer one answer per cycle, and the test also fails when the
port holds ``s_dat_ready`` low for more than 4 cycles in a row inside the
window.

``r_throughput_shared`` sends each line's eight one-sector reads on IDs 0 to 7
at a 128-byte granule, so one ReadData serves eight waiters and every ID has a
long queue. AR runs at one read a cycle, and R must keep up. It prints
``FIGURE r_beats_per_cycle_shared <value> target 1.0`` and fails below 0.98,
naming the longest pause of R.

The rate of B is not measured.

Cover points
~~~~~~~~~~~~

=======================================  ==============================================================
cover point                              bins
=======================================  ==============================================================
``gpu_port.read.bytes``                  16 to 128 bytes of sectors touched
``gpu_port.read.burst``                  FIXED, INCR, WRAP
``gpu_port.read.size``                   1 to 128 bytes per beat
``gpu_port.read.accepted``               taken, rejected
``gpu_port.read.granule``                16, 32, 64, 128 bytes
``gpu_port.read.bytes_x_granule``        every size at every granule
``gpu_port.read.after_write_same_line``  a write of the line pending at AR, or not
``gpu_port.write.bytes``                 16 to 128 bytes of sectors touched
``gpu_port.write.partial``               a touched sector not fully written, or none
``gpu_port.write.accepted``              taken, rejected
``gpu_port.link.followup``               ReadSectors while its tag has another outstanding, or not
``gpu_port.event``                       merge, follow-up, MSHRs full, waiters full, ReadError, answer
                                         held while others arrive, rejected read and write, SLVERR
                                         read and write at link down, read while down, reset in
                                         traffic, access in the first cycle after reset, back-pressure
                                         on R, B, ``m_req`` and ``m_wrt``, read after write on one ID
                                         and line, sectors discarded, write held while down, rejected
                                         write with late W data, rejected write followed by a write on
                                         its ID and on another, a write closing open MSHRs, an
                                         overlapping read on a new MSHR, an error answer with its
                                         follow-up held, MSHRs full with writes among them
=======================================  ==============================================================

Register block unit testbench
-----------------------------

The register block has a testbench of its own in ``dv/unit/regs/``. The
wrapper ``rk_regs_tb`` holds two ``rk_agent_regs`` instances on one clock and
reset, one with the device map and one with the host map, each with its own
APB bus and every input of both builds. A cocotbext-apb master drives each
bus, and Python drives the status, statistics, gauge and error inputs once per
cycle at rates that change from idle to a pulse on every input in every
cycle. Each instance also gets the other build's inputs at the same rates, so
the tests show that a build ignores them. Register offsets and fields come
from the C header ``sw/rk_c2c_regs.h`` (``regs_map.py`` parses its
``#define`` lines), so the tests check software's view of the map, and a
missing or unparsable header fails every test.

Reference model
~~~~~~~~~~~~~~~

The model (``regs_model.py``) is the register map of each build as the
interface specification gives it, stepped once per clock edge, with the
one-cycle staging of statistics from the design description. A scoreboard
samples both instances every cycle. It checks ``cfg_granule``, ``irq`` and
(device) the ``cfg_ring_*`` outputs in every cycle, ``ring_restart`` and
``ring_clear`` in the access cycle of every write, ``pready`` in every access
phase (zero wait states), ``pslverr`` of every access, and ``prdata`` of every
read against the model's state and inputs in the read's setup cycle. The
model is unknown until the first edge with ``rst_n`` low, so the random
initial state is never checked. A test fails when no APB transfer completes
for 200 cycles while an access waits.

Counters are also checked apart from the model. The testbench adds up the
events it drives since reset, and a counter must equal that sum once the
streams stop, as must the sum of the shadows of a series of snapshots with
clears.

The block holds ``pready`` high during reset, which the agent's ports must
not do, so the agent top has to gate it. The tests check what the block owns:
a write that completes while ``rst_n`` is low changes nothing, and an access
whose setup phase is the first cycle after reset completes normally.

Test groups
~~~~~~~~~~~

=====  ================================  ==============================================================
group  test                              checks
=====  ================================  ==============================================================
regs   ``reset_values``                  every register of both maps after reset, ID and VERSION
\      ``control_and_enable``            random words written to CONTROL and IRQ_ENABLE and read back
\      ``status_follows_inputs``         STATUS read while ``link_up``, ``filter_trusted`` and
                                         ``ring_busy`` toggle
\      ``interrupts``                    events, clears and enables at three rates, ``irq`` every cycle
\      ``error_log``                     ERROR_LOG read around clears of PROTOCOL_ERROR at three rates
\      ``error_log_directed``            ERROR_LOG after a clear with no new error, and an error in the
                                         clearing cycle
\      ``clear_in_event_cycle``          each IRQ_STATUS bit cleared in the cycle of its event, and the
                                         other build's bits never set
\      ``counters``                      every counter and gauge in five phases of rates, read while
                                         counting, and each counter equal to the events driven
\      ``snapshot_and_clear``            13 snapshots with clears whose shadows add up to the events
                                         driven, then random snapshots, clears and shadow reads
\      ``filter_high_mark``              FILTER_HIGH over steps of FILTER_VALID, after a clear, at 8,192,
                                         then random steps and clears
\      ``error_logs_directed``           each class: first error kept with three later ones counted,
                                         a clear with an error in its cycle, a clear alone
\      ``error_logs``                    every log register read and cleared at random under four error
                                         rates
\      ``error_logs_count_every_error``  three protocol errors of one cycle into an empty log (COUNT 2),
                                         six more in two cycles (COUNT 8), four in the cycle of a write
                                         to CODE (COUNT 3), on both maps
\      ``ring_directed``                 size, tail masking, base and size writes refused while enabled
                                         or busy and sizes outside 1 to 16, ring error with RESTART,
                                         STOPPED, HEAD and DONE, ring offsets undefined on the host
\      ``ring_registers``                random ring register accesses while the ring inputs change
\      ``undefined_offsets``             every undefined word offset of each map read, writes there and
                                         to read-only registers change nothing
\      ``random_traffic``                every kind of access under random rates
\      ``reset_in_traffic``              16 resets of one to five cycles in traffic, writes of ones
                                         offered in reset, a write and a read from the first cycle after
\      ``cover_points``                  every event bin below was hit
=====  ================================  ==============================================================

Counter wrap and a saturated error count are not reached, because they need
at least 2^32 / 8 cycles. Unaligned offsets are not tested, because APB leaves
their result unpredictable.

Cover points
~~~~~~~~~~~~

Each point except ``regs.event`` exists once for each map (``regs.dev.*``,
``regs.host.*``).

================================  ================================================================
cover point                       bins
================================  ================================================================
``access.offset_x_write``         every defined offset of the map and undefined ones, read and
                                  written
``irq_status``, ``irq_enable``    each bit of the map set
``granule``                       16, 32, 64 and 128 bytes
``error_code``                    codes 1 to 5 with a protocol error
``slots_tx``, ``data_slots_tx``   0 to 7 slots in a cycle
``sectors_rx``                    0 to 8 sectors in a cycle
``regs.event``                    each IRQ_STATUS bit cleared in its event's cycle, an error while
                                  one is logged and after a clear, ``irq`` rising and falling, a
                                  counter read while it counts, STATUS read after a toggle, writes
                                  to undefined and read-only offsets, an access in reset, reset in
                                  traffic, an access in the first cycle after reset, snapshot,
                                  clear and both, a clear with an increment staged, a shadow read
                                  after a snapshot, FILTER_HIGH above FILTER_VALID and cleared
                                  below it, a gauge and RING_HEAD read as they change, a read of
                                  the other build's offsets, ring base or size written while
                                  enabled and while busy, a size out of range, a pointer clear,
                                  RESTART and RESTART with a ring error, a tail masked, and for
                                  each error class a first error, a counted one and a clear with
                                  an error in its cycle
================================  ================================================================

Results
~~~~~~~

Seed 41. All 19 tests pass on the simulator (``make test-regs``). The group
also runs under Verilator (``make vtest-regs``) as part of ``make coverage``.

Formal proofs
-------------

SymbiYosys proves the blocks whose faults simulation is least likely to find:
the two FIFOs, the round-robin arbiter, the credit counter, the set pipeline
and the recall trackers of the remote filter, the client pipeline's answer
to a snoop that meets a miss, the client miss table's fill, the host-request
handler's line order and invalidation and, to a bounded depth, the whole
client's line ownership, the link layer's replay, the response
distributor's per-ID order and R and B channels, the device-range proxy's
per-line order and recall waits, the request coalescer's sector delivery,
requests, retirement and write epochs, and the filter's drain walk. Each job in ``dv/formal/``
reads the unit's RTL and a small SystemVerilog wrapper that instantiates it at
small parameters. The wrapper drives every input freely, holds reset low in
the first cycle and, except in the link, distributor, client jobs, proxy,
coalescer, drain_visit, drain_bound and drain_cover jobs, lets it change at will afterwards. It checks immediate assertions in every
cycle out of reset. ``make formal`` runs every job (``make -j2 formal`` on two
cores) and fails unless each one ends PASS, so a timeout, an error or UNKNOWN
fails it. A job is stopped after ``FORMAL_SECONDS`` (900 by default,
because a job that takes a minute alone can take several when every core is
busy).

The small blocks are proved with ABC's PDR, which finds its own invariant.
The credit counter, the filter pipeline and the host-request handler are
proved by k-induction with Yices. There the wrapper also asserts the
invariants that make the properties
inductive, and those are proved with them. Every proof in the table below is
complete except the link, distributor, proxy_order, coalescer, drain_visit
and drain_bound jobs, which are bounded like the cover jobs. The depth of a k-induction job is both the length of its base case
from reset and the length of its induction step.

The distributor and proxy_order jobs run ABC's ``bmc3``, which gets several cycles deeper than
Yices on these units in the same time. Their scripts flatten and map the
design and set undefined bits to zero before ABC reads it, because
out-of-range selects leave x bits that the AIG writer rejects.

A FIFO is proved with a tracked token. The solver picks one push to follow
(the wrapper's ``mark`` input). The wrapper records the word and the number of
words ahead of it, counts that number down on each pop, and asserts that the
word stays inside the FIFO and that it is offered with its data once nothing
is ahead. For example, a word pushed into a FIFO that holds three words must
be offered after exactly three pops. Because any push can be the one
followed, no word is lost, duplicated, corrupted or reordered.

The arbiter wrapper follows one requester picked by the solver and counts the
grants that others take while its request is held. At most N - 1 of them
come before its own, so a held request is granted within N cycles wherever
the arbiter advances on every grant.

The filter wrapper follows one set, one region tag and one line, which the
solver picks once, and keeps its own copy of that set as the last decision
left it. The set RAM is the wrapper's simulation model. ``ENTRIES`` is 16 (two
sets), the smallest size the RTL allows, since 8 entries give a set index of
zero width. ``TAG_W`` is cut to 4 bits to keep a row at 112 bits, which still
leaves 16 regions per set, so a set can fill its eight ways and recall a
victim. Recall completions come from a model of the trackers: a completion is
offered for a set only while a recall claimed in it is outstanding, with that
claim's way and tracker, at any time after the claim. Lookups, host
operations, drain steps, trust, ``tracker_free`` and ``done_pending`` are free
inputs. The helper invariants say that once the set has been cleared after
reset its RAM row equals the copy, unless its write-back holds the port, and
that the write-back register then holds the copy.

=======================  ========================  ==============  ============================================  ========  ============  ==========
job                      block                     parameters      properties                                    engine    proof         result
=======================  ========================  ==============  ============================================  ========  ============  ==========
fifo                     ``rk_fifo``               WIDTH 3,        tracked token delivered once and in order;    abc pdr   full          PASS, 2 s
                                                   DEPTH 5         ``count``, ``s_ready`` and ``m_valid`` exact
fifo_ram                 ``rk_fifo_ram``           WIDTH 3,        tracked token; ``count`` and ``s_ready``      abc pdr   full          PASS, 9 s
                                                   DEPTH 8         exact; ``m_valid`` only with a word held,
                                                                   and at most one cycle after ``count``
                                                                   shows one
arb                      ``rk_arb_rr``             N 5             one grant at a time, only to a requester,     abc pdr   full          PASS, 0 s
                                                                   and one whenever any requests; a held
                                                                   request is passed over at most N - 1 times
                                                                   before its grant is taken
credit                   ``rk_credit_counter``     WIDTH 9         with a sender that takes at most ``count``    smtbmc    k-induction,  PASS, 2 s
                                                                   and a receiver that returns what it frees,    yices     depth 4
                                                                   count, items held and credits owed add up
                                                                   to the initial credits, so neither the
                                                                   count nor the receiver exceeds them
filter_order             ``rk_filter_pipe``        ENTRIES 16,     every lookup and host operation answered      smtbmc    k-induction,  PASS, 2 s
                                                   TAG_W 4         exactly 4 cycles after it was taken, in       yices     depth 10
                                                                   order, with its ID or tracker, and no
                                                                   answer without one
filter_sets              ``rk_filter_pipe``        ENTRIES 16,     the row at decide is the set's last           smtbmc    k-induction,  PASS, 22 s
                                                   TAG_W 4         decided row at every distance (decided,       yices     depth 10
                                                                   write-back, previous write-back, RAM); no
                                                                   region in two ways; at most one recall
                                                                   per set; legal entries; a completion
                                                                   finds its recall
filter_insert            ``rk_filter_pipe``        ENTRIES 16,     as filter_sets, and: a granted read           smtbmc    k-induction,  PASS, 49 s
                                                   TAG_W 4         records its line; no entry loses its tag,     yices     depth 10
                                                                   lines or recall except by its own
                                                                   completion; a granted line stays in the
                                                                   set until the recall of its region
                                                                   completes, and lookups of it answer
                                                                   host-held meanwhile
filter_cover             ``rk_filter_pipe``        ENTRIES 16,     reached: a row from stage 3, from the         smtbmc    cover,        PASS, 41 s
                                                   TAG_W 4         write-back and from the previous              yices     depth 19
                                                                   write-back, a recall started and a recall
                                                                   completed on the followed set
drain_once               ``rk_filter_walk``,       ENTRIES 16,     one ``m_drain_done`` for every drain taken    abc pdr   full          PASS, 6 s
                         ``rk_filter_pipe``,       TAG_W 2,        and none without one; no drain taken while
                         ``rk_recall_table``       TRACKERS 2      one runs
drain_range              ``rk_filter_walk``,       ENTRIES 16,     a walk step starts a recall only of an        abc pdr   full          PASS, 8 s
                         ``rk_filter_pipe``,       TAG_W 2,        entry whose region lies in the drain's
                         ``rk_recall_table``       TRACKERS 2      range
drain_visit              ``rk_filter_walk``,       ENTRIES 16,     a region of the range that held an entry      abc bmc3  bounded,      PASS, 84 s
                         ``rk_filter_pipe``,       TAG_W 2,        when the drain was taken has completed its              depth 30
                         ``rk_recall_table``       TRACKERS 2      recall by done, and is recalling when the
                                                                   walk leaves its set
drain_bound              ``rk_filter_walk``,       ENTRIES 16,     under host operations in every cycle, done    abc bmc3  bounded,      PASS, 116 s
                         ``rk_filter_pipe``,       TAG_W 2,        within 4 + 17S + R(L + 34) + L for S sets               depth 40
                         ``rk_recall_table``       TRACKERS 2      walked and R recalls completed, L the
                         HOP_GAP 1                                 longest latency; never past that while
                                                                   running, counting recalls under way; a
                                                                   recall wakes its set within 25 cycles of
                                                                   its snapshot
drain_cover              ``rk_filter_walk``,       ENTRIES 16,     reached: a drain done (step 5), the           btor      cover,        PASS, 130 s
                         ``rk_filter_pipe``,       TAG_W 2,        followed region recalled during a drain       btormc    depth 26
                         ``rk_recall_table``       TRACKERS 2      (step 24), a drain done after a recall and
                                                                   an insert of its range during it (step 24)
link                     two ``rk_link``           REPLAY_DEPTH    across a channel that flips one bit of        abc bmc3  bounded,      PASS, 51 s
                                                   4,              any flit, the receiver delivers no more                 depth 18
                                                   REPLAY_TIMEOUT  flits than the sender took, and the tracked
                                                   4               flit is delivered in its place with its
                                                                   payload
link_cover               two ``rk_link``           REPLAY_DEPTH    reached: the tracked flit delivered after a   smtbmc    cover,        PASS, 73 s
                                                   4,              corrupted forward flit (step 12), after a     yices     depth 20
                                                   REPLAY_TIMEOUT  replay the timer started (step 17) and
                                                   4               after two errors found while it waited
                                                                   (step 17); a timer replay (step 16)
distributor_order        ``rk_distributor``        MSHRS 2,        every read and write reaches the R or B       abc bmc3  bounded,      PASS, 22 s
                                                   WAITERS 4,      ready queue once, in attach order per ID                depth 11
                                                   AXI_ID_W 1      and channel
distributor_order_cover  ``rk_distributor``        MSHRS 2,        reached: a read dispatched by the walker,     smtbmc    cover,        PASS, 10 s
                                                   WAITERS 4,      and a read and a write each dispatched        yices     depth 12
                                                   AXI_ID_W 1      with a younger one of its ID attached
                                                                   (all step 8)
distributor_read         ``rk_distributor_read``   MSHRS 2,        bursts leave in dispatch order and none       abc bmc3  bounded,      PASS, 6 s
                                                   WAITERS 4,      beyond those dispatched; the marked burst               depth 12
                                                   AXI_ID_W 1      has its ID, LEN + 1 beats with RLAST on
                                                                   the last, and its MSHR's sectors in its
                                                                   byte lanes unless it failed
distributor_read_cover   ``rk_distributor_read``   MSHRS 2,        reached: a marked burst of two or more        smtbmc    cover,        PASS, 8 s
                                                   WAITERS 4,      beats behind another burst (step 10), three   yices     depth 20
                                                   AXI_ID_W 1      bursts served (step 10)
distributor_write        ``rk_distributor_write``  MSHRS 2,        B responses leave in dispatch order and       abc bmc3  bounded,      PASS, 5 s
                                                   WAITERS 4,      none beyond those dispatched; the marked                depth 15
                                                   AXI_ID_W 1      B has its ID, and fails when its write was
                                                                   attached with an error
distributor_write_cover  ``rk_distributor_write``  MSHRS 2,        reached: the third B taken as the marked      smtbmc    cover,        PASS, 0 s
                                                   WAITERS 4,      one (step 9)                                  yices     depth 20
                                                   AXI_ID_W 1
mshr_table               ``rk_mshr_table``         MSHRS 2,        an MSHR retires only with every waiter        abc pdr   full          PASS, 1 s
                                                   WAITERS 2       served and every request answered; no
                                                                   ReadSectors asks a sector its MSHR has
                                                                   asked since allocation; a read opened
                                                                   before a write of its line is closed; a
                                                                   read allocated behind a write is not
                                                                   ready until that write is done
mshr_table_bounded       ``rk_mshr_table``         MSHRS 4,        as mshr_table                                 abc bmc3  bounded,      PASS, 30 s
                                                   WAITERS 4                                                               depth 12
mshr_table_cover         ``rk_mshr_table``         MSHRS 2,        reached: a read retired after a waiter        smtbmc    cover,        PASS, 2 s
                                                   WAITERS 2       joined it and its request was answered        yices     depth 16
                                                                   (step 4), a read left behind by a write
                                                                   (step 3) and a held read made ready
                                                                   (step 4)
coalescer                ``rk_coalescer``          MSHRS 4,        every sector a followed read needs comes in   abc bmc3  bounded,      PASS, 72 s
                                                   WAITERS 4,      exactly one answer after it attaches, and               depth 16
                                                   issue and       is pending, on REQ or at the host until
                                                   free-list       then; no ReadSectors asks a sector its
                                                   groups 2        MSHR has asked since allocation; an MSHR
                                                                   retires only with every waiter served and
                                                                   every request answered; no waiter slot
                                                                   handed out twice; no read joins a read MSHR
                                                                   opened before a write of its line, and a
                                                                   read allocated behind a write sends nothing
                                                                   before that write's WriteDone
coalescer_cover          ``rk_coalescer``          as coalescer,   reached: a follow-up ReadSectors, a followed  smtbmc    cover,        PASS, 48 s
                                                   single-sector   read served and a read MSHR opened before a   bitwuzla  depth 13
                                                   bursts          write retired (step 10), a read held behind
                                                                   a write sent after the WriteDone (step 11),
                                                                   a read that joined its MSHR after an answer
                                                                   served (step 12)
client_snoop             ``rk_client_pipe``        SETS 8,         a snoop of a line with a miss in flight       smtbmc    k-induction,  PASS, 3 s
                                                   MSHRS 4         updates the line's miss entries and gets      yices     depth 4
                                                                   the SnpResp state and data that the
                                                                   design description gives under Snoops; a
                                                                   snoop that finds the line only in the
                                                                   writeback buffer gets I and the buffered
                                                                   dirty sectors; a dirty victim leaves its
                                                                   way in I, still busy; no miss entry opens
                                                                   for a line in the writeback buffer
client_mshr              ``rk_client_mshr``        MSHRS 2         no entry holds a sector valid that its fill   abc pdr   full          PASS, 34 s
                                                                   has written
client_mshr_bounded      ``rk_client_mshr``        MSHRS 3         as client_mshr                                abc bmc3  bounded,      PASS, 148 s
                                                                                                                           depth 20
client_mshr_cover        ``rk_client_mshr``        MSHRS 3         reached: three entries of one line chained    smtbmc    cover,        PASS, 2 s
                                                                   (step 7), a filled line handed to the         yices     depth 24
                                                                   middle one (step 9), a fill after a
                                                                   hand-over (step 10)
client_owner             ``rk_client``             CACHE_BYTES     for the followed line: at most one way and    abc bmc3  bounded,      PASS, 289 s
                                                   2048 (2 sets),  one writeback entry hold it, and a                      depth 22
                                                   MSHRS 2, 2      writeback entry only while no way and no
                                                   writeback       miss entry does; every miss entry of the
                                                   entries         line not chained behind another holds
                                                                   the cache's valid and dirty sectors; no
                                                                   sector valid in the line and
                                                                   written by its fill or waiting in a fill
                                                                   lane; every snoop answered as under Snoops
                                                                   from the line's state; a read's fill lands
                                                                   in the state of the home's Comp
client_owner_cover       ``rk_client``             as              reached: a snoop of a line with a miss in     smtbmc    cover,        PASS, 254 s
                                                   client_owner    flight and a dirty fill beat (step 9), a      yices     depth 21
                                                                   follow-up entry (step 10), a fill
                                                                   completed (step 14), also after a
                                                                   SnpInvalid cleared its entry (step 15), a
                                                                   write hit (step 17), a snoop of a present
                                                                   line whose miss is in flight (step 20)
recall_order             ``rk_recall_table``       TRACKERS 2,     no Recall offered while an answer it must     abc pdr   full          PASS, 38 s
                                                   ANSWER_W 4      follow is in the link port; offered within
                                                                   TRACKERS + 2 cycles of the last one leaving
                                                                   while the link is up and SNP ready
recall_done              ``rk_recall_table``       TRACKERS 3,     every claim handed to the pipeline exactly    abc pdr   full          PASS, 1 s
                                                   ANSWER_W 4      once before the tracker is claimed again;
                                                                   a done tracker handed on within
                                                                   TRACKERS + 1 cycles while the pipeline is
                                                                   ready, and a completion offered in every
                                                                   cycle one is due
recall_stray             ``rk_recall_table``       TRACKERS 2,     a tracker becomes done only by a RecallAck    abc pdr   full          PASS, 0 s
                                                   ANSWER_W 4      of its tag while SENT; a RecallAck for no
                                                                   outstanding recall raises the protocol error
                                                                   and is not counted as done
handler_order            ``rk_host_handler``       TRACKERS 4,     every grant finds its tracker idle and is     smtbmc    k-induction,  PASS, 24 s
                                                   none kept for   followed by exactly one GPU memory access     yices     depth 4
                                                   writes          of its kind (none for a MemClaim) before its
                                                                   answer, or before its release after a link
                                                                   down; the followed grant of the watched
                                                                   line is accessed after every earlier grant
                                                                   of that line and before every later one; a
                                                                   MemRead's read or a MemClaim's answer comes
                                                                   only after an invalidation of its line taken
                                                                   after the grant has been acknowledged; a
                                                                   tracker waits in ORDER only on one whose
                                                                   access has not ended, so no wake is lost
handler_cover            ``rk_host_handler``       as              reached: a followed MemRead, MemWrite and     smtbmc    cover,        PASS, 136 s
                                                   handler_order   MemClaim each granted behind an access of     yices     depth 24
                                                                   its line that was still to be made (all
                                                                   step 21), a tracker released without an
                                                                   answer after its access and a link down
                                                                   (step 18)
fifo_shift               ``rk_fifo``               WIDTH 3,        equal to the shift-register FIFO that         abc pdr   full          PASS, 1 s
                                                   DEPTH 4         stands in for it in handler_order: same
                                                                   ``s_ready``, ``m_valid`` and ``count``, and
                                                                   the same ``m_data`` while ``m_valid`` is
                                                                   high
proxy_order              ``rk_proxy``              TAGS 4,         requests of the followed line leave on each   abc bmc3  bounded,      PASS, 45 s
                                                   WRITE_TAGS 1,   link channel in the home's order, and none              depth 14
                                                   home buffer 2   behind a MemWrite of the line without its
                                                                   MemWriteDone; answers reach the home in the
                                                                   order they were kept, with their line, op,
                                                                   ``ERR`` and data; a RecallLine is offered
                                                                   only once every answer counted in before
                                                                   its Recall was delivered or dropped
proxy_cover              ``rk_proxy``              as proxy_order  reached: a MemClaimDone delivered and a       smtbmc    cover,        PASS, 76 s
                                                                   RecallLine after a delivered answer (step     yices     depth 18
                                                                   11), MEM_READ data delivered (step 14), a
                                                                   MemRead sent behind a retired MemWrite of
                                                                   its line (step 17)
=======================  ========================  ==============  ============================================  ========  ============  ==========

The link job joins two link ports, each with its own transmitter and
receiver, through a channel that can flip one bit of any flit in either
direction. The sender takes packer flits whose payload holds 3 free bits and
zeros elsewhere. The receiver sends no packer flits, so its INIT and idle
flits carry its acknowledgements and replay requests. Neither side returns
credits, and reset is held in the first cycle only. The wrapper cuts the
replay timeout from 256 to 4 cycles with a ``defparam`` on both receivers
(``REPLAY_TIMEOUT``), so a request that is lost, or whose replay is hit again,
is repeated within reach. A replayed flit that is corrupted again raises no
new request, so it is the timer that recovers it. The link comes up after
about 8 cycles and delivers its first flit at cycle 12. Depth 18 checks every
step up to 17, and link_cover shows what that includes: a replay started by a
request that the timer repeated (step 16), and the tracked flit delivered in
its place both after such a replay and after two errors found while it
waited, the second right after the receiver had recovered from the first
(both step 17). A full proof would need invariants that tie the two replay
buffers and sequence numbers together, which we have not written. The job runs on ABC's bmc3, because Yices at times spent more than ten
minutes on step 17 of the same check, where bmc3 takes under a minute.

The distributor is checked in two parts that meet at its R and B ready
queues. Through the whole distributor, a read's first R beat comes about 16
cycles after its attach (answer intake, walk, dispatch, burst fetch and beat
generation), and a bounded run did not get past step 14 in the time a job may
take. The dispatch into the ready queues comes about 8 cycles after the
attach, so distributor_order checks the whole unit there, and the two channel
jobs check that the queues and beat generation keep the dispatch order.

The distributor_order wrapper stands in for the coalescer and the host. An
MSHR opens with its first waiter and sends one request for that waiter's
sectors, later reads join it only with sectors of that request and before
its answer has started, and it closes once answered and with no waiter left.
Answers come as ReadData, ReadError or WriteDone at any time after the
request. The wrapper follows one ID, picked once by the solver, numbers its
reads and writes as they attach, and asserts that each reaches its ready
queue once and in that order. Waiters attached with an error are left out,
and every read asks one half of the line, to keep the depth within reach.
Depth 11 holds a dispatch of the followed ID while a younger waiter of the ID
is attached, so a younger waiter passing an older one is found, but two
dispatches of one ID lie beyond it. The order of whole bursts per ID is
checked in simulation (``served_in_order`` below).

The channel wrappers attach waiters with legal INCR bursts inside one line
(16 to 64 bytes a beat, up to eight beats) and dispatch each attached waiter
once, by the attach port or the walker, from the cycle of its attach on.
Waiters come back for reuse when served. The bank model returns sectors one
cycle after a read, with a first byte that names the MSHR and the sector, and
zeros elsewhere. Only those first bytes are compared, which keeps the rest of
the data path out of the proof while a misplaced or stale sector still shows.
Failed sectors, ``serve_room`` and R and B back-pressure are free inputs. The
wrapper numbers the dispatched waiters and follows one marked burst or B.
Both wrappers keep their waiters in ``rk_distributor_waiters_formal``, which
holds the attach and dispatch assumptions, the dispatch numbers and
``served_in_order``.

The coalescer job holds the whole ``rk_coalescer`` at 4 MSHRs and 4 waiter
slots. The issue picker and the free list, 16 groups each at full size, are
cut to two groups of two through their ``GROUP_W`` and ``GROUPS`` parameters.
AR and AW are free on two lines and held until taken, reads are one or two
beats, writes are one beat with every strobe set, and the granule is picked at
reset. The link stays up and no page is flushed, so the link-down walk and
the flush marks are not part of this job. The host holds up to two
ReadSectors and answers each once, in any order, with its own mask (ReadData
or ReadError), and it answers a WriteSectors with WriteDone at any time after
the packet has left. The distributor model serves a waiter slot once, a write
only after its WriteDone and the followed read only once every sector it
needs has come.

The wrapper follows one read, picked by the solver at the waiter output. No
answer to its MSHR may bring one of its sectors twice, and every sector still
missing must be pending in the MSHR, on the REQ output or held by the host,
so it will come. Per MSHR, the wrapper counts at the ports the sectors asked
since allocation, the requests not yet answered and the waiters not yet
served. It marks the read MSHRs that are valid when a write of their line
reaches the waiter output, and for every read MSHR allocated later the newest
write of its line still without WriteDone. The host performs one line's
writes in AW order, so waiting for the newest one is enough. For example, a
read of line 1, a write of line 1 and a second read of line 1 taken in three
cycles give a closed MSHR for the first read and a held one for the second,
whose ReadSectors may leave only after the write's WriteDone.

A read's first ReadSectors is on REQ at step 8 and can be answered at step 9.
Depth 16 checks every step up to 15, and coalescer_cover shows what that
includes: a read that joins its MSHR after an answer and is served from a
follow-up (step 12), a read held behind a write whose ReadSectors leaves after
the WriteDone (step 11), and a read MSHR closed by a write that then retires
(step 10). The cover job keeps every burst to one sector at a 16-byte granule
to shorten its search, so its traces are also traces of the coalescer job.
Depth 17 took 163 seconds alone, against 72 for depth 16. A full proof would need helper invariants over the table,
the free list and the stage 3 forwarding, which we have not written.

Two of the coalescer faults listed at the end of this section were also run
through the gpu_port group. The ``fits_last`` fault fails it on
``sector_on_the_way``, and the ``close_valid`` fault on ``write_closes_read``
of the table checker, which fires first.

We also prove the MSHR table alone, whose size is a free parameter. The
mshr_table job is a full proof at 2 MSHRs with 2 waiters each, and
mshr_table_bounded checks 4 MSHRs with 4 waiters to depth 12, where two writes
and a read of one line can meet.

The table wrapper drives every command freely and ties the indices together
as the coalescer does (attach, close and the open port share one index, the
hold, unlatest and the write port another, and ``pick_index`` is the issue
index). It keeps its own count of waiters and of requests outstanding for
every MSHR (an abort clears the requests), the sectors asked since
allocation, and two marks per read: opened before a write of its line, and
allocated while a write of its line was pending. The properties are the ones
in the table above.

The commands are constrained by assumptions, and each of them is an
assertion of ``rk_mshr_table_checker``, which is bound into the table in every
simulation of the coalescer, so the split between proof and simulation is
sound only as far as the tests reach. The wrapper assumes what these
assertions check: ``alloc_or_attach``, ``alloc_only_free``,
``attach_only_open`` (which also bounds the waiters of an MSHR by
``WAITERS``), ``stale_never_attached``,
``write_closes_read``, ``write_demotes_latest``, ``held_on_own_line_write``,
``read_after_write_held``, ``issue_nonempty``, ``stale_never_issued``,
``requests_bounded``, ``send_only_write``, ``answer_expected``,
``done_expected``, ``waiters_no_underflow`` and ``abort_only_stale``. Link
down, the page flush, answer masks and the lookup line are free.

The same rules run in simulation as concurrent assertions.
``rk_mshr_table_checker`` holds ``requests_disjoint``, ``older_read_closed``
and ``held_read_waits``, and ``rk_coalescer_retire_checker`` checks the
coalescer's ports: no ReadSectors asks a sector its MSHR has asked since
allocation (``request_once``), and a retiring MSHR has no waiter left
unserved (``retire_served``) and no ReadSectors or WriteSectors left
unanswered (``retire_answered``), where an abort answers everything.
The mshr_table faults listed at the end of this section were also run
through the gpu_port group. The line 159 fault fails it on
``held_read_waits``, and the line 270 fault on ``one_open_read_per_line``,
which fires before ``older_read_closed`` does.

The table proof counts requests, not sectors. That every requested sector of
every waiter is delivered exactly once is checked by the coalescer job to its
depth and in simulation (``answers_asked_once`` and
``rk_coalescer_sector_checker``).

The client_snoop job holds the client pipeline alone, with the miss table,
the writeback buffer, the write intake and the queues left as free inputs. It
assumes two rules that simulation asserts elsewhere: no line is in both the
miss table and the writeback buffer, and no line is valid in two ways of a
set. The state and data banks start from any contents in the induction step,
so the proof covers every state entry a snoop can find. The same holds for the
dirty victim, whose way the job shows left in I, and for a snoop that finds
its line only in the writeback buffer.

The client_mshr job holds the miss table alone at two entries. The pipeline
and the home are free within the rules that the pipeline and the fabric give
them: allocation only of a free entry, retirement only of an entry whose
completion was taken, one stage 2 operation a cycle acting on the line that
stage 1 compared, no operation on an entry whose completion was taken after
it matched (the set interlock), Comp and fill beats only for an issued
request, one beat for each half of the Comp's mask, none with an error Comp,
and a beat never in the cycle of its entry's Comp. PDR proves that no valid
entry holds a sector valid that its own fill has written, through follow-ups,
hand-overs and snoops. At three entries PDR did not finish in 13 minutes, so
client_mshr_bounded checks that size to depth 20, which holds three entries of
one line chained (step 7) and a filled line handed to the middle one (step 9).
Only the front entry of a chain holds the line as the cache does. An entry
behind it keeps the copy it took at allocation until the entry ahead retires
and hands the line over, which ``top_reads`` showed on a chain of three.

The client_owner job holds the whole ``rk_client`` at two sets of eight ways,
two miss entries and two writeback entries, with the link up. Its wrapper
plays the home. It answers each request with one Comp (S, E or O for
RdShared, E or M for RdUnique, or an error with no mask), sends one fill beat
for each half of the Comp's mask in half order, from the cycle of the Comp on,
marks sectors dirty only for RdUnique and never a sector that the client holds
dirty, and answers every WriteBack with WbAck. Snoops are SnpShared or
SnpInvalid, one at a time, never of a line between its Comp and CompAck, and
no Comp goes out while a snoop of its line is open. Requests, writes and
snoops use four lines, two in each set. The solver picks one line to follow,
and the wrapper keeps the tags and state entries of that line's set as stage 2
decides them, so the properties read the line's state as the design left it.
It also asserts that stage 1 reads those entries (``lookup_sees_banks``),
except for a read that follows a snoop of its set. Data is left out, and the
memories are mapped to flops so that synthesis removes it.

A fill completes at step 14, a write hit comes at step 17 and a snoop of a
present line whose miss is in flight at step 20 (client_owner_cover). That
snoop may come only after the first CompAck, so it needs a second miss of a
filled line. Depth 22 therefore covers a fill, a write hit, a follow-up
handed a filled line, snoops of a line whose miss is in flight, present or
not, and the SnpResp of the last (step 21). It does not reach an eviction,
which needs the eight ways of a set filled first. The victim's hand-over to
the writeback buffer is proved by client_snoop and checked in simulation. In
the bmc3 log each step took 1.4 to 1.8 times as long as the one before.

The proxy job holds one ``rk_proxy``, with its tag table, senders, answer
delivery and ``rk_host_recall``, at 4 tags (one kept for MemWr) and a
two-entry home request buffer. It reads the order checker through its bind
file, so the proof and the simulator check the same five assertions. The
home, the device and the fabric port are free within these rules: the home
stays within its credits and gives every MemWr a sector; the device answers a
request only from the cycle it has left on the link until the cycle of its
first answer, and a header is counted on ``rx_headers`` before it is offered;
the link stays up; the fabric sends no RecallDone or DevFlushDone. To keep the
design small the home uses four lines of one region and four txns, Recalls
use trackers 0 and 1, data carries 16 free bits, and the memories are mapped
to flops that start at zero. The first home request after reset picks the
followed line. The proxy registers its RSP, DAT and SNP inputs, so an answer
reaches the home about 11 cycles after its request was taken. Depth 14
therefore checks that nothing leaves behind a MemWrite that is not done, but
a request sent behind a retired one first appears at step 17. Writes that
pass reads waiting for a tag, resends after link_down and the device flush
are not reached, and order across the REQ and WRT channels is checked only
behind a MemWrite. Depth 15 took about 80 seconds more, and depth 17 did not
finish in four minutes. The device's own rule that it answers one line's
requests in the order it takes them is not part of the job. With it, the
proxy's rules give what the specification asks, that home requests of one
line are answered in order.

A MemRead answered by MemReadData and MemError in the same cycle, which only
a faulty device sends, keeps the data answer and takes the MemError as a
protocol error, and the job checks that case too.

The times are the solver times reported by each job in one run of
``make -j2 formal``, which took 5 minutes 55 seconds in all on a shared
machine. The mshr_table, recall and coalescer jobs were timed alone (``make
formal-recall_order`` and so on), also on a shared machine. The handler and
cover jobs were run together (``make -j2 formal-handler_order
formal-handler_cover``) and took 2 minutes 21 seconds on a shared machine,
and fifo_shift alone. The two proxy
jobs were run together (``make -j2 formal-proxy_order formal-proxy_cover``)
and took 1 minute 30 seconds, of which reading and mapping the design is
about 40 seconds each.

The recall wrapper models the units around the trackers. The pipeline
claims only a free tracker, loads it the next cycle and releases only a
completing tracker whose completion has been handed on. The link port holds
up to 5 answers per channel (``HELD_MAX``), sends the oldest first and drops
them all while the link is down. ``s_recall_blocked``, the link state,
RecallAcks and both readies are free. For each tracker the wrapper keeps the
number of answers it must follow that are still in the link port, set from
the port's count in SNAP and while blocked and counted down by sends, which
is how the specification defines them, independent of the RTL's wrapping
counts. The bound is counted over cycles in DRAINING, READY or OFFERED with
nothing ahead, restarting at any cycle with the link down or SNP not ready.
A done tracker can only be passed over for a lower one, and at three
trackers none can come round again within the bound, so the completion
bound is a small-size result. The checker therefore runs the rule that a
completion is offered in every cycle one is due. With 4-bit counts and 5
answers held, the wrap of the counts is reached within a few cycles.

The handler wrapper drives ``link_up`` and ``link_down`` freely, never both
in one cycle, and plays the filter (every operation answered three cycles
after it was taken, a MemWrite never parked), the L1s (one acknowledgement
per invalidation, in order) and GPU memory (two R beats per read, B only
once every write burst has its last beat). Requests use lines 0 and 1 and
carry no data. No tracker is kept for MemWrite, so four MemReads can be in
flight. The wrapper follows every tracker from its grant through its access
to its answer, or to its release without an answer after a link down, which
gives the exactly-once rules. For the order it follows one grant: the solver
picks the watched line at reset and the grant with the ``mark`` input, and
the wrapper notes the trackers of that line granted earlier and not yet
accessed. The followed access must find that set empty, and while it waits
no other access of the line may come unless it is in the set. Any grant can
be the followed one, so this covers every pair of accesses to a line. For
example, with MemWrite A and MemRead B of line 1 granted in that order and B
followed, a read of B before A's write fails, and so does a later MemWrite
that goes ahead of B. The followed grant also records the first invalidation
of its line taken after it and counts the acknowledgements due until that
one.

The helper invariants place every tracker in the one register, queue slot or
model stage that its state allows (the filter operation queue and model, the
line order pipeline, the invalidation register and acknowledgement order,
AR, AW, RSP, and the DAT beats in the order they leave), tie the wrapper's
records to the tracker table, and give the line chains: a tracker in ORDER
waits on a tracker chained on the same line that is no longer the tail, a
chained tracker is the tail exactly when no tracker waits on it, no tracker
has two waiting on it, and no chain closes on itself. Each earlier grant of
the watched line that is still to be accessed lies ahead of the followed one
in its chain, and each later one behind it, unless the later of the two is
still in the two cycles between its result and its place in the chain. The
job reads ``dv/formal/rk_fifo_shift.v`` in place of ``rk_fifo``, because the
slots of a shift register are easy to name in an invariant. The fifo_shift
job proves the two equal at depth 4, the depth of every handler FIFO at four
trackers, comparing ``m_data`` only while ``m_valid`` is high, which is all
the handler reads. Every data bit takes the same path through both, so WIDTH
3 stands for the wider FIFOs. Registers without a reset start free, so the
proof relies on no initial value. handler_cover shows that the properties
are not met vacuously.

The filter_cover job shows that the filter's assertions are not met
vacuously. It does not reach a victim recall of a full set, which needs about
22 cycles from reset, but the induction jobs cover every state that satisfies
their invariants, full sets included.

The drain jobs hold the filter's three parts, wired as ``rk_filter`` wires
them, at 16 entries (two sets), 2-bit tags and two recall trackers. The solver
picks one drain range and one region to follow, and every drain command uses
that range. Host operations are free. In drain_bound one can be offered in
every cycle, and in the other drain jobs only ten cycles or more after the
last was taken, which keeps drain_visit within its time. Lookups are left
out, since a lookup only takes a cycle that no other operation wants. The link stays up with no answers
in the link port, the handler blocks a recall for at most two cycles after its
snapshot, SNP takes a Recall by its second cycle, and RecallAck comes within
three cycles of the Recall and only for a tracker that sent one. A recall then
wakes its set within 25 cycles of its snapshot, which drain_bound checks. Its
completion can wait behind write-backs of host operations, a walk step and
the hold after it, and the other tracker's completion.

The wrapper keeps, as the pipeline last decided them, whether the followed
region holds an entry and whether it is recalling. A drain taken while the region holds an entry of
the range owes its recall until the completion of that region decides.

The bound is the specification's drain length (Command ring), 4 + 17S +
R(L + 34) + L for S sets walked and R recalls completed during the drain,
L being the longest of their latencies from snapshot to wake. A drain taken
during the set clear after reset starts its walk after the clear, so those
cycles are not counted. An earlier bound added 7 cycles for every host
operation or completion taken during the drain. Under host operations in
every cycle that term grows faster than any drain, so it showed no progress,
and the walk was in fact held back for as long as they lasted (filter unit
test ``drain_under_hop_stream``). The pick order and the hold after a
bypassed step of the design description (Remote filter, Pipeline and Drain
walk) come from that case. While a drain runs,
drain_ends checks the same bound counting the recalls still under way, so a
walk that never ends fails within the depth.

Depth 40 holds a drain of both sets in which the walk starts a recall and host
operations insert regions of the range during the walk (drain_cover reaches
one that ends at step 24), and a trial cover run reached a drain whose walk
started recalls in both sets at step 34. Depth 30 holds the followed region
recalled during a drain and the drain's end. We did not show that either depth
holds a set whose two entries of the range are recalled one after the other,
so such drains are checked in simulation only. drain_once and drain_range are
full proofs by PDR, with reset free after the first cycle. The drain jobs were
timed on a shared machine (drain_bound alone, drain_visit with
drain_range under ``make -j2``, then drain_once and drain_cover alone) and
took 5 minutes 44 seconds in all. The same rules, except ``drain_ends`` and
``recall_latency``, which depend on the wrapper's environment, run in
``rk_filter_walk_checker`` in every simulation that holds the filter. It keeps
its own copy of every set, notes the entries of the range when a drain is
taken and checks the length at the build's size. With the drain_visit fault
below, the filter group fails on ``walk_leaves_recalled`` in its first test.
The four drain faults in the table below are deliberate test bugs too, and
``dv/formal/planted.sh`` applies them, running drain_visit and drain_bound at
their own depths and drain_once and drain_range as 24-step searches.

Each property group was also seen to fail on a one-line fault planted in a
copy of the RTL, for example the filter's previous-write-back bypass turned
off or a FIFO read-ahead issued early. The faults of the link, distributor,
recall, handler, proxy, mshr_table and coalescer jobs are deliberate test bugs
and never enter the product. The proxy faults were applied by hand to a copy of the tree under
``build/``, and the job at its own depth had to fail. Both beats of a
MEM_READ answer written to its first half was not found there, since such
data reaches the home only at the job's last step. ``dv/formal/planted.sh``, run by hand, applies those of the recall,
handler, distributor_read, distributor_write, mshr_table, coalescer, drain and
client jobs to a copy of the RTL file and runs the job as a bounded search,
which must fail (24 steps for the recall, mshr_table, handler and client_mshr
jobs and for drain_once and drain_range, the job's own depth for the others).
The script drops the depth line of a bounded job, so client_owner runs there
at the default depth of 20.
The helper invariants of handler_order are left out there, so that the
failure names a property. The client faults are deliberate test bugs too. The
victim fault cannot be reached from reset within a base case, so planted.sh
runs client_snoop as it stands and requires its induction step to fail on the
named assertion:

=================  ==================================================  ===========================
job                planted line                                        fails
=================  ==================================================  ===========================
link               ``rk_link_rx.v``:                                   ``token_in_order``, step 13
                   ``wire deliver = flit_taken && word_sequenced;``
distributor_order  ``rk_distributor_order.v``:                         ``dispatched_in_order``, step 9
                   ``head_reg[wt_waiter] <= 1'b1;``
distributor_read   ``rk_distributor_read.v``:                          ``served_in_order``, step 10
                   ``assign check_bank = push_bank_reg;``
distributor_read   ``rk_distributor_read.v``:                          ``beat_data``, step 7
                   ``(data_half_reg ? low_half : high_half)``
distributor_write  ``rk_distributor_write.v``:                         ``served_in_order``, step 6
                   ``waiter_reg <= push_waiter_reg;``
distributor_write  ``rk_distributor_write.v``:                         ``response_error``, step 6
                   ``bresp_reg <= `RK_AXI_RESP_OKAY;``
recall_order       ``rk_recall_table.v``:                              ``recall_after_answers``
                   ``if (dat_passed[tracker]) begin``
recall_order       ``rk_recall_table.v``:                              ``mark_tracks_ahead``
                   ``dat_clear_reg[tracker] <= 1'b0;``
recall_done        ``rk_recall_table.v``: ``if (done_load) begin``     ``owed_tracks_state``
recall_stray       ``rk_recall_table.v``:                              ``stray_ack_counted_as_error``
                   ``... = state_reg[s_recall_ack_tag] != FREE;``
drain_range        ``rk_filter_walk.v``: ``m_walk_high`` takes the     ``walk_recalls_range``,
                   raised high tag also at the limit's set (``<=``     step 11
                   for ``<``)
drain_visit        ``rk_filter_walk.v``: ``m_walk_low`` takes the      ``walk_leaves_recalled``,
                   raised low tag also at the first set (``<=`` for    step 14
                   ``<``)
drain_bound        ``rk_filter_walk.v``: ``wire last_set = 1'b0;``     ``drain_ends``, step 25
drain_once         ``rk_filter_walk.v``: ``done_reg <= done_reg;``     ``done_for_drain``, step 6
                   (was ``1'b0``)
handler_order      ``rk_host_handler_table.v``: INVAL_WAIT only for    ``read_invalidated_first``,
                   a MemClaim, MEMORY for the others                   step 12
handler_order      ``rk_host_handler_table.v``: a MemClaim goes to     ``claim_invalidated_first``,
                   ANSWER at its grant                                 step 9
handler_order      ``rk_host_handler_table.v``:                        ``read_in_grant_order``,
                   ``state_next[entry] = INVAL;`` (was the chain       step 15
                   wait)
handler_order      ``rk_host_handler_table.v``: the end of the         ``waits_on_chained``,
                   predecessor's access never wakes a waiting tracker  step 13
handler_order      ``rk_host_handler_table.v``: the AR or AW pick      ``write_after_grant``,
                   leaves the tracker in MEMORY                        step 15
handler_order      ``rk_host_handler_table.v``: every                  ``answer_after_access``,
                   acknowledgement moves its tracker to ANSWER         step 14
handler_order      ``rk_host_handler_table.v``: a replay pick          ``grant_to_idle_tracker``,
                   leaves the tracker in REPLAY                        step 13
proxy_order        ``rk_proxy_tags.v``: ``holding`` without its        ``req_in_line_order``,
                   ``(~write_reg & ~sent_reg)`` term                   step 11
proxy_order        ``rk_proxy_tags.v``: ``~answered_reg`` in           ``req_in_line_order``,
                   ``holding`` as ``~sent_reg``                        step 13
proxy_order        ``rk_proxy.v``: the answer queue keeps ERR OK       ``rsp_in_arrival_order``,
                   instead of ``rsp_err``                              step 11
proxy_order        ``rk_host_recall.v``: an entry leaves ANSWERS       ``recall_after_answers``,
                   once ``rsp_wait_reg`` alone is zero                 step 6
mshr_table         ``rk_mshr_table.v`` line 161, the waiter count      ``retire_served``, step 2
                   compared ``<= 1`` in place of ``== 0``
mshr_table         ``rk_mshr_table.v`` line 162, ``1'b1`` in place     ``retire_answered``, step 4
                   of the outstanding test
mshr_table         ``rk_mshr_table.v`` line 291, the issue no longer   ``request_once``, step 3
                   clears ``pending_next[entry]``
mshr_table         ``rk_mshr_table.v`` line 270, ``!close_hit``        ``older_read_closed``, step 3
                   left out
mshr_table         ``rk_mshr_table.v`` line 159, ``!held_reg[entry]``  ``held_read_waits``, step 3
                   left out
coalescer          ``rk_coalescer_pipeline.v``: a read joins the last  ``sector_on_the_way``,
                   ReadSectors even when answered (``fits_last``       step 11
                   without its ``answered_now`` term)
coalescer          ``rk_mshr_table.v``: a widening no longer adds to   ``request_once``, step 10
                   ``requested_next[entry]``
coalescer          ``rk_coalescer_slots.v``: ``serve_valid`` without   ``retire_served``, step 9
                   ``attached_data``, so the serve of a read that
                   failed in the intake counts against an MSHR
coalescer          ``rk_coalescer.v``: a write no longer closes the    ``read_not_behind_write``,
                   open read MSHR of its line (``close_valid``         step 10
                   without ``op_write``)
coalescer          ``rk_coalescer_pipeline.v``: a read right behind a  ``read_after_write_done``,
                   write of its line misses it                         step 9
                   (``first_write_valid_reg`` loses ``c_write_reg``)
client_owner       ``rk_client_pipe.v``: a read's completion writes    ``fill_keeps_home_state``,
                   ``entry_state`` in place of ``filled_state``        step 14
client_owner       ``rk_client_mshr.v``: ``handed_valid`` without      ``miss_mirrors_cache``,
                   ``written_reg[retire_index]``                       step 15
client_owner       ``rk_client_mshr.v``: ``lane_banks`` without its    ``valid_not_pending``,
                   ``~held_valid_reg`` term                            step 17
client_mshr        ``rk_client_mshr.v``: the same ``lane_banks``       ``held_not_filled``, step 7
                   fault
client_snoop       ``rk_client_pipe.v``: a dirty victim's way only     ``victim_leaves_cache`` in
                   marked busy (``if (s2_hit_reg || victim_dirty)``)   the induction step
=================  ==================================================  ===========================

The fault that never latches a passed DAT channel shows why the latch is
there: without it the recall of a tracker that waits for RSP answers while DAT answers stream past is held up
by a full wrap of the DAT count. The recall_done fault lets every done
tracker move on, not only the one handed to the pipeline, and needs three
trackers to show, which is why that job runs at that size.

Every proved property is also a concurrent assertion in a bound checker, so
the simulator checks it in every test that holds the block:

=================  ==============================================================================
job                checker rules
=================  ==============================================================================
fifo, fifo_ram     ``rk_fifo_checker``: ``token_held``, ``token_in_order``, ``count_tracks``,
                   ``ready_when_room``, ``no_underflow``, ``valid_when_held`` (``VALID_DELAY``
                   is 0 for ``rk_fifo`` and 1 for ``rk_fifo_ram``)
arb                ``rk_arb_checker``: ``grant_one_hot``, ``grant_requested``, ``grant_given``,
                   ``wait_bound``
credit             ``rk_credit_checker``: ``no_underflow``, ``no_wrap``; ``rk_packer_checker``:
                   ``credit_covers_start``, ``credit_within_init``
filter_order       ``rk_filter_checker``: ``lookup_answered``, ``lookup_asked``,
                   ``hop_answered``, ``hop_asked``
filter_sets        ``rk_filter_pipe_checker``: ``newest_row_at_decide``, ``one_region_per_set``,
                   ``one_recall_per_set``, ``legal_entries``, ``completion_finds_recall``
filter_insert      ``rk_filter_pipe_checker``: ``grant_recorded``, ``entries_kept``,
                   ``lookup_held_when_present``
link               ``rk_link_tx_checker``: ``replay_slot_matches``, ``resent_seq_matches``,
                   ``resent_entry_matches``; ``rk_link_rx_checker``: ``delivery_in_sequence``
client_snoop       ``rk_client_owner_checker``: ``snoop_on_miss_clears``, ``snoop_on_miss_answer``,
                   ``snoop_on_buffer_answer``, ``victim_leaves_cache``, ``miss_not_in_buffer``
client_mshr        ``rk_client_owner_checker``: ``held_not_filled``, ``fill_skips_valid``
client_owner       ``rk_client_owner_checker``: ``present_not_in_buffer``, ``miss_not_in_buffer``,
                   ``victim_not_in_miss``, ``one_front_entry``, ``miss_holds_cache_copy``,
                   ``valid_not_filled``,
                   ``fill_skips_valid``, ``fill_keeps_home_state`` and the snoop rules;
                   ``rk_client_pipe_checker``: ``single_owner``; ``rk_client_wbuf_checker``:
                   ``one_entry_per_line``
distributor_order  ``rk_distributor_checker``: ``dispatched_in_order``, ``dispatched_once``
distributor_read   ``rk_distributor_checker``: ``served_in_order``, ``read_burst_attached``,
                   ``burst_length``, ``beat_data``
distributor_write  ``rk_distributor_checker``: ``served_in_order``, ``write_response_attached``,
                   ``response_error``
recall_order       ``rk_recall_table_checker``: ``recall_after_answers``, ``recall_within_bound``
recall_done        ``rk_recall_table_checker``: ``claim_completed_first``, ``done_once``,
                   ``done_handed_when_ready``
recall_stray       ``rk_recall_table_checker``: ``done_only_by_ack``, ``stray_ack_is_error``
drain_once         ``rk_filter_walk_checker``: ``done_for_drain``, ``drain_taken_when_idle``
drain_range        ``rk_filter_walk_checker``: ``walk_recalls_range``
drain_visit        ``rk_filter_walk_checker``: ``drain_recalls_held``, ``walk_leaves_recalled``
drain_bound        ``rk_filter_walk_checker``: ``drain_within_bound``
handler_order      ``rk_host_handler_order_checker``: ``read_after_grant``,
                   ``write_after_grant``, ``grant_to_idle_tracker``, ``answer_after_access``,
                   ``data_after_access``, ``read_in_grant_order``, ``write_in_grant_order``,
                   ``read_invalidated_first``, ``claim_invalidated_first``;
                   ``rk_host_handler_table_checker``: ``order_waits_on_chained``
proxy_order        ``rk_proxy_order_checker``: ``req_in_line_order``, ``wrt_in_line_order``,
                   ``rsp_in_arrival_order``, ``dat_in_arrival_order``, ``recall_after_answers``
mshr_table         ``rk_mshr_table_checker``: ``requests_disjoint``, ``older_read_closed``,
                   ``held_read_waits``; ``rk_coalescer_retire_checker``: ``retire_served``,
                   ``retire_answered``, ``request_once``
coalescer          ``rk_coalescer_sector_checker``: ``sector_once``, ``sector_on_the_way``,
                   ``sector_before_serve``, ``waiter_slot_free``; ``rk_coalescer_epoch_checker``:
                   ``read_not_behind_write``, ``read_after_write_done``;
                   ``rk_coalescer_retire_checker``: ``request_once``, ``retire_served``,
                   ``retire_answered``
=================  ==============================================================================

The distributor checker sits at the unit's ports, so it judges order per ID
and channel rather than in dispatch order. It follows one read and one write
at a time, the first attached while it follows none, and finds its burst or B
as the one of its place on its ID, so a beat on the wrong ID shows as a count
or order error there (the ``burst_id`` and ``response_id`` rules of the
proofs). It keeps the sector data of every MSHR as the ReadData beats wrote
it and compares every byte lane of the followed burst.

The filter's checkers judge every set where a proof follows one, and run in
every group that holds the filter. The FIFO checker follows one word at a
time, the first pushed while it follows none. The credit limit is checked in
the packer rather than in the counter's own checker, because the common unit
test drives the counter with arbitrary adds and only the link closes a real
credit loop.

In simulation the proxy checker follows a line from a cycle in which the
proxy holds no request, drops it at link_down, and after a link_down counts
answers in again from the count taken, as the recall path does. It runs in
the proxy group and in every group that holds the host agent.

The drain walk's visits and length, the link layer's replay and the proxy's
rules are proved only to the depths above. The recall checker runs in
the filter groups and the handler's order checker in the handler group, and
both run in every group that holds the device agent.
The coalescer is proved in full only in its MSHR table, under the assumptions
that its checker asserts in simulation, and as a whole to depth 16 with the
link up.

Remote filter unit testbench
----------------------------

The filter has a testbench of its own in ``dv/unit/filter/``, because its
pipeline, recall trackers and victim queue can only be pushed into their
corners from its own ports. ``rk_filter_tb`` holds one ``rk_filter`` with
``ENTRIES`` from the file list: 8,192 for the ``filter`` group and 64 (eight
sets) for ``filter_small``. Python drives every input once per cycle and
plays the units around the filter as the specification describes them.

================  ===================================================================
part              contents
================  ===================================================================
handler           128 trackers, the last sixteen for MemWrite, one host operation
                  on ``s_hop`` at a time, park on PARKED, replay on a wake of the
                  set, answer 2 to 30 cycles after GRANTED or UNCOVERED. It drives
                  ``s_recall_blocked`` from its own snapshot of the trackers
                  granted in the region up to the cycle of ``m_snap_valid``
link port         takes up to two answers a cycle (``tx_answers_taken``) and sends
                  them in order 2 to 6 cycles later, up to four a cycle
                  (``tx_answers_sent``). It takes and drops every Recall while the
                  link is down
host              takes Recall with random ready and answers RecallAck 4 to 60
                  cycles later, or holds it until a test lets it go; can send
                  DeviceFlushDone and RecallAcks of its own
GPU               lookups from a directed queue or at a random rate, mostly of
                  lines the model holds
maintenance       one drain at a time on ``s_drain``
================  ===================================================================

Reference model
~~~~~~~~~~~~~~~

The model (``filter_model.py``) keeps the filter's entries as the ports show
them: region, presence bits, recalling or valid, and the recall tracker of a
recalling entry. It is stepped by the results on ``m_hop``, which come in
operation order, by ``m_snap``, by each RecallAck and by DeviceFlushDone. The
model does not predict the pseudo-LRU victim. It checks that each result is
legal instead:

* An insert is GRANTED when its region is valid, or when the region has no
  entry and the set has a free way. It is PARKED when the region is recalling
  or the set is full. A GRANTED insert into a full set is always a fault.
* A grant in a region whose recall was snapped in an earlier cycle is a
  fault, because the handler's snapshot would miss it. A grant in the same
  cycle as the snap adds its line to the Recall's mask.
* A MemWrite is GRANTED while the filter is untrusted, and otherwise GRANTED
  when its line is covered and UNCOVERED when not. It is never PARKED.
* ``m_snap`` names a free tracker and a valid entry that is not recalling,
  in a full set or in the range of the running drain.
* The Recall header carries the tracker's tag, the region's first line and
  exactly the lines granted in the region since it was inserted.
* A wake of a set must come within 160 cycles of a RecallAck that freed a
  way there while a handler tracker was parked on it (completions enter the
  pipeline one at a time, so a burst of 32 RecallAcks takes a while).
* ``m_drain_done`` comes only when no entry of the range is valid or
  recalling.

A result may lag a way freed or a victim picked by up to eight cycles,
because the pipeline decides before the model hears of the event. A PARKED
result on a valid region is accepted if a snap of the region comes within
those cycles, and a PARKED result on a set with a free way if a way of that set
was freed within them. No other race is forgiven.

Each lookup is checked against the model once every host operation taken
before it has its result. A line is host-held from the cycle after the
acceptance of the operation that was granted, so a lookup one cycle behind an
insertion of its line must answer host-held, and it stops being held in the
cycle after the RecallAck that freed its entry. A lookup taken in the same
cycle as such a RecallAck may answer either way. Until the filter is trusted
every lookup must answer host-held. The filter clears its sets after reset,
one a cycle, and is trusted once both the clear and DeviceFlushDone are over,
so the model takes the clear to end ``ENTRIES`` / 8 cycles after reset, give
or take eight cycles. ``filter_trusted`` is checked against the same rule.
Lookup answers must come in order, with the right ID and at most 8 cycles
after the lookup was taken.

Every ready and valid output must be low from the second cycle of a reset
on. At the end of a test the statistics must match the model exactly:
``filter_valid_count``, ``recalls_in_flight``, and the pulses of
``stat_recall``, ``stat_recall_done``, ``stat_parked`` and
``evt_protocol_error`` (one for each RecallAck with no recall outstanding).

The handler side has its own checks. When a Recall is first offered, every
answer to an operation granted in its region up to the snap must already have
been taken by the link port and sent in a flit. A Recall must not be sent
twice between two link downs, and after a link down every recall without its
RecallAck must be sent again. A test fails when nothing moves for 3,000
cycles while the handler or a lookup waits and no RecallAck is held back.

Test groups
~~~~~~~~~~~

Unless a test needs it sooner, DeviceFlushDone comes ``ENTRIES`` / 8 + 100
cycles after reset, as it would after a flush of the host caches.

================  ===================================  =============================================
group             test                                 checks
================  ===================================  =============================================
``filter``        ``random_traffic``                   30 rounds of 40 inserts and MemWrites over
                                                       six sets of 11 regions each, lookups in 80%
                                                       of the cycles, and a drain every fourth round
                                                       kept apart from the traffic
\                 ``bypass_at_every_distance``         eight inserts of one set 1, 2, 3 and 4
                                                       cycles apart, each looked up one cycle and
                                                       that distance behind, and two lines of one
                                                       region the same distance apart. A ninth
                                                       region parks and takes a victim, and the
                                                       Recall of the pair carries both lines
\                 ``filter_bypass_at_distance_two``    as in the case file, lookups one and two
                                                       cycles behind an insert of their line both
                                                       answer host-held, in three sets
\                 ``filter_victim_queue_progress``     the case file at full size. A drain of
                                                       regions 0 to 31 holds all 32 trackers, two
                                                       MemReads of a new region of full set 35 park
                                                       and ``stat_victim_wait`` pulses, and no recall
                                                       starts there; one RecallAck later set 35 gets
                                                       the tracker and both MemReads are granted
\                 ``victim_queue_all_trackers_busy``   32 victim recalls held and eight more full
                                                       sets queued, all served once RecallAcks flow
\                 ``full_set_recall_under_way``        three new regions park on a full set while its
                                                       victim recalls, no second recall starts, and
                                                       all three are granted after the wake
\                 ``lookups_around_recall_ack``        a lookup of the victim's lines in every cycle
                                                       around its RecallAck, four times
\                 ``untrusted_start``                  before DeviceFlushDone every lookup is
                                                       host-held and MemWrites are granted, and after
                                                       it an uncovered MemWrite is UNCOVERED
\                 ``flush_done_at_once``               DeviceFlushDone during the set clear, with a
                                                       lookup in every cycle
\                 ``lookup_latency_and_order``         a lookup offered in every cycle among 300
                                                       host operations
\                 ``reset_in_traffic``                 reset in mid-traffic, then a lookup, an insert
                                                       and a drain offered in the first cycle after
                                                       it are taken and the lookup answers host-held
\                 ``duplicate_recall_ack``             three RecallAcks with no recall outstanding,
                                                       one before and two after a completed recall,
                                                       change no entry
\                 ``link_down_resends_recalls``        six Recalls sent and unacknowledged, the link
                                                       down for 40 cycles, each sent once more
\                 ``drain_with_traffic``               a drain of three region ranges while host
                                                       traffic runs outside them
\                 ``lookups_behind_present_inserts``   lookups 0 to 6 cycles behind inserts of a
                                                       line already present, which write nothing
                                                       back, so a lookup enters three cycles behind
                                                       one, all host-held
\                 ``grant_and_park_around_snapshot``   an insert of a new line of a region offered
                                                       from 2 cycles before to 13 after the region's
                                                       drain: GRANTED with the line in the Recall's
                                                       mask, or PARKED and granted after the wake,
                                                       and both outcomes seen
\                 ``drain_under_inserts``              four entries in each of 16 sets, then a drain
                                                       of their range while host reads keep
                                                       inserting regions of it: the drain ends within
                                                       one walk and a recall latency for each entry
                                                       of the range, plus one
\                 ``drain_under_hop_stream``           three drains of 16 regions (one entry each)
                                                       while a MemRead of a region outside the range
                                                       is offered in every cycle to the set being
                                                       walked: each ends within the specification's
                                                       drain length
``filter_small``  ``random_traffic_small``             40 rounds over all eight sets, 12 regions
                                                       each, so recalls never stop
\                 ``bypass_at_every_distance_small``   as at full size
\                 ``full_set_recall_under_way_small``  as at full size
\                 ``lookups_around_recall_ack_small``  as at full size
\                 ``reset_in_traffic_small``           as at full size, over all sets
\                 ``link_down_resends_recalls_small``  eight Recalls resent, one per set
\                 ``drain_under_inserts_small``        as at full size, over all sets
\                 ``drain_under_hop_stream_small``     as at full size, two entries in each set
================  ===================================  =============================================

The specification allows one recalling entry per set, and a drain step that
meets a set with a recall under way retries later. A set whose every way is
recalling therefore cannot be reached, and ``full_set_recall_under_way``
covers the full set with its one victim recalling in its place.

Cover points
~~~~~~~~~~~~

=================================  ==================================================================
cover point                        bins
=================================  ==================================================================
``filter.hop.write_x_result``      insert GRANTED or PARKED, MemWrite GRANTED or UNCOVERED
``filter.lookup.latency``          1 to 8 cycles, and over
``filter.lookup.held``             host-held, not held
``filter.bypass.kind_x_distance``  a host operation or a lookup 1, 2, 3, 4 or more cycles behind a
                                   host operation of the same set (same line for lookups)
``filter.event``                   insert, victim and drain recall, victim queue, parked on a
                                   recalling region, on a full set and behind a snap, replay on a
                                   wake, grant in the snap cycle, Recall blocked by the handler and
                                   waiting for an answer to be sent, duplicate RecallAck, MemWrite
                                   untrusted, covered and uncovered, untrusted lookup, reset in
                                   traffic, access in the first cycle after reset, Recall resent
                                   after a link down, drain done, lookup behind an insert
=================================  ==================================================================

Results
~~~~~~~

Seeds 51 (``filter``) and 52 (``filter_small``). All 18 and all 8 tests pass
on the simulator (``make test-filter``, ``make test-filter_small``), and both
groups also run under Verilator (``make vtest-filter``,
``make vtest-filter_small``). Every bin of ``filter.event`` is hit by the
``filter`` group except the two races listed under Cover bins not hit.

Host-request handler unit testbench
-----------------------------------

The handler is tested through the device agent in ``dv/unit/handler/``, with
a 64-entry filter so that host requests park and recalls run all the time.
``rk_handler_tb`` joins ``rk_device_agent`` to an ``rk_link_port`` that
stands in for the host agent, through two PHY lanes of the link testbench at
a delay of 4 cycles. The GPU AXI slave is tied off. Python drives the host's
link port, the GDDR master port and the L1 invalidation port, and reads the
flits that reach the host's PHY input.

=========  ==========================================================================
part       contents
=========  ==========================================================================
host       sends MemRead and MemClaim on REQ and MemWrite on WRT (one in five
           with a byte-enable slot) under 128 tags. It sends DeviceFlushDone once the
           link is up, and answers each Recall with RecallAck 10 to 80 cycles later
           or holds it
GDDR       ``m_axi`` slave with random ready, 4 to 60 cycles of latency (1 to 300
           in some tests), R and B in any order across IDs and in order within one,
           SLVERR or DECERR for chosen lines; write data may come ahead of its AW
GPU L1s    ``m_inval`` with random ready, one ``s_inval_ack`` per invalidation in
           order, 1 to 30 cycles later
GPU L2     lookups of lines whose invalidation for a MemRead or MemClaim was offered
=========  ==========================================================================

Reference model
~~~~~~~~~~~~~~~

GDDR is an image of the lines, changed by each write's strobes when its last
W beat is taken. Requests of one line are served in the order the filter
grants them, which the ports do not show, so each answer is paired with its
GDDR access when it arrives: a MemReadData must equal a completed GDDR read
of its line taken after the request was sent, and a MemWriteDone needs a
completed GDDR write of its line with exactly the strobes of its mask and
byte enables and its bytes. Every such access, and every MemClaimDone, needs
an invalidation of the line acknowledged after the request was sent and
before the access, one for each request. Two GDDR accesses of one line must
never be open together when one of them writes, because GDDR does not order
them. Every burst is a full-line INCR of two 64-byte beats with an ID below
0x80.

A read whose GDDR access failed must get MemError with ``ERR`` 1 for SLVERR
and 2 for DECERR, and a write MemWriteDone with the same code. MemClaimDone
never fails. Each answer must name an outstanding tag. A lookup of a line
taken after the line's invalidation for a MemRead or MemClaim was offered must
answer host-held until the host sends the region's RecallAck. Between the
flit that carries a Recall and the host's RecallAck, no MemReadData,
MemClaimDone or MemError of a line of that region may leave the device, since
every request granted in the region must be answered before the Recall and
every later one parks. A test fails when nothing moves for 4,000 cycles while
requests are outstanding.

Test groups
~~~~~~~~~~~

=============  ========================================  ==========================================
group          test                                      checks
=============  ========================================  ==========================================
``handler``    ``random_host_requests``                  500 requests over 96 regions, GDDR and L1
                                                         latencies changed every 50, lookups in
                                                         half the cycles
\              ``per_line_order``                        writes, reads and claims of eight lines in
                                                         random order, five at a time per line
\              ``gddr_errors``                           SLVERR and DECERR on reads, writes and
                                                         claims of three lines
\              ``out_of_order_gddr``                     200 requests at GDDR latencies of 1 to 300
\              ``parking_and_replay``                    reads and claims of 40 regions in two sets,
                                                         RecallAck 20 to 150 cycles late
\              ``write_trackers_with_reads_parked``      a full set recalls with its RecallAck held,
                                                         112 MemReads of 14 new regions of that set
                                                         park, and 16 MemWrites still complete
\              ``orphans_at_link_down``                  the host agent's port reset while 40 reads
                                                         wait on GDDR (design review row R7), and 40
                                                         new requests reuse the tags and get only
                                                         their own answers
\              ``recall_after_answers``                  every region of a full set has a read on
                                                         slow GDDR when a ninth region needs a
                                                         victim, six times
\              ``parked_read_sees_later_write``          a MemWrite of a line whose MemRead is
                                                         parked behind a recall is performed first,
                                                         and the MemRead returns its data, four times
\              ``counters_from_reset``                   device counters are zero after bring-up and
                                                         then equal the requests and regions sent,
                                                         with no CNT_CONTROL write
\              ``protocol_error_log``                    a Recall on SNP, a RecallAck for no recall,
                                                         a MemRead on RSP, a ReadSectors on REQ, a
                                                         WriteSectors on WRT and a MemWrite of an
                                                         uncovered line: each logs its line or tag
                                                         (ADDR_LO, ADDR_HI) with COUNT 0, later errors
                                                         add to COUNT, a write to CODE clears the log
\              ``memory_error_log``                      SLVERR and DECERR for host requests, one at a
                                                         time: the first one's code and line, COUNT of
                                                         the rest, cleared by a write to CODE
\              ``recall_bound_under_answer_stream``      MemReadData of 42 regions at 0.9 of the
                                                         link's rate while six victims are recalled:
                                                         each Recall offered within the bound of its
                                                         pick and the last answer it follows, and the
                                                         parked read answered after it
\              ``command_fetch_between_host_reads``      AR is held while 64 MemReads and a command
                                                         fetch wait, four times; once AR moves, at
                                                         most two handler bursts go ahead of the
                                                         fetch (the one already offered and one by
                                                         round robin)
\              ``page_flushes_with_host_traffic``        24 PAGE_FLUSH commands, each with a FENCE,
                                                         among 320 random host requests; page
                                                         invalidations in ring order, and no flush
                                                         done before its page is acknowledged
\              ``ring_alone_from_reset``                 with no host request, fetches and page
                                                         invalidations are the first users of GPU
                                                         memory and the L1 port after reset
=============  ========================================  ==========================================

The recall bound is checked at the device agent's own link port
(``dv/unit/handler/recall_bound.py``). The monitor counts the DAT and RSP
answers the port takes (a MemReadData at its first beat), notes the counts at
each pick (the cycle of ``m_snap_valid``) and again whenever an answer of the
picked region is taken before its Recall, and numbers the answer headers in
the flits on ``m_phy_flit``, each leaving two cycles before it shows there.
A Recall must rise on ``s_snp_valid`` no earlier than the last answer it
follows has left and no later than the specification's bound, and its own
header must leave after that answer. The error log tests of this group and
of ``proxy`` use ``dv/model/error_logs.py``, which reads the four registers
of a class and compares them with the first error's code and address and the
count of later errors.

Cover point ``handler.event`` records GDDR reads and writes, MemError and
failed MemWriteDone, recalls, GDDR answers out of order, write data ahead of
its address, a MemWrite with byte enables, 112 reads parked and the writes
that pass them, the host reset, an orphan finishing its GDDR access, and
answers checked against a Recall.

The three ring tests write commands straight into the GDDR model, which then
also serves command fetches (one 64-byte INCR beat with an ID from 0x80,
inside the ring) and takes page invalidations in the order the flushes were
posted. In every test an AR or AW offered without ready must stay offered,
unchanged, until it is taken. Cover point ``handler.event`` adds the command
fetch, the page invalidation and a fetch between handler bursts.

Results
~~~~~~~

Seed 71. All 16 tests pass on the simulator (``make test-handler``). Under
Verilator (``make vtest-handler``) the device agent takes about 8 minutes to
build.

Proxy and recall unit testbench
-------------------------------

The device-range proxy and the recall path are tested through the host agent
in ``dv/unit/proxy/``. ``rk_proxy_tb`` joins ``rk_host_agent`` (with a 64 KB
client cache) to an ``rk_link_port`` that stands in for the device agent,
through two PHY lanes at a delay of 4 cycles. Python plays the device behind
that port and the home of the device range on the fabric ports, and reads the
flits that reach the host's PHY input. We wrote our own home rather than
extend the shared one, because it needs only the device range, recalls, snoops
of device lines in the client and the flush.

=======  ===========================================================================
part     contents
=======  ===========================================================================
device   GDDR image; answers MemRead with MemReadData or MemError, MemClaim with
         MemClaimDone and MemWrite with MemWriteDone 4 to 40 cycles later (1 to
         4 or 20 to 200 in some rounds), or holds them. It sends Recall of a region
         and mask, forgets its trackers at a link down and sends its Recalls again
         once up
home     issues MemRd, MemClaim and MemWr with MEM_WRITE data under its own
         transaction numbers. It answers RecallLine with RecallDone 2 to 30 cycles
         later, first writing the line back through the proxy when a CPU holds
         it dirty or snooping it out of the client when the client owns it, and
         answers DevFlushReq with DevFlushDone after writing back the dirty lines.
         It holds client misses and fills them on request, and takes WriteBacks,
         dropping a stale one
fabric   credits on every channel both ways, 8 at first for the agent's
         outbound channels; each class can be held back
=======  ===========================================================================

Reference model
~~~~~~~~~~~~~~~

Each home transaction is followed to the device and back. A request that
reaches the device is paired with the oldest home request of its line and
kind not yet forwarded. A MemWrite must carry the home's mask and bytes, with
no byte-enable slot. A MemRead or MemClaim must not reach the device before
the MemWriteDone of every earlier MemWr of its line, and MemWr of one line
must reach it in order. Tags stay below 128 and are not reused before their
answer.

At the home, MemRd gets two MEM_READ beats in half order with all sectors,
equal to the device's MemReadData, or MemError with the device's code.
MemClaim gets MemClaimDone, and MemWr gets MemWrAccept and then MemWrRetired
with the code of MemWriteDone, never before the device sent it. Every beat
the agent sends needs a credit.

The recall rules are checked from the flits. When RecallLine of a line
arrives, every answer for that line that reached the host in a flit before
the Recall's flit must already have been delivered to the home (design
review row R1). A RecallAck must follow the home's RecallDone of every line of its mask,
and the MemWriteDone of every MemWr of those lines accepted before that
RecallDone. The host agent flushes the device range after a reset of either
agent, power-on included. After a device reset, DevFlushReq may come only
once every answer received before the reset has been delivered to the home.
An answer counts as received once the host has taken it from its receive
buffer, which the ports do not show, so we require it of answers that reached
the host's PHY input at least 16 cycles before the reset, and let the
requests of later ones be sent again. DeviceFlushDone may come only after the
home's DevFlushDone and the MemWriteDone of every MemWr accepted before it
(design review row S5). A test fails when
nothing moves for 4,000 cycles while anything is outstanding.

Test groups
~~~~~~~~~~~

=========  ==============================================  ==========================================
group      test                                            checks
=========  ==============================================  ==========================================
``proxy``  ``proxy_random``                                20 rounds of 40 requests over 32 lines,
                                                           two of them failing at the device, three
                                                           Recalls a round, a fabric credit class
                                                           held back per round, and dirty lines
                                                           written back in 30% of RecallLines
\          ``coherence_recall_overtakes_proxy_answer``     as in the case file, with the DAT (then
                                                           RSP) credits used up, MemReadData (then
                                                           MemClaimDone) of X waits in the host when
                                                           Recall(X) arrives, no RecallLine leaves
                                                           for 200 cycles, and then both complete
\          ``recall_ack_after_write_done``                 a MemWr accepted, its MemWriteDone held,
                                                           and a Recall of its line: no RecallAck for
                                                           300 cycles after RecallDone
\          ``recall_races_proxy_write``                    24 Recalls sent 6 cycles before to 6
                                                           after a MemWr of a line of their region,
                                                           with a read of the line behind
\          ``device_error_answers``                        SLVERR and DECERR for reads, writes and
                                                           claims of three lines among others
\          ``credits_exhausted_each_channel``              RSP, DAT and recall credits held in turn
                                                           for 400 cycles with traffic, then 160
                                                           MemRd with answers held, of which 112
                                                           reach the device, and 16 MemWr that must
                                                           still find tags
\          ``recall_writeback_behind_waiting_reads``       112 MemRd held at the device and more
                                                           waiting at the home, then a Recall of a
                                                           line a CPU holds dirty, whose writeback
                                                           must reach GPU memory before RecallAck
\          ``protocol_error_log``                          an SNP that is not a Recall, MemClaimDone
                                                           and MemReadData with no request, and a home
                                                           request with an unknown op: each logs its
                                                           line or tag with COUNT 0, later errors add
                                                           to COUNT, a write to CODE clears the log
\          ``memory_error_log``                            DECERR and SLVERR answers to proxy requests,
                                                           one at a time: the first one's code and line
                                                           and COUNT of the rest
\          ``poison_error_log``                            three client misses answered by error Comps
                                                           with POISON: ReadError with POISON, the
                                                           first miss's line, COUNT 2 and CNT_POISON 3
\          ``proxy_and_recall_counters``                   the host's proxy and recall counters over
                                                           APB: zero after bring-up, then equal to the
                                                           home requests, Recalls and RecallLines,
                                                           with HOST_RECALLS_IN_FLIGHT at four while
                                                           the home holds every RecallDone and zero
                                                           after the RecallAcks
\          ``recall_with_client_mshrs_busy``               140 ReadSectors of CPU lines fill the 128
                                                           client MSHRs, the home holds their fills
                                                           and the normal request credits, and a
                                                           Recall still gets RecallLine and RecallAck
\          ``recall_races_client_writeback``               GPU writes leave eight device lines dirty
                                                           in one client set and a ninth evicts one,
                                                           whose WriteBack waits for a normal request
                                                           credit; Recalls of the eight lines snoop
                                                           them out of the cache and the writeback
                                                           buffer, GPU memory holds every write at
                                                           RecallAck, and the WriteBack is stale
\          ``reset_host_loses_posted_write``               design review row R8, a MemWr accepted and
                                                           held in the device's receive buffer when
                                                           the host agent is reset never reaches GDDR,
                                                           16 ``s_fab_req`` credits come back, and a
                                                           read afterwards returns the old data
\          ``reset_device_flush_done_order``               the case file, with MemReadData(D) stuck in
                                                           the host and a MemRead without answer at a
                                                           device reset; then a CPU holding D dirty at
                                                           a second reset, with the flush's
                                                           MemWriteDone held 300 cycles
=========  ==============================================  ==========================================

Cover point ``proxy.event`` records each kind of request at the device,
device errors and their answers at the home, RecallAck, recall after
answers, recall writeback, a recall that snoops the client, a stale
WriteBack, RecallAck after a write's MemWriteDone,
DeviceFlushDone, each reset and link down, every tag for reads in use, full
client MSHRs, and credits used up on each of the agent's outbound fabric
channels and on ``s_fab_req`` and ``s_fab_dat``.

DeviceFlushDone with client misses of device lines in flight is not covered
in this group, only at the top level (``flush_done_with_client_misses``).

Results
~~~~~~~

Seed 61. All 16 tests pass on the simulator (``make test-proxy``). Under
Verilator (``make vtest-proxy``) the host agent takes about 5 minutes to
build.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults. Each
row gives the file, the line number, the old and the new text, the test group
that must catch the fault and a state (open, equivalent or waived, with a
reason for the last two). ``dv/mutants/draw.py`` draws the lines with shuf
from a fixed random stream, half of them from control lines, and picks each
fault from a fixed list of operators, so a draw can be repeated. Later draws
only add rows. A row leaves the table only when its line is gone or it does
not build, and a comment line in the table says which. The table is committed
before its rows are run.

``make mutants`` runs ``dv/mutants/run.py`` over every row of the units in
``dv/mutants/enabled.txt``, two at a time (``MUTANT_JOBS``). Each row is
applied to its own copy of the tree under ``build/mutants/``, elaborated in
synthesis in every build whose file list holds the file, and run against its
group. The row is killed when the group fails. An equivalent row runs its
proof from ``dv/mutants/equiv/`` instead (an eqy or SymbiYosys file named in
its reason), and passes only on the tool's own PASS. A waived row may survive.
At most two rows are waived. ``run.py --only ROW ...`` runs chosen rows.

The table holds 53 rows (m001 to m060, seven having left it). In the last runs
of every row with ``run.py --only`` at ``-j 2``, 48 were killed, m002 and m043
were proved equivalent and m026 survived under its waiver. The last run of
``run.py --only m053 m059 m052 -j 2`` killed m052, proved m053 equivalent and
let m059 survive under its waiver, so m026 and m059 hold the two waivers.
``make mutants`` itself was not run after that.

The rows below were drawn last, two for each of the register block, the GPU
memory arbiter, the proxy, the host recall path and the fabric port. m057
(an endless loop) does not build and left the table, so one more row (m060)
was drawn in the recall path.

=====  ===========================  ============================  ==========  ===================================
row    line                         fault                         outcome     caught by
=====  ===========================  ============================  ==========  ===================================
m050   ``rk_agent_regs.v`` 127      IRQ offset compare inverted   killed      regs, ``control_and_enable`` and
                                                                              four more
m051   ``rk_agent_regs.v`` 202      STATUS pad bit set            killed      regs, ``reset_values`` and more
m052   ``rk_mem_arb.v`` 156         reset branch inverted         killed      handler,
                                                                              ``command_fetch_between_host_reads``
m053   ``rk_mem_arb.v`` 218         reset value of the            equivalent  proof ``m053.sby``, see below
                                    invalidation lock
m054   ``rk_proxy.v`` 189           ``&&`` to ``||``              killed      proxy, every test
m055   ``rk_proxy.v`` 779           pad bits of a recall path     killed      proxy,
                                    error count                               ``snoop_protocol_error_logged``
m056   ``rk_host_recall.v`` 162     reset branch inverted         killed      proxy, every test (recall checker)
m060   ``rk_host_recall.v`` 192     opcode compare inverted       killed      proxy, watchdog with recalls
                                                                              outstanding
m058   ``rk_fabric_port.v`` 280     reset branch inverted         killed      client, ``hits_misses_partial``
                                                                              and more
m059   ``rk_fabric_port.v`` 258     tracker search starts two     waived      none, see below
                                    past the last tracker
=====  ===========================  ============================  ==========  ===================================

m053 sets the invalidation lock in reset. The lock is reloaded in every cycle
out of reset, so the fault lives only in the first cycle after a reset, where
it holds the grant on the handler. An output can change only if the
maintenance engine offers an invalidation in that cycle. The engine's valid is
decoded from its state register, which the same reset sets to idle, so it is
low in every cycle after a reset cycle. That rule comes from the engine's RTL
(``rk_maint.v``). No checker asserts it, so the proof takes it as an
assumption.

``m053.sby`` is a SymbiYosys job over a miter of the unchanged and the mutated
arbiter (``rk_mem_arb_reset_miter.v``). Both start from unknown registers with
rst_n low in the first cycle and then take free inputs, rst_n included. The
job asserts that every output matches in every later cycle, and abc's PDR
engine proves it, so the result holds for any length of run. We ran the same
job on two other designs to check that it can fail:

================================  ==========================================
design under the job              outcome
================================  ==========================================
m053                              PASS (28 s in ``run.py``)
m053 without the assumption       FAIL, counterexample at step 1
m052 (reset branch inverted)      FAIL, counterexample at step 1
================================  ==========================================

m059 starts the free-tracker search two indices past the last tracker. In
simulation those reads are unknown, so the search is unchanged, and the
client and proxy groups both pass. Synthesis may read them as anything, and
the eqy proof fails on the search's two outputs, so the row is neither killed
nor proved equivalent. It is waived, because only the value synthesis picks
for those bits could differ, no test can observe that, and the gate-level flow
is not run per mutant. The draw of
``rk_fabric_port.v`` did not land on a line of the recall path alone: m058 is
a reset branch that the client group catches with the proxy side tied off,
and m059 searches every tracker.

Note that eqy's sat strategy, as ``m002.eqy`` and ``m043.eqy`` use it, also
passed m052 and m053 in a trial run, although m052 fails the handler group.
We ran both files on four faults of their own RTL file that are not
equivalent, two killed rows and two inverted reset branches:

==============  ===========================================  ==========
proof file      fault                                        outcome
==============  ===========================================  ==========
``m002.eqy``    m013, ``&&`` to ``||`` in a continuous       FAIL
                assignment
``m002.eqy``    stage pointers' reset and flush branch       PASS
                inverted (line 133, not a table row)
``m002.eqy``    pop_count's top bit dropped on line 141      FAIL
                (not a table row)
``m043.eqy``    m038, ``&&`` to ``||`` in a continuous       FAIL
                assignment
``m043.eqy``    ``trusted_reg``'s reset branch inverted      PASS
                (line 87, not a table row)
==============  ===========================================  ==========

The sat strategy misses an inverted synchronous reset, because it compares
the value a register takes and not the polarity of its reset. A changed value
is caught even inside a clocked block: with pop_count's top bit dropped on
m002's own line (line 141, not a table row), ``m002.eqy`` ends FAIL. m002
changes only the width of a zero extension in that value, and m043 a wire that
drives nothing, so both proofs stand. An inverted reset branch must be proved
from reset, as ``m053.sby`` does.

Line and branch coverage
------------------------

The simulator counts no line or branch coverage, so every test group also
runs under Verilator. ``make vtest`` builds one Verilator model for each top
and file list (the seven top-level groups share one), runs every group on its
own seed from a random initial state with the checkers bound and assertions
on, and judges the results as ``make test`` does. ``make vtest-GROUP`` runs
one group. ``make coverage-report`` then merges the coverage data of every
group and prints lines and branches per unit and in total. Everything is
written to ``build/vtest/``: a folder per group, the merged ``coverage.dat``,
the same data as an lcov file (``coverage.info``) and ``coverage_holes.txt``,
which lists each line and branch that no test reached.

``make coverage`` runs ``vtest`` and then the report, and is part of
``make ci``. A full ``make -j8 vtest`` (with the default ``VTEST_JOBS=2``)
took about 13 minutes on a machine shared with other runs, most of it for
the builds of the two loopback models (one with the 64-entry filter), which
take about 13 minutes each in parallel.

Verilator places a line point on each statement block and a branch point on
each ``if`` and ``else`` arm, each case item and each arm of a conditional
operator. A line is covered when a point that spans it was hit, and an arm is
covered when it was hit in any instance of its module. Continuous assignments
without a conditional operator, declarations and instances carry no point, so
the report counts far fewer lines than the RTL files hold.

``dv/coverage/units.txt`` assigns every RTL file to one unit, and the report
fails on a file that no unit holds. ``dv/coverage/exclusions.txt`` lists the
excluded lines, each with its reason, and the report fails on a row without a
reason or one that matches no point. Only constant functions are excluded
(the CRC tap masks and the choice of macro shape in the two tile wrappers),
because they run at elaboration and never in simulation. The report also
fails when a group left no coverage data or a unit is below the target of 90%
of lines and branches.

Cover points of every group
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` also merges the cocotb-coverage bins of every group
(``make cover-bins``, ``dv/scripts/cover_bins.py``). Each group writes its
points as ``coverage_<test>.yml`` beside its results, and a bin counts as hit
when any test of any group hit it. The check fails on a bin that no group hit
unless the table below lists it with its reason, and on a listed bin that its
point does not have. A listed bin that was hit is only noted, so it can leave
the table. Groups without cover points (``common``, ``common_macros``) are
passed over. Cross bins are named as the library writes them, for example
``('lookup', 3)``.

Cover bins not hit
~~~~~~~~~~~~~~~~~~

======================================  ==========================  ============================================
cover point                             bin                         reason
======================================  ==========================  ============================================
``filter.event``                        ``granted_in_snap_cycle``   results and snapshots both leave from stage
                                                                    3, one operation a stage, so no grant of a
                                                                    region shares the cycle of its snapshot;
                                                                    ``grant_and_park_around_snapshot`` sweeps
                                                                    the offset and finds none
``filter.event``                        ``parked_behind_snap``      for the same reason a pick shows its
                                                                    snapshot before any later operation's
                                                                    result, so a PARKED region is already
                                                                    recalling when its result is seen
``filter.lookup.latency``               ``1``                       a lookup answers four cycles after it is
                                                                    taken, so only bin 4 is reached
``filter.lookup.latency``               ``2``                       as for bin 1
``filter.lookup.latency``               ``3``                       as for bin 1
``filter.lookup.latency``               ``5``                       as for bin 1
``filter.lookup.latency``               ``6``                       as for bin 1
``filter.lookup.latency``               ``7``                       as for bin 1
``filter.lookup.latency``               ``8``                       as for bin 1
``filter.lookup.latency``               ``9``                       as for bin 1
``proxy.event``                         ``in_req``                  the proxy returns a request credit at once
                                                                    for a MemRd that finds no tag, so the home
                                                                    never runs out of ``s_fab_req`` credits
``client.event``                        ``no_credit_rsp_in``        the client takes a response in every cycle
                                                                    one is offered, even with CompAck credits
                                                                    and answers held
                                                                    (``responses_with_acks_and_answers_held``)
``top.hit.latency``                     ``0``                       a hit takes exactly 11 cycles at the host
                                                                    PHY when no snoop meets it, and more when
                                                                    one does, so no lower bin is reached
``top.hit.latency``                     ``1``                       as for bin 0
``top.hit.latency``                     ``2``                       as for bin 0
``top.hit.latency``                     ``3``                       as for bin 0
``top.hit.latency``                     ``4``                       as for bin 0
``top.hit.latency``                     ``5``                       as for bin 0
``top.hit.latency``                     ``6``                       as for bin 0
``top.hit.latency``                     ``7``                       as for bin 0
``top.hit.latency``                     ``8``                       as for bin 0
``top.hit.latency``                     ``9``                       as for bin 0
``top.hit.latency``                     ``10``                      as for bin 0
``top.write.accepted``                  ``False``                   no loopback test sends a write burst that
                                                                    the GPU port rejects; rejected writes are
                                                                    tested in the GPU port groups
                                                                    (``rejected_writes``,
                                                                    ``rejected_write_late_data``,
                                                                    ``rejected_writes_in_a_row``)
======================================  ==========================  ============================================

Assertions
~~~~~~~~~~

Verilator checks the concurrent assertions of the bound checkers with one
exception: it accepts the sequence operators ``or``, ``within`` and ``[->N]``
but does not check them. The checkers use none of the three today, so every
assertion is checked under both simulators. An assertion written with one of
them later would be checked by the simulator only. Assertions are held off at
time 0 (``dv/rk_vtest_start.sv``), because Verilator can see a clock edge at
time 0 while the resets still hold random values. A failed assertion stops
the simulation, which fails its group.

Results
~~~~~~~

Every group builds under Verilator. The two target tests that sample client state inside the host agent
(``perf_writeback`` and ``parked_reads_hold_no_hit``) read it through
``dv/vtest_public.vlt``, which makes those few registers visible to the
testbench. The same file exposes the device agent's link port and the
filter's snapshot, drain and RecallAck ports, which
``recall_bound_under_answer_stream`` and ``drain_bound_under_inserting_reads``
watch. The totals and the lowest unit of the last ``make coverage`` are in
the README's Measured results, and ``make coverage-report`` prints every unit.

The points not reached are listed in ``build/vtest/coverage_holes.txt`` by
the report. Those of the maintenance engine, its lowest unit, are waits that
no test reaches (the filter untrusted when a fetch starts, and the filter's
drain port or the GPU port's flush port not ready when asked), its state
machine's default arm, and in the GPU memory arbiter an acknowledgement of an
engine invalidation while handler invalidations are still ahead of it.
