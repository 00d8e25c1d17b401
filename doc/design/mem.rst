rhn_mem_dmt
===========

``rhn_mem_dmt`` is the memory port of the dmt variant. It turns read and
write jobs from the flow engines into requests on the subordinate link, keeps
the order of accesses to one line at memory, moves home read data into
``rhn_dbuf`` and write data out of it, and reports the results as events. It
is split into ``rhn_mem_order`` (the ordering table) and ``rhn_mem_dmt``
itself (intake, link layer, flits, data paths, events and errors).

Intake
------

One job is taken a cycle. When a read and a write are offered together, the
two take turns. A write also needs a free write slot (the lowest one is
taken), so ``write_ready_o`` is low while all ``WriteSlots`` (32) slots are
in use. ``read_ready_o`` is low only in a cycle in which a write can be taken
and has the turn. A read job must name an entry that has no read outstanding
in the memory port.

Ordering table
--------------

The table holds ``NumEntries`` + ``WriteSlots`` accesses in flops. A read
uses the position of its entry and a write the position of its slot.
``rhn_mem_axi`` builds the same module with one read position per read slot
in place of the entries.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Access
     - Time in the table
   * - Home read
     - From acceptance until it is issued. Not stored if it is issued in the
       cycle it is accepted.
   * - DMT read
     - From acceptance until its ReadReceipt.
   * - Write
     - From acceptance until its Comp.

.. list-table:: Phase of a table position
   :header-rows: 1
   :widths: 20 80

   * - Phase
     - Meaning
   * - Free
     - Unused.
   * - Queued
     - Accepted, not issued. Eligible once it waits for nothing.
   * - Picked
     - Chosen for the next issue slot.
   * - Issued
     - Request sent, waiting for ReadReceipt or Comp.

Each position keeps a tail bit, set on the youngest access of its line, and
a successor pointer. A new access compares its line against every tail (a
CAM over the flops). On a match it is linked behind that tail and waits,
otherwise it heads its line. When an access leaves the table, its successor
stops waiting. A tail that leaves in the cycle of the compare is not linked
to, and the new access heads its line. Accesses to one line therefore reach
memory in acceptance order, and an access never overtakes an unacknowledged
write or an unreceipted DMT read to its line.

Issued accesses leave through ``ReleasePorts`` release ports, one in
``rhn_mem_dmt`` and two in ``rhn_mem_axi``. Each port frees its position and
wakes its successor in the cycle it is used, and every port can be used in
the same cycle. Only the head of a line is ever issued, so two releases in
one cycle are always on different lines and wake different successors. The
leaving positions of all ports are decoded beside the tail compare, not after
it, so the link of a new access does not lengthen with the number of ports.
Assertions check that a released position is issued, is not the picked one,
and differs in position and line from the other port's release.

Ordered reads (``read_i.ordered``) are chained the same way per requester,
named by ``read_i.return_nid``, which must be a requester (0 to 19) on every
ordered read, including home reads. An ordered read waits until the previous
unissued ordered read of its requester has been issued.

Issue
-----

One request a cycle goes to SN TXREQ. A registered round-robin pick chooses
among the eligible queued accesses, and the picked access goes first. A new
job is issued in the cycle it is accepted when it waits for nothing, nothing
is picked and a credit is available, so it is on ``sn_txreq_valid_o`` in the
next cycle. A held access reaches ``sn_txreq_valid_o`` at the earliest three
cycles after the ReadReceipt or Comp it waits for is popped from the receive
buffer.

.. list-table:: SN TXREQ flit fields
   :header-rows: 1
   :widths: 22 26 26 26

   * - Field
     - Home read
     - DMT read
     - Write
   * - ``opcode``
     - ReadNoSnp
     - ReadNoSnp (MemReadDirect) or ReadNoSnpSep (MemReadDirectSep)
     - WriteNoSnpPtl if ``partial``, else WriteNoSnpFull
   * - ``txn_id``
     - Entry
     - Entry
     - 128 + slot
   * - ``addr``
     - Line followed by ``SliceId``
     - Line followed by ``SliceId``
     - Line followed by ``SliceId``
   * - ``exp_read_receipt``
     - 0
     - 1
     - 0
   * - ``return_nid``
     - ``HomeNodeId``
     - ``read_i.return_nid``
     - 0
   * - ``return_txn_id``
     - 0
     - ``read_i.return_txn_id``
     - 0
   * - ``return_dbid``
     - 0
     - Entry
     - 0
   * - ``return_resp``
     - 0
     - ``read_i.return_resp``
     - 0

``tgt_id`` is ``SubordinateNodeId`` and ``src_id`` is ``HomeNodeId`` on every
flit.

Write data
----------

Issued writes wait in a queue of ``WriteSlots`` in issue order, in
``rhn_mem_wdata``, which both memory ports share. The head
write fetches beat 0 and then beat 1 from ``rhn_dbuf`` on ``wr_req_o``, with
up to four fetched beats in flight. Each beat is sent on SN TXDAT as
WriteData with the write's TxnID, ``resp_err`` OK and ``be`` equal to
``wr_be_i``. ``wr_ready_o`` is high while SN TXDAT has a credit. A full write
must have every byte enable set, which is an assertion. The write slot stays
allocated until its Comp, and a Comp that arrives before the last beat has
been sent is treated as unexpected.

Inbound responses and data
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Flit
     - Handling
   * - ReadReceipt for an issued DMT read
     - The read leaves the table. ``receipt_valid_o`` one cycle after the pop.
   * - Comp for an issued write whose data has been sent
     - The slot is freed and the write leaves the table.
   * - CompData beat for an issued home read
     - Written to ``rhn_dbuf`` slot = TxnID, beat = ``data_id``. The buffer
       is popped when ``dbuf_ready_i`` takes the beat.
   * - Anything else
     - Dropped and logged.

The receive buffers hold 8 flits each, and the transmit sides hold up to 15
credits. SN RXRSP is popped every cycle.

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
     - A read of any kind sent to SN TXREQ.
     - OK
   * - ``data_valid_o``
     - The second beat of a home read taken by ``rhn_dbuf``.
     - DERR or NDERR of the first beat that has one, else OK.
   * - ``receipt_valid_o``
     - ReadReceipt of a DMT read.
     - DERR or NDERR from the ReadReceipt, else OK.
   * - ``write_sent_valid_o``
     - The second beat of a write sent to SN TXDAT.
     - OK

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Condition
     - Code
     - Node, TxnID, entry
   * - SN RXRSP flit that matches no issued access
     - ``ErrUnexpectedRsp``
     - sender, flit TxnID, TxnID bits 5:0
   * - SN RXDAT flit for no issued home read, or a repeated beat
     - ``ErrUnexpectedDat``
     - sender, flit TxnID, TxnID bits 5:0
   * - CompData beat or ReadReceipt with ``resp_err`` DERR or NDERR
     - ``ErrMemRead``
     - ``SubordinateNodeId``, read TxnID, entry
   * - Comp with ``resp_err`` DERR or NDERR
     - ``ErrMemWrite``
     - ``SubordinateNodeId``, write TxnID, entry that issued the write

EXOK is taken as OK on both receive channels. Each receive channel has its
own error register. When both hold an error, the response error is reported
first and SN RXDAT waits one cycle. Unexpected flits also fail an assertion.

Link and idle
-------------

``sn_link_up_o`` is low in reset and high from the first cycle after it.
While the link is down no flit is sent, credits are discarded and held jobs
stay in the table. ``idle_o`` is high when the table is empty, no home read
waits for data, no write data is queued or in flight, both receive buffers
are empty, no flit is on the transmit outputs and no event or error is
pending.
