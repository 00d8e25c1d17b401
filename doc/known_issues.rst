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
     - ``make coverage`` measured 97.0% of lines and 96.7% of branches, but the branches of rhn_cfg reach
       89.8% and 10 of the 49 cover points are not hit (walk changes merged or queued during a walk, a refused
       way disable, two errors in one cycle, a tail retiring inside a chain, contested probes, back-to-back
       victims, a replay on an empty reserve, a chain of two waiters in the memory ordering table). The target
       fails, so it is not yet part of continuous integration.
   * - Throughput of the other requesters during a domain exit
     - ``make test VARIANT=dmt TEST=domain_exit_under_load`` on seeds 1 to 5 keeps 62 to 63% of the
       sustained figure against 70%, while the exit of a cluster holding 4,000 lines, 30% of them dirty,
       takes 14,730 to 15,537 cycles against 20,000. Before the filter had two request ports the same test
       gave 70 to 71% and 19,338 to 19,707 cycles. During the exit the mean life of a writeback entry rises
       from about 30 to about 175 cycles, because the dirty BIs and the writebacks together need more than
       the 16 write slots of ``rhn_mem_dmt``. With 32 write slots (run on a copy, not in the design) the
       writebacks stay at 22 cycles and the exit takes about 7,400 cycles, but the others still keep 62%.
       The share of the others falls as the walker BIs get faster, and no pacing of walker BIs exists.
       The filter ports are not the limit, since their mean waits stay at 2 to 4 cycles.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - compack_before_snprespfwded
     - passes in the last run (reported as XPASS) and stays listed until it has passed on more seeds; one
       entry was still live at a single RHN_STATUS read after the late SnpRespFwded; the test now polls
       for 200 cycles and is listed until it has passed
   * - domain_exit_under_load
     - Fails on the 70% figure for the other requesters, as listed under missed targets.
   * - reset_link_credits
     - After a slice reset with link toggles in mid-traffic and the drain that follows, RHN_STATUS reads
       0x00000000: not idle, with no live entry and no grant pending. The test passed on the RTL before the
       RetryAck queue was added to rhn_ingress; the cause is not yet found. Firmware that waits for idle after
       such a reset would wait for ever.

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
   * - Formal proofs
     - ``make formal`` proves hazard exclusivity, credit conservation, the configuration snapshot, pool
       accounting, retry fairness and the FIFO at reduced sizes only (fairness at 4+2 and 8+4 requesters; at
       16+4 the induction did not close in about 10 minutes). It is not yet part of continuous integration.
   * - Layout
     - ``make pnr`` has not been run. The reduced sizes in ``syn/syn.mk`` are not yet measured, and the design at
       those sizes is far above the 40,000-cell limit for a whole-block layout.
   * - Mutant shares of ingress, flow, snoop, dbuf, mem and cfg
     - Only the hazard and filter shares (six rows) are drawn and run. The other units are exercised only by the
       top-level testbench, whose build takes about five minutes a row, so their 24 rows would need about two
       hours of continuous integration.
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
       return. The specification gives no bound on the RetryAck latency.
   * - Configuration writes in the testbench
     - Requests are held around each APB write, so no request is accepted in the cycles next to a
       configuration change.
   * - Testbench lint
     - ``make lint`` covers the shipped RTL only. The testbench has Verilator -Wall warnings.
   * - Unregistered link-up input
     - ``rn_link_up_i`` reaches the walker and the hazard through about 30 logic levels before placement. Timing
       is met before placement, but the input is not registered at the port.
