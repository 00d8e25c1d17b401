Cluster cache units
===================

``rhn_l2_top`` is built from eight units. Every operation that reads or
changes a line's state makes one pass through ``rhn_l2_pipe``, which is the
only place where the tag array is written. The other units hold the requests
and transactions around it: the request table on the cluster side, the MSHRs
and the writeback buffer toward the homes, the snoop slots for the homes'
snoops, and the link layer. The behaviour at the ports is given in
*Rona-HN cluster cache* and is not repeated here. This chapter fixes the
ports between the units so that each can be built and tested against them.

::

    cluster port                                                   fabric
       req ---> req ---new/replay---> pipe <---snoop--- snoop <--- RXSNP
       rsp <--- req <---result------- data <--- P3 cmd  snoop ---> TXRSP, TXDAT
                 ^ outcome (P3)        |  \
                 |                     |   victim line --> wb ---> TXREQ, TXDAT
                 |   fill pass ------> pipe <-- line compare --> mshr, wb
                 |                     mshr ---> TXREQ, TXRSP (CompAck)
                 +---- wake ---------- mshr, wb <--- RXRSP, RXDAT (link)
       APB <--> cfg (registers, flush walker, error log) ---> walker passes

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Job
   * - ``rhn_l2_req``
     - Cluster port, request table of 64 slots indexed by ID, per-line
       chains, parking and wake-up, store data, the response port.
   * - ``rhn_l2_pipe``
     - Source arbitration, set interlock, tag RAM, hit and state decode,
       victim choice, MSHR and buffer compares, the decision of every pass,
       the tag clear after reset.
   * - ``rhn_l2_data``
     - Data array in two beat columns, read-merge-write of partial stores,
       data routing to the response port, the snoop slots and the buffer.
   * - ``rhn_l2_mshr``
     - 32 MSHRs, request issue, the retry place for MSHRs and buffer
       entries, completion collection, fill buffer, fill pass, CompAck.
   * - ``rhn_l2_wb``
     - 32 writeback and evict entries with line data, WriteBackFull and
       Evict issue, CopyBackWrData, data reads for snoop hits.
   * - ``rhn_l2_snoop``
     - Eight snoop slots, snoop entry into the pipe, SnpResp, SnpRespData,
       SnpRespFwded and forwarded CompData.
   * - ``rhn_l2_link``
     - Credits and link-up on the six fabric channels, receive buffers,
       routing of inbound responses by TxnID, transmit arbitration.
   * - ``rhn_l2_cfg``
     - APB registers, flush walker, hold, idle, error log, interrupt.

Shared modules come from the home slice unchanged: ``rhn_credit_tx``,
``rhn_credit_rx``, ``rhn_fifo``, ``rhn_rr_arbiter``, ``rhn_ram_1p``,
``rhn_ram_1r1w``, ``rhn_reset_sync`` and the macros of ``rhn_assert.svh``.
Types come from ``rhn_pkg`` (flits, opcodes, Resp) and ``rhn_l2_pkg``.
``rhn_l2_top`` holds the reset synchronizer and connects the units by name.
Every unit takes ``clk_i`` and the synchronized ``rst_ni``, which are left out
of the tables below.

Pipeline
--------

One operation enters P0 a cycle. The sources, highest priority first, are
snoops, fills, buffer sends, replays of parked requests, flush walker passes
and new requests. A buffer send is the pass of a WriteBack entry that has
received CompDBIDResp. It changes no tag, but it orders the release of the
entry's CopyBackWrData against the snoop passes of the line, so the Resp that
the data carries agrees with every snoop answered from the entry.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - P0
     - Arbitration. Set interlock against P1 to P4, and against P5 while it
       holds a merge write. Tag bank check against the P3 tag write.
   * - P1
     - Tag RAM read of the set. Line sent to ``rhn_l2_mshr`` and
       ``rhn_l2_wb`` for their compares.
   * - P2
     - Tag compare, state decode, valid and held way masks, victim
       candidate. MSHR and buffer matches return.
   * - P3
     - Decision. Tag write, MSHR or buffer allocation, outcome to the
       request table, snoop result, data command, reads of store, fill and
       buffer data for P4.
   * - P4
     - Data RAM read or write of both beats. Store, fill or buffer data
       arrive.
   * - P5
     - Merge, data to the response port, a snoop slot or the buffer. The
       merged line of a partial store is written.

The tag RAM has four banks by set bits [1:0], each a one-port
``rhn_ram_1p`` of ``NumSets`` / 4 rows of eight ways of tag and state. A tag
write in P3 holds its bank's port, so an operation in P0 of the same bank
waits a cycle. The tag width is 42 − log2(``NumSets``), 32 bits at full size.

A partial store, and a fill that merges a partial store into a line kept in
the array (MakeReadUnique answered by Comp), reads the line in P4, and merges
and writes it in P5. The write takes the data slot of the operation behind
it, so the pipe admits no operation into P0 in the cycle after one with
``partial`` set. The set interlock covers the line until the write is done.
This is what makes partial store hits one every two cycles.

No stage waits on the fabric. A pass that cannot go on (no free MSHR, buffer
full, every way of the set in R or held) changes nothing and parks its
request. Snoop passes need no resource beyond their slot, which they hold
before they enter.

After reset the pipe clears the tag array, one set per bank a cycle
(``NumSets`` / 4 cycles), and raises ``clear_done_o``. No pass enters before.

rhn_l2_req
----------

The table has one slot per ID. A slot holds the request, its state (waiting
behind an older request of its line, ready, in a pass, parked, answered) and
the link to the next request of its line. Store data and byte enables are
kept in an ``rhn_ram_1r1w`` of 64 rows. An accepted request is compared with
every live slot in the cycle after the port and linked behind the youngest
live slot of its line, one insertion a cycle. Only the oldest live request of
a line takes passes, so the MSHR or buffer entry a request parks on is never
shared by two slots. The next slot of the line becomes ready when the pipe
reports Done for the slot ahead.

The outcome of a pass is one of these:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Outcome
     - Slot
   * - Done
     - Answered in P5 of this pass. The next slot of the line becomes ready.
   * - Own
     - Owns the MSHR it allocated and is answered by that MSHR's fill pass,
       which reports Done. It never replays.
   * - ParkMshr
     - Waits for the MSHR of its line, which a request ahead of it owns and
       which is still live because its CompAck has not left. Woken when that
       MSHR is freed.
   * - ParkWb
     - Waits for the buffer entry of its line. Woken when that entry is
       freed.
   * - ParkResource
     - Waits for a free MSHR, a way that is neither in R nor held, or a free
       buffer entry. Woken by any freed MSHR or buffer entry.
   * - Replay
     - Goes straight back to the replay queue.

Woken slots go to ``replay`` and ready slots on their first pass to ``new``,
each picked by an ``rhn_rr_arbiter``.

.. list-table::
   :header-rows: 1
   :widths: 24 7 22 47

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``req_valid_i``
     - in
     - logic
     - Cluster request valid, from the top port.
   * - ``req_i``
     - in
     - ``l2_req_t``
     - Cluster request.
   * - ``req_ready_o``
     - out
     - logic
     - Registered. Low in reset and while ``hold_i`` is high.
   * - ``rsp_valid_o``
     - out
     - logic
     - Registered response valid, to the top port.
   * - ``rsp_o``
     - out
     - ``l2_rsp_t``
     - Registered response.
   * - ``hold_i``
     - in
     - logic
     - Accept nothing (hold, flush, tag clear).
   * - ``new_valid_o``
     - out
     - logic
     - A ready slot on its first pass, from the ``new`` register, or a request
       offered from the port register in the cycle of its insertion.
   * - ``new_o``
     - out
     - ``l2_req_pass_t``
     - Its slot, operation, line and partial flag.
   * - ``new_ready_i``
     - in
     - logic
     - The pipe takes it into P0.
   * - ``replay_valid_o``
     - out
     - logic
     - A woken slot.
   * - ``replay_o``
     - out
     - ``l2_req_pass_t``
     - Its slot, operation, line and partial flag.
   * - ``replay_ready_i``
     - in
     - logic
     - The pipe takes it into P0.
   * - ``outcome_valid_i``
     - in
     - logic
     - P3 decision for a slot, from a request pass or from the fill pass
       that answers it.
   * - ``outcome_i``
     - in
     - ``l2_req_outcome_t``
     - One of the outcomes in the table above.
   * - ``store_rd_valid_i``
     - in
     - logic
     - P3 read of a slot's store data.
   * - ``store_rd_slot_i``
     - in
     - ``l2_slot_t``
     - Slot to read.
   * - ``store_rd_data_o``
     - out
     - ``l2_store_data_t``
     - Data and byte enables, valid in P4.
   * - ``result_valid_i``
     - in
     - logic
     - P5 response from ``rhn_l2_data``.
   * - ``result_i``
     - in
     - ``l2_rsp_t``
     - ID, error and line, registered onto the response port.
   * - ``mshr_freed_valid_i``
     - in
     - logic
     - An MSHR was freed. Wakes slots parked for a resource.
   * - ``mshr_freed_id_i``
     - in
     - ``l2_mshr_id_t``
     - The MSHR freed. Wakes the slot parked on it.
   * - ``wb_freed_valid_i``
     - in
     - logic
     - A buffer entry was freed. Wakes slots parked for a resource.
   * - ``wb_freed_id_i``
     - in
     - ``l2_wb_id_t``
     - The entry freed. Wakes the slot parked on it.
   * - ``slots_live_o``
     - out
     - logic [6:0]
     - Slots accepted and not yet answered.
   * - ``err_valid_o``
     - out
     - logic
     - Error event (ID in use).
   * - ``err_o``
     - out
     - ``l2_err_event_t``
     - Error details.

rhn_l2_pipe
-----------

The pipe carries ``l2_pipe_op_t`` from P0 to P5: the pass as it entered
(``l2_pass_t``), the lookup filled in P2 (``l2_lookup_t``) and the action
decided in P3 (``l2_action_t``). The decision follows the state tables of the
specification. The victim is the lowest invalid way, otherwise a way picked
by a 16-bit LFSR among the ways that are neither in R nor in
``held_ways``. The LFSR advances on every pass that takes a victim.

A request pass checks, in this order: an MSHR of its line (ParkMshr), a
buffer entry of its line (ParkWb), a hit that needs no message (Done), a free
MSHR, a way that is neither in R nor held, and a free buffer entry when the
victim is valid (ParkResource when one is missing), and otherwise allocates
(Own). The line compares are made in P1 and P2, so an entry can be freed
before the decision. P3 parks a request only on an entry that is still live
in that cycle. When the matched entry has been freed since P1 or is freed in
the P3 cycle, or when an MSHR or buffer entry is freed in the P3 cycle of a
request that waits for a free one, the outcome is Replay, because no later
event would wake the slot.

.. list-table::
   :header-rows: 1
   :widths: 24 7 22 47

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``snp_valid_i``
     - in
     - logic
     - Snoop waiting to enter.
   * - ``snp_i``
     - in
     - ``l2_snoop_t``
     - Snoop with its slot.
   * - ``snp_ready_o``
     - out
     - logic
     - Taken into P0.
   * - ``fill_valid_i``
     - in
     - logic
     - Fill pass waiting.
   * - ``fill_i``
     - in
     - ``l2_fill_t``
     - MSHR, line, held way, answered slot, state to write, error.
   * - ``fill_ready_o``
     - out
     - logic
     - Taken into P0.
   * - ``replay_valid_i``
     - in
     - logic
     - Woken request.
   * - ``replay_i``
     - in
     - ``l2_req_pass_t``
     - Request.
   * - ``replay_ready_o``
     - out
     - logic
     - Taken into P0.
   * - ``wb_send_valid_i``
     - in
     - logic
     - Buffer send waiting.
   * - ``wb_send_id_i``
     - in
     - ``l2_wb_id_t``
     - Entry with CompDBIDResp received.
   * - ``wb_send_ready_o``
     - out
     - logic
     - Taken into P0.
   * - ``walk_valid_i``
     - in
     - logic
     - Flush walker pass waiting.
   * - ``walk_i``
     - in
     - ``l2_walk_t``
     - Set pass or line pass.
   * - ``walk_ready_o``
     - out
     - logic
     - Taken into P0.
   * - ``new_valid_i``
     - in
     - logic
     - Request on its first pass.
   * - ``new_i``
     - in
     - ``l2_req_pass_t``
     - Request.
   * - ``new_ready_o``
     - out
     - logic
     - Taken into P0.
   * - ``lookup_valid_o``
     - out
     - logic
     - P1 compare request to ``rhn_l2_mshr`` and ``rhn_l2_wb``.
   * - ``lookup_line_o``
     - out
     - ``line_addr_t``
     - Line of the pass in P1.
   * - ``mshr_match_i``
     - in
     - ``l2_mshr_match_t``
     - P2: MSHR of the line, and the ways of the set held by MSHRs.
   * - ``wb_match_i``
     - in
     - ``l2_wb_match_t``
     - P2: buffer entry of the line and its kind.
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
     - The buffer entry freed.
   * - ``mshr_free_valid_i``
     - in
     - logic
     - An MSHR is free.
   * - ``mshr_free_id_i``
     - in
     - ``l2_mshr_id_t``
     - The MSHR the next allocation takes.
   * - ``wb_free_valid_i``
     - in
     - logic
     - A buffer entry is free.
   * - ``wb_free_id_i``
     - in
     - ``l2_wb_id_t``
     - The entry the next allocation takes.
   * - ``outcome_valid_o``
     - out
     - logic
     - P3 outcome for a slot.
   * - ``outcome_o``
     - out
     - ``l2_req_outcome_t``
     - Outcome (see ``rhn_l2_req``).
   * - ``store_rd_valid_o``
     - out
     - logic
     - P3 store data read.
   * - ``store_rd_slot_o``
     - out
     - ``l2_slot_t``
     - Slot.
   * - ``mshr_alloc_valid_o``
     - out
     - logic
     - P3 MSHR allocation.
   * - ``mshr_alloc_o``
     - out
     - ``l2_mshr_alloc_t``
     - Opcode to send, line, held way, slot.
   * - ``fill_done_valid_o``
     - out
     - logic
     - P3 of a fill pass: tag written, CompAck may go.
   * - ``fill_done_id_o``
     - out
     - ``l2_mshr_id_t``
     - MSHR.
   * - ``fill_rd_valid_o``
     - out
     - logic
     - P3 fill buffer read.
   * - ``fill_rd_id_o``
     - out
     - ``l2_mshr_id_t``
     - MSHR.
   * - ``wb_alloc_valid_o``
     - out
     - logic
     - P3 buffer allocation for a victim, a maintenance request or the
       walker.
   * - ``wb_alloc_o``
     - out
     - ``l2_wb_alloc_t``
     - Entry, kind, line, SD or UD.
   * - ``wb_snooped_valid_o``
     - out
     - logic
     - P3 snoop hit on a WriteBack entry: its CopyBackWrData goes with
       Resp I.
   * - ``wb_snooped_id_o``
     - out
     - ``l2_wb_id_t``
     - Entry.
   * - ``wb_release_valid_o``
     - out
     - logic
     - P3 of a buffer send: the entry sends its CopyBackWrData.
   * - ``wb_release_id_o``
     - out
     - ``l2_wb_id_t``
     - Entry.
   * - ``wb_rd_valid_o``
     - out
     - logic
     - P3 buffer data read for a snoop hit.
   * - ``wb_rd_id_o``
     - out
     - ``l2_wb_id_t``
     - Entry.
   * - ``snoop_result_valid_o``
     - out
     - logic
     - P3 snoop decision.
   * - ``snoop_result_o``
     - out
     - ``l2_snoop_result_t``
     - Slot, response kind, Resp, FwdState, RespErr.
   * - ``data_cmd_valid_o``
     - out
     - logic
     - P3 data command for P4.
   * - ``data_cmd_o``
     - out
     - ``l2_data_cmd_t``
     - Operation, set, way, source, destination.
   * - ``walk_result_valid_o``
     - out
     - logic
     - P3 result of a walker pass.
   * - ``walk_result_o``
     - out
     - ``l2_walk_result_t``
     - Valid ways of a set pass. For a line pass, the bit of its own way
       while that line was still valid in P3 (0 otherwise), and retry.
   * - ``clear_done_o``
     - out
     - logic
     - Tag clear after reset finished.
   * - ``busy_o``
     - out
     - logic
     - A pass or a buffer send is in P1 to P5, which covers a pending merge
       write.
   * - ``err_valid_o``
     - out
     - logic
     - Error event (snoop state or opcode).
   * - ``err_o``
     - out
     - ``l2_err_event_t``
     - Error details.

rhn_l2_data
-----------

Two beat columns of ``NumSets`` × 8 rows of 256 bits, each built from
one-port ``rhn_ram_1p`` macros without a write mask. A command issued in P3
reads or writes both beats of one line in P4. Store data is placed over the
line under its byte enables. For a fill the source is the fill buffer line,
with the answered store merged when the MSHR holds one. For a snoop hit on
the buffer the line comes from ``rhn_l2_wb`` and the array is not accessed.
An error command still produces a response, with ``error`` set. The P5
outputs come from the macro outputs through the bank select and the merge,
not from a register, so every receiver takes them straight into a register
or a RAM write port: ``rhn_l2_req`` into its response register,
``rhn_l2_snoop`` and ``rhn_l2_wb`` into their line RAMs.

.. list-table::
   :header-rows: 1
   :widths: 24 7 22 47

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``data_cmd_valid_i``
     - in
     - logic
     - Command from P3.
   * - ``data_cmd_i``
     - in
     - ``l2_data_cmd_t``
     - Command.
   * - ``store_data_i``
     - in
     - ``l2_store_data_t``
     - P4 store data and byte enables from ``rhn_l2_req``.
   * - ``fill_data_i``
     - in
     - ``l2_line_data_t``
     - P4 fill buffer line from ``rhn_l2_mshr``.
   * - ``wb_data_i``
     - in
     - ``l2_line_data_t``
     - P4 buffer line from ``rhn_l2_wb``.
   * - ``result_valid_o``
     - out
     - logic
     - P5 cluster response.
   * - ``result_o``
     - out
     - ``l2_rsp_t``
     - ID, error and line.
   * - ``snoop_data_valid_o``
     - out
     - logic
     - P5 line for a snoop slot.
   * - ``snoop_data_o``
     - out
     - ``l2_snoop_data_t``
     - Slot and line.
   * - ``victim_valid_o``
     - out
     - logic
     - P5 line for a buffer entry.
   * - ``victim_o``
     - out
     - ``l2_wb_data_t``
     - Entry and line.

rhn_l2_mshr
-----------

Each MSHR keeps an ``l2_mshr_entry_t``. An allocated MSHR sends its request
on TXREQ, collects the completion parts in any order (CompData beats,
RespSepData, DataSepResp beats, Comp) and writes data beats to its row of the
fill buffer, an ``rhn_ram_1r1w`` of 32 lines with byte write masks. When the
completion is whole it requests a fill pass. The pass writes the tag in P3
and reads the fill buffer row in P4. The MSHR queues CompAck, where the
request expects one, no earlier than the P4 cycle, and is freed only when the
P4 read is done and CompAck has left, so neither its fill row nor its TxnID is
reused early.

The retry place serves MSHRs and buffer entries alike. It keeps an
unused-grant count per home (at most 64) and, per home, the retried
transactions in the order their RetryAcks arrived. A PCrdGrant goes to the
oldest retried transaction of its home, or raises the count. A RetryAck that
finds the count above zero lowers it and resends at once. A resend of an
MSHR is queued on its own TXREQ output. A resend of a buffer entry is sent to
``rhn_l2_wb`` on ``wb_resend``.

.. list-table::
   :header-rows: 1
   :widths: 24 7 22 47

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``mshr_free_valid_o``
     - out
     - logic
     - An MSHR is free.
   * - ``mshr_free_id_o``
     - out
     - ``l2_mshr_id_t``
     - The lowest free MSHR.
   * - ``alloc_valid_i``
     - in
     - logic
     - P3 allocation.
   * - ``alloc_i``
     - in
     - ``l2_mshr_alloc_t``
     - Allocation.
   * - ``lookup_valid_i``
     - in
     - logic
     - P1 compare.
   * - ``lookup_line_i``
     - in
     - ``line_addr_t``
     - Line.
   * - ``match_o``
     - out
     - ``l2_mshr_match_t``
     - P2 result, registered.
   * - ``fill_valid_o``
     - out
     - logic
     - Fill pass waiting.
   * - ``fill_o``
     - out
     - ``l2_fill_t``
     - Fill pass.
   * - ``fill_ready_i``
     - in
     - logic
     - Taken into P0.
   * - ``fill_rd_valid_i``
     - in
     - logic
     - P3 fill buffer read.
   * - ``fill_rd_id_i``
     - in
     - ``l2_mshr_id_t``
     - MSHR.
   * - ``fill_rd_data_o``
     - out
     - ``l2_line_data_t``
     - Line, valid in P4.
   * - ``fill_done_valid_i``
     - in
     - logic
     - P3 of the fill pass.
   * - ``fill_done_id_i``
     - in
     - ``l2_mshr_id_t``
     - MSHR.
   * - ``txreq_valid_o``
     - out
     - logic
     - Request or resend.
   * - ``txreq_o``
     - out
     - ``req_flit_t``
     - Flit.
   * - ``txreq_ready_i``
     - in
     - logic
     - Taken by ``rhn_l2_link``.
   * - ``txrsp_valid_o``
     - out
     - logic
     - CompAck.
   * - ``txrsp_o``
     - out
     - ``rsp_flit_t``
     - Flit.
   * - ``txrsp_ready_i``
     - in
     - logic
     - Taken by ``rhn_l2_link``.
   * - ``rsp_valid_i``
     - in
     - logic
     - RXRSP flit with TxnID 0 to 31, other than RetryAck.
   * - ``rsp_i``
     - in
     - ``rsp_flit_t``
     - Flit.
   * - ``retry_valid_i``
     - in
     - logic
     - RetryAck with TxnID 0 to 31 or 64 to 95, or PCrdGrant.
   * - ``retry_i``
     - in
     - ``rsp_flit_t``
     - Flit.
   * - ``dat_valid_i``
     - in
     - logic
     - RXDAT flit with TxnID 0 to 31.
   * - ``dat_i``
     - in
     - ``dat_flit_t``
     - Flit.
   * - ``wb_alloc_valid_i``
     - in
     - logic
     - P3 buffer allocation, the same as ``rhn_l2_wb`` receives.
   * - ``wb_alloc_i``
     - in
     - ``l2_wb_alloc_t``
     - Allocation. Gives the home of the entry.
   * - ``wb_waiting_i``
     - in
     - ``l2_wb_mask_t``
     - Buffer entries whose request has been sent and not answered.
   * - ``wb_refused_valid_o``
     - out
     - logic
     - A buffer entry's RetryAck found no unused grant. Registered.
   * - ``wb_refused_id_o``
     - out
     - ``l2_wb_id_t``
     - Entry refused.
   * - ``wb_resend_valid_o``
     - out
     - logic
     - A buffer entry may resend.
   * - ``wb_resend_o``
     - out
     - ``l2_wb_resend_t``
     - Entry and PCrdType.
   * - ``freed_valid_o``
     - out
     - logic
     - An MSHR was freed.
   * - ``freed_id_o``
     - out
     - ``l2_mshr_id_t``
     - The MSHR freed.
   * - ``mshrs_live_o``
     - out
     - logic [5:0]
     - MSHRs in use.
   * - ``err_valid_o``
     - out
     - logic
     - Error event.
   * - ``err_o``
     - out
     - ``l2_err_event_t``
     - Error details.

rhn_l2_wb
---------

Each entry keeps an ``l2_wb_entry_t`` and, for a WriteBack, its line in an
``rhn_ram_1r1w`` of 32 lines. The victim line arrives in P5 of the pass that
allocated the entry, before the entry's request can be answered. After
CompDBIDResp the entry asks for a buffer send, and the P3 of that pass
releases its CopyBackWrData, with Resp I when a snoop pass has marked the
entry before it. The RAM read port serves CopyBackWrData and snoop-hit reads,
the snoop read first. An entry is freed at Comp (Evict, or an error
completion) or when the second CopyBackWrData beat has left. The line
compare reports the mark, and a snoop pass treats a marked entry as absent,
so a later snoop of the line is answered from the array, which holds the line
in I.

.. list-table::
   :header-rows: 1
   :widths: 24 7 22 47

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``wb_free_valid_o``
     - out
     - logic
     - An entry is free.
   * - ``wb_free_id_o``
     - out
     - ``l2_wb_id_t``
     - The lowest free entry.
   * - ``alloc_valid_i``
     - in
     - logic
     - P3 allocation.
   * - ``alloc_i``
     - in
     - ``l2_wb_alloc_t``
     - Allocation.
   * - ``victim_valid_i``
     - in
     - logic
     - P5 line of a WriteBack entry.
   * - ``victim_i``
     - in
     - ``l2_wb_data_t``
     - Entry and line.
   * - ``lookup_valid_i``
     - in
     - logic
     - P1 compare.
   * - ``lookup_line_i``
     - in
     - ``line_addr_t``
     - Line.
   * - ``match_o``
     - out
     - ``l2_wb_match_t``
     - P2 result, registered.
   * - ``send_valid_o``
     - out
     - logic
     - Buffer send waiting.
   * - ``send_id_o``
     - out
     - ``l2_wb_id_t``
     - Entry.
   * - ``send_ready_i``
     - in
     - logic
     - Taken into P0.
   * - ``release_valid_i``
     - in
     - logic
     - P3 of the buffer send.
   * - ``release_id_i``
     - in
     - ``l2_wb_id_t``
     - Entry.
   * - ``snooped_valid_i``
     - in
     - logic
     - Mark an entry snooped.
   * - ``snooped_id_i``
     - in
     - ``l2_wb_id_t``
     - Entry.
   * - ``rd_valid_i``
     - in
     - logic
     - P3 read for a snoop hit.
   * - ``rd_id_i``
     - in
     - ``l2_wb_id_t``
     - Entry.
   * - ``rd_data_o``
     - out
     - ``l2_line_data_t``
     - Line, valid in P4.
   * - ``txreq_valid_o``
     - out
     - logic
     - WriteBackFull or Evict.
   * - ``txreq_o``
     - out
     - ``req_flit_t``
     - Flit.
   * - ``txreq_ready_i``
     - in
     - logic
     - Taken by ``rhn_l2_link``.
   * - ``txdat_valid_o``
     - out
     - logic
     - CopyBackWrData beat.
   * - ``txdat_o``
     - out
     - ``dat_flit_t``
     - Flit.
   * - ``txdat_ready_i``
     - in
     - logic
     - Taken by ``rhn_l2_link``.
   * - ``rsp_valid_i``
     - in
     - logic
     - RXRSP flit with TxnID 64 to 95, other than RetryAck.
   * - ``rsp_i``
     - in
     - ``rsp_flit_t``
     - Flit.
   * - ``refused_valid_i``
     - in
     - logic
     - An entry was refused and waits for a grant.
   * - ``refused_id_i``
     - in
     - ``l2_wb_id_t``
     - Entry.
   * - ``resend_valid_i``
     - in
     - logic
     - Resend an entry.
   * - ``resend_i``
     - in
     - ``l2_wb_resend_t``
     - Entry and PCrdType.
   * - ``waiting_o``
     - out
     - ``l2_wb_mask_t``
     - Entries sent and not answered.
   * - ``freed_valid_o``
     - out
     - logic
     - An entry was freed.
   * - ``freed_id_o``
     - out
     - ``l2_wb_id_t``
     - Entry.
   * - ``wb_live_o``
     - out
     - logic [5:0]
     - Entries in use.
   * - ``err_valid_o``
     - out
     - logic
     - Error event.
   * - ``err_o``
     - out
     - ``l2_err_event_t``
     - Error details.

rhn_l2_snoop
------------

A snoop leaves the link's receive buffer only into a free slot, and the slot
enters the pipe at once. The slot holds the P3 result and, for data answers,
the line that ``rhn_l2_data`` delivers in P5, in an ``rhn_ram_1r1w`` of eight
lines. It is freed when its last flit has been taken by ``rhn_l2_link``. A
forwarded answer sends SnpRespFwded on TXRSP and two CompData beats on TXDAT.
Slots send in the order they were taken.

.. list-table::
   :header-rows: 1
   :widths: 24 7 22 47

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clear_done_i``
     - in
     - logic
     - Tag clear after reset finished (``clear_done_o`` of ``rhn_l2_pipe``).
   * - ``rxsnp_enable_o``
     - out
     - logic
     - Registered. RXSNP credits may be given, from the cycle after
       ``clear_done_i``.
   * - ``rxsnp_valid_i``
     - in
     - logic
     - Snoop at the head of the receive buffer.
   * - ``rxsnp_i``
     - in
     - ``snp_flit_t``
     - Flit.
   * - ``rxsnp_ready_o``
     - out
     - logic
     - Popped into a slot.
   * - ``snp_valid_o``
     - out
     - logic
     - Snoop waiting to enter the pipe.
   * - ``snp_o``
     - out
     - ``l2_snoop_t``
     - Snoop and slot.
   * - ``snp_ready_i``
     - in
     - logic
     - Taken into P0.
   * - ``result_valid_i``
     - in
     - logic
     - P3 decision.
   * - ``result_i``
     - in
     - ``l2_snoop_result_t``
     - Decision.
   * - ``data_valid_i``
     - in
     - logic
     - P5 line.
   * - ``data_i``
     - in
     - ``l2_snoop_data_t``
     - Slot and line.
   * - ``txrsp_valid_o``
     - out
     - logic
     - SnpResp or SnpRespFwded.
   * - ``txrsp_o``
     - out
     - ``rsp_flit_t``
     - Flit.
   * - ``txrsp_ready_i``
     - in
     - logic
     - Taken by ``rhn_l2_link``.
   * - ``txdat_valid_o``
     - out
     - logic
     - SnpRespData or forwarded CompData beat.
   * - ``txdat_o``
     - out
     - ``dat_flit_t``
     - Flit.
   * - ``txdat_ready_i``
     - in
     - logic
     - Taken by ``rhn_l2_link``.
   * - ``idle_o``
     - out
     - logic
     - No slot in use.

rhn_l2_link
-----------

RXSNP, RXRSP and RXDAT each have an ``rhn_credit_rx`` of eight flits, and
TXREQ, TXRSP and TXDAT an ``rhn_credit_tx`` with up to 15 credits. RXRSP and
RXDAT are popped every cycle and routed by TxnID, so they never hold back
their credits. RXSNP gives credits only while ``rxsnp_enable_i`` is high.
TXREQ alternates between its two sources. On TXRSP and TXDAT the snoop unit
goes first, but a waiting flit of the other source goes after at most four
snoop flits.

.. list-table::
   :header-rows: 1
   :widths: 24 7 22 47

   * - Port
     - Dir
     - Type
     - Meaning
   * - fabric ports
     - in, out
     - see the specification
     - ``link_up_i``, ``link_up_o`` and the ``valid``, ``flit`` and
       ``crd`` signals of TXREQ, TXRSP, TXDAT, RXRSP, RXDAT and RXSNP, as
       at ``rhn_l2_top``.
   * - ``rxsnp_enable_i``
     - in
     - logic
     - Give RXSNP credits (``rxsnp_enable_o`` of ``rhn_l2_snoop``).
   * - ``rxsnp_valid_o``
     - out
     - logic
     - Snoop at the buffer head.
   * - ``rxsnp_o``
     - out
     - ``snp_flit_t``
     - Flit.
   * - ``rxsnp_ready_i``
     - in
     - logic
     - Popped.
   * - ``mshr_rsp_valid_o``
     - out
     - logic
     - RXRSP for an MSHR.
   * - ``mshr_rsp_o``
     - out
     - ``rsp_flit_t``
     - Flit.
   * - ``wb_rsp_valid_o``
     - out
     - logic
     - RXRSP for a buffer entry.
   * - ``wb_rsp_o``
     - out
     - ``rsp_flit_t``
     - Flit.
   * - ``retry_valid_o``
     - out
     - logic
     - RetryAck or PCrdGrant.
   * - ``retry_o``
     - out
     - ``rsp_flit_t``
     - Flit.
   * - ``mshr_dat_valid_o``
     - out
     - logic
     - RXDAT for an MSHR.
   * - ``mshr_dat_o``
     - out
     - ``dat_flit_t``
     - Flit.
   * - ``mshr_txreq_valid_i``, ``mshr_txreq_i``, ``mshr_txreq_ready_o``
     - in, in, out
     - logic, ``req_flit_t``, logic
     - TXREQ from ``rhn_l2_mshr``.
   * - ``wb_txreq_valid_i``, ``wb_txreq_i``, ``wb_txreq_ready_o``
     - in, in, out
     - logic, ``req_flit_t``, logic
     - TXREQ from ``rhn_l2_wb``.
   * - ``snoop_txrsp_valid_i``, ``snoop_txrsp_i``, ``snoop_txrsp_ready_o``
     - in, in, out
     - logic, ``rsp_flit_t``, logic
     - TXRSP from ``rhn_l2_snoop``.
   * - ``mshr_txrsp_valid_i``, ``mshr_txrsp_i``, ``mshr_txrsp_ready_o``
     - in, in, out
     - logic, ``rsp_flit_t``, logic
     - TXRSP (CompAck) from ``rhn_l2_mshr``.
   * - ``snoop_txdat_valid_i``, ``snoop_txdat_i``, ``snoop_txdat_ready_o``
     - in, in, out
     - logic, ``dat_flit_t``, logic
     - TXDAT from ``rhn_l2_snoop``.
   * - ``wb_txdat_valid_i``, ``wb_txdat_i``, ``wb_txdat_ready_o``
     - in, in, out
     - logic, ``dat_flit_t``, logic
     - TXDAT (CopyBackWrData) from ``rhn_l2_wb``.
   * - ``link_active_o``
     - out
     - logic
     - The link is up (both signals of the pair high), as the credit
       modules see it.
   * - ``tx_idle_o``
     - out
     - logic
     - No flit waits in a transmit path.
   * - ``err_valid_o``
     - out
     - logic
     - Error event (TxnID that names nothing, opcode not accepted).
   * - ``err_o``
     - out
     - ``l2_err_event_t``
     - Error details.

rhn_l2_cfg
----------

The APB block of the specification's register map, the error log, the
interrupt and the flush. The flush raises ``hold``, waits for no live slot
and no live MSHR, then walks the sets in order: a set pass returns the valid
ways, and one line pass per valid way follows. A line pass that finds the
buffer full returns ``retry`` and is issued again after the next freed buffer
entry. The flush ends when the last line pass is done, no MSHR is live and
the buffer is empty.

.. list-table::
   :header-rows: 1
   :widths: 24 7 22 47

   * - Port
     - Dir
     - Type
     - Meaning
   * - APB and ``irq_o``
     - in, out
     - see the specification
     - As at ``rhn_l2_top``.
   * - ``status_i``
     - in
     - ``l2_status_t``
     - Counts and idle flags of the other units.
   * - ``busy_i``
     - in
     - logic
     - ``rhn_l2_pipe`` has a pass in flight.
   * - ``cfg_o``
     - out
     - ``l2_cfg_t``
     - ``hold`` to ``rhn_l2_req`` and the flush state.
   * - ``walk_valid_o``
     - out
     - logic
     - Walker pass waiting.
   * - ``walk_o``
     - out
     - ``l2_walk_t``
     - Walker pass.
   * - ``walk_ready_i``
     - in
     - logic
     - Taken into P0.
   * - ``walk_result_valid_i``
     - in
     - logic
     - P3 result of a walker pass.
   * - ``walk_result_i``
     - in
     - ``l2_walk_result_t``
     - Result.
   * - ``wb_freed_valid_i``
     - in
     - logic
     - A buffer entry was freed.
   * - ``req_err_valid_i``, ``req_err_i``
     - in
     - logic, ``l2_err_event_t``
     - Errors of ``rhn_l2_req``.
   * - ``pipe_err_valid_i``, ``pipe_err_i``
     - in
     - logic, ``l2_err_event_t``
     - Errors of ``rhn_l2_pipe``.
   * - ``mshr_err_valid_i``, ``mshr_err_i``
     - in
     - logic, ``l2_err_event_t``
     - Errors of ``rhn_l2_mshr``.
   * - ``wb_err_valid_i``, ``wb_err_i``
     - in
     - logic, ``l2_err_event_t``
     - Errors of ``rhn_l2_wb``.
   * - ``link_err_valid_i``, ``link_err_i``
     - in
     - logic, ``l2_err_event_t``
     - Errors of ``rhn_l2_link``.

``hold`` is high while ``RHN_L2_CTRL``.HOLD is set, while a flush is busy and
until ``clear_done`` after reset. Errors of one cycle are recorded in the
order link, MSHR, buffer, pipe, request table.
