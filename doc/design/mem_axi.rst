rhn_mem_axi
===========

``rhn_mem_axi`` is the memory port of the axi variant. It has the core-side
ports of ``rhn_mem_dmt`` and an AXI4 manager port of 256 bits in place of the
subordinate link. It turns read and write jobs into AXI bursts, keeps the
order of accesses to one line at memory with ``rhn_mem_order``, writes read
data into ``rhn_dbuf`` and fetches write data from it. Every read is a home
read, because ``rhn_top_axi`` builds ``rhn_core`` with DMT disabled in every
configuration snapshot, so the memory data always returns through the home.

Every burst is one line of two beats (``len`` 1, ``size`` 5, ``burst``
INCR), and its address is PA[47:6] of the line followed by six zero bits. The
read ID is the tracker entry and the write ID is the write slot.

Intake
------

One job is taken a cycle. When a read and a write are offered together, the
two take turns. A write also needs a free write slot, and the lowest free one
is taken, so ``write_ready_o`` is low while all ``WriteSlots`` (32) slots are
in use. ``read_ready_o`` is low only in a cycle in which a write can be taken
and has the turn. A read job must be of kind MemReadHome and name an entry
that has no read outstanding in the port. Both are assertions.

Ordering
--------

The ordering table is ``rhn_mem_order``, shared with the dmt variant.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Access
     - Time in the table
   * - Read
     - From acceptance until it is pushed to the AR queue. Not stored if it
       is pushed in the cycle it is accepted.
   * - Write
     - From acceptance until its B response has been taken.

A new access that finds an access to its line in the table is linked behind
it and waits. A read or a write to a line with an unacknowledged write is
therefore issued only after that write's B response, so memory takes the
writes to one line in home order even though it may reorder different IDs. A
read needs no place in the table after its issue, because its entry holds the
line in ``rhn_hazard`` until the data is back. Ordered reads of one requester
(``read_i.ordered``, requester ``read_i.return_nid``) are pushed to the AR
queue in acceptance order.

Issue
-----

One access a cycle leaves the table, for the AR queue or the AW queue. A
registered round-robin pick chooses among the queued accesses that wait for
nothing, and the picked access goes first. A new job goes out in the cycle it
is accepted when it waits for nothing, nothing is picked and its queue has
room, so ARVALID or AWVALID rises in the next cycle. The AR and AW queues hold
two requests each, so the AXI outputs come from flops and the ready inputs
reach no logic but the queue pointers.

A write is also put in the write-data queue (``rhn_mem_wdata``, shared with
``rhn_mem_dmt``) when it is pushed to the AW queue. The head write fetches beat 0 and then beat 1 from ``rhn_dbuf`` on
``wr_req_o``, with up to four fetched beats in flight, and each beat goes to
the W queue (two beats) with ``wr_be_i`` as WSTRB. W beats therefore leave in
AW order. They may leave before their AW handshake, which AXI4 allows. A full
write must have every strobe set, which is an assertion. A partial write can
have a beat with no strobe set.

Responses
---------

R beats enter a two-beat queue, from which they go to ``rhn_dbuf`` with
``dbuf_valid_o``. The first beat of an ID is written to beat 0 of the slot of
that entry and the second to beat 1. Beats of different IDs may interleave.
RRESP SLVERR or DECERR on either beat makes the data event carry DERR. RLAST
must be set on the second beat of a burst and only there, which is an
assertion.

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
     - AR handshake of a read.
     - OK
   * - ``data_valid_o``
     - The second beat of a read taken by ``rhn_dbuf``.
     - DERR if either beat had SLVERR or DECERR, else OK.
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
   * - R beat whose ID is ``NumEntries`` or above or names no read in
       flight, or a third beat
     - ``ErrUnexpectedDat``
     - 0, RID, RID bits 5:0
   * - B response whose ID names no outstanding write, or that arrives
       before the last W beat
     - ``ErrUnexpectedRsp``
     - 0, 128 + BID, BID bits 5:0
   * - R beat with SLVERR or DECERR
     - ``ErrMemRead``
     - 0, RID, entry
   * - B response with SLVERR or DECERR
     - ``ErrMemWrite``
     - 0, 128 + slot, entry that issued the write

Unexpected beats and responses are dropped. Each response channel has its own
error register. When both hold an error, the B error is reported first and
the R queue waits one cycle.

Reset and idle
--------------

``m_axi_rready_o`` and ``m_axi_bready_o`` are low in reset and rise in the
first cycle after it, and the valid outputs are low while the queues are
empty. AXI cannot cancel a request, so a reset with requests outstanding must
also reset the memory controller's port. A response that still arrives for a
request from before the reset is dropped and logged as unexpected.
``idle_o`` is high when the table is empty, no read waits for data, no write
data is queued or in flight, the AR, AW, W and R queues are empty, no B
response is held and no event or error is pending.

Ports
-----

The core-side ports are those of ``rhn_mem_dmt``. The AXI ports are those of
``rhn_top_axi`` with the same names.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Meaning
   * - ``NumEntries``
     - 64
     - Tracker entries, and read IDs in use.
   * - ``WriteSlots``
     - 32
     - Write slots, and write IDs in use.
   * - ``SliceId``
     - 0
     - PA[8:6] of every address.
   * - ``AxiIdWidth``
     - 7
     - Width of the ID signals. It must hold the entry index.
