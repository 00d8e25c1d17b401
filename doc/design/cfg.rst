rhn_cfg
=======

``rhn_cfg`` holds the configuration registers, the error log and the
interrupt, and runs the walker that carries out domain exits and way disables.
It is split into ``rhn_cfg_regs`` (APB port, registers, error log, interrupt)
and ``rhn_cfg_walker`` (entry tracking, drain, walk and BI hand-off).
``rhn_cfg`` itself only connects the two.

Registers
---------

The APB inputs are registered at the port, so the decoder sees a transfer one
cycle late and works in the first access cycle. Read data and the error
response are registered there, and ``pready_o`` rises in the second access
cycle, so every transfer has exactly one wait state and no path runs from
``paddr_i`` to an output port. Writes are applied at the end of the completing
access cycle. ``pready_o`` is a register that is low in reset.

A transfer whose setup cycle falls in reset is not lost. Its access phase
waits with ``pready_o`` low, and the decoder registers read data and the error
response again in every such wait state. The transfer therefore completes with
the values decided in the cycle before its completing access cycle, which are
the reset values when it started in reset.

The configuration outputs (``dct_en_o``, ``dmt_en_o``, ``member_o``,
``way_enable_o``, ``quiesce_o``) come straight from registers. A write in
cycle *t* changes them in cycle *t* + 1, so a request the ingress accepts in
cycle *t* is snapshotted with the old value, as the specification requires.

A write of 1 to an exit bit of a member cluster, and a write that sets a way
disable bit, pass a one-cycle pulse of the new bits to the walker. A write
that clears way disable bits passes the re-enabled ways, which the walker
removes from any change that has not started reading sets.

The error log takes up to ``NumErrSources`` reports a cycle (ingress, flow,
snoop, memory port in that order of priority) and keeps the first one.

Walker
------

The walker tracks every tracker entry from the allocation and retirement
streams, independently of the ingress. It keeps five masks of 64 bits:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mask
     - Contents
   * - live
     - Entries allocated and not retired.
   * - BI live
     - Live entries allocated as victim or walker BIs.
   * - drain
     - Entries of the old epoch of the coming walk that have not retired.
   * - next drain
     - Entries of the old epoch of a queued change.
   * - final
     - BI entries live at the end of the walk that have not retired.

A change adds to a drain mask every live entry and the entry allocated in the
same cycle, because that one sampled the old configuration. Retirements clear
bits in all masks.

The sequence has five phases:

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Phase
     - Work
     - Leaves when
   * - Idle
     - Nothing.
     - A change arrives.
   * - Drain
     - Changes merge into the coming walk and extend the drain mask.
     - The drain mask is empty (to Read), or re-enables have removed every
       change (to Idle).
   * - Read
     - One set read every two cycles. Changes are queued.
     - The last set has been accepted by the filter.
   * - Flush
     - Results are handed off as walker BIs. Changes are queued.
     - Every read has returned, every match has been handed off and every
       hand-off has appeared on the allocation stream. The BI live mask,
       with the allocations of that cycle, is copied into the final mask.
   * - Retire
     - Changes are queued.
     - The final mask is empty. The status bits clear and a queued change, if
       any, starts its own drain.

``walk_active_o`` is high in Read, Flush and Retire, which is when the
ingress lends walker-pool entries to walker BIs.

Set reads are issued on ``walk_valid_o`` with at least one idle cycle between
two accepted reads. A read is issued only while the reads in flight plus the
stored results number fewer than ``ResultDepth`` (4). A result without a match
is dropped on arrival. A result with matches is stored whole (match mask and
16 lines) and drained one way a cycle, lowest way first, on ``walk_bi_o``.
When the ingress holds back walker BIs because the walker pool is empty, the
stored results fill up and set reads stop. With four results the read rate of
one set every two cycles holds for a filter latency of up to seven cycles from
read to result.

.. list-table:: Walker BI request (``sf_walk_hit_t``)
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``line``
     - Line found in the matched way.
   * - ``way``
     - The matched way.
   * - ``disabled_way``
     - Set when the way is one of the ways this walk disables.
   * - ``targets``
     - All ones for a disabled way, otherwise the clusters this walk removes.
       The BI entry looks the line up again and snoops only the clusters the
       filter lists among these.

A way that is disabled and holds an exiting cluster is reported once, as a
disabled way. Exits and disables collected before a walk starts share that
walk.

Checks
------

The assertions cover the handshakes on the walk and walker BI ports, the
credit count of set reads, the hand-off count, the consistency of the masks
with the live mask, the live count, and two snapshot rules: a request from an
exiting cluster is never snapshotted as a member, and a request allocated
during a walk never has a way enabled that the walk disables and that is still
disabled. The register side checks APB stability in the access cycle and that
one way always stays enabled.
