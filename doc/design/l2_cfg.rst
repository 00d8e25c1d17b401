rhn_l2_cfg
==========

``rhn_l2_cfg`` holds the registers of the cluster cache, the error log, the
interrupt and the flush. The register map, the access types and the flush
sequence seen at the ports are those of *Rona-HN cluster cache* (sections
Register map, Flush, Idle and Reset). The unit has no RAM and keeps every
value in flip-flops with an asynchronous reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``rhn_l2_cfg``
     - APB input registers, decode and read multiplexer, ``RHN_L2_CTRL``,
       ``RHN_L2_IRQ_EN``, the flush-done bit, the error log, the idle flag,
       ``irq_o`` and ``cfg_o``.
   * - ``rhn_l2_cfg_walk``
     - Flush sequence, walker pass choice and offer register, the queues
       of passes in flight, walked sets and retried lines, and the two
       ``RHN_L2_FLUSH_STATUS`` counters.

APB transfer
------------

Every APB input is registered. A transfer is decided in its first access
cycle, from the registered setup phase, and ``pready_o`` is high from a
register in the next cycle, so every transfer has one wait state. Read data
and ``pslverr_o`` are captured in the deciding cycle. A write takes effect at
the end of the cycle in which ``pready_o`` is high. An access cycle that is
seen without its setup phase, because the setup fell in reset, is decided
as well, and the transfer completes normally.

An offset that is not in the register map, including one that is not a
multiple of 4, completes with ``pslverr_o`` and read data 0 and writes
nothing. Writes to read-only registers and reads of ``RHN_L2_FLUSH`` are
accepted without error. Write strobes select byte lanes. HOLD, START and the
W1C bits are all in lane 0.

The status fields of ``RHN_L2_STATUS`` are read from ``status_i`` in the
deciding cycle. IDLE is the registered AND of the idle conditions and
therefore lags the cache by one cycle. CLEAR_BUSY is the inverse of
``status_i.clear_done``, so it reads 1 while the pipe is in reset and during
the tag clear.

Hold
----

``cfg_o.hold`` is high while HOLD is set, while a flush is busy and until
the tag clear is done. It is formed from the next value of HOLD and from a
write to START in its completing cycle, not from the registers. Because
``rhn_l2_req`` registers it into ``req_ready_o``, the port then closes in
the cycle after the write completes, as the register map requires. The
extra logic is one compare of registered APB fields.

Flush
-----

A write of 1 to START while no flush is busy starts the sequence below. A
write while one is busy is ignored. Both progress counters are cleared at
the start.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - State
     - Action
     - Leaves when
   * - Idle
     - Nothing. FLUSH_BUSY is low.
     - START is written.
   * - Drain
     - ``hold`` is high. Accepted requests complete.
     - At least 4 cycles have passed, and no request slot and no MSHR is
       live, the link is up and the tag clear is done.
   * - Walk
     - Set passes and line passes are offered to the pipe while the link is
       up.
     - Every set has been walked, no line waits for a retry and no walker
       pass is offered or in flight.
   * - Finish
     - No passes.
     - At least 4 cycles have passed, and no MSHR and no buffer entry is
       live. FLUSH_DONE is set.

The 4-cycle wait covers the lag of the live counts behind the events that
change them: a request accepted in the cycle of the START write is in the
request table only at the end of the next cycle, and a buffer entry
allocated by the last line pass is counted a cycle or two after its P3.

Walker passes
~~~~~~~~~~~~~

The walker offers one pass at a time on ``walk_valid_o`` from a register
that holds its valid and payload until ``walk_ready_i``. The next pass is
chosen from registered state when the register is empty or being taken, so
a pass can enter P0 in every cycle. The choice, highest first:

1. A retried line pass, once a buffer entry has been freed since its retry.
2. The set pass of the next set, while fewer than two sets are walked and
   not yet finished.
3. A line pass of the lowest remaining valid way of the oldest walked set,
   while no line waits for a retry.

The result of every pass comes back on ``walk_result_valid_i`` in P3, in the
order the passes entered. The walker keeps every chosen pass in a queue of
four (``rhn_fifo``) until its result arrives, and chooses a new pass only
when the queue has room, so at most four passes are in the pipe. A set
result goes to the queue of walked sets (``rhn_fifo`` of two), whose head
supplies line passes. The head is popped in the cycle its last line pass is
chosen, or at once when it has no valid way, and SETS then counts one.
Because set passes go ahead of line passes, the next set's ways are usually
known before the current set runs out, and a walk costs about one cycle per
set plus one per valid line when the pipe takes every offer.

A line pass whose result has ``retry`` set found the buffer full. Its pass
goes to the retry queue (``rhn_fifo`` of four) and is offered again after
the next ``wb_freed_valid_i``. A free in the cycle of the retry result also
counts, because the pipe may have seen the buffer full before that free.
New line passes wait while a retry is queued, because they would find the
buffer full as well. Lines in flight and retried lines together never
exceed four, which sizes the retry queue.

Snoops go ahead of the walker in the pipe and can take a line between its
set pass and its line pass. The line pass then starts nothing. LINES counts
only line passes that started a WriteBackFull or an Evict.

Error log
---------

Errors arrive as one-cycle events from five units. When several arrive in
one cycle the first in the order link, MSHR, buffer, pipe, request table is
recorded. The log keeps the first error until software clears VALID.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Log update
   * - Error while VALID is clear
     - VALID set, code, node, TxnID, ID and line recorded. OVERFLOW set if
       another error arrived in the same cycle.
   * - Error while VALID is set
     - OVERFLOW set. The record is kept.
   * - W1C of VALID
     - VALID, CODE, ``RHN_L2_ERR_INFO`` and both address registers cleared.
       An error in the same cycle is recorded as if VALID had been clear.
   * - W1C of OVERFLOW
     - OVERFLOW cleared. An error in the same cycle with VALID still set
       sets it again.

Interrupt
---------

``RHN_L2_IRQ_STATUS``.ERR is VALID of the error log. FLUSH_DONE is set in
the cycle the flush leaves Finish, and a W1C in that same cycle leaves it
set. ``irq_o`` is a flip-flop loaded with the OR of the enabled status bits,
so it follows the status by one cycle.

Rules of the neighbours
-----------------------

The unit relies on these rules of the other units, which ``rhn_l2_pipe`` and
``rhn_l2_wb`` keep.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Rule taken by ``rhn_l2_cfg``
   * - Results of walker passes
     - ``rhn_l2_pipe`` returns exactly one result for every walker pass it
       takes, in the order taken. The walker asserts that kind and set match.
   * - ``valid_ways`` of a line pass result
     - Holds the bit of the pass's way when the line was still valid in P3
       (a transaction was started, or ``retry`` is set), and 0 when the line
       was already I.
   * - ``wb_freed_valid_i``
     - High in a cycle in which at least one buffer entry is freed.

Checks
------

The unit carries assertions on the APB protocol (access after setup, stable
access, one decision and a one-cycle ``pready_o``), on ``hold`` during a
flush and before the tag clear, on the error record, on the live counts
being in range, and in the walker on the pass handshake, the order of
results, the queue bounds, walker passes only in Walk and no MSHR live
during the walk.
