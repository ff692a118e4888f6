Rapakivi-C2C architecture
=========================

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
    ``stat_data_slots_tx[2:0]``, ``stat_flit_rx``, ``stat_crc_error``,
    ``stat_replay``. Parameters ``REQ_RX_DEPTH``, ``WRT_RX_DEPTH``,
    ``SNP_RX_DEPTH``, ``RSP_RX_DEPTH``, ``DAT_RX_DEPTH``, ``REPLAY_DEPTH`` with
    the defaults in the shared definitions.

    Inside it, the link layer (``rk_link``) and the packer (``rk_packer``) and
    unpacker (``rk_unpacker``) meet at these signals:

    ================================  =========================================================
    signal                            meaning
    ================================  =========================================================
    ``pk_flit_valid/ready``           packer offers a flit's slots; ready when the link can
                                      send a new sequenced flit (up, not replaying, buffer
                                      not full)
    ``pk_flit_payload[511:0]``        the four slots
    ``pk_flit_kinds[11:0]``           kind of each slot
    ``rx_flit_valid``                 a good, in-order sequenced flit (no back-pressure)
    ``rx_flit_payload, rx_flit_kinds`` its slots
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
    elsewhere); ``link_up``, ``link_down``; ``cfg_granule[1:0]``; statistics
    pulses ``stat_read``, ``stat_read_merged``, ``stat_followup``,
    ``stat_write``, ``stat_sectors_discarded[3:0]``; ``mshr_count[8:0]``.
    The request coalescer (``rk_coalescer``) and the response distributor
    (``rk_distributor``) inside it meet at the interface described in their
    section below.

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
    ``stat_snoop``, ``stat_writeback``. Parameter ``CACHE_BYTES`` (524288 full
    size, 65536 for layout).

Fabric port (``rk_fabric_port``, unit 10)
    The client-side streams above (mirrored: ``s_creq_*``, ``s_crsp_*``,
    ``s_cdat_*``, ``m_csnp_*``, ``m_crsp_*``, ``m_cdat_*``) on one side and
    the host agent's credit-based fabric ports on the other. It owns the
    credit counters of every channel and the recall class, and buffers inbound
    beats up to the credits it returns.

Inside the GPU port
~~~~~~~~~~~~~~~~~~~

The coalescer owns AXI intake, the MSHRs, waiter-slot allocation, request
issue (ReadSectors, follow-ups, WriteSectors with the write data buffer) and
write epochs. The distributor owns the answers: ReadData and RSP intake, the
read data buffer, waiter payload and readiness, per-ID order, and the R and B
channels. Every read and every write takes one of the 1,024 waiter slots.

=======================================  =====  =====================================================
signal                                   dir    meaning
=======================================  =====  =====================================================
``wt_valid``                             C>D    a waiter is attached (one per cycle, always taken)
``wt_waiter[9:0]``                       C>D    its slot, allocated by the coalescer
``wt_write``                             C>D    a write (B) rather than a read (R)
``wt_mshr[7:0]``                         C>D    the MSHR that serves it
``wt_id[9:0]``                           C>D    AXI ID
``wt_sectors[7:0]``                      C>D    sectors the read needs
``wt_addr[6:0], wt_len, wt_size,         C>D    AXI burst fields, for beat generation
wt_burst``
``wt_error``                             C>D    answer SLVERR without data (rejected burst, link
                                                down); ``wt_mshr`` is then unused
``ans_valid, ans_mshr, ans_mask,         D>C    an answer to one ReadSectors has been fully
ans_error``                                     received (ReadData written to the buffer, or
                                                ReadError)
``wdone_valid, wdone_mshr, wdone_error`` D>C    WriteDone arrived for a write MSHR
``srv_valid, srv_waiter, srv_mshr,       D>C    a waiter's response (last R beat or B) has been
srv_write``                                     taken; the slot is free again
``abort_valid, abort_mshr``              C>D    after link down: treat every outstanding request
                                                of this MSHR as answered with an error
=======================================  =====  =====================================================

An MSHR retires when it has no waiter left and every request it sent has been
answered, so an answer can never land on a reused tag. A write MSHR retires at
``srv`` of its waiter, after WriteDone and B. After link down the coalescer
walks its MSHRs, one per cycle, and aborts each one with requests outstanding.
