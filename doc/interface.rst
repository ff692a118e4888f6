Rapakivi-C2C interface specification
====================================

Rapakivi-C2C is two agents joined by one cache-line link. The device agent
(``rk_device_agent``) sits on the GPU die and the host agent
(``rk_host_agent``) on the CPU die. This page specifies what is seen at their
ports and registers and on the link between them, closely enough to build a
reference model and tests from it. All widths, field positions, opcodes and
codes named here are defined once in ``rtl/include/rk_defs.vh`` (macro names in
parentheses), and the C register header ``sw/rk_c2c_regs.h`` repeats the
register map for software.

Conventions
-----------

Each agent has one clock (``clk``, 400 MHz target) and one synchronous,
active-low reset (``rst_n``). The two agents' clocks must be
frequency-locked, with the PHY absorbing only the phase between them, because
each agent sends a flit in every cycle of its own clock and the PHY neither
drops nor adds one. Every valid/ready channel follows the AXI rule:
a transfer happens on a rising edge where both are high, a raised valid stays
high with its payload stable until the transfer, and ready may depend on valid
but not the reverse. While ``rst_n`` is low every ready and valid output of
the agent is low, and so are the host agent's fabric credit returns, so no
port accepts or offers a transfer or a credit while the logic behind it is in
reset. Inputs may be offered in the first cycle after reset
ends; they are taken when ready rises. A line is 128 bytes, split into
eight 16-byte sectors numbered from the low address. A sector mask has bit *s*
set for sector *s*. Line addresses are byte addresses shifted right by seven
(45 bits); a region is 1 KB, eight lines.

Device agent ports
------------------

================  ======  =========================================================
port group        dir     purpose
================  ======  =========================================================
``clk, rst_n``    in      core clock, synchronous active-low reset
``s_axi_*``       slave   GPU coherent traffic (AXI4, 512-bit data, 10-bit IDs)
``m_axi_*``       master  GPU memory (GDDR) for host requests and the command ring
``s_lookup_*``    slave   GPU L2 asks whether a GPU-memory line is host-held
``m_inval_*``     master  invalidation of lines or pages in the GPU L1s
``m_phy_*``       out     transmit flits to the PHY
``s_phy_*``       in      receive flits from the PHY
``s_apb_*``       slave   registers
``irq``           out     level interrupt, OR of enabled interrupt status bits
================  ======  =========================================================

GPU AXI4 slave
~~~~~~~~~~~~~~

The slave has the five AXI4 channels with ``s_axi_`` prefixes: AW (``awid``,
``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awlock``, ``awcache``,
``awprot``, ``awvalid``, ``awready``), W (``wdata``, ``wstrb``, ``wlast``,
``wvalid``, ``wready``), B (``bid``, ``bresp``, ``bvalid``, ``bready``), AR (as
AW with ``ar``) and R (``rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``,
``rready``). Addresses are 52 bits, data 512 bits, IDs 10 bits.

A burst is accepted when its burst type is INCR or WRAP, its size is at most
64 bytes, and every byte it covers lies in one 128-byte line. A WRAP burst
must be aligned to its size and have 2, 4, 8 or 16 beats, and its wrap
boundary must lie inside the line. Any other burst (FIXED, size over 64 bytes,
crossing a line) is answered with SLVERR on every beat (R) or on B, without
touching the link, and its W data is taken and dropped. ``awlock``/``arlock``
are ignored (an exclusive access gets OKAY, which tells the master it failed),
as are ``cache`` and ``prot``.

Reads and writes share the 256 MSHRs and the 1,024 waiter slots. A read that
attaches to an open MSHR takes only a waiter slot, and every write takes an
MSHR of its own and a waiter slot.

Intake. AR and AW share one intake, which accepts at most one of the two per
cycle, and only while the free MSHRs and the free waiter slots each outnumber
the reads and writes placed in the three cycles before. A read or write is
placed in the cycle it is accepted, or, when it was accepted behind a rejected
write still waiting for its W data, once the writes ahead of it are placed.
Each holds one MSHR and one waiter slot in reserve for three cycles, even a
read that then attaches to an open MSHR. A retired MSHR counts as free four
or more cycles after it retires, since retired MSHRs become free at up to two
a cycle, and a waiter slot two or more cycles after the last R
beat or the B that it answered. At full intake ``arready`` and ``awready`` are
therefore low while 3 to 6 MSHRs are still unused.

Reads. Each R beat carries the bytes of that beat in their address lanes; the
other lanes are zero. R beats of one ID come in AR order; different IDs are
interleaved freely but a burst's beats are not interleaved with another burst.
A read returns, for its line, the value at one point of that line's write
order (all its bytes come from one copy of the line), which is no older than
the last write to the line whose B was given before the AR was accepted, and
no older than any write to the line whose AW was accepted before that AR (the
write epoch below).

Writes. W beats follow in AW order. Each write becomes one WriteSectors of the
sectors it touches (a sector is touched when any of its strobe bits is set),
with a byte-enable slot when any touched sector is not fully written. A write
with no strobe bit set is sent with ``PARTIAL`` set, ``MASK`` zero and only
the byte-enable slot. Writes never merge with each other or with reads. B of
one ID come in AW order, and a B is given only after the host agent has
reported the write done (WriteDone), at which point every later read of those
bytes from any agent sees it.

R and B rates. Each channel carries one beat a cycle, also while the other is
busy, and an R burst and a B response can end in the same cycle. Reads never
hold a B back, since a WriteDone makes its write ready apart from the answers
of reads, and the GPU port takes a ReadError or a WriteDone from the link in
every cycle, whatever the ReadData answers do.

Ordering on one line. A write's AW closes every read MSHR of its line (write
epoch). A read accepted after that AW holds its request until the write's
WriteDone, so it sees the write. Reads accepted before the AW may return data
from before or after the write. Two writes to one line on different IDs are
performed by the host in the order their AWs were accepted. Reads and writes on
different lines are unordered.

Error answers. A read whose sectors are answered by ReadError gets SLVERR on
every beat, whatever the ``ERR`` code (SLVERR, DECERR, POISON, LINK or
PROTOCOL), and so does every other read attached to that request. A write whose
WriteDone carries a non-zero ``ERR`` gets SLVERR on B. Other reads of the same
MSHR that were served by another request are not affected.

Request granule. ``CONTROL.GRANULE`` (16, 32, 64 or 128 bytes) rounds each read
request outwards to whole granules of the line. Sectors that arrive with no
waiter for them are discarded. A read accepted after a write to ``CONTROL`` has
completed is rounded at the new granule, and one accepted earlier at the old or
the new granule. A request widened by a read, or a follow-up, asks only for the
sectors of that read's granules that its MSHR has not requested yet. While the
granule stays the same, every ReadSectors mask is therefore whole granules.
After a change, a request formed earlier goes out at the old granule, and a
follow-up may cover part of a granule whose other sectors were requested at the
old one. Every mask is whole granules of the smallest granule in force since
its MSHR opened. For example, a read of sector 0 at 16 bytes asks for 0x01, and
once the granule is 32 bytes a read of sector 1 that follows up on the same
MSHR asks for 0x02.

Link down. When the link goes down (peer reset), every read whose request had
been sent or was waiting to be sent gets SLVERR, and so does every write whose
WriteSectors had been sent. A write accepted but not yet sent is held and sent
once the link is up again. Reads accepted while the link is down get SLVERR
without using the link. These SLVERR answers never wait for traffic accepted
after the link is up again to pause. Reads and writes accepted after the link
is up again are served normally, whatever the state of the earlier ones. A read
or write whose answer had already arrived when the link went down may complete
either with OKAY (and its data) or with SLVERR; the order is free. A read
counts as answered once every sector it needs has arrived, also when the
ReadData packet that carried them is cut off by the link down. A request
counts as sent once it is offered to the link port, so a ReadSectors already
offered is never widened and fails at link down. Per-ID order is kept.

Back-pressure. ``arready`` and ``awready`` are low while the rule above leaves
no MSHR or waiter slot. At least four AWs, rejected ones included, are taken
ahead of their W data. Beyond that ``awready`` may stay low until the W data
of earlier writes has been taken. ``arready`` may stay low for a read of a
line that a write taken before it will write, until the W data of earlier
writes has been taken. ``wready`` stays low until the AW of the write that the
next W beat belongs to has been taken, so W data offered ahead of its AW
waits, and it may stay low while accepted writes wait for the link to come up.
Nothing is dropped.

GPU memory AXI4 master
~~~~~~~~~~~~~~~~~~~~~~

``m_axi_*`` has the same channels with 8-bit IDs (``RK_MEM_ID_W``), without
the lock, cache and protection signals. It issues
only full-line INCR bursts of two 64-byte beats (reads), or of two beats with
byte strobes (writes), plus command fetches of the maintenance engine, each a
single 64-byte beat holding two commands. IDs below 0x80 belong to the
host-request handler, one per tracker, and IDs from 0x80 (``RK_MEM_ID_MAINT``)
to the maintenance engine, which only reads. Responses may come in any order
across IDs and in order within one ID. An error response (SLVERR or DECERR)
fails the host request or command fetch that caused it. A host request's
error is logged in the memory error log and a fetch error in the ring error
log (cause 2). The handler and the engine share the master by round robin,
so a command fetch never holds a handler request back by more than one burst.

Filter lookup port
~~~~~~~~~~~~~~~~~~

``s_lookup_valid``, ``s_lookup_ready``, ``s_lookup_line[44:0]``,
``s_lookup_id[7:0]`` ask about one GPU-memory line; ``m_lookup_valid``,
``m_lookup_id``, ``m_lookup_host_held`` answer in request order, with no
back-pressure, at most 8 cycles later (``RK_LOOKUP_LATENCY``). Host-held means the GPU may not cache the
line and must not access it in GPU memory directly: it sends the access through
``s_axi`` instead, and holds every later access to that line until the ``s_axi``
response returns. A line may be cached in the GPU L1s only after a lookup of it
answered not held, and only until an invalidation of it is acknowledged. While
the filter is untrusted after a device-agent reset, every lookup answers
host-held.

A lookup answers host-held when the line's presence bit is set in a valid or
recalling filter entry of its region. A lookup accepted after a host request
has set a line's presence bit (the cycle that request's invalidation is
offered on ``m_inval``, or earlier) answers host-held for that line. A lookup
accepted four or more cycles after the flit carrying the RecallAck that frees
an entry was on ``s_phy_flit`` answers not held for the entry's lines, unless
a later host request set them again. Each RSP header ahead of the RecallAck
in the RSP receive buffer or in its flit adds a cycle to this. For example,
with nothing ahead of it, a RecallAck whose flit is on ``s_phy_flit`` in
cycle 100 frees its lines for every lookup accepted from cycle 104, and
``s_lookup_ready`` is low from cycle 104 through the cycle in which the filter
takes the recall completion (105 at the earliest). A lookup taken while the
filter is untrusted answers host-held even if it is answered after the
filter became trusted.

``s_lookup_ready`` is low in a cycle that the filter pipeline gives to a
recall completion, a host request, a victim pick or a drain step, in the
cycle before the write-back of an operation that changed its set, and while
a RecallAck waits to enter the pipeline. Otherwise lookups are taken one a
cycle. A host request that sets a presence bit or inserts a region therefore takes two
cycles from lookups and one that changes nothing takes one. At one inserting
host request every ten cycles, for example, lookups still run at 0.8 a cycle.
Under host requests offered in every cycle lookups stall for as long as the
stream lasts (an inserting stream runs at one request every two cycles), but
each host request also needs a GDDR access and an invalidation
acknowledgement, so a stream beyond a few per ten cycles is not expected in
practice. A drain takes one cycle in five from lookups while it runs, and
one more for each recall it starts. After a device-agent reset the filter
clears its sets, one a cycle (1,024 cycles at the shipped size). Lookups are
taken during the clear and answer host-held, and host requests wait until it
is over.

Remote filter
~~~~~~~~~~~~~

The filter has ``FILTER_ENTRIES`` entries (8,192 shipped, a parameter of
``rk_device_agent``), eight ways per set, each covering one 1 KB region (set
index from the low bits of the region number) with a presence bit per line.
A MemRead or MemClaim sets its line's presence bit, inserting the region
into the lowest free way of its set if it has no entry. A request that finds
no free way parks (below), and the set recalls its pseudo-LRU victim among the
valid entries that are not recalling. The victim becomes recalling, and a
recall tracker (32) sends Recall for its region with its present lines. An
entry stays recalling, and its lines host-held, until its RecallAck returns,
and only then is its way freed and are its presence bits cleared. The parked
request is replayed after that and inserts its region into the lowest free
way, or parks again if it finds none.

A host request whose region is recalling, or whose set has no free way,
parks and is replayed when a recall of that set completes. This is the retry
of a host request that races a recall. A set has at most one entry
recalling, so a request that parks on a full set starts a recall only if
none is under way in the set. When no recall tracker is free, or other sets
already wait for one, the set waits in a victim queue served by the next
free tracker, so no parked request waits forever. A wake of a set replays
every request whose PARKED result came before it. A MemWrite is never
parked and never inserts. The device sends Recall for a region only after
every answer to a host request that set a presence bit in that region has
left the device in a flit, so the host agent receives those answers first.

The recall keeps this order per channel, because DAT and RSP answers each
leave in the order the link port took them. When the victim is picked, its
recall tracker notes how many DAT answers and how many RSP answers the link
port has taken so far. If answers of the region were still in the handler,
it notes the counts again in the cycle the last of them is taken. The Recall
follows every answer so counted and no answer taken later, so a stream of
answers to other regions never holds it back. An answer leaves the device
when the link layer takes the flit that carries its header, two cycles
before that flit appears on ``m_phy_flit``. Answers lost at a link down
count as gone. The Recall is offered on SNP (the device link port's
``s_snp_valid`` rises with it) no later than the later of two cycles: 3
cycles after the last answer it follows has left, and 5 cycles after the
victim was picked. Each other Recall offered in between, at most 31, and
each cycle in which SNP is offered a Recall but not ready adds one cycle.

After a device-agent reset the filter is empty and untrusted: every lookup
answers host-held until DeviceFlushDone has arrived and the sets have been
cleared (``STATUS.FILTER_TRUSTED``). A DeviceFlushDone while the filter is
trusted changes nothing.
A MemWrite to a line the filter does not cover is performed in any case. It
is logged as a protocol error if the filter is trusted when it takes the
write's lookup. A MemWrite that arrived while the filter was untrusted is
therefore still logged when its lookup comes after the filter became
trusted. After a host-agent reset the filter is kept, and recalls that had
no RecallAck are sent again once the link is up.

Host-request handler
~~~~~~~~~~~~~~~~~~~~

The handler serves MemRead, MemClaim and MemWrite from the host agent with 128
trackers, sixteen of which only a MemWrite may take, so posted writes always
drain. A MemRead or MemClaim waits on REQ while sixteen or fewer trackers are
free. Requests to one line are served in the order the filter grants them,
which is the order the handler takes them from the REQ and WRT receive
channels (a MemWrite is taken with its last beat), and requests to different
lines overlap. A request that parks takes its place when it is granted on
replay, so a MemWrite that arrives while a MemRead or MemClaim of its line is
parked is performed first, and the read returns its data. A MemRead or
MemClaim first sets the line's presence bit in the filter, then invalidates
the line in the GPU L1s (``m_inval`` with size 0) and waits for its
acknowledgement, then reads the line from GPU memory (MemRead) and answers
MemReadData, or answers MemClaimDone. A MemWrite invalidates the line, writes
GPU memory with the byte strobes of its mask and byte enables, and answers
MemWriteDone once the write response has come back. A GPU memory error answers
MemError (MemRead), MemClaimDone cannot fail, and MemWriteDone carries the
error code. At link down every tracker holding a host request finishes its
local work and sends nothing, and a MemWrite whose beats were taken but which
has no tracker yet is dropped like the packets in the receive buffers.

GPU L1 invalidation port
~~~~~~~~~~~~~~~~~~~~~~~~

``m_inval_valid``, ``m_inval_ready``, ``m_inval_line[44:0]``,
``m_inval_size[1:0]`` (0 one line, 1 a 1 KB region, 2 a 4 KB page, 3 a 64 KB
page, address aligned to the size) and ``s_inval_ack`` (one pulse per request,
in request order). The acknowledgement promises that no lookup answered before
the invalidation can still fill the line, that the line is gone from every L1,
and that every GPU write to the line issued before the invalidation has
reached GPU memory.

Command ring
~~~~~~~~~~~~

The driver writes 32-byte commands into a ring in GPU memory and moves the
tail register; the maintenance engine fetches them over ``m_axi``. The ring
holds ``2^RING_SIZE`` commands starting at ``RING_BASE`` (aligned to the ring
size, at least 64 bytes). Command *i* lies at ``RING_BASE + 32i``.
``RING_TAIL`` is the index the driver writes next, ``RING_HEAD`` the next
index the engine fetches and ``RING_DONE`` the next index to complete; all
three count modulo the ring size. The ring is empty when ``RING_DONE``
equals ``RING_TAIL``, and the driver must leave one slot free.

The driver runs on the CPU, so the newest ring line may sit dirty in a CPU
cache. Before fetching a ring line the engine waits until the filter is
trusted, and if the filter holds the line's region it recalls the region
and waits for its RecallAck. The engine may also wait for recalls already
under way. Commands execute one at a time in ring
order. A completed command advances ``RING_DONE`` and, if its ``IRQ`` flag
is set, sets ``IRQ_STATUS.RING_COMPLETE``.

==========  =============  ===========================================================
bytes       field          meaning
==========  =============  ===========================================================
0           ``OPCODE``     1 PAGE_FLUSH, 2 FILTER_DRAIN, 3 FENCE
1 bit 0     ``IRQ``        raise the completion interrupt
2 bits 1:0  ``SIZE``       PAGE_FLUSH page size: 0 4 KB, 1 64 KB
8 to 14     ``ADDR``       PAGE_FLUSH page address, FILTER_DRAIN first byte address
                           (52 bits)
16 to 22    ``LIMIT``      FILTER_DRAIN end of the range, exclusive (53 bits, so
                           the whole space fits)
other                      zero
==========  =============  ===========================================================

PAGE_FLUSH invalidates a page that the GPU caches read-only after a CPU write
faulted on it. From the cycle the command starts, new reads of the page are
held at the coalescer's intake (``arready`` stays low while a read of the
page is offered, and reads of other pages behind it wait too, since AR is in
order). Every open MSHR of the page is marked and closed, including those
opened by reads already in the coalescer's pipeline. When every marked read
has delivered its data, the engine invalidates the page in the GPU L1s
(``m_inval`` with size 2 or 3), completes the command and releases the
held reads. No read of the page accepted before completion can therefore
return after it with data older than the flush, and every read accepted
after completion sees every CPU store made before it was accepted.

FILTER_DRAIN recalls the filter entries whose region lies in
``[ADDR, LIMIT)``, through the normal recall trackers and victim queue. A
``LIMIT`` above 2^52 drains to the top of the address space. The
drain walks the sets of the range once, in order. At its first visit to a
set it notes the ways that hold a valid entry of the range, and it stays on
the set until each of those ways has had its recall started, by the drain or
by a victim pick, or has been freed. A set has at most one recall at a
time, so a set with several such entries recalls them in turn. After the
last set the drain waits for the RecallAck of every recall under way at
that moment, which includes every recall it started or found under way, and
then completes. At completion every region of the range that held an entry
when the command started has been recalled. An entry of the range inserted
after the walk's first visit to its set may remain, so a driver that needs
the range empty must first stop host accesses to it.

The walk sends one step at a time into the filter's pipeline, ahead of every
other operation, so host operations and recall completions cannot hold it
back at any rate. A step takes five cycles, or up to nine when write-backs of
earlier operations hold the set RAM. A step whose set was written in the
three cycles before it decided is repeated once, at most eight cycles later,
and the filter takes no other operation that writes before the repeat. A step
with its repeat therefore takes at most 17 cycles, and the 1,024 sets of the
shipped filter take about 5,100 cycles when nothing else runs. A step leaves
its set, starts a recall and is followed by another, or is repeated because
the set has a recall under way or no recall tracker is free. Each such wait
ends with the completion of a recall, at most one recall latency and one step
later.

Let S be the number of sets walked (the regions of the range, at most the
number of sets), R the number of recalls that complete in the filter while the
drain runs (its own and any other) and L the longest latency among them. A
recall's latency runs from the cycle its tracker is claimed, by a victim pick
or a drain step, to the cycle the filter completes it and frees the way, which
is five cycles or more after its RecallAck arrives. The filter then ends the
drain within 4 + 17S + R(L + 34) + L cycles of taking it. A drain taken while
the filter clears its sets after reset waits for the rest of the clear, up to
one cycle per set, on top of this. For example, a drain of 16 regions at full
size that recalls 16 entries with a longest latency of 40 cycles ends within 4
+ 272 + 16 · 74 + 40 = 1,500 cycles.

Note that R is not bounded by the range alone. While host accesses keep
evicting regions of the set being walked, or keep every recall tracker busy,
the walk also waits for those recalls, so a driver that needs a short drain
must first stop host accesses to the range. FENCE completes when every
earlier command has completed.

A malformed command (unknown opcode, a non-zero reserved bit, a page or
range not aligned to its size or 1 KB, or ``LIMIT`` not above ``ADDR``), or
an error response to a fetch, stops the ring at that command with
``RING_CONTROL.STOPPED`` and ``IRQ_STATUS.RING_ERROR`` set and the command's
index and cause in ``RING_ERROR`` and the ring error log. Writing
``RING_CONTROL.RESTART`` fetches that command again. Clearing
``RING_CONTROL.ENABLE`` stops fetching after the running command completes.
A field that the opcode does not use counts as reserved (``SIZE`` outside
PAGE_FLUSH, ``ADDR`` in FENCE, ``LIMIT`` outside FILTER_DRAIN), and so do the
``SIZE`` values 2 and 3. ``STATUS.RING_BUSY`` is set while a command is being
fetched or run, and ``RING_HEAD`` is one ahead of ``RING_DONE`` only while a
command runs. Only ``RESTART`` clears ``STOPPED``.
A device-agent reset disables the ring and clears its pointers. A host-agent
reset does not stop a running command (a flush still completes).

PHY flit interface
~~~~~~~~~~~~~~~~~~

``m_phy_flit[607:0]`` and ``m_phy_valid`` present one flit per cycle;
``s_phy_flit[607:0]`` and ``s_phy_valid`` receive one. The PHY has no
back-pressure. ``m_phy_valid`` is low only in reset. The PHY may delay flits
by up to ``RK_PHY_MAX_DELAY`` (24) cycles in each direction, keeps their order,
and may corrupt bits, which the CRC finds. Bring-up after a reset is correct
only within this delay bound (Bring-up and link down), and the receive buffers
are sized for it (Channels and credits).

Host agent ports
----------------

================  ======  =========================================================
port group        dir     purpose
================  ======  =========================================================
``clk, rst_n``    in      core clock, synchronous active-low reset
``m_fab_req_*``   out     agent requests to the home (client misses, writebacks, recalls)
``m_fab_rsp_*``   out     snoop responses, completion acknowledgements, proxy answers
``m_fab_dat_*``   out     writeback, snoop and proxy read data
``s_fab_snp_*``   in      snoops from the home
``s_fab_rsp_*``   in      completions from the home
``s_fab_dat_*``   in      fill data and device-range write data from the home
``s_fab_req_*``   in      home requests for GPU memory (device range)
``m_phy_*``       out     transmit flits
``s_phy_*``       in      receive flits
``s_apb_*``       slave   registers
``irq``           out     level interrupt
================  ======  =========================================================

Link
----

A flit is 608 bits: payload ``[511:0]`` in four 16-byte slots (slot *i* at
``[128i+127:128i]``), the 64-bit link word at ``[575:512]`` and a CRC-32 at
``[607:576]``.

Link word
~~~~~~~~~

=====================  ========  ==========================================================
field                  bits      meaning
=====================  ========  ==========================================================
``SEQ``                7:0       sequence number of a sequenced flit; in an idle flit, the next number the sender will use
``KINDS``              19:8      kind of slot *i* at bits ``8+3i``: empty, REQ, WRT, SNP, RSP or DAT header, data
``CRD_REQ..CRD_DAT``   39:20     credits returned for REQ, WRT, SNP, RSP, DAT, 4 bits each
``INIT``               40        INIT flit; payload slot 0 carries initial credits
``JUST_RESET``         41        in an INIT flit: the sender has not yet received an INIT since its reset or link down
``SEQUENCED``          42        the flit carries slots or credit returns and has a sequence number
``ACK_VALID``          43        ``ACK_SEQ`` is valid
``ACK_SEQ``            51:44     last sequence number received good and in order
``REPLAY_REQ``         52        the sender asks for a replay
``REPLAY_SEQ``         60:53     first sequence number to resend
=====================  ========  ==========================================================

Bits 41:0 are the sequenced part and are stored with the payload in the replay
buffer. Bits 63:42 are filled in at each transmission and replay. The slot
kinds are empty (0), REQ header (1), WRT header (2), SNP header (3), RSP header
(4), DAT header (5) and data (6), which is a slot of the data packet in
progress.

CRC
~~~

The CRC is CRC-32 with polynomial ``0x04C11DB7``, initial value all ones, no
reflection and no final inversion, computed over flit bits ``[575:0]`` taken
from bit 575 down to bit 0. It is written to ``[607:576]`` with the CRC's most
significant bit at bit 607. A Python reference takes the 576-bit integer and
shifts it in from the top.

Sequence numbers, acknowledgements and replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flit that carries any non-empty slot or any credit return is sequenced: it
takes the next 8-bit sequence number and is written to the 192-entry replay
buffer. Idle flits carry only the per-transmission fields. At most 192
sequenced flits are unacknowledged; a full replay buffer stops new sequenced
flits.

The receiver expects sequence numbers in order from zero after bring-up. A flit
with a bad CRC is dropped whole. After a bad flit the receiver drops every
sequenced flit until the one it expects arrives, and sends ``REPLAY_REQ`` with
``REPLAY_SEQ`` set to the expected number in its next flit. If that flit has
not arrived ``RK_REPLAY_TIMEOUT`` (256) cycles later, the request is sent
again, and so on. A good idle flit whose ``SEQ`` equals the expected number
also ends the wait, because it shows nothing was lost. When no error is
pending, a sequenced flit whose number is not the expected one is a duplicate
from a replay and is dropped silently.

``ACK_SEQ`` and ``REPLAY_REQ`` are taken from every flit with a good CRC,
including one dropped for its sequence number. An acknowledgement frees every
replay-buffer entry up to and including ``ACK_SEQ``. A replay request frees the
entries before ``REPLAY_SEQ`` and makes the transmitter resend from
``REPLAY_SEQ`` (go-back-N), in order, before any new flit; a second request
during a replay restarts it. After the cycle in which the flit carrying that
second request arrives on ``s_phy_flit``, at most four more flits of the
running replay are sent on ``m_phy_flit`` before the resend from the new
``REPLAY_SEQ`` begins. A request naming the next new number still frees the entries before it, and
neither starts nor stops a replay. An acknowledgement may free entries that a
running replay has not yet resent; the replay carries on from its pointer and
the receiver drops those flits as duplicates, which is safe because no new flit
is written during a replay. A bad flit that arrives while the receiver is
already waiting sends no new request (only the timeout repeats it), and a
request owed but not yet sent is cancelled when the wait ends. An idle flit's
``SEQ`` is the next new number, also during a replay.
Acknowledgement, replay request and CRC are computed when a flit is sent or
resent, so a resent flit carries its original slots and credit returns.

Channels and credits
~~~~~~~~~~~~~~~~~~~~

The link has five channels in each direction, each with its own receive
buffer and credits. Packets of one channel arrive in the order they were sent;
different channels are unordered with each other.

=======  ======================================================  =================  ========
channel  messages                                                credit unit        buffer
=======  ======================================================  =================  ========
REQ      ReadSectors; MemRead, MemClaim                          header             256
WRT      WriteSectors; MemWrite                                  slot               256
SNP      Recall                                                  header             64
RSP      MemClaimDone, MemWriteDone, MemError; ReadError,        header             256
         WriteDone, RecallAck, DeviceFlushDone
DAT      MemReadData; ReadData                                   slot               512
=======  ======================================================  =================  ========

Write packets (WRT) travel apart from answer data (DAT) because a write may
wait for a resource whose release depends on an answer; with both on one
channel a missed WriteSectors could block the MemReadData that the home is
waiting for. Answers always drain: an agent issues a request only while it
holds room for the answer (the coalescer's read data slot per MSHR, the
proxy's answer buffer per tag).

Credits are counted in buffer entries. A header packet takes one entry, and a
data packet one entry per slot, header included (a full line takes nine). A
sender starts a packet only when it has credits for all of its slots. Each credit-return field returns up to 15
entries; larger releases spread over later flits. When credits are to be
returned and no packet is waiting, a credit-only sequenced flit is sent. The
SNP buffer is smaller because at most 32 recalls are outstanding.

A credit spends one loop away from its sender: twice the PHY delay plus up to
16 cycles of link pipeline in the two agents, so 64 cycles at the largest PHY
delay. At four slots per cycle that loop holds 256 entries, which the other
buffers of 256 entries cover exactly. DAT carries the read answers that target
(a) streams, so its buffer must cover the loop at the largest PHY delay with
at least 32 cycles (128 entries) to spare. Its 512 entries last 128 cycles
and leave 64. In a full-line read stream at PHY delays of 24 cycles, the
sender of DAT packets must therefore never hold fewer than 128 DAT credits.

Bring-up and link down
~~~~~~~~~~~~~~~~~~~~~~

After reset an agent sends INIT flits (``INIT`` = 1, not sequenced), with
``JUST_RESET`` = 1 until it has received an INIT from its peer, and with its
receive buffer sizes in payload slot 0 (REQ ``[15:0]``, WRT ``[31:16]``, SNP
``[47:32]``, RSP ``[63:48]``, DAT ``[79:64]``). On a good INIT it loads its
transmit credits from those sizes, sets both sequence counters to zero, ends
any error wait and cancels a replay request that is owed. The
link is up once the agent has received an INIT with ``JUST_RESET`` = 0 or any
good non-INIT flit after having received an INIT. It then stops sending INIT
flits.

For ``RK_LINK_QUIET`` (64) cycles after its reset an agent ignores every flit
it receives. Counting the first cycle with ``rst_n`` high as cycle 0, a flit
that arrives on ``s_phy_flit`` in cycles 0 to 63 changes no bring-up state, is
neither delivered nor acknowledged, and its acknowledgement, replay request and
credits are not taken. A bad CRC in such a flit is no link error either
(``CNT_CRC_ERR``, ``LINK_ERROR`` and the link error log do not see it). The
quiet time is there because the peer may still be sending INITs and sequenced
flits of the session before the reset, and those must not bring the agent up.
The agent sends its first INIT in cycle 1. The peer's flits change three
cycles after that INIT arrives (two register stages to its link state and one
to ``m_phy_flit``), so at the largest PHY delay the last flit the peer sent
before it reacted arrives by cycle 1 + 24 + 2 + 24 = 51, 12 cycles inside the
quiet time. A peer that is in its own quiet time does not react yet, but it
sends only INITs with ``JUST_RESET`` = 1, which hold nothing of an earlier
session. Only the agent that was reset waits. Its peer needs no quiet time,
because every flit behind the reset agent's first INIT belongs to the new
session.

An up link goes down when a good INIT with ``JUST_RESET`` = 1 arrives (the peer
was reset). The agent discards its transmit and replay state and its receive
buffers, pulses ``link_down`` to every unit, and starts bring-up again. While
the link is down the transmit channels take and drop every packet, and the
receive channels offer none, so units need no flush logic of their own. A
sender still finishes a data packet whose first beat was taken, because the
transmit channel drops beats up to the end of a packet caught mid-way. A
receive channel's valid may therefore fall without a transfer in the cycle of
``link_down`` or the cycle after it; the packet it offered is dropped. This is the only exception to
the valid-hold rule inside an agent. A unit that must not lose a packet across
a link down (an unsent write, for example) holds it back while ``link_up`` is
low instead of offering it.

Packets
-------

A packet is a 16-byte header alone (REQ, SNP, RSP) or a header followed by 1 to
9 slots (WRT, DAT): a byte-enable slot when the header's ``PARTIAL`` bit is
set, then the sectors of ``MASK`` in ascending sector order. No slot of
another packet is placed inside a packet, and the next packet starts in the
very next slot, in the same flit or the next. Sources present the beats of a
data packet in consecutive cycles; if a source pauses anyway, the packer sends
the slots it has and marks the rest of the flit empty, and the receiver skips
empty slots inside a packet. A flit is filled when it is built, so the first
new flit after a replay is the one built before the replay began and may
carry empty slots although packets arrived while it waited. The byte-enable slot has bit *b* set when byte *b* of the line is
written; sector *s* carries line bytes ``16s`` to ``16s+15``, byte ``16s`` in
slot bits ``[7:0]``.

Header fields
~~~~~~~~~~~~~

============  =============  ==================================================================
field         bits           meaning
============  =============  ==================================================================
``OPCODE``    4:0            message, below
``ERR``       7:5            status: 0 OK, 1 SLVERR, 2 DECERR, 3 POISON, 4 LINK, 5 PROTOCOL
``MASK``      15:8           sector mask; in a Recall, the lines of the region to recall
``TAG``       27:16          requester's tag (MSHR, proxy tag or recall tracker)
``LINE``      76:32          line address; in a Recall, the region's first line
``PARTIAL``   77             a byte-enable slot follows the header
other         127:78, 31:28  zero
============  =============  ==================================================================

Messages
~~~~~~~~

=========  ======================  =======  ==========================================================
direction  message                 channel  fields and rule
=========  ======================  =======  ==========================================================
to host    ReadSectors 0x01        REQ      TAG = MSHR, LINE, MASK. Exactly one answer.
to host    WriteSectors 0x02       WRT      TAG = MSHR, LINE, MASK, PARTIAL, data
to host    Recall 0x03             SNP      TAG = recall tracker, LINE = region, MASK = lines
to host    MemReadData 0x04        DAT      TAG = proxy tag, MASK = 0xFF, ERR = OK, full line
to host    MemClaimDone 0x05       RSP      TAG, ERR
to host    MemWriteDone 0x06       RSP      TAG, ERR
to host    MemError 0x07           RSP      TAG, ERR: a MemRead that failed, no data
to device  ReadData 0x10           DAT      TAG, MASK = exactly the sectors asked for, data
to device  ReadError 0x11          RSP      TAG, MASK as asked, ERR: the answer to a failed ReadSectors
to device  WriteDone 0x12          RSP      TAG, ERR
to device  RecallAck 0x13          RSP      TAG = recall tracker
to device  DeviceFlushDone 0x14    RSP      after a reset of either agent
to device  MemRead 0x15            REQ      TAG = proxy tag, LINE
to device  MemClaim 0x16           REQ      TAG, LINE: ownership, no data
to device  MemWrite 0x17           WRT      TAG, LINE, MASK, PARTIAL, data
=========  ======================  =======  ==========================================================

Every ReadSectors gets exactly one answer, ReadData or ReadError, carrying
exactly the sectors it asked for, taken from one copy of the line. A device
MSHR may have several ReadSectors outstanding under its tag (the first request
and follow-ups with disjoint masks); their answers may arrive in any order.

Host fabric interface
---------------------

The host fabric is the CPU's MOESI coherence fabric with a home agent that
keeps a directory and serializes each line. The host agent is a caching member
(its client cache) and the memory controller of the device range. Each channel
is a valid-only bus with credits: the sender keeps a credit count per channel,
starts at zero after reset, sends a beat only with a credit, and the receiver
returns one credit per one-cycle pulse of the channel's ``credit`` signal.
Both sides return their buffer's worth of credits after reset, one pulse per
cycle, and no buffer holds more than 255 entries, the most a credit count
holds. The host agent's buffers on ``s_fab_snp``, ``s_fab_rsp`` and ``s_fab_dat``
hold 16 entries each (a data beat is one entry), so it returns 16 credits on
each of them. A channel's beats stay in order; channels are unordered with each
other.

Channels
~~~~~~~~

=================  ===============================================================================
channel            fields (each prefixed by the channel name)
=================  ===============================================================================
``m_fab_req``      ``valid, op[3:0], txn[7:0], line[44:0], mask[7:0], recall``; credits ``credit`` (normal class) and ``recall_credit`` (recall class).
                   ``op`` 1 RdShared, 2 RdUnique, 3 WriteBack, 5 RecallLine (4, Evict, is never sent)
``m_fab_rsp``      ``valid, op[3:0], txn[7:0], line[44:0], state[2:0], data, err[2:0]``; ``credit``.
                   ``op`` 1 SnpResp, 2 CompAck, 3 MemClaimDone, 4 MemWrAccept, 5 MemWrRetired,
                   6 MemError, 7 DevFlushReq. ``state`` 0 I, 1 S, 2 E, 3 O, 4 M.
                   ``err`` as the link header's ``ERR``
``m_fab_dat``      ``valid, kind[3:0], txn[7:0], line[44:0], half, sectors[3:0], dirty[3:0], data[511:0]``; ``credit``.
                   ``kind`` 2 WRITE_BACK, 3 SNP, 4 MEM_READ
``s_fab_snp``      ``valid, op[3:0], txn[7:0], line[44:0]``; ``credit``.
                   ``op`` 1 SnpShared, 2 SnpInvalid
``s_fab_rsp``      ``valid, op[3:0], txn[7:0], state[2:0], mask[7:0], err[2:0]``; ``credit``.
                   ``op`` 1 Comp, 2 WbAck, 3 RecallDone, 4 DevFlushDone. ``state`` and ``err`` as on
                   ``m_fab_rsp``
``s_fab_dat``      ``valid, kind[3:0], txn[7:0], line[44:0], half, sectors[3:0], dirty[3:0], data[511:0]``; ``credit``.
                   ``kind`` 1 FILL, 5 MEM_WRITE
``s_fab_req``      ``valid, op[3:0], txn[7:0], line[44:0], mask[7:0]``; ``credit``.
                   ``op`` 8 MemRd, 9 MemClaim, 0xA MemWr (0xB is reserved)
=================  ===============================================================================

A data beat carries one half of a line (``half`` = 0 for sectors 0 to 3), with
``sectors`` marking the sectors present and ``dirty`` those that are dirty.
A message's data beats follow in half order. Fill data (kind FILL) and
WriteBack data have a beat for each half with a sector of the mask that the
Comp or the WriteBack gives. Snoop data (kind SNP) has no mask to go by, so it
always ends with a half-1 beat, sent with ``sectors`` zero when the agent has
no dirty sector in that half.

Requests from the agent
~~~~~~~~~~~~~~~~~~~~~~~

``txn`` is the agent's tracker number, and the home echoes it. Client MSHRs
use 0x00 to 0x7F (echoed in Comp, fill data and errors), writeback entries
0x80 to 0x9F (WbAck) and recall trackers 0xA0 to 0xBF (RecallDone).

RdShared (``RK_FAB_RD_SHARED``)
    asks for the sectors in ``mask``. The home answers Comp with the agent's
    new line state (S, E or O) and a ``mask`` of the sectors its fill data
    carries (kind FILL), which are at least those asked for.

RdUnique (``RK_FAB_RD_UNIQUE``)
    asks for ownership and for the sectors in ``mask`` (the agent asks for
    every sector that a write only partly covers). Every other cache's copy is
    invalidated. The home answers Comp with state E or M, and its fill data
    carries the sectors of ``mask`` and, in addition, every sector that a
    previous owner held dirty, with ``dirty`` set. A ``mask`` of zero is an
    upgrade.

A GPU write to a line held E or M whose partly written sectors are all valid
sends no request. Otherwise the agent sends one RdUnique whose ``mask`` is
exactly the sectors the write covers only in part, whether the agent holds
them valid or not. A GPU write with no strobe bit set completes with no fabric
traffic.

WriteBack (``RK_FAB_WRITE_BACK``)
    gives up a line with dirty sectors (``mask``), whose data follows as kind
    WRITE_BACK. The home answers WbAck. If a snoop left the agent in I
    before the WriteBack arrived, the home drops the stale data and still
    answers WbAck. A WriteBack that arrives while the home's snoop of its line
    is open is ordered after that snoop, and is stale only if the SnpResp
    leaves the agent in I. For example, a SnpShared answered from the cache
    leaves the line in O, and if the line is evicted while that SnpResp waits
    for an ``m_fab_rsp`` credit, the WriteBack leaves first and carries the
    only dirty copy. The home may send
    WbAck before all of the data has arrived, so the agent keeps the
    writeback entry and its ``txn`` until it has both received WbAck and
    sent the last data beat.

RecallLine (``RK_FAB_RECALL_LINE``, ``recall`` = 1)
    asks the home to remove a device-range line from every host cache,
    writing dirty data back through the proxy. It uses the recall credit
    class and recall trackers, so a full request queue never blocks it. The
    home answers RecallDone once no host cache holds the line and its dirty
    data has been accepted by the proxy. The home does not wait for its own
    outstanding MemRead or MemClaim of the line, because the device may have
    parked it behind the recall. If that transaction already holds data taken
    from a snooped cache, the recall writes the dirty sectors back through the
    proxy as a posted write and drops the taken data, and the transaction gets
    those sectors from its MemRead answer instead.

Clean lines (S, E) are dropped silently; the home then finds them gone when
it snoops.

After Comp and all fill beats have arrived, the agent sends CompAck. The home
sends no snoop of that line to the agent between Comp and CompAck. The agent
may send its next request of the same line before that CompAck; the home
serializes it behind the open transaction. A Comp with
a non-zero ``err`` (for example POISON, for a line lost in a host-agent reset)
carries no fill data and a ``mask`` of zero. The agent leaves the line as it
was, still sends CompAck, and answers with ReadError or an erroring
WriteDone, each carrying the Comp's ``err``, the GPU requests waiting on it
and every request that attaches to the miss entry before its CompAck leaves.

Snoops to the agent
~~~~~~~~~~~~~~~~~~~

SnpShared leaves the agent with a readable copy at most: M becomes O, E becomes
S, O and S stay. RdShared from an agent that holds the line in M or O leaves it
in O. The home may still grant E to a RdShared from an agent that took the
line in E and has since written it, and the agent then keeps the line in M.
SnpInvalid leaves it with nothing. The agent answers every
snoop with SnpResp (``state`` = its new state, ``data`` = 1 when data follows),
sending its dirty sectors as kind SNP data. A snoop may find the line in the
cache, in a client MSHR with sectors in flight, or in the writeback buffer; it
is answered from what the agent holds. A snoop that finds the line only in
the writeback buffer is answered SnpResp with state I and the buffered dirty
sectors, whichever snoop it is. An MSHR that is waiting for its
own Comp remembers the change so that the fill lands in the state the home
gave. A fill never overwrites a sector that the agent holds valid when the
fill arrives, since no write can have happened while the agent held it. A GPU
request waiting on a fill takes its answer from the fill and the sectors the
line held at that moment; a snoop after the fill may change the line but not
that answer.

Home requests for GPU memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

MemRd, MemClaim and MemWr arrive on ``s_fab_req`` (``txn`` is the home's
transaction number, echoed in every answer). A MemWr's data follows on
``s_fab_dat`` as kind MEM_WRITE with the same ``txn``, a beat for each half
that holds a sector of its ``mask``, and writes whole sectors. The home sends
the MEM_WRITE beats of its MemWr requests in the order of the requests,
because a beat whose MemWr has no tag yet holds up every beat behind it on
``s_fab_dat``. The host agent
returns 16 credits on ``s_fab_req`` after reset and one for each request its
device-range proxy takes. The proxy takes one request a cycle while it has a
free tag and forwards it across the link as MemRead, MemClaim or MemWrite
(``MASK`` as the request's, no byte-enable slot), tagged with the proxy tag.
It has 128 tags, as many as the device's host-request trackers, and MemRd
and MemClaim together hold at most 112 of them, so a MemWr always finds a tag
while reads wait at the device behind a recall. A MemRd or MemClaim that finds
no tag waits in a 256-entry queue inside the proxy, behind any read already
waiting there, and its ``s_fab_req`` credit is returned when it enters the
queue. A MemWr takes a tag past the waiting reads. Because the home has no
more than 256 transactions, a MemWr never waits behind reads. A MemWr has at
least one sector in its ``mask``. A request holds its tag until its last
answer to the home has been sent, so the proxy has at most 128 requests on
the link.

=================  ==========================================  ================================
home request       answers to the home                         link
=================  ==========================================  ================================
MemRd              data kind MEM_READ, two beats, all          MemRead, then MemReadData
                   sectors; or MemError (``m_fab_rsp``,        or MemError
                   ``err``)
MemClaim           MemClaimDone (``m_fab_rsp``)                MemClaim, then MemClaimDone
MemWr              MemWrAccept once the data is taken, then    MemWrite, then MemWriteDone
                   MemWrRetired after MemWriteDone (``err``
                   from it)
=================  ==========================================  ================================

Writes are posted: the home may treat a line as written at MemWrAccept, and
the proxy keeps the write until MemWriteDone. MemWrRetired never comes
before the MemWrAccept of the same write. Requests to one line keep their
order end to end: they leave the proxy in the order the home sent them, and a
request that follows a MemWr of its line is sent only after that write has
its MemWriteDone. The one exception is a MemWr that passes a MemRd or
MemClaim of its line waiting for a tag. The read then follows the write and
returns its data, which is what the home needs, since the home only has both
outstanding when a recall writes back data its read had taken. Requests to different lines overlap. The proxy holds room
for every answer it has asked for, so answers from the device are always
taken, and its answers to the home on each of ``m_fab_rsp`` and ``m_fab_dat``
leave in the order their device answers arrived.

A Recall(tag, region, mask) from the device removes the mask's lines from
every host cache. The host agent waits until every proxy answer it received
before the Recall has been delivered to the home, then sends RecallLine for
each line of the mask (recall class, ``txn`` from 0xA0). The home answers
RecallDone for each line. Once every line is done and every proxy write to
those lines accepted before its RecallDone has its MemWriteDone, the host
agent sends RecallAck(tag). Dirty data recalled from host caches therefore
reaches GPU memory before the device reuses the region.

On a host-agent reset the home poisons every line the agent owned and every
device-range line with an unretired posted write. The home answers RdShared
and RdUnique of a poisoned line with an error Comp (POISON) until a CPU store
has rewritten every byte of it, so the GPU request fails with ReadError or an
erroring WriteDone and the GPU write is not performed.

After a device-agent reset the host agent sends DevFlushReq
(``RK_FAB_DEV_FLUSH_REQ`` on ``m_fab_rsp``) once it has delivered the answers
received before the reset. The home removes every device-range line from
every host cache, the client cache included, writing dirty data through the
proxy, and answers DevFlushDone (``RK_FAB_DEV_FLUSH_DONE`` on ``s_fab_rsp``).

Requests that meet
------------------

======================================  ======================================================
case                                    outcome
======================================  ======================================================
GPU read and write to one line          write epoch, see the AXI slave
two reads on one AXI ID                 R in AR order
reads merging into one MSHR             a read attaches to the line's open MSHR when its
                                        sectors lie in the request not yet sent plus
                                        unrequested sectors (which widen it), or all in the
                                        most recent request sent and not yet answered, or
                                        are all unrequested (a follow-up); otherwise the
                                        MSHR closes and a new one opens. A read taken at
                                        AR three or more cycles before the answer's last
                                        flit arrives finds the request unanswered. A read
                                        taken after another read served by that answer
                                        has had an R beat finds it answered. In between,
                                        either outcome is allowed. A request counts as
                                        sent once it is offered to the link port. A read
                                        taken at AR in the four cycles before that may
                                        already find it sent and not widen it, and so may
                                        a read taken from three cycles before the
                                        ReadSectors just ahead of it was offered, while
                                        the link port holds that one. A read taken at AR
                                        in or after the cycle of the last R beat of the
                                        MSHR's last attached read may open a new MSHR
                                        instead of joining
host request and recall of one region   the host request parks and replays after RecallAck
MemWrite and recall of one region       the write is never parked; RecallAck waits for its
                                        MemWriteDone if the home accepted it first
Recall and a proxy answer still in the  RecallLine waits until every answer that arrived
host agent                              before the Recall has been sent to the home
proxy requests of one line              leave in the home's order; one behind a MemWr waits
                                        for its MemWriteDone; a MemWr passes a read that
                                        waits for a tag, and the read returns its data
two host requests on one line           served in the order the filter grants them
recall and a client line in the         the home's snoop is answered from the writeback
writeback buffer                        buffer, the data reaches GPU memory as a proxy write
                                        and the WriteBack is stale
recall and a client miss in flight      the home finishes the miss (Comp, CompAck) first,
                                        then snoops the line out of the client, unless the
                                        miss waits for the home's own MemRead or MemClaim
                                        of the line, which the home does not wait for
                                        (RecallLine)
recall and a CPU request in flight      the home finishes the request first, then recalls,
                                        unless the request waits for the home's own
                                        MemRead or MemClaim of the line, which the home
                                        does not wait for (RecallLine)
snoop and client miss on one line       answered from what is held; the fill keeps the
                                        home's state
snoop and writeback on one line         the snoop is answered from what is held, and the
                                        home orders the WriteBack after it (WriteBack)
page flush and read                     reads of the page are held at the intake from the
                                        flush's start; reads accepted before complete first
two host requests on one filter set     bypassed or stalled in the filter pipeline, never lost
======================================  ======================================================

Reset of one agent alone
------------------------

Either agent may be reset while the other runs. The reset takes the link down
and the survivor retrains as above. A survivor sees its peer's reset when the
peer's first INIT arrives after the reset ends, so traffic to the peer waits
for the whole reset. At link down each agent marks every
tracker that holds a request from its peer as orphaned: it finishes its local
work and sends nothing. The peer's requests still in the receive buffers (REQ,
WRT and SNP) are dropped; answers already received are delivered.

When the host agent is reset, the device fails GPU transactions as the GPU
AXI4 slave's link-down paragraph says (reads get SLVERR until the link is up,
unsent writes are held), keeps its filter and resends outstanding recalls after
bring-up. The client cache's contents and posted writes not yet retired are
lost, and the home poisons those lines. The home must drop the host agent's
fabric requests still open at the reset, DevFlushReq among them, so that no
answer to one arrives after it. It must also zero its credit counts for the
host agent's buffers and drop the beats it has in flight to the agent,
because the agent returns 16 credits on each channel again after the reset.
The agent's own credit counts start at zero, so the home returns its
buffers' worth of credits again. After its reset the host agent clears the
client's sets, one a cycle (512 cycles at the shipped size), and serves
ReadSectors and WriteSectors only once the clear is over.

When the device agent is reset, its filter comes up empty and untrusted. The
GPU memory on ``m_axi`` and the L1 invalidation port are reset with it, so no
response or acknowledgement of a request made before the reset reaches the
device agent afterwards. Lookups accepted before the reset get no answer, so
the GPU's L2 must not wait for them across the reset. The GPU's master on
``s_axi`` must be reset with the device agent, or abandon every transaction
outstanding at the reset, because those get no answer and it would otherwise
take the R of a new read for that of an old one. The host agent resends
after bring-up the proxy requests that had no answer, abandons outstanding
recalls (it sends no RecallAck for them, and a Recall that reuses the tag of
one whose RecallLines are still outstanding waits for their RecallDone,
holding the SNP channel, so the Recalls behind it wait too), and delivers to
the home the answers it received before the reset. An answer counts as received once
the host agent has taken it from its link receive buffer (a MemReadData once
both of its beats are in). An answer still in the receive buffers at link down
is lost with them, and its request is sent again. Only then does it ask the
home to flush every device-range line from the host caches, because a flush
started earlier would miss the lines those answers grant. It sends
DeviceFlushDone once the flush is complete and every proxy write accepted
before that has its MemWriteDone. Lookups then use the filter again. After
several device-agent resets the host agent keeps at most three DevFlushReq
unanswered and sends the next once one is answered, and DeviceFlushDone waits
for the answer to the last. Resets that come while three are unanswered share
the next DevFlushReq. The host agent does the same flush after its own
reset and sends DeviceFlushDone once the link is up, because at power-on the
device's filter is untrusted as well and the host agent cannot tell that from
a reset of its own alone.

Poison lives at the home, not in GPU memory. A posted write lost in a
host-agent reset leaves the line poisoned for CPU accesses, but a GPU read of
that line from GPU memory, once the filter no longer covers it, returns the
data from before the lost write without an error. Software must treat
device-range data that the CPU wrote shortly before a host-agent reset as
lost.

Registers
---------

Both agents have the same APB slave (``s_apb_psel``, ``penable``, ``pwrite``,
``paddr[11:0]``, ``pwdata[31:0]``, ``prdata[31:0]``, ``pready``,
``pslverr``), with zero wait states. ``psel`` must be low while ``rst_n``
is low. A read returns what the register held in
the transfer's setup cycle (``psel`` high, ``penable`` low), and a write takes
effect at the edge that ends its access cycle. An access to an undefined
offset gets ``pslverr``, a read there returns zero and a write changes
nothing. The registers of the other build, its error-log classes included,
are undefined offsets. Writes to read-only registers change nothing and get
no ``pslverr``. Bits not listed read zero, and the interrupt bits of the
other build can be neither set nor enabled.

=======  ========================  ====  ====================================================
offset   name                      type  contents
=======  ========================  ====  ====================================================
0x000    ID                        RO    0x524B4441 device agent, 0x524B4841 host agent
0x004    VERSION                   RO    0x00010000
0x008    CONTROL                   RW    bits 1:0 GRANULE (0 16 B, 1 32 B, 2 64 B, 3 128 B;
                                         reset 0). The host agent keeps it and ignores it.
0x00C    STATUS                    RO    bit 0 LINK_UP, bit 1 FILTER_TRUSTED (device),
                                         bit 2 RING_BUSY (device)
0x010    IRQ_STATUS                W1C   bit 0 LINK_DOWN, 1 LINK_ERROR, 2 PROTOCOL_ERROR,
                                         3 RING_COMPLETE (device), 4 RING_ERROR (device),
                                         5 MEMORY_ERROR, 6 POISON (host)
0x014    IRQ_ENABLE                RW    same bits
0x018    ERROR_LOG                 RO    code of the first protocol error since
                                         PROTOCOL_ERROR was last cleared (0 when none)
0x01C    CNT_CONTROL               WO    bit 0 SNAPSHOT, bit 1 CLEAR (write 1); reads zero
=======  ========================  ====  ====================================================

Interrupts. ``irq`` is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE. LINK_DOWN is set when the link goes down and also once after
reset, when bring-up starts. LINK_ERROR is set by a flit with a bad CRC,
RING_COMPLETE by a completed command with its ``IRQ`` flag, and the other
bits by an error of the error-log class of the same name (RING_ERROR by the
ring class). Writing one to a bit clears it, and an event in the same cycle
leaves it set. A reset sets every register to zero, except where its row
gives another reset value, so IRQ_STATUS after a reset holds only events of
the new session. An event raised in the last cycle before the reset, such as
the completion of a command with its ``IRQ`` flag, is lost with the rest.

Counters. Every counter is 32 bits and counts events since reset or the last
``CNT_CONTROL.CLEAR``, wrapping at 2^32. The gauges (FILTER_VALID and the two
RECALLS_IN_FLIGHT registers) show a present value and are not cleared.
FILTER_HIGH is the highest FILTER_VALID since reset or the last clear, and a
clear restarts it from the present FILTER_VALID. Writing
``CNT_CONTROL.SNAPSHOT`` copies every counter and gauge (offsets 0x040 to
0x0BC) in one cycle to a shadow that reads at the counter's offset plus 0x200
(0x240 to 0x2BC), so software reads a consistent set there. ``CLEAR`` and
``SNAPSHOT`` written together snapshot first, and no event is lost between
the snapshot and the cleared counters. A shadow reads zero until the first
snapshot.

=======  ========================  ===================================================
offset   name                      counts
=======  ========================  ===================================================
0x040    CNT_FLITS_TX              new sequenced flits sent, resends not counted
0x044    CNT_SLOTS_TX              non-empty slots in them
0x048    CNT_DATA_TX               data slots in them (sectors and byte-enable slots)
0x04C    CNT_FLITS_RX              good in-order sequenced flits received
0x050    CNT_CRC_ERR               flits received with a bad CRC
0x054    CNT_REPLAY                replays started
0x058    CNT_IDLE_TX               idle flits sent while the link is up
0x05C    CNT_CYCLES                cycles with the link up
0x060    CNT_SLOTS_RX              non-empty slots received in good in-order flits
0x064    CNT_DATA_RX               data slots among them
=======  ========================  ===================================================

Device agent:

=======  ========================  ===================================================
offset   name                      counts
=======  ========================  ===================================================
0x080    CNT_READS                 AR taken, rejected bursts included
0x084    CNT_READS_MERGED          reads that attached to an MSHR already open
0x088    CNT_FOLLOWUPS             ReadSectors sent by an MSHR after its first
0x08C    CNT_READ_REQS             ReadSectors sent
0x090    CNT_SECTORS_REQ           sectors asked for by ReadSectors
0x094    CNT_SECTORS_RX            sectors received in ReadData
0x098    CNT_SECTORS_DISCARDED     received sectors that no waiter needed
0x09C    CNT_WRITES                AW taken, rejected bursts included
0x0A0    FILTER_VALID              filter entries valid or recalling now
0x0A4    FILTER_HIGH               highest FILTER_VALID since reset or clear
0x0A8    CNT_RECALLS               recalls started
0x0AC    CNT_RECALLS_DONE          RecallAck taken for a recall
0x0B0    RECALLS_IN_FLIGHT         recall trackers busy now
0x0B4    CNT_VICTIM_WAITS          sets put in the victim queue
0x0B8    CNT_HOST_REQS             host requests taken by the handler
0x0BC    CNT_HOST_PARKED           parkings of host requests by the filter (a request
                                   that parks again on replay counts again)
=======  ========================  ===================================================

Host agent:

=======  ========================  ===================================================
offset   name                      counts
=======  ========================  ===================================================
0x080    CNT_CLIENT_HITS           ReadSectors and WriteSectors that hit
0x084    CNT_CLIENT_MISSES         requests that took a miss entry
0x088    CNT_SNOOPS                snoops from the home
0x08C    CNT_WRITEBACKS            dirty victims put in the writeback buffer
0x090    CNT_PROXY_READS           MemRd taken from the home
0x094    CNT_PROXY_CLAIMS          MemClaim taken
0x098    CNT_PROXY_WRITES          MemWr taken
0x09C    CNT_RECALLS_RX            Recall received from the device
0x0A0    CNT_RECALL_LINES          RecallLine sent to the home
0x0A4    HOST_RECALLS_IN_FLIGHT    Recalls taken from the link without RecallAck now.
                                   One abandoned at a device-agent reset counts until
                                   each RecallLine it sent has its RecallDone
0x0A8    CNT_POISON                error Comps with POISON
=======  ========================  ===================================================

The requirements' figures follow from these. Over an interval, link
utilization in the sending direction is CNT_FLITS_TX / CNT_CYCLES (flits
carrying packets) and CNT_SLOTS_TX / (4 CNT_CYCLES) (slots), and data
efficiency is CNT_DATA_TX / CNT_SLOTS_TX. Sector utilization is
(CNT_SECTORS_RX - CNT_SECTORS_DISCARDED) / CNT_SECTORS_RX, the share of
fetched sectors that a GPU read used. The coalescing rate is
CNT_READS_MERGED / CNT_READS, and CNT_READ_REQS / CNT_READS is the link
requests per read.

Command ring registers. The device agent has these at 0x0C0 to 0x0DC. They
are not counters and have no shadow.

=======  ========================  ====  ====================================================
offset   name                      type  contents
=======  ========================  ====  ====================================================
0x0C0    RING_BASE_LO              RW    bits 31:6 of the ring address (bits 5:0 read zero)
0x0C4    RING_BASE_HI              RW    bits 19:0, address bits 51:32
0x0C8    RING_SIZE                 RW    bits 4:0, log2 of the command count (1 to 16,
                                         reset 1)
0x0CC    RING_TAIL                 RW    bits 15:0, next index the driver writes
0x0D0    RING_HEAD                 RO    bits 15:0, next index the engine fetches
0x0D4    RING_DONE                 RO    bits 15:0, next index to complete
0x0D8    RING_CONTROL              RW    bit 0 ENABLE, bit 1 RESTART (write 1, reads zero),
                                         bit 2 STOPPED (RO)
0x0DC    RING_ERROR                RO    bit 31 valid, bits 19:16 cause (1 malformed,
                                         2 fetch error), bits 15:0 index
=======  ========================  ====  ====================================================

Enabling the ring starts fetching at ``RING_DONE``. RING_BASE_LO,
RING_BASE_HI and RING_SIZE can be written only while the ring is idle, that
is with ENABLE clear and ``STATUS.RING_BUSY`` clear. Such a write clears
``RING_HEAD``, ``RING_DONE`` and ``RING_TAIL``. A write while the ring is not
idle, or of a RING_SIZE outside 1 to 16, changes nothing. Only bits 4:0 of
a RING_SIZE write count, so writing 35 sets 3. RING_TAIL keeps
only the index bits below RING_SIZE, so a tail written as 2^RING_SIZE reads
back as zero. RING_ERROR keeps the error that stopped the ring until
``RESTART`` is written, and an error in the same cycle as that write is kept.
``RESTART`` has no effect unless ``STOPPED`` is set.

Error logs. Each class has four registers at 0x100 + 0x10 x class:

=======  ========  ==========================================================
offset   name      contents
=======  ========  ==========================================================
+0x0     CODE      bit 31 valid, bits 7:0 the first error's code. A write
                   clears the class's four registers.
+0x4     ADDR_LO   bits 31:0 of the first error's line address, or its tag,
                   sequence number or ring index
+0x8     ADDR_HI   bits 12:0, line address bits 44:32
+0xC     COUNT     errors after the first, one for each, saturating at
                   2^32 - 1
=======  ========  ==========================================================

=====  ========  =======  ===============================  ==========  ===========================
class  name      build    errors                           code        ADDR_LO, ADDR_HI
=====  ========  =======  ===============================  ==========  ===========================
0      protocol  both     unexpected packets and           5           line or tag, see below
                          requests, below                  (PROTOCOL)
1      link      both     flits with a bad CRC             4 (LINK)    sequence number expected
2      memory    both     device: SLVERR or DECERR from    ``ERR``     line of the host request
                          GPU memory for a host request.   code        or of the proxy request
                          Host: error answers to proxy
                          requests.
3      ring      device   the ring stopped at a command    cause       command index
4      poison    host     error Comps with POISON          3 (POISON)  line of the client miss
                                                                       that the Comp answers
=====  ========  =======  ===============================  ==========  ===========================

A log keeps the first error after reset or the last write to its CODE, and
COUNT adds one for every later error. Several errors of one class in the
same cycle each count, so three protocol errors in one cycle leave an empty
log valid with COUNT at 2, and a valid log's COUNT 3 higher. An error in the
cycle of a write to CODE is logged as the new first error, and the others of
that cycle count after it. A tag, sequence number or index is placed in
ADDR_LO with ADDR_HI zero. Only the protocol class can have more than one
error in a cycle.

Protocol errors are the packets and requests below, with the address that the
log keeps for each. A packet counts when the agent takes it from the link, a
data packet at its last beat, and a MemWrite to an uncovered line when the
filter answers its lookup. Of the errors of one cycle, the log keeps the first
in the order of the table. A packet logged as a protocol error is dropped and
changes nothing else. The one exception is a MemWrite to a line the filter
does not cover (Remote filter).

======  ==================================================  ====================
build   protocol error                                      address kept
======  ==================================================  ====================
device  MemWrite to a line the filter does not cover        the MemWrite's LINE
device  REQ other than MemRead and MemClaim                 header ``LINE``
device  WRT other than MemWrite                             header ``LINE``
device  any SNP                                             header ``LINE``
device  RecallAck whose tag has no Recall outstanding       header ``TAG``
device  RSP other than ReadError, WriteDone, RecallAck      header ``TAG``
        and DeviceFlushDone
host    home request on ``s_fab_req`` other than MemRd,     its ``line``
        MemClaim and MemWr
host    RecallDone with a non-zero ``err``                  its ``line``
host    SNP other than Recall                               header ``LINE``
host    RSP that answers no outstanding MemClaim, MemWrite  header ``TAG``
        or MemRead of its tag, or of another opcode
host    MemReadData that answers no outstanding MemRead     header ``TAG``
        of its tag, or is not two beats of four slots
======  ==================================================  ====================
