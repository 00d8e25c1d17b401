Test plan
=========

The top-level testbench drives ``rhn_top_dmt`` or ``rhn_top_axi`` at its
ports and checks every message the slice sends against a transaction-level
reference model written in C from the specification. The variant is chosen
when the testbench is built (the define ``RHN_AXI``), and the same tests run
on both except where a path exists on one variant only. The testbench never looks inside the slice. Expected
values come from the model, and the design's own state is never used as a
reference.

Testbench
---------

The testbench is a SystemVerilog module with the slice, a link-layer driver
for every channel and behavioural models of everything outside the slice.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Behaviour
   * - Link layer
     - Counts the credits of every channel in both directions. A flit the
       slice sends without a credit, or on a link that is down, is a failure,
       and so is a credit beyond the 8 of an inbound buffer. The testbench
       holds between 2 and 15 credits per outbound channel and returns them
       after a random delay, so every outbound channel sees backpressure.
   * - Clusters 0 to 15
     - Caches with the states I, SC, SD, UC and UD, a byte-dirty mask per
       line and a writeback buffer that answers snoops. They drop clean lines
       silently, store into unique lines, write back dirty lines and keep the
       requester rules of Transactions. Each snoop is answered from the state
       at its arrival. In the random tests the answer is drawn from every
       legal response of the snoopee table, otherwise it is the response
       marked with an asterisk. A test can hold the snoop responses and
       snoop data and release them in the cycles it chooses.
   * - I/O requesters 16 to 19
     - Non-caching requesters with ordered and unordered reads, WriteUnique,
       WriteNoSnp and cache maintenance. An ordered read waits for the
       ReadReceipt of the previous one.
   * - Fabric
     - Carries snoops, responses and data between the slice and the agents,
       and carries forwarded CompData and DMT data straight to the requester
       after a random delay.
   * - Subordinate
     - Memory with a latency of 120 ± 40 cycles, drawn for each read. The
       ReadReceipt of a DMT read is on SN RXRSP *d* + 1 cycles after its
       request is on SN TXREQ, or later if it waits for a credit, where *d*
       is drawn uniformly from 2 to half of that read's latency. In the
       throughput load *d* is therefore 2 to 80 cycles, about 31 on average.
       A read is fixed in order when its ReadReceipt is sent. Writes take
       effect at their Comp, which comes after a random delay, so writes to
       different lines complete out of order. Read and write errors can be
       injected, and a test can give each beat of a home read its own
       RespErr, the beat order and the spacing of the beats, and the RespErr
       of the next Comp or ReadReceipt.
   * - AXI4 memory (axi)
     - Memory with read and write latencies of 120 ± 40 cycles and random
       backpressure on AW, W, AR, R and B, except in the latency, throughput,
       throughput_saturation and domain-exit tests, which measure the
       slice against the plain 120 ± 40 cycle memory of the requirements. B responses and the R bursts of different IDs
       come back in any order and R beats of different IDs interleave. A
       write takes effect when its B response is offered, and a read takes
       its data when its first beat is offered. The W beats of a write are
       normally taken only after its AW. In the W-first mode, WREADY is
       raised at random once an AW has been offered, whether AWREADY has
       been given or not, and the beats go to the writes in AW order. A
       write is then known to the model from the first cycle its AW is
       offered, and no B response comes before AWREADY. No beat is taken
       before AWVALID, because the model names write data by its write slot.
       The test name and the seed pick this mode for about half of the runs
       with backpressure. Each channel checks that a valid is held
       until ready with a stable payload, the burst shape, the ID ranges
       (read slots below 64, write slots below 32) and that no ID is reused
       while outstanding. SLVERR or DECERR can be injected on one beat of a
       read and on a write response. A test can add latency to the next
       read of a line, and can offer an R beat whose ID names no outstanding
       read, which is kept from the model. The memory counts the cycles in
       which RVALID waits for RREADY.
   * - APB driver
     - Register reads and writes. Requests are held off the link for three
       cycles around every write that changes a snapshot field, so that each
       request sees one configuration, except in
       config_toggle_under_traffic and random_config.

Memory starts with contents derived from the seed. The random tests warm the
caches with 2,000 cycles of traffic before they start measuring, because the
filter is cleared at reset and cannot be preloaded.

Reference model
---------------

The model keeps the directory of every line with its sets, ways and
per-bank victim pointers, the home order of every line, the value of memory
in that order and the latest value of every line. On the axi variant it
takes every DMT bit as 0, so every read returns through the home, and it
sees the AXI handshakes as the memory requests, data and responses of the
subordinate port. It learns of accepted requests from the ports. A request
has left the slice's buffer when its RXREQ credit comes back. Every RetryAck
is matched to its request by target and TxnID. The RetryAck of a request
must leave before more than 3 other lane 1 flits have left after the credit
return, and within 4 cycles of it while lane 1 holds a credit in every cycle
from the credit return on. Whether lane 1 holds a credit is worked out from
the credits the testbench has returned and the lane 1 flits it has seen, as
Retry defines it. The request is taken as accepted when either bound has passed
without a RetryAck, and a later RetryAck for it, or one that matches no
outstanding request, fails the test. A response to the request before then
also shows that it was accepted, and so does a forwarding snoop or a DMT read
that names it. An earlier request to the
line that is not yet known to be accepted is then expected to be retried. The
model copies the requester's DCT and DMT enables and the way-enable mask
into the transaction when its credit comes back. The credit comes back in
the second cycle after acceptance, so config_toggle_under_traffic and
random_config give a register write to the model two cycles after its access
cycle ends. The
model then predicts, from
the grant table and the snoop responses the caches give, every snoop, memory
request, response and data beat of each transaction, with its opcode, target,
TxnID, DBID, Resp and data. A message is accepted in any order that the
specification allows between lines and between independent messages of one
transaction.

On the axi variant an AR is matched to the head of its line that expects a
memory read, and its R beats to that read by the ARID. The ARID names a read
slot, so the entry index of a home read is learned from the DBID of its
RespSepData, CompData or DataSepResp. A home read without CompAck, other than
one merged with partial snoop data, retires at its AR handshake, and its data
is matched to it afterwards by the requester and its TxnID. The read stays
pending for its line until its second R beat has been taken. The model
expects DERR on a data beat whose own R beat, or the first R beat of its
burst, carried an error.

The model also keeps the error log entries that the memory port must make:
one for each SN CompData beat, ReadReceipt or write Comp with RespErr DERR or
NDERR, and for each R beat of a home read or B response with SLVERR or
DECERR. EXOK is
OK on every input. The memory error tests compare ``RHN_ERR_STATUS`` and
``RHN_ERR_INFO`` with these entries.

The model checks the following at every message and at the end of each test:

- Each line has one writer or only readers in the caches.
- Every read returns the latest value in the line's home order, and every
  memory write leaves memory equal to that value.
- The directory lists every cached copy.
- Every transaction finishes, every memory write is acknowledged, and every
  requester that was retried gets its PCrdGrant in class-FIFO order.
- Entry indices are never shared by two live transactions. An entry is held
  from the acceptance of its request, two cycles before the RXREQ credit
  comes back, until the model retires it, which is never later than the
  slice does. The model keeps the last eight transactions of every entry and
  fails when two of them overlap, also when the index of the older one is
  learned only after the newer one has taken it.
- Every transaction that retired before its data left the slice sends that
  data before the end of the test.
- Memory accesses to a line are issued only after earlier writes to the line
  have completed, earlier DMT reads have their ReadReceipt and earlier home
  reads of the axi variant have had their second R beat.

A memory write must enable every byte that the model expects written. Bytes
enabled beyond those are accepted, and counted in the model's statistics, when
they hold the value memory already has, as after a full snoop data response
or clean snoop data. An enabled byte with any other value is a failure.

At the request port the testbench asserts the requester rule for releases: a
cluster sends no other request for a line until its Evict or WriteBack of that
line has completed, including while it waits for a PCrdGrant after a
RetryAck.

Victims are predicted exactly in the directed filter tests. Runs with several
misses in one bank at once accept a back-invalidation when it is seen, check
that its line was not live, and check at the end that no set holds more lines
than it has ways. In these runs a SnpCleanInvalid to a cluster whose exit is
in progress is taken as a walker BI rather than a victim BI. A snoop that
leaves fewer than 5 cycles after the request flit of the line's head is
never that request's own, so it is taken as a BI's. Because a BI is then
told apart by timing alone, these runs compare entry lifetimes between
requests only.

A watchdog fails a test when no flit has moved for 20,000 cycles while work is
outstanding. At the end of every test ``RHN_STATUS``.IDLE must be set within
100 cycles of the last message, and the error log must be empty unless the
test injected the error.

Running
-------

The tests are run through the project Makefile, which builds the testbench
once per variant, with the full filter of 1,024 sets, and runs ``JOBS``
tests at a time. Tests that need full sets use lines
whose indices differ by a multiple of 1,024, so that they share one set.

.. code-block:: sh

   make test VARIANT=dmt JOBS=8           # every test, random tests on seeds 1 to 3
   make test VARIANT=axi TEST=forward SEED=7
   make top VARIANT=axi TEST=random SEED=5

A run prints ``TEST <name> SEED <n> PASSED`` or ``FAILED`` with the model's
messages. Tests that fail on the design as it stands are listed in
``dv/tests/cases/known_failing.txt``, one line each with the test name and the
reason. A name written as ``test:dmt`` or ``test:axi`` applies to that
variant only. A listed test that fails is reported as ``KNOWN FAIL`` and a listed
test that passes as ``XPASS``, and neither fails the run. A failing test that
is not listed fails the run. ``+TRACE=1`` prints every model event. ``+EXACT_VICTIMS=0|1``
overrides the victim checking mode, and ``+LINES=n`` and ``+CYCLES=n`` size
the random tests. On the axi variant ``+AXI_BACKPRESSURE=0|1`` overrides the
memory backpressure and ``+AXI_WDATA_FIRST=0|1`` the W-first mode.
``dv/tb/tb.mk`` lists the tests of one variant only with their reasons
(``read_dmt``, ``read_dmt_sep``, ``dmt_read_then_snoop_before_data``,
``mem_read_error_after_exok`` and ``mem_exok_not_error`` on dmt,
``axi_mem_errors``, ``axi_wdata_first``, ``axi_read_error_retired``,
``txdat_return_alternation`` and ``axi_unexpected_b`` on axi).

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Test
     - Checks
     - Cover points
   * - smoke
     - One ReadUnique from memory, a store and a WriteBackFull.
     - direct CompData, writeback written
   * - read_home
     - Shared reads, ReadOnce and ReadNoSnp served by a home read with DMT
       off, ordered reads with ReadReceipt.
     - home CompData for SC, UC and I grants, ReadReceipt on home reads
   * - read_sep
     - ReadUnique, ReadPreferUnique, ReadOnceCleanInvalid and
       ReadOnceMakeInvalid over clean sharers with DMT off.
     - RespSepData after the last SnpUnique, DataSepResp from the home
   * - read_dmt
     - Reads served by ReadNoSnp to the subordinate with DMT on, ordered
       ReadOnce and ReadNoSnp.
     - direct CompData, ReadReceipt after the subordinate's
   * - read_dmt_sep
     - ReadUnique and ReadOnceCleanInvalid over clean sharers with DMT on.
     - ReadNoSnpSep with RespSepData
   * - forward
     - SnpSharedFwd, SnpUniqueFwd from UC and UD, SnpOnceFwd, a forward to a
       holder that dropped its UC copy, and a snoop crossing the holder's
       WriteBackFull.
     - forward, failed forward to memory, failed forward with writeback data,
       dropped writeback
   * - snoop_data
     - Data snoops with DCT off, a partial answer from the writeback buffer
       merged into a home read, and a unique read of a shared-dirty line with
       clean others.
     - data snoop with data, without data, partial merge, case C2
   * - make_read_unique
     - MakeReadUnique from SC and from SD, and one that loses its copy to a
       racing ReadUnique.
     - Comp_UC, UD after SD, MakeReadUnique served as ReadUnique
   * - writes
     - WriteBackPtl, Evict, WriteUnique over a dirty holder, over clean
       sharers and over a clean unique holder that answers with data,
       WriteNoSnp.
     - merged WriteUnique data, partial memory writes, clean snoop data left
       out of the byte enables
   * - cmo
     - CleanShared on a unique dirty holder answering SnpRespData_UC_PD and
       SnpRespData_SC_PD, on a shared-dirty owner and on a clean line,
       CleanInvalid on dirty and shared lines, MakeInvalid discarding dirty
       data. The reads that follow check the directory each leaves.
     - SnpCleanShared with each owner state, SnpCleanInvalid, SnpMakeInvalid
   * - errors
     - Requests to another slice, unsupported opcodes, allocating reads from
       I/O, responses and data for free entries, a resend without a
       reservation, memory read and write errors, a snoop response from a
       cluster that was not snooped, write data for an entry that gave no
       DBID, and dirty snoop data with DERR on one beat and on both beats,
       where the second beat sets OVERFLOW. Each is checked in the error log
       and on ``irq_o``.
     - error codes 1, 2, 3, 5 to 12. On axi the entries for the injected
       response and data are found as in errors_flow_same_cycle, and the
       memory read error is logged with the requester, its TxnID and the
       read slot.
   * - axi_mem_errors
     - SLVERR and DECERR on RRESP of a combined and of a separate home read,
       and on BRESP of a writeback (axi only). The read data carries DERR.
       The error log holds code 9 with the requester, its TxnID and the read
       slot, or code 10 with node 0, 128 + AWID and the entry.
     - read and write errors of the AXI port
   * - axi_unexpected_b
     - B responses offered by the AXI memory on their own, each once with
       BRESP OKAY and once with SLVERR (axi only). On an idle slice the BID
       is 32, 77 or 127 (no write slot, the last the largest ID the port
       carries), or names a free write slot (the slot of a write that has
       completed, 0, 13 and 31). A WriteNoSnpFull and a ReadNoSnp that
       follow must log nothing. Then four WriteNoSnpFull have WREADY held
       low after none or one of their W beats, and the B names the AWID of
       the write once its AW handshake is done. Every such B must be taken
       and logged as code 7 with node 0, 128 + BID and BID[5:0], with
       OVERFLOW clear, and the log is cleared after each. The held write
       then completes through its own B with nothing more logged, the
       requester sees an OK completion, memory holds the data written, and
       a ReadNoSnp returns it.
     - B response for no write slot, a free slot and a slot with W beats
       to send
   * - axi_write_order
     - A writeback whose memory write is held back 300 cycles, then a
       WriteNoSnpPtl, WriteUniquePtl or WriteNoSnpFull to its line while other
       writebacks complete out of order. ReadNoSnp and ReadShared that follow
       must return the later write.
     - same-line write order at memory
   * - retry
     - 240 requests offered at once, RetryAck, PCrdGrant and resend.
     - retry, grant order per class
   * - quiesce
     - Requests under ``RHN_QUIESCE`` are retried, idle is reported, and the
       requests are served once quiesce clears. Quiesce is then set while
       grants are on their way, their resends are accepted, and idle is
       reported with no reservation outstanding.
     - quiesce, idle, grant before quiesce
   * - latency
     - Unloaded latency from the request flit to the memory read or the
       forwarding snoop, at most 8 cycles.
     - DMT read, forwarding snoop, home read
   * - link_toggle
     - The requester link taken down while the slice is idle. No credit or
       flit moves while it is down, and every inbound credit is given afresh
       when it comes up.
     - link down and up
   * - domain_exit
     - Exit of a cluster with clean, dirty and shared lines and a ReadUnique
       in flight, error completion of its allocating reads, rejoining, and
       ``RHN_WALK_STATUS`` after the walk.
     - walker BIs, error code 4
   * - exit_victim
     - Misses in a full set during the exit of a cluster that holds lines of
       that set, so that victim BIs snoop the exiting cluster while its walk
       runs.
     - victim BI during a walk
   * - reset
     - Reset in mid-traffic with every output low during reset, an APB read
       and an RXREQ flit without credit in the first cycle after reset, and
       traffic afterwards.
     - reset under traffic, first-cycle access
   * - compack_before_snprespfwded
     - Forwarded ReadShared and ReadUnique from clean and dirty holders whose
       SnpRespFwded is held back until the requester's CompAck has reached
       the slice.
     - CompAck ahead of the snoop response
   * - read_once_holder_writes_after_snoop
     - ReadOnce with DCT off to a UC line. The holder answers SnpOnce keeping
       UC and writes the line before the memory data returns, so the read
       returns the value from before the write. Home and DMT reads, ordered
       and unordered.
     - ReadOnce ordered at the snoop answer
   * - read_unique_sd_with_sharers_no_forward
     - ReadUnique to a line held SD with one or two clean sharers, with 2
       TXSNP credits returned slowly. No forwarding snoop is sent, and the
       requester ends UD.
     - data snoop instead of forward (case C2)
   * - mru_loses_copy_to_back_invalidation
     - An SC holder's MakeReadUnique offered 6 to 16 cycles after a miss
       that makes its line the victim of a full set. It completes with data
       when the BI came first, and at least one round must reach that case.
     - MakeReadUnique served as ReadUnique after a BI
   * - mru_loses_copy_to_racing_read_unique
     - MakeReadUnique offered 0 to 5 cycles after another cluster's
       ReadUnique of the line, with DCT and DMT on and off. Every upgrade
       returns data.
     - MakeReadUnique served as ReadUnique after a ReadUnique
   * - stale_writeback_dropped
     - WriteBackFull and WriteBackPtl retried under quiesce, the resend held
       while another cluster takes the line from the writeback buffer,
       writes it and writes it back. The resend is dropped, and a later read
       returns the newer value.
     - dropped writeback after retry
   * - writeback_snoop_crossing
     - 32 snoops crossing the holder's WriteBackFull or WriteBackPtl while
       random traffic on other lines keeps the tracker busy, so entry indices
       are reused. At least one writeback must be dropped.
     - crossing under load
   * - forward_to_silently_evicted_owner
     - ReadShared, ReadUnique, ReadClean, ReadNotSharedDirty and ReadOnce
       forwarded to a holder that dropped its UC copy.
     - failed forward to memory for each forwarding snoop
   * - dmt_read_then_snoop_before_data
     - ReadUnique or MakeReadUnique of another cluster offered 5 to 35 cycles
       after a DMT read whose data is delayed 150 cycles in the fabric. The
       snoop waits for the reader's CompAck.
     - CompAck wait after a DMT read
   * - evict_retried_then_read_shared
     - Evict and WriteBackFull retried under quiesce with the resend held.
       The cluster's ReadShared of the line waits for the release, and the
       testbench assertion at the request port checks it. The directory then
       lists the reader.
     - release resent after a grant
   * - victim_bi_with_waiting_request
     - ReadShared and ReadUnique to the victim line offered 4 to 16 cycles
       after the miss that chose it.
     - victim BI ahead of a waiting request
   * - exit_with_read_unique_in_flight
     - Exit of cluster 5 with a ReadUnique from memory and one served by a
       forward in flight, then rejoining.
     - walker BI after an in-flight grant
   * - mem_write_txnid_reuse
     - A write to line X held 4,000 cycles at the subordinate while six writes
       to line Y complete and reuse write TxnIDs. A read of X waits for X's
       Comp and returns the written data.
     - out-of-order write completion, write slot reuse
   * - ordered_read_snoop
     - Ordered ReadOnce of X behind a cluster's ReadUnique waiting 300 cycles
       for memory, then ordered ReadOnce of Y, which another cluster holds
       dirty and writes again. The ReadReceipt of X must not come before the
       ReadUnique completes.
     - ReadReceipt of a queued ordered read
   * - victim_token_deadlock
     - A full set, four allocating misses at once and up to three requests to
       live victim lines. Everything completes.
     - replay past live victims
   * - idle_with_mem_writes
     - Four writebacks whose Comp the subordinate delays by 600 cycles, and a
       PCrdGrant whose requester holds its resend. ``RHN_STATUS``.IDLE must
       stay clear while either is outstanding.
     - idle with outstanding writes and reservations
   * - reset_link_credits
     - The reset test, then every inbound credit counted once after the link
       comes up, and traffic on a line written after the reset.
     - credits after reset
   * - throughput
     - Sustained throughput of 16 clusters and 4 I/O requesters on 4,096
       lines, at least 0.45 line transactions a cycle. The offered load is
       tuned to about 60% cluster reads, 25% writebacks and 15% I/O reads,
       and the test prints the mix it measured together with latency, retried
       fraction and channel utilisation.
     - saturation, retry under load
   * - domain_exit_under_load
     - Exit of a cluster holding 4,000 lines within 20,000 cycles while the
       other clusters keep at least 70% of their throughput.
     - walker pool under load
   * - random
     - Random traffic on 256 lines with backpressure on every channel,
       random snoop answers and DCT and DMT changes, seeds 1 to 3.
     - every path of the grant table
   * - victims
     - Victim choice in a full set: invalid way first, the way after the
       pointer, replay past a live line, and a request to the victim line
       waiting behind the BI.
     - victim BI, replay
   * - victim_window
     - A request to the candidate victim line offered 0 to 13 cycles after
       the allocating miss.
     - hazard window of the victim check
   * - way_disable
     - Ways 6 and 7 disabled with their lines back-invalidated, never chosen
       afterwards, and used again once enabled.
     - walker BIs for ways
   * - random_small
     - Random traffic on 256 lines crowded into 16 sets, so that most misses
       take a victim, seeds 1 to 3.
     - victims under load
   * - hazard_back_to_back
     - Sixteen clusters send ReadUnique, ReadShared or ReadClean to one line
       in consecutive cycles. Pairs and triples of requests to one line are
       then offset by 0 to 39 cycles with a short memory latency, so that a
       later request reaches the line CAM in every cycle of the earlier
       one's life, and a WriteBackFull is followed by two reads. The final
       states show that the requests were served one at a time in arrival
       order.
     - same-line insertion in consecutive cycles, tail retiring at the
       compare
   * - random_few_lines
     - Random traffic from all 20 requesters on four lines with backpressure,
       random snoop answers and DCT and DMT changes.
     - hazard chains under load
   * - victim_insert_same_cycle
     - A request to the candidate victim line (ReadShared from another
       cluster, or MakeReadUnique from the holder) offered from 2 cycles
       before to 19 cycles after the allocating miss of a full set. The
       testbench follows the victim pointer of each bank from the states the
       rounds leave. At least one round must land ahead of the victim check
       and one behind it.
     - victim check against the insertion of its own cycle
   * - alloc_same_way_back_to_back
     - Two or three allocating misses to one set in consecutive cycles with
       0 to 15 ways valid. A ReadUnique of every new line must then snoop its
       reader.
     - two allocations to one set in consecutive cycles
   * - saturation_small_filter
     - All requesters on 192 lines of four sets, one per bank, with up to 8
       requests each, so the tracker stays full and nearly every allocating
       miss takes a victim. Every window of 1,000 cycles must complete
       requests and take victims, at least 200 victim BIs must occur in
       12,000 cycles, and the traffic must drain.
     - victim reserve under retry pressure
   * - victim_burst
     - Eight full sets, two per bank. Eight allocating misses at once with
       the snoop responses of their victim BIs held for 300 cycles, twice,
       then sixteen at once without the hold.
     - victims in consecutive cycles, replay on an empty reserve
   * - retry_fairness
     - 400 reads from all 20 requesters with slow memory. A monitor on TXRSP
       lane 1 records every RetryAck and PCrdGrant. From a requester's
       RetryAck until its next PCrdGrant, no other requester of its class may
       receive two PCrdGrants. At least 20 RetryAcks per class and 20 grants
       inside such waits are required.
     - fairness per class
   * - quiesce_grant_resend
     - Saturation with every requester holding back its resends. Quiesce is
       set once grants flow. No PCrdGrant may follow, ``RHN_STATUS`` must
       show GRANT_PENDING and not IDLE after the live entries drain, and
       QUIESCED must stay clear. The held resends are then accepted under
       quiesce, and IDLE, QUIESCED and ``irq_o`` must follow.
     - grant before quiesce, resend under quiesce
   * - reset_mid_traffic
     - Reset while the tracker is full and a domain exit walk runs, every
       output low during reset, an APB write to ``RHN_DCT_EN`` and an RXREQ
       flit without credit in the first cycle after reset. The write must
       hold, the other registers must read their reset values, the flit must
       get no response, and saturating traffic must run and drain afterwards.
     - reset under saturation and during a walk, first-cycle write
   * - exit_victim_bi
     - Exit of cluster 5, which holds way 1 of a full set near the end of
       the walk. A miss in that set makes a victim BI to cluster 5 during the
       walk, and cluster 5 holds back its answer to that BI for 6,000
       cycles while answering every other snoop. ``RHN_DOMAIN_STATUS`` bit 5
       must stay set until the answer is released and then clear.
     - exit waiting for a victim BI
   * - config_toggle_under_traffic
     - 400 writes to ``RHN_DCT_EN`` and ``RHN_DMT_EN`` under random traffic
       with no request held back, checked by the model as described above.
       At least 10 requests must be accepted in the access cycle of a write
       and 10 in the cycle after.
     - snapshot at the write boundary
   * - retry_lane1_backpressure
     - All 20 requesters with up to 24 requests each on 1,024 lines and
       slow memory, so the tracker stays full, while TXRSP lane 1 holds 1 to
       8 credits and stops in bursts of 5 to 100 cycles, by withholding its
       credits or by leaving its flits unconsumed. The model checks the
       RetryAck bound on every retried request. A monitor counts the other
       lane 1 flits between each credit return and its RetryAck (none when
       the RetryAck leaves first), and at least 200 RetryAcks and one count
       above 1 are required.
     - RetryAck queue near full
   * - axi_wdata_first
     - Random traffic on 64 lines with writebacks, WriteUnique and
       WriteNoSnp, with the AXI memory in the W-first mode, AWREADY at 25%
       and WREADY at 80% (axi only). Every read and memory write is checked
       by the model, and at least 100 W beats must be taken before
       AWREADY.
     - WREADY before AWREADY
   * - random_config
     - The random test, seeds 1 to 3, with ``RHN_DCT_EN`` or
       ``RHN_DMT_EN`` rewritten every 0 to 80 cycles and a cluster taken out
       of the domain and back every 500 to 3,000 cycles, with no request held
       back. The exiting cluster stops its own requests first, and the
       others keep running through the walk. At least 5 requests must be
       accepted in the cycle a write takes effect and 5 in the cycle after,
       and at least one exit must complete.
     - snapshot at the write boundary, exit under random traffic
   * - throughput_saturation
     - The throughput load with ``RHN_STATUS``.LIVE polled during the
       measurement. At least 0.45 line transactions a cycle with RetryAcks
       present, and the mean tracker occupancy reported.
     - occupancy at saturation
   * - walk_changes
     - A way disable written while the exit of cluster 3 drains behind a
       900-cycle read joins that walk, and an exit of cluster 4 written
       while the walk reads sets is queued. A write that would disable all
       16 ways is refused with PSLVERR. ``RHN_IRQ_STATUS``.RECONF_DONE and
       ``irq_o`` are checked after each walk and cleared, and
       ``RHN_ERR_INFO`` reads 0 with the log empty.
     - walk change merged and queued, refused way disable, interrupt status
   * - errors_same_cycle
     - A CompAck and a CopyBackWrData for free entries in one cycle, three
       times. OVERFLOW must be set and the log must hold the code, node,
       TxnID and entry of one of the two errors, never a mix.
     - two errors in one cycle
   * - mem_order_waiters
     - A WriteBackFull whose memory write is held 1,500 cycles, followed on
       the same line by WriteNoSnpFull, WriteNoSnpPtl, ReadNoSnp, ReadOnce
       and ReadShared, with DMT on and off. The reads must wait for the
       write and return the latest data.
     - several accesses waiting on one line
   * - errors_flow_same_cycle
     - An unexpected response (a snoop response from a cluster that was not
       snooped, or a CompAck to a ReadNoSnp without ``exp_comp_ack``) and
       unexpected write data for one live read entry, six times, with the
       data a cycle before, in the same cycle as or a cycle after the
       response. OVERFLOW must be set each time. When the two arrive in
       different cycles the log must hold the earlier one, and when they
       arrive together it must hold one of the two whole. On axi the ARID
       does not name the entry, so the read is sent with ``exp_comp_ack``,
       its entry is taken from the DBID of its data and its CompAck is held
       until the errors are in. The ReadNoSnp rounds then use the snoop
       response as well.
     - two errors from the flow engines in one cycle
   * - snoop_errors_back_to_back
     - A ReadUnique with DCT off of a line held in SD with four clean
       sharers. The four snoop responses are released in consecutive cycles
       and the two beats of the holder's data in the second and third of
       them, every flit with RespErr, twice. The log must hold the first
       response with OVERFLOW set, and the requester's data must carry DERR.
     - snoop error dropped after two in one cycle
   * - make_invalid_writeback_crossing
     - A MakeInvalid whose SnpMakeInvalid meets the holder's WriteBackFull or
       WriteBackPtl, with DMT on and off. No memory write may follow, memory
       must keep its value, and a later read must return it.
     - dirty snoop data discarded
   * - mem_order_two_waiters
     - A write held 1,500 cycles at memory, followed on its line by a
       transaction that needs a home read and a merged write (a data snoop or
       a failed forward answered with partial data from the writeback
       buffer), or by a WriteUniquePtl over dirty snoop data and a read.
       Then four WriteNoSnpFull to one line with the first held, after which
       memory must hold the last. The later accesses must wait for the held
       write.
     - several accesses to one line at the memory port
   * - error_request_in_chain
     - An allocating read from an I/O requester between two reads of one
       line, the first of them slowed by 600 cycles of memory latency. Its
       error completion must wait for the read ahead of it.
     - erroneous request waiting in a line chain
   * - read_entry_reuse
     - Fifty-nine ReadShared wait 3,000 cycles at memory, so that one
       general entry is left. Eight ReadOnce without CompAck from the four
       I/O requesters then take it in turn, each with its memory data held
       550 to 1,600 cycles. On axi the fifty-nine reads also hold read
       slots, so from the sixth ReadOnce on a read waits for a slot. The
       model must see an entry taken while the data of an earlier read of
       it is outstanding, by the same requester and by another, and match
       every late data beat to its own request. On dmt the reads are direct reads that retire at the
       subordinate's ReadReceipt. Four more reads are then outstanding with
       ``RHN_QUIESCE`` set, and ``RHN_STATUS``.IDLE must stay clear until
       their data has reached the requesters. They are home reads on both
       variants, because the data of a direct read does not pass the
       slice.
     - entry reuse with read data outstanding, idle with read data due
   * - home_read_same_line
     - A home read held 600 cycles at memory (a ReadNoSnp of a line held UD,
       or a ReadOnce), followed on its line by the holder's WriteBackFull, a
       WriteUniqueFull, or a ReadUnique that snoops a sharer. The memory
       write or second read must come after the held read's last beat, and
       the held read returns the value from before the write. On axi the
       WriteBackFull and WriteUniqueFull must complete, and the ReadUnique
       must send its snoop, while the held read is outstanding.
     - write and snooping read behind an outstanding home read
   * - txdat_starved_reads
     - TXDAT gets no credit for 500 cycles and TXRSP lane 0 none for the
       first 200, while 96 I/O reads, ordered and unordered, four
       ReadShared and a ReadUnique over a sharer return from memory. A
       second ReadUnique of that line follows, and the first reader must
       have its data before it is snooped. No more TXDAT flits may leave
       than the credits held. On dmt at least 16 reads must come back from
       memory in the window. On axi RREADY must hold back at least one beat,
       and no more R beats may be taken than have left on TXDAT plus the
       four of the read data queue. Cluster 3 sends its CompAck as soon as it has
       RespSepData, ahead of its data, so that its entry must still wait
       for the data to leave TXDAT before the second ReadUnique starts. Then
       8,000 cycles of random traffic on 256 lines with DMT off run while
       TXDAT stops for 50 to 400 cycles at a time, by withheld credits or by
       flits left unconsumed.
     - read data queue full, ReadReceipt and RespSepData without credits
   * - axi_read_error_retired
     - ReadOnce and ReadNoSnp from the I/O requesters, ordered and
       unordered, with SLVERR or DECERR on the first or the second beat and
       the data held 400 cycles while six ReadShared take entries (axi
       only). The entry must retire before the data, the data carries DERR
       as Home read return on axi gives it, and the log holds code 9 with
       the requester, its TxnID and the read slot. A ReadClean merged with
       partial snoop data from the holder's WriteBackPtl then gets SLVERR on
       its second beat and must carry DERR on both beats, with the same
       log.
     - read error after retirement
   * - reset_mid_read
     - Reset while 48 reads wait at memory with 400 to 600 cycles of
       latency and TXDAT has had no credit for 450 to 650 cycles, so that
       returned data waits in the slice, with the memory reset with the
       slice and every output low during reset. In the first cycle after reset an APB read of ``RHN_ID``, a
       request flit without a credit and, on axi, an R beat with an ID from
       before the reset are offered. The beat must be taken once RREADY
       rises and logged as code 8 with node 0 and the RID. The lines are
       then read again, and on axi an R beat whose ID names no outstanding
       read is offered while four reads are held at memory, with the same
       log.
     - reset with reads outstanding, R beat for a free read slot
   * - mem_read_error_after_exok
     - Sixteen ReadShared from cluster 4 with its ``RHN_DMT_EN`` bit clear,
       each served by a home read whose SN CompData carries DERR or NDERR
       on one beat and EXOK on the other (dmt only). The beats arrive in
       the order 0, 1 or 1, 0, in adjacent cycles or four cycles apart.
       Both CompData beats to the requester must carry DERR, and the log
       must hold exactly one code 9 with the subordinate's node ID and the
       entry as TxnID and entry, with OVERFLOW clear.
     - memory read error after an EXOK beat
   * - mem_exok_not_error
     - EXOK on both SN CompData beats of four home reads in either beat
       order, on the Comp of the memory write of a WriteNoSnpFull and of a
       WriteBackFull, and on the subordinate's ReadReceipt of a DMT
       ReadShared and of an ordered DMT ReadOnce (dmt only). The data must
       carry OK and the error log must stay empty.
     - EXOK taken as OK on every subordinate input
   * - txdat_return_alternation
     - 8,000 cycles of random traffic from every requester on 256 coherent
       and 16 I/O lines (axi only). About a quarter of the requesters have
       DCT on. The memory answers in 20 to 60 cycles without backpressure,
       interleaves the R beats of different IDs and sends B responses in
       any order. TXDAT credits come back at once, so the slice holds one
       in every cycle. Every 8 cycles a random cluster also writes back a
       dirty line or stores into a unique one, because the random choices
       seldom do. A port checker follows the read data queue from the R
       handshakes. Each beat takes the requester and TxnID that the model
       gives its read slot at the AR handshake, and a TXDAT flit with the
       requester and TxnID of a queued beat is the memory port's, which must
       be the queue head. A beat heads the queue from the cycle after its R
       handshake, and TXDAT credits are counted as Port timing gives them.
       The test fails when a memory beat heads the queue in a cycle in which
       a credit is held and TXDAT in the next cycle is idle or carries a
       data buffer beat right after another data buffer beat. Writebacks are
       all WriteBackFull, because the beats of a read merged with partial
       snoop data leave the queue for the data buffer at a time the ports do
       not show, and such a read fails the test. The test reports the cycles
       checked and the most data buffer beats sent past one memory beat. It
       also fails with fewer than 1,000 cycles checked or fewer than 100 data
       buffer beats sent past a ready memory beat.
     - data buffer and memory port beats meeting on TXDAT, read data queue
       full

Coverage
--------

``make coverage`` builds the top-level testbench of each variant with line
and user coverage (``--coverage-line --coverage-user``), the two builds side
by side. It then runs the test list of both variants, exactly as
``make top TEST=all`` would, JOBS at a time, and merges the data of the
passing runs into one file. Lines and branches are counted over the RTL of
both tops. rhn_mem_dmt is therefore counted from the dmt runs, rhn_mem_axi
from the axi runs and the common units from both. The cover points are the
``RHN_COVER`` properties of the RTL, read by name from the coverage data.
``VARIANT`` has no effect on this target.

The target fails in any of these cases:

- The overall line or branch coverage is below 90%.
- A cover point is not hit and is not listed with a reason in
  ``dv/cov/known_miss.txt``, or a listed name is not a cover point.
- A test fails that is not listed in ``dv/tests/cases/known_failing.txt``.
- A run writes no coverage data, or the files of one top show no points.
- A line of the coverage data, the exclusions or the known misses cannot be
  parsed.

A unit below 90% is marked in the printed table but does not fail the run.
The data of a failing run is left out of the merge, listed or not, because
the lines it reached were not checked. The summary, with the lines not
reached and the branches not taken per file, is written to
``build/cov/summary.txt``, and the annotated sources to
``build/cov/annotated``.

Each exclusion in ``dv/cov/exclusions.txt`` gives a file pattern, the first
line of the excluded region and the reason. The only one is the checker
state of the concurrent assertions (the ``RHN_ASSERTIONS_ON`` regions),
which is left out of synthesis and whose error arms are reached only when an
assertion fires.

Results
~~~~~~~

``make coverage`` on seed 1, with the random tests on seeds 1 to 3, ran 155
runs of both variants in the two-core continuous integration run on commit
f1eaa7e, all of them passing, and met the target.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21

   * - Unit
     - Lines
     - Branches
   * - ingress
     - 109/109 (100.0%)
     - 77/78 (98.7%)
   * - hazard
     - 38/38 (100.0%)
     - 18/20 (90.0%)
   * - sf
     - 136/136 (100.0%)
     - 68/68 (100.0%)
   * - flow
     - 370/370 (100.0%)
     - 161/162 (99.4%)
   * - snoop
     - 56/56 (100.0%)
     - 48/50 (96.0%)
   * - dbuf
     - 22/22 (100.0%)
     - 32/32 (100.0%)
   * - mem
     - 165/171 (96.5%)
     - 201/202 (99.5%)
   * - cfg
     - 107/113 (94.7%)
     - 95/100 (95.0%)
   * - top
     - 2/2 (100.0%)
     - 4/4 (100.0%)
   * - lib
     - 47/47 (100.0%)
     - 42/42 (100.0%)
   * - overall
     - 1052/1064 (98.9%)
     - 746/758 (98.4%)

Of the 91 cover points, 89 were hit. ``TwoErrors``, ``DirtyDataDiscarded``
and ``ErrorDropped`` are each hit by one test only, errors_flow_same_cycle,
make_invalid_writeback_crossing and snoop_errors_back_to_back in that order.
Two were not hit, and each is listed with its reason in
``dv/cov/known_miss.txt``:

- ``TailRetiresInChain`` (rhn_hazard). An entry retires only after it has
  been head of its line (see Ordering and Retirement in the specification),
  and that holds for erroneous requests and for victim and walker BIs as
  well, so a tail that is not head cannot retire at the ports.
- ``ChainOfTwoWaiters`` (rhn_mem_order). A held access keeps its entry live,
  and only the head of a line issues accesses, so a third access needs the
  head to have two in the table at once. mem_order_two_waiters tries the
  transactions that read and write one line behind a held write without
  reaching it.

Run time
~~~~~~~~

Nearly all of the time of ``make coverage`` goes to the two instrumented
builds, which run side by side and each end in one single-threaded C++
compile of the testbench module of about 20 minutes. The 134 runs took 44
seconds with JOBS=4. In continuous integration the target runs beside
``make mutants`` and ``make formal``, after ``make test`` of both variants,
and the whole of ``.ci/run`` took 45 minutes on the eight-core project
machine.
