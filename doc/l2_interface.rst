Rona-HN cluster cache
=====================

``rhn_l2_top`` is the 512 KiB private L2 cache of one caching cluster and the
requester side of the protocol that the home slices serve (*Rona-HN home node
slice*). It takes the loads, stores and cache maintenance requests of its
cluster on the cluster port, keeps lines in the five states of the protocol
(I, SC, UC, UD, SD), misses without blocking, answers every snoop of the home
slices and writes dirty lines back. The cluster's cores keep no copy of a line
above it, so the cache is the cluster's point of coherence. The array has
1,024 sets of 8 ways of 64-byte lines. Thirty-two MSHRs hold the misses and
maintenance requests sent to the homes, and thirty-two buffer entries hold the
WriteBackFull and Evict transactions. The cache has one clock, one active-low
reset and an APB configuration port on the same clock.

::

    cluster                                                        fabric
              +-----------------------------------------------+
    req  ---->| req (64 slots) --> pipe P0..P5 <-- snoop <----|<--- RXSNP
    rsp  <----| req <-- data (array) <-- pipe                 |---> TXRSP
              |             pipe --> mshr (32) ---------------|---> TXREQ
              |             pipe --> wb (32) -----------------|---> TXDAT
              |             mshr, wb <------------------------|<--- RXRSP, RXDAT
    APB  <--->| cfg: registers, flush walker, error log       |
    irq  <----|                                               |
              +-----------------------------------------------+

The targets below are those of the cache's first release. Each is measured
by the named test of the cache testbench, or by ``make synth`` for the clock.
The tests have not been written yet, and no figure has been measured.
Latencies are counted from the cycle an input is valid at its port to the
cycle the output is valid at its port, with no other traffic and with credits
held on every transmit channel.

.. list-table:: Performance targets
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - Target
     - Measured by
   * - Load hit, ``req_valid_i`` to ``rsp_valid_o``
     - at most 8 cycles
     - ``l2_hit_latency``
   * - Load or full-line Store hits to distinct sets, no miss outstanding
     - one a cycle
     - ``l2_hit_rate``
   * - Partial Store hits to distinct sets
     - one every two cycles
     - ``l2_partial_store_rate``
   * - Hit rate while 32 misses are outstanding
     - at least 0.9 of the rate without misses
     - ``l2_hit_under_miss``
   * - Load miss, ``req_valid_i`` to ReadShared on TXREQ
     - at most 8 cycles
     - ``l2_miss_latency``
   * - Misses to distinct lines against a home with a fixed 150-cycle round
       trip
     - at least 0.192 fills a cycle (0.9 × 32 / 150)
     - ``l2_miss_stream``
   * - Snoop without data, RXSNP to TXRSP
     - at most 8 cycles
     - ``l2_snoop_latency``
   * - Flush of a full cache (8,192 lines, a quarter dirty) against a home
       that answers WriteBackFull and Evict 30 cycles after they are sent
     - within 40,000 cycles of the write to ``RHN_L2_FLUSH``
     - ``l2_flush_full``
   * - Clock on ASAP7
     - 360 MHz, no negative slack
     - ``make synth``


Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Parameter
     - Default
     - Meaning
   * - ``NumSets``
     - 1024
     - Sets of 8 ways. A power of two from 64 to 1024. Reduced for
       ``make pnr`` and for system tests.
   * - ``ClusterId``
     - 0
     - Node ID of the cluster, 0 to 15. Source of every flit the cache sends.
   * - ``HomeNodeIds``
     - entry *n* = 32 + *n*
     - ``l2_home_table_t``, 8 distinct node IDs. Entry *n* is the home of
       every line whose PA[8:6] equals *n*.

With *S* = log2(``NumSets``), a line PA[47:6] is placed in set PA[5+S:6] and
tagged with PA[47:6+S]. At full size the set is PA[15:6] and the tag
PA[47:16], 32 bits. The home of a line is ``HomeNodeIds``\ [PA[8:6]].


Ports
-----

Flit types are the packed structs of ``rhn_pkg`` and are laid out as in the
home specification (Flit formats). Cluster port types are packed structs of
``rhn_l2_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 26 44

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Clock, 360 MHz target.
   * - ``rst_ni``
     - in
     - logic
     - Reset, active low. Asserted asynchronously, released synchronously.
   * - ``psel_i``
     - in
     - logic
     - APB select.
   * - ``penable_i``
     - in
     - logic
     - APB enable.
   * - ``pwrite_i``
     - in
     - logic
     - APB write.
   * - ``paddr_i``
     - in
     - logic [11:0]
     - APB byte address. See Register map.
   * - ``pwdata_i``
     - in
     - logic [31:0]
     - APB write data.
   * - ``pstrb_i``
     - in
     - logic [3:0]
     - APB write strobes.
   * - ``prdata_o``
     - out
     - logic [31:0]
     - APB read data.
   * - ``pready_o``
     - out
     - logic
     - APB ready.
   * - ``pslverr_o``
     - out
     - logic
     - APB error.
   * - ``irq_o``
     - out
     - logic
     - Interrupt, level. See ``RHN_L2_IRQ_EN``.
   * - ``req_valid_i``
     - in
     - logic
     - Cluster request valid.
   * - ``req_i``
     - in
     - ``l2_req_t`` (626)
     - Cluster request.
   * - ``req_ready_o``
     - out
     - logic
     - Cluster request ready.
   * - ``rsp_valid_o``
     - out
     - logic
     - Cluster response valid, one cycle per response.
   * - ``rsp_o``
     - out
     - ``l2_rsp_t`` (519)
     - Cluster response.
   * - ``link_up_i``
     - in
     - logic
     - Link up from the fabric.
   * - ``link_up_o``
     - out
     - logic
     - Link up from the cache.
   * - ``txreq_valid_o``
     - out
     - logic
     - TXREQ flit valid.
   * - ``txreq_flit_o``
     - out
     - ``req_flit_t`` (82)
     - TXREQ flit.
   * - ``txreq_crd_i``
     - in
     - logic
     - TXREQ credit.
   * - ``txrsp_valid_o``
     - out
     - logic
     - TXRSP flit valid.
   * - ``txrsp_flit_o``
     - out
     - ``rsp_flit_t`` (45)
     - TXRSP flit (CompAck, SnpResp, SnpRespFwded).
   * - ``txrsp_crd_i``
     - in
     - logic
     - TXRSP credit.
   * - ``txdat_valid_o``
     - out
     - logic
     - TXDAT flit valid.
   * - ``txdat_flit_o``
     - out
     - ``dat_flit_t`` (338)
     - TXDAT flit (SnpRespData, forwarded CompData, CopyBackWrData).
   * - ``txdat_crd_i``
     - in
     - logic
     - TXDAT credit.
   * - ``rxrsp_valid_i``
     - in
     - logic
     - RXRSP flit valid.
   * - ``rxrsp_flit_i``
     - in
     - ``rsp_flit_t`` (45)
     - RXRSP flit (Comp, CompDBIDResp, RespSepData, RetryAck, PCrdGrant).
   * - ``rxrsp_crd_o``
     - out
     - logic
     - RXRSP credit.
   * - ``rxdat_valid_i``
     - in
     - logic
     - RXDAT flit valid.
   * - ``rxdat_flit_i``
     - in
     - ``dat_flit_t`` (338)
     - RXDAT flit (CompData, DataSepResp).
   * - ``rxdat_crd_o``
     - out
     - logic
     - RXDAT credit.
   * - ``rxsnp_valid_i``
     - in
     - logic
     - RXSNP flit valid.
   * - ``rxsnp_flit_i``
     - in
     - ``snp_flit_t`` (84)
     - RXSNP flit.
   * - ``rxsnp_crd_o``
     - out
     - logic
     - RXSNP credit.

Port timing
~~~~~~~~~~~

Every input is registered at the port and every output comes from a
register. Cycle *t* is the cycle in which a value is on the port. The
synthesis constraints leave 60% of the period to the peer on every port.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Port or group
     - Timing
     - Takes effect
   * - ``rst_ni``
     - asynchronous
     - Asserts at once. The logic leaves reset two clock edges after it
       rises (see Reset).
   * - APB inputs
     - registered
     - A transfer is decided in its first access cycle and completes in the
       second, so every transfer has one wait state. A write takes effect at
       the end of the completing cycle.
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``, ``irq_o``
     - registered
     - ``pready_o`` is high for one cycle per transfer.
   * - ``req_valid_i``, ``req_i``
     - registered
     - A request is transferred in a cycle in which ``req_valid_i`` and
       ``req_ready_o`` are both high, and is in the request table at the end
       of the next cycle.
   * - ``req_ready_o``
     - registered
     - Low from the cycle after the event that holds requests (see Cluster
       port).
   * - ``rsp_valid_o``, ``rsp_o``
     - registered
     - One response a cycle at most.
   * - ``link_up_i``
     - registered
     - *t* + 1. A credit or flit can still leave in the cycle the input falls
       and in the next.
   * - ``link_up_o``
     - registered
     - See Reset.
   * - ``txreq_crd_i``, ``txrsp_crd_i``, ``txdat_crd_i``
     - registered
     - The credit is held from cycle *t* + 2, and the first flit it carries
       leaves in cycle *t* + 3 at the earliest.
   * - ``rxrsp_*``, ``rxdat_*``, ``rxsnp_*`` (valid and flit)
     - registered
     - The flit is written into the receive buffer at the end of cycle *t*.
   * - Credit outputs (``*_crd_o``)
     - registered
     - One credit per cycle of assertion.
   * - ``txreq_*``, ``txrsp_*``, ``txdat_*`` (valid and flit)
     - registered
     - A flit is on the port for one cycle.

.. list-table:: Unloaded latencies
   :header-rows: 1
   :widths: 56 44

   * - Path
     - Cycles, at most
   * - Load or Store hit, ``req_valid_i`` to ``rsp_valid_o``
     - 8
   * - Miss, ``req_valid_i`` to its request on TXREQ
     - 8
   * - Snoop answered without data, RXSNP to TXRSP
     - 8
   * - Snoop answered with data or forwarded, RXSNP to the first TXDAT beat
     - 12
   * - Last flit of a completion on RXRSP or RXDAT to ``rsp_valid_o`` of the
       request it answers
     - 10
   * - Last flit of a completion to CompAck on TXRSP
     - 10
   * - CompDBIDResp on RXRSP to the first CopyBackWrData beat on TXDAT
     - 10
   * - RetryAck finding an unused grant, or PCrdGrant finding a retried
       request, to the resend on TXREQ
     - 6

The latencies are bounds, not exact values. The tests check the bounds
unloaded and check only the order rules under load.


Cluster port
------------

The cluster port carries one request and one response a cycle. Every request
names one 64-byte line.

.. list-table:: ``l2_req_t``
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 625:620
     - Request ID, 0 to 63. It is the index of the request's slot in the
       request table.
   * - ``op``
     - 619:618
     - ``l2_op_e``: Load (0), Store (1), CleanShared (2), CleanInvalid (3).
   * - ``addr``
     - 617:576
     - Line address PA[47:6].
   * - ``be``
     - 575:512
     - Store only. Bit *n* enables byte *n* of the line.
   * - ``data``
     - 511:0
     - Store only. Byte *n* of the line is in bits 8\ *n* + 7 to 8\ *n*.

.. list-table:: ``l2_rsp_t``
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 518:513
     - ID of the request answered.
   * - ``error``
     - 512
     - The request failed (see Errors).
   * - ``data``
     - 511:0
     - Load without error: the line. Undefined for every other response.

.. list-table:: Operations
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - Effect when answered without error
   * - Load
     - Returns the line.
   * - Store
     - Writes the bytes enabled by ``be``. A Store with every bit of ``be``
       set is a full-line store, every other Store is a partial store,
       including one with no bit set, which still makes the line unique and
       dirty.
   * - CleanShared
     - Memory has been written with the line as the home served the
       request. The cache keeps a clean copy it held, and gives up a dirty
       copy by writing it back.
   * - CleanInvalid
     - Memory has been written with the line as the home served the
       request, and at that point no cluster held a copy.

The cluster allocates IDs and does not reuse an ID until its response has
been received. Because the ID is the slot, the cache never refuses a request
for lack of a slot. ``req_ready_o`` is low only in reset, during the tag clear
after reset, while ``RHN_L2_CTRL``.HOLD is set and while a flush is busy. The
cluster holds ``req_valid_i`` and ``req_i`` stable from the cycle it raises
``req_valid_i`` until the transfer. A request whose ID names a slot still in
use is dropped without a response and logged (see Errors). Responses are
valid only and cannot be refused.

Order
~~~~~

Requests to one line are performed and answered in the order the port
accepted them. A Load therefore returns the latest Store to the line that was
accepted before it, or newer data written by another agent and ordered by the
home before the cache obtained the line. Requests to different lines are
answered in any order. A Store is performed when the array is written, no
later than the cycle of its response. From then on, every snoop of the line
sees the stored bytes.


Link layer
----------

Every fabric channel moves at most one flit a cycle under link credits, with
the rules of the home specification (Link layer): ``valid``, ``flit`` and a
``crd`` pulse per credit, a sender that sends only while it holds a credit,
and a receiver that takes every flit it gave a credit for. The fabric merges
the home's two TXRSP lanes onto the one RXRSP channel of the cache and may
deliver their flits in any order.

.. list-table::
   :header-rows: 1
   :widths: 18 14 20 48

   * - Channel
     - Cache is
     - Flit
     - Credits
   * - TXREQ
     - sender
     - ``req_flit_t``
     - at most 15 held
   * - TXRSP
     - sender
     - ``rsp_flit_t``
     - at most 15 held
   * - TXDAT
     - sender
     - ``dat_flit_t``
     - at most 15 held
   * - RXRSP
     - receiver
     - ``rsp_flit_t``
     - 8
   * - RXDAT
     - receiver
     - ``dat_flit_t``
     - 8
   * - RXSNP
     - receiver
     - ``snp_flit_t``
     - 8

On a channel it receives, the cache gives the credits shown and returns one
for every flit it removes from the buffer. RXRSP and RXDAT flits are removed
in the cycle after they arrive, whatever the state of the cache, so those
credits never wait on the cluster port, the pipeline or a transmit channel.
An RXSNP flit is removed when one of the eight snoop slots is free, and a
slot is freed when the snoop's last response flit has left, so RXSNP depends
only on TXRSP and TXDAT credits.

Link-up handshake
~~~~~~~~~~~~~~~~~

``link_up_o`` is high while the cache is out of reset. The link is up while
``link_up_o`` and ``link_up_i`` are both high. While it is down, the cache
sends no flit and no credit, discards every credit it holds and ignores every
flit that arrives. Flits waiting to be sent stay in the cache until the link
is up again and credits arrive. The cache acts on a change of ``link_up_i``
one cycle after it is on the port, so a flit or credit can still leave in the
cycle the input falls and in the next, and the fabric discards it. When the
link comes up, the cache gives its RXRSP and RXDAT credits, one a cycle, the
first within two cycles, and its RXSNP credits in the same way once the tag
clear after reset is done.

The fabric may take the link down only while ``RHN_L2_STATUS``.IDLE is set or
while the cache is being reset. The cache keeps no copy of a flit it has sent
and cannot replay a flit lost with a buffer, so a link taken down with
transactions in flight leaves the cache and its homes waiting.

Data beats
~~~~~~~~~~

A line moves as two 256-bit beats. Beat 0 (``data_id`` 0) holds bytes 0 to
31 of the line and beat 1 bytes 32 to 63. The cache sends the two beats of a
line in the order 0, 1, not necessarily in adjacent cycles, and with ``be``
all ones. It accepts the two beats of a line in either order, interleaved
with other flits, and ignores ``be`` on what it receives.


Messages
--------

On every flit the cache sends, a field that the message does not use is zero.
On every flit it receives, such a field is ignored.

TxnIDs
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Transaction
     - TxnID
   * - ReadShared, ReadUnique, MakeReadUnique, CleanShared, CleanInvalid
     - MSHR index, 0 to 31
   * - WriteBackFull, Evict
     - 64 + buffer index, 64 to 95
   * - CompAck, CopyBackWrData
     - the DBID received
   * - SnpResp, SnpRespFwded, SnpRespData
     - the snoop's TxnID
   * - Forwarded CompData
     - the snoop's ``fwd_txn_id``

A TxnID of an MSHR or buffer entry is not reused until the last message of
its transaction has been received or sent: the completion and CompAck for an
MSHR, Comp for an Evict, the second CopyBackWrData beat for a WriteBack.
Inbound responses and data are routed by TxnID, except PCrdGrant, whose
TxnID is ignored.

Requests sent
~~~~~~~~~~~~~

.. list-table:: TXREQ, ``req_flit_t``
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``tgt_id``
     - ``HomeNodeIds``\ [PA[8:6]] of the line.
   * - ``src_id``
     - ``ClusterId``.
   * - ``txn_id``
     - See TxnIDs.
   * - ``opcode``
     - ReadShared, ReadUnique, MakeReadUnique, CleanShared, CleanInvalid,
       WriteBackFull or Evict. The cache sends no other opcode.
   * - ``addr``
     - PA[47:6] of the line, with PA[5:0] = 0.
   * - ``order``
     - 00.
   * - ``allow_retry``
     - 1 on the first send, 0 on a resend.
   * - ``p_crd_type``
     - 0 on the first send. On a resend, the PCrdType of the RetryAck that
       refused the request.
   * - ``exp_comp_ack``
     - 1 on ReadShared, ReadUnique and MakeReadUnique, 0 otherwise.

Responses sent
~~~~~~~~~~~~~~

.. list-table:: TXRSP, ``rsp_flit_t``
   :header-rows: 1
   :widths: 18 27 27 28

   * - Field
     - CompAck
     - SnpResp
     - SnpRespFwded
   * - ``tgt_id``
     - the home named by the completion (see CompAck)
     - the snoop's ``src_id``
     - the snoop's ``src_id``
   * - ``src_id``
     - ``ClusterId``
     - ``ClusterId``
     - ``ClusterId``
   * - ``txn_id``
     - the DBID of the completion
     - the snoop's ``txn_id``
     - the snoop's ``txn_id``
   * - ``resp_err``
     - OK
     - OK, or NDERR for an unknown snoop opcode
     - OK
   * - ``resp``
     - 0
     - state kept (see Snoops)
     - state kept
   * - ``fwd_state``
     - 0
     - 0
     - state given to the requester

Data sent
~~~~~~~~~

.. list-table:: TXDAT, ``dat_flit_t``
   :header-rows: 1
   :widths: 16 28 28 28

   * - Field
     - SnpRespData
     - Forwarded CompData
     - CopyBackWrData
   * - ``tgt_id``
     - the snoop's ``src_id``
     - the snoop's ``fwd_nid``
     - the ``src_id`` of CompDBIDResp
   * - ``src_id``
     - ``ClusterId``
     - ``ClusterId``
     - ``ClusterId``
   * - ``txn_id``
     - the snoop's ``txn_id``
     - the snoop's ``fwd_txn_id``
     - the DBID of CompDBIDResp
   * - ``home_nid``
     - 0
     - the snoop's ``src_id``
     - 0
   * - ``resp_err``
     - OK
     - OK
     - OK
   * - ``resp``
     - see Snoops
     - the forwarded state (see Snoops)
     - UD_PD from UD, SD_PD from SD, I after a snoop took the data
   * - ``dbid``
     - 0
     - the snoop's ``txn_id``
     - 0
   * - ``data_id``, ``be``, ``data``
     - beat, all ones, line
     - beat, all ones, line
     - beat, all ones, line

Messages accepted
~~~~~~~~~~~~~~~~~

The cache accepts on RXRSP: Comp, CompDBIDResp, RespSepData, RetryAck and
PCrdGrant. On RXDAT it accepts CompData and DataSepResp, from the home, from
a memory controller (direct memory transfer) and from another cluster
(forwarded), all alike. On RXSNP it accepts the thirteen snoop opcodes of the
home specification. The fields it reads are these, and every other field,
``tgt_id`` included, is ignored.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Message
     - Fields read
   * - Comp, RespSepData
     - ``src_id`` (CompAck target), ``txn_id``, ``opcode``, ``resp_err``,
       ``resp``, ``dbid``
   * - CompDBIDResp
     - ``src_id`` (CopyBackWrData target), ``txn_id``, ``opcode``, ``dbid``
   * - RetryAck
     - ``src_id`` (error log), ``txn_id``, ``opcode``, ``p_crd_type``
   * - PCrdGrant
     - ``src_id``, ``opcode``
   * - CompData, DataSepResp
     - ``src_id`` (error log), ``txn_id``, ``home_nid`` (CompAck target of
       CompData), ``opcode``, ``resp_err``, ``resp``, ``dbid``, ``data_id``,
       ``data``
   * - Snoops
     - ``src_id``, ``txn_id``, ``fwd_nid``, ``fwd_txn_id``, ``opcode``,
       ``addr``

Which responses and data an MSHR or buffer entry expects in each of its
states is given under Transaction states. Every other flit is an error (see
Errors).

CompAck
~~~~~~~

ReadShared, ReadUnique and MakeReadUnique set ``exp_comp_ack`` and are
followed by one CompAck, also after an error completion. CleanShared,
CleanInvalid, WriteBackFull and Evict are not. CompAck goes to the
``home_nid`` of CompData or the ``src_id`` of Comp or RespSepData, and carries
that message's DBID as TxnID. For a separate response both RespSepData and
DataSepResp name the home and the DBID, and the cache takes them from
RespSepData.

CompAck leaves only after the fill pass has written the line's tag and state.
Because the home sends no snoop for the line before it has the CompAck, a
snoop never overtakes the data that completes a read. The response to the
request on the cluster port and CompAck on TXRSP may leave in either order.


Line states
-----------

Each way holds a tag and one of six states.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - State
     - Meaning
   * - I
     - Invalid.
   * - SC
     - Shared clean. Readable.
   * - UC
     - Unique clean. Readable and writable. A Store makes it UD without a
       message.
   * - UD
     - Unique dirty.
   * - SD
     - Shared dirty. Readable. The cache is the owner and must write it back.
   * - R
     - Reserved. The way belongs to an MSHR and holds the tag of the line
       it will be filled with. Not readable. A snoop is answered SnpResp with
       Resp I.

A way is held while an MSHR of its line has a MakeReadUnique or CleanShared
outstanding and the way is still valid, and while it is in R. A held way is
never chosen as a victim and never evicted by the walker. The cache never
drops a line without a message. SC and UC lines leave by Evict, SD and UD
lines by WriteBackFull.


Cluster operations
------------------

Each request is performed by passes through the pipeline, in its line's
order. The first pass decides from the line's state at that moment.

.. list-table:: Request performed on a line without an outstanding transaction
   :header-rows: 1
   :widths: 14 12 30 20 24

   * - Request
     - State
     - Action
     - State after
     - Response
   * - Load
     - SC, UC, UD, SD
     - hit
     - unchanged
     - the line
   * - Load
     - I
     - ReadShared, a victim way is set to R
     - SC at the fill
     - the line, at the fill
   * - Store
     - UC, UD
     - hit, bytes written
     - UD
     - when written
   * - Store
     - SC, SD
     - MakeReadUnique, the way is held
     - UD at the fill
     - at the fill
   * - Store
     - I
     - ReadUnique, a victim way is set to R
     - UD at the fill
     - at the fill
   * - CleanShared
     - I
     - CleanShared
     - I
     - at Comp
   * - CleanShared
     - SC, UC
     - CleanShared, the way is held
     - unchanged
     - at Comp
   * - CleanShared
     - UD, SD
     - WriteBackFull, the line leaves the array, then CleanShared
     - I
     - at Comp of the CleanShared
   * - CleanInvalid
     - I
     - CleanInvalid
     - I
     - at Comp
   * - CleanInvalid
     - SC, UC
     - Evict, the line leaves the array, then CleanInvalid
     - I
     - at Comp of the CleanInvalid
   * - CleanInvalid
     - UD, SD
     - WriteBackFull, the line leaves the array, then CleanInvalid
     - I
     - at Comp of the CleanInvalid

A maintenance request that writes back or evicts first waits until that
WriteBackFull or Evict has completed (see Writebacks and evictions) and is
then performed again on the line in I, which sends its CleanShared or
CleanInvalid. CleanShared gives up a dirty line because keeping a clean copy
after WriteBackFull would leave a copy that the home no longer lists.

The home serves a CleanShared at the holder's answer to SnpCleanShared, as
it serves a ReadOnce, or at once when no other cluster holds the line dirty.
A holder that answers SnpRespData_UC_PD keeps a unique copy and may write it
again before the Comp reaches the requester, so memory at Comp holds the value
of that answer, which need not be the latest. Likewise, another cluster may
fetch a line again after the home has served a CleanInvalid and before its
Comp arrives.

A request whose line has an earlier request in progress waits for it, so at
most one request per line is in progress and at most one MSHR per line is
live. A request whose line is in the writeback buffer waits until that
entry's transaction has completed, and is then performed on the line in I.
This also holds while the entry waits for a resend after RetryAck, and after
a snoop has taken its data.

.. list-table:: Request meeting an outstanding transaction of its line
   :header-rows: 1
   :widths: 50 50

   * - The line has
     - Every request (Load, Store, CleanShared, CleanInvalid)
   * - An MSHR (ReadShared, ReadUnique, MakeReadUnique, CleanShared or
       CleanInvalid), whether queued, sent, refused, granted before its
       RetryAck, or with its completion partly or wholly received
     - Waits behind the request that owns the MSHR. Performed after that
       request has been answered and the MSHR's CompAck has left, from the
       state the fill left.
   * - A WriteBackFull in the buffer, whether queued, sent, refused, granted
       before its RetryAck, answered by CompDBIDResp, or snooped
     - Waits until the second CopyBackWrData beat has left (or an error
       completion has freed the entry). Performed on the line in I.
   * - An Evict in the buffer, whether queued, sent, refused or granted
       before its RetryAck
     - Waits until Comp. Performed on the line in I.

A request that needs a resource that is not free changes nothing and is
performed again when an MSHR or buffer entry is freed. The resources are a
free MSHR (every miss, MakeReadUnique and maintenance request), a free buffer
entry (a valid victim, or a maintenance request that writes back or evicts)
and a way of the set that is neither in R nor held.

Victims
~~~~~~~

A miss takes the lowest-numbered invalid way of the set. When every way is
valid, it takes a way that is neither in R nor held, chosen by the cache
(pseudo-random). A UD or SD victim goes to the buffer with its data and sends
WriteBackFull, a UC or SC victim goes to the buffer without data and sends
Evict. The victim leaves the array in the pass of the miss that replaces it,
and from that pass on it is in the buffer. The testbench learns which way was
chosen from the WriteBackFull or Evict it observes, and checks that the set
had no invalid way and that the victim was valid and not held. Until that
message has left, a snoop to a line of the set that could be the victim may
be answered from the array or from the buffer, and the answer tells which.

Completions
~~~~~~~~~~~

An MSHR accepts the completion parts of its request in any order once the
request has been sent and not refused. The completion is whole when it holds
CompData (both beats), RespSepData with DataSepResp (both beats), or Comp.
These are the completions of the allocating read flows in the reference
document *CHI Read transaction flows* (Allocating Read, scenarios 1 to 6):
combined from the home or the subordinate, separate from the home or with
data from the subordinate, forwarded by a snoopee, and Comp for
MakeReadUnique. The cache treats every source alike.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Request
     - Completions accepted
     - Line after the fill
   * - ReadShared
     - CompData_SC, or RespSepData_SC with DataSepResp_SC
     - SC with the data
   * - ReadUnique
     - CompData_UC, CompData_UD_PD, or RespSepData_UC with DataSepResp_UC
     - UD with the data and the Store merged over it
   * - MakeReadUnique
     - Comp_UC, or any completion accepted for ReadUnique
     - UD. After Comp the line kept in the array takes the Store. After a
       data completion the data is written and takes the Store.
   * - CleanShared
     - Comp, with any Resp, which the cache ignores
     - unchanged
   * - CleanInvalid
     - Comp, with any Resp, which the cache ignores
     - unchanged (I)

Any of them may instead be an error completion, Comp with RespErr NDERR (see
Errors). The flits of one completion carry the same Resp, as the home
specification requires, and the cache does not check that they agree. A
completion whose Resp is not listed for its request is handled as an error
completion (``L2ErrCompState``).

When the completion is whole, the MSHR requests a fill pass. The fill pass
writes the tag and state, writes the line (with the Store merged), answers the
request and releases CompAck. The next request of the line is performed
after it. A fill of MakeReadUnique after Comp writes the Store over the line
kept in the array, which the set interlock protects, so a partial Store takes
a read, a merge and a write.

Writebacks and evictions
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Entry
     - Messages
     - Completed and freed
   * - WriteBackFull
     - WriteBackFull, CompDBIDResp from the home, then two CopyBackWrData
       beats to the ``src_id`` of CompDBIDResp with its DBID
     - when the second CopyBackWrData beat has left
   * - Evict
     - Evict, Comp from the home
     - at Comp

CopyBackWrData carries Resp UD_PD when the line left the array in UD, SD_PD
when it left in SD, and I once a snoop has taken the line's data from the
buffer. The data is the line as it left the array. A request for a buffered
line waits for the entry to be freed.


Transaction states
~~~~~~~~~~~~~~~~~~

An MSHR or buffer entry is queued from its allocation until its request
leaves on TXREQ, sent until it receives RetryAck or its completion, refused
from RetryAck until its resend is queued, and complete once its completion is
whole. A message accepted in a state moves the entry as the tables say. Every
other message is unexpected and is dropped and logged (see Errors).

.. list-table:: MSHR
   :header-rows: 1
   :widths: 26 16 26 16 16

   * - Message
     - Queued
     - Sent
     - Refused
     - Complete
   * - RetryAck
     - unexpected
     - accepted if no completion part has arrived, then refused or queued
       (see Retry and credit grants)
     - unexpected
     - unexpected
   * - Completion part listed for the request
     - unexpected
     - accepted, once each
     - unexpected
     - unexpected
   * - Comp with NDERR or DERR
     - unexpected
     - accepted if no other part has arrived, an error completion
     - unexpected
     - unexpected
   * - CompDBIDResp
     - unexpected
     - unexpected
     - unexpected
     - unexpected

.. list-table:: Buffer entry
   :header-rows: 1
   :widths: 26 16 26 16 16

   * - Message
     - Queued
     - Sent
     - Refused
     - After CompDBIDResp
   * - RetryAck
     - unexpected
     - accepted, then refused or queued
     - unexpected
     - unexpected
   * - CompDBIDResp (WriteBackFull)
     - unexpected
     - accepted, CopyBackWrData follows
     - unexpected
     - unexpected
   * - Comp with OK (Evict)
     - unexpected
     - accepted, entry freed
     - unexpected
     - not applicable
   * - Comp with NDERR or DERR
     - unexpected
     - accepted, entry freed (see Error completions)
     - unexpected
     - unexpected
   * - Comp with OK (WriteBackFull), CompDBIDResp (Evict), RespSepData, any
       RXDAT flit
     - unexpected
     - unexpected
     - unexpected
     - unexpected


Snoops
------

A snoop is answered from the state the line has when the snoop's pass reads
the tag array, never after the cache's own outstanding request for the line.
Snoops enter the pipeline ahead of every other pass and wait only for the set
interlock. The answers are those marked with an asterisk in the home
specification (Snoopee behaviour), so data is returned only from a dirty
copy. The state after is written by the snoop's pass.

Each cell gives the answer and then the state after. An answer written X/s
is message X with Resp s. Fwded/s+g is
SnpRespFwded with Resp s and FwdState g, sent with CompData_g to the snoop's
``fwd_nid``. A dash means the snoop is not sent to that state, and the cache
answers as the last paragraph of this section says.

.. list-table:: Snoop answered from the array
   :header-rows: 1
   :widths: 22 13 13 18 18 16

   * - Snoop
     - I
     - SC
     - UC
     - UD
     - SD
   * - SnpClean, SnpNotSharedDirty, SnpShared
     - SnpResp/I, I
     - SnpResp/SC, SC
     - SnpResp/SC, SC
     - SnpRespData/SC_PD, SC
     - SnpRespData/SC_PD, SC
   * - SnpCleanFwd, SnpNotSharedDirtyFwd, SnpSharedFwd
     - SnpResp/I, I
     - —
     - Fwded/SC+SC, SC
     - Fwded/SD+SC, SD
     - Fwded/SD+SC, SD
   * - SnpUnique
     - SnpResp/I, I
     - SnpResp/I, I
     - SnpResp/I, I
     - SnpRespData/I_PD, I
     - SnpRespData/I_PD, I
   * - SnpUniqueFwd
     - SnpResp/I, I
     - —
     - Fwded/I+UC, I
     - Fwded/I+UD_PD, I
     - Fwded/I+UD_PD, I
   * - SnpOnce
     - SnpResp/I, I
     - SnpResp/SC, SC
     - SnpResp/UC, UC
     - SnpRespData/UC, UD
     - SnpRespData/SD, SD
   * - SnpOnceFwd
     - SnpResp/I, I
     - —
     - Fwded/UC+I, UC
     - Fwded/UC+I, UD
     - Fwded/SD+I, SD
   * - SnpCleanShared
     - SnpResp/I, I
     - SnpResp/SC, SC
     - SnpResp/UC, UC
     - SnpRespData/UC_PD, UC
     - SnpRespData/SC_PD, SC
   * - SnpCleanInvalid
     - SnpResp/I, I
     - SnpResp/I, I
     - SnpResp/I, I
     - SnpRespData/I_PD, I
     - SnpRespData/I_PD, I
   * - SnpMakeInvalid
     - SnpResp/I, I
     - SnpResp/I, I
     - SnpResp/I, I
     - SnpResp/I, I
     - SnpResp/I, I

UC in the Resp of a snoop response is the encoding 010, which also stands for
a kept UD copy. UD_PD on forwarded CompData is the encoding 110. A line that
is not in the array or in the buffer is in I.

.. list-table:: Snoop meeting an outstanding transaction of its line
   :header-rows: 1
   :widths: 36 34 30

   * - The line is
     - Answer
     - After
   * - In R, with ReadShared or ReadUnique queued, sent, refused, granted
       before its RetryAck, or with its completion partly or wholly received
       before the fill pass, or with MakeReadUnique after a snoop took its
       copy
     - SnpResp/I
     - R, unchanged
   * - SC or SD with MakeReadUnique outstanding, in any of those phases
     - as the array table
     - as the array table, except that I is written as R with the tag kept
   * - SC or UC with CleanShared outstanding, or I with CleanShared or
       CleanInvalid outstanding
     - as the array table
     - as the array table
   * - In the buffer for WriteBackFull, from its allocation until its
       CopyBackWrData is released, whether queued, sent, refused, granted or
       answered by CompDBIDResp, and not yet snooped
     - SnpRespData/I_PD with the buffered line, for every snoop opcode,
       forwarding ones included (no forward is made)
     - the entry is snooped, and its CopyBackWrData carries Resp I
   * - In the buffer for WriteBackFull, already snooped, or with its
       CopyBackWrData released
     - SnpResp/I
     - unchanged
   * - In the buffer for Evict, until its Comp
     - SnpResp/I
     - unchanged

A snoop of a line that is in R or absent, with no buffer entry, cannot come
from a home that keeps its specification, because the home snoops only
listed clusters, the cache never drops a line without a message, and no snoop
comes between a completion and its CompAck. The cache still answers it
SnpResp/I and writes nothing, and the testbench's home sends such snoops
outside the home's rules to check it.

A buffered WriteBack gives its data to the first snoop only. The home no
longer lists the cluster after that answer, and a later snoop would find the
buffered data stale, so it is answered SnpResp/I. The Resp of CopyBackWrData
is fixed when the cache releases it after CompDBIDResp, in order with the
snoops of the line, and the release comes before the first CopyBackWrData
beat leaves. From the release on, the data belongs to the WriteBack and a
snoop is answered SnpResp/I. A snoop that arrives between CompDBIDResp and
the first beat may therefore be answered either way, and the Resp of
CopyBackWrData shows which. A home that keeps its rules sends no snoop of the
line in that window. After a MakeReadUnique has lost its copy, the home
answers it with data (home specification, Grant table) and the fill writes
that data.

A forwarding snoop that finds the line in SC (a dash in the table) breaks the
home's rule that forwards go only to a holder. The cache answers SnpResp/I
without forwarding, writes I (R when a MakeReadUnique is outstanding), and
logs ``L2ErrSnoopState``. A snoop with an opcode that is not in the table
leaves the line unchanged and is answered SnpResp with the state kept
(encoded as for snoop responses) and RespErr NDERR, and logs
``L2ErrSnoopOpcode``. The cache does not check that a snoop comes from the
home of its line.


Retry and credit grants
-----------------------

Retry is handled in one place for MSHRs and buffer entries. It keeps, per
home, a count of unused PCrdGrants and the list of refused transactions in
the order their RetryAcks arrived.

- A RetryAck is accepted by an MSHR or buffer entry whose request has been
  sent and has received nothing. If the count of the line's home is above
  zero, it is lowered by one and the request is resent. Otherwise the
  transaction joins the end of its home's list.
- A PCrdGrant is matched to a home by its ``src_id`` in ``HomeNodeIds``. The
  oldest transaction on that home's list is resent. If the list is empty,
  the count is raised by one, because a PCrdGrant can arrive before its
  RetryAck.
- A resend is the same request with ``allow_retry`` = 0 and the PCrdType of
  its RetryAck. It keeps its MSHR or buffer entry and its TxnID.

The count of one home is at most 64, the number of MSHRs and buffer entries.
A PCrdGrant that would raise it further, or that comes from a node that is
not in ``HomeNodeIds``, is dropped and logged (``L2ErrUnexpectedRsp``). A
RetryAck to a resend breaks the home's rule. It is logged as
``L2ErrUnexpectedRsp`` and otherwise handled as any RetryAck.

While refused, a transaction holds everything it held before: its MSHR and
held way, or its buffer entry and the buffered line, which still answers
snoops. A request for a line whose WriteBackFull or Evict is refused waits
for the resend to complete, because the home's requester rules forbid any
other request for the line before then.


Errors
------

Error completions
~~~~~~~~~~~~~~~~~

A completion is an error completion when any of its flits carries RespErr
DERR or NDERR, or when its Resp is not listed for its request. The home sends
NDERR on Comp for a request it refuses as erroneous, for example a ReadShared,
ReadUnique or MakeReadUnique after the cluster has been taken out of the
home's domain, or a request sent to the wrong home. It sends DERR on CompData
or DataSepResp when memory or a snoopee returned bad data. EXOK is treated as
OK.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Transaction
     - Effect of an error completion
   * - ReadShared, ReadUnique
     - Nothing is filled. The way in R returns to I. The request is answered
       with ``error`` set and a Store is not performed. CompAck is sent.
   * - MakeReadUnique
     - Nothing is filled. A way still in SC or SD keeps its state and data,
       a way in R returns to I. The Store is answered with ``error`` set and
       not performed. CompAck is sent.
   * - CleanShared, CleanInvalid
     - The request is answered with ``error`` set. The line is not changed.
   * - WriteBackFull
     - Comp with NDERR instead of CompDBIDResp. No CopyBackWrData is sent,
       the buffered line is lost and the entry is freed.
   * - Evict
     - The entry is freed as after Comp.

Every error completion is logged. The next request of the line is performed
normally after it.

Error table
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 30 18 22

   * - Case
     - Response
     - Code
     - Node, TxnID, ID, address
   * - Cluster request whose ID names a slot in use
     - Dropped, no response. The request in the slot goes on.
     - ``L2ErrIdInUse`` (1)
     - ``ClusterId``, 0, the ID, its line
   * - Error completion of an MSHR (RespErr DERR or NDERR)
     - See Error completions.
     - ``L2ErrCompletion`` (2)
     - sender, TxnID, ID answered, line
   * - Completion with a Resp not listed for its request
     - Handled as an error completion.
     - ``L2ErrCompState`` (3)
     - sender, TxnID, ID answered, line
   * - WriteBackFull or Evict answered by Comp with RespErr DERR or NDERR
     - See Error completions.
     - ``L2ErrCopyBack`` (4)
     - sender, TxnID, 0, line
   * - RXRSP or RXDAT flit whose TxnID is outside 0 to 31 and 64 to 95 or
       names a free MSHR or buffer entry (PCrdGrant excepted)
     - Dropped.
     - ``L2ErrTxnIdFree`` (5)
     - sender, TxnID, 0, 0
   * - RXRSP flit that its MSHR or buffer entry does not expect in its
       state, an opcode the cache never accepts (SnpResp, CompAck,
       SnpRespFwded, ReadReceipt, RespLcrdReturn, unknown), or a PCrdGrant
       as given under Retry and credit grants
     - Dropped. The entry goes on as if it had not arrived. A RetryAck to a
       resend is the exception given under Retry.
     - ``L2ErrUnexpectedRsp`` (6)
     - sender, TxnID, ID of an MSHR or 0, line of the entry or 0
   * - RXDAT flit that its MSHR does not expect (a beat already received, a
       beat before the request was sent or after RetryAck, data for a
       maintenance request or a buffer entry), or an opcode other than
       CompData and DataSepResp
     - Dropped. The entry goes on as if it had not arrived.
     - ``L2ErrUnexpectedDat`` (7)
     - sender, TxnID, ID of an MSHR or 0, line of the entry or 0
   * - Forwarding snoop to a line in SC
     - See Snoops.
     - ``L2ErrSnoopState`` (8)
     - sender, snoop TxnID, 0, line
   * - Snoop with an unknown opcode
     - See Snoops.
     - ``L2ErrSnoopOpcode`` (9)
     - sender, snoop TxnID, 0, line

In the last column, sender is the ``src_id`` of the flit that shows the
error. For a completion in parts it is the first part that shows the error,
and RespSepData when both parts show it in the same cycle.

A flit with an opcode that the cache never accepts on its channel is logged
as ``L2ErrUnexpectedRsp`` (RXRSP) or ``L2ErrUnexpectedDat`` (RXDAT) whatever
its TxnID. An RXDAT flit with the TxnID of a buffer entry is logged as
``L2ErrUnexpectedDat`` whether or not the entry is live, because no buffer
entry takes data. Both are logged with ID 0 and address 0.

An MSHR expects a completion part only while its request is sent and not
refused, and expects each part once. RespSepData and DataSepResp do not
combine with CompData or Comp. An MSHR of CleanShared or CleanInvalid expects
only Comp and RetryAck, a WriteBackFull entry only CompDBIDResp, Comp with an
error and RetryAck, and an Evict entry only Comp and RetryAck. Comp with OK
for a ReadShared or ReadUnique is unexpected.

Error log
~~~~~~~~~

The log is sticky. It records the code, node, TxnID, ID and line address of
the first error after it was last cleared and keeps them until firmware
clears it. A later error, or a second error in the same cycle, sets the
overflow bit and leaves the record unchanged. Of errors reported in one
cycle, the one from the link layer is recorded first, then in turn those of
the MSHRs, the buffer, the pipeline and the request table. This order applies
to errors reported in one cycle, and the number of cycles from a flit to the
report of its error is not specified for any unit. Errors of different units
whose flits arrive within two cycles of each other may therefore be recorded
in either order, with the overflow bit set. The link layer drops a flit with
a TxnID outside both ranges, an opcode the cache never accepts or data for a
buffer entry, and reports it with the same delay on RXRSP and RXDAT. Of two
such flits the earlier is therefore recorded, and of two that arrive in one
cycle either may be. Each flit is checked on its own, so an unexpected
two-beat message sets the overflow bit.
An error that arrives in the cycle of a clear is recorded as the first after
it.
The tests inject the errors above and check the response and the log, except
for the cases listed under Weaknesses in Known issues. The testbench treats
any error it did not inject as a failure.


Flush
-----

A write of 1 to ``RHN_L2_FLUSH``.START starts a flush, which leaves the cache
empty. It runs in three steps.

1. In the cycle after the write completes, ``RHN_L2_STATUS``.FLUSH_BUSY sets
   and ``req_ready_o`` falls. Requests accepted up to the cycle of the write
   are performed and answered, parked ones included, until no request slot
   and no MSHR is live.
2. The walker visits the sets from 0 to ``NumSets`` − 1. A pass reads a set,
   and one pass per valid way writes the line back (UD, SD) or evicts it (SC,
   UC). When the buffer is full the walk waits for a free entry.
3. The flush is done when the last set has been walked, no MSHR is live and
   the buffer is empty. FLUSH_BUSY clears, ``RHN_L2_IRQ_STATUS``.FLUSH_DONE
   sets and ``req_ready_o`` rises again unless HOLD is set.

Snoops are answered throughout and go ahead of the walker, so a snoop may
take a line before the walker reaches it. No line is filled during a flush,
because no MSHR is live from step 2 on. When the flush is done every way is
in I and every home has removed the cluster from its filter through the
WriteBackFull and Evict transactions. An error completion of one of them is
logged and does not stop the flush. A write of START while a flush is busy
has no effect. The flush waits while the link is down.


Idle
----

``RHN_L2_STATUS``.IDLE is set when all of the following hold: no request slot
is live, no MSHR or buffer entry is live, no snoop slot is in use, no pass is
in the pipeline, no flit waits in a transmit path, no flush is busy and the
tag clear after reset is done. IDLE is registered and follows the cache one
cycle late.


Reset
-----

``rst_ni`` asserts the reset asynchronously. Its release is synchronized with
two flip-flops, so the logic leaves reset two clock edges after ``rst_ni``
rises. While in reset, the cache drives ``req_ready_o``, ``rsp_valid_o``,
every transmit valid, every credit output, ``link_up_o``, ``pready_o``,
``pslverr_o`` and ``irq_o`` low, so no port accepts a transfer while the logic
behind it is in reset. ``link_up_o`` rises within four cycles after
``rst_ni`` rises. Registers take the reset values of the Register map.

After reset the tag array is cleared, all four banks in parallel, one set per
bank a cycle, which takes ``NumSets`` / 4 cycles (256 at full size).
``req_ready_o`` stays low and no RXSNP credit is given until the clear is
done. RXRSP and RXDAT credits and the APB port do not wait for it.

Reset of the cache alone
~~~~~~~~~~~~~~~~~~~~~~~~

A reset loses every line, dirty ones included, every accepted request, every
MSHR, buffer entry and snoop in progress, the unused grant counts and the
error log. The homes keep listing the cluster and keep waiting for its
messages. Before the cache is reset while the rest of the system runs, the
system must therefore:

1. Stop the cluster's requests: set ``RHN_L2_CTRL``.HOLD and wait until
   ``RHN_L2_STATUS``.SLOTS is 0.
2. Flush the cache (see Flush) and wait until FLUSH_BUSY clears.
3. At every home slice, take the cluster out of the domain (home
   specification, Domain exit) and wait until its ``RHN_DOMAIN_STATUS`` bit
   clears.
4. Wait until ``RHN_L2_STATUS``.IDLE is set, then take the link down and
   reset the cache. The cluster's cores are reset with it or hold no
   request.

After the reset, firmware sets the cluster's bit of ``RHN_DOMAIN_MEMBER`` at
every home before the cluster sends a request. Until then every Load or
Store miss and every MakeReadUnique is answered by the home with an error
completion.

.. list-table:: What the home sees when the cache is reset without these steps
   :header-rows: 1
   :widths: 30 70

   * - Outstanding at the reset
     - Effect at the home
   * - A read waiting for CompAck
     - The tracker entry never retires, and every later transaction on the
       line waits behind it.
   * - A snoop of a transaction
     - The snoop response never arrives, the transaction never retires, and
       its line is blocked.
   * - A WriteBackFull after CompDBIDResp
     - CopyBackWrData never arrives, the entry never retires, and the line
       is blocked.
   * - A refused request with its PCrdGrant reservation
     - The reservation is never used, the home keeps
       ``RHN_STATUS``.GRANT_PENDING set and never reports idle.
   * - Lines the cache held
     - The home still lists the cluster. A later snoop is answered SnpResp/I
       by the empty cache, a dirty line is lost and memory is stale.

Access in the first cycle after reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cluster request offered in the first cycle after ``rst_ni`` rises is not
accepted, because ``req_ready_o`` is low until the tag clear is done, and is
accepted normally after it. An APB transfer whose setup phase is in that cycle
completes with wait states and returns reset values. The link is down in that
cycle and no credit has been given, so a fabric flit offered then breaks the
link protocol and is ignored. A response or data flit that arrives after the
link is up for a transaction from before the reset names a free MSHR or buffer
entry and is dropped and logged (``L2ErrTxnIdFree``).


Requests meeting on one line or resource
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Meeting
     - Outcome
   * - Two or more requests to one line
     - Performed and answered in acceptance order (see Order).
   * - Requests to different lines
     - Answered in any order.
   * - A request and a snoop of one line, both waiting to be performed
     - Performed in an order the cache chooses. The request's result and the
       snoop's answer show the order, and the testbench checks that both
       follow the tables from one order.
   * - A request and its line in the writeback buffer
     - The request waits until the entry has completed (see Cluster
       operations).
   * - A miss and the victim it replaces
     - The victim leaves the array in the miss's pass (see Victims).
   * - A miss and a set with every way in R or held
     - The miss waits until an MSHR is freed.
   * - A snoop and the cache's own outstanding request to the line
     - Answered from the state the line has (see Snoops), never after the
       request.
   * - A snoop and the fill of a read
     - Cannot meet (see CompAck).
   * - A snoop and a buffered WriteBackFull, also refused or granted
     - The first snoop is answered with the buffered data, and
       CopyBackWrData then carries Resp I. A later snoop is answered
       SnpResp/I.
   * - A MakeReadUnique and an invalidating snoop of its line
     - The way is set to R, the home answers with data, the fill writes it
       and the Store.
   * - PCrdGrant and its RetryAck in either order
     - The grant is used by the refused request (see Retry and credit
       grants).
   * - PCrdGrants and several refused requests of one home
     - Oldest RetryAck first.
   * - A flush and accepted requests
     - The requests are answered before the walk begins.
   * - A flush and snoops
     - Snoops go on and take lines ahead of the walker.
   * - A cluster request and an ID in use
     - The new request is dropped and logged.
   * - Two errors in one cycle, or an error and a clear of the log
     - See Error log.
   * - Reset and traffic in flight
     - See Reset of the cache alone.
   * - Access in the first cycle after reset
     - See Access in the first cycle after reset.


Register map
------------

The registers are reached through the APB4 port on the core clock, with the
conventions of the home specification (Register map): a 12-bit byte address,
32-bit registers at word-aligned offsets, one wait state, write strobes
honoured per byte lane, bits not listed reading as 0 and ignoring writes,
writes to read-only registers ignored, and ``pslverr_o`` with read data 0 for
an offset that is not listed or not a multiple of 4. The access types RO, RW,
W1S, W1C and WO are those of the home specification.

.. list-table:: Registers
   :header-rows: 1
   :widths: 10 28 10 14 38

   * - Offset
     - Name
     - Access
     - Reset
     - Function
   * - 0x000
     - ``RHN_L2_ID``
     - RO
     - see register
     - Version and build parameters
   * - 0x004
     - ``RHN_L2_STATUS``
     - RO
     - 0x0000_0004
     - Idle, flush, clear, link, occupancy
   * - 0x008
     - ``RHN_L2_CTRL``
     - RW
     - 0x0000_0000
     - Hold cluster requests
   * - 0x00C
     - ``RHN_L2_FLUSH``
     - WO
     - 0x0000_0000
     - Start a flush
   * - 0x010
     - ``RHN_L2_FLUSH_STATUS``
     - RO
     - 0x0000_0000
     - Progress of the current or last flush
   * - 0x040
     - ``RHN_L2_IRQ_EN``
     - RW
     - 0x0000_0000
     - Interrupt enables
   * - 0x044
     - ``RHN_L2_IRQ_STATUS``
     - RO, W1C
     - 0x0000_0000
     - Interrupt sources
   * - 0x050
     - ``RHN_L2_ERR_STATUS``
     - RO, W1C
     - 0x0000_0000
     - Error log status and code
   * - 0x054
     - ``RHN_L2_ERR_INFO``
     - RO
     - 0x0000_0000
     - Node, TxnID and ID of the logged error
   * - 0x058
     - ``RHN_L2_ERR_ADDR_LO``
     - RO
     - 0x0000_0000
     - PA[31:6] of the logged error
   * - 0x05C
     - ``RHN_L2_ERR_ADDR_HI``
     - RO
     - 0x0000_0000
     - PA[47:32] of the logged error

RHN_L2_ID
~~~~~~~~~

The reset value of the default build (``ClusterId`` 0, 1,024 sets) is
0x1000_3A00.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 18 46

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - CLUSTER
     - 3:0
     - RO
     - ``ClusterId``
     - Node ID of the cluster.
   * - SET_BITS
     - 11:8
     - RO
     - log2(``NumSets``)
     - The array has 2\ :sup:`SET_BITS` sets.
   * - WAY_BITS
     - 15:12
     - RO
     - 3
     - The array has 2\ :sup:`WAY_BITS` ways per set.
   * - MINOR
     - 27:24
     - RO
     - 0
     - Minor version.
   * - MAJOR
     - 31:28
     - RO
     - 1
     - Major version.

RHN_L2_STATUS
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - IDLE
     - 0
     - RO
     - 0
     - The cache is idle (see Idle).
   * - FLUSH_BUSY
     - 1
     - RO
     - 0
     - A flush is in progress (see Flush).
   * - CLEAR_BUSY
     - 2
     - RO
     - 1
     - The tag clear after reset is in progress.
   * - LINK_UP
     - 3
     - RO
     - 0
     - The fabric link is up.
   * - SLOTS
     - 14:8
     - RO
     - 0
     - Request slots accepted and not yet answered, 0 to 64.
   * - MSHRS
     - 21:16
     - RO
     - 0
     - Live MSHRs, 0 to 32.
   * - WB
     - 29:24
     - RO
     - 0
     - Live buffer entries, 0 to 32.

RHN_L2_CTRL
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - HOLD
     - 0
     - RW
     - 0
     - While set, ``req_ready_o`` is low from the cycle after the write
       completes. Accepted requests are still performed and answered.

RHN_L2_FLUSH
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - START
     - 0
     - WO
     - 0
     - Write 1 to start a flush (see Flush). Reads as 0.

RHN_L2_FLUSH_STATUS
~~~~~~~~~~~~~~~~~~~

Both fields restart from 0 when a flush starts and keep their final values
after it.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - SETS
     - 10:0
     - RO
     - 0
     - Sets walked, up to ``NumSets``.
   * - LINES
     - 29:16
     - RO
     - 0
     - WriteBackFull and Evict transactions started by the walker.

RHN_L2_IRQ_EN
~~~~~~~~~~~~~

``irq_o`` is high while a bit of ``RHN_L2_IRQ_STATUS`` and the same bit of
``RHN_L2_IRQ_EN`` are both set. It is registered and follows the status by
one cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - ERR
     - 0
     - RW
     - 0
     - Enables the error interrupt.
   * - FLUSH_DONE
     - 1
     - RW
     - 0
     - Enables the flush interrupt.

RHN_L2_IRQ_STATUS
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - ERR
     - 0
     - RO
     - 0
     - Copy of ``RHN_L2_ERR_STATUS``.VALID. Cleared through
       ``RHN_L2_ERR_STATUS``.
   * - FLUSH_DONE
     - 1
     - W1C
     - 0
     - Set when a flush is done. If the set and a clear fall in one cycle,
       the bit stays set.

RHN_L2_ERR_STATUS
~~~~~~~~~~~~~~~~~

Clearing VALID also clears CODE, ``RHN_L2_ERR_INFO`` and both address
registers.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - VALID
     - 0
     - W1C
     - 0
     - An error is recorded.
   * - OVERFLOW
     - 1
     - W1C
     - 0
     - At least one further error arrived while VALID was set, or together
       with the recorded one.
   * - CODE
     - 7:4
     - RO
     - 0
     - Code of the recorded error, as listed in the Error table.

RHN_L2_ERR_INFO
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - NODE
     - 6:0
     - RO
     - 0
     - Node of the recorded error.
   * - TXN_ID
     - 15:8
     - RO
     - 0
     - TxnID of the recorded error.
   * - ID
     - 21:16
     - RO
     - 0
     - Request ID of the recorded error.

RHN_L2_ERR_ADDR_LO and RHN_L2_ERR_ADDR_HI
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 10 10 14 42

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - ``RHN_L2_ERR_ADDR_LO``.ADDR
     - 31:6
     - RO
     - 0
     - PA[31:6] of the line of the recorded error.
   * - ``RHN_L2_ERR_ADDR_HI``.ADDR
     - 15:0
     - RO
     - 0
     - PA[47:32] of the line of the recorded error.

The register header ``include/rhn_l2_regs.h`` gives every offset, field mask,
field shift, reset value and error code for software.
