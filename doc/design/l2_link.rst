rhn_l2_link
===========

``rhn_l2_link`` is the link layer of the cluster cache toward the fabric. It
registers the fabric inputs, holds the link-up pair, gives and counts the
credits of the six channels, routes inbound responses and data to the MSHRs,
the writeback buffer and the retry place by TxnID, and arbitrates the
transmit channels between their two sources each. It holds no transaction
state. The rules it implements are those of *Rona-HN cluster cache*
(sections Port timing, Link layer, Link-up handshake, TxnIDs and Errors).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``rhn_l2_link``
     - Port registers, link-up, the three ``rhn_credit_rx`` and three
       ``rhn_credit_tx`` instances, the idle status and the port-level
       credit checks.
   * - ``rhn_l2_link_route``
     - Decode of the RXRSP and RXDAT flits as they enter their buffers, the
       routed flit, valid and MSHR select registers and the error event.
   * - ``rhn_l2_link_arb``
     - Priority of one source over another with a bounded run, used on
       TXREQ, TXRSP and TXDAT.

Link-up and port registers
--------------------------

``link_up_o`` is a flip-flop that is low in reset and high from the first
clock after it. The three transmit credit inputs are registered at the port,
and so is the link state, the AND of ``link_up_o`` and ``link_up_i`` as both
ends see them at the port. This registered state is what every credit module
sees and what ``link_active_o`` reports. Because the link state and the
credits pass registers in step, a credit is counted only when the link was up
at the port in its own cycle. A credit that arrives in the cycle
``link_up_i`` falls is discarded with the others, and so is one that arrives
in the last cycle of reset, while ``link_up_o`` is still low. In the first
cycle with ``link_up_o`` high the registered state is still low, so the first
receive credits are on the port two cycles after the link comes up.

Receive path
------------

Each receive channel has an ``rhn_credit_rx`` of eight flits. A flit on the
port in cycle *t* is written into the buffer at the end of cycle *t*. The
buffers give their credits one a cycle while the link is up, and the RXSNP
buffer only while ``rxsnp_enable_i`` is high. RXSNP flits wait at the buffer
head until ``rhn_l2_snoop`` pops them.

RXRSP and RXDAT are popped in every cycle, so each flit leaves its buffer in
cycle *t* + 1 and its credit is returned at once. The buffer head in cycle
*t* + 1 is therefore the flit that arrived in cycle *t*. Its opcode and TxnID
are decoded as it enters the buffer and the routed valids are registered.
The flit itself is also registered in ``rhn_l2_link_route``, without an
enable, and that register rather than the buffer head drives the unit outputs
in cycle *t* + 1. The buffer head is then read only by an assertion, so
synthesis removes the buffer storage and its read multiplexer. Selecting the
338-bit RXDAT head by the read pointer put three nets of fanout 265 on the
path into the MSHR acceptance. Every output of a channel carries the same
flit, and only the valids differ.

The route also registers a one-hot MSHR select for each channel, decoded
from the low five bits of the TxnID, in ``L2RxSelectCopies`` (3) copies. The
MSHR acceptance reads its entry fields through these copies, one copy for
the control fields and the slot and one for each half of the line address,
so that no select net drives more than about 32 loads.

.. list-table:: Routing
   :header-rows: 1
   :widths: 34 30 36

   * - Flit
     - TxnID
     - Output
   * - PCrdGrant
     - any
     - ``retry``
   * - RetryAck
     - 0 to 31 or 64 to 95
     - ``retry``
   * - Comp, CompDBIDResp, RespSepData
     - 0 to 31
     - ``mshr_rsp``
   * - Comp, CompDBIDResp, RespSepData
     - 64 to 95
     - ``wb_rsp``
   * - CompData, DataSepResp
     - 0 to 31
     - ``mshr_dat``

The link checks only what it can see in one flit. Whether a flit is expected
by a live MSHR or buffer entry is checked by ``rhn_l2_mshr`` and
``rhn_l2_wb``. Every other flit is dropped and reported:

.. list-table:: Errors
   :header-rows: 1
   :widths: 60 40

   * - Flit
     - Code
   * - RXRSP opcode other than the five above
     - ``L2ErrUnexpectedRsp``
   * - RXRSP RetryAck, Comp, CompDBIDResp or RespSepData with a TxnID
       outside 0 to 31 and 64 to 95
     - ``L2ErrTxnIdFree``
   * - RXDAT opcode other than CompData and DataSepResp
     - ``L2ErrUnexpectedDat``
   * - RXDAT with a TxnID of 64 to 95
     - ``L2ErrUnexpectedDat``
   * - RXDAT with a TxnID outside 0 to 31 and 64 to 95
     - ``L2ErrTxnIdFree``

The opcode is checked before the TxnID. An error event carries the code, the
flit's ``src_id`` and TxnID, and zero slot and line. It is decoded with the
route and registered, so it is on ``err_o`` in the same cycle as a routed flit
would be. When both
channels drop a flit in one cycle, the RXRSP event goes first and the RXDAT
event one cycle later, so the error log sees two events and sets its
overflow bit.

Transmit path
-------------

Each transmit channel has an ``rhn_credit_tx`` with up to 15 credits. A
source flit is taken in a cycle in which its valid and ready are both high
and is on the port in the next cycle. Ready is high only while the link is up
and a credit is held. A credit on the port in cycle *t* is held from cycle
*t* + 2, and the first flit it carries is on the port in cycle *t* + 3.

The three channels use the same arbiter (``rhn_l2_link_arb``) with a first
and a second source. The first source goes first while both have a flit. The
arbiter counts the first-source flits sent while the second source waits.
After four, the waiting flit is sent next, and the count restarts when it has
left. A source that is alone is sent in every cycle that has a credit.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Channel
     - First source
     - Second source
   * - TXREQ
     - ``rhn_l2_mshr`` (requests and resends)
     - ``rhn_l2_wb`` (WriteBackFull and Evict)
   * - TXRSP
     - ``rhn_l2_snoop``
     - ``rhn_l2_mshr`` (CompAck)
   * - TXDAT
     - ``rhn_l2_snoop``
     - ``rhn_l2_wb`` (CopyBackWrData)

MSHR requests go first on TXREQ because a miss and the WriteBackFull or Evict
of its victim are allocated in the same pass, and the read is the one a
cluster request waits for. The MSHR unit offers a new request in its P3 cycle
(see *rhn_l2_mshr*, Request issue), so the arbiter and the credit check lie
on a path from the P3 decision to the TXREQ port register. Beats of different
messages may interleave on TXDAT, and the two beats of one message keep their
order because each source offers them in order.

.. list-table:: Status
   :header-rows: 1
   :widths: 24 76

   * - Output
     - Meaning
   * - ``link_active_o``
     - The link is up as the credit modules see it.
   * - ``tx_idle_o``
     - No source offers a flit and no flit is on a transmit port.

Ports
-----

The ports are those of the unit table in *Cluster cache units*. The fabric
output is ``link_up_o`` and the link status is ``link_active_o``, which
``rhn_l2_top`` passes to ``RHN_L2_STATUS``.LINK_UP.

Checks
------

Concurrent assertions cover the port credits (a flit leaves only against a
credit received, arrives only against a credit given, and none moves while
the link has been down for a cycle), RXSNP credits only while enabled, the
pop of every RXRSP and RXDAT flit in the cycle after it arrives, the buffer
head being equal to the routed flit register, the MSHR select copies agreeing
with the routed TxnID, the routing table, one
routed response a cycle, a routed flit or an error event for every flit
popped, stable offers on every transmit source and on the RXSNP head, the
first-source rule, and a bound of four first-source flits passing a waiting
flit. The shared modules bring their own checks of credit overflow, buffer
occupancy and arbiter grants.
