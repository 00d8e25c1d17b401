System test
===========

The system test joins the real blocks: four cluster caches (``rhn_l2_top``)
and one home slice (``rhn_top_dmt``, or ``rhn_top_axi`` for the axi variant)
through a behavioural fabric, with a memory model and one I/O requester. It is
written from the two specifications (*Rona-HN home node slice* and *Rona-HN
cluster cache*) and checks coherence from what is seen at the ports, so it
needs no reference model of either block.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Agent
     - Node ID
     - Build
   * - Cluster caches
     - 0, 5, 10, 15
     - ``rhn_l2_top`` with ``NumSets`` = 64, the smallest size the cache
       specification allows, and a home table whose entry 3 is node 35.
   * - Home slice
     - 35
     - ``SliceId`` = 3, ``NumEntries`` = 25 and ``NumSets`` = 16, the
       smallest sizes the slice specification allows (256 filter entries).
   * - Memory
     - 40 (dmt)
     - Subordinate on the dmt variant, AXI4 subordinate on the axi variant.
   * - I/O requester
     - 16
     - Behavioural.

Every line has PA[8:6] = 3, so a cache uses only 8 of its 64 sets and holds at
most 64 of the slice's lines. The many-lines pool spreads 128 lines over four
filter sets and two cache sets, so the caches evict on nearly every miss and
the filter takes victims. The few-lines pool has 8 lines.

The fabric takes every flit a block sends, routes it by ``tgt_id`` and
delivers it after a random delay of 1 to ``delay_max`` cycles, or 20 to 80
cycles for a small share of flits. Flits of one channel can overtake each
other. It gives each sending channel credits at random up to the 15 it may
hold, and sends to a block only with a credit that block has returned. The two
TXRSP lanes of the slice share the RXRSP channel of each cache. Forwarded
CompData and direct data go straight to the requester. Directed tests can hold
a cache's requests, or its WriteBackFull or Evict of one line, in the fabric
and release them later.

The memory answers reads and writes 80 to 160 cycles after they arrive. On
the dmt variant a direct read gets its ReadReceipt 4 to 40 cycles after it
arrives, and its data is read from memory when the receipt is sent. A home
read is read when its data is due, and a write takes effect when its Comp (or
AXI B response) is sent. An access to a line that has a write without Comp or
a direct read without ReadReceipt is a failure, because the slice must hold
it. On the axi variant the ready signals are random and write data is paired
with addresses in order.

The I/O requester sends ReadOnce (40%, a third of them ordered and a third
with CompAck), ReadOnceCleanInvalid (10%), WriteUniqueFull (25%) and
WriteUniquePtl (25%), at most one per line and one ordered read at a time. It
handles RetryAck and PCrdGrant in either order. Each cache gets Store (25% to
55%, half of them full lines), CleanShared and CleanInvalid (6% together) and
Load on random lines of the pool, with 4 to 64 requests outstanding. The
random tests draw these shares, the credit rate (25% to 100% a cycle), the
fabric delays and the AXI ready rate from the seed.

Checks
------

Every Store writes a value of its own. Each 64-bit word of the line holds the
store's number, the line, the word index and the writer, and a Store writes
whole words. The initial content of memory uses store number 0. A word that
names another line or position, a store that never existed, a store that did
not write that word, or a store answered with an error fails the run.

A store is performed at the first of its response on the cluster port and the
first cycle its value leaves its cache in a data flit (snoop data, forwarded
CompData or CopyBackWrData). Older stores of the same cache to the same line
are performed with it, because the cache performs them in port order. The
order of performing is the per-line order of stores, and the latest store of
each word is kept. A WriteUnique of the I/O requester is performed when its
data is sent.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Load and I/O read value
     - Every word returns a store that was the latest at some cycle between
       the request (acceptance on the cluster port, or the first send of an
       I/O request) and its answer. It is never older than a word the same
       requester has read or stored before.
   * - Single writer
     - The state of each cache for each line is taken from its completions
       (CompData, RespSepData, Comp of MakeReadUnique), its snoop responses,
       the forwarded CompData it sends (which carry the snoop's outcome) and
       its WriteBackFull and Evict. A unique grant finds every other cache in
       I, and a shared grant finds no other cache unique.
   * - Store ownership
     - A Store is answered only when its cache held the line unique at some
       cycle after the Store was accepted.
   * - I/O write
     - CompDBIDResp of a WriteUnique arrives only when no cache holds the
       line.
   * - Final memory
     - After every cache has been flushed, memory holds the latest store of
       every word of every line, and no cache holds a line.
   * - Retirement and idle
     - At the end the slice reads ``RHN_STATUS``.IDLE = 1 with LIVE and
       GRANT_PENDING zero, every cache reads ``RHN_L2_STATUS``.IDLE = 1 with
       SLOTS, MSHRS and WB zero, every cluster request and I/O transaction is
       answered, and the fabric and memory are empty.
   * - Error logs
     - ``RHN_ERR_STATUS`` and ``RHN_L2_ERR_STATUS`` are clear, except for the
       errors a test provokes.
   * - Link layer
     - No block sends without a credit, TXRSP lane 1 carries only RetryAck
       and PCrdGrant, and every flit goes to a node of the system.

The blocks are built with ``--assert``, so every assertion in the RTL of both
blocks is on and stops the run when it fires.

The plusarg ``+FAULT`` plants a fault in the testbench to show that the checks
fire: 1 drops every 20th memory write, 2 returns the initial line on every
20th direct read, 3 turns every CompData_SC to a cache into CompData_UC from
the 40th on. Each was run on ``system_random_few_lines`` seed 1 on dmt, and
each failed it (stale Loads for 1 and 2, a unique grant beside a sharer for
3).

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Stimulus
   * - ``system_random_few_lines``
     - Random traffic of the four caches (1,200 requests each) and the I/O
       requester (200) on 8 lines, with random credit, delay and memory
       knobs.
   * - ``system_random_many_lines``
     - The same on 128 lines, 1,500 requests a cache.
   * - ``system_config_under_traffic``
     - Many-lines traffic while ``RHN_DCT_EN``, ``RHN_DMT_EN`` and
       ``RHN_SF_WAY_DISABLE`` are written at random every 300 to 1,500
       cycles, each way-disable walk polled to its end.
   * - ``system_cache_reset``
     - Traffic on all caches. Cluster 5 is held, flushed, taken out of the
       domain, reset with its link down, added to the domain again and
       offered a Load in the first cycle after its reset, while the other
       caches keep their traffic. Then traffic again on all four.
   * - ``system_exit_read_unique_in_flight``
     - Cluster 5's ReadUnique is held in the fabric while its exit is
       written, then delivered. It and the later ReadShared and ReadUnique
       of the cluster must complete with an error (``ErrNonMember`` in the
       slice's log, ``L2ErrCompletion`` in the cache's), while the other
       caches run. After the walk the cluster rejoins and runs traffic.
   * - ``system_exit_under_traffic``
     - Cluster 5 leaves the domain in the middle of many-lines traffic of
       all four caches. After its status bit clears the cluster must hold
       no line, and its requests may complete with an error until it
       rejoins.
   * - ``system_make_read_unique_race``
     - Clusters 0 and 5 share a line. Cluster 0's MakeReadUnique is held in
       the fabric while cluster 10's ReadUnique takes the line, so the
       MakeReadUnique loses its copy and must be served with data.
   * - ``system_snoop_crosses_writeback``
     - Cluster 0 holds a line in UD and evicts it. Its WriteBackFull is held
       in the fabric while cluster 5 reads and cluster 15 writes the line.
   * - ``system_forward_to_evicting_owner``
     - As above after a CleanShared has left cluster 0 in UC, so the held
       message is an Evict and the forwarding snoop finds the line in the
       evict buffer.
   * - ``system_victim_with_waiting_request``
     - In eight fresh filter sets, 16 lines are cached, then an allocating
       miss and a ReadUnique of the predicted victim are released 3 cycles
       to 14 cycles apart in either order. At least one victim must be
       back-invalidated ahead of the waiting request. Replayed allocations
       are counted as well.

Each directed test ends with a short random phase and the final checks.

Running
-------

``make test BLOCK=system VARIANT=dmt`` builds the dmt system and runs every
test at ``SEED`` and the two random tests also on seeds 1 to 3, two at a
time. ``TEST=name`` and ``SEED=n`` run one test. A test prints ``TEST name SEED
n PASSED`` at the end. Logs are in ``build/system_dmt/logs`` (or
``system_axi``). Tests that fail on the design as it stands are listed in
``dv/tests/cases/known_failing.txt`` with their reason.

The testbench's per-cycle code is inlined into one function, so the build
turns loop unrolling off (``--unroll-count 1``). With unrolling the generated
C++ was ten times larger and took over ten minutes to compile. At ``-O0`` the
build takes 80 s of CPU instead of 200 s, but the suite runs five times
slower, so the build stays at ``-O1``.

Results
-------

Every test passes on both variants. Beyond the suite, the random tests,
``system_config_under_traffic``, ``system_exit_under_traffic`` and
``system_cache_reset`` pass on seeds 4 to 12 on dmt, and the first four of
them on seeds 4 to 6 on axi.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Test
     - dmt
     - axi
     - Seeds
   * - ``system_random_few_lines``
     - pass
     - pass
     - 1, 2, 3
   * - ``system_random_many_lines``
     - pass
     - pass
     - 1, 2, 3
   * - every other test
     - pass
     - pass
     - 1

CPU time on two cores (``JOBS=2``), from a clean build directory:

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Variant
     - Build
     - Suite
     - Total
   * - dmt
     - 192 s
     - 76 s
     - 268 s
   * - axi
     - 221 s
     - 81 s
     - 302 s

The build time depends on the load of the machine. A later dmt build took
250 s.

Not covered
-----------

- Reset of the slice alone, and the slice's quiesce, are not exercised. The
  caches are reset with the slice at the start only.
- Error completions other than those of a domain exit, and memory errors, are
  left to the blocks' own testbenches.
- The I/O requester sends no WriteNoSnp, ReadNoSnp, CleanShared, CleanInvalid
  or MakeInvalid, because the checker has no rule for writes that bypass the
  caches or discard their data.
- Inclusion of the filter is checked only through its effects (a unique
  grant beside a copy, or a stale value). The filter contents are not read.
- Only one slice is present, so requests to other homes are not sent.
