Protocol models
===============

The link, the recall and filter protocol, the proxy and the client cache's
states are checked with rumur before their RTL is written. ``make model``
runs ``make -C dv/protocol``, which generates, compiles (``-O2 -mcx16``) and
runs every model on two threads and fails if a model reports an error, does
not build, or runs past five minutes. Some runs are the same model file with
a few constants overridden in the Makefile, so that each run stays within
that limit. ``make -C dv/protocol counterexamples`` runs each model with one
settled rule reversed and fails unless the model finds the counterexample.
Fields that mean nothing in a state (idle trackers, empty queue slots, data
of invalid sectors) are undefined in every model.

Link replay model
-----------------

``dv/protocol/link_replay.m`` models the link's sequence numbers,
acknowledgements, go-back-N replay, replay-request timeout, credit returns,
INIT bring-up and resets between two identical link ends. Each end has a
bring-up state (TRAIN, INIT_SEEN or UP), a transmitter with a next sequence
number, a replay buffer, a replay pointer and transmit credits for one
channel, and a receiver with an expected number, the error wait, a pending
replay request, a receive buffer and the credits it owes. Each direction has a
PHY lane that keeps order and may corrupt any flit, and a corrupted flit is
dropped by the CRC check. Packets and credit returns travel in sequenced
flits. Idle flits carry the acknowledgement, the replay request and the next
new sequence number. The rules follow the Link sections of the interface
specification together with the corrected rules below.

The model checks that every packet is delivered exactly once and in order,
that the receiver never takes an old flit as a new one (each flit carries its
place in the sent stream as a checker field, so the accepted stream must be a
prefix of the sent stream), that credits are conserved at every step and
restored at quiescence, that the transmitter never frees an entry the peer has
not taken and never resends an entry it no longer holds, and that from every
state there is a path on which both ends are up, every packet is delivered
and every credit returns. Fields that mean nothing in a state (freed replay
entries, the body of an idle flit, an empty lane slot) are undefined.

The run ``link_replay`` starts with the link up and has no resets. The run
``link_reset`` adds resets of either end and is described below.

========================  ===============  ==============  ==========================================
parameter                 ``link_replay``  ``link_reset``  design
========================  ===============  ==============  ==========================================
sequence numbers          4                4               256
replay buffer             3                3               192
PHY lane                  1                2               up to 48 cycles of flits
packets each way          2                1 per bring-up  unbounded
receive buffer            2                2               64 to 256
credit return per flit    1                1               15
flit errors in a run      2                1               unbounded
resets in a run           0                3               unbounded
========================  ===============  ==============  ==========================================

The 4 to 3 ratio of sequence numbers to replay entries is the ratio of 256 to
192. Go-back-N is safe when the modulus exceeds the window, because every
flit a receiver can still see lies within one window of its expected number,
and 4 is the smallest modulus a window of 3 allows. With 3 sequence numbers
the model fails at once (an acknowledgement of a full window frees nothing
or everything), which shows that the check is sensitive to the modulus.

The run ``link_replay`` explores about 1.6 million states, liveness
included, in about a minute and a half on two threads. It leaves out the
following:

* More than one flit on a PHY lane. Several flits are still in flight
  around the loop (one per lane, plus the replay buffers), but a deeper lane
  with two errors did not finish within five minutes.
* A third flit error. Two errors cover an error in each direction within one
  round trip, an error during a replay and a lost replay request.
* Cycle timing. The replay-request timeout fires nondeterministically, but
  only after the previous request has left the lane, because 256 cycles
  exceed the 112-cycle round trip.
* The other four channels and the slots of a flit. One channel is enough to
  check credit conservation.

Two constants reproduce known failures when set to false. With
``LINK_FIELDS_FROM_DROPPED`` false, acknowledgements and replay requests are
taken only from in-order flits, and errors in both directions within one
round trip leave both ends waiting forever. With ``REQUEST_TIMEOUT`` false, a
lost replay request is never repeated. Both traces are kept as test cases in
``dv/tests/cases/link_replay_errors_both_ways.txt`` and
``dv/tests/cases/link_replay_lost_request.txt``.

Bring-up and reset
~~~~~~~~~~~~~~~~~~

In ``link_reset`` either end can be reset at any step, up to three resets in
a run, so one end can be reset twice and either end can be reset while the
other is still in bring-up. A reset puts the end in TRAIN and clears its
transmitter, receiver and credits. The PHY is not reset, so flits of both
directions stay on the lanes: INIT flits with and without ``JUST_RESET``,
sequenced flits and idle flits. An end that is not up sends only INIT flits,
with ``JUST_RESET`` = 1 in TRAIN. A good INIT taken in TRAIN or INIT_SEEN
loads the credits and clears the receiver, and the state moves as in the
interface specification (Bring-up and link down). A good INIT with
``JUST_RESET`` = 1 takes an up end down, and the end starts a new stream of
sequence numbers from 0 when it next comes up.

The model checks the quiet time after reset, under which a receiver ignores
every flit for ``RK_LINK_QUIET`` (64) cycles after its own reset ends. The
rule rests on a timing assumption: the PHY keeps order and delays a flit at
most ``RK_PHY_MAX_DELAY`` (24) cycles each way, so every flit that the peer
sent before it saw the end's first INIT has arrived by then. The model has no
cycles, so it takes the assumption itself in place of the count. At a reset,
every flit on the lane toward the reset end is marked stale, and the peer
marks each flit it sends as stale until it takes an INIT that the reset end
sent after its reset. A reset of the peer itself ends its marking, because
its later flits belong to a session that began after the first reset. The
reset end drops stale flits unseen (no state change, no delivery, no
acknowledgement or replay request taken) and takes every other flit. A
survivor has nothing stale to drop, so it needs no quiet time.

The checks are those above, with these additions. Each non-INIT flit carries
the number of its sender's stream as a checker field, and the flits that a
receiver accepts after its last INIT must be a prefix of one stream, so a
packet is delivered once and in order within one session. A stale flit must
never be delivered or bring a receiver up. From every state both ends must
come up and finish the session, so a reset never leaves the link stuck.
Credit conservation is checked while both ends are up in one session with
only its flits on the lanes, and the acknowledgement check while the
receiver has taken flits of the sender's current stream.

``link_reset`` explores about 1.6 million states in about 75 seconds on two
threads. It leaves out the following:

* Cycle timing of the quiet time. The model's quiet time ends when the last
  stale flit has arrived. The design's runs for 64 cycles and also ignores
  the INIT flits that the peer repeats every cycle until it comes up, which
  only delays the bring-up.
* Two resets close enough together that the peer is still in its own quiet
  time when the reset end's first INIT arrives. The peer's INIT flits with
  ``JUST_RESET`` = 1 sent during its quiet time can then arrive after the
  reset end's quiet time. The model drops them as stale. They carry no
  sequence state, and taking one moves the end to INIT_SEEN, as the same
  INIT sent after the peer's quiet time does.
* More than one packet in each session, a second error and a fourth reset.
  The fault below needs one packet, no error and two resets. With two
  packets, one flit per lane, one error and three resets the run did not
  finish within five minutes. With one packet, one flit per lane, one error
  and four resets it found no error in 20 seconds.
* The flits lost while an end is in reset. The reset takes one step, and a
  flit that would arrive during it arrives just after it, stale.

With ``LINK_QUIET`` false the reset end takes every flit, as the bring-up
rules did before the quiet time. The run ``no_link_quiet`` (one flit per lane,
one packet, no errors and one reset of each end) finds this trace:

1. The host agent is reset and sends an INIT with ``JUST_RESET`` = 1.
2. The device agent takes it, goes down and sends an INIT with
   ``JUST_RESET`` = 0. The host sends another INIT with ``JUST_RESET`` = 1.
3. The device agent is reset, with the host's second INIT still on the
   lane.
4. The host takes the device's INIT from step 2, comes up and sends a
   packet in sequenced flit 0.
5. The device takes the host's stale INIT (INIT_SEEN) and then flit 0, and
   comes up on it.

The device is now up in a session that began before its reset. With more
flits in flight it comes up expecting 3 after the host's flits 0, 1 and 2.
When the device's INIT with ``JUST_RESET`` = 1 reaches the host, the host
restarts from 0, and the device drops the new flits 0 to 2 as duplicates and
takes flit 3 onward as if they followed. With the two stale-flit assertions
taken out, the same run fails a few steps later on an acknowledgement outside
the window. The trace is kept in
``dv/tests/cases/link_reset_stale_bring_up.txt``.

Rules the model settled
~~~~~~~~~~~~~~~~~~~~~~~

The specification leaves the following open, and the model checks the rules
given here, which are also what the link transmitter and receiver do.

An acknowledgement can free entries that a running replay has not yet resent.
For example, a corrupted idle flit makes A ask for a replay from 0, A then
takes B's flit 0 in order, and A's next flit acknowledges it. B starts the
replay from 0 on the request and frees entry 0 on the acknowledgement. The
replay must still go on from its pointer, and it resends the freed entries
from the buffer RAM, which the receiver drops as duplicates. This is safe
because no new flit is written while a replay runs. The trace is kept in
``dv/tests/cases/link_replay_ack_during_replay.txt``.

A replay request frees the entries before ``REPLAY_SEQ`` even when it names
the next new number. Such a request neither starts nor stops a replay.

A bad flit that arrives while the receiver is already waiting sends no new
replay request. Only the timeout repeats it, 256 cycles after the last
request was sent. A request that is owed but not yet sent is cancelled when
the wait ends.

The ``SEQ`` of an idle flit is the next new sequence number, also during a
replay. An idle flit that ends a wait therefore shows that the sender had
nothing outstanding beyond what the receiver holds.

Message model
-------------

``dv/protocol/messages.m`` models the messages of the recall, filter, proxy
and client-cache protocol across the link, at the smallest size where
requests collide. Its parts are:

* the device agent: a remote filter set (its ways, states and presence bits),
  the host-request handler with park and replay, recall trackers with their
  snapshot of answering handlers, the victim queue, GPU L1s that are
  invalidated by the handler and filled by GPU reads, GDDR, and GPU reads and
  writes that go directly to GDDR or, for a host-held line, through the link
  with the per-line hold of rule 9 below;
* the host agent: the client cache (MOESI per line, two sectors with their
  own valid and dirty bits) with its MSHRs, which in one run chain follow-up
  entries behind the open miss of a line, the device-range proxy with posted
  writes kept until MemWriteDone, and the host recall path;
* the home with per-line serialization, and two CPU caches with whole-line
  MOESI states;
* the link, as one FIFO per channel and direction with a credit for each
  receive buffer entry. Channels are not ordered with each other.

A home transaction snoops the caches in one step and may then wait for the
proxy's MemRead or MemClaim. Data is tracked as fresh or stale: a write makes
every other copy of its sector stale, wherever it is (caches, GDDR, messages,
the home's transaction, the proxy and the handler). A message that a state
does not expect stops the run.

The model checks these properties in every state: one owner per line, every
cached copy holds the last write of each valid sector, the filter covers every
device line held by a host cache, GPU L1s hold only lines the filter does not
cover, and no region has two filter entries. Every read checks its data where
it is taken (GDDR for a direct GPU read, the client cache for a GPU read
through the link). The GPU's write order per line is checked when a write
through the client cache is merged. A liveness property requires that from
every state all queues can drain and every tracker, MSHR and home transaction
can return to idle, which covers both every request being answered and
freedom from deadlock. Answers that arrive with nothing outstanding are
errors, so every request is answered exactly once. A client completion writes
the line from its miss entry's own view of the line and the fill, as the
client does, and it must keep every sector the line holds valid, and dirty
where the line holds it dirty.

==========================  ========================  =====================  =======================
parameter                   ``messages``              ``messages_channels``  ``messages_follow_ups``
==========================  ========================  =====================  =======================
filter sets and ways        1 and 1                   1 and 1                1 and 1
regions, lines per region   2, 2 (3 lines modelled)   2, 2 (3 lines)         1, 2 (1 line)
recalls start on            a full set                a full set             a drain, at any time
CPU caches                  2                         1                      1
lines CPUs read             0 to 2 (the second: 0)    0 to 2                 0
lines CPUs write or own     0                         none                   0
lines the GPU accesses      0                         0 and 1                0
GPU MSHRs                   2                         2                      3
client MSHRs                1                         1                      3
client reads park           no                        no                     yes
error Comps per run         0                         0                      1
host-request trackers       1                         1                      1
recall trackers             1                         1                      1
proxy write buffer          1                         1                      1
receive buffer per channel  1 entry                   1 entry                1 entry
==========================  ========================  =====================  =======================

The model leaves out the following:

* A second way. With two ways the set needs a third region before it fills.
  That run (five lines) found no error in its first 10 million states but
  had not finished after five minutes on two threads. Victim choice, parking
  on a full set and duplicate entries are checked in the pipeline model,
  which has two ways.
* The second line of the last region. Lines 1 and 2 see only reads and
  evictions by the first CPU cache, which is enough to set a second presence
  bit in the first region and to fill the set and start its recall. With the
  GPU on two lines and both CPU caches, the model had not finished after 280
  seconds on one thread with its queue of states still growing, so the run
  ``messages_channels`` gives the GPU two lines and takes away CPU writes and
  the second CPU cache.
* Tags. One request of each kind per line is outstanding, so answers are
  matched by line. Tag reuse is checked in the reset model.
* Sizes above one sector per access, the coalescer's follow-up requests and
  merging, and the request granule. Each GPU access covers one sector, either
  whole or partially (a partial write needs the old sector).
* The fabric's own channels and credits. Snoops of CPU caches are atomic at
  the home, and the client cache, when snooped as a partial owner for a
  shared read, writes its dirty sectors back and invalidates.
* Maintenance drains (see the pipeline model) except as the recall of the
  follow-up run, errors other than that run's error Comp, and resets (see
  the reset model).

Chained client misses
~~~~~~~~~~~~~~~~~~~~~

The run ``messages_follow_ups`` checks two requests of one line from the
client before the first one's CompAck. The model has no CPU-memory line, so
the run lets the GPU's reads of its device line overlap, as its reads of CPU
memory do. A write still waits for every read of the line at the GPU, and a
read for the write, as rule 9 asks. A GPU read that misses while the line has
an open miss entry (one without its Comp) opens a follow-up chained behind
the last entry of the line, for a sector that entry did not ask for. Each
entry has one waiter, so with three reads of sectors 0, 1 and 0 the chain is
three entries long.

The run also sets ``CLIENT_PARKS``: a read that can neither hit, open an
entry nor follow one (a read of the sector the last entry asks for, which
stands in for attaching as a waiter, or a read behind a write) takes a free
entry of its own as a parked read and leaves the request channel, so the
reads behind it go on. A parked entry is no miss entry of its line and sends
nothing. It may try again at any time; when it can go on it gives up its
entry and hits, opens a miss entry in the same place, or follows the last
entry of the line, as a new read would. With no free entry the read waits at
the head of the channel, as before. The RTL wakes parked reads only after a
retired miss or a freed writeback entry; the model lets them try at any time,
which covers every such order, and its liveness check shows that none is left
parked for ever. Parking doubles the run's states.

Each entry keeps its own view of the line (present, valid and dirty
sectors), taken when it opens. A completion writes the line from that view
and its fill, and hands the line after its fill to the follow-up. A
follow-up's RdShared goes to the home only once the entry ahead has retired.
The home fails at most one client read per run with an error Comp, which
leaves the line as it was, and the failed entry hands its own view over. A
snoop that invalidates the line, or a recall, clears the view of every open
entry of the line. The model takes Comp, the fill and CompAck in one step,
because the home sends no snoop of the line between Comp and CompAck and
serializes the follow-up's RdShared behind the CompAck, so nothing can fall
between them. The rule that holds the follow-up until the entry ahead
retires is kept, but its reversal is not checked. With Comp and CompAck in
one step, an early follow-up could only overtake the entry ahead at the
home, which the fabric's ordered request channel rules out anyway.

The run keeps every check of the message model. To finish within five
minutes it has one line, whose region is recalled by a maintenance drain at
any time instead of by a victim pick, and one CPU cache, which reads, owns
and writes the line. With a second region and its victim recall and one CPU
cache, and without GPU writes, the run explored about 4 million states in two
minutes, and its liveness check had settled only a few thousand of them a
minute later, when it was stopped. With both CPU caches and one line it had
explored 4.4 million states in 140 seconds. It also leaves out error Comps
of writes and more than one waiter per entry.

The message model found two faults in the plan while it was built, besides
the reversed decisions below. The first was in the client cache: a snoop
that arrives between a fill and the answer to the GPU removed the data the
answer needed. The fill is now forwarded to the waiting request as it arrives
(rule 8). The second was a recall that passes a home transaction which has
taken dirty data from a snooped cache and still waits for memory. The recall
found no cache holding the line, RecallAck freed the region, and the GPU read
GDDR without the dirty data. The recall now writes such data back and the
transaction reads it again (rule 3). Both traces are kept as test cases.

Agent reset model
-----------------

``dv/protocol/agent_reset.m`` models a reset of one agent alone at the
smallest size that shows the orphan, poison and flush rules. It has the link
with five channels, one GPU read tag reused after reset for host-memory lines
A and B, two client MSHRs, one device-range line D with a CPU cache, the
home's poison flag, the proxy with one read or claim and one posted write, one
host-request tracker, and the filter's presence bit for D with the trusted
flag. Each agent is reset at most once per run, and the link comes back up in
a later step. The link's own bring-up after resets is checked in the link
replay model. A link down drops what is on the wire, and the surviving agent
keeps what it has received. The model checks that a GPU read gets data of its
own line, that a CPU read returns the last write or poison, that a GPU read of
GDDR with the filter trusted returns the last write or hits a poisoned line,
that the filter covers the CPU's copy, and that every request can complete. It
leaves out the filter's sets and recalls (the message model covers them),
sectors, and more than one reset of each agent. Because poison lives at the
home and not in GDDR, a GPU read of a line whose posted write was lost in a
host-agent reset returns the data from before the write once the filter no
longer covers it. The model accepts such a read, and the interface
specification states it as a limit (Reset of one agent alone).

Filter pipeline model
---------------------

``dv/protocol/filter_pipeline.m`` models the remote filter cycle by cycle. The
set RAM is single-port, pseudo-LRU is in flops, and lookups only read. An
operation reads the set at stage 0, gets the data at stage 1, decides at stage
2, holds the decided row at stage 3 and writes the set back at stage 4 if it
modified it (the constants ``DECIDE_STAGE`` and ``LAST_STAGE`` set this). A
write-back takes the port for its cycle, so no operation enters the pipeline
to read in that cycle, and the issue sees that from stage 3. At decide an
operation takes its row from stage 3, else from the write-back at stage 4,
else from the write-back of the previous cycle. One operation enters per
cycle, in the order recall completions, host-request operations (new or
replayed), victim picks, maintenance walks and GPU lookups. A host request
that finds its region recalling, or its set full, parks. A full set with no
recall under way starts one recall if the recall tracker is free, and
otherwise joins the victim queue, which the next free tracker serves through a
victim-pick operation. A recall completion frees the way and replays the
requests parked on its set.

Each clock is one rule, with the GPU lookup of that cycle as its parameter.
The model checks at every GPU lookup that a region the host was granted, and
that has not finished its recall, answers host-held. It also checks that no
region has two valid entries, that a granted region is always in the RAM or
in a write-back in flight (no lost insertion), and that from every state
every parked request can be served and every drain can finish.

==========================  ===================  ========================
parameter                   ``filter_pipeline``  ``filter_pipeline_sets``
==========================  ===================  ========================
sets and ways               1 and 2              2 and 1
regions (one line each)     3                    4
host-request trackers       2                    2
recall trackers             1                    1
maintenance walks per run   0                    1
GPU lookups                 any cycle            none
==========================  ===================  ========================

The number of drains is kept finite because the model asks only that each
state can reach quiescence. A driver that starts drains without end could
always unblock a starved set by draining it, and would hide the failure of
R6. The model leaves out lines beyond one per region, the lookup answers for
an untrusted filter, and the L1 invalidation and GDDR access of the handler.

Runs
----

The run times below are measured by ``make -C dv/protocol`` on two threads,
some of them on a machine shared with other builds.

=========================  ======================  ==========  ============
run                        model file              states      run time
=========================  ======================  ==========  ============
``link_replay``            ``link_replay.m``       1,562,864   95 s
``link_reset``             ``link_replay.m``       1,570,406   76 s
``messages``               ``messages.m``          407,588     34 s
``messages_channels``      ``messages.m``          2,030,424   146 s
``messages_follow_ups``    ``messages.m``          2,412,612   176 s
``filter_pipeline``        ``filter_pipeline.m``   2,609,560   67 s
``filter_pipeline_sets``   ``filter_pipeline.m``   792,304     8 s
``agent_reset``            ``agent_reset.m``       7,723       1 s
=========================  ======================  ==========  ============

Every run reports no error, liveness included. Generating and compiling a
message model takes about 15 seconds on top of its run.

Rules settled by the models
---------------------------

The models use or found the following rules. The link replay rules are given
in the link replay section above.

1. Each link direction has five channels, each with its own credits and
   receive buffer: REQ (ReadSectors, MemRead, MemClaim), WRT (WriteSectors,
   MemWrite), SNP (Recall), RSP (WriteDone, RecallAck, DeviceFlushDone,
   MemClaimDone, MemWriteDone and errors) and DAT (ReadData, MemReadData).
   Messages on one channel stay in order, and channels are not ordered with
   each other.
2. An agent issues a request only when it holds room for the answer. The
   device's coalescer owns a read data buffer slot per MSHR, and the proxy
   reserves an answer buffer per MemRead. DAT and RSP answers are therefore
   always taken, and a WriteSectors waiting for a client MSHR never blocks
   them.
3. The home serializes each line. A fabric recall never waits for the home's
   own outstanding MemRead or MemClaim of the line. If that transaction holds
   data taken from a snooped cache, the recall writes its dirty sectors back
   through the proxy as a posted write, drops all the taken data, and the
   transaction gets those sectors from its MemRead answer instead.
4. The device sends Recall for a region only after every answer to a host
   request that inserted into the region has left on the link.
5. The host agent issues the fabric recall of a region's lines only after
   every answer to a proxy request for those lines that arrived before the
   Recall (MemReadData, MemClaimDone or an error) has been delivered to the
   home.
6. The host agent sends RecallAck only when the home has recalled every line
   in the Recall's mask and every proxy write to those lines accepted before
   that has its MemWriteDone.
7. RdUnique returns, besides the requested sectors, every sector the previous
   owner holds dirty, marked dirty. The client cache stores them as dirty
   before it merges the GPU's write.
8. A client-cache fill is forwarded to its waiting GPU request as it
   arrives. Read data for the answer is taken, or the write is merged, in the
   same step, so a later snoop of the line does not change the answer.
9. When a GPU lookup of a device line answers host-held, the access goes
   through s_axi, the link and the client cache, and the GPU holds every later
   access to that line until the response returns. A write through the
   client cache therefore stays ordered before later GPU writes of the line,
   even when a recall frees the region in between.
10. In the filter pipeline, an operation at decide takes its set's row from
    the operation at stage 3, else from the write-back at stage 4, else from
    the write-back of the previous cycle. No operation reads the set RAM in
    a cycle in which a write-back uses the port. Together this covers every
    operation on the same set still in flight. Each cycle added between read
    and decide, or between decide and write-back, needs one more bypass
    source.
11. A set starts at most one victim recall at a time. A host request that
    needs a victim while no recall tracker is free parks and puts its set in
    the victim queue once. When a recall tracker frees, the head of the
    queue is given a victim-pick operation. If the set still needs a victim
    and the tracker was taken in the meantime, the set joins the queue
    again. If the set no longer needs one, the entry is dropped.
12. A maintenance walk that finds its entry in a set with a recall under way,
    or no recall tracker free, retries the same entry later.
13. A MemWrite to a line the filter does not cover is a protocol error while
    the filter is trusted. None occurs in the models.
14. At link down each agent marks every tracker that holds a request from
    its peer as orphaned, and drops the peer's requests still in its receive
    buffers (REQ, WRT, SNP). An orphaned tracker finishes its local work and
    sends nothing. Answers already received are still delivered.
15. On a host-agent reset the home poisons every device-range line with an
    unretired posted write and every line with an outstanding proxy request,
    and the device fails every GPU request that was on the link.
16. On a device-agent reset the host agent keeps its proxy requests and
    resends those with no answer received. It delivers the answers received
    before the reset to the home, then flushes the device range from the
    host caches, and sends DeviceFlushDone only after the flush has completed
    and every proxy write accepted before that has its MemWriteDone.
17. Before fetching a command ring line that the filter reports host-held,
    the maintenance engine recalls the line's region and waits for
    RecallAck. While the filter is untrusted it first waits for
    DeviceFlushDone. This rule was settled without a model.
18. A client miss entry chained behind another entry of its line sends its
    RdShared only after the entry ahead has retired. The retiring entry hands
    it the line's presence and valid and dirty sectors, as they are after its
    fill on a good Comp and as they were on an error Comp. A SnpInvalid or
    a recall of the line clears the held sectors of every entry of the line.
    The reversed handover after an error is row T1 of the Design review.

Counterexamples
---------------

Each decision below is a constant in its model. Set to false, the model
finds the failing case, and the trace is kept as a test case in
``dv/tests/cases/``.

============================  ============================  ======================================================
counterexample run            constant set to false         case file
============================  ============================  ======================================================
``four_channels``             ``FIVE_CHANNELS``             ``coherence_shared_data_channel_deadlock.txt``
``recall_before_answers``     ``RECALL_WAITS_FOR_ANSWERS``  ``coherence_recall_overtakes_proxy_answer.txt``
``recall_skips_home_data``    ``RECALL_TAKES_HOME_DATA``    ``coherence_recall_meets_home_forwarded_data.txt``
``rdunique_drops_dirty``      ``RDUNIQUE_RETURNS_DIRTY``    ``coherence_rdunique_keeps_other_dirty_sectors.txt``
``gpu_does_not_hold``         ``GPU_HOLDS_LINE``            ``coherence_gpu_write_order_through_client_cache.txt``
``bypass_back_to_back_only``  ``BYPASS_EVERY_DISTANCE``     ``filter_bypass_at_distance_two.txt``
``no_victim_queue``           ``VICTIM_QUEUE``              ``filter_victim_queue_progress.txt``
``no_orphans``                ``ORPHAN_RULE``               ``reset_device_request_in_receive_buffer.txt``
``no_poison``                 ``POISON_RULE``               ``reset_host_loses_posted_write.txt``
``early_flush_done``          ``FLUSH_DONE_WAITS``          ``reset_device_flush_done_order.txt``
``follow_up_keeps_view``      ``ERROR_HANDS_OVER``          ``coherence_chain_middle_error.txt``
``no_link_quiet``             ``LINK_QUIET``                ``link_reset_stale_bring_up.txt``
============================  ============================  ======================================================

The four-channel deadlock and the starved set appear as liveness failures,
the others as failed invariants or assertions. In ``follow_up_keeps_view``
the third entry of a chain completes with the view it took before the first
entry's fill and drops a clean sector. Every RdShared fill in the model is
clean, so the data property cannot see this, and the run stops at the check
that a completion keeps every sector the line holds. The snoop between a
client fill and its answer (``coherence_snoop_after_client_fill.txt``) has no
constant, because the old behaviour was a modelling error fixed in the model
itself. The link runs ``link_fields_in_order_only`` and
``no_request_timeout`` are described in the link replay section, and
``no_link_quiet`` in its section on bring-up and reset.
