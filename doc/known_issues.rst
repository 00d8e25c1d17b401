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
   * - config_toggle_under_traffic
     - Fails on seeds 1 to 3. In seeds 1 and 2 the first error is a resend (I/O requester 16, cluster 15) whose
       RXREQ credit came back at most two cycles after the access cycle of a write setting its ``RHN_DMT_EN``
       bit. The slice served it by a home read, and the model, which had taken the new value, expected a
       direct read. In seed 3 the first error is an I/O ReadOnce served by a direct read where the model
       expected a home read, not yet traced to its write. Later errors follow from the first. Either the slice
       takes the configuration a cycle later than the Configuration snapshot section states, or the RXREQ
       credit comes back two cycles after acceptance rather than one. The specification does not give that
       latency, so the two cannot be told apart at the ports.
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
   * - Gate-level reset check
     - The check that the synthesized netlist leaves reset from X with every control output known is not yet
       part of ``make pnr``, so the design review's reset finding is covered in simulation only.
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
   * - Acceptance cycle at the request port
     - The specification does not say in which cycle the RXREQ credit of a request comes back relative to its
       acceptance. config_toggle_under_traffic takes the credit as given in the cycle after acceptance, so a
       request whose credit returns in the cycle after a write's access cycle keeps the old value. The other
       tests hold requests around each configuration write, so they do not depend on this cycle.
   * - Testbench lint
     - ``make lint`` covers the shipped RTL only. The testbench has Verilator -Wall warnings.
   * - Unregistered link-up input
     - ``rn_link_up_i`` reaches the walker and the hazard through about 30 logic levels before placement. Timing
       is met before placement, but the input is not registered at the port.
