Mutants
=======

A mutant is a one-line fault placed on purpose in a copy of the RTL. It is run
against the test named for it, and the test must fail. A mutant that passes
shows a check the tests do not make, or a line whose change cannot be seen at
the ports. Mutants are deliberate test bugs. They are applied only to a copy of
the RTL in the build folder, they are never part of the design, and nothing in
``rtl/`` selects them.

Thirty mutants are spread over the eight units in proportion to their logic
lines, at least three per unit, and 15 of the 30 sit in control logic. A unit's
share is drawn, and joins ``make mutants``, in the landing where the unit's own
tests first pass. The cluster cache has thirty mutants of its own, drawn and
run by the same scripts, which are described under Cluster cache.

Drawing
-------

``mutants/draw.sh`` takes the names of the units to draw. It reads the unit's
RTL files and keeps its logic lines, which are continuous assignments,
procedural assignments, case items that assign, ``if`` and ``else if``
conditions, and the continuation lines of these statements. Blank lines,
comments, declarations, the module header and port list, instance port lists,
preprocessor lines, assertion and cover macros, the checker blocks under
``RHN_ASSERTIONS_ON``, ``for`` headers and the ``if (!rst_ni)`` test of the
register template are left out. A line to which no operator applies is left
out too, and so is a line whose text, without comment and indentation, occurs
more than once in its file, because a row is found by its text. The remaining
lines are the unit's logic lines.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
   * - ingress
     - ``rhn_ingress``, ``rhn_ingress_alloc``, ``rhn_ingress_retry``,
       ``rhn_ingress_retry_queue``
   * - hazard
     - ``rhn_hazard``
   * - sf
     - ``rhn_sf``, ``rhn_sf_bank``, ``rhn_sf_clear``, ``rhn_sf_victim``
   * - flow
     - ``rhn_flow`` and its nine submodules ``rhn_flow_*``
   * - snoop
     - ``rhn_snoop``
   * - dbuf
     - ``rhn_dbuf``
   * - mem
     - ``rhn_mem_order``, ``rhn_mem_wdata``, ``rhn_mem_dmt``, ``rhn_mem_axi``
   * - cfg
     - ``rhn_cfg``, ``rhn_cfg_regs``, ``rhn_cfg_walker``

A line is control when it is a condition, when its expression holds a
comparison, a logical operator or a choice (``?``), or when its target is named
as a valid, ready, state, enable, grant, request, hit, head, tail, busy, done
or similar control signal. Every other line is data.

Each line is given exactly one fault, chosen from the applicable operators of
the following fixed list.

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - ``not_cond``
     - an ``if`` condition C becomes ``!(C)``
   * - ``not_drop``
     - the first logical ``!`` is removed
   * - ``and_or``
     - the first ``&&`` becomes ``||``, or the first ``||`` becomes ``&&``
   * - ``eq_ne``
     - the first ``==`` becomes ``!=``, or the reverse
   * - ``rel_edge``
     - the first ``<`` becomes ``<=``, ``>`` becomes ``>=``, or the reverse
   * - ``term_drop``
     - the left operand of the first ``&&`` or ``||`` is removed
   * - ``const_flip``
     - the first ``1'b1``, ``1'b0``, ``'1`` or ``'0`` is inverted
   * - ``index_inc``
     - the first variable index ``[e]`` becomes ``[e + 1'b1]``
   * - ``inv_drop``
     - the first ``~`` is removed
   * - ``bit_swap``
     - the first binary ``&`` becomes ``|``, or the reverse
   * - ``arith_swap``
     - the first ``+`` outside a range becomes ``-``, or the reverse
   * - ``stuck_hold``
     - a register update ``q <= d`` becomes ``q <= q``

The total of 30 and the control total of 15 are reduced by the rows already in
the table. What is left is shared among the units not drawn yet in proportion
to their logic lines, with a floor of three and largest remainders, and each
share's control count follows in proportion. The unit's logic lines are then
shuffled once by ``shuf`` over a byte stream from ``openssl enc
-aes-256-ctr`` keyed by the fixed seed ``rona-hn-mutants`` and the unit name.
Control and data lines are taken in shuffled order up to the two counts, and
the operator of each line is picked by a second seeded shuffle. A unit that
already has rows is skipped, so a later draw only appends rows. ``draw.sh
--list`` prints every logic line with its applicable operators and draws
nothing.

Each row names the test that should catch it. ``draw.sh`` takes it from the
row's file where one is listed, and from the unit otherwise.

.. list-table::
   :header-rows: 1

   * - Unit or file
     - Catching test
   * - hazard, sf
     - ``make unit UNIT=hazard SEED=1``, ``make unit UNIT=sf SEED=1``
   * - ingress, flow, snoop, dbuf, mem, cfg
     - ``make top VARIANT=dmt TEST=random SEED=1``
   * - ``rhn_ingress_retry``, ``rhn_ingress_retry_queue``
     - ``make top VARIANT=dmt TEST=retry SEED=1``
   * - ``rhn_mem_axi``
     - ``make top VARIANT=axi TEST=random SEED=1``
   * - ``rhn_cfg_regs``
     - ``make top VARIANT=dmt TEST=errors SEED=1``
   * - ``rhn_cfg_walker``
     - ``make top VARIANT=dmt TEST=way_disable SEED=1``

The table
---------

``mutants/mutants.tsv`` holds one row per mutant. Lines that begin with ``#``
are comments, and the first other line names the columns.

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - row name, ``m01`` upwards in draw order
   * - ``unit``
     - unit the line belongs to
   * - ``file``, ``line``
     - RTL file and line number at the draw
   * - ``old``, ``new``
     - the line without its indentation and comment, before and after the
       fault
   * - ``operator``
     - operator from the list above
   * - ``class``
     - ``control`` or ``data``
   * - ``test``
     - make command of the catching test
   * - ``status``
     - empty, or ``test:`` with the make command of a further test written
       for a survivor, or ``equivalent:`` with the proof, or ``waived:`` with
       the reason

The table is committed before any of its rows is run. A row is never rewritten
afterwards, except that its status may be filled in. A row leaves the table
only when its mutant does not build or its old text no longer matches exactly
one line. At most two rows may be waived.

Running
-------

``make mutants`` calls ``mutants/run.sh``, which runs every row with ``JOBS``
runs in parallel. ``run.sh [-b dir] [-j jobs] [-t seconds] [id...]`` runs the
named rows only. Each ``-T table`` adds a table in place of
``mutants/mutants.tsv``, and the rows of all tables given are run in one pool.

``run.sh`` first writes a schema copy of ``rtl/`` to ``build/mutants/schema``,
next to copies of ``Makefile`` and ``dv/``. In the copy, every row's line is
rewritten so that it keeps its old text unless the simulation was started with
``+MUTANT=<id>`` for that row. A row is found by its old text, which must match
exactly one line of its file once comment and indentation are removed. The line
number in the table is not used. Each module that holds a row gets an integer
per id prefix (``mutant_select_m`` for the rows ``m01`` upwards), read from the
plusarg at time 0 and 0 without it, so rows of several tables can sit in one
file. No prefix begins another, because the plusarg is matched by its prefix.

.. list-table::
   :header-rows: 1

   * - Line
     - Schema form (row ``m07``)
   * - ``if (C) begin``
     - ``if ((mutant_select_m == 7) ? (C') : (C)) begin``
   * - ``assign a = e;``
     - ``assign a = (mutant_select_m == 7) ? (e') : (e);``
   * - procedural statement ``s;``
     - ``if (mutant_select_m == 7) s'; else s;``
   * - any other line, such as a continuation line
     - the smallest operand around the change becomes
       ``((mutant_select_m == 7) ? (x') : (x))``

Each testbench named by a row is then built once from the schema copy, with
``JOBS`` build jobs. The testbenches are the top-level testbench of each
variant (``build/mutants/top_dmt``, ``top_axi``) and the unit testbenches of
``rhn_hazard`` and ``rhn_sf``. Every named test must pass on that build with no
mutant selected before any mutant runs. Each row then runs its test on the same
binary with ``+MUTANT=<id>``, and, if the test passes and the status names a
further test, that test as well.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - ``KILLED``
     - the test failed by a reference model error, a testbench check, an
       assertion or the testbench's cycle watchdog
   * - ``SURVIVED``
     - the test passed
   * - ``TIMEOUT``
     - no verdict within 600 seconds of wall-clock time
   * - ``ERROR``
     - the simulation ended without a verdict, for example by a crash
   * - ``GONE``
     - the old text no longer matches exactly one line, and the row must be
       handled as described under the table

The testbenches never forgive a failed check, so ``run.sh`` stops a run at the
first failed check and counts it as killed. A build error stops ``run.sh``, and
no row counts as killed by it. ``run.sh`` writes ``results.tsv``, the schema
log and one log per run to its build folder and prints a table of row, test,
result and time. It exits non-zero when a row survives without an
``equivalent:`` or ``waived:`` status, when more than two rows are waived, or
when a row ends in ``TIMEOUT``, ``ERROR`` or ``GONE``.

``mutants/equiv/prove.sh <id>`` runs the equivalence proof of a row, described
under Equivalent and waived rows.

Shares
------

The hazard and filter shares were drawn first, when only their unit
testbenches passed. The other six shares were drawn when the top-level
testbench passed, over the logic lines of the RTL of that draw and the 24 rows
and 11 control rows left. Lines whose text occurs twice in their file were left
out only from the second draw on, so the counts of hazard and sf are those of
the first draw.

.. list-table::
   :header-rows: 1

   * - Unit
     - Logic lines
     - Share
     - Control
     - Rows
   * - hazard
     - 50
     - 3
     - 2
     - m01 to m03
   * - sf
     - 150
     - 3
     - 2
     - m04 to m06
   * - ingress
     - 161
     - 3
     - 2
     - m07 to m09
   * - flow
     - 405
     - 7
     - 3
     - m10 to m16
   * - snoop
     - 115
     - 3
     - 2
     - m17 to m19
   * - dbuf
     - 53
     - 3
     - 1
     - m20 to m22
   * - mem
     - 297
     - 5
     - 2
     - m23 to m27
   * - cfg
     - 184
     - 3
     - 1
     - m28 to m30

The shared library (``rhn_fifo``, ``rhn_rr_arbiter``, the credit counters, the
RAM wrappers and ``rhn_reset_sync``), the package and the top levels belong to
no unit and are not drawn. No row fell on ``rhn_mem_axi``, so ``make mutants``
does not yet need the axi testbench.

Results
-------

All 30 rows were run by ``make mutants JOBS=4`` in continuous integration on
the eight-core project machine, beside ``make formal`` and ``make coverage``.
The run took 1,266 seconds, of which 1,197 went to the build of the dmt
top-level testbench from the schema copy and 56 to the two unit testbenches.
The base runs and the 30 mutant runs took 1 to 2 seconds each, because a run
stops at its first failed check. No row survived unwaived: 26 were killed,
m15 and m27 are proved equivalent, and m06 and m14 are waived.

.. list-table::
   :header-rows: 1
   :widths: 5 15 24 24 10 10 12

   * - Row
     - File
     - Old text
     - New text
     - Test
     - Result
     - First failure
   * - m01
     - ``rhn_hazard.sv``
     - ``wait_on_retire[i] = live_q[i] && !head_q[i] && retire_valid_i && (pred_q[i] == retire_entry_i);``
     - ``wait_on_retire[i] = !head_q[i] && retire_valid_i && (pred_q[i] == retire_entry_i);``
     - unit hazard
     - killed
     - unit testbench errors
   * - m02
     - ``rhn_hazard.sv``
     - ``if (tail_restore[i]) begin``
     - ``if (!(tail_restore[i])) begin``
     - unit hazard
     - killed
     - assertion ``TailLive``
   * - m03
     - ``rhn_hazard.sv``
     - ``assign behind = insert_match & tail_q & {NumEntries{ins_valid_i}};``
     - ``assign behind = insert_match | tail_q & {NumEntries{ins_valid_i}};``
     - unit hazard
     - killed
     - assertion ``OneTailMatched``
   * - m04
     - ``rhn_sf_bank.sv``
     - ``if (clear_valid_i) begin``
     - ``if (!(clear_valid_i)) begin``
     - unit sf
     - killed
     - assertion ``UpdateFindsLine``
   * - m05
     - ``rhn_sf_bank.sv``
     - ``assign res_valid_o = cmp_valid_q && cmp_q.op == SfLookup;``
     - ``assign res_valid_o = cmp_valid_q && cmp_q.op != SfLookup;``
     - unit sf
     - killed
     - unit testbench errors
   * - m06
     - ``rhn_sf.sv``
     - ``avail_q <= 1'b0;``
     - ``avail_q <= 1'b1;``
     - unit sf
     - survived, waived
     - none
   * - m07
     - ``rhn_ingress_retry_queue.sv``
     - ``if (push_valid_i) begin``
     - ``if (!(push_valid_i)) begin``
     - retry
     - killed
     - assertion ``grant_owed``
   * - m08
     - ``rhn_ingress_retry_queue.sv``
     - ``slot_q[tail_q] <= push_requester_i;``
     - ``slot_q[tail_q] <= slot_q[tail_q];``
     - retry
     - killed
     - assertion ``grant_owed``
   * - m09
     - ``rhn_ingress.sv``
     - ``end else if (req_allocating && !req_member) begin``
     - ``end else if (req_allocating && req_member) begin``
     - random
     - killed
     - model: unexpected response 0x4
   * - m10
     - ``rhn_flow_outcome.sv``
     - ``assign dirty_data = (result_i.data_valid || result_i.data_partial) && result_i.data_dirty;``
     - ``assign dirty_data = (result_i.data_valid && result_i.data_partial) && result_i.data_dirty;``
     - random
     - killed
     - model: Comp sent before the dirty data left for memory
   * - m11
     - ``rhn_flow.sv``
     - ``assign decide_valid = sf_res_valid_i && lookup_wait[decide_entry];``
     - ``assign decide_valid = sf_res_valid_i || lookup_wait[decide_entry];``
     - random
     - killed
     - assertion ``HomeReadNotPending``
   * - m12
     - ``rhn_flow_engine.sv``
     - ``dec_mrd_kind_i == MemReadHome, dec_mrd``
     - ``dec_mrd_kind_i != MemReadHome, dec_mrd``
     - random
     - killed
     - assertion ``ReceiptExpected``
   * - m13
     - ``rhn_flow_engine.sv``
     - ``txd_wait_q <= '0;``
     - ``txd_wait_q <= '1;``
     - random
     - killed
     - testbench: no flit moved for 20000 cycles with work outstanding
   * - m14
     - ``rhn_flow_engine.sv``
     - ``beat0_q <= '0;``
     - ``beat0_q <= beat0_q;``
     - random
     - survived, waived
     - none
   * - m15
     - ``rhn_flow.sv``
     - ``update_invalidate: 1'b0,``
     - ``update_invalidate: 1'b1,``
     - random
     - survived, equivalent
     - none
   * - m16
     - ``rhn_flow_engine.sv``
     - ``snp_pend_q <= (snp_pend_q & ~snp_sent_hot_i) | when(``
     - ``snp_pend_q <= (snp_pend_q | ~snp_sent_hot_i) | when(``
     - random
     - killed
     - assertion ``FlitHasTarget``
   * - m17
     - ``rhn_snoop.sv``
     - ``active_q <= active_d;``
     - ``active_q <= active_q;``
     - random
     - killed
     - testbench: no flit moved for 20000 cycles with work outstanding
   * - m18
     - ``rhn_snoop.sv``
     - ``if (is_cluster(node)) begin``
     - ``if (!(is_cluster(node))) begin``
     - random
     - killed
     - testbench: no flit moved for 20000 cycles with work outstanding
   * - m19
     - ``rhn_snoop.sv``
     - ``if (keeps_dirty(dat_event_i.resp)) begin``
     - ``if (!(keeps_dirty(dat_event_i.resp))) begin``
     - random
     - killed
     - model: snoop for line 0x8880 (entry 4, target 5) matches no transaction
   * - m20
     - ``rhn_dbuf.sv``
     - ``mask_d[slot_of(mem_beat_i.entry)][mem_beat_i.beat*BeWidth+:BeWidth] = '1;``
     - ``mask_d[slot_of(mem_beat_i.entry)][mem_beat_i.beat*BeWidth+:BeWidth] = '0;``
     - random
     - killed
     - assertion ``TxLineComplete``
   * - m21
     - ``rhn_dbuf.sv``
     - ``wr_pending_q <= wr_read;``
     - ``wr_pending_q <= wr_pending_q;``
     - random
     - killed
     - testbench: no flit moved for 20000 cycles with work outstanding
   * - m22
     - ``rhn_dbuf.sv``
     - ``assign mem_fill = ~mask_q[slot_of(mem_beat_i.entry)][mem_beat_i.beat*BeWidth+:BeWidth];``
     - ``assign mem_fill = mask_q[slot_of(mem_beat_i.entry)][mem_beat_i.beat*BeWidth+:BeWidth];``
     - random
     - killed
     - model: data beat 0 byte 0 is 0x00, expected 0x72
   * - m23
     - ``rhn_mem_dmt.sv``
     - ``if (rsp_valid && receipt_ok) begin``
     - ``if (!(rsp_valid && receipt_ok)) begin``
     - random
     - killed
     - assertion ``ReceiptExpected``
   * - m24
     - ``rhn_mem_order.sv``
     - ``if (stays_q[pick_q]) begin``
     - ``if (!(stays_q[pick_q])) begin``
     - random
     - killed
     - assertion ``ReceiptForDirectRead``
   * - m25
     - ``rhn_mem_dmt.sv``
     - ``flit.return_dbid = '0;``
     - ``flit.return_dbid = '1;``
     - random
     - killed
     - testbench: home read or write with DMT return fields set
   * - m26
     - ``rhn_mem_order.sv``
     - ``order_wait_q <= '0;``
     - ``order_wait_q <= '1;``
     - random
     - killed
     - assertion ``WaitOnlyQueued``
   * - m27
     - ``rhn_mem_dmt.sv``
     - ``beat_seen_q[entry] <= '0;``
     - ``beat_seen_q[entry] <= '1;``
     - random
     - survived, equivalent
     - none
   * - m28
     - ``rhn_cfg_walker.sv``
     - ``assign walk_bi_o.targets = current_disable_q[pick_way] ? '1 : current_exit_q;``
     - ``assign walk_bi_o.targets = current_disable_q[pick_way + 1'b1] ? '1 : current_exit_q;``
     - way_disable
     - killed
     - model: way 7 disabled, set 0 still holds line 0xe000
   * - m29
     - ``rhn_cfg_walker.sv``
     - ``bi_count_q <= '0;``
     - ``bi_count_q <= '1;``
     - way_disable, then register_reset_values
     - killed
     - testbench: after power-up: RHN_WALK_STATUS reads 0xFFFF0000
   * - m30
     - ``rhn_cfg_regs.sv``
     - ``err_overflow_q <= err_overflow_d;``
     - ``err_overflow_q <= err_overflow_q;``
     - errors
     - killed
     - testbench: snoop data error on both beats: error log overflow bit 0, expected 1

The random test on seed 1 makes no partial merge and takes no filter victim,
as its reference model summary shows, so it does not reach those paths. The
rows of ``rhn_dbuf`` were caught on other paths.

Further tests
-------------

m29 sets the reset value of the walker's BI count to all ones. The way-disable
test reads ``RHN_WALK_STATUS`` only after its walk, which restarts the count,
so the row survived it. ``register_reset_values`` reads every register that
holds no live state after power-up and again after a slice reset that follows
a way-disable walk with BIs, and compares each with the reset value in the
register map of the specification. ``RHN_ID`` and ``RHN_STATUS`` are left out
because they show build parameters and live state. The test is in
``dv/tb/rhn_tb_tests_mutants.svh`` and kills m29 at its first read.

Equivalent and waived rows
--------------------------

Three survivors of the top-level rows change only the value a register takes
in reset, and a fourth changes a field that is always written again before it
is read. None of them can change what is seen at the ports, so no test can kill
them. m15 and m27 are proved equivalent, and m06 and m14 are waived.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Row
     - Status
     - Reason
   * - m06
     - waived
     - The reset value of ``avail_q`` is seen only while every filter bank has
       ``wr_valid_q`` at 0. Shown by a Yosys sat miter, described below.
   * - m14
     - waived
     - ``beat0_q`` is read only under ``wdata_expect_q`` or ``wdata_write_q``.
       Both are reset and are set only after the allocation that clears
       ``beat0_q``. The mutant keeps ``beat0_q`` through reset, which is an
       asynchronous load of its own output. After ``async2sync`` this is a
       combinational loop, so the miter below cannot be built for it.
   * - m15
     - equivalent
     - The allocation writes ``update_invalidate`` into the plan, and the
       decision or the snoop outcome writes it again in every cycle that sets
       ``update_pend_q``. An UPDATE is sent only while ``update_pend_q`` is
       set, so the value written at allocation is never read. Proved by
       ``mutants/equiv/m15/prove.sh`` under the port rules of ``rhn_flow``,
       described below.
   * - m27
     - equivalent
     - ``beat_seen_q`` is read only for an entry whose ``home_pending_q`` is
       set, and the cycle that sets ``home_pending_q`` also clears
       ``beat_seen_q``. Proved by ``mutants/equiv/prove.sh m27``.

``mutants/equiv/prove.sh <id>`` builds the miter of a top-level row. It reads
the RTL and a copy with the row applied, both at a reduced size (``NumEntries``
4 and, for ``rhn_mem_dmt``, ``WriteSlots`` 2), makes a Yosys miter of the unit
that holds every reader of the changed register, and simulates one cycle of
reset to take the reset state as the initial state. For ``rhn_flow`` each data
output is compared only while its valid is high. Registers without a reset
start at 0 in both copies. Reset stays a free input, so it may be asserted
again in any later cycle. ABC ``dprove`` then merges the registers that the two
copies share by induction and proves that the miter output never rises. For
m27 this took about two minutes and ends in ``Networks are equivalent``. As a
control, the same script on m25, a killed row of ``rhn_mem_dmt``, reports
``Networks are not equivalent`` in frame 3.

m15 needs the port rules of ``rhn_flow``, because with every port free the
miter of ``mutants/equiv/prove.sh`` reports a difference in frame 4, on a trace
in which snoop results arrive for entries that sent no snoop.
``mutants/equiv/m15/prove.sh`` builds its own miter. Gold ``rhn_flow`` and a
copy of the ``rhn_flow`` files with the row applied and every module renamed
are placed side by side in ``mutants/equiv/m15/miter.sv`` on the same inputs.
Each valid output must be equal in both, and each payload while its valid is
high. ``NumEntries`` is 4, and the package is cut to 4 entries (``MaxEntries``
4, ``EntryIdWidth`` 2) in the build folder, because the entry masks and the
plan table are sized by the package. The initial state is the state after one
cycle of reset, and reset stays a free input afterwards.

Two helper registers in the miter follow the entries from the gold ports, and
two assumptions constrain the inputs while reset is released. Every other input
is free, including lookup results, filter, memory and transmit events and
inbound responses and data for any entry.

.. list-table::
   :header-rows: 1

   * - Input
     - Allowed only for
   * - ``alloc_valid_i``
     - an entry not allocated since its last ``retire_valid_o``
   * - ``snp_done_valid_i``
     - an entry with a snoop job accepted and not yet answered

The port comparison alone is not inductive, so the asserted property also
holds a strengthening, which is proved with it. The two plans may differ in
``update_invalidate`` only for an entry without ``update_pend_q``. An entry
with a pending update, lookup or snoop is live, an outstanding snoop job has
its ``snp_wait_q`` set, an entry in its first cycle after allocation has none
of these, a picked update still has its request pending, and the hold
registers of the two update queues are equal. Yosys writes the miter as an
AIGER file, and ABC folds the assumptions into the property, merges the
registers that the two copies share by ``scorr`` and runs ``pdr``. For m15
``scorr`` leaves 673 of 3,155 registers, and ``pdr`` finds an inductive
invariant, so the proof is unbounded. It ends in ``Property proved``. The
whole script took about 75 seconds on the shared machine, of which ABC took 23
seconds, at a peak of 340 MB in Yosys and 58 MB in ABC.

``prove.sh control`` applies a change that is not equivalent, writing 0 into
``update_invalidate`` at the decision, which the UPDATE reads. The same script
then reports a failure in frame 3, and the ports alone, checked by ``bmc3``
without the strengthening, differ in frame 4. The killed rows m11
(``rhn_flow.sv``) and m16 (``rhn_flow_engine.sv``) fail the same way, both
in frame 2, and their ports differ in frame 2. The assumptions are not proved
of the units that drive these ports. The snoop rule is also checked in
simulation by the assertion ``SnoopDoneExpected`` of ``rhn_flow``.

EQY cannot express these rows. Its partitions are cut at registers matched by
name, whose next-state functions differ here by construction, and its
sequential strategy starts the gate design from any register values, with no
reset phase in which the two designs could align. An equivalence that holds
only from reset, or only through an invariant over other registers, cannot be
stated in it. MCY generates its own mutations from the netlist and does not
take a given source change.

m06 changes only the reset value of ``avail_q``, the registered copy of
``victim_avail_i`` that ``rhn_sf`` passes to every bank. A reset value is held
only during reset and until the first clock edge after it, and in that time
every bank's ``wr_valid_q`` is also at its reset value of 0. In a bank the input
is read only by ``alloc_ok``, which reaches the RAM write, the bypasses and
``victim_valid_o`` only through terms that include ``wr_valid_q``, and reaches
``done_o`` only while ``done_valid_o`` is low. The bank part is shown by Yosys
on a miter of two copies of ``rhn_sf_bank`` (``NumSets`` 16, reset inactive)
that share every register as an input, each copy reading its own free value of
``victim_avail_i``. Every next-state value and every output are compared, with
``victim_o`` and ``done_o`` masked by their valids. ``sat -prove-asserts``
with ``wr_valid_q`` held at 0 finds no difference, which took 11 minutes 33
seconds. The same miter without that constraint gives a counterexample with
``wr_valid_q`` at 1, which shows that the check can fail. EQY reported a change
of reset value alone as equivalent on a two-register example even where the
output shows the value during reset, and its partition step on ``rhn_sf`` did
not finish within 20 minutes. The scripts are kept in ``mutants/equiv/m06``
(run from the repository root with ``yosys -s``).

Rows in files under change
--------------------------

A row is found by its old text, so it survives edits elsewhere in its file.
The following rows sit in files that are being changed on other branches, and
an edit of the line itself will report the row as ``GONE``: m04 to m06
(``rhn_sf``, ``rhn_sf_bank``), m07 and m08 (``rhn_ingress_retry_queue``), m09
(``rhn_ingress``), m10 to m16 (``rhn_flow``, ``rhn_flow_outcome``,
``rhn_flow_engine``), m17 to m19 (``rhn_snoop``) and m30 (``rhn_cfg_regs``).

Cluster cache
-------------

The cluster cache keeps its rows in ``mutants/l2_mutants.tsv``, with the
columns and rules of the slice's table. Its rows are named ``c01`` to ``c30``
and are selected by ``+MUTANT=c<n>``, so the two tables can be run in one pool.
``draw.sh --block l2`` draws them with the operators, share rule, seed and
shuffles described above. The shuffles are keyed by the cache's unit names.
The top level ``rhn_l2_top``, the package and the shared library belong to no
unit and are not drawn.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Logic lines
     - Share
     - Control
     - Rows
   * - l2_req
     - ``rhn_l2_req``
     - 91
     - 3
     - 2
     - c01 to c03
   * - l2_pipe
     - ``rhn_l2_pipe`` and its five submodules ``rhn_l2_pipe_*``
     - 222
     - 5
     - 3
     - c04 to c08
   * - l2_data
     - ``rhn_l2_data``, ``rhn_l2_data_array``
     - 55
     - 3
     - 2
     - c09 to c11
   * - l2_mshr
     - ``rhn_l2_mshr``, ``rhn_l2_mshr_rx``, ``rhn_l2_mshr_retry``
     - 236
     - 6
     - 3
     - c12 to c17
   * - l2_wb
     - ``rhn_l2_wb``, ``rhn_l2_wb_data``
     - 130
     - 3
     - 1
     - c18 to c20
   * - l2_snoop
     - ``rhn_l2_snoop``
     - 51
     - 3
     - 1
     - c21 to c23
   * - l2_link
     - ``rhn_l2_link``, ``rhn_l2_link_arb``, ``rhn_l2_link_route``
     - 63
     - 3
     - 1
     - c24 to c26
   * - l2_cfg
     - ``rhn_l2_cfg``, ``rhn_l2_cfg_walk``
     - 144
     - 4
     - 2
     - c27 to c30

All eight shares were drawn at once, when the cache first ran at the top level
and its top-level tests passed. Every row is caught by a top-level test of the
cache (``make test BLOCK=l2 TEST=<name> SEED=1``). The random test mixes every
request, completion path, retry order and snoop, and is named for every unit
except two. Snoops get ``l2_snoop_any_time``, and the flush walker
(``rhn_l2_cfg_walk``) gets ``l2_flush_waits_for_outstanding_miss``, which was
the only test on the 64-set build that flushed when the rows were drawn.

``make mutants BLOCK=l2`` runs the table alone, in ``build/mutants_l2``. The
cache testbench is built once from the schema copy at 64 sets, and a run
passes only on its ``PASS <test>`` line. An error of the reference model or of
the behavioural home, a testbench check, an assertion and the testbench's
drain and flush watchdogs (200,000 cycles) count as kills. The table is not
part of ``make mutants`` without ``BLOCK``, so continuous integration does not
run it yet.

Results
~~~~~~~

``make mutants BLOCK=l2 JOBS=2`` was run four times from an empty build folder
on the project machine, which other jobs kept at a load of 14 to 17. It took
331, 147, 179 and 207 seconds, of which the build of the testbench took 208,
58, 104 and 115 seconds. Each base run took 1 to 2 seconds and each mutant run
1 to 3 seconds, except c14 and c15 (43 to 65 seconds to the drain watchdog) and
c28 (30 to 40 seconds to the flush watchdog). The first three runs were made
before the request table's new P0 path and the directed cache tests landed, and
the last one after. Every row had the same result in all four, and the table
gives the first failures of the last run. Nineteen rows were killed and eleven
survived. Of the survivors, c07, c11 and c21 are equivalent, and the run ends
with eight unwaived survivors, so ``make mutants BLOCK=l2`` fails.

.. list-table::
   :header-rows: 1
   :widths: 5 15 24 24 10 10 12

   * - Row
     - File
     - Old text
     - New text
     - Test
     - Result
     - First failure
   * - c01
     - ``rhn_l2_req.sv``
     - ``assign pred_mask = insert ? line_match & ~done_mask : '0;``
     - ``assign pred_mask = insert ? line_match & done_mask : '0;``
     - l2_random
     - killed
     - assertion ``OneTailPerLine``
   * - c02
     - ``rhn_l2_req.sv``
     - ``assign done_mask = outcome_done ? L2NumSlots'(1) << outcome_i.slot : '0;``
     - ``assign done_mask = outcome_done ? L2NumSlots'(1) << outcome_i.slot : '1;``
     - l2_random
     - killed
     - model: TXREQ opcode other than the predicted one
   * - c03
     - ``rhn_l2_req.sv``
     - ``err_q.node   <= ClusterId;``
     - ``err_q.node   <= err_q.node;``
     - l2_random
     - survived
     - none
   * - c04
     - ``rhn_l2_pipe_decide.sv``
     - ``if (wb_alloc && l2_is_dirty(walk_state)) begin``
     - ``if (wb_alloc || l2_is_dirty(walk_state)) begin``
     - l2_random
     - survived
     - none
   * - c05
     - ``rhn_l2_pipe_decide.sv``
     - ``cmd.src = (fill.op == L2OpStore) ? L2SrcFillStore : L2SrcFill;``
     - ``cmd.src = (fill.op != L2OpStore) ? L2SrcFillStore : L2SrcFill;``
     - l2_random
     - killed
     - model: Load returned data other than the latest
   * - c06
     - ``rhn_l2_pipe.sv``
     - ``if (lookup.mshr_hit || lookup.wb_hit) begin``
     - ``if (lookup.wb_hit) begin``
     - l2_random
     - survived
     - none
   * - c07
     - ``rhn_l2_pipe_lookup.sv``
     - ``lookup_o              = '0;``
     - ``lookup_o              = '1;``
     - l2_random
     - survived, equivalent
     - none
   * - c08
     - ``rhn_l2_pipe.sv``
     - ``p4_q        <= p3_q;``
     - ``p4_q        <= p4_q;``
     - l2_random
     - killed
     - assertion ``OnePassPerSet``
   * - c09
     - ``rhn_l2_data.sv``
     - ``p5_mask_q <= p4_mask;``
     - ``p5_mask_q <= p5_mask_q;``
     - l2_random
     - killed
     - model: Load returned data other than the latest
   * - c10
     - ``rhn_l2_data.sv``
     - ``p4_valid_q <= data_cmd_valid_i;``
     - ``p4_valid_q <= p4_valid_q;``
     - l2_random
     - killed
     - model: CopyBackWrData data differs from the line
   * - c11
     - ``rhn_l2_data.sv``
     - ``p4_valid_q <= 1'b0;``
     - ``p4_valid_q <= 1'b1;``
     - l2_random
     - survived, equivalent
     - none
   * - c12
     - ``rhn_l2_mshr.sv``
     - ``txreq_q <= issue_flit;``
     - ``txreq_q <= txreq_q;``
     - l2_random
     - killed
     - model: TXREQ flit to a node other than the line's home
   * - c13
     - ``rhn_l2_mshr.sv``
     - ``mask[i] = entries[i].state == L2MshrFree;``
     - ``mask[i] = entries[i + 1'b1].state == L2MshrFree;``
     - l2_random
     - killed
     - assertion ``FreeSetAgrees``
   * - c14
     - ``rhn_l2_mshr.sv``
     - ``entry_d[rsp_id].resp_valid = 1'b1;``
     - ``entry_d[rsp_id].resp_valid = 1'b0;``
     - l2_random
     - killed
     - drain watchdog: request never answered
   * - c15
     - ``rhn_l2_mshr_rx.sv``
     - ``assign dat_same = rsp_accept_o && rsp_id == dat_id;``
     - ``assign dat_same = rsp_id == dat_id;``
     - l2_random
     - killed
     - drain watchdog: request never answered
   * - c16
     - ``rhn_l2_mshr_retry.sv``
     - ``listed_d[grant_home] = 1'b0;``
     - ``listed_d[grant_home] = 1'b1;``
     - l2_random
     - killed
     - assertion ``FreeSetAgrees``
   * - c17
     - ``rhn_l2_mshr_retry.sv``
     - ``wb_refused_d[ack_ref.index] = 1'b1;``
     - ``wb_refused_d[ack_ref.index] = 1'b0;``
     - l2_random
     - survived
     - none
   * - c18
     - ``rhn_l2_wb.sv``
     - ``entries_q[rsp_id].dbid     <= rsp_i.dbid;``
     - ``entries_q[rsp_id].dbid     <= entries_q[rsp_id].dbid;``
     - l2_random
     - killed
     - model: CopyBackWrData matches no buffer entry
   * - c19
     - ``rhn_l2_wb.sv``
     - ``if (snooped_valid_i) begin``
     - ``if (!(snooped_valid_i)) begin``
     - l2_random
     - killed
     - model: CopyBackWrData with the wrong Resp
   * - c20
     - ``rhn_l2_wb.sv``
     - ``err_d        = '0;``
     - ``err_d        = '1;``
     - l2_random
     - survived
     - none
   * - c21
     - ``rhn_l2_snoop.sv``
     - ``assign alloc = snp_valid_o && snp_ready_i;``
     - ``assign alloc = snp_ready_i;``
     - l2_snoop_any_time
     - survived, equivalent
     - none
   * - c22
     - ``rhn_l2_snoop.sv``
     - ``rsp_sent_q <= 1'b1;``
     - ``rsp_sent_q <= rsp_sent_q;``
     - l2_snoop_any_time
     - killed
     - model: snoop answered twice
   * - c23
     - ``rhn_l2_snoop.sv``
     - ``txdat_o.data = line[beat_q];``
     - ``txdat_o.data = line[beat_q + 1'b1];``
     - l2_snoop_any_time
     - killed
     - model: snoop answer fits no order
   * - c24
     - ``rhn_l2_link_arb.sv``
     - ``run_q <= run_q + 1'b1;``
     - ``run_q <= run_q + 1'b0;``
     - l2_random
     - survived
     - none
   * - c25
     - ``rhn_l2_link_route.sv``
     - ``rsp_q <= rsp_i;``
     - ``rsp_q <= rsp_q;``
     - l2_random
     - killed
     - assertion ``MshrRspInRange``
   * - c26
     - ``rhn_l2_link.sv``
     - ``!txreq_valid_o && !txrsp_valid_o && !txdat_valid_o;``
     - ``!txreq_valid_o || !txrsp_valid_o && !txdat_valid_o;``
     - l2_random
     - survived
     - none
   * - c27
     - ``rhn_l2_cfg.sv``
     - ``err_overflow_d = 1'b1;``
     - ``err_overflow_d = 1'b0;``
     - l2_random
     - killed
     - testbench: error log overflow bit not predicted
   * - c28
     - ``rhn_l2_cfg_walk.sv``
     - ``assign head_left = head_valid ? (head.valid_ways & ~issued_q) : '0;``
     - ``assign head_left = head_valid ? (head.valid_ways & ~issued_q) : '1;``
     - l2_flush_waits_for_outstanding_miss
     - killed
     - flush watchdog: flush never ended
   * - c29
     - ``rhn_l2_cfg.sv``
     - ``flush_done_q <= flush_done_d;``
     - ``flush_done_q <= flush_done_q;``
     - l2_random
     - survived
     - none
   * - c30
     - ``rhn_l2_cfg.sv``
     - ``psel_q    <= psel_i;``
     - ``psel_q    <= psel_q;``
     - l2_random
     - killed
     - testbench: APB access never completed

Every survivor was also run against each of the 28 cache tests that pass on
the 64-set build. Only c04 and c29 fail any of them. The three flush tests
(``l2_flush_waits_for_outstanding_miss``, ``l2_flush_under_snoops`` and
``l2_flush_with_make_read_unique``) stop c04 at the assertion
``VictimWriteBack`` of ``rhn_l2_wb`` and c29 at their check of FLUSH_DONE.
Both rows sit on the flush path, which the random test never takes.

Survivors
~~~~~~~~~

c07, c11 and c21 are proved equivalent as described below. The other eight
rows need a test. The table gives the test proposed for each, and the status
column of the rows now names the further tests that were written.

.. list-table::
   :header-rows: 1
   :widths: 6 40 54

   * - Row
     - Why the tests miss it
     - Proposed test
   * - c03
     - The node field of an ``L2ErrIdInUse`` record keeps its power-up value.
       Only ``l2_errors`` reuses a live ID, and that test is on the
       known-issues list.
     - A request whose ID names a live slot is the first error after the log
       is cleared. The log must read code ``L2ErrIdInUse``, NODE equal to
       ``ClusterId``, TxnID 0, the ID and the request's line. The build uses a
       ``ClusterId`` other than 0, because the field has no reset.
   * - c04
     - A dirty line of the flush walk is read towards the buffer even when no
       buffer entry was free. The random test never flushes.
     - The flush tests kill it, and ``l2_flush_waits_for_outstanding_miss``
       can be named as the row's further test.
   * - c06
     - A request that parks on an MSHR is taken as one that may write its tag
       bank in P3, so a pass to the same bank waits a cycle in P0. Only the
       rate changes.
     - Hits to distinct sets, one a cycle, in which every fourth request is a
       Load of a line with an outstanding miss and the pass two cycles later
       uses the same tag bank. The hits must keep one response a cycle.
       ``l2_hit_under_miss`` does not place its passes this way.
   * - c17
     - A second RetryAck to a buffer entry that was refused and not yet resent
       is accepted instead of being logged and dropped. The behavioural home
       never sends it.
     - The home answers a WriteBackFull or Evict with RetryAck and repeats the
       RetryAck before its PCrdGrant. The cache must log
       ``L2ErrUnexpectedRsp`` with that TxnID, resend once after the grant and
       complete the writeback.
   * - c20
     - A buffer error sets the fields it does not name to ones, so the log
       shows ID 63, or line all ones for ``L2ErrTxnIdFree``. The random test
       compares the log only when it holds the one error of the run.
     - A WriteBackFull answered by Comp with NDERR, and later a Comp naming a
       free buffer TxnID, each as the only error after a clear. The log must
       show ID 0 with the entry's line, and ID 0 with address 0, as the
       specification's error table gives.
   * - c24
     - The run counter of the transmit arbiter never counts, so CompAck and
       CopyBackWrData can wait behind any number of snoop responses. No test
       queues more than four snoop responses past a waiting flit.
     - With TXRSP credits held back, a CompAck and more than four snoop
       responses queue, and credits then return one a cycle. The CompAck must
       leave after at most four snoop responses (assertion
       ``SecondNotStarved``). The same on TXDAT with CopyBackWrData.
   * - c26
     - The link reports idle while a flit is on TXRSP or TXDAT and TXREQ is
       quiet, so IDLE rises one cycle early. No test reads IDLE in that cycle.
     - After single snoops to an idle cache, the fabric polls
       ``RHN_L2_STATUS`` back to back and takes the link down at the first
       IDLE. Every SnpResp and CopyBackWrData must have reached the home.
   * - c29
     - FLUSH_DONE is never set. The random test never flushes.
     - The flush tests kill it, and ``l2_flush_waits_for_outstanding_miss``
       can be named as the row's further test.

Further tests
~~~~~~~~~~~~~

c04 and c29 name ``l2_flush_waits_for_outstanding_miss``, and
``mutants/run.sh -T mutants/l2_mutants.tsv c04 c29`` kills both on it.

c03 and c20 name ``l2_error_log_fields``. The testbench builds the cache with
``ClusterId`` 5 for every test, and this test runs random traffic in rounds of
20 requests with reused IDs and WriteBackFull completions with NDERR. Each
round drains, compares the error registers with the model and clears them.
Both rows are killed on seed 1 by the comparison of ``RHN_L2_ERR_INFO``
(NODE 0 instead of 5 for c03, ID 63 instead of 0 for c20). The test passes on
seeds 1, 3 and 5 and fails on seeds 2 and 4, where the model predicts a
copy-back error that the cache log does not show as predicted. It is listed
in the known-failing list until that is decided.

``l2_compack_behind_snoop_responses`` was written for c24. It holds TXRSP
credits back for 40 of every 80 cycles under dense snoops. Since the model's
handling of owed victims was corrected, it passes on seeds 1 to 5 and has left
the known-failing list. c24 survives it, so the row's status stays empty.

c17 names ``l2_repeated_retry_to_writeback``. The home refuses every
WriteBackFull and Evict, repeats the RetryAck two cycles later and grants at
least eight cycles after the first. The row is killed on seed 1 by the
assertion ``RefusedWhileSent`` of ``rhn_l2_wb``, which fires on the second
RetryAck before the model's checks are reached.

c26 names ``l2_link_down_at_first_idle``. Single SnpOnce snoops go to an idle
cache while the fabric polls ``RHN_L2_STATUS`` back to back, and the link is
taken down at the first IDLE after each. A read that returns IDLE in cycle
*c* reflects the cache in cycle *c* − 2, because IDLE is registered and the
APB read data is registered once more. The row is killed on seed 1 by that
check (IDLE read in cycle 1157 with a SnpResp on TXRSP in cycle 1155). The
home received every answer, because the flit has always left before IDLE can
be read, so the lost flit of the proposed test does not occur.

``l2_hits_beside_parked_loads`` was written for c06. It places a Load on an
outstanding miss in every fourth cycle of a hit stream, with the hit two
cycles later in the same tag bank under either decode of the bank from the
set. It passes on seeds 1 to 5 without a mutant, with 36 hits answered over
46 cycles, and c06 gives the same figure, so the row's status stays empty.
The specification does not say which set bits select the tag bank, and why
the stream does not show the row is not known.

c25 left the table because its old text no longer occurs in
``rhn_l2_link_route.sv``, so the table holds 29 rows. c06 and c24 are the
table's two waived rows:

- c06 makes the P0 tag-bank hint of a request pass more conservative, so a
  pass on a line with an MSHR is taken as one that may write its tag. That can
  only hold a same-bank pass in P0 for one more cycle and changes no decision
  or message, and ``l2_hits_beside_parked_loads`` measured the same 46 cycles
  with and without it.
- c24 lets the link put snoop responses ahead of a waiting CompAck or
  CopyBackWrData for as long as they keep coming, which breaks the starvation
  bound of the link. No cache test queues more than four snoop responses back
  to back behind a waiting CompAck, so the row is not killed through the
  ports. The bound is checked in every test by the assertion
  ``SecondNotStarved`` of ``rhn_l2_link_arb``.

``make mutants BLOCK=l2 JOBS=3`` on the project machine then took 180 seconds,
killed 24 rows, found c07, c11 and c21 equivalent and reported the two waived
rows, with no unwaived survivor, so the run passes.

Equivalent rows
~~~~~~~~~~~~~~~

c07 changes the default of ``lookup_o`` in ``rhn_l2_pipe_lookup`` from all
zeros to all ones, but every field of the structure is assigned after it.
``mutants/equiv/l2/prove.sh c07`` proves the unit with the row applied equal to
the RTL with EQY, by its ``sat`` strategy on each of the 411 partitions, in
about a minute. ``prove.sh control`` applies a change that is not equivalent
(``wb_hit`` forced to 0) and fails on partition ``lookup_o.6``, which shows
that the check can fail. The RAM macros are read as black boxes, matched by
instance name, so both designs see the same macro outputs.

c21 lets ``rhn_l2_snoop`` take a slot whenever the pipeline grants the snoop
source, without its own valid. The pipeline's arbiter grants a source only
while that source's valid is high, so in the cache the two conditions are
always equal. The unit alone is not equivalent, because there its grant is a
free input. ``prove.sh c21`` proves the implication with the Yosys ``sat``
command on the whole cache at 64 sets, flattened, with every register, input
and macro output free: with ``snp_valid`` low, ``snp_ready`` is never high. The
proof took about 30 seconds. The same check with ``snp_valid`` high finds a grant, as
it must. EQY was tried on the whole cache first, and its partition step had
not finished after 20 minutes.

c11 sets the reset value of ``p4_valid_q`` in ``rhn_l2_data`` to 1. After
reset the P4 stage then holds for one cycle a command with op ``L2DataNone``
and destination ``L2DstNone``, which reads and writes nothing and reaches no
output. The only lasting change is that the P5 line and mask registers, which
have no reset, take a known value. They are read only under a valid P5 command
with a destination, which always loads them first. EQY cannot state an
equivalence that holds from reset, so ``prove.sh c11`` builds a miter of its
own. Two copies of ``rhn_l2_data`` at 64 sets, one with the row applied, have
their data array cut out into ports (``mutants/equiv/l2/c11/cut.py``), so both
read the same array data and every array input is compared.
``mutants/equiv/l2/c11/miter.sv`` places them on the same inputs, asserts reset
in the first cycle and leaves it free afterwards. Every valid output must be
equal, each payload while its valid is high, the array request always, and the
row, write enable and write data while they are used. Registers without a
reset start free and independent in each copy. SymbiYosys with ``abc pdr``
proves the miter unbounded in about two minutes. The same miter fails within
four cycles for a copy that holds ``p4_valid_q`` once it is set.

Reported faults
---------------

Faults that passed every test before a test was written for them are kept in
``mutants/reported.tsv`` for the slice (rows ``rm01`` upwards) and
``mutants/l2_reported.tsv`` for the cluster cache (rows ``rc01`` upwards), with
the columns of the drawn tables. They are not drawn, take no share of the
drawn tables and do not count towards their totals. ``make mutants`` runs
``mutants.tsv`` and ``reported.tsv`` in one pool, and ``make mutants
BLOCK=l2`` runs the two cache tables. The rules for running, results and
waivers are those of the drawn tables, with at most two waived rows per table.

.. list-table::
   :header-rows: 1
   :widths: 8 30 36 26

   * - Row
     - Fault
     - Effect at the ports
     - Catching test
   * - rm01
     - ``rhn_mem_axi`` logs a B response only when it names an outstanding
       write whose W beats have all been sent
     - a B response that names no outstanding write is dropped without an
       ``ErrUnexpectedRsp`` in the error log
     - ``make top VARIANT=axi TEST=axi_unexpected_b SEED=1``
   * - rc01
     - ``rhn_l2_req`` inverts the check of a park on a buffer entry against
       the entry freed in the same cycle
     - a request that meets its line's buffer entry is replayed through the
       pipeline until the entry is freed, which slows hits beside it, and one
       that parks as its entry is freed is never woken
     - ``make test BLOCK=l2 TEST=l2_hits_beside_loads_parked_on_writeback
       SEED=1``
   * - rc02
     - ``rhn_l2_link_route`` reports a dropped flit to the error log only
       when an RXRSP and an RXDAT flit are dropped in the same cycle
     - an RXRSP or RXDAT flit whose TxnID lies outside the two ranges, or
       whose opcode the cache never accepts, is dropped and not logged
     - ``make test BLOCK=l2 TEST=l2_dropped_flits SEED=1``

rm01 is written on the condition that encloses the error decision of a B
response (``if (b_valid_q)`` becomes ``if (b_valid_q && b_ok)``), because the
statement that sets the error for an unmatched B has the same text as the one
for a write error two lines below it, and a row must match exactly one line.
The effect is that of removing that statement, since for an unmatched B the
write-error branch is never reached. The row adds the axi top-level testbench
to ``make mutants``.

Under rc02 the run of ``l2_dropped_flits`` stops first at the design's
assertion ``RspRoutedOrLogged`` in ``rhn_l2_link_route``, on the first flit
that names no entry. Run with the error limit raised
(``+verilator+error+limit+100000``) so that the assertion does not stop it,
the test reads an empty error log at the ports for every such row and ends
with 132 testbench errors. Its first four rows, flits for a free MSHR or
buffer entry, still pass, because those flits are routed to the MSHRs and the
buffer, which log them.

``l2_request_meets_writeback_free`` sweeps the cycle in which the buffer entry
is freed over 41 cycles after a Load or Store meets it, by CompDBIDResp, by the
TXDAT credit of the second CopyBackWrData beat and by Comp with NDERR, and
passes with rc01. Under the row the request is replayed about every five
cycles and never waits, so the lost wake of a park that meets its free cannot
arise. The hits test is killed, because the replays take pipeline passes from
the hits beside the parked Loads.
