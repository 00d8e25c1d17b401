rhn_snoop
=========

``rhn_snoop`` turns snoop jobs from the flow engines into TXSNP flits, counts
the responses of every entry and hands the merged result back to the flow
engine when the last one has arrived.

Fan-out
-------

A job names an entry, an opcode, a target mask, the forwarding fields and a
line. The engine sends one flit a cycle to the lowest target that is left.
When the engine is idle and no job waits, a new job drives the flit in the
cycle it is accepted, combinationally from ``job_i``, so a job presented in
cycle 7 of the unloaded budget reaches the ingress in the same cycle. Jobs that
arrive while the engine is busy wait in a queue of ``JobDepth`` (2) jobs.
``job_ready_o`` is low only while that queue is full and does not depend on
``snp_ready_i``.

.. list-table:: Flit fields
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``tgt_id``
     - The target cluster.
   * - ``src_id``
     - ``HomeNodeId``.
   * - ``txn_id``
     - The entry index.
   * - ``fwd_nid``, ``fwd_txn_id``, ``opcode``
     - From the job.
   * - ``addr``
     - The job's line followed by ``SliceId``, that is PA[47:6].

Responses
---------

Each entry keeps the mask of targets that have not answered and the merged
result so far. The mask is loaded when the job is accepted. SnpResp and
SnpRespFwded count when they arrive. SnpRespData, SnpRespDataPtl and
SnpRespDataFwded count at the second beat from the same cluster, whichever
beat comes first, and a per-entry mask of clusters with one beat in holds the
first. Other opcodes on the two event inputs are ignored. One response and one
data beat can be taken in the same cycle, also for the same entry.

.. list-table:: Merged result (``snp_result_t``)
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Rule
   * - ``kept``
     - Responders whose Resp state is not I.
   * - ``kept_dirty``
     - Responders whose Resp is SD, or UC without PassDirty. A unique keeper
       may have turned UD silently, so it is counted as dirty.
   * - ``kept_unique``
     - Responders whose Resp state is UC, with or without PassDirty.
   * - ``data_valid``
     - A SnpRespData or SnpRespDataFwded arrived.
   * - ``data_partial``
     - A SnpRespDataPtl arrived.
   * - ``data_dirty``
     - A data response had PassDirty set.
   * - ``forwarded``
     - A SnpRespFwded or SnpRespDataFwded arrived.
   * - ``forward_data``
     - A SnpRespDataFwded arrived.
   * - ``fwd_state``
     - FwdState of the forwarding response.
   * - ``resp_err``
     - The worst RespErr of all flits, with NDERR above DERR above OK and
       EXOK taken as OK.

When the last target has answered, the entry is marked done. A round-robin
arbiter over the 64 done marks picks one entry a cycle and registers its
result, so ``done_valid_o`` rises two cycles after the event that completed
the entry. The 64-way pick ends in that register.

A cluster with a writeback outstanding answers from its writeback buffer with
a data response, which is counted like any other. The flow engine decides what
happens to the writeback.

Errors
------

A snoop response or data beat from a cluster that is not awaited by the entry
(not a target, already answered, or an entry without a job) is dropped and
reported as ``ErrUnexpectedRsp`` or ``ErrUnexpectedDat``. A response or beat
that is counted and carries DERR or NDERR is reported as ``ErrSnoopData``. The
node is the sender, and the TxnID and entry are the entry index. Reports leave
one a cycle. A second report of the same cycle is held for one cycle, and a
third arriving while one is held is dropped, which only the overflow bit of
the error log can miss.

Checks
------

The assertions cover the job and flit handshakes, at most one job per entry,
non-empty target masks, one-hot target selection and a single completion per
job.
