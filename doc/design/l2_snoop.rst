rhn_l2_snoop
============

``rhn_l2_snoop`` holds the snoops of the homes from the moment they leave the
RXSNP receive buffer until their last response flit has been taken by
``rhn_l2_link``. It owns eight snoop slots, moves each snoop into the
pipeline, keeps the P3 answer and the P5 line of each slot, and builds
SnpResp, SnpRespData, SnpRespFwded and forwarded CompData. The answer itself
is chosen in P3 of the snoop's pass from the snoopee table in the decision
stage of ``rhn_l2_pipe`` (see *rhn_l2_pipe*, Snoops). The rules are those of *Rona-HN cluster cache* (sections Snoops, Responses sent, Data
sent and Link layer).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``rhn_l2_snoop``
     - RXSNP credit enable, the slot ring, pipe entry, slot results, the
       line RAM, the TXRSP and TXDAT flits of the head slot.

Slots
-----

The slots form a ring of eight. A snoop is allocated the slot at the
allocation pointer when that slot is free, and the head pointer names the
oldest live slot. Snoops pass through the pipeline in order without stalls
after P0, so slots receive their results and lines in allocation order and
send in that order too.

``snp_valid_o`` is high while the receive buffer has a snoop, the slot at the
allocation pointer is free and the credit enable is set. The snoop is taken
into P0 and popped from the receive buffer in the same cycle
(``rxsnp_ready_o`` is ``snp_ready_i`` gated by the same free slot), so a
snoop never waits in the unit between the buffer and the pipeline. While
every slot is live, the next snoop waits at the buffer head and its credit is
not returned. Slots are freed by TXRSP and TXDAT alone, so RXSNP depends on
no other resource of the cache.

.. list-table:: Slot registers
   :header-rows: 1
   :widths: 26 74

   * - Register
     - Meaning
   * - ``live_q``
     - Slot allocated and not yet sent. Reset.
   * - ``result_valid_q``
     - P3 answer received. Reset.
   * - ``data_valid_q``
     - P5 line written into the line RAM. Reset.
   * - ``snoop_q``
     - ``src_id``, ``txn_id``, ``fwd_nid`` and ``fwd_txn_id`` of the snoop,
       written at allocation.
   * - ``result_q``
     - ``l2_snoop_result_t`` of the pass, written in P3.
   * - ``rsp_sent_q``, ``dat_sent_q``, ``beat_q``
     - Progress of the head slot on TXRSP and TXDAT. Reset.

The lines are kept in an ``rhn_ram_1r1w`` of eight rows of 512 bits, written
by ``data_valid_i`` at the row of the slot. At 4,096 bits it stays in flops.

Sending
-------

Only the head slot sends, and it sends on both channels at once. It leaves
the ring when every flit of its answer has been taken.

.. list-table:: Flits of an answer
   :header-rows: 1
   :widths: 22 38 40

   * - Answer
     - TXRSP
     - TXDAT
   * - ``L2SnpAnswerResp``
     - SnpResp to the snoop's ``src_id`` with Resp and RespErr of the result
     - none
   * - ``L2SnpAnswerData``
     - none
     - SnpRespData beats 0 and 1 to the snoop's ``src_id`` with Resp of the
       result
   * - ``L2SnpAnswerFwded``
     - SnpRespFwded to the snoop's ``src_id`` with Resp and FwdState
     - CompData beats 0 and 1 to ``fwd_nid`` with TxnID ``fwd_txn_id``,
       ``home_nid`` and DBID from the snoop, and Resp equal to FwdState

The TXDAT beat is taken from the line RAM output. The RAM reads the row of
the next head in every cycle in which that row holds a line, so the output
holds the head's line while TXDAT waits and the flit is stable under
backpressure. A row is read no earlier than the cycle after its write, so a
line reaches TXDAT two cycles after ``data_valid_i``.

Timing
------

With cycle *t* the cycle in which a snoop is on the RXSNP port and credits
held on TXRSP and TXDAT, the unit adds the following to the pipeline.

.. list-table::
   :header-rows: 1
   :widths: 50 14 36

   * - Event
     - Cycle
     - Limit of the specification
   * - Snoop at the receive buffer head, taken into P0
     - *t* + 1
     -
   * - P3 answer in the slot, TXRSP flit offered to the link
     - *t* + 5
     -
   * - SnpResp or SnpRespFwded on the TXRSP port
     - *t* + 6
     - 8
   * - P5 line written
     - *t* + 6
     -
   * - First TXDAT beat on the port
     - *t* + 9
     - 12

The limits are checked by the cache testbench (``l2_snoop_latency``), which
has not been run against this unit. A slot answered without data is freed in
the cycle its flit is taken, so back-to-back snoops answered without data
leave at one a cycle. Data answers leave at one every two cycles, the rate of
TXDAT.

Decisions
---------

The port table of the pipe gives the snoop decision to ``rhn_l2_pipe``, which
needs the state after and the data source in P3 as well as the answer, so
``rhn_l2_snoop`` only turns the answer into flits. The snoopee table is kept
in the pipe's decision stage alone. There it also sees the pipe's own record
of buffer entries released or snooped since the line compare, and which MSHRs
are MakeReadUnique, and it is checked by the pipe's unit testbench.

``clear_done_i`` takes the pipe's ``clear_done_o``, and ``rxsnp_enable_o``
drives the link's ``rxsnp_enable_i``. The enable is set
from the cycle after the tag clear is done and stays set until reset, and no
snoop enters the pipeline before it. The unit also has the parameter
``ClusterId``, the ``src_id`` of every flit it sends.

Checks
------

Concurrent assertions cover the handshakes to the pipe and the link (valid
held and payload stable until ready), a pop from the receive buffer only into
a slot, no snoop before the credit enable, a result only for a live slot
without one, a line only for a slot whose answer carries data, the line RAM
output only for the head, and the ring pointers. Cover points mark a full
ring, a forwarded answer, a stalled TXDAT beat and a result arriving while
every slot is live.
