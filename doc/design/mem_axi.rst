rhn_mem_axi
===========

``rhn_mem_axi`` is the memory port of the axi variant. It has the core-side
ports of ``rhn_mem_dmt``, a return record beside each read job, a TXDAT
source of its own, and an AXI4 manager port of 256 bits in place of the
subordinate link. It turns read and write jobs into AXI bursts, keeps the
order of accesses to one line at memory with ``rhn_mem_order``, sends the
data of home reads to the requester, writes the data of merged reads into
``rhn_dbuf`` and fetches write data from it. Every read is a home read,
because ``rhn_top_axi`` builds ``rhn_core`` with DMT disabled in every
configuration snapshot.

Every burst is one line of two beats (``len`` 1, ``size`` 5, ``burst``
INCR), and its address is PA[47:6] of the line followed by six zero bits. The
read ID is the read slot and the write ID is the write slot.

Intake
------

One job is taken a cycle. When a read and a write are offered together and
both find a free slot, the two take turns. Each job takes the lowest free slot
of its kind, so ``read_ready_o`` is low while all ``ReadSlots`` (64) read
slots are in use and ``write_ready_o`` while all ``WriteSlots`` (32) write
slots are. A read job must be of kind MemReadHome, which is an assertion.
Its entry may already have another read in the port, issued before that entry
retired and was allocated again.

The read slot keeps the return record of the read: the issuing entry, which
becomes the DBID, and ``return_i`` (target, TxnID, opcode, Resp, and the
``to_requester`` and ``notify`` bits). ``to_requester`` is clear only for a
read merged with partial snoop data, whose beats go to ``rhn_dbuf``.
``notify`` is set when the entry waits for CompAck and therefore for
``sent_valid_o``. The records are flops written only when a slot is taken.

Ordering
--------

The ordering table is ``rhn_mem_order``, shared with the dmt variant.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Access
     - Time in the table
   * - Read
     - From acceptance until its second R beat has left the read data queue.
       The table position is the read slot.
   * - Write
     - From acceptance until its B response has been taken.

A new access that finds an access to its line in the table is linked behind
it and waits. A read or a write to a line with an unacknowledged write is
therefore issued only after that write's B response, so memory takes the
writes to one line in home order even though it may reorder different IDs.
A read keeps its place after its issue, because its entry may retire at the
AR handshake and no longer holds the line in ``rhn_hazard``. Ordered reads of one requester
(``read_i.ordered``, requester ``read_i.return_nid``) are pushed to the AR
queue in acceptance order.

Issue
-----

One access a cycle leaves the table, for the AR queue or the AW queue. A
registered round-robin pick chooses among the queued accesses that wait for
nothing, and the picked access goes first. A new job goes out in the cycle it
is accepted when it waits for nothing, nothing is picked and its queue has
room, so ARVALID or AWVALID rises in the next cycle. The AR and AW queues hold
``RequestDepth`` (4) requests each, so the AXI outputs come from flops and the
ready inputs reach no logic but the queue pointers. The table has one issue
port for both, and a picked access whose queue is full holds up the other
channel. With two places a queue filled in a short ARREADY or AWREADY gap, and
under random AXI backpressure the other channel then stalled behind it.

A write is also put in the write-data queue (``rhn_mem_wdata``, shared with
``rhn_mem_dmt``) when it is pushed to the AW queue. The head write fetches beat 0 and then beat 1 from ``rhn_dbuf`` on
``wr_req_o``, with up to four fetched beats in flight, and each beat goes to
the W queue (two beats) with ``wr_be_i`` as WSTRB. W beats therefore leave in
AW order. They may leave before their AW handshake, which AXI4 allows. A full
write must have every strobe set, which is an assertion. A partial write can
have a beat with no strobe set.

Responses
---------

R beats enter a queue of ``ReturnDepth`` (4) beats, and ``m_axi_rready_o``
is high while the queue has room. The head beat is looked up in the record of
its read slot and shown either on ``txdat_valid_o``, as a TXDAT flit built
from the record, or on ``dbuf_valid_o``, as beat 0 or 1 of the issuing
entry's ``rhn_dbuf`` slot. The first beat of an ID is beat 0 and the second
beat 1, and beats of different IDs may interleave. A beat is shown in the
cycle it heads the queue, which is the cycle after its R handshake when the
queue is empty. It stays shown until it is taken, so ``rhn_ingress_txdat``
and ``rhn_dbuf`` see a stable handshake.

A beat with SLVERR or DECERR is the one exception, because it is logged when
it is first shown. It waits for the error registers as given under Errors.
The assertion ``HeadShownAtOnce`` checks that every other beat is shown in
the cycle it heads the queue.

.. list-table:: TXDAT flit from the memory port
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``tgt_id``, ``txn_id``, ``opcode``, ``resp``
     - From the return record.
   * - ``src_id``, ``home_nid``
     - ``HomeNodeId``.
   * - ``dbid``
     - The issuing entry.
   * - ``resp_err``
     - DERR when this beat, or the first beat of a second one, had SLVERR or
       DECERR.
   * - ``data_id``
     - The beat.
   * - ``be``, ``fwd_state``
     - All ones, zero.

When the second beat is taken, the slot's AR flag clears and the read leaves
the ordering table in the same cycle, which frees the slot for a job in the
next cycle. The ordering table has two release ports here, one for B
responses and one for reads, so a read and a write can leave in one cycle.

B responses are registered at the port and taken every cycle. A B response
frees its write slot and takes the write out of the table. A B response that
arrives before the last W beat of its write has been sent is treated as
unexpected.

Events
------

Every event is a one-cycle pulse from a register, one cycle after its cause.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Output
     - Cause
     - ``resp_err``
   * - ``accept_valid_o``
     - AR handshake of a read. The event names the issuing entry.
     - OK
   * - ``data_valid_o``
     - The second beat of a merged read taken by ``rhn_dbuf``.
     - DERR if either beat had SLVERR or DECERR, else OK.
   * - ``sent_valid_o``
     - The second beat of a returned read with ``notify`` taken for TXDAT.
     - OK
   * - ``write_sent_valid_o``
     - W handshake of the second beat of a write.
     - OK
   * - ``receipt_valid_o``
     - Never.
     - none

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Condition
     - Code
     - Node, TxnID, entry
   * - R beat whose ID is ``ReadSlots`` or above or names a slot without an
       AR handshake, or a third beat
     - ``ErrUnexpectedDat``
     - 0, RID, RID bits 5:0
   * - B response whose ID names no outstanding write, or that arrives
       before the last W beat
     - ``ErrUnexpectedRsp``
     - 0, 128 + BID, BID bits 5:0
   * - R beat with SLVERR or DECERR, logged when it is first shown
     - ``ErrMemRead``
     - target and TxnID of the record, read slot
   * - B response with SLVERR or DECERR
     - ``ErrMemWrite``
     - 0, 128 + slot, entry that issued the write

Unexpected beats and responses are dropped, and an unexpected R beat also
fails the assertion ``RBeatForOutstandingRead``. Each response channel has its
own error register. The B register holds an error for one cycle, two cycles
after the B handshake. When both hold an error, the B error is reported first
and the R error waits. A head beat that would log an error (SLVERR, DECERR or
an unexpected beat) then waits as well, for as long as B errors arrive in
consecutive cycles. A beat without an error never waits for the registers.

Reset and idle
--------------

``m_axi_rready_o`` and ``m_axi_bready_o`` are low in reset and rise in the
first cycle after it, and the valid outputs are low while the queues are
empty. AXI cannot cancel a request, so a reset with requests outstanding must
also reset the memory controller's port. A response that still arrives for a
request from before the reset is dropped and logged as unexpected.
``idle_o`` is high when the table is empty, which means that every read slot
is free, no AR flag is set, no write data is queued or in flight, the AR, AW,
W and R queues are empty, no B response is held and no event or error is
pending. A reset frees every read slot, so the requester of a read whose entry
has retired gets no data.

Ports
-----

The core-side ports are those of ``rhn_mem_dmt`` and the ones below. The AXI
ports are those of ``rhn_top_axi`` with the same names.

.. list-table::
   :header-rows: 1
   :widths: 25 10 20 45

   * - Port
     - Dir
     - Type
     - Description
   * - ``return_i``
     - in
     - ``mem_return_t``
     - Return record, with ``read_valid_i`` and ``read_i``.
   * - ``txdat_valid_o``, ``txdat_flit_o``, ``txdat_ready_i``
     - out, out, in
     - ``dat_flit_t``
     - Read data for the requester, to ``rhn_ingress_txdat``.
   * - ``sent_valid_o``, ``sent_o``
     - out
     - ``mem_event_t``
     - Last beat of a ``notify`` read taken for TXDAT.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Meaning
   * - ``NumEntries``
     - 64
     - Tracker entries.
   * - ``ReadSlots``
     - 64
     - Read slots, and read IDs in use. A power of two, at most 64.
   * - ``WriteSlots``
     - 32
     - Write slots, and write IDs in use.
   * - ``ReturnDepth``
     - 4
     - Beats in the read data queue.
   * - ``RequestDepth``
     - 4
     - Requests in each of the AR and AW queues.
   * - ``HomeNodeId``
     - 32
     - ``src_id`` and ``home_nid`` of the TXDAT flits.
   * - ``SliceId``
     - 0
     - PA[8:6] of every address.
   * - ``AxiIdWidth``
     - 7
     - Width of the ID signals. It must hold the read slot and the write
       slot.
