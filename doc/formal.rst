Formal proofs
=============

SymbiYosys proves the properties that random simulation reaches least reliably:
exclusive ownership and per-line order in the hazard unit, conservation of
link credits, the configuration snapshot taken at allocation, the accounting
of tracker entries and reservations, fair and bounded credit grants after
retry, and the order of the shared FIFO. Each proof instantiates one unit, or
two neighbouring units, at a reduced size in a harness under ``formal/``. The
harness contains a reference model written from the specification, the
environment assumptions and the properties. Yosys reads the design with
``read_slang``, so every formal property is an immediate assertion over the
current state, and history is kept in helper registers of the harness.

The same harness, compiled without ``FORMAL``, states every property again as
a concurrent SVA assertion and runs in Verilator under a random testbench that
obeys the same assumptions (written there as ``assume property``, which
Verilator checks). The RTL's own assertions are active in these runs. Each
testbench also counts the corner cases it reaches and fails when it misses one.

Every proof is unbounded, by k-induction or by PDR. No proof is bounded only.

Running the proofs
------------------

.. code-block:: sh

   make formal JOBS=2
   sby -f -d build/formal/hazard_prove formal/hazard.sby prove

``make formal`` runs every SymbiYosys task and every testbench, ``JOBS`` at a
time, and prints one line a task with its result, its bound and its wall time.
The target fails unless every task ends in PASS and every testbench finishes
without an assertion error, so a failed, undecided (UNKNOWN) or unfinished
proof, or an unreached cover statement, fails the run. The second command runs
one task. Proof files name their sources relative to the repository root, so
``sby`` runs from there.

A failed proof leaves its counterexample as a VCD trace in the task's
``engine_0`` folder. The base case of k-induction yields a trace from reset. A
failed induction step alone is reported as UNKNOWN, and its trace may start in
an unreachable state. A deeper base case (option ``depth``) is then the next
step, because it either finds a trace from reset or shows that a helper
invariant is missing.

Results
-------

For k-induction the table gives the induction length at which the proof
closed and, in parentheses, the base case that SymbiYosys checks from reset.
Every proof file also has a cover task, run with smtbmc and Bitwuzla, that must
reach the cases its proof is about (for example a chain of eight entries on one
line, a full receive buffer, a rival granted during a wait), so that an
over-constrained environment is detected. Times are wall-clock seconds from
one run of ``make formal JOBS=2`` on the project machine (see Run time).

.. list-table::
   :header-rows: 1
   :widths: 12 24 20 16 12 8 8

   * - Task
     - Properties
     - Unit and size
     - Engine
     - Bound
     - Result
     - Time
   * - ``hazard_prove``
     - exclusivity, per-line order, progress
     - ``rhn_hazard``, 8 entries, 16 line values
     - smtbmc, Bitwuzla
     - unbounded, 2 (6)
     - PASS
     - 125 s
   * - ``credit_depth8``
     - credit conservation, flit order
     - ``rhn_credit_tx`` to ``rhn_credit_rx``, Depth 8, MaxCredits 15
     - ABC PDR
     - unbounded
     - PASS
     - 138 s
   * - ``credit_depth2``
     - as above
     - Depth 2, MaxCredits 2
     - ABC PDR
     - unbounded
     - PASS
     - 2 s
   * - ``credit_depth1``
     - as above
     - Depth 1, MaxCredits 1
     - ABC PDR
     - unbounded
     - PASS
     - under 1 s
   * - ``snapshot_prove``
     - configuration snapshot
     - ``rhn_ingress``, 8 entries, reserve 1, walker pool 2, RxDepth 2
     - smtbmc, Bitwuzla
     - unbounded, 1 (10)
     - PASS
     - 4 s
   * - ``pools_prove``
     - pool accounting
     - ``rhn_ingress_alloc``, 8 entries, reserve 2, walker pool 3
     - smtbmc, Bitwuzla
     - unbounded, 3 (12)
     - PASS
     - 39 s
   * - ``entries_prove``
     - entries and reservations, none lost or duplicated
     - ``rhn_ingress_alloc`` with ``rhn_ingress_retry``, 12 entries,
       reserve 4, walker pool 4, 4 clusters and 2 I/O requesters
     - smtbmc, Bitwuzla
     - unbounded, 3 (8)
     - PASS
     - 23 s
   * - ``fairness_small``
     - fairness, grant bound
     - ``rhn_ingress_retry``, 4 clusters and 2 I/O requesters
     - smtbmc, Yices
     - unbounded, 2 (12)
     - PASS
     - 23 s
   * - ``fairness_medium``
     - fairness, grant bound
     - ``rhn_ingress_retry``, 8 clusters and 4 I/O requesters
     - smtbmc, Yices
     - unbounded, 2 (3)
     - PASS
     - 539 s
   * - ``fifo_depth4``, ``fifo_depth3``, ``fifo_depth1``
     - FIFO order
     - ``rhn_fifo``, Depth 4, 3 and 1
     - ABC PDR
     - unbounded
     - PASS
     - 3, 2 and 1 s

The cover tasks and the seven testbenches are listed by ``make formal`` with
the cases they reached. The testbenches ran with seeds 1, 2, 3 and 7 without an
assertion error.

Each proof was also run against a copy of the RTL with one injected fault, and
each failed with a counterexample: a matched tail that retires as head no
longer making the new entry head (``hazard``, step 3), the probe ignoring the
insertion of its own cycle (``hazard``, step 2), a successor left waiting when
its head retires in a cycle with an insertion (``hazard``,
``head_within_bound``, step 4), the receiver giving credits while disabled
(``credit``, step 2), the sender counter rising when a credit and a send meet
(``credit``, step 5), the membership bit of I/O requesters taken from the
cluster mask (``snapshot``, step 3), a refill counted in two pools (``pools``,
step 4), a walker transfer margin of two entries in place of three
(``entries``, ``reservations_backed``, step 5 of a bounded run), and a
requester joining its queue on every retry or the class alternation reversed
(``fairness``, step 3). The testbenches failed on the same faults. No proof
found a fault in the RTL.

Hazard exclusivity, order and progress
--------------------------------------

The reference model keeps, for every live entry, the set of older live entries
of its line (those live when it was inserted and not yet retired), the number
of them at insertion and the number that have retired since. An entry is
ready when that set is empty. The properties compare ``head_o`` with the model
in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``one_head_per_line``
     - No two entries with the same line are head at once.
   * - ``head_waits_for_older``
     - An entry is head only while it is live and every older entry of its
       line has retired. With the next property, entries of one line become
       head in insertion order.
   * - ``head_when_older_retired``
     - A live entry whose older entries have all retired is head. An entry
       inserted with no live entry on its line is head in the next cycle, and
       a waiting entry is head in the cycle after the last older entry
       retires. No entry is ever left linked behind a retired entry.
   * - ``head_within_bound``, ``ahead_bounded``
     - An entry inserted behind k live entries of its line is head in the
       cycle after the k-th of them retires, and k is at most
       ``NumEntries`` − 1. Retirements of other lines and of younger entries
       do not count towards k.
   * - ``head_in_range``
     - Bits of ``head_o`` at and above ``NumEntries`` are zero.
   * - ``probe_matches_live``
     - ``probe_hit_o`` is set exactly when the probed line belonged in the
       previous cycle to a live entry or to that cycle's insertion.
   * - ``live_rows``, ``line_rows``, ``tail_rows``, ``pred_rows``,
       ``arrival_order``, ``passed_counts``
     - Helper invariants that tie the unit's rows (live, line, tail, pred) and
       the retirement counts to the model, so that induction closes.

The cover task reaches the cases where order is easiest to break: two
insertions on one line in consecutive cycles, where the second compares
against the row written in the cycle before (``back_to_back_seen``), a matched
tail that retires in the compare cycle as head and inside a chain, a chain of
eight entries, and an entry that reaches head after three retirements.

The environment inserts only free entries and retires only live ones, both
below ``NumEntries``, at most one of each a cycle, with a reset allowed in any
cycle. Retirement of any live entry is allowed, which includes the rule that
only heads retire. The unit compares lines for equality only, so lines are
driven from a 4-bit domain, whose 16 values exceed the 8 entries plus the
probe and therefore cover every pattern of equal and different lines.

Not proved: the full size of 64 entries, and progress of the whole slice,
which needs every head to retire. That depends on the flow engines and is
covered by the top-level tests.

Tracker entries and reservations
--------------------------------

The ``entries`` proof connects ``rhn_ingress_alloc`` and
``rhn_ingress_retry`` as ``rhn_ingress`` does, with the allocation decisions
of ``rhn_ingress`` written in the harness: a victim BI takes from the victim
reserve, a walker BI from the walker pool while no victim is taken, a resend
takes any free general entry and consumes a reservation of its requester, and
a new request takes a general entry only while the general pool holds more
free entries than the reservations plus the grant of the same cycle. The
harness keeps the entries handed out and not retired, the retiring index, and
the grants each requester holds and has not yet used.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``entries_add_up``
     - Free entries of the victim reserve, walker pool and general pool, plus
       live entries, plus the retiring entry, equal ``NumEntries`` in every
       cycle, including the first after a reset.
   * - ``reservations_backed``
     - The reservations never exceed the free general entries, so every
       reservation is backed by a free general entry that no other request
       can take.
   * - ``reservations_held``
     - ``reserved_o`` equals the grants held and not used, summed over
       requesters, and ``reserved_mask_o`` shows exactly the requesters that
       hold one.
   * - ``resend_finds_entry``
     - A resend from a holder of a reservation always finds a free general
       entry when no BI takes the slot.
   * - ``live_matches``, ``pick_is_free``, ``pick_when_pooled``,
       ``reserve_bounded``
     - ``live_o`` equals the reference, the pre-picked entry is never live and
       is valid whenever a pool holds an entry, and the reserve holds at most
       ``VictimReserve`` entries.
   * - ``entries_partitioned``, ``walker_count_matches``, ``holders_match``
     - Helper invariants: every entry is exactly one of free, picked, live or
       retiring, the walker counts follow the reference, the reservations per
       requester follow the reference, and every queued requester number is
       in range.

The environment retires only live entries, sends a victim only while the
reserve holds an entry, sends a resend only from a requester that holds a
reservation, never sends a RetryAck in a grant cycle, and keeps at most three
RetryAcks owed per requester. The last limit only keeps the retry counters
small and does not enter the accounting. A reset may come in any cycle.

The ``pools`` proof checks ``rhn_ingress_alloc`` alone with free take inputs
and any number of reservations up to ``NumEntries``. The walker transfer
compares the general pool with the reservations plus three in a 7-bit sum,
which wraps for 125 or more reservations. Ingress cannot reach that, because
``reservations_backed`` holds.

The data buffer (``rhn_dbuf``) addresses its slots by the tracker entry
number, so a buffer slot is owned exactly while its entry is live, and a lost
or duplicated slot would be a lost or duplicated entry. The ``entries`` proof
therefore covers the slots, and the buffer has no proof of its own.

Not proved: the accept, retry and grant decisions inside ``rhn_ingress``,
which the harness restates, and requests that break the retry protocol, which
``rhn_ingress`` admits into any free general entry and answers with an error.
Such a request can take an entry that backs a reservation.

Retry fairness and grant bound
------------------------------

The harness keeps, per requester, the retries not yet granted and its rank
among the waiting requesters of its class (rank 0 is the one that waited
longest). The formal run watches one requester, chosen freely in the first
cycle and held for the run, which covers every requester. The testbench
watches all of them.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``no_second_grant_while_waiting``
     - From the cycle a requester joins its class queue, or is granted and
       rejoins it, until its next PCrdGrant, no other requester of its class
       is granted twice.
   * - ``grant_to_oldest``
     - Every grant goes to a requester owed a credit, and to the one of its
       class that has waited longest, with the PCrdType of its class.
   * - ``classes_alternate``
     - While a requester waits, the other class never gets two grants in a
       row.
   * - ``grant_when_entry_free``
     - While a requester waits, grants are enabled and the general pool has
       more free entries than reservations, a grant is sent.
   * - ``grant_within_bound``
     - A requester that joins its queue at rank k sees at most 2k + 1 grants
       to other requesters before its own, and k is below the number of
       requesters of its class.
   * - ``waiting_matches``
     - ``waiting_o`` shows which class queues are not empty.
   * - ``ranks_consistent``, ``slots_hold_ranks``, ``granted_behind_watched``,
       ``passed_counts``
     - Helper invariants: the owed counters match the model, each waiting
       requester sits in its queue slot at its rank, every occupied slot holds
       such a requester, rivals granted during a wait rank behind the watched
       requester, and the grants counted during a wait follow its rank.

The bound follows from these properties. Let N be the number of requesters of
the waiting requester's class and M that of the other class. Before its own
grant, at most N − 1 requesters of its class are granted, each once, and the
other class gets at most one grant before each of these and before its own,
so at most N. Its grant is therefore at most the 2N-th grant after it joins,
or the N-th when M is 0. A grant is sent in every cycle in which grants are
enabled and a general entry is free beyond the reservations, and it reserves
that entry, so a retried requester receives its PCrdGrant by the time 2N
general entries have been freed beyond the reservations. For the slice (N =
16, M = 4 for a cluster, N = 4, M = 16 for an I/O requester) this is 32 entries
for a cluster and 8 for an I/O requester.

The environment follows ``rhn_ingress``: a RetryAck (``retry_valid_i``) never
meets a grant, no requester has more than 127 retries owed, and a resend
consumes a reservation of its own requester.

The retry unit takes its class sizes and queue depths from the package. The
proofs compile it against a reduced package (``formal/rhn_pkg_reduced.sv``),
with 4 clusters and 2 I/O requesters, and with 8 and 4. The testbench runs the
full size of 16 and 4.

At 16 and 4 the proof does not close within ten minutes on two cores. Three
attempts were stopped after ten minutes each: ABC PDR was still in frame 6,
k-induction with Yices at base case 3 had not finished its induction step, and
k-induction with Bitwuzla at base case 2, with the reservation counters cut
free (``cutpoint``), had not finished either. The property carries over to the
full size for the following reasons.

- The state of the unit is per requester (its owed counter, its held
  reservations and the one queue slot it occupies while waiting) plus, per
  class, one queue of depth N with its head and tail pointers, and the class
  of the last grant. No state couples two requesters except through the queue
  order.
- Every helper invariant is a conjunction of one clause per requester or per
  queue slot, each relating that requester's owed count, rank and slot to the
  head pointer of its queue. The induction step of each clause reads only its
  own requester, the head pointer and the grant, so the clauses that are
  inductive at one size are inductive at any size, provided the queue depth
  is a power of two and equals the class size. Both hold at 16 and 4.
- The I/O class at the medium size is already the full-size I/O class (four
  requesters, a queue of depth 4). Between the medium and the full size only
  the cluster queue changes, from depth 8 to 16 and from 3-bit to 4-bit
  pointers, and the requester number widens from 4 to 5 bits, which the unit
  only compares for equality.
- The induction closed at length 2 at both proved sizes, with the same
  invariants, which is what the per-clause argument predicts.

Not proved: the RetryAck queue in ``rhn_ingress``, which decides when a
retried requester joins its class queue, and the rule that no request of a
waiting class is accepted without a grant. Both are RTL assertions in
``rhn_ingress`` and are checked in simulation. The grant bound in freed
entries also assumes that grants stay enabled. ``rhn_ingress`` holds them off
under quiesce and while a RetryAck waits ahead of them.

Credit conservation
-------------------

A sender and a receiver are connected back to back with one link-up input, a
free enable, a free send request and a free pop. Every flit carries its send
number since link up, and the receiver must pop the numbers in order.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``credits_conserved``
     - Sender credits, plus the flit on the wire, plus buffer occupancy, plus
       the credit pulse on the wire, plus the credits the receiver still holds
       back equal Depth. It holds in every cycle after reset, while the link
       is up and also in the cycles after it falls.
   * - ``no_send_without_credit``
     - The sender accepts a flit only while it holds a credit.
   * - ``ready_with_credit``
     - The sender is ready whenever the link is up and it holds a credit.
   * - ``no_sender_overflow``, ``no_buffer_overflow``
     - The sender never counts more than MaxCredits, and the buffer never
       holds more than Depth flits.
   * - ``pop_valid_matches``
     - The receiver offers a flit exactly while its buffer is not empty.
   * - ``flits_in_order``
     - Flits arrive and are popped in send order, none lost or repeated while
       the link stays up.
   * - ``credit_only_enabled``, ``credit_given_next_cycle``
     - A credit pulse follows a cycle with the link up, the enable high and a
       credit owed, and every such cycle gives one.

The credits the receiver holds back are internal to it, so conservation reads
its counter. Counts since link up are kept by the harness from the ports.

Not proved: the four transmit and three receive instances inside
``rhn_ingress`` and ``rhn_mem_dmt`` and their link-up wiring, and a peer whose
buffer is deeper than the sender's counter (MaxCredits below Depth), which the
specification rules out.

Configuration snapshot
----------------------

All inputs of ``rhn_ingress`` are free, including the four configuration
inputs, which may change in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``snapshot_of_allocation_cycle``
     - For every allocated request, ``alloc_o.snap`` equals the configuration
       inputs of the allocation cycle for the requester named in
       ``alloc_o.src_id``: its DCT and DMT enable bits (zero for an unknown
       source), its membership bit (set for I/O requesters) and the way-enable
       mask. No field can come from another cycle.
   * - ``member_error_matches_snapshot``
     - For an allocating read from a cluster that passes the slice and opcode
       checks, ``ReqErrNonMember`` is set exactly when the snapshot's
       membership bit is clear, so the decision and the copy come from the
       same cycle.
   * - ``no_snapshot_for_bi``
     - Victim and walker BIs carry an all-zero snapshot.

Not proved: that the tracker entry keeps the copy for its lifetime (it is
written in the flow unit), and the cycle in which an APB write reaches the
configuration inputs, which belongs to ``rhn_cfg``.

FIFO order
----------

``rhn_fifo`` is proved with every entry carrying its push number. The count
output matches the number of entries held, ready is high exactly when the FIFO
is not full, valid exactly when it is not empty, and entries leave in push
order, none lost or repeated (``count_matches``, ``ready_when_not_full``,
``valid_when_not_empty``, ``head_in_order``).

Run time
--------

Every k-induction task runs its base case and its induction step as two solver
processes, so ``JOBS=2`` can keep up to four processes busy. The runs below
shared the eight cores with other work at a load average of 15 to 21.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Command
     - Wall time
     - Longest task
   * - ``make formal JOBS=2``
     - 618 s
     - ``fairness_medium``, 539 s
   * - ``make formal JOBS=2``, an earlier run with ``fairness_medium`` listed
       after the small tasks
     - 410 s
     - ``fairness_medium``, 267 s
   * - ``make formal JOBS=8``
     - 364 s
     - ``fairness_medium``, 362 s

The target lists ``fairness_medium`` first, so that the other tasks and the
testbench builds run beside it and the wall time stays close to that one task.
