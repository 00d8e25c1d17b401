Known issues
============

Every missed target, failing test, missing feature and known weakness of the current design and testbench is
listed here with its reason. Tests listed here stay in the suite. The make target that measured each figure is
named beside it.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Coverage cover points
     - ``make coverage VARIANT=dmt`` measured 97.1% of lines and 97.6% of branches, every unit at 90% or more
       (the branches of rhn_hazard at 90.0%). 45 of the 49 cover points are hit. The four that are not (two
       errors from the flow engines in one cycle, a tail retiring inside a hazard chain, a chain of two waiters
       in the memory ordering table, and a dropped snoop response with an error) are listed with their reasons
       in ``dv/cov/known_miss.txt``. Coverage is not yet part of continuous integration.
   * - Throughput of the other requesters during a domain exit
     - ``make test VARIANT=dmt TEST=domain_exit_under_load`` on seeds 1 to 5 keeps 62 to 63% of the
       sustained figure against 70%, while the exit of a cluster holding 4,000 lines, 30% of them dirty,
       takes 14,730 to 15,537 cycles against 20,000. During the exit the mean life of a writeback entry
       rises from about 30 to about 175 cycles, and that accounts for most of the loss. The cause has not
       been found. The filter ports are not it, since their mean waits stay at 2 to 4 cycles.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - config_toggle_under_traffic
     - Fails on seeds 1 to 3. In seeds 1 and 2 the first error is a resend (I/O requester 16, cluster 15) whose
       RXREQ credit came back at most two cycles after the access cycle of a write setting its ``RHN_DMT_EN``
       bit. The slice served it by a home read, and the model, which had taken the new value, expected a
       direct read. In seed 3 the first error is an I/O ReadOnce served by a direct read where the model
       expected a home read, not yet traced to its write. Later errors follow from the first. Either the slice
       takes the configuration a cycle later than the Configuration snapshot section states, or the RXREQ
       credit comes back two cycles after acceptance rather than one. The specification does not give that
       latency, so the two cannot be told apart at the ports.

Missing features and checks
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Top-level tests of the axi variant
     - The testbench drives only the subordinate port of ``rhn_top_dmt``, so ``make test VARIANT=axi`` stops
       with an error. ``rhn_mem_axi`` has been run only in a unit smoke simulation against a reordering AXI
       memory model, which is not part of the repository.
   * - Retry fairness proof at full size
     - ``make formal`` proves retry fairness and the grant bound with 4+2 and 8+4 requesters only. With 16+4
       neither k-induction nor PDR closed within ten minutes on two cores. The testbench of the proof runs the
       full size, and Formal proofs, section Retry fairness and grant bound, gives the reason the proof carries
       over.
   * - Sizes of the other proofs
     - The hazard proof runs with 8 entries and the entry proofs with 8 and 12, against 64 in the slice. The
       entry proof restates the allocation decisions of ``rhn_ingress`` in its harness instead of proving them.
   * - Layout
     - ``make pnr`` has not been run. The reduced sizes in ``syn/syn.mk`` are not yet measured, and the design at
       those sizes is far above the 40,000-cell limit for a whole-block layout.
   * - Mutant m15
     - m15 is proved equivalent at four entries, by ABC on a Yosys miter rather than by eqy or mcy, and only
       under two port rules of ``rhn_flow`` (allocation of a free entry, snoop results for outstanding snoop
       jobs) written as assumptions. The rules are not proved of the units that drive those ports. Both waivers are used, by m06 and m14, whose equivalence is argued but not proved
       by eqy or mcy. m27 is proved equivalent by a Yosys miter with ABC at a reduced size, not by eqy.
   * - Mutants on the axi variant
     - No row fell on ``rhn_mem_axi``, so ``make mutants`` builds no axi testbench and has not run one.
   * - Gate-level reset check
     - The check that the synthesized netlist leaves reset from X with every control output known is not yet
       part of ``make pnr``, so the design review's reset finding is covered in simulation only.
   * - Rumur message model scope
     - The default ``make model`` run leaves out ReadOnceCleanInvalid, WriteUnique, CleanShared, CleanInvalid and
       MakeInvalid, which were checked only with two clusters, and it runs close to the five-minute limit.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Exact victim prediction
     - The reference model predicts the victim way exactly only in serialized directed tests. Replays caused by
       another bank's victim or by an empty reserve depend on timing that is not visible at the ports, so random
       tests check only that a back-invalidated line was not live and that no set holds more than 16 lines.
   * - Acceptance of a request
     - The testbench takes a request as accepted when no RetryAck followed within eight cycles of its credit
       return. It does not yet check the RetryAck bound of the specification (at most 3 other lane 1 flits
       and 4 cycles after the credit return), which only the assertions in ``rhn_ingress`` check.
   * - Configuration writes in the testbench
     - Requests are held around each APB write, so no request is accepted in the cycles next to a
       configuration change.
   * - Acceptance cycle at the request port
     - The specification does not say in which cycle the RXREQ credit of a request comes back relative to its
       acceptance. config_toggle_under_traffic takes the credit as given in the cycle after acceptance, so a
       request whose credit returns in the cycle after a write's access cycle keeps the old value. The other
       tests hold requests around each configuration write, so they do not depend on this cycle.
   * - Testbench lint
     - ``make lint`` covers the shipped RTL only. The testbench has Verilator -Wall warnings.
   * - RetryAck bound under lane 1 backpressure
     - The top-level tests always take lane 1 flits at once, so the RetryAck queue rarely holds more than one
       entry and the bound assertions of ``rhn_ingress`` are not exercised near their limits of 3 flits and 4
       cycles.
   * - Idle term assertions
     - Each idle term of ``rhn_core`` fails its assertion only after 4 × ``NumSets`` + 1,024 quiet cycles, which
       covers a walk over every set. Most tests end sooner, so in them a stuck term shows only as the IDLE
       check at the end of the test.
   * - Random test reach
     - ``make top VARIANT=dmt TEST=random SEED=1`` makes no partial merge and takes no filter victim (its model
       summary shows none), so those paths are reached only by directed tests.
