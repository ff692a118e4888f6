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
active-low reset (``rst_n``). Every valid/ready channel follows the AXI rule:
a transfer happens on a rising edge where both are high, a raised valid stays
high with its payload stable until the transfer, and ready may depend on valid
but not the reverse. While ``rst_n`` is low every ready and valid output of
the agent is low, so no port accepts or offers a transfer while the logic
behind it is in reset. Inputs may be offered in the first cycle after reset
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

Reads. One AR is accepted per cycle when an MSHR and a waiter slot are free.
Each R beat carries the bytes of that beat in their address lanes; the other
lanes are zero. R beats of one ID come in AR order; different IDs are
interleaved freely but a burst's beats are not interleaved with another burst.
A read returns, for its line, the value at one point of that line's write
order (all its bytes come from one copy of the line), which is no older than
the last write to the line whose B was given before the AR was accepted, and
no older than any write to the line whose AW was accepted before that AR (the
write epoch below).

Writes. One AW is accepted per cycle when a write MSHR is free; W beats follow
in AW order. Each write becomes one WriteSectors of the sectors it touches (a
sector is touched when any of its strobe bits is set), with a byte-enable slot
when any touched sector is not fully written. A write with no strobe bit set
is sent with ``PARTIAL`` set, ``MASK`` zero and only the byte-enable slot. Writes
never merge with each other or with reads. B of one ID come in AW order, and a
B is given only after the host agent has reported the write done (WriteDone),
at which point every later read of those bytes from any agent sees it.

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
either with OKAY (and its data) or with SLVERR; the order is free. A request
counts as sent once it is offered to the link port, so a ReadSectors already
offered is never widened and fails at link down. Per-ID order is kept.

Back-pressure. Full MSHRs or waiter slots hold ``arready``/``awready`` low. At
least four AWs, rejected ones included, are taken ahead of their W data. Beyond
that ``awready`` may stay low until the W data of earlier writes has been
taken. ``arready`` may stay low for a read of a line that a write taken before
it will write, until the W data of earlier writes has been taken. ``wready``
stays low until the AW of the write that the next W beat belongs to has been
taken, so W data offered ahead of its AW waits, and it may stay low while
accepted writes wait for the link to come up. Nothing is dropped.

GPU memory AXI4 master
~~~~~~~~~~~~~~~~~~~~~~

``m_axi_*`` has the same channels with 8-bit IDs (``RK_MEM_ID_W``), without
the lock, cache and protection signals. It issues
only full-line INCR bursts of two 64-byte beats (reads), or of two beats with
byte strobes (writes), plus 32-byte command fetches of the maintenance engine.
Responses may come in any order across IDs.

Filter lookup port
~~~~~~~~~~~~~~~~~~

``s_lookup_valid``, ``s_lookup_ready``, ``s_lookup_line[44:0]``,
``s_lookup_id[7:0]`` ask about one GPU-memory line; ``m_lookup_valid``,
``m_lookup_id``, ``m_lookup_host_held`` answer in request order, with no
back-pressure, at most 8 cycles later. Host-held means the GPU may not cache the
line and must not access it in GPU memory directly: it sends the access through
``s_axi`` instead, and holds every later access to that line until the ``s_axi``
response returns. A line may be cached in the GPU L1s only after a lookup of it
answered not held, and only until an invalidation of it is acknowledged. While
the filter is untrusted after a device-agent reset, every lookup answers
host-held. Until the remote filter is built, every lookup answers host-held.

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

The driver writes 32-byte commands (page flush, filter drain, fence) into a
ring in GPU memory and moves the tail register; the maintenance engine fetches
them over ``m_axi``. The driver runs on the CPU, so the newest ring line may
sit dirty in a CPU cache. Before fetching a ring line that the filter reports
host-held, the engine therefore recalls its region and waits for RecallAck,
and while the filter is untrusted after a device-agent reset it first waits
for DeviceFlushDone. The maintenance engine is not in this release.

PHY flit interface
~~~~~~~~~~~~~~~~~~

``m_phy_flit[607:0]`` and ``m_phy_valid`` present one flit per cycle;
``s_phy_flit[607:0]`` and ``s_phy_valid`` receive one. The PHY has no
back-pressure. ``m_phy_valid`` is low only in reset. The PHY may delay flits
by up to ``RK_PHY_MAX_DELAY`` (24) cycles in each direction, keeps their order,
and may corrupt bits, which the CRC finds.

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
during a replay restarts it. A request naming the next new number still frees the entries before it, and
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
DAT      MemReadData; ReadData                                   slot               256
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
buffers cover the credit loop at full rate: at four slots per cycle, 256
entries last 64 cycles, which covers twice the largest PHY delay (48 cycles)
plus 16 cycles of link pipeline in the two agents. The SNP buffer is smaller
because at most 32 recalls are outstanding.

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

An up link goes down when a good INIT with ``JUST_RESET`` = 1 arrives (the peer
was reset). The agent discards its transmit and replay state and its receive
buffers, pulses ``link_down`` to every unit, and starts bring-up again. While
the link is down the transmit channels take and drop every packet, and the
receive channels offer none, so units need no flush logic of their own. A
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
to device  DeviceFlushDone 0x14    RSP      after a device-agent reset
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
cycle. The host agent's buffers on ``s_fab_snp``, ``s_fab_rsp`` and ``s_fab_dat``
hold 16 entries each (a data beat is one entry), so it returns 16 credits on
each of them. A channel's beats stay in order; channels are unordered with each
other.

Channels
~~~~~~~~

=================  ===============================================================================
channel            fields (each prefixed by the channel name)
=================  ===============================================================================
``m_fab_req``      ``valid, op[3:0], txn[7:0], line[44:0], mask[7:0], recall``; credits ``credit`` (normal class) and ``recall_credit`` (recall class)
``m_fab_rsp``      ``valid, op[3:0], txn[7:0], line[44:0], state[2:0], data, err[2:0]``; ``credit``
``m_fab_dat``      ``valid, kind[3:0], txn[7:0], line[44:0], half, sectors[3:0], dirty[3:0], data[511:0]``; ``credit``
``s_fab_snp``      ``valid, op[3:0], txn[7:0], line[44:0]``; ``credit``
``s_fab_rsp``      ``valid, op[3:0], txn[7:0], state[2:0], mask[7:0], err[2:0]``; ``credit``
``s_fab_dat``      ``valid, kind[3:0], txn[7:0], line[44:0], half, sectors[3:0], dirty[3:0], data[511:0]``; ``credit``
``s_fab_req``      ``valid, op[3:0], txn[7:0], line[44:0], mask[7:0]``; ``credit``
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

``txn`` is the agent's tracker number (client MSHR or writeback entry or
recall tracker); the home echoes it.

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
    WRITE_BACK. The home answers WbAck. If a snoop took the line first, the
    home drops the stale data and still answers WbAck. The home may send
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
was, still sends CompAck, and answers the GPU requests waiting on it with
ReadError or an erroring WriteDone, each carrying the Comp's ``err``.

Snoops to the agent
~~~~~~~~~~~~~~~~~~~

SnpShared leaves the agent with a readable copy at most: M becomes O, E becomes
S, O and S stay. RdShared from an agent that holds the line in M or O leaves it
in O. SnpInvalid leaves it with nothing. The agent answers every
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
that answer. (The client reaches this by answering from the cache in the step
that completes the fill, or, when a snoop got there first, by missing again
and answering from the new copy.)

Home requests for GPU memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

MemRd, MemClaim and MemWr (data as kind MEM_WRITE) arrive on ``s_fab_req``.
The proxy forwards them across the link as MemRead, MemClaim and MemWrite. It
answers MemRd with data (kind MEM_READ), MemClaim with MemClaimDone, and a
MemWr with MemWrAccept as soon as it has taken the data (a posted write), then
with MemWrRetired after MemWriteDone. A failure is answered MemError. On a
host-agent reset the home poisons every line the agent owned and every
device-range line with an unretired posted write. The home answers RdShared
and RdUnique of a poisoned line with an error Comp (POISON) until a CPU store
has rewritten every byte of it, so the GPU request fails with ReadError or an
erroring WriteDone and the GPU write is not performed.

Until the device-range proxy and the recall path are built, the host agent
returns no credits on ``s_fab_req`` and sends no RecallLine.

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
                                        MSHR closes and a new one opens
host request and recall of one region   the host request parks and replays after RecallAck
snoop and client miss on one line       answered from what is held; the fill keeps the
                                        home's state
snoop and writeback on one line         answered from the writeback buffer; the WriteBack is
                                        then stale and dropped by the home
page flush and read                     reads of the page are held at the intake from the
                                        flush's start; reads accepted before complete first
two host requests on one filter set     bypassed or stalled in the filter pipeline, never lost
======================================  ======================================================

Reset of one agent alone
------------------------

Either agent may be reset while the other runs. The reset takes the link down
and the survivor retrains as above. At link down each agent marks every
tracker that holds a request from its peer as orphaned: it finishes its local
work and sends nothing. The peer's requests still in the receive buffers (REQ,
WRT and SNP) are dropped; answers already received are delivered.

When the host agent is reset, the device fails GPU transactions as the GPU
AXI4 slave's link-down paragraph says (reads get SLVERR until the link is up,
unsent writes are held), keeps its filter and resends outstanding recalls after
bring-up. The client cache's contents and posted writes not yet retired are
lost, and the home poisons those lines.

When the device agent is reset, its filter comes up empty and untrusted. The
host agent resends after bring-up the proxy requests that had no answer,
abandons outstanding recalls, and delivers to the home the answers it received
before the reset. Only then does it ask the home to flush every device-range
line from the host caches, because a flush started earlier would miss the
lines those answers grant. It sends DeviceFlushDone once the flush is complete
and every proxy write accepted before that has its MemWriteDone. Lookups then
use the filter again.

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
``pslverr``), with zero wait states. Reads of undefined offsets return zero and
``pslverr``. A read returns what the register held in the transfer's setup
cycle (``psel`` high, ``penable`` low), and a write takes effect at the edge
that ends its access cycle.

=======  =================  ====  =========================================================
offset   name               type  contents
=======  =================  ====  =========================================================
0x000    ID                 RO    0x524B4441 device agent, 0x524B4841 host agent
0x004    VERSION            RO    0x00010000
0x008    CONTROL            RW    bits 1:0 GRANULE (device: 0 16 B, 1 32 B, 2 64 B, 3 128 B;
                                  reset 0)
0x00C    STATUS             RO    bit 0 LINK_UP, bit 1 FILTER_TRUSTED (device)
0x010    IRQ_STATUS         W1C   bit 0 LINK_DOWN, bit 1 LINK_ERROR, bit 2 PROTOCOL_ERROR
0x014    IRQ_ENABLE         RW    same bits
0x018    ERROR_LOG          RO    code of the first error since PROTOCOL_ERROR was last cleared
                                  (0 when none)
0x040    CNT_FLITS_TX       RO    new sequenced flits sent, resends not counted (wraps)
0x044    CNT_SLOTS_TX       RO    non-empty slots sent
0x048    CNT_DATA_TX        RO    data slots sent
0x04C    CNT_FLITS_RX       RO    good in-order sequenced flits received (idle flits not counted)
0x050    CNT_CRC_ERR        RO    flits received with a bad CRC
0x054    CNT_REPLAY         RO    replays started
=======  =================  ====  =========================================================
