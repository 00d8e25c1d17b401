rhn_l2_mshr
===========

``rhn_l2_mshr`` holds the 32 MSHRs of the cluster cache. An MSHR is allocated
by the P3 decision of a request pass, sends its request on TXREQ, collects
its completion from any source into its row of the fill buffer, asks for a
fill pass, and sends CompAck after the pass has written the tag. The unit
also holds the retry place for MSHRs and writeback-buffer entries alike. The
rules it implements are those of *Rona-HN cluster cache* (sections TxnIDs,
Requests sent, CompAck, Completions, Transaction states, Retry and credit
grants, Error completions and Error table).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``rhn_l2_mshr``
     - Entry registers and their updates, request issue, fill pass
       requests, the release queue and CompAck, the line compare, the free
       MSHR and live count, the fill buffer, the error event merge.
   * - ``rhn_l2_mshr_rx``
     - Acceptance of RXRSP and RXDAT flits against the state of their
       MSHR, the Resp check and the error events of both channels.
   * - ``rhn_l2_mshr_retry``
     - Unused-grant counts and refused lists per home, RetryAck and
       PCrdGrant handling, buffer-entry resends.

Entries
-------

Each MSHR is an ``l2_mshr_entry_t`` in flip-flops. Five single-bit vectors
sit beside the entries: the partial flag of the allocation, Comp received,
the separate flag (RespSepData or DataSepResp received), and the picked flags
of the issue and fill arbiters. Every entry is reset to Free.

.. list-table:: Entry states
   :header-rows: 1
   :widths: 16 42 42

   * - State
     - Entered
     - Left
   * - Free
     - at reset, or when the release queue pops the MSHR
     - at allocation (``alloc_valid_i``)
   * - Queued
     - at allocation, at a RetryAck that finds an unused grant, or at the
       PCrdGrant that takes it off its home's list
     - when its flit leaves on TXREQ
   * - Sent
     - when its flit leaves on TXREQ
     - at RetryAck, or when the completion is whole
   * - Refused
     - at a RetryAck that finds no unused grant
     - at the PCrdGrant that takes it off the list
   * - Complete
     - when the completion is whole
     - at ``fill_done_valid_i``
   * - Ack
     - at ``fill_done_valid_i``
     - when the release queue pops it

A resend keeps the MSHR and its TxnID, clears ``allow_retry`` and carries the
PCrdType of the RetryAck.

Request issue
-------------

An ``rhn_rr_arbiter`` of 32 inputs picks one Queued MSHR that is not already
picked and loads its flit into the TXREQ register whenever the register is
empty or its flit is taken. One request can leave in every cycle. The flit
takes ``tgt_id`` from ``HomeNodeIds`` by PA[8:6], ``src_id`` from
``ClusterId``, TxnID from the MSHR index, and sets ``exp_comp_ack`` for
ReadShared, ReadUnique and MakeReadUnique. The MSHR becomes Sent in the cycle
its flit is taken, so no response can meet it in Queued.

An allocation that finds the TXREQ register empty and no other MSHR Queued
is offered on ``txreq_valid_o`` in its own P3 cycle, with the flit built from
``alloc_i``. The link takes it into its port register in that cycle, and the
request is on TXREQ one cycle after P3. If the link does not take it, the
flit is loaded into the TXREQ register and waits there. An allocation in a
cycle in which the register's flit is taken and no other MSHR is Queued is
loaded into the register directly. The offer adds a path from the P3
decision through the flit build, the link arbiter and the credit check to
the link's port register.

.. list-table:: Unloaded issue, P3 of the allocating pass in cycle *c*
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - ``alloc_valid_i``, ``txreq_valid_o``, taken by ``rhn_l2_link``
     - *c*
   * - Request on the TXREQ port
     - *c* + 1

Completions
-----------

``rhn_l2_mshr_rx`` reads the state of the MSHR named by the TxnID of each
RXRSP and RXDAT flit and accepts the flit only as listed below. The entry is
read as an AND-OR of the 32 entries under the registered one-hot select
copies from ``rhn_l2_link_route`` (see the link chapter), not by a
multiplexer on the TxnID bits. Both channels
can deliver a flit in one cycle, and the response is judged first, so a data
beat sees a Comp or RespSepData of the same cycle as already received.

.. list-table:: Acceptance in state Sent
   :header-rows: 1
   :widths: 24 76

   * - Flit
     - Accepted when
   * - Comp with DERR or NDERR
     - nothing of the completion has arrived
   * - Comp with OK or EXOK
     - nothing has arrived and the request is MakeReadUnique, CleanShared
       or CleanInvalid
   * - RespSepData
     - the request is a read, no Comp and no earlier RespSepData, and any
       beats received were DataSepResp
   * - CompData
     - the request is a read, no Comp, nothing separate, and the beat is new
   * - DataSepResp
     - the request is a read, no Comp, the beat is new, and any beats
       received were DataSepResp
   * - anything else
     - never, and the flit is dropped with an error event

An accepted beat is written into the MSHR's row of the fill buffer, an
``rhn_ram_1r1w`` of 32 rows of 512 bits with bit masks that select the
beat's half. Beat 0 holds bytes 0 to 31. The completion is whole with both
CompData beats, with RespSepData and both DataSepResp beats, or with Comp.
CompData and RespSepData give the CompAck target and DBID (``home_nid`` of
CompData, ``src_id`` of Comp and RespSepData). DataSepResp gives neither.

A part is an error part when its RespErr is DERR or NDERR or its Resp is not
listed for the request. An error part marks the MSHR, and its fill carries
``error``.

Fill pass
---------

A second arbiter of 32 inputs picks one Complete MSHR that is not already
picked and loads the fill register, which is held until ``fill_ready_i``.
A fill can be offered in every cycle. When no Complete MSHR waits, an MSHR
whose completion becomes whole in this cycle loads the fill register at once,
so its fill is offered in the cycle after its last part arrives. When two
MSHRs become whole in one cycle, the one completed by a data beat is loaded
and the other goes through the arbiter.

.. list-table:: Fill pass fields that the MSHR decides
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``data_valid``
     - Both beats received and no error. Low after Comp for MakeReadUnique,
       which keeps the line in the array.
   * - ``state``
     - SC for ReadShared, UD for ReadUnique and MakeReadUnique, I for an
       error or a maintenance request. The pipe keeps the tag as it is for a
       maintenance request, and for an error of a MakeReadUnique whose way
       is still valid.
   * - ``error``
     - Any error part.
   * - ``partial``
     - As allocated.

A MakeReadUnique answered with CompData or a separate response has lost its
copy, and its fill carries the data and UD as a ReadUnique fill does.

``fill_rd_valid_i`` in P3 reads the row, and ``fill_rd_data_o`` is valid in
P4 from the RAM's output register.

CompAck and release
-------------------

``fill_done_valid_i`` pushes the MSHR into the release queue, an ``rhn_fifo``
of 32 entries, so the queue cannot overflow. The head is offered on TXRSP
as CompAck when the request is a read, and it pops when CompAck is taken or
at once for CleanShared and CleanInvalid. An error completion of a read
still sends CompAck. The pop frees the MSHR and drives ``freed_valid_o`` for
that cycle, so MSHRs are freed one a cycle and in fill order.

.. list-table:: Timing of a fill, cycle of the fill pass in P3 = *t*
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - ``fill_done_valid_i``, ``fill_rd_valid_i``
     - *t*
   * - fill row on ``fill_rd_data_o``, MSHR in Ack
     - *t* + 1
   * - CompAck offered on ``txrsp_valid_o`` at the earliest
     - *t* + 1
   * - ``freed_valid_o`` at the earliest, with the CompAck taken
     - *t* + 1
   * - MSHR offered again on ``mshr_free_id_o`` at the earliest
     - *t* + 2

Retry place
-----------

RXRSP delivers at most one RetryAck or PCrdGrant a cycle on ``retry_i``, so
the retry place makes one change a cycle. It keeps, per home, an unused-grant
count of 0 to 64 and a list of refused transactions in RetryAck order. The
lists are linked through one next pointer per transaction (64 pointers of an
``l2_txn_ref_t``), with a head, a tail and a non-empty flag per home, so
neither a search nor a 64-deep queue per home is needed. A home never has
both a count above zero and a non-empty list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Action
   * - RetryAck accepted, count above zero
     - The count is lowered and the transaction resends at once.
   * - RetryAck accepted, count zero
     - The transaction joins the tail of its home's list.
   * - PCrdGrant, list not empty
     - The head of the list resends and leaves the list.
   * - PCrdGrant, list empty, count below 64
     - The count is raised.
   * - PCrdGrant, count 64 or unknown ``src_id``
     - Dropped with ``L2ErrUnexpectedRsp``.

An MSHR accepts a RetryAck in state Sent while nothing of its completion has
arrived, the same cycle included. Its home is PA[8:6] of its line. A RetryAck
to a resend is accepted and logged as ``L2ErrUnexpectedRsp``.

A buffer entry accepts a RetryAck while its bit of ``wb_waiting_i`` is set,
it is not on a list and no resend of it is on ``wb_resend_o``. Its home is
taken at its allocation from ``wb_alloc_i``, and its RetryAck's PCrdType is
kept for the resend. A RetryAck that puts a buffer entry on its home's list
is reported on ``wb_refused_valid_o`` in the next cycle, so that the buffer
can log a response that a home sends to the refused entry. A resend of a
buffer entry is registered as well and appears on ``wb_resend_valid_o`` in the
next cycle, so the report of a refusal always comes before its resend. A resend of an MSHR puts it back in
Queued, and it competes for TXREQ as a new request does.

Line compare
------------

``lookup_line_i`` in P1 is compared with the line of every live MSHR, and the
result is registered into ``match_o`` for P2. ``held_ways`` has a bit for the
way of every live MSHR with ``way_valid`` whose line falls in the looked-up
set (``NumSets`` sets). This covers ways in R and the valid ways of
MakeReadUnique and CleanShared. At most one live MSHR matches a line, which
an assertion checks at allocation.

Free MSHR and live count
------------------------

``mshr_free_id_o`` is the lowest free MSHR after this cycle's allocation and
release, registered, so the P3 decision sees a free MSHR that no allocation
has taken. ``mshrs_live_o`` is a counter of allocations minus releases.

Errors
------

Three sources raise error events: the response channel, the data channel
and the retry place. Each has a one-event register, and ``err_o`` gives the
pending events one a cycle in that order. An event that finds its source's
register still full is dropped, because the error log then already holds an
earlier event and counts only the overflow. An error completion is logged
once, at its first error part.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Flit
     - Code
   * - RXRSP or RXDAT to a free MSHR, RetryAck to a free MSHR
     - ``L2ErrTxnIdFree``
   * - RXRSP not accepted, CompDBIDResp, RetryAck not accepted, PCrdGrant
       dropped, RetryAck to a resend
     - ``L2ErrUnexpectedRsp``
   * - RXDAT not accepted
     - ``L2ErrUnexpectedDat``
   * - first part with DERR or NDERR
     - ``L2ErrCompletion``
   * - first part with a Resp not listed
     - ``L2ErrCompState``

Ports
-----

The ports are those of the ``rhn_l2_mshr`` table in *Cluster cache units*.
``wb_alloc_valid_i`` and ``wb_alloc_i`` carry the P3 allocation of a buffer
entry, the same as ``rhn_l2_wb`` receives, because the retry place needs the
home of every buffer entry and no other port names a buffer entry's line.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 24 76

   * - Parameter
     - Meaning
   * - ``NumSets``
     - Sets of the array, for the held-way compare.
   * - ``ClusterId``
     - ``src_id`` of every flit sent.
   * - ``HomeNodeIds``
     - Target of each request by PA[8:6], and the homes of PCrdGrant.

Decisions
---------

- A RetryAck for a buffer entry whose bit of ``wb_waiting_i`` is clear is
  logged as ``L2ErrUnexpectedRsp``, because the unit cannot tell a free
  entry from a busy one. A RetryAck to a buffer entry's resend is not
  detected, for the same reason.
- Every accepted part is checked for its Resp, not only the first. The
  specification does not require the flits of one completion to agree, and
  the first part that is not listed makes the completion an error.
- PCrdGrant is matched by home only, not by PCrdType.

Checks
------

Concurrent assertions cover allocation of a free MSHR only, one live MSHR
per line, the opcodes allocated, fill done and fill reads of a Complete MSHR
only, the release queue bound and its head in Ack, the live count against
the entry states, the registered free set against the entry states, a TXREQ
flit only for a Queued MSHR, stable offers on TXREQ, TXRSP and the fill
port, one-hot grants, a single line match, the flit ranges from the link,
and in the retry place the count bound and the rule that a home never has
both unused grants and refused transactions. Cover points mark all MSHRs
busy, a CompAck held by TXRSP, a fill waiting behind a fill, a grant that
arrives before its RetryAck, a grant to the oldest of several, a refused
buffer entry, and RespSepData with DataSepResp in one cycle.
