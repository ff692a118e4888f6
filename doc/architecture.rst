Rapakivi-C2C architecture
=========================

Rapakivi-C2C is two agents joined by one cache-line link. The device agent sits
on the GPU die. It takes the GPU's coherent reads and writes on an AXI4 slave,
coalesces reads into per-line MSHRs, sends them across the link as sector
requests and returns the answers on R and B. The host agent sits on the CPU die.
Its client cache is a member of the CPU's MOESI fabric and allocates only for
GPU requests, so GPU reads of CPU memory hit on the CPU side of the link
whenever they can. The host agent's device-range proxy carries the CPU's
accesses to GPU memory across the link, where the device's host-request
handler serves them from GPU memory. The remote filter records every
GPU-memory line a host cache may hold, so the GPU caches only the lines it
does not, and it recalls lines from the host caches when it needs room. The
maintenance engine runs the driver's page flushes, filter drains and fences
from a command ring in GPU memory.

A GPU read of CPU memory goes like this. The coalescer finds or opens the
line's MSHR and attaches a waiter, and the packer puts a ReadSectors header
(one 16-byte slot) into the next flit. On the host side the unpacker hands the
header to the client, which looks the line up. On a hit it reads the sectors
from the data banks and sends ReadData: a header and one slot per sector,
packed into flits back to back with whatever else is waiting. The distributor
writes the sectors into the MSHR's line slot, marks the waiters whose sectors
are all in, and returns each one on R when it is the oldest of its AXI ID. On a
miss the client sends RdShared to the home and answers once the fill is in.

Clocks, resets and memories
---------------------------

Each agent has one clock (400 MHz at the ASAP7 slow corner) and one
synchronous active-low reset, and APB runs on that clock, so there is no clock
crossing inside an agent; the PHY owns the crossing between the dies. Every RAM
is an instance of ``rk_ram_sp`` or ``rk_ram_1r1w``, whose simulation model is a
plain array and which maps arrays over 4,096 bits to the platform's RAM macros
in synthesis (``tools/README.rst`` lists the tiling). Tables that must answer in
one cycle, such as MSHR line compares and per-ID list tails, are flops.

Budgets
-------

========================================  =================  ==================================
item                                      figure             basis
========================================  =================  ==================================
link payload                              64 B a cycle       512-bit flit at 400 MHz
full-line answer                          9 slots            header and eight sectors
lines in flight for 90 % at 320 cycles    about 128          320 / 2.25 flits a line
DAT credit loop                           128 cycles         512 slots at 4 a cycle; a credit
                                                             comes back 61 to 63 cycles after
                                                             use at PHY delays of 24
client-cache hit                          12 cycles          request flit in to first data
                                                             flit out at the host PHY
logic per stage                           about two 32-bit   1.1 ns an add at the slow corner
                                          adds
========================================  =================  ==================================


Unit boundaries
---------------

The units talk over valid/ready channels (AXI rules, see the interface
specification). Two packet channel shapes are used everywhere between the link
port and the agents' units.

Header channel
    ``valid``, ``ready``, ``header[127:0]``: one packet header per transfer
    (REQ, SNP and RSP packets).

Data channel
    ``valid``, ``ready``, ``header[127:0]``, ``data[511:0]``, ``count[2:0]``,
    ``last``: one data packet as beats of up to four slots. Slot *j* of a beat
    is ``data[128j+127:128j]`` for *j* below ``count`` (1 to 4). The slots are
    those after the header, in packet order (byte-enable slot first when
    ``PARTIAL`` is set, then the sectors of ``MASK`` in ascending order), four
    to a beat except the last. ``header`` holds the packet's header, unchanged
    on every beat. ``last`` marks the final beat. A full line is two beats.

Link port (``rk_link_port``, units 1 and 2)
    ``clk``, ``rst_n``; PHY ``m_phy_flit``, ``m_phy_valid``, ``s_phy_flit``,
    ``s_phy_valid``; transmit header channels ``s_req_*``, ``s_snp_*``,
    ``s_rsp_*``; transmit data channels ``s_wrt_*``, ``s_dat_*``; receive
    header channels ``m_req_*``, ``m_snp_*``, ``m_rsp_*``; receive data
    channels ``m_wrt_*``, ``m_dat_*``; ``link_up`` (level) and ``link_down``
    (one-cycle pulse when an up link goes down, or at the end of reset);
    statistics pulses ``stat_flit_tx``, ``stat_slots_tx[2:0]``,
    ``stat_data_slots_tx[2:0]``, ``stat_flit_rx``, ``stat_crc_error`` with
    ``stat_crc_seq[7:0]`` (the sequence number the receiver expected),
    ``stat_replay``. Parameters ``REQ_RX_DEPTH``, ``WRT_RX_DEPTH``,
    ``SNP_RX_DEPTH``, ``RSP_RX_DEPTH``, ``DAT_RX_DEPTH``, ``REPLAY_DEPTH`` with
    the defaults in the shared definitions.

    Inside it, the link layer (``rk_link``) and the packer (``rk_packer``) and
    unpacker (``rk_unpacker``) meet at these signals:

    ================================  =========================================================
    signal                            meaning
    ================================  =========================================================
    ``flit_tx_valid/ready``           packer offers a flit's slots; ready when the link can
                                      send a new sequenced flit (up, not replaying, buffer
                                      not full)
    ``flit_tx_payload[511:0]``        the four slots
    ``flit_tx_kinds[11:0]``           kind of each slot
    ``rx_flit_valid``                 a good, in-order sequenced flit (no back-pressure)
    ``rx_flit_payload[511:0]``        its slots
    ``rx_flit_kinds[11:0]``           kind of each slot
    ``rx_credit_valid``               with ``rx_flit_valid``: returned credits
    ``rx_credit_return[19:0]``        four bits per channel, channel *c* at ``[4c+3:4c]``
    ``rx_credit_init``                pulse: a good INIT arrived
    ``rx_credit_init_value[79:0]``    the peer's buffer sizes, 16 bits per channel
    ``rx_release[14:0]``              receive-buffer entries freed this cycle, three bits per
                                      channel (0 to 4), for the link to return as credits
    ================================  =========================================================

    Channel numbers are REQ 0, WRT 1, SNP 2, RSP 3, DAT 4.

GPU port (``rk_gpu_port``, units 3 and 4)
    ``clk``, ``rst_n``; the GPU AXI4 slave ``s_axi_*``; ``m_req_*``
    (ReadSectors out, header channel); ``m_wrt_*`` (WriteSectors out, data
    channel); ``s_dat_*`` (ReadData in, data channel); ``s_rsp_*`` (ReadError
    and WriteDone in, header channel; the top routes other RSP opcodes
    elsewhere); ``link_up``, ``link_down``; ``cfg_granule[1:0]``; the page
    flush port below; statistics pulses ``stat_read``, ``stat_read_merged``,
    ``stat_followup``, ``stat_write``, ``stat_sectors_discarded[3:0]`` and
    ``mshr_count[8:0]``, given under Request coalescer, Statistics. The
    coalescer and the distributor inside it meet at the signals of Inside the
    GPU port.

Client (``rk_client``, units 8 and 9)
    ``clk``, ``rst_n``; ``link_up``, ``link_down``; ``s_req_*`` (ReadSectors
    in, header channel); ``s_wrt_*`` (WriteSectors in, data channel);
    ``m_dat_*`` (ReadData out, data channel); ``m_rsp_*`` (ReadError and
    WriteDone out, header channel); towards the fabric port, valid/ready
    versions of the fabric channels: ``m_creq_*`` (``op``, ``txn``, ``line``,
    ``mask``), ``m_crsp_*`` (``op``, ``txn``, ``line``, ``state``, ``data``,
    ``err``), ``m_cdat_*`` (``kind``, ``txn``, ``line``, ``half``,
    ``sectors``, ``dirty``, ``data``), ``s_csnp_*`` (``op``, ``txn``,
    ``line``), ``s_crsp_*`` (``op``, ``txn``, ``state``, ``mask``, ``err``),
    ``s_cdat_*`` (``kind``, ``txn``, ``line``, ``half``, ``sectors``,
    ``dirty``, ``data``); statistics pulses ``stat_hit``, ``stat_miss``,
    ``stat_snoop``, ``stat_writeback``. Parameters ``CACHE_BYTES`` (524288 full
    size, 65536 for layout), ``MSHRS`` (128) and ``WRITEBACK_ENTRIES`` (32).
    The host agent (``rk_host_agent``) takes every host-side table size as a
    parameter with the specification's value as default and passes it down
    by name: ``CACHE_BYTES``, ``CLIENT_MSHRS`` and ``WRITEBACK_ENTRIES`` to
    the client, ``REPLAY_DEPTH`` and the five receive buffer depths
    (``REQ_RX_DEPTH`` to ``DAT_RX_DEPTH``) to the link port, and
    ``FAB_SNP_DEPTH``, ``FAB_RSP_DEPTH`` and ``FAB_DAT_DEPTH`` (16 each) to
    the fabric port. The defines of ``rk_defs.vh`` are the defaults. Miss and
    writeback indices keep their full widths, so ``CLIENT_MSHRS`` may be at
    most 128 and ``WRITEBACK_ENTRIES`` at most 32, the fabric txn numbers set
    aside for them.

Fabric port (``rk_fabric_port``, unit 10)
    The client-side streams above (mirrored: ``s_creq_*``, ``s_crsp_*``,
    ``s_cdat_*``, ``m_csnp_*``, ``m_crsp_*``, ``m_cdat_*``) on one side and
    the host agent's credit-based fabric ports on the other. It owns the
    credit counters of every channel and the recall class, and buffers inbound
    beats up to the credits it returns.

Remote filter (``rk_filter``, unit 5, with the recall trackers)
    Parameters ``ENTRIES`` (8,192), ``HOST_TRACKERS`` (128),
    ``RECALL_TRACKERS`` (32). ``clk``, ``rst_n``, ``link_up``, ``link_down``.
    The lookup port of the top (``s_lookup_*``, ``m_lookup_*``) connects
    straight to it. Towards the other units:

    ============================================  ====  ==================================================
    signal                                        dir   meaning
    ============================================  ====  ==================================================
    ``s_hop_valid/ready, tracker[6:0],``          in    a host operation: insert (MemRead, MemClaim) or,
    ``line[44:0], write``                               with ``write``, a coverage check (MemWrite)
    ``m_hop_valid, tracker, result[1:0]``         out   exactly one result per operation, in operation
                                                        order: GRANTED (presence set or line covered),
                                                        PARKED, UNCOVERED (MemWrite while trusted only)
    ``m_wake_valid, m_wake_set``                  out   a recall of that set completed: every tracker
                                                        parked on the set offers its operation again
    ``m_snap_valid, recall[4:0], region[41:0]``   out   recall tracker ``recall`` took ``region`` as its
                                                        victim
    ``s_recall_blocked[31:0]``                    in    bit *r*: a handler tracker granted in recall
                                                        *r*'s region (granted before or in the cycle of
                                                        ``m_snap_valid``) has not yet handed its answer
                                                        to the link port; high from the cycle after
                                                        ``m_snap_valid``
    ``tx_dat_taken``, ``tx_rsp_taken``            in    a DAT or RSP answer packet taken by the link port
                                                        this cycle (a data packet counts at its first
                                                        beat)
    ``tx_dat_sent[2:0]``, ``tx_rsp_sent[2:0]``    in    DAT and RSP headers in the new flit sent this
                                                        cycle (from ``stat_tx_headers``)
    ``m_recall_valid/ready, header[127:0]``       out   Recall on SNP, offered only once the tracker is
                                                        unblocked and, on each channel, every answer
                                                        taken before that has been sent in a flit
    ``s_recall_ack_valid, tag[4:0]``              in    RecallAck, always taken
    ``s_flush_done_valid``                        in    DeviceFlushDone, always taken
    ``s_drain_valid/ready, first[41:0],``         in    maintenance: recall every entry whose region is
    ``limit[42:0]``                                     in [first, limit)
    ``m_drain_done``                              out   pulse: the walk is over and every recall under
                                                        way at its end has been freed
    ``filter_trusted``                            out   level
    ``filter_valid_count[13:0]``,                 out   statistics: entries valid or recalling, busy
    ``recalls_in_flight[5:0]``, pulses                  recall trackers; pulses for a recall started,
    ``stat_recall``, ``stat_recall_done``,              a RecallAck taken, a set queued for a tracker, a
    ``stat_victim_wait``, ``stat_parked``               PARKED result
    ``evt_protocol_error``                        out   pulse: RecallAck with no recall outstanding
    ============================================  ====  ==================================================

    The set of a line is bits ``[3 +: log2(ENTRIES/8)]`` of the line address
    (the low bits of its region number), and ``m_wake_set`` has that width.
    Parked operations are held by the handler, not the filter.

Host-request handler (``rk_host_handler``, unit 6)
    Parameters ``TRACKERS`` (128), ``WRITE_TRACKERS`` (16),
    ``FILTER_ENTRIES``. ``clk``, ``rst_n``, ``link_up``, ``link_down``;
    ``s_req_*`` (MemRead and MemClaim from the REQ receive channel, header
    channel), ``s_wrt_*`` (MemWrite, data channel), ``m_dat_*`` (MemReadData,
    data channel), ``m_rsp_*`` (MemClaimDone, MemWriteDone, MemError, header
    channel); the filter signals above, mirrored (``m_hop_*``, ``s_hop_*``
    result, ``s_wake_*``, ``s_snap_*``, ``m_recall_blocked``); an AXI4 master
    ``m_axi_*`` with IDs below 0x80 and a line invalidation master
    ``m_inval_*`` with ``s_inval_ack``, both to the GPU memory arbiter;
    statistics pulse ``stat_host_req``; error pulses ``evt_memory_error``
    with ``evt_memory_code`` and ``evt_memory_line``, and
    ``evt_protocol_error`` (MemWrite UNCOVERED, unexpected opcode) with
    ``evt_protocol_line``.

Maintenance engine (``rk_maint``, unit 7)
    ``clk``, ``rst_n``, ``link_up`` and the signals in the table of its
    section.

GPU memory arbiter (``rk_mem_arb``)
    Shares ``m_axi`` and ``m_inval`` between the handler and the engine (see
    its section).

Page flush port of the GPU port (``rk_gpu_port``)
    ``s_flush_valid/ready``, ``s_flush_line[44:0]`` (first line of the page),
    ``s_flush_size`` (0 4 KB, 1 64 KB) start a flush, ``m_flush_drained``
    (level) says every marked read has delivered its data, and
    ``s_flush_release`` (pulse) ends the flush (Request coalescer, Page
    flush).

Device-range proxy and recall path (``rk_proxy``, units 10 and 11)
    In the host agent, behind ``s_fab_req`` (with ``s_fab_req_credit``) and
    inbound MEM_WRITE data, which the fabric port hands over by kind. It
    sends MemRead and MemClaim on the link's REQ channel and MemWrite on WRT,
    takes every DAT and RSP packet from the device (MemReadData,
    MemClaimDone, MemWriteDone, MemError) and SNP (Recall), and answers the
    home through the fabric port's outbound response and data channels,
    which it shares with the client by round robin. It drives the fabric
    port's recall ports (``s_recall_*``, ``m_recall_done_*``,
    ``m_flush_done_valid``) and sends RecallAck and DeviceFlushDone on the
    link's RSP channel, shared with the client's ReadError and WriteDone. It
    counts DAT and RSP headers received (``stat_rx_headers``) to know which
    answers arrived before a Recall. The fabric port hands over MEM_WRITE
    beats on ``m_pwdat_*`` and takes the proxy's answers on ``s_prsp_*`` and
    ``s_pdat_*``. Its statistics and error pulses are listed under
    Statistics in its section, with ``evt_protocol_error`` beside them.

Registers (``rk_agent_regs``, unit 12)
    Parameters ``DEVICE`` (1 for the device map, 0 for the host map) and
    ``FILTER_COUNT_W`` (14). ``clk``, ``rst_n``, the top's APB slave
    ``s_apb_*`` and ``irq``. A top ties the inputs that only the other build
    uses to zero and leaves that build's outputs open. Statistics inputs give
    this cycle's count (zero when nothing happened), and ``evt_`` inputs are
    one-cycle pulses whose fields are valid in that cycle. At most one error
    of a class can be reported per cycle, so a top that has two sources for a
    class picks one (errors of one class in one cycle count once).

    ============================================  ====  =======  ============================================
    signal                                        dir   build    from, to and meaning
    ============================================  ====  =======  ============================================
    ``cfg_granule[1:0]``                          out   both     ``CONTROL.GRANULE``, to the GPU port
    ``link_up``, ``evt_link_down``                in    both     link port ``link_up``, ``link_down``
    ``stat_flit_tx``, ``stat_slots_tx[2:0]``,     in    both     link port statistics of the same names
    ``stat_data_slots_tx[2:0]``,
    ``stat_flit_rx``, ``stat_crc_error``,
    ``stat_replay``, ``stat_idle_tx``,
    ``stat_slots_rx[2:0]``,
    ``stat_data_slots_rx[2:0]``
    ``stat_crc_seq[7:0]``                         in    both     with ``stat_crc_error``: the sequence number
                                                                 the receiver expects (link error log)
    ``recalls_in_flight[5:0]``                    in    both     busy recall trackers (device: filter;
                                                                 host: Recalls without RecallAck, proxy)
    ``evt_protocol_count[2:0]``,                  in    both     protocol error log and
    ``evt_protocol_code[2:0]``,                                  ``IRQ_STATUS.PROTOCOL_ERROR``: errors of
    ``evt_protocol_addr[44:0]``                                  the cycle, ``ERR`` code and the line or tag
                                                                 of the first (device: top; host: proxy)
    ``evt_memory_error``,                         in    both     memory error log and ``MEMORY_ERROR``
    ``evt_memory_code[2:0]``,                                    (device: handler; host: proxy)
    ``evt_memory_line[44:0]``
    ``filter_trusted``, ``ring_busy``             in    device   ``STATUS`` bits
    ``stat_read``, ``stat_read_merged``,          in    device   GPU port statistics of the same names
    ``stat_followup``, ``stat_write``,
    ``stat_sectors_discarded[3:0]``
    ``stat_read_req``, ``stat_sectors_req[3:0]``  in    device   a ReadSectors taken by the link port, and
                                                                 its sector count (top)
    ``stat_sectors_rx[3:0]``                      in    device   sectors of ReadData taken from the link
                                                                 port (top)
    ``filter_valid_count[13:0]``,                 in    device   filter statistics (``stat_parked`` from the
    ``stat_recall``, ``stat_recall_done``,                       filter's PARKED results)
    ``stat_victim_wait``, ``stat_parked``
    ``stat_host_req``                             in    device   handler
    ``cfg_ring_base[51:0]``,                      out   device   ring registers, to the maintenance engine
    ``cfg_ring_log_size[4:0]``,
    ``cfg_ring_tail[15:0]``, ``cfg_ring_enable``
    ``ring_restart``, ``ring_clear``              out   device   pulses in the access cycle of the APB write
                                                                 that causes them
    ``ring_head[15:0]``, ``ring_done[15:0]``,     in    device   from the maintenance engine
    ``ring_stopped``
    ``evt_ring_complete``                         in    device   a command with its ``IRQ`` flag completed
    ``evt_ring_error``, ``evt_ring_cause[3:0]``,  in    device   the ring stopped at a command
    ``evt_ring_index[15:0]``
    ``stat_hit``, ``stat_miss``, ``stat_snoop``,  in    host     client statistics
    ``stat_writeback``
    ``stat_proxy_read``, ``stat_proxy_claim``,    in    host     proxy statistics
    ``stat_proxy_write``, ``stat_recall_rx``,
    ``stat_recall_line``
    ``evt_poison_error``,                         in    host     an error Comp with POISON, a cycle later,
    ``evt_poison_line[44:0]``                                    and the line of its miss entry (client)
    ============================================  ====  =======  ============================================

Inside the GPU port
~~~~~~~~~~~~~~~~~~~

The coalescer owns AXI intake, the MSHRs, waiter-slot allocation, request
issue (ReadSectors, follow-ups, WriteSectors with the write data buffer) and
write epochs. The distributor owns the answers: ReadData and RSP intake, the
read data buffer, waiter payload and readiness, per-ID order, and the R and B
channels. Every read and every write takes one of the 1,024 waiter slots.

==============================================  =====  ==================================================
signal                                          dir    meaning
==============================================  =====  ==================================================
``wt_valid``                                    C>D    a waiter is attached (one per cycle, always taken)
``wt_waiter[9:0]``                              C>D    its slot, allocated by the coalescer
``wt_write``                                    C>D    a write (B) rather than a read (R)
``wt_mshr[7:0]``                                C>D    the MSHR that serves it
``wt_id[9:0]``                                  C>D    AXI ID
``wt_sectors[7:0]``                             C>D    sectors the read needs
``wt_addr[6:0], wt_len, wt_size, wt_burst``     C>D    AXI burst fields, for beat generation
``wt_error``                                    C>D    answer SLVERR without data (rejected burst, link
                                                       down); ``wt_mshr`` is then unused
``ans_valid, ans_mshr, ans_mask, ans_error``    D>C    an answer to one ReadSectors has been fully
                                                       received (ReadData written to the buffer, or
                                                       ReadError)
``wdone_valid, wdone_mshr, wdone_error``        D>C    WriteDone arrived for a write MSHR
``srv_valid, srv_waiter, srv_mshr, srv_write``  D>C    a waiter's response (last R beat or B) has been
                                                       taken; the slot is free again
``abort_valid, abort_mshr``                     C>D    after link down: treat every outstanding request
                                                       of this MSHR as answered with an error
==============================================  =====  ==================================================

An MSHR retires when it has no waiter left and every request it sent has been
answered, so an answer can never land on a reused tag. A write MSHR retires at
``srv`` of its waiter, after WriteDone and B. After link down the coalescer
walks its MSHRs, one per cycle, and aborts each one that was waiting on the
link at link down.

Link layer (``rk_link``)
------------------------

The link layer is ``rk_link_tx`` and ``rk_link_rx`` side by side, each with its
own ``rk_crc32``. The CRC is a plain XOR tree, one reduction per CRC bit over
the 576 covered bits, with the taps worked out by a constant function from the
polynomial. Both directions run one flit per cycle with no back-pressure
towards the PHY. ``dv/common/rk_crc.py`` is the Python reference of the CRC
that testbenches share. The rules seen on the link (sequence numbers,
acknowledgements, replay, credits and bring-up) are those of the interface
specification, Link, and this section gives only how they are built.

Transmit pipeline
~~~~~~~~~~~~~~~~~

A new sequenced flit moves through three registers: the intake, the stage
register, which writes it to the replay RAM, and the output register, where
the acknowledgement, replay request and CRC are added.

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

An idle flit is sent whenever the stage register is empty, and it carries the
next new sequence number in ``SEQ``. While the link is not up, INIT flits are
sent instead, with ``JUST_RESET`` set only in TRAIN (Bring-up below).

``s_flit_ready`` comes from a register and is high when the link is up, no
replay is running and the replay buffer holds fewer than ``REPLAY_DEPTH``
flits. Credit-only flits obey the same rule, so a full buffer stops every new
sequenced flit while idle flits keep the acknowledgements flowing.

Replay buffer
~~~~~~~~~~~~~

The buffer is one ``rk_ram_sp`` of ``REPLAY_DEPTH`` (192) entries of
``RK_REPLAY_ENTRY_W`` bits, the payload with the 42-bit sequenced part of the
link word. Sequence numbers wrap at 256 and slots at 192, so we keep the slot
of the next new flit beside its sequence number and find the slot of number
*R* as ``write_slot - (next_seq - R)``, adding 192 when that goes negative.

The RAM port either writes the stage register's new flit or reads for a
replay. Intake stops as soon as a replay starts, so the only write that can
meet a replay is the flit taken in the cycle the request arrived, and it
delays the first read by one cycle. After that a read is issued every cycle
and the replay runs at one flit per cycle. Intake reopens the cycle after the
last read data has entered the stage register. A second request restarts the
replay and drops the read issued in the same cycle.

An acknowledgement or replay request is used only when it falls inside the
window of unacknowledged flits (``tail_seq`` to ``next_seq``), and anything
outside is stale and ignored. That is safe because 192 leaves 64 numbers of
margin against the 8-bit wrap, so ``REPLAY_DEPTH`` must stay well below 256.

==================================================  ======
step                                                cycles
==================================================  ======
replay request at ``s_phy_flit`` to replay start    2
replay start to first RAM read                      1
RAM read to the flit at ``m_phy_flit``              3
==================================================  ======

The first resent flit therefore leaves six cycles after the request arrives,
or seven when the flit taken in the request's cycle holds the RAM port. From
intake to the release of its entry a flit takes 2 + 24 + 3 + 24 + 3 = 56 cycles
at the largest PHY delay, so 192 entries never limit a full-rate stream.

Credit returns
~~~~~~~~~~~~~~

Each channel has a counter that adds ``rx_release`` every cycle and gives up
to 15 entries to every new sequenced flit. The counter is at most the
channel's receive-buffer size, because an entry cannot be released twice. When
the packer has nothing to send and a counter is not zero, a credit-only flit is
made. The counters are cleared and ``rx_release`` is ignored while the link is
down, because the receive buffers are discarded and the next INIT advertises
their full size.

Receive pipeline
~~~~~~~~~~~~~~~~

The flit from the PHY is registered, the CRC and the sequence number are
checked in the next cycle, and the unpacker outputs come from registers, so
``rx_flit_valid`` follows ``s_phy_flit`` by two cycles. A good flit passes its
``ACK`` and ``REPLAY`` fields to the transmitter once an INIT has been seen,
whether or not its number is the expected one. That is what lets errors in
both directions within one round trip recover.

====================================  ===========================================
flit                                  action
====================================  ===========================================
bad CRC, no error pending             error pending, replay request in our next flit
bad CRC, error pending                none, the timer runs
sequenced, expected number            delivered, expected number advances, wait over
sequenced, other number               dropped (duplicate or after an error)
idle, ``SEQ`` equals expected         wait over, because nothing was lost
====================================  ===========================================

``rx_credit_valid`` is asserted with ``rx_flit_valid`` when the flit returns
any credit, and a credit-only flit is delivered with every slot empty.

Bring-up
~~~~~~~~

================  ==============================================================
state             meaning and exits
================  ==============================================================
TRAIN             after reset, INIT flits sent with ``JUST_RESET`` = 1, every
                  non-INIT flit ignored. A good INIT goes to INIT_SEEN, or to UP
                  when its ``JUST_RESET`` is 0.
INIT_SEEN         INIT flits sent with ``JUST_RESET`` = 0. A good INIT with
                  ``JUST_RESET`` = 0 or any good non-INIT flit goes to UP.
UP                link up. A good INIT with ``JUST_RESET`` = 1 goes to
                  INIT_SEEN and pulses ``link_down``. Other INIT flits are ignored.
================  ==============================================================

Every good INIT outside UP clears the sequence counters and hands the peer's
buffer sizes to the packer with ``rx_credit_init``. The INIT that takes the
link down counts as the first INIT of the new bring-up, which is why we
answer it with ``JUST_RESET`` = 0. Its credits are handed over one cycle after
the ``link_down`` pulse, so a unit that clears on ``link_down`` keeps them. A
CRC error in INIT_SEEN also starts an error wait, because the bad flit may have
been the peer's first sequenced flit. The transmitter holds its counters,
stage register and credit counters cleared whenever the link is not up.

Statistics
~~~~~~~~~~

``stat_flit_tx``, ``stat_slots_tx`` and ``stat_data_slots_tx`` count new
sequenced flits and their non-empty and data slots at their first
transmission, so resent flits are counted only by ``stat_replay`` (one pulse per
replay started or restarted). ``stat_flit_rx`` pulses with every delivered
flit and ``stat_crc_error`` with every flit that fails its CRC, while
``stat_crc_seq`` gives the number the receiver expected at that flit.

Checkers
~~~~~~~~

``rk_link_tx_checker`` checks the replay-buffer occupancy against 192 and
against the unacknowledged window, that no flit is taken while full, replaying
or down, that the RAM port and stage register have one user per cycle, that
``m_phy_valid`` stays high out of reset, and that every channel's credit
counter equals the entries released minus those returned. For replays it
checks that a new flit is staged with the next sequence number, that the replay
pointer stays at most ``REPLAY_DEPTH`` numbers behind ``next_seq`` with the slot that number
was written to, that a replay stops only at ``next_seq``, and that a RAM read
for a replay returns the pointer's sequence number and the entry first sent
under it (the checker keeps its own copy per sequence number). The packer handshake
has the common valid/ready checker, disabled while the link is down because the
packer may withdraw its flit then. ``rk_link_rx_checker`` checks that delivered
flits count up from zero after every INIT, that delivery happens only while up,
the legal states and their exits, a one-cycle ``link_down`` with every fall of
``link_up``, and that a replay request exists only with an error pending. It
also checks that a request goes out in one flit and, while the expected flit
is still missing, is raised again ``RK_REPLAY_TIMEOUT`` (256) cycles after it
went out and not earlier, and that the timer runs while the receiver waits.

Timing
~~~~~~

The longest path runs from the bring-up state through the INIT, idle or
sequenced word select and the CRC tree into ``m_phy_flit``.

Packer, unpacker and receive buffers
------------------------------------

``rk_link_port`` wraps the link layer with the packer (``rk_packer``) on the
transmit side and the unpacker (``rk_unpacker``) with five receive buffers on
the other. Both sides move four slots per cycle and keep packets contiguous.

Packer
~~~~~~

Every transmit channel enters a small flop queue. A header queue
(``rk_packer_header_queue``, 8 headers) takes one header per cycle and gives up
to four. A data queue (``rk_packer_data_queue``, 4 beats) takes one beat per
cycle and shows the first three pending beats to the packer, each with its slot
count and, for a first beat, the packet length. A header or beat that arrives
in a cycle can be chosen in that same cycle.

============  ==================================================================
stage         work
============  ==================================================================
select        finish the data packet in progress, start new packets in
              round-robin order, take credits, pop the queues, register the
              slot kinds and a one-hot source per slot
flit          read the chosen headers and beats out of the queues through the
              one-hot slot mux and offer them as ``m_flit_*``
============  ==================================================================

A packet whose first transfer is in cycle *t* is therefore offered in cycle
*t* + 1 when nothing is ahead of it. The select stage runs only when the flit
stage is empty or its flit is taken, so an offered flit stays unchanged until
the link takes it. It fills a flit in this order:

1. The data packet in progress, from its oldest beat at the slot offset where
   the last flit stopped, then from its next beat. It may finish the packet or
   fill the flit.
2. If it finished (or none was in progress), the five channels in round-robin
   order, each at the slot after the previous one. A header channel places
   ``min(headers waiting, credits, 4)`` headers. A data channel places a run
   of up to two of its packets. The first goes in only when the credits cover
   its whole length, 1 + ``PARTIAL`` + popcount(``MASK``) slots, and the
   second only when the first ends inside the flit and the credits cover both.
   A channel without credits is skipped while the others go on.
3. The last packet placed may run past slot 3. It becomes the packet in
   progress, and the flit has no empty slot.

Slot offsets are prefix sums of what each channel could place, taken in
round-robin order, so the stage has no chain longer than five three-bit adds.
The run of two packets adds one four-bit add in front of them, and credits are
compared in a five-bit view saturated at 31. The round-robin pointer moves to
the channel after the last one that started a packet in the flit, so a busy
channel gets the flit head at most once in five flits. For a stream of full
lines the flits are ``[H d d d] [d d d d] [d H d d] ...``: a line takes 2.25
flits and every slot is used.

The packer keeps the beat that a packet left half used at the head of its
queue, with the offset of its first unused slot (``offset_reg``), and reads it
again in the next flit. A beat is popped only when all its slots have left.
Every data packet takes at least two slots, so no more than two packets of
one channel can start in a flit, and the three beats a data queue shows are
always enough. Without a packet in progress on the channel the run starts at
beat index 0. On the channel of the packet in progress it starts at index 1,
or at index 2 when the flit also used up the next beat, and then the flit has
no room left for a second packet. A stream of single-sector answers on DAT
therefore leaves as ``[H d H d]``, or as ``[d H d H]`` behind the tail of a
longer answer, and a flit can carry data of three packets. If the next beat of
the packet in progress has not arrived, the flit leaves with what it has and
the packet continues in the next flit.

While ``link_up`` is low every queue is flushed, the packet in progress is
abandoned and every transmit channel is ready and drops what it takes. A data
channel caught in the middle of a packet keeps dropping until that packet's
last beat, so a packet never starts halfway through. Credit counters are
loaded by ``rx_credit_init``, raised by ``rx_credit_return`` and lowered by
the whole length of each packet when it starts.

Unpacker
~~~~~~~~

The unpacker is combinational and takes one flit per cycle. Each header slot
goes to the buffer of its kind, and a data slot goes to the data channel of the
last WRT or DAT header, which is remembered across flits. The slots of each
channel are packed to the low positions in flit order, so every buffer takes up
to four slots per cycle as one run. Empty slots are ignored.

Receive buffers
~~~~~~~~~~~~~~~

Both buffer kinds are built on ``rk_rx_slot_queue``, a ring of slot entries in
four banks of one-read-one-write register files, one slot wide, where slot
address modulo four picks the bank. A cycle writes up to four consecutive
slots and reads up to four consecutive slots, so every bank sees at most one
write and one read, and reads and writes never meet. We chose these over
single-port banks because four-slot rows of single-port macros would need a
write staging row (the macros have no write mask), a fixed schedule between
two banks and a bypass to the reader.

In front of the reader sits a flop stage (8 slots for header buffers, 16 for
data buffers). While the banks hold nothing and no read is landing, incoming
slots go straight into the stage. Otherwise they go to the banks, and the
queue reads four slots ahead whenever the stage has room for them counting the
read already landing. Slots keep their order because the stage is bypassed
only while the banks are empty.

=========  =======  ==========  ==============================  =====================
buffer     entries  stage       banks                           read side
=========  =======  ==========  ==============================  =====================
REQ, RSP   256      8 slots     4 x 64 x 128, register files    one header per cycle
SNP        64       8 slots     4 x 16 x 128, flops             one header per cycle
WRT        256      16 slots    4 x 64 x 128, register files    one beat per cycle
DAT        512      16 slots    4 x 128 x 128, register files   one beat per cycle
=========  =======  ==========  ==============================  =====================

A 64 x 128 bank is two of the PDK's 64 x 64 register files and a 128 x 128
bank two 128 x 64 files. A header buffer (``rk_rx_header_buffer``) offers the
head of its stage. A data buffer (``rk_rx_data_buffer``) has a beat former
that takes the header slot and then the data slots, four to a beat, into an
output register, and holds the header for every beat of the packet. The beat
former waits until all slots of the next beat are in the stage.

From ``rx_flit_valid`` in cycle *t* to the receive channel's valid, a header
takes one cycle and a data beat two when the buffer is empty. A buffer returns
entries in ``rx_release`` when the receiving unit takes them. A header buffer
frees one per header. A data buffer frees the data slots of every beat and the
header slot with the first beat, so a beat can free five. It reports at most
four per cycle and carries the rest, which the next cycles drain because the
link fills a buffer at no more than four slots per cycle. A ``link_down``
pulse empties all five buffers and the unpacker, so a beat or header offered
in that cycle and not taken is dropped and its valid falls without a transfer.

Credit loop
~~~~~~~~~~~

The DAT buffer must cover the whole credit loop at full rate with the margin
that the interface specification sets (Channels and credits). In the
full-line stream of the loopback top, with both PHY delays at 24 cycles, the
receiving buffer frees a slot 32 to 34 cycles after the sending packer took
its credit (the later figures for slots whose beat waits for the next flit),
and the credit reaches the sender's ``rx_credit_return`` 29 cycles after
that. Credits therefore come back 61 to 63 cycles after they were taken and
can be used one cycle later, so at four slots a cycle up to 252 entries are
on their way at once. The 512 entries leave about 260 of them unused, and
``make test-perf_stream`` checks that the sender's lowest DAT credit count
stays at 128 or more.

Checkers
~~~~~~~~

============================  ===================================================
checker                       rules
============================  ===================================================
``rk_packer_checker``         data beats match their header's slot count; each
                              offered flit has no gap and no data slot outside a
                              packet; an offered flit is held until taken; every
                              start is covered by credits, and no channel holds
                              more credits than its INIT granted; no flit
                              leaves the select stage with an empty slot, and
                              no packet in progress, while any packet taken at
                              the inputs and not yet placed has credits (the
                              checker keeps its own count of waiting headers
                              and the lengths of waiting data packets)
``rk_packer_queue_checker``   queue occupancy, no push when full, no pop of more
                              than is pending
``rk_unpacker_checker``       received flits keep packets contiguous
``rk_rx_slot_queue_checker``  bank and stage bounds
``rk_rx_buffer_checker``      entries held never exceed the buffer size (the peer
                              respects credits), release bounds, output beats held
                              until taken except in a ``link_down`` cycle, and of
                              1 to 4 slots
============================  ===================================================

Request coalescer (``rk_coalescer``)
------------------------------------

The coalescer turns AXI reads and writes into ReadSectors and WriteSectors.
``rk_coalescer`` connects the parts below and keeps the link-down walk and the
statistics itself.

===========================  ====================================================
module                       contents
===========================  ====================================================
``rk_coalescer_intake``      AR and AW turns, the write address queue and the
                             intake register
``rk_coalescer_pipeline``    intake stages 1 to 3, the merge rule and the waiter
                             output register
``rk_coalescer_slots``       free-MSHR list, waiter slots and the free counts
``rk_mshr_table``            the 256 MSHRs in flops, with the CAM
``rk_req_issue``             the REQ side
``rk_write_buffer``          W intake and the WRT side
``rk_axi_burst_decode``      burst check and the sectors a burst covers
===========================  ====================================================

AR and AW share one intake, so the order in which they enter it is the order
that write epochs follow. When both are offered they take turns.

Write address queue
~~~~~~~~~~~~~~~~~~~

A legal AW normally enters the intake in the cycle it is taken. A rejected AW
cannot, because its SLVERR must not come before its last W beat, so it waits
in a queue of ``AW_QUEUE_DEPTH`` entries (4) in ``rk_coalescer_intake``. Every
AW taken while the queue holds anything goes in behind it, so writes still
enter the intake in AW order, which keeps B in AW order within an ID and
writes in AW order on a line. The queue head takes its turn against AR like
an AW on the port. A legal head enters at once, and a rejected head enters
once the write buffer has taken its last W beat. The write buffer reports
each such last beat with ``reject_done``, in AW order, and the intake counts
the ones whose AW has not yet left the queue.

Every AW goes into the write buffer's burst queue when it is taken, whether
it enters the intake or the queue, so W beats are always taken in AW order.
``awready`` is low only while the intake is closed (MSHRs or waiter slots
short), while an AR has its turn, while the burst queue holds 8 writes
waiting for W data, or while the queue is full. At least four AWs are thus
taken ahead of their W data.

An AR must not pass a queued legal write of its line, or it would miss that
write's epoch. The intake compares the AR's line with the queued legal writes
and holds ``arready`` low on a match, while reads of other lines go ahead.
For example, with W held back, the AWs of a rejected write on ID 3 and a legal
write to line 0x40 on ID 3 are both taken. An AR of line 0x41 is then taken
in the next cycle, while an AR of line 0x40 waits until the rejected write's
last W beat has let the legal write into the intake.

These compares and the page flush compare decide late in the cycle whether
the AR is taken. The intake register therefore loads the AR fields and the
write fields into registers of their own in every cycle and chooses between
them after the registers, from a registered flag. Only the valid bit and that
flag depend on the handshake.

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
       compare the line with the two operations ahead (in stage 3 and just
       committed)
3      take the line's state from the newest of those two operations on the
       same line, or else from the CAM; read the MSHR, apply the merge rule,
       write the table and take a waiter slot
=====  ===========================================================================

The CAM in stage 1 cannot see what the two operations ahead are deciding, so
each operation leaves its result (the open read MSHR of its line and the
latest write) in a two-deep history that stage 3 uses in place of the CAM when
the lines match. Stage 3 rechecks that the chosen MSHR is still valid and open,
because a retirement, a link down or an answer may have changed it.

The merge decision is the last thing stage 3 knows, so each row forms the
sectors that a widening adds from its own requested mask and the rounded mask
of the operation, and only the attach and widen bits cross the 256 rows late.
An MSHR freed by a retirement cannot be handed out again before an operation
that matched it has passed stage 3, since a retired MSHR takes at least five
cycles to come round the free list.

Free MSHRs and waiter slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stage 3 takes its MSHR number from a free list in ``rk_coalescer_slots``, so
no cycle searches the 256 valid bits. After reset the list is a counter that
hands out MSHRs 0 to 255 in order. Every retired MSHR is then pushed into a
256-entry FIFO, and once the counter has run out the FIFO feeds the list. The
next number and a spare behind it sit in registers, and the spare is refilled
whenever it is empty, so a new MSHR is ready every cycle and the FIFO's pop
never waits on the late allocate decision of stage 3.

Retirements can come several to a cycle, so they are first set in a
256-bit vector. Each group of 16 bits moves its lowest set bit into a group
register, and a round-robin pick among the 16 group registers pushes one
MSHR a cycle into the FIFO. An MSHR that retires in cycle *t* is pushed in
cycle *t* + 3 and can be handed out from *t* + 5 on. Allocation takes at most
one MSHR a cycle, so the drain keeps up on average, and the vector holds every
MSHR at once, so nothing is lost in a burst.

``mshr_free`` counts the MSHRs in the counter, the FIFO and the two registers.
It drops in the cycle after an allocation and rises in the cycle after a
push, so it trails a retirement by four cycles when nothing waits in the
vector. The intake admits an operation only while ``mshr_free`` exceeds the
operations in flight, and an admitted operation reaches stage 3 three cycles
later, by which time a counted MSHR has reached the registers. Waiter slots
come from a counter of fresh slots after reset and then from a FIFO of the
slots the distributor has served, counted by ``waiter_free``.

The waiter goes to the distributor (``wt_*``) the cycle after stage 3. A
ReadSectors for a new MSHR is on ``m_req_valid`` six cycles after the AR
handshake (three intake stages, the pick and the output register), and the
intake takes one AR per cycle, so full-line streaming issues one ReadSectors
per cycle.

MSHR states
~~~~~~~~~~~

==========  =====================================================================
state       meaning and exits
==========  =====================================================================
free        ``valid`` low. Stage 3 allocates it for a write or for a read that
            cannot merge.
open        a read MSHR that new reads may join. At most one per line. It is
            closed by a write to its line, by a read that cannot merge, and by a
            link down while it waits on the link.
closed      no new waiters. It keeps sending its pending request and waits for
            its answers and for its waiters to be served.
write       a write MSHR, never open. It sends its WriteSectors once the line
            is complete, and waits for WriteDone (or an abort) and for B.
==========  =====================================================================

Every MSHR, open or not, retires on its own in the cycle after it has no
waiter, no outstanding request and nothing pending, so an answer can never
land on a reused tag. A read MSHR with a write to its line still unanswered is
allocated *held*, and it stays out of the issue picker until that write's
WriteDone (or its abort) arrives.

===================  ==========================================================
field                use
===================  ==========================================================
``line``             line address, compared by the CAM
``requested``        sectors asked for so far, sent or pending
``pending``          sectors of the request not yet sent
``last``             sectors of the most recent ReadSectors sent
``answered``         sectors whose answer has arrived (or was aborted)
``needed``           sectors some waiter needs, for the discard statistic
``waiters``          waiters attached and not yet served (0 to 1,024)
``outstanding``      ReadSectors or WriteSectors sent and not answered (0 to 8)
``held``, ``hold``   waiting for the WriteDone of write MSHR ``hold``
``latest``           this write is the newest one of its line
===================  ==========================================================

Merge rule
~~~~~~~~~~

Let *S* be the sectors a read needs and *G* the same mask rounded out to the
granule. The read joins the open MSHR of its line when the MSHR has at least
one waiter and one of these holds:

* no sector of *S* has been requested (it becomes a follow-up, or widens the
  pending request);
* every sector of *S* is in the pending request;
* every sector of *S* is either in the pending request or unrequested, and the
  pending request is not being sent in this cycle;
* every sector of *S* is in the most recent ReadSectors sent, and that request
  has not been answered.

The sectors of *G* not yet requested are added to the pending request. In any
other case the open MSHR is closed and a new one opens with *S* as its needs
and *G* as its request. This is stricter than the rule of the specification,
which would also let a read join an older unanswered request: we track only
the most recent one, so a read is always served from exactly one ReadSectors.

For example, with a 16-byte granule, a read of sectors 0 and 1 opens MSHR 5
and a read of sector 2 widens the pending mask to 0x07. Once ReadSectors(5,
0x07) has gone to the REQ output, a read of sectors 3 and 4 becomes a pending
follow-up of mask 0x18, and a read of sector 1 joins the request sent. A read
of sectors 2 and 3 at that point would need both requests, so MSHR 5 closes
and a new MSHR asks for 0x0C.

Issue
~~~~~

A round-robin picker chooses among MSHRs that have a pending mask and are not
held, and the next cycle copies the MSHR's pending mask into the REQ output
register. The mask widens until then and is frozen from then on, because the
header must not change while it waits for ``m_req_ready``. Stage 3 treats the
picked MSHR as if its request were already sent. A pick whose MSHR has
nothing pending any more (it was aborted) is dropped.

The picker works in two levels to keep its carry chains short. The MSHRs form
16 groups of 16, each with its own round-robin pointer, and a 16-way
round-robin over the groups that have a candidate picks the group. Only the
winning group's pointer moves. For example, with candidates 3 and 5 in group 0
and 40 in group 2, the picks run 3, 40, 5, so an MSHR never waits for more
than 256 picks.

Write data buffer
~~~~~~~~~~~~~~~~~

AW puts its burst fields in an 8-entry queue, and W beats are merged into a
line image of data and byte enables at one beat per cycle. The byte lanes of a
beat follow its address, so a beat fills part of one half of the line. At
``wlast`` the image moves to a two-entry queue, and W goes on with the next
burst. Stage 3 queues the write MSHRs in AW order, and the WRT side pairs the
heads of the two queues. The packet carries every sector with a byte enable
set, and the byte-enable slot when one of those sectors is only partly written
(or when no byte is written at all). A full line is two WRT beats and a partial
write three. A rejected write is taken from W and dropped and never gets an
MSHR. For example, a FIXED write of four beats followed by a good write on the
same ID gets its SLVERR first. Both AWs are taken at once, and the good write
enters the intake after the fourth beat.

Link down
~~~~~~~~~

While the link is down, neither ReadSectors nor WriteSectors are started. New
reads get ``wt_error``, and so do reads still in the three intake stages when
``link_down`` pulses, since their requests would have waited for the link too.
Writes accepted while the link is down take an MSHR as usual and wait in the
write buffer.

In the ``link_down`` cycle every MSHR table row that is waiting on the link is
marked stale, all rows in parallel. That is a read MSHR with a request
outstanding or pending, or a write MSHR whose WriteSectors was sent. A stale
MSHR is closed at once, leaves the issue picker, and drops a pick it already
won. Its answers will never come, so it waits for the walk. The walk starts 16
cycles after ``link_down``, or later if a packet that was on the REQ or WRT
output at ``link_down`` has not left yet, and visits the 256 MSHRs one per
cycle. The delay lets answers that the distributor took before the link went
down reach the table first, so an abort never overtakes a real answer.
Packets loaded after ``link_down`` belong to fresh MSHRs and never hold the
walk back, because the link can be up again within the 16 cycles and
streaming reads would then keep REQ busy. A stale MSHR that is still busy when
the walk reaches it gets ``abort_valid``. Its pending request is dropped,
everything requested counts as answered, and the distributor fails every
waiter of it that is not yet ready. A stale MSHR that was answered meanwhile
is left alone and retires as usual.

Issue resumes as soon as ``link_up`` rises, even during the walk. MSHRs opened
after the link went down are never stale, so reads accepted once the link is
up again are served normally, and held writes go out in AW order. For example,
if the link comes back 80 cycles after ``link_down``, a read accepted then
opens a fresh MSHR and is on the REQ output six cycles later, while the walk
is still failing the old ones.

Page flush
~~~~~~~~~~

The maintenance engine flushes one page at a time through ``s_flush_*``.
From the cycle after the transfer, the intake compares every offered AR with
the page (the line address without its low 5 bits for 4 KB, 9 bits for
64 KB) and holds ``arready`` low while a read of the page is offered, which
also holds the reads of other pages behind it (interface specification,
Command ring). Writes to the page are not held.

While the flush is active, every MSHR row compares its line with the page in a
second set of 256 comparators of 40 bits, and registers a mark when it is a
valid read MSHR of the page, whether open, closed or held behind a write. A
mark closes an open MSHR in the next cycle, so later reads cannot join it. A
closed MSHR still sends its pending request, and a follow-up that was waiting
for ``m_req`` at the flush goes out as usual.

No read of the page enters after the hold, so the marks can only fall as
MSHRs retire, and an MSHR retires only after its last waiter has been served
(last R beat taken). ``m_flush_drained`` is high when no mark is left. A read
taken in the same cycle as the flush writes the table three cycles later, is
marked a cycle after that, and the OR of the marks is registered once more,
so ``m_flush_drained`` stays low for the first ``SETTLE_CYCLES`` (5) cycles
of a flush. It then stays high until ``s_flush_release``, after which reads
of the page are taken again in the next cycle and open fresh MSHRs.

For example, a read of sector 0 of line 0x201007 has its ReadSectors on the
link, three reads on other IDs have joined it and a read of sector 1 has sent
a follow-up. A flush of page 0x201000 marks the MSHR and closes it, and a read
of line 0x201005 offered next waits at AR. ``m_flush_drained`` rises a few
cycles after the answer to the follow-up has come in and all five reads have
returned their data. A link down during a flush needs nothing special: the
walk aborts the marked MSHRs that wait on the link, they retire, and the flush
drains. A reset ends the flush.

Distributor timing
~~~~~~~~~~~~~~~~~~

A waiter never attaches to a request whose ``ans_valid`` came before its
``wt_valid``, because stage 3 sees answers in the cycle they arrive. The two
can come in the same cycle, and the distributor must then count the waiter as
attached before the answer. Every waiter of a ReadSectors needs only sectors of
that request, so the answer mask alone tells whether a waiter is ready. An
``srv`` for a waiter that got ``wt_error`` is recognized from a one-bit RAM
written at attach time, so ``srv_mshr`` is ignored for it.

Statistics
~~~~~~~~~~

==========================  ======================================================
pulse                       meaning
==========================  ======================================================
``stat_read``               an AR was taken, rejected bursts included
``stat_read_merged``        a read attached to an MSHR already open
``stat_followup``           a ReadSectors for an MSHR that had sent one before
``stat_write``              an AW was taken, rejected bursts included
``stat_sectors_discarded``  sectors of a good ReadData that no waiter needed
``mshr_count``              MSHRs in use, late by up to three cycles on release
==========================  ======================================================

Checkers
~~~~~~~~

===============================  ===================================================
checker                          rules
===============================  ===================================================
``rk_coalescer_checker``         AR, AW, W, REQ and WRT held until taken with a
                                 stable payload; no ready in the first cycle after
                                 reset; every ReadSectors well formed; the
                                 link-down walk starts at most 16 cycles after the
                                 packets offered before ``link_down`` have left,
                                 waits for no packet loaded later, and visits one
                                 MSHR a cycle up to the last
``rk_coalescer_intake_checker``  write address queue never pushed when full or
                                 popped when empty, its count following pushes and
                                 pops, and its head held until taken; a rejected
                                 AW enters the intake only after its last W beat,
                                 and no AW passes a queued one; at most one
                                 operation enters the intake per cycle
``rk_coalescer_slots_checker``   allocation only with a free MSHR that the table
                                 does not hold; no MSHR twice in the free list,
                                 at the head or as the spare; no push into a full
                                 list and no pop from an empty one; the free
                                 count equal to the list's contents and, with
                                 the retirements still draining, to the MSHRs
                                 out of the table; waiter slots never taken from
                                 an empty queue and never lost; free counts
                                 within the pool
``rk_mshr_table_checker``        at most one open read MSHR per line; an MSHR is
                                 allocated only when free with nothing outstanding;
                                 attach only to an open MSHR; waiter and
                                 outstanding counts never underflow; at most eight
                                 requests outstanding; a stale MSHR is never issued
                                 or attached to, and only stale ones are aborted; a
                                 read attaches only to an MSHR of its own line; a
                                 read allocated while its line has a latest write
                                 not yet done is held, and only on that write; the
                                 ReadSectors of one MSHR ask disjoint sectors, and
                                 each answer carries only sectors outstanding
``rk_coalescer_sector_checker``  a followed read gets each sector it needs in
                                 exactly one answer, every missing sector stays
                                 pending or asked until then, and the read is
                                 served only once all have come; no waiter slot
                                 handed out while in use
``rk_coalescer_epoch_checker``   no read joins a read MSHR opened before a write
                                 of its line; no ReadSectors of a read MSHR
                                 allocated behind a write leaves before the
                                 WriteDone of the newest such write
``rk_write_buffer_checker``      the MSHR order queue never overflows; a line is
                                 sent only with its MSHR
``rk_flush_checker``             one flush at a time, held until taken; no read
                                 of the page taken while the flush is active, and
                                 no read MSHR of the page opened once it has
                                 settled; no read MSHR of the page valid while
                                 ``m_flush_drained`` is high, which holds until
                                 the release; no release before drained
===============================  ===================================================

Client cache and miss controller (``rk_client``)
------------------------------------------------

The client is the host agent's caching member of the fabric. GPU reads and
writes, snoops from the home and the completions of misses all pass through
one lookup pipeline, ``rk_client_pipe``, which takes one operation a cycle.
Around it sit the miss table (``rk_client_mshr``, 128 entries by default), the
writeback buffer (``rk_client_wbuf``, 32 entries by default), the WriteSectors intake
(``rk_client_write_intake``), the data banks with the write merge
(``rk_client_data``) and the answer queue (``rk_client_answer``), which packs
ReadData for the device.

Arrays
~~~~~~

A line sits in one of eight ways of a set, 512 sets at 512 KB and 64 at the
64 KB layout size (``CACHE_BYTES``). Every array is split so that no access
needs a write mask.

============  ===============  ==========================  =========================================
array         wrapper          shape                       access
============  ===============  ==========================  =========================================
tags          ``rk_ram_sp``    one bank per way, sets x    read by every lookup in stage i; a bank
                               tag bits                    is written only by a completion, in the
                                                           completion's own stage i slot
state         ``rk_ram_1r1w``  one bank per way, sets x    read in stage i, written in stage 3 from
                               20 bits                     registers of the bank's own; walked to
                                                           zero after reset
data          ``rk_ram_sp``    one bank per sector, (sets  stage 2 reads, or writes the whole
                               x ways) x 128 bits          sectors of a write-miss completion;
                                                           stage 4 writes merged write data; fills
                                                           write in between
============  ===============  ==========================  =========================================

A state entry holds ``busy`` (the way belongs to a miss in flight), the MOESI
state, and a valid and a dirty bit per sector. A line is present when its tag
matches and its state is not I. The tag of a way taken for a miss is written
only when the miss completes, so until then the old tag stays, with state I,
and no lookup can hit it.

Pipeline
~~~~~~~~

=====  ====================================================================
stage  work
=====  ====================================================================
0      pick an operation: completion, snoop, retried read, write, read (writes
       and reads take turns, and a read parked in a miss entry takes turns
       with a new read); load it into the issue register
i      read the tag and state banks of its set, the address coming from the
       issue register; a completion writes its tag
1      compare the eight tags, pick the hit way or a victim (first way in I
       and not busy, else the first way not busy from a rotating pointer);
       compare the line with the 128 miss entries and the 32 writeback
       entries
2      decide the new state of the way; update the miss table or the
       writeback buffer; read the data banks the operation needs, or write
       the whole sectors of a write-miss completion
3      write the state bank; push ReadData, WriteDone, SnpResp, CompAck or
       snoop data; copy a dirty victim into the writeback buffer; merge write
       bytes
4      write merged sectors back to the data banks
=====  ====================================================================

The pipeline is split into four modules, with ``rk_client_pipe`` on top.

========================  ======  ==================================================
module                    stages  contents
========================  ======  ==================================================
``rk_client_issue``       0       operation choice, set interlock, queue room, retry
                                  budget, link epoch and write generation
``rk_client_lookup``      i, 1,   tag and state banks, their walk after reset, tag
                          3       compare, victim pointer, state write registers
                                  and their bypass
``rk_client_pipe``        i, 1,   issue register, pipeline registers, retry queue,
                          2       stage 2 decision
``rk_client_push``        3, 4    stage 3 registers and pushes, write miss slots and
                                  the data banks (``rk_client_data``)
========================  ======  ==================================================

A ReadSectors that hits is on ``m_dat_valid`` five cycles after its transfer
on ``s_req`` (the transfer cycle counts as cycle 0), the client's budget of
five. The cycle in the issue register keeps the choice of operation off the
address pins of the tag and state banks (48 RAM macros at full size, about 50
pins on each set bit), which take their address from that register. The
answer queue head drives ``m_dat`` directly, so the sector packing (the k-th
sector of the mask into slot k) sits between the queue and the output.

Two operations on one set are never in stages 1 and 2 together: stage 0 holds
an operation whose set matches the one in the issue register or in stage 1.
Every decision in stage 2 then sees the state banks, the miss table and the
writeback buffer as the operation before it left them. Reads of different
sets, as in streaming, never wait. The one exception is a read right behind a
snoop of its set. It goes ahead and decides on the state from before the
snoop, which is correct for a hit because a snoop never changes the data, and
if it does not hit it parks, awake. Snoops therefore never stall hits. A
completion reads its entry's waiter slots as stage 0 takes it, so it also
waits while an operation of its set is in stage 2, where a read may still
attach to the entry.

The state bank is written in stage 3, from registers that stage 2 loads. An
operation of the same set may read the bank in stage i in the very cycle of
the write and get the old entry, so the lookup keeps a copy of the last write,
and stage 1 takes that entry in place of the one read when the sets matched in
stage i. Each of the eight banks has its own copy of the write enable, set and
entry registers, which drives only the four macros of its bank at full size.
For the same reason a write-miss completion takes its slot's mask in stage 1,
and the miss table selects the retiring entry by a copy of the stage 2 entry
number of its own.

The answer queue decides its pop late in the cycle, from the head entry's
live waiters and the link port's ready, so we keep that pop off the queue's
RAM (26 register files at full size). Every RAM FIFO (``rk_fifo_ram``) reads
its RAM in every cycle the RAM holds an entry and writes it on every push, and
only the pointers and counts follow the pop. A read that is not taken reads
the head entry again, and a push that bypasses the RAM writes an entry that
is free, so neither changes what the FIFO returns. The answer queue also cuts
its RAM into two slices (``COPIES`` 2), each driven by its own copy of the
pointers and read enable, so each copy drives 13 of the files.

The miss table picks its next free entry in two steps. Each group of 16
entries registers its first two free entries, leaving out the one allocated
in that cycle. The next cycle registers the lowest of these group picks,
skipping the entry it allocates itself, and both choices are ready before
``alloc_valid`` selects one.

A write hit, and the completion of a write miss that has sectors written in
part, write merged data in stage 4, so stage 0 gives no slot to any other
operation two cycles after issuing one, and the stage 4 write never meets a
stage 2 read. Writes themselves may follow a merge closely, because a write
hit reads only the sectors it writes in part. Stage 0 holds a write for a
cycle when its partial sectors are among those the merge two ahead of it (in
stage 1) writes back, and a write that still finds a stage 4 conflict in stage
2 (a dirty victim behind a write hit, for example) goes round again as below.
Stage 0 cannot tell a write hit from a miss, so it counts every write as a
merge. An operation enters stage 0 only if the queue it may push into in stage
3 has room for it and for every operation ahead of it.

The completion of a write miss whose sectors are all written whole needs no
merge. It reads the write's slot in stage 1 and writes the sectors from it in
stage 2, in the slot a bank read would take, so it never writes in stage 4
and anything may follow it. A bit per miss entry, set as the write takes the
entry, tells stage 0 which kind of completion it takes. The slot's read data
must hold until the WriteDone is pushed in stage 3, and it does because stage
0 never takes a completion right behind another. The pipeline checker asserts
that no slot read follows another. In a stream where every full-line write
misses and evicts a dirty line, each write therefore passes stage 0 once, and
the link, not the client, bounds the stream.

Writes back to back would keep a merge in stage 2 in every cycle and shut
everything else out for as long as the stream lasts. So while another
operation waits in stage 0 with room for its pushes, a write never follows a
write. The waiting operation can be a completion, a snoop, a retried read, a
read, or a fill lane that stage 4 merges kept off the data banks in the cycle
before. Stage 2 is then clear of merges at least every other cycle. A write
also waits while a snoop or completion of its set waits, because it would hold
that operation back for two more cycles through the set interlock.

With these rules a snoop that has room for its SnpResp and data waits at most
five cycles, counted afresh after each completion, which goes first. In the
worst case two merges in the issue register and stage 1 hold it, a read
follows the snoop before it into its set, and a merge passes on either side
of that read. The client checker asserts this bound. Against a stream of
write hits alone the wait is two cycles, and each snoop costs the stream two
slots, its own and the one left empty behind the last merge, plus up to two
more when the next write falls in the snoop's set and waits out the set
interlock. The rules act only behind a write, so the cost of snoops to read
hits stays one slot each.

A completion reads all eight data banks in stage 2, which keeps both fill
lanes off them for that cycle. Two completions in a row could hold a lane's
beat until the next beat of its half arrives and stall the fill channel, so
stage 0 never takes a completion right behind another. Fills bring no more
than one line every two cycles anyway. The answer queue has nine entries:
stage 0 counts every operation in the issue register and stages 1 to 3
against its room, and the other five buffer answers for the link.

A snoop takes one slot, so snoops at one per 8 cycles cost 12.5% of hit
throughput, within the 15% budget. State writes use the write port of the state
banks and never take a slot.

Misses
~~~~~~

A read that finds every requested sector valid is a hit, whatever the line's
state and even while a miss on the line is in flight. Otherwise:

* If the line's miss entry (the last one, where the line has a chain) is a
  read with fewer than four waiters that has not sent its request or asked for
  every sector the read needs, the read attaches as a waiter, and until the
  request leaves its sectors widen the mask.
* If that entry is a read with four waiters, or has sent a request that lacks
  a sector the read needs, the read opens a follow-up entry for the line if
  an entry is free. The follow-up takes the way of the entry ahead and leaves
  the state banks alone. Its RdShared goes out when the entry ahead retires,
  before that entry's CompAck, which the specification allows, and until then
  later reads of the line attach to it and widen its mask.
* If no entry exists and the line is not in the writeback buffer, a new entry
  is allocated, provided an entry, a way and (for a dirty victim) a writeback
  entry are free. A present line keeps its way and is marked busy. A dirty
  victim moves to the writeback buffer in stages 2 and 3, and a clean one is
  dropped silently.
* Anything else (a read behind a snoop of its set, a line whose last entry is
  a write or that sits in the writeback buffer, no free way, no free
  writeback entry for a dirty victim) parks in a free miss entry of its own.
  A parked entry holds the read's line, with its tag, mask and epoch in the
  entry's first waiter slot. It is left out of the CAM and never issues. Each
  retired miss or freed writeback entry wakes every parked read, and the
  table offers the woken ones to stage 0 one at a time through an offer
  register (read after any completion's read of the slots). Stage 0 takes an
  offered read like a new one, the two taking turns, the entry is freed as it
  is taken, and the read decides again in stage 2. A read parks awake when it
  followed a snoop of its set, which it need not wait for, or when a miss
  retired or a writeback entry freed while it went from stage 0 to stage 2.
  Parked reads therefore never hold back reads of other lines.
* Only when every miss entry is in use does a read that must wait, or one
  that lacks a free entry to allocate, go to the four-entry retry queue. Each
  miss completion, freed writeback entry or parked read leaving its entry
  grants the queued reads six more issues, and a read queued only because it
  followed a snoop of its set grants them at once. Stage 0 takes a new read
  only while the retry queue has room for it and for the reads in the issue
  register and stages 1 and 2, so with four queued reads and every miss entry
  in use new reads wait.

For example, eight 16-byte reads walking through a line that misses give
three entries. The first read opens an entry whose RdShared leaves at once.
The second opens a follow-up and the next three attach to it, and the last
three open a second follow-up behind the first. Each entry answers its own
waiters when it completes.

When an entry with a follow-up retires, it hands the sectors the line holds
after its fill (valid and dirty) to the follow-up, which then counts the line
as present. An entry whose Comp carried an error hands over the line as it
was, because the follow-up's own view may date from before an earlier
entry's fill. The completion leaves the way busy, so no miss in the set can
take it as a victim. The pipeline learns that a follow-up exists from the
CAM, which leaves out the entry being completed, and a follow-up is never
offered for completion before the entry ahead retires. The home serializes
the line's requests behind our CompAck, so the follow-up's fill arrives only
after the handover and skips the sectors handed over like any sector held
valid.

RdShared asks for every sector the read needs, even those the line holds
valid, and the fill never overwrites a valid sector. The answer is the line
after the fill, so every sector of one answer comes from one copy of the line,
even when a snoop invalidates part of the line while the miss is in flight.

A write hits when the line is present in M or E and every sector it writes in
part is valid. Its byte enables merge into the sectors in stage 3 and the line
becomes M with those sectors valid and dirty. Otherwise it takes a miss entry,
its data and byte enables wait in a RAM row of that entry, and RdUnique asks
for every sector the write covers only in part (a zero mask is an upgrade).
A write to a line with a miss or a writeback in flight waits for the next
completion or freed writeback entry. WriteDone is sent once the bytes are
merged, and at once for a write with no sector (``MASK`` zero).

Writes are pipelined and stay in order. The write intake gathers each
WriteSectors into one of eight entries, with the fields in flops and the bytes
in a RAM that stage 2 reads for the merge in stage 3. Stage 0 issues the entry
at the issue pointer, and stage 3 releases it once it has merged, taken a miss
entry or finished empty. Whether an entry waits at the issue pointer, whether
the intake has room (``s_wrt_ready``) and which entry the next push writes are
registers of their own, loaded from the pointers' next values, so neither
stage 0 nor the entries' write enables wait for a compare or decode of the
pointers. A write that must wait in stage 2 sets the issue pointer back to
itself and bumps a 2-bit generation count, so the younger writes already in
stages 0 and 1 die in stage 2 and are issued again behind it. It then sleeps
until the next completion or freed writeback entry, unless one came while it
was in flight. A write that only met a bank conflict goes round again at once.

================================================  ==================
write stream into owned lines                     writes per cycle
================================================  ==================
one beat, full sectors                            1.0
one beat, a different sector written in part      1.0
one beat, the same sector written in part         0.5
full line (two beats each)                        0.5, the beat rate
================================================  ==================

Partial writes to one sector are held to one every two cycles because each
needs a read and a write of the same single-port bank.

Fill beats go through two lanes, one per half, so both halves of a line can
be written in the same cycle. A lane writes its four banks in any cycle where
stages 2 and 4 leave them free, and writes only sectors the entry does not
hold valid. The entry records the sectors written and those that came dirty.
A sector that comes dirty is kept dirty even where we held it valid, because
the previous owner's dirty data now lives only with us. The home echoes only
the txn of a request it holds, so Comp and fill beats always name a valid
entry, and the miss table checker asserts that.

Once Comp and every beat of the halves in Comp's mask are in, the entry offers
a completion. The completion writes the tag, writes the state (below), reads
the line for its waiters, pushes CompAck and frees the entry. Its tracker
number is not handed out again until the CompAck has left the client, so the
home never sees a number reused before its CompAck.

=================  ===========================================================
completion         new state entry
=================  ===========================================================
read               Comp's state, except M when Comp says E and the line still
                   holds dirty sectors; valid = held | filled; dirty = held
                   dirty | filled dirty
write              M; the write's sectors also valid and dirty; the merged
                   bytes are written in stage 4, or whole sectors in stage 2
error              the line is left as it was and a way taken for the miss goes
                   back to I; CompAck is still sent; answers are ReadError or
                   WriteDone with the home's error code
=================  ===========================================================

The home never sees a write turn our line from E to M (a write hit, or the
completion of a RdUnique that the home answered with E), so a later read
miss on that line may come back as E. We keep M in that case,
because a SnpShared would otherwise take the line to S and hand the dirty
sectors to a home that treats them as a clean copy.

Snoops
~~~~~~

=====================================  =========================================
snoop finds                            answer
=====================================  =========================================
the line present                       SnpResp with the new state, and the dirty
                                       sectors as snoop data. SnpShared turns M
                                       into O and E into S; SnpInvalid leaves I
the line present with a miss in        as above; a SnpInvalid also clears the
flight                                 sectors every miss entry of the line
                                       holds, so the fill writes them
a miss in flight and no copy           SnpResp I, no data
the line in the writeback buffer       SnpResp I with the buffered dirty
                                       sectors; the WriteBack still goes out and
                                       the home drops it as stale
nothing                                SnpResp I, no data
=====================================  =========================================

Snoop data goes out as the dirty halves in order and always ends with a
half-1 beat, whose ``sectors`` are zero when no high sector is dirty. The home
sends no snoop of a line between Comp and CompAck, and finishes a
snoop's transaction only after our SnpResp, so a fill never arrives before a
snoop that the home ordered ahead of our request.

Writeback buffer
~~~~~~~~~~~~~~~~

An entry holds the line address and dirty mask in flops and the line in a
one-read one-write RAM. The sender takes entries in allocation order: the
WriteBack request, then the dirty halves as WRITE_BACK data. Requests go one
a cycle without waiting for data, and each entry whose request has gone joins
a data queue, a cycle later, so the RAM read of its line comes at least a
cycle after stage 3 wrote it. The sender reads one line a cycle into a
two-line queue whose head sends its dirty halves, and reads ahead whenever
the queue will have room, counting the head that leaves in that cycle, so
back-to-back entries stream at one beat a cycle. A snoop's read of the
buffer takes the RAM first, and the sender's read waits a cycle. The entry stays
until WbAck has arrived and its data has left, in either order (interface
specification, Requests from the agent), and while it is there a read or
write of the line waits in the retry queue or the write intake.

Statistics
~~~~~~~~~~

==================  ==========================================================
pulse               meaning
==================  ==========================================================
``stat_hit``        a read found every sector it needs valid in stage 2
``stat_miss``       a read or write took a miss entry
``stat_snoop``      a snoop passed stage 2
``stat_writeback``  a dirty victim took a writeback entry
==================  ==========================================================

Link down
~~~~~~~~~

Every request carries the link epoch, a 4-bit count of ``link_down`` pulses.
A request from before a link down finishes its local work (its miss
completes and fills the cache), and the answer queue drops its answer. A
request would be answered wrongly only if it lived through sixteen link downs.

The link port drops the rest of a packet at link down, so a WriteSectors may
be cut after its first beat. The write intake drops such a write and starts
the next beat at slot zero, as a new packet. A write whose last beat was
taken is whole and is performed like any other request from before the link
down.

Fabric port (``rk_fabric_port``)
--------------------------------

The fabric port turns the client's valid/ready streams into the fabric's
credited channels. Each outbound channel (requests, recall-class requests,
responses, data) has a credit counter that starts at zero and counts the
home's credit pulses, and a beat leaves from an output register only with a
credit. Inbound snoops, responses and data land in 16-entry buffers; after
reset we return 16 credits on each, one pulse a cycle, and then one per entry
taken. The data buffer keeps its beats in register-file macros and hands them
to a two-beat flop queue, from which the client or the proxy takes them, so
the client's ready never reaches the macros' read enables. The queue costs a
fill beat one cycle, and a beat's credit goes back when it leaves the queue. RecallDone and DeviceFlushDone are routed to the recall path and
always taken. Inbound data of kind MEM_WRITE goes to the device-range proxy,
and the rest to the client. Outbound responses and data come from the client
and the proxy, one beat a cycle by round robin. ``s_fab_req`` belongs to the
proxy, which has its own buffer and returns its own credits.

RecallLine has its own credit class and 32 trackers of its own, which hold the
recall tag and line while the request is outstanding. A recall goes ahead of a
client request in the same cycle, and a client request stalled for normal
credits never holds a recall back. The recall path meets the port at the
signals below.

========================  ===  ===========================================================
signal                    dir  meaning
========================  ===  ===========================================================
``s_recall_*``            in   a RecallLine to send (``valid``, ``ready``, ``tag[4:0]``,
                               ``line[44:0]``); ready when a recall credit and a tracker
                               are free
``m_recall_done_*``       out  RecallDone (``valid``, ``tag``, ``line``, ``err``) with the
                               tag and line the recall was sent with; always taken
``m_flush_done_valid``    out  DeviceFlushDone from the home; always taken
========================  ===  ===========================================================

==================  ============  ===========================================
``txn`` range       owner         echoed in
==================  ============  ===========================================
0x00 to 0x7F        miss entry    Comp, fill data, errors
0x80 to 0x9F        writeback     WbAck
0xA0 to 0xBF        recall        RecallDone
==================  ============  ===========================================

Checkers
~~~~~~~~

====================================  =============================================
checker                               rules
====================================  =============================================
``rk_client_checker``                 every client channel held until taken with a
                                      stable payload, except that ``s_req`` and
                                      ``s_wrt`` may drop a packet in the
                                      ``link_down`` cycle or the cycle after;
                                      ReadData beats of 1 to 4 slots
``rk_client_pipe_checker``            no line valid in two ways of a set; no push
                                      into a full queue; allocation only with a free
                                      entry and writeback entry; no data bank read
                                      and written in one cycle, nor written in
                                      stages 2 and 4 at once; no two operations on
                                      one set in stages 1 and 2 but a read behind a
                                      snoop; no write slot read in the cycle after
                                      another
``rk_client_mshr_checker``            a new entry only for a line with no entry, a
                                      follow-up only behind exactly one last
                                      entry; entries of a line retire in order,
                                      and a retiring entry matches in the CAM
                                      exactly when it has a follow-up; an entry is
                                      reused only after its CompAck; waiters
                                      attach only to a matching entry with room;
                                      Comp, fill, issue and retire only for valid
                                      entries
``rk_client_wbuf_checker``            one entry per line, allocation only of a free
                                      entry, WbAck only for a valid entry, no entry
                                      freed while its data is sent
``rk_client_write_intake_checker``    entries held, issued, rewound, read and
                                      released in pointer order; a packet's first
                                      beat at slot zero; the header stable across a
                                      packet's beats; full beats until the last,
                                      which brings the slot count to the popcount of
                                      ``MASK`` plus ``PARTIAL``
``rk_client_owner_checker``           one owner of a line's dirty sectors among the
                                      cache, the miss entries and the writeback
                                      buffer, the line's front miss entry holding
                                      the cache's copy; a dirty victim left in I
                                      as it moves to the buffer; no sector of a
                                      miss entry both held valid and filled, nor
                                      written by a fill lane; a snoop that meets a
                                      miss or the writeback buffer answered as
                                      under Snoops; a read's fill in the state of
                                      the home's Comp
``rk_client_retry_checker``           a parked read with no budget only while a miss
                                      or writeback is in flight; with neither in
                                      flight, the head leaves within 8 cycles in
                                      which no snoop, write merge or full answer
                                      queue holds the slot
``rk_fabric_port_checker``            the home stays within the credits returned;
                                      RecallLine only in the recall class; one
                                      request a cycle; RecallDone only for a busy
                                      tracker
====================================  =============================================

Device-range proxy and recall path (``rk_proxy``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proxy is the home's memory controller for GPU memory. Every MemRd,
MemClaim and MemWr takes one of 128 proxy tags at intake and keeps it until
its last answer has been handed to the fabric port, and the tag is the
``TAG`` of the link packet. We hold room for every answer, so the link's RSP
and DAT channels are always ready and a device answer never waits behind
fabric credits. The recall path sits in the same block, because it has to
know which proxy answers and writes are still on their way.

=======================  =============================================================
module                   contents
=======================  =============================================================
``rk_proxy``             home request buffer (16, credits on ``s_fab_req``), intake,
                         MEM_WRITE data intake, the RSP and DAT input registers, RSP
                         answer intake, the queues and the output register towards
                         the home
``rk_proxy_tags``        tag table in flops, free-tag pick, line compare, the two
                         round-robin pickers for REQ and WRT
``rk_proxy_pick``        one such picker, a round robin in each group of 32 tags and
                         one among the groups
``rk_proxy_send``        MemRead and MemClaim header register; write data RAMs and
                         the MemWrite packer
``rk_proxy_deliver``     MemReadData intake, answer RAM and MEM_READ beats
``rk_host_recall``       32 recall entries, answer counts, RecallLine issue,
                         RecallAck, and the device-range flush after a reset
``rk_header_arb``        the link's RSP transmit channel shared by the client and
                         the recall path (in ``rk_host_agent``)
=======================  =============================================================

Tags and intake
^^^^^^^^^^^^^^^

A home request at the head of the buffer is taken in one cycle when a tag is
free, and it takes the lowest free tag. Reads and claims together may hold at
most 112 tags, so the last 16 are left for MemWr (interface specification,
Home requests for GPU memory). A read or claim that finds no tag moves to a
256-entry waiting queue (``rk_fifo_ram``) and gives its buffer entry back, so
the reads cannot fill the buffer in front of a MemWr. Waiting reads take tags
in order and ahead of the buffer, and a new read goes to the queue while any
read waits there. The buffer entry's credit goes back to the home two cycles
after it is taken.

Each tag holds the request (kind, line, ``txn``, mask) and a few flags:
``sent``, ``answered``, and for a write ``data_ready`` (every beat in) and
``accepted`` (MemWrAccept handed to the fabric port).

Order of one line
^^^^^^^^^^^^^^^^^

At intake the line is compared with the newest request of that line still in
the table. If that request still holds followers, the new one records it as
``ahead`` and waits. A write holds its followers until its MemWriteDone, and a
read or claim holds them only until it is sent. For example, MemWr(A),
MemRd(A), MemWr(A) leave as the first write, the read once that write is done,
and the second write once the read has been sent. A MemWr that takes a tag
while a read of its line still sits in the waiting queue goes first, and the
read then waits for it.

After a device-agent reset every unanswered request loses its ``sent`` flag
and goes again, but a follower of a write that is not done still waits for it.
Two requests that were both sent may go again in either order. That is
harmless, because a read and a write of one line are only both outstanding
while the device has the read parked behind a recall, which returns the new
data anyway.

Sending
^^^^^^^

The REQ sender picks a sendable read or claim by round robin and loads the
header register, one a cycle. Both pickers work in two levels, a round robin
within each group of 32 tags and one among the groups with a sendable tag, to
avoid two 128-bit carry chains in series. The WRT sender picks a sendable
write into a pick register, reads its two halves from the write data RAMs in
the next cycle, packs the sectors of its mask in ascending order in the one
after, and offers one or two data beats of up to four slots. The pick register
holds a copy of the tag for each RAM, to keep the address fan-out to every
tile out of the pick's cycle. A write is marked sent when it is picked, so it
cannot be picked twice, and it is sendable only after its MemWrAccept has
gone to the fabric port, so MemWrRetired can never overtake it. Nothing is
offered while the link is down, and ``link_down`` empties both senders and the
pick register.

Write data
^^^^^^^^^^

The fabric port hands MEM_WRITE beats to the proxy by kind. A table indexed by
the home's ``txn`` (256 entries) gives the tag of the MemWr that waits for
data and the halves still missing. Beats first enter a two-entry buffer in
the proxy, so the lookup is not on the path that pops the fabric port's data
buffer. A beat whose MemWr has not been taken yet waits there, and the beats
behind it, the client's fills among them, wait in the fabric port for a few
cycles at most. When the last half is in, MemWrAccept is queued, and the tag
table marks the data ready one cycle later.

Answers
^^^^^^^

RSP and DAT beats from the link port first enter an input register each, and
are checked in the next cycle. The recall path still counts a beat in these
registers as the link's until it leaves them, and a ``link_down`` drops it
together with the link's receive buffers. The registers cost every answer a
cycle and change no order.

MemClaimDone, MemWriteDone and MemError are checked against the tag table
(busy, sent, not answered, matching kind) and go into a 128-entry answer queue.
MemReadData beats are written to the answer RAM, one line per tag, and a
complete answer puts its tag in a 128-entry delivery queue, which is read out
as two MEM_READ beats. Both queues deliver in arrival order, which the recall
path depends on. Anything that fails the check is dropped and raises
``evt_protocol_error``. When a MemReadData completes in the same cycle as a
MemError for the same tag, the MemReadData is kept and the MemError fails.

Towards the home one output register serves DevFlushReq first, then
MemWrAccept and the answer queue by turns. A tag is freed when MemClaimDone,
MemError, MemWrRetired or the second MEM_READ beat is taken by the fabric
port.

======================================  =========================================
storage                                 size
======================================  =========================================
answer RAM (``rk_ram_1r1w``)            256 x 512 bits, a line per tag
write data RAMs (two ``rk_ram_1r1w``)   128 x 512 bits each, a half per RAM
tag table                               128 x 64 bits of request and flags, flops
``txn`` table                           256 x 10 bits, flops
read waiting queue (``rk_fifo_ram``)    256 x 65 bits
answer, delivery and accept queues      128 entries each, flops
======================================  =========================================

Recall path
^^^^^^^^^^^

A Recall takes the entry named by its ``TAG`` (the device's recall tracker,
0 to 31). It first spends a cycle in an input register of the proxy, and
answers that arrive in that cycle are counted as owed too, which only makes
the Recall wait for them. A Recall whose entry is still busy waits at the head
of the SNP channel, which only happens behind a recall abandoned at a
device-agent reset.

Every proxy answer that arrived before the Recall must reach the home first
(rule 5 on the protocol models page), and we count them per channel. The link
port reports the DAT and RSP headers it receives each cycle
(``stat_rx_headers``), and the proxy reports the answers it takes and those
it delivers. The owed count is the sum of headers still in the link's receive
buffers and answers held by the proxy. Both sums are registered, so the
adders after the link port's inputs never reach the 32 entries. The entry
takes the registered counts in the cycle after its Recall, less that cycle's
deliveries, and then counts them down with each delivery on that channel.
Because each channel delivers in arrival order, the entry reaches zero exactly
when every earlier answer is out. The count of the link's share is cleared in
the ``link_down`` cycle and the one after, because those buffers are emptied
then.

=============  ==============================================================
entry state    meaning and exits
=============  ==============================================================
IDLE           free; a Recall with this tag moves it to ANSWERS
ANSWERS        waits for both owed counts to reach zero, then LINES
LINES          sends one RecallLine per line of the mask; once every line
               has its RecallDone, takes a copy of the proxy writes to the
               region that are not done and goes to WRITES
WRITES         clears a write from the copy at its MemWriteDone; when the
               copy is empty, ACK
ACK            sends RecallAck, then IDLE
ORPHAN         abandoned at ``link_down`` with RecallLines still outstanding;
               IDLE once their RecallDones are in
=============  ==============================================================

RecallLines go out one a cycle from an output register to the fabric port's
``s_recall_*``, with the entry number as the recall tag. A two-level round
robin (four groups of eight entries) picks an entry in LINES into a pick
register, and in the next cycle the output register takes that entry's lowest
line still to be sent. An entry whose last line sits in the pick register is
not picked again, so one entry can still send a line every cycle. The pick
register is cleared at ``link_down``.

Only one entry a cycle can take its copy of the region's writes, so the region
compare over the tag table is built once. The lowest entry whose lines are all
done is picked into a register, and the copy is taken from the tag table in
the next cycle, its load held in four equal registers that each drive 32 of
the 128 tag bits of every entry. The copy is conservative: it also holds
writes accepted after the last RecallDone, which only delays the RecallAck.

RecallAck and DeviceFlushDone leave from one header register and reach the
link through ``rk_header_arb``, which alternates with the client's ReadError
and WriteDone and loads the winner into an output register. The register
keeps the client's issue logic off the packer's path, at the cost of a cycle
on ReadError and WriteDone.

Device-agent reset
^^^^^^^^^^^^^^^^^^

A ``link_down`` means the device was reset, or that we were. The pulse at
the end of our own reset is treated the same way, since at power-on the
device's filter is untrusted too. Then:

#. every unanswered request is marked to be sent again after bring-up, and
   answers already taken stay queued for the home;
#. every recall entry is dropped, or kept as ORPHAN until its outstanding
   RecallLines are done, and sends no RecallAck;
#. the flush waits until the answers the proxy held at ``link_down`` have been
   delivered, sends DevFlushReq, waits for DevFlushDone, takes a copy of the
   writes not yet done, and sends DeviceFlushDone once they are and the link is
   up.

A second device reset during the flush starts it again. DevFlushDone answers
to an earlier DevFlushReq are counted and skipped.

Throughput and capacity
^^^^^^^^^^^^^^^^^^^^^^^

==================================  ===========================================
item                                figure
==================================  ===========================================
home requests taken                 one a cycle while a tag is free
outstanding proxy requests          128, of which at most 112 MemRd and
                                    MemClaim, and up to 256 more reads waiting
                                    for a tag
MemRead and MemClaim sent           one header a cycle
MemWrite sent                       one data beat a cycle (a full line in two)
answers taken from the link         every cycle, RSP and DAT
MEM_READ beats to the home          one a cycle, shared with the client
RecallLine sent                     one a cycle, 32 recalls in flight
==================================  ===========================================

Statistics
^^^^^^^^^^

========================  ======================================================
pulse                     meaning
========================  ======================================================
``stat_proxy_read``       a MemRd took a tag
``stat_proxy_claim``      a MemClaim took a tag
``stat_proxy_write``      a MemWr took a tag
``stat_recall_rx``        a Recall took its entry
``stat_recall_line``      a RecallLine was taken by the fabric port
``recalls_in_flight``     recall entries not IDLE, one cycle late
``evt_memory_error``      an answer with a non-zero ``ERR``, with its code and line
========================  ======================================================

Checkers
^^^^^^^^

=============================  ===================================================
checker                        rules
=============================  ===================================================
``rk_proxy_checker``           the home stays within the request credits; the
                               accept and answer queues never overflow; REQ, WRT
                               and RSP held until taken with a stable payload,
                               except across ``link_down``; MemWrite beats of 1
                               to 4 slots, full until the last; answers, data and
                               RecallLine to the fabric port held until taken
``rk_proxy_tags_checker``      a tag is allocated only when free and freed only
                               when answered; reads and claims within 112 tags
                               and the count equal to the table; an answered
                               request was sent; no request sent while it waits;
                               a MemWrite only with its data and MemWrAccept
``rk_host_recall_checker``     RecallLine only after the owed answers are
                               delivered and never twice for one line; RecallDone
                               only for a line asked for; RecallAck only with
                               every line done; no delivery counted without an
                               answer held
=============================  ===================================================

Response distributor (``rk_distributor``)
------------------------------------------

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
256 rows. Bank *k* holds sector *k* of every slot. A ReadData beat is
registered on intake, and in the next cycle each of its slots is written to
the bank of its sector, which is found from the sector's rank among the set
bits of ``MASK``. For ``MASK`` = 0xB6 (sectors 1, 2, 4, 5 and 7), beat 0
writes sectors 1, 2, 4 and 5 from slots 0 to 3, and beat 1 writes sector 7
from slot 0.

A data-channel beat belongs to one packet and never carries a sector twice, so
no bank sees two writes in a cycle and ``s_dat_ready`` stays high. The R side
uses the separate read ports, so reads and writes never compete. Two sectors
for one bank in one flit arrive here as two beats on consecutive cycles.

Answer state
~~~~~~~~~~~~

=====================  ==========  ================================================
table                  size        contents
=====================  ==========  ================================================
arrived                256 x 8     sectors written, answered by ReadError or
                                   WriteDone, or given up by abort
errored                256 x 8     those of them that failed
waiter count           256 x 11    attached waiters not yet served
walk pending           256 x 1     an answer landed since the last walk
walk queue             256 x 8     the marked MSHRs, in the order they were marked
=====================  ==========  ================================================

A beat sets its sectors in ``arrived`` in the cycle it is written, and in
``errored`` too when the header's ``ERR`` is not zero. The last beat of a
packet completes the answer, which raises ``ans_valid`` one cycle later and
marks the MSHR for a walk. A ReadError sets its ``MASK`` in both tables and
gives ``ans_valid`` with ``ans_error``. A WriteDone sets all eight sectors
arrived, and all eight failed on an error, and gives ``wdone_valid``. An abort
fails every sector not yet arrived and then marks all eight arrived. Other RSP
opcodes are taken and ignored. ``ans_valid`` leaves through a four-entry
queue, and ``s_rsp_ready`` is held low while that queue holds more than one
answer, because ReadData answers enter it without back-pressure.

Both masks of an MSHR are cleared when a waiter attaches to it while its
waiter count is zero. Each request keeps at least one waiter until it is
answered, so a count of zero means the tag is free to be reused. This relies
on the first waiter of an MSHR attaching before any answer for it can arrive,
which holds because the request leaves after the attach.

The attach needs the MSHR's ``arrived`` mask and whether its waiter count is
zero (the MSHR is fresh). Both are read in the arrival cycle, a cycle before the attach takes
effect, to keep the 256-entry reads off the attach logic, and are registered
as the tables will stand after that cycle. A clear by the previous attach and
any beat, ReadError, WriteDone or abort of the same MSHR in the arrival cycle
are forwarded into the mask. The previous attach and any R or B serve of the
MSHR in that cycle are forwarded into the count, which is compared with the
value those events bring to zero, so no adder follows the read. The serve
matters most. When the last waiter of a request leaves in the arrival cycle,
the new waiter is the first of a possibly reused tag, and a lookup that missed
the serve would keep the old request's mask and return its stale sectors.

Readiness and per-ID order
~~~~~~~~~~~~~~~~~~~~~~~~~~

=======================  =============  ==========================================
state                    size           meaning
=======================  =============  ==========================================
data ready, head         1,024 x 2      the waiter's sectors have arrived; it is the
                                        oldest undispatched waiter of its ID
ID-list link             1,024 x 11     next waiter of the same ID and channel
ID-list tail             2,048 x 10     RAM: last undispatched waiter, per ID,
                                        with R and B lists apart
ID-list busy             2,048 x 1      the list holds a waiter
wait-list link           1,024 x 10     next waiter still waiting on the same MSHR
wait-list head, tail     256 x 21       per MSHR
needed sectors           1,024 x 19     RAM: sectors, channel and ID, read by the
                                        walker
=======================  =============  ==========================================

The needed sectors and the ID-list tails are in 1R1W RAMs, and the rest is
in flops, so an attach, a walk step and a promotion each finish in one cycle.
The tables in flops are read or written more than once a cycle, or at an
address known only in that cycle, so a RAM cannot hold them.

The waiter fields and ``abort`` are registered on arrival, so an attach takes
effect one cycle after ``wt_valid``. The ID list's tail and busy bit are read
in that arrival cycle. The tail RAM is read with the arriving waiter's list
as address and returns the table as it stood before the cycle's writes, so
an append to the same list in that cycle is registered as a bypass and
replaces the RAM's data at attach. The busy bit is registered as the table
will stand after the arrival cycle, with an append and any emptying dispatch
of the same list forwarded into it. The tail RAM's write address, the
attach's list, comes from eight copies of a register loaded with the
arriving list in every cycle (one copy per 256 lists, four of the 32 tiles
each). Its value matters only in a cycle that appends, and that cycle's
attach is always the previous cycle's arrival.

Attach
    The waiter is compared with its MSHR's ``arrived`` mask (writes need all
    eight sectors, and ``wt_error`` counts as ready). A ready waiter whose ID
    list is empty is dispatched at once. Otherwise it is appended to its ID
    list, and a waiter that is not ready also joins its MSHR's wait list.

Walk
    Marked MSHRs go to the walker one per cycle in the order they were
    marked. The walker detaches the MSHR's whole wait list and steps through
    it, one waiter per cycle. Each step reads the waiter's needed sectors and
    compares them with ``arrived`` in the next cycle. A ready waiter is marked data ready, and
    dispatched if it is the head of its ID. A waiter that still waits (its
    sectors belong to another request of the MSHR) is appended again.

Promotion
    Dispatching a waiter from its ID list puts its successor in an
    eight-entry promotion queue. In the next cycle the successor is dispatched
    if it is data ready, or marked as head so that the walker dispatches it
    later.

The B ready queue takes one waiter per cycle, from the attach first, then
promotion, then the walker. A promotion that loses holds. A walked write head
that loses goes into the promotion queue and is dispatched from there, so the
walker stalls only on a full promotion queue. The R ready queue takes two
waiters per cycle, one from the attach or promotion and one from the walker,
so a walked read head is never turned back and never takes a second place in
the promotion queue. Dispatches pass a register on their way to the ready
queues.
The B ready queue is an ``rk_fifo_ram`` of 1,024 entries. The R ready queue is
two of 512 entries, written and read in turn, which keeps the dispatch order.
The two never differ by more than one waiter, so every waiter finds room and a
dispatch never waits. The walk bit is set in the same edge as the ``arrived``
mask, and a detach comes at least one cycle later, so a waiter that compared
against an older mask is always already in the list it detaches.

An answer, a ReadError or WriteDone and an abort can each mark an MSHR in one
cycle, so the walk queue takes up to three MSHRs per cycle. An MSHR whose walk
is still pending is not queued again, so the queue never holds more than the
256 MSHRs. We walk in marking order because the MSHRs answered first usually
hold the oldest waiters of their IDs, where a pick by MSHR number could leave
the oldest read of every ID waiting behind higher marked MSHRs for hundreds of
cycles. Marking order still differs from the age of the lines when answers
overtake each other. With eight 16-byte reads per answer on eight IDs, the
oldest line's answer can land after four younger ones and wait behind their
32 walk steps, so R pauses for up to 8 cycles. The walker steps one waiter a
cycle, the rate the reads arrive, so R does not win that time back and runs
slightly below one beat a cycle.

Some operations meet on one list in one cycle, and each has a fixed outcome:

* A waiter attaches to an ID list while its tail is dispatched. The new waiter
  is taken as the successor, and the list stays busy.
* The walker marks ready the waiter that promotion is checking. Promotion
  dispatches it.
* The walker appends a waiter to a wait list that an attach also appends to.
  The walked waiter goes first.
* A wait list is detached while a waiter is appended to it. The waiter starts
  the new, empty list.

R channel
~~~~~~~~~

A dispatched read leaves the R ready queue, reads its burst fields from the
read payload RAM (written at attach) and waits in a four-entry burst queue.
Its error state is settled there from ``wt_error`` and ``errored``. The beat
generator works on the head burst one beat per cycle, reading the four banks of
the beat's half-line at the MSHR's row. It keeps only the burst's lanes, from
the beat address up to the end of its size container, and zeroes the rest.
The next address is the aligned address plus the size, wrapped at
``(len + 1) << size`` for WRAP. A failed waiter reads no bank and gives zero
data with SLVERR on every beat. Beats are issued only against free places in
the four-entry output queue that drives R, so back-pressure never loses a bank
read in flight.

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

B channel and service
~~~~~~~~~~~~~~~~~~~~~

A dispatched write reads its ID and MSHR from the write payload RAM, settles
SLVERR from ``wt_error`` or the MSHR's ``errored`` mask, and moves into the B
register. A waiter is served when its last R beat or its B is taken, and
``srv_*`` reports it through a four-entry queue. R and B can both finish in one
cycle while ``srv`` carries one, and R cannot be held, so a B is raised only
while that queue holds at most one entry.

Checkers
~~~~~~~~

==================================  ==============================================
checker                             rules
==================================  ==============================================
``rk_distributor_checker``          R and B held until taken with a stable payload;
                                    no valid or ready in reset or in the cycle
                                    after; a burst keeps its ID to its last beat;
                                    every waiter served once, on its own channel,
                                    in attach order per ID
``rk_distributor_queue_checker``    the two-push queues never overflow
``rk_distributor_bank_checker``     each beat writes exactly its slots, inside
                                    ``MASK``
``rk_distributor_ready_checker``    the R and B ready queues always have room
``rk_distributor_lookup_checker``   the ID list's busy bit and tail registered in
                                    the arrival cycle equal the table at attach
``rk_distributor_arrival_checker``  the ``arrived`` mask and fresh state
                                    registered in the arrival cycle equal the
                                    tables at attach; walks start on marked
                                    MSHRs, oldest mark first
==================================  ==============================================

Remote filter (``rk_filter``)
-----------------------------

The filter remembers, for every 1 KB region of GPU memory that a host cache
may hold lines of, which of its eight lines were granted to the host. It sits
between the host-request handler, which inserts lines, and the GPU L2, which
looks lines up, and it evicts regions from the host with its own recall
trackers when a set runs out of ways. ``rk_filter`` holds the trust flag and
the entry count and connects the parts below.

=======================  ==========================================================
module                   contents
=======================  ==========================================================
``rk_filter_pipe``       issue, the set RAM, the five-stage pipeline, pseudo-LRU
                         and victim-queue flags per set, the victim queue
``rk_recall_table``      the 32 recall trackers, the answer counts, Recall output
                         and RecallAck intake
``rk_filter_walk``       the drain walk
=======================  ==========================================================

Sets and entries
~~~~~~~~~~~~~~~~

A line's region number is its line address without the low three bits. The
low ``SET_W`` bits of the region number (10 at 8,192 entries) pick the set and
the rest are the tag. A set is one row of the set RAM, eight entries side by
side, way 0 in the low bits.

=================  ==============  ================================================
entry field        bits (full)     meaning
=================  ==============  ================================================
present            7:0             line *n* of the region was granted to the host
tag                39:8            region number above the set bits
state              41:40           0 invalid, 1 valid, 2 recalling
=================  ==============  ================================================

At full size a row is 336 bits and the RAM is one ``rk_ram_sp`` of 1,024 rows,
which synthesis builds from 44 macros. Its enable, write enable and address
come from eight copies of the port registers (one per 128 sets), and each
copy drives five or six macros. The 64-entry loopback size has 8 sets
with 39-bit tags. Per set we also keep, in flops, seven tree pseudo-LRU bits
and two flags of the victim queue (queued, and starved: a request parked on
the full set since its last recall completed). After reset the pipeline
writes a zero row into every set, one a cycle, before it takes host
operations (1,024 cycles at full size). Lookups are taken during that time
and answer host-held, and ``filter_trusted`` rises only after the clear, even
when DeviceFlushDone came earlier.

Pipeline
~~~~~~~~

Every operation passes the same five stages. One operation enters per cycle,
picked in this order: a drain step, a recall completion, a host operation, a
victim pick, a lookup. The drain step goes first because otherwise host
operations offered in every cycle would hold the walk back for as long as they
last. It has one step in flight and takes at most one cycle in five. After a
drain step that decided on a bypassed row, the pick takes only lookups until
the step's repeat (Drain walk).

=====  =====================================================================
stage  work
=====  =====================================================================
pick   pick the operation and load the RAM port registers with its set
0      read the set from the RAM
1      register the row, compare it with the drain range, and compare the set
       with the three operations ahead
2      decide: take the newest row, compare the eight tags, choose the action,
       update pseudo-LRU and the set flags, claim a recall tracker
3      hold the new row, and drive the results on ``m_hop``, ``m_lookup``,
       ``m_wake`` and ``m_snap``
4      write the row back if it changed
=====  =====================================================================

The RAM has a single port, and only registers drive it: the pick loads the
port registers for the next cycle. A write-back takes the port for its cycle,
so nothing is picked in the cycle before it, when the operation sits in
stage 3. Lookups, completions that find nothing to change, and host
operations whose presence bit is already set do not write. Results therefore
leave four cycles after an operation is taken, in the order operations were
taken. Wakes leave from the same stage, and a wake therefore always follows
the PARKED results that it releases. A request that parks after a wake of its
set was decided after that completion, and the set then has a recall under
way or queued that will wake it again.

The write-back waits a cycle in stage 3 because the pick must know whether
the next cycle's port is free. Were the write in the cycle after decide, the
pick would wait for the decision and the whole decide logic would sit in
front of the 44 macros.

An operation reads its row in stage 0, but three older operations may still
change that set: the one in stage 3 while it decides, the one writing back,
and the one that wrote back in the cycle before. Anything older had written
back before the read, because no read shares a cycle with a write-back. At
decide the row is taken from the newest of these that changed the same set,
else from the RAM. The set compares are done in stage 1, so decide only sees
three select bits. Our depth is the protocol model's (read, data, decide,
decided, write-back), so its rule maps one to one: stages 3 and 4 are the
model's last two stages and the register is its previous write-back.

For example, take a MemRead H of a new region R and lookups L1, L2 and L3 of
its line, reading the set in cycles 1, 2, 3 and 4. H decides in cycle 3,
waits in stage 3 in cycle 4 and writes back in cycle 5, so nothing reads in
cycle 5. L1 decides in cycle 4 with H's row from stage 3 and L2 in cycle 5
with the row being written. L3 read the set before the write and decides in
cycle 6 with the previous write-back. All three answer host-held.

Pseudo-LRU bits, the queued and starved flags and the tracker claim are read
and written only at decide and need no bypass. Trust is sampled when an
operation is taken and travels with it.

A RecallAck reaches the pipeline two cycles after it arrives (the tracker
turns DONE, then enters the completion register). Lookups are held off while
a tracker is DONE, so a lookup taken after a RecallAck decides after its
completion and answers not held, as the specification requires. Host
operations are not held off, because a request decided before the completion
parks and is replayed by its wake.

Operations
~~~~~~~~~~

=======================  ===============================================================
operation                decision
=======================  ===============================================================
lookup                   host-held if the filter is untrusted, or if an entry of the
                         region is valid or recalling with the line's presence bit set
MemWrite check           GRANTED if the line is covered as above or the filter is
                         untrusted, else UNCOVERED. It never parks or writes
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

A set never has more than one entry recalling. A host operation on a full
set with a recall under way parks and waits for that recall, and the drain
leaves such a set for its next pass. A victim is therefore only chosen when
all eight entries are valid, and the pseudo-LRU way is always one of them.

Pseudo-LRU is touched by a grant or insertion only. A wake (``m_wake_set``)
tells the handler to offer every operation parked on the set again. A
starved set keeps at most one place in the victim queue, which has one entry
per set (``rk_fifo_ram``) and cannot fill. A victim pick enters
only while a tracker is free, one at a time, and takes the queue head. The
tracker can still be claimed by an operation ahead of it, and the set then
goes to the back of the queue. We start a new recall from a host operation
only while the queue is empty, to serve a set that waited first.

Recall trackers
~~~~~~~~~~~~~~~

A tracker is claimed at decide and loaded with the region, mask and way in
the next cycle, when ``m_snap_valid`` shows the region to the handler. The
mask is the entry's presence bits, which cannot change while it recalls.

============  ==============================================================
state         exit
============  ==============================================================
SNAP          next cycle (``s_recall_blocked`` is not valid yet)
BLOCKED       ``s_recall_blocked[r]`` low: DRAINING
DRAINING      each channel has sent past the tracker's mark: READY
READY         chosen by round robin for the Recall output register: OFFERED
OFFERED       taken with the link up: SENT, taken while down: READY
SENT          RecallAck: DONE. ``link_down``: READY, so it is sent again
DONE          handed to the pipeline as a completion: COMPLETING
COMPLETING    the completion decides: FREE
============  ==============================================================

The Recall must leave after every answer that the blocking handler trackers
handed to the link port. The packer can send an RSP answer taken later ahead
of a DAT answer held back by DAT credits, but each channel keeps its own
order. We therefore keep four free-running 6-bit counts, DAT and RSP answers
taken and sent, and the sent counts jump to the taken counts while the link
is down, since the packer then drops what it holds. In SNAP, and in every
BLOCKED cycle with ``s_recall_blocked[r]`` high, the tracker copies the taken
counts (including this cycle's) into its two marks. In DRAINING a channel is
passed once its sent count minus the mark has a clear sign bit, which is
exact while the link port holds fewer than 32 answers of a channel (its
queues hold 8 headers and 4 data packets). A passed channel is latched in a
flag, because its sent count runs on while the tracker waits for the other
channel and would wrap past the mark after 32 more answers. A stream of
answers to other regions taken after the marks never holds the Recall back.

For example, a tracker unblocks with marks DAT 17 and RSP 40 while the sent
counts are DAT 15 and RSP 40. RSP is passed at once, and DAT once two more
DAT headers have gone, whatever else the handler sends meanwhile. The timing
is fixed: a flit taken by the link layer in cycle *t* shows in the sent
counts at *t* + 1, the tracker is READY at *t* + 2, and its Recall is offered
at *t* + 3 if no other tracker is READY.

A Recall is offered only while ``link_up`` is high, and once offered it stays
until taken. A RecallAck for a tracker that is not SENT is counted in
``evt_protocol_error`` and changes nothing. ``stat_recall_done`` pulses for
the other RecallAcks, ``stat_recall`` for each tracker claimed,
``stat_victim_wait`` when a host operation queues its set, and
``stat_parked`` for each PARKED result. ``recalls_in_flight`` counts trackers
that are not FREE and ``filter_valid_count`` the entries that are valid or
recalling.

Drain walk
~~~~~~~~~~

The walk visits the sets that the range maps to, starting at the set of
``first``, and sends one drain step at a time into the pipeline, one every
five cycles (the drain's length is given in the interface specification,
Command ring). Comparing 42-bit region numbers in the pipeline would cost a
stage, so the walk turns
the range into tag bounds for the set it visits: a region of set *s* with tag
*t* lies in [first, limit) when *t* is at least first's tag (plus one if *s*
is below first's set) and below limit's tag (plus one if *s* is below
limit's set). Stage 1 compares the row's eight tags with these bounds.

The walk makes one pass and stays on a set until the set is done. A step
carries a way mask (``m_walk_ways``), all ones at the first visit. Decide
starts a recall on the lowest way of the mask that holds a valid entry of
the range, if the set has no recall under way and a tracker is free, and
returns in ``walk_result_ways`` the ways of the mask that still hold a valid
entry of the range and got no recall. A way drops out of the mask once its
entry is recalling (by this drain or by a victim pick), freed, or out of the
range, so the set is left after at most eight recalls. An entry inserted
after the first visit is recalled only if it lands in a way still in the
mask. A step whose row came from a bypass returns its mask unchanged and is
repeated, because stage 1 compared the tags of the row as read. When the mask
comes back empty the walk moves to the next set.

Were nothing else done, writes to the walked set just ahead of every step
could repeat it for as long as they last. After a bypassed step the pipeline
therefore takes nothing but lookups until the repeat is picked, and the repeat
waits three cycles after the result (``HOLD_CYCLES``). Every write that was
already in the pipeline has then written back before the repeat reads the
set, and no other write enters behind it, so the repeat decides on the row as
read. A step and its repeat take at most 17 cycles, whatever the host
operations do, and the hold costs host operations at most five cycles per
bypassed step.

After the last set the walk notes the recall trackers that are busy
(``busy_trackers`` from the recall table) and waits until each of them has
been FREE for a cycle, then pulses ``m_drain_done``. Every recall that the
drain started or found under way is among them, since a recall started by
the last step is claimed in the cycle its result arrives. Victim recalls
under way at that point are waited for too. A 4 KB range touches four sets
and ends a few cycles after its last RecallAck, while a range of 1,024
regions or more visits every set once.

Checkers
~~~~~~~~

==============================  ================================================
checker                         rules
==============================  ================================================
``rk_filter_checker``           handshakes of lookups, host operations, drains
                                and Recall; no ready in reset; every lookup and
                                host operation answered four cycles after it was
                                taken, in order; lookups held while untrusted;
                                MemWrite never parked, an insert never
                                UNCOVERED; counts within their sizes; a protocol
                                error only on a RecallAck; Recall header well
                                formed
``rk_filter_pipe_checker``      the row at decide equals the checker's own copy
                                of the set as last decided; one issue per cycle;
                                no read in a write-back or clear cycle; one entry
                                per region, one recall per set and legal entries
                                in every written row; a completion finds its
                                entry recalling; a victim is valid; the victim
                                queue has room for every push; a granted read
                                leaves its line in the new row; an entry keeps
                                its tag, lines and recall until its own
                                completion; a lookup of a present line answers
                                host-held
``rk_recall_table_checker``     claim only of a free tracker and release only of
                                a completing one; busy count; no two trackers on
                                one set; a Recall offered only unblocked, while
                                up and for the offered tracker; the link port
                                holds fewer answers than half the count range;
                                the rules of the recall proofs (formal section
                                of the verification document)
``rk_filter_walk_checker``      one done for every drain taken; every entry of
                                the range held when the drain was taken is
                                recalling when the walk leaves its set and has
                                completed its recall by done; the walk recalls
                                only entries of its range; the drain's length
                                within the specification's bound
==============================  ================================================

Timing
~~~~~~

The filter's latest path runs from the set number through the pseudo-LRU
read to the victim's tag, and each copy of the RAM port registers drives at
most six macros. The drain walk subtracts the set-index and tag parts of its
range apart and applies the borrow a cycle later, to keep a 43-bit
subtraction out of one cycle. The filter's figures after synthesis and
layout are given in Synthesis and layout.

Maintenance engine (``rk_maint``)
---------------------------------

The engine runs the command ring one command at a time, in ring order. It
fetches a 64-byte beat of the ring (two commands) over its own read master,
decodes the command at ``RING_DONE`` and drives the unit that does the work:
the GPU port's flush port, the L1 invalidation port through the GPU memory
arbiter, or the filter's drain port. A command is complete when that work is
done, and the next fetch starts only then, so a FENCE needs no state of its
own. Commands are rare driver events, so nothing here is pipelined.

==============================================  =====  ===============================================
signal                                          dir    meaning
==============================================  =====  ===============================================
``cfg_ring_base``, ``cfg_ring_log_size``,       in     from the registers
``cfg_ring_tail``, ``cfg_ring_enable``
``ring_restart``, ``ring_clear``                in     pulses from the registers (RESTART written,
                                                       base or size written while disabled)
``ring_head``, ``ring_done``, ``ring_busy``,    out    to the registers
``ring_stopped``
``evt_ring_complete``                           out    pulse: a command with ``IRQ`` completed
``evt_ring_error``, ``evt_ring_cause``,         out    pulse with the cause (1 malformed, 2 fetch
``evt_ring_index``                                     error) and the command's index
``m_axi_ar*``, ``m_axi_r*``                     out    ring fetch, ID 0x80, to the arbiter
``m_inval_*``, ``s_inval_ack``                  out    page invalidation, to the arbiter
``m_drain_*``, ``s_drain_done``,                out    the filter's drain port, mirrored
``filter_trusted``
``m_flush_valid/ready``, ``m_flush_line``,      out    the GPU port's flush port, mirrored
``m_flush_size``, ``s_flush_drained``,
``m_flush_release``
==============================================  =====  ===============================================

Sequence
~~~~~~~~

===================  ===========================================================
state                work and exit
===================  ===========================================================
IDLE                 waits until the ring is enabled, not stopped and
                     ``RING_DONE`` differs from ``RING_TAIL``; goes to DECODE
                     with the spare command if one is held, or else to TRUST
TRUST                waits for ``filter_trusted``
RECALL, RECALL_WAIT  drains the ring line's 1 KB region from the filter
                     (``[region, region + 1)``) and waits for ``s_drain_done``
FETCH, FETCH_WAIT    reads the 64-byte beat (one beat, INCR, size 6); an
                     error response stops the ring with cause 2
DECODE               checks the command; a malformed one stops the ring with
                     cause 1, any other advances ``RING_HEAD``
FLUSH, FLUSH_WAIT    PAGE_FLUSH: starts the GPU port's flush and waits for
                     ``s_flush_drained``
INVAL, INVAL_WAIT    invalidates the page (``m_inval_size`` 2 or 3) and waits
                     for its acknowledgement
DRAIN, DRAIN_WAIT    FILTER_DRAIN: drains ``[ADDR, LIMIT)`` by 1 KB regions and
                     waits for ``s_drain_done``
COMPLETE             advances ``RING_DONE``, pulses ``m_flush_release`` after a
                     flush, and raises ``evt_ring_complete`` a cycle later when
                     ``IRQ`` is set
===================  ===========================================================

The drain before every fetch keeps rule 17 of the protocol models: a ring
line that CPU stores left dirty in a CPU cache is recalled to GPU memory
before we read it (interface specification, Command ring). A region the
filter does not hold drains in a few cycles.

Ring pointers
~~~~~~~~~~~~~

The pointers follow the interface specification (Command ring).
``RING_HEAD`` moves in DECODE, which puts it one ahead of ``RING_DONE`` while
a command runs. Command *i* is read from ``RING_BASE | 32i``, rounded down to
64 bytes, which relies on the base being aligned to the ring size.

The odd command of a beat is kept as a spare when the even one is fetched,
but only if ``RING_TAIL`` was already past it when the fetch started. A
command published later may have been stored after our recall, so it is
fetched again. For example, with ``RING_TAIL`` at 1 the engine fetches beat 0
for command 0, and once the driver moves the tail to 4 it fetches beat 0 again
for command 1 and then beat 1 once for commands 2 and 3.

A stop leaves both pointers at the failed command, and ``ring_restart``
clears ``ring_stopped`` so that IDLE fetches it again. Clearing
``cfg_ring_enable`` drops the spare and lets the running command finish. ``ring_clear`` sets both pointers to zero at once, and a
command still running then completes without moving them. A device-agent
reset clears everything. A link down changes nothing here, and a flush under
way still completes because the GPU port aborts the MSHRs that were waiting
on the link.

Decode
~~~~~~

DECODE checks the command against the malformed cases of the interface
specification (Command ring), with its 53-bit compare of ``LIMIT`` and
``ADDR``, from the command register into the next state in one cycle. The latest path runs from
``cfg_ring_log_size`` through the count of published commands. The ring
line's region is incremented in TRUST, a cycle after the fetch address is
formed, to keep that adder off the path from the base register.

Checkers
~~~~~~~~

``rk_maint_checker`` holds AR, drain, flush and invalidation requests until
taken with a stable payload, and checks that only one of them is offered at a
time, that every fetch follows a drain of the ring line's region that started
with the filter trusted, that R and ``s_inval_ack`` come only while the engine
waits for them, that a flush is released only after ``s_flush_drained``, that
the pointers stay inside the ring with ``RING_HEAD`` one ahead of
``RING_DONE`` exactly while a command runs, and that every error stops the
ring.

GPU memory arbiter (``rk_mem_arb``)
-----------------------------------

The arbiter shares the GPU memory master and the L1 invalidation port between
the host-request handler (IDs below 0x80) and the maintenance engine (ID
0x80). Both arbitrations are round robin between the two, combinational from
the request to ``m_axi_arvalid`` or ``m_inval_valid``. A grant that is not
taken in its cycle is locked until it is, so the payload never changes under
a waiting valid. The engine has at most one fetch outstanding and the grant
alternates whenever both ask, so a handler read waits behind one fetch at
most.

AW and W pass straight through from the handler, and B goes back to it, since
the engine never writes. R goes to the engine when bit 7 of ``m_axi_rid`` is
set and to the handler otherwise, and ``m_axi_rready`` is the ready of the
requester it goes to.

Acknowledgements of invalidations come in request order, so the order queue
only has to remember where the engine's invalidation stands among the
handler's. The engine waits for its acknowledgement before the next page, and
the arbiter holds a second engine request back in any case, so two counts
replace the queue: ``outstanding`` (invalidations taken and not yet
acknowledged) and, while the engine's is outstanding, ``ahead`` (the
acknowledgements still due before it). The engine's request copies
``outstanding`` into ``ahead``, every acknowledgement while ``ahead`` is not
zero counts it down and goes to the handler, and the one that finds it at
zero goes to the engine. For example, with five line invalidations
outstanding, a page invalidation taken in a cycle with one acknowledgement
sets ``ahead`` to four, and the engine gets the fifth acknowledgement after
that. The counts are 9 bits (``INVAL_COUNT_W``), far more than the handler's
128 trackers and the engine can have outstanding.

``rk_mem_arb_checker`` holds AR and the invalidation until taken with a stable
payload, checks the ID ranges of both requesters, that the engine is never
granted twice in a row while a handler read waits, that every R beat and every
acknowledgement goes to exactly one requester, that an acknowledgement comes
only with one outstanding, and that the engine has at most one invalidation
outstanding and it stays inside the outstanding count.

Host-request handler (``rk_host_handler``)
------------------------------------------

The handler serves the host agent's MemRead, MemClaim and MemWrite with 128
trackers. A request takes a tracker and walks it through a fixed series of
steps: the filter operation, the line order, the GPU L1 invalidation, the GPU
memory access and the answer. Each step waits in its own state of the tracker
table, and each step picks one waiting tracker a cycle by round robin. A
stream of full-line MemReads to different lines is therefore bounded by the
trackers and the GPU memory latency only, and a later request can overtake an
earlier one that waits on another line.

==============================  =================================================
module                          contents
==============================  =================================================
``rk_host_handler``             allocation, the filter operation queue, the
                                picks and output registers of every step, error
                                events
``rk_host_handler_intake``      REQ and WRT intake, MemWrite staging and
                                expansion to line order
``rk_host_handler_table``       the trackers in flops, with the line, wake set
                                and snapshot compares
``rk_host_handler_write``       write data per tracker (RAM of 128 x 1,152 bits)
                                and the W channel
``rk_host_handler_read``        read data per tracker (RAM of 256 x 512 bits) and
                                the DAT channel
==============================  =================================================

Tracker states
~~~~~~~~~~~~~~

===============  ==========================================================
state            the tracker waits for
===============  ==========================================================
``FILTER``       its filter operation to be offered and answered
``PARKED``       a wake of its set
``REPLAY``       the pick that offers its operation again
``LINK``         its place in the line's order (two cycles after the result)
``ORDER``        the request ahead of it on the line to finish its memory
                 access
``INVAL``        the pick that offers its line invalidation
``INVAL_WAIT``   the invalidation acknowledgement
``MEMORY``       the pick of its AR or AW
``MEMORY_WAIT``  the last R beat or B
``ANSWER``       the pick of its answer (RSP or DAT)
``SEND``         the link port to take its answer
===============  ==========================================================

A MemClaim goes from ``INVAL_WAIT`` straight to ``ANSWER``. A tracker is free
again when the link port takes its RSP answer or the last beat of its
MemReadData.

Intake and allocation
~~~~~~~~~~~~~~~~~~~~~

A MemRead or MemClaim is taken from REQ only when it can have a tracker at
once, and only while more than ``WRITE_TRACKERS`` (16) trackers are free, so
the last sixteen are kept for MemWrite and posted writes always drain. The
lowest free tracker is found a cycle ahead, leaving out the one taken in that
cycle.

MemWrite beats are gathered in a staging buffer of nine slots. On the last
beat the write moves to a second register, where its sectors are put in line
order (sector *s* is slot ``PARTIAL`` plus the number of ``MASK`` bits below
*s*) and its 128 byte strobes are formed from ``MASK`` and the byte-enable
slot. It waits there for a tracker and then goes into the write data RAM. A
complete write is allocated ahead of a MemRead still waiting on REQ, because
it was taken first. To keep REQ from starving behind a stream of writes, the
two channels take turns at the last write beat instead. Packets with an
opcode the handler does not serve are taken, dropped and logged as protocol
errors. Requests are taken only while ``link_up`` is high, and at
``link_down`` a partly received or waiting MemWrite is dropped like the
packets still in the receive buffers.

Filter operations
~~~~~~~~~~~~~~~~~

New operations go through a four-entry queue in the order of allocation. A
tracker woken from ``PARKED`` is offered again by a round-robin pick, which
goes ahead of the queue. Both feed one output register towards the filter.
Results come back in operation order, one a cycle, and are applied to the
tracker in the cycle they arrive:

- GRANTED, or UNCOVERED for a MemWrite, moves it to ``LINK``. UNCOVERED is
  also logged as a protocol error, and the write is performed all the same.
- PARKED moves it to ``PARKED``. Every parked tracker compares its set with
  ``s_wake_set``, and a matching wake moves it to ``REPLAY``. A wake in the
  same cycle as the PARKED result counts, so the filter must never send the
  wake of a completion ahead of the PARKED result of an operation that the
  completion could have served.

Line order
~~~~~~~~~~

Requests to one line form a chain in the order the filter grants them. Two
cycles after a grant (the line is read from the table in between) the
tracker's line is compared with every tracker that is in a chain and is its
tail. A hit makes that tracker its predecessor and the new tracker the tail,
and the new tracker waits in ``ORDER`` until the predecessor has finished its
memory access (the last R beat, B, or for a MemClaim its invalidation
acknowledgement). A predecessor that finishes in the cycle of the compare
does not hold it. For example, MemWrite A and MemWrite B of line 0x40 are
granted in cycles 10 and 11. B links behind A in cycle 13 and offers its
invalidation only after A's B response has come back.

Since the order is taken at the grant, a request that parks loses its place,
which lets the MemWrite of a recall's dirty data pass a MemRead parked behind
that recall (rule 3 of the protocol models).

Invalidation and GPU memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The invalidation pick sends ``m_inval`` with size 0, and the tracker number
goes into an order queue as deep as the trackers, because acknowledgements
come one per request in request order. The acknowledgement at the head moves
the tracker to ``MEMORY`` (or ``ANSWER`` for a MemClaim).

AR and AW have a pick each. Both use the tracker number as the AXI ID and a
full-line INCR burst of two 64-byte beats. An AW pick also puts the tracker
in a four-entry W order queue. The W side reads the tracker's line and
strobes from the write data RAM a burst ahead, so W runs at one beat a cycle.
R and B are always taken. R beats are written into the read data RAM at the
tracker's row (``rlast`` tells the beat). SLVERR and DECERR are kept as the
tracker's error code (``ERR`` SLVERR or DECERR). Responses of different IDs
may come in any order.

Answers
~~~~~~~

============================  ===========  ==========================================
tracker                       channel      answer
============================  ===========  ==========================================
MemRead, no error             DAT          MemReadData, ``MASK`` 0xFF, two beats of
                                           four slots
MemRead with an error         RSP          MemError with ``ERR``
MemClaim                      RSP          MemClaimDone, ``ERR`` OK
MemWrite                      RSP          MemWriteDone with ``ERR``
============================  ===========  ==========================================

Every answer carries the request's ``TAG`` and ``LINE``. The RSP pick loads
one output register. The DAT pick hands a tracker to the read side, which
reads its two beats from the read data RAM into a four-beat output queue, so
MemReadData packets follow each other without a gap. A memory error is logged
(``evt_memory_error`` with the code and line) when its tracker is picked for
RSP.

Recall snapshot
~~~~~~~~~~~~~~~

A MemRead or MemClaim marks its tracker granted when the GRANTED result
arrives. On ``s_snap_valid`` every granted tracker whose line lies in
``s_snap_region``, including one granted in the same cycle, records the
recall number, and ``m_recall_blocked[r]`` is the OR over the trackers that
hold recall *r*. The mark clears when the link port takes the answer (the
first beat of MemReadData). A tracker whose answer is taken in the snapshot
cycle is not marked, so the filter must count that answer among those taken
before the snapshot. A tracker blocks at most one recall, since the recall
waits for its answer before the region can be freed and recalled again.

Link down
~~~~~~~~~

At ``link_down`` every tracker that is not free is marked orphaned. It goes
on through its steps, so an invalidation, read or write already started
completes, and at the answer step it is freed without sending anything. The
RSP pick moves it to SEND, and it is freed in the next cycle, so the free
count only adds releases that are already registered. An answer that was
already in an output register or queue is taken and dropped by the link
port.

Statistics and errors
~~~~~~~~~~~~~~~~~~~~~

``stat_host_req`` pulses for every request that takes a tracker.
``evt_protocol_error`` pulses once for each unexpected opcode and each
UNCOVERED result. Events of one cycle are spread over the following cycles
by a small counter, and ``evt_protocol_line`` gives the line of the first of
them.

Checkers
~~~~~~~~

``rk_host_handler_checker`` checks the free count against the free trackers,
that a MemRead or MemClaim never takes one of the last sixteen, and that
every filter result, acknowledgement, R beat and B belongs to a tracker
waiting for it. ``rk_host_handler_table_checker`` checks that a line chain
has one tail, that a tracker waits in ORDER only on a predecessor whose
memory access has not ended, and that no tracker is snapshot by two
recalls.
``rk_host_handler_order_checker`` numbers the filter's grants and checks
that every GPU memory access belongs to a granted operation, comes after the
earlier grants of its line, and, for a MemRead, follows an invalidation of
its line that was taken after the grant and acknowledged. A MemClaimDone
must follow such an invalidation too. The same checker follows each tracker
from its grant through its access to its answer, so a grant must find the
tracker's last operation answered (or released as an orphan), and an RSP
answer or the first beat of MemReadData must come after the access, or for a
MemClaim after the grant. The handshakes towards the link port,
the filter, the invalidation port and GPU memory have the common valid/ready
checker.

Timing
~~~~~~

The longest paths are the picks: a 128-way round robin and the table read of
the picked tracker go into an output register in one cycle. Each pick
(``rk_host_handler_pick``) gives the same grant and pointer as the common
round-robin arbiter, but in two levels. Every group of 16 trackers ORs its
requests below each position, with and without the pointer's mask, and an
8-way pick among the groups chooses, so there is no 128-bit carry chain. The
table reads the picked row with the one-hot grant, and the grant's encoding
only feeds the index registers. The line compare at the chain step is 128 compares of 45 bits and an
encoder, with nothing else in that cycle. The next free tracker is found for
both outcomes of the current allocation and kept one-hot as well, so the REQ
opcode check only selects between two registered candidates.

The tracker of the next invalidation acknowledgement waits in a register in
front of the order FIFO, so the table compares a registered index with its
rows. An invalidation taken while both are empty goes straight into that
register, so an acknowledgement in the next cycle is still matched.

Device agent top
----------------

``rk_device_agent`` connects the link port, the GPU port, the filter, the
handler, the maintenance engine, the GPU memory arbiter and the registers.

Every size that sets the depth of a device-side table is a parameter of the
top and is passed down by name. The defaults are the specification's sizes
and come from ``rk_defs.vh``. Index widths follow the counts, and
elaboration stops with an error on a value outside the range below.

=======================  =======  ================================================
parameter                default  range and reason
=======================  =======  ================================================
``MSHRS``                256      power of two, 32 to 2,048 (the MSHR number is
                                  sent in the 12-bit TAG field, and the request
                                  pick works in groups of 16)
``WAITERS``              1,024    power of two
``AXI_ID_W``             10       the distributor keeps an R and a B list for
                                  every ID
``RECALL_TRACKERS``      32       2 to 32 (the recall tag and the handler's
                                  blocked vector are sized for 32)
``REPLAY_DEPTH``         192      below 256, the sequence space
``REQ_RX_DEPTH``         256      receive buffers of the link port
``WRT_RX_DEPTH``         256
``SNP_RX_DEPTH``         64
``RSP_RX_DEPTH``         256
``DAT_RX_DEPTH``         512      power of two, since the bank pointers wrap
``FILTER_ENTRIES``       8,192    remote filter entries
``HOST_TRACKERS``        128      host-request handler trackers
``HOST_WRITE_TRACKERS``  16
=======================  =======  ================================================

RSP packets are routed by opcode: ReadError and WriteDone to the GPU port,
RecallAck and DeviceFlushDone to the filter, and any other opcode is taken and
logged as a protocol error, like every SNP packet. REQ and WRT go to the
handler, and SNP out comes from the filter. The handler alone sends on RSP
and DAT, so ``tx_answers_taken`` counts its RSP transfers and the first beats
of its DAT packets, and ``tx_answers_sent`` adds the RSP and DAT fields of
the link port's ``stat_tx_headers``. The top counts ReadSectors sent and the
sectors they ask for on REQ, and the sectors of each ReadData received, for
the registers. Every ready and valid of the agent's ports is held low until
the cycle after reset ends.

Register block (``rk_agent_regs``)
----------------------------------

One module serves both agents, and ``DEVICE`` picks the map. The device map
has 23 counters, three gauges, four error-log classes and the ring registers;
the host map has 20 counters, one gauge and four classes. The other build's
offsets decode as undefined and its inputs, tied to zero by the top, feed
nothing that a read can reach, so synthesis removes that logic. Each counter
is an ``rk_agent_regs_counter`` and each error class an
``rk_agent_regs_log``, so the top file holds only decode, the read mux, the
interrupts and the ring registers.

APB
~~~

``pready`` is always high, and the agent top gates it low during reset. The
read mux is evaluated in the setup cycle and registered into ``prdata`` and
``pslverr``, which gives the read and write timing of the interface
specification (Registers). The mux is split by offset region (link counters, the build's block at 0x080,
the two shadow blocks, the error logs, and the rest by a case), which keeps it
to a 16-to-1 word select plus a region select and fits the cycle with room.

Counters and snapshots
~~~~~~~~~~~~~~~~~~~~~~

Statistics inputs come from deep logic in the units, so every increment is
registered first and added at the next edge, and no stage has more than one
32-bit add. An event reported in cycle *t* is in a read whose setup cycle is
*t* + 2 or later:

=====  ==========================================================
edge   step
=====  ==========================================================
t + 1  the increment is staged
t + 2  the counter adds the staged increment
=====  ==========================================================

A write of ``CNT_CONTROL`` in access cycle *a* acts at the edge that ends it.
SNAPSHOT copies counter plus staged increment into the shadow, so the shadow
holds every event up to the setup cycle *a* - 1. CLEAR loads zero instead of
that sum, and the increment of cycle *a* is staged as usual, so it lands in
the new interval. With both bits set no event is lost or counted twice. For
example, take one event in every cycle from cycle 0, the first after reset.
A snapshot and clear with setup cycle 99 gives a shadow of 100 (events 0 to
99), and a counter read with setup cycle 102 returns 1 (event 100).

The gauges FILTER_VALID and RECALLS_IN_FLIGHT are the staged inputs. FILTER_HIGH
compares the input itself rather than the staged gauge, so it moves in the
same cycle as FILTER_VALID and never reads below it, and a clear loads it with
the input. The snapshot takes each gauge's value after the edge.

Error logs and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~

Interrupt bits and error logs take their events without staging, at the edge
that ends the event's cycle. A log keeps its first error while valid and adds
the errors of each later cycle to COUNT with a saturating 32-bit add. Only the
protocol class can report more than one error in a cycle, so it alone comes
in as a count. Its sources are staged so that every error of one cycle was
taken in the same earlier cycle. In the device agent the handler and the
filter's recall table register their errors, and the top registers the stray
SNP and RSP packets and the RSP tag to match. In the host agent the proxy
registers all five of its sources. The address of the first error follows
the order of the specification's protocol error table. The host's poison
events come from the client one cycle after the Comp, when the miss entry's
line has been read by the registered index. ``ERROR_LOG`` takes the code of
the protocol error that sets ``PROTOCOL_ERROR`` and reads zero once the bit
is cleared without a new error.

Ring registers
~~~~~~~~~~~~~~

``cfg_ring_*`` come straight from registers. ``ring_restart`` and
``ring_clear`` are decoded from the APB access cycle (``paddr``, ``pwrite``,
``pwdata``, ENABLE and ``ring_busy``), so the engine clears RING_HEAD and
RING_DONE at the same edge at which the block clears RING_TAIL, and a read
that follows sees all three at zero. This is a path from the APB port
through one compare into the engine's pointer registers. The tail is masked
with the index mask of the size, which is registered when RING_SIZE is
written, so the tail write has no decoder in its path.

Checkers
~~~~~~~~

``rk_apb_checker`` holds the APB rules at the block's port, and
``rk_agent_regs_checker`` asserts that ``irq`` is the OR of the enabled status bits, that FILTER_HIGH
never reads below FILTER_VALID, that ``ring_restart`` and ``ring_clear`` come
only in a write access and a pointer clear only while the ring is idle, and
that RING_SIZE stays in 1 to 16 with RING_TAIL below 2^RING_SIZE.
