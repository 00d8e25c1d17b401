rhn_flow
========

``rhn_flow`` runs one engine per tracker entry. Each engine holds the request
of its entry, a plan made from the filter result, and a set of pending-job and
waiting bits. Events addressed by entry index advance the engines, and seven job
queues carry their work to the two filter ports, the snoop unit, the memory
port, TXRSP lane 0 and the data buffer. The protocol the engines implement is given in the
Transactions chapter. This chapter describes how the unit implements it.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``rhn_flow``
     - Allocation register, request table, plan storage, the two decision
       instances and the snoop outcome stage.
   * - ``rhn_flow_decide``
     - Combinational plan of an entry, at allocation (entries that need no
       lookup, and the early completion of WriteBack and Evict) or from a
       lookup result.
   * - ``rhn_flow_outcome``
     - Combinational follow-up once every snoop response of an entry is in.
   * - ``rhn_flow_dir``
     - Directory state left by a transaction, used by both of the above.
   * - ``rhn_flow_engine``
     - Per-entry pending and waiting bits, and retirement.
   * - ``rhn_flow_jobs``
     - The first-job register of a decision, job payloads and the seven queues.
   * - ``rhn_flow_queue``
     - One queue: round-robin pick over the entries, pick register, direct
       input and hold register.
   * - ``rhn_flow_retire``
     - Round-robin retirement pick and the registered ``retire_valid_o``.
   * - ``rhn_flow_events``
     - Decoding of filter, memory, CompAck and write-data events into entry
       masks, and the error report.

Entry state
-----------

Every per-entry table, vector and arbiter of the unit is sized by
``NumEntries``, which may take any value from 2 to 64, so a build at reduced
size carries no unused entries. Entry IDs keep the package width
(``entry_id_t``) on every port, and the unit indexes its tables with the low
``$clog2(NumEntries)`` bits of an ID. An ID at or above ``NumEntries`` never
arrives, because ``rhn_ingress`` allocates only below ``NumEntries`` and drops
responses and data whose TxnID is out of range. ``head_i`` keeps its 64 bits,
and those at and above ``NumEntries`` are zero and used only by the checks.

The request table holds the ``alloc_t`` of every entry. The plan holds the
granted state, the ordered-read bit, the snoop opcode and targets, the memory
read kind, the completion opcode and state, the way and directory state seen
by the lookup, the follow-up class for the snoop outcome (read data, response,
response after the memory write, discard) and the directory update. It is
written at allocation, at the decision and at the snoop outcome, and the way
again when a delayed allocation completes.

Every other part of the engine is a vector with one bit per entry.

.. list-table:: Pending jobs
   :header-rows: 1
   :widths: 26 74

   * - Bit
     - Set when
   * - lookup pending
     - A new entry needs a lookup and the direct path did not issue it.
   * - reallocation pending
     - ``SfDoneReplay`` arrived. An ``SfAllocate`` is re-issued.
   * - update pending
     - The decision or the snoop outcome changed the directory. Eligible only
       once the allocation of the way is done.
   * - snoop pending
     - A victim BI was allocated, or the first snoop of a decision found the
       snoop port held.
   * - memory read pending
     - A ReadNoSnp was allocated, a snoop returned no usable data, partial
       snoop data needs a home read, or the first read of a decision found the
       port held.
   * - memory write pending
     - Dirty snoop data, merged data or both write beats are in the data buffer.
   * - receipt pending, completion pending
     - The ReadReceipt or the completion of the entry may be sent.
   * - TXDAT pending
     - Home data or snoop data is ready to be sent to the requester.

.. list-table:: Waiting bits
   :header-rows: 1
   :widths: 26 74

   * - Bit
     - Cleared by
   * - lookup
     - The lookup result (set at allocation for every entry with a lookup).
   * - allocation
     - ``SfDoneAlloc``.
   * - update
     - ``SfDoneUpdate``.
   * - snoop
     - The merged snoop result.
   * - home data, subordinate receipt
     - The memory data event or the subordinate's ReadReceipt.
   * - memory accept
     - The memory port's acceptance event (AR handshake) of a returned read.
   * - data sent
     - ``mem_sent_valid_i`` for a returned read of an entry that waits for
       CompAck.
   * - TXDAT
     - Both beats of the TXDAT job sent.
   * - write sent
     - The memory port reports the write data sent.
   * - CompAck
     - CompAck. Set at allocation for every allocating read, and for any other
       read or erroneous request with ``exp_comp_ack``.
   * - write data
     - Both beats of a write whose CompDBIDResp was sent.

A few trigger bits hold an action until an event: TXDAT or the merged write on
home data, the completion of CleanShared and CleanInvalid on the memory write,
the ReadReceipt on the memory port's acceptance (home read) or on the
subordinate's ReadReceipt (direct read), and the memory write of write data on
its second beat.

Pipeline and timing
-------------------

The unloaded path of a request with a lookup is as follows (cycle 1 is the
cycle ``alloc_valid_i`` is high).

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - 1
     - ``alloc_i`` is registered into the allocation register and the table.
   * - 2
     - If ``head_i`` is set for the entry, the lookup is driven from the
       allocation register onto ``sf_lookup_valid_o`` without an arbiter. The
       allocation plan is computed and written.
   * - 6
     - ``sf_res_i`` arrives. The decision reads the entry's request, computes
       the plan and registers the first snoop job and memory read job.
   * - 7
     - ``snp_job_valid_o`` and ``mem_read_valid_o`` are driven from that
       register.

All later jobs go through the queues. A queue takes the eligible entries
(pending, head and live), picks one with a round-robin arbiter over all
entries and registers the index. The payload is built from the table in the
next cycle. Once a job has been shown on its port and refused, it stays in a
hold register until it is taken, so the payload never changes under a stall.
A direct job (the cycle-2 lookup, the cycle-7 snoop or read) has priority over
the pick register. A direct job that finds the hold register full sets the
entry's pending bit instead. The pending bit of a picked job is cleared when the job is
shown, and an entry in the pick or hold register is excluded from the pick.
The job latency through a queue is therefore two cycles.

The filter has two request ports, each with its own queue. The lookup queue
takes the entries whose pending filter job is a LOOKUP and drives
``sf_lookup_valid_o``. The update queue takes the entries whose pending
filter job is an UPDATE or an SfAllocate and drives ``sf_update_valid_o``.
An entry has at most one filter job pending, because its SfAllocate follows a
replay report and its UPDATE follows its lookup result and the done event of
its allocation, so an entry is never held by both queues. Walker BI entries
take part in the pick of a filter queue only when no other entry waits for
it. A domain exit can otherwise fill both ports with walker BIs and lengthen
the lives of the other requesters' entries.

No arbitration over the entries or index decode sits behind a RAM read or a
CAM compare. The decision stage follows ``sf_res_i``, which ``rhn_sf``
registers, and the outcome stage follows ``snp_done_i``, which ``rhn_snoop``
registers. Each reads one entry of the table through a multiplexer over all
entries and ends in a register.

TXRSP lane 0 carries both ReadReceipt and completions. When both are pending
for one entry, the ReadReceipt is picked first, which gives the order the
error completion requires.

The home read that merges partial snoop data is set pending by the snoop
outcome, after both beats of the partial data have arrived. ``rhn_dbuf`` keeps
the snoop bytes under its byte-valid mask when the memory beats are written.

Directory encoding
------------------

``rhn_flow`` reads and writes ``dir_state_t`` as follows. The sharer vector
lists every cluster with a copy, including the owner. ``owner_valid`` is set
for shared-dirty and unique lines. ``unique_owner`` is set for unique lines.
On input the owner is also folded into the sharer vector, so a filter that
keeps the owner outside the vector reads the same.

The update is computed by ``rhn_flow_dir`` from the directory seen by the
lookup, the request and, after snoops, the merged result. A snooped cluster
keeps the state its response reports. The merged result gives kept (state not
I), kept-dirty (SD, or UC without PassDirty) and kept-unique (state UC) masks,
so SnpRespData_UC_PD and SnpRespData_SC_PD are told apart. Only the holder of a
unique line can answer UC, so each snooped cluster ends as follows:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Response
     - State written
   * - any response to SnpUnique, SnpUniqueFwd, SnpCleanInvalid or
       SnpMakeInvalid, or a response not kept
     - I
   * - kept, the line was unique and the holder's response named UC
     - UC (unique holder)
   * - otherwise kept-dirty
     - SD (owner)
   * - otherwise kept
     - SC (sharer)

An update is issued only when the state changes or when the lookup allocated
a way. A state with no cluster left invalidates the way.

Returned reads
--------------

With ``PortReturn`` set (``rhn_top_axi``), a home read that is not merged
with partial snoop data is a returned read. Its job carries a
``mem_return_t`` on ``mem_return_o``, built from the request, the grant and
the plan's separate-data bit, and the memory port sends its data. The entry
sets neither the home data bit nor the TXDAT trigger. It sets the memory
accept bit instead, and the data sent bit when it expects CompAck, which is
also the ``notify`` bit of the record. A merged read, and every home read with
``PortReturn`` clear (``rhn_top_dmt``), keeps the path through ``rhn_dbuf``.

Retirement
----------

An entry is ready to retire when it is live and head, it was not allocated in
the previous cycle, and none of its pending, waiting or trigger bits is set,
and it is not held by any queue. The ready vector goes to a round-robin
arbiter. The winner's live bit is cleared at once, and ``retire_valid_o`` is
driven from a register in the next cycle, one retirement a cycle. Data for a
DBID that the entry gave is always awaited, including data that is dropped,
so an index is never reused under a late CopyBackWrData. A DMT read without
CompAck retires at the subordinate's ReadReceipt, and a returned read without
CompAck at the memory port's acceptance event. A returned read with CompAck
retires once both CompAck and the data sent event have arrived. The data
sent event reaches only entries that wait for it, because a read whose entry
may retire before its data never sets ``notify``.

CompAck can arrive before the last snoop response of a forwarded read. The
directory update is then made after that response, and the entry stays live
until the update is written, so ``RHN_STATUS`` still counts it for some cycles
after the response has been accepted. Every bit that an event sets belongs to
an entry that is waiting for that event, so an event never meets the cycle in
which its entry is picked for retirement.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Report
   * - CompAck that the entry does not await, or a response opcode that is
       neither CompAck nor a snoop response
     - ``ErrUnexpectedRsp``, dropped
   * - Write data beat without a CompDBIDResp sent, with the wrong opcode for
       the request, or repeating a beat, and any data opcode that is neither
       write data nor snoop data
     - ``ErrUnexpectedDat``, dropped

Snoop responses and snoop data are checked by ``rhn_snoop``. When both errors
occur in one cycle, the second is reported in the next cycle.

``idle_o`` is high when no entry is live, no allocation is in the allocation
register, and no retirement or error report is in flight.

Assertions
----------

The unit checks handshake stability on every valid and ready output, at most
one retirement a cycle and only of a live head entry, that every job is for a
live entry that is head of its line, at most one outstanding snoop job per
entry, that every inbound event matches a waiting bit, that every entry ID on
an input (allocation, filter result and done, response, data, snoop result,
memory events, TXDAT done) is below ``NumEntries`` and no bit of ``head_i`` at
or above it is set, and that data the home sends never carries PassDirty.

The decision and outcome stages check every plan they make against the rules
of the Transactions chapter. They take a valid input for this purpose
(``alloc_valid_q``, the lookup result of a waiting entry, or ``snp_done_valid_i``).

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Property
     - Module
   * - A read takes exactly one path: forwarding snoop, data snoop, snoops
       with a parallel memory read, or memory alone. A snoop has exactly one
       follow-up, and the outcome of a read snoop ends in exactly one of
       forward, snoop data or memory read.
     - ``rhn_flow_decide``, ``rhn_flow_outcome``
   * - A forwarding snoop needs DCT in the entry's snapshot and goes to the
       holder alone, never to the requester. No snoop targets the requester.
     - ``rhn_flow_decide``
   * - SnpUniqueFwd is sent only when the holder is the only other listed
       cluster.
     - ``rhn_flow_decide``
   * - A direct read (ReadNoSnp or ReadNoSnpSep to the subordinate) needs DMT
       in the snapshot and ``DmtSupported``. A merge always reads through the
       home.
     - ``rhn_flow_decide``, ``rhn_flow_outcome``
   * - Dirty snoop data is written to memory, except under MakeInvalid, which
       discards it, and WriteUnique, whose own write carries it.
     - ``rhn_flow_outcome``
   * - An entry with a planned memory write retires only after its write data
       has been sent.
     - ``rhn_flow_engine``
   * - No event reaches an entry in the cycle in which it is picked for
       retirement, and a free entry has no pending, waiting or trigger bit set.
     - ``rhn_flow_engine``
   * - A directory update of the unique kind lists exactly one cluster, its
       owner.
     - ``rhn_flow_decide``, ``rhn_flow_outcome``

``PortReturn`` is a parameter of ``rhn_flow``, ``rhn_flow_engine`` and
``rhn_flow_jobs``, with a default of 0. The engine asserts that a data sent
event meets a waiting entry and never arrives before the acceptance event.

``DmtSupported`` is a parameter of ``rhn_flow`` and of both stages, with a
default of 1. ``rhn_core`` does not yet pass its own ``DmtSupported`` down, so
in ``rhn_top_axi`` the direct-read check rests on the snapshot alone, whose DMT
bits always read as zero in that variant.

Verification status
-------------------

The unit was linted with Verilator ``-Wall`` and slang, elaborated with Yosys
(``proc`` and ``check -assert``), and run in a unit smoke simulation with
behavioural stand-ins for the other units: a read miss (lookup in cycle 2,
memory read in cycle 7), a forwarded ReadUnique (snoop in cycle 7), a failed
forward served by DMT, partial snoop data merged over a home read, a
WriteBackFull, a WriteUniquePtl with a dirty holder, an allocation replay, an
ordered erroneous ReadOnce and an unexpected CompAck. The smoke simulation is
not part of the test suite.

The unit also runs in the dmt top-level testbench with assertions on
(``make test VARIANT=dmt``). In that suite the condition of every assertion
of ``rhn_flow_decide``, ``rhn_flow_outcome`` and ``rhn_flow_engine`` is met at
least once. The MakeInvalid check has seen only outcomes without snoop data,
because no test lets a MakeInvalid meet a writeback, which is the one case in
which a snoopee answers it with data.

The top-level testbenches run at 64 entries only. At other sizes the unit alone
was linted with Verilator ``-Wall`` and slang with ``NumEntries`` set to 2,
16, 32, 48 and 64.
