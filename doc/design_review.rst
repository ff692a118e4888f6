Design review
=============

The plan was reviewed before design work from the requirements and the plan
alone. The review worked concrete cases through it step by
step (operations meeting on one line or set, full queues, errors and resets
in mid-operation) and recomputed its budgets. Rows R1 to R14 come from that
review and rows S1 to S6 from a second review of the revised plan. Every fault
below was shown with its failing case, and the plan was fixed before the RTL
was written. Row T1 comes from the review of a later change, the chained
follow-up miss entries of the client, which was worked through the RTL case
by case after it was written. Row T2 comes from a probe of the client's retry
queue. Its fix, parked reads in miss entries, went through the message model
before its RTL. Rows T3 and T4 are deadlocks found while the handler and the
proxy were built and tested, each shown by a failing case and fixed in the
specification and the RTL. Rows U1 to U5 come from a code review of the
complete design, each with a test that failed on the design as it stood.
Row U6 comes from the drain proofs and a filter unit test that failed on the
design as it stood. Row U7 comes from a fault found after the release, worked
through the RTL by hand for both orders of the two resets, and its link tests
failed on the design as it stood. Row U8 comes from a measurement of the GPU
port after the release. Its fix changed the interface between the
distributor and the coalescer, and that change was worked through the RTL
case by case (one MSHR answered by ReadData and ReadError in one cycle, with
an attach, a serve, an abort step, a link down and a reused tag) after it was
written. The same review looked for other channel heads that a stream holds
without a bound and found three, which the README lists as known issues.
Rows U9 and U10 come from runs after the release, U9 from the seed sweep and
U10 from long random runs of GPU traffic with host resets. Each has a test
that failed on the design as it stood. U10 is a fault of a bound checker,
not of the design. The fix of U9 was followed to every unit that offers to
a transmit channel of either packer, and the fix of U10 to every coalescer
property that judges an MSHR after a link down.
The protocol model runs are started by ``make model``, and the
counterexample runs that reverse each settled rule by
``make -C dv/protocol counterexamples``.

.. list-table::
   :header-rows: 1
   :widths: 5 38 12 30 25

   * - id
     - failing case
     - severity
     - fix now in the design
     - covered by
   * - R1
     - The device sends MemClaimDone(X) on RSP and then Recall(R) on SNP. The
       host agent recalls X in the fabric while MemClaimDone still sits in its
       RSP buffer, the recall finds nothing, RecallAck frees R, and the claim
       then completes. A CPU now holds X with no filter entry.
     - coherence loss, data corruption
     - The host agent issues the fabric recall only after every proxy answer
       that arrived before the Recall (MemReadData, MemClaimDone, errors) has
       been delivered to the home.
     - message model ``messages`` (``make model``), counterexample
       ``recall_before_answers``; case
       ``coherence_recall_overtakes_proxy_answer``; proxy unit test
       ``coherence_recall_overtakes_proxy_answer`` (a MemReadData held on
       DAT and a MemClaimDone held on RSP), handler unit test
       ``recall_bound_under_answer_stream``; loopback stress test
       ``recall_overtakes_proxy_answer`` (``make test-top_corners``), random
       CPU reads, claims and writes of twelve regions of one filter set with
       checker ``rk_proxy_order_checker`` bound to the proxy. No loopback
       cover point counts a Recall that arrives while an answer is held.
   * - R2
     - With a 128-byte granule the host answers sectors 0-3 and later 4-7.
       The only waiter is served, the MSHR retires, its tag is reused, and
       the late packet lands in the new line's slot. An error answer with
       follow-ups outstanding does the same.
     - data corruption
     - Every ReadSectors gets exactly one answer with exactly its sectors. An
       MSHR retires only after its last waiter is served and every request it
       sent is answered.
     - GPU port unit tests ``late_answers``, ``read_errors`` and
       ``error_with_followup_held``; client unit tests
       ``hits_misses_partial`` (follow-ups under one tag) and
       ``error_completions`` (a ReadError for a tag with a follow-up)
       (``make test-client``). Their scoreboard fails on an answer whose
       mask matches no ReadSectors outstanding on its tag, and the tests
       fail if a ReadSectors is left unanswered.
   * - R3
     - Read A of sectors 0-1 is in flight with old data when a CPU write
       completes. Read B of sectors 1-2 attaches to sector 1 and sends a
       follow-up for sector 2, so B returns a torn line.
     - torn read
     - A read attaches only where all its sectors belong to one outstanding
       request or are all unrequested. The host answers each request from
       one copy of the line.
     - GPU port unit tests ``merge_queued_and_followup``,
       ``one_request_per_read`` and ``reads_with_cpu_stores``; loopback
       tests ``merge_rule_sequence`` (the masks and tags of the ReadSectors
       that the rule gives, without CPU stores) and
       ``snoop_against_read_miss`` (single-sector and random reads of eight
       lines that the CPUs keep storing to) (``make test-top_reads``);
       client unit test ``partial_hit_one_copy``. No cover point counts a
       CPU store between two overlapping reads.
   * - R4
     - PAGE_FLUSH marks MSHR 9. A late L1 miss opens unmarked MSHR 40, the
       flush completes after MSHR 9 drains, and MSHR 40 then returns data
       from before the write.
     - stale data after completion
     - From the start of the flush to its completion, new reads to the page
       are held at the coalescer's intake. Completion waits for the marked
       reads and then the L1 invalidation.
     - GPU port unit tests ``flush_coalesced_read`` and
       ``flush_reads_in_intake``, checker ``rk_flush_checker``; loopback
       tests ``flush_races_coalesced_read`` and
       ``page_flush_every_granule``
   * - R5
     - MemRead X allocates way 3 of set s, written back two cycles later.
       MemRead Y of set s reads the old row in between, sees way 3 free and
       overwrites X's region. X stays in a host cache uncovered. A
       single-port set RAM also cannot read and write in one cycle.
     - coherence loss; not buildable as stated
     - Pseudo-LRU in flops and lookups that only read. A modifying operation
       keeps the port for its write-back cycle. At decide, every operation
       takes its row from the write-back in flight and from the write-back of
       the previous cycle.
     - pipeline model ``filter_pipeline`` (``make model``), counterexample
       ``bypass_back_to_back_only``; case ``filter_bypass_at_distance_two``;
       filter unit tests ``filter_bypass_at_distance_two`` and
       ``bypass_at_every_distance``; proofs ``filter_order``,
       ``filter_sets`` and ``filter_insert`` (``make formal``)
   * - R6
     - All recall trackers are busy when a MemRead parks on a full set S33.
       Completions wake only their own sets, so no recall is ever started in
       S33.
     - deadlock
     - A set that needs a victim while no recall tracker is free joins a
       victim queue that the next free recall tracker serves.
     - pipeline model ``filter_pipeline_sets`` (``make model``),
       counterexample ``no_victim_queue``; case
       ``filter_victim_queue_progress``; filter unit test
       ``filter_victim_queue_progress``, loopback test
       ``victim_queue_under_mixed_traffic`` (``make test-top_victim_queue``)
   * - R7
     - The device agent is reset alone. The host's client MSHR for tag 5
       survives, a new read after bring-up reuses tag 5 and receives the old
       line's data. The mirror case hits the device's host-request trackers
       after a host reset.
     - data corruption
     - At link down every tracker holding a request from the peer is
       orphaned, finishes its local work and sends nothing. Requests from the
       peer still in the receive buffers are dropped.
     - reset model ``agent_reset`` (``make model``), counterexample
       ``no_orphans``; case ``reset_device_request_in_receive_buffer``;
       client unit test ``link_down_orphans``, handler unit test
       ``orphans_at_link_down``, loopback tests ``device_reset_in_traffic``,
       ``device_reset_in_all_use_cases``,
       ``reset_host_while_device_holds_request`` and
       ``reset_device_request_in_receive_buffer`` (ReadSectors held in the
       host's REQ receive buffer at the device reset are dropped)
   * - R8
     - The host agent is reset after the home was acknowledged for a posted
       device-range write that had not reached the device. A later CPU read
       returns old GDDR data with no error.
     - data corruption
     - The proxy reports each posted write retired after MemWriteDone. On a
       host-agent reset the home poisons every device-range line with an
       unretired write.
     - reset model ``agent_reset`` (``make model``), counterexample
       ``no_poison``; case ``reset_host_loses_posted_write``; proxy unit test
       and loopback test ``reset_host_loses_posted_write``, loopback tests
       ``host_reset_in_traffic`` and ``host_reset_in_all_use_cases``
   * - R9
     - Errors in both directions within one round trip. If acknowledgements
       and replay requests were read only from in-order flits, both ends
       would wait forever.
     - deadlock
     - Acknowledgement and replay request are taken from every flit with a
       good CRC, including one dropped for its sequence number.
     - link replay model ``link_replay`` (``make model``), counterexample
       ``link_fields_in_order_only``; case ``link_replay_errors_both_ways``;
       link unit tests ``crc_error_both_directions``,
       ``link_replay_errors_both_ways`` (replay request) and
       ``ack_in_dropped_flits`` (acknowledgement) (``make test-link_errors``)
   * - R10
     - Streaming at a 320-cycle round trip counted at the DDR would hold each
       line in a host MSHR for over 320 cycles, so 128 MSHRs give at most
       85.7% link use.
     - target (a) missed
     - The round trip is measured at the device, from request flit out to
       first answer flit in. Host MSHRs then hold about 110 of 128 lines.
       This figure is derived from the round trip, less the link and host
       pipeline cycles, at the full line rate. It is not measured.
     - loopback test ``full_line_stream`` (``make test-perf_stream``), which
       checks the 320-cycle round trip measured at the device and the share
       of busy cycles on the device-bound link
   * - R11
     - A read data buffer of eight single-port sector banks collides with R
       beats on five of nine flits of a full-line stream (about 69% link
       use), and a flit of two packets can write bank 0 twice.
     - target (a) missed
     - The eight sector banks are one-read-one-write RAMs, so R reads never
       meet writes. A data beat carries each sector once, so no bank is
       written twice in a cycle and the planned write queues proved
       unnecessary. A sector counts as arrived only once written.
     - GPU port unit tests ``r_throughput`` and
       ``sector_zero_back_to_back`` (one-sector answers for sector 0 of
       different lines in consecutive cycles, which is how the link port
       hands on a flit of two such packets), loopback test
       ``full_line_stream``
   * - R12
     - Waiter store and per-ID order lists in single-port RAM need about two
       accesses per waiter, so R falls to half a beat per cycle.
     - R rate missed
     - List pointers in flops, waiter payload banked. Per-ID tails in a 1R1W
       RAM read a cycle ahead of the attach, with a bypass for an append to
       the same list in that cycle.
     - GPU port unit tests ``r_throughput`` and ``reads_many_ids``
   * - R13
     - Client-cache tag and state in one single-port RAM. A snoop hit needs
       a read and a state write, costing 25% of hit slots at one snoop per
       8 cycles. Write hits lose slots in the same way.
     - target (c) missed
     - MOESI state and sector bits in a separate banked array written beside
       a lookup. Tags are written only on fills.
     - client unit test ``snoop_hit_cost`` (``make test-client_perf``),
       which measures read hits against a SnpShared every 8 cycles. No test
       measures what snoops cost write hits. The client unit test
       ``snoops_through_write_hits`` (``make test-client_faults``) only
       bounds the waits of snoops and reads, and the SnpResp delay, during a
       stream of write hits.
   * - R14
     - The DAT receive buffer must take and release four slots per cycle and
       exceeds 4,096 bits, so it would become one single-port macro.
     - not buildable as stated
     - Built from four one-slot-wide one-read-one-write banks interleaved by
       slot address, so four slots go in and four come out every cycle
       without a collision. Single-port banks would have needed four-slot
       rows, a staging row and a read-write schedule.
     - link unit test ``full_rate_at_max_delay``
   * - S1
     - GPU writes (WriteSectors) and proxy answers (MemReadData) share DAT.
       With the client MSHRs full, a WriteSectors at the head of the host's
       DAT buffer waits for an MSHR whose fabric read waits for the
       MemReadData behind it.
     - deadlock
     - Five channels per direction: WRT carries WriteSectors and MemWrite,
       DAT carries ReadData and MemReadData, each with its own credits and
       buffer. An agent issues a request only while it holds room for the
       answer.
     - message model ``messages_channels`` (``make model``), counterexample
       ``four_channels``; case ``coherence_shared_data_channel_deadlock``
   * - S2
     - The maintenance engine fetches a ring line from GDDR while a CPU cache
       holds that line dirty, and runs a stale command.
     - wrong command executed
     - Before fetching a ring line that the filter reports host-held, the
       engine recalls its region and waits for RecallAck. While the filter is
       untrusted it first waits for DeviceFlushDone.
     - checker ``rk_maint_checker`` (every fetch follows a drain of its
       region); loopback tests of ``make test-top_ring``, whose commands are
       written by CPU stores through the host caches (``ring_wrap_and_full``,
       ``ring_after_device_reset`` and the others)
   * - S3
     - A GPU write miss sends RdUnique for the partially written sectors
       only. A CPU cache holding the line Modified with other dirty sectors
       is invalidated and those sectors are lost.
     - data corruption
     - RdUnique also returns every sector the previous owner holds dirty,
       marked dirty, and the client cache stores them dirty before merging
       the write.
     - message model ``messages`` (``make model``), counterexample
       ``rdunique_drops_dirty``; case
       ``coherence_rdunique_keeps_other_dirty_sectors``; client unit test
       ``data_loss_case``
   * - S4
     - A GPU write W1 to a host-held line goes through the client cache,
       races a recall, and a later write W2 to the same line goes directly to
       GDDR once the filter has freed the region. W1 then lands on top of W2.
     - write order violated
     - The GPU holds later accesses to a line whose access went through the
       link until that access's response returns.
     - message model ``messages`` (``make model``), counterexample
       ``gpu_does_not_hold``; case
       ``coherence_gpu_write_order_through_client_cache``; loopback test
       ``gpu_write_order_through_client_cache``
   * - S5
     - After a device-agent reset, DeviceFlushDone overtakes a posted
       MemWrite, or the flush runs before an answer received before the
       reset reaches the home. The device trusts its empty filter while a
       host cache or the link still holds newer data.
     - stale data
     - DeviceFlushDone is sent only after answers received before the reset
       have been delivered, the flush has completed, and every proxy write
       accepted before its completion has its MemWriteDone.
     - reset model ``agent_reset`` (``make model``), counterexample
       ``early_flush_done``; case ``reset_device_flush_done_order``; proxy
       unit test and loopback test ``reset_device_flush_done_order``,
       loopback test ``flush_done_with_client_misses``
   * - S6
     - Single-port read-buffer banks limit 64-byte reads to half the
       required R rate, because each beat reads four banks that the flit
       writes also need.
     - R rate missed
     - The eight banks use the one-read-one-write RAM wrapper. The unpacker
       hands a flit's sectors to the distributor as beats of one packet, so
       a flit with two sectors for one bank becomes two beats on consecutive
       cycles and no write queue is needed.
     - GPU port unit test ``r_throughput_64b``
   * - T1
     - Eight 16-byte reads of an absent line open three chained miss entries
       in the client, the last before the first's Comp. The first Comp is
       good and the other two carry an error. The second entry hands nothing
       over, so the third completes with the view of the line it took when it
       opened and drops the line the first entry filled. A good third Comp
       would have refilled sectors the line holds valid.
     - clean line state lost, fill rule broken
     - A retiring entry always hands its follow-up the line's presence and
       held sectors, those after its fill on a good Comp and the line as it
       was after an error.
     - client unit test ``chain_middle_error``; protocol model run
       ``messages_follow_ups`` and its counterexample ``follow_up_keeps_view``
   * - T2
     - Twelve misses of one client set at a 300-cycle home take the set's
       eight ways, and the other four reads park in the four-entry retry
       queue. With the queue full every ReadSectors waits until a miss
       retires, so a hit of another set is held 318 cycles. Reads parked
       because the line's last miss entry is a write, or the line sits in the
       writeback buffer, block the same way.
     - hit latency target (c) missed, head-of-line blocking
     - A read that must wait parks in a free miss entry of its own, out of the
       CAM and never issued, and is offered back to stage 0 once after each
       retired miss or freed writeback entry (at once after a snoop of its
       set). Parked and new reads take turns. Only with every miss entry in
       use does a read go to the retry queue, whose room new reads need.
     - client unit test ``parked_reads_hold_no_hit`` (``make
       test-client_perf``); protocol model run ``messages_follow_ups`` with
       ``CLIENT_PARKS``
   * - T3
     - A MemRead of line X parks because X's region is recalling. The home's
       recall of X finds X dirty in a CPU cache and writes it back as a
       MemWrite of X. With requests of one line served in arrival order, the
       MemWrite waits behind the parked MemRead, RecallAck waits for its
       MemWriteDone, and the MemRead waits for the RecallAck.
     - deadlock
     - The handler serves requests of one line in the order the filter grants
       them. A MemWrite never parks, so it passes the parked read, which then
       returns the written data, as the home expects of a transaction whose
       snooped data the recall took.
     - handler unit test ``parked_read_sees_later_write``; loopback test
       ``victim_being_written_back``
   * - T4
     - The home sends more MemRd than the proxy has read tags while the
       device parks the reads behind a recall. The extra MemRd fill the
       16-entry ``s_fab_req`` buffer, the recall's dirty data cannot enter as
       a MemWr, and RecallAck never comes.
     - deadlock
     - MemRd and MemClaim hold at most 112 of the 128 proxy tags. A read that
       finds no tag moves to a 256-entry waiting queue and its credit returns
       at once, so a MemWr always reaches a tag.
     - proxy unit tests ``recall_writeback_behind_waiting_reads`` and
       ``credits_exhausted_each_channel``
   * - U1
     - A recall tracker counted the DAT and RSP answers in the link port as
       one sum, so its Recall left only in a cycle with no answer held at
       all. Handler answers to other regions in every cycle the link allows
       hold the Recall, its filter way and every request parked on its set
       without bound.
     - starvation of the recall, the set and its parked requests
     - Each tracker notes the free-running DAT and RSP counts taken at its
       snapshot, and the Recall leaves once each channel's sent count has
       passed its mark. The Recall is offered within a bound after the last
       answer it follows has left (Rapakivi-C2C interface specification,
       Remote filter).
     - handler unit test ``recall_bound_under_answer_stream``; formal job
       ``recall_order``
   * - U2
     - A FILTER_DRAIN ended only after a walk found no entry of its range.
       CPU reads that keep inserting regions of the range keep it walking,
       and a FENCE behind it never completes.
     - hang of the command ring
     - A drain makes one walk and then waits for the recalls it started or
       found under way. Entries inserted after the walk passed their set may
       remain (Rapakivi-C2C interface specification, Command ring).
     - loopback test ``drain_bound_under_inserting_reads``; filter unit tests
       ``drain_under_inserts`` and ``drain_under_inserts_small``
   * - U3
     - A full-line GPU write that misses with a dirty victim read all eight
       data banks in stage 2, met the stage 4 merge of the write-miss
       completion ahead of it and went round the client pipeline again with
       every younger write, at 0.196 writes a cycle (``make
       test-perf_writeback`` on the design as it stood).
     - throughput (the client, not the link, bounds GPU writes)
     - A write-miss completion of whole sectors writes them in stage 2, so no
       stage 4 write meets the bank reads behind it.
     - ``make test-perf_writeback`` (host-bound link busy 1.000)
   * - U4
     - The host logged a poison error with line 0 and its protocol errors
       without an address, and the device counted protocol errors of several
       sources in one cycle once.
     - wrong error logs
     - Every error log records the line, tag or sequence number of the first
       error, and COUNT counts every later error, several in one cycle
       included.
     - handler unit tests ``protocol_error_log`` and ``memory_error_log``
       (``make test-handler``); proxy unit tests ``protocol_error_log``,
       ``memory_error_log`` and ``poison_error_log`` (``make test-proxy``);
       loopback test ``link_error_logs``; register unit tests, among them
       ``error_logs_count_every_error`` (several errors in one cycle)
       (``make test-regs``)
   * - U5
     - At the largest PHY delay of 24 cycles the DAT credit loop used 61 to
       63 of the 64 cycles that 256 receive slots cover.
     - no margin on the DAT credit loop, target (a) at risk
     - The DAT receive buffer holds 512 slots, 64 cycles more than the loop
       needs at the largest delay.
     - ``make test-perf_stream`` (lowest DAT credits at a 24-cycle delay)
   * - U6
     - The drain's step had the lowest pick but one in the filter pipeline,
       so host operations offered in every cycle held the walk back for as
       long as they lasted (with reads offered for 4,000 cycles, a drain of
       16 regions at 64 entries took 4,302 cycles against a bound of 1,194
       in ``drain_under_hop_stream_small``, ``make test-filter_small`` on
       the design as it stood).
       A step whose row came from a bypass was repeated, so writes to the
       walked set could repeat it again.
     - hang of the command ring while host traffic lasts
     - The drain step is picked first. After a bypassed step only lookups
       enter until its repeat, which waits three cycles and so decides on the
       row as read. A step and its repeat take at most 17 cycles, and the
       drain length names every cost (Rapakivi-C2C interface specification,
       Command ring).
     - filter unit tests ``drain_under_hop_stream`` and
       ``drain_under_hop_stream_small``; formal job ``drain_bound`` with
       host operations in every cycle
   * - U7
     - The host agent is reset, and the device agent 16 to 30 cycles later,
       at PHY delays of 2 to 12. The device leaves reset while the host's
       INITs and its first sequenced flits 0 to 2 are still in the PHY, comes
       up on them expecting 3, and then drops the host's new flits 0 to 2 as
       duplicates. Packets are lost or spliced, and with the device reset
       first the host does the same.
     - packet loss, data corruption
     - For ``RK_LINK_QUIET`` (64) cycles after its reset an agent ignores
       every flit it receives, which covers every flit its peer sent before
       it saw the agent's first INIT at the largest PHY delay (Rapakivi-C2C
       interface specification, Bring-up and link down). An INIT that brings
       the link up from INIT_SEEN loads no credits, because with both agents
       reset together that load would fall in the first up cycle and
       overwrite the credits the packer takes there.
     - link unit tests ``reset_a_then_b``, ``reset_b_then_a``,
       ``reset_again_in_quiet_time`` and ``reset_both_in_traffic`` (``make
       test-link``) and ``crc_errors_in_quiet_time`` (``make
       test-link_errors``), with checkers ``rk_link_rx_checker`` (quiet time)
       and ``rk_link_pair_checker`` (no flit of an earlier session
       delivered); loopback tests ``device_reset_soon_after_host_reset``
       and ``host_reset_soon_after_device_reset`` (``make
       test-top_agent_reset``); link model run ``link_reset`` and its
       counterexample ``no_link_quiet`` (``make model``)
   * - U8
     - 181 one-sector ReadData answers and 19 ReadErrors are released
       together, with 32 WriteDones on RSP behind the ReadErrors. The
       distributor passed both kinds of answer to the coalescer through one
       four-entry queue that gives one a cycle, and ReadData enters it every
       cycle without a ready, so once a ReadError had raised its count to two
       the next one waited at the head of RSP until the ReadData paused, with
       every RSP packet behind it. A B waited 199 cycles after the earliest
       cycle its WriteDone could be offered, against a budget of 64
       (``b_wait_behind_read_errors``, ``make test-gpu_port_perf`` on the
       design as it stood).
     - B and RecallAck delayed without a bound while read answers stream
     - ReadData answers and ReadErrors reach the coalescer on ports of their
       own, and its MSHR table takes both in one cycle. The distributor takes
       RSP in every cycle but reset and the one after (Rapakivi-C2C interface
       specification, GPU AXI4 slave).
     - GPU port tests ``b_wait_behind_read_errors`` (``make
       test-gpu_port_perf``) and ``answers_in_any_order`` (``make
       test-gpu_port_order``), with checkers ``rk_distributor_checker``
       (``rsp_always_ready``, ``error_forwarded``) and
       ``rk_coalescer_sector_checker`` (``answer_ports_disjoint``)
   * - U9
     - The device agent returns no WRT credits for a while, so the host
       agent runs out of them and its packer's WRT queue fills while the
       proxy offers a MemWrite beat. The device agent is reset. In the cycle of
       the host's ``link_down`` the proxy drops the offered beat without a
       transfer. The proxy's REQ sender, the recall path's RSP header and
       the client's answers did the same. The seed sweep met it in
       ``random_reset_pairs_any_timing`` (group seed 7943), and
       ``device_reset_with_memwrite_at_full_wrt`` stops on the packer's
       intake checker on the design as it stood.
     - valid-hold rule broken inside an agent (no write was lost, because
       the tag table sends every unanswered request again)
     - An offered header or beat stays offered with its payload until the
       packer takes it, which it does at once while the link is down. A
       packet that was loaded and not yet offered is dropped at
       ``link_down``, and nothing new is offered while the link is down
       (Rapakivi-C2C interface specification, Bring-up and link down).
     - loopback tests ``device_reset_with_memwrite_at_full_wrt`` (``make
       test-top_agent_reset``) and ``device_reset_with_proxy_reads_waiting``
       (``make test-top_reset_full_queues``), proxy unit test
       ``write_waiting_at_link_down`` (``make test-proxy_faults``), formal
       job ``proxy_send``, and the valid-hold rules on all five intakes of
       each packer (``rk_packer_checker``)
   * - U10
     - A GPU read of sectors 0 to 3 has its ReadData in while its R beats
       wait. The host agent is reset, and the walk leaves the read's MSHR
       open, because nothing of it waits on the link. Once the link is up
       again a read of sector 7 attaches to that MSHR as a follow-up. The
       sector checker's ``answered_after_walk`` required the whole MSHR to
       have nothing pending or asked once the walk was done, and stopped the
       run although both reads complete correctly.
     - legal traffic stopped by a checker
     - The property judges only the sectors the followed read itself still
       needs, in the sector checker and in the coalescer's proof.
     - loopback test ``follow_up_after_link_return`` (``make
       test-top_agent_reset``), formal job ``coalescer_return`` with the
       first link down as late as cycle 11 and its cover
       ``joined_answered_after_return``
