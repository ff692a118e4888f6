Rapakivi-C2C architecture
=========================

Rapakivi-C2C is two agents joined by one cache-line link. The device agent sits
on the GPU die. It takes the GPU's coherent reads and writes on an AXI4 slave,
coalesces reads into per-line MSHRs, sends them across the link as sector
requests and returns the answers on R and B. The host agent sits on the CPU
die. Its client cache is a member of the CPU's MOESI fabric and allocates only
for GPU requests, so GPU reads of CPU memory hit on the CPU side of the link
whenever they can. The host agent's device-range proxy carries the CPU's
accesses to GPU memory across the link, where the device's host-request
handler serves them from GPU memory. The remote filter records every
GPU-memory line that a host cache may hold, so the GPU caches only the lines
it does not, and it recalls lines from the host caches when it needs room.
The maintenance engine runs the driver's page flushes, filter drains and
fences from a command ring in GPU memory.

A GPU read of CPU memory goes like this. The coalescer finds or opens the
line's MSHR and attaches a waiter, and the packer puts a ReadSectors header
(one 16-byte slot) into the next flit. On the host side the unpacker hands the
header to the client, which looks the line up. On a hit it reads the sectors
from the data banks and sends ReadData, a header and one slot per sector,
packed into flits back to back with whatever else is waiting. The distributor
writes the sectors into the MSHR's line slot, marks the waiters whose sectors
are all in, and returns each one on R when it is the oldest of its AXI ID. On
a miss the client sends RdShared to the home and answers once the fill is in.

What the ports, the link and the registers show is given in the interface
specification, whose sections are cited below by title.

Clocks, resets and memories
---------------------------

Each agent runs on one clock, APB included. There is no clock crossing inside
an agent, and the PHY owns the crossing between the dies. Every RAM is an
instance of ``rk_ram_sp`` or ``rk_ram_1r1w``. Their simulation model is a
plain array, and synthesis maps arrays over 4,096 bits to the platform's RAM
macros (the tiling is given in Tools, Notes, RAM mapping). Tables that must
answer in one cycle, such as the MSHR line compares, are flops.

Budgets
-------

A full-line answer takes nine slots (a header and eight sectors), or 2.25
flits of the 64-byte-per-cycle link. Keeping the device-bound link 90% busy at
a 320-cycle round trip therefore needs about 128 lines in flight (0.9 x 320 /
2.25), and the DAT receive buffer must cover the credit loop of such a stream
(Credit loop, below). Every pipeline stage holds at most about two 32-bit
adds, since one add takes 1.1 ns at the slow corner.

Unit boundaries
---------------

The units talk over valid/ready channels that follow the AXI rules of the
specification (Conventions). Between the link port and the agents' units,
packets move on two channel shapes. A header channel carries one 128-bit header
per transfer (REQ, SNP and RSP). A data channel carries a WRT or DAT packet as
beats of up to four slots (``data``, with the slot ``count``), the header
repeated on every beat and ``last`` on the final one, so a full line is two
beats.

=====================================  ======  ==============================================
block                                  units   contents
=====================================  ======  ==============================================
link port (``rk_link_port``)           1, 2    link layer, packer, unpacker, receive buffers
GPU port (``rk_gpu_port``)             3, 4    request coalescer and response distributor
remote filter (``rk_filter``)          5       set pipeline, recall trackers, drain walk
host-request handler                   6       trackers, GPU memory master
(``rk_host_handler``)
maintenance engine (``rk_maint``)      7       command ring
GPU memory arbiter (``rk_mem_arb``)    6, 7    shares ``m_axi`` and ``m_inval``
client (``rk_client``)                 8, 9    client cache, miss table, writeback buffer
fabric port (``rk_fabric_port``)       10      fabric credits, recall class
device-range proxy (``rk_proxy``)      10, 11  proxy tags and the recall path
registers (``rk_agent_regs``)          12      APB, counters, error logs, ring registers
=====================================  ======  ==============================================

Each top takes every table size as a parameter, with the specification's value
as default, and passes it down by name. Index widths follow the counts, and
elaboration stops with an error on a value the design cannot take. Most limits
come from a field. ``MSHRS`` is a power of two from 32 to 2,048, because the
MSHR number travels in the 12-bit ``TAG`` and the request pick works in groups
of 16. ``RECALL_TRACKERS`` runs from 2 to 32, because the recall tag and the
handler's blocked vector are sized for 32. The limit of ``REPLAY_DEPTH`` is
given under Replay buffer. ``WAITERS`` and ``DAT_RX_DEPTH`` are powers of two,
the latter because its bank pointers wrap. ``CLIENT_MSHRS`` and
``WRITEBACK_ENTRIES`` may not be raised, because miss and writeback indices
keep the widths of their ``txn`` ranges.

Inside the GPU port, the coalescer owns AXI intake, the MSHRs, waiter-slot
allocation, request issue and write epochs, and the distributor owns the
answers, the read data buffer, per-ID order and the R and B channels. The
coalescer attaches one waiter a cycle to the distributor (``wt_*``, with
``wt_error`` for an SLVERR without data) and aborts MSHRs after a link down
(``abort_*``). The distributor reports each complete answer to a ReadSectors,
on ``ans_*`` for ReadData and on ``err_*`` for ReadError, and each WriteDone
on ``wdone_*``. A ReadData answer and a ReadError can come in the same cycle,
even for one MSHR, and that MSHR's count of outstanding requests then drops
by two. The distributor reports each waiter served on one of two paths,
``srv_read_*`` for a read whose last R beat was taken and ``srv_write_*`` for
a write whose B was taken. Both can be valid in one cycle, the coalescer takes
both without back-pressure, and the two never name the same MSHR, because a
write MSHR holds exactly one waiter, a write. The coalescer's last intake
stage sees answers in the cycle they arrive, so a waiter never attaches to a
request whose ``ans_valid`` or ``err_valid`` came before its ``wt_valid``.
An answer and the attach can come in the same cycle, and the distributor
must then count the waiter as attached before the answer. Every waiter of a
ReadSectors needs only sectors of that request, so the answer mask alone tells
whether a waiter is ready.

Link layer (``rk_link``)
------------------------

The link layer is ``rk_link_tx`` and ``rk_link_rx`` side by side, each with its
own ``rk_crc32``. The CRC is a plain XOR tree, one reduction per CRC bit over
the 576 covered bits, with the taps worked out by a constant function from the
polynomial. The rules seen on the link are those of the specification (Link).

Transmit pipeline
~~~~~~~~~~~~~~~~~

A new sequenced flit moves through three registers: the intake, the stage
register, which writes it to the replay RAM, and the output register, where
the acknowledgement, the replay request and the CRC are added.

=====  ==================================================================
cycle  work
=====  ==================================================================
0      transfer from the packer; sequence number, replay slot and credit
       returns attached; stage register loaded
1      replay RAM written from the stage register; INIT, idle or sequenced
       link word selected, ACK and replay fields added, CRC computed, output
       register loaded
2      flit on ``m_phy_flit``
=====  ==================================================================

An idle flit, or an INIT flit while the link is not up, is sent whenever the
stage register is empty. The packer's ready comes from a register and is high
when the link is up, no replay is running and the replay buffer holds fewer
than ``REPLAY_DEPTH`` flits. Credit-only flits obey the same rule, so a full
buffer stops every new sequenced flit while idle flits keep the
acknowledgements flowing. Each channel's credit counter adds the receive
buffer's releases every cycle and hands them out with the new sequenced flits.
The counters are cleared while the link is down, because the next INIT
advertises the full buffers.

Replay buffer
~~~~~~~~~~~~~

The buffer is one ``rk_ram_sp`` of ``REPLAY_DEPTH`` (192) entries, each the
payload with the 42-bit sequenced part of the link word. Sequence numbers wrap
at 256 and slots at 192. We keep the slot of the next new flit beside its
sequence number and find the slot of number *R* as
``write_slot - (next_seq - R)``, adding 192 when that goes negative.

The RAM port either writes the stage register's new flit or reads for a
replay. Intake stops as soon as a replay starts. The only write that can meet
a replay is then the flit taken in the cycle the request arrived, and it
delays the first read by one cycle. After that a read is issued every cycle
and the replay runs at one flit per cycle. Intake reopens the cycle after the
last read data has entered the stage register. A second request restarts the
replay and drops the read issued in the same cycle.

An acknowledgement or replay request is used only when it falls inside the
window of unacknowledged flits (``tail_seq`` to ``next_seq``), and anything
outside is stale and ignored. That is safe only while ``REPLAY_DEPTH`` leaves
the window a margin against the 8-bit wrap of the sequence numbers, as the
default of 192 does with 64 numbers to spare. Elaboration refuses only values
of 256 and above.

A replay request at ``s_phy_flit`` starts the replay two cycles later, the
first RAM read follows a cycle after that, and the read reaches ``m_phy_flit``
three cycles later. The first resent flit therefore leaves six cycles after
the request arrives, or seven when the flit taken in the request's cycle holds
the RAM port. Because a flit takes 2 + 24 + 3 + 24 + 3 = 56 cycles from intake
to the release of its entry at the largest PHY delay, 192 entries never limit
a full-rate stream.

Receive pipeline and bring-up
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A delivered flit follows ``s_phy_flit`` by two cycles. The flit from the PHY
is registered, the CRC and the sequence number are checked in the next cycle,
and the unpacker outputs come from registers. A good flit passes its ``ACK``
and ``REPLAY`` fields to the transmitter once an INIT has been seen, whether
or not its number is the expected one, which is what lets errors in both
directions within one round trip recover.

Bring-up has three states, TRAIN after reset, INIT_SEEN once a good INIT has
arrived, and UP. The INIT that takes an up link down counts as the first INIT
of the new bring-up, which is why we answer it with ``JUST_RESET`` = 0. Its
credits are handed to the packer one cycle after the ``link_down`` pulse, so a
unit that clears on ``link_down`` keeps them. A CRC error in INIT_SEEN also
starts an error wait, because the bad flit may have been the peer's first
sequenced flit. ``link_down`` also pulses once at the end of reset.

For the quiet time after reset a 7-bit counter starts at ``RK_LINK_QUIET``
(64) and counts down to zero, and while it is not zero the valid bit of the
input register is held low. Every later stage therefore sees no flit at all,
so nothing else in the receiver has to know about the quiet time, and a
corrupted flit in it is not counted either. We stay in TRAIN throughout, which
keeps ``JUST_RESET`` = 1 in our INITs. The specification derives the count
of 64 (Bring-up and link down), and its 12 cycles to spare allow for a few of
our first INITs lost to CRC errors.

The credits of an INIT go to the packer one cycle after the receiver takes
the INIT. An INIT that brings the link up from INIT_SEEN hands over no
credits, because the load would fall in the first up cycle and overwrite the
credits the packer takes in that cycle. The INIT that led to INIT_SEEN has
already loaded the same sizes, and nothing is sent or returned in INIT_SEEN.
From TRAIN the load in the first up cycle is harmless, because the counters
are still zero from reset and the packer cannot start a packet.

Packer, unpacker and receive buffers
------------------------------------

``rk_link_port`` wraps the link layer with the packer (``rk_packer``) on the
transmit side and the unpacker (``rk_unpacker``) with five receive buffers on
the other. Both sides move four slots per cycle and keep packets contiguous.

Packer
~~~~~~

Every transmit channel enters a small flop queue: 8 headers for a header
channel, 4 beats for a data channel, which shows its first three pending
beats with their slot counts. A header or beat can be chosen in the cycle it
arrives. The select stage finishes the data packet in progress, starts new
packets in round-robin order, takes credits, pops the queues and registers the
slot kinds with a one-hot source per slot. The flit stage reads the chosen
headers and beats through the one-hot slot mux and offers the flit, which
stays unchanged until the link takes it. A packet whose first transfer is in
cycle *t* is offered in cycle *t* + 1 when nothing is ahead of it. A flit is
filled in this order:

1. The data packet in progress, from its oldest beat at the slot offset where
   the last flit stopped, then from its next beat.
2. If it finished (or none was in progress), the five channels in round-robin
   order, each at the slot after the previous one. A header channel places
   ``min(headers waiting, credits, 4)`` headers. A data channel places a run
   of up to two of its packets, the first only when the credits cover its
   whole length (1 + ``PARTIAL`` + popcount(``MASK``) slots), and the second
   only when the first ends inside the flit and the credits cover both. A
   channel without credits is skipped while the others go on.
3. The last packet placed may run past slot 3. It becomes the packet in
   progress, and the flit has no empty slot.

The round-robin pointer moves to the channel after the last one that started a
packet in the flit, so a busy channel gets the flit head at most once in five
flits. For a stream of full lines the flits are
``[H d d d] [d d d d] [d H d d] ...``: a line takes 2.25 flits and every slot
is used. A stream of single-sector answers leaves as ``[H d H d]``, or as
``[d H d H]`` behind the tail of a longer answer, so a flit can carry data of
three packets.

The beat that a packet left half used stays at the head of its queue with the
offset of its first unused slot, and a beat is popped only when all its slots
have left. Every data packet takes at least two slots. No more than two
packets of one channel therefore start in a flit, and three visible beats are
always enough.

While ``link_up`` is low every queue is flushed, the packet in progress is
abandoned, and every transmit channel is ready and drops what it takes. A data
channel caught in the middle of a packet keeps dropping until that packet's
last beat, so a packet never starts halfway through.

Unpacker and receive buffers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unpacker is combinational and takes one flit per cycle. Each header slot
goes to the buffer of its kind, and a data slot goes to the data channel of
the last WRT or DAT header, which is remembered across flits. The slots of
each channel are packed to the low positions in flit order, so every buffer
takes up to four slots per cycle as one run. Empty slots are ignored.

Both buffer kinds are built on ``rk_rx_slot_queue``, a ring of slot entries in
four one-read-one-write banks, one slot wide, where the slot address modulo
four picks the bank. The banks are register files for REQ, WRT and DAT, and
flops for SNP and RSP. A cycle writes up to four consecutive slots and reads up
to four consecutive slots, so every bank sees at most one write and one read.
We chose these over single-port banks because four-slot rows of single-port
macros would need a write staging row (the macros have no write mask), a fixed
schedule between two banks and a bypass to the reader.

In front of the reader sits a flop stage, of 8 slots in a header buffer and 16
in a data buffer. While the banks hold nothing and no read is landing, incoming
slots go straight into the stage. Otherwise they go to the banks, and the queue
reads four slots ahead whenever the stage has room for them, counting the read
already landing. Slots keep their order because the stage is bypassed only
while the banks are empty. The RSP buffer keeps only bits 27:0 of each header
(``OPCODE``, ``ERR``, ``MASK`` and ``TAG``), because neither agent reads more
of an RSP header, and the bits above read as zero at its output.

A header buffer offers the head of its stage, one header a cycle. A data buffer
has a beat former that waits until all slots of the next beat are in the stage
and then moves them, four to a beat, into an output register with the header.
From a delivered flit in cycle *t* to the receive channel's valid, a header
takes one cycle and a data beat two when the buffer is empty. A buffer releases
one entry per header, or the data slots of a beat plus the header slot with the
first beat. It reports at most four a cycle and carries the rest, which the
next cycles drain because the link fills a buffer at no more than four slots a
cycle. A ``link_down`` pulse empties all five buffers and the unpacker, which
is where a valid may fall without a transfer (Bring-up and link down in the
specification).

Credit loop
~~~~~~~~~~~

The DAT buffer must cover the whole credit loop at full rate with the margin
that the specification sets (Channels and credits). With both PHY delays at
24 cycles, the receiving buffer frees a slot 32 to 34 cycles after the packer
took its credit, and the credit reaches the sender 29 cycles later. At four
slots a cycle up to 252 entries are then on their way, and the 512 entries
leave about 260 unused. ``make test-perf_stream`` checks the margin.

Request coalescer (``rk_coalescer``)
------------------------------------

The coalescer turns AXI reads and writes into ReadSectors and WriteSectors.
``rk_coalescer`` connects the intake (``rk_coalescer_intake``), the three
intake stages with the merge rule (``rk_coalescer_pipeline``), the free lists
(``rk_coalescer_slots``), the 256 MSHRs in flops with their CAM
(``rk_mshr_table``), the REQ side (``rk_req_issue``) and the W intake with the
WRT side (``rk_write_buffer``), and keeps the link-down walk and the statistics
itself. AR and AW share one intake and take turns when both are offered, so the
order in which they enter it is the order that write epochs follow.

Write queues
~~~~~~~~~~~~

A legal AW normally enters the intake in the cycle it is taken. A rejected AW
cannot, because its SLVERR must not come before its last W beat. It waits in a
queue of ``AW_QUEUE_DEPTH`` (4) entries until the write buffer reports that
beat, and every AW taken while the queue holds anything goes in behind it.
Writes therefore enter the intake in AW order, which keeps B in AW order
within an ID and writes in AW order on a line. Every AW also goes into the
write buffer's burst queue (8 entries) when it is taken, so W beats are always
taken in AW order. An AR must not pass a queued legal write of its line, or it
would miss that write's epoch. The intake holds ``arready`` low while the AR's
line matches a queued legal write. Reads of other lines go ahead.

W beats are merged into a line image of data and byte enables at one beat per
cycle. At ``wlast`` the image moves to a two-entry queue, and W goes on with
the next burst. The last intake stage queues the write MSHRs in AW order, and
the WRT side pairs the heads of the two queues. A full line is two WRT beats,
and a partial write three with its byte-enable slot.

Intake pipeline
~~~~~~~~~~~~~~~

An accepted AR or AW moves through three stages, one per cycle, and never
stalls once inside. The intake accepts only while every operation in flight
could still get an MSHR and a waiter slot, so the last stage always has both.

=====  ===========================================================================
stage  work
=====  ===========================================================================
1      decode the burst (reject, sector mask, granule rounding) and compare the
       line with all 256 MSHR lines, giving one match bit per MSHR for the open
       read MSHR and one for the latest write of the line
2      drop match bits of MSHRs that retired meanwhile, encode the hits, and
       compare the line with the two operations ahead
3      take the line's state from the newest of those two operations on the
       same line, or else from the CAM; read the MSHR, apply the merge rule,
       write the table and take a waiter slot
=====  ===========================================================================

The CAM in stage 1 cannot see what the two operations ahead are deciding. Each
of them leaves its result (the open read MSHR of its line and the latest
write) in a two-deep history that stage 3 uses in place of the CAM when the
lines match. Stage 3 rechecks that the chosen MSHR is still valid and open,
because a retirement, a link down or an answer may have changed it.

Stage 3 takes its MSHR from a free list, so no cycle searches the 256 valid
bits. After reset the list counts MSHRs 0 to 255 out in order, and from then
on a 256-entry FIFO of retired MSHRs feeds it, with the next number and a
spare in registers. Retirements can come several to a cycle, and with a read
and a write served every cycle they come two a cycle in steady traffic. They
are set in a 256-bit vector, and each group of 16 MSHRs offers its lowest
retired one in a register. Two round-robin picks take up to two groups a
cycle, the second from the groups the first left, and push their MSHRs into
the FIFO. Like the waiter list below, the FIFO is a pair of RAM FIFOs
(``rk_fifo_ram_pair``, 128 entries each), and its head is a two-way mux of
registered heads. An MSHR that retires in cycle *t* is pushed at *t* + 3 at
the earliest and can be handed out from *t* + 5, so it never comes round again
before an operation that matched it has passed stage 3. The free count adds
both pushes of a cycle and so trails the retirements. The intake admits an
operation only while that count exceeds the operations in flight. This is the
reservation that the specification states for ``arready`` (GPU AXI4 slave).
Waiter slots come from a counter after reset and then from a free list of the
slots the distributor has served.

The distributor can serve a read and a write in the same cycle, so the waiter
side takes two serves a cycle. The free list is two RAM FIFOs of 512 entries
(``rk_fifo_ram_pair``), written in turn and read in the same turn, which keeps
the slots in the order they were served. Stage 3 takes its slot from a two-way
mux of the two registered heads. The free count of slots adds both serves, and
the intake admits an operation only while that count exceeds the operations in
flight, as it does for MSHRs. Each serve reads its own copy of a one-bit RAM
that records whether the slot went to an MSHR (a waiter that failed in the
intake holds none), and one cycle later decrements its MSHR's waiter count. A
read serve and a write serve never name the same MSHR, so each table row takes
at most one of them.

The waiter goes to the distributor the cycle after stage 3. A ReadSectors for
a new MSHR is on ``m_req_valid`` six cycles after the AR handshake (three
intake stages, the pick and the output register). Because the intake takes one
AR per cycle, full-line streaming issues one ReadSectors per cycle.

MSHR states
~~~~~~~~~~~

==========  =====================================================================
state       meaning and exits
==========  =====================================================================
free        Stage 3 allocates it for a write or for a read that cannot merge.
open        a read MSHR that new reads may join, at most one per line. It is
            closed by a write to its line, by a read that cannot merge, by a
            page flush of its line and by a link down while it waits on the
            link.
closed      no new waiters. It keeps sending its pending request and waits for
            its answers and for its waiters to be served.
write       a write MSHR, never open. It sends its WriteSectors once the line
            is complete, and waits for WriteDone (or an abort) and for B.
==========  =====================================================================

Each MSHR keeps its line, the sectors requested so far (``requested``), the
sectors of the request not yet sent (``pending``), the sectors of the most
recent ReadSectors sent (``last``), the sectors answered, the sectors some
waiter needs, its waiter count (0 to 1,024) and its outstanding requests (0 to
8). Every MSHR retires on its own in the cycle after it has no waiter, no
outstanding request and nothing pending, so an answer never lands on a reused
tag. A read MSHR allocated while a write to its line is still unanswered is
*held* on that write (the newest write of the line is marked ``latest``), and
it stays out of the issue picker until the write's WriteDone or abort arrives.

Merge rule
~~~~~~~~~~

Stage 3 applies the merge rule of the specification (Requests that meet). Let
*S* be the sectors a read needs and *G* the same mask rounded out to the
granule. When the read joins the open MSHR of its line, the sectors of *G* not
yet requested are added to the pending request. Otherwise the open MSHR is
closed and a new one opens with *S* as its needs and *G* as its request. Only
the most recent request sent is tracked, never an older one, so a read is
always served from exactly one ReadSectors.

The design is more exact than the port rule in two places. An MSHR without a
waiter has had every request answered and retires in the next cycle, so it
takes no new read. A pending request counts as sent from the cycle after its
pick (Issue, below), and a read that would widen it does not join in the cycle
it is being sent. The specification allows both, as windows around the last R
beat of the MSHR's reads and around the first offer of a request.

For example, with a 16-byte granule, a read of sectors 0 and 1 opens MSHR 5
and a read of sector 2 widens the pending mask to 0x07. Once ReadSectors(5,
0x07) has gone to the REQ output, a read of sectors 3 and 4 becomes a pending
follow-up of mask 0x18, and a read of sector 1 joins the request sent. A read
of sectors 2 and 3 at that point would need both requests, so MSHR 5 closes
and a new MSHR asks for 0x0C.

Issue
~~~~~

A round-robin picker chooses among MSHRs that have a pending mask and are not
held, into a pick register that copies the pending mask into the REQ output
register as soon as that is free. Stage 3 treats the picked MSHR as if its
request were already sent. The mask is frozen from the cycle after the pick,
one cycle before the request is offered or earlier when the output register
still waits for ``m_req_ready``. A pick whose MSHR has nothing pending any
more (it was aborted) is dropped. The picker works in two levels, 16 groups of
16 with a pointer each and a round robin over the groups, and only the winning
group's pointer moves. For example, with candidates 3 and 5 in group 0 and 40
in group 2, the picks run 3, 40, 5, so an MSHR never waits for more than 256
picks.

Link down
~~~~~~~~~

While the link is down no request is started, new reads and reads still in
the intake stages at ``link_down`` get ``wt_error``, and new writes take an
MSHR and wait in the write buffer. In the ``link_down`` cycle every MSHR that
waits on the link (a read MSHR with a request outstanding or pending, or a
write MSHR whose WriteSectors was sent) is marked stale. A stale MSHR is
closed at once, leaves the issue picker and drops a pick it already won.

The walk starts 16 cycles after ``link_down``, or later if a packet that was on
the REQ or WRT output at ``link_down`` has not left yet, and visits the 256
MSHRs one per cycle. The delay lets answers that the distributor took before
the link went down reach the table first, so an abort never overtakes a real
answer. Packets loaded after ``link_down`` never hold the walk back, because
the link can be up again within the 16 cycles and streaming reads would then
keep REQ busy. The walk aborts a stale MSHR that is still busy: its pending
request is dropped, everything requested counts as answered, and the
distributor fails every waiter of it that is not yet ready. A stale MSHR that
was answered meanwhile retires as usual. Issue resumes as soon as ``link_up``
rises, even during the walk, and MSHRs opened after the link went down are
never stale.

Page flush
~~~~~~~~~~

The maintenance engine flushes one page at a time through ``s_flush_*`` (first
line of the page, and 0 for 4 KB or 1 for 64 KB). From the cycle after the
transfer, the intake holds reads of the page. While the flush is active, every
MSHR row compares its line with the page and registers a mark when it is a
valid read MSHR of the page, whether open, closed or held. A mark closes an
open MSHR in the next cycle, and a closed MSHR still sends its pending request,
including a follow-up that was waiting for ``m_req``.

The marks fall as MSHRs retire, and ``m_flush_drained`` is high when none is
left. A read taken in the cycle of the flush writes the table three cycles
later and is marked a cycle after that, and the OR of the marks is registered
once more. For this reason ``m_flush_drained`` stays low for the first
``SETTLE_CYCLES`` (5) cycles. It then stays high until ``s_flush_release``,
after which reads of the page are taken again and open fresh MSHRs. A link
down during a flush needs nothing special, because the walk aborts the marked
MSHRs that wait on the link, and a reset ends the flush.

Response distributor (``rk_distributor``)
-----------------------------------------

The distributor writes answer data into a slot per MSHR, works out which
waiters each answer makes ready, and returns them in per-ID order as R bursts
and B responses. Readiness is driven by events, so no cycle searches the 1,024
waiters: an answer wakes only the waiters listed under its MSHR, and a
dispatched waiter wakes only its successor on the same ID. The unit is split
into the read data buffer (``rk_distributor_buffer``), the per-MSHR answer
state (``rk_distributor_arrival``), readiness and order
(``rk_distributor_order``), and the two response channels
(``rk_distributor_read``, ``rk_distributor_write``).

Read data buffer
~~~~~~~~~~~~~~~~

Each MSHR owns one 128-byte slot, spread over eight ``rk_ram_1r1w`` banks of
256 rows, and bank *k* holds sector *k* of every slot. A ReadData beat is
registered on intake, and in the next cycle each of its slots is written to the
bank of its sector, found from the sector's rank among the set bits of
``MASK``. For ``MASK`` = 0xB6 (sectors 1, 2, 4, 5 and 7), beat 0 writes sectors
1, 2, 4 and 5 from slots 0 to 3, and beat 1 writes sector 7 from slot 0. A beat
never carries a sector twice, so no bank sees two writes in a cycle and
``s_dat_ready`` stays high.

Answer state
~~~~~~~~~~~~

Per MSHR the distributor keeps the ``arrived`` sectors (written, answered by
ReadError or WriteDone, or given up by abort), the ``errored`` ones among them,
the waiter count, and a walk bit each for the walker and the lane. A beat sets
its sectors in ``arrived`` in the cycle it is written, and in ``errored`` too
when ``ERR`` is not zero. The last beat completes the answer, which raises
``ans_valid`` a cycle later and marks the MSHR for a walk. A ReadError sets its
``MASK`` in both masks, a WriteDone sets all eight sectors (and all eight
failed on an error), and an abort fails every sector not yet arrived and then
marks all eight arrived. A ReadError raises ``err_valid`` a cycle after it
is written into the masks, as a last beat raises ``ans_valid``. The two have
ports of their own because ReadData answers come without back-pressure, up to
one a cycle, and the coalescer takes one of each a cycle. ``s_rsp_ready`` is
therefore low only in reset and the cycle after, and a run of read answers
never holds an RSP packet back.

Both masks of an MSHR are cleared when a waiter attaches while its waiter
count is zero. Each request keeps at least one waiter until it is answered, so
a count of zero means the tag may have been reused. The mask and the zero test
are read in the arrival cycle, a cycle before the attach takes effect. The
previous attach, any answer or abort of the MSHR in that cycle, and any R or B
serve of it are therefore forwarded into them. The serve matters most. When
the last waiter of a request leaves in the arrival cycle, the new waiter is
the first of a possibly reused tag, and a lookup that missed the serve would
return the old request's stale sectors.

Readiness and per-ID order
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each waiter has a data-ready bit, a head bit (it is the oldest undispatched
waiter of its ID), a link to the next waiter of its ID and channel, and a link
to the next waiter still waiting on its MSHR. Each ID has an R list and a B
list with a tail and a busy bit. Each MSHR has a wait list and a bit that
tells whether its present waiters are a write. The needed sectors, the ID-list
tails and the ID of each write MSHR's write are in 1R1W RAMs and the rest is
in flops, because those tables are read or written more than once a cycle. An
attach takes effect one cycle after ``wt_valid``. The tail RAM is read in the
arrival cycle and returns the table from before that cycle's writes. An
append to the same list in that cycle replaces the RAM's data at attach, and
the busy bit is forwarded the same way.

Attach
    The waiter is compared with its MSHR's ``arrived`` mask (writes need all
    eight sectors, and ``wt_error`` counts as ready). A ready waiter whose ID
    list is empty is dispatched at once. Otherwise it is appended to its ID
    list, and a waiter that is not ready also joins its MSHR's wait list.

Walk
    ReadData answers, ReadErrors and aborts mark their MSHRs for the walker,
    which takes them one per cycle in the order they were marked. The walker
    detaches the MSHR's whole wait list and steps through it, one waiter per
    cycle, reading its needed sectors and comparing them with ``arrived`` in
    the next cycle. A ready waiter is marked data ready, and dispatched if it
    is the head of its ID. A waiter whose sectors belong to another request of
    the MSHR is appended again.

Lane
    WriteDones mark their MSHRs for the lane beside the walker, in a queue of
    their own. A write MSHR holds exactly one waiter, and a WriteDone makes it
    ready (after an error WriteDone the B unit settles SLVERR from
    ``errored``), so the lane compares no sectors. In one cycle it takes the
    MSHR's wait list, registers the waiter and reads the write's ID. In the
    next it marks the waiter data ready and dispatches it if it is the head of
    its ID. The lane takes a list only while the MSHR's present waiter is a
    write and all eight sectors have arrived. A walk left over from an older
    use of the MSHR thus leaves a newer waiter alone, and the walk of the
    event that completes that waiter takes it later.

Promotion
    Dispatching a waiter puts its successor on the ID list into the promotion
    queue of its channel (eight entries each). Each queue checks one
    successor a cycle, and the two work in the same cycle. The successor is
    dispatched if it is data ready, or marked as head so that the walker or
    the lane dispatches it later.

The R ready queue takes two waiters per cycle, one from the attach or R
promotion and one from the walker. The B ready queue takes one, from the attach
first, then B promotion, then the walker or the lane. A write head of the
walker or the lane that loses this port goes into the B promotion queue, which
dispatches it when it comes up. The walker and the lane share the last B port
and the B promotion queue's second place. The walker has them while it checks a
write, which only abort walks and walks left over from an older use of the MSHR
bring, and the lane's head waits meanwhile. The B ready queue holds 1,024
entries and the R ready queue is two of 512 written and read in turn, so a
dispatch never waits. Because a mark is set in the same edge as the ``arrived``
mask and a detach comes at least a cycle later, a waiter that compared against
an older mask is always in the list that the next walk detaches.

An answer, a ReadError and an abort can each mark an MSHR for the walker in
one cycle, and a WriteDone one for the lane. The walker's queue therefore
takes up to three MSHRs per cycle and the lane's one. Each queue has its own
pending bit per MSHR, so an MSHR is queued at most once in each, and each
queue holds 256 places. Within a queue we walk in marking order, because the
MSHRs answered first usually hold the oldest waiters of their IDs. When
answers overtake each other, as with eight 16-byte reads per answer on eight
IDs, the oldest waiter's walk waits behind younger ones. R then pauses and
runs slightly below one beat a cycle (``make test-gpu_port_perf``).

Read walks and WriteDone walks share only the last B port. The lane takes a
WriteDone walk in every cycle one waits, unless its check holds a head that
waits for room in the B promotion queue or for a walked write (the arrival
checker's ``write_walk_taken`` and the order checker's
``lane_held_by_writes``). Reads never hold it. For example, with 64-byte
reads four to a line the walker spends a cycle on each read, while 128
WriteDones released at once pass through the lane at the rate they arrive.

Some operations meet on one list in one cycle, and each has a fixed outcome:

* A waiter that attaches to an ID list while its tail is dispatched is taken
  as the successor, and the list stays busy.
* A waiter that the walker or the lane marks ready while promotion checks it
  is dispatched by promotion, which would otherwise park it as a head that
  nothing dispatches.
* When the walker and an attach append to one wait list, the walked waiter
  goes first.
* A waiter appended to a wait list as the walker or the lane detaches it
  starts the new, empty list.
* When the walker and the lane detach one MSHR in a cycle, the lane takes the
  list and the walker finds it empty. An abort close behind a WriteDone can
  bring this.
* R promotion, B promotion, the walker and the lane can each empty an ID
  list in one cycle. An attach to that list in the same cycle keeps it busy,
  and every emptying is forwarded into the lookup of the next attach.

R and B channels
~~~~~~~~~~~~~~~~

A dispatched read leaves the R ready queue, reads its burst fields from the
read payload RAM (written at attach) and waits in a four-entry burst queue,
where its error state is settled from ``wt_error`` and ``errored``. The beat
generator works on the head burst one beat per cycle, reading the four banks of
the beat's half-line at the MSHR's row. It keeps only the burst's lanes, from
the beat address up to the end of its size container, and zeroes the rest. A
failed waiter reads no bank and gives zero data with SLVERR on every beat.
Beats are issued only against free places in the four-entry output queue that
drives R, so back-pressure never loses a bank read in flight.

Cycles from the last ReadData beat of an answer, for a waiter that is already
the head of its ID:

=====  ====================================================================
cycle  work
=====  ====================================================================
0      last beat taken on ``s_dat``
1      sectors written to the banks, ``arrived`` and walk bit set
2      ``ans_valid``; the walk pick is registered
3      the wait list is detached
4      walk step reads the needed sectors
5      compare and dispatch
6      the dispatch register writes the R ready queue
7      ready queue head, burst fields read
8      burst queue written
9      first beat issued, bank read
10     beat assembled into the output queue
11     ``s_axi_rvalid``
=====  ====================================================================

Every stage after the first overlaps with the next answer, so R runs at one
beat per cycle. A walk of an MSHR with *n* waiters takes *n* cycles, because
the next detach shares the cycle of the last step.

A dispatched write reads its ID and MSHR from the write payload RAM, settles
SLVERR from ``wt_error`` or the MSHR's ``errored`` mask, and moves into the B
register. The B register loads whenever it is empty or its response is being
taken, so B gives one response a cycle.

A waiter is served when its last R beat or its B is taken. The distributor
reports it to the coalescer in the next cycle from a register of its channel,
``srv_read_*`` or ``srv_write_*``, and the coalescer frees its slot. The two
channels never wait for each other. For example, with 64-byte reads in the R
ready queue and writes in the B ready queue, R finishes a single-beat burst
and B gives a response in every cycle, and the coalescer takes both serves.
How fast waiters reach the two ready queues is set by the walker and the lane
(Readiness and per-ID order).

Client cache and miss controller (``rk_client``)
------------------------------------------------

The client is the host agent's caching member of the fabric. GPU reads and
writes, snoops from the home and the completions of misses all pass through one
lookup pipeline, ``rk_client_pipe``, which takes one operation a cycle. Around
it sit the miss table (``rk_client_mshr``), the writeback buffer
(``rk_client_wbuf``), the WriteSectors intake (``rk_client_write_intake``), the
data banks with the write merge (``rk_client_data``) and the answer queue
(``rk_client_answer``), which packs ReadData for the device. The rules of the
fabric that the client follows are in the specification (Host fabric
interface).

Arrays
~~~~~~

A line sits in one of eight ways of a set, 512 sets at 512 KB and 64 at the
64 KB layout size. Every array is split so that no access needs a write mask.
The tags are one ``rk_ram_sp`` bank per way, read by every lookup and written
only by a completion in its own slot. The state is one ``rk_ram_1r1w`` bank
per way of 20 bits a set, walked to zero after reset. The data is one
``rk_ram_sp`` bank per sector, read in stage 2 and written by fills, merges
and write-miss completions. A state entry holds ``busy`` (the way belongs to a
miss in flight), the MOESI state, and a valid and a dirty bit per sector. A
line is present when its tag matches and its state is not I. The tag of a way
taken for a miss is written only when the miss completes. Until then the old
tag stays, with state I, and no lookup can hit it.

Pipeline
~~~~~~~~

=====  ====================================================================
stage  work
=====  ====================================================================
0      pick an operation: completion, snoop, retried read, write, read (writes
       and reads take turns, and a woken parked read takes turns with a new
       read); load it into the issue register
i      read the tag and state banks of its set from the issue register; a
       completion writes its tag
1      compare the eight tags, pick the hit way or a victim (first way in I
       and not busy, else the first way not busy from a rotating pointer);
       compare the line with every miss entry and writeback entry
2      decide the new state of the way; update the miss table or the
       writeback buffer; read the data banks the operation needs, or write
       the whole sectors of a write-miss completion
3      write the state bank; push ReadData, WriteDone, SnpResp, CompAck or
       snoop data; copy a dirty victim into the writeback buffer; merge write
       bytes
4      write merged sectors back to the data banks
=====  ====================================================================

A ReadSectors that hits is on ``m_dat_valid`` five cycles after its transfer on
``s_req`` (the transfer cycle counts as cycle 0). That is the client's share of
the hit latency of target (c), and the link port takes the rest.

An operation reads the tag and state banks in stage i, but the operation one
ahead of it writes the state in stage 3 two cycles later, and the one two
ahead a cycle later. The miss table and the writeback buffer compare in stage
1, so they show the changes of the operation two ahead but not those of the
one right ahead. Stage 0 therefore holds an operation (the rows below) back
according to the operation of its set one cycle ahead, in the issue register
(the columns):

==========  ======  =======  ======  ==========
behind      read    write    snoop   completion
==========  ======  =======  ======  ==========
read        goes    waits    goes    waits
write       goes    goes     waits   waits
snoop       waits   waits    waits   waits
completion  waits   waits    waits   waits
==========  ======  =======  ======  ==========

Two cycles ahead (in stage 1), only snoops and completions wait for an
operation of their set. The lookup bypasses the state write of the operation
two ahead, which lands in the cycle after the bank read, and that of the one
three ahead, which lands beside it. A completion reads its entry's waiter
slots as stage 0 takes it, so it also waits while an operation of its set is
in stage 2, where a read may still attach to the entry. Parked and retried
reads count as reads, and an eviction belongs to the read or write miss that
takes the victim. Fill beats write no state, and only sectors the line does
not hold valid, so no lookup waits for them. A read never follows a write one cycle behind, because the
write's merged data lands in stage 4, after the read's stage 2 bank read.
Reads and writes of a set also wait while a snoop or completion of that set
waits, or a stream to one set would keep them out for as long as it lasts.
A snoop likewise waits while a completion of its set waits, because snoops
taken every three cycles would otherwise keep a stage of that set busy in
every cycle the completion looks.
For the same reason a write waits while a read of its set (new, parked or
retried) waits and it is the reads' turn. Write hits streaming into one set
take every other cycle, and in the cycles between the write one ahead and
then the merge two ahead hold the read, so without this the read would wait
until the stream ends.

A read or write one cycle behind a read or write of its set has decided in
stage 1 on the entry and the tables from before the one ahead. The two are
compared while they sit in stages 2 and 1, and in stage 2 the one behind acts
on what the one ahead did:

* A write behind a write hit of the same line takes the entry that the hit
  wrote, and its merge takes the sectors the hit merged from stage 4 in place
  of those read from the banks.
* If the one ahead wrote the state of the way that the one behind chose (a
  miss that took the way or marked it busy, or a write hit of another line),
  or opened or joined a miss of the same line, a read parks awake, as behind
  a snoop, and a write goes round again at once. A read hit stands when only
  the miss table changed, because no read changes a line's data.
* Anything else (a read hit, a parked read, a write with no bytes) changed
  nothing the one behind decides on.

For example, read hits to one line and writes into one line held M run at
one a cycle. A read right behind a snoop of its set goes ahead too. It
decides on the state from before the snoop, which is correct for a hit
because a snoop never changes the data, and if it does not hit it parks,
awake. Snoops therefore never stall hits.

The state bank is written in stage 3 from registers that stage 2 loads. Both
bypasses compare the sets a cycle early, from copies of the set registers, so
the bank address and the way choice see no compare.

Stage 0 counts every operation in the issue register and stages 1 to 3
against the room of the answer queue (nine entries), and an operation enters
stage 0 only if the queue it may push into in stage 3 has room for it and for
every operation ahead of it.

Write merges and snoop cost
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write hit, and the completion of a write miss that has sectors written in
part, write merged data in stage 4. Stage 0 therefore gives no slot to any
other operation two cycles after issuing one, and the stage 4 write never
meets a stage 2 read. Writes may follow a merge closely, because a write hit
reads only the sectors it writes in part. Stage 0 holds a write for a cycle
when its partial sectors are among those the merge two ahead of it writes
back, and a write that still meets a stage 4 conflict in stage 2 goes round
again. Stage 0 cannot tell a write hit from a miss, so it counts every write
as a merge. A write-miss completion whose sectors are all written whole writes
them in stage 2 instead, in the slot a bank read would take. A stream of
full-line write misses that each evict a dirty line is then bounded by the
link, not the client.

Writes back to back would keep a merge in stage 2 in every cycle and shut out
everything else. So while another operation waits in stage 0 with room for its
pushes (a completion, a snoop, a retried or new read, or a fill lane that
merges kept off the banks), a write never follows a write, and a write also
waits while a snoop or completion of its set waits. A snoop that has room for
its answer then waits at most five cycles, counted afresh after each
completion, which goes first: two merges in the issue register and stage 1, a
read that follows the snoop before it into its set, and a merge on either side
of that read. A snoop costs read hits one slot, so snoops at one per 8 cycles
cost 12.5% of hit throughput. Against write hits alone each snoop costs two
slots, plus up to two more when the next write falls in the snoop's set.

A completion reads all eight data banks in stage 2, which keeps both fill
lanes off them for that cycle. Stage 0 never takes a completion right behind
another, because a lane could otherwise hold its beat and stall the fill
channel.

Misses
~~~~~~

A read that finds every requested sector valid is a hit, whatever the line's
state and even while a miss on the line is in flight. Otherwise:

* If the line's last miss entry is a read with fewer than four waiters that
  has not sent its request or asked for every sector the read needs, the read
  attaches as a waiter, and until the request leaves its sectors widen the
  mask.
* If that entry has four waiters, or has sent a request that lacks a sector
  the read needs, the read opens a follow-up entry for the line if an entry
  is free. The follow-up takes the way of the entry ahead and leaves the state
  banks alone. Its RdShared goes out when the entry ahead retires, before that
  entry's CompAck, and until then later reads of the line attach to it and
  widen its mask.
* If no entry exists and the line is not in the writeback buffer, a new entry
  is allocated, provided an entry, a way and (for a dirty victim) a writeback
  entry are free. A present line keeps its way and is marked busy. A dirty
  victim moves to the writeback buffer in stages 2 and 3, and a clean one is
  dropped silently.
* Anything else (a read behind a snoop of its set or right behind a read that
  changed its way or its line's miss, a line whose last entry is
  a write or that sits in the writeback buffer, no free way, no free
  writeback entry for a dirty victim) parks in a free miss entry of its own,
  which is left out of the CAM and never issues. Each retired miss or freed
  writeback entry wakes every parked read, and the table offers the woken
  ones to stage 0 one at a time. A read parks awake when it followed a snoop
  of its set or a read that changed what it decided on, or when a miss
  retired or a writeback entry freed while it went from stage 0 to stage 2.
  Parked reads never hold back reads of other lines.
* Only when every miss entry is in use does a read that must wait go to the
  four-entry retry queue. Each completion, freed writeback entry or parked
  read leaving its entry grants the queued reads six more issues, and a new
  read is taken only while the queue has room for it and the reads ahead.

For example, eight 16-byte reads walking through a line that misses, a few
cycles apart, give three entries. The first read opens an entry whose
RdShared leaves at once. The second opens a follow-up and the next three
attach to it, and the last three open a second follow-up behind the first.
Each entry answers its own waiters when it completes. When the reads come one
a cycle, each read right behind one that opened or joined an entry of the
line parks awake first and joins when it comes back.

When an entry with a follow-up retires, it hands the sectors the line holds
after its fill (valid and dirty) to the follow-up, which then counts the line
as present. An entry whose Comp carried an error hands over the line as it
was, because the follow-up's own view may date from before an earlier entry's
fill. The completion leaves the way busy, so no miss in the set can take it as
a victim. Because the home serializes the line's requests behind our CompAck,
the follow-up's fill arrives only after the hand-over and skips the sectors
handed over like any sector held valid.

RdShared asks for every sector the read needs, even those the line holds
valid. All sectors of one answer then come from one copy of the line, even
when a snoop invalidates part of the line while the miss is in flight.

Writes
~~~~~~

A write hits, and needs nothing from the home, in the case that the
specification gives (Requests from the agent). Its byte enables merge into the
sectors, and the line becomes M with those sectors valid and dirty. Otherwise
it takes a miss entry, whose RAM row holds its data and byte enables while the
RdUnique is out. A write to a line with a miss or a writeback in flight waits
for the next completion or freed writeback entry. WriteDone is sent once the
bytes are merged.

Writes are pipelined and stay in order. The write intake gathers each
WriteSectors into one of eight entries, with the fields in flops and the bytes
in a RAM that stage 2 reads for the merge in stage 3. Stage 0 issues the entry
at the issue pointer, and stage 3 releases it once it has merged, taken a miss
entry or finished empty. A write that must wait in stage 2 sets the issue
pointer back to itself and bumps a 2-bit generation count. The younger writes
already in stages 0 and 1 then die in stage 2 and are issued again behind it.
It then sleeps until the next completion or freed writeback entry, unless one
came while it was in flight. A write that goes round only because the
operation right ahead changed its way or opened a miss of its line, or
because its bank read met a merge, does not sleep.

Single-beat writes into owned lines run at one a cycle, and full-line writes at
the beat rate, one every two cycles. Writes that each rewrite part of a sector
with the same number, in any line, are held to one every two cycles (Write
merges and snoop cost).

Fills and completions
~~~~~~~~~~~~~~~~~~~~~

Fill beats go through two lanes, one per half, so both halves of a line can
be written in the same cycle. A lane writes its four banks in any cycle where
stages 2 and 4 leave them free, and writes only sectors the entry does not
hold valid. Writes give way to a waiting lane and reads do not, so read hits
that take one of its banks in every cycle hold the fill back for as long as
they come. The entry records the sectors written and those that came dirty.
A sector that comes dirty is kept dirty even where we held it valid, because
the previous owner's dirty data now lives only with us.

Once Comp and every beat of the halves in Comp's mask are in, the entry offers
a completion. The completion writes the tag, writes the state, reads the line
for its waiters, pushes CompAck and frees the entry. Its tracker number is not
handed out again until the CompAck has left the client. A read completion takes
Comp's state. Its valid sectors are those held and those filled, and its dirty
sectors those held dirty and those that came dirty. A write completion leaves
M, with the write's sectors also valid and dirty. An error Comp leaves the line
as the specification says (Requests from the agent), and a way taken for the
miss goes back to I.

When Comp says E and the line still holds dirty sectors, we keep M. The home
never sees a write turn our line from E to M. A later read miss on that line
may therefore come back as E, and a SnpShared would then take the line to S
and hand the dirty sectors to a home that treats them as a clean copy.

Snoops
~~~~~~

A snoop takes the line's state and data from the cache, the miss table and the
writeback buffer, and its answer is the one that the specification gives
(Snoops to the agent). A SnpInvalid of a present line with a miss in flight
also clears the sectors that every miss entry of the line holds, so the fill
writes them. A line found in the writeback buffer keeps its entry, and the
WriteBack still goes out for the home to drop as stale.

Writeback buffer
~~~~~~~~~~~~~~~~

An entry holds the line address and dirty mask in flops and the line in a 1R1W
RAM. The sender takes entries in allocation order. It sends the WriteBack
requests one a cycle and then the dirty halves as WRITE_BACK data through a
two-line read queue, which lets back-to-back entries stream at one beat a
cycle. A snoop's read of the buffer takes the RAM first. The entry stays until
WbAck has arrived and its data has left, in either order, and while it is
there a read or write of the line waits.

Link down
~~~~~~~~~

Every request carries the link epoch, a 4-bit count of ``link_down`` pulses. A
request from before a link down finishes its local work (its miss completes
and fills the cache), and the answer queue drops its answer. An answer that is
already offered to the link port, or has a beat taken, is still handed over,
and the link port drops it. A request would be answered wrongly only if it
lived through sixteen link downs. The link port drops the rest of a packet at
link down, so a WriteSectors may be cut after its first beat. The write intake
drops such a write and takes the next beat as a new packet. A write whose last
beat was taken is whole and is performed like any other request from before
the link down.

Fabric port (``rk_fabric_port``)
--------------------------------

The fabric port turns the client's valid/ready streams into the fabric's
credited channels (Host fabric interface in the specification), with an output
register per outbound channel and the specification's inbound buffers. The data
buffer hands its beats to a two-beat flop queue, which costs a fill beat one
cycle, and a beat's credit goes back when it leaves the queue. RecallDone and
DeviceFlushDone are routed to the recall path and always taken. Inbound data of
kind MEM_WRITE goes to the proxy and the rest to the client. Outbound responses
and data come from the client and the proxy, one beat a cycle by round robin.
``s_fab_req`` belongs to the proxy, which has its own buffer and returns its
own credits.

RecallLine has its own credit class and trackers of its own, which hold the
recall tag and line while the request is outstanding. A recall goes ahead of a
client request in the same cycle, and a client request stalled for normal
credits never holds a recall back. Miss entries, writeback entries and recall
trackers each own a ``txn`` range of the specification (Requests from the
agent).

Device-range proxy and recall path (``rk_proxy``)
-------------------------------------------------

The proxy is the home's memory controller for GPU memory, and its outside is
given in the specification (Home requests for GPU memory). The proxy tag is
the ``TAG`` of the link packet. The recall path (``rk_host_recall``) sits in
the same block, because it has to know which proxy answers and writes are
still on their way.

Tags and line order
~~~~~~~~~~~~~~~~~~~

A home request at the head of the request buffer takes the lowest free tag in
one cycle. A read or claim that finds none, or finds reads already waiting,
moves to the specification's waiting queue and gives its buffer entry back, and
waiting reads take tags in order and ahead of the buffer. The buffer entry's
credit goes back to the home two cycles after it is taken.

At intake the line is compared with the newest request of that line still in
the table. If that request still holds followers, the new one records it as
``ahead`` and waits. A write holds its followers until its MemWriteDone, and a
read or claim only until it is sent. For example, MemWr(A), MemRd(A), MemWr(A)
leave as the first write, the read once that write is done, and the second
write once the read has been sent.

After a device-agent reset every unanswered request loses its ``sent`` flag
and goes again, but a follower of a write that is not done still waits for it.
Two requests that were both sent may go again in either order. That is
harmless, because a read and a write of one line are only both outstanding
while the device has the read parked behind a recall, which returns the new
data anyway.

Sending and answers
~~~~~~~~~~~~~~~~~~~

The REQ sender picks a sendable read or claim by round robin, one header a
cycle. The WRT sender picks a sendable write into a pick register that holds a
copy of the tag for each RAM, reads its two halves from the write data RAMs in
the next cycle and packs the sectors of its mask in the one after, one data
beat a cycle. A write is sendable only after its MemWrAccept has gone to the
fabric port, so MemWrRetired can never overtake it. At ``link_down`` the
senders drop what they have not yet offered, and the tag table resends every
unanswered request after bring-up. A header or beat already offered stays
offered until the link port takes it, and a MemWrite whose first beat was
taken still offers its second. The link port drops both, because the link is
down. MEM_WRITE beats find their
tag in a 256-entry table indexed by the home's ``txn``.

RSP and DAT beats from the link port enter an input register each, which costs
every answer a cycle and changes no order, and are checked in the next cycle
against the tag table (busy, sent, not answered, matching kind). Anything that
fails the check is dropped as a protocol error, and when a
MemReadData completes in the same cycle as a MemError for its tag, the
MemReadData is kept. MemClaimDone, MemWriteDone and MemError go into a
128-entry answer queue. MemReadData is written to the answer RAM, one line per
tag, and a complete answer puts its tag in a 128-entry delivery queue, read
out as two MEM_READ beats. Both queues deliver in arrival order, which the
recall path depends on. Towards the home one output register serves
DevFlushReq first, then MemWrAccept and the answer queue by turns.

Recall path
~~~~~~~~~~~

A Recall takes the entry named by its ``TAG`` (0 to 31), after a cycle in an
input register. A Recall whose entry is still busy waits at the head of the
SNP channel, which only happens behind a recall abandoned at a device-agent
reset.

Every proxy answer that arrived before the Recall must reach the home first
(Protocol models, Rules settled by the models, rule 5), and we count them per
channel. The link port reports the DAT and RSP headers it receives each cycle
(``stat_rx_headers``), and the proxy reports the answers it takes and those it
delivers. The owed count is the sum of headers still in the link's receive
buffers and answers held by the proxy. The entry takes the registered counts
in the cycle after its Recall, less that cycle's deliveries, and counts them
down with each delivery on that channel. Because each channel delivers in
arrival order, the entry reaches zero exactly when every earlier answer is
out. Answers that arrive in the Recall's input cycle are counted too, which
only makes the Recall wait for them. The link's share is cleared in the
``link_down`` cycle and the one after, because those buffers are emptied then.

An entry then goes through ``ANSWERS`` (waiting for both owed counts),
``LINES`` (one RecallLine per line of the mask), ``WRITES`` and ``ACK``.
Once every line has its RecallDone, the entry takes a copy of the proxy writes
to the region that are not done, and clears each at its MemWriteDone. The copy
is conservative, since it also holds writes accepted after the last
RecallDone, which only delays the RecallAck. RecallLines
go out one a cycle from an output register, with the entry number as the
recall tag, from a two-level round robin (four groups of eight entries).

RecallAck and DeviceFlushDone leave from one header register and reach the
link through ``rk_header_arb``, which alternates with the client's ReadError
and WriteDone and costs them a cycle.

A ``link_down`` means that the device was reset, or that we were, and the pulse
at the end of our own reset counts the same, since at power-on the device's
filter is untrusted too. Every unanswered request is marked to be sent again,
and every recall entry is dropped, or kept as ``ORPHAN`` without a RecallAck
until its outstanding RecallLines are done. The device-range flush of the
specification (Reset of one agent alone) follows. A second device reset during
it starts it again, and DevFlushDone answers to an earlier DevFlushReq are
counted and skipped.

Remote filter (``rk_filter``)
-----------------------------

The filter remembers, for every 1 KB region of GPU memory that a host cache
may hold lines of, which of its eight lines were granted to the host. It sits
between the host-request handler, which inserts lines, and the GPU L2, which
looks lines up, and it evicts regions from the host with its own recall
trackers when a set runs out of ways. ``rk_filter`` holds the trust flag and
the entry count and connects the set pipeline with its victim queue
(``rk_filter_pipe``), the recall trackers (``rk_recall_table``) and the drain
walk (``rk_filter_walk``). What the lookup port and the recall order must show
is given in the specification (Filter lookup port and Remote filter).

The handler offers each host operation on ``hop``, an insert for MemRead and
MemClaim or a coverage check for MemWrite, and gets one result per operation
in operation order (GRANTED, PARKED, or UNCOVERED for a MemWrite while
trusted). The handler, not the filter, holds parked operations and offers
them again on a ``wake`` of their set. ``snap`` shows the region that recall
tracker *r* took as its victim, and from the next cycle the handler drives
``recall_blocked[r]`` while a tracker it granted in that region has not yet
handed its answer to the link port. The set of a line is bits
``[3 +: log2(ENTRIES/8)]`` of the line address, the low bits of its region
number.

Sets and entries
~~~~~~~~~~~~~~~~

A set is one row of the set RAM, eight entries side by side, way 0 in the low
bits. An entry holds the presence bits of its region's eight lines, the
region's tag (the region number above the set bits, 32 bits at full size) and
a state (invalid, valid or recalling). Per set we also keep, in flops, seven
tree pseudo-LRU bits and two flags of the victim queue. One marks the set as
queued, and the other marks it as starved, which means that a request has
parked on the full set since its last recall completed. After reset the
pipeline clears the sets as the specification gives (Filter lookup port), and
``filter_trusted`` rises only after the clear.

Pipeline
~~~~~~~~

Each operation is picked in one cycle and then passes five stages, 0 to 4, one
a cycle. The pick takes one operation per cycle, in this order: a drain step,
a recall completion, a host operation, a victim pick, a lookup. The drain step
goes first because otherwise host operations offered in every cycle would hold
the walk back for as long as they last. It has one step in flight and takes at
most one cycle in five.

=====  =====================================================================
stage  work
=====  =====================================================================
pick   pick the operation and load the RAM port registers with its set
0      read the set from the RAM
1      register the row, compare it with the drain range, and compare the set
       with the three operations ahead
2      decide: take the newest row, compare the eight tags, choose the action,
       update pseudo-LRU and the set flags, claim a recall tracker
3      hold the new row, and drive the host result, the lookup answer, the
       wake and the snapshot
4      write the row back if it changed
=====  =====================================================================

The RAM has a single port, driven only by registers. A write-back takes the
port for its cycle, so nothing is picked in the cycle before it, when the
operation sits in stage 3. Lookups, completions that change nothing, and host
operations whose presence bit is already set do not write. Results therefore
leave four cycles after an operation is picked, from stage 3, in the order
operations were picked, and a wake always follows the PARKED results that it
releases. The write-back waits a cycle in stage 3 because the pick must know
whether the next cycle's port is free.

An operation reads its row in stage 0, but three older operations may still
change that set: the one in stage 3, the one writing back, and the one that
wrote back in the cycle before. At decide the row is taken from the newest of
these that changed the same set, else from the RAM. The set compares are done
in stage 1, so decide only sees three select bits. The depth is that of the
pipeline model (Protocol models, Filter pipeline model).

For example, take a MemRead H of a new region R and lookups L1, L2 and L3 of
its line, reading the set in cycles 1, 2, 3 and 4. H decides in cycle 3,
waits in stage 3 in cycle 4 and writes back in cycle 5, so nothing reads in
cycle 5. L1 decides in cycle 4 with H's row from stage 3 and L2 in cycle 5
with the row being written. L3 read the set before the write and decides in
cycle 6 with the previous write-back. All three answer host-held.

Pseudo-LRU bits, the queued and starved flags and the tracker claim are used
only at decide and need no bypass. Trust is sampled when an operation is taken
and travels with it. A RecallAck reaches the pipeline two cycles after it
arrives (the tracker turns DONE, then enters the completion register).
Lookups are held off while a tracker is DONE, so a lookup taken after a
RecallAck answers not held. Host operations are not held off, because a
request decided before the completion parks and is replayed by its wake.

Operations
~~~~~~~~~~

Lookups and MemWrite checks decide as the specification gives (Filter lookup
port and Remote filter) and never write. The other operations decide as
follows.

=======================  ===============================================================
operation                decision
=======================  ===============================================================
insert, region valid     set the presence bit, touch pseudo-LRU, GRANTED
insert, recalling        PARKED
insert, free way         new valid entry in the lowest free way with the line's bit,
                         touch pseudo-LRU, GRANTED
insert, set full         PARKED. If no entry of the set is recalling: start a recall
                         of the pseudo-LRU way when a tracker is free and the victim
                         queue is empty, else mark the set starved and queue it
                         unless it is queued already
recall completion        clear the entry, release the tracker, wake the set, clear
                         starved
victim pick              if the set is starved, full and has no recall: start one when
                         a tracker is free, else queue the set again. Otherwise drop
                         it. Either way the set is no longer queued unless queued
                         again
drain step               if the set has no recall and a tracker is free, start a
                         recall of the lowest valid entry in the range. Report
                         whether the range still has an entry in the set
=======================  ===============================================================

Because a set never has more than one entry recalling, a victim is only chosen
when all eight entries are valid, and the pseudo-LRU way is always one of them.

A starved set keeps at most one place in the victim queue, which has one entry
per set (``rk_fifo_ram``) and cannot fill. A victim pick enters only while a
tracker is free, one at a time, and takes the queue head. The tracker can
still be claimed by an operation ahead of it, and the set then goes to the
back of the queue. We start a new recall from a host operation only while the
queue is empty, to serve a set that waited first.

Recall trackers
~~~~~~~~~~~~~~~

A tracker is claimed at decide and loaded with the region, mask and way in
the next cycle, when the snapshot shows the region to the handler. The mask is
the entry's presence bits, which cannot change while it recalls.

============  ==============================================================
state         exit
============  ==============================================================
SNAP          next cycle (``recall_blocked`` is not valid yet)
BLOCKED       ``recall_blocked[r]`` low: DRAINING
DRAINING      each channel has sent past the tracker's mark: READY
READY         chosen by round robin for the Recall output register: OFFERED
OFFERED       taken with the link up: SENT; taken while down: READY
SENT          RecallAck: DONE. ``link_down``: READY, so it is sent again
DONE          handed to the pipeline as a completion: COMPLETING
COMPLETING    the completion decides: FREE
============  ==============================================================

The Recall must follow the answers of the region per channel, as the
specification gives it (Remote filter). We keep four free-running 6-bit counts
for this, DAT and RSP answers taken and sent. The sent counts jump to the
taken counts while the link is down. In SNAP, and in every BLOCKED cycle, the
tracker copies the taken counts (including this cycle's) into its two marks.
In DRAINING a channel is passed once its sent count minus the mark has a clear
sign bit, which is exact while the link port holds fewer than 32 answers of a
channel (its packer queues hold 8 headers and 4 data beats). A passed channel
is latched, because its sent count runs on and would wrap past the mark after
32 more answers.

A flit taken by the link layer in cycle *t* shows in the sent counts at *t* +
1, the tracker is READY at *t* + 2, and its Recall is offered at *t* + 3 if no
other tracker is READY. A Recall is offered only while ``link_up`` is high, and
once offered it stays until taken.

Drain walk
~~~~~~~~~~

The walk visits the sets that the range maps to, starting at the set of
``first``, and sends one drain step at a time into the pipeline, one every
five cycles. Comparing 42-bit region numbers in the pipeline would cost a
stage. Instead, the walk turns the range into tag bounds for the set it
visits: a region of set *s* with tag *t* lies in [first, limit) when *t* is at
least first's tag (plus one if *s* is below first's set) and below limit's tag
(plus one if *s* is below limit's set). Stage 1 compares the row's eight tags
with these bounds.

The walk follows the specification (Command ring) and stays on a set until the
set is done. A step carries a way mask, all ones at the first visit. Decide
starts a recall on the lowest way of the mask that holds a valid entry of the
range, if the set has no recall under way and a tracker is free, and returns
the ways of the mask that still hold a valid entry of the range and got no
recall. A way drops out of the mask once its entry is recalling (by this drain
or by a victim pick), freed, or out of the range, so the set is left after at
most eight recalls. An entry inserted after the first visit is recalled only
if it lands in a way still in the mask. When the mask comes back empty the
walk moves to the next set.

A step whose row came from a bypass returns its mask unchanged and is
repeated, because stage 1 compared the tags of the row as read. So that writes
just ahead of every step cannot repeat it for as long as they last, the
pipeline takes nothing but lookups after a bypassed step until the repeat is
picked, and the repeat waits three cycles after the result (``HOLD_CYCLES``).
Every write already in the pipeline has then written back, so the repeat
decides on the row as read. The hold costs host operations at most five cycles
per bypassed step.

After the last set the walk notes the recall trackers that are busy and waits
until each of them has been FREE for a cycle, then pulses ``m_drain_done``.
Every recall that the drain started or found under way is among them, since a
recall started by the last step is claimed in the cycle its result arrives.
The cycle in which a recall's tracker is claimed and the cycle in which its
completion decides are the start and end of the latency L in the
specification's drain length.

Maintenance engine (``rk_maint``)
---------------------------------

The engine runs the command ring of the specification (Command ring) one
command at a time as a plain state machine, since commands are rare driver
events. In IDLE it waits until the ring is enabled, not stopped and
``RING_DONE`` differs from ``RING_TAIL``. It then waits for ``filter_trusted``,
drains the ring line's 1 KB region from the filter (``[region, region + 1)``),
and fetches the line's 64-byte beat. DECODE checks the command and advances
``RING_HEAD``, a PAGE_FLUSH starts the GPU port's flush, waits until it has
drained, invalidates the page (``m_inval_size`` 2 or 3) and waits for the
acknowledgement, and a FILTER_DRAIN waits for the drain's done. COMPLETE
advances ``RING_DONE``, releases the flush and raises the completion event a
cycle later when ``IRQ`` is set. The next fetch starts only after that, so a
FENCE needs no state of its own.

We drain the ring line's region before every fetch rather than look the line
up first. A ring line that CPU stores left dirty in a CPU cache then reaches
GPU memory before we read it. A region the filter does not hold drains in a
few cycles.

Command *i* is read from ``RING_BASE | 32i``, rounded down to 64 bytes, which
relies on the base being aligned to the ring size. The odd command of a beat
is kept as a spare when the even one is fetched, but only if ``RING_TAIL`` was
already past it when the fetch started, because a command published later may
have been stored after our recall. For example, with ``RING_TAIL`` at 1 the
engine fetches beat 0 for command 0, and once the driver moves the tail to 4 it
fetches beat 0 again for command 1 and then beat 1 once for commands 2 and 3.

Clearing the enable drops the spare. A pointer clear sets both pointers to zero
at once, and a command still running then completes without moving them.

GPU memory arbiter (``rk_mem_arb``)
-----------------------------------

The arbiter shares the GPU memory master and the L1 invalidation port between
the host-request handler and the maintenance engine, by round robin,
combinational from the request to ``m_axi_arvalid`` or ``m_inval_valid``. A
grant that is not taken in its cycle is locked until it is, so the payload
never changes under a waiting valid. The engine has at most one fetch
outstanding and the grant alternates whenever both ask, so a handler read waits
behind one fetch at most. AW and W pass straight through from the handler, and
B goes back to it, since the engine never writes. R goes to the engine when bit
7 of ``m_axi_rid`` is set and to the handler otherwise.

Invalidation acknowledgements come in request order, and the engine has at
most one invalidation outstanding. Two 9-bit counts replace an order queue:
``outstanding`` (taken and not yet acknowledged) and ``ahead`` (the
acknowledgements still due before the engine's). The engine's request copies
``outstanding`` into ``ahead``, and every acknowledgement while ``ahead`` is
not zero counts it down and goes to the handler.

Host-request handler (``rk_host_handler``)
------------------------------------------

The handler serves the host agent's MemRead, MemClaim and MemWrite with its
trackers, as the specification describes (Host-request handler). A request
takes a tracker and walks it through a fixed series of steps: the filter
operation (``FILTER``, and ``PARKED`` and ``REPLAY`` when it parks), the line
order (``LINK``, ``ORDER``), the GPU L1 invalidation (``INVAL``,
``INVAL_WAIT``), the GPU memory access (``MEMORY``, ``MEMORY_WAIT``) and the
answer (``ANSWER``, ``SEND``). Each step has a state that waits for a pick and
often a second that waits for the outside, and each pick takes one waiting
tracker a cycle by round robin. A stream of full-line MemReads to different
lines is therefore bounded by the trackers and the GPU memory latency only, and
a later request can overtake an earlier one that waits on another line. The
tracker table is in flops (``rk_host_handler_table``), write data sits in a RAM
with the W channel (``rk_host_handler_write``) and read data in a RAM with the
DAT channel (``rk_host_handler_read``). A tracker is free again when the link
port takes its RSP answer or the last beat of its MemReadData.

Intake
~~~~~~

A MemRead or MemClaim is taken from REQ only when it can have a tracker at
once, and only while more than ``WRITE_TRACKERS`` trackers are free (the write
reserve of the specification, Host-request handler).

MemWrite beats are gathered in a staging buffer of nine slots. On the last beat
the write moves to a second register, where its sectors are put in line order
and its 128 byte strobes are formed from ``MASK`` and the byte-enable slot. It
waits there for a tracker and then goes into the write data RAM. A complete
write is allocated ahead of a MemRead still waiting on REQ, because it was
taken first. To keep REQ from starving behind a stream of writes, the two
channels take turns at the last write beat instead. The turn goes to REQ only
while more than sixteen trackers are free. At the reserve a tracker freed goes
to the complete write, so a stream of writes that keeps sixteen or fewer
trackers free holds a MemRead back for as long as it lasts.

Filter operations and line order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

New operations go through a four-entry queue in the order of allocation. A
tracker woken from ``PARKED`` is offered again by a round-robin pick, which
goes ahead of the queue. Both feed one output register towards the filter.
Results come back in operation order, one a cycle, and are applied in the cycle
they arrive. GRANTED, or UNCOVERED for a MemWrite, moves the tracker to
``LINK``, and PARKED moves it to ``PARKED``. Every parked tracker compares its
set with the wake, and a wake in the same cycle as the PARKED result counts.

Requests to one line form a chain in the order the filter grants them. Two
cycles after a grant (the line is read from the table in between) the tracker's
line is compared with every tracker that is the tail of a chain. A hit makes
that tracker its predecessor and the new tracker the tail, and the new tracker
waits in ``ORDER`` until the predecessor has finished its memory access (the
last R beat, B, or for a MemClaim its invalidation acknowledgement). A
predecessor that finishes in the cycle of the compare does not hold it.

Invalidation, GPU memory and answers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The invalidation pick sends ``m_inval``, and the tracker number goes into an
order queue as deep as the trackers, because acknowledgements come in request
order. The acknowledgement moves the tracker to ``MEMORY``, or to ``ANSWER``
for a MemClaim. AR and AW have a pick each, with the tracker number as the AXI
ID. The W side reads the tracker's line and strobes a burst ahead, so W runs at
one beat a cycle. R and B are always taken, and SLVERR and DECERR are kept as
the tracker's error code. The DAT side reads its two beats into a four-beat
output queue, so MemReadData packets follow each other without a gap.

Recall snapshot
~~~~~~~~~~~~~~~

A MemRead or MemClaim marks its tracker granted when the GRANTED result
arrives. On a snapshot every granted tracker whose line lies in the region,
including one granted in the same cycle, records the recall number, and
``recall_blocked[r]`` is the OR over the trackers that hold recall *r*. The
mark clears when the link port takes the answer (the first beat of
MemReadData). A tracker whose answer is taken in the snapshot cycle is not
marked, so the filter must count that answer among those taken before the
snapshot. A tracker blocks at most one recall, since the recall waits for its
answer before the region can be freed and recalled again.

At ``link_down`` every busy tracker is marked orphaned. It completes the steps
it has started and is freed at the answer step without sending, and an answer
already in an output register or queue is dropped by the link port.

Device agent top
----------------

``rk_device_agent`` connects the link port, the GPU port, the filter, the
handler, the maintenance engine, the GPU memory arbiter and the registers. RSP
packets are routed by opcode: ReadError and WriteDone to the GPU port,
RecallAck and DeviceFlushDone to the filter, and the rest to the protocol
error log. REQ and WRT go to the handler, and SNP out comes from the filter.
The handler alone sends on RSP and DAT. The filter's taken counts therefore
follow its RSP transfers and the first beats of its DAT packets, and the sent
counts follow the RSP and DAT headers of each new flit.

Register block (``rk_agent_regs``)
----------------------------------

One module serves both agents, and ``DEVICE`` picks the map of the
specification (Registers). A top ties the inputs that only the other build
uses to zero, so synthesis removes that logic. ``pready`` is always high, and
the agent top gates it low during reset. The read mux is evaluated in the
setup cycle and registered into ``prdata`` and ``pslverr``.

Counters and snapshots
~~~~~~~~~~~~~~~~~~~~~~

Statistics inputs come from deep logic in the units. Every increment is
therefore registered first and added at the next edge, and no stage has more
than one 32-bit add. An event reported in cycle *t* is staged at edge *t* + 1
and added at *t* + 2, so it is in a read whose setup cycle is *t* + 2 or
later.

A write of ``CNT_CONTROL`` in access cycle *a* acts at the edge that ends it.
SNAPSHOT copies counter plus staged increment into the shadow, so the shadow
holds every event up to cycle *a* - 1. CLEAR loads zero instead of that sum.
The increment of cycle *a* is staged as usual and lands in the new interval.
With both bits set no event is lost or counted twice. For example, take one
event in every cycle from cycle 0, the first after reset. A snapshot and clear
with setup cycle 99 gives a shadow of 100 (events 0 to 99), and a counter read
with setup cycle 102 returns 1 (event 100).

The gauges FILTER_VALID and RECALLS_IN_FLIGHT are the staged inputs.
FILTER_HIGH compares the input itself rather than the staged gauge. It moves
in the same cycle as FILTER_VALID and never reads below it, and a clear loads
it with the input. The snapshot takes each gauge's value after the edge.

Error logs and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~

Interrupt bits and error logs take their events without staging, at the edge
that ends the event's cycle. Only the protocol class can report more than one
error in a cycle, so it alone comes in as a count. Its sources are staged so
that every error of one cycle was taken in the same earlier cycle. The host's
poison events come from the client one cycle after the Comp, when the miss
entry's line has been read by the registered index.

The ring registers drive the engine directly. A RESTART and a pointer clear
are decoded from the APB access cycle. The engine then clears RING_HEAD and
RING_DONE at the same edge at which the block clears RING_TAIL, and a read
that follows sees all three at zero.
