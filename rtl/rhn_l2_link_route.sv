`include "rhn_assert.svh"

module rhn_l2_link_route
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // flits entering the receive buffers
    input logic      rsp_valid_i,
    input rsp_flit_t rsp_i,
    input logic      dat_valid_i,
    input dat_flit_t dat_i,

    // receive buffer heads, popped every cycle
    input logic      rsp_head_valid_i,
    input rsp_flit_t rsp_head_i,
    input logic      dat_head_valid_i,
    input dat_flit_t dat_head_i,

    // routed flits
    output logic            mshr_rsp_valid_o,
    output rsp_flit_t       mshr_rsp_o,
    output l2_mshr_select_t mshr_rsp_select_o,
    output logic            wb_rsp_valid_o,
    output rsp_flit_t       wb_rsp_o,
    output logic            retry_valid_o,
    output rsp_flit_t       retry_o,
    output logic            mshr_dat_valid_o,
    output dat_flit_t       mshr_dat_o,
    output l2_mshr_select_t mshr_dat_select_o,

    // dropped flits
    output logic          err_valid_o,
    output l2_err_event_t err_o
);

  localparam txn_id_t WbTxnIdFirst = txn_id_t'(L2WbTxnIdBase);
  localparam txn_id_t WbTxnIdLast = txn_id_t'(L2WbTxnIdBase + L2NumWbEntries - 1);
  localparam txn_id_t MshrTxnIdLast = txn_id_t'(L2NumMshrs - 1);
  localparam l2_err_event_t NoError = '{
      code: L2ErrNone,
      node: '0,
      txn_id: '0,
      slot: '0,
      line: '0
  };

  function automatic logic is_mshr_txn(txn_id_t txn_id);
    return txn_id <= MshrTxnIdLast;
  endfunction

  function automatic logic is_wb_txn(txn_id_t txn_id);
    return txn_id >= WbTxnIdFirst && txn_id <= WbTxnIdLast;
  endfunction

  // response decode
  l2_route_e rsp_route;
  l2_err_code_e rsp_code;

  always_comb begin
    rsp_route = L2RouteNone;
    rsp_code  = L2ErrNone;
    if (!(rsp_i.opcode inside {RspComp, RspCompDbidResp, RspRespSepData, RspRetryAck,
                               RspPCrdGrant})) begin
      rsp_code = L2ErrUnexpectedRsp;
    end else if (rsp_i.opcode == RspPCrdGrant) begin
      rsp_route = L2RouteRetry;
    end else if (!is_mshr_txn(rsp_i.txn_id) && !is_wb_txn(rsp_i.txn_id)) begin
      rsp_code = L2ErrTxnIdFree;
    end else if (rsp_i.opcode == RspRetryAck) begin
      rsp_route = L2RouteRetry;
    end else if (is_mshr_txn(rsp_i.txn_id)) begin
      rsp_route = L2RouteMshr;
    end else begin
      rsp_route = L2RouteWb;
    end
  end

  // data decode
  // No buffer entry takes data, so a beat with a buffer TxnID is reported as unexpected
  // whether or not the entry is live.
  l2_route_e dat_route;
  l2_err_code_e dat_code;

  always_comb begin
    dat_route = L2RouteNone;
    dat_code  = L2ErrNone;
    if (!(dat_i.opcode inside {DatCompData, DatDataSepResp})) begin
      dat_code = L2ErrUnexpectedDat;
    end else if (is_mshr_txn(dat_i.txn_id)) begin
      dat_route = L2RouteMshr;
    end else if (is_wb_txn(dat_i.txn_id)) begin
      dat_code = L2ErrUnexpectedDat;
    end else begin
      dat_code = L2ErrTxnIdFree;
    end
  end

  // routed flits
  // The buffers are popped in every cycle, so the head is always the flit that entered in the
  // cycle before. The flit is therefore registered here without an enable and the buffer head is
  // only checked against it, which keeps the buffer's read pointer off the MSHR acceptance.
  // The MSHR select is decoded on the way in and registered in copies, each driving one group of
  // entry fields, to keep its fanout low.
  function automatic l2_mshr_mask_t mshr_select(l2_mshr_id_t index);
    return l2_mshr_mask_t'(1) << index;
  endfunction

  rsp_flit_t       rsp_q;
  dat_flit_t       dat_q;
  l2_mshr_select_t rsp_select_q;
  l2_mshr_select_t dat_select_q;

  always_ff @(posedge clk_i) begin
    rsp_q <= rsp_i;
    dat_q <= dat_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_select_q <= '0;
      dat_select_q <= '0;
    end else begin
      rsp_select_q <= {L2RxSelectCopies{mshr_select(rsp_i.txn_id[L2MshrIdWidth-1:0])}};
      dat_select_q <= {L2RxSelectCopies{mshr_select(dat_i.txn_id[L2MshrIdWidth-1:0])}};
    end
  end

  logic mshr_rsp_valid_q;
  logic wb_rsp_valid_q;
  logic retry_valid_q;
  logic mshr_dat_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_rsp_valid_q <= 1'b0;
      wb_rsp_valid_q   <= 1'b0;
      retry_valid_q    <= 1'b0;
      mshr_dat_valid_q <= 1'b0;
    end else begin
      mshr_rsp_valid_q <= rsp_valid_i && rsp_route == L2RouteMshr;
      wb_rsp_valid_q   <= rsp_valid_i && rsp_route == L2RouteWb;
      retry_valid_q    <= rsp_valid_i && rsp_route == L2RouteRetry;
      mshr_dat_valid_q <= dat_valid_i && dat_route == L2RouteMshr;
    end
  end

  assign mshr_rsp_valid_o = mshr_rsp_valid_q;
  assign mshr_rsp_o = rsp_q;
  assign mshr_rsp_select_o = rsp_select_q;
  assign wb_rsp_valid_o = wb_rsp_valid_q;
  assign wb_rsp_o = rsp_q;
  assign retry_valid_o = retry_valid_q;
  assign retry_o = rsp_q;
  assign mshr_dat_valid_o = mshr_dat_valid_q;
  assign mshr_dat_o = dat_q;
  assign mshr_dat_select_o = dat_select_q;

  // error events, response first
  // A second error of the same cycle is sent one cycle later, so the error log sees
  // two events and sets its overflow bit.
  logic rsp_drop;
  logic dat_drop;
  logic err_new;
  logic err_both;
  l2_err_event_t rsp_err;
  l2_err_event_t dat_err;
  logic err_valid_q;
  l2_err_event_t err_q;
  logic extra_valid_q;
  l2_err_event_t extra_q;

  assign rsp_drop = rsp_valid_i && rsp_route == L2RouteNone;
  assign dat_drop = dat_valid_i && dat_route == L2RouteNone;
  assign err_new  = rsp_drop || dat_drop;
  assign err_both = rsp_drop && dat_drop;

  assign rsp_err  = '{code: rsp_code, node: rsp_i.src_id, txn_id: rsp_i.txn_id, slot: '0, line: '0};
  assign dat_err  = '{code: dat_code, node: dat_i.src_id, txn_id: dat_i.txn_id, slot: '0, line: '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q   <= 1'b0;
      err_q         <= NoError;
      extra_valid_q <= 1'b0;
      extra_q       <= NoError;
    end else begin
      err_valid_q <= err_new || extra_valid_q;
      if (err_new) begin
        err_q <= rsp_drop ? rsp_err : dat_err;
      end else if (extra_valid_q) begin
        err_q <= extra_q;
      end
      extra_valid_q <= err_both || (extra_valid_q && err_new);
      if (err_both) begin
        extra_q <= dat_err;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // checks
  `RHN_ASSERT_KNOWN(RspValidKnown, rsp_valid_i)
  `RHN_ASSERT_KNOWN(DatValidKnown, dat_valid_i)
  `RHN_ASSERT_ONEHOT0(OneRspRoute, {mshr_rsp_valid_q, wb_rsp_valid_q, retry_valid_q})
  `RHN_ASSERT(DropHasCode, rsp_drop |-> rsp_code != L2ErrNone)
  `RHN_ASSERT(DatDropHasCode, dat_drop |-> dat_code != L2ErrNone)
  `RHN_ASSERT(RspRoutedOrLogged,
              rsp_valid_i |=> mshr_rsp_valid_o || wb_rsp_valid_o || retry_valid_o || err_valid_o)
  `RHN_ASSERT(DatRoutedOrLogged, dat_valid_i |=> mshr_dat_valid_o || err_valid_o)
  `RHN_ASSERT(RspHeadIsArrival, rsp_head_valid_i == $past(rsp_valid_i))
  `RHN_ASSERT(DatHeadIsArrival, dat_head_valid_i == $past(dat_valid_i))
  `RHN_ASSERT(RspHeadRouted, rsp_head_valid_i |-> rsp_q == rsp_head_i)
  `RHN_ASSERT(DatHeadRouted, dat_head_valid_i |-> dat_q == dat_head_i)
  `RHN_ASSERT(RspSelectOfFlit, mshr_rsp_valid_o |-> rsp_select_q == {L2RxSelectCopies{mshr_select(
                               rsp_q.txn_id[L2MshrIdWidth-1:0])}})
  `RHN_ASSERT(DatSelectOfFlit, mshr_dat_valid_o |-> dat_select_q == {L2RxSelectCopies{mshr_select(
                               dat_q.txn_id[L2MshrIdWidth-1:0])}})
  `RHN_ASSERT(MshrRspInRange,
              mshr_rsp_valid_o |-> is_mshr_txn(mshr_rsp_o.txn_id
              ) && mshr_rsp_o.opcode inside {RspComp, RspCompDbidResp, RspRespSepData})
  `RHN_ASSERT(WbRspInRange, wb_rsp_valid_o |-> is_wb_txn(wb_rsp_o.txn_id
                            ) && wb_rsp_o.opcode inside {RspComp, RspCompDbidResp, RspRespSepData})
  `RHN_ASSERT(RetryOpcode, retry_valid_o |-> retry_o.opcode inside {RspRetryAck, RspPCrdGrant})
  `RHN_ASSERT(RetryAckInRange, retry_valid_o && retry_o.opcode == RspRetryAck |-> is_mshr_txn(
                               retry_o.txn_id) || is_wb_txn(retry_o.txn_id))
  `RHN_ASSERT(MshrDatInRange, mshr_dat_valid_o |-> is_mshr_txn(mshr_dat_o.txn_id
                              ) && mshr_dat_o.opcode inside {DatCompData, DatDataSepResp})
  `RHN_ASSERT(ErrCoded, err_valid_o |-> err_o.code != L2ErrNone)
  `RHN_COVER(TwoDropsOneCycle, err_both)
  `RHN_COVER(GrantRouted, retry_valid_o && retry_o.opcode == RspPCrdGrant)

endmodule
