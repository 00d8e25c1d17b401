module rhn_l2_tb_sva
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
(
  rhn_l2_tb_if bus
);

  int failures;

  function automatic void report(string name);
    failures++;
    if (failures <= 20) $display("TB ERROR: assertion %s failed at time %0t", name, $time);
  endfunction

  // reset as the logic sees it, two edges after rst_ni rises
  logic rst_q1, rst_q2;
  always_ff @(posedge bus.clk_i or negedge bus.rst_ni) begin
    if (!bus.rst_ni) begin
      rst_q1 <= 1'b0;
      rst_q2 <= 1'b0;
    end else begin
      rst_q1 <= 1'b1;
      rst_q2 <= rst_q1;
    end
  end

  wire in_reset = !bus.rst_ni || !rst_q2;

  // link as both sides see it, and the fabric's input one and two cycles back
  logic link_in_q1, link_in_q2;
  always_ff @(posedge bus.clk_i) begin
    link_in_q1 <= bus.link_up_in;
    link_in_q2 <= link_in_q1;
  end

  wire link_may_send = bus.link_up_out && (bus.link_up_in || link_in_q1 || link_in_q2);

  // transmit credits: held from two cycles after the pulse, usable from the third
  int txreq_given, txrsp_given, txdat_given;
  int txreq_usable, txrsp_usable, txdat_usable;
  logic [2:0] txreq_crd_q, txrsp_crd_q, txdat_crd_q;

  // credits are discarded once the link has been down long enough that nothing can leave
  always_ff @(posedge bus.clk_i) begin
    if (in_reset || !link_may_send) begin
      txreq_given <= 0;
      txrsp_given <= 0;
      txdat_given <= 0;
      txreq_usable <= 0;
      txrsp_usable <= 0;
      txdat_usable <= 0;
      txreq_crd_q <= '0;
      txrsp_crd_q <= '0;
      txdat_crd_q <= '0;
    end else begin
      txreq_crd_q <= {txreq_crd_q[1:0], bus.txreq_crd};
      txrsp_crd_q <= {txrsp_crd_q[1:0], bus.txrsp_crd};
      txdat_crd_q <= {txdat_crd_q[1:0], bus.txdat_crd};
      txreq_given <= txreq_given + int'(bus.txreq_crd) - int'(bus.txreq_valid);
      txrsp_given <= txrsp_given + int'(bus.txrsp_crd) - int'(bus.txrsp_valid);
      txdat_given <= txdat_given + int'(bus.txdat_crd) - int'(bus.txdat_valid);
      txreq_usable <= txreq_usable + int'(txreq_crd_q[2]) - int'(bus.txreq_valid);
      txrsp_usable <= txrsp_usable + int'(txrsp_crd_q[2]) - int'(bus.txrsp_valid);
      txdat_usable <= txdat_usable + int'(txdat_crd_q[2]) - int'(bus.txdat_valid);
    end
  end

  // receive credits given by the cache and not yet used by a flit
  int rxrsp_open, rxdat_open, rxsnp_open;

  always_ff @(posedge bus.clk_i) begin
    if (in_reset || !bus.link_up_out || !bus.link_up_in) begin
      rxrsp_open <= 0;
      rxdat_open <= 0;
      rxsnp_open <= 0;
    end else begin
      rxrsp_open <= rxrsp_open + int'(bus.rxrsp_crd) - int'(bus.rxrsp_valid);
      rxdat_open <= rxdat_open + int'(bus.rxdat_crd) - int'(bus.rxdat_valid);
      rxsnp_open <= rxsnp_open + int'(bus.rxsnp_crd) - int'(bus.rxsnp_valid);
    end
  end

  // request IDs accepted and not yet answered
  logic [L2NumSlots-1:0] id_live;
  logic [L2NumSlots-1:0] id_answered;
  logic [L2NumSlots-1:0] id_taken;

  always_comb begin
    id_answered = '0;
    id_taken = '0;
    if (bus.rsp_valid) id_answered[bus.rsp.id] = 1'b1;
    if (bus.req_valid && bus.req_ready) id_taken[bus.req.id] = 1'b1;
  end

  always_ff @(posedge bus.clk_i) begin
    if (in_reset) id_live <= '0;
    else id_live <= (id_live & ~id_answered) | id_taken;
  end

  // snoops received and not yet answered, by source node and TxnID
  logic snoop_live[2**NodeIdWidth][2**TxnIdWidth];
  logic snoop_beat[2**NodeIdWidth][2**TxnIdWidth];

  always_ff @(posedge bus.clk_i) begin
    if (in_reset) begin
      for (int node = 0; node < 2 ** NodeIdWidth; node++) begin
        for (int txn = 0; txn < 2 ** TxnIdWidth; txn++) begin
          snoop_live[node][txn] <= 1'b0;
          snoop_beat[node][txn] <= 1'b0;
        end
      end
    end else begin
      if (bus.txrsp_valid && bus.txrsp_flit.opcode inside {RspSnpResp, RspSnpRespFwded})
        snoop_live[bus.txrsp_flit.tgt_id][bus.txrsp_flit.txn_id] <= 1'b0;
      if (bus.txdat_valid && bus.txdat_flit.opcode == DatSnpRespData) begin
        snoop_beat[bus.txdat_flit.tgt_id][bus.txdat_flit.txn_id] <= !snoop_beat[bus.txdat_flit.tgt_id][bus.txdat_flit.txn_id];
        if (snoop_beat[bus.txdat_flit.tgt_id][bus.txdat_flit.txn_id])
          snoop_live[bus.txdat_flit.tgt_id][bus.txdat_flit.txn_id] <= 1'b0;
      end
      if (bus.rxsnp_valid && rxsnp_open > 0) snoop_live[bus.rxsnp_flit.src_id][bus.rxsnp_flit.txn_id] <= 1'b1;
    end
  end

  // nothing leaves the cache in reset or while the link is down
  OutputsQuietInReset :
  assert property (@(posedge bus.clk_i) in_reset |->
                   !(bus.req_ready || bus.rsp_valid || bus.txreq_valid || bus.txrsp_valid || bus.txdat_valid ||
                     bus.rxrsp_crd || bus.rxdat_crd || bus.rxsnp_crd || bus.pready || bus.pslverr || bus.irq ||
                     (!bus.rst_ni && bus.link_up_out)))
  else report("OutputsQuietInReset");

  NoFlitWhileLinkDown :
  assert property (@(posedge bus.clk_i) disable iff (in_reset)
                   (bus.txreq_valid || bus.txrsp_valid || bus.txdat_valid) |-> link_may_send)
  else report("NoFlitWhileLinkDown");

  NoCreditWhileLinkDown :
  assert property (@(posedge bus.clk_i) disable iff (in_reset)
                   (bus.rxrsp_crd || bus.rxdat_crd || bus.rxsnp_crd) |-> link_may_send)
  else report("NoCreditWhileLinkDown");

  // transmit channels
  TxreqFlitHasCredit :
  assert property (@(posedge bus.clk_i) disable iff (in_reset) bus.txreq_valid |-> txreq_usable + int'(txreq_crd_q[2]) > 0)
  else report("TxreqFlitHasCredit");

  TxrspFlitHasCredit :
  assert property (@(posedge bus.clk_i) disable iff (in_reset) bus.txrsp_valid |-> txrsp_usable + int'(txrsp_crd_q[2]) > 0)
  else report("TxrspFlitHasCredit");

  TxdatFlitHasCredit :
  assert property (@(posedge bus.clk_i) disable iff (in_reset) bus.txdat_valid |-> txdat_usable + int'(txdat_crd_q[2]) > 0)
  else report("TxdatFlitHasCredit");

  TxCreditsAtMostFifteen :
  assert property (@(posedge bus.clk_i) disable iff (in_reset)
                   txreq_given <= L2TxMaxCredits && txrsp_given <= L2TxMaxCredits && txdat_given <= L2TxMaxCredits)
  else report("TxCreditsAtMostFifteen");

  TxreqTxnIdInRange :
  assert property (@(posedge bus.clk_i) disable iff (in_reset)
                   bus.txreq_valid |-> (bus.txreq_flit.opcode inside {ReqWriteBackFull, ReqEvict} ?
                                        int'(bus.txreq_flit.txn_id) inside {[L2WbTxnIdBase:L2WbTxnIdBase+L2NumWbEntries-1]} :
                                        int'(bus.txreq_flit.txn_id) < L2NumMshrs))
  else report("TxreqTxnIdInRange");

  SnoopResponseNamesLiveSnoop :
  assert property (@(posedge bus.clk_i) disable iff (in_reset)
                   bus.txrsp_valid && bus.txrsp_flit.opcode inside {RspSnpResp, RspSnpRespFwded} |->
                   snoop_live[bus.txrsp_flit.tgt_id][bus.txrsp_flit.txn_id])
  else report("SnoopResponseNamesLiveSnoop");

  SnoopDataNamesLiveSnoop :
  assert property (@(posedge bus.clk_i) disable iff (in_reset)
                   bus.txdat_valid && bus.txdat_flit.opcode == DatSnpRespData |->
                   snoop_live[bus.txdat_flit.tgt_id][bus.txdat_flit.txn_id])
  else report("SnoopDataNamesLiveSnoop");

  // receive channels: the testbench sends only against credits, and the cache gives no more than its buffers
  RxCreditsWithinBuffers :
  assert property (@(posedge bus.clk_i) disable iff (in_reset)
                   rxrsp_open <= L2RxRspCredits && rxdat_open <= L2RxDatCredits && rxsnp_open <= L2RxSnpCredits)
  else report("RxCreditsWithinBuffers");

  // the cycles right after reset are left out, because a test offers a flit there on purpose
  RxrspFlitHasCredit :
  assert property (@(posedge bus.clk_i) disable iff (in_reset) bus.rxrsp_valid |-> rxrsp_open > 0)
  else report("RxrspFlitHasCredit");

  RxdatFlitHasCredit :
  assert property (@(posedge bus.clk_i) disable iff (in_reset) bus.rxdat_valid |-> rxdat_open > 0)
  else report("RxdatFlitHasCredit");

  RxsnpFlitHasCredit :
  assert property (@(posedge bus.clk_i) disable iff (in_reset) bus.rxsnp_valid |-> rxsnp_open > 0)
  else report("RxsnpFlitHasCredit");

  // cluster port
  RequestHeldUntilTaken :
  assert property (@(posedge bus.clk_i) disable iff (in_reset)
                   bus.req_valid && !bus.req_ready |=> bus.req_valid && $stable(bus.req))
  else report("RequestHeldUntilTaken");

  ResponseForLiveId :
  assert property (@(posedge bus.clk_i) disable iff (in_reset) bus.rsp_valid |-> id_live[bus.rsp.id])
  else report("ResponseForLiveId");

  // apb
  ApbReadyInAccess :
  assert property (@(posedge bus.clk_i) disable iff (in_reset) bus.pready |-> bus.psel && bus.penable)
  else report("ApbReadyInAccess");

  ApbHeldUntilReady :
  assert property (@(posedge bus.clk_i) disable iff (in_reset)
                   bus.psel && !bus.pready |=> bus.psel && bus.penable && $stable(bus.paddr) &&
                   $stable(bus.pwrite) && $stable(bus.pwdata))
  else report("ApbHeldUntilReady");

endmodule
