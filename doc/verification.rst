Verification
============

The top-level tests run both agents in one loopback testbench
(``dv/top/tb_loopback.sv``). The two agents share one clock and have separate
resets, and their PHY ports meet in a PHY model with a programmable delay per
direction (0 to 24 cycles) and flit corruption. Around them sit a Python host
fabric, a GDDR model, GPU L1 models, cocotbext-axi and cocotbext-apb drivers,
and one transaction-level reference model that gives every expected value. The
hardest units also have testbenches of their own. Tests and models are written
from the interface specification, never from the RTL. Each group runs on its
fixed seed from a random initial state with the bound checkers and assertions
on.

Loopback testbench
------------------

``dv/top/`` holds the top with its PHY lanes (``rk_tb_phy``) and link meter
(``rk_tb_link_meter``), the environment, the test groups and ``tests.mk``.
The reference model in ``dv/model/`` decodes flits and packets, keeps the
per-line write order, scoreboards the GPU slave and the link, follows the
remote filter and the host requests as the link shows them, and reads the
register offsets from ``sw/rk_c2c_regs.h``. ``dv/fabric/`` holds the home with
its directory, the four CPU caches, DDR latency, the fabric port driver with
credits, and the GDDR and GPU models. Per-cycle work stays in SystemVerilog
(the PHY delay line, corruption and the slot counters), and Python drives
transactions and samples handshakes once per cycle. The top uses no classes,
so it also builds under Verilator for coverage.

The first test of every group also checks the registers after power-up. As
the resets end, the environment reads every defined register of both agents,
one APB master per agent in parallel, and compares each with its reset value
in the interface specification (Registers). STATUS, IRQ_STATUS, the link
counters and the link error log are read first and all fall inside the
64-cycle quiet time, so the link cannot be up yet. The check fails if they
do not. LINK_DOWN is not compared, because it is set once when bring-up
starts. The other registers change only with test traffic, which waits for
the check. An event register that keeps its random power-up value through
reset would set a status bit, a log or a counter in the first cycle after
reset, and no later test reads those before writing them.

PHY model
~~~~~~~~~

Each direction has its own lane. ``<dir>_delay`` sets the delay, and
``<dir>_inject_mode`` picks the flits that get one bit flipped: none (0), the
flit whose count since PHY reset equals ``inject_index`` (1), each flit with
probability ``inject_rate`` / 65536 from an LFSR seeded by ``inject_seed``,
which also draws the bit (2), or up to ``inject_limit`` flits that match
``inject_predicate`` (3). The predicates are 1 (data of three packets), 2 (any
sequenced flit), 3 (INIT), 4 (idle), 5 (any data header) and 6 (three data
packets, or a random flit at the rate setting, whose replays build the backlog
that packs three answers into one flit). Because the lane marks each corrupted
flit, the monitor also checks that all other flits left their sender with a
good CRC. The agents hold random state before their first reset, so the link
monitor reads nothing until both have been reset once. From then on it reads
each receive tap while the agent behind it is out of reset, and each sender's
transmit tap while that sender is. While one agent is in reset the other
still takes the flits sent before that reset, and so does the monitor, up to
the reset agent's first INIT, which takes the survivor's link down.
After a reset of an agent the monitor takes no flit at that agent's receive
tap until the peer's first INIT sent after the agent's first new flit has
reached the peer. Flits the peer sent before then, INIT flits of its own
bring-up included, belong to the session before the reset, and a correct
receiver neither comes up on them nor delivers them. Because the PHY delays
are fixed, the monitor finds that cycle from the two transmit taps.

Reference model
~~~~~~~~~~~~~~~

The memory model keeps the write order of each line. A CPU store adds a
version when it is performed at its cache. A GPU write enters a pending list
at AW and is placed in the order at its B, and because the host performs two
writes to one line in AW order, the writes performed at any moment are a
prefix of that list. A read may return any version from its lower bound to the
newest, with any prefix of the pending writes, and all bytes of one AXI read
must come from one version. Its lower bound is the newest version when it was
accepted, lowered to that of any older unanswered read of the line accepted
after the line's last AW, and it must include all writes whose AW was accepted
before it. The home checks each CPU load, each fill it gives the client and
each dirty sector the client returns against the same model. GPU-memory lines
live in it too, so GDDR reads, L1 hits and CPU loads of GPU memory are all
checked against the line's write order.

The GPU slave scoreboard checks each R beat: per-ID order, no interleaving
inside a burst, RLAST, zero lanes outside the beat, and SLVERR exactly for
rejected bursts and otherwise only around a link down or on a line that was
poisoned at some time between the AR or AW and its answer, because a CPU store
may clear the poison after the home has answered with POISON. The link scoreboard
decodes the flits that a correct receiver accepts and pairs each ReadSectors
with exactly one ReadData or ReadError of the same tag and mask. Follow-ups of
one tag must have disjoint masks, ReadData must hold one version no older than
the request, and until the first reset the Bs with OKAY may never outnumber
the WriteDones that have reached the device's PHY input. Once a test has
drained, no ReadSectors or WriteSectors may be left without its answer. A
transmit log checks that each resent flit repeats its first transmission, and
the error tests check that in each direction a correct receiver took the
sender's first transmissions in order, that each agent's ``CNT_CRC_ERR``
equals the flits its lane corrupted, and that the sender's ``CNT_REPLAY`` is
not zero once a sequenced flit was corrupted. A lost idle flit needs no
replay. A test that makes no AXI progress for 6,000 cycles with transactions
outstanding fails. The two tests of close resets in top_agent_reset wait for
the CPU caches' random operations to end before they wait for the whole
testbench to go idle, and fail when no CPU operation starts for 20,000 cycles,
because at RK_TEST_SCALE 2 those operations can outlast the reset rounds by
tens of thousands of cycles.

The filter model follows the specification's level, which lines must be
covered, and not the filter pipeline. A line becomes covered when an answer to
a MemRead or MemClaim of it reaches the host agent's PHY input, and stays
covered until the RecallAck that frees its region reaches the device's PHY
input. Each Recall must name all covered lines of its region. A device-agent
reset makes the filter untrusted until DeviceFlushDone reaches the device.
The lines, the outstanding recalls and the open proxy requests of the
session before that reset end only when the host's link goes down on the
device's first INIT, or at a reset of the host before then, because until then the
host still takes what the device sent before its reset. A Recall that arrives
in that window is therefore outstanding until the link goes down, after which
the device may reuse its tag. A host-agent reset keeps the lines, and when
the device's link goes down the proxy requests end and each outstanding
recall may be sent again. The same model pairs each MemRead, MemClaim
and MemWrite with its one answer, fails a proxy tag reused while open, and
fails a MemRead or MemClaim that reaches the device while an earlier MemWrite
of its line has no MemWriteDone at the host, except a read the home sent
before that write. In each cycle while the link monitor runs, except between a
device-agent reset and its DeviceFlushDone, each GPU-memory line that the
directory shows in a host cache must be covered, and no such line may be in a
GPU L1 or answerable from one.

GPU, GDDR and fabric models
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The GPU model asks the filter before each access to GPU memory. A line
answered not held is used in GDDR directly and may be filled into the
write-through L1 until an invalidation covering it is offered. A line answered
host-held is accessed through ``s_axi``, and later accesses of the line wait
for its response. Invalidations are acknowledged 1 to 6 cycles later, never
before all lookups accepted before them have been answered. A lookup accepted
more than two cycles after its line became covered, or while the filter is
untrusted, must answer host-held, and lookups must be answered in order within
eight cycles. A device-agent reset clears the lookups still waiting, because
they get no answer (Rapakivi-C2C interface specification, Reset of one agent
alone). The GDDR model answers ``m_axi`` after a set latency (40 cycles
unless a test says otherwise) plus up to 8 cycles of jitter, in any order
across IDs, and can fail chosen lines, a random share of bursts, or the
engine's fetches (IDs from 0x80) alone, with SLVERR.

The home plays the home agent of the specification (Host fabric interface),
stale WriteBacks, error Comps and the poison after a host-agent reset
included. When a recall meets a transaction of its line that waits on its
MemRd, the home writes back the dirty data that the transaction took and
drops it there, as the specification allows, because the device parks that
MemRd behind the recall. A device flush does the same write-back but leaves
the data with the transaction, because nothing parks the MemRd then and its
answer may come from GPU memory before the write lands. At a host-agent
reset the home drops the agent's requests still open, so none is answered
afterwards (Rapakivi-C2C interface specification, Reset of one agent
alone). RdShared is answered from memory after the DDR latency or from the
owner after a SnpShared, and sometimes carries extra sectors. The home fails
snoop data with no half-1 beat within 2,000 cycles, any beat after it, a
half-0 beat with no sector, and data that a SnpResp said would not follow.
Four CPU caches hold whole lines with per-sector dirty bits and issue random
loads, stores and evictions. A beat sent without a credit fails, and a credit
pulsed in the same cycle does not count for it. For the device range (lines
from 2^40) the home sends MemRd when no CPU cache holds the line, laying
snooped dirty sectors over the answer, takes ownership of a whole-line store
with MemClaim, writes dirty data back as MemWr, and after a host-agent reset
resends unanswered MemRd and MemClaim and unaccepted MemWr.

Two switches let a test make requests meet. With the first, the CPU caches
store to lines that the GPU also writes (a store waits up to 100 cycles for a
pending GPU write's B and becomes a load if none comes). With the second, the
home puts a CPU RdUnique or RdShared ahead of some client requests for lines
the client holds. The client is then snooped while its own miss or WriteBack
waits at the home.

Top-level test groups
---------------------

All groups run with random back-pressure on each AXI channel and on the fabric
credits, except the target groups (``perf_*``, under Targets), which measure
the design at full rate. ``RK_TEST_SCALE`` multiplies the transaction counts
for longer runs.

==================  =====================================  ============================================================================================================================
group               test                                   checks
==================  =====================================  ============================================================================================================================
``top_reads``       ``single_sector_reads``                16-byte reads of lines the CPU caches keep storing to
\                   ``every_size_and_granule``             16- to 128-byte reads, INCR and WRAP, aligned or not, at each granule under CPU stores; line-crossing and FIXED get SLVERR
\                   ``reads_on_one_id``                    four IDs shared by client hits and by misses behind CPU stores (DDR latency 60, no PHY delay): R keeps AR order per ID
\                   ``snoop_against_read_miss``            CPU RdUniques put ahead of at least 8 client misses snoop the partly held lines
\                   ``narrow_bursts``                      beats of 1 to 8 bytes, up to 128 one-byte beats, INCR and WRAP, at PHY delays of 24 and 13
\                   ``exclusive_and_attributes``           lock, cache and protection fields set on reads and writes: all OKAY
\                   ``full_mshrs_and_waiters``             300 lines read at once (past 256 MSHRs), then six reads each of 200 lines at a DDR latency of 1,500 (past 1,024 waiter
                                                           slots): AR stalls, nothing is lost, and each line takes one ReadSectors, or two where the merge rule allows
\                   ``read_after_data_returned``           four reads join one sector request with R held, one returns, and a fifth read of the sector must open a new MSHR
\                   ``merge_rule_sequence``                reads of a line 50 cycles apart: the merge rule's masks and tags (new MSHR, follow-up, new MSHR, join, follow-up, new MSHR)
``top_writes``      ``masked_writes_and_reads``            byte-masked writes, each followed by a read on the same ID and line, with CPU loads that snoop the client
\                   ``write_between_reads``                read, write, read of one line at a 128-byte granule (write epoch)
\                   ``read_write_read_one_id``             a full-line read waiting on DDR (latency 80), a write of new bytes and then a sector read inside the first read's request,
                                                           on one ID: the second read returns the new bytes
\                   ``write_epoch_on_the_link``            as above at a DDR latency of 300: the second read's ReadSectors has a new tag and leaves after the WriteDone
\                   ``writes_and_cpu_stores_same_lines``   GPU writes and reads share lines with CPU stores, so fills carry CPU dirty sectors and snoops meet write misses
\                   ``snoop_against_writeback``            writes to 12 lines of a client set evict dirty lines under snoops of the writeback buffer; at least one WriteBack goes stale
\                   ``writes_on_one_id``                   two IDs shared by writes to owned lines and to lines CPUs hold dirty: B keeps AW order
\                   ``narrow_writes``                      beats of 1 to 8 bytes, each read back on its ID
\                   ``write_without_strobes``              one-beat writes with no strobe: ``PARTIAL``, ``MASK`` zero and an empty byte-enable slot, B OKAY, line unchanged
``top_errors``      ``random_crc_errors``                  random errors both ways under mixed traffic, at least one on a sequenced flit and a replay each way
\                   ``error_on_three_packet_flit``         errors on device-bound flits carrying data of three responses
\                   ``crc_errors_on_chosen_flits``         each way, three flits by index (payload, link word and CRC bit), then data-header, sequenced and idle flits, delays 24 and 0
\                   ``crc_errors_on_init_flits``           a device reset in traffic with three INIT flits corrupted each way during bring-up
\                   ``link_error_logs``                    one corrupted flit logs the expected sequence number with COUNT 0, three more give COUNT 3, a write to CODE clears the log
``top_reset``       ``host_reset_in_traffic``              SLVERR for transactions on the link, success after bring-up
\                   ``device_reset_in_traffic``            outstanding transactions vanish, success after bring-up
\                   ``device_reset_first_cycle_access``    AR, AW, an APB read of ``ID`` and a lookup in the first cycle after the device reset: the read gets SLVERR, the write is
                                                           held and gets OKAY, the APB read has no wait state, the lookup answers host-held
\                   ``host_reset_first_cycle_access``      an APB read, fabric credits and a GPU AR in the first cycle after the host reset
\                   ``host_reset_link_down_window``        reads and writes on two IDs while the link is down: reads get SLVERR, writes are held and get OKAY, ID order holds
\                   ``resets_during_replays``              each agent reset in turn while CRC errors (INIT flits included) keep both ways replaying, then flit order once they stop
\                   ``device_reset_with_slow_host``        device reset while 96 host misses wait on DDR (latency 400) and new reads reuse the tags at once: no stale ReadData arrives
\                   ``one_edge_resets_in_traffic``         each agent in turn held in reset over exactly one rising edge under reads and writes: every port check holds, reads succeed
                                                           after bring-up
\                   ``link_down_at_first_data_beat``       a host reset 0 to 6 cycles after a full-line read's ReadData header leaves, held two cycles and then one, so the device's link
                                                           goes down as it takes the first four-slot beat: the read may get SLVERR, every later read returns its data
==================  =====================================  ============================================================================================================================

The groups of GPU memory, the ring, the corner cases, one-agent resets, resets
at full transmit queues and the filter figures run on a second build of the
same top with ``RK_TB_FILTER_ENTRIES=64`` (``dv/top/tb_filter64.f``). The
filter then has 64 entries in eight sets, and recalls never stop. ``perf_proxy`` runs at the
shipped size. A test named after a case of ``dv/tests/cases`` replays that
case at the top, and where the case asks for a filter of one way, the test
fills a set of eight ways instead.

==========================  ===========================================  ============================================================================================================================
group                       test                                         checks
==========================  ===========================================  ============================================================================================================================
``top_gpu_memory``          ``cpu_and_gpu_mixed``                        use case 2: four CPU caches read, write, claim and evict lines of 160 regions while the GPU uses the same lines directly, in
                                                                         its L1 and through the link; at least 20 recalls
\                           ``cpu_and_gpu_mixed_crc_errors``             the same over 120 regions with random CRC errors both ways
\                           ``shared_fill_over_dirty_client_line``       the CRC error traffic under seed 142584 at any run seed: a GPU write leaves the client's line M, a GPU read gets E for it,
                                                                         and CPU loads after a SnpShared see the write
\                           ``proxy_order_on_one_line``                  a CPU store, its eviction (MemWr) and a load by another CPU (MemRd) of one line, 24 times: the load sees the store
``top_ring``                ``ring_after_device_reset``                  the device alone reset once the link is up, then a flush under reads, a FENCE, and a malformed command with RESTART
\                           ``page_flush_every_granule``                 use case 4: PAGE_FLUSH of 4 KB and 64 KB pages at each granule, posted by CPU stores during GPU reads of the page
\                           ``ring_wrap_and_full``                       a ring of four commands posted full, then in batches until the indices wrap five times
\                           ``malformed_commands``                       each malformed case stops the ring (cause 1) and logs its index with COUNT 0, then RESTART
\                           ``fetch_error``                              SLVERR on a fetch stops the ring (cause 2), then RESTART
\                           ``completion_interrupt``                     ``irq`` and RING_COMPLETE with and without the command's IRQ flag, clear and enable
\                           ``filter_drain_under_traffic``               FILTER_DRAIN of 48 regions while CPU traffic keeps the 64 entries full elsewhere
\                           ``fence_after_flush_and_drain``              PAGE_FLUSH, FILTER_DRAIN and FENCE posted together complete in order
\                           ``drain_bound_under_inserting_reads``        FILTER_DRAIN of 40 regions while CPU reads insert regions of the range: the drain ends within the specification's length,
                                                                         every region held at its start is recalled, and a FENCE behind it completes
\                           ``device_reset_mid_flush``                   device reset while a flush waits on reads, accesses in the first cycle after it, and a new flush completes
\                           ``ring_line_published_in_parts``             from indices 0, 3 and 6, one command published alone, then two with the second malformed: the ring stops at its index
\                           ``reset_at_ring_completion``                 a FENCE with IRQ, then a device reset at each edge from the one that takes its fetch beat to three past its ``irq``,
                                                                         measured first in a run without reset, so some resets come before the completion and some after: after each the ring
                                                                         bits of IRQ_STATUS, the ring registers and the ring error log read 0, and ``irq`` stays low with the ring bits enabled
\                           ``reset_at_ring_error``                      the same sweep around a malformed command that stops the ring, for RING_ERROR in IRQ_STATUS, STOPPED and RING_ERROR
``top_corners``             ``victim_being_written_back``                a full set whose lines CPU caches hold dirty and are evicting (MemWr) when a ninth region makes the device recall
\                           ``snoop_hits_client_line_in_flight``         sector reads of GPU-memory lines through the link, with CPU RdUniques put ahead of at least 8 client misses
\                           ``flush_races_coalesced_read``               an MSHR with four waiters and a follow-up outstanding (DDR latency 1,500) when the flush of its page starts
\                           ``req_credits_exhausted_during_recall``      384 GPU reads of GPU-memory lines fill the client MSHRs and the device's REQ credits while their MemRds wait behind recalls
\                           ``recall_overtakes_proxy_answer``            CPUs read, claim and write lines of 12 regions of one set at once
\                           ``recall_meets_home_forwarded_data``         the home holds RecallLine of X until the CPU's transaction waits on its MemRd, three rounds
\                           ``gpu_write_order_through_client_cache``     W2 to the same bytes waits for W1's B and ends in the line
``top_agent_reset``         ``device_reset_in_all_use_cases``            device reset under use cases 1 to 4, an access on every port in its first cycle, lookups held until DeviceFlushDone
\                           ``host_reset_in_all_use_cases``              host reset under use cases 1 to 4 with a recall in flight; the flush still completes
\                           ``reset_device_flush_done_order``            both parts of the case, the device reset just after MemReadData reaches the host's PHY input, usually with the answer still
                                                                         in its receive buffer
\                           ``flush_done_with_client_misses``            8 client misses wait on MemRd (GDDR 600 cycles) over a device reset and DevFlushReq; the filter covers all host-held lines
\                           ``reset_host_while_device_holds_request``    the mirror part of ``reset_device_request_in_receive_buffer``: the tracker sends nothing and the MemRd is resent
\                           ``reset_device_request_in_receive_buffer``   240 sector reads at a DDR latency of 3,000 fill the client MSHRs, so at least 64 ReadSectors wait in the host's REQ receive
                                                                         buffer at the device reset: none reaches the home, the orphaned misses finish, and reads after bring-up reuse the tags
\                           ``reset_host_loses_posted_write``            the case, then a whole-line store clears the poison
\                           ``device_reset_soon_after_host_reset``       PHY delays of 2 to 12, traffic both ways and dirty GPU-memory lines in CPU caches; a host reset, then a device reset 16
                                                                         to 30 cycles later (one round a cycle): every flit taken once and in order, reads right or SLVERR, the run ends clean
\                           ``host_reset_soon_after_device_reset``       the same with the device reset first and the host 0 to 60 cycles later, every third cycle
\                           ``proxy_answer_taken_at_link_down``          PHY delays 2 and no m_fab_dat credit: a device reset 0 to 5 cycles after MemReadData(X) leaves, held two cycles and then
                                                                         one, and a MemWr of X 40 cycles later: the MemWrite is sent at once and MemWrRetired comes once the credits return
\                           ``device_reset_with_memwrite_at_full_wrt``   a burst of 64 MemWr (full and random masks) runs out the host's WRT credits while orphaned trackers of a host reset fill the
                                                                         handler and GPU memory takes no writes, and the device is reset at offsets around that moment, so that the host's link goes
                                                                         down before it and while a MemWrite waits: every write is sent again and lands in GPU memory, and DeviceFlushDone follows
                                                                         the last MemWriteDone
\                           ``random_reset_pairs_any_timing``            56 trials, each with new PHY delays (0 to 24 each way), traffic both ways, dirty GPU-memory lines in CPU caches and in half
                                                                         the trials a recall in flight, then a reset of either agent (1 to 8 cycles, often one edge) and of the other 0 to 60 cycles
                                                                         later or not at all: each trial drains clean with its last session's flits taken in order
\                           ``random_reset_pairs_at_delay_limits``       40 such trials at delays of 0 to 2 and 22 to 24, half of the gaps set so that the second reset ends the INITs its agent
                                                                         sends in answer just as they would reach the first agent after its quiet time
\                           ``follow_up_after_link_return``              a read's answer is in with R held before a host reset, then a read of its other sectors follows up on the MSHR and is served
``perf_proxy``              ``cpu_reads_of_gpu_memory``                  host-bound DAT load of full-line CPU reads of GPU memory
``perf_filter``             ``filter_occupancy_and_recalls``             filter occupancy and recall rate in use case 2, and the counters against the model
``top_victim_queue``        ``victim_queue_under_mixed_traffic``         four recall trackers: at most four Recalls out, then with RecallLine held, new regions of six full sets queue exactly the
                                                                         sets beyond four (CNT_VICTIM_WAITS), and every read completes
``top_spec_rules``          ``link_counters_against_flits``              after mixed traffic with two sequenced flits corrupted each way, each agent's link counters equal the new flits, slots and
                                                                         data slots sent, the flits taken in order and the flits corrupted; a flit in every cycle out of reset
\                           ``counter_snapshots``                        with the link quiet every shadow equals its counter after SNAPSHOT; under traffic CNT_CYCLES grows by exactly the cycles
                                                                         between snapshots, and SNAPSHOT with CLEAR loses no cycle
\                           ``gpu_counters_against_traffic``             lone one-sector reads at a 128-byte granule give exact counters; FIXED and line-crossing bursts get SLVERR, send nothing and
                                                                         count in CNT_READS and CNT_WRITES; merging 16-byte reads match the link's sector counts
\                           ``client_counters_against_fabric``           one full-line read of an absent line gives one miss and one RdShared, a second one hit; CNT_SNOOPS and CNT_WRITEBACKS equal
                                                                         what the home saw
\                           ``client_hits_and_misses_per_request``       300 GPU reads and writes of 17 lines, 11 in one client set, one at a time with CPU loads and stores between: each moves
                                                                         CNT_CLIENT_HITS (read and write hits) or CNT_CLIENT_MISSES by exactly one, as the fabric traffic before it predicts
\                           ``link_status_and_interrupts``               STATUS and LINK_DOWN after bring-up, IRQ_ENABLE keeping only the build's bits, LINK_ERROR only at the receiver of a bad
                                                                         flit, LINK_DOWN across the peer's reset, FILTER_TRUSTED through a host reset, ``irq``
\                           ``error_interrupts``                         a GDDR error under a CPU load sets MEMORY_ERROR and logs the line in both agents; a POISON error Comp after a host reset
                                                                         sets POISON and its log
\                           ``ring_reserved_fields``                     opcode 0, SIZE 2 and 3, unused SIZE, ADDR or LIMIT and a reserved flag bit each stop the ring with cause 1, and only RESTART
                                                                         restarts it
\                           ``ring_enable_cleared_while_running``        ENABLE cleared during a PAGE_FLUSH: the flush completes, the FENCEs behind it wait, base and size writes are refused while
                                                                         busy, and enabling again runs on from RING_DONE
\                           ``ring_fetch_waits_for_trusted_filter``      after a device reset the ring is disabled and its indices clear; a ring set up at once, its commands dirty in a CPU cache,
                                                                         fetches nothing until DeviceFlushDone
\                           ``fabric_credits_and_memory_bursts``         exactly 16 credits on each inbound fabric channel after bring-up, after a host reset and when idle; ``m_axi`` carries only
                                                                         full-line INCR bursts below ID 0x80 and single 64-byte reads from 0x80
\                           ``lookups_beside_host_requests``             lookups offered every cycle: none refused with no host request running, at most two refused for each host request when no
                                                                         recall runs
\                           ``outputs_low_in_reset``                     each agent reset in mixed traffic: every ready and valid output, ``pready`` and ``m_phy_valid`` low in every cycle while
                                                                         ``rst_n`` is low
``top_reset_full_queues``   ``host_reset_with_device_queues_full``       the home returns no m_fab_req credit, so the host stops taking ReadSectors and WriteSectors while 600 sector reads and 80
                                                                         full-line writes wait: the host alone is reset 0, 3 and 40 cycles after the device's last REQ and WRT credits went, held 1,
                                                                         2 and 12 cycles, and every read whose ReadSectors never reached the home gets SLVERR
\                           ``host_reset_with_device_answers_waiting``   96 MemRead held at the device by GDDR, which answers once the host is in reset: the device spends its DAT credits on
                                                                         MemReadData, and the host's reset ends 0, 2 and 9 cycles after, every CPU load then returning data
\                           ``host_reset_with_write_dones_waiting``      16 MemWrite held at the device by GDDR, and GPU traffic during a host reset until 192 flits wait unacknowledged: the
                                                                         MemWriteDone answers wait behind the full replay buffer when the reset ends 0 and 3 cycles after
\                           ``device_reset_with_host_answers_waiting``   the home holds its answers, the device is reset and the home lets them go: ReadData of 64 full-line reads runs out of DAT
                                                                         credits, or ReadError of 48 poisoned lines (384 sector reads) fills the replay buffer, and the device's reset ends 0 to 5
                                                                         cycles after
\                           ``device_reset_with_proxy_reads_waiting``    the ReadError rounds with CPU loads of 12 GPU-memory lines offered by the proxy on REQ while the replay buffer is full. It
                                                                         fails on the present RTL, where the proxy drops its REQ valid at the link down
==========================  ===========================================  ============================================================================================================================

The random reset-pair tests draw each trial from the seed and log it before
its resets, so a failing trial can be read from the log and run again on the
same seed. A trial starts with both agents held in reset for 26 cycles, which
empties both PHY lanes. The new delays are set inside that window, because a
lane is a shift register tapped at its delay and moving the tap with flits in
it would drop or repeat them. The trial then waits for DeviceFlushDone and
for at least two dirty GPU-memory lines in the CPU caches, helped by four CPU
whole-line stores to lines that nothing else touches. In a recall trial, CPU loads of 72
regions overfill the filter and the resets wait for a recall in flight. The
gap counts from the cycle in which the first reset is asserted, so a gap
shorter than the first reset's length overlaps the two.

``drain_bound_under_inserting_reads`` checks the drain against the
specification's length of a drain (Command ring), taking R and L from the
filter's drain port and the claims and releases of the recall trackers
(``claim_valid`` and ``release_valid`` of ``rk_recall_table``). Claims are
followed from before the first CPU traffic, and a release during the drain
whose claim was not seen fails the test. Of the 40 regions of its range, 38
hold entries when the drain starts. The filter groups' drain tests measure
the same way.

``top_spec_rules`` runs on the shipped top and checks rules of the
specification that no other group reaches at the agents' ports and registers.

``top_reset_full_queues`` resets one agent while the other offers packets
that its link cannot take, and checks at the survivor's link down that the
case was not empty. A tap on the survivor's PHY ports counts its transmit
credits (loaded by the peer's INIT, spent by the slots it sends and returned
by the peer's credit fields) and its flits not yet acknowledged. A channel
counts as held when it has fewer credits than its next packet needs, or the
replay buffer holds 192 flits, and more of its packets wait than the packer's
queue holds (eight headers or four beats, Rapakivi-C2C architecture, Packer).
For the answer channels the peer's reset itself is the stall, because the
survivor sees the link up until the peer's first INIT arrives.

Some channels cannot run out of credits at all. The device has at most 32
Recalls outstanding against 64 SNP entries, the proxy's 128 tags bound the
device's RSP answers against 256 entries, and the proxy holds at most 112
reads and claims against 256 REQ entries. The host agent sends no SNP. The
group holds RSP of both agents and REQ of the host through a full replay
buffer instead. SNP of the device is not covered, since no test builds a
Recall waiting behind a full replay buffer, and WRT of the host is not
covered by this group.

``client_hits_and_misses_per_request`` predicts each request from a view of
the client (``dv/top/client_view.py``) kept from the fabric alone: the
requests and their Comps, WriteBacks and every SnpResp state. A clean victim
leaves no trace, so after a miss of a full set takes a way and no WriteBack
follows, the clean lines of the set become unknown. A request that the view
cannot predict is counted as a miss when the client sends RdShared or
RdUnique for it and as a hit otherwise, and a request that goes against a
prediction fails the test.

``dv/top/tb_victim_queue.f`` keeps the 64-entry filter and gives the device
four recall trackers, so full sets wait in the victim queue. The reduced
groups ``reduced_reads``, ``reduced_gpu_memory``, ``reduced_writes``,
``reduced_ring`` and ``reduced_errors`` run the tests of ``top_reads``,
``top_gpu_memory``, ``top_writes``, ``top_ring`` and ``top_errors`` at the
sizes of the layout builds, which ``dv/top/tb_reduced.f`` gives as parameters
of ``tb_loopback``: ``FILTER_ENTRIES`` 1,024, ``MSHRS`` 64, ``WAITERS`` 256,
``HOST_TRACKERS`` 32, ``CACHE_BYTES`` 65,536, ``CLIENT_MSHRS`` 64 and
``WRITEBACK_ENTRIES`` 16. The GPU memory and ring groups use
``dv/top/tb_reduced_filter64.f``, the same with the 64-entry filter.

The specification's requests that meet are covered as follows.

======================================  ================================================================================================================
case                                    tests
======================================  ================================================================================================================
GPU read and write to one line          ``write_between_reads``, ``read_write_read_one_id``, ``write_epoch_on_the_link``
two reads (or writes) on one AXI ID     ``reads_on_one_id``, ``writes_on_one_id``, ``host_reset_link_down_window``
reads merging into one MSHR             ``merge_rule_sequence``, ``full_mshrs_and_waiters``, ``read_after_data_returned``
snoop and client miss on one line       ``snoop_against_read_miss``, ``writes_and_cpu_stores_same_lines``
snoop and writeback on one line         ``snoop_against_writeback``
host request and recall of one region   ``recall_overtakes_proxy_answer``, ``recall_meets_home_forwarded_data``, ``req_credits_exhausted_during_recall``
MemWrite and recall of one region       ``victim_being_written_back``
two host requests on one line           ``proxy_order_on_one_line``, ``cpu_and_gpu_mixed``
recall and the writeback buffer         ``cpu_and_gpu_mixed``, ``victim_being_written_back``
recall and a client miss in flight      ``recall_meets_home_forwarded_data``, ``gpu_write_order_through_client_cache``
device flush and a client miss          ``flush_done_with_client_misses``
recall and a CPU request in flight      ``recall_overtakes_proxy_answer``
page flush and read                     ``page_flush_every_granule``, ``flush_races_coalesced_read``, ``fence_after_flush_and_drain``
two host requests on one filter set     ``recall_overtakes_proxy_answer``, ``cpu_and_gpu_mixed``
======================================  ================================================================================================================

Targets
-------

Each target test prints ``FIGURE <name> <value> target <value>`` and fails
when it misses its target. A group runs as ``make test-<group>``, and the
README lists the measured figures under Measured results.

``full_line_stream`` (``perf_stream``) checks target (a). Both PHY delays are
24 cycles. The test measures the round trip at the device with the DDR latency
at one cycle, from the request flit leaving the device's PHY output to the
first flit with a data header at its PHY input, raises the DDR latency by the
difference to 320 cycles, and checks that a second measurement gives 320
cycles within two. A stream of full-line reads to distinct lines then runs,
and the device-bound link must carry a non-empty flit in at least 90% of the
cycles between the 250th read and the 250th from last. In the same window the
host's lowest DAT credit count must be at least the 128 entries of margin of
the specification (Channels and credits). ``full_line_stream_short_phy``
(``perf_short_phy``) runs the same stream at PHY delays of 6 cycles, the
loopback's default, with the round trip kept at 320 cycles.

``packed_efficiency`` (``perf_pack``) checks target (b). It streams reads of n
bytes (granule 16 bytes) for each n. The packed efficiency is the data slots
divided by the data, header and in-packet empty slots, and must be within one
point of n/(n+16). Any idle or empty slot inside a data packet fails. Below 64
bytes the host produces at most one answer per cycle, so only the packing is
measured. For n = 128 the data slots must also fill the link to within one
point of 128/144, and the other sizes log their fill. ``link_pack`` checks the
same target at the link port (``make figures-link-pack``).

``host_hit_latency`` (``perf_hit``) checks target (c). It warms 64 hit lines
and 16 snooped lines into the client cache, then sends single-sector reads of
the hit lines at a granule of 16 bytes. A hit's latency runs from the cycle
the flit with its ReadSectors header is at the host's ``s_phy_flit`` to the
cycle the first flit with its ReadData header is at ``m_phy_flit``. It is
measured for 32 hits sent one at a time into an idle link and for a stream of
480 hits offered at once, and the worst must be at most 12 cycles. A second
stream of 480 hits runs with a SnpShared of a snooped line every 8 cycles from
the home's own snoop path. Hit throughput is the ReadData headers leaving the
host per cycle, without the first and last 80 of each stream, and the snoops
must cost at most 15% of it. The test also fails if the client asks the home
for anything during the hits. The client's share of the hit latency is
measured by ``client_perf`` (``make figures-client``, at most 5 cycles, and 12
with parked reads), and the R rate by ``gpu_port_perf`` (at least 0.98 beats a
cycle), both described with their units below.

``dirty_eviction_stream`` (``perf_writeback``) fills every way of the 512 KB
client cache with dirty lines by 4,096 full-line GPU writes, then writes 2,400
other lines whole. Each of these writes misses and evicts a dirty line.
Between the 300th and the 300th from last it measures the host-bound link's
busy share and the writes completed per cycle, and samples the writeback
buffer every 4 cycles. It fails if the buffer was ever full in a sample, if
fewer WriteBacks than 90% of the writes in the window reached the home, or if
a write failed. The link carries at most one full-line write every 2.25
cycles, and the busy share has no target.

``perf_proxy`` streams 1,200 full-line CPU reads of distinct GPU-memory lines
from the four CPU caches, with GDDR answering in 100 cycles and no
back-pressure. Between the 150th MemReadData header and the 150th from last,
the slots of DAT packets must be at least 0.80 of all slots the device sends.

``perf_filter`` runs use case 2 on the 64-entry filter after clearing the
counters of both agents and reads FILTER_VALID every 400 cycles. At the end
the device's CNT_RECALLS, CNT_RECALLS_DONE and CNT_HOST_REQS and the host's
proxy and recall counters must equal what the model saw, the two in-flight
gauges must be zero, and FILTER_VALID and FILTER_HIGH must not exceed 64. It
prints the mean occupancy, FILTER_HIGH, the recalls per host request and per
1,000 cycles, and CNT_HOST_PARKED, none of which has a target.

Top-level cover points
----------------------

The cover points are written with cocotb-coverage next to each group's results
as ``coverage_<test>.yml``, with bins defined in ``dv/top/cover.py``.
``top.read.*`` and ``top.write.*`` record the bursts the GPU offers by size in
sectors, burst type and granule, whether the port took them, and whether a
read met a pending write of its line. ``top.link.followup`` records
follow-ups, ``top.hit.latency`` and ``top.hit.phase`` the hit latencies of
``perf_hit``, and ``top.event``, ``top.gpu_memory.event`` and
``top.ring.event`` each error, reset, race and use-case step of the groups
above. The ``top.event`` bin ``request_in_receive_buffer_at_link_down`` counts
a device reset that finds ReadSectors in the host's REQ receive buffer when
the host's link goes down. The testbench counts them at the host's PHY, as
the REQ headers that arrived less the REQ credits the host returned.
The bin ``memwrite_waiting_at_link_down`` counts a device reset whose INIT
reaches the host while a MemWrite that the home has had MemWrAccept for
waits for WRT credits, with the credits taken from the flits at the host's
PHY.
``top.ring.opcode_x_irq`` and ``top.flush.granule_x_size`` cross the
ring commands with their options.

Common library testbench
------------------------

``rk_common_tb`` in ``dv/unit/common/`` holds one instance each of
``rk_fifo``, ``rk_fifo_ram``, ``rk_arb_rr``, ``rk_credit_counter``,
``rk_popcount8``, ``rk_ram_sp`` and ``rk_ram_1r1w``, and Python checks them
against small models once per cycle. The ``common`` group builds the RAM
wrappers on their plain array models. ``common_macros`` defines ``SYNTHESIS``,
which maps the wrappers to the PDK macro models of ``dv/macros/``, and widens
the harness to 40-bit FIFO words, a 128-deep RAM FIFO and RAMs of 512 x 70
bits in three copies. Both groups run the same tests.

===============================  ====================================================================================================
test                             checks
===============================  ====================================================================================================
``fifo_random_backpressure``     both FIFOs under push and pop rates from sparse to saturated, against a deque and the depth
``fifo_ram_full_rate``           a steady stream through the RAM FIFO moves one word every cycle
``arbiter_round_robin``          grants follow a round-robin pointer that moves only on advance
``credit_counter_load_add_sub``  load wins, and an add and a subtract land in the same cycle
``popcount_exhaustive``          every byte value
``rams_random_access``           random reads and writes on both RAMs, with the read data held between reads
``reset_in_mid_traffic``         a reset in mid-traffic empties both FIFOs, and a push in the first cycle after it goes through
===============================  ====================================================================================================

Link port unit testbench
------------------------

Two ``rk_link_port`` instances, A and B, are joined back to back in
``rk_link_tb`` (``dv/unit/link/``) through two PHY lanes, one per direction,
and each port has its own reset. Python drives each transmit channel and each
receive ready once per cycle and reads the flits on both lanes. Each lane
delays flits by 0 to 24 cycles (a delay of 0 is a wire) and flips one
LFSR-chosen bit in up to ``<lane>_inject_limit`` flits since the lane's reset.
The mode picks them: none (0), each flit with probability ``inject_rate`` /
65536 (1, rate), flits with any feature bit of ``inject_predicate`` set (2,
predicate), or those of them whose ``SEQ`` is ``inject_seq`` (3, sequence).
The feature bits are sequenced (0), data of three packets (1), a non-zero
credit return (2), ``ACK_VALID`` (3), ``REPLAY_REQ`` (4), INIT (5), idle (6)
and any data header (7).

Reference model
~~~~~~~~~~~~~~~

The model (``link_model.py``) keeps one queue of expected packets per channel
and direction. Each packet taken while the sending port's ``link_up`` is high
must arrive once, unchanged and in order on its channel, and a packet with any
beat taken while the link is down must never arrive. Across a reset, packets
in flight and packets taken before both ports are up again may be lost, but
only whole and never out of order, and a data packet cut off by a reset of its
own port counts as dropped. A packet taken before a reset of the receiving
port, or taken by a sender that has stayed up since that reset, belongs to a
session the receiver has left and must never arrive.

A lane monitor checks each flit at the sender's PHY output: the CRC (our own
table-driven CRC-32, checked against a bit-serial one), the buffer sizes in an
INIT, an idle flit's ``SEQ``, that a resent flit repeats its first
transmission, that packets stay contiguous with every data slot the one its
source gave in that place, that a replay resends in order before any new flit,
and that at most 192 sequenced flits are unacknowledged. Empty slots inside a
data packet are allowed only as the rest of a flit in a packet whose source
paused. The monitor also follows the receiver's expected number and error
wait, which lets the directed replay cases show that they reached their state.
The receive monitors check the beat format and that no packet is offered while
the link is down. Until a test first arms a lane, no flit may carry
``REPLAY_REQ`` and neither port may pulse ``stat_crc_error`` or
``stat_replay``, through resets of one port included. Each test without a
reset also checks that ``stat_crc_error`` pulsed once per corrupted flit that
arrived and ``stat_flit_rx`` once per sequenced flit sent. A test fails when
nothing moves for 2,000 cycles while packets are outstanding.

Test groups
~~~~~~~~~~~

===============  ====================================  ============================================================================================================================
group            test                                  checks
===============  ====================================  ============================================================================================================================
``link``         ``random_traffic_backpressure``       all five channels both ways, 1 to 9 data slots with byte-enable slots, random gaps and back-pressure, delays 7 and 19
\                ``data_beat_gaps``                    sources that pause between beats; empty slots only in paused packets
\                ``credits_balance_at_quiescence``     every channel both ways: credits returned equal slots sent, a stalled receiver takes exactly the whole packets that fit
\                ``full_req_while_snp_progresses``     REQ fills a receiver that never drains (exactly 256 headers cross), and SNP, RSP and DAT still get through
\                ``full_wrt_while_dat_progresses``     WRT fills a receiver that never drains (the whole packets that fit 256 slots), and DAT and RSP still get through
\                ``reset_a_in_traffic``,               one port reset under traffic: link_down on both ports, retrain, ready and valid low in reset, packets offered in the first
                 ``reset_b_in_traffic``                cycle after reset taken and dropped, then full delivery
\                ``reset_held_past_replay_timeout``    B held in reset for 612 cycles (over two replay timeouts) while A runs
\                ``one_cycle_reset_in_traffic``        either port held in reset for exactly one rising edge, six times under traffic: link_down after it, retrain, full delivery
\                ``reset_both_in_traffic``             both ports reset in one cycle with packets always waiting, twice at each delay of 2 to 12: both come up on an INIT
\                ``reset_a_then_b``,                   A reset, then B 16 to 30 cycles later (or B, then A 0 to 60 later), 1 to 8 cycles each, twice at each delay of 2 to
                 ``reset_b_then_a``                    12 with packets always waiting: no flit of an earlier session arrives, then full delivery
\                ``reset_again_in_quiet_time``         A reset twice, 10 to 60 cycles apart, so the second reset falls in A's quiet time, at delays of 2 to 12
\                ``reset_sweep_delays_24_24``,         A reset, then B 0 to 149 cycles later at every gap under traffic, and the same with B first, at delays of 24 and 24,
                 ``reset_sweep_delays_24_0``,          24 and 0, or 0 and 24 (one test each), with the first port's next 16 or 40 INITs corrupted in turn by gap (both at
                 ``reset_sweep_delays_0_24``           every gap at ``RK_TEST_SCALE`` 2): no flit of an earlier session arrives, flits of it reach the first port after its
                                                       quiet time and are ignored, then full delivery
\                ``reset_stress_largest_delays``,      60 rounds of 1 to 4 resets of either port, 1 to 20 cycles long and 0 to 130 apart, with stalled receivers and CRC errors
                 ``reset_stress_random_delays``        at random, on INITs only or on any flit, at delays of 24 (or 0 to 24 each way, drawn every five rounds): full delivery
                                                       after each round
\                ``partial_write_byte_enable``         WRT with a byte-enable slot and 0 to 8 sectors, mixed with other traffic
``link_errors``  ``random_crc_errors``                 random errors both ways, a replay on each side
\                ``crc_error_three_packets``           errors on flits carrying data of three packets
\                ``crc_error_credit_returns``          errors on flits with credit returns, then the buffer fill check
\                ``crc_error_ack_and_replay_request``  errors on acknowledgements, then on the one flit carrying a replay request
\                ``crc_error_both_directions``         one error each way within a round trip, four times
\                ``replay_buffer_full``                delays of 24 and the replay request lost: the sender holds at 192 unacknowledged flits until the request is repeated
\                ``link_replay_errors_both_ways``      A's credit-only flit 3 and B's flit 2 lost, so B's request reaches A only in a flit A drops, and both waits end
\                ``link_replay_lost_request``          A's flit 1 and B's replay request lost: B repeats it 256 (within 8) cycles later and A resends flits 1 and 2
\                ``link_replay_ack_during_replay``     an acknowledgement frees a flit that the replay then resends, and A drops it without a second request
\                ``crc_error_three_responses``         errors on three flits that hold the tail of one answer, a whole one and the head of a third
\                ``ack_in_dropped_flits``              B's flit 0 and its resend lost: A sends new flits in all but 8 of 230 cycles, so takes acknowledgements from dropped flits
\                ``replay_repeated_until_it_arrives``  A's flit 6 and its first resend lost: B asks again 256 (within 8) cycles later and never a third time
\                ``second_request_restarts_replay``    delays of 24, A's flit k and B's request lost, then the first resend of k + 4 in the 192-flit replay: A sends at most four
                                                       more flits of that replay after B's second request arrives, then resends in order from k + 4, and B asks no more
\                ``crc_errors_in_quiet_time``          20 flits corrupted on their way into A in its quiet time after reset: no CRC error counted, A not up, then full delivery
``link_pack``    ``pack_efficiency``                   target (b) at the link port, below
\                ``full_rate_at_max_delay``            128-byte DAT packets at delays of 24 leave no flit with an empty slot
\                ``pack_four_request_headers``         200 REQ headers with one error: the backlog behind the replay leaves four to a flit
\                ``pack_tail_whole_head``              the answer stream below: flits hold the tail of one answer, a whole one and a third's head; only the last has an empty slot
===============  ====================================  ============================================================================================================================

The three ``link_replay_`` tests replay the counterexamples of the link replay
model, one per case file of the same name. They start from both ports up with
no traffic, stall the REQ receivers so that credit-only flits leave only when
a test frees an entry, and corrupt the named flits with the sequence mode. A
test whose case state is not reached fails. The acknowledgement case depends
on the port's replay start latency. It therefore sweeps the offset of B's
packet over ten values and needs the case at one at least. Acknowledgements
and replay requests taken from flits dropped for their sequence number (Design
review, R9) are covered by ``link_replay_errors_both_ways`` for the request
and by ``ack_in_dropped_flits`` for the acknowledgement, which fails as not
reached when A would not have filled its 192 entries in the stretch it
measures.

The ``link.packet`` points record each channel with each legal slot count and
WRT with and without a byte-enable slot, and ``link.event`` the cases of the
three groups, among them a replay restarted by a second request
(``replay_restarted``).

Packing efficiency
~~~~~~~~~~~~~~~~~~

``make figures-link-pack`` runs ``link_pack`` and prints
``FIGURE pack_efficiency_<n> <value> target <value>`` for n = 16 to 128
requested bytes. Port A sends 240 packets of a header and n/16 sectors with
every credit available and a PHY delay of 0. The efficiency is the data bytes
divided by 64 bytes per flit, over the flits from the first header to the last
data slot, and must be within 0.01 of n/(n+16). Any idle flit or flit with an
empty slot in that span before the last fails the test, and so does a stream
in which a source paused. A data channel takes one beat per cycle, which holds
fewer than four slots for n below 48. The packets therefore alternate between
DAT and WRT, to keep one waiting at the packer in each cycle.

The answer stream repeats DAT answers of 4, 4, 4 and 1 sectors, one beat each.
It offers 17 slots in four cycles and keeps the packer backlogged. Its period
of 17 slots moves the one-sector answer through every slot offset, so once
every four periods it lands between the tail of one answer and the head of the
next. A REQ source gives one header a cycle and never fills a flit alone.
``pack_four_request_headers`` builds its backlog with one CRC error, and 200
headers never exhaust the 256 credits. A new flit with an empty slot followed
by a new flit with two REQ headers or more left a header waiting and fails the
test. The first new flit after a replay is only counted, because the packer
may have filled it before the replay began, as the specification allows
(Packets).

Client unit testbench
---------------------

``rk_client_tb`` (``dv/unit/client/``) joins the client and the fabric port by
their client-side streams, ties off the recall port and sets ``CACHE_BYTES``
to 8,192 (8 sets of 8 ways), so evictions come after a handful of reads. The
``client_large`` group builds it at 65,536 bytes. Python drives the link side
of the client and the credit fabric ports once per cycle. The shared home of
``dv/fabric/`` runs around it, with delays that let a snoop meet a client miss
or writeback queued behind it and a CPU store land before a client read, a
snoop-only request, WbAcks that are held, delayed or sent ahead of the data,
error Comps for chosen lines with a chosen code, and the end of poison by a
whole-line CPU store. The fabric driver returns credits from a configurable
count (8, or 1 for the scarce-credit test) after a random hold, can hold any
channel in either direction, fails a beat sent without a credit, and checks
the ``txn`` ranges of the specification. A beat offered on the client's data
output to the fabric port (``m_cdat``) and not taken must stay unchanged, and
the waits are counted by kind. The link driver can hold back the beats of a
write after its first, and at a link down drop the packets on offer, including
a write cut after its first beat.

The per-line write order gives all expected values. A WriteSectors enters the
pending list of its line at its first beat and is placed at its WriteDone, and
a CPU store is placed when it is performed, or skipped while a GPU write of
its line is pending. A ReadSectors taken at cycle *t* must return one version,
no older than the newest placed at *t*, or that version with a prefix of the
pending writes. Each ReadSectors is paired with exactly one ReadData or
ReadError of its tag and mask, and each WriteSectors with one WriteDone.
ReadError and a failed WriteDone are accepted only on lines that the home
poisoned or was told to fail, and a failed WriteDone takes the write out of
the order. The fabric side also keeps, per line, the sectors the client may
hold dirty (``client_dirty.py``), from WriteSectors taken and RdUnique fill
sectors marked dirty, until a WriteBack or a SnpResp I gives the line up. Each
WriteBack mask and each dirty sector of snoop data must lie in that set (or in
the set at an earlier give-up, until the next Comp). This catches clean
sectors that come back as dirty, a fault that data values alone cannot show.
The snoop-only request merges snoop data only while the directory shows the
client in E, O or M. Otherwise the client has given the line up and may still
answer from its writeback buffer, so the data is dropped and must match the
line as it was when the client last gave the home dirty data, or a later
version. A test with requests outstanding and no handshake for 3,000 cycles fails.

Protocol-model cases
~~~~~~~~~~~~~~~~~~~~

The ``client`` group replays two cases of the protocol models, and
``client_faults`` a third. ``coherence_snoop_after_client_fill`` is a snoop
that reaches the client after the fill of a GPU read miss and before its
ReadData leaves, run on a CPU-memory line. The snoop arrives 1 to 7 cycles
after the CompAck, for each snoop kind (SnpInvalid, SnpInvalid and a
whole-line store, SnpShared) and for eight reads of 1 to 8 sectors, once with
``m_dat_ready`` high and once with it held low until 4 cycles after the snoop.
The ReadData must equal the line as filled, which is stricter than the model's
rule (Snoops to the agent).

``data_loss_case`` covers the second case only in part, because its GPU write
covers whole sectors. ``coherence_rdunique_keeps_other_dirty_sectors`` adds
the missing steps: a CPU dirties whole sectors, the GPU writes part of one or
two, the client's RdUnique asks for every partly written sector and gets the
CPU's sectors marked dirty, and when another CPU takes the line (or the client
evicts it) each moved and each written sector comes back dirty. The home keeps
its old copy of the moved sectors here, so a sector that the client dropped
cannot hide behind memory. ``chain_middle_error`` replays
``coherence_chain_middle_error``: eight 16-byte reads of an absent line open
three chained entries, the first Comp is good and the other two fail, and a
later read of sector 0 must hit without a request.

Test groups
~~~~~~~~~~~

=================  ================================================  ============================================================================================================================
group              test                                              checks
=================  ================================================  ============================================================================================================================
``client``         ``hits_misses_partial``                           credits returned after reset; misses, hits, partial hits, random masks, follow-ups
\                  ``byte_masked_writes``                            full and partial sectors to held and absent lines, four writes of one line back to back
\                  ``snoops_against_misses``                         SnpShared and SnpInvalid while the client's RdShared or RdUnique waits behind them
\                  ``snoops_against_writebacks``                     a snoop takes a line whose WriteBack is queued behind it; the WriteBack is stale
\                  ``data_loss_case``                                a CPU holds the line M; a GPU write of one whole sector keeps the other seven
\                  ``writeback_buffer_full``                         WbAck held 700 cycles; exactly 32 WriteBacks outstanding at the peak, nothing lost
\                  ``random_backpressure``                           random reads, writes, CPU loads, stores and evictions over 96 lines, random ready and gaps on every channel and credit
\                  ``scarce_credits``                                as above with one credit per fabric channel
\                  ``reset_in_traffic``                              reset with misses and writes in flight, a read offered through reset, poisoned lines
\                  ``link_down_orphans``                             no answer for requests taken before a link down, new requests served after it
\                  ``write_hits_and_upgrades``                       writes to lines in E, S, O and I with the requests of the table below; a second write hits in M; the WriteBack carries
                                                                     exactly the written sectors (at least them from O)
\                  ``upgrade_meets_snoop``                           a write in S or O whose RdUnique waits behind a CPU load, store, or store and eviction; the read and CPU load afterwards see
                                                                     the CPU's store with the GPU's bytes over it
\                  ``partial_hit_one_copy``                          six partial hits, each met by a CPU load, store, or store and eviction queued ahead of its RdShared: one copy each
\                  ``next_request_before_comp_ack``                  no response credit, so CompAcks wait; a second read or write of each of five lines
\                  ``error_completions``                             error Comps on reads, follow-ups, partial hits, upgrades and writes: an error answer each with the Comp's code, line
                                                                     unchanged
\                  ``poison_after_reset``                            after a reset every access to the E, O and M lines fails with POISON until a whole-line CPU store; S lines are served
\                  ``hold_each_channel``                             each channel in turn held 200 cycles with a burst of snoops and misses
\                  ``snoops_without_request_credits``                request credits held with 13 misses queued; snoops of 16 held lines and of a partial hit are answered
\                  ``snoops_against_full_writeback_buffer``          31 WriteBacks held; a dirty line takes the last entry while a CPU request waits for it, eight times
\                  ``empty_writes``                                  WriteSectors with no strobe to lines in I, E, S and O
\                  ``random_errors``                                 random traffic while a changing quarter of the lines fails every client request
\                  ``busy_sets_and_waiters``                         16 reads and writes of one set and eight reads of one absent line against a 300-cycle home, with a snoop of each
\                  ``contention``                                    four CPUs and the GPU on 30 lines of three sets, with back-pressure
\                  ``upgrade_takes_owner_dirty_sectors``             an upgrade from S while a CPU holds the line O with dirty sectors, which come back dirty
\                  ``error_completions_on_held_lines``               error Comps for an upgrade and for reads and partial writes of lines held S, O and M
\                  ``snoop_data_waits_for_data_credits``             no data credit for 120 cycles while snoops of 12 lines held M wait on ``m_cdat`` unchanged
\                  ``writeback_data_meets_snoops``                   eight dirty lines of one set evicted while a snoop of each is due, with two data credits
\                  ``read_hits_hold_fills``                          120 low-half read hits, one a cycle, keep 24 misses' fill beats waiting; every miss completes afterwards
\                  ``responses_with_acks_and_answers_held``          96 misses with no response credit and no answer taken, then every miss completes
\                  ``cover_points``                                  every ``client.event`` bin was hit, except the full-MSHR bins and ``no_credit_rsp_in``
``client_large``   ``mshrs_full_reads``                              160 misses against a 1,200-cycle home: exactly 128 RdShared outstanding
\                  ``mshrs_full_writes``                             the same with partial writes and RdUnique
\                  ``mshrs_full_snoops``                             26 snoops answered while all 128 MSHRs wait
``client_perf``    ``hit_latency``                                   target (c), the client's share
\                  ``snoop_hit_cost``                                target (c), snoops at one per 8 cycles
\                  ``sequential_sector_misses``                      16-byte reads through 48 missing lines, one a cycle: no REQ stall over 8 cycles while miss entries are free
\                  ``parked_reads_hold_no_hit``                      12 misses of one set, four parked for want of a way: a hit of another set has its first data within 12 cycles of its request
\                  ``rates_to_one_line``                             1,200 each of read hits, whole-sector writes, partial rewrites of one sector and partial writes of the sectors in turn, to
                                                                     one line held M and offered every cycle: one a cycle, and one every two cycles for the rewrites of one sector
\                  ``rates_to_one_set``                              the same over the eight lines of one set in turn
\                  ``rates_to_lines_in_turn``                        the same over 64 lines of eight sets in turn, as the reference
``client_faults``  ``write_cut_by_link_down``                        a write cut by a link down after its first beat is not performed, and the next write writes only its own bytes
\                  ``read_behind_snoop_after_reset``                 after reset a snoop and a miss of one set wait through the state walk, four times
\                  ``wb_ack_before_data``                            WbAck before the data of two victims; both carry their own line, sectors and data
\                  ``snoops_through_write_hits``                     1,200 write hits at one a cycle with a miss, a hit and a snoop every 16 cycles: every snoop taken within 5 cycles plus one
                                                                     per completion, every read within 12
=================  ================================================  ============================================================================================================================

``write_hits_and_upgrades`` and ``upgrade_meets_snoop`` expect the requests of
the specification's write rule (Requests from the agent) for ten pairs of the
client's copy and the write. For example, a partial write of sector 6 to a
line held E with sectors 0 to 3 sends RdUnique 0x40, and a whole write of
sector 4 to a line held O sends RdUnique 0. The store and eviction runs of
``upgrade_meets_snoop`` and ``partial_hit_one_copy`` make the CPU write the
line back before the client's request is served. A client that took a sector
from the copy the snoop removed would then return bytes from before the store.

``make figures-client`` runs ``client_perf``. The hit latency runs from the
cycle a ReadSectors is taken to its first ``m_dat_valid``, for single-sector
hits into an idle client, and must be at most 5 cycles.
``hit_latency_with_parked_reads`` counts from the first cycle the ReadSectors
is offered and must be at most 12. Hit throughput is measured over 1,000
single-sector hits offered every cycle to 32 resident lines, in turn and at
random, with and without a SnpShared every 8 cycles, and the loss must be at
most 15% for both (``snoop_hit_cost_percent`` and
``snoop_hit_cost_random_lines_percent``).

The ``rates_to_*`` tests first write 64 whole lines, eight in each set of the
8 KB testbench cache, so every line is M and every request hits. Each then
offers 1,200 requests of each kind with the queue kept full and measures
from the first offer to the last answer. Read hits, whole-sector writes of
sector 2 and partial writes of sectors 0 to 7 in turn must reach one a cycle,
and partial rewrites of sector 2 one every two cycles, as the architecture
gives for writes that read and write the same bank. Each fails below 0.95 of
its rate and prints ``FIGURE client_<kind>_per_cycle_<target>``, where the
target is ``one_line``, ``one_set`` or ``lines_in_turn``. A request that
misses fails the test, since it would measure the miss path.

The client's points record the sectors that reads and writes ask, each fabric
request kind and each snoop against each line state, and ``client.fill_race``
the protocol-model race above by snoop kind and distance from the CompAck.
``client.event`` records the cases of the tests above, each snoop against each
request in flight included.

Ownership rules
~~~~~~~~~~~~~~~

``rk_client_owner_checker`` is bound into ``rk_client``, so each test that
holds the client checks the rules that keep one owner for each dirty sector.
They are the rules that the client_snoop, client_mshr and client_owner jobs
prove (Formal proofs).

The rules below were seen to fail in ``make test-client`` on a one-line fault
planted in a copy of the RTL. These are deliberate test bugs and never enter
the product:

================================================================================================  =========================================
planted fault                                                                                     fails
================================================================================================  =========================================
``read_alloc`` in ``rk_client_pipe`` without ``!wb_match_any`` (a miss opened beside the buffer)  ``miss_not_in_buffer``
``lane_banks`` in ``rk_client_mshr`` without ``~held_valid_reg`` (fills write held sectors)       ``held_not_filled``, ``fill_skips_valid``
``snoop_hit`` in ``rk_client_pipe`` with ``&& !mshr_match_any`` added                             ``snoop_on_miss_answer``
a follow-up handed the line without the sectors the entry ahead filled                            ``miss_holds_cache_copy``
a dirty victim's way only marked busy                                                             ``victim_leaves_cache``
a read completion that writes the way's old state                                                 ``fill_keeps_home_state``
================================================================================================  =========================================

GPU port unit testbench
-----------------------

``rk_gpu_port`` runs alone in ``dv/unit/gpu_port/``, with the cocotbext-axi
``AxiMaster`` on ``s_axi``. On the link side a Python model of the host agent
keeps an image of CPU memory, applies each WriteSectors when it arrives, and
gives each ReadSectors one answer after a random delay, in any order: ReadData
with exactly the asked sectors, taken from the image when the answer is due
(in the epoch and attach tests, when the request arrives), or ReadError.
Answers can be held and released by rule, and a test can change the image as a
CPU store would. ``GpuPortModel`` and ``LinkScoreboard`` of
``dv/model/agents.py`` check both sides against the per-line write order as in
the top-level tests. The unit testbench also checks the port's rules of the
specification (GPU AXI4 slave) at both sides. A ReadSectors never reuses a tag
with an outstanding request of another line or an outstanding WriteSectors,
never asks a sector twice under one tag, and asks whole granules of a granule
in force since the last idle point. A WriteSectors has one slot per masked
sector plus the byte-enable slot and matches the oldest unsent write of its
line exactly. Rejected bursts and reads taken while the link is down never
reach the link. A ReadError makes SLVERR legal for each open read of its line
that needs one of its sectors. A write fails only if its WriteSectors was
sent before a link down or its WriteDone carries an error. Each output holds
until taken and is low in reset. ``mshr_count`` is zero at every idle point,
never exceeds 256, and never falls below the tags with a request outstanding,
and ``stat_read`` and ``stat_write`` have pulsed once for each AR and AW taken.

A test fails when no transfer happens for 3,000 cycles (5,000 or 6,000 in
tests that hold answers) while anything is outstanding. The port sends no
ReadSectors for about 260 cycles after reset, although it takes AR from the
first cycle. The directed tests therefore wait 300 cycles first.

Test groups
~~~~~~~~~~~

===================  =============================  ============================================================================================================================
group                test                           checks
===================  =============================  ============================================================================================================================
``gpu_port``         ``reads_few_ids``              300 random reads of 1 to 128 bytes (INCR and WRAP, sizes 4 to 64 bytes) on 4 IDs over 24 lines, ``m_req`` ready 70%
\                    ``reads_many_ids``             300 reads on 147 IDs over 200 lines, answers 2 to 120 cycles late
\                    ``merge_queued_and_followup``  every branch of the merge rule: two reads widen one queued request, a read inside the most recent unanswered request sends
                                                    nothing, unrequested sectors follow up on the same tag, and a read inside an older request opens a new MSHR
\                    ``granule_change_in_flight``   the granule grows while a read waits behind ``m_req`` and while a request is answered late
\                    ``every_granule``              reads at each granule, masks rounded out
\                    ``writes_and_epochs``          reads and partial writes on 6 lines and 8 IDs, many reads right after a write on its ID
\                    ``epochs_old_answers``         as above, with answers taken when the request arrives and given 20 to 150 cycles later
\                    ``back_pressure``              stalls on AR, AW, W (30%), R and B (60%), ``m_req``, ``m_wrt`` (60%) and answers (30%)
\                    ``write_epoch``                a read after an AW sees the write while an older read of the line waits for its answer
\                    ``write_closes_open_mshrs``    after an AW, reads inside two MSHRs' held requests and of an unrequested sector wait for WriteDone, then use a third tag
\                    ``one_request_per_read``       a CPU store between a request and a later overlapping read: the read attaches, follows up or opens an MSHR by the merge rule
                                                    and sees one copy
\                    ``reads_with_cpu_stores``      300 reads of 8 lines on 16 IDs while CPU stores rewrite whole lines
\                    ``reappend_then_attach``       the answer to a line's first request makes the walker re-append the reads that wait on its follow-up, and a read inside the
                                                    follow-up is issued 0 to n + 5 cycles after the answer (n reads on the MSHR), on a fresh line each time, in 6 shapes of 1 to
                                                    3 ready and 1 to 5 waiting reads, half with the late read on a waiting read's ID: in each shape one attach comes in the
                                                    cycle after the last re-append, every read returns its data in ID order, and the test fails if
                                                    ``walker_reappend_then_attach`` is never hit
\                    ``addresses_ahead_of_data``    groups of 4 AWs on 3 IDs, rejected writes among them, with W held back: every AW taken, reads of other lines taken
                                                    meanwhile, a read of the last line written sees the write
``gpu_port_limits``  ``full_mshrs``                 with answers held, exactly 256 reads of distinct lines are taken and AR then waits
\                    ``full_waiters``               with answers held at a 128-byte granule, exactly 1,024 reads of 32 lines are taken
\                    ``full_mshrs_with_writes``     exactly 256 reads and writes of distinct lines are taken with answers and WriteDone held
``gpu_port_errors``  ``read_errors``                ReadError on every request of some lines and on 30% of the requests of others
\                    ``late_answers``               one answer of an MSHR with a follow-up held while 700 other reads cycle every free MSHR: its tag is not reused
\                    ``error_with_followup_held``   one of a request and its follow-up fails while the other is held: its waiters get SLVERR, others OKAY after 300 other reads
\                    ``read_error_meets_data``      a request and its follow-up on one tag get a ReadData and a ReadError 0 to 8 cycles apart either way, then ReadErrors
                                                    of 8 requests come every 4 cycles inside 32 ReadData taken one a cycle: SLVERR exactly for the reads of failed requests, and
                                                    the test fails if ``read_data_and_error_one_mshr`` or ``read_error_in_data_stream`` is never hit
\                    ``rejected_reads``             FIXED, line crossing, WRAP of 3 beats and size 128 bytes, between legal reads on the same IDs
\                    ``rejected_writes``            line crossing and FIXED writes with W stalls; B follows the last W beat
\                    ``link_down``                  sent and queued reads, sent writes and reads taken while down get SLVERR; unsent writes go out after bring-up and get OKAY
\                    ``link_down_in_traffic``       the link goes down three times in random traffic for 50 to 200 cycles
\                    ``link_bounce_streaming``      64 reads lose their requests in a 4-cycle link down while REQ never empties: each gets SLVERR within 528 cycles
\                    ``link_return_stale_lines``    14 reads of 8 lines wait on the link at a link down, their answers held or their requests behind ``m_req``, and get SLVERR.
                                                    21 reads of those lines and of 6 others, taken once the link is back, get their data from requests sent after the return,
                                                    with the link back in the second cycle, inside the walk and after it
\                    ``reset_in_traffic``           reset with reads and writes outstanding, an AR queued as reset ends
\                    ``one_edge_reset_in_walk``     ``rst_n`` low for exactly one rising edge half way through the walk after a link down with 48 reads outstanding,
                                                    then random traffic to completion
\                    ``one_edge_reset_aw_queued``   ``rst_n`` low for exactly one rising edge while a rejected write waits at AW queue entry 1 for its W beats, then
                                                    random traffic to completion
\                    ``statistics_error_bursts``    ``stat_read`` and ``stat_write`` count rejected bursts, reads taken while down and an AR taken as reset ends
``gpu_port_perf``    ``r_throughput``               600 full-line reads on 64 IDs, no back-pressure
\                    ``r_throughput_64b``           1,500 reads of sectors 0 to 3 of successive lines, every answer queued the cycle after its request
\                    ``r_throughput_shared``        1,600 16-byte reads, one per sector of 200 lines on IDs 0 to 7, at a 128-byte granule
\                    ``sector_zero_back_to_back``   1,500 reads of sector 0 of successive lines, each answered by one sector the cycle after its request, so at least 90% of
                                                    the answers follow the one before in the next cycle, as from flits [H, s0, H, s0]: data, R rate and ``s_dat_ready``
\                    ``b_throughput``               4 rounds of 240 writes, full-line and partial on IDs 0 to 3, WriteDones held until all are sent, then offered one per cycle
\                    ``r_and_b_throughput``         128 writes on IDs 0 to 3 with WriteDones held, released at once under 1,500 64-byte reads on IDs 0 to 7, and 128 more
                                                    under 800 full-line reads, then the same under 4,000 64-byte and 1,600 full-line reads that read each line four times on
                                                    IDs 0 to 3: R beats and B handshakes per cycle from the first B, over the cycles in which both have work
\                    ``b_bounded_under_reads``      32 full-line writes on IDs 600 to 631, their WriteDones released together under 6,000 64-byte reads, four of each line on
                                                    IDs 0 to 3: every B within 64 cycles of its WriteDone while R is busy
\                    ``b_wait_under_streams``       27 read streams in turn (16, 64 and 128 bytes, on ID 0, on IDs 0 to 63 and four of each line on IDs 0 to 3), each with 32
                                                    and with 128 WriteDones released at once and with 128 released 4 to 16 cycles apart: every B within 64 cycles of its
                                                    WriteDone, none lost, reads checked by the scoreboard
\                    ``r_and_b_under_write_burst``  128 full-line writes on IDs 512 to 639, their WriteDones released together 600 cycles into 2,400 64-byte reads offered
                                                    one a cycle, once reading 600 lines four times (offsets 0, 64, 0, 64 on IDs 4i to 4i+3) and once 2,400 lines once each:
                                                    R and B rates from the first B to the last, every B within 64 cycles of its WriteDone
\                    ``b_wait_behind_read_errors``  32 full-line writes on IDs 600 to 631 with WriteDones held, then 200 16-byte reads of 200 lines on IDs 0 to 199 with
                                                    answers held; the 200 answers are let go together, ReadData back to back on ``s_dat`` and 19, 2 or 60 ReadErrors on
                                                    ``s_rsp``, and the WriteDones join ``s_rsp`` 4 cycles later: every B within 64 cycles, R and B rates, SLVERR exactly
                                                    for the reads answered by ReadError
\                    ``statistics``                 every statistics output checked exactly, below
\                    ``rejected_write_late_data``   12 rejected writes with W 2 to 10 cycles behind AW, each followed by writes and reads that must complete within 2,000 cycles
\                    ``rejected_writes_in_a_row``   runs of 2 to 5 rejected writes, each followed at once by a legal write; B in per-ID order
``gpu_port_flush``   ``flush_reads_in_flight``      12 reads of a 4 KB page held on the link with old data: drained waits for all, and reads after the release see the CPU store
\                    ``flush_coalesced_read``       a flush meets an MSHR with four waiters and a follow-up while 24 reads of the page stream in
\                    ``flush_reads_in_intake``      one read of the page offered 0 to 7 cycles before the flush
\                    ``flush_meets_followup``       a follow-up waiting for ``m_req`` when the flush closes its MSHR goes out and is waited for
\                    ``flush_holds_new_reads``      reads of the page wait at AR until the release, reads offered ahead go on, a second flush follows at once
\                    ``flush_big_page``             a 64 KB flush under 400 random reads and writes of the page and its neighbours
``gpu_port_order``   ``write_dones_under_reads``    writes on IDs 0 to 3 with up to 96 WriteDones held and let go in shuffled bursts of 1 to 40, under four read streams in
                                                    turn (on IDs 0 to 3 and on 93 IDs over the 1,024, four reads of each line and one), R and B ready 80% and 70% in two of
                                                    them: every read's data, per-ID order on R and B, and one B OKAY after each WriteDone
\                    ``write_dones_link_down``      as above with 15% of the WriteDones erroring, and in each of 9 rounds a link down while 8 to 40 WriteDones land, in the
                                                    cycle the k-th is offered, in the cycle after the k-th is taken (k from 1 to 8) or 0 to 30 cycles after the burst starts,
                                                    with the link back 2 to 300 cycles later: one B per write, with the BRESP below, and SLVERR for every read open at the
                                                    link down that no ReadData beat of its sectors had reached since its AR
\                    ``waiter_slots_reused``        at a 128-byte granule, reads of one or two sectors eight to a line on all IDs and one write in ten on IDs 0 to 7: with
                                                    every answer held exactly 1,024 bursts are taken, then answers are let go at about one a cycle while 6,000 reads keep the
                                                    intake full and R and B ready toggle between 100%, 70% and 40%, and no more than 1,024 bursts are ever open
\                    ``link_down_cuts_answer``      at a 128-byte granule, reads of sectors 0 to 3, 0 and 1, and the whole line share one ReadSectors, and the link goes down in
                                                    the cycle the port takes the first four-slot beat of its ReadData: the whole-line read gets SLVERR, and the other two, whose
                                                    sectors all came in that beat, get OKAY with their data or SLVERR
\                    ``answers_in_any_order``       3,200 reads of 16 to 128 bytes that follow up on each other in few lines and 400 writes, in four rounds; 35% of the
                                                    ReadSectors answered by ReadError, so that ReadData and ReadError of one MSHR come in one cycle or the next, and answers
                                                    held and let go in bursts of 4 to 128 so that ReadData comes back to back beside ReadErrors and WriteDones: every
                                                    read's data or SLVERR, BRESP, per-ID order, ``s_rsp_ready`` high from the second cycle after reset, every B within 64
                                                    cycles of the cycle its WriteDone would be offered with every RSP packet ahead of it taken at once
===================  =============================  ============================================================================================================================

The flush tests drive ``s_flush_*`` as the maintenance engine would, with the
release 12 cycles after ``m_flush_drained`` rises. A monitor fails the test
when a read of the page is taken after the flush's transfer cycle and before
its release, or when ``m_flush_drained`` rises while a read of the page taken
in or before the transfer cycle has data still to deliver. The rejected-write
tests hold each write's W beats until a random number of cycles after its AW
is first offered, and then let them through with random gaps.

An MSHR that waits on the link at ``link_down`` is stale, and the walk that
visits one MSHR a cycle from 16 cycles after ``link_down`` aborts it, so a
read that joined it after the return would fail. ``link_return_stale_lines`` runs three rounds. In the first the
link is back two cycles after ``link_down``, before the walk starts. Before
the second round 170 reads pass through the MSHRs, so that the stale MSHRs
are numbered near 200 and the walk reaches them long after the link is back
(24 cycles after ``link_down``). In the third the link comes back once every
stale read has its SLVERR and the walk is over. The test fails if, in one of
the first two rounds, a stale line gets no read that the bin
``read_after_return_stale_mshr`` below counts, or if the third round has one.

The ``gpu_port_order`` tests take the link down without waiting for a packet
boundary on ``s_dat`` and ``s_rsp``, so a WriteDone can be taken in the cycle
of ``link_down``. A write whose WriteSectors was sent and whose WriteDone had
not been taken by then must get SLVERR, and one whose WriteDone was taken may
get OKAY or SLVERR. The host model performs no write that it answers with an
erroring WriteDone, and that write must get SLVERR whatever the link does.

The meetings these tests aim at happen inside the distributor, between a
WriteDone walk and an abort walk of one MSHR, a promotion and a walk, or a
dispatch and an attach on one ID list. We count the nearest events that the
ports show in the cover point ``gpu_port.meeting``, whose bins are hit only by
``gpu_port_order``. The group's tests fail when a bin that they aim at is not
hit.

=====================================  ========================================================================================================
bin                                    counted when
=====================================  ========================================================================================================
``r_last_with_b``                      an R last beat and a B are taken in one cycle
``r_last_with_b_same_id``              the same, with ``rid`` equal to ``bid``
``r_successor_near_last_beat``         an AR is taken while one read of its ID is open, at most 8 cycles before that read's last beat
``b_successor_near_b``                 an AW is taken while one write of its ID is open, at most 8 cycles before that write's B
``write_done_pair_in_order``           the WriteDones of two neighbouring writes of one ID are taken 1 to 3 cycles apart, the older first
``write_done_pair_reversed``           the same, the younger first
``write_done_overtakes_same_id``       a WriteDone is taken while an older write of its ID has sent its WriteSectors and has no WriteDone
``write_done_burst``                   WriteDones are taken in 8 cycles in a row
``write_done_error``                   a WriteDone with a non-zero ``ERR`` is taken
``write_done_in_link_down_cycle``      a WriteDone is taken in the cycle of ``link_down``
``write_done_cycle_before_link_down``  a WriteDone is taken in the cycle before ``link_down``
``write_done_b_owed_at_abort``         the B of a write whose WriteDone was taken 0 to 2 cycles before ``link_down`` comes more than 16 + *t*
                                       cycles after ``link_down`` (*t* the write's tag), when the walk has reached its MSHR
``waiters_full``                       1,024 bursts are open (taken and not yet answered), counted once a cycle
``waiter_reused_after_r_and_b``        an AR or AW is taken with 1,020 or more bursts open, within 4 cycles of both an R last beat and a B
=====================================  ========================================================================================================

``gpu_port.read.*`` and ``gpu_port.write.*`` are the top-level points plus
the beat size, ``gpu_port.link.followup`` records follow-ups, and
``gpu_port.event`` the cases of the tests above. Its bin
``walker_reappend_then_attach``, an attach through the wait-list tail
forwarded from the walker's re-append to its MSHR in the cycle before, is
sampled inside the distributor, and random traffic on the CI seeds never
reaches it. Its bin ``read_after_return_stale_mshr`` counts reads taken once
the link is back up, of a line whose newest ReadSectors was on the link at the
last link down, while a read of the line from before it is still open and
early enough to reach the MSHR table before the walk reaches that request's
tag. For example, a read of a line whose stale request has tag 192, taken 30
cycles after ``link_down``, is counted, because the walk cannot visit MSHR
192 until 208 cycles after ``link_down``. The bin ``sector_zero_back_to_back``
counts a run in which ``s_dat`` takes one-sector answers for sector 0 of two
lines in consecutive cycles.

ReadData answers and ReadErrors reach the coalescer on two ports of their
own, and both can carry one MSHR in one cycle. The bins
``read_data_and_error_one_mshr`` and ``read_error_in_data_stream`` are
sampled on those ports inside the GPU port. The first counts a cycle in which
both ports answer the same MSHR, for example the ReadData of a request and the
ReadError of its follow-up. Only one offset between the two answers at
``s_dat`` and ``s_rsp`` gives that cycle, so ``read_error_meets_data`` sweeps
the offset. The second counts a ReadError that arrives while ReadData answers
come in that cycle and the one before.

Statistics and R rate
~~~~~~~~~~~~~~~~~~~~~

In random traffic the ports do not show which MSHR a read joined, so most
statistics are bounded there and checked exactly in ``statistics``. At every
idle point ``stat_followup`` is at least the ReadSectors sent on a tag that
had one outstanding and at most those sent on a tag whose previous
ReadSectors was for the same line. ``stat_read_merged`` is at most the legal
reads less the ReadSectors that certainly opened an MSHR. The sectors
discarded are at most, for each ReadData, its sectors less one, and zero where
only the 16-byte granule was in force.

``statistics`` builds each line's reads so that they join one MSHR whatever
the timing: a first read asks for its granules, 0 to 2 reads fall inside them,
and up to 3 reads ask only for sectors not asked yet. All answers are held
while a round of 10 lines and 3 writes is issued. Once no request has been
sent for 60 cycles, each line must have used one tag and asked each sector
once, ``stat_read`` and ``stat_write`` must equal the reads and writes,
``stat_read_merged`` the reads less 10, ``stat_followup`` the ReadSectors less
10, and ``mshr_count`` 13. After the drain the sectors discarded must equal
the sectors asked less the sectors some read needed. For example, at a 32-byte
granule a read of sectors 1 to 4 asks sectors 0 to 5, and with a later read of
sectors 6 and 7, sectors 0 and 5 are discarded.

``r_throughput`` counts R beats between the 100th and the 100th from last and
prints ``FIGURE r_beats_per_cycle``, failing below 0.98, with the link model
answering 10 to 40 cycles after each request. ``r_throughput_64b`` prints
``FIGURE r_beats_per_cycle_64b`` and also fails when ``s_dat_ready`` is low
for more than 4 cycles in a row. ``r_throughput_shared`` serves eight waiters
on eight IDs with every answer and prints ``FIGURE r_beats_per_cycle_shared``,
failing below 0.98 and naming the longest pause of R.
``sector_zero_back_to_back`` prints ``FIGURE r_beats_per_cycle_sector_zero``
and fails below 0.98, when ``s_dat_ready`` is low for more than 4 cycles in a
row, or when fewer than 90% of the answers follow the one before in the next
cycle. Each ``s_dat`` beat carries one packet, so the link port hands on a
flit of two packets as two beats in consecutive cycles, which is what the test
drives. ``b_throughput`` runs
four rounds of 240 writes to distinct lines, alternately full-line and
partial, and holds all WriteDones until the round's WriteSectors have all gone
out, so that the write intake (two W beats a full line) stays out of the
figure. The WriteDones are then offered on ``s_rsp`` one per cycle with
``bready`` high. It counts B handshakes without the first and last 24 of each
round, prints ``FIGURE b_beats_per_cycle`` and fails below 0.98, or when
``s_rsp_valid`` or ``bready`` falls inside the window. No reads run beside the
writes.

``r_and_b_throughput`` releases each batch of 128 WriteDones, offered on
``s_rsp`` one per cycle, once its read stream has delivered 300 R beats, and
from the first B counts R beats and B handshakes over the cycles in which both
channels have work (R has work while the oldest open read of some ID has had
its answer offered and still owes beats). It prints
``FIGURE r_beats_per_cycle_with_b_64b`` and
``FIGURE b_beats_per_cycle_with_r_64b`` for the 64-byte reads,
``FIGURE r_beats_per_cycle_with_b`` and ``FIGURE b_beats_per_cycle_with_r``
for the full-line reads, the same names ending ``_64b_four_per_line`` and
``_four_per_line`` for the streams that read each line four times, and fails
when any is below 0.98. In those streams one answer offers R four bursts, so
R always has work. As in ``b_throughput`` it also fails when ``s_rsp_valid``
falls between the WriteDones or a ready falls inside the window, and it
reports the case as not reached when R has no work in more than 4 cycles of
the B burst before the stream ends. B still owed after the stream has ended
only lowers the B figure.

``b_bounded_under_reads`` takes its bound from the requirements' one beat a
cycle on R and on B. B has its own channel, so 32 WriteDones taken one a
cycle owe their last B about 32 cycles after the release, and each B must
come within 64 cycles of its own WriteDone. The stream must still be running
64 cycles after the last WriteDone, or the case is reported as not reached.
The test names each late B with its ID, the cycles of its WriteDone and its B,
and the R beats in between.

``b_wait_under_streams`` applies the same 64-cycle budget to more streams.
Neither the specification nor the architecture bounds a B wait in cycles, so
the budget is the one the README gives for the longest B wait. Here a wait
runs from the first cycle the WriteDone is offered on ``s_rsp``, and every
write has an ID of its own (600 upwards), so each B is matched to its
WriteDone by ID. Reads are kept
96 ahead of the intake until the last B plus 100 cycles, so R always has
work, and a stream in which R gives no beat for more than 64 cycles while
a B is owed counts as not reached. The test writes
``FIGURE b_wait_longest_<stream>`` for each stream and logs the median wait
and the longest run of cycles in which a B was owed and none was given.

``r_and_b_under_write_burst`` runs two batches of 128 full-line writes on IDs
512 to 639, each under 2,400 64-byte reads offered one a cycle, read *n* on
ID *n* modulo 1,024. The first stream reads 600 lines four times at offsets
0, 64, 0 and 64, and the second reads 2,400 lines once each, so both last as
long. The WriteDones are held until every WriteSectors is out and released
together 600 cycles after the stream's first AR. The host model answers each
ReadSectors 19 cycles after ``m_req`` takes it, which is the latency a device
agent sees at this port with both PHY delays at 2 cycles and a far side that
answers 8 cycles after a ReadSectors reaches it (3 cycles from ``m_req`` to
``m_phy_flit``, 2 + 8 + 2 beyond it, and 4 from ``s_phy_flit`` to
``s_dat_valid``). From the first B of a batch to its last, R must carry at
least 0.668 beats a cycle and B at least 0.335, which are the test's own
floors (the README judges the figures against one beat a cycle each), and
every B must come
within 64 cycles of the first cycle its WriteDone is offered. The test prints
``FIGURE r_beats_per_cycle_under_write_burst_<stream>``,
``FIGURE b_beats_per_cycle_under_write_burst_<stream>`` and
``FIGURE b_wait_longest_under_write_burst_<stream>`` for ``four_per_line`` and
``one_per_line``. As in ``r_and_b_throughput``, it fails as measuring the
testbench when a ready falls between the first and last B or ``s_rsp_valid``
falls between the WriteDones, and it reports the case as not reached when R
has no work in more than 4 of those cycles or the stream ends before the last
B is due.

Register block unit testbench
-----------------------------

``rk_regs_tb`` (``dv/unit/regs/``) holds two ``rk_agent_regs``, one with each
map and its own APB bus, with all inputs of both builds driven at rates from
idle to a pulse in every cycle. Offsets and fields come from
``sw/rk_c2c_regs.h`` (``regs_map.py``), so the tests check software's view of
the map, and a missing or unparsable header fails every test. The model
(``regs_model.py``) is the specification's map, stepped once per clock edge,
with the staging given in Rapakivi-C2C architecture (Register block). A
scoreboard checks ``cfg_granule``, ``irq`` and the ring outputs in every
cycle, ``pready`` and ``pslverr`` of each access, and ``prdata`` against the
model's state in the setup cycle. A counter must also equal the events driven
once the streams stop, and so must the sum of the shadows of a series of
snapshots with clears. The block holds ``pready`` high in reset, which the
agent top gates. The tests therefore check only that a write in reset changes
nothing and that an access in the first cycle after reset completes normally.
A test fails when no APB transfer completes for 200 cycles while an access
waits.

=====  ================================  ============================================================================================================================
group  test                              checks
=====  ================================  ============================================================================================================================
regs   ``reset_values``                  every register of both maps after reset, ID and VERSION
\      ``control_and_enable``            random words written to CONTROL and IRQ_ENABLE and read back
\      ``status_follows_inputs``         STATUS while ``link_up``, ``filter_trusted`` and ``ring_busy`` toggle
\      ``interrupts``                    events, clears and enables at three rates, ``irq`` every cycle
\      ``error_log``                     ERROR_LOG around clears of PROTOCOL_ERROR at three rates
\      ``error_log_directed``            ERROR_LOG after a clear with no new error, and an error in the clearing cycle
\      ``clear_in_event_cycle``          each IRQ_STATUS bit cleared in the cycle of its event, and the other build's bits never set
\      ``counters``                      every counter and gauge in five phases of rates
\      ``snapshot_and_clear``            13 snapshots with clears whose shadows add up to the events driven, then random snapshots, clears and shadow reads
\      ``filter_high_mark``              FILTER_HIGH over steps of FILTER_VALID, after a clear, at 8,192
\      ``error_logs_directed``           each class: first error kept with three later ones counted, a clear with an error in its cycle, a clear alone
\      ``error_logs``                    every log register read and cleared at random under four rates
\      ``error_logs_count_every_error``  on both maps, three protocol errors in a cycle into an empty log (COUNT 2), six in two cycles (COUNT 8), four as CODE is
                                         written (COUNT 3)
\      ``ring_directed``                 size, tail masking, base and size writes refused while enabled or busy and sizes outside 1 to 16, ring error with RESTART
\      ``ring_registers``                random ring register accesses while the ring inputs change
\      ``undefined_offsets``             every undefined word offset of each map, and writes to read-only registers
\      ``random_traffic``                every kind of access under random rates
\      ``reset_in_traffic``              16 resets of one to five cycles in traffic, writes offered in reset, a write and a read from the first cycle after
\      ``cover_points``                  every ``regs.event`` bin was hit
=====  ================================  ============================================================================================================================

Counter wrap and a saturated error count are not reached, because they need at
least 2^32 / 8 cycles. Unaligned offsets are not tested, because APB leaves
their result unpredictable.

``regs.dev.*`` and ``regs.host.*`` record each offset read and written, each
IRQ_STATUS and IRQ_ENABLE bit, each granule and error code, and the slot and
sector counts per cycle, and ``regs.event``, shared by both maps, the timing
cases of the tests above.

Remote filter unit testbench
----------------------------

The filter's pipeline, recall trackers and victim queue can only be pushed
into their corners from its own ports. ``rk_filter_tb`` (``dv/unit/filter/``)
holds one ``rk_filter`` with 8,192 entries for the ``filter`` group and 64
(eight sets) for ``filter_small``. Python plays the units around it:

================  ================================================================================================================
part              contents
================  ================================================================================================================
handler           128 trackers, the last sixteen for MemWrite, one host operation at a time, park on PARKED, replay on a wake of
                  the set, answer 2 to 30 cycles after GRANTED or UNCOVERED; drives the blocked bits from its own snapshot of the
                  trackers granted in the region
link port         takes up to two answers a cycle and sends them in order 2 to 6 cycles later, up to four a cycle; takes and drops
                  every Recall while the link is down
host              takes Recall with random ready and answers RecallAck 4 to 60 cycles later, or holds it; can send DeviceFlushDone
                  and stray RecallAcks
GPU               lookups from a directed queue or at a random rate
maintenance       one drain at a time
================  ================================================================================================================

Reference model
~~~~~~~~~~~~~~~

The model (``filter_model.py``) keeps the entries as the ports show them and
is stepped by the host results, the snapshots, each RecallAck and
DeviceFlushDone. It does not predict the pseudo-LRU victim but checks that
each result is legal:

* An insert is GRANTED when its region is valid, or when the region has no
  entry and the set has a free way, and PARKED otherwise. A MemWrite is
  GRANTED while untrusted, else GRANTED or UNCOVERED by coverage, and never
  parks.
* A grant in a region snapped in an earlier cycle is a fault, and a grant in
  the snapshot's cycle adds its line to the Recall's mask.
* A snapshot names a free tracker and a valid entry that is not recalling, in
  a full set or in the running drain's range, and the Recall carries the
  tracker's tag, the region's first line and exactly the lines granted since
  the region was inserted.
* A wake of a set comes within 160 cycles of a RecallAck that freed a way
  there while a tracker was parked on it, and the drain's done only when no
  entry of the range is valid or recalling.

A result may lag a way freed or a victim picked by up to eight cycles, and no
other race is forgiven. A line is host-held from the cycle after the
acceptance of the operation that was granted until the cycle after the
RecallAck that freed its entry, and a lookup in the cycle of that RecallAck
may answer either way. The model takes the set clear to end ``ENTRIES`` / 8
cycles after reset, give or take eight. Lookups must be answered in order,
with their ID, within 8 cycles, except those a reset cuts off, which get no
answer. The statistics must match the model at the end. When a Recall is first
offered, each answer granted in its region up to the snapshot must have been
sent in a flit, a Recall is never sent twice between two link downs, and after
a link down each unacknowledged recall is sent again. A test fails when
nothing moves for 3,000 cycles while the handler or a lookup waits.

Test groups
~~~~~~~~~~~

Unless a test needs it sooner, DeviceFlushDone comes ``ENTRIES`` / 8 + 100
cycles after reset.

================  ===================================  ============================================================================================================================
group             test                                 checks
================  ===================================  ============================================================================================================================
``filter``        ``random_traffic``                   30 rounds of 40 inserts and MemWrites over six sets of 11 regions, lookups in 80% of the cycles, a drain every fourth round
\                 ``bypass_at_every_distance``         eight inserts of one set 1, 2, 3 and 4 cycles apart, each looked up one cycle and that distance behind; a ninth region takes
                                                       a victim whose Recall carries both lines of a pair
\                 ``filter_bypass_at_distance_two``    the case file: lookups one and two cycles behind an insert answer host-held
\                 ``filter_victim_queue_progress``     the full-size case file: all 32 trackers in a drain, two MemReads of a full set park and queue it, a RecallAck grants both
\                 ``victim_queue_all_trackers_busy``   32 victim recalls held and eight more full sets queued, all served once RecallAcks flow
\                 ``full_set_recall_under_way``        three new regions park on a full set while its victim recalls, no second recall starts
\                 ``lookups_around_recall_ack``        a lookup of the victim's lines in every cycle around its RecallAck, four times
\                 ``untrusted_start``                  before DeviceFlushDone every lookup is host-held and MemWrites are granted
\                 ``flush_done_at_once``               DeviceFlushDone during the set clear
\                 ``lookup_latency_and_order``         a lookup in every cycle among 300 host operations
\                 ``reset_in_traffic``                 reset in mid-traffic, then a lookup, an insert and a drain in the first cycle after it
\                 ``reset_one_edge_in_traffic``        the same with ``rst_n`` low for exactly one rising edge
\                 ``reset_around_recall_ack``          ``rst_n`` low for one rising edge right after a RecallAck is taken, with its tracker done, and again with a RecallAck
                                                       for no recall offered in the reset cycle
\                 ``duplicate_recall_ack``             three RecallAcks with no recall outstanding change no entry
\                 ``link_down_resends_recalls``        six Recalls unacknowledged, the link down for 40 cycles, each sent once more
\                 ``drain_with_traffic``               a drain of three ranges while host traffic runs outside them
\                 ``lookups_behind_present_inserts``   lookups 0 to 6 cycles behind inserts that write nothing back, all host-held
\                 ``grant_and_park_around_snapshot``   an insert 2 cycles before to 13 after its region's drain: GRANTED with the line in the Recall, or PARKED and granted on wake
\                 ``drain_under_inserts``              a drain of 16 sets of four entries, with reads inserting regions of the range, ends within the specification's length
\                 ``drain_under_hop_stream``           three drains of 16 regions, a MemRead of the walked set in every cycle: each ends within the specification's length
\                 ``lookups_through_drain``            a lookup in every cycle through drains of 64 sets, one with no entry of its range and one that recalls 16 entries with
                                                       RecallAcks held: up to their release, lookups lose at most one cycle in five and one for each recall started, and every
                                                       refusal not charged to a recall start comes 5 cycles or more after the previous such refusal
``filter_small``  ``random_traffic_small``             40 rounds over all eight sets, 12 regions each, so recalls never stop
\                 ``link_down_resends_recalls_small``  eight Recalls resent, one per set
\                 ``drain_under_hop_stream_small``     as at full size, two entries in each set
\                 ``lookups_through_walk_hold_small``  a drain step decides on a row bypassed from an insert, a second insert comes 1 to 11 cycles later and a lookup is offered
                                                       in every cycle: lookups lose only the two cycles of each insert and one for the step and its repeat
================  ===================================  ============================================================================================================================

``filter_small`` also runs ``bypass_at_every_distance_small``,
``full_set_recall_under_way_small``, ``lookups_around_recall_ack_small``,
``reset_in_traffic_small`` and ``drain_under_inserts_small``, the full-size
tests of those names over all eight sets.

A set holds one recalling entry at a time, and a drain step that meets a set
with a recall under way retries later. A set whose ways are all recalling
therefore cannot be reached, and ``full_set_recall_under_way`` covers the full
set with its one victim recalling instead.

The filter's points record each host result, lookup latency and answer, and
each bypass distance from 1 to 4 cycles for host operations and lookups, and
``filter.event`` the recall, park, race, untrusted, reset and drain cases of
the tests above, among them a drain with a lookup offered in every cycle
(``lookups_through_drain``).

Host-request handler unit testbench
-----------------------------------

``rk_handler_tb`` (``dv/unit/handler/``) joins ``rk_device_agent``, with a
64-entry filter so that host requests park and recalls never stop, to an
``rk_link_port`` that stands in for the host agent, through two PHY lanes at a
delay of 4 cycles. The GPU AXI slave is tied off.

=========  ================================================================================================================
part       contents
=========  ================================================================================================================
host       MemRead and MemClaim on REQ and MemWrite on WRT (one in five with a byte-enable slot) under 128 tags;
           DeviceFlushDone once the link is up; RecallAck 10 to 80 cycles after each Recall, or held
GDDR       ``m_axi`` slave with random ready, 4 to 60 cycles of latency (1 to 300 in some tests), R and B in any order
           across IDs, SLVERR or DECERR for chosen lines, write data possibly ahead of its AW
GPU L1s    ``m_inval`` with random ready, one acknowledgement per invalidation in order, 1 to 30 cycles later
GPU L2     lookups of lines whose invalidation for a MemRead or MemClaim was offered
=========  ================================================================================================================

GDDR is an image of the lines. Requests of one line are served in the order
the filter grants them, which the ports do not show. Each answer is therefore
paired with its GDDR access when it arrives: a MemReadData must equal a
completed GDDR read of its line taken after the request was sent, and a
MemWriteDone needs a completed GDDR write with exactly the strobes and bytes
of its mask and byte enables. Each such access, and each MemClaimDone, needs
an invalidation of the line acknowledged after the request was sent and before
the access. Two GDDR accesses of one line are never open together when one
writes, and each burst is a full-line INCR with an ID below 0x80. A failed
read gets MemError with ``ERR`` 1 for SLVERR and 2 for DECERR, and a write
MemWriteDone with the same code. A lookup taken after a line's invalidation
was offered must answer host-held until the region's RecallAck, and between
the flit that carries a Recall and the RecallAck no answer for a line of that
region may leave the device. A test fails when nothing moves for 4,000 cycles
while requests are outstanding.

=============  ========================================  ============================================================================================================================
group          test                                      checks
=============  ========================================  ============================================================================================================================
``handler``    ``random_host_requests``                  500 requests over 96 regions, latencies changed every 50, lookups in half the cycles
\              ``per_line_order``                        writes, reads and claims of eight lines in random order, five at a time per line
\              ``gddr_errors``                           SLVERR and DECERR on reads, writes and claims of three lines
\              ``out_of_order_gddr``                     200 requests at GDDR latencies of 1 to 300
\              ``parking_and_replay``                    reads and claims of 40 regions in two sets, RecallAck 20 to 150 cycles late
\              ``write_trackers_with_reads_parked``      112 MemReads park behind a held recall, and 16 MemWrites still complete
\              ``orphans_at_link_down``                  host port reset with 40 reads waiting on GDDR (Design review, R7): 40 new requests reuse the tags, get only their answers
\              ``recall_after_answers``                  every region of a full set has a read on slow GDDR when a ninth needs a victim, six times
\              ``parked_read_sees_later_write``          a MemWrite of a line whose MemRead is parked is performed first, and the MemRead returns its data, four times
\              ``counters_from_reset``                   device counters zero after bring-up, then equal to the requests and regions sent
\              ``protocol_error_log``                    each device protocol error logs its line or tag with COUNT 0, later ones add to COUNT, a write to CODE clears the log
\              ``recall_ack_tag_above_trackers``         RecallAcks with TAG 0x025 and 0x805 while tracker 5 waits: protocol errors with 0x025 logged and COUNT 1, and the recall
                                                         completes on its own RecallAck
\              ``memory_error_log``                      SLVERR and DECERR one at a time: the first one's code and line, COUNT of the rest
\              ``recall_bound_under_answer_stream``      MemReadData of 42 regions at 0.9 of link rate while six victims are recalled: each Recall within the specification's bound
\              ``command_fetch_between_host_reads``      AR held while 64 MemReads and a fetch wait: at most two handler bursts go ahead of the fetch, four times
\              ``page_flushes_with_host_traffic``        24 PAGE_FLUSH and FENCE among 320 host requests: invalidations in ring order, no flush done before its page is acknowledged
\              ``ring_alone_from_reset``                 fetches and page invalidations as the first users of GPU memory and the L1 port
=============  ========================================  ============================================================================================================================

The recall bound is checked at the device agent's own link port
(``dv/unit/handler/recall_bound.py``). The monitor counts the answers the port
takes, notes the counts at each victim pick and whenever an answer of the
picked region is taken before its Recall, and numbers the answer headers in
the flits on ``m_phy_flit``, each leaving two cycles before it shows there. A
Recall must rise on ``s_snp_valid`` no earlier than the last answer it follows
has left and no later than the specification's bound. The error log tests of
this group and of ``proxy`` use ``dv/model/error_logs.py``. The ring tests
write commands straight into the GDDR model, which then also serves command
fetches and takes page invalidations in the order the flushes were posted.

``handler.event`` records the cases of the tests above, among them 112 reads
parked with the writes that pass them, an orphan finishing its GDDR access and
a fetch between handler bursts.

Proxy and recall unit testbench
-------------------------------

``rk_proxy_tb`` (``dv/unit/proxy/``) joins ``rk_host_agent``, with a 64 KB
client cache, to an ``rk_link_port`` that stands in for the device agent,
through two PHY lanes at a delay of 4 cycles. Python plays the device and a
home that covers only the device range.

=======  ================================================================================================================
part     contents
=======  ================================================================================================================
device   GDDR image; answers MemRead, MemClaim and MemWrite 4 to 40 cycles later (1 to 4 or 20 to 200 in some rounds), or
         holds them; sends Recalls, forgets its trackers at a link down and sends its Recalls again
home     issues MemRd, MemClaim and MemWr with MEM_WRITE data; answers RecallLine with RecallDone 2 to 30 cycles later,
         first writing a dirty line back through the proxy or snooping it out of the client; answers DevFlushReq after
         writing back the dirty lines; fills client misses and takes WriteBacks, dropping a stale one
fabric   credits on every channel both ways, 8 at first for the agent's outbound channels; each class can be held back
=======  ================================================================================================================

Each home transaction is followed to the device and back, paired with the
oldest home request of its line and kind not yet forwarded, and checked
against the specification (Home requests for GPU memory): the MemWrite's mask
and bytes, the order of one line's requests, tags below 128 and not reused
before their answer, answers equal to the device's, and MemWrRetired only
after the device sent MemWriteDone. When RecallLine of a line arrives, each
answer for that line that reached the host in a flit before the Recall's flit
must have been delivered to the home (Design review, R1). A RecallAck must
follow the RecallDone of each line of its mask and the MemWriteDone of each
MemWr of those lines accepted before that RecallDone. After a device reset,
DevFlushReq comes only once each answer that reached the host's PHY input at
least 16 cycles before the reset has been delivered, and DeviceFlushDone only
once the home has answered each DevFlushReq, one of them sent after the last
reset, and after the MemWriteDone of each MemWr accepted before the last
answer (Design review, S5). The home answers DevFlushReq in order and can hold
its answers. A test fails when nothing moves for 4,000 cycles while anything
is outstanding.

=========  ==============================================  ============================================================================================================================
group      test                                            checks
=========  ==============================================  ============================================================================================================================
``proxy``  ``proxy_random``                                20 rounds of 40 requests on 32 lines: device errors, three Recalls and a credit class held a round, 30% of RecallLines dirty
\          ``coherence_recall_overtakes_proxy_answer``     the case file: with DAT (then RSP) credits used up, the answer of X waits in the host when Recall(X) arrives, no RecallLine
                                                           leaves for 200 cycles, then both complete
\          ``recall_ack_after_write_done``                 a MemWr accepted with its MemWriteDone held and a Recall of its line: no RecallAck for 300 cycles
\          ``recall_races_proxy_write``                    24 Recalls 6 cycles before to 6 after a MemWr of their region, with a read behind
\          ``device_error_answers``                        SLVERR and DECERR for reads, writes and claims of three lines
\          ``credits_exhausted_each_channel``              RSP, DAT and recall credits held in turn, then 160 MemRd held, of which 112 reach the device, and 16 MemWr still find tags
\          ``recall_writeback_behind_waiting_reads``       112 MemRd held at the device and more at the home, then a Recall of a line a CPU holds dirty
\          ``protocol_error_log``                          each host protocol error logs its line or tag with COUNT 0, later ones add to COUNT
\          ``memory_error_log``                            DECERR and SLVERR answers one at a time
\          ``poison_error_log``                            three error Comps with POISON: ReadError, the first line, COUNT 2, CNT_POISON 3
\          ``proxy_and_recall_counters``                   the host's proxy and recall counters, with HOST_RECALLS_IN_FLIGHT at four while the home holds every RecallDone
\          ``recall_with_client_mshrs_busy``               140 ReadSectors fill the 128 client MSHRs with fills and request credits held, and a Recall still completes
\          ``recall_races_client_writeback``               Recalls of eight dirty client lines, one evicted, its WriteBack short of a credit: GPU memory holds every write at RecallAck
\          ``snoop_protocol_error_logged``                 recall traffic logs no protocol error, and one SNP that is not a Recall is logged once with its line and sets PROTOCOL_ERROR
\          ``reset_host_loses_posted_write``               Design review, R8: a posted MemWr in the device's receive buffer at a host reset never reaches GDDR, 16 credits come back
\          ``reset_device_flush_done_order``               the case file, then a second reset with a CPU holding D dirty and the flush's MemWriteDone held 300 cycles
\          ``answer_taken_at_link_down``                   a MemReadData whose second beat the proxy takes in its link_down cycle, with DAT credits used up: a MemWr of its
                                                           line 40 cycles later reaches the device within 500 cycles of bring-up
\          ``device_resets_with_flushes_unanswered``       five device resets, each once the previous DevFlushReq is at the home, with DevFlushDone held and released one at a time: at most three
                                                           DevFlushReq unanswered, no DeviceFlushDone while any is, then exactly one
\          ``recall_tag_reused_after_device_reset``        a device reset while the home holds the RecallDones of a Recall, then a Recall of another region on its tag and one on a
                                                           free tag right behind it: RecallLines of both only after those RecallDones, and one RecallAck each
=========  ==============================================  ============================================================================================================================

The ``proxy_faults`` group holds ``write_cut_at_link_down``. The device is
reset 0 to 23 cycles before a full-line MemWr, a cycle later each round, until
the host's link goes down between the two beats of its MemWrite. The MemWrite
must then be sent again after bring-up and retire, and GPU memory must hold
its data. In ``write_waiting_at_link_down`` the home sends 40 full-line MemWr
with a MemRd after each, faster than flits carry them, and the device is reset
20 to 82 cycles into the stream, two cycles later each round, until the link
goes down while a MemWrite beat waits on the packer's full WRT queue. Every
request must be answered after bring-up and GPU memory must hold every write.
The group is kept apart because the packer checker stops the simulator on
such a fault and would cut the proxy group short.

``proxy.event`` records the cases of the tests above, among them all read tags
in use, credits used up on each outbound fabric channel and on ``s_fab_req``
and ``s_fab_dat``, three DevFlushReq unanswered at once, and a Recall on the
tag of one abandoned at a device reset (``recall_tag_reused``).
DeviceFlushDone with client misses of device lines in flight is covered only
at the top level (``flush_done_with_client_misses``).

Formal proofs
-------------

SymbiYosys proves the blocks whose faults simulation is least likely to find.
Each job in ``dv/formal/`` reads the unit's RTL and a small SystemVerilog
wrapper that instantiates it at small parameters, drives all inputs freely,
holds reset low in the first cycle and checks immediate assertions in every
cycle out of reset. Except in the link, distributor, client, proxy, coalescer,
drain_visit, drain_bound and drain_cover jobs, the wrapper also lets reset
change at will afterwards. ``make formal`` runs all jobs and fails unless each
one ends PASS. A timeout, an error or UNKNOWN fails it, and
``make formal-<job>`` runs one job. A job is stopped after ``FORMAL_SECONDS``
(1,800 by default), and most jobs stop themselves after 1,500 seconds (the
``timeout`` of their ``.sby`` file), since CI runs them beside the tests and
mutants on a loaded machine.

The full proofs use ABC's PDR, which finds its own invariant. The k-induction
jobs use Yices, and their wrappers also assert the helper invariants that make
the properties inductive. Their depth is both the length of the base case from
reset and of the induction step. Bounded and cover jobs check all traces up to
the stated depth and prove nothing beyond it. The bounded jobs run ABC's
``bmc3`` on a flattened, mapped design with undefined bits set to zero,
because out-of-range selects leave x bits that the AIG writer rejects.

A FIFO is proved with a tracked token. The solver picks one push to follow
(the wrapper's ``mark`` input), and the wrapper records the word and the number
of words ahead of it, counts that number down on each pop, and asserts that
the word stays inside the FIFO and is offered with its data once nothing is
ahead. Because any push can be the one followed, no word is lost, duplicated,
corrupted or reordered. The arbiter wrapper follows one requester and counts
the grants that others take while its request is held. The filter wrapper
follows one set, one region tag and one line, which the solver picks once,
and keeps its own copy of that set as the last decision left it. ``ENTRIES``
is 16 (two sets), the smallest size the RTL allows, and a ``TAG_W`` of 4 bits
still leaves 16 regions per set, so a set can fill its eight ways and recall
a victim. Recall completions come from a model of the trackers, and the other
inputs are free.

The times below are solver times from several runs on a shared machine, so
they give each job's size rather than the length of a run.

=======================  ========================================  ==================================================================================================================  ======================
job                      block, parameters                         properties                                                                                                          proof, result
=======================  ========================================  ==================================================================================================================  ======================
fifo                     ``rk_fifo``, WIDTH 3, DEPTH 5             tracked token delivered once and in order; ``count``, ``s_ready`` and ``m_valid`` exact                             full: PASS 2 s
fifo_ram                 ``rk_fifo_ram``, WIDTH 3, DEPTH 8         tracked token; ``count`` and ``s_ready`` exact; ``m_valid`` only with a word held, at most a cycle after ``count``  full: PASS 9 s
                                                                   shows one
fifo_ram_pair            ``rk_fifo_ram_pair``, WIDTH 3, DEPTH 8    either word of a cycle tracked in order; ``count`` and ``s_ready`` exact; no word pushed into a full bank;          full: PASS 4 s
                                                                   ``m_valid`` at most a cycle after ``count``
fifo_shift               as fifo, DEPTH 4                          equal to the shift-register FIFO that stands in for it in handler_order: same ``s_ready``, ``m_valid`` and          full: PASS 1 s
                                                                   ``count``, and the same ``m_data`` while ``m_valid`` is high
arb                      ``rk_arb_rr``, N 5                        one grant at a time, only to a requester, and one whenever any requests; a held request is passed over at most N -  full: PASS 0 s
                                                                   1 times
credit                   ``rk_credit_counter``, WIDTH 9            with a sender that takes at most ``count`` and a receiver that returns what it frees, count, items held and         k-induction, depth 4:
                                                                   credits owed add up to the initial credits, so neither the count nor the receiver exceeds them                      PASS 2 s
filter_order             ``rk_filter_pipe``, ENTRIES 16, TAG_W 4   every lookup and host operation answered exactly 4 cycles after it was taken, in order, with its ID or tracker,     k-induction, depth 10:
                                                                   and no answer without one                                                                                           PASS 2 s
filter_sets              as filter_order                           the row at decide is the set's last decided row at every distance (decided, write-back, previous write-back, RAM);  k-induction, depth 10:
                                                                   no region in two ways; at most one recall per set; legal entries; a completion finds its recall                     PASS 22 s
filter_insert            as filter_order                           as filter_sets, and: a granted read records its line; no entry loses its tag, lines or recall except by its own     k-induction, depth 10:
                                                                   completion; a granted line stays in the set until the recall of its region completes, with lookups of it answering  PASS 49 s
                                                                   host-held
filter_cover             as filter_order                           reached: a row from stage 3, from the write-back and from the previous write-back, a recall started and a recall    cover, depth 19: PASS
                                                                   completed on the followed set                                                                                       41 s
drain_once               ``rk_filter_walk``, ``rk_filter_pipe``,   one ``m_drain_done`` for every drain taken and none without one; no drain taken while one runs                      full: PASS 6 s
                         ``rk_recall_table``, ENTRIES 16, TAG_W
                         2, TRACKERS 2
drain_range              as drain_once                             a walk step starts a recall only of an entry whose region lies in the drain's range                                 full: PASS 8 s
drain_visit              as drain_once                             a region of the range that held an entry when the drain was taken has completed its recall by done, and is          bounded, depth 30:
                                                                   recalling when the walk leaves its set                                                                              PASS 84 s
drain_bound              as drain_once, HOP_GAP 1                  under host operations in every cycle, done within 4 + 17S + R(L + 34) + L for S sets walked and R recalls           bounded, depth 40:
                                                                   completed, L the longest latency, and never past that while running, counting recalls under way; a recall wakes     PASS 116 s
                                                                   its set within 25 cycles of its snapshot
drain_cover              as drain_once                             reached: a drain done (step 5), the followed region recalled during a drain (step 24), a drain done after a recall  cover, depth 26: PASS
                                                                   and an insert of its range during it (step 24)                                                                      130 s
link                     two ``rk_link``, REPLAY_DEPTH 4,          across a channel that flips one bit of any flit, the receiver delivers no more flits than the sender took, and the  bounded, depth 18:
                         REPLAY_TIMEOUT 4                          tracked flit is delivered in its place with its payload                                                             PASS 51 s
link_cover               as link                                   reached: the tracked flit delivered after a corrupted forward flit (step 12), after a replay the timer started      cover, depth 20: PASS
                                                                   (step 17) and after two errors found while it waited (step 17); a timer replay (step 16)                            73 s
distributor_order        ``rk_distributor``, MSHRS 2, WAITERS 4,   every read and write reaches the R or B ready queue once, in attach order per ID and channel, and only after each   bounded, depth 11:
                         AXI_ID_W 1                                sector it needs was answered or its MSHR aborted; a data-ready head not yet dispatched is in the lane's check or    PASS 102 s
                                                                   in a promotion queue; a waiter whose sectors have all arrived and that is not yet data-ready is in the walker or
                                                                   the lane, or its MSHR still has a walk or a WriteDone walk to come; the walker takes an MSHR only for an answer or
                                                                   abort that marked it since its last walk
distributor_order_cover  as distributor_order                      reached: a read dispatched by the walker, and a read and a write each dispatched with a younger one of its ID       cover, depth 12: PASS
                                                                   attached (all step 7); the walker and the lane detaching one MSHR (step 6); the lane marking ready a waiter that B  36 s
                                                                   promotion checks (step 8); the lane's head held by a walked write (step 8); the lane dispatching the tail of a
                                                                   list that the next attach looks up, and a successor attaching as the lane dispatches (step 7); an abort of a write
                                                                   MSHR whose WriteDone walk is in the lane's register (step 6) or whose waiter is in the lane's check (step 7); a
                                                                   ReadData and a ReadError of one MSHR passed on in one cycle (step 5), and a read dispatched after its MSHR was
                                                                   answered partly by each (step 7)
distributor_read         ``rk_distributor_read``, MSHRS 2,         bursts leave in dispatch order and none beyond those dispatched; the marked burst has its ID, LEN + 1 beats with    bounded, depth 12:
                         WAITERS 4, AXI_ID_W 1                     RLAST on the last, and its MSHR's sectors in its byte lanes unless it failed                                        PASS 6 s
distributor_read_cover   as distributor_read                       reached: a marked burst of two or more beats behind another burst (step 10), three bursts served (step 10)          cover, depth 20: PASS
                                                                                                                                                                                       8 s
distributor_write        ``rk_distributor_write``, MSHRS 2,        B responses leave in dispatch order and none beyond those dispatched; the marked B has its ID, and fails when its   bounded, depth 15:
                         WAITERS 4, AXI_ID_W 1                     write was attached with an error                                                                                    PASS 5 s
distributor_write_cover  as distributor_write                      reached: the third B taken as the marked one (step 9)                                                               cover, depth 20: PASS
                                                                                                                                                                                       0 s
mshr_table               ``rk_mshr_table``, MSHRS 2, WAITERS 2     an MSHR retires only with every waiter served and every request answered; no ReadSectors asks a sector its MSHR     full: PASS 1 s
                                                                   has asked since allocation; a read opened before a write of its line is closed; a read allocated behind a write
                                                                   waits for that write to be done
mshr_table_bounded       as mshr_table, MSHRS 4, WAITERS 4         as mshr_table                                                                                                       bounded, depth 12:
                                                                                                                                                                                       PASS 22 s
mshr_table_cover         as mshr_table                             reached: a read retired after a waiter joined it and its request was answered (step 4), a read left behind by a     cover, depth 16: PASS
                                                                   write (step 3), a held read made ready (step 4), and a read retired after a ReadData and a ReadError answered it    3 s
                                                                   in one cycle (step 5)
coalescer                ``rk_coalescer``, MSHRS 4, WAITERS 4,     every sector a followed read needs comes in exactly one answer after it attaches, and is pending, on REQ or at the  bounded, depth 16:
                         issue and free-list groups 2              host until then; no ReadSectors asks a sector its MSHR has asked since allocation; an MSHR retires only with every  PASS 101 s
                                                                   waiter served and every request answered; no waiter slot handed out twice; no read joins a read MSHR opened before
                                                                   a write of its line, and a read allocated behind a write sends nothing before that write's WriteDone
coalescer_cover          as coalescer, single-sector bursts        reached: a follow-up ReadSectors, a followed read served and a read MSHR opened before a write retired (step 10),   cover, depth 13: PASS
                                                                   a read held behind a write sent after the WriteDone and a ReadData and a ReadError of one MSHR in one cycle         71 s
                                                                   (step 11), a read that joined its MSHR after an answer served (step 12)
coalescer_flush          as coalescer, lines on two 4 KB pages,    no read of the page taken while its flush is active; no read joins an MSHR after the first cycle of its flush       bounded, depth 18:
                         AR and AW starting in cycles 1 to 8       mark; ``m_flush_drained`` only with no read MSHR of the page valid, no read of the page between AR and the waiter   PASS 25 s
                                                                   output, and every read of the page served
coalescer_flush_cover    as coalescer_flush, single-sector bursts  reached: a read of the page held at AR and taken after the release (step 9), the flush drained after a marked       cover, depth 18: PASS
                                                                   MSHR's ReadSectors was answered (step 15)                                                                           69 s
coalescer_link           as coalescer, one link down by cycle 10   no MSHR aborted twice, no ReadData, ReadError or WriteDone after its MSHR's abort; the walk over within 21 cycles   bounded, depth 34:
                         for good, AR and AW starting in cycles 1  of ``link_down``; once it is over, no MSHR that waited on the link at ``link_down`` is busy or has a request        PASS 66 s
                         to 6 and not after ``link_down``          unanswered, and the followed read that waited then has its abort or every sector it needs; no sector comes twice
                                                                   to the followed read
coalescer_link_cover     as coalescer_link, single-sector reads,   reached: an answer received before ``link_down`` delivered after it (step 10), the walk over after aborting two     cover, depth 34: PASS
                         no writes                                 MSHRs (step 30)                                                                                                     12 s
coalescer_return         as coalescer_link, single-sector reads,   as coalescer_link, and: an MSHR is aborted only if it was busy at the last ``link_down``; the MSHR of a followed    bounded, depth 34:
                         no writes, AR starting in cycles 1 to 4,  read that has seen no ``link_down`` since the waiter output is not aborted                                          PASS 299 s
                         one link down by cycle 11, the link back
                         up from the second cycle after it and
                         down once more at most, one read after
                         the return
coalescer_return_cover   as coalescer_return                       reached: a second link down (step 4), a read taken after the return served with all its sectors (step 12), the      cover, depth 34: PASS
                                                                   link back up while the walk runs (step 18), the walk aborting an MSHR while a read taken after the return waits     180 s
                                                                   (step 24) and that read served after it (step 25), and a read answered before ``link_down`` still waiting when the
                                                                   walk is over while the follow-up that the read taken after the return added to its MSHR is unanswered (step 33)
client_snoop             ``rk_client_pipe``, SETS 8, MSHRS 4       a snoop of a line with a miss in flight updates the line's miss entries and gets the SnpResp the specification      k-induction, depth 4:
                                                                   gives (Snoops to the agent); a snoop that finds the line only in the writeback buffer gets I and the buffered       PASS 3 s
                                                                   dirty sectors; a dirty victim leaves its way in I, still busy; no miss entry opens for a line in the writeback
                                                                   buffer
client_mshr              ``rk_client_mshr``, MSHRS 2               no entry holds a sector valid that its fill has written                                                             full: PASS 34 s
client_mshr_bounded      as client_mshr, MSHRS 3                   as client_mshr                                                                                                      bounded, depth 20:
                                                                                                                                                                                       PASS 148 s
client_mshr_cover        as client_mshr_bounded                    reached: three entries of one line chained (step 7), a filled line handed to the middle one (step 9), a fill after  cover, depth 24: PASS
                                                                   a hand-over (step 10)                                                                                               2 s
client_owner             ``rk_client``, CACHE_BYTES 2048 (2        for the followed line: at most one way and one writeback entry hold it, and a writeback entry only while no way     bounded, depth 22:
                         sets), MSHRS 2, 2 writeback entries       and no miss entry does; every miss entry of the line not chained behind another holds the cache's valid and dirty   PASS 289 s
                                                                   sectors; no sector valid in the line and written by its fill or waiting in a fill lane; every snoop answered from
                                                                   the line's state as the specification gives (Snoops to the agent); a read's fill lands in the state of the home's
                                                                   Comp
client_owner_cover       as client_owner                           reached: a snoop of a line with a miss in flight and a dirty fill beat (step 9), a follow-up entry (step 10), a     cover, depth 21: PASS
                                                                   fill completed (step 14), also after a SnpInvalid cleared its entry (step 15), a write hit (step 17), a snoop of a  254 s
                                                                   present line whose miss is in flight (step 20)
client_evict             as client_owner, LINE_BITS 5              after a fixed warm-up (steps 0 to 72, below): the client_owner properties, and for the followed line, a dirty       bounded, depth 83:
                                                                   victim moves whole to one writeback entry and a clean one to none, the entry keeps those sectors, its WriteBack     PASS 322 s
                                                                   asks for exactly them, and a snoop that finds it there is sent them
client_evict_cover       as client_evict, one new line read,       reached: a dirty line evicted while a snoop of it and a miss of its set are under way (step 76), that snoop         cover, depth 83: PASS
                         snoops of line 1                          answered from the writeback buffer (step 80)                                                                        519 s
client_evict_mix         as client_evict                           after a fixed warm-up in which line 1 of set 0 is read (E), written in sector 1 by a hit (M) and taken to O by a    bounded, depth 84:
                                                                   SnpShared, lines 2 to 7 are written dirty in M and the last way is taken by a read miss (steps 0 to 74): the        PASS 244 s
                                                                   client_evict properties
client_evict_mix_cover   as client_evict_mix, one new line read,   reached: line 1 evicted from O with sector 1 dirty while a SnpShared of it and a miss of its set are under way      cover, depth 84: PASS
                         SnpShared of line 1 only, no home         (step 78, the first step the job checks)                                                                            204 s
                         answers
recall_order             ``rk_recall_table``, TRACKERS 2,          no Recall offered while an answer it must follow is in the link port; offered within TRACKERS + 2 cycles of the     full: PASS 38 s
                         ANSWER_W 4                                last one leaving while the link is up and SNP ready
recall_done              as recall_order, TRACKERS 3               every claim handed to the pipeline exactly once before the tracker is claimed again; a done tracker handed on       full: PASS 1 s
                                                                   within TRACKERS + 1 cycles while the pipeline is ready, and a completion offered in every cycle one is due
recall_stray             as recall_order                           a tracker becomes done only by a RecallAck of its tag while SENT; a RecallAck for no outstanding recall raises the  full: PASS 0 s
                                                                   protocol error and is not counted as done
handler_order            ``rk_host_handler``, TRACKERS 4, none     every grant finds its tracker idle and is followed by exactly one GPU memory access of its kind (none for a         k-induction, depth 4:
                         kept for writes                           MemClaim) before its answer, or before its release after a link down; the followed grant of the watched line is     PASS 24 s
                                                                   accessed after every earlier grant of that line and before every later one; a MemRead's read or a MemClaim's
                                                                   answer comes only after an invalidation of its line taken after the grant has been acknowledged; a tracker waits
                                                                   in ORDER only on one whose access has not ended, so no wake is lost
handler_cover            as handler_order                          reached: a followed MemRead, MemWrite and MemClaim each granted behind an access of its line that was still to be   cover, depth 24: PASS
                                                                   made (all step 21), a tracker released without an answer after its access and a link down (step 18)                 136 s
proxy_order              ``rk_proxy``, TAGS 4, WRITE_TAGS 1, home  requests of the followed line leave on each link channel in the home's order, and none behind a MemWrite of the     bounded, depth 14:
                         buffer 2                                  line without its MemWriteDone; answers reach the home in the order they were kept, with their line, op, ``ERR``     PASS 45 s
                                                                   and data; a RecallLine is offered only once every answer counted in before its Recall was delivered or dropped
proxy_cover              as proxy_order                            reached: a MemClaimDone delivered and a RecallLine after a delivered answer (step 11), MEM_READ data delivered      cover, depth 18: PASS
                                                                   (step 14), a MemRead sent behind a retired MemWrite of its line (step 17)                                           76 s
proxy_send               ``rk_proxy_send``, TAGS 4, free tag       an offered header or beat stays offered with its payload until it is taken, across ``link_down`` too; the second    full: PASS 76 s
                         table, link state and packer ready        beat of a MemWrite follows its first at once; nothing new is offered while the link is down; once the packer has
                                                                   taken every beat offered while the link was down, no request picked before the last ``link_down`` is offered on an
                                                                   up link
proxy_send_cover         as proxy_send                             reached: a header kept across ``link_down`` (step 3), a first MemWrite beat kept across it (step 5), and the        cover, depth 8: PASS
                                                                   second beat offered after a first taken in the ``link_down`` cycle (step 6)                                         24 s
=======================  ========================================  ==================================================================================================================  ======================

Notes on the jobs
~~~~~~~~~~~~~~~~~

Link. The receiver sends no packer flits. Its INIT and idle flits carry its
acknowledgements and replay requests, and neither side returns credits. A
``defparam`` cuts the replay timeout to 4 cycles, so a lost request is
repeated within the depth. The first flit is delivered at cycle 12. A full
proof would need invariants that tie the two replay buffers and sequence
numbers together, which we have not written.

Distributor. A read's first R beat comes about 16 cycles after its attach, too
deep for a bounded run of the whole unit. The unit is therefore checked in two
parts that meet at the R and B ready queues, which a dispatch reaches about 8
cycles after the attach. distributor_order leaves out waiters attached with an
error and has each read ask one half of the line. Its host answers a read with
a ReadData, a ReadError or one of each for two parts of its sectors, as for a
request and its follow-up, in either order or in the same cycle. Its coalescer
model aborts an MSHR at most once, possibly just after the distributor took its
answer, as the link-down walk can, and its host may offer a WriteDone in the
cycle after the last one was taken. Within the depth the lane then meets the
walker on one MSHR and meets B promotion on one waiter. The depth holds a
dispatch of the followed ID while a younger waiter of the ID is attached, but
not two dispatches of one ID. The order of whole bursts per ID rests on
simulation (``read_served_in_order``). In the channel jobs the bank returns
only a first byte naming the MSHR and the sector, which keeps the data path out
of the proof while a misplaced or stale sector still shows.

Coalescer. The issue picker and the free list are cut to two groups of two.
The distributor model serves reads and writes on their own paths, both in one
cycle where it chooses. The host answers each ReadSectors with a ReadData on
``ans_*`` or a ReadError on ``err_*``, and it may answer two in one cycle, one
on each port, even of one MSHR.
Reads are one or two beats and writes one beat with every strobe set on two
lines, and the granule is picked at reset. The link stays up and no page is
flushed. A first ReadSectors is on REQ at step 8. A full proof would need
helper invariants over the table, the free list and the stage 3 forwarding.
The MSHR table alone is proved in full at 2 MSHRs, under assumptions that are
each an assertion of ``rk_mshr_table_checker`` in every simulation of the
coalescer. It takes a read serve and a write serve in one cycle, each on a
valid row of its own kind, and a ReadData and a ReadError in one cycle, even
on one read row, which must then have two requests outstanding. A WriteDone
comes only to a write row. The split is therefore sound only as far as the
tests reach. The
table proof counts requests, not sectors, and exactly-once delivery of sectors
rests on the coalescer job and ``rk_coalescer_sector_checker``.

coalescer_flush adds a page flush. Its two lines lie on different 4 KB pages
of one 64 KB page, which lets a flush hold one line or both. The maintenance
engine's side releases a flush only once drained. coalescer_link adds one link
down, during which the link port takes each packet and drops it. Answers
received before ``link_down`` may still reach the coalescer for 15 cycles and
are then lost. The walk starts 16 cycles after ``link_down``, so depth 34
reaches the end of the walk for each link down the job allows.

coalescer_return lets the link come back up from the second cycle after
``link_down``, since bring-up needs an INIT from the peer, and go down once
more. Each read is of one sector and there are no writes. AR starts in cycles
1 to 4 and the link goes down by cycle 11. Reads taken before it can then hold
MSHRs at ``link_down``, and one more read may start once the link is back up.
The first ReadData reaches the coalescer at step 9, so a read can be answered
before the first link down. Its MSHR is not busy then and stays open, and the
read taken after the return may join it with a follow-up that is still on the
link when the walk is over (step 33 in the cover job). This is why
``answered_after_walk`` judges only the sectors that the followed read itself
needs. A link down by cycle 7 would leave this case out, because no read can
be answered by then, and would make the job about seven times faster. The walk
of a link down by cycle 11 is over by step 32, so depth 34 holds that walk
with a read taken after the return in flight, and the walk of a second link
down that comes by step 12. For example, a read taken after the return may
still wait for its answer when the walk aborts an older MSHR (step 24 in the
cover job), and it must then be served, never aborted. Two reads after the
return, or one read taken while the link is down, are left out, because with
either of them each step of the search took about twice as long as the one
before. Reads taken while the link is down, more reads or any writes after a
return, and exactly-once sector delivery under a flush are checked in
simulation only.

Client. client_snoop assumes two rules that simulation asserts elsewhere (no
line in both the miss table and the writeback buffer, no line valid in two
ways of a set). Its banks start from any contents in the induction step, so
every state entry a snoop can find is covered. Because client_mshr did not
finish with PDR at three entries, client_mshr_bounded checks that size to a
depth. client_owner leaves data out and keeps the followed line's tags and
states as stage 2 decides them, and it also asserts that stage 1 reads them
(``lookup_sees_banks``) except for a read that follows a snoop of its set. Its
depth reaches no eviction, which needs the eight ways of a set filled first.

client_evict covers the eviction, which needs all eight ways of a set
(``RK_CLIENT_WAYS``) valid or busy. 2048 bytes with two miss and two writeback
entries is the smallest client, because the set index, the miss table and the
writeback buffer each need an address bit. ``rk_client_evict_formal`` warms
up in 72 steps by writing one whole sector of each of lines 1 to 7 of set 0,
with the home granting each RdUnique in M a cycle later, and then reads line
8. From step 73, when that read's RdShared is taken, the inputs are those of
client_owner, limited to set 0, GPU reads and no error Comp. The read evicts
at step 76, so depth 83 holds the eviction, a snoop of the victim before,
during or after it, the WriteBack, WbAck and the miss's fill, from this one
warm state only. A snoop is answered from the writeback buffer when its stage
1 compare found the line there, even if WbAck and the last beat free the
entry before it reaches stage 2. Either answer is safe once the home has
taken the WriteBack, and the specification does not choose between them.

client_evict_mix starts from a second warm state. Line 1 of set 0 is read
first, with the home granting E and sending the one fill beat beside its Comp.
Lines 2 and 3 are written as in client_evict, and a write hit on sector 1 then
makes line 1 M. Once that write is done, a SnpShared leaves line 1 in O with
sector 1 dirty and sector 0 clean. Lines 4 to 7 are written next, and the
warm-up ends when the RdShared of the read of line 8 is taken at step 74. From
step 75 the inputs are those of client_evict, so a read taken at step 75
evicts line 1 from O at step 78. Depth 84 holds the eviction, a snoop of the
victim before, during or after it, and the WriteBack. Each step of the cover
search past the warm-up takes about a minute. The cover job also keeps the
home silent, sends only SnpShared, checks from step 78 and covers only the
eviction.

Proxy. The job reads the order checker through its bind file, so the proof and
the simulator check the same five assertions. The link stays up with no
RecallDone or DevFlushDone, the home uses four lines of one region, and
Recalls use trackers 0 and 1. An answer reaches the home about 11 cycles after
its request. Depth 14 therefore checks that nothing leaves behind a MemWrite
that is not done, but a request sent behind a retired one first appears at
step 17. Writes that pass reads waiting for a tag, resends after a link down
and the device flush are not reached, and order across REQ and WRT is checked
only behind a MemWrite.

proxy_send takes the senders alone, with the tag table's picks and contents,
the link state and the packer's ready free. The link state follows the link
port's rule that ``link_up`` falls only in the ``link_down`` cycle. Every line
in the tag table carries the count of link downs so far in its lowest bit, so
a header or first beat on an up link that was picked before the last link down
shows as a stale bit. That property holds only while the packer takes what is
offered on a down link, as the link port does, so it stops being checked once
the free ready has refused such an offer.

Recall trackers. The wrapper's link port holds up to 5 answers per channel
(``HELD_MAX``) and drops them all while the link is down. The wrapper counts
the answers each tracker must follow as the specification defines them, rather
than with the RTL's counts, which the job cuts to 4 bits (``ANSWER_W`` 4,
against 6 in the design) and which then wrap within a few cycles. The
completion bound holds at the small size only. The checker asserts instead
that a completion is offered in every cycle one is due.

Handler. The wrapper's filter answers each operation three cycles after it was
taken. No tracker is kept for MemWrite, so four MemReads can be in flight. The
``mark`` input picks the followed grant: with MemWrite A and MemRead B of line
1 granted in that order and B followed, a read of B before A's write fails.
The job reads ``dv/formal/rk_fifo_shift.v`` in place of ``rk_fifo``, because a
shift register's slots are easy to name in a helper invariant.

Filter and drain walk. filter_cover does not reach a victim recall of a full
set (about 22 cycles from reset), but the induction jobs cover every state
that satisfies their invariants, full sets included. Host operations come in
every cycle in drain_bound and at least ten cycles apart in the other drain
jobs, which leave lookups out. The handler blocks a recall for at most two
cycles, SNP takes a Recall within two and RecallAck comes within three cycles
of the Recall. In drain_bound, R and L are as the specification defines them
(Command ring), and ``drain_ends`` counts each recall still under way with its
age so far as its latency and checks the bound while a drain runs. A walk that
never ends therefore fails within the depth. Depth 40 holds a drain of both
sets with host inserts in its range, and depth 30 the followed region recalled
during a drain. Neither holds a set whose two entries of the range are
recalled one after the other. Such drains rest on simulation, where
``rk_filter_walk_checker`` runs the same rules except ``drain_ends`` and
``recall_latency``.

Planted faults
~~~~~~~~~~~~~~

Each property group was seen to fail on a one-line fault planted in a copy of
the RTL. These are deliberate test bugs and never enter the product.
``dv/formal/planted.sh`` (outside make) applies each fault of the recall,
handler, fifo_ram_pair, distributor_read, distributor_write, mshr_table, coalescer,
coalescer_flush, coalescer_link, coalescer_return, drain, proxy_send and client jobs to a
copy of its RTL file and runs the job as a bounded search, which must fail
within 600 seconds. The search runs 24 steps for the recall, fifo_ram_pair,
mshr_table, handler, client_mshr and proxy_send jobs and for drain_once and drain_range, and the job's
own depth for the others (client_owner at the default depth of 20,
client_evict and client_evict_mix at their own 83 and 84). It leaves out the
helper invariants of handler_order, so that the failure names a property.
client_snoop runs as it stands and must fail its induction step on the named
assertion, because the victim fault cannot be reached from reset within a base
case. The script plants the link and distributor_order faults and the
proxy_order faults in ``rk_proxy_tags.v``, ``rk_proxy.v`` and
``rk_host_recall.v`` in the same way, and runs each of these jobs at its own
depth. A MEM_READ answer with both beats written to its first half is not found
by proxy_order, since such data reaches the home only at the job's last step.

=================  ==========================================================================================  ======================================
job                planted line                                                                                fails
=================  ==========================================================================================  ======================================
link               ``rk_link_rx.v``: ``wire deliver = flit_taken && word_sequenced;``                          ``token_in_order``, step 13
fifo_ram_pair      ``rk_fifo_ram_pair.v``: ``pop_bank_reg`` never changes banks                                ``token_in_order``, step 3
distributor_order  ``rk_distributor_order.v``: ``head_reg[wt_waiter] <= 1'b1;``                                ``dispatched_in_order``, step 8
distributor_order  ``rk_distributor_order.v``: B promotion blind to the lane's mark                            ``ready_head_on_its_way``, step 9
distributor_order  ``rk_distributor_order.v``: the walker takes the list the lane takes                        ``dispatched_in_order``, step 8
distributor_order  ``rk_distributor_order.v``: the lane does not wait for a walked write                       ``ready_head_on_its_way``, step 9
distributor_order  ``rk_distributor_order.v``: the walker drops its list when the lane takes another MSHR      ``answered_waiter_walked``, step 7
distributor_order  ``rk_distributor_arrival.v``: a ReadData and a ReadError of one MSHR in one cycle take two  ``walk_of_marked``, step 6
                   places of the walk queue (``error_push`` without its ``answer_from_data`` term)
distributor_read   ``rk_fifo_ram_pair.v``: ``assign second_bank = push_bank_reg;``                             ``served_in_order``, step 10
distributor_read   ``rk_distributor_read.v``: ``(data_half_reg ? low_half : high_half)``                       ``beat_data``, step 7
distributor_write  ``rk_distributor_write.v``: ``waiter_reg <= push_waiter_reg;``                              ``served_in_order``, step 6
distributor_write  ``rk_distributor_write.v``: ``bresp_reg <= `RK_AXI_RESP_OKAY;``                             ``response_error``, step 6
recall_order       ``rk_recall_table.v``: ``if (dat_passed[tracker]) begin``                                   ``recall_after_answers``
recall_order       ``rk_recall_table.v``: ``dat_clear_reg[tracker] <= 1'b0;``                                  ``mark_tracks_ahead``
recall_done        ``rk_recall_table.v``: ``if (done_load) begin``                                             ``owed_tracks_state``
recall_stray       ``rk_recall_table.v``: ``... = state_reg[s_recall_ack_tag] != FREE;``                       ``stray_ack_counted_as_error``
drain_range        ``rk_filter_walk.v``: ``m_walk_high`` takes the raised high tag also at the limit's set     ``walk_recalls_range``, step 11
                   (``<=`` for ``<``)
drain_visit        ``rk_filter_walk.v``: ``m_walk_low`` takes the raised low tag also at the first set         ``walk_leaves_recalled``, step 14
                   (``<=`` for ``<``)
drain_bound        ``rk_filter_walk.v``: ``wire last_set = 1'b0;``                                             ``drain_ends``, step 25
drain_once         ``rk_filter_walk.v``: ``done_reg <= done_reg;`` (was ``1'b0``)                              ``done_for_drain``, step 6
handler_order      ``rk_host_handler_table.v``: INVAL_WAIT only for a MemClaim, MEMORY for the others          ``read_invalidated_first``, step 12
handler_order      ``rk_host_handler_table.v``: a MemClaim goes to ANSWER at its grant                         ``claim_invalidated_first``, step 9
handler_order      ``rk_host_handler_table.v``: ``state_next[entry] = INVAL;`` (was the chain wait)            ``read_in_grant_order``, step 15
handler_order      ``rk_host_handler_table.v``: the end of the predecessor's access never wakes a waiting      ``waits_on_chained``, step 13
                   tracker
handler_order      ``rk_host_handler_table.v``: the AR or AW pick leaves the tracker in MEMORY                 ``write_after_grant``, step 15
handler_order      ``rk_host_handler_table.v``: every acknowledgement moves its tracker to ANSWER              ``answer_after_access``, step 14
handler_order      ``rk_host_handler_table.v``: a replay pick leaves the tracker in REPLAY                     ``grant_to_idle_tracker``, step 13
proxy_order        ``rk_proxy_tags.v``: ``holding`` without its ``(~write_reg & ~sent_reg)`` term              ``req_in_line_order``, step 11
proxy_order        ``rk_proxy_tags.v``: ``~answered_reg`` in ``holding`` as ``~sent_reg``                      ``req_in_line_order``, step 13
proxy_order        ``rk_proxy.v``: the answer queue keeps ERR OK instead of ``rsp_err``                        ``rsp_in_arrival_order``, step 11
proxy_order        ``rk_host_recall.v``: an entry leaves ANSWERS once ``rsp_wait_reg`` alone is zero           ``recall_after_answers``, step 7
proxy_send         ``rk_proxy_send.v``: the REQ valid gated by ``link_open`` alone                             ``req_held``, step 3
proxy_send         ``rk_proxy_send.v``: ``link_down`` keeps a header not yet offered                           ``req_none_stale``, step 3
proxy_send         ``rk_proxy_send.v``: a MemWrite that ends in the ``link_down`` cycle lets the read stage    ``wrt_none_stale``, step 6
                   load in its place (the output clear without ``out_done``)
proxy_send         ``rk_proxy_send.v``: ``out_keep`` without ``out_second_reg``                                ``wrt_second_follows``, step 5
mshr_table         ``rk_mshr_table.v``: ``retiring`` compares the waiter count ``<= 1`` in place of ``== 0``   ``retire_served``, step 2
mshr_table         ``rk_mshr_table.v``: ``retiring`` takes ``1'b1`` in place of the outstanding test           ``retire_answered``, step 3
mshr_table         ``rk_mshr_table.v``: an issue no longer clears ``pending_next[entry]``                      ``request_once``, step 3
mshr_table         ``rk_mshr_table.v``: ``open_next`` without ``!close_hit``                                   ``older_read_closed``, step 3
mshr_table         ``rk_mshr_table.v``: ``ready_vector`` without ``!held_reg[entry]``                          ``held_read_waits``, step 3
mshr_table         ``rk_mshr_table.v``: ``error_hit = error_valid;``, so a ReadError counts on every row       ``retire_answered``, step 4
coalescer          ``rk_coalescer_pipeline.v``: a read joins the last ReadSectors even when answered           ``sector_on_the_way``, step 11
                   (``fits_last`` without its ``answered_now`` term)
coalescer          ``rk_coalescer_pipeline.v``: ``cam_answered`` without its ``err_mask`` term, so a read      ``sector_on_the_way``, step 11
                   found by the line compare joins a ReadSectors that a ReadError answers in that cycle
coalescer          ``rk_mshr_table.v``: a widening no longer adds to ``requested_next[entry]``                 ``request_once``, step 10
coalescer          ``rk_coalescer_slots.v``: ``serve_read_valid`` without ``attached_read``, so the serve of   ``retire_served``, step 9
                   a read that failed in the intake counts against an MSHR
coalescer          ``rk_coalescer_slots.v``: ``serve_write_valid`` without ``attached_write``, so the serve    ``retire_served``, step 11
                   of a write that failed in the intake counts against an MSHR
coalescer          ``rk_coalescer.v``: a write no longer closes the open read MSHR of its line                 ``read_not_behind_write``, step 10
                   (``close_valid`` without ``op_write``)
coalescer          ``rk_coalescer_pipeline.v``: a read right behind a write of its line misses it              ``read_after_write_done``, step 9
                   (``first_write_valid_reg`` loses ``c_write_reg``)
coalescer_flush    ``rk_coalescer_intake.v``: ``ar_blocked`` without ``ar_flushed``                            ``read_of_page_held``, step 3
coalescer_flush    ``rk_mshr_table.v``: flush marks taken with ``open_reg`` in place of ``~write_reg``         ``drained_after_marks``, step 9
coalescer_flush    ``rk_mshr_table.v``: a mark no longer closes its MSHR                                       ``no_join_after_mark``, step 8
coalescer_flush    ``rk_coalescer.v``: ``SETTLE_CYCLES`` 1                                                     ``drained_reads_in_pipe``, step 4
coalescer_link     ``rk_coalescer.v``: ``DRAIN_CYCLES`` 3                                                      ``done_not_after_abort``, step 15
coalescer_link     ``rk_mshr_table.v``: ``down_hit = 1'b0``                                                    ``nothing_owed_after_walk``, step 29
coalescer_link     ``rk_coalescer.v``: the walk never stops                                                    ``walk_in_bound``, step 22
coalescer_return   ``rk_mshr_table.v``: ``walk_abort`` without its ``stale_reg`` term, so the walk aborts      ``abort_only_owed``, step 19
                   every busy MSHR
coalescer_return   ``rk_mshr_table.v``: ``open_next`` without ``!down_hit``, so an MSHR waiting on the link    ``fresh_read_not_aborted``, step 24
                   at ``link_down`` stays open
client_owner       ``rk_client_pipe.v``: a read's completion writes ``entry_state`` in place of                ``fill_keeps_home_state``, step 14
                   ``filled_state``
client_owner       ``rk_client_mshr.v``: ``handed_valid`` without ``written_reg[retire_index]``                ``miss_mirrors_cache``, step 15
client_owner       ``rk_client_mshr.v``: ``lane_banks`` without its ``~held_valid_reg`` term                   ``valid_not_pending``, step 17
client_evict       ``rk_client_pipe.v``: only a write miss moves its dirty victim (``wb_alloc`` from           ``evict_to_buffer``, step 76
                   ``write_alloc``)
client_evict       ``rk_client_pipe.v``: the client_snoop victim fault (``if (s2_hit_reg || victim_dirty)``)   ``buffer_alone``, step 77
client_evict       ``rk_client_pipe.v``: ``snoop_from_buffer`` never set                                       ``snoop_answer``, step 80
client_evict_mix   ``rk_client_pipe.v``: only a victim in M counts as dirty (``victim_dirty`` compares with    ``evict_to_buffer``, step 78
                   ``RK_MOESI_M``)
client_evict_mix   ``rk_client_pipe.v``: ``wb_alloc_dirty = entry_valid``, so clean sectors of a dirty victim  ``evict_to_buffer``, step 78
                   go to the writeback buffer too
client_mshr        ``rk_client_mshr.v``: the same ``lane_banks`` fault                                         ``held_not_filled``, step 7
client_snoop       ``rk_client_pipe.v``: a dirty victim's way only marked busy (``if (s2_hit_reg ||            ``victim_leaves_cache`` in the
                   victim_dirty)``)                                                                            induction step
=================  ==========================================================================================  ======================================

Neither coalescer_return fault fails coalescer_link, and the
``wb_alloc_dirty`` fault does not fail client_evict, whose victim holds only
dirty sectors. The ``victim_dirty`` fault also fails client_evict
(``evict_to_buffer``, step 79), where a SnpShared in the free steps takes line
1 to O first.

The fault that never latches a passed DAT channel shows why the latch is
there: without it a recall that waits for RSP answers while DAT answers stream
past is held up by a full wrap of the DAT count. Two coalescer faults also
fail the gpu_port group, ``fits_last`` on ``sector_on_the_way`` and
``close_valid`` on ``write_closes_read``. Two mshr_table faults fail it too,
the ``ready_vector`` fault on ``held_read_waits`` and the ``!close_hit`` fault
on ``one_open_read_per_line``. With the drain_visit fault the filter group
fails on ``walk_leaves_recalled`` in its first test.

Properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

The properties of all jobs are also concurrent assertions in the checkers of
``rtl/checkers/``, bound by the units' bind files. The simulator therefore
checks them in each test that holds the block. Most carry the proof's label,
and the table below pairs the others. Where a proof follows one set, line or
tracker, the checker judges every one, and where the proof's wrapper models
the environment, the checker keeps its own count (for example, the recall
checker counts the answers held in the link port). The link job's checker
(``rk_link_pair_checker``) joins two ports, so only the link testbench binds
it.

==============  ============================================================  ======================================================================================================================
job             proof assertion                                               checker assertion
==============  ============================================================  ======================================================================================================================
arb             ``one_grant``                                                 ``grant_one_hot`` (``rk_arb_checker``)
credit          ``count_within_initial``, ``receiver_within_initial``         ``credit_within_init`` (``rk_packer_checker``), ``no_overflow`` (``rk_rx_buffer_checker``)
fifo, fifo_ram  ``count_exact``, ``ready_exact``, ``valid_only_held``,        ``count_tracks``, ``ready_when_room``, ``no_underflow``, ``valid_when_held``
                ``valid_exact``
fifo_ram_pair   ``count_exact``, ``ready_exact``, ``valid_next_cycle``        ``count_bound``, ``ready_when_both_have_room``, ``held_word_offered`` (``rk_fifo_pair_checker``)
client_owner    ``one_way``, ``one_buffer_entry``, ``miss_mirrors_cache``,    ``single_owner``, ``one_entry_per_line``, ``miss_holds_cache_copy``, ``fill_skips_valid``
                ``valid_not_pending``
client_owner    ``buffer_alone``                                              ``present_not_in_buffer``, ``miss_not_in_buffer`` and ``victim_not_in_miss``, at the events that could overlap
filter_order    ``lookup_in_order``, ``hop_in_order``                         ``lookup_answered``, ``hop_answered``
filter_insert   ``lookup_held``                                               ``lookup_held_when_present``
handler_order   ``waits_on_chained``                                          ``order_waits_on_chained``
handler_order   ``link_line``, ``inval_line``                                 ``link_line_matches``, ``inval_line_matches``
handler_order   ``line_chains``                                               the predecessor of each waiting tracker only (``rk_host_handler_table_checker``)
recall_order    ``offer_matches_state``                                       ``offer_tracker_state``
recall_stray    ``stray_ack_not_done``                                        ``stray_ack_is_error``, ``done_only_by_ack``
coalescer_link  ``walk_in_bound``                                             ``walk_starts_in_bound``, ``walk_one_mshr_per_cycle`` and ``walk_ends_after_last`` together, with the link port taking
                                                                              packets while the link is down
distributor     ``burst_id``, ``response_id``                                 none by name: the checker finds each burst or B by its place on its ID
==============  ============================================================  ======================================================================================================================

Some properties have no checker. ``dispatched_after_answer`` of
distributor_order compares with the wrapper's host model, and at the ports the
distributor checker's ``beat_data`` and the testbench, which fails a B OKAY
before its WriteDone, check the same. ``answered_waiter_walked`` of
distributor_order has no checker either. In the whole design a waiter's
sectors can all have arrived with no walk owed, between the beats of a
two-beat ReadData and after a packet cut by a link down until its abort walk,
so a checker would need the buffer's packet state. The tests' watchdogs and
per-ID checks catch a waiter that is never dispatched. The job's MSHRS of 2
also leaves a deferred dispatch of the lane or of a walked write unreached
(three live write MSHRs are needed), and its environment attaches no error
waiter, so an attached write never takes the B port from promotion, the lane
or the walker there. The gpu_port_order tests reach both defers (GPU port
unit testbench), but no test meets an error write's attach with a ready
B head in one cycle. The fifo_shift job compares ``rk_fifo``
with a stand-in that only the handler job reads. ``credits_kept`` sums the
counter and a modelled receiver, and in the design the receiver is the peer
agent, so only its two bounds are checked. ``ram_holds_shadow`` reads the
array inside the RAM wrapper, which is a macro at the shipped size, and what
it supports is checked by ``newest_row_at_decide`` and
``write_back_holds_shadow``. ``drain_ends`` and ``recall_latency`` hold only
under the proof's bounds on the filter's environment. The handler's helper
invariants relate the table to the wrapper's models, and the order checker
checks the properties they support. Of the two abort rules of
coalescer_return, ``abort_only_owed`` is checked at the coalescer's ports by
``rk_coalescer_retire_checker`` and against the table's own marks by
``abort_only_stale`` (``rk_mshr_table_checker``). ``fresh_read_not_aborted``
has no checker of its own. ``stale_never_attached`` asserts the table's side
of it, and ``link_return_stale_lines`` checks at the ports that reads taken
after the return are served. With the job's planted fault on ``open_next``
applied to a copy, that test fails at ``stale_never_attached``, and with the
assertion also taken out, at a read taken after the return that gets SLVERR.

Three checkers differ from their proofs. The credit limit is checked in the
packer (``rk_packer_checker``) rather than the counter, because only the link
closes a real credit loop. The distributor checker sits at the unit's ports.
It judges order per ID and channel rather than in dispatch order, and a beat
on the wrong ID shows as a count or order error. The proxy checker follows a
line from a cycle in which the proxy holds no request, drops it at link down
and afterwards counts answers in again from the count taken, as the recall
path does.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line RTL faults, which
are deliberate test bugs applied only to a copy of the tree. Each row gives the
file, the line, the old and the new text, the group that must catch the fault
and a state (open, equivalent or waived, the last two with a reason).
``dv/mutants/draw.py`` draws the lines with shuf from a fixed random stream,
half of them from control lines, and picks each fault from a fixed list of
operators, so a draw can be repeated. The table is committed before its rows
are run, and later draws only add rows. A row leaves the table only when its
line is gone or it does not build, and a comment line says which. Rows m061
and m062 are written by hand rather than drawn. Each deletes the reset
assignment of one of the maintenance engine's event registers, a fault that no
operator of the draw makes.

``make mutants`` runs ``dv/mutants/run.py`` over all rows of the units in
``dv/mutants/enabled.txt``, two at a time (``MUTANT_JOBS``), or under
``make -j`` in the slots of make's job server, with the proofs and the rows
that run a whole group first. Each row is applied to its own copy of the tree
under ``build/mutants/``, elaborated in synthesis in each build whose file
list holds the file, and run against its group, which stops at its first
failed test. The row is killed when the group fails. A group with a test
listed under Known issues runs whole, so that a known failure is never taken
for a kill. The rows named in the table below were killed in runs of the whole
group. An equivalent row runs its proof from ``dv/mutants/equiv/`` instead (an
eqy or SymbiYosys file named in its reason) and passes only on the tool's own
PASS. At most two rows are waived, and only they may survive.
``run.py --only ROW ...`` runs chosen rows.

The table holds 54 rows (m001 to m062, eight having left it, among them m057,
which does not build). In the last CI run (``make ci``), ``make mutants``
killed 49, m002, m043 and m053 were proved equivalent, and m026 and m059
survived under their waivers. The rows of the register
block, the GPU memory arbiter, the proxy, the host recall path, the fabric
port and the maintenance engine's reset are these:

=====  ===================================================================  ==========================================================
row    fault                                                                outcome
=====  ===================================================================  ==========================================================
m050   ``rk_agent_regs.v``: IRQ offset compare inverted                     killed by regs, ``control_and_enable`` and four more
m051   ``rk_agent_regs.v``: STATUS pad bit set                              killed by regs, ``reset_values`` and more
m052   ``rk_mem_arb.v``: reset branch inverted                              killed by handler, ``command_fetch_between_host_reads``
m053   ``rk_mem_arb.v``: reset value of the invalidation lock               equivalent, proof ``m053.sby`` (below)
m054   ``rk_proxy.v``: ``&&`` to ``||``                                     killed by every proxy test
m055   ``rk_proxy.v``: pad bits of a recall path error count                killed by proxy, ``snoop_protocol_error_logged``
m056   ``rk_host_recall.v``: reset branch inverted                          killed by every proxy test (recall checker)
m060   ``rk_host_recall.v``: opcode compare inverted                        killed by the proxy watchdog with recalls outstanding
m058   ``rk_fabric_port.v``: reset branch inverted                          killed by client, ``hits_misses_partial`` and more
m059   ``rk_fabric_port.v``: tracker search starts two past the last one    waived (below)
m061   ``rk_maint.v``: reset assignment of the completion event deleted     killed by top_ring, ``reset_at_ring_completion``
m062   ``rk_maint.v``: reset assignment of the error event deleted          killed by top_ring, checker ``error_stops`` at power-up
=====  ===================================================================  ==========================================================

m053 sets the invalidation lock in reset. The lock is reloaded in every cycle
out of reset, so an output can change only if the maintenance engine offers an
invalidation in the first cycle after a reset. The same reset sets the engine
idle, which keeps its valid low then, and the proof takes that as an
assumption. ``m053.sby`` proves with PDR, over a miter of the unchanged and
the mutated arbiter (``rk_mem_arb_reset_miter.v``) with free inputs and
``rst_n``, that all outputs match. It fails at step 1 without the assumption
and on m052.

m059 reads two indices past the tracker array. Simulation reads them as
unknown, so the search is unchanged and the client and proxy groups pass.
Synthesis may read them as anything, and the eqy proof fails on the search's
two outputs. The row is waived, because only the value synthesis picks for
those bits could differ, no test can observe that, and the gate-level flow is
not run per mutant.

eqy's sat strategy, which ``m002.eqy`` and ``m043.eqy`` use, compares the
value a register takes and not the polarity of its reset. It therefore misses
an inverted synchronous reset. Both files pass one on their own RTL file
(``m002.eqy`` on line 133, ``m043.eqy`` on the reset of ``trusted_reg``), and
both fail on faults of that file that are not equivalent: ``m002.eqy`` on m013
(``&&`` to ``||``) and on pop_count's top bit dropped on line 141, and
``m043.eqy`` on m038. m002 changes only the width of a zero extension in a
value and m043 a wire that drives nothing, so both proofs stand. An inverted
reset branch must be proved from reset, as ``m053.sby`` does.

Reset assignments
~~~~~~~~~~~~~~~~~

No operator of the draw deletes a reset assignment, so the reset
assignments of both builds were audited on their own. Each was read, and
each that a test might miss was deleted in a copy (the line replaced by an
empty statement) and run on the simulator against the groups of its unit at
their CI seeds, stopping at the first failed group. That was 67 deletions in
the filter, handler, recall, request, maintenance and register units, 113 in
the GPU port, all 144 of the host agent and 20 in the link, the others being
judged from the RTL. Most were killed, by a checker or scoreboard at the
random start value, by a test that resets in traffic, or by the watchdog. Many
others only clear state that is written again before it is read. About fifteen
one-cycle valids of the GPU port are killed only by their start
value, so they are caught on some seeds and not others.

Most of the survivors are one-cycle event registers. Without its reset such
a register keeps its value through the reset, and in the first cycle after it
the register block takes that value into IRQ_STATUS, a log or a counter.
This shows only at a reset in the cycle of the event, or at power-up when the
seed draws a one. The loopback environment reads every register after the
power-up reset, so the second way fails the first test of a loopback group
whose seed draws it. Only the maintenance engine's two event registers also
have a test that resets the agent in the cycle of the event
(``reset_at_ring_completion``, ``reset_at_ring_error``, and mutant rows m061
and m062). For the rows below the power-up check was run on perf_hit,
perf_short_phy, perf_stream, perf_proxy, reduced_errors and reduced_reads, in
that order, until a group failed.

=========================  ====================================  ====================================================  ========================
unit                       register                              stale value after the reset                           power-up check
=========================  ====================================  ====================================================  ========================
``rk_device_agent``        ``stray_snp_reg``, ``stray_rsp_reg``  PROTOCOL_ERROR and a protocol log entry               perf_proxy, perf_hit
``rk_host_handler``        ``result_uncovered_reg``,             PROTOCOL_ERROR and a protocol log entry               perf_proxy, perf_hit
                           ``protocol_count_reg``
``rk_host_handler``        ``memory_error_reg``                  MEMORY_ERROR and a memory log entry                   perf_hit
``rk_host_handler``        ``stat_host_req_reg``                 CNT_HOST_REQS one high                                perf_short_phy
``rk_filter_pipe``         ``start_valid_reg``,                  CNT_RECALLS, CNT_VICTIM_WAITS or CNT_HOST_PARKED      perf_short_phy, perf_hit
                           ``victim_wait_reg``, ``parked_reg``   one high
``rk_recall_table``        ``ack_done_reg``                      CNT_RECALLS_DONE one high                             perf_short_phy
``rk_req_issue``           ``followup_reg``                      CNT_FOLLOWUPS one high                                perf_hit
``rk_link_tx``             ``stat_flit_tx_reg``,                 CNT_FLITS_TX, CNT_SLOTS_TX, CNT_DATA_TX or            perf_hit
                           ``stat_slots_tx_reg``,                CNT_REPLAY high
                           ``stat_data_slots_tx_reg``,
                           ``stat_replay_reg``
``rk_link_rx``             ``stat_flit_rx_reg``                  CNT_FLITS_RX one high                                 perf_proxy
``rk_client``              ``poison_reg``                        POISON, a poison log entry and CNT_POISON one high    perf_short_phy
``rk_proxy``               ``protocol_count_reg``,               PROTOCOL_ERROR and a protocol log entry               perf_hit, reduced_errors
                           ``rsp_in_valid_reg``,
                           ``snp_in_valid_reg``
``rk_agent_regs``          ``recalls_reg``                       RECALLS_IN_FLIGHT read in the first cycle after the   not in six groups
                                                                 reset shows the count from before it
``rk_host_recall``         ``in_flight_reg``                     HOST_RECALLS_IN_FLIGHT the same, a cycle later        not in six groups
``rk_link_rx``             ``expected_reg``                      a link log entry of a bad flit before the first good  not in six groups
                                                                 INIT holds the sequence number from before the reset
``rk_coalescer_slots``     ``push_second_valid_reg``             an MSHR put on the free list twice and given to two   reaches no register
                                                                 lines (killed only by top_reset's start value)
``rk_coalescer``           ``flush_active_reg``                  a page flush running at the reset holds page 0's      reaches no register
                                                                 reads and the next flush for good (killed in
                                                                 top_agent_reset only by state its first test left)
``rk_host_handler_table``  ``granted_reg``                       a recall waits for a tracker granted before the       reaches no register
                                                                 reset, and can hang (reasoned, not run)
``rk_host_recall``         ``flush_state_reg``                   a second DevFlushReq to the home                      reaches no register
``rk_client``              ``sdat_half_reg``                     the first snoop data after the reset starts at the    reaches no register
                                                                 upper half and loses the lower half's dirty sectors
=========================  ====================================  ====================================================  ========================

Two more survivors are left out of the table. Without ``active_reg`` in
``rk_device_agent`` the ports open in the first cycle after reset rather
than the second, which the interface specification allows. In
``rk_proxy_send`` the reset of ``pick_valid_reg`` and ``read_valid_reg``
shares its line with the clear at link down, so deleting it is more than a
reset fault. It makes a MemWrite picked at a link down go out twice
(reasoned, not run). The audit ran no Verilator and no top-level group on most rows,
and none of the rows above has a test that resets the agent in the cycle of
its event.

Coverage
--------

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

The simulator counts no line or branch coverage. Each test group therefore
also runs under Verilator, on its own seed from a random initial state with
the checkers bound and assertions on. ``make vtest`` (or ``make vtest-GROUP``
for one group) builds one Verilator model for each top and file list and
judges the results as ``make test`` does. ``make coverage-report`` merges the
data into ``build/vtest/`` and prints lines and branches per unit and in
total, and ``coverage_holes.txt`` there lists each line and branch that no
test reached. ``make coverage`` runs both. Tests that sample signals inside an
agent read them under Verilator through ``dv/vtest_public.vlt``. Each model's
C++ is compiled at -O1 rather than Verilator's -Os, one file at a time, by a
make that shares the slots of the calling make, because under -Os a few files
of the loopback model (the link CRC's XOR trees) took minutes each. In
``make ci`` a model and its groups run in one job, so each group starts as
soon as its model is built.

A line counts as covered when a Verilator point that spans it was hit, and a
branch arm when it was hit in any instance of its module. Continuous
assignments without a conditional operator, declarations and instances carry
no point. The report fails on an RTL file that ``dv/coverage/units.txt``
assigns to no unit, on a row of ``dv/coverage/exclusions.txt`` without a
reason or matching no point, on a group that left no data, and on a unit below
90% of lines or branches. Only constant functions are excluded (the CRC tap
masks and the choice of macro shape in the two tile wrappers), because they
run at elaboration.

The README gives the totals and the lowest unit of the last ``make coverage``
under Measured results. The points of the maintenance engine, the lowest
unit, that no test reaches are waits (the filter untrusted when a fetch
starts, the drain or flush port not ready when asked), its state machine's
default arm, and in the GPU memory arbiter an acknowledgement of an engine
invalidation while handler invalidations are still ahead of it.

In the proxy's senders (``rk_proxy_send.v``) two points are never reached,
because the link port takes every header and beat in the ``link_down`` cycle
itself. The REQ sender's clear of a header taken while the link is down
after that cycle keeps the sender from offering the header again at
bring-up if the link port ever took it later. The WRT picker's clear on a
read without a new pick needs ``link_up`` low with a pick held, which
``link_down`` empties in the same cycle.

Cover points of every group
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` also merges the cocotb-coverage bins of every group
(``make cover-bins``, ``dv/scripts/cover_bins.py``). A bin counts as hit when
any test of any group hit it. The check fails on a bin that no group hit
unless the table below lists it with its reason, and on a listed bin that its
point does not have. A listed bin that was hit is only noted, so it can leave
the table. Groups without cover points (``common``, ``common_macros``) are
passed over. Cross bins are named as the library writes them, for example
``('lookup', 3)``.

Cover bins not hit
~~~~~~~~~~~~~~~~~~

======================================  ==========================  ========================================================================================================
cover point                             bin                         reason
======================================  ==========================  ========================================================================================================
``filter.event``                        ``granted_in_snap_cycle``   results and snapshots both leave from stage 3, one operation a stage, so no grant of a region shares the
                                                                    cycle of its snapshot; ``grant_and_park_around_snapshot`` sweeps the offset and finds none
``filter.event``                        ``parked_behind_snap``      for the same reason a pick shows its snapshot before any later operation's result, so a PARKED region is
                                                                    already recalling when its result is seen
``filter.lookup.latency``               ``1``                       a lookup answers four cycles after it is taken, so only bin 4 is reached
``filter.lookup.latency``               ``2``                       as for bin 1
``filter.lookup.latency``               ``3``                       as for bin 1
``filter.lookup.latency``               ``5``                       as for bin 1
``filter.lookup.latency``               ``6``                       as for bin 1
``filter.lookup.latency``               ``7``                       as for bin 1
``filter.lookup.latency``               ``8``                       as for bin 1
``filter.lookup.latency``               ``9``                       as for bin 1
``proxy.event``                         ``in_req``                  the proxy returns a request credit at once for a MemRd that finds no tag, so the home never runs out of
                                                                    ``s_fab_req`` credits
``client.event``                        ``no_credit_rsp_in``        the client takes a response in every cycle one is offered, even with CompAck credits and answers held
                                                                    (``responses_with_acks_and_answers_held``)
``top.hit.latency``                     ``0``                       a hit takes exactly 11 cycles at the host PHY when no snoop meets it, and more when one does, so no
                                                                    lower bin is reached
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
======================================  ==========================  ========================================================================================================

Assertions
~~~~~~~~~~

Verilator checks the concurrent assertions of the bound checkers except the
sequence operators ``or``, ``within`` and ``[->N]``, which it accepts but does
not check. The checkers use none of the three, so every assertion is checked
under both simulators. Assertions are held off at time 0
(``dv/rk_vtest_start.sv``), because Verilator can see a clock edge at time 0
while the resets still hold random values. A failed assertion stops the
simulation, which fails its group.

Regression on further seeds
---------------------------

``make regress`` runs every random group again on 20 seeds other than its CI
seed, with ``RK_TEST_SCALE`` at 2, and prints one line per group and seed with
its verdict, test counts and run time (``dv/scripts/regress.py``). The target
groups (``perf_*``, ``*_perf``, ``link_pack``) and ``common_macros`` are left
out. Each run writes to ``build/regress/seed_N/``. ``REGRESS_GROUPS``,
``REGRESS_SEEDS``, ``REGRESS_FIRST``, ``REGRESS_SCALE`` and ``REGRESS_JOBS``
(2) narrow or widen the sweep. Every group runs on one seed before any group
runs on the next, and ``REGRESS_HOURS`` stops the sweep from starting a
further seed after that long, in which case it fails. The sweep takes hours
and is not part of CI.

The present RTL ran the seven groups that its last change touches
(top_agent_reset, top_reset_full_queues, top_reset, proxy, proxy_faults,
client and client_faults) over all 20 seeds at scale 2, five group runs at a
time, in 41 minutes. One of the 140 group runs failed: top_agent_reset on seed
11 (group seed 87133), in ``device_reset_in_all_use_cases``, where a ReadData
after the device agent's reset carried a line without the bytes of an earlier
GPU write. The same run fails the same way on the RTL before that change. It
is a fault of the home model, which fills a client read waiting on its own
MemRd without the dirty sector that the device flush has just snooped out of
that client, and it is listed in the README's known issues. The other groups
have not run on further seeds on this RTL.

The RTL before the host agent's senders kept an offered valid across a link
down ran every group over seeds 1 to 7 in full at scale 2, three group runs
at a time on a machine shared with other jobs. That sweep was stopped by
hand after 1 hour 58 minutes, with 31 of the 32 groups of seed 8 and 10 of
seed 9 done. One group run failed, top_agent_reset on seed 1
(``random_reset_pairs_any_timing``, group seed 7943), on the packer's intake
checker. In the cycle of a link down the proxy withdrew a MemWrite beat
offered to a full WRT queue, against the valid-hold rule (Design review,
U9). That group run passes on the present RTL, on which it is seed 1 of the
sweep above.

==========  ==============================================================  ==========  ============
seeds       command                                                         group runs  result
==========  ==============================================================  ==========  ============
1 to 20     ``make regress REGRESS_JOBS=5 REGRESS_HOURS=0.6``, with         140         139 passed,
            ``REGRESS_GROUPS`` set to the seven groups above                            1 listed
1 to 9      ``make regress REGRESS_JOBS=3 REGRESS_HOURS=3`` on the RTL      265         264 passed,
            before, stopped with 31 groups of seed 8 and 10 of seed 9 done              1 design
                                                                                        fault, mended
==========  ==============================================================  ==========  ============

The RTL before the ReadError answer port ran over seeds 1 to 4, and its one
failure was a testbench fault of the GPU L1 model, since mended. The RTL
before the GPU port's two served paths, its WriteDone lane and its MSHR free
list of two pushes a cycle ran over seeds 1 to 10, six group runs at a time,
and all 310 group runs passed.

An earlier sweep of all 20 seeds, on the RTL before the last fixes to the
proxy at link down, the distributor's walk and the client's snoops, passed
584 of 600 group runs. The 16 failures came from five testbench faults,
each since mended: the GPU scoreboard judged poison only when the answer
arrived, the home model dropped a waiting read's dirty data when a device
flush wrote it back, the close-reset tests gave the CPU traffic a fixed time
limit, the client probe merged a stale snoop answer, and
``random_crc_errors`` required a replay when every corrupted flit was idle.
Seed 142555 of top_errors passes on the present tree with the mended test.
Seed 142573 of client passes on the present tree with the probe as it was,
and on the earlier tree with the mended probe.

``shared_fill_over_dirty_client_line`` replays seed 142584 of
``reduced_gpu_memory``, on which an earlier sweep found a read fill that the
home granted E over GPU-dirty sectors left the line in E, so a SnpShared
handed the dirty data to the home as a clean copy. The client keeps such a
line in M.
