Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations meeting on the same state, full queues, errors, resets
in mid-operation, and the budgets. Findings R1 to R13 come from that review
and R14 to R19 from the review of the revised architecture. R20 to R22 come
from the review of the second filter request port. P1 and P2 were found by the
filter pipeline model (see Models). Every finding is fixed in the
design unless its row gives the reason for none, and the rules the fixes need are given in Rona-HN home node slice.
Each test or run is followed by its status.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 31 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - Two requests to one line accepted in consecutive cycles. The second
       compares against the line CAM before the first is written, both become
       head and both get a unique copy. Also, a matched tail that retires in
       the compare cycle leaves the new entry linked behind a dead index, so
       it never retires.
     - serious
     - The hazard writes an insertion's line, tail bit and link at the end of
       its own cycle, so the next insertion compares against it. A matched
       tail that retires in the compare cycle is skipped, and the new entry
       becomes head or waits behind the tail's predecessor. The victim probe
       sees the live entries and the insertion of its own cycle.
     - ``rhn_hazard`` unit test with back-to-back insertions and retirement
       in the compare cycle (passes), hazard exclusivity proof by k-induction
       in ``make formal`` (passes), ``hazard_back_to_back`` (passes),
       ``random_few_lines`` (passes)
   * - R2
     - A filter victim leaves the filter before its BI is allocated. A request
       to the victim line becomes head in that window, misses, reads stale
       memory and is granted UC while a cluster still holds UD.
     - serious
     - One cycle before the set is written, the victim line is compared with
       every live line and with the insertion of that cycle. The set write
       and the BI allocation happen in the same cycle. A victim whose line is
       live is not taken, and the allocation is replayed.
     - filter pipeline model in ``make model`` (passes), ``rhn_sf`` unit
       test with a live victim (passes), ``victim_window`` with a request to
       the victim line 0 to 13 cycles after the miss (passes),
       ``victim_insert_same_cycle`` from 2 cycles before to 19 after
       (passes)
   * - R3
     - PCrdGrant reservations drain the entries that back-invalidations
       need. Every allocating miss then replays and the slice deadlocks, and
       walker BIs get no entries under load, so an exit takes about 60,000
       cycles.
     - serious
     - Three pools refilled in order at retirement: victim reserve (4),
       walker pool (10, only while a walk runs), general pool for accepts and
       grants.
     - ``saturation_small_filter`` with nearly every miss evicting
       (passes), ``victim_burst`` (passes),
       ``domain_exit_under_load`` with the exit cycles measured
       (passes)
   * - R4
     - Quiesce is set while a PCrdGrant is outstanding. The resend with
       AllowRetry = 0 would be retried, which the protocol forbids, or would
       be accepted after idle was reported.
     - serious
     - Under quiesce a resend that holds a reservation is still accepted.
       Idle also requires that no reservation is outstanding.
     - ``quiesce_grant_resend`` (passes), second part of
       ``quiesce`` (passes)
   * - R5
     - The filter RAM is not initialised after reset, so the first requests
       see random hits and victims (X in simulation).
     - serious
     - All sets are cleared after reset, the four banks in parallel, before
       the first RXREQ credit. The clusters' caches are reset or flushed with
       the slice.
     - ``rhn_sf`` unit test of the clear (passes), ``reset`` with an APB
       read and an RXREQ flit in the first cycle after reset (passes),
       ``reset_mid_traffic`` (passes), gate-level reset check from X in
       Icarus, ``make gate`` at 32 entries and 256 sets on both variants
       (passes)
   * - R6
     - With a retry FIFO of requests, a requester with two retried requests
       gets its second grant before another retried requester gets its
       first.
     - serious
     - One FIFO of requesters per class, each requester at most once, with
       an owed-credit counter per requester.
     - ``retry_fairness`` (passes), fairness property in
       ``make formal`` at reduced sizes (passes)
   * - R7
     - The exit status bit clears while a victim BI created during the walk
       still snoops the exiting cluster. Firmware removes the cluster and the
       BI waits for ever, holding dirty data.
     - serious
     - At the end of the walk every live BI, walker or victim, is recorded,
       and the status bit clears only after all of them have retired.
     - ``exit_victim_bi`` (passes), ``exit_victim``
       (passes)
   * - R8
     - A WriteBack whose data will be dropped retires at CompDBIDResp. Its
       index is reused and the late CopyBackWrData lands in the new
       transaction's data buffer slot.
     - serious
     - An entry retires only after every message it expects has arrived.
       Data or a response for a free entry is dropped, logged and asserted
       on.
     - ``writeback_snoop_crossing`` with entry reuse under load
       (passes), ``errors`` with a response and data for
       free entries (passes)
   * - R9
     - ReadUnique with DCT on a shared-dirty line with clean sharers. The
       owner forwards UD while an invalidation to another sharer is still
       queued, so a writer and a reader coexist.
     - serious
     - A unique grant is forwarded only when the holder is the only other
       listed cluster. Otherwise the home sends a data snoop and the
       invalidations and returns CompData itself after the last response.
     - message protocol model in ``make model`` (passes),
       ``read_unique_sd_with_sharers_no_forward`` with TXSNP backpressure
       (passes)
   * - R10
     - Two memory writes to one line with different AXI IDs reach memory out
       of home order, so a later read returns the older value.
     - serious
     - The memory port holds every access to a line that has an uncompleted
       write or, on dmt, a DMT read without ReadReceipt.
     - ``mem_order_waiters`` on dmt, with a WriteBack held at the
       subordinate and a WriteNoSnp behind it (passes), ``axi_write_order``
       on both variants with an AXI memory model that reorders write IDs
       (passes)
   * - R11
     - Under saturation every request is retried, and RetryAck and PCrdGrant
       sharing TXRSP with completions cap throughput at 0.40 to 0.44.
     - serious
     - RetryAck and PCrdGrant use their own TXRSP lane. The throughput test
       reports channel utilisation and the retried fraction.
     - ``throughput`` reports the utilisation of every channel and the
       retried fraction at saturation (passes),
       ``throughput_saturation`` (passes)
   * - R12
     - Checking the victim line against 64 live lines in the cycle after the
       RAM read takes about 3.3 ns against the 2.78 ns clock.
     - serious
     - The candidate way is picked in the compare stage, the one-line check
       runs in the next stage and the set is written in the stage after.
     - ``make synth VARIANT=dmt`` timing before placement at 360 MHz, no
       negative slack on an earlier revision of the RTL (passed); not
       re-run on the current RTL (see Known issues). ``make pnr
       VARIANT=dmt UNIT=sf_bank`` at 256 sets, positive setup slack after
       clock tree synthesis, not routed (see Known issues)
   * - R13
     - The throughput budget used 64 entries instead of the 60 usable, and
       the exit budget 40 entries where 36 were left.
     - minor
     - Budgets recomputed with 60 and 40 entries and the grant round trip.
     - ``throughput_saturation`` reports the mean tracker occupancy from
       ``RHN_STATUS``.LIVE (passes), ``domain_exit_under_load``
       reports the requesters' mean in-flight count (passes)
   * - R14
     - A memory write's TxnID is reused before the subordinate completes the
       write. The entry retires once its write data has been sent, its index
       is taken by a read, and the subordinate sees two accesses with one
       TxnID.
     - serious
     - Writes take TxnID 128 + slot of the memory port's own write slots, and
       a slot is freed only at the write's completion. Reads use entry
       indices.
     - ``mem_write_txnid_reuse`` (passes)
   * - R15
     - A retried or delayed Evict or WriteBack is accepted after a later read
       from the same cluster to the line and removes the copy that read has
       just granted, so the filter misses a cached copy.
     - serious
     - A cluster sends no other request for a line until its Evict or
       WriteBack of that line has completed, including after a RetryAck or a
       crossing snoop.
     - message protocol model in ``make model`` (passes),
       ``evict_retried_then_read_shared`` with the testbench check of the
       requester rule at the request port (passes)
   * - R16
     - Ordered reads served by snoops are observed out of order. An ordered
       read waiting behind another transaction gets ReadReceipt at once, the
       requester's next ordered read to another line completes first, and
       the two reads return values no single order explains.
     - serious
     - ReadReceipt is sent only when the read's value is fixed: at head with
       the holder's snoop response in, when the memory port has issued the
       home read, or at the subordinate's ReadReceipt for a DMT read. A
       requester sends its next ordered read only after ReadReceipt.
     - ``ordered_read_snoop`` (passes)
   * - R17
     - Allocating lookups that replay while each holds a victim-reserve token
       take every token, so no victim BI can be allocated and the lookups
       replay for ever.
     - serious
     - No entry is held during an allocation. The victim-reserve entry is
       claimed only in the cycle the set is written, and a replay moves the
       bank's victim pointer to the candidate way, so the next try takes the
       next way.
     - filter pipeline model in ``make model`` (passes), ``rhn_sf`` unit
       test with an empty reserve (passes), ``victim_token_deadlock``
       (passes), ``victim_burst`` (passes)
   * - R18
     - Idle is reported while a PCrdGrant reservation or a memory write is
       outstanding. Firmware resets the slice and the write or the resend is
       lost.
     - serious
     - Idle also requires that no reservation is outstanding and that no
       memory access is pending.
     - ``idle_with_mem_writes`` (passes),
       ``quiesce_grant_resend`` (passes)
   * - R19
     - The slice is reset in mid-traffic while the fabric still holds credits
       for it, and the credit counts on the two sides no longer agree, so
       buffers overflow or channels stall.
     - serious
     - Each port has a link-up handshake. While a link is down no flit is
       sent and both sides discard their credits. Credits are given afresh
       after the link comes up.
     - ``reset_link_credits`` (passes), ``reset_mid_traffic``
       (passes)
   * - P1
     - Two allocating misses to one set in consecutive cycles pick the same
       invalid way. The first writes it while the second is in the check
       stage with the way still invalid in its compare result, so the second
       overwrites the first's line.
     - serious
     - The check stage takes the candidate from its own bypassed copy of the
       set, and it replays when the write stage writes the candidate way in
       the same cycle.
     - filter pipeline model in ``make model`` (passes), ``rhn_sf`` unit
       test of the bypass (passes), ``alloc_same_way_back_to_back``
       (passes)
   * - P2
     - A request to the victim line is accepted in the cycle of the victim
       check, which compares only the live rows and the previous insertion.
       The victim BI links behind the request, which becomes head, misses in
       the filter while a cluster holds the line, and is granted a unique
       copy.
     - serious
     - The victim check covers the insertion of its own cycle.
     - filter pipeline model in ``make model`` (passes),
       ``victim_insert_same_cycle`` (passes)
   * - R20
     - With a lookup port and an update port, an allocating LOOKUP in one bank
       and a re-issued allocation (SfAllocate) in another enter their banks in
       the same cycle, both pick a victim that is not live, and both would
       write their sets and insert a BI in the same cycle, while the hazard
       takes one insertion a cycle.
     - serious
     - None needed in the port change. Only the bank granted the victim probe
       in its check stage may write a victim, so the second allocation
       replays and is issued again (see Allocation and victims of the filter
       description).
     - filter pipeline model with two ports in ``make model`` (passes),
       ``victim_burst`` and ``saturation_small_filter`` (pass)
   * - R21
     - A bank kept busy by both request queues never serves its walk slot,
       which is last in the bank's arbitration, so a domain exit stops at a
       set of that bank and its status bit never clears.
     - serious
     - A walk that has waited 8 cycles in its bank goes ahead of both queues
       in the next cycle in which the bank does not write its set.
     - ``rhn_sf`` unit test and cover point ``WalkUrgent``,
       ``domain_exit_under_load`` (see Known issues)
   * - R22
     - The registered winner of a port's 64-way arbiter waits for space in
       its bank's queue and blocks requests for the other banks behind it.
     - minor
     - None. The mean wait for either port stays at 1 to 4 cycles in the
       throughput and exit tests, and a bank queue drains within four cycles
       of its bank's turns, so a credit count per bank in the flow engines
       would not pay for its logic.
     - ``throughput`` and ``domain_exit_under_load`` report the mean port
       waits

Cluster cache
-------------

The cluster cache plan was reviewed in the same way before any of its RTL was
written, against the requirements and the home slice specification. Findings
C1 to C6 come from that review. The cluster cache protocol model reproduces
C1, C2 and C5 when their rules are left out, and found CM1 to CM3. CP1 to CP3
were found by the cluster cache pipeline model. Both models are described in
Cluster cache models. The
rules the fixes need are given in Rona-HN cluster cache and in the cluster
cache units chapter. The cache has no RTL or testbench yet, so none of the
tests named below has been written or run.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 31 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - C1
     - A UD line is evicted to the buffer and its WriteBackFull is refused.
       A Load to the line finds it in I with no MSHR and sends ReadShared,
       which the home grants and accepts first. The home reads stale memory
       for it and then drops the writeback's data because the writer is only
       SC, so the cluster's own store is lost. Also, CleanShared on a UD line
       that keeps a clean copy after its WriteBackFull leaves a copy that the
       home does not list.
     - serious
     - A request whose line is in the writeback buffer waits until the
       Evict has its Comp or the WriteBack has sent its CopyBackWrData,
       refused and granted phases included. CleanShared on a dirty line gives
       the line up.
     - cluster cache protocol model, ``l2_load_parks_on_retried_writeback``
       and ``l2_store_parks_on_retried_writeback`` (with and without a snoop
       crossing the WriteBackFull), ``l2_clean_shared_dirty_gives_up_line``,
       the home's requester-rule assertions in ``sys_l2_random`` (not yet
       written)
   * - C2
     - The fabric delivers a PCrdGrant before its RetryAck. With no request
       waiting the grant is dropped as unexpected, and the refused request
       waits for ever while holding the home's reservation.
     - serious
     - One retry place for MSHRs and buffer entries keeps an unused-grant
       count per home and the refused transactions of each home oldest
       first. A RetryAck that finds the count above zero resends at once.
     - cluster cache protocol model, ``l2_grant_before_retry_ack`` with the
       behavioural home delivering PCrdGrant ahead of RetryAck,
       ``sys_l2_saturation`` (not yet written)
   * - C3
     - Eight buffer entries held about 150 cycles each cap fills at 0.053 a
       cycle against the 0.19 needed, and a flush at about 156,000 cycles
       against 40,000.
     - serious
     - 32 buffer entries (TxnIDs 64 to 95) with line data in a register-file
       RAM. The walker makes one pass per valid line, and the flush target
       names a home that answers in 30 cycles.
     - ``l2_miss_stream`` and ``l2_flush_full`` (not yet written)
   * - C4
     - With 32 request IDs, 32 outstanding misses hold every ID and no hit
       can be sent, against the hit-under-miss target.
     - serious
     - A 64-slot request table with 6-bit IDs.
     - ``l2_hit_under_miss`` with 32 misses outstanding (not yet written)
   * - C5
     - A flush walks past a way in R whose fill then lands, and a parked
       Store upgrades the line to UD, so the flush reports done with a dirty
       line. Evicting an SC line with a MakeReadUnique outstanding removes a
       cluster that the home is about to make unique.
     - serious
     - A flush holds new requests and lets every accepted request complete
       until no MSHR is live, then walks. It is done only when the walk has
       ended, no MSHR is live and the buffer is empty. A line with a
       MakeReadUnique or CleanShared outstanding is held and never chosen as
       a victim.
     - cluster cache protocol model, ``l2_flush_waits_for_outstanding_miss``,
       ``l2_flush_parked_store``, ``l2_flush_make_read_unique``,
       ``l2_flush_under_snoops`` (not yet written)
   * - C6
     - A reset of the cache alone drops its link while the home waits for
       its CompAck, snoop responses and CopyBackWrData.
     - moderate
     - The specification requires a hold, a flush and a domain exit of the
       cluster at every home before such a reset, and states what the home
       sees otherwise.
     - ``sys_l2_reset_alone``: flush, domain exit, cache reset, then
       traffic again (not yet written)
   * - CP1
     - A clean victim goes to the buffer with Evict. A Load of the victim line
       matches the entry in its P1 compare, and the Evict's Comp frees the
       entry in the Load's P3 cycle. P3 parks the Load on the freed entry and
       nothing wakes it again.
     - serious
     - P3 parks a request only on an entry that is still live in that cycle.
       A request whose matched entry has been freed since P1 or is freed in
       the P3 cycle, or that waits for a free MSHR or buffer entry while one
       is freed in that cycle, goes back to the replay queue.
     - cluster cache pipeline model, ``l2pipe_evict_comp_in_decision_cycle``
       with the Comp offered in each of the request's P1, P2 and P3 cycles
       (not yet written)
   * - CP2
     - CompAck leaves as soon as CompData arrives. The home then snoops the
       line, the snoop goes ahead of the fill at P0, finds the way in R and
       answers SnpResp_I while the home lists the cluster as SC, and the fill
       then installs a copy the home no longer lists.
     - serious
     - CompAck leaves only after the fill pass has written the tag, in the
       fill's P4 cycle or later. The plan already carried this rule.
     - cluster cache pipeline and protocol models,
       ``l2pipe_snoop_after_compack_sees_fill`` and
       ``l2_snoop_after_compack_before_fill`` (not yet written)
   * - CP3
     - A partial store of one set enters P0 and a fill of another set enters
       in the next cycle. The partial store's merged write and the fill's
       write both take the data array in the same cycle, on a one-port macro.
     - serious
     - P0 takes no operation in the cycle after a pass that reads, merges
       and writes (a partial Store, or the fill of a MakeReadUnique answered
       by Comp whose Store is partial), so the merged write takes the free
       data slot of its P5 cycle.
     - cluster cache pipeline model, ``l2pipe_partial_store_then_fill`` with
       every source in the next cycle (not yet written)
   * - CM1
     - A cluster holds SC and sends MakeReadUnique for a Store. A
       CleanInvalid of another cluster ahead of it invalidates the copy and
       the way goes to I. The home then serves the MakeReadUnique with
       CompData, and the fill finds no way held for it.
     - serious
     - While MakeReadUnique is outstanding, an invalidating snoop writes R
       with the tag kept, so the way stays held for the fill. The plan
       already carried this rule.
     - cluster cache protocol model, ``l2_mru_loses_copy_keeps_way`` (not
       yet written)
   * - CM2
     - A cluster holds SC and sends CleanShared. The home sends Comp with
       Resp SC and retires, and a later WriteUniqueFull or ReadUnique
       invalidates the copy before the Comp arrives. A cache that took its
       state from the Comp would install SC for a line the home no longer
       lists.
     - serious
     - The cache ignores the Resp of the Comp of CleanShared and
       CleanInvalid and keeps its own line state.
     - cluster cache protocol model,
       ``l2_clean_shared_comp_overtaken_by_snoop`` (not yet written)
   * - CM3
     - A cluster holds UD. Another cluster's CleanShared snoops it, it
       answers SnpRespData_UC_PD, keeps UC and stores again before the home
       sends Comp, so memory at Comp does not hold the latest write.
     - minor
     - None in the design. CleanShared is served at the holder's answer, as
       ReadOnce is, and the cluster cache specification says so. The home
       slice specification says it under Writes, evictions and cache
       maintenance.
     - cluster cache protocol model, ``l2_store_after_snp_clean_shared``
       (not yet written)

Read return through the AXI memory port
---------------------------------------

A change of the axi variant was reviewed in the same way before its RTL: after the AR handshake the memory port
keeps a home read's return record and sends its R beats to TXDAT itself, ARIDs name read slots of the memory port
instead of tracker entries, the read stays in the memory ordering table until its last R beat, and the entry
retires under the rule of a direct read. The rules the fixes need are given in Rona-HN home node slice, section
Home read return on axi. Each test or run is followed by its status on seed 1 unless the row gives seeds.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 31 26

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - A1
     - At 0.45 transactions a cycle about 0.29 to 0.33 reads a cycle reach memory, and a read slot is held
       about 121 cycles from AR to the last R beat, so 35 to 40 slots are busy on average. With 32 slots
       the port caps at 0.36 to 0.41 transactions a cycle, and with 16 at 0.18 to 0.21, below the figure
       measured before the change.
     - serious
     - 64 read slots. Every home read takes one, merge reads included. A read that finds every slot in use
       waits on the memory port's job input and takes the next slot that frees. The reads behind it are picked
       round-robin over the entries by ``rhn_flow``, not oldest first, because an age order over 64 entries
       would add a second arbiter to the read queue for a wait that the throughput tests show to be short.
     - ``throughput`` and ``throughput_saturation`` on axi, reporting peak slot use. Both pass on seeds 1 to
       5 (0.486 to 0.493) with the memory model of the requirements. Under random AXI backpressure
       ``throughput_saturation`` reaches 0.440 on seed 4 (see Known issues, Throughput under AXI backpressure)
   * - A2
     - Cluster 3's ReadUnique gets RespSepData after its snoops, while its memory data waits in the R queue
       because TXDAT has no credits. If cluster 3 sends CompAck then, the entry retires, and a later
       ReadUnique of cluster 4 sends SnpUniqueFwd to cluster 3, which holds no data yet. No memory access is
       involved, so the ordering table does not hold the snoop.
     - serious
     - An entry that waits for CompAck retires at the later of CompAck and the last beat of its data leaving
       TXDAT. The memory port reports each slot's last beat with its DBID.
     - ``txdat_starved_reads``, with TXDAT credits withheld for 500 cycles (passes); the message model with
       early retirement
   * - A3
     - An ordered ReadOnce without CompAck retires at its AR handshake while its ReadReceipt still waits for
       a TXRSP lane 0 credit. The entry is reused and the receipt leaves with the new request's fields.
     - moderate
     - Only the memory read data leaves the retirement conditions. Every other condition stays, the last
       message sent included.
     - ``txdat_starved_reads``, ordered I/O reads with TXRSP lane 0 credits withheld, checking every
       ReadReceipt against the model (passes)
   * - A4
     - Quiesce is set and the last I/O read retires at its AR handshake. No entry is live, so the slice
       reports idle while the read's data is still due from memory.
     - moderate
     - Idle also requires no read slot in use, an empty R queue and no beat waiting for TXDAT.
     - ``read_entry_reuse`` on axi checks IDLE while read data is due (passes)
   * - A5
     - An R beat whose RID names a free read slot (first cycle after reset, or a wrong RID) is accepted and
       sent as CompData to node 0 with TxnID 0.
     - moderate
     - An R beat for a free slot is logged as an error and dropped, with an assertion. The specification
       states that the memory controller is reset with the slice.
     - ``reset_mid_read``, with the assertion turned off around each injected beat (passes on axi)
   * - A6
     - On dmt a home read (DMT off) that retires early lets its index be reused by a DMT read while the first
       read is still outstanding, so two requests with one TxnID are outstanding at the subordinate.
     - moderate
     - The dmt variant keeps its home reads on their entries. The read return path is the axi variant's only.
     - ``make test VARIANT=dmt`` with DMT toggled per requester under load (``random_config``, passes on seeds
       1 to 3)
   * - A7
     - An error on a retired entry's read is logged with its read slot, which has served other reads by the
       time firmware reads the log, so the log cannot name the requester.
     - minor
     - The log takes the target node and TxnID from the return record beside the line. On ``rhn_top_axi``
       the code ``ErrMemRead`` itself says that ENTRY holds a read slot, because every memory read of that
       variant has one, so no register bit was added.
     - ``axi_read_error_retired``, checking the log fields against the model (passes)
