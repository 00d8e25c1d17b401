rhn_l2_pipe
===========

``rhn_l2_pipe`` is the main pipeline of the cluster cache. Every pass that
reads or changes a line's state goes through it once: cluster requests and
their replays, snoops, fills and the flush walker. Buffer sends take a pass
slot as well, so that the release of CopyBackWrData is ordered with the
snoops. The unit holds the tag array and decides each pass in P3 from the set
read in P1, the MSHR and buffer matches and the free entries. The data array,
the MSHRs and the writeback buffer belong to other units, which act on the P3
outputs. Passes on one set never overlap in P1 to P4, so the tag path needs
no bypass.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``rhn_l2_pipe``
     - Stage registers P1 to P3, the P4 and P5 set holds, the write hint for
       the bank check, the buffer send stages, the windows of freed MSHRs and
       buffer entries, and the marks kept per MSHR and per buffer entry.
   * - ``rhn_l2_pipe_arb``
     - P0: source priority, set interlock, tag bank check, merge slot
       reservation.
   * - ``rhn_l2_pipe_tags``
     - Tag RAM in four banks and the clear after reset.
   * - ``rhn_l2_pipe_lookup``
     - P2: tag compare, state decode, valid and held ways, victim.
   * - ``rhn_l2_pipe_victim``
     - Victim way and its 16-bit LFSR.
   * - ``rhn_l2_pipe_decide``
     - P3: the decision of every pass kind, the written set and the P3
       outputs.

Storage
-------

The set index is ``line[S-1:0]`` with *S* = log2(``NumSets``), and the tag is
``line[41:S]``. A way holds the tag and an ``l2_state_e``. An all-zero way is
in I, which is what the clear writes.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Item
     - Full size
     - Note
   * - Way
     - 35 bits
     - 32-bit tag, 3-bit state.
   * - Set
     - 280 bits
     - Eight ways, read and written whole.
   * - Bank
     - 256 × 280
     - ``rhn_ram_1p``, sets with ``set[1:0]`` = bank.
   * - Macros
     - 8
     - Two ``fakeram7_256x256`` columns per bank, the second holding 24 bits.

A tag write rewrites the whole set, built in P3 from the set read in P1 with
one way replaced. The interlock keeps every other pass of that set out of P1
to P3 meanwhile, so the copy is current.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work in the unit
   * - P0
     - One source is granted and its set drives the tag RAM address.
   * - P1
     - The RAM output is registered into P2. For request, snoop and fill
       passes ``lookup_valid_o`` and ``lookup_line_o`` go to ``rhn_l2_mshr``
       and ``rhn_l2_wb``.
   * - P2
     - Tag compare of eight ways, state of the hit way, valid ways, held ways
       from ``mshr_match_i``, victim, and the write hint for P3.
   * - P3
     - Decision. Tag write, allocations, outcome, snoop result, walker
       result, buffer release, data command, reads of store, fill and buffer
       data.
   * - P4
     - The pass's set is held while ``rhn_l2_data`` reads or writes the
       line.
   * - P5
     - The set of a read-merge pass is held while its merged line is
       written.

A pass taken in cycle *c* gives its P3 outputs in cycle *c* + 3. A request
taken in the first cycle it is offered therefore has its outcome, MSHR
allocation and data command three cycles later.

Unloaded latency
----------------

A request that meets an idle cache is offered to P0 from the port register
of ``rhn_l2_req`` in the cycle after its transfer, while its slot is written.
Cycle *t* is the transfer on the cluster port. A Load hit takes seven cycles
to ``rsp_valid_o``, against the specification's bound of eight.

.. list-table:: Load hit
   :header-rows: 1
   :widths: 12 16 72

   * - Cycle
     - Stage
     - Work
   * - *t*
     - port
     - ``req_valid_i`` and ``req_ready_o`` high, the request is registered.
   * - *t* + 1
     - P0
     - Line compare and insertion in the request table. The request is
       granted from the port register and its set read from the tag RAM.
   * - *t* + 2
     - P1
     - Set registered, line sent to the MSHR and buffer compares.
   * - *t* + 3
     - P2
     - Tag compare, state, matches returned.
   * - *t* + 4
     - P3
     - Done and a read command to the response.
   * - *t* + 5
     - P4
     - Data RAM read of both beats.
   * - *t* + 6
     - P5
     - Bank select in ``rhn_l2_data``, line into the response register.
   * - *t* + 7
     - port
     - ``rsp_valid_o``.

A Load miss follows the same path to P3 and takes seven cycles to ReadShared
on TXREQ, with a credit held. The pipe's share ends in P3 at *t* + 4, which
leaves four cycles of the bound of eight to ``rhn_l2_mshr`` and
``rhn_l2_link``. They take three.

.. list-table:: Load miss
   :header-rows: 1
   :widths: 12 16 72

   * - Cycle
     - Unit
     - Work
   * - *t* to *t* + 3
     - port, P0 to P2
     - As for a hit.
   * - *t* + 4
     - P3
     - Own, victim way to R, ``mshr_alloc_valid_o``.
   * - *t* + 5
     - ``rhn_l2_mshr``
     - Entry queued and picked into its TXREQ register.
   * - *t* + 6
     - ``rhn_l2_link``
     - Flit taken under a held credit into the port register.
   * - *t* + 7
     - port
     - ``txreq_valid_o`` with ReadShared.

These figures need an idle pipe. A pass of another line in the same set holds
a request in P0 until that pass has left P4, which adds up to four cycles, and
a higher source granted in the same cycle adds one. A miss with a valid
victim also sends WriteBackFull or Evict on TXREQ, and the link, which
alternates between the MSHRs and the buffer, may send that first.

Arbitration
-----------

The sources in priority order are snoops, fills, buffer sends, replays,
walker passes and new requests. A buffer send reads no tag and has no set,
so it can be taken whenever the slot is free. Every other source can be
taken when all of the following hold.

- The tag clear after reset is done.
- Its set is not the set of a pass in P1, P2, P3 or P4, or of a read-merge
  pass in P5.
- Its bank is not the bank of the pass in P3 when that pass may write its tag.
- The slot is not reserved for a merge write.

The highest source that can be taken is taken. A blocked source does not
block the others, but a pass of a lower source never has the set of a
waiting snoop, because the same interlock and bank check apply to it.

The write hint is registered in P2. It is low only when P2 already knows that
P3 writes no tag: a load hit, a store to UD, a store that upgrades, a
maintenance request that goes straight to the home, a request that matched
an MSHR or buffer entry, a snoop that misses the array or hits the buffer, a
fill of a maintenance request or without a way, and a walker set pass. The
bank check therefore never waits on the P3 decision.

A pass taken with ``partial`` set (a partial store, or a fill that merges a
partial store into a line kept by MakeReadUnique) reads its line in P4 and
merges and writes it in P5, in the data RAM slot of the pass behind it. The
P0 slot in the next cycle therefore takes nothing.

A buffer send moves through P1 to P3 beside the tag passes, and in its P3
``wb_release_valid_o`` tells ``rhn_l2_wb`` to send the entry's CopyBackWrData.
Snoop passes reach P3 one at a time in the same order, so the Resp of the
data agrees with every snoop answered from the entry.

Lookup
------

A way hits when its state is not I and its tag matches. The hit may be in R,
which only a line with an outstanding miss or an invalidated MakeReadUnique
has. The valid ways are the ways in SC, UC, UD or SD.

The victim is the lowest way in I. If there is none, it is a way in SC, UC,
UD or SD that is not in ``mshr_match_i.held_ways``, picked by rotating those
ways by the LFSR's low three bits and taking the lowest. If there is no such
way either, the set has no victim. The LFSR (x^16 + x^14 + x^13 + x^11 + 1,
seed 0xACE1) steps in P3 on every miss that allocates.

Decisions
---------

Requests
~~~~~~~~

Every request pass reports an outcome. The rows are tried in order.

.. list-table::
   :header-rows: 1
   :widths: 14 16 18 14 20 18

   * - Request
     - Line in P2
     - Outcome
     - Tag write
     - Data command
     - Allocation
   * - any
     - MSHR
     - ParkMshr on it
     - none
     - none
     - none
   * - any
     - buffer entry
     - ParkWb on it
     - none
     - none
     - none
   * - Load
     - SC, UC, UD, SD
     - Done
     - none
     - read to response
     - none
   * - Store
     - UC, UD
     - Done
     - UD
     - write, or read-merge when partial, from store
     - none
   * - Store
     - SC, SD
     - Own
     - none
     - none
     - MakeReadUnique holding the way
   * - Load, Store
     - I
     - Own
     - victim way to R with the new tag
     - dirty victim read to the buffer
     - ReadShared or ReadUnique with the way; WriteBack or Evict for a
       valid victim
   * - CleanShared
     - UD, SD
     - ParkWb on the new entry
     - I
     - read to the buffer
     - WriteBack
   * - CleanInvalid
     - SC, UC, UD, SD
     - ParkWb on the new entry
     - I
     - read to the buffer when dirty
     - WriteBack or Evict
   * - CleanShared
     - SC, UC
     - Own
     - none
     - none
     - CleanShared holding the way
   * - CleanShared, CleanInvalid
     - I
     - Own
     - none
     - none
     - CleanShared or CleanInvalid

A row that needs an MSHR, a buffer entry or a victim way that is not there
reports ParkResource and changes nothing. Every WriteBack and Evict carries
``from_sd`` from the state the line left. A maintenance request parked on its
own WriteBack or Evict wakes when the entry is freed and then finds the line
in I, so its second pass sends it to the home.

The MSHR and buffer compares are made in P1, so the matched entry can be
freed before P3, and a request parked on it would never wake. The unit
registers ``mshr_freed_valid_i`` and ``wb_freed_valid_i`` with their IDs, and
a request whose matched entry was freed in its P1, P2 or P3 cycle reports
Replay instead of parking. A request that would report ParkResource reports
Replay when an MSHR or buffer entry is freed in its P3 cycle.

Snoops
~~~~~~

A snoop pass always reports ``snoop_result_o``. The answer and the next state
follow the snoop tables of the cluster cache specification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line in P2
     - Action
   * - WriteBack entry, not yet snooped or released
     - SnpRespData_I_PD. The entry is marked snooped and its line read for
       the snoop slot (``L2DataWbRead``).
   * - WriteBack entry, snooped or released; Evict entry
     - SnpResp_I.
   * - SC, UC, UD, SD
     - The table's response and next state. The line is read for the snoop
       slot when the answer carries data or forwards it. A next state of I
       is written as R when the MSHR of the line is a MakeReadUnique.
   * - R, or not present
     - SnpResp_I, nothing written.

A WriteBack entry is marked spent in the unit when a snoop pass takes its
data or a buffer send releases it, and the mark is cleared when the entry is
allocated again. ``wb_match_i.snooped`` is used as well. Because the unit
keeps its own record of its P3 outputs, a snoop whose compare came before a
release or before an earlier snoop's mark still answers SnpResp_I.

The unit marks every MSHR allocated for a MakeReadUnique. Only such an MSHR
turns an invalidated way into R. A CleanShared also holds its way against
victims, but a snoop that invalidates the line writes I.

A forwarding snoop that finds SC answers SnpResp_I without a forward, writes
I (R for a MakeReadUnique) and logs ``L2ErrSnoopState``. A snoop opcode
outside the table changes nothing, answers SnpResp with the state kept (I
for a line that is not in the array) and RespErr NDERR, and logs
``L2ErrSnoopOpcode``.

Fills
~~~~~

A fill pass reports ``fill_done`` and answers the fill's slot with Done. Its
data command always goes to the response, with ``error`` set after an error
completion. The rows are tried in order.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Fill
     - Tag write
     - Data command
   * - CleanShared, CleanInvalid, error or not
     - none
     - none
   * - Error, or kept copy expected but the way is in R
     - I when the way is in R, otherwise none
     - none, with ``error``
   * - Data, with a way
     - the fill's state
     - write from the fill line, with the store merged for a Store
   * - No data (MakeReadUnique answered by Comp), Store
     - the fill's state
     - write, or read-merge when partial, from store

Walker
~~~~~~

A set pass returns the set's valid ways. A line pass on a way in SC, UC, UD
or SD allocates a buffer entry (WriteBack when dirty, Evict otherwise),
writes I and reads a dirty line to the buffer. Without a free entry it
returns ``retry`` and changes nothing. A line pass on a way in I or R returns
without a change. The result of a line pass carries in ``valid_ways`` only the
bit of its own way, set when the way was valid in P3 and clear when a snoop
has taken the line since the set pass. Every walker pass gets exactly one
result, in the order the passes were taken.

Clear after reset
-----------------

After reset each bank writes zeros to one row a cycle, all banks together.
``clear_done_o`` rises ``NumSets`` / 4 cycles after reset, counting the first
cycle out of reset as cycle 0, and no source is taken before.

Timing
------

The unit is built for 360 MHz on ASAP7. No RAM output goes through logic
before a register, and no search loops over a RAM.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Longest path
   * - P0
     - Five 10-bit set compares and one bank compare per source from
       registers, priority over six sources, the set multiplexer and the
       bank decode to the tag RAM address and enable.
   * - P1
     - Macro clock-to-output and the 4:1 bank multiplexer into the P2
       register.
   * - P2
     - Eight 32-bit tag compares from the P2 register, the 8:1 state
       multiplexer, the victim rotation and priority, and the write hint.
   * - P3
     - The decision from registers, ``mshr_free_valid_i``,
       ``wb_free_valid_i`` and the freed-entry compares, to the tag write
       data and the P3 outputs. The read addresses of the store, fill and
       buffer RAMs in the other units start here.

The MSHR and buffer compares are in their units, between ``lookup_line_o``
from the P1 register and their registered ``match_o``.

Ports
-----

The ports are those of the pipe in the cluster cache units chapter, with the
freed MSHRs and buffer entries added, which the Replay rule needs.

.. list-table::
   :header-rows: 1
   :widths: 24 7 22 47

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``mshr_freed_valid_i``
     - in
     - logic
     - An MSHR was freed (``freed_valid_o`` of ``rhn_l2_mshr``).
   * - ``mshr_freed_id_i``
     - in
     - ``l2_mshr_id_t``
     - The MSHR freed.
   * - ``wb_freed_valid_i``
     - in
     - logic
     - A buffer entry was freed (``freed_valid_o`` of ``rhn_l2_wb``).
   * - ``wb_freed_id_i``
     - in
     - ``l2_wb_id_t``
     - The entry freed.

``busy_o`` is high while a pass or a buffer send is in P1 to P5. A pass in P0
is left out, so that ``busy_o`` is a function of registers only and cannot
close a loop through the walker's ``walk_valid_o``.

The parameter ``NumSets`` (default ``L2NumSets``) is a power of two from 64
to 1024.

Assertions
----------

The unit asserts no read and write of a tag bank in one cycle, no pass
before the clear is done, one pass or buffer send a cycle, at most one pass
per set in P1 to P4, a tag write only after a high write hint, an empty P4
in every merge write cycle, a read-merge only for a pass that reserved its
slot, unique tags and known states in every set read, a hit in R only with a
matching MSHR, a line in the array or the buffer but not both, allocations
only of free entries and never of the same MSHR or entry in two consecutive
cycles, a response for every Done outcome, no change on a resource park, a
tag write by a snoop only on a held line, and fills that find their line in
a valid state or R with a valid new state (UD for a Store).
