rhn_l2_req
==========

``rhn_l2_req`` is the cluster port of the cache. It registers the port,
places every accepted request in the slot named by its ID, keeps the
requests of one line in a chain in acceptance order, offers the head of each
chain to the pipe, parks and wakes requests as the pipe decides, and drives
the response port. The whole unit is one module, ``rhn_l2_req``, with two
``rhn_rr_arbiter`` instances and one ``rhn_ram_1r1w`` for store data. Its
ports are those of ``rhn_l2_req`` in *Cluster cache units*. The parameter
``ClusterId`` (``node_id_t``, default 0) gives the node of the ID-in-use
error event.

Slot table
----------

Each of the 64 slots holds the fields below. Control fields are reset, and
the payload is written at insertion and read only while the slot is live.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Register
     - Bits
     - Meaning
   * - ``state_q``
     - 4
     - Slot state (see below). Reset to Free.
   * - ``tail_q``
     - 1
     - The youngest request of its line that has not had Done. Reset to 0.
   * - ``next_valid_q``
     - 1
     - A younger request of the line waits behind this one. Reset to 0.
   * - ``next_q``
     - 6
     - Slot of that younger request.
   * - ``line_q``
     - 42
     - Line address.
   * - ``op_q``
     - 2
     - ``l2_op_e``.
   * - ``partial_q``
     - 1
     - A Store whose byte enables are not all set.
   * - ``park_q``
     - 5
     - MSHR or buffer entry of a ParkMshr or ParkWb outcome.

.. list-table:: Slot states
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - Free
     - No request. The only state in which a request is inserted.
   * - Wait
     - Behind an older request of its line that has not had Done.
   * - Ready
     - Head of its chain, waiting for its first pass.
   * - Pass
     - Picked for a pass, in the output register or in the pipe.
   * - Own
     - Owns an MSHR and waits for the fill pass that answers it.
   * - ParkMshr, ParkWb
     - Waits for the free of the MSHR or buffer entry in ``park_q``.
   * - ParkResource
     - Waits for the free of any MSHR or buffer entry.
   * - Woken
     - Waiting for a replay pass.
   * - Answered
     - Had Done, waits for its P5 result.

Store data and byte enables are kept in an ``rhn_ram_1r1w`` of 64 rows of
576 bits (``l2_store_data_t``), written at insertion of a Store and read by
the pipe in P3 with the data on ``store_rd_data_o`` in P4. At full size the
wrapper maps it to nine ``fakeregfile_64x64`` columns.

Acceptance and chains
---------------------

``req_ready_o`` is a flip-flop that is low in reset and follows the inverse
of ``hold_i`` one cycle later. ``hold_i`` covers ``RHN_L2_CTRL``.HOLD, a
busy flush and the tag clear after reset, so a request offered in the first
cycle after reset is not accepted. A request transferred in cycle *t* is held
in the port register in cycle *t* + 1 and is inserted at the end of that
cycle.

In cycle *t* + 1 the request's line is compared with every slot whose
``tail_q`` is set. At most one slot matches, because a line has one chain.
When one does, the new slot is linked behind it in Wait and takes over the
tail. Otherwise the new slot starts its own chain in Ready. A slot that gets
Done in cycle *t* + 1 is taken out of the compare, so a request of its line
starts Ready. When Done arrives for a slot, its successor, if any, goes from
Wait to Ready, and the slot leaves its chain. Only chain heads take passes,
so the requests of one line are performed and answered in acceptance order,
and no two slots ever park on one MSHR or buffer entry for the same line.

A request whose ID names a slot that is not Free is dropped in cycle *t* + 1.
The request in the slot goes on, and ``err_o`` reports ``L2ErrIdInUse`` with
node ``ClusterId``, TxnID 0, the ID and the line in cycle *t* + 2.

Passes
------

Ready slots are picked by one round-robin arbiter into the ``new`` output
register, and Woken slots by another into the ``replay`` register. Each
register loads when it is empty or taken in that cycle, and its slot goes to
Pass at the pick.

A request that starts a chain in a cycle in which no slot is Ready skips the
table when the ``new`` register can load, and goes to Pass at its insertion.
If the register is empty, the request is offered on ``new_valid_o`` and
``new_o`` straight from the port register, so an idle pipe takes it into P0
in cycle *t* + 1. A request offered that way and not taken is loaded into the
register and offered unchanged from *t* + 2, which keeps the handshake
stable. If the register holds a request that the pipe takes in *t* + 1, the
new request is loaded in its place and offered from *t* + 2. In every other
case the request waits in the table in Ready. The path from the port to the
response is given in *rhn_l2_pipe* (Unloaded latency).

Outcomes and wake-up
--------------------

``outcome_valid_i`` names a slot in Pass, or a slot in Own for the Done of
its fill pass. The slot moves as follows.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Outcome
     - Next state
   * - Done
     - Answered. The successor goes to Ready.
   * - Own
     - Own.
   * - ParkMshr, ParkWb
     - ParkMshr or ParkWb with the index, or Woken when that entry is freed
       in the same cycle.
   * - ParkResource
     - ParkResource, or Woken when any MSHR or buffer entry is freed in the
       same cycle.
   * - Replay
     - Woken.

The pipe already replays a request whose entry is freed in its decision
cycle. The unit wakes such a slot as well, so a park that meets its free is
never left waiting.

``mshr_freed_valid_i`` wakes every slot in ParkMshr with that index and every
slot in ParkResource, and ``wb_freed_valid_i`` does the same for ParkWb.
Every park is a chain head, so replays keep the per-line order.

Response port
-------------

``result_valid_i`` and ``result_i`` are registered onto ``rsp_valid_o`` and
``rsp_o``, one response a cycle, and the slot goes back to Free in the same
cycle. The cluster sees the response one cycle after the slot is freed, so a
cluster that reuses an ID only after its response never meets it in use.
``slots_live_o`` counts requests from the port transfer until the result,
less a request dropped for an ID in use, also in its drop cycle, so a hold that starts in the cycle of a transfer still
sees the request.

Timing
------

Every output other than ``new_valid_o`` and ``new_o`` comes from a register.
Those two come from the ``new`` register or, for an offer from the port
register, from the 64 line compares of 42 bits and the ID-in-use check. That
path continues in the pipe through the P0 priority and the tag bank decode to
the tag RAM address and enable, and it is the longest path of the unit. It
has no adder and no RAM read, and it has not yet been through synthesis. The
other long path runs from the slot states through a 64-input round-robin
arbiter and the payload multiplexer to an output register. The store data RAM
is read from the pipe's P3 slot number and its output goes straight to the
data unit in P4.

Assertions
----------

The module checks the stable valid of both pass outputs, the fall of
``req_ready_o`` after ``hold_i``, one matching tail per line, outcomes only
for slots in Pass (or Done for a slot in Own), results only for Answered
slots, store reads only of live slots, tails and links only on live slots, a
successor in Wait when its predecessor has Done, two pass outputs never on
one slot, an offer from the port register only for a request inserted in
Pass, and ``slots_live_o`` equal to the live slots plus the request being
inserted.
