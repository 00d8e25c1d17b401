Rona-HN home node slice
=======================

Rona-HN is one home slice of a sixteen-cluster coherent fabric. It owns every
64-byte line whose address bits PA[8:6] equal its slice number, keeps an
inclusive snoop filter for those lines, orders all requests to a line, and
completes each request from memory, from a cluster's cache or from data it
holds itself. The filter has 16,384 entries in 1,024 sets of 16 ways, each with
a 16-bit sharer vector, an owner and a state kind. Sixty-four tracker entries
hold the transactions in flight. Reads are served by combined CompData, by
separate response and data, by direct memory transfer (DMT) or by direct cache
transfer (DCT) through forwarding snoops. Snoop domains and filter ways can be
reconfigured while traffic runs. The slice has one clock, one active-low reset
and an APB configuration port on the same clock.

Two top levels exist. ``rhn_top_dmt`` has a 256-bit subordinate port on which
the memory controller can send read data straight to the requester.
``rhn_top_axi`` has an AXI4 256-bit manager port, and memory data always
returns through the home.

::

    requesters and fabric                                          memory
                 +-----------------------------------------------+
    RXREQ  ----->|  ingress --alloc--> hazard --head--> flow <--> sf (4 banks)
    RXRSP  ----->|  ingress --by entry--> flow, snoop            |
    RXDAT  ----->|  ingress --beats by entry--> dbuf <--> mem <--+--> subordinate
    TXSNP  <-----|  ingress <-- snoop <-- flow                   |    port (dmt) or
    TXRSP0 <-----|  ingress <-- flow (Comp, RespSepData,         |    AXI4 manager
                 |            CompDBIDResp, ReadReceipt)         |    port (axi)
    TXRSP1 <-----|  ingress (RetryAck, PCrdGrant)                |
    TXDAT  <-----|  ingress <-- dbuf (CompData, DataSepResp)     |
    APB    <---->|  cfg --snapshot--> ingress, flow              |
    irq_o  <-----|  cfg walker --> sf, walker BIs --> ingress    |
                 +-----------------------------------------------+

The targets below are measured by the top-level tests. Latency is counted from
the cycle the request flit is valid at RXREQ to the cycle the memory read or
forwarding snoop is valid at its output port, with no other traffic.

.. list-table:: Performance targets
   :header-rows: 1

   * - Figure
     - Target
   * - Unloaded latency, request to memory read or forwarding snoop
     - at most 8 cycles
   * - Sustained throughput (16 requesters, 4,096 lines, 60% reads,
       25% writebacks, 15% I/O reads, memory latency 120 ± 40 cycles)
     - at least 0.45 completed line transactions a cycle (peak 0.5)
   * - Domain exit of a cluster holding 4,000 filter lines
     - status bit clear within 20,000 cycles of the write
   * - Throughput of the other requesters during that exit
     - at least 70% of the sustained figure


Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - ``NumEntries``
     - 64
     - Tracker entries. At most 64 and more than 24, so that the general pool
       keeps entries during a walk. Reduced for ``make pnr``.
   * - ``NumSets``
     - 1024
     - Filter sets of 16 ways. A power of two, at least 16. Reduced for
       ``make pnr``.
   * - ``HomeNodeId``
     - 32
     - Node ID of this slice.
   * - ``SliceId``
     - 0
     - Value of PA[8:6] that this slice owns.
   * - ``SubordinateNodeId``
     - 40
     - Node ID of the memory controller (``rhn_top_dmt`` only).
   * - ``AxiIdWidth``
     - 7
     - Width of the AXI ID signals (``rhn_top_axi`` only).


Ports
-----

Flit types are packed structs of ``rhn_pkg``. Their layouts are given under
Flit formats.

rhn_top_dmt
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 8 26 42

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
     - APB ready. See Register map.
   * - ``pslverr_o``
     - out
     - logic
     - APB error. See Register map.
   * - ``irq_o``
     - out
     - logic
     - Interrupt, level. See ``RHN_IRQ_EN``.
   * - ``rn_link_up_i``
     - in
     - logic
     - Requester-side link up from the fabric.
   * - ``rn_link_up_o``
     - out
     - logic
     - Requester-side link up from the slice.
   * - ``rxreq_valid_i``
     - in
     - logic
     - RXREQ flit valid.
   * - ``rxreq_flit_i``
     - in
     - ``req_flit_t`` (82)
     - RXREQ flit.
   * - ``rxreq_crd_o``
     - out
     - logic
     - RXREQ credit, one per cycle of assertion.
   * - ``rxrsp_valid_i``
     - in
     - logic
     - RXRSP flit valid.
   * - ``rxrsp_flit_i``
     - in
     - ``rsp_flit_t`` (45)
     - RXRSP flit (CompAck, SnpResp, SnpRespFwded).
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
     - RXDAT flit (write data and snoop data).
   * - ``rxdat_crd_o``
     - out
     - logic
     - RXDAT credit.
   * - ``txsnp_valid_o``
     - out
     - logic
     - TXSNP flit valid.
   * - ``txsnp_flit_o``
     - out
     - ``snp_flit_t`` (84)
     - TXSNP flit.
   * - ``txsnp_crd_i``
     - in
     - logic
     - TXSNP credit from the fabric.
   * - ``txrsp_valid_o``
     - out
     - logic [1:0]
     - TXRSP valid, one bit per lane.
   * - ``txrsp_flit_o``
     - out
     - ``rsp_flit_t`` [1:0] (2 × 45)
     - TXRSP flit per lane. Lane 0 carries completions, lane 1 carries
       RetryAck and PCrdGrant.
   * - ``txrsp_crd_i``
     - in
     - logic [1:0]
     - TXRSP credit per lane.
   * - ``txdat_valid_o``
     - out
     - logic
     - TXDAT flit valid.
   * - ``txdat_flit_o``
     - out
     - ``dat_flit_t`` (338)
     - TXDAT flit (CompData, DataSepResp).
   * - ``txdat_crd_i``
     - in
     - logic
     - TXDAT credit.
   * - ``sn_link_up_i``
     - in
     - logic
     - Subordinate link up from the memory controller.
   * - ``sn_link_up_o``
     - out
     - logic
     - Subordinate link up from the slice.
   * - ``sn_txreq_valid_o``
     - out
     - logic
     - Memory request valid.
   * - ``sn_txreq_flit_o``
     - out
     - ``sn_req_flit_t`` (94)
     - Memory request (ReadNoSnp, ReadNoSnpSep, WriteNoSnpFull,
       WriteNoSnpPtl).
   * - ``sn_txreq_crd_i``
     - in
     - logic
     - Memory request credit.
   * - ``sn_txdat_valid_o``
     - out
     - logic
     - Memory write data valid.
   * - ``sn_txdat_flit_o``
     - out
     - ``sn_dat_flit_t`` (315)
     - Memory write data beat.
   * - ``sn_txdat_crd_i``
     - in
     - logic
     - Memory write data credit.
   * - ``sn_rxrsp_valid_i``
     - in
     - logic
     - Memory response valid.
   * - ``sn_rxrsp_flit_i``
     - in
     - ``sn_rsp_flit_t`` (26)
     - Memory response (ReadReceipt, Comp).
   * - ``sn_rxrsp_crd_o``
     - out
     - logic
     - Memory response credit.
   * - ``sn_rxdat_valid_i``
     - in
     - logic
     - Memory read data valid.
   * - ``sn_rxdat_flit_i``
     - in
     - ``sn_dat_flit_t`` (315)
     - Memory read data beat for a home read.
   * - ``sn_rxdat_crd_o``
     - out
     - logic
     - Memory read data credit.

rhn_top_axi
~~~~~~~~~~~

``rhn_top_axi`` has the ports of ``rhn_top_dmt`` from ``clk_i`` to
``txdat_crd_i`` with the same meaning. The subordinate link is replaced by the
AXI4 manager port below. Every address is line aligned, every burst is two
beats of 32 bytes (``len`` 1, ``size`` 5, ``burst`` INCR), and the port has no
cache, protection, lock, QoS or user signals.

.. list-table::
   :header-rows: 1
   :widths: 24 8 26 42

   * - Port
     - Dir
     - Type
     - Description
   * - ``m_axi_awid``
     - out
     - logic [AxiIdWidth-1:0]
     - Write ID, the write slot (0 to 31).
   * - ``m_axi_awaddr``
     - out
     - logic [47:0]
     - Write address, PA[47:6] with PA[5:0] = 0.
   * - ``m_axi_awlen``
     - out
     - logic [7:0]
     - Always 1.
   * - ``m_axi_awsize``
     - out
     - logic [2:0]
     - Always 5.
   * - ``m_axi_awburst``
     - out
     - logic [1:0]
     - Always INCR (01).
   * - ``m_axi_awvalid``
     - out
     - logic
     - Write address valid.
   * - ``m_axi_awready``
     - in
     - logic
     - Write address ready.
   * - ``m_axi_wdata``
     - out
     - logic [255:0]
     - Write data beat.
   * - ``m_axi_wstrb``
     - out
     - logic [31:0]
     - Byte strobes of the beat. Can be all zero on one beat of a partial
       write.
   * - ``m_axi_wlast``
     - out
     - logic
     - High on the second beat.
   * - ``m_axi_wvalid``
     - out
     - logic
     - Write data valid.
   * - ``m_axi_wready``
     - in
     - logic
     - Write data ready.
   * - ``m_axi_bid``
     - in
     - logic [AxiIdWidth-1:0]
     - Write response ID.
   * - ``m_axi_bresp``
     - in
     - logic [1:0]
     - Write response. SLVERR and DECERR are write errors.
   * - ``m_axi_bvalid``
     - in
     - logic
     - Write response valid.
   * - ``m_axi_bready``
     - out
     - logic
     - Write response ready.
   * - ``m_axi_arid``
     - out
     - logic [AxiIdWidth-1:0]
     - Read ID, the read slot (0 to 63).
   * - ``m_axi_araddr``
     - out
     - logic [47:0]
     - Read address, PA[47:6] with PA[5:0] = 0.
   * - ``m_axi_arlen``
     - out
     - logic [7:0]
     - Always 1.
   * - ``m_axi_arsize``
     - out
     - logic [2:0]
     - Always 5.
   * - ``m_axi_arburst``
     - out
     - logic [1:0]
     - Always INCR (01).
   * - ``m_axi_arvalid``
     - out
     - logic
     - Read address valid.
   * - ``m_axi_arready``
     - in
     - logic
     - Read address ready.
   * - ``m_axi_rid``
     - in
     - logic [AxiIdWidth-1:0]
     - Read data ID.
   * - ``m_axi_rdata``
     - in
     - logic [255:0]
     - Read data beat.
   * - ``m_axi_rresp``
     - in
     - logic [1:0]
     - Read response. SLVERR and DECERR on either beat are read errors.
   * - ``m_axi_rlast``
     - in
     - logic
     - Last read beat.
   * - ``m_axi_rvalid``
     - in
     - logic
     - Read data valid.
   * - ``m_axi_rready``
     - out
     - logic
     - Read data ready.

Upper ID bits above the slot index are zero. Read and write IDs are unique
among the outstanding transactions of their channel, so the memory controller
may return responses of different IDs in any order, and read beats of different
IDs may interleave. The slice can present a write's data before, with or after
its address.

Port timing
~~~~~~~~~~~

Every input that feeds control logic is registered at the port, except the
AXI ready inputs. Cycle *t* is the cycle in which a value is on the port. An
input registered at the port acts in cycle *t* + 1. Every output comes from a
register, directly or through the multiplexer of a queue head. The synthesis constraints leave 60% of the period to the
peer on every port except the AXI ready inputs, the AXI request channels and
``m_axi_rready``, which leave it a quarter.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Port or group
     - Timing
     - Takes effect
   * - ``rst_ni``
     - asynchronous
     - Asserts at once. The logic leaves reset two clock edges after it
       rises (see Reset).
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``,
       ``pstrb_i``
     - registered
     - A transfer is decided in its first access cycle and completes in the
       second, so every transfer has one wait state. A write takes effect at
       the end of the completing cycle.
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``, ``irq_o``
     - registered
     - ``pready_o`` is high for one cycle per transfer.
   * - ``rn_link_up_i``, ``sn_link_up_i``
     - registered
     - *t* + 1. A credit or flit can still leave in the cycle the input falls
       and in the next (see Link-up handshake).
   * - ``rn_link_up_o``, ``sn_link_up_o``
     - registered
     - See Reset.
   * - ``txsnp_crd_i``, ``txrsp_crd_i``, ``txdat_crd_i``, ``sn_txreq_crd_i``,
       ``sn_txdat_crd_i``
     - registered
     - The credit is held from cycle *t* + 2, and the first flit it carries
       leaves in cycle *t* + 3 at the earliest.
   * - ``rxreq_*``, ``rxrsp_*``, ``rxdat_*``, ``sn_rxrsp_*``, ``sn_rxdat_*``
       (valid and flit)
     - registered
     - The flit is written into the receive buffer at the end of cycle *t*.
       A request flit is decoded in cycle *t* + 1.
   * - Credit outputs (``*_crd_o``)
     - registered
     - One credit per cycle of assertion.
   * - ``txsnp_*``, ``txrsp_*``, ``txdat_*``, ``sn_txreq_*``, ``sn_txdat_*``
       (valid and flit)
     - registered
     - A flit is on the port for one cycle.
   * - ``m_axi_awready``, ``m_axi_wready``, ``m_axi_arready``
     - same cycle
     - The handshake completes in cycle *t*, as AXI requires. Each input
       reaches only the pointers of its queue (four requests on AR and AW,
       two beats on W) and a flag register.
   * - ``m_axi_rvalid``, ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``,
       ``m_axi_rlast``
     - registered
     - The beat is written into the read data queue (four beats) at the end
       of cycle *t*. A beat returned to the requester is on TXDAT in cycle
       *t* + 2 at the earliest.
   * - ``m_axi_bvalid``, ``m_axi_bid``, ``m_axi_bresp``
     - registered
     - *t* + 1.
   * - AXI request channels and ``m_axi_rready``
     - registered
     - They leave a queue register through one multiplexer or a count
       compare.
   * - ``m_axi_bready``
     - registered
     - Low in reset and high from the first cycle after it.


Link layer
----------

Every requester-side and subordinate channel moves at most one flit a cycle
under link credits. A channel consists of ``valid``, ``flit`` and ``crd``. The
receiver returns a credit by asserting ``crd`` for one cycle, and each cycle of
assertion is one credit. The sender keeps a credit counter, sends a flit only
while it holds a credit and spends one credit per flit. The receiver takes
every valid flit, because it has a buffer slot for every credit it has given.
A sender that sends without a credit breaks the protocol, and the testbench
treats it as a failure.

.. list-table::
   :header-rows: 1
   :widths: 18 12 20 50

   * - Channel
     - Slice is
     - Flit
     - Credits
   * - RXREQ
     - receiver
     - ``req_flit_t``
     - 8
   * - RXRSP
     - receiver
     - ``rsp_flit_t``
     - 8
   * - RXDAT
     - receiver
     - ``dat_flit_t``
     - 8
   * - TXSNP
     - sender
     - ``snp_flit_t``
     - at most 15 held
   * - TXRSP lane 0
     - sender
     - ``rsp_flit_t``
     - at most 15 held
   * - TXRSP lane 1
     - sender
     - ``rsp_flit_t``
     - at most 15 held
   * - TXDAT
     - sender
     - ``dat_flit_t``
     - at most 15 held
   * - SN TXREQ (dmt)
     - sender
     - ``sn_req_flit_t``
     - at most 15 held
   * - SN TXDAT (dmt)
     - sender
     - ``sn_dat_flit_t``
     - at most 15 held
   * - SN RXRSP (dmt)
     - receiver
     - ``sn_rsp_flit_t``
     - 8
   * - SN RXDAT (dmt)
     - receiver
     - ``sn_dat_flit_t``
     - 8

On a channel it receives, the slice gives the credits shown, which is the
depth of its buffer, and returns one credit for every flit it removes from the
buffer, at most one a cycle. On a channel or lane it sends, it can hold the
credits shown, and a peer must never give it more.

TXRSP lanes
~~~~~~~~~~~

TXRSP has two lanes, each with its own valid, flit and credit counter. Lane 0
carries Comp, CompDBIDResp, RespSepData and ReadReceipt. Lane 1 carries
RetryAck and PCrdGrant only, so retry traffic under saturation never takes
bandwidth from completions. The two lanes are independent channels, and a flit
on one lane never waits for the other. On lane 1 the slice sends a RetryAck
before the PCrdGrant that answers it. The fabric may deliver lane 0 and lane 1
flits, and a RetryAck and its PCrdGrant, in any order, and a requester must
accept a PCrdGrant that arrives before its RetryAck.

Link-up handshake
~~~~~~~~~~~~~~~~~

Each port has a link-up pair. The slice drives ``rn_link_up_o`` and
``sn_link_up_o``, which are high while the slice is out of reset. The peer
drives ``rn_link_up_i`` or ``sn_link_up_i``. A link is up while both
signals of its pair are high.

While a link is down, neither side sends a flit on any channel of that port,
and both sides discard every credit they hold for it. The slice ignores a flit
that arrives on a channel of a link that is down, and it gives no credit.
Flits that the slice holds for sending wait inside the slice until the link is
up again and credits arrive.

The slice registers ``rn_link_up_i`` and ``sn_link_up_i`` and acts on a change
one cycle later. A credit or flit can therefore still leave the slice in the
cycle in which the input falls and in the cycle after it, and the peer
discards it as it discards every credit while its link is down. From the
second cycle after the fall until the link is up again, no credit or flit
leaves on that port. A flit that arrives in the cycle of the fall is dropped
with the receive buffer.

When the link comes up, each receiver gives its credits afresh, one a cycle,
up to its buffer depth. The slice, as receiver, gives its first credit within
two cycles of the first cycle in which the link is up. On RXREQ it also waits
for the filter clear after reset (see Reset).

A peer may take its link down only when the slice is idle (see Quiesce and
idle) or while the slice is being reset with it. The slice keeps no copy of a
flit it has sent and cannot replay a flit lost with its buffer, so a link taken
down with transactions in flight can leave tracker entries that never retire.

Data beats
~~~~~~~~~~

A line moves as two 256-bit beats. Beat 0 (``data_id`` 0) holds bytes 0 to
31 of the line, beat 1 holds bytes 32 to 63, and ``be`` bit *n* enables byte
*n* of the beat. The slice sends the two beats of a line in the order 0, 1,
not necessarily in adjacent cycles. It accepts the two beats of a line in
either order on RXDAT and SN RXDAT. A data response (snoop data or write
data) counts as arrived when its second beat has arrived, whichever
``data_id`` that beat carries.

Subordinate link (dmt)
~~~~~~~~~~~~~~~~~~~~~~

The home sends ReadNoSnp, ReadNoSnpSep, WriteNoSnpFull and WriteNoSnpPtl on SN
TXREQ. A write's two data beats follow on SN TXDAT with the write's TxnID,
without waiting for any response. The subordinate returns ReadReceipt for every
read with ``exp_read_receipt`` set and Comp for every write on SN RXRSP. Comp
means that the write is ordered and visible to every later read. For a home
read (``return_nid`` equal to ``HomeNodeId``) the subordinate returns two
CompData beats on SN RXDAT. For a DMT read (``return_nid`` equal to the
requester) it sends CompData (ReadNoSnp) or DataSepResp (ReadNoSnpSep) to the
requester through the fabric as a ``dat_flit_t`` with ``tgt_id`` =
``return_nid``, ``src_id`` = ``SubordinateNodeId``, ``txn_id`` =
``return_txn_id``, ``dbid`` = ``return_dbid``, ``resp`` = ``return_resp``,
``home_nid`` = ``HomeNodeId`` and ``be`` all ones. That data never passes
through the slice.


Flit formats
------------

Every flit is a packed struct of ``rhn_pkg``, with the first field in the most
significant bits. On every flit the slice sends, a field that the message does
not use is zero. On every flit the slice receives, such a field is ignored.
TxnID fields are 8 bits. Home TxnIDs and DBIDs that name a tracker entry use
the values 0 to ``NumEntries`` − 1.

Request flit
~~~~~~~~~~~~

``req_flit_t``, 82 bits, on RXREQ.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``tgt_id``
     - 81:75
     - Target, ``HomeNodeId``. The fabric routes on it and the slice does not
       check it.
   * - ``src_id``
     - 74:68
     - Requester, 0 to 19.
   * - ``txn_id``
     - 67:60
     - Requester's TxnID, returned on every response to the request.
   * - ``opcode``
     - 59:54
     - Request opcode, see the table below.
   * - ``addr``
     - 53:6
     - Physical address PA[47:0]. PA[8:6] must equal ``SliceId``. PA[5:0] is
       ignored, because every request covers one whole line.
   * - ``order``
     - 5:4
     - Ordering request, see Order.
   * - ``allow_retry``
     - 3
     - 1 on a first send. 0 on a resend that uses a PCrdGrant.
   * - ``p_crd_type``
     - 2:1
     - On a resend, the PCrdType of the grant it uses. Not checked by the
       slice.
   * - ``exp_comp_ack``
     - 0
     - The requester will send CompAck after its completion.

.. list-table:: Request opcodes
   :header-rows: 1
   :widths: 30 10 60

   * - Opcode
     - Value
     - Class
   * - ReadShared
     - 0x01
     - allocating read
   * - ReadClean
     - 0x02
     - allocating read
   * - ReadOnce
     - 0x03
     - non-allocating read
   * - ReadNoSnp
     - 0x04
     - non-allocating read
   * - ReadUnique
     - 0x07
     - allocating read
   * - CleanShared
     - 0x08
     - cache maintenance
   * - CleanInvalid
     - 0x09
     - cache maintenance
   * - MakeInvalid
     - 0x0A
     - cache maintenance
   * - Evict
     - 0x0B
     - eviction, clusters only
   * - ReadPreferUnique
     - 0x0C
     - allocating read
   * - MakeReadUnique
     - 0x0D
     - allocating read
   * - WriteUniquePtl
     - 0x18
     - write with data
   * - WriteUniqueFull
     - 0x19
     - write with data
   * - WriteBackPtl
     - 0x1A
     - copy-back with data, clusters only
   * - WriteBackFull
     - 0x1B
     - copy-back with data, clusters only
   * - WriteNoSnpPtl
     - 0x1C
     - write with data
   * - WriteNoSnpFull
     - 0x1D
     - write with data
   * - ReadOnceCleanInvalid
     - 0x24
     - non-allocating read
   * - ReadOnceMakeInvalid
     - 0x25
     - non-allocating read
   * - ReadNotSharedDirty
     - 0x26
     - allocating read

Every other value is an unsupported opcode (see Errors). An Evict, WriteBackFull
or WriteBackPtl from an I/O requester is served as one from a cluster that the
filter does not list, so it changes no filter entry and its data is dropped.

Response flit
~~~~~~~~~~~~~

``rsp_flit_t``, 45 bits, on RXRSP and on both TXRSP lanes.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``tgt_id``
     - 44:38
     - Receiver. The requester on TXRSP, ``HomeNodeId`` on RXRSP.
   * - ``src_id``
     - 37:31
     - Sender. ``HomeNodeId`` on TXRSP, the requester or snoopee on RXRSP.
   * - ``txn_id``
     - 30:23
     - On TXRSP, the requester's TxnID (0 on PCrdGrant). On RXRSP, the home
       entry index: the snoop's TxnID for SnpResp and SnpRespFwded, the DBID
       received for CompAck.
   * - ``opcode``
     - 22:18
     - Response opcode, see the table below.
   * - ``resp_err``
     - 17:16
     - See RespErr.
   * - ``resp``
     - 15:13
     - See Resp and FwdState. On Comp and RespSepData, the requester's final
       state. On SnpResp and SnpRespFwded, the state the snoopee keeps.
   * - ``fwd_state``
     - 12:10
     - On SnpRespFwded, the state the snoopee gave the requester.
   * - ``dbid``
     - 9:2
     - On Comp, CompDBIDResp and RespSepData, the home entry index, used as
       TxnID for CompAck and write data.
   * - ``p_crd_type``
     - 1:0
     - On RetryAck and PCrdGrant, the requester's class (see PCrdType).

.. list-table:: Response opcodes
   :header-rows: 1
   :widths: 26 10 28 36

   * - Opcode
     - Value
     - Channel
     - Use
   * - RespLcrdReturn
     - 0x00
     - none
     - Reserved. Credits are pulses and this flit is never sent.
   * - SnpResp
     - 0x01
     - RXRSP
     - Snoop response without data.
   * - CompAck
     - 0x02
     - RXRSP
     - Completion acknowledge from the requester (see CompAck).
   * - RetryAck
     - 0x03
     - TXRSP lane 1
     - Request refused, a PCrdGrant will follow.
   * - Comp
     - 0x04
     - TXRSP lane 0
     - Completion without data, of a dataless request, of MakeReadUnique
       with the requester still listed, or an error completion.
   * - CompDBIDResp
     - 0x05
     - TXRSP lane 0
     - Completion and write data request, for WriteBack, WriteUnique and
       WriteNoSnp.
   * - PCrdGrant
     - 0x07
     - TXRSP lane 1
     - Credit for one resend.
   * - ReadReceipt
     - 0x08
     - TXRSP lane 0
     - The ordered read is fixed in order (see ReadReceipt).
   * - SnpRespFwded
     - 0x09
     - RXRSP
     - Forwarding snoop served, CompData sent to the requester.
   * - RespSepData
     - 0x0B
     - TXRSP lane 0
     - Response part of a read with separate data. Carries the granted
       state.

Snoop flit
~~~~~~~~~~

``snp_flit_t``, 84 bits, on TXSNP.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``tgt_id``
     - 83:77
     - Snooped cluster, 0 to 15.
   * - ``src_id``
     - 76:70
     - ``HomeNodeId``.
   * - ``txn_id``
     - 69:62
     - Home entry index.
   * - ``fwd_nid``
     - 61:55
     - On forwarding snoops, the requester that receives the data.
   * - ``fwd_txn_id``
     - 54:47
     - On forwarding snoops, the requester's TxnID.
   * - ``opcode``
     - 46:42
     - Snoop opcode, see the table below.
   * - ``addr``
     - 41:0
     - Line address PA[47:6].

.. list-table:: Snoop opcodes
   :header-rows: 1
   :widths: 34 12 54

   * - Opcode
     - Value
     - Kind
   * - SnpShared
     - 0x01
     - data snoop
   * - SnpClean
     - 0x02
     - data snoop
   * - SnpOnce
     - 0x03
     - data snoop
   * - SnpNotSharedDirty
     - 0x04
     - data snoop
   * - SnpUnique
     - 0x07
     - invalidating data snoop
   * - SnpCleanShared
     - 0x08
     - maintenance
   * - SnpCleanInvalid
     - 0x09
     - maintenance, back-invalidation
   * - SnpMakeInvalid
     - 0x0A
     - maintenance
   * - SnpSharedFwd
     - 0x11
     - forwarding
   * - SnpCleanFwd
     - 0x12
     - forwarding
   * - SnpOnceFwd
     - 0x13
     - forwarding
   * - SnpNotSharedDirtyFwd
     - 0x14
     - forwarding
   * - SnpUniqueFwd
     - 0x17
     - forwarding

Data flit
~~~~~~~~~

``dat_flit_t``, 338 bits, on RXDAT and TXDAT. One flit carries one beat.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Meaning
   * - ``tgt_id``
     - 337:331
     - Receiver.
   * - ``src_id``
     - 330:324
     - Sender.
   * - ``txn_id``
     - 323:316
     - On TXDAT, the requester's TxnID. On RXDAT, the home entry index: the
       DBID for write data, the snoop's TxnID for snoop data.
   * - ``home_nid``
     - 315:309
     - On CompData and DataSepResp, ``HomeNodeId``, the target of CompAck.
   * - ``opcode``
     - 308:305
     - Data opcode, see the table below.
   * - ``resp_err``
     - 304:303
     - See RespErr.
   * - ``resp``
     - 302:300
     - See Resp and FwdState.
   * - ``fwd_state``
     - 299:297
     - On SnpRespDataFwded, the state the snoopee gave the requester.
   * - ``dbid``
     - 296:289
     - On CompData and DataSepResp, the home entry index.
   * - ``data_id``
     - 288
     - Beat number.
   * - ``be``
     - 287:256
     - Byte enables of the beat. All ones on data the home sends. On write
       data and SnpRespDataPtl, the bytes that are valid.
   * - ``data``
     - 255:0
     - Data beat.

.. list-table:: Data opcodes
   :header-rows: 1
   :widths: 30 10 20 40

   * - Opcode
     - Value
     - Channel
     - Use
   * - DataLcrdReturn
     - 0x0
     - none
     - Reserved, never sent.
   * - SnpRespData
     - 0x1
     - RXDAT
     - Snoop response with a full line.
   * - CopyBackWrData
     - 0x2
     - RXDAT
     - WriteBack data.
   * - NonCopyBackWrData
     - 0x3
     - RXDAT
     - WriteUnique and WriteNoSnp data.
   * - CompData
     - 0x4
     - TXDAT
     - Combined completion and data. Also sent by the subordinate (DMT) and
       by a snoopee that forwards.
   * - SnpRespDataPtl
     - 0x5
     - RXDAT
     - Snoop response with partial data.
   * - SnpRespDataFwded
     - 0x6
     - RXDAT
     - Forwarding snoop served, full line to the home.
   * - DataSepResp
     - 0xB
     - TXDAT
     - Data part of a read with separate response. Also sent by the
       subordinate (DMT). Carries the same state as RespSepData.

Subordinate flits
~~~~~~~~~~~~~~~~~

``sn_req_flit_t``, 94 bits, on SN TXREQ.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``tgt_id``
     - 93:87
     - ``SubordinateNodeId``.
   * - ``src_id``
     - 86:80
     - ``HomeNodeId``.
   * - ``txn_id``
     - 79:72
     - Reads, the home entry index. Writes, 128 + write slot.
   * - ``opcode``
     - 71:69
     - See the subordinate opcodes below.
   * - ``addr``
     - 68:27
     - Line address PA[47:6].
   * - ``exp_read_receipt``
     - 26
     - The subordinate must send ReadReceipt. Set on every DMT read, clear on
       home reads and writes.
   * - ``return_nid``
     - 25:19
     - Reads, the node that receives the data: ``HomeNodeId`` for a home read,
       the requester for a DMT read.
   * - ``return_txn_id``
     - 18:11
     - DMT reads, the requester's TxnID.
   * - ``return_dbid``
     - 10:3
     - DMT reads, the home entry index, sent to the requester as DBID.
   * - ``return_resp``
     - 2:0
     - DMT reads, the Resp the requester's data carries.

``sn_rsp_flit_t``, 26 bits, on SN RXRSP.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``tgt_id``
     - 25:19
     - ``HomeNodeId``.
   * - ``src_id``
     - 18:12
     - ``SubordinateNodeId``.
   * - ``txn_id``
     - 11:4
     - TxnID of the read or write answered.
   * - ``opcode``
     - 3:2
     - See the subordinate opcodes below.
   * - ``resp_err``
     - 1:0
     - On Comp, OK or a write error (DERR or NDERR). On ReadReceipt, OK or
       a read error of the DMT read (DERR or NDERR).

``sn_dat_flit_t``, 315 bits, on SN TXDAT and SN RXDAT. One flit carries one
beat.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``tgt_id``
     - 314:308
     - Receiver.
   * - ``src_id``
     - 307:301
     - Sender.
   * - ``txn_id``
     - 300:293
     - Write data, 128 + write slot. Read data, the home entry index.
   * - ``opcode``
     - 292:291
     - See the subordinate opcodes below.
   * - ``resp_err``
     - 290:289
     - Read data, OK or a read error (DERR or NDERR). Write data, OK.
   * - ``data_id``
     - 288
     - Beat number.
   * - ``be``
     - 287:256
     - Write data, the bytes to write. Read data, all ones.
   * - ``data``
     - 255:0
     - Data beat.

.. list-table:: Subordinate opcodes
   :header-rows: 1
   :widths: 20 30 10 40

   * - Channel
     - Opcode
     - Value
     - Use
   * - SN TXREQ
     - ReadNoSnp
     - 0x0
     - Home read, or DMT read with CompData to the requester.
   * - SN TXREQ
     - ReadNoSnpSep
     - 0x1
     - DMT read with DataSepResp to the requester.
   * - SN TXREQ
     - WriteNoSnpFull
     - 0x2
     - Write of a whole line, every ``be`` bit set.
   * - SN TXREQ
     - WriteNoSnpPtl
     - 0x3
     - Write under byte enables.
   * - SN RXRSP
     - ReadReceipt
     - 0x0
     - The DMT read is ordered at memory.
   * - SN RXRSP
     - Comp
     - 0x1
     - The write is ordered and visible.
   * - SN RXDAT
     - CompData
     - 0x0
     - Home read data.
   * - SN TXDAT
     - WriteData
     - 0x1
     - Write data.

Resp and FwdState
~~~~~~~~~~~~~~~~~

``resp`` and ``fwd_state`` are ``resp_t``: bit 2 is PassDirty and bits 1:0 are
the cache state.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Value
     - Name
     - Meaning
   * - 000
     - I
     - Invalid.
   * - 001
     - SC
     - Shared clean.
   * - 010
     - UC
     - Unique clean on completions. On snoop responses, unique, clean or dirty,
       kept without passing dirty.
   * - 011
     - SD
     - Shared dirty.
   * - 100
     - I_PD
     - Invalid, dirty data passed.
   * - 101
     - SC_PD
     - Shared clean, dirty data passed.
   * - 110
     - UD_PD
     - Unique dirty, dirty data passed (forwarded CompData and
       CopyBackWrData).
   * - 111
     - SD_PD
     - Shared dirty, dirty data passed.

The Resp of every message is given under Transactions.

RespErr
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Value
     - Name
     - Meaning
   * - 00
     - OK
     - Normal.
   * - 01
     - EXOK
     - Not used. The slice never sends it and treats it as OK on input.
   * - 10
     - DERR
     - Data error. The data of the line is not valid.
   * - 11
     - NDERR
     - Non-data error. The request was not performed.

Order
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Value
     - Name
     - Meaning
   * - 00
     - none
     - No ordering, no ReadReceipt.
   * - 01
     - reserved
     - Treated as 10.
   * - 10
     - request
     - Ordered read, ReadReceipt sent.
   * - 11
     - endpoint
     - Ordered read, ReadReceipt sent.

The requests that may carry an Order other than 00 are given under
ReadReceipt.

PCrdType
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Value
     - Name
     - Requesters
   * - 0
     - cluster
     - Node IDs 0 to 15.
   * - 1
     - I/O
     - Node IDs 16 to 19.
   * - 2, 3
     - reserved
     - Never sent.


Node IDs and address map
------------------------

Node IDs are 7 bits.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Agent
     - Node ID
     - Role
   * - Cluster *n*
     - *n*, 0 to 15
     - Caching requester and snoopee, holds I, SC, SD, UC or UD.
   * - I/O requester
     - 16 to 19
     - Non-caching requester, never snooped.
   * - Home slice
     - ``HomeNodeId``
     - This block. Source of every flit it sends.
   * - Subordinate
     - ``SubordinateNodeId``
     - Memory controller behind the slice (dmt).

A request whose ``src_id`` is above 19 does not come from a requester and is
an error (see Errors).

The slice owns a line when PA[8:6] equals ``SliceId``. Within the slice a line
is named by the 39 bits PA[47:9]. The filter splits them into set and tag as
below, where *S* = log2(``NumSets``).

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Bits
     - Full size
     - Use
   * - PA[5:0]
     - PA[5:0]
     - Byte within the line, ignored.
   * - PA[8:6]
     - PA[8:6]
     - Slice, must equal ``SliceId``.
   * - PA[8+S:9]
     - PA[18:9]
     - Filter set. PA[10:9] selects the bank.
   * - PA[47:9+S]
     - PA[47:19]
     - Filter tag, 29 bits at full size.

Flits to the clusters and the subordinate carry the line address PA[47:6],
with the slice bits included.

TxnIDs and DBIDs
~~~~~~~~~~~~~~~~

Every message the home originates that names one of its transactions uses the
tracker entry index as TxnID or DBID, so every reply is routed to its entry by
index. Requester TxnIDs are returned unchanged on the messages to the
requester.

.. list-table::
   :header-rows: 1
   :widths: 36 32 32

   * - Message
     - TxnID
     - DBID
   * - Snoop (TXSNP)
     - entry index
     - none
   * - SnpResp, SnpRespFwded, snoop data (in)
     - entry index, copied from the snoop
     - none
   * - Comp, CompDBIDResp, RespSepData (TXRSP lane 0)
     - requester's TxnID
     - entry index
   * - CompData, DataSepResp from the home (TXDAT)
     - requester's TxnID
     - entry index, which on axi may name an entry that has retired (see
       Home read return on axi)
   * - ReadReceipt (TXRSP lane 0)
     - requester's TxnID
     - 0
   * - RetryAck (TXRSP lane 1)
     - requester's TxnID
     - 0
   * - PCrdGrant (TXRSP lane 1)
     - 0
     - 0
   * - CompAck, CopyBackWrData, NonCopyBackWrData (in)
     - the DBID received
     - none
   * - Memory read (SN TXREQ)
     - entry index
     - ``return_dbid`` = entry index on DMT reads
   * - Memory read (AXI AR)
     - read slot
     - none
   * - Memory write (SN TXREQ, SN TXDAT, AXI AW)
     - 128 + write slot (AXI: write slot)
     - none

The memory port has 32 write slots. A slot is taken when the port accepts a
write and freed only when the write completes (SN RXRSP Comp, or the AXI B
response). A write TxnID is
therefore never reused while the subordinate still holds that write, even
after the tracker entry that issued it has retired and its index has been
reused for a read. Read TxnIDs (0 to 63) and write TxnIDs (128 to 159) never
overlap.

On axi the memory port also has 64 read slots, and the ARID is the read slot,
not the entry index. A read slot is taken when the port accepts a home read
and freed when the second R beat of that read has left the port, so an ARID
is never reused while its read is outstanding, even after the entry that
issued it has retired and its index has been taken by a new request. Every
home read takes a slot, including one whose data is merged with partial snoop
data. When every read slot is in use, further home reads wait inside the
slice.


Tracker allocation, retry and credit grants
-------------------------------------------

Every accepted request, victim back-invalidation (BI) and walker BI holds one
tracker entry from allocation to retirement. Ingress decodes at most one
request a cycle. When several allocations compete in one cycle, a victim BI
goes first, a walker BI second and a request last.

Pools
~~~~~

Free entries are counted in three pools.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Pool
     - Size
     - Used by
   * - Victim reserve
     - 4 free entries
     - Victim BIs.
   * - Walker pool
     - 10 entries, free ones and live walker BIs together, only while a walk
       runs
     - Walker BIs.
   * - General
     - every other free entry
     - Accepted requests and PCrdGrant reservations.

An entry that retires goes to the victim reserve if the reserve is not full,
otherwise to the walker pool while a walk runs and the pool is not full,
otherwise to the general pool. While a walk runs and its pool is not full, one
free general entry a cycle also moves to the walker pool, provided that at
least three free general entries are not reserved, so a walk started on an
idle slice gets its entries. After reset the reserve is full and the general
pool holds the rest. For the pools, a walk runs from the
end of its drain until its status bits clear (see Reconfiguration). When it
ends, the free walker-pool entries join the general pool, and so do the
entries of walker BIs as they retire. With 64 entries the general pool thus
holds 60 entries and 50 while a walk runs, and neither grants nor a retry
storm can take the entries that BIs need.

Victim BIs and the reserve
~~~~~~~~~~~~~~~~~~~~~~~~~~

An allocating lookup that misses gives its line a way in the set. Among the
ways enabled in the requesting entry's configuration snapshot, the candidate
is the lowest-numbered invalid way. When every enabled way is valid, the
candidate is the first enabled way after the bank's victim pointer, and the
line it holds is the victim. One cycle before the set is written, the victim
line is compared with the line of every live entry and of the request accepted
in that cycle.

The allocation is replayed, and nothing is written, in any of these cases:

- Another operation of the bank writes the candidate way in that cycle.
- The victim line matches a live entry or that request.
- The victim reserve is empty.
- Another bank takes a victim in that cycle. One victim a cycle is taken over
  the four banks, and the banks that want one take turns.

Otherwise the new tag is written with the requester as provisional sharer.
When the candidate held a victim, the victim line enters the tracker as a
victim BI in the same cycle, carrying the directory state that left the
filter. The victim pointer moves to the candidate way when a victim is taken
and on every replay, so a replay tries the next way. An invalid way that is
written leaves the pointer unchanged. The pointer is 0 in every bank after
reset.

A replay issues the allocation again and nothing else. The lookup result
stands, and the snoops, memory reads and responses that it started go on, so
a read can complete before its way is allocated. No tracker entry is held
while an allocation waits or is replayed. The victim-reserve entry is claimed
only in the cycle the set is written, so replays never hold entries that other
victims need. The victim BI is described under Back-invalidation.

Retry
~~~~~

A requester's class is cluster (``src_id`` 0 to 15) or I/O (16 to 19). A
request with ``allow_retry`` = 1 and no protocol error (see Error table) is
accepted when all of the following hold:

- ``RHN_QUIESCE`` is clear.
- No requester of its class is waiting in the class FIFO.
- The general pool holds a free entry that is not reserved.

Otherwise the request gets a RetryAck on TXRSP lane 1 with its TxnID and the
PCrdType of its class. Its requester's owed-credit counter is incremented, and
the requester joins the tail of its class FIFO unless it is already in it. The
two class FIFOs hold requesters, not requests, and each requester at most once.

A retried request leaves the RXREQ buffer and its RetryAck waits in a queue of
four, which takes lane 1 ahead of PCrdGrant. While the queue is full, a
request that is to be retried stays in the buffer, and the requests behind it
wait. A queued RetryAck holds back new requests of its class as a waiting
requester does.

The RetryAck latency is bounded from the RXREQ credit that the slice returns
for the retried request. After the link comes up, the slice first gives its
8 initial credits and then returns credits in the order the flits arrived, so
the credit of the *n*-th request flit received is the (8 + *n*)-th credit.
Lane 1 holds a credit in cycle *x* when, since the link came up, more credits
were returned on ``txrsp_crd_i[1]`` up to cycle *x* − 2 than lane 1 flits have
left up to cycle *x*.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Bound
     - Value
   * - Other lane 1 flits that leave after the credit return and before the
       RetryAck
     - at most 3
   * - Cycles from the credit return to the RetryAck, when lane 1 holds a
       credit in every cycle from the credit return until the RetryAck leaves
     - at most 4

While the initial credits are still being given, a RetryAck can leave before
the credit return it is counted from.

Credit grants
~~~~~~~~~~~~~

While ``RHN_QUIESCE`` is clear and a class FIFO is not empty, every free
general entry that is not reserved is given to a waiting requester, at most
one a cycle.
The requester at the head of a FIFO gets one PCrdGrant on lane 1, with the
PCrdType of its class, and the entry is reserved for it. When both FIFOs wait,
grants alternate between the classes, starting with the cluster class after
reset. The granted requester's owed-credit counter is decremented, and it
rejoins the tail of its FIFO if the counter is still above zero. A requester
can hold several reservations.

A requester must use every PCrdGrant it receives for one resend with
``allow_retry`` = 0, and the testbench checks this at the request port. The resend consumes one of its reservations and is always
accepted, also while ``RHN_QUIESCE`` is set. A reservation has no timeout. A
resend that finds no reservation for its ``src_id`` is an error (see Errors).
The owed-credit counter of a requester holds at most 127, so a requester must
never have more than 127 retried requests waiting for grants.

This gives the fairness guarantee. From the cycle a requester enters its class
FIFO until it receives a PCrdGrant, no other requester of its class gets a
second PCrdGrant, and no request of its class is accepted without a grant.


Ordering
--------

The home orders the requests to one line in the order it accepts them, which
is the RXREQ arrival order of accepted first sends and resends. A retried
request takes its place where its resend arrives. Victim and walker BIs join
the same per-line order in the cycle they are allocated. Only the oldest live
transaction of a line, the head, may look up the filter, snoop or access
memory for that line. Exactly one transaction per line is therefore active,
and each sees the directory and memory left by the one before.

The order between transactions on different lines is free, including requests
from one requester, except for ordered reads (see ReadReceipt).

Memory ordering
~~~~~~~~~~~~~~~

The memory port issues the accesses to one line in the home order and keeps
that order at memory. A write is pending from the cycle the port accepts it
until its completion (SN RXRSP Comp, or the AXI B response), and a DMT read is
pending until the subordinate's ReadReceipt. On axi a home read is pending
from the cycle the port accepts it until its second R beat has left the port,
to TXDAT or to the data buffer. A later read or write to a line waits inside
the slice while an earlier access to that line is pending, whichever entry
issued either access. Accesses to different lines do not wait for each other.

Only memory accesses wait in this way. A snoop, filter lookup or response of
the next transaction on the line is not held by a pending read, and the
retirement rules of Home read return on axi keep such a transaction from
overtaking the data of an allocating read. On dmt a home read is never
pending, because its entry stays live until its data has left on TXDAT, so
no later access to the line is issued before it completes.

A write's data counts as sent when its second beat has left on SN TXDAT or
AXI W. A tracker entry that writes memory may retire once its write data has
been sent, before the write completes, so an entry index can be reused while
its write is still pending. The write keeps its write-slot TxnID until it
completes (see TxnIDs and DBIDs). When every write slot is in use, further
writes wait inside the slice.

Home read return on axi
~~~~~~~~~~~~~~~~~~~~~~~

On ``rhn_top_axi`` the memory port, not the tracker entry, sends the data of
a home read to the requester. When the port accepts the read it keeps a
return record in the read slot:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - Target
     - The requester (``tgt_id``).
   * - TxnID
     - The requester's TxnID.
   * - Opcode
     - CompData on the path M(G), DataSepResp on the path S(G).
   * - Resp
     - The granted state G, PassDirty clear.
   * - DBID
     - The index of the entry that issued the read.

R beats enter a read data queue of four beats, and ``m_axi_rready`` is high
while the queue has room for a beat. Each beat leaves the queue on TXDAT as a
data flit with ``tgt_id``, ``txn_id``, ``opcode``, ``resp`` and ``dbid`` from
the return record, ``src_id`` and ``home_nid`` equal to ``HomeNodeId``,
``data_id`` 0 for the first beat of the burst and 1 for the second, ``be``
all ones and ``fwd_state`` zero. ``resp_err`` is DERR when the beat or the
first beat of the same burst had RRESP SLVERR or DECERR, and OK otherwise. A
read error on the second beat alone therefore leaves the first beat OK.

A home read whose data is merged with partial snoop data is the exception.
Its beats are written into the data buffer, and the entry sends the merged
line as CompData after both beats have arrived, as on dmt. On ``rhn_top_dmt``
every home read (DMT off) returns its data through its entry in the same way.

TXDAT carries the data that entries send from the data buffer and the data
that the memory port sends. A beat of the memory port is ready in the cycle in
which it heads the read data queue, at the earliest the cycle after its R
handshake. The one exception is a beat with RRESP SLVERR or DECERR, which is
not ready in a cycle in which the port logs a write error (two cycles after a
B handshake with BRESP SLVERR or DECERR, or with a BID that names no
outstanding write) while an earlier read error of the port still waits to be
logged. When both have a beat ready in a cycle in which
TXDAT holds a credit, the one that did not send the previous beat goes. A
ready beat therefore waits for at most one beat of the other source, counted
over the cycles in which TXDAT holds a credit. Beats of different lines can
interleave on TXDAT, and the two beats of each line leave in the order 0, 1.

The entry of a home read that the port returns no longer waits for the data.
It retires under the rule of a direct read, with the AXI AR handshake in
place of the subordinate's ReadReceipt:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Entry
     - Earliest retirement, besides the conditions of Retirement
   * - Waits for no CompAck
     - The cycle after the AR handshake of its read.
   * - Waits for CompAck
     - CompAck has arrived and the second beat of its data has left on
       TXDAT, in either order.

Every other condition of Retirement still holds, so the entry still waits
for its snoop responses, its directory update, and the RespSepData,
ReadReceipt or completion it sends. The ReadReceipt of an ordered home read
is sent after the AR handshake, as before.

An entry that waits for no CompAck can therefore retire, and its index can be
taken by a new request, while its read is outstanding at memory. The data of
that read still carries the old index as DBID. The requester uses this DBID
for nothing, because it sends no CompAck. An entry that waits for CompAck is
live until its data has left, so the DBID a requester receives for CompAck
always names a live entry. RespSepData and DataSepResp of one read carry the
same DBID.


Transactions
------------

The slice is the point of coherence and the point of serialization for every
line it owns. A transaction ends by updating the directory from what it
granted and from the snoop responses it received, so the directory is exact
between transactions. The rules below give, for every request and directory
state, the snoops sent, the messages exchanged with the requester and memory,
the state granted and the directory update. They are deterministic except
where a snoopee chooses among legal responses, and the outcome of each legal
choice is specified.

Terms
~~~~~

The directory keeps, for each line present, a sharer vector over the 16
clusters and one of three kinds:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Meaning
   * - clean-shared
     - One or more listed clusters hold the line in SC or have dropped it.
       Memory is current.
   * - shared-dirty
     - The owner holds SD and every other listed cluster holds SC or has
       dropped it. Memory may be stale.
   * - unique
     - Exactly one cluster is listed. It holds UC or UD, or has dropped a UC
       copy. The home cannot tell which, because UC may become UD without a
       message.

A line that is not in the directory is not present. The sharer vector may
list clusters that have dropped a clean copy, so a listed cluster may answer a
snoop in I.

For one request the following names are used. The requester is r. The others
are the listed clusters other than r. The holder h is the owner of a
shared-dirty line or the listed cluster of a unique line, when that cluster is
not r. The clean others are the others except h. A holder that is the
requester is treated as absent. A cluster never requests a line that it holds
dirty, so this case arises only when a unique holder has dropped a clean
copy. Every case of the grant tables below is one of these four:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Case
     - Directory seen by the request
   * - A
     - No holder and no clean others. The line is not present, or r is the
       only listed cluster.
   * - B
     - No holder, one or more clean others (clean-shared).
   * - C1
     - A holder and no clean others.
   * - C2
     - A holder and one or more clean others (shared-dirty only).

A state written as an opcode suffix gives the Resp field of that message, with
PD for PassDirty. For example SnpRespData_SC_PD is SnpRespData with state SC
and PassDirty set, and CompData_UD_PD has state UC and PassDirty set. DCT and
DMT stand for the bits of the entry's configuration snapshot.

Read paths
~~~~~~~~~~

The home reaches memory for a read in one of three ways.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Memory path
     - Messages
   * - home read
     - The home reads the line through its memory port (ReadNoSnp with
       ``return_nid`` = ``HomeNodeId``, or an AXI read) and sends the data to
       r itself.
   * - direct
     - ReadNoSnp to the subordinate with ``exp_read_receipt`` = 1 and
       ``return_resp`` = the granted state. The subordinate sends CompData to
       r and ReadReceipt to the home.
   * - direct separate
     - ReadNoSnpSep to the subordinate with ``exp_read_receipt`` = 1. The
       subordinate sends DataSepResp to r and ReadReceipt to the home. The
       home sends RespSepData.

Two memory paths are built from these, each for a granted state G.

The memory path M(G) is used when no snoop is outstanding. With DMT on, it is
the direct path, and the subordinate sends CompData_G. Otherwise the home reads
memory and sends CompData_G.

The parallel memory path S(G) is used when invalidating snoops go to clean
others and memory holds the data. The memory read is issued together with the
snoops. With DMT on, it is the direct separate path. The subordinate sends
DataSepResp_G, and the home sends RespSepData_G after the last snoop response.
Otherwise the home sends DataSepResp_G when the memory data has arrived and
RespSepData_G after the last snoop response, in either order. The requester's
copy becomes valid when it holds both messages.

A snooped path sends a data snoop to the holder and, where the table says so,
invalidating snoops to the clean others. Its outcome is given under Snoop
outcomes. Whenever the snoops of a read return neither a forward nor a full
line, the home reads memory by M(G) after the last snoop response, or by a
home read merged with partial data.

Grant table
~~~~~~~~~~~

ReadClean, ReadNotSharedDirty and ReadShared (the shared reads) always grant
SC, whatever the directory holds. A grant of UC when no other cluster is
listed would save a later upgrade, but it would make the granted state depend
on the sharer vector and add the unique kind, with its silent UD, to the most
frequent transaction. A cluster that then wants to write issues
MakeReadUnique, which moves no data. ReadPreferUnique is served exactly as
ReadUnique. The data snoop of a shared read is SnpClean, SnpNotSharedDirty or
SnpShared, and its forwarding form SnpCleanFwd, SnpNotSharedDirtyFwd or
SnpSharedFwd, matching the read.

.. list-table:: Allocating reads
   :header-rows: 1
   :widths: 22 10 10 30 28

   * - Request
     - Case
     - DCT
     - Snoops
     - Data and completion
   * - shared read
     - A, B
     - any
     - none
     - M(SC)
   * - shared read
     - C1, C2
     - on
     - forwarding snoop to h
     - forwarding outcome, G = SC
   * - shared read
     - C1, C2
     - off
     - data snoop to h
     - data snoop outcome, G = SC
   * - ReadUnique, ReadPreferUnique
     - A
     - any
     - none
     - M(UC)
   * - ReadUnique, ReadPreferUnique
     - B
     - any
     - SnpUnique to each clean other
     - S(UC)
   * - ReadUnique, ReadPreferUnique
     - C1
     - on
     - SnpUniqueFwd to h
     - forwarding outcome, G = UC
   * - ReadUnique, ReadPreferUnique
     - C1
     - off
     - SnpUnique to h
     - data snoop outcome, G = UC
   * - ReadUnique, ReadPreferUnique
     - C2
     - any
     - SnpUnique to h and to each clean other
     - data snoop outcome, G = UC, after the last response
   * - MakeReadUnique, r listed
     - any
     - any
     - SnpUnique to each other
     - Comp_UC after the last response, at once when there is none
   * - MakeReadUnique, r not listed
     - any
     - any
     - as ReadUnique
     - as ReadUnique

A unique grant is forwarded only when the holder is the only other listed
cluster (case C1). With clean others present, a forward would let the holder
pass UD to r while an invalidation is still on its way. The home therefore
collects the holder's data and sends CompData_UC itself once every snoop has
been answered.

MakeReadUnique is decided on the sharer vector. With r listed, r still holds
its SC or SD copy, because a cluster keeps that copy while its MakeReadUnique
is outstanding unless a snoop invalidates it, and an invalidating snoop or a
back-invalidation removes r from the vector. Comp_UC then moves r to UC, or to
UD when it held SD. With r no longer listed, a transaction ahead of it has
invalidated r's copy, and the request is served exactly as ReadUnique of the
same case, with data. The requester must accept CompData_UC, CompData_UD_PD,
RespSepData with DataSepResp, or Comp_UC.

.. list-table:: Non-allocating reads
   :header-rows: 1
   :widths: 30 10 10 25 25

   * - Request
     - Case
     - DCT
     - Snoops
     - Data and completion
   * - ReadNoSnp
     - any
     - any
     - none, no directory lookup
     - M(I)
   * - ReadOnce
     - A, B
     - any
     - none
     - M(I)
   * - ReadOnce
     - C1, C2
     - on
     - SnpOnceFwd to h
     - forwarding outcome, G = I
   * - ReadOnce
     - C1, C2
     - off
     - SnpOnce to h
     - data snoop outcome, G = I
   * - ReadOnceCleanInvalid, ReadOnceMakeInvalid
     - A
     - any
     - none
     - M(I)
   * - ReadOnceCleanInvalid, ReadOnceMakeInvalid
     - B
     - any
     - SnpUnique to each clean other
     - S(I)
   * - ReadOnceCleanInvalid, ReadOnceMakeInvalid
     - C1, C2
     - any
     - SnpUnique to h and to each clean other
     - data snoop outcome, G = I, after the last response

The non-allocating reads never add r to the directory. ReadOnceMakeInvalid is
served exactly as ReadOnceCleanInvalid, because the home never discards dirty
data on a read, so the holder's dirty data is written to memory. ReadNoSnp
reads memory without regard to cached copies and is coherent only for lines
that no cluster caches.

A ReadOnce served by a snoop is ordered at the holder's answer. It returns the
value the line had when the holder sent its snoop response, and a reference
model predicts it at that point. A holder that answers SnpOnce with SnpResp_UC
keeps its copy and may write it before the home's memory read returns, and
the ReadOnce then returns the value from before that write.

Snoop outcomes
~~~~~~~~~~~~~~

A forwarding snoop to h ends in one of four ways:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Response from h
     - Home action
   * - SnpRespFwded
     - h has sent CompData to r with state FwdState (SC for a shared read, UC
       or UD_PD for a unique read, I for ReadOnce). The home sends nothing
       more to r.
   * - SnpRespDataFwded
     - As SnpRespFwded. The data carries PassDirty and is written to memory.
   * - SnpResp_I
     - The forward failed and h holds nothing. The home serves r by M(G).
   * - SnpRespData_I_PD, SnpRespDataPtl_I_PD
     - The forward failed and h answered from its writeback buffer. The home
       sends CompData_G with the snoop data, merged into a home read of the
       line when it is partial, and writes the line to memory.

A data snoop (SnpClean, SnpNotSharedDirty, SnpShared, SnpOnce, or SnpUnique to
h) ends as follows once every snoop of the transaction has been answered:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Response from h
     - Home action
   * - SnpResp
     - The home serves r by M(G).
   * - SnpRespData
     - The home sends CompData_G with the snoop data. With PassDirty the data
       is also written to memory.
   * - SnpRespDataPtl
     - The home reads the line, merges the snoop bytes into it, sends
       CompData_G with the merged line and writes the merged line to memory.

In a merge, every byte enabled in the snoop data comes from the snoop and
every other byte from memory, whatever the order in which the two arrive.
Invalidating snoops to clean others return SnpResp_I and carry no data that
the home uses.

Dirty data that reaches the home is written to memory, except under
MakeInvalid and for a WriteBack whose writer is no longer listed. Data the
home sends is always CompData, DataSepResp or RespSepData with state SC, UC or
I and PassDirty clear. Only a holder passes dirty ownership to a requester, by
CompData_UD_PD on SnpUniqueFwd.

Writes, evictions and cache maintenance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Request
     - Snoops
     - Messages and directory update
   * - WriteBackFull, WriteBackPtl
     - none
     - CompDBIDResp when head, then CopyBackWrData from the writer. When the
       writer is listed as owner or unique holder, its data is written to
       memory with its byte enables. Otherwise the data is dropped. The writer
       is removed from the directory in both cases.
   * - Evict
     - none
     - Comp when head. The writer is removed from the directory if listed.
   * - WriteUniqueFull, WriteUniquePtl
     - SnpCleanInvalid to every listed cluster other than r
     - CompDBIDResp after the last snoop response, at once when there is none,
       then NonCopyBackWrData. The write data is placed over any snoop data,
       and the result is written to memory with the union of their byte
       enables. The line leaves the directory.
   * - WriteNoSnpFull, WriteNoSnpPtl
     - none, no directory lookup
     - CompDBIDResp when head, then NonCopyBackWrData, written to memory with
       its byte enables.
   * - CleanShared
     - SnpCleanShared to h
     - Comp after the last snoop response and after any dirty data has been
       sent to memory. Comp carries the requester's state in the directory
       after the update (I, SC, or UC for a unique line). The directory
       follows the snoop response.
   * - CleanInvalid
     - SnpCleanInvalid to every listed cluster other than r
     - Comp after the last snoop response and after any dirty data has been
       sent to memory. The line leaves the directory.
   * - MakeInvalid
     - SnpMakeInvalid to every listed cluster other than r
     - Comp after the last snoop response. Snoop data is discarded. The line
       leaves the directory.

A memory write may enable bytes that hold the value memory already has. This
happens when a full snoop data response (``be`` all ones) from a line with only
some bytes dirty, or clean snoop data under WriteUnique, is written back. Dirty
partial snoop data that is not returned to a requester (under CleanShared,
CleanInvalid, MakeReadUnique and back-invalidation) is written to memory as a
partial write under its own byte enables, without a home read. A write whose
byte enables are all ones may still be sent as WriteNoSnpPtl.

A WriteBack whose writer is no longer listed has lost a race with a snoop that
took the dirty line from the writeback buffer, so the dropped data is never
newer than memory. The writer sends CopyBackWrData with Resp I in that case,
and with UD_PD or SD_PD otherwise. The home decides on the directory alone and
ignores the Resp field and the bytes of a dropped writeback.

CleanShared takes effect when the holder answers SnpCleanShared, as a ReadOnce
takes effect at the answer of its snoop. A holder that keeps UC may write the
line again before the home sends Comp, so memory at Comp holds the line as it
was at the holder's answer, not necessarily its latest value.

CompAck
~~~~~~~

Every allocating read (ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique,
ReadPreferUnique, MakeReadUnique) must set ``exp_comp_ack``, and the home
waits for CompAck after it whatever the bit says. A non-allocating read may set
``exp_comp_ack``, and the home waits for CompAck exactly when it is set.
Writes, Evict and cache maintenance requests must clear it, and the home does
not wait for CompAck after them. An error completion is a different case. The
home waits for CompAck after it only when ``exp_comp_ack`` is set, whatever the
opcode.

The requester sends CompAck once it holds the completion and all data, which
is CompData, both RespSepData and DataSepResp, or Comp. CompAck carries the
DBID received as its TxnID and goes to ``HomeNodeId``, the ``home_nid`` of
CompData and DataSepResp and the ``src_id`` of Comp and RespSepData.

The entry accepts CompAck at any time after it is allocated. Forwarded and DMT
data reach the requester without passing the home, so CompAck can arrive
before or after SnpRespFwded, SnpRespDataFwded or the subordinate's
ReadReceipt, and the entry accepts either order. The directory update is made
once the snoop responses are complete, whether CompAck has arrived or not.
Because the next transaction on the line starts only after CompAck, no snoop
can overtake the data that completes an allocating read.

ReadReceipt
~~~~~~~~~~~

Only the non-allocating reads (ReadNoSnp, ReadOnce, ReadOnceCleanInvalid,
ReadOnceMakeInvalid) may carry an Order other than 00, which makes them
ordered reads. The order field of every other request must be 00 and is
ignored. For an ordered read the home sends exactly one ReadReceipt, and only
when the read is head of its line and the value it returns is fixed:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Data source of the read
     - ReadReceipt is sent when
   * - forward or snoop data
     - the response of the snoop to h has arrived
   * - home read
     - the memory port has issued the read (SN TXREQ flit or AXI AR
       handshake)
   * - direct or direct separate
     - the subordinate's ReadReceipt has arrived

When the snoop to h returns no usable data, the data source is the memory path
that follows it. The memory port issues the ordered reads of one requester in
their acceptance order. Reads without Order are not ordered with each other or
with ordered reads.

The rule keeps a requester's ordered reads in order across lines. Without it,
an I/O requester's ordered read of flag X that waits behind cluster P's
ReadUnique of X would get its receipt at once, and its next ordered read of Y
could return the old value while P still holds Y dirty. P then updates Y and
X, and the read of X returns the new flag.

Directory update
~~~~~~~~~~~~~~~~

When a transaction ends, the home computes each cluster's state from what it
received:

- r holds the state it was granted, which is the state of the home's
  completion, or FwdState of SnpRespFwded or SnpRespDataFwded. After a
  non-allocating read, CleanShared or an error completion, r keeps its
  previous entry. After a WriteBack, Evict, WriteUnique, CleanInvalid or
  MakeInvalid, r is removed.
- A snooped cluster holds the state in the Resp field of its response (I, SC,
  SD, or UC for unique). PassDirty does not change it.
- Every other listed cluster keeps its entry.

The sharer vector is the set of clusters whose state is not I. The kind is
unique when one cluster holds UC or UD (that cluster is the only one listed),
otherwise shared-dirty with that cluster as owner when one cluster holds SD,
otherwise clean-shared when any cluster is listed. With no cluster listed the
line leaves the directory. An allocating read that missed is given a way at
lookup, with r as provisional sharer, and the final update writes the
computed state there.

Retirement
~~~~~~~~~~

An entry retires when all of the following hold:

- It has sent its last message.
- Every message it expects has arrived. These are every snoop response, the
  write data for the DBID it gave even when that data will be dropped, the
  subordinate's ReadReceipt on the direct paths, and CompAck where the home
  waits for it.
- The data of its memory writes has been sent (see Memory ordering).
- Its directory update is written.

The next entry of the line then becomes head. A direct read without CompAck
therefore retires at the subordinate's ReadReceipt, and a non-allocating read
served by the home may retire before its data reaches the requester. On axi
the data of a home read returned by the memory port is not a condition of
retirement (see Home read return on axi). On dmt, and for a home read merged
with partial snoop data, the entry waits until both beats of its data have
left on TXDAT.

Back-invalidation
~~~~~~~~~~~~~~~~~

A victim BI sends SnpCleanInvalid to every cluster listed in the directory
state it carries and writes dirty data from the responses to memory. It sends
nothing to any requester, and its line is no longer in the filter. Walker BIs
are described under Reconfiguration.

Snoopee behaviour
~~~~~~~~~~~~~~~~~

A cluster answers every snoop from its state at the time the snoop arrives,
without waiting for its own outstanding requests. A line whose WriteBack is
outstanding is held only in the writeback buffer, and the buffer answers every
snoop with its data. The line is then gone from the cluster, and its
CopyBackWrData is sent with Resp I. A line whose Evict is outstanding is in I.
Forwarding snoops are sent only to a holder, never to a clean sharer.

The home accepts every response in the table. The response marked with an
asterisk is the one the behavioural cache model of the testbench gives, which
returns data only when its copy is dirty. A forwarding snoop that succeeds has
also sent CompData to r with the state shown in the first column.

.. list-table::
   :header-rows: 1
   :widths: 16 12 16 20 20 20 16

   * - Snoop
     - I
     - SC
     - UC
     - UD
     - SD
     - Writeback buffer
   * - SnpClean, SnpNotSharedDirty, SnpShared
     - SnpResp_I*
     - SnpResp_SC*, SnpResp_I
     - SnpResp_SC*, SnpResp_I, SnpRespData_SC, SnpRespData_I
     - SnpRespData_SC_PD*, SnpRespData_I_PD, SnpRespData_SD
     - SnpRespData_SC_PD*, SnpRespData_I_PD, SnpRespData_SD
     - data*
   * - SnpCleanFwd, SnpNotSharedDirtyFwd, SnpSharedFwd (CompData_SC to r)
     - SnpResp_I*
     - not sent
     - SnpRespFwded_SC*, SnpRespFwded_I
     - SnpRespFwded_SD*, SnpRespDataFwded_SC_PD, SnpRespDataFwded_I_PD
     - SnpRespFwded_SD*, SnpRespDataFwded_SC_PD, SnpRespDataFwded_I_PD
     - data*
   * - SnpUnique
     - SnpResp_I*
     - SnpResp_I*
     - SnpResp_I*, SnpRespData_I
     - SnpRespData_I_PD*
     - SnpRespData_I_PD*
     - data*
   * - SnpUniqueFwd
     - SnpResp_I*
     - not sent
     - SnpRespFwded_I with CompData_UC*
     - SnpRespFwded_I with CompData_UD_PD*, SnpRespDataFwded_I_PD with
       CompData_UC
     - SnpRespFwded_I with CompData_UD_PD*, SnpRespDataFwded_I_PD with
       CompData_UC
     - data*
   * - SnpOnce
     - SnpResp_I*
     - SnpResp_SC*, SnpResp_I
     - SnpResp_UC*, SnpResp_I, SnpRespData_UC, SnpRespData_I
     - SnpRespData_UC*, SnpRespData_I_PD
     - SnpRespData_SD*, SnpRespData_I_PD
     - data*
   * - SnpOnceFwd (CompData_I to r)
     - SnpResp_I*
     - not sent
     - SnpRespFwded_UC*, SnpRespFwded_I
     - SnpRespFwded_UC*, SnpRespDataFwded_I_PD
     - SnpRespFwded_SD*, SnpRespDataFwded_I_PD
     - data*
   * - SnpCleanShared
     - SnpResp_I*
     - SnpResp_SC*, SnpResp_I
     - SnpResp_UC*, SnpResp_I
     - SnpRespData_UC_PD*, SnpRespData_SC_PD, SnpRespData_I_PD
     - SnpRespData_SC_PD*, SnpRespData_I_PD
     - data*
   * - SnpCleanInvalid
     - SnpResp_I*
     - SnpResp_I*
     - SnpResp_I*, SnpRespData_I
     - SnpRespData_I_PD*
     - SnpRespData_I_PD*
     - data*
   * - SnpMakeInvalid
     - SnpResp_I*
     - SnpResp_I*
     - SnpResp_I*
     - SnpResp_I*
     - SnpResp_I*
     - data*, SnpResp_I

In the last column, data is SnpRespData_I_PD, or SnpRespDataPtl_I_PD with the
dirty bytes after WriteBackPtl. A partial data response carries a byte enable
that covers every byte that differs from memory. A full data response has
``be`` all ones.

A forwarded CompData carries ``tgt_id`` = the snoop's ``fwd_nid``, ``txn_id``
= its ``fwd_txn_id``, ``home_nid`` = its ``src_id``, ``dbid`` = its
``txn_id`` and Resp = the forwarded state.

Requester rules
~~~~~~~~~~~~~~~

The home relies on these rules. The behavioural models of the testbench keep
them, and the testbench checks each with an assertion at the request port of
the requester that breaks it.

- A cluster has at most one outstanding request per line.
- A cluster sends no other request for a line until its Evict or WriteBack of
  that line has completed, also while the Evict or WriteBack waits for a
  resend after RetryAck and after a snoop that crossed it. An Evict has
  completed when its Comp has arrived, and a WriteBack when its CompDBIDResp
  has arrived and its CopyBackWrData has been sent. Otherwise a retried Evict
  could be accepted after a later ReadShared from the same cluster and remove
  a valid sharer.
- A cluster may drop an SC or UC line and may turn UC into UD without telling
  the home. It never drops SD or UD without a WriteBack, and it makes no other
  change without a request.
- WriteBackFull and WriteBackPtl are sent from SD or UD, and Evict from SC or
  UC. WriteBackPtl carries every dirty byte.
- An allocating read other than MakeReadUnique, and WriteUnique, CleanInvalid
  and MakeInvalid, are sent for a line held in I. MakeReadUnique is sent from
  SC or SD, and CleanShared from I, SC or UC.
- While MakeReadUnique is outstanding, the cluster keeps its copy unless a
  snoop invalidates it.
- A requester sends its next ordered read only after it has received the
  ReadReceipt of the previous one.
- A requester does not reuse a TxnID until it has received or sent the last
  message of the transaction that used it.


Configuration snapshot
----------------------

When a request is accepted, the configuration that applies to its requester is
copied into its tracker entry. The transaction then uses the copy and never
reads the live registers again, so it never sees a mix of old and new values.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Copied from
   * - DCT enable
     - The requester's bit of ``RHN_DCT_EN``.
   * - DMT enable
     - The requester's bit of ``RHN_DMT_EN``, which is 0 on ``rhn_top_axi``.
   * - Membership
     - The requester's bit of ``RHN_DOMAIN_MEMBER`` (clusters). Always set for
       I/O requesters.
   * - Way-enable mask
     - The inverse of ``RHN_SF_WAY_DISABLE``, 16 bits, used for victim choice.

A request accepted in the cycle an APB write to one of these registers
completes, or earlier, takes the old value. A request accepted in a later cycle
takes the new value. Victim and walker BIs take no snapshot. Resends take the
snapshot at their own acceptance, not at the first send.

The acceptance cycle is visible at the request port through the RXREQ credit.
A request that leaves the RXREQ buffer in cycle *a*, accepted or retried,
has its credit returned on ``rxreq_crd_o`` in cycle *a* + 2. A request whose
credit returns in the second cycle after the completing cycle of such a write
therefore takes the old value, and one whose credit returns a cycle later
takes the new value.


Reconfiguration
---------------

Domain exit
~~~~~~~~~~~

Firmware removes cluster *n* by setting bit *n* of ``RHN_DOMAIN_EXIT`` and then
polls ``RHN_DOMAIN_STATUS`` until bit *n* clears. The exit runs as follows.

1. In the cycle after the write, the membership bit of cluster *n* clears and
   bit *n* of ``RHN_DOMAIN_STATUS`` sets. From then on, an allocating read or
   MakeReadUnique from cluster *n* gets an error completion (see Errors). Its
   WriteBacks, Evicts, non-allocating reads, writes and cache maintenance are
   served as usual.
2. The walker drains. It waits until every entry allocated in or before the
   cycle of the write has retired, so no older transaction can add cluster *n*
   to the filter behind the walk.
3. The walker reads one set every two cycles, from set 0 to set
   ``NumSets`` − 1 (2,048 cycles at full size), and creates one walker BI for
   every valid way that lists an exiting cluster of the walk as sharer or
   owner. The targets of the BI are the clusters whose exit the walk handles.
   A walker BI takes an entry from the walker pool. When the pool is empty,
   the walk stops until an entry returns to it.
4. A walker BI joins the order of its line like any entry. When it becomes
   head it looks the line up again. It sends SnpCleanInvalid to every target
   that the filter still lists, writes dirty data from the responses to memory
   and removes those clusters from the filter entry, which leaves the filter
   when no cluster is left. If the line is not present or lists none of the
   targets, the BI retires without a message.
5. When the last set has been read and every walker BI it found has been
   allocated, the walker records every BI entry live at that cycle, walker BIs
   and victim BIs alike, because a victim BI may also snoop cluster *n*. Bit
   *n* of ``RHN_DOMAIN_STATUS`` clears once all of them have retired.

Way disable
~~~~~~~~~~~

Setting bits of ``RHN_SF_WAY_DISABLE`` takes filter ways out of use. Requests
accepted after the write never choose a disabled way. A line already in a
disabled way still hits until its walker BI has removed it. The sequence is
that of a domain exit from step 2, and the way's bit of ``RHN_SF_WAY_STATUS``
takes the place of the cluster's status bit. The walker creates a walker BI
for every valid line in a disabled way, with every cluster as target. A line
in a disabled way that also lists an exiting cluster gets this one BI. When
the BI becomes head it looks the line up again. If the line is present, in
whatever way, the BI sends SnpCleanInvalid to every cluster the filter lists,
writes dirty data to memory and removes the line from the filter. Otherwise it
retires without a message.

Changes during a walk
~~~~~~~~~~~~~~~~~~~~~

Only one walk runs at a time. Exit bits and disable bits always take effect on
membership and victim choice at once, as above. A change written while the
walker is still draining joins the coming walk, and the drain is extended to
every entry allocated in or before the cycle of that write. A change written
after the drain has ended is queued. Every change queued during one walk is
collected and handled by the next walk, which starts with its own drain. The
status bits of the collected clusters and ways clear at the end of that
walk.

Re-enable
~~~~~~~~~

A cluster rejoins the domain when firmware sets its bit of
``RHN_DOMAIN_MEMBER`` again. The write has no effect while the cluster's
``RHN_DOMAIN_STATUS`` bit is still set. Allocating reads from the cluster
accepted after that write are served normally.

Clearing a bit of ``RHN_SF_WAY_DISABLE`` returns the way to victim choice for
requests accepted after the write, without a walk. If the way is enabled again
before the walk that handles it has started reading sets, its bit of
``RHN_SF_WAY_STATUS`` clears at once and the walk leaves the way out. When
the re-enabled ways leave a walk with no cluster and no way to handle, the
walk does not run and ``RHN_IRQ_STATUS``.RECONF_DONE does not set. A walk that
is already reading sets keeps the masks it started with, so it may still
back-invalidate lines of a way that has just been enabled again.


Quiesce and idle
----------------

While ``RHN_QUIESCE`` is set, every request with ``allow_retry`` = 1 is
retried, erroneous ones included except protocol errors (see Error table), and
no PCrdGrant is sent. A resend that holds a reservation is still accepted.
Transactions already accepted, victim BIs and a walk in progress continue.
When ``RHN_QUIESCE`` clears, grants resume in FIFO order.

The slice reports idle in ``RHN_STATUS`` when all of the following hold:

- No tracker entry is live.
- No PCrdGrant reservation is outstanding.
- The walker is idle, with no drain, walk or queued change.
- Every outbound queue is empty, on TXSNP, both TXRSP lanes, TXDAT and the
  memory port, including flits that wait for credits.
- No memory access is pending (see Memory ordering), no read slot is in use
  and the read data queue is empty.

An entry retires a few cycles after its last message, and entries retire one
a cycle, so idle follows the traffic with a delay. When no walk is in
progress and the slice holds a credit on every outbound channel, IDLE is set
at most ``NumEntries`` + 32 cycles after the last flit of the last transaction
crosses a port of the slice. Software polls IDLE.

Requesters that are owed credits do not prevent idle, because they hold no
state in the slice until they are granted. When a request that arrives while
idle is reported is retried, idle drops while its RetryAck waits to be sent.
When idle is reported under quiesce, no memory access of the slice
is outstanding and the slice can be reset without losing a write.


Reset
-----

``rst_ni`` asserts the reset asynchronously. Its release is synchronized with
two flip-flops, so the logic leaves reset two clock edges after ``rst_ni``
rises. While in reset, the slice drives every valid, credit and link-up
output, ``pready_o``, ``pslverr_o``, ``irq_o``, ``m_axi_bready`` and
``m_axi_rready`` low, so no port accepts a transfer while the logic behind it
is in reset. ``rn_link_up_o`` and ``sn_link_up_o`` rise within four cycles
after ``rst_ni`` rises. Registers take the reset values of the Register map.

After reset the filter is cleared, all four banks in parallel, one set per bank
a cycle, which takes ``NumSets`` / 4 cycles (256 at full size). No RXREQ credit
is given before the clear is done. Credits on the other channels do not wait
for the clear, and the APB port works during it.

A reset of the slice loses the directory. After it, the filter lists no cached
copy, a cached copy is never snooped, and a WriteBack from a cluster finds its
writer unlisted and its data is dropped. The clusters must therefore be reset
with the slice, or their copies of the slice's lines must be written back and
invalidated before the slice is reset.

Reset in mid-traffic
~~~~~~~~~~~~~~~~~~~~

A reset while transactions are in flight ends them all. Nothing is sent for
them afterwards.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Port
     - Effect
   * - Requester side
     - The link goes down and both sides discard their credits. Flits in the
       slice's buffers and queues are lost. Requesters waiting for a
       completion, a PCrdGrant or a ReadReceipt never get it, so they are
       reset with the slice. A response or data flit that still arrives for a
       transaction from before the reset finds a free entry (see Error
       table).
   * - Subordinate (dmt)
     - The link goes down. The subordinate discards every response it owes
       the slice and sends nothing until the link is up again. A write it
       has already accepted may or may not reach memory. DMT data already on
       its way to a requester is delivered by the fabric.
   * - AXI (axi)
     - AXI cannot cancel an accepted transaction, so the memory controller's
       AXI port is reset with the slice whenever AXI transactions are
       outstanding. A write in flight may or may not reach memory. A home
       read whose entry has retired lives only in its read slot, which the
       reset frees, so its requester gets no data. An R beat that still
       arrives after the reset finds a free read slot (see Error table).
       After quiesce and idle no AXI transaction is outstanding, and the
       slice can be reset alone.
   * - APB
     - A transfer in progress when the reset asserts completes after the
       reset ends, against the reset values.

Access in the first cycle after reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An APB transfer whose setup phase is in the first cycle after ``rst_ni``
rises completes normally. ``pready_o`` stays low until the logic has left
reset, so the transfer takes wait states, and a read returns the reset value.

On RXREQ, the link of the slice is still down in that cycle and no credit has
been given. A flit offered there breaks the link protocol, is ignored and
causes no response. The first request is accepted normally once the link is
up, the filter clear is done and the requester holds a credit.


Errors
------

Erroneous requests
~~~~~~~~~~~~~~~~~~

A request with an error takes a tracker entry and joins the order of its line
like any request. Apart from the protocol errors in the last row of the table
below, it is retried under the same rules as other requests. It is answered
with an error completion and does nothing else. It sends no snoop, makes no
memory access and no filter change, and sends no data, so the requester keeps
whatever copy it held. The error completion is a ReadReceipt first if the
request is an ordered read, then one Comp on lane 0 with RespErr = NDERR,
Resp = I and DBID = the entry index. A write or WriteBack with an error gets
this Comp instead of CompDBIDResp, and its requester sends no data. Whether the
entry waits for CompAck is given under CompAck.

When a request has several errors, the first in the table below is reported.
A request with a protocol error is handled as the last row says even when an
earlier row gives its code.

Error table
~~~~~~~~~~~

Every error is logged with a code, a node, a TxnID and an entry index as in
this table. Requester TxnIDs and entry indices are those of the flit or entry
named.

.. list-table::
   :header-rows: 1
   :widths: 24 32 22 22

   * - Case
     - Response
     - Code
     - Node, TxnID, entry
   * - Request with PA[8:6] other than ``SliceId``
     - Error completion.
     - ``ErrWrongSlice`` (1)
     - requester, its TxnID, entry
   * - Request with an unsupported opcode
     - Error completion.
     - ``ErrOpcode`` (2)
     - requester, its TxnID, entry
   * - Allocating read or MakeReadUnique from an I/O requester
     - Error completion.
     - ``ErrIoAllocating`` (3)
     - requester, its TxnID, entry
   * - Allocating read or MakeReadUnique from a cluster whose membership bit
       is clear
     - Error completion.
     - ``ErrNonMember`` (4)
     - requester, its TxnID, entry
   * - RXRSP flit whose TxnID names a free entry or is ``NumEntries`` or above
     - Dropped.
     - ``ErrFreeEntryRsp`` (5)
     - sender, flit TxnID, TxnID[5:0]
   * - RXDAT flit whose TxnID names a free entry or is ``NumEntries`` or above
     - Dropped.
     - ``ErrFreeEntryDat`` (6)
     - sender, flit TxnID, TxnID[5:0]
   * - RXRSP flit for a live entry that does not expect it (a CompAck the
       entry does not wait for or a second one, a snoop response from a
       cluster not snooped or a second one), or an SN RXRSP flit whose TxnID
       names no outstanding memory access
     - Dropped. The entry goes on as if it had not arrived.
     - ``ErrUnexpectedRsp`` (7)
     - sender, flit TxnID, entry. For an SN RXRSP flit the entry logged is
       TxnID[5:0].
   * - RXDAT flit for a live entry that does not expect it (write data
       without CompDBIDResp, snoop data without a snoop, a third beat), or an
       SN RXDAT flit for no outstanding home read
     - Dropped. The entry goes on as if it had not arrived. The line data
       that entry later sends or writes is undefined.
     - ``ErrUnexpectedDat`` (8)
     - sender, flit TxnID, entry. For an SN RXDAT flit the entry logged is
       TxnID[5:0].
   * - AXI R beat whose RID is 64 or above or names a read slot that is free
       or whose read has not had its AR handshake
     - Dropped. It breaks the AXI protocol, and an assertion of the RTL
       flags it.
     - ``ErrUnexpectedDat`` (8)
     - 0, RID, RID[5:0]
   * - AXI B response whose BID is ``WriteSlots`` or above or names a write
       slot with no write outstanding or with W beats still to send
     - Dropped. It breaks the AXI protocol.
     - ``ErrUnexpectedRsp`` (7)
     - 0, 128 + BID, BID[5:0]
   * - Memory read error on a home read on dmt (SN CompData with RespErr DERR
       or NDERR)
     - Both beats of the requester's data carry RespErr = DERR, also when
       only one SN beat had the error. Dirty snoop data of the transaction
       still reaches memory.
     - ``ErrMemRead`` (9)
     - memory, read TxnID, entry
   * - Memory read error on a home read on axi (RRESP SLVERR or DECERR),
       logged for each such beat
     - The requester's data carries RespErr = DERR as given under Home read
       return on axi, also when the entry has retired. A merged read sends
       DERR on both beats. Dirty snoop data of the transaction still
       reaches memory.
     - ``ErrMemRead`` (9)
     - requester, its TxnID, read slot
   * - Memory read error on a DMT read
     - The subordinate sends DERR to the requester directly. The home sees
       no data. It logs the error only if the subordinate's ReadReceipt
       carries RespErr DERR or NDERR.
     - ``ErrMemRead`` (9)
     - memory, read TxnID, entry
   * - Memory write error (SN Comp with RespErr DERR or NDERR, AXI BRESP
       SLVERR or DECERR)
     - None to the requester, whose completion does not wait for memory.
     - ``ErrMemWrite`` (10)
     - memory, write TxnID, entry that issued the write
   * - Snoop response or snoop data flit with RespErr DERR or NDERR
     - Data from that snoop that reaches the requester carries DERR. Dirty
       data still reaches memory.
     - ``ErrSnoopData`` (11)
     - snoopee, flit TxnID, entry
   * - Protocol error: a resend (``allow_retry`` = 0) from a requester with
       no reservation, or a request whose ``src_id`` is above 19
     - Never retried. It waits until a general entry is free, takes it even
       while ``RHN_QUIESCE`` is set, and gets an error completion.
     - ``ErrReqProtocol`` (12)
     - sender, its TxnID, entry

In the last column, memory stands for ``SubordinateNodeId`` on dmt and 0 on
axi, a read TxnID is the entry index and a write TxnID is 128 + write slot.
On axi a memory read error is logged from the return record, because the
entry may have retired and its index may name another transaction by the
time firmware reads the log. The code ``ErrMemRead`` on ``rhn_top_axi``
therefore always means that ENTRY holds a read slot.
A protocol error is neither retried, because the protocol forbids a RetryAck
to a resend, nor held back, because the resends queued behind it on RXREQ
need their reserved entries.

Error log
~~~~~~~~~

The error log is sticky. It records the code, node, TxnID and entry of the
first error after it was last cleared and keeps them until firmware clears it.
A later error, or a second error in the same cycle, leaves the recorded details
unchanged and sets the overflow bit. Each flit is checked on its own, so a data
message with an error on both beats sets the overflow bit. Of errors reported in the same cycle, the
one from the request path (``rhn_ingress``) is recorded, then in turn that of
the flow engines, the snoop unit and the memory port. An unexpected response
and an unexpected data flit for one transaction in the same cycle may be
reported by different units, depending on what the entry waits for, so either
of them can be recorded. An error that arrives in
the cycle of a clear is recorded as the first error after it. The registers
are ``RHN_ERR_STATUS`` and ``RHN_ERR_INFO``.

The tests inject the errors above and check the response and the log, except
for the cases listed under Weaknesses in Known issues. The testbench treats
any error it did not inject as a failure.


Requests meeting on one address or resource
-------------------------------------------

The table gives the outcome wherever two requests, or a request and another
operation of the slice, meet on one line, one entry or one resource. Where the
rule is given in another section, the row names it.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Meeting
     - Outcome
   * - Two or more requests to one line, including requests accepted in
       consecutive cycles
     - Served one at a time in acceptance order. Each starts only when the
       one before has retired and sees the directory and memory it left (see
       Ordering).
   * - Requests to different lines, from one or several requesters
     - Order free, apart from ordered reads (see ReadReceipt).
   * - Request and the victim BI of its line
     - A line with a live transaction is never taken as victim. A request to
       the line accepted up to the cycle before the victim BI would be
       allocated makes the allocation replay (see Victim BIs and the
       reserve). No request is accepted in the cycle a victim BI is
       allocated. A request accepted later waits behind the BI and then
       misses in the filter.
   * - Request and a walker BI of its line
     - Served in allocation order. The BI looks the line up again when it
       becomes head, so it acts on the sharers that earlier transactions left
       (see Reconfiguration).
   * - Victim BI and walker BI of one line
     - Served in allocation order. A line with a live walker BI is never
       taken as victim, so the victim BI comes first. The walker BI then finds
       the line gone and retires without a snoop, unless a request between
       the two has allocated the line again.
   * - Two allocating misses in one filter set, in any cycles
     - Handled in the order their allocations reach the bank. The second sees
       the set as the first wrote it and never takes the same way.
   * - Allocations in two banks that each take a victim in the same cycle
     - One victim is taken and the other allocation is replayed (see Victim
       BIs and the reserve).
   * - Replayed allocations and the victim reserve
     - No entry is held during a replay, so replays cannot exhaust the
       reserve.
   * - WriteBack and a snoop to the same line (crossing)
     - The writeback buffer answers the snoop with data, and the cluster goes
       to I (see Snoopee behaviour). The WriteBack, served later, finds its
       writer unlisted, gets CompDBIDResp, and its data is taken and dropped.
   * - Evict and a snoop to the same line (crossing)
     - The cluster answers SnpResp_I. The Evict then gets Comp and changes
       nothing.
   * - Forwarding snoop and a holder that dropped its UC copy
     - SnpResp_I. The forward failed, and r is served by M(G).
   * - Snoop and the snoopee's own outstanding request to the line
     - Answered from the state the cluster holds when the snoop arrives, which
       is I for an allocating read other than MakeReadUnique.
   * - MakeReadUnique and an earlier invalidating snoop or back-invalidation
     - r is no longer listed and is served as ReadUnique, with data.
   * - Evict or WriteBack and a later request from the same cluster to the
       line
     - Not allowed (see Requester rules).
   * - CompData, RespSepData, DataSepResp and ReadReceipt of one read
     - They can reach the requester in any order.
   * - CompAck and SnpRespFwded, SnpRespDataFwded or the subordinate's
       ReadReceipt
     - Any order (see CompAck).
   * - Snoop and the data of an allocating read
     - Cannot meet (see CompAck).
   * - WriteNoSnp or ReadNoSnp and cached copies of the line
     - The copies are not snooped and the directory is not looked up.
   * - Partial snoop data and memory data of one line
     - Snoop bytes over memory bytes, whatever the order of arrival (see
       Snoop outcomes).
   * - Write data and dirty snoop data of a WriteUnique
     - Write bytes over snoop bytes, written to memory with the union of
       their byte enables.
   * - Two memory writes to one line
     - The second is issued only after the first's completion, so memory
       takes them in home order.
   * - Memory read and a pending memory write to the line
     - The read is issued after the write's completion and returns the
       written data.
   * - Memory read or write and a pending DMT read of the line
     - The access is issued after the DMT read's ReadReceipt, so the DMT read
       never returns data written after it.
   * - Memory read or write and a pending home read of the line (axi)
     - The access is issued after the second R beat of the home read has
       left the port, also when the entry of that read has retired, so the
       read never returns data written after it.
   * - A new request and a retired entry whose home read is outstanding
       (axi)
     - The request can take the same entry index. Its messages and the data
       of the old read are told apart by the requester's TxnID, and the
       old read's data keeps its own ARID (see Home read return on axi).
   * - Data buffer and memory port data on TXDAT (axi)
     - Alternate beat by beat when both are ready (see Home read return on
       axi).
   * - Memory accesses to different lines
     - Not held. Their order at memory is free.
   * - Memory write and a write-slot TxnID still in use
     - Cannot happen. A slot is freed only at its write's completion (see
       TxnIDs and DBIDs).
   * - Accept and PCrdGrant competing for the last free general entry
     - The choice is the slice's. The testbench takes the accept and retry
       decisions as observed and checks them against the rules of Tracker
       allocation, retry and credit grants.
   * - PCrdGrant and quiesce
     - A grant sent before ``RHN_QUIESCE`` is set keeps its reservation, and
       its resend is accepted under quiesce (see Quiesce and idle).
   * - APB write to a snapshot register and a request
     - Decided by the cycle of acceptance (see Configuration snapshot).
   * - Domain exit and a request from the exiting cluster
     - Decided by the cycle of acceptance. A request accepted in the cycle of
       the exit write or earlier is served with the old membership, the drain
       waits for it, and the walk then removes the cluster from what it
       added. An allocating read or MakeReadUnique accepted later gets an
       error completion. A ReadUnique in flight in the fabric at the write is
       in this second group.
   * - Domain exit and a victim BI that snoops the exiting cluster
     - The exit waits for the victim BI (see Domain exit, step 5).
   * - Way disable and an allocation
     - A request accepted in the cycle of the write or earlier may still
       allocate into the disabled way. The drain waits for it, and the walk
       then removes the line. A request accepted later never allocates into
       a disabled way.
   * - Way re-enable and the walk that disables it
     - See Re-enable.
   * - Second reconfiguration during a walk
     - Membership and victim choice change at once. The walk for it is
       queued and runs after the current one (see Changes during a walk).
   * - Two errors in one cycle, or an error and a clear of the log
     - See Error log.
   * - Reset and traffic in flight
     - See Reset in mid-traffic.
   * - Request or APB access in the first cycle after reset
     - See Access in the first cycle after reset.


Register map
------------

The registers are reached through the APB4 port on the core clock. The
address is a 12-bit byte address and every register is 32 bits wide at a
word-aligned offset. A transfer takes one setup cycle and two access cycles,
because the port inputs are registered (see Port timing). ``pready_o`` is low
in the first access cycle and high in the second. Read data and the error
response are decided in the first access cycle, and a write takes effect at
the end of the second. Status fields therefore show the state of the slice one
cycle before the completing access cycle.

Writes honour ``pstrb_i`` per byte lane, and a lane whose strobe is low leaves
the bits of that lane unchanged. Bits not listed in a register read as 0 and
ignore writes. A write to a read-only register is ignored and completes
without error. An access to an offset that is not listed below, or that is not
a multiple of 4, completes with ``pslverr_o`` high, returns 0 and changes
nothing. The only other access refused with ``pslverr_o`` is given under
``RHN_SF_WAY_DISABLE``.

The access types are:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Access
     - Meaning
   * - RO
     - Read-only.
   * - RW
     - Read and write.
   * - W1S
     - Writing 1 sets the bit, writing 0 has no effect.
   * - W1C
     - Writing 1 clears the bit, writing 0 has no effect.
   * - WO
     - Write-only, reads as 0.

.. list-table:: Registers
   :header-rows: 1
   :widths: 10 26 10 14 40

   * - Offset
     - Name
     - Access
     - Reset
     - Function
   * - 0x000
     - ``RHN_ID``
     - RO
     - see register
     - Version and build parameters
   * - 0x004
     - ``RHN_STATUS``
     - RO
     - 0x0000_0000
     - Idle, walker state, live entries
   * - 0x008
     - ``RHN_QUIESCE``
     - RW
     - 0x0000_0000
     - Stop new allocation
   * - 0x010
     - ``RHN_DCT_EN``
     - RW
     - 0x000F_FFFF
     - Direct cache transfer per requester
   * - 0x014
     - ``RHN_DMT_EN``
     - RW
     - 0x000F_FFFF (dmt), 0 (axi)
     - Direct memory transfer per requester
   * - 0x020
     - ``RHN_DOMAIN_MEMBER``
     - W1S
     - 0x0000_FFFF
     - Snoop domain membership per cluster
   * - 0x024
     - ``RHN_DOMAIN_EXIT``
     - WO
     - 0x0000_0000
     - Start the exit of clusters
   * - 0x028
     - ``RHN_DOMAIN_STATUS``
     - RO
     - 0x0000_0000
     - Exits in progress
   * - 0x030
     - ``RHN_SF_WAY_DISABLE``
     - RW
     - 0x0000_0000
     - Filter ways out of use
   * - 0x034
     - ``RHN_SF_WAY_STATUS``
     - RO
     - 0x0000_0000
     - Way-disable walks in progress
   * - 0x038
     - ``RHN_WALK_STATUS``
     - RO
     - 0x0000_0000
     - Progress of the current or last walk
   * - 0x040
     - ``RHN_IRQ_EN``
     - RW
     - 0x0000_0000
     - Interrupt enables
   * - 0x044
     - ``RHN_IRQ_STATUS``
     - RO, W1C
     - 0x0000_0000
     - Interrupt sources
   * - 0x050
     - ``RHN_ERR_STATUS``
     - RO, W1C
     - 0x0000_0000
     - Error log status and code
   * - 0x054
     - ``RHN_ERR_INFO``
     - RO
     - 0x0000_0000
     - Node, TxnID and entry of the logged error

RHN_ID
~~~~~~

Identifies the design version and the sizes it was built with. The reset
value of the default build (64 entries, 1,024 sets) is 0x1000_4A40.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - ENTRIES
     - 7:0
     - RO
     - ``NumEntries``
     - Number of tracker entries.
   * - SET_BITS
     - 11:8
     - RO
     - log2(``NumSets``)
     - The filter has 2\ :sup:`SET_BITS` sets.
   * - WAY_BITS
     - 15:12
     - RO
     - 4
     - The filter has 2\ :sup:`WAY_BITS` ways per set.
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

RHN_STATUS
~~~~~~~~~~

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
     - The slice is idle as defined under Quiesce and idle. The bit is
       registered and follows the slice one cycle late.
   * - WALK_BUSY
     - 1
     - RO
     - 0
     - A domain exit or way disable is in progress, from the write until the
       status bits of its walk clear. This covers the drain, the walk and the
       wait for its BIs.
   * - WALK_QUEUED
     - 2
     - RO
     - 0
     - A change written during a walk waits for the next walk.
   * - GRANT_PENDING
     - 3
     - RO
     - 0
     - A PCrdGrant reservation is outstanding.
   * - LIVE
     - 14:8
     - RO
     - 0
     - Number of live tracker entries, BIs included.

RHN_QUIESCE
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - QUIESCE
     - 0
     - RW
     - 0
     - Stops new allocation as described under Quiesce and idle.

RHN_DCT_EN
~~~~~~~~~~

The register can be written at any time. Each transaction uses the value
copied at its acceptance (see Configuration snapshot).

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - EN
     - 19:0
     - RW
     - 0xFFFFF
     - Bit *n* allows forwarding snoops for reads from requester node *n*.

RHN_DMT_EN
~~~~~~~~~~

The register can be written at any time. Each transaction uses the value
copied at its acceptance. On ``rhn_top_axi`` the register reads as 0 and
ignores writes.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - EN
     - 19:0
     - RW
     - 0xFFFFF (dmt), 0 (axi)
     - Bit *n* allows direct memory transfer for reads from requester node
       *n*.

RHN_DOMAIN_MEMBER
~~~~~~~~~~~~~~~~~

A bit clears in the cycle after a write of 1 to the same bit of
``RHN_DOMAIN_EXIT``. Writing 1 to a bit adds the cluster back to the domain
(see Re-enable).

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - MEMBER
     - 15:0
     - W1S
     - 0xFFFF
     - Bit *n* is set while cluster *n* belongs to the snoop domain.

RHN_DOMAIN_EXIT
~~~~~~~~~~~~~~~

Writing 1 to bit *n* starts the exit of cluster *n* (see Domain exit). The
bits clear by themselves and always read as 0. A 1 for a cluster that is not
a member, including one whose exit is still in progress, has no effect.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - EXIT
     - 15:0
     - WO
     - 0
     - Write 1 to start the exit of cluster *n*.

RHN_DOMAIN_STATUS
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - EXITING
     - 15:0
     - RO
     - 0
     - Bit *n* is set while the exit of cluster *n* is in progress (see
       Domain exit).

RHN_SF_WAY_DISABLE
~~~~~~~~~~~~~~~~~~

Setting a bit starts the disable of a way (see Way disable), and clearing it
enables the way again (see Re-enable). A write whose result would have all 16
bits set is refused with ``pslverr_o`` and leaves the register unchanged.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - DISABLE
     - 15:0
     - RW
     - 0
     - Bit *w* takes filter way *w* out of use.

RHN_SF_WAY_STATUS
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 14 50

   * - Field
     - Bits
     - Access
     - Reset
     - Description
   * - WALKING
     - 15:0
     - RO
     - 0
     - Bit *w* is set while the disable of way *w* is in progress (see Way
       disable and Re-enable).

RHN_WALK_STATUS
~~~~~~~~~~~~~~~

Both fields restart from 0 when a walk starts reading sets and keep their
final values after it.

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
     - Number of sets read by the current or last walk, up to ``NumSets``.
   * - BI_COUNT
     - 31:16
     - RO
     - 0
     - Number of walker BIs created by the current or last walk. Stops at
       0xFFFF.

RHN_IRQ_EN
~~~~~~~~~~

``irq_o`` is high while a bit of ``RHN_IRQ_STATUS`` and the same bit of
``RHN_IRQ_EN`` are both set. It is registered and follows the status by one
cycle.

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
   * - RECONF_DONE
     - 1
     - RW
     - 0
     - Enables the reconfiguration interrupt.
   * - QUIESCED
     - 2
     - RW
     - 0
     - Enables the quiesced interrupt.

RHN_IRQ_STATUS
~~~~~~~~~~~~~~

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
     - Copy of ``RHN_ERR_STATUS``.VALID. Cleared through ``RHN_ERR_STATUS``.
   * - RECONF_DONE
     - 1
     - W1C
     - 0
     - Set when a walk ends and its bits of ``RHN_DOMAIN_STATUS`` and
       ``RHN_SF_WAY_STATUS`` clear. If the set and the clear fall in one
       cycle, the bit stays set.
   * - QUIESCED
     - 2
     - RO
     - 0
     - Set while ``RHN_QUIESCE``.QUIESCE and ``RHN_STATUS``.IDLE are both
       set.

RHN_ERR_STATUS
~~~~~~~~~~~~~~

The fields hold the error log (see Error log). Clearing VALID also clears CODE
and ``RHN_ERR_INFO``.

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

RHN_ERR_INFO
~~~~~~~~~~~~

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
   * - ENTRY
     - 21:16
     - RO
     - 0
     - Tracker entry of the recorded error. For ``ErrMemRead`` on
       ``rhn_top_axi``, the read slot.

The register header ``include/rhn_regs.h`` gives every offset, field mask,
field shift, reset value and error code for software.
