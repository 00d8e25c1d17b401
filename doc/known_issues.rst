Known issues
============

Every missed target, failing test, missing feature and known weakness of the design and its checks is listed
here with its reason. Tests listed here stay in the suite. The make target that measured each figure is named
beside it.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Cover points
     - ``make coverage`` meets 90% of lines and branches over both variants, but the two cover points listed in
       ``dv/cov/known_miss.txt`` are not hit, each for the reason given there (a tail retiring inside a hazard
       chain, and two waiters in the memory ordering table). Neither is reached through the ports under the
       ordering and retirement rules of the specification with the testbench's memory models.
   * - Layout
     - ``make pnr VARIANT=dmt`` lays out each unit alone at the sizes of the README, at 2,777 ps with half the
       period outside each port. ``rhn_hazard``, ``rhn_ingress`` and ``rhn_cfg`` pass at both corners on commit
       c9478e2 and ``rhn_mem_dmt`` on commit 0f4140d, whose RTL of these units is the current one.
       ``rhn_snoop``, ``rhn_sf_bank``, ``rhn_dbuf`` and ``rhn_flow`` have not been laid out to the end under
       these constraints. Of the axi units, ``rhn_mem_axi`` was stopped after the first pass of detailed routing
       with 20,019 violations and over 20 GB in use, because at the layout size it keeps its 64 read slots and
       synthesizes to 66,132 cells, and ``rhn_cfg`` and ``rhn_flow`` without direct memory transfer have not
       been run. At most two units fit in the memory of the project machine at a time, and the run of one unit
       takes about an hour. An earlier attempt under 30% port budgets stopped ``rhn_snoop``, ``rhn_dbuf`` and
       ``rhn_sf_bank`` in detailed routing, as the README gives.
   * - Full-size synthesis
     - ``make synth`` has not been run to the end on the current RTL and constraints, so the whole block at
       full size has no timing figure. A run of ``make synth VARIANT=dmt`` at 2,777 ps on commit 0f4140d was
       stopped in technology mapping to free memory for the gate-level checks beside two layout runs, and two
       runs on earlier RTL were stopped there as well. The assembled block is timed at the layout sizes only
       (``make gate``), and ``make synth-units`` was last run on an earlier revision of the RTL.
   * - Cluster cache timing
     - ``make synth BLOCK=l2`` maps ``rhn_l2_top`` at full size and times it before placement at the slow corner
       against 2,777 ps. On commit c9478e2, whose cache RTL is the current one, it gives 166,359 cells and 97
       macros with a worst slack of −5.21 ns. Earlier runs against 2,780 ps gave −8.47 ns (179,216 cells),
       −5.02 ns (173,371 cells, the best figure, on commit 785be29) and −5.21 ns on the current cache RTL. In
       the last run every failing path starts at the registered DataID bit of the RXDAT flit, which drives 257
       loads directly and 265 through one buffer into the beat logic of every MSHR. About 5.6 ns of the path is in those two unbuffered nets and its logic after them is ten gates
       deep, so the fix is a per-beat select decoded on the way in and registered in copies, as the MSHR select
       already is. The path from the pipe's P3 register through the request offer, the link arbiter and the
       credit check into the TXREQ port register takes 0.87 ns (17 gates). No placed or routed figure exists.
   * - Retry fairness proof at full size
     - ``make formal`` proves retry fairness and the grant bound with 4+2 and 8+4 requesters only. With 16+4
       neither k-induction nor PDR closed within ten minutes on two cores. Formal proofs, section Retry
       fairness and grant bound, gives the reason the property carries over, and ``retry_fairness`` checks it
       at full size in simulation.
   * - Equivalence proofs of mutants
     - m15 and m27 are proved equivalent by ABC on a Yosys miter at four entries, not by eqy or mcy, because
       both hold only from reset and eqy starts from arbitrary register values. The proof of m15 also assumes
       two port rules of ``rhn_flow`` (allocation of a free entry, snoop results only for outstanding snoop
       jobs) that are not proved of the units that drive those ports. The two waivers are used by m06 and m14,
       whose equivalence is argued in the table but not proved by eqy or mcy.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - l2_error_log_fields (``make test BLOCK=l2``)
     - Passes on seeds 1, 3 and 5. On seeds 2 and 4 a round of the test ends with the reference model predicting
       a CopyBackWrData error (code 4) that the cache's error log does not hold, or holds without OVERFLOW.
       Whether the cache or the model is wrong is not yet decided.
   * - l2_retry_ack_to_free_entries (``make test BLOCK=l2``)
     - Fails on every seed. The Error table logs a flit whose TxnID names a free MSHR or buffer entry as
       ``L2ErrTxnIdFree`` (5), PCrdGrant excepted. The cache logs a RetryAck with the TxnID of a free buffer
       entry as ``L2ErrUnexpectedRsp`` (6), with the right sender and TxnID. A RetryAck with the TxnID of a free
       MSHR is logged as 5. The cache or the table must change, and neither has been changed.

Missing features and checks
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Mutants on the axi variant
     - No drawn row fell on ``rhn_mem_axi``. The one row of the port is rm01 in the table of reported faults,
       run on the axi testbench by ``make mutants``.
   * - Rumur message model scope
     - ``make model`` runs the message model with two clusters (domain exit and liveness included) and with three
       clusters without domain exit or the liveness check, because three clusters with domain exit exceed the
       five-minute limit. Domain exit with three clusters was checked only before home reads could outlive
       their tracker entries. ReadOnceCleanInvalid, WriteUnique, CleanShared, CleanInvalid and MakeInvalid were
       checked with two clusters in a run outside ``make model`` (1,156,171 states, no error). The model leaves
       out ReadReceipt and ordering across lines, the number of memory read slots, the R queue and TXDAT
       arbitration, and reset.
   * - Read data returned through the AXI memory port
     - The axi variant returns home read data through read slots of ``rhn_mem_axi``, and the entry of such a
       read retires as a direct read does (Rona-HN home node slice, Home read return on axi). No axi unit has
       been laid out to the end (see Layout). No formal property covers the read slots or the TXDAT
       arbitration, whose checks are concurrent assertions run in simulation and the port-level check of
       ``txdat_return_alternation``.
       No test reaches the one wait a memory beat can still have, a beat with an AXI read error at the head of
       the read data queue while both error registers of the port hold an error, which is checked only by the
       assertion ``ErrorHeadWaitsForRegister``. The reduced layout build of ``rhn_mem_axi`` keeps 64 read
       slots, because ``ReadSlots`` is not passed from the top.
   * - Cluster cache
     - The eight units of ``rhn_l2_top`` run under the cache's top-level testbench and C reference model
       (``make test BLOCK=l2``) and under the system test with the slice (``make test BLOCK=system``). Its own
       table of planted faults passes with two rows waived (``make mutants BLOCK=l2``). The layout of the
       cache, its coverage, its formal proofs and its gate-level check have not been run, and its full-size
       synthesis does not meet 360 MHz (see Cluster cache timing).
   * - Cluster cache unit ports
     - Apart from the pipeline's unit testbench and the top-level tests, each unit was simulated only by its
       designer's own smoke testbench, which is not part of the repository.
   * - Cluster cache model sizes
     - The pipeline model runs at two lines, one way and one MSHR. At two ways it did not finish in five minutes,
       so victim choice between ways, a request waiting because every way is held and a request waiting for a
       full buffer rest on the rules of the specification, not on a finished check. It leaves out CleanShared,
       CleanInvalid, the flush walker, error completions and retry. The protocol model leaves out the I/O
       requester (checked in a run outside ``make model``, 2,208,299 states, no error), errors, partial stores,
       a second request per cache, requests after a flush, link credits, reset and domain exit.
   * - Sizes of the other proofs
     - The hazard proof runs with 8 entries and the entry proofs with 8 and 12, against 64 in the slice. The
       entry proof restates the allocation decisions of ``rhn_ingress`` in its harness instead of proving them,
       and its helper invariants read internal registers by name, so a rename stops the proof with an error.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Slice error cases not injected
     - No test injects these cases of the Error table of the Rona-HN home node slice specification: a
       MakeReadUnique from an I/O requester or from a cluster outside the domain, an RXDAT flit with a TxnID of 64
       or above, a CompAck the entry does not wait for on axi, a second CompAck, a second snoop response, snoop
       data without a snoop, a third data beat, an SN RXRSP or RXDAT flit for no outstanding memory access on
       dmt, an AXI R beat with an RID of 64 or above or before its AR handshake, an error on both R beats of one
       read, a ReadReceipt with DERR, DERR data with an OK ReadReceipt, SN Comp with DERR, an ordered read with an
       error, and a request with a ``src_id`` above 19. The dmt memory write error in ``errors`` checks the code
       and node of the log but not its TxnID and entry. The AXI R beats for a free read slot in
       ``reset_mid_read`` run with assertions off, so the assertion that flags them is not shown to fire. The
       random tests inject no error.
   * - Cluster cache error cases not injected
     - Flits that name no live entry (``L2ErrTxnIdFree``, and ``L2ErrUnexpectedRsp`` and ``L2ErrUnexpectedDat``
       for opcodes the cache never accepts) are injected by ``l2_dropped_flits`` and
       ``l2_retry_ack_to_free_entries`` only, on the idle cache and, among traffic, only with TxnIDs outside the
       two ranges. No test sends a refused RXRSP or RXDAT flit to a live MSHR or buffer entry: a part that its
       MSHR does not expect, data for a live buffer entry, a flit with an opcode the cache never accepts and
       the TxnID of a live entry, or a response a buffer entry does not expect in its state. The home never
       sends a completion with a Resp not listed for its request (``L2ErrCompState``), Comp with an error for an
       Evict, RespSepData with an error, an error on CleanShared or CleanInvalid, an unexpected completion part
       to an MSHR, a PCrdGrant beyond the count, or a RetryAck to a resend. Error completions (``L2ErrCompletion``), forwarding snoops to
       a line in SC and unknown snoop opcodes are injected at random, and for them only the code of the first
       logged error of a test is compared, not its node, TxnID, ID and address.
   * - Throughput under AXI backpressure
     - ``throughput`` and ``throughput_saturation`` run the memory model of the requirements (120 ± 40 cycles)
       without AXI handshake backpressure, and on axi both meet 0.45 on seeds 1 to 5 (0.486 to 0.493). With
       the testbench's random AXI backpressure (plusarg ``+AXI_BACKPRESSURE=1``), seed 4 of
       ``throughput_saturation`` draws ARREADY in 44% and RVALID in 69% of the cycles and reaches 0.440, because
       0.45 transactions a cycle need about 0.66 R beats a cycle and that R channel is then 96% busy. AXI address
       queues of four requests (kept) raised that figure from 0.435, and queues of eight gave 0.439.
   * - Cluster cache receive buffers
     - ``rhn_l2_link_route`` registers every RXRSP and RXDAT flit in the cycle after it arrives and routes it
       from that register, because both channels are always sunk. The receive buffers in ``rhn_l2_link`` that
       the flits still pass through are read only by assertions, so their storage is dead logic that synthesis
       removes. They are still to be taken out of the RTL, with the credit return counted without them.
   * - Shared front ends
     - ``rhn_l2_cfg`` repeats the APB front end of ``rhn_cfg_regs``, and the cache testbench's DPI layer
       repeats a data-conversion helper of the slice's DPI source. Each is still to become one module or one C
       source used by both blocks.
   * - Walker pool size
     - The walker pool holds 10 entries. With 20, as first planned, the exit of a cluster holding 4,000 lines
       (30% dirty) took 7,400 cycles but left the other requesters 62 to 63% of their sustained figure. With
       10 the exit takes 12,632 to 12,844 cycles and the others keep 80 to 81% (``make test VARIANT=dmt
       TEST=domain_exit_under_load``, seeds 1 to 5). A cluster with far more dirty
       lines, or a slower memory, would take the exit closer to its 20,000-cycle target.
   * - Exact victim prediction
     - The reference model predicts the victim way exactly only in serialized directed tests. Replays caused by
       another bank's victim or by an empty reserve depend on timing that is not visible at the ports, so random
       tests check only that a back-invalidated line was not live and that no set holds more than 16 lines.
   * - Random test reach
     - ``make test VARIANT=dmt TEST=random SEED=1`` makes no partial merge and takes no filter victim (its model
       summary shows none), so those paths are reached only by directed tests. The random clusters seldom hold
       a line dirty, so ``make test VARIANT=axi TEST=random SEED=1`` completes one writeback among 6,766
       requests. ``txdat_return_alternation`` therefore writes back a dirty line every 8 cycles of its own
       load, and the random tests do not.
   * - RetryAck bound under lane 1 backpressure
     - ``retry_lane1_backpressure`` keeps the tracker full while lane 1 holds 1 to 8 credits and stops in
       bursts. On seeds 1 to 3 of both variants, 54 to 76 RetryAcks a run left behind 3 other lane 1 flits,
       which is the bound, and none behind more. The 4-cycle bound is in force only while lane 1 holds a credit
       in every cycle, and how many RetryAcks of this test it covered is not counted.
   * - Idle term assertions
     - Each idle term of ``rhn_core`` fails its assertion only after 4 × ``NumSets`` + 1,024 quiet cycles, which
       covers a walk over every set. Most tests end sooner, so in them a stuck term shows only as the IDLE
       check at the end of the test.
   * - Configuration writes in the testbench
     - ``random_config`` and ``config_toggle_under_traffic`` write ``RHN_DCT_EN`` and ``RHN_DMT_EN`` under
       traffic with no request held back, and ``random_config`` also takes 4 or 5 clusters a run out of the
       domain and back while the others run. ``RHN_SF_WAY_DISABLE`` is written only with requests held back, because the model
       does not follow filter ways in the random tests and so cannot tell a walker BI of a disabled way from a
       victim BI there.
   * - AXI write data before its address
     - In its W-first mode (``axi_wdata_first`` and about half of the other axi runs with backpressure) the AXI
       memory raises WREADY before AWREADY, and ``axi_wdata_first`` takes 528 to 580 beats a run that way on
       seeds 1 to 3. WREADY never comes before AWVALID, because the model names write data by its write slot. The slice does offer W beats before AWVALID. A form of the mode that took them saw 107
       to 159 such beats a run of ``axi_wdata_first``, and failed on seed 2 only because the model learnt of
       the data when the AW was offered, after the entry had retired. A subordinate that takes W before
       AWVALID is therefore still not exercised.
   * - Head-of-line wait on a filter port
     - A request waiting for space in one bank's queue holds back requests for the other banks on the same
       port (design review R22). The mean wait stays at 1 to 4 cycles in the throughput and exit tests.
   * - Fast-corner hold through XOR cells
     - The platform's fast-corner library for the simple cells is a later release than the slow one, and OpenSTA
       reports (STA-1111) that the arcs of the XOR2, XNOR2 and HAxp5 cells do not match between the two. Hold
       slack at the fast corner through those cells may not use their fast-corner delays.
   * - Paths between units
     - Each unit is laid out alone with half the period outside each of its ports, so a path from one unit's
       flop through logic to a port and on through its peer's logic fits in the period. A path through a unit
       from an input to an output, such as the victim take and allocation of ``rhn_ingress``, is left out of
       the unit's timing and is timed only in the assembled block by ``make gate``, before placement and with
       ideal wires (worst slack +753.4 ps on dmt, +778.7 ps on axi). The wires between units and the glue
       of ``rhn_core`` are not laid out, so no routed figure covers them.
   * - Cluster cache long paths
     - Two paths of the cache cross much logic in one cycle. A new request offered to P0 from the port register
       of ``rhn_l2_req`` passes 64 line compares of 42 bits and then the P0 priority and tag bank decode of
       ``rhn_l2_pipe`` to the tag RAM address, across the two units. The merge write of a partial store runs
       from the data macro outputs through the 32-bank select and the byte merge back to the write data of
       every data macro in one cycle. In the netlist of ``make synth BLOCK=l2`` on commit c9478e2 the worst
       path to any tag RAM address has +1,456.8 ps and the worst to any data macro's write data +1,218.8 ps at
       the slow corner before placement (OpenSTA on its ``1_synth.odb``). Neither has been placed or routed. If
       the first fails after placement, the offer from the port register can be dropped for one cycle of hit
       and miss latency.
   * - Testbench lint
     - ``make lint`` covers the shipped RTL only. The testbench has Verilator -Wall warnings.
