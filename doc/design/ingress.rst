Ingress
=======

``rhn_ingress`` is the requester-side edge of the slice. It terminates the link
layer of RXREQ, RXRSP and RXDAT, drives TXSNP, both TXRSP lanes and TXDAT,
decodes requests, allocates tracker entries one a cycle and runs retry with
PCrdGrant credits. The rules it implements are those of the specification
(*Rona-HN home node slice*, sections Link layer, Tracker allocation, retry and
credit grants, Quiesce and idle, and Errors). This section describes how they
are built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``rhn_ingress``
     - Link-layer instances, request decode, the accept and retry decision,
       the allocation stream, TXRSP lane 1, response and data routing, the
       error event and the status outputs.
   * - ``rhn_ingress_alloc``
     - Free list with the pre-picked entry, live mask, the three pool
       counters and the walker-pool transfer.
   * - ``rhn_ingress_retry``
     - Owed-credit and reservation counters per requester, the two class
       queues, grant choice and the fairness check.
   * - ``rhn_ingress_retry_queue``
     - Circular queue of requester IDs, one push and one pop a cycle.

Link layer
----------

Each inbound channel has an ``rhn_credit_rx`` buffer of ``RxDepth`` flits and
each outbound channel or lane an ``rhn_credit_tx`` with up to 15 credits. The
link is up while ``rn_link_up_o`` and the registered ``rn_link_up_i`` are both
high. ``rn_link_up_o`` is a flip-flop that is low in reset and high from the
first clock after it. ``rhn_core`` registers ``rn_link_up_i`` and the three
transmit credit inputs before they reach ingress, so the link state and the
credits move together and the credit count stays exact. The RXREQ buffer gives credits only while ``sf_ready_i`` is
high. RXRSP and RXDAT are popped every cycle, so they never hold back their
credits.

The TX inputs ``snp``, ``rsp`` (lane 0) and ``dat`` connect straight to their
``rhn_credit_tx``. Ready is high while a credit is held, and a flit taken in
cycle *t* is on the port in cycle *t* + 1. Lane 1 is fed only by ingress
itself, with one RetryAck or PCrdGrant a cycle. RetryAcks wait in a 4-deep
queue and go ahead of grants.

TXDAT has two sources, ``rhn_dbuf`` and, on ``rhn_top_axi``, the memory
port. ``rhn_ingress_txdat`` sits in ``rhn_core`` in front of the ``dat`` input
and picks one source a cycle. When both are valid, the source that did not
send last goes. A choice shown while TXDAT holds no credit is kept in a
register until it is taken, so the flit never changes under a stall and a
waiting source is passed by at most one beat of the other. Its assertions
count the beats that pass each waiting source and check the bound of one.

A RetryAck is pushed in the cycle its request leaves the buffer (cycle *t*),
at most three RetryAcks are ahead of it, and no grant starts while the queue
holds one. The grant of cycle *t* and the three RetryAcks ahead are therefore
the only lane 1 flits sent between the pop and the RetryAck, and once lane 1
holds a credit in every cycle the RetryAck is sent within four cycles. The
credit of the request is returned in cycle *t* + 2 at the earliest, which
gives the bounds of the specification: at most three other lane 1 flits
after the credit return, and at most four cycles from the credit return to
the RetryAck while lane 1 holds credits.

Request path
------------

A flit that arrives in cycle 0 is in the RXREQ buffer register at the end of
the cycle. In cycle 1 the head of the buffer is decoded and the decision is
taken from registers only: pool counters, reservation count, class-queue state,
the RetryAck queue and the configuration inputs. ``alloc_valid_o`` and
``alloc_o`` are driven in the same cycle, and ``rhn_hazard`` registers its CAM
compare at the end of it.

.. list-table:: Decision for the RXREQ head in cycle 1
   :header-rows: 1
   :widths: 35 30 35

   * - Request
     - Condition
     - Action
   * - ``allow_retry`` = 1, known source
     - quiesce clear, its class queue empty and no RetryAck of its class
       queued, a free general entry left over after this cycle's grant
     - accepted
   * - ``allow_retry`` = 1, known source
     - otherwise
     - RetryAck into the RetryAck queue, the request leaves the buffer
   * - ``allow_retry`` = 0 with a reservation
     - a free general entry
     - accepted, one reservation consumed
   * - ``allow_retry`` = 0 without a reservation, or ``src_id`` above 19
     - a free general entry, quiesce ignored
     - accepted with ``ReqErrProtocol``

An accepted request waits in the buffer while a victim BI or walker BI takes
the cycle's allocation. A retried request leaves the buffer as soon as the
RetryAck queue has room, and decode waits for lane 1 only while the queue is
full. The owed counter and the class queue are updated when
its RetryAck is sent, which keeps lane 1 in decision order, and a queued
RetryAck blocks new requests of its class as a queue entry does. Decode errors (``ReqErrWrongSlice``, ``ReqErrOpcode``,
``ReqErrIoAllocating``, ``ReqErrNonMember``, in this order of precedence) do
not change the decision. They go into ``alloc_o.error`` and take precedence
over ``ReqErrProtocol``.

The configuration snapshot in ``alloc_o.snap`` is taken from the ``cfg_*``
inputs in the allocation cycle. Membership is forced to 1 for I/O requesters.
BIs carry an all-zero snapshot.

Back-invalidations
~~~~~~~~~~~~~~~~~~

``victim_valid_i`` is taken in the cycle it is high, ahead of everything else.
The BI gets ``opcode`` CleanInvalid, ``src_id`` = ``HomeNodeId``, ``txn_id`` =
entry index, ``bi_state`` = the victim's directory state and ``bi_targets`` =
its sharers plus the owner. ``victim_avail_o`` is high when the reserve still
holds an entry after this cycle's victim. It depends combinationally on
``victim_valid_i``, so ``rhn_sf`` must use it for the next cycle's victim and
never to gate ``victim_valid_i`` in the same cycle.

``walk_bi_ready_o`` is high while a walk runs, the walker pool holds a free
entry and no victim is valid. A walker BI has ``bi_targets`` and
``bi_state.sharers`` equal to the walker's target mask.

Free list and pools
-------------------

The free list is a 64-bit mask. The entry handed out next sits in a pick
register outside the mask, so allocation needs no search. Whenever the pick
register is empty or used, it is refilled with the lowest free entry, found
by an 8 by 8 priority encoder that ends in the pick register. A retiring index
is registered for one cycle and only then returns to the mask, or straight to
the empty pick register when the mask is empty. An index retired in cycle *t*
can therefore be allocated in cycle *t* + 2 at the earliest.

The pools are counters over the same free entries (mask plus pick register).
A returning index refills the victim reserve while it holds fewer than
``VictimReserve``, otherwise the walker pool while a walk runs and its free
entries plus live walker BIs are fewer than ``WalkerPool``, otherwise the
general pool. During a walk one free general entry a cycle also moves to the
walker pool while at least three unreserved general entries are free, which
leaves room for a grant and an accept in the same cycle. When
``cfg_walk_active_i`` falls, the free walker entries move to the general pool
at once. A 64-bit mask marks walker BIs, so their retirement lowers the
live-walker count.

Retry and credit grants
-----------------------

Every requester has an owed-credit counter (7 bits) and a reservation counter.
A requester is in its class queue exactly while its owed counter is nonzero.
The cluster queue holds 16 requester IDs and the I/O queue 4.

A grant is sent when quiesce is clear, the RetryAck queue is empty, a class
queue is not empty, lane 1 holds a credit and the general pool has more free
entries than reservations. The head
of the chosen queue gets the PCrdGrant, its owed counter falls, its reservation
counter and the total rise, and it is pushed back to the tail if it still owes
credits. When both queues wait, the classes alternate, the cluster class first
after reset. A RetryAck takes lane 1 before a grant, so a grant and a RetryAck
never leave in one cycle and a queue never gets two pushes in a cycle.

Where a grant and an accept compete for the last unreserved entry, the grant
wins and the request is retried.

Responses and data
------------------

RXRSP and RXDAT flits are routed by ``txn_id`` to the entry of the same index.
A flit whose ``txn_id`` is ``NumEntries`` or above or names an entry that is
not live is dropped and logged (``ErrFreeEntryRsp``, ``ErrFreeEntryDat``). The
events are combinational from the buffer registers.

Errors and status
-----------------

``err_o`` is registered and carries one event a cycle. A logged request comes
first, then RXRSP, then RXDAT. When two or three errors happen in one cycle,
the second in that order is sent as a further event in a later cycle without
errors, so the error log sees two events and sets its overflow bit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Meaning
   * - ``live_o``
     - Entries allocated and not yet retired. Clears the cycle after
       ``retire_valid_i``.
   * - ``reservations_o``
     - At least one PCrdGrant reservation is not yet consumed.
   * - ``tx_empty_o``
     - No flit in a TX output register, no RetryAck queued and no request in
       the RXREQ buffer, which would still owe a RetryAck or an allocation.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Group
     - Checks
   * - Link credits
     - Per TX channel and lane, a flit is sent only while a credit returned
       earlier is held, and at most 15 are held. Per RX channel, a flit
       arrives only against a credit given earlier, at most ``RxDepth`` are
       outstanding, and no RXREQ credit precedes ``sf_ready_i``.
   * - Allocation
     - At most one allocation a cycle, always from a valid pick. The pick is
       never live and never in the free mask. Free and live masks are
       disjoint. Pool counters equal the free entries, and pools, live
       entries and the retiring index add up to ``NumEntries``. A victim
       finds a reserve entry. The walker pool stays within its size.
   * - Retry
     - A resend is never retried. Under quiesce no grant is sent and only
       resends and protocol errors are accepted. No ``allow_retry`` = 1
       request is accepted while its class queue is not empty. Queue
       lengths equal the number of requesters owed credits. Reservation
       counters add up to the total.
   * - Fairness
     - While a requester waits in its queue, no other requester of its class
       gets a second PCrdGrant.
   * - RetryAck bound
     - A shadow of the RetryAck queue counts, for each queued RetryAck, the
       other lane 1 flits sent and the cycles in which lane 1 could send. Both
       stay at three or below until the RetryAck is sent, RetryAcks leave in
       queue order, and no grant is sent while the queue is not empty.
   * - Handshakes
     - ``walk_bi``, ``snp``, ``rsp`` and ``dat`` inputs hold valid and payload
       until ready.
