rhn_l2_wb
=========

``rhn_l2_wb`` is the writeback and evict buffer of the cluster cache. It
holds 32 entries, each the WriteBackFull or Evict transaction of one line
that has left the tag array, with TxnID 64 + entry index. It sends the
request, takes the home's answer, keeps the line of a WriteBack until its
CopyBackWrData has left, serves snoop hits on buffered lines and compares
the line of every pass against its entries. The rules it implements are those
of *Rona-HN cluster cache* (sections Writebacks and evictions, Transaction
states, Snoops, Retry and credit grants, and Errors).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``rhn_l2_wb``
     - Entry array, free-entry offer, TXREQ queues and flit register,
       response decode, send-pass queue, line compare, free reports, live
       count and error event.
   * - ``rhn_l2_wb_data``
     - Line RAM, release queue, CopyBackWrData stage and beats.

Entries
-------

Each entry is an ``l2_wb_entry_t`` in flip-flops, reset to Free. The line of
a WriteBack is kept in an ``rhn_ram_1r1w`` of 32 rows of 512 bits, which the
wrapper maps to eight ``fakeregfile_64x64`` macros with the upper 32 rows
unused.

.. list-table:: Entry states
   :header-rows: 1
   :widths: 16 42 42

   * - State
     - Held
     - Left by
   * - Free
     - nothing
     - allocation in P3 of a pass
   * - Queued
     - waiting in a TXREQ queue or in the flit register
     - the flit taken by ``rhn_l2_link``
   * - Sent
     - request on the fabric, bit set in ``waiting_o``
     - CompDBIDResp (to Data), Comp with OK for an Evict or Comp with an
       error (to Free), refusal (to Refused) or resend (to Queued) from the
       retry place
   * - Refused
     - RetryAck received, waiting for a PCrdGrant
     - resend from the retry place (to Queued)
   * - Data
     - CompDBIDResp received, send pass and CopyBackWrData to come
     - the free report after the second beat has left

An entry goes to Free in the same cycle as ``freed_valid_o`` reports it, so
the line compare and ``wb_free_valid_o`` never see an entry freed before the
pipe and the request table hear of it. Fields other than the state are
written by allocation (kind, line, SD or UD, ``allow_retry`` = 1,
PCrdType 0), by a resend (``allow_retry`` = 0 and the PCrdType of the
RetryAck), by CompDBIDResp (target and DBID of CopyBackWrData) and by a
snoop pass (``snooped``).

Allocation
----------

``wb_free_id_o`` offers the lowest free entry from a register. Two candidates,
the lowest and the second-lowest free entry, are found from the registered
states, and an allocation of the first candidate in the current cycle
selects the second for the next. The allocation input therefore meets only a
comparator and a 2:1 mux. An entry freed in cycle *t* is offered from cycle
*t* + 2. The victim line of a WriteBack is written in P5 of the allocating
pass, with every byte enabled.

Requests
--------

Allocations and resends enter two queues of entry indices (``rhn_fifo`` of
32 each, so neither can overflow). An ``rhn_rr_arbiter`` of two inputs
alternates between them when both hold an entry. The flit is built from the
entry when it is loaded into the output register and is held there until
``txreq_ready_i``.

.. list-table:: TXREQ fields
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``tgt_id``
     - ``HomeNodeIds``\ [PA[8:6]]
   * - ``src_id``
     - ``ClusterId``
   * - ``txn_id``
     - 64 + entry index
   * - ``opcode``
     - WriteBackFull for a WriteBack entry, Evict for an Evict entry
   * - ``allow_retry``, ``p_crd_type``
     - 1 and 0 on the first send, 0 and the RetryAck's PCrdType on a resend
   * - ``order``, ``exp_comp_ack``
     - 0

Responses
---------

``rsp_valid_i`` carries Comp and CompDBIDResp with TxnID 64 to 95. RetryAck
goes to the retry place in ``rhn_l2_mshr``, which reads ``waiting_o`` and
answers with ``resend_valid_i``. Every response is decoded against the state
of its entry in the cycle it arrives.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Response and entry
     - Action
   * - CompDBIDResp, WriteBack entry in Sent
     - Entry to Data, ``src_id`` and DBID kept, entry pushed to the send
       queue.
   * - Comp with OK or EXOK, Evict entry in Sent
     - Entry freed.
   * - Comp with DERR or NDERR, entry in Sent
     - Entry freed without CopyBackWrData, ``L2ErrCopyBack``.
   * - Any response, free entry
     - Dropped, ``L2ErrTxnIdFree`` with zero line.
   * - Any other response or state
     - Dropped, ``L2ErrUnexpectedRsp`` with the entry's line.

The error event is registered and carries the sender and TxnID of the
response.

Send pass and CopyBackWrData
----------------------------

Entries with CompDBIDResp wait in the send queue (``rhn_fifo`` of 32) in the
order of their CompDBIDResp, and its head is ``send_valid_o``. The pipe takes
it into P0 as a buffer send and asserts ``release_valid_i`` in its P3. The
Resp of CopyBackWrData is chosen in that cycle: I when a snoop pass has
marked the entry before, otherwise SD_PD for a line that left the array in SD
and UD_PD for one that left in UD. Snoop passes and the send pass meet in P3
in pipe order, so the Resp agrees with every snoop answered from the entry.

``rhn_l2_wb_data`` keeps the released entries, with their Resp, target and
DBID, in a release queue of 32. A line starts when the CopyBackWrData stage
is empty and the RAM read port is free: the read in cycle *t*, the line
captured in *t* + 1, beat 0 offered from *t* + 2 and beat 1 after it. A
release that finds the queue empty starts in its own cycle. The two beats
carry ``data_id`` 0 and 1, ``be`` all ones and the line as it left the
array. One line takes four cycles without backpressure, which is above the
rate of dirty victims at the miss-stream and flush targets.

.. list-table:: Unloaded timing, CompDBIDResp on RXRSP in cycle *t*
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - ``rsp_valid_i`` from ``rhn_l2_link``
     - *t* + 2
   * - ``send_valid_o``, send pass in P0
     - *t* + 3
   * - ``release_valid_i`` (P3), RAM read
     - *t* + 6
   * - beat 0 offered on ``txdat_valid_o``
     - *t* + 8
   * - beat 0 on TXDAT
     - *t* + 9

Snoop hits
----------

A snoop pass that hits an unmarked WriteBack entry asserts
``snooped_valid_i`` and ``rd_valid_i`` for it in P3. The mark is set at the
end of that cycle and the line is on ``rd_data_o`` in P4, straight from the
RAM. The snoop read has the RAM read port, and a CopyBackWrData line does
not start in that cycle. The mark is reported by the line compare, so the
pipe answers a later snoop of the line SnpResp/I. A snoop pass never waits
for the buffer.

Line compare
------------

``lookup_line_i`` in P1 is compared with the line of every live entry, and
the hit, index, kind and mark are registered onto ``match_o`` for P2. At most
one live entry holds a line, because a request whose line is in the buffer
parks on it, and this is asserted.

Free reports
------------

An entry is freed by a Comp or by the last beat of its CopyBackWrData, and
``freed_valid_o`` reports one entry a cycle, one cycle after the event. When
both happen in one cycle, the Comp is reported first and the CopyBackWrData
entry in the first cycle without a Comp. No new line starts while such a
report waits, so one waiting slot is enough. ``wb_live_o`` counts the entries
that are not Free.

Ports
-----

The ports are those of the unit table in *Cluster cache units*. The unit
takes the parameters ``ClusterId`` and ``HomeNodeIds`` of ``rhn_l2_top``,
which the table leaves out, for the source and target of its flits.

A RetryAck is seen only by the retry place. When it puts an entry on its
home's list, the retry place reports it on ``refused_valid_i`` one cycle after
the RetryAck, and the entry goes from Sent to Refused. A CompDBIDResp or Comp
that a home sends to a refused entry, against its own rules, is dropped and
logged as ``L2ErrUnexpectedRsp``. One that reaches the buffer in the cycle of
the RetryAck or the next is still taken as if the entry were in Sent. A
RetryAck that finds an unused grant gives no report, because the resend
follows at once. A second RetryAck for the entry is logged by the retry place.

Checks
------

Concurrent assertions cover the allocation of the offered free entry only,
the victim line and snoop reads for live WriteBack entries only, the mark set
once, a refusal only of a sent entry, a resend only of a sent or refused
entry, a release only after CompDBIDResp,
responses in the buffer's TxnID range and never RetryAck, room in every
queue, one live entry per line, a free report only of a live entry, the live
count against the entry states, stable offers on TXREQ, TXDAT and the send
pass, and the order of the two CopyBackWrData beats.
