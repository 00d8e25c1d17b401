rhn_sf
======

``rhn_sf`` holds the snoop filter: ``NumSets`` sets of 16 ways in four banks,
selected by set bits [1:0]. Every bank keeps its sets in one-port RAM behind
``rhn_ram_1p`` and runs its own five-stage pipeline. A set is read and written
whole, so every write is a read-modify-write of the set, and an operation that
follows a write to its set takes the new set by bypass instead of stalling. The
banks share four resources: the result port, the walk result port, the victim
probe to ``rhn_hazard`` and the victim output to ``rhn_ingress``.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``rhn_sf``
     - Routing of lookups, updates and walks to the banks, the lookup and walk issue
       slots, the probe arbiter, the reserve sample, the result and walk
       result registers and the victim multiplexer.
   * - ``rhn_sf_bank``
     - Lookup queue and update queue (4 deep each), walk slot, arbitration,
       set RAM, the RD, CMP,
       CHK and WR stages with their bypasses, and the victim pointer.
   * - ``rhn_sf_victim``
     - Way choice of an allocation.
   * - ``rhn_sf_clear``
     - Set counter of the clear after reset, shared by the banks.

Storage
-------

The set index is ``line[S-1:0]`` with *S* = log2(``NumSets``), the bank is
``line[1:0]`` and the tag is ``line[38:S]``. A bank holds ``NumSets`` / 4 sets,
addressed by ``line[S-1:2]``.

.. list-table:: Filter entry
   :header-rows: 1
   :widths: 24 16 60

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - The way holds a line.
   * - ``tag``
     - 39 - *S*
     - 29 at full size.
   * - ``state.sharers``
     - 16
     - Clusters with a copy.
   * - ``state.owner_valid``, ``state.owner``
     - 1 + 4
     - Owner of a shared-dirty or unique line.
   * - ``state.unique_owner``
     - 1
     - The line is unique.

The directory state is stored exactly as ``rhn_flow`` writes it (see the
directory encoding of ``rhn_flow``). An entry is 52 bits and a set 832 bits at
full size, so a bank is 256 words of 832 bits, which the RAM wrapper builds
from four ``fakeram7_256x256`` columns. An invalid way is stored as all zeros.

Pipeline
--------

An operation taken by its bank in cycle *a* passes the stages below. In the
unloaded budget *a* is cycle 3.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Cycle
     - Stage
     - Action
   * - *a*
     - ARB
     - The bank picks an operation and drives the RAM address. The RAM
       registers it at the end of the cycle.
   * - *a* + 1
     - RD
     - The RAM output is registered. A set write of this cycle replaces it.
   * - *a* + 2
     - CMP
     - Tag compare over 16 ways, state decode and way choice. The lookup
       result and the walk result are registered. A set write of this cycle
       replaces the set on its way into CHK.
   * - *a* + 3
     - CHK
     - ``res_valid_o`` or ``walk_valid_o``. The victim line is probed. The
       victim pointer moves. A set write of this cycle replaces the set on its
       way into WR.
   * - *a* + 4
     - WR
     - The set is written, ``victim_valid_o`` and ``done_valid_o`` are driven.

A WALK and a LOOKUP that writes nothing end in CMP. An allocating miss, an
UPDATE and every SfAllocate go on to WR.

The RAM read and the 16-way compare sit in different cycles, and the 64-entry
compare of the probe is in ``rhn_hazard``, behind the CHK register. The
longest paths in the unit start at ``probe_hit_i``: the write decision of WR
selects the bypass multiplexers and the arbitration of ARB.

Arbitration
-----------

Requests reach the filter through two ports, each accepting one request a
cycle. The lookup port carries LOOKUP, allocating or not. The update port
carries UPDATE and SfAllocate. Each bank has a queue of four for each port,
and both ports can enqueue into the same bank in the same cycle. A request
waits in its queue from the cycle after it is accepted.

In every cycle a bank takes at most one operation, in this order.

1. A bank that writes its set in this cycle takes nothing, because the RAM has
   one port. A replayed allocation writes nothing and does not block.
2. The head of the update queue.
3. The head of the lookup queue, if it also wins the lookup issue slot. One
   LOOKUP a cycle enters the four banks, granted round robin among the banks
   that want it, so every result leaves exactly three cycles after its
   arbitration and no output queue is needed.
4. The walk slot, when no flow request issued. One walk a cycle enters the
   banks, also round robin, so walk results leave one a cycle.

Steps 2 and 3 trade places when both heads wait and the last flow request
that the bank took was an update. The lookup head then wants the issue slot,
and if another bank wins the slot the update head is taken in its place.
Updates therefore cannot hold back lookups for more than one issue in a row
while the slot is free, and updates never wait behind more than one lookup.
The last-taken bit changes only when a flow request issues, so walks do not
affect it.

The two queues do not change the order rules of the pipeline. Only the head
entry of a line sends filter requests, and it sends its UPDATE only after its
lookup result, so a LOOKUP and an UPDATE of one line are never queued or in
the pipeline together. Operations on different lines of one set are ordered
by the bypass of the bank pipeline, whichever queue they came from.

A walk thus waits while its bank has flow requests, but not for long. Once
it has waited 8 cycles, neither queue is served until the walk has issued, so
a bank kept busy by both ports still serves its walk within 9 cycles plus the
turns of the other banks' walks.

``lookup_ready_o`` and
``update_ready_o`` are the space of the request's queue in the request's
bank, and ``walk_ready_o`` is the emptiness of the walk slot of its bank, all
gated by ``ready_o``.

Operations
----------

.. list-table:: Lookup result (``sf_result_t``), one a cycle, three cycles after ARB
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``hit``, ``way``, ``state``
     - The way that holds the line and its state. On a miss ``state`` is 0,
       and ``way`` is the chosen way of an allocating miss, otherwise 0.
   * - ``alloc_pending``
     - An allocating miss reports a done event later. Otherwise the chosen way
       is written in WR without fail.

.. list-table:: Done events (``sf_done_t``), per bank, in WR
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Sent for
   * - ``SfDoneUpdate``
     - Every UPDATE, ``way`` as requested.
   * - ``SfDoneAlloc``
     - An SfAllocate or an allocating miss with ``alloc_pending`` that wrote
       its way. ``way`` is the written way.
   * - ``SfDoneReplay``
     - The same operations when nothing was written. ``way`` is the
       candidate. The flow engine issues SfAllocate again.

A LOOKUP with ``allocate`` = 0 only reads. An allocating LOOKUP that hits
writes nothing. An allocating miss writes the new tag with the requester as
the only sharer and no owner. An UPDATE writes ``state`` into ``way``, or
invalidates the way when ``invalidate`` is set. It writes only if the way holds
the line, which the flow engine guarantees and an assertion checks. An
SfAllocate behaves as an allocating LOOKUP, but gives no lookup result and
always a done event.

A WALK reads its set and reports in ``walk_match_o`` every valid way that
lists a cluster of ``walk_exit_i`` as sharer or owner, or whose bit is set in
``walk_disabled_i``. ``walk_line_o`` carries the line of every valid way. The
masks are taken with the walk request.

Allocation and victims
----------------------

The way choice uses the set that CMP compares. It is the lowest invalid way
enabled in ``way_enable``. If every enabled way is valid, it is the first
enabled way after the bank's victim pointer, counting upwards and wrapping.
The pointer of every bank is 0 after reset.

The candidate is taken again from the set that enters CHK, which holds the
write of the CMP cycle. If the candidate way holds a line there, the operation
has a victim. In CHK a bank with a victim requests the probe. One bank a cycle
is granted, round robin, and its candidate line goes out on ``probe_valid_o``
and ``probe_line_o``. ``rhn_hazard`` answers on ``probe_hit_i`` in the next
cycle. In the same CHK cycle ``victim_avail_i`` is registered. The operation
writes its set in WR if none of the following holds, and is replayed
otherwise.

- A set write in its CHK cycle went to the candidate way (the candidate is
  busy).
- It has a victim and its bank was not granted the probe.
- It has a victim and ``probe_hit_i`` is set.
- It has a victim and ``victim_avail_i`` was low in CHK.

When the write takes a victim, ``victim_valid_o`` carries the victim's line
and its state from the set that entered CHK, in the cycle the set is written.
Because only the granted bank can take a victim, at most one victim leaves
a cycle. ``rhn_ingress`` lowers ``victim_avail_o`` when its last reserve entry
is being claimed in the same cycle, so two writes in consecutive cycles never
count the same free entry. No reserve entry is held by a waiting or replayed
operation.

In CHK the victim pointer moves to the candidate when the candidate has a
victim or is busy, whatever the outcome. A replayed allocation therefore tries
the next way, and a set of live lines cannot hold an allocation on one way.
An allocation into a free way that is not busy leaves the pointer unchanged.

Bypass and visibility
---------------------

Each set write replaces the set copy of every operation of the same set in
RD, CMP and CHK, on its way into the next stage register. For an operation
taken in cycle *a* this gives the following view, which the testbench models
exactly.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - What
     - Writes and pointer moves it includes
   * - Hit, state, way choice, walk match
     - Set writes of cycle *a* + 1 and earlier, pointer moves of cycle
       *a* + 1 and earlier.
   * - Victim of the candidate, victim line and state
     - Set writes of cycle *a* + 2 and earlier.
   * - Busy candidate
     - A set write in cycle *a* + 3 to the candidate way.
   * - Written set
     - Set writes of cycle *a* + 3 and earlier, plus its own way.

An allocating LOOKUP that misses reports ``alloc_pending`` = 1 when the
candidate has a victim, or when the operation taken in cycle *a* - 1 by the
same bank is an UPDATE or an allocation in the same set whose way is the
candidate. The second condition covers the write that may land on the
candidate in the CHK cycle. With ``alloc_pending`` = 0 the write in WR is
certain.

Hits need no such care. Only the head transaction of a line uses the filter,
so no write to a line is in flight when that line is looked up.

Clear after reset
-----------------

After reset every bank writes zeros to one set a cycle, all banks together,
from index 0 upwards. ``ready_o`` rises in cycle ``NumSets`` / 4 after reset,
counting the first cycle out of reset as cycle 0. Until then
``lookup_ready_o``, ``update_ready_o`` and ``walk_ready_o`` are low, and ``rhn_ingress`` gives no RXREQ credit.
``idle_o`` is high when ``ready_o`` is high and no operation is queued, in a
walk slot, in a stage or in an output register.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``ready_o``
     - out
     - The clear after reset is done.
   * - ``lookup_valid_i``, ``lookup_i``, ``lookup_ready_o``
     - in
     - LOOKUP from ``rhn_flow``. ``lookup_i`` holds while not accepted.
   * - ``update_valid_i``, ``update_i``, ``update_ready_o``
     - in
     - UPDATE or SfAllocate from ``rhn_flow``. ``update_i`` holds while not
       accepted. The two ports never carry the same entry in one cycle.
   * - ``res_valid_o``, ``res_o``
     - out
     - Lookup result, from a register.
   * - ``done_valid_o[b]``, ``done_o[b]``
     - out
     - Done event of bank *b* in its WR cycle.
   * - ``victim_valid_o``, ``victim_o``
     - out
     - Victim line and directory state, in the cycle its set is written.
       Always taken.
   * - ``victim_avail_i``
     - in
     - ``rhn_ingress`` has a victim-reserve entry that no claim of this cycle
       takes.
   * - ``probe_valid_o``, ``probe_line_o``
     - out
     - Victim candidate to ``rhn_hazard``.
   * - ``probe_hit_i``
     - in
     - Answer to the probe of the previous cycle.
   * - ``walk_valid_i``, ``walk_set_i``, ``walk_exit_i``, ``walk_disabled_i``,
       ``walk_ready_o``
     - in
     - Walk request from ``rhn_cfg``. Only ``walk_set_i[S-1:0]`` is used.
   * - ``walk_valid_o``, ``walk_match_o``, ``walk_line_o``
     - out
     - Walk result, from a register, one a cycle.
   * - ``idle_o``
     - out
     - No operation in the unit.

Assertions
----------

The unit asserts one result, one walk result, one probe grant and one victim a
cycle, a victim only in a set-write cycle with its done event, no read and
write of a RAM in one cycle, a set write only to the set read four cycles
before by the same operation, distinct tags in every written set, an UPDATE
that finds its line, an SfAllocate that misses, a write for every allocation
without done event, no request or walk accepted before ``ready_o``, stable
request and walk handshakes, an allocation with at least one enabled way, and
a probe answer only after a probe.

Verification
------------

The unit testbench in ``dv/unit/sf`` stands in for ``rhn_flow``,
``rhn_hazard``, the victim reserve of ``rhn_ingress`` and the walker. Its
reference model keeps the exact sets, ways and victim pointers and applies the
view rules above to every operation. It derives the ARB cycle of each
operation from its result, done event or walk result and checks the results,
done events, probe lines, victims and walk results, that a bank never reads
in its write cycle, and that every probe belongs to an operation that wanted
one. It answers probes from its own set of live lines and models the reserve
of four entries with its discount.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Covers
   * - ``clear``
     - A lookup offered from the first cycle after reset is taken in cycle
       ``NumSets`` / 4 and allocates way 0.
   * - ``hit_miss``
     - Hit and miss, allocation into an invalid way, state update,
       invalidation and reuse of the way.
   * - ``alloc_invalid``
     - The lowest invalid way is used first.
   * - ``victim_rr``
     - Victims in pointer order over 18 allocations with wrap-around, and an
       untouched pointer in another bank.
   * - ``victim_live``
     - A live candidate replays with the pointer moved, and the replay takes
       the next way.
   * - ``reserve``
     - Replays on an empty reserve, and four victims in consecutive cycles on
       one free entry, of which one is taken.
   * - ``bypass``
     - Updates and allocations back to back in one set.
   * - ``all_live``
     - Every way of a set live and four allocations waiting: they replay with
       no victim and no reserve entry held, and complete once the lines are no
       longer live.
   * - ``way_enable``
     - Way-enable masks for invalid ways and victims.
   * - ``walk``
     - Walk matches on exit clusters as sharer and owner, disabled ways and
       invalid ways, and walks in every bank between lookups.
   * - ``random``
     - Random lookups, allocations, updates, invalidations, walks, held lines
       and empty-reserve periods on eight sets, two a bank, with a final walk
       of every set.
   * - ``reset_traffic``
     - Reset in the middle of random traffic, a lookup in the first cycle
       after it, and traffic again.

``make unit UNIT=sf SEED=n`` runs every test at ``NumSets`` = 64 and 1024.
