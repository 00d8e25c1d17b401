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
   * - Domain exit margin
     - ``make test VARIANT=dmt TEST=domain_exit_under_load`` passes on seeds 1 to 3 with 19,593 to 19,929
       cycles against 20,000 and 71 to 72% against 70%. Another seed may fail it. The single request port from
       the flow engines to the filter (about 8.6 waiting entries) slows the walker's back-invalidations.
   * - Sustained throughput on axi
     - ``make test VARIANT=axi TEST=throughput`` measures 0.431, 0.433 and 0.430 line transactions a cycle on
       seeds 1 to 3 against 0.45, with the same load that gives 0.464 on dmt. Every read returns its data
       through the home on TXDAT (utilisation 0.64, none on dmt), so its entry stays live for longer.
   * - Domain exit under load on axi
     - ``make test VARIANT=axi TEST=domain_exit_under_load`` takes 16,554 to 16,737 cycles for the exit on
       seeds 1 to 3, within 20,000, but the other requesters keep only 68 to 69% of their sustained figure
       against 70%.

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
   * - throughput (axi)
     - Misses its target, see Missed targets.
   * - domain_exit_under_load (axi)
     - Misses its target, see Missed targets.

Missing features and checks
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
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
   * - Rumur pipeline model
     - It was not re-run after the filter gained one issue slot a cycle and its own rule for the RAM port
       conflict. Its hazard writes a row one cycle later than ``rhn_hazard`` does.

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
   * - RetryAck bound
     - The testbench takes a request as accepted once more than 4 other lane 1 flits, or 6 cycles in which lane 1
       held a credit, have passed after its RXREQ credit return without a RetryAck. The specification bounds the
       RetryAck only by the flits ahead of it in its queue, so the 6-cycle figure is the testbench's own until the
       specification states one.
   * - AXI write data before its address
     - The AXI memory model takes the W beats of a write only after its AW, which AXI allows a subordinate to do.
       A slice that presents W first is therefore checked for waiting on WREADY without deadlock, but its
       acceptance of W ahead of AW is never exercised.
   * - Configuration writes in the testbench
     - Requests are held around each APB write, so no request is accepted in the cycles next to a
       configuration change.
   * - Testbench lint
     - ``make lint`` covers the shipped RTL only. The testbench has Verilator -Wall warnings.
   * - Unregistered link-up input
     - ``rn_link_up_i`` reaches the walker and the hazard through about 30 logic levels before placement. Timing
       is met before placement, but the input is not registered at the port.
