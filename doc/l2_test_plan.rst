Cluster cache test plan
=======================

Pipeline unit testbench
-----------------------

``rhn_l2_pipe`` is the only unit of the cluster cache with a testbench of its
own (``dv/unit/l2_pipe``). The testbench drives the pipe at its ports as the
unit chapter lists them and checks every decision against a reference written
from *Rona-HN cluster cache* (Line states, Cluster operations, Victims,
Completions, Snoops) and from the pipeline stages of the unit chapter. It runs
under Verilator with assertions on, from random initial state, at 64 sets and
at the full 1,024 sets.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Behaviour
   * - Request table
     - Takes requests into random free slots and offers only the oldest live
       request of a line, on ``new`` for a first pass and on ``replay`` once
       woken. Own waits for the fill pass of its MSHR, ParkMshr and ParkWb
       wake when that MSHR or buffer entry is freed, ParkResource wakes on
       any freed MSHR or buffer entry, and Replay goes back to ``replay`` at
       once. A slot not answered within 6,000 cycles is a failure, and so is
       a park on an entry that is already free or a ParkResource with no
       MSHR or buffer entry live to wake it.
   * - MSHRs
     - 32 entries, of which a test can make only some free. Each completes
       after a random delay as the completion table allows, with an error
       completion at a chosen rate. A MakeReadUnique whose way is in R
       always completes with data. The fill pass is offered when the
       completion is whole, and the MSHR is freed no earlier than the cycle
       after ``fill_done`` (CompAck no earlier than P4). At most one MSHR is
       freed a cycle. The P2 match reports the MSHR of the line and the ways
       of the set that live MSHRs hold.
   * - Writeback buffer
     - 32 entries, of which a test can make only some free. An Evict is freed
       at its Comp, a WriteBack asks for a buffer send after CompDBIDResp and
       is freed three to six cycles after its release. At most one entry is
       freed a cycle. The P2 match reports the entry, its kind and its
       snooped mark.
   * - Snoop slots
     - Eight slots. The snoops of a test enter in order. As a home that keeps
       its rules would, the testbench sends no snoop for a line whose MSHR has
       its completion until that MSHR is freed, nor for a line whose WriteBack
       has CompDBIDResp, and it sends no completion, Comp or CompDBIDResp for
       a line while a snoop of the line is waiting. Only
       l2pipe_snoop_after_writeback_release breaks this.
   * - Walker
     - Set passes, then one line pass per valid way returned, and a line pass
       that returns ``retry`` again after the next freed buffer entry.
   * - Data array
     - Runs every data command on an array of lines, with store, fill and
       buffer lines from the other stand-ins. A read uses the one-port RAM in
       P4 and a read-merge-write also in P5. A partial store written without
       a read leaves its other bytes undefined. Every line sent to the
       response port, a snoop slot or the buffer is compared with the
       reference, and two uses of the RAM in one cycle fail.

The reference holds the tag and state of every way and the data of every
valid line. Each pass is matched with its P3 outputs three cycles after it
was taken, and the reference then predicts the whole decision from the state
at that moment, the P2 matches and the free MSHR and buffer entry offered in
that cycle: outcome, MSHR and buffer allocations, store, fill and buffer
reads, the data command, ``fill_done``, the snoop result, buffer marks and
releases, walker results and error events. A victim is checked as the lowest
invalid way, or when every way is valid as a valid way outside
``held_ways``. A request whose matched MSHR or buffer entry is freed at the
end of its P1 or P2 cycle must get Replay, and one freed at the end of P3 may
get Replay or the park. A ParkResource decided while an MSHR or buffer entry
was freed during the pass may instead be Replay. A maintenance writeback may
park when no MSHR is free.

In every cycle the testbench also checks that at most one source is taken,
that no source waits behind one of lower priority unless the set interlock,
the tag bank of the P3 pass or the cycle after a partial pass can hold it,
that a snoop waits only for those, that no pass enters while a pass of its
set is in P1 to P4 or in P5 with a merge write, that no pass enters in the
cycle after a pass with ``partial`` set, that no pass
enters the tag bank that P3 writes, that the P1 compare names the line of the
pass, and, in l2pipe_busy, that ``busy_o`` is high while a pass is in P1 to
P4. In reset no
source is taken and no decision is valid, and after reset no pass is taken
before ``clear_done_o``, which must rise within ``NumSets`` / 4 + 8 cycles.

Running
~~~~~~~

``make unit UNIT=l2_pipe SEED=n`` builds both sizes and runs every test on
each, one run per test, and ``make test`` does so with the other unit
testbenches. ``make -f dv/unit/l2_pipe/unit.mk TEST=name run`` runs one test.
Each run prints ``PASS``, or ``FAIL`` with the first errors of its log, each
with the test, the cycle, the pass and the outputs seen and expected. A test
listed in ``dv/tests/cases/known_failing.txt`` reports ``KNOWN FAIL`` or
``XPASS`` instead and does not fail the run. ``+TRACE`` prints every decision
with the set as the reference holds it afterwards.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Checks
     - Rule or finding covered
   * - l2pipe_state_table
     - Load, full and partial Store, CleanShared and CleanInvalid on a line
       in I, SC, UC, UD and SD, each followed by a Load of the line.
     - Cluster operations, Victims, Completions
   * - l2pipe_snoop_table
     - The thirteen snoop opcodes and an unknown one against every state,
       each followed by SnpOnce to read the state left. Snoops to a line in
       R, and two snoops each to a buffered WriteBack and a buffered Evict.
     - Snoops (both tables), error codes 8 and 9
   * - l2pipe_back_to_back
     - Loads and Stores to eight lines of one set offered back to back,
       twelve requests to one line, and Stores and Loads over four sets of
       one tag bank.
     - set interlock, tag bank rule, read-merge-write of partial stores
   * - l2pipe_snoop_after_fill
     - A snoop offered in the cycle after a fill pass entered, to the filled
       line and to another line of its set, after Loads and partial Stores.
     - snoops answered from the state at their pass
   * - l2pipe_fill_then_compack
     - CompAck released in the cycle after ``fill_done`` and a snoop of the
       line right after it. Error completions of ReadShared and ReadUnique.
     - CompAck, Error completions
   * - l2pipe_make_read_unique
     - Stores to SC and SD lines whose MakeReadUnique is held while
       SnpUnique, SnpCleanInvalid, SnpMakeInvalid or SnpUniqueFwd sets the
       way to R, ten misses to the same set meanwhile, and the data fill
       with the Store merged. One variant has no snoop.
     - Snoop meeting an outstanding transaction, Victims (held ways),
       protocol model counterexample 6
   * - l2pipe_replay_order
     - Ten misses with two MSHRs free, and a chain of six requests to one
       line behind them.
     - resources, per-line order, replay ahead of new requests
   * - l2pipe_full_resources
     - Misses and maintenance requests with every MSHR busy, and misses to a
       full set with the buffer full. The parked requests change nothing: the
       victims stay in the array and answer snoops from it.
     - resources (park with nothing changed)
   * - l2pipe_all_reserved
     - Eight misses hold every way of a set in R, then a Load and a partial
       Store to the set park until the fills free the ways.
     - resources (every way in R or held)
   * - l2pipe_walker
     - A flush walk over every set with a buffer of two entries and snoops
       on the walked lines. Every set is empty after it.
     - Flush
   * - l2pipe_evict_comp_in_decision_cycle
     - A Load to a victim whose Evict is held, with the Comp freeing the
       entry at the end of the request's P0, P1, P2, P3 and P4 cycles.
     - pipeline model counterexample 1 (Replay)
   * - l2pipe_request_behind_pending_compack
     - A request behind a filled MSHR whose CompAck is held, with the MSHR
       freed at the end of the request's P0 to P4 cycles.
     - pipeline model decision (ParkMshr) and counterexample 1
   * - l2pipe_snoop_after_compack_sees_fill
     - A Load miss, then SnpShared offered in the cycle after the MSHR is
       freed, which must be answered SnpResp_SC.
     - pipeline model counterexample 2, protocol model counterexample 4
   * - l2pipe_partial_store_then_fill
     - A partial store hit with a fill, a snoop and new requests held back
       and released so that they are offered in the cycle after it, and a
       MakeReadUnique completed by Comp with a partial Store followed by a
       fill.
     - pipeline model counterexample 3
   * - l2pipe_fill_slot_reused_after_compack
     - Twenty-four misses and Loads through one MSHR freed in the cycle after
       each ``fill_done``, with the data of every fill checked.
     - pipeline model decision (fill row read in P4)
   * - l2pipe_tag_write_holds_p0
     - Stores that write the tags of four sets of one tag bank, interleaved
       with Loads and snoops of the other three.
     - pipeline model decision (tag bank), tag bank rule
   * - l2pipe_mru_comp_partial_store
     - MakeReadUnique from SC and SD completed by Comp with a partial Store,
       then a Load of the merged line.
     - pipeline model decision (read-merge-write after Comp)
   * - l2pipe_snoop_after_writeback_release
     - A snoop sent, outside the home's rules, after the CopyBackWrData of a
       WriteBack from UD or SD has been released and before its entry is
       freed. The buffer answers SnpResp_I.
     - Snoop meeting an outstanding transaction (WriteBackFull in the
       buffer, not yet snooped)
   * - l2pipe_reset_traffic
     - Random traffic cut by a reset three times, then a request and a
       snoop offered from the first cycle after reset.
     - Reset, Access in the first cycle after reset
   * - l2pipe_random
     - Eight phases of random requests and snoops over 56 lines of four
       sets (two of one tag bank), with random MSHR and buffer limits,
       completion delays, error completions and gaps in every source.
     - all of the above
   * - l2pipe_busy
     - ``busy_o`` in every cycle of six isolated writebacks with their buffer
       sends and of sparse random traffic.
     - ``busy_o`` of the unit chapter (a pass in P0 to P5)

Top-level testbench
-------------------

The testbench of ``rhn_l2_top`` (``dv/l2/tb``) drives the cluster port, stands
a behavioural home in for the fabric and compares everything the cache sends
with a transaction-level reference model in C (``dv/l2/model``), called over
DPI. The model and the tests are written from *Rona-HN cluster cache* alone.
The testbench builds at 64 sets and, for the flush target, at 1,024 sets.

Reference model
~~~~~~~~~~~~~~~

The model keeps the state and data of every line, the request slots with
their per-line order, the MSHRs, the buffer entries, the unused-grant count
and refused list of each home, and the error log. It is told every transfer
at the ports in the cycle it happens, the cache's outputs of a cycle before
its inputs, and it predicts from them:

- every cluster response, with its error bit and the data of a Load,
- every request on TXREQ (opcode, TxnID, target, ``allow_retry``,
  ``p_crd_type``, ``exp_comp_ack``) from the state of the line and the request
  at the head of its line,
- every CompAck, snoop response, SnpRespData, forwarded CompData and
  CopyBackWrData, with every field and beat,
- the error log (valid, overflow, code, node, TxnID, ID and line).

Where the specification leaves a choice to the cache, the model takes the
first message that shows the choice and checks that it fits one allowed
order. A snoop may have passed before or after the fill whose completion is
whole and before or after the hits waiting at the head of its line, and it
may find its line in the buffer when the line could have left as a victim,
for its own maintenance request or for the walker. The first response or data
beat of the snoop picks the order, and the line's state and data follow
that order. A SnpRespFwded that fits orders with different data leaves the
choice to its first CompData beat, or to the next event of its line if that
comes first. Because a response can leave the cache later than a message
caused by a later pass, three more orders are accepted: a hit answered after
a snoop of its line may have been performed ahead of it when the snoop's
answer is the same either way, a snoop not yet answered may have passed ahead
of a request of its line that fits only the state after it, and a snoop that
arrived before its line left for the buffer may have been answered from the
array when the line still leaves by the same message.

A snoop that arrived while its line had a buffer entry may have passed before
the entry was freed, by an error Comp, an Evict's Comp or the last
CopyBackWrData beat, so the model keeps the freed entry's answer for it. A
snoop answered after CompDBIDResp may have passed on either side of the
CopyBackWrData release. The Resp of the first CopyBackWrData beat decides:
Resp I makes the oldest snoop not yet answered the one that took the data,
and UD_PD or SD_PD leaves only SnpResp_I for every later answer.

The cluster receives a response in the cycle it is on the port. A request
with the same ID transferred in that cycle or later is a new request, and
one transferred in an earlier cycle finds the slot in use and is dropped.
The monitor therefore hands the model a cycle's response before its
request. The victim way is not predicted: a WriteBackFull or Evict is
checked to leave a set with no invalid way, from a line that is valid and
not held, and a set may not be left owing a victim at the end. A victim can
leave before the request of its miss, and its way then counts as reserved
as long as a miss of the set is waiting for it. A
MakeReadUnique sent after a snoop took the copy of its line is accepted as
having lost its copy. During a flush the walk must not begin while a request
or an MSHR is live, no request may be sent after it began, and every line
must be invalid when the flush reports done.

At the end of a test the model requires that every request was answered,
every MSHR, buffer entry and snoop retired, and no refused request or victim
is left over. ``make -f dv/l2/model/model.mk check`` runs a C check of the
model's tables (the snoopee table for the thirteen opcodes on every state,
the request and completion tables, retry, victims, buffer crossings, flush
and the logged errors), in which every wrong answer offered must be caught.

Behavioural home
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Behaviour
   * - Order
     - One transaction per line at a time. Requests of the cache and
       operations of other agents wait in a queue per line, and another
       agent's operation can be placed ahead of a request already waiting.
   * - Directory
     - Lists the cluster as not holding, shared, unique or owner of each
       line, from the completions it grants and from every snoop response.
       Memory holds the latest value of each line in the home's order and
       takes the data of every pass-dirty response.
   * - Completions
     - CompData from the home, from a memory node (direct) or from another
       cluster (forwarded, UD_PD for a ReadUnique at times), and RespSepData
       with DataSepResp in either order, the data from the home or a memory
       node. MakeReadUnique gets Comp_UC while the cluster is listed and data
       otherwise. Beats arrive in either order and flits of different
       transactions are reordered by random delays. CompDBIDResp and the
       Comp of an Evict can have a delay range of their own.
   * - Retry
     - Refuses a first send at a set rate with RetryAck and a random
       PCrdType, and sends the PCrdGrant later or ahead of the RetryAck.
   * - Errors
     - Comp with NDERR for reads and WriteBackFull, CompData or DataSepResp
       with DERR, a snoop opcode outside the table and forwarding snoops to
       a shared copy, each at a set rate. The cluster port can reuse a live
       ID.
   * - Snoops
     - Other agents read shared, read unique, read once, clean or write the
       line, and send the matching snoop, forwarding ones included, also
       across the cache's own MakeReadUnique, WriteBackFull and Evict.
       Snoops outside the home's rules go to lines the home does not list,
       across the cache's own outstanding reads. A test can also send a
       SnpOnce with a read completion, due between two cycles before its
       first flit and eight after it, so that it meets the fill. SnpOnce
       leaves every state as it was and the directory stays right.
   * - Link
     - Gives transmit credits at a set rate up to 15 per channel, only while
       the link is up, and sends on receive channels only against the
       credits the cache gave. Credit pulses are dropped when the cache is
       reset, because the cache counts a credit for every cycle a pulse is
       high.

A test fails when the cluster driver has not issued all of its requests
within 800,000 cycles.

At the end of every test the testbench requires ``RHN_L2_STATUS`` to show
the cache idle with no live slot, MSHR or buffer entry, and the error
registers to hold what the model predicts, so an error that the test did not
provoke fails it. When two errors come in the cycle of the first, the record
depends on the priority of their sources and only VALID and OVERFLOW are
compared.

Port assertions
~~~~~~~~~~~~~~~

Concurrent assertions on every port run in every test (``rhn_l2_tb_sva``).
A failure is counted as a test error. Reset here means ``rst_ni`` low and the
two cycles after it rises.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Holds
   * - OutputsQuietInReset
     - In reset, ``req_ready_o``, ``rsp_valid_o``, every transmit valid and
       credit output, ``pready_o``, ``pslverr_o`` and ``irq_o`` are low, and
       ``link_up_o`` is low while ``rst_ni`` is low.
   * - NoFlitWhileLinkDown, NoCreditWhileLinkDown
     - A flit or credit leaves only while ``link_up_o`` is high and
       ``link_up_i`` is high in that cycle or one of the two before.
   * - TxreqFlitHasCredit, TxrspFlitHasCredit, TxdatFlitHasCredit
     - A flit leaves only against a credit pulsed at least three cycles
       earlier and not yet used.
   * - TxCreditsAtMostFifteen
     - The testbench never gives a transmit channel more than 15 credits.
   * - RxCreditsWithinBuffers
     - The cache never has more than 8 credits out on RXRSP, RXDAT or RXSNP.
   * - RxrspFlitHasCredit, RxdatFlitHasCredit, RxsnpFlitHasCredit
     - The testbench sends a flit only against a credit of the cache.
   * - TxreqTxnIdInRange
     - WriteBackFull and Evict use TxnIDs 64 to 95, every other request 0
       to 31.
   * - SnoopResponseNamesLiveSnoop, SnoopDataNamesLiveSnoop
     - SnpResp, SnpRespFwded and SnpRespData name a snoop received and not
       yet answered.
   * - RequestHeldUntilTaken
     - A cluster request stays valid and unchanged until it is taken.
   * - ResponseForLiveId
     - A cluster response names an ID that was taken and not yet answered.
   * - ApbReadyInAccess, ApbHeldUntilReady
     - ``pready_o`` comes only in an access phase, and the testbench holds
       select, address, direction and data until it does.

Tests
~~~~~

Every run prints a summary line with the model's event counts and the
testbench's own (resets with traffic live, requests offered in the first
cycle after reset, and IDs reused one cycle before, in and one cycle after
the cycle of their response). A directed test names the counts that show its situation
and fails when one of them is lower than it needs.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Test
     - Checks
     - Rule or target covered
   * - l2_register_reset_values
     - Every register after reset, an unaligned and an unlisted offset.
     - Register map
   * - l2_random
     - Loads, full and partial Stores and maintenance requests over 48 lines
       of four sets, with retries, every completion path, other agents'
       snoops and rare error completions.
     - all of the specification
   * - l2_completion_paths
     - Half the completions separate, many direct and forwarded, no errors.
     - Completions
   * - l2_snoop_any_time
     - Other agents' operations on most cycles, most placed ahead of waiting
       requests, and snoops outside the home's rules.
     - Snoops (both tables)
   * - l2_errors
     - Error completions of every kind, unknown snoop opcodes, forwards to a
       shared copy and reused IDs.
     - Errors, Error log
   * - l2_reset_traffic
     - Random traffic cut by three resets while transactions are live, each
       after HOLD is set and followed by a request, a snoop and an APB read
       of ``RHN_L2_CTRL`` set up in the first cycle after reset. The read
       must return 0.
     - Reset, Access in the first cycle after reset
   * - l2_first_cycle_after_reset
     - A request, a snoop and an APB read set up in the first cycle after
       the first reset and after one more in mid-traffic.
     - Access in the first cycle after reset
   * - l2_load_parks_on_retried_writeback
     - One set, Stores and Loads to sixteen lines, every WriteBackFull and
       Evict refused and granted late.
     - protocol model counterexample (request parks on its buffered line)
   * - l2_clean_shared_dirty_gives_up_line
     - CleanShared on four lines that Stores keep dirty.
     - protocol model counterexample (CleanShared gives up a dirty line)
   * - l2_grant_before_retry_ack
     - Every first send refused, with the PCrdGrant ahead of its RetryAck.
     - protocol model counterexample (unused-grant count)
   * - l2_snoop_after_compack_before_fill
     - Two lines, short completion delays and snoops on most cycles after
       each CompAck.
     - protocol model counterexample (CompAck after the fill)
   * - l2_flush_waits_for_outstanding_miss
     - A flush while every first send is refused and granted late.
     - protocol model counterexample (flush drains first)
   * - l2_mru_loses_copy_keeps_way
     - Two lines, Stores to shared copies and invalidating snoops placed
       ahead of the MakeReadUnique.
     - protocol model counterexample (R kept for MakeReadUnique)
   * - l2_clean_shared_comp_overtaken_by_snoop
     - CleanShared with slow Comps and other agents' writes.
     - protocol model counterexample (Resp of Comp ignored)
   * - l2_store_after_snp_clean_shared
     - Stores to two lines while other agents clean them.
     - protocol model counterexample (CleanShared ordered at the answer)
   * - l2_hit_latency
     - Sparse requests, largest hit latency at most 8 cycles. A latency is
       measured only for a request taken in the cycle it was first offered,
       while the model has no slot, MSHR, buffer entry or snoop live and the
       home has nothing in flight.
     - Load hit target
   * - l2_hit_rate
     - Back-to-back hits to one line per set, one response a cycle.
     - hit rate target
   * - l2_partial_store_rate
     - Back-to-back partial Stores to unique lines, one response every two
       cycles.
     - partial store target
   * - l2_hit_under_miss
     - Loads to one line of every set are warmed, then 512 of them are
       measured alone. Thirty-two Load misses are then held by the home for
       4,000 cycles and the 512 Loads are measured again. Both rates run
       from the first to the last response, and all 32 MSHRs must still be
       live at the end.
     - hit under miss target
   * - l2_miss_latency
     - Sparse Load misses, request to ReadShared at most 8 cycles, measured
       as for hits. The figure is also printed for misses whose victim did
       not leave on TXREQ first.
     - miss latency target
   * - l2_miss_stream
     - Load misses to distinct lines, at least 0.192 fills a cycle. The home
       answers with CompData only, its second beat right after the first,
       so the last beat is on RXDAT exactly 150 cycles after the request was
       on TXREQ.
     - miss stream target
   * - l2_snoop_latency
     - Sparse snoops, RXSNP to SnpResp at most 8 cycles, measured only for
       a snoop that arrives while the model has nothing live. After the
       traffic has drained, SnpOnce goes to up to eight lines held in SC or
       UC, one at a time, so every seed measures some snoops. The number
       measured is printed.
     - snoop latency target
   * - l2_flush_full
     - A full array of 1,024 sets, a quarter of it dirty, flushed against a
       home whose answers are on the port 30 cycles after the request, within
       40,000 cycles. The cycles from the write of START to the status read
       that finds FLUSH_BUSY clear are printed. The status is polled every
       16 cycles, so the figure is high by up to about 20 cycles.
     - flush target
   * - l2_snoop_crosses_fill
     - Three lines per set, short completion delays, and a SnpOnce with most
       read completions.
     - Snoop meeting an outstanding transaction (completion received before
       the fill pass)
   * - l2_forward_to_evicted_line
     - One set of twelve lines, mostly Stores, and other agents' operations
       placed ahead of the cache's WriteBackFull and Evict, with slow
       buffer answers.
     - Snoop meeting an outstanding transaction (buffer), forwarding
       snoops
   * - l2_all_ways_reserved
     - Load misses to sixteen lines of one set with 100 to 200 cycle
       completions.
     - resources (every way of a set in R)
   * - l2_all_mshrs_busy
     - Back-to-back misses to 256 lines with 200 to 300 cycle completions.
     - resources (no free MSHR)
   * - l2_all_slots_live
     - Back-to-back requests to eight lines with 200 to 300 cycle
       completions, so that every ID is live.
     - Cluster port (64 slots), per-line order
   * - l2_buffer_full
     - Full-line Stores over every set, so that misses evict dirty lines,
       with WriteBackFull answered after 300 to 400 cycles.
     - resources (buffer full), Writebacks and evictions
   * - l2_flush_under_snoops
     - A flush in mid-traffic while other agents keep snooping.
     - Flush (snoops go ahead of the walker)
   * - l2_flush_with_make_read_unique
     - Loads and Stores to three lines per set with slow completions. The
       flush starts while a MakeReadUnique is outstanding.
     - Flush (accepted requests drain first)
   * - l2_id_reuse_at_response
     - Sixty Load hits on an idle cache, each followed by a Load or Store
       with the same ID placed one cycle before, in or one cycle after the
       cycle of the first one's response. The first trial learns the hit
       latency. The early reuse must be dropped and logged, the others
       performed.
     - Cluster port (ID in use), Error table (``L2ErrIdInUse``)
   * - l2_error_log_fields
     - Random traffic in rounds of 20 requests, with reused IDs and
       WriteBackFull answered by Comp with NDERR. After each round the
       traffic drains, the error registers are compared with the model and
       cleared. The test fails unless at least one round ends with an ID in
       use alone in the log and one with a copy-back error alone. The
       testbench builds the cache with ``ClusterId`` 5, because the node
       field has no reset value to fall back on.
     - Error log (every field of a record)
   * - l2_dropped_flits
     - On the idle cache after reset, 27 rows of RXRSP and RXDAT flits that
       no entry can take, each followed by a drain, a read of the error
       registers and a clear: the RXRSP opcodes the cache accepts with the
       TxnID of a free MSHR, of a free buffer entry and outside the two
       ranges; every RXRSP opcode the cache never accepts and an unknown
       one; CompData and DataSepResp for a free MSHR and outside the ranges;
       data for a buffer entry and RXDAT opcodes other than CompData and
       DataSepResp; an RXRSP and an RXDAT flit in one cycle, and an RXDAT
       flit one cycle ahead of an RXRSP flit. Each flit has its own sender,
       and each RXDAT flit a ``home_nid`` other than its sender. A row of
       one flit must leave its code, sender and TxnID alone in the log, with
       ID and address 0; a row of two must set OVERFLOW and keep the first
       flit's record, or either one's when both arrive in one cycle. The
       model predicts every field as well. Then 3,000 random requests in
       rounds of 20 while the home sends about ten such flits per thousand
       cycles among the traffic (TxnIDs 32 to 63 and 96 to 255, half with
       an opcode the cache accepts, PCrdGrant never); each round drains,
       waits eight cycles, is compared with the model and cleared, and the
       test fails unless rounds end with code 5, 6 and 7 alone in the log.
     - Link layer, Error table (``L2ErrTxnIdFree``,
       ``L2ErrUnexpectedRsp``, ``L2ErrUnexpectedDat`` of flits that name
       no live entry), Error log (two dropped flits)
   * - l2_retry_ack_to_free_entries
     - On the idle cache after reset, a RetryAck with the TxnID of a free
       MSHR and one with the TxnID of a free buffer entry, checked as in
       l2_dropped_flits against ``L2ErrTxnIdFree``. Listed as failing in
       Known issues.
     - Error table (``L2ErrTxnIdFree`` for a free entry)
   * - l2_compack_behind_snoop_responses
     - Dense snoops and Loads while TXRSP credits are held back for 40 of
       every 80 cycles and then given one a cycle, so that snoop responses
       and CompAcks queue together on TXRSP.
     - Link (flits wait for credits)
   * - l2_hits_beside_parked_loads
     - Twelve Loads miss and the home holds their completions for 4,000
       cycles. A stream of 48 Loads then follows, one a cycle, in groups of
       a Load to one of the missing lines and three hits, with every set
       used once. The second hit of a group shares the tag bank of the
       parked Load's set whether the bank is taken from the two low or the
       two high set bits. The 36 hits must be answered within 46 cycles of
       the first, one response a cycle.
     - Performance (hits to distinct sets), Requests meeting on one line
   * - l2_request_meets_writeback_free
     - Eight dirty lines fill one set, chosen by the seed. In each run a
       full-line Store misses in the set and sends one of them to the
       buffer, whose answer the home holds, and once nothing else is live a
       Load or partial Store to that line follows. The entry is then freed
       at a point that moves by one cycle per run over 41 runs: by
       CompDBIDResp, by the TXDAT credit that the second CopyBackWrData beat
       waits for (the cache holds one TXDAT credit at a time in this test),
       or by Comp with NDERR. Each way is run with a Load and with a Store,
       246 runs in all. The request must not be answered before the entry is
       freed and must be answered within 300 cycles after it. A Load whose
       entry sent its CopyBackWrData must return the line as the model held
       it before the miss. The offsets from the request being taken to the
       free are printed. They must reach from 1 to 24 cycles, and every
       offset between must be visited when the testbench times the free
       (credit and Comp). A Load leaves the line clean, so a full-line Store
       dirties it again before the next run.
     - Requests meeting on one line (a request and its line in the
       writeback buffer), Writebacks and evictions, Error completions
   * - l2_hits_beside_loads_parked_on_writeback
     - The groups, stream and bound of l2_hits_beside_parked_loads, but each
       parked Load waits on a WriteBackFull. Eight full-line Stores fill
       every parked set, then a ninth sends one of its dirty lines to the
       buffer, and the home holds the CompDBIDResp for 4,000 cycles. The
       stream's Loads go to those lines. The 36 hits must be answered within
       46 cycles of the first, and after them all twelve Loads must still be
       unanswered with twelve buffer entries live. A parked request that
       took pipeline passes would slow the hits, which
       l2_request_meets_writeback_free does not see.
     - Performance (hits to distinct sets), Requests meeting on one line
       (a request and its line in the writeback buffer)
   * - l2_repeated_retry_to_writeback
     - Loads and Stores to 16 lines of one set, so that most misses evict.
       Every WriteBackFull and Evict gets a RetryAck, a second RetryAck two
       cycles later and a PCrdGrant at least eight cycles after the first.
       The model predicts an ``L2ErrUnexpectedRsp`` for each second RetryAck
       and exactly one resend after the grant.
     - Retry and credit grants, Transaction states (writebacks)
   * - l2_link_down_at_first_idle
     - After random traffic has drained, SnpOnce goes to 16 cached lines,
       one at a time and each at a different phase of the polling. The
       fabric reads ``RHN_L2_STATUS`` back to back and takes the link down
       at the first IDLE after the snoop, for six cycles. A read that
       returns IDLE in cycle *c* reflects the cache in cycle *c* − 2, so no
       flit may have been on a transmit port in *c* − 2 or later. No flit
       may leave once the link is down, and the home must hold every
       answer.
     - Link-up handshake, Idle

Situations
~~~~~~~~~~

Each situation below is shown by the summary count named, which its test
requires to be at least 1, except where a figure is given.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Situation
     - Test
     - Count
   * - A snoop crossing a fill (completion received, CompAck not sent)
     - l2_snoop_crosses_fill
     - snoops_on_fill, at least 5
   * - A snoop crossing a WriteBackFull, also one that was refused
     - l2_load_parks_on_retried_writeback
     - buffered, and snoops_on_retried_buffer, which counts only snoops of
       a WriteBackFull entry that was refused or resent
   * - MakeReadUnique losing its copy to a racing ReadUnique (SnpUnique)
     - l2_mru_loses_copy_keeps_way
     - lost_copies, lost_to_snp_unique
   * - A forwarding snoop to a line being evicted
     - l2_forward_to_evicted_line
     - forwards_to_buffer
   * - Every way of a set reserved
     - l2_all_ways_reserved
     - sets_reserved
   * - All 32 MSHRs busy
     - l2_all_mshrs_busy
     - mshrs_full
   * - The buffer full (32 entries)
     - l2_buffer_full
     - buffer_full
   * - 64 requests outstanding
     - l2_all_slots_live
     - slots_full
   * - A flush under snoop traffic
     - l2_flush_under_snoops
     - snoops_in_flush
   * - Reset of the cache in mid-traffic
     - l2_reset_traffic
     - resets_in_traffic, 3
   * - An access in the first cycle after reset
     - l2_first_cycle_after_reset, l2_reset_traffic
     - first_cycle_offers, 2 and 3
   * - An ID reused one cycle before, in and one cycle after the cycle of
       its response
     - l2_id_reuse_at_response
     - reuse_before_response, reuse_at_response, reuse_after_response, 10
       each
   * - C1: Load and Store to a line whose WriteBackFull is retried
     - l2_load_parks_on_retried_writeback
     - waits_on_retried_buffer
   * - C1: CleanShared on a dirty line gives up the line
     - l2_clean_shared_dirty_gives_up_line
     - clean_shared_dirty
   * - C2: PCrdGrant ahead of its RetryAck
     - l2_grant_before_retry_ack
     - early_grants
   * - C3: buffer sized for the miss stream and the flush
     - l2_miss_stream, l2_flush_full
     - the printed figures
   * - C4: hits while 32 misses are outstanding
     - l2_hit_under_miss
     - the printed ratio
   * - C5: a flush with accepted requests and an outstanding
       MakeReadUnique
     - l2_flush_waits_for_outstanding_miss, l2_flush_with_make_read_unique
     - flush_drains, flush_over_make_read_unique

Running
~~~~~~~

``make -f dv/l2/tb/tb.mk TEST=name SEED=n run`` builds the testbench at 64
and 1,024 sets and runs one test, or every test with ``TEST=all``. Each run
prints ``PASS`` or ``FAIL`` with its name, and a test listed in
``dv/tests/cases/known_failing.txt`` reports ``KNOWN FAIL`` or ``XPASS``.
``+TRACE`` prints every model event. The target fails while the cache's top
and its file list are missing. ``make test BLOCK=l2`` runs the same target
with ``TEST=all``.

Status
~~~~~~

The model and its C check build with ``gcc -Wall -Wextra -O2`` and the check
passes. Every test was run on seeds 1 to 5, l2_flush_full on the 1,024-set
build and the others on the 64-set build, and every test passed on every
seed. Each situation above was shown on every seed with at least the count
it needs, and l2_id_reuse_at_response made 19 early, 20 same-cycle and 20
late reuses on each. No top-level test has yet shown a snoop answered from a
freed buffer entry or after a CopyBackWrData release
(``snoops_on_freed_buffer``, ``snoops_after_release``), so both are covered
by the model check only.

l2_hits_beside_parked_loads, l2_repeated_retry_to_writeback and
l2_link_down_at_first_idle were added later and were run on seeds 1 to 5 on
the 64-set build. All three passed on every seed, and the hits beside parked
Loads were answered over 46 cycles on each.

l2_request_meets_writeback_free and l2_hits_beside_loads_parked_on_writeback
were added later and were run on seeds 1 to 5 on the 64-set build. Both
passed on every seed. The sweep timings do not depend on the seed. The
request met the live entry in 33 of 41 runs freed by credit, at offsets 1 to
33, in 35 freed by CompDBIDResp, at offsets 1 to 35, and in 36 freed by
Comp, at offsets 1 to 36. Every offset was visited once, except that a
partial Store freed by CompDBIDResp gave 34 distinct offsets over its 35
runs. The hits beside the Loads parked on the buffer were answered over 46
cycles on each seed.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - Figure
     - Target
     - Measured, seeds 1 to 5
   * - Load hit latency, unloaded
     - at most 8
     - 7
   * - Load miss to ReadShared, unloaded
     - at most 8
     - 5
   * - Snoop without data to SnpResp, unloaded
     - at most 8
     - 6, over 10 to 16 snoops
   * - Hits to distinct sets
     - one a cycle
     - 1.000
   * - Partial Store hits
     - one every two cycles
     - 0.500
   * - Hits with 32 misses outstanding, against hits alone
     - at least 0.9
     - 1.000 (1.000 and 1.000 a cycle)
   * - Fills of a miss stream
     - at least 0.192 a cycle
     - 0.200 to 0.201
   * - Flush of a full cache
     - within 40,000 cycles
     - 38,554 to 38,649
