=========
Interface
=========

Angler-HN is one home node slice. It is the point of coherence and
serialization for every line whose slice bits (PA[9:6]) match its slice
number, and it keeps an inclusive snoop filter over the private caches of 32
requesters. Requests, responses, snoops and data reach it as flits on one
fabric port of seven credited channels. Memory sits behind a subordinate node
on the same fabric (MESH build) or behind an AXI4 manager port (AXI build).
Software configures quotas, class weights, rates and monitors over APB4, and
one level interrupt reports errors.

Message names follow the public coherent interconnect protocol described in
the reference documents, but every encoding, field width and error code
below belongs to this block. No compliance with a published protocol version
is claimed.

The whole block runs on one clock (``i_clk``, 450 MHz in the reference flow)
with one synchronous active-low reset (``i_rst_n``).

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Line
     - 64 bytes, moved as two 256-bit beats (DataID 0 carries bytes 0 to 31,
       DataID 1 carries bytes 32 to 63)
   * - Physical address
     - 52 bits. PA[5:0] byte offset, PA[9:6] slice, PA[21:10] filter set,
       PA[51:22] filter tag
   * - Requesters
     - 32. Requester i (0 to 31) has node ID ``i_rn_base + i``
   * - Home transaction IDs
     - 96. IDs 0 to 87 serve requests, IDs 88 to 95 serve back-invalidations
   * - Partitions
     - 16, taken from the PartID field
   * - QoS classes
     - 4, taken from QoS[3:2]. Class 3 is the top class
   * - Snoop filter
     - 4,096 sets by 16 ways (65,536 entries), inclusive
   * - Retry queue depth
     - 8 retried requests per requester and class
   * - Reserved sink DBID
     - 0xFFF
   * - Data order
     - little-endian (byte k of the line is data[8k+7:8k] of its beat)

Ports
=====

Both builds have every port. The parameter ``MEM_PORT`` selects the build
(``MEM_PORT_MESH`` = 0, ``MEM_PORT_AXI`` = 1). In MESH the AXI outputs are
driven to zero and the AXI inputs are ignored. In AXI the TXREQ channel is
idle (``o_txreq_valid`` stays low, ``i_txreq_lcrdv`` is ignored), the
subordinate never appears on RXRSP or RXDAT, and every memory read returns
through the home.

Clock, reset and straps
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock. Every port is sampled or driven on its rising edge.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset for the whole block. It must be held low
       for at least 4 cycles.
   * - ``i_home_nid``
     - in
     - 8
     - Node ID of this home (SrcID of every flit it sends, HomeNID of its
       data).
   * - ``i_slice_id``
     - in
     - 4
     - Slice number, compared with PA[9:6] of each request.
   * - ``i_sn_nid``
     - in
     - 8
     - Node ID of the subordinate (TgtID on TXREQ and of write data in MESH).
       Unused in AXI.
   * - ``i_rn_base``
     - in
     - 8
     - Node ID of requester 0. Requesters occupy ``i_rn_base`` to
       ``i_rn_base + 31``, so it must not exceed 224.

The straps may change only while reset is asserted. The home and subordinate
node IDs must lie outside the requester range.

Flit channels
-------------

Each channel has a valid and a flit in the direction of transfer and a link
credit return (``lcrdv``) in the opposite direction. The flit types are the
packed structs given under Flit formats.

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_rxreq_valid``, ``i_rxreq_flit``
     - in
     - 1, 136
     - Requests from requesters (``req_flit_t``).
   * - ``o_rxreq_lcrdv``
     - out
     - 1
     - One pulse returns one RXREQ credit.
   * - ``i_rxrsp_valid``, ``i_rxrsp_flit``
     - in
     - 1, 64
     - Snoop responses and CompAck from requesters, DBIDResp and Comp from
       the subordinate (``rsp_flit_t``).
   * - ``o_rxrsp_lcrdv``
     - out
     - 1
     - RXRSP credit return.
   * - ``i_rxdat_valid``, ``i_rxdat_flit``
     - in
     - 1, 354
     - Write data and snoop data from requesters, CompData of home reads
       from the subordinate (``dat_flit_t``).
   * - ``o_rxdat_lcrdv``
     - out
     - 1
     - RXDAT credit return.
   * - ``o_txreq_valid``, ``o_txreq_flit``
     - out
     - 1, 136
     - MESH only. ReadNoSnp, WriteNoSnpFull and WriteNoSnpPtl to the
       subordinate (``req_flit_t``).
   * - ``i_txreq_lcrdv``
     - in
     - 1
     - TXREQ credit from the mesh.
   * - ``o_txrsp_valid``, ``o_txrsp_flit``
     - out
     - 1, 64
     - Comp, DBIDResp, CompDBIDResp, RetryAck and PCrdGrant to requesters
       (``rsp_flit_t``).
   * - ``i_txrsp_lcrdv``
     - in
     - 1
     - TXRSP credit.
   * - ``o_txsnp_valid``, ``o_txsnp_flit``
     - out
     - 1, 105
     - Snoops to requesters (``snp_flit_t``).
   * - ``i_txsnp_lcrdv``
     - in
     - 1
     - TXSNP credit.
   * - ``o_txdat_valid``, ``o_txdat_flit``
     - out
     - 1, 354
     - CompData to requesters, write data to the subordinate
       (``dat_flit_t``).
   * - ``i_txdat_lcrdv``
     - in
     - 1
     - TXDAT credit.

AXI4 memory port
----------------

Used in the AXI build only. Every burst is one line, two beats of 32 bytes,
at a line-aligned address.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Value driven by the home, or meaning
   * - ``o_axi_awvalid``, ``i_axi_awready``
     - out, in
     - 1, 1
     - Write address handshake.
   * - ``o_axi_awid``
     - out
     - 5
     - Home ID modulo 32.
   * - ``o_axi_awaddr``
     - out
     - 52
     - Line address with PA[5:0] = 0.
   * - ``o_axi_awlen``, ``o_axi_awsize``, ``o_axi_awburst``
     - out
     - 8, 3, 2
     - 1 (two beats), 5 (32 bytes), INCR (01).
   * - ``o_axi_awcache``, ``o_axi_awprot``
     - out
     - 4, 3
     - 0011 (normal, bufferable), 000.
   * - ``o_axi_awqos``
     - out
     - 4
     - QoS of the request that caused the write (1100 for a
       back-invalidation).
   * - ``o_axi_wvalid``, ``i_axi_wready``
     - out, in
     - 1, 1
     - Write data handshake.
   * - ``o_axi_wdata``, ``o_axi_wstrb``, ``o_axi_wlast``
     - out
     - 256, 32, 1
     - Beat 0 then beat 1. WSTRB is the byte mask of the write. WLAST is set
       on beat 1.
   * - ``i_axi_bvalid``, ``o_axi_bready``, ``i_axi_bid``, ``i_axi_bresp``
     - in, out, in, in
     - 1, 1, 5, 2
     - Write response. SLVERR (10) and DECERR (11) are memory errors.
   * - ``o_axi_arvalid``, ``i_axi_arready``
     - out, in
     - 1, 1
     - Read address handshake.
   * - ``o_axi_arid``
     - out
     - 6
     - Home ID modulo 64.
   * - ``o_axi_araddr``, ``o_axi_arlen``, ``o_axi_arsize``,
       ``o_axi_arburst``, ``o_axi_arcache``, ``o_axi_arprot``,
       ``o_axi_arqos``
     - out
     - 52, 8, 3, 2, 4, 3, 4
     - As for the write address channel.
   * - ``i_axi_rvalid``, ``o_axi_rready``, ``i_axi_rid``, ``i_axi_rdata``,
       ``i_axi_rresp``, ``i_axi_rlast``
     - in, out, in, in, in, in
     - 1, 1, 6, 256, 2, 1
     - Read data, beat 0 then beat 1. SLVERR and DECERR are memory errors.

Home IDs that share an AXI ID are kept in issue order by the home, so the
memory must return responses in order per ID, as AXI requires. Responses of
different IDs may come in any order, and R beats of different bursts may be
interleaved. W bursts follow AW order, and a W beat may be offered before
its AW is accepted, as AXI allows, so the memory may wait for WVALID before
it raises AWREADY. The home may hold
``o_axi_rready`` and ``o_axi_bready`` low at any time. Every valid and ready
that the home drives is low from the fourth cycle of reset, as Reset and
initialization gives it.

The home reads only bit 1 of RRESP and BRESP (OKAY and EXOKAY are treated
alike). A read whose line the tracker would have sent by DMT in MESH becomes
a home read, and the home then sends the CompData to R from its buffer with
the fields the subordinate would have used (TxnID R's, DBID the home ID,
Resp as requested). An R or B beat on an
AXI ID with nothing outstanding is dropped and logged. Memory errors of the AXI
port are logged with source node 0 and TxnID the home ID, and an
unexpected R or B with TxnID the AXI ID.

The home counts the R beats of each burst and checks RLAST against the count.
A memory that sends a burst of the wrong length breaks the protocol, and the
home keeps the reads that follow on the same ARID intact:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Burst seen
     - Outcome
   * - Two beats, RLAST on the second
     - Normal. The read is done at the second beat.
   * - RLAST on the first beat
     - The read is done at that beat with a memory error, as for SLVERR,
       because the second half of the line never arrived. An
       ``ERR_UNEXPECTED_DAT`` with TxnID the ARID and an ``ERR_MEM_READ`` are
       logged.
   * - No RLAST on the second beat
     - The read is done at the second beat with its data. One
       ``ERR_UNEXPECTED_DAT`` with TxnID the ARID is logged, and every further
       beat on that ARID is dropped without a log entry, up to and including
       the next beat with RLAST.

For example, with home IDs 5 and 69 both waiting on ARID 5, a three-beat burst
for ID 5 completes ID 5 on its second beat, its third beat is dropped, and the
next burst on ARID 5 fills ID 69 from its first beat.

APB4 and interrupt
------------------

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``i_apb_paddr``
     - in
     - 12
     - Byte address of a 32-bit register.
   * - ``i_apb_pwdata``, ``i_apb_pstrb``
     - in
     - 32, 4
     - Write data and byte strobes.
   * - ``i_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``o_apb_pready``
     - out
     - 1
     - High in the first access-phase cycle of every access (no wait
       states).
   * - ``o_apb_prdata``, ``o_apb_pslverr``
     - out
     - 32, 1
     - Read data. PSLVERR answers a refused write or an unmapped address,
       as given under Registers.
   * - ``o_irq``
     - out
     - 1
     - Error interrupt, level, high while any enabled error status bit is
       set.

Reset and initialization
========================

The block is one clock domain with one reset, and a reset drops everything
in flight: transactions, retried requests, held credits, link credits, the
filter contents and the error log, and every register returns to its
reset value. Because nothing survives, the requesters,
the mesh, the subordinate and the AXI memory must be reset with the block.
There is no partial reset.

The reset input is registered twice inside the block, so the logic enters
and leaves reset two cycles after ``i_rst_n`` does. We count cycles from the
first rising edge at which the logic samples its reset high, which is the
second rising edge after the first one at which ``i_rst_n`` is sampled high.
That edge is cycle 0, the first cycle after reset. For example, if
``i_rst_n`` is first sampled high at edge 10, cycle 0 is edge 12, and the
ports keep their reset behaviour through edge 11. Entering reset is delayed
in the same way. Taking the first rising edge at which ``i_rst_n`` is sampled
low as the first cycle of reset, PREADY, PSLVERR and ``o_irq`` are low from
the third cycle and every other output in the table below from the fourth.
The filter RAMs hold
random data at power-up and after any reset, so the home writes the encoded
Invalid entry into all 2,048 rows of both filter banks, which takes 2,048
cycles starting in cycle 0. RXREQ returns no credit until this is done, so
no request can arrive while the filter is being written.

.. list-table::
   :header-rows: 1
   :widths: 20 27 27 26

   * - Port
     - In reset
     - Filter initialization
     - Afterwards
   * - RXREQ
     - no credit returned, input ignored
     - no credit returned
     - 16 credits returned one per cycle, the first no later than cycle
       2,064
   * - RXRSP, RXDAT
     - no credit returned, input ignored
     - 16 credits each returned one per cycle, the first no later than
       cycle 3
     - normal
   * - TXREQ, TXRSP, TXSNP, TXDAT
     - valid low, credits from the mesh ignored
     - valid low, credits from the mesh counted
     - normal
   * - AXI
     - every valid and ready low
     - every valid low
     - normal
   * - APB
     - PREADY low, access ignored
     - accesses served
     - normal
   * - ``o_irq``
     - low
     - low unless an error is logged
     - normal

No port accepts a transfer while the logic behind it is in reset, that is,
from the third cycle of reset until the cycle before cycle 0. A transfer in
the first two cycles of reset is dropped with everything else in flight.
APB accepts an access whose setup phase is in cycle 0,
and answers it in cycle 1. An access must not start earlier. The home's TX
credit counters start at zero in cycle 0, and credits returned before then
are lost, so the mesh must leave reset with the home's logic and hold its
TX credits until cycle 0. Nothing is sent on a TX channel until the mesh
returns credits for it.

Software can start the same initialization later through the filter control
register, for example after the poisoned-way table has overflowed. From that
write until the 2,048 rows have been written, RXREQ returns no credit and
the ingress takes no request from its queue (flits sent on credits already
held wait in the queue). Software must have stopped traffic and flushed
every requester cache first, because the filter forgets every line.

Link layer
==========

A sender may assert valid only while it holds a credit for that channel,
and a flit consumes one credit. A receiver takes every valid flit. One
``lcrdv`` pulse returns one credit, and at most one pulse is sent per
cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Channel
     - Credits
   * - RXREQ
     - 16 advertised by the home, returned as the 16-entry request queue
       drains. Sent only after filter initialization.
   * - RXRSP
     - 16 advertised by the home. Responses are consumed in the cycle after
       they arrive, so credits return at once.
   * - RXDAT
     - 16 advertised by the home. Data is consumed in the cycle after it
       arrives.
   * - TXREQ, TXRSP, TXSNP, TXDAT
     - Counted by the home from zero after reset. The mesh may give at most
       31 credits per channel and may withhold credits for any time.

Flit formats
============

Every flit is a packed struct. The first field listed is the most
significant, so the tables give bit positions from the top down.

Request flit
------------

``req_flit_t``, 136 bits. Used on RXREQ and TXREQ.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Field
     - Width
     - Bits
     - Meaning
   * - ``qos``
     - 4
     - 135:132
     - QoS. QoS[3:2] is the request class.
   * - ``tgt_id``
     - 8
     - 131:124
     - Target node. Ignored on RXREQ. ``i_sn_nid`` on TXREQ.
   * - ``src_id``
     - 8
     - 123:116
     - Source node.
   * - ``txn_id``
     - 12
     - 115:104
     - Transaction ID of the sender.
   * - ``return_nid``
     - 8
     - 103:96
     - TXREQ reads only. Node that receives the CompData.
   * - ``return_txn_id``
     - 12
     - 95:84
     - TXREQ reads only. TxnID that the CompData carries.
   * - ``return_resp``
     - 3
     - 83:81
     - TXREQ reads only. Resp that the CompData carries.
   * - ``opcode``
     - 7
     - 80:74
     - Request opcode.
   * - ``size``
     - 3
     - 73:71
     - Access size, 2\ :sup:`Size` bytes.
   * - ``addr``
     - 52
     - 70:19
     - Physical address.
   * - ``part_id``
     - 4
     - 18:15
     - Partition.
   * - ``allow_retry``
     - 1
     - 14
     - 1 for a first attempt, 0 for a request sent on a protocol credit.
   * - ``pcrd_type``
     - 2
     - 13:12
     - Credit class. Used by PCrdReturn, ignored on other requests.
   * - ``exp_comp_ack``
     - 1
     - 11
     - Ignored by the home, which knows from the opcode whether a CompAck
       follows. 0 on TXREQ.
   * - ``excl``
     - 1
     - 10
     - Exclusive access.
   * - ``snoop_me``
     - 1
     - 9
     - Atomics only. The requester is snooped too.
   * - ``stash_nid_valid``
     - 1
     - 8
     - Stash requests only. ``stash_nid`` is valid.
   * - ``stash_nid``
     - 8
     - 7:0
     - Stash target node.

Response flit
-------------

``rsp_flit_t``, 64 bits. Used on RXRSP and TXRSP.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Field
     - Width
     - Bits
     - Meaning
   * - ``qos``
     - 4
     - 63:60
     - QoS.
   * - ``tgt_id``
     - 8
     - 59:52
     - Target node.
   * - ``src_id``
     - 8
     - 51:44
     - Source node.
   * - ``txn_id``
     - 12
     - 43:32
     - Transaction ID the response belongs to.
   * - ``opcode``
     - 5
     - 31:27
     - Response opcode.
   * - ``resp_err``
     - 2
     - 26:25
     - RespErr.
   * - ``resp``
     - 3
     - 24:22
     - Resp (cache state).
   * - ``fwd_state``
     - 3
     - 21:19
     - SnpRespFwded only. State given to the requester by DCT.
   * - ``data_pull``
     - 1
     - 18
     - Stash snoop responses only. 1 accepts the stash.
   * - ``dbid``
     - 12
     - 17:6
     - Data buffer ID.
   * - ``pcrd_type``
     - 2
     - 5:4
     - RetryAck and PCrdGrant. Credit class.
   * - ``part_id``
     - 4
     - 3:0
     - RetryAck and PCrdGrant. Partition.

Snoop flit
----------

``snp_flit_t``, 105 bits. Used on TXSNP.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Field
     - Width
     - Bits
     - Meaning
   * - ``qos``
     - 4
     - 104:101
     - QoS of the transaction (1100 for a back-invalidation).
   * - ``tgt_id``
     - 8
     - 100:93
     - Snooped requester.
   * - ``src_id``
     - 8
     - 92:85
     - ``i_home_nid``.
   * - ``txn_id``
     - 12
     - 84:73
     - Home ID of the transaction (0 to 95).
   * - ``fwd_nid``
     - 8
     - 72:65
     - Forwarding snoops. Node that receives the forwarded data.
   * - ``fwd_txn_id``
     - 12
     - 64:53
     - Forwarding snoops. TxnID that the forwarded CompData carries.
   * - ``opcode``
     - 5
     - 52:48
     - Snoop opcode.
   * - ``addr``
     - 46
     - 47:2
     - Line address, PA[51:6].
   * - ``do_not_go_to_sd``
     - 1
     - 1
     - Always 0 from this home.
   * - ``ret_to_src``
     - 1
     - 0
     - Set on broadcast read snoops other than SnpUnique. A clean holder
       may then return a copy of its line to the home.

Data flit
---------

``dat_flit_t``, 354 bits. Used on RXDAT and TXDAT.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - Field
     - Width
     - Bits
     - Meaning
   * - ``qos``
     - 4
     - 353:350
     - QoS.
   * - ``tgt_id``
     - 8
     - 349:342
     - Target node.
   * - ``src_id``
     - 8
     - 341:334
     - Source node.
   * - ``txn_id``
     - 12
     - 333:322
     - Transaction ID.
   * - ``home_nid``
     - 8
     - 321:314
     - CompData only. Home that receives the CompAck.
   * - ``opcode``
     - 4
     - 313:310
     - Data opcode.
   * - ``resp_err``
     - 2
     - 309:308
     - RespErr of this beat.
   * - ``resp``
     - 3
     - 307:305
     - Resp.
   * - ``fwd_state``
     - 3
     - 304:302
     - Unused by this home.
   * - ``dbid``
     - 12
     - 301:290
     - CompData only. TxnID for the CompAck.
   * - ``data_id``
     - 2
     - 289:288
     - Beat number, 0 or 1.
   * - ``be``
     - 32
     - 287:256
     - Byte enables of this beat.
   * - ``data``
     - 256
     - 255:0
     - Data, byte 0 of the beat in bits 7:0.

Every data transfer is two flits, DataID 0 and DataID 1, and both are always
sent. A beat of a partial write may carry BE = 0. Read data (CompData)
always carries the whole line with BE all ones, except the CompData of an
atomic (see Atomics). The two beats of one transfer may be separated by
other flits.

Fields that a message does not use are not specified and must be ignored by
the receiver. The home copies the request's QoS into every flit of its
transaction.

Encodings
=========

Request opcodes
---------------

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Code
     - Opcode
     - Class
   * - 0x00
     - PCrdReturn
     - credit
   * - 0x01
     - ReadShared
     - read
   * - 0x02
     - ReadClean
     - read
   * - 0x03
     - ReadOnce
     - read
   * - 0x04
     - ReadNoSnp (also sent on TXREQ)
     - read
   * - 0x05
     - ReadUnique
     - read
   * - 0x06
     - ReadNotSharedDirty
     - read
   * - 0x08
     - CleanShared
     - dataless
   * - 0x09
     - CleanInvalid
     - dataless
   * - 0x0A
     - MakeInvalid
     - dataless
   * - 0x0B
     - CleanUnique
     - dataless
   * - 0x0C
     - MakeUnique
     - dataless
   * - 0x0D
     - Evict
     - dataless
   * - 0x11
     - WriteCleanFull
     - copyback
   * - 0x12
     - WriteUniquePtl
     - write
   * - 0x13
     - WriteUniqueFull
     - write
   * - 0x14
     - WriteBackPtl
     - copyback
   * - 0x15
     - WriteBackFull
     - copyback
   * - 0x16
     - WriteNoSnpPtl (also sent on TXREQ)
     - write
   * - 0x17
     - WriteNoSnpFull (also sent on TXREQ)
     - write
   * - 0x18
     - WriteUniqueFullStash
     - stash
   * - 0x19
     - StashOnceUnique
     - stash
   * - 0x1A
     - StashOnceShared
     - stash
   * - 0x20 to 0x27
     - AtomicStore, operation in opcode[2:0]
     - atomic
   * - 0x28 to 0x2F
     - AtomicLoad, operation in opcode[2:0]
     - atomic
   * - 0x30
     - AtomicSwap
     - atomic
   * - 0x31
     - AtomicCompare
     - atomic

Every other code is illegal. Which flows the RTL builds today is listed
under Flows built in this release. The atomic operation codes are ADD 0, CLR 1,
EOR 2, SET 3, SMAX 4, SMIN 5, UMAX 6 and UMIN 7.

Response, snoop and data opcodes
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Code
     - RSP opcode
     - Use
   * - 0x01
     - SnpResp
     - requester to home, snoop response without data
   * - 0x02
     - CompAck
     - requester to home
   * - 0x03
     - RetryAck
     - home to requester
   * - 0x04
     - Comp
     - home to requester, subordinate to home (write done)
   * - 0x05
     - CompDBIDResp
     - home to requester
   * - 0x06
     - DBIDResp
     - home to requester, subordinate to home
   * - 0x07
     - PCrdGrant
     - home to requester
   * - 0x08
     - ReadReceipt
     - not used
   * - 0x09
     - SnpRespFwded
     - requester to home, snoop response after a DCT forward

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Code
     - SNP opcode
     - Sent for
   * - 0x01
     - SnpShared
     - broadcast ReadShared
   * - 0x02
     - SnpClean
     - broadcast ReadClean
   * - 0x03
     - SnpOnce
     - broadcast ReadOnce
   * - 0x04
     - SnpNotSharedDirty
     - broadcast ReadNotSharedDirty
   * - 0x05
     - SnpUniqueStash
     - not used
   * - 0x06
     - SnpMakeInvalidStash
     - WriteUniqueFullStash, to the stash target
   * - 0x07
     - SnpUnique
     - ReadUnique, WriteUniquePtl, atomics
   * - 0x08
     - SnpCleanShared
     - CleanShared
   * - 0x09
     - SnpCleanInvalid
     - CleanUnique, CleanInvalid, back-invalidation
   * - 0x0A
     - SnpMakeInvalid
     - MakeUnique, MakeInvalid, WriteUniqueFull, WriteUniqueFullStash
   * - 0x0B
     - SnpStashUnique
     - StashOnceUnique, to the stash target
   * - 0x0C
     - SnpStashShared
     - StashOnceShared, to the stash target
   * - 0x11
     - SnpSharedFwd
     - ReadShared with an owner
   * - 0x12
     - SnpCleanFwd
     - ReadClean with an owner
   * - 0x13
     - SnpOnceFwd
     - ReadOnce with an owner
   * - 0x14
     - SnpNotSharedDirtyFwd
     - ReadNotSharedDirty with an owner
   * - 0x17
     - SnpUniqueFwd
     - not used

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Code
     - DAT opcode
     - Use
   * - 0x1
     - SnpRespData
     - requester to home, snoop response with a full line
   * - 0x2
     - CopyBackWrData
     - requester to home, copyback data
   * - 0x3
     - NonCopyBackWrData
     - requester to home (writes, atomics), home to subordinate
   * - 0x4
     - CompData
     - home or forwarder or subordinate to requester, subordinate to home
   * - 0x5
     - SnpRespDataPtl
     - requester to home, snoop response with partial dirty data
   * - 0x6
     - SnpRespDataFwded
     - requester to home, snoop response after a DCT forward that also
       passes dirty data
   * - 0x7
     - WriteDataCancel
     - not used

An opcode marked "not used" is never sent by the home and must not be sent
to it. If one arrives on a TxnID other than 0xFFF, it is dropped and logged
as unexpected.

Resp and RespErr
----------------

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Resp
     - Name
     - Meaning
   * - 000
     - I
     - invalid
   * - 001
     - SC
     - shared clean
   * - 010
     - UC
     - unique clean (in a snoop response, a UD or UCE holder that keeps
       its copy reports UC)
   * - 011
     - SD
     - shared dirty (snoop responses only)
   * - 100
     - I_PD
     - invalid, dirty data passed to the home
   * - 101
     - SC_PD
     - shared clean, dirty data passed
   * - 110
     - UC_PD or UD_PD
     - in Comp and CompData, UD_PD (unique dirty, the receiver owns the
       writeback). In snoop responses and copyback data, dirty data passed
       (UC_PD in a snoop response, UD_PD in CopyBackWrData)
   * - 111
     - SD_PD
     - in CopyBackWrData, the copy was SD. Never sent by the home

In Comp and CompData the Resp is the state the receiver takes, except that
a requester that sent CleanUnique from SD takes UD from Comp_UC. DBIDResp
and CompDBIDResp carry Resp I. In snoop
responses it is the snoopee's new state, with bit 2 set when dirty data is
passed to the home. In CopyBackWrData it is the state of the copy when the
data was sent, so I means the requester lost the line to a crossing snoop.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - RespErr
     - Name
     - Meaning
   * - 00
     - OK
     - normal, and the failure response of an exclusive
   * - 01
     - EXOK
     - exclusive access succeeded
   * - 10
     - DERR
     - data error, the data of this beat must not be used
   * - 11
     - NDERR
     - non-data error, the request was not carried out

Error log codes
---------------

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Code
     - Name
     - Logged when
   * - 0x0
     - ERR_NONE
     - log empty
   * - 0x1
     - ERR_BAD_OPCODE
     - opcode outside the opcode table
   * - 0x2
     - ERR_BAD_SIZE
     - illegal size or alignment
   * - 0x3
     - ERR_BAD_SLICE
     - PA[9:6] differs from ``i_slice_id``
   * - 0x4
     - ERR_BAD_SOURCE
     - SrcID outside the requester range
   * - 0x5
     - ERR_MEM_READ
     - a home read returned an error
   * - 0x6
     - ERR_MEM_WRITE
     - a memory write returned an error
   * - 0x7
     - ERR_SNOOP
     - a snoop response or snoop data carried an error
   * - 0x8
     - ERR_UNEXPECTED_RSP
     - a response for an ID or opcode that was not expected
   * - 0x9
     - ERR_UNEXPECTED_DAT
     - data for an ID that did not expect data of that kind
   * - 0xA
     - ERR_NO_CREDIT
     - a credited request or PCrdReturn without a matching credit
   * - 0xB
     - ERR_RETRY_OVERFLOW
     - a ninth waiting retry for one requester and class
   * - 0xC
     - ERR_SF_UNCORRECTABLE
     - double-bit error in a looked-up filter set
   * - 0xD
     - ERR_SF_POISON_FULL
     - a fifth poisoned filter way

Request rules
=============

Field checks
------------

The ingress checks the request at the head of its queue in this order and
answers the first failure with an error response (see Errors). PCrdReturn is
checked for its source only.

.. list-table::
   :header-rows: 1
   :widths: 8 52 20 20

   * - Order
     - Check
     - Failure code
     - Applies to
   * - 1
     - SrcID is in ``i_rn_base`` to ``i_rn_base + 31``
     - ERR_BAD_SOURCE
     - every opcode
   * - 2
     - The opcode is legal and its flow is built (see Flows built in this
       release)
     - ERR_BAD_OPCODE
     - every request
   * - 3
     - Size and alignment are legal (table below)
     - ERR_BAD_SIZE
     - every request
   * - 4
     - PA[9:6] equals ``i_slice_id``
     - ERR_BAD_SLICE
     - every request
   * - 5
     - With AllowRetry 0, a credit of this requester, class and partition
       is held
     - ERR_NO_CREDIT
     - every request

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Opcodes
     - Legal Size (address aligned to 2\ :sup:`Size` bytes)
   * - ReadNoSnp, ReadOnce, WriteNoSnpPtl, WriteUniquePtl
     - 0 to 6
   * - AtomicStore, AtomicLoad, AtomicSwap
     - 0 to 3
   * - AtomicCompare
     - 1 to 5
   * - every other request
     - 6

Size 7 is always illegal. Reads return the whole line whatever their size.
A partial write writes exactly the bytes whose BE is set, and the requester
must keep them inside the Size window.

Fields the home ignores: ``tgt_id``, the return fields, ``exp_comp_ack``,
``pcrd_type`` (except on PCrdReturn), ``excl`` on opcodes that have no
exclusive form, ``snoop_me`` except on atomics, and the stash fields except
on stash requests.

Requester and subordinate obligations
-------------------------------------

The testbench models must behave as follows, and the home relies on it.

* A requester reuses a TxnID only after its transaction has completed,
  including its CompAck. The home does not check this.
* A requester answers every snoop exactly once, even while it has requests
  outstanding.
* A requester with a copyback outstanding keeps the line until its
  CompDBIDResp arrives and answers every snoop in that time from its current
  copy, as it would without the copyback. Its CopyBackWrData then carries
  the state the copy has when the data is sent, so no dirty data is lost.
  For example, a UD copy that receives SnpSharedFwd forwards CompData_SC,
  answers SnpRespFwded SD and sends CopyBackWrData SD_PD, which the home
  writes to memory. A UD copy that receives SnpUnique answers SnpRespData
  I_PD and sends CopyBackWrData I, which the home drops.
* A forwarder of SnpCleanFwd, SnpNotSharedDirtyFwd or SnpSharedFwd keeps a
  dirty copy as SD and passes no data to the home, or gives up its copy and
  passes its dirty line with SnpRespDataFwded I_PD. A UDP holder cannot forward and answers a forwarding snoop with
  SnpRespDataPtl I_PD. A UCE holder cannot forward either, and answers
  SnpResp.
* R's two data beats of a write, copyback or atomic may come in either
  order.
* A requester sends CompAck for every CompData other than an atomic's, for
  the Comp of CleanUnique
  and MakeUnique, and for the CompData of a delivered stash. It sends no
  CompAck for any other response.
* A requester spends a PCrdGrant on its oldest retried request of the
  grant's class and partition, resent with AllowRetry 0, or returns it with
  PCrdReturn.
* A requester holds no valid copy of a line when it sends a read,
  CleanInvalid, MakeInvalid, a WriteUnique or an atomic without SnoopMe.
  CleanUnique is sent from SC or SD, CleanShared without a dirty copy, and
  Evict only for a clean copy.
* A requester whose copy is invalidated by a snoop while its CleanUnique
  waits takes UCE when Comp_UC arrives.
* ReadNoSnp and WriteNoSnp are sent only for lines that no requester
  caches, because the home reads or writes memory for them without a
  snoop. An exclusive WriteNoSnp therefore follows an exclusive ReadNoSnp.
  The home does not check this.
* MakeUnique is sent only to write all 64 bytes. The requester writes them
  as it takes UC from Comp_UC, so its copy is UD before it answers a snoop
  or gives the line up. Dirty data that other holders had is discarded.
* The subordinate never retries, answers a read with both beats of
  CompData, and answers a write with DBIDResp first and Comp after the
  data is written, never combined.

Transaction flows
=================

A transaction starts when the ingress accepts its request on a home ID, and
ends (retires) when nothing more is owed on that ID. In between it waits in
the hazard chain of its line, looks the line up in the filter, and runs the
flow of its class. Every response of a flow is sent after its filter lookup
has returned, because the lookup is the serialization point.

Notation
--------

R is the requester, H the home, SN the subordinate. Q is the recorded owner
when the filter state is O or U and the owner is not R. P is the presence
vector without R. T is a stash target. R is never snooped by its own request,
except by an atomic with SnoopMe and by the follow-up after a lost dirty
line (see Errors).

Filter states are I (no entry), S (clean sharers, memory up to date), O (the
owner holds SD, memory is stale, others may hold SC) and U (the owner holds
UC, UD, UDP or UCE, memory may be stale). Presence may include requesters
that dropped a clean line silently, but never omits a holder.

"Lookup write" is the entry the filter writes in the lookup pass. It is
always safe whatever the snoop responses turn out to be. "Update" is a
later operation from the tracker that replaces the entry if its tag still
hits and is dropped otherwise. The update of a request whose lookup
returned broadcast is the exception, because it also writes a line that
has no entry (see Broadcast lookups). An update is sent only where a table
gives one, and its done response is owed before the ID retires. An entry
whose presence becomes empty becomes I.

Common steps
------------

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Step
     - MESH
     - AXI
   * - DMT read X
     - H to SN ReadNoSnp (TxnID home ID, ReturnNID R, ReturnTxnID R's
       TxnID, ReturnResp X). SN to R CompData_X (TxnID R's, DBID home ID,
       HomeNID H). Nothing returns to H.
     - home read, then buffer send X
   * - home read
     - H to SN ReadNoSnp (ReturnNID H, ReturnTxnID home ID). SN to H two
       CompData beats (TxnID home ID) into the buffer at memory rank.
     - AR with ARID home ID mod 64, two R beats into the buffer at memory
       rank
   * - memory write M
     - H to SN WriteNoSnpFull (M full) or WriteNoSnpPtl. SN to H DBIDResp.
       H to SN two NonCopyBackWrData beats (TxnID the SN's DBID, BE from
       M). SN to H Comp, which confirms the write.
     - AW with AWID home ID mod 32, two W beats with WSTRB from M, B
       confirms the write
   * - buffer send X
     - H to R two CompData beats from the buffer line (TxnID R's, DBID home
       ID, Resp X)
     - same

TXREQ flits carry Size 6, the line address, AllowRetry 0, ExpCompAck 0, and
the request's PartID and QoS. Whoever sends a CompData to R, R sends its
CompAck to the home with TxnID = the DBID of that CompData, which is always
the home ID (or 0xFFF after an error response). DCT uses a forwarding snoop
with FwdNID = R's node and FwdTxnID = R's TxnID. The forwarder sends
CompData to R (TxnID FwdTxnID, DBID = the snoop's TxnID, HomeNID H) and
SnpRespFwded to H (Resp = its new state, FwdState = the state given to
R).

DMT is used in MESH for every memory read that needs no merge. In AXI every
memory read is a home read. DCT is used in both builds.

A home read in MESH is complete once one beat with DataID 0 and one with
DataID 1 have come from the subordinate, in either order. A beat that
repeats one already in, or that carries DataID 2 or 3, is dropped and logged
as ERR_UNEXPECTED_DAT by the data buffer (see Errors). It does not count
toward the read, and its RespErr is ignored, so the read keeps waiting for
its real beat. For example, if beat 0 arrives twice and beat 1 comes 40
cycles later, the second beat 0 makes one log entry and R's CompData is sent
only after beat 1 is in.

Reads
-----

Every read returns the whole line and expects a CompAck. The ID retires
when the CompAck, every snoop response, every memory write Comp, the last
beat of any buffer send and any update are done.

.. list-table::
   :header-rows: 1
   :widths: 18 14 40 14 14

   * - Request
     - Old entry
     - Messages
     - Lookup write
     - Update
   * - ReadNoSnp
     - any
     - DMT read I
     - none
     - none
   * - ReadOnce
     - I, S, or P empty, or owner R
     - DMT read I
     - none
     - none
   * - ReadOnce
     - O or U with Q
     - H to Q SnpOnceFwd. Q to R CompData_I and Q to H SnpRespFwded
       (Q keeps its state). Fallbacks below
     - none
     - if Q is now I, presence minus Q, S while presence remains
   * - ReadClean, ReadNotSharedDirty, ReadShared
     - I or P empty
     - DMT read UC
     - U, owner R, {R}
     - none
   * - same
     - S, or O or U with owner R
     - DMT read SC
     - S, P + R
     - none
   * - same
     - O or U with Q
     - H to Q SnpCleanFwd, SnpNotSharedDirtyFwd or SnpSharedFwd. Q to R
       CompData_SC, Q to H SnpRespFwded (SD if Q was dirty, else SC).
       Fallbacks below
     - O, owner Q, P + R
     - none if Q kept SD. S, P + R if Q is SC. S, P + R minus Q if Q is I
   * - ReadUnique
     - I or P empty
     - DMT read UC
     - U, owner R, {R}
     - none
   * - ReadUnique
     - P not empty
     - H to every member of P SnpUnique. After all responses, a full line
       gives buffer send (UD_PD if it was dirty, UC if clean), partial
       dirty data gives home read, merge, buffer send UD_PD, and no data
       gives DMT read UC
     - U, owner R, P + R
     - U, owner R, {R}

After a snoop error the CompData of a ReadUnique keeps the Resp of its row
(UD_PD when the snoop passed dirty data) and carries DERR.

When Q does not forward, the read falls back on what Q returned.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Q answered
     - Home action (X is I for ReadOnce, SC for the others)
   * - SnpRespDataFwded I_PD (Q forwarded and also passed its dirty line)
     - nothing more for R, and a memory write of the full line
   * - SnpResp without data (Q had dropped the line, or holds UCE)
     - DMT read X
   * - SnpRespData, full line, without a forward
     - buffer send X, and a memory write of the full line if the data was
       dirty
   * - SnpRespDataPtl I_PD (Q held UDP)
     - home read, merge, buffer send X, memory write of the full merged
       line

The update after a fallback uses Q's reported state as in the table.
ReadUnique uses no DCT. It never writes memory, because R takes the dirty
line.

After a snoop error that loses dirty data, a read other than ReadUnique
invalidates the good copies of the lost line once R's CompAck is in, and
its update then records R alone or nobody (see Lost dirty lines under
Errors).

Dataless requests
-----------------

.. list-table::
   :header-rows: 1
   :widths: 18 14 40 14 14

   * - Request
     - Old entry
     - Messages
     - Lookup write
     - Update
   * - CleanUnique without Excl
     - any
     - H to P SnpCleanInvalid. Dirty data returned gives a memory write
       (full, or the snoop mask), waiting for its Comp. After a lost dirty
       line, H to R SnpCleanInvalid first (see Errors). Then H to R
       Comp_UC, R to H CompAck
     - U, owner R, P + R
     - U, owner R, {R}
   * - CleanUnique, Excl, passes
     - R in presence
     - as without Excl, with RespErr EXOK on the Comp_UC
     - none
     - U, owner R, {R}
   * - CleanUnique, Excl, fails
     - any
     - H to R Comp_SC with RespErr OK, R to H CompAck. R keeps its copy as
       it was
     - none
     - none
   * - MakeUnique
     - any
     - H to P SnpMakeInvalid (dirty data is discarded). H to R Comp_UC, R
       to H CompAck
     - U, owner R, P + R
     - U, owner R, {R}
   * - Evict
     - any
     - H to R Comp_I
     - presence minus R. If R was the owner, S while presence remains
     - none
   * - CleanShared
     - O or U with Q
     - H to Q SnpCleanShared. Dirty data gives a memory write, waiting for
       its Comp. After a lost dirty line, H to every recorded holder
       SnpCleanInvalid first (see Errors). Then H to R Comp_I after the
       responses
     - none
     - O becomes S, U stays. I after a lost dirty line
   * - CleanShared
     - I, S, or owner R
     - H to R Comp_I
     - none
     - none
   * - CleanInvalid
     - any
     - H to P SnpCleanInvalid. Dirty data gives a memory write, waiting for
       its Comp. Then H to R Comp_I
     - none
     - I
   * - MakeInvalid
     - any
     - H to P SnpMakeInvalid. H to R Comp_I after every snoop response
     - none
     - I

A request whose P is empty sends no snoop and gets its Comp straight after
the lookup. The CleanUnique and MakeUnique lookups allocate an entry on a
miss, so a requester whose copy was back-invalidated before its CleanUnique
looked up is still recorded once it takes UCE. The exclusive CleanUnique is
different, because the filter cannot see the monitor. Its lookup writes
nothing and never allocates, and it passes only when the monitor holds the
line and the lookup records R in the presence (or returns broadcast). A
requester whose copy was back-invalidated therefore fails its exclusive
and reads the line again, and a failed exclusive leaves the filter as it
was.

The Comp of a cache maintenance request carries no state, and R keeps
whatever copy it has. A CleanUnique or MakeUnique retires after its CompAck,
its snoop responses, any memory write Comp and its update. The others
retire once their Comp is sent and their snoops, memory writes and updates
are done.

Copybacks
---------

.. list-table::
   :header-rows: 1
   :widths: 18 14 40 14 14

   * - Request
     - Old entry
     - Messages
     - Lookup write
     - Update
   * - WriteBackFull, WriteBackPtl
     - any
     - H to R CompDBIDResp (DBID home ID). R to H two CopyBackWrData beats.
       Resp with _PD gives a memory write with the data's BE, waiting for
       its Comp. A clean or I copy is dropped
     - presence minus R. If R was the owner, S while presence remains
     - none
   * - WriteCleanFull
     - any
     - as WriteBack. R keeps a clean copy
     - presence unchanged. If R is the owner, O becomes S, U stays
     - none

A copyback retires once both data beats have arrived and any memory write
is confirmed.

Non-copyback writes
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 14 40 14 14

   * - Request
     - Old entry
     - Messages
     - Lookup write
     - Update
   * - WriteNoSnpFull, WriteNoSnpPtl
     - filter not used
     - H to R DBIDResp. R to H two NonCopyBackWrData beats. Memory write
       with the data's BE (WriteNoSnpFull when every BE is set). H to R
       Comp after the write's Comp (RespErr EXOK for a successful
       exclusive). An exclusive whose monitor was lost drops the data,
       writes nothing and gets Comp with RespErr OK after both data beats
       have arrived
     - none
     - none
   * - WriteUniqueFull
     - any
     - H to R DBIDResp. R sends the data. Then H to P SnpMakeInvalid, and
       after every snoop response a full memory write. H to R Comp after
       its Comp
     - none
     - I
   * - WriteUniquePtl
     - any
     - H to R DBIDResp. R sends the data. Then H to P SnpUnique, R's data
       and any snooped data merge by rank, and after every snoop response
       a memory write with the union mask. H to R Comp after its Comp
     - none
     - I

A WriteUnique snoops only after both of R's data beats have arrived
without an error, so that bad write data never costs another holder its
dirty line. The memory write of a WriteUniquePtl is a WriteNoSnpFull
when R's data has every BE set or the snooped data is a full line. The
tracker does not see the buffer masks, so a union of partial data from both
that happens to cover the line is sent as WriteNoSnpPtl with every BE set.
For example, R writes bytes 0 to 7 over a UDP holder whose valid bytes are
0 to 31. The snooped bytes 8 to 31 merge under R's bytes and the memory
write is a WriteNoSnpPtl with BE set on bytes 0 to 31.

These writes expect no CompAck. The ID retires after the Comp to R is sent
and its snoops, memory write and update are done.

Atomics
-------

The operand is placed at its own byte lanes (Addr[5:0] upward) in the
NonCopyBackWrData beats, with BE marking exactly those bytes.
AtomicStore, AtomicLoad and AtomicSwap operate on 2\ :sup:`Size` bytes
(1 to 8). AtomicCompare carries 2\ :sup:`Size` bytes (2 to 32) at an
address aligned to that size. The lower half is the compare value and the
upper half the swap value, and the target is the lower half's bytes. ADD
wraps, CLR computes memory AND NOT operand, EOR exclusive or, SET or, and
SMAX, SMIN, UMAX and UMIN compare as signed or unsigned numbers of the
operand width. AtomicSwap writes the operand. AtomicCompare writes the swap
value only if the target equals the compare value.

.. list-table::
   :header-rows: 1
   :widths: 18 14 40 14 14

   * - Request
     - Old entry
     - Messages
     - Lookup write
     - Update
   * - every atomic
     - any
     - H to R DBIDResp. R to H the operand, held in the operand store of
       the ID. H to P SnpUnique, and to R too when SnoopMe is set. A full
       snooped line is used as it is, otherwise a home read and merge. The
       ALU writes its result into the buffer line and the whole line is
       written to memory. AtomicLoad, AtomicSwap and AtomicCompare get
       CompData_I with the old target value once the ALU is done.
       AtomicStore gets Comp after the memory write's Comp
     - none
     - I

The operand is at most 32 bytes and naturally aligned, so it lies in the
beat whose DataID is Addr[5], and the other beat carries BE = 0. A byte of
the operand window whose BE is clear counts as zero.

The CompData of an atomic carries the original target bytes at their own
lanes, with BE set on exactly those bytes and every other byte zero. The
beat that does not hold the target therefore has BE = 0. For AtomicCompare
the returned bytes are the compare half, whether the compare succeeds or
not. For example, an AtomicCompare with Size 3 and Addr[5:0] = 0x18 carries
the compare value in bytes 24 to 27 and the swap value in bytes 28 to 31,
and its CompData returns the old bytes 24 to 27 with BE 0x0F000000 on
DataID 0.

The ALU writes the target bytes of the buffer line and no other byte. A
failed compare writes nothing, and the line goes to memory as it was. The
operand never enters the buffer line and never sets the requester byte mask,
so it cannot overwrite the value it operates on.

The messages follow each other in this order:

1. The lookup sends DBIDResp (RespErr OK) and, where there is anyone to
   snoop, the SnpUnique snoops at once, without waiting for the operand.
   SnoopMe adds R to the targets whatever the filter records, and a
   broadcast lookup then snoops all 32 requesters. With nobody to snoop,
   the home read is issued at the lookup as well.
2. Once every snoop response is in, a full snooped line is used as it is.
   After a snoop error the line is bad and is not read. Otherwise the home
   reads the line, and the memory bytes fill what the snoop did not
   return. The line is fetched whether or not the operand has arrived.
3. The ALU runs once the operand, the snoop responses and any home read
   are all in.
4. After the ALU, AtomicLoad, AtomicSwap and AtomicCompare get their
   CompData at once, beside the memory write. AtomicStore gets its Comp
   after the memory write's Comp, or at once when nothing is written.
5. The update to I is sent after the snoop responses, or at the lookup
   when there is nobody to snoop and the filter records the line (R
   alone, with SnoopMe clear).

A good line is always written to memory in full (WriteNoSnpFull), also
after a failed compare or a bad operand, because a snoop may have moved
dirty data into it.

The ALU also writes nothing when the line is bad or when either beat of the
operand carried RespErr DERR or NDERR. The line is bad after a home read
error or after a snoop response or snoop data with an error. AtomicLoad,
AtomicSwap and AtomicCompare then get CompData_I of zeros with BE on the
target bytes, carrying DERR for a bad line and NDERR for a bad operand
(DERR when both are bad). The Comp of an AtomicStore carries NDERR in
either case, and also when its memory write returns an error. The memory
write of a bad line follows the Errors section. After a home read error
only the snooped dirty bytes are written (WriteNoSnpPtl, nothing if the
snoop returned no dirty data), and after a snoop error nothing is written.
A memory write error after the CompData has been sent is only logged.

Operand beats are checked like write data (source, DataID and repeats),
and a beat that fails is dropped and logged as ERR_UNEXPECTED_DAT.

Atomics expect no CompAck. The ID retires after the response, the memory
write Comp, every snoop response and the update. A requester that holds the
line must set SnoopMe. With SnoopMe clear the update removes R anyway.

Stash
-----

A stash target T is valid when StashNIDValid is set, StashNID is one of the
32 requesters and T is not R. A stash is delivered when T is valid and its
lookup does not return broadcast. A StashOnce request that is not delivered
gets Comp_I and changes nothing, and a WriteUniqueFullStash that is not
delivered runs as WriteUniqueFull.

For a pulled stash, the CompData to T carries TxnID = the stash snoop's
TxnID (the home ID) and DBID = the home ID, and T answers with CompAck. The
DBID field of T's snoop response is ignored. A target may decline any stash,
and the requester models decline when they hold a request to that line.

.. list-table::
   :header-rows: 1
   :widths: 18 14 40 14 14

   * - Request
     - Old entry
     - Messages
     - Lookup write
     - Update
   * - StashOnceShared, StashOnceUnique
     - T already in presence
     - H to R Comp_I. Nothing moves
     - none
     - none
   * - StashOnceShared
     - T not in presence
     - H to T SnpStashShared. T answers SnpResp I with DataPull 1 to
       accept or 0 to decline. H to R
       Comp_I. Declined, nothing more. Pulled, the line goes to T as a
       ReadShared from T would go to R (DMT, DCT from Q, or buffer, with
       the same fallbacks), and T sends CompAck
     - as ReadShared by T
     - declined, the old entry. Pulled, as ReadShared by T
   * - StashOnceUnique
     - T not in presence
     - H to T SnpStashUnique, answered as above, then H to R Comp_I.
       Pulled, the line goes to T as a ReadUnique from T would go to R
       (SnpUnique to P minus T first)
     - as ReadUnique by T
     - declined, the old entry. Pulled, U, owner T, {T}
   * - WriteUniqueFullStash
     - any
     - H to R DBIDResp, R sends the line. Then H to T SnpMakeInvalidStash
       and H to the rest of P SnpMakeInvalid. Pulled, buffer send UD_PD to
       T, T sends CompAck, no memory write. Declined, memory write as
       WriteUniqueFull. H to R Comp after the CompAck or the write's Comp
     - as ReadUnique by T
     - pulled, U, owner T, {T}. Declined, I

A stash writes its lookup entry as a read by the target would, because a
target that pulls the line must be recorded before it can hold it. A
decline narrows the entry back by an update.

The Comp_I of a StashOnce carries DBID = the home ID and is sent once T has
answered. When the stash is pulled, its order against the messages that
take the line to T is free. A pulled StashOnce runs exactly as the read by
T, so every requester other than T counts as a holder, and R is snooped
too where the filter records it (SnpUnique as a member of the presence
without T, or SnpSharedFwd with FwdNID T as the recorded owner). A
WriteUniqueFullStash never snoops R. Like every WriteUnique, it snoops only
after both of R's data beats have arrived without an error, and T is
snooped whether or not the filter records it. DataPull is read only from
T's response to the stash snoop and ignored in every other snoop response.

If R's write data carries an error, a WriteUniqueFullStash sends no snoop,
narrows its entry back to the old entry by an update and gets Comp with
NDERR. A stash snoop response with an error is logged as any snoop error
and its DataPull is still honoured. R's Comp_I or Comp then carries
NDERR, and a declined WriteUniqueFullStash writes nothing to memory, as
WriteUniqueFull does after a snoop error. A pull still sends T its line,
because that line is R's own write data or comes from the read by T.

Credit return
-------------

PCrdReturn carries PCrdType (class) and PartID. It releases the ID held by
one credit of that requester, class and partition. It gets no response,
never takes an ID of its own and never reaches the filter. Without a
matching credit it is dropped and logged as ERR_NO_CREDIT.

Broadcast lookups
-----------------

A lookup that misses in a set with a poisoned way, and every lookup after
the poisoned-way table has overflowed, returns broadcast. The tracker then
treats the line as possibly held dirty by every requester except R.

* Reads send non-forwarding snoops to all 31 other requesters: SnpShared,
  SnpClean, SnpNotSharedDirty or SnpOnce with RetToSrc set, and SnpUnique
  for ReadUnique. Holders of the first four keep at most an SC copy and
  pass dirty data to the home, and a clean holder may also return a copy.
  R gets SC (I for ReadOnce), or for ReadUnique UD_PD with dirty data and
  UC without. R is served from the buffer if a full line came back, after
  a home read and merge if only partial data came back, and by a DMT read
  otherwise. Dirty data passed to the home is written to memory unless R
  takes it as UD_PD.
* Other classes send their usual snoop to all 31 other requesters, and a
  class that sends no snoop still sends none.
* The lookup writes nothing, whether it hits or misses and whatever its
  class.
* Every read, CleanUnique and MakeUnique sends an update with the real
  holders from the responses. A ReadOnce records the responders that kept
  a copy, in the state their responses leave (U for one holder, O with an
  SD holder as owner, S otherwise). A ReadShared, ReadClean or
  ReadNotSharedDirty records them together with R, as O with the SD holder
  as owner, or S. A ReadUnique, CleanUnique or MakeUnique records U, owner
  R, {R}. After a follow-up, the update of the follow-up table applies
  instead. Other classes send no update after a broadcast and leave no
  copy to record.
* If the line has an entry (a hit while the poisoned-way table has
  overflowed), the update writes it. If not, the update writes the line
  into a way of its own as a lookup miss allocates, poisoned set or not,
  taking a back-invalidation slot for a victim when the set has no free
  way. An update of state I writes nothing. While the table has
  overflowed an update of a line without an entry is dropped, because
  every lookup broadcasts until the filter is reinitialized.
* An update that needs a victim while every slot is busy waits in the
  filter's park table with the parked lookups, oldest first, and its done
  response comes when it has been written. If the park table is full, the
  filter answers the update with retry and the tracker sends it again.

A copy taken under a broadcast is therefore recorded before its request
retires, and meanwhile requests of the same line wait in its chain. For
example, R0 reads line L in a set with a poisoned way and the broadcast
finds no other holder. R0's update writes S, {R0} into a free way. A later
ReadUnique of L from R1 hits that entry and snoops R0 alone with
SnpUnique, whether or not the poisoned way has been cleared in between.

Snoop answers
-------------

Each snoop round of a home ID sends one snoop to each of its targets, and
every target answers its snoop exactly once. The answer is either a
SnpResp or SnpRespFwded, or two snoop data beats (SnpRespData,
SnpRespDataPtl or SnpRespDataFwded), one with DataID 0 and one with
DataID 1, in either order. The round ends when every target has answered.

The home takes a message on a round's home ID as an answer only when its
source is a target of the round whose snoop has been sent and that has
not answered yet. A second data beat is taken only from a target that has
sent exactly one beat of the round, and only with the other DataID. When a
target's SnpResp and one of its data beats arrive in the same cycle, the
SnpResp is the answer. Everything else on the round's home ID is a stray:

* a response or data beat from a node that was not snooped in the round,
* a response or data beat from a target before its snoop has been sent,
* a second answer, for example a data beat after the target's SnpResp,
* a data beat that repeats a DataID already taken from that target,
* a data beat with DataID 2 or 3.

A stray is dropped and does not count toward the round. A stray data beat
is never merged into the buffer line, and its RespErr, Resp and BE are
ignored, so the line's bytes and byte masks, and the outcome of the
transaction, are what they would be without it. A stray is logged as
ERR_UNEXPECTED_RSP (a response) or ERR_UNEXPECTED_DAT (a data beat), and
the round keeps waiting for its real answers. For example, R3 answers
SnpUnique with beat 0 carrying bytes A, then beat 0 again carrying bytes
B, then beat 1. The second beat 0 makes one ERR_UNEXPECTED_DAT entry
(SrcID R3, TxnID the home ID), the line holds A in beat 0 and R3's beat 1
in beat 1, and the round ends with that beat 1.

A round of SnpMakeInvalid, SnpMakeInvalidStash, SnpStashUnique or
SnpStashShared without a forwarding snoop expects no data. A data beat
that is otherwise an answer to such a round counts as the answer, but it
is not merged and is logged as ERR_UNEXPECTED_DAT, once for each beat.

The home tells an answer apart from a stray of an earlier round on the same
home ID only until the new round's snoop to that source has been sent. A
stray of the earlier round that arrives after that snoop appears on TXSNP
is taken as the source's answer. Requesters never send one (see Requester
and subordinate obligations).

Data buffer merge rule
----------------------

Each home ID owns one 64-byte buffer line with two byte masks, bytes written
by the requester and bytes filled from a snoop. The masks are cleared when
the ID is allocated. Data is ranked by source and never by arrival time.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Source
     - Bytes written
   * - Requester write data
     - every byte with BE set
   * - Snoop data
     - bytes with BE set that the requester has not written
   * - Memory data
     - bytes that neither the requester nor a snoop has written

Snooped data is complete only when its mask is full. A buffer send always
sends all 64 bytes. Atomic operands go to the operand store instead.

Retire rule
-----------

An ID retires only when nothing is owed on it: the expected CompAck, every
snoop response (a forwarder's response often arrives after R's CompAck),
the confirmation of every memory write (Comp in MESH, B in AXI, and never
DBIDResp), the last beat of every send from its buffer line, and the done
response of its update. Retiring frees the ID, releases the line to the
next request in its chain, and can produce a PCrdGrant.

Flows built in this release
---------------------------

The RTL builds every request in the opcode table: the six reads, the six
dataless requests, the three copybacks, WriteNoSnpFull, WriteNoSnpPtl,
WriteUniqueFull, WriteUniquePtl, the three stash requests, the 18 atomics
and PCrdReturn. An opcode outside the table is answered by the ingress with
ERR_BAD_OPCODE, using the error response of its shape and the sink DBID.

Retry and protocol credits
==========================

Accept or retry
---------------

The ingress decides for the request at the head of its queue in one cycle,
and one request leaves the queue per cycle. A request that fails a field
check gets an error response and is never retried. A request with
AllowRetry 0 and a matching credit is accepted on the ID its credit holds. A
request with AllowRetry 1 in class c and partition p is retried when

* partition p and class c already have waiting retries from any requester,
  even if an ID is free, so that late arrivals cannot overtake them, or
* admission refuses it (see Partitions).

Otherwise it is accepted on a free ID. A retried request leaves the queue,
gets a RetryAck (TxnID = its own, PCrdType = its class, PartID = its
partition) and is added to the retry queue of its requester and class. The
head waits while the response it needs cannot be sent on TXRSP.

Retry queues
------------

The home keeps one retry queue per requester and class, 8 entries deep, in
arrival order. An entry holds only the partition of the retried request. A
retry is waiting from its RetryAck until a grant is charged to it.

The depth is a rule for the requester. A requester keeps at most 8 retried
requests of one class waiting at the home. Because it learns that a request
was accepted only from its first response, it counts every request of the
class that it sent with AllowRetry set and that has not completed, together
with every retried request of the class that has not been credited yet.
While that count is 8 it holds further requests of the class. A request
sent again on a credit carries AllowRetry 0 and leaves the count. Our
requester model keeps this count, and the testbench fails a run in which a
RetryAck would make a ninth waiting retry.

A requester that breaks the rule does not harm the others. Its ninth retry
of one class is answered with RetryAck as usual, but it is not queued, no
credit is ever granted for it, and it is logged as ERR_RETRY_OVERFLOW. The
requester cannot tell which of its retries the home dropped, because it
spends each credit on its oldest retry of the class and partition. Once the
home has credited the eight it queued, one retry remains uncredited, and
the requester can recover it only by sending it again with AllowRetry set.
For example, a requester with eight retries of class 0 waiting in a full
partition that sends a ninth read of class 0 gets a RetryAck for it, and
after eight PCrdGrants one of its nine reads is still waiting.

Credit arbiter
--------------

The arbiter issues at most one PCrdGrant per cycle. It picks a class, then a
requester within the class, and grants if the partition of the retry that
requester offers is admissible.

In every class, each requester offers one of its waiting retries, the oldest
one whose partition passes rules 2 to 5 of Admission (the maximum quota, the
shared pool, memory debt and the turn of a capped partition). A partition
that fails them is skipped, so its retries do not block a later retry of
another partition from the same requester. The skip is limited. Once a
requester has been granted younger retries of the class ``BYPASS_GRANTS``
times (1 in this release) while its oldest retry of the class kept waiting,
it offers only that oldest retry, and nothing while the oldest retry's
partition fails those rules, until the oldest retry is granted. Its count
then starts again from zero. Without the limit, grants in other partitions
would keep such a requester near the end of the order below, and requesters
waiting only in the rarely admissible partition would take every ID freed
there.

1. A class is picked by weighted round robin among the classes with an
   offer. The current class keeps the grant until it has had at least
   ``class_weight`` grants in a row (a weight of 0 counts as 1) or has no
   offer. Then the next class up (wrapping from 3 to 0) that has one takes
   over. Each class also has an age counter of the grants given to other
   classes while it had an offer. A class whose counter has reached
   ``class_age_limit`` is picked first. If several have, the one with the
   highest count is picked, and the higher class among equal counts. At
   every grant the counter of the class granted clears, and so does the
   counter of every class without an offer. An aged pick becomes the
   current class with a run of 1, counting that grant. A limit of 0 disables
   aging, and the counters still count. A counter stops at 511, above the
   258 that a class with an offer can reach before it is granted, so aged
   classes are served in the order in which they aged.
2. Each class keeps an order of the 32 requesters. In the picked class, the
   winner is the first requester in the order with an offer. Ages of
   retries are never compared.
3. The winner is granted if its offered partition is admissible for the
   class in this cycle by all five rules, after the head request of the
   same cycle. Otherwise no grant is sent in this cycle.
4. On a grant of class c to requester G, G moves to the end of the order of
   class c and the other requesters keep their order. Grants of other
   classes do not change the order of class c.

When every requester offers in every cycle, the order is plain round robin.
A requester without an offer keeps its place while others are granted and
sent behind it, so when it offers again it is served ahead of every
requester granted in the meantime. For example, partition 1 has a maximum of
2 and requesters 0 to 3 retry into it, while requesters 8 to 31 retry into
partition 2. Each grant of partition 2 sends one of requesters 8 to 31 to
the end, behind requesters 0 to 3, so a freed partition 1 ID goes to
whichever of requesters 0 to 3 was granted longest ago, and they take the
freed IDs in turn.

A partition at its maximum is shared between classes by the turns of
Admission, which the queues see through rule 5. Without it, a class that
always has offers elsewhere would use up its run of grants before the offer
of a freed partition appears, and a class that offers only there would take
every freed ID of the partition.

The grant takes a free ID for its partition and class, charged as admission
would charge a request. The ID stays held until the credited request arrives
or the credit is returned. The PCrdGrant carries TxnID 0, PCrdType = the
class, PartID = the partition of the retry offered and QoS = the class in
QoS[3:2]. The requester spends it on its oldest retried request of that
class and partition. That is exactly the retry the home charged and removed
from its queue, because a requester never offers a younger retry of a
partition ahead of an older one.

When a freed ID and a new arrival could both take the last free ID in one
cycle, the arrival takes it and the grant waits (see Admission).

Offers are registered, so the arbiter works one cycle behind the queues. The
offers used in cycle t are those the retry queues make from their contents
in cycle t-1 less the retry granted in cycle t-1, by the quota rules of
cycle t-1 and the skip counts after the grant of cycle t-1. A retry answered
with RetryAck in cycle t can be granted from cycle t+2. An ID freed by a
retire in cycle t can carry a grant in cycle t+1 when the offered partition
already passed rules 2 to 5, and in cycle t+2 when the retire brought the
partition below its maximum. A winner whose partition has stopped being admissible in
cycle t costs that cycle without a grant, and the queues offer by the new
quota masks from the next cycle on.

After reset every order is requester 0 first to requester 31 last, the
current class is 0 with no grants counted, every age counter is 0 and every
skip count is 0. The first grant after reset therefore goes to the lowest
class with an offer, and within it to the lowest numbered requester with an
offer. A class weight or age limit written over APB is first used by the
class pick in the second cycle after the access phase of the write, the
same cycle as a written quota.
Because the current class keeps the grant only while its run of grants is
below its weight, lowering the weight of the current class hands the grant
over at once.

Starvation
----------

A PCrdGrant is a credit for a requester, class and partition, not for one
transaction, and the requester spends it on its oldest retry of that class
and partition. The home's guarantee is therefore to the requester. We
count the wait of a retried request of requester R, class c and partition p
in PCrdGrants of class c sent on TXRSP, by what the ports show, and in
segments. The first segment starts at the retry's RetryAck. A segment ends
at the next PCrdGrant of class c to R that R spends on this retry or on an
older retry of R of class c. If the retry is still waiting, the next
segment starts at that grant. Grants to R spent on younger retries end no
segment. A segment counts:

* for a partition p that the test does not hold back, every PCrdGrant of
  class c,
* for a partition p that the test holds back (at its maximum quota, in
  memory debt, or behind a full shared pool), the PCrdGrants of class c
  that carry p to requesters other than R,
* while R has used up its skips and its oldest retry of class c waits in a
  partition q that the test holds back (R then offers only that retry),
  the PCrdGrants of class c that carry q to requesters other than R,
  whatever the partition of the retry measured.

The requirement is at most 64 grants in every segment, and every segment of
every retry is checked against it. A test names the partitions it holds
back. A retry still waiting when a run ends, or when a reset starts, has an
open segment, and its count so far is checked by the same rule. The tests
print the worst segment of each class with the number of segments it was
measured over, and beside it, with no target, the wait from the RetryAck to
the grant spent on that very retry. That figure also counts the
requester's own older retries of the class. When N retries of one class
wait at once, the last one served waits at least N - 1 grants of the class
whatever the order, and the requester rule lets up to 32 x 8 = 256 retries
of one class wait, so it cannot be bounded by 64.

For a partition p that the test holds back, a second check covers the IDs
that other classes take. While class c has a waiting retry of p, the IDs of
p taken by other classes between two PCrdGrants of class c that carry p
(their PCrdGrants with PartID p, and their requests of p accepted without a
credit) are at most 3. The turn of a capped partition gives this
bound (see Admission) while the class offers the partition. A turn that
moves on after 16 cycles without an offer of the class can let a fourth ID
go, and the bound is not given for a partition held back only by a full
shared pool, which has no turn.

The bounds follow from the order. A requester S that has been granted in
class c is behind R until R is granted, so S cannot win again in class c
in a cycle in which R has an offer. A retry answered with RetryAck in cycle
t reaches R's offer in cycle t+2, and the grants decided in cycles t and
t+1 leave TXRSP after the RetryAck. Those two lag grants can go to any
requester, even to one already granted once, and they add 2 to the bounds.

* Partition p not held back. If R has an offer in every cycle from t+2
  until the segment ends, each of the other 31 requesters is granted at
  most once in class c before R, and a segment is at most 31 + 2 = 33.
  A segment that starts at a grant to R has no lag, because R's next offer
  is in place in the next cycle, and is at most 31.
* Partition p held back. A grant of class c carrying p to S needs S's
  offer of p, and then R offers its retry of p as well whenever that retry
  is R's oldest retry of the class or R has used up its skips. Each other
  requester therefore takes at most one such grant between two grants to
  R, and R takes at most ``BYPASS_GRANTS`` grants of younger retries before
  it offers only its oldest. A segment is at most 31 x (1 + 1) + 2 = 64.
* Requester held by its oldest retry. R offers only that retry, so each
  other requester takes at most one grant carrying the oldest retry's
  partition before R is granted, and the segment is at most 31, or 33 when
  it starts at a RetryAck.

The bound for a partition p not held back needs R to have an offer in every
cycle, which holds while one of its retries of class c passes rules 2 to 5.
A test that lets such a partition fall to its maximum, into debt or behind a
full pool must hold it back, and it stays held back for the rest of the
run, because it can stay capped after its usage falls.

The segments count the grants of one class, so a second check covers the
pick of the class. It applies to a waiting retry of class c in a partition
that the test does not hold back, from a requester that is not held by an
oldest retry of class c in a partition that the test holds back. The
PCrdGrants of other classes sent between that retry's RetryAck, or the last
PCrdGrant of class c after it, and the next PCrdGrant of class c are at
most ``class_age_limit`` + 3 + 2 when the limit is not 0, and the sum of the
other classes' weights (a weight of 0 counts as 1) + 2 when it is 0. A
class with an offer ages with every grant to another class, so it is aged
after ``class_age_limit`` of them, and then each other class is picked
ahead of it at most once, because a class granted counts again from zero.
The 2 is the lag of the registered offers. A requester held by such an
oldest retry offers nothing in class c, so its class may have no offer for
as long as that partition stays held back. When CLASS_WEIGHT or
CLASS_AGE_LIMIT is written while a wait is open, the wait is checked
against the sum of the bounds of the settings in force during it. For
example, with every weight 15, a limit written from 1 to 0 during a wait
of class 1 allows 6 + 47 grants, and 49 can occur.

Withheld TXRSP credits change none of this. RetryAcks and PCrdGrants leave
TXRSP through one queue of the ingress in the order they were decided, so a
grant decided before a RetryAck always leaves before it, and while that
queue has no room for a grant no grant is decided. The grants counted
between a RetryAck and a grant to R on TXRSP are therefore exactly those
decided between them, and the lag stays at two grants.

Partitions
==========

Admission
---------

Admission counts, per partition p, the IDs in use u[p] (IDs 0 to 87 held
by a transaction or by a granted credit). The shared entries in use are the
sum over partitions of the usage above each minimum, e = sum of
max(0, u[p] - min[p]). The shared pool is 84 minus the sum of the minimum
quotas. A request or grant of partition p and class c is admitted when all
of these hold:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Rule
     - Condition
   * - 1
     - a free ID exists
   * - 2
     - u[p] < max[p] (the maximum applies to every admission, class 3
       included)
   * - 3
     - u[p] < min[p], or e < shared pool for classes 0 to 2, or
       e < shared pool + 4 for class 3
   * - 4
     - u[p] < min[p], or partition p is not in memory debt (see Bandwidth
       regulation)
   * - 5
     - u[p] < min[p], or partition p is not capped, or it is class c's
       turn at p (see below)

The four entries above the pool are therefore usable by class 3 alone.
The arithmetic saturates, and since every admission needs a free ID, quotas
rewritten under traffic never promise an ID that does not exist. Usage
above a lowered quota drains as transactions retire. Admission compares the
usage with both quotas a cycle ahead. After a write of a quota, minimum or
maximum, a request sampled on RXREQ into an empty queue at or before the
edge that ends the access phase is admitted under the old value, and one
sampled at any later edge under the new. A minimum and a maximum apply from
the same edge. A write that changes a minimum also keeps a request sampled
into an empty queue at the first or second edge after the one that ends its
access phase from being admitted through the shared pool, while the shared
count is recomputed.

Rule 4 treats a partition in debt like a partition at its maximum quota
once it holds its minimum. A new request of that partition with AllowRetry
set is retried and queued as usual, its waiting retries are not offered to
the credit arbiter, and the arbiter grants none of them. A request sent on
a credit is still accepted on the ID its credit holds, and PCrdReturn still
releases a held credit. Credited requests therefore still join wait chains
while their partition is in debt, but its credits and transactions together
never exceed max[p].

A partition at its maximum shares the IDs it frees between the classes that
wait in it, one ID per class in turn. Partition p is capped in cycle t if it
has a waiting retry in cycle t and either u[p] >= max[p] in cycle t or p was
capped in cycle t-1. Each partition has a turn, which names one class. While
p is capped and u[p] >= min[p], it fails rule 5 for every class but the one
whose turn it is, so the new requests of the other classes to p are retried
and queued, and their retries of p are not offered to the credit arbiter. At
the end of a cycle t in which p is capped, the turn moves on if its class
took an ID of p in cycle t (by a grant, or by a new request accepted without
a credit), or had no waiting retry of p in cycle t, or has gone 16 cycles in
a row in which p passed rules 2 to 4 for it and no requester of the class
offered a retry of p in the offers that the queues make in that cycle (which
the arbiter uses one cycle later). It moves to the first class after it
(wrapping from 3 to 0) with a waiting retry of p in cycle t, which is the
same class when no other waits. The last case arises when every waiting
requester of the class offers an older retry elsewhere, for example one held
in another capped partition, and it keeps two capped partitions from waiting
for each other's turns. After reset no partition is capped and every turn is
class 0.

For example, partition Q has a maximum of 2 and is full, class 0 and class 1
both have retries of Q waiting, and Q's turn is class 0. A Q tracker retires
in cycle T, so from cycle T+1 Q is below its maximum and open to class 0
only. A new request of class 1 to Q is retried, and the ID waits for class
0's next grant that carries Q, after which the turn goes to class 1 and Q
is full again. The next ID that Q frees goes to class 1. Between two grants
of Q to one waiting class, the other classes therefore take at most three
IDs of Q. A shared pool that is full has no turn, so an entry it frees goes
to whichever class takes it first.

Like a partition at its maximum quota, a partition in debt waits for
itself. A test that lets a partition fall into debt holds it back, and the
waits of its retries are counted as those of a partition at its maximum
quota (see Starvation).

A new request takes the lowest free ID and a grant takes the highest. When
a grant and a new arrival compete for the last free ID in one cycle, the
arrival wins: the head request is decided first and the grant sees its
allocation. A credited request or a PCrdReturn uses the lowest ID among the
matching held credits.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quota register write
     - Result
   * - sum of minimum quotas above 84
     - refused
   * - a maximum of 0
     - refused
   * - a maximum below the minimum
     - refused

A refused write leaves the register unchanged and answers PSLVERR.

Memory slots
------------

At most ``mem_slots`` memory requests are outstanding. A read holds its
slot until its data has reached the buffer, or for a DMT read until its ID
retires, and a write holds its slot until it is confirmed (Comp in MESH, B
in AXI). In AXI every read holds its slot until its second R beat has been
taken. Back-invalidation writes use slots too, which cannot deadlock because
memory always answers. The reset value of 96 covers every ID, so the limit
holds nothing back until software lowers it.

Bandwidth regulation
--------------------

Each partition has a minimum and a maximum token bucket counted in lines,
with 16 fractional bits. Every cycle each bucket gains its rate (in units of
2\ :sup:`-16` lines per cycle) up to its depth (in whole lines). Buckets are
empty after reset, and a bucket above a lowered depth drops to the depth in
the next cycle. Every memory request costs one line from both buckets of one
partition when it is sent, normally its own (see below for a request sent on
the tokens of another partition). A bucket charged below zero stays negative
until refilled, but never falls below -256 lines (a charge that would take
it lower is not taken).

Each cycle, if a memory slot is free, the scheduler sends the oldest
request of the first of these levels that has one:

1. back-invalidation writes, and requests of a head that a
   back-invalidation slot waits on,
2. class 3 requests of partitions holding at least one minimum token,
3. other requests of partitions holding at least one minimum token,
4. class 3 requests of partitions holding at least one maximum token,
5. other requests of partitions holding at least one maximum token.

A partition with less than one whole token in both buckets waits. Level 1
skips the token test. Back-invalidation writes are charged to no partition,
and a head's request is charged to its partition as debt. A head stays in
level 1 from the moment a back-invalidation slot finds it until it retires.

A request that requests of other partitions wait behind on its line can be
sent on their tokens, so that nobody waits for another partition's tokens.
The hazard unit keeps two marks on every request ID: the set of partitions
whose requests joined the line's wait chain behind it, and the set of those
partitions that have a class 3 request among them. The marks are set when
such a request is accepted and are cleared when the ID retires or is next
accepted. A marked partition lends the levels that its own tokens would
give a request of its own: level 2 if it holds a minimum token and has a
class 3 waiter, level 3 if it holds a minimum token, level 4 if it holds a
maximum token and has a class 3 waiter, and level 5 if it holds a maximum
token. A marked partition with no whole token lends nothing. The memory
requests of a marked ID are sorted at the best of their own level and the
levels lent to them.

Every send is charged to the partition whose tokens placed the request in
the level it is sent from, because the lender gains from the send, its own
request waiting behind it on the line:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Sent from
     - Charged to
   * - level 1
     - no partition for a back-invalidation write, otherwise the request's
       own partition, as debt
   * - level 2 or 3
     - the request's own partition if its own class and minimum tokens give
       that level, otherwise the lowest numbered marked partition that lends
       it
   * - level 4 or 5
     - the request's own partition if its own class and maximum tokens give
       that level, otherwise the lowest numbered marked partition that lends
       it
   * - on arrival, with nothing waiting
     - the request's own partition

A charge takes one line from both buckets of the partition charged and
nothing from the other partitions, and the partition monitors count the
line for the partition charged (see Monitors). The PartID of the memory
request on TXREQ stays the request's own.

For example, partition 5 has no tokens and sends a ReadUnique of line L.
Behind it wait a ReadShared (class 1) of partition 2, which holds two
maximum tokens and no minimum token, and a ReadShared (class 3) of
partition 7, which has no tokens. Partition 7 lends nothing, so the memory
read of the ReadUnique is sorted at level 5 on partition 2's tokens. When it
is sent, both buckets of partition 2 lose one line, and partition 2 has one
maximum token left for its own request. The buckets of partitions 5 and 7
do not change.

A send from levels 2 to 5 never takes the bucket of its level below zero,
because the partition charged holds a whole token of it. The other bucket
can go below zero. While a partition's minimum rate and depth are no higher
than its maximum ones, its minimum bucket never holds more than its maximum
bucket, so its maximum bucket drops below zero only through level 1. Over
any W cycles such a partition is then charged at most max rate x W + max
depth lines, plus what it owes at the end for level 1 sends. It is in debt
as soon as its maximum bucket is below zero, so the sends it can owe are
those of the requests and credits it held when the debt began and of
requests admitted below its minimum quota. A partition whose minimum rate
is above its maximum rate can send at levels 2 and 3 beyond its maximum.

A partition is in debt while both of its buckets are below zero, which only
level 1 can cause. While it is in debt, admission refuses it beyond its
minimum quota (rule 4 under Admission), so it takes no new ID and no new
place in a wait chain until the debt is repaid. Its lookups and memory
requests already under way go on as before. The debt mask is a register of
the regulator, which admission and the credit arbiter's winner check read
in the same cycle.
When the request that takes a partition into debt is sent in cycle T,
admission refuses the partition from cycle T+3, and no credit is granted
for it from cycle T+3. When a refill leaves either bucket at zero or above
from cycle R on, admission takes the partition's requests again in cycle
R+1, and the arbiter can grant its retries from cycle R+2, because it
registers the retry queues' offers.

Inside the home a request never waits for another partition's tokens. Its
wait on its line is the sum of the lifetimes of the requests ahead of it in
the chain, and their memory requests are sorted at least as high as its own
would be. The requests of a partition in debt that are ahead of it were
admitted before the debt began, below the debtor's minimum quota, or on
credits. Outside the home the bound does not hold, because a requester keeps
at most 8 retried requests of one class across all partitions (see Retry
queues). A requester whose eight waiting retries of a class belong to a
partition in debt holds its further requests of that class, whatever their
partition, until the debt is repaid.

A request that arrives while nothing waits and a slot is free is sent at
once if its partition has a token or it skips the token test (level 1).
Otherwise it joins the queue. The scheduler sorts the queued requests into
levels one cycle ahead, from the state of the cycle before, so a queued
request is sorted in the cycle after it arrived and leaves at least two
cycles after it arrived. This holds also for a request that could go on
lent tokens, because tokens are lent only to queued requests. A level that
has just emptied can leave one cycle without a send. A bucket is tested
after the charges of earlier cycles, so a partition never sends on a token
it has already spent. When the oldest request of the chosen level would be
charged to a partition whose send in the cycle before took the last whole
token of that level's bucket, nothing is sent in that cycle.

For example, a partition with a maximum rate of 0x1000 (1/16 line per
cycle) and a maximum depth of 2, and no minimum rate, can send two requests
back to back from a full bucket, and then one every 16 cycles. A request
waits at most four cycles beyond the cycle in which its bucket reaches one
whole line, if a slot is free.

The reset values give no partition a minimum (rate 0) and every partition a
maximum rate just below one line per cycle with a depth of 255 lines, so
memory is served oldest first, class 3 ahead, until software programs the
buckets. A maximum rate of 0 and a maximum depth of 0 are refused by the
registers. A partition cannot be shut out of memory, because a maximum
quota of 0 is refused as well.

Monitors
--------

Each partition has three monitors, read over APB from a snapshot that
software takes (see the register chapter):

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Monitor
     - Counts
   * - trackers held, current and peak
     - IDs held by the partition's transactions, from the cycle after the
       ingress accepts a request to the cycle after it retires. Credits
       granted but not yet spent are not counted, although admission counts
       them in u[p]. The peak is the highest count since reset or the last
       clear.
   * - memory lines read
     - memory read requests charged to the partition, DMT or home, when
       sent
   * - memory lines written
     - memory write requests charged to the partition, full or partial,
       when sent

The memory counts follow the charges of Bandwidth regulation, so a request
sent on the tokens of a waiter of another partition counts for that waiter.
Back-invalidation writes are charged to no partition. A request from a head
that a back-invalidation slot waits on counts for its partition.

Exclusive monitors
==================

Each requester has one monitor holding a line address and a valid bit. It
is read and changed when the lookup result of a request returns, which is
the serialization point, so monitor changes on one line follow the line's
order.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event on line L
     - Monitor change
   * - ReadShared, ReadClean, ReadNotSharedDirty or ReadNoSnp with Excl,
       from R
     - R's monitor set to L (replacing any other line)
   * - CleanUnique or WriteNoSnp with Excl from R, monitor of R holds L
       (and for CleanUnique, the lookup records R, see Dataless requests)
     - success (EXOK). Every other monitor on L and R's own are cleared
   * - CleanUnique or WriteNoSnp with Excl from R, otherwise
     - failure (OK). No monitor changes, no snoop is sent, no filter state
       changes and no data is written
   * - ReadUnique, MakeUnique, CleanUnique without Excl, MakeInvalid,
       WriteUniqueFull, WriteUniquePtl, WriteUniqueFullStash, WriteNoSnp
       without Excl, any atomic, from R
     - every monitor on L other than R's is cleared (MakeInvalid can
       discard dirty data, so it changes the line's value too)
   * - anything else (other reads, copybacks, Evict, CleanShared,
       CleanInvalid, stash, back-invalidation)
     - no change

An exclusive read completes with RespErr OK like any other read, since a
DMT CompData has no field that could carry EXOK. Only the exclusive
CleanUnique or WriteNoSnp reports the outcome.

Because a failed exclusive clears nothing, two requesters that contend for
one line cannot keep failing each other, so one of them always succeeds.

EXCL_PASS_COUNT and EXCL_FAIL_COUNT count the success and failure rows of
the table and nothing else, so a MakeInvalid or a store that clears a
monitor counts in neither (see Event counters).

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - Two requests to one line
     - They run one at a time in the order the ingress accepted them, which
       for accepted requests is RXREQ arrival order. A retried request is
       ordered by its resent arrival. Each sees the effect of every earlier
       one.
   * - Two requests to different lines of one filter set
     - Order is free. They never allocate the same way, and one may choose
       the other's new entry as its victim.
   * - A request and a back-invalidation of its line, before the request's
       lookup
     - The lookup matches the slot and parks until the slot retires, after
       the victim's dirty data is written to memory. The replayed lookup
       misses. Requests behind it in the chain keep their places.
   * - A back-invalidation and a head on its line that has already looked
       up
     - The back-invalidation waits until that head retires, so it never
       snoops a requester that is between its response and its CompAck.
   * - A head of a partition that falls into memory debt, with its lookup
       not yet sent
     - The lookup goes ahead. Debt holds back new admissions of the
       partition only.
   * - A back-invalidation slot and a head of a partition in debt
     - The head's memory requests go at level 1 as for any partition, and
       its debt grows, at most to the -256 line floor.
   * - A request and an earlier request of another partition on its line
     - The earlier one is marked with the later one's partition, in the
       class 3 set too if the later one is class 3, until it retires. Its
       memory requests go at the better of its own level and the levels
       lent by its marks, charged to the partition whose tokens gave that
       level (see Bandwidth regulation).
   * - A mark and the retirement of the marked ID in one cycle
     - An insert never marks an entry that retires in that cycle, and an
       accepted request clears the marks of its ID, so no mark passes to the
       ID's next user.
   * - A tracker update and the eviction of its line
     - The update is dropped. A back-invalidation snoops the holders of
       the entry that its evicting lookup read, as written at lookup or,
       when the update reached the filter first, as updated.
   * - Parked lookups when a back-invalidation slot frees
     - Lookups of partitions below their minimum quota replay first, then
       the rest oldest first.
   * - A snoop and the snooped requester's copyback of the same line
     - If the snoop's transaction is ordered first, the requester answers
       from its current copy. An invalidating snoop takes the dirty data,
       and the CopyBackWrData carries Resp I and is dropped. A forwarding
       snoop leaves the copy SD, and the CopyBackWrData carries SD_PD and
       is written. If the copyback is first, its lookup removes the
       requester, so the later request does not snoop it.
   * - A follow-up SnpCleanInvalid after a lost dirty line and R's own
       CleanShared or CleanUnique
     - R answers from its current copy before its Comp is sent. A Comp_UC
       then leaves R in UCE, and a Comp_I changes nothing.
   * - A follow-up SnpCleanInvalid and a later request of one of its
       targets to the line
     - The later request waits in the hazard chain until the flow
       retires, so the target answers from its current copy. A crossing
       copyback carries Resp I and is dropped, and dirty data in the
       answer is written, as for any snoop ordered first.
   * - A back-invalidation and a holder's copyback of the victim line
     - The holder answers the back-invalidation snoop from its copy. The
       copyback's lookup parks on the slot, replays after the slot retires
       and misses, and its data arrives with Resp I and is dropped.
   * - An atomic to a line that R1 holds UD, and R1's own request to that
       line arriving together
     - RXREQ is one queue, so the two are ordered there. If the atomic is
       first, R1 is snooped with SnpUnique and passes its dirty line, and
       R1's request runs afterwards (a copyback then carries Resp I). If
       R1's request is first, it completes, and the atomic then snoops
       whatever the filter records.
   * - A DCT forwarder's SnpRespFwded and R's CompAck
     - Order is free. The ID retires after both.
   * - Requester write data, snoop data and memory data for one buffer line
     - Order is free. The merge rank decides each byte.
   * - One home ID, old and new use
     - An ID is reused only after it retires, and nothing is owed then. A
       late message for a retired ID is unexpected and logged.
   * - One requester TxnID on two requests
     - Not allowed. The home does not check it.
   * - Two home IDs on one AXI ID
     - Responses return in issue order per AXI ID, and the home matches
       them in that order. A read and a write of one line are never
       outstanding together.
   * - A requester data beat and an AXI R beat for the buffer in one cycle
     - The RXDAT beat is taken and RREADY is low in the next cycle. Order
       is free, because the merge rank decides each byte.
   * - A freed ID, a waiting retry and a new arrival
     - An admissible arrival takes the ID first, because the head request
       is decided before the grant. The grant waits for the next free ID.
   * - A partition entering or leaving memory debt, a credit grant and a
       new arrival of that partition in one cycle
     - Admission and the arbiter's winner check read the same debt mask, so
       the arrival and the grant are both refused or both allowed. A retry
       of the partition offered in the cycle before the debt began can
       still be the arbiter's winner in the first cycle of the debt, and
       that cycle then passes without a grant.
   * - A request sent on a credit while its partition is in debt
     - It is accepted on the ID its credit holds.
   * - A new arrival and waiting retries of its partition and class
     - The arrival is retried.
   * - A retry beyond 8 for one requester and class
     - RetryAck, not queued, ERR_RETRY_OVERFLOW.
   * - A declined stash while retries in all four classes are pending
     - The stash narrows its entry back and retires. Its freed ID goes to
       the class that the weighted round robin and aging pick, like any
       other freed ID.
   * - Two exclusives on one line
     - The first in line order succeeds and clears the other's monitor,
       and the second fails.
   * - An exclusive and a write by another requester on one line
     - The write clears the monitor only if it is ordered before the
       exclusive.
   * - A quota write and an admission in its access phase or the cycle after
     - The admission uses the old value.
   * - A poisoned-way clear and a lookup of that set
     - A lookup that enters the filter pipeline before the clear, or in the
       cycle after it, sees the way poisoned and broadcasts on a miss. A
       later one sees the way free and may allocate it. Both keep the
       filter inclusive (see Errors for the cycles).
   * - A poisoned-way clear and a request of that set in flight after a
       broadcast lookup
     - The request's update writes the holders it found whether it comes
       before or after the clear, so a copy that arrives after the clear is
       recorded. For example, a ReadShared waiting for memory across the
       clear records R, and a later ReadShared of the line by another
       requester hits and snoops R.
   * - The update of a broadcast request in a full set with every
       back-invalidation slot busy
     - It waits in the park table with the parked lookups, oldest first,
       and the request retires after it is written. With the park table
       full it is answered retry and sent again.
   * - A second uncorrectable error in a set whose poisoned way is being
       cleared
     - It takes another table entry. Misses in the set broadcast until that
       entry is cleared too, and updates of broadcast requests still write
       their holders.
   * - Two errors in one cycle
     - The one from the lower-numbered source (ingress, tracker, snoop,
       memory port, filter, data buffer) is logged and the other sets the
       overflow flag. An error in the cycle software clears the log is
       logged.
   * - Two errors of the snoop engine in one cycle (one from a snoop
       response, one from a snoop data beat)
     - They reach the log on successive cycles, the response's first, so
       the second sets the overflow flag. While one waits, an error of the
       next cycle waits in its place, the response's ahead of the data
       beat's, and the other error of that cycle is not logged.
   * - Two errors of the memory port in one cycle
     - They reach the log on successive cycles, so the second sets the
       overflow flag. An error that meets a held error of the same kind
       waits behind it and reaches the log after it, so it sets the
       overflow flag too. At most one error waits behind each held one,
       and a newer error of that kind replaces it.

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 32 46 22

   * - Event
     - Response
     - Log code
   * - Malformed request (bad source, opcode, size or slice) or a flow not
       built
     - Error response of the request's shape with RespErr NDERR and DBID
       0xFFF (table below). The request never reaches the hazard chain or
       the filter and the home keeps no state for it. If it carried a
       matching credit, the credit's ID is released
     - the check's code
   * - AllowRetry 0 without a matching credit
     - Error response of the request's shape
     - ERR_NO_CREDIT
   * - PCrdReturn without a matching credit
     - dropped
     - ERR_NO_CREDIT
   * - Retry beyond the queue depth
     - RetryAck, not queued
     - ERR_RETRY_OVERFLOW
   * - Home read returns an error (subordinate RespErr, AXI SLVERR or
       DECERR) on either beat
     - Data from memory is treated as bad for the whole line. R's CompData
       carries DERR on both beats. A write-back of the line carries only
       requester and snoop bytes, and an atomic does not apply its
       operation
     - ERR_MEM_READ
   * - DMT read with an error
     - The subordinate marks the beat to R. The home does not see it
     - not logged
   * - Memory write returns an error
     - R's Comp carries NDERR where a Comp is still owed (a copyback or a
       back-invalidation has none)
     - ERR_MEM_WRITE
   * - Snoop response or snoop data with an error
     - All snooped data of the transaction is treated as bad and never
       written to memory, and R is not served from it without a home read.
       A WriteUnique then writes nothing to memory. R's response carries
       DERR if it has data, NDERR if not (a Comp_UC keeps its state). If
       the lost data was dirty, the copies made from it are invalidated
       (see Lost dirty lines)
     - ERR_SNOOP
   * - Requester write data with an error on either beat
     - The write data is not written to memory, and the Comp of a
       non-copyback write carries NDERR. A WriteUnique then sends no
       snoop, so every other copy stays as it was, and its entry is left
       as it was, except that one recording R alone becomes I
     - not logged
   * - Response, CompAck or data for an ID or opcode that does not expect
       it (a CompAck on a back-invalidation ID included), a data beat with
       DataID 2 or 3, write data from a node other than the requester,
       CompData, Comp or DBIDResp from a node other than the subordinate
       (``i_sn_nid``), a repeated write data or memory data beat, and an
       AXI R or B on an AXI ID with nothing outstanding
     - dropped, and never merged into the buffer
     - ERR_UNEXPECTED_RSP (a response or B) or ERR_UNEXPECTED_DAT (data or
       R)
   * - An AXI R burst with RLAST on its first beat, or without RLAST on its
       second
     - the read ends at the RLAST (with a memory error) or at its second
       beat, and later beats of a long burst are dropped up to its RLAST
       (see AXI4 memory port)
     - ERR_UNEXPECTED_DAT once per burst, and ERR_MEM_READ for a burst cut
       short
   * - A snoop response or snoop data beat that is a stray (see Snoop
       answers): from a node that was not snooped, from a target before its
       snoop was sent, a second answer from a target, a data beat that
       repeats a DataID of its target, or a data beat with DataID 2 or 3
     - dropped before the merge and not counted toward the snoop. Its
       RespErr, Resp and BE are ignored, and the buffer line keeps its
       bytes and byte masks
     - ERR_UNEXPECTED_RSP (a response) or ERR_UNEXPECTED_DAT (a data beat)
   * - Anything on TxnID 0xFFF
     - dropped
     - not logged
   * - Filter single-bit error
     - corrected, counted, written back with the next write of the way or
       a scrub write
     - not logged
   * - Filter double-bit error in a looked-up set
     - the way is poisoned (never allocated, misses in its set broadcast),
       the lookup is handled as broadcast
     - ERR_SF_UNCORRECTABLE
   * - Poisoned-way table full
     - every lookup broadcasts until the filter is reinitialized
     - ERR_SF_POISON_FULL

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request
     - Error response
   * - reads
     - CompData_I, both beats zero with BE all ones, NDERR, DBID 0xFFF. R
       sends CompAck on 0xFFF
   * - copybacks, WriteNoSnp, WriteUnique, WriteUniqueFullStash
     - CompDBIDResp, NDERR, DBID 0xFFF. R sends its data on 0xFFF
   * - AtomicStore
     - CompDBIDResp, NDERR, DBID 0xFFF
   * - AtomicLoad, AtomicSwap, AtomicCompare
     - DBIDResp with DBID 0xFFF, then CompData_I of zeros with NDERR
   * - dataless requests, StashOnce
     - Comp_I, NDERR, DBID 0xFFF. R sends CompAck on 0xFFF where it would
       for a Comp
   * - PCrdReturn
     - none
   * - an opcode outside the table
     - Comp_I, NDERR, DBID 0xFFF

Lost dirty lines
----------------

A snoop error throws away dirty data along with the rest, so memory keeps
the value it had before the transaction. Any requester that still holds a
clean copy of the lost data then holds a line that memory does not, and
nothing tells it so. For example, R1 holds SC beside the SD owner R2 and
sends CleanUnique. R2 passes its dirty line with DERR on one beat, the
line is never written, and R1 would take UC over data that exists nowhere
else.

A transaction has lost a dirty line when one of its snoop responses passed
dirty data (a Resp with _PD) and a snoop response or data beat of the same
snoop round carried an error. The home then takes away every copy made
from that data that arrived without an error. It sends SnpCleanInvalid to
the targets in the table, waits for all their responses, and writes to
memory any dirty data they return without an error (full, or the snoop
mask), waiting for its Comp. We use SnpCleanInvalid and not
SnpMakeInvalid because a holder that kept UC may have written its copy
since its first response, and that write must not be lost.

.. list-table::
   :header-rows: 1
   :widths: 24 32 24 20

   * - Request
     - Follow-up SnpCleanInvalid to
     - Sent
     - Update
   * - CleanShared
     - every requester in the presence of the lookup, R included when the
       presence records it, or all 32 requesters after a broadcast lookup
     - after the SnpCleanShared responses, before R's Comp_I
     - I
   * - CleanUnique, with or without Excl
     - R
     - after the SnpCleanInvalid responses, before R's Comp_UC
     - U, owner R, {R}
   * - ReadOnce, ReadClean, ReadNotSharedDirty, ReadShared
     - every requester that the filter would record after the read other
       than R, and R too when a forwarder sent it the line in SC
     - after R's CompAck and every snoop response
     - S, {R} when R keeps a copy, otherwise I

R keeps its copy after a read only when the home sent it the line (a
buffer send with DERR) in a state other than I. That copy is known to be
bad, so it is left to R and not taken away. A read whose target set is
empty sends no follow-up and updates as in its own table. For example,
after a UDP holder passes SnpRespDataPtl I_PD with DERR to a ReadShared,
the holder is I and R holds SC with DERR, so nothing more is sent. A pulled
StashOnceShared follows the read row with T in place of R. Every other
flow leaves no copy that needs it. ReadUnique hands R the dirty line.
MakeUnique, CleanInvalid, MakeInvalid, the WriteUniques, atomics and
back-invalidation invalidate every other copy, and R then holds none or,
after MakeUnique, writes its line whole.

The follow-up is a snoop round of its own, on the same home ID. An error
in it is logged like any snoop error (ERR_SNOOP with the line address and
home ID, or the overflow flag) and keeps that round's data out of memory,
but it starts no second follow-up because every target is then I. R's
response is the one its flow gives after a snoop error: Comp_I or Comp_UC
with NDERR, or the read's CompData as already sent. Memory afterwards holds
its value from before the transaction, or the dirty data returned by the
follow-up without an error.

Taking R's own copy before its Comp is safe because R cannot write an SC
copy, so its answer is SnpResp I with no data. A CleanUnique's R then
takes UCE at the Comp_UC, as it does after any crossing snoop, and can
write the line as soon as it has the Comp, with nothing of the old copy
left to overwrite it. A read's R is snooped only after its CompAck, and
its next request to the line waits in the hazard chain until the read
retires. For example, R1 reads a line with ReadShared after a broadcast
lookup while R2 holds it UD. R2 answers SnpShared with SnpRespData SC_PD
and DERR on beat 1 and keeps SC. The home reads memory, merges, and sends
R1 CompData_SC with DERR. Once R1's CompAck is in, R2 gets SnpCleanInvalid
and answers SnpResp I, memory still holds its old value, and the update
writes S, {R1}.

Software clears a poisoned way in two steps. It first flushes every
requester cache (every requester writes back and invalidates all its lines)
while the way is still in the table, and then writes the entry's index to
SF_POISON_CLEAR. Clearing without the flush can lose a line that the way
recorded, and leaving the bad codeword in place would poison the way again
at the next lookup. Traffic may run during and after the flush, because a
copy taken under a broadcast is recorded by its own request's update (see
Broadcast lookups), so the flush only has to remove the copies that the
poisoned way recorded.

The clear is one filter operation. It enters the filter pipeline in the
second cycle after the access phase of the write, ahead of any lookup,
replay or update waiting in that cycle, or later while the write queue is
full and waits for the same bank. Four cycles later the encoded Invalid
entry has been written and the table entry is gone, and a read of
SF_POISON(i) whose setup phase is in that cycle or later returns VALID 0. A
lookup that enters the pipeline in the second cycle after the clear or
later sees the way as a free way, and misses in the set no longer broadcast
unless another poisoned way of the set is still in the table or the table
has overflowed. A lookup that entered earlier still sees the way poisoned.
Every request accepted on RXREQ after software has read VALID 0 therefore
looks up after the clear. A write to SF_POISON_CLEAR for an entry that is
not valid does nothing. After an overflow, software stops traffic, flushes,
and reinitializes the filter.

The error log keeps the first error's code, unit, source node, address and
TxnID, and an overflow flag that is set by any later error while the log is
full. Each code has a status bit that its events set and software clears,
and ``o_irq`` is high while a status bit and its enable are both set. The
corrected-error count and the poisoned-way table are readable as well.

The fields logged for each code are listed below. A line address is logged
with bits 5 to 0 zero unless the table says otherwise, and an address of 0
means that the home could not tie the message to a line.

.. list-table::
   :header-rows: 1
   :widths: 24 14 20 24 18

   * - Code
     - UNIT
     - SRC_ID
     - Address
     - TxnID
   * - ERR_BAD_OPCODE, ERR_BAD_SIZE, ERR_BAD_SLICE, ERR_BAD_SOURCE,
       ERR_NO_CREDIT, ERR_RETRY_OVERFLOW
     - 0 (ingress)
     - SrcID of the request
     - Addr of the request as sent
     - TxnID of the request
   * - ERR_MEM_READ
     - 3 (memory port)
     - the subordinate node (MESH)
     - line address
     - home ID of the transaction
   * - ERR_MEM_WRITE
     - 3 (memory port)
     - SrcID of the Comp (MESH)
     - line address
     - home ID of the transaction
   * - ERR_SNOOP
     - 2 (snoop engine)
     - SrcID of the snoop response or data
     - line address of the snoop
     - home ID of the snoop
   * - ERR_UNEXPECTED_RSP
     - 1 (tracker) for CompAck and for every opcode that no unit takes
       (RetryAck, CompDBIDResp, PCrdGrant, ReadReceipt and unassigned
       codes, and in AXI also Comp and DBIDResp), 2 (snoop engine) for
       snoop responses, 3 (memory port) for Comp and DBIDResp in MESH, from
       any node
     - SrcID of the flit
     - 0
     - TxnID of the flit
   * - ERR_UNEXPECTED_DAT
     - 1 (tracker) for requester write data, DataID 2 or 3 included, and
       for WriteDataCancel, 2 (snoop engine) for snoop data, 3 (memory
       port) for AXI R beats, 5 (data buffer) for any other beat
     - SrcID of the flit (0 for R)
     - 0
     - TxnID of the flit (the ARID for R)
   * - ERR_SF_UNCORRECTABLE, ERR_SF_POISON_FULL
     - 4 (filter)
     - 0
     - line address of the lookup or update that found the error, with
       the way in bits 3 to 0 (a poison clear that finds one logs only the
       set bits and the way)
     - home ID of the lookup or update

Registers
=========

.. include:: registers.rst
