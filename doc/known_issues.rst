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
     - ``make pnr`` lays out one unit at a time at 32 entries and 256 filter sets, because no reduced size brings
       the whole block near 40,000 cells. Only ``rhn_hazard`` is in the default unit list, and its layout passes.
       The other units are not yet measured at these sizes. ``rhn_flow`` keeps its
       per-entry tables at 64 entries whatever ``NumEntries`` is, so it does not shrink with the tracker.
   * - Gate-level checks
     - ``make gate VARIANT=dmt`` (one top-level test in Verilator on the flattened netlist, and the reset check from
       X in Icarus) has not yet completed on the whole block at the reduced sizes.
   * - Full-size synthesis figures
     - The ``make synth`` figures in the README were taken on earlier RTL. Only the cell count per unit of
       ``make synth-units`` has been measured on the current RTL.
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
   * - Acceptance of a request
     - The testbench takes a request as accepted when no RetryAck followed within eight cycles of its credit
       return. The specification gives no bound on the RetryAck latency.
   * - Configuration writes in the testbench
     - Requests are held around each APB write, so no request is accepted in the cycles next to a
       configuration change.
   * - Testbench lint
     - ``make lint`` covers the shipped RTL only. The testbench has Verilator -Wall warnings.
   * - Fast-corner hold through XOR cells
     - The platform's fast-corner library for the simple cells is a later release than the slow one, and OpenSTA
       reports (STA-1111) that the arcs of the XOR2, XNOR2 and HAxp5 cells do not match between the two. Hold
       slack at the fast corner through those cells may not use their fast-corner delays.
   * - Unregistered link-up input
     - ``rn_link_up_i`` reaches the walker and the hazard through about 30 logic levels before placement. Timing
       is met before placement, but the input is not registered at the port.
