`include "rhn_assert.svh"

module rhn_l2_mshr_rx
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // MSHRs
    input l2_mshr_entry_t [L2NumMshrs-1:0] entries_i,
    input l2_mshr_mask_t                   comp_i,
    input l2_mshr_mask_t                   separate_i,

    // responses
    input  logic            rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  rsp_flit_t       rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  l2_mshr_select_t rsp_select_i,
    output logic            rsp_accept_o,
    output l2_mshr_id_t     rsp_id_o,
    output logic            rsp_error_o,
    output logic            rsp_err_valid_o,
    output l2_err_event_t   rsp_err_o,

    // data
    input  logic            dat_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  dat_flit_t       dat_i,
    // verilator lint_on UNUSEDSIGNAL
    input  l2_mshr_select_t dat_select_i,
    output logic            dat_accept_o,
    output l2_mshr_id_t     dat_id_o,
    output logic            dat_error_o,
    output logic            dat_err_valid_o,
    output l2_err_event_t   dat_err_o
);

  typedef enum logic [1:0] {
    PartComp,
    PartData,
    PartSeparate
  } part_e;

  function automatic logic is_read(req_op_e opcode);
    return opcode inside {ReqReadShared, ReqReadUnique, ReqMakeReadUnique};
  endfunction

  function automatic logic is_err(resp_err_e resp_err);
    return resp_err inside {RespErrDerr, RespErrNderr};
  endfunction

  // Resp values listed for each request and completion part
  function automatic logic resp_listed(req_op_e opcode, part_e part, resp_t resp);
    logic listed;
    listed = 1'b0;
    unique case (opcode)
      ReqReadShared: listed = part != PartComp && resp == RespSc;
      ReqReadUnique:
      listed = (part == PartData && resp == RespUdPd) || (part != PartComp && resp == RespUc);
      ReqMakeReadUnique: listed = (part == PartData && resp == RespUdPd) || resp == RespUc;
      default: listed = part == PartComp;
    endcase
    return listed;
  endfunction

  // entry of a one-hot select, as an AND-OR so that each select bit drives only the fields used
  function automatic l2_mshr_entry_t pick_entry(l2_mshr_entry_t [L2NumMshrs-1:0] entries,
                                                l2_mshr_mask_t select);
    l2_mshr_entry_t entry;
    entry = '0;
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      entry = entry | (entries[i] & {$bits(l2_mshr_entry_t) {select[i]}});
    end
    return entry;
  endfunction

  function automatic line_addr_t pick_line(l2_mshr_entry_t [L2NumMshrs-1:0] entries,
                                           l2_mshr_mask_t select);
    line_addr_t line;
    line = '0;
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      line = line | (entries[i].line & {LineAddrWidth{select[i]}});
    end
    return line;
  endfunction

  // control fields and slot from one copy of the select, the line halves from two others
  function automatic l2_mshr_entry_t select_entry(l2_mshr_entry_t [L2NumMshrs-1:0] entries,
                                                  l2_mshr_select_t select);
    l2_mshr_entry_t entry;
    line_addr_t line_low;
    line_addr_t line_high;
    line_addr_t high_mask;
    high_mask = {LineAddrWidth{1'b1}} << (LineAddrWidth / 2);
    entry = pick_entry(entries, select[L2RxSelectControl]);
    line_low = pick_line(entries, select[L2RxSelectLineLow]);
    line_high = pick_line(entries, select[L2RxSelectLineHigh]);
    entry.line = (line_high & high_mask) | (line_low & ~high_mask);
    return entry;
  endfunction

  // response
  l2_mshr_id_t rsp_id;
  // verilator lint_off UNUSEDSIGNAL
  l2_mshr_entry_t rsp_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic rsp_comp;
  logic rsp_separate;
  logic rsp_nothing_yet;
  logic rsp_accept;
  logic rsp_bad_resp;

  assign rsp_id = rsp_i.txn_id[L2MshrIdWidth-1:0];
  assign rsp_entry = select_entry(entries_i, rsp_select_i);
  assign rsp_comp = (comp_i & rsp_select_i[L2RxSelectControl]) != '0;
  assign rsp_separate = (separate_i & rsp_select_i[L2RxSelectControl]) != '0;
  assign rsp_nothing_yet = rsp_entry.beats == '0 && !rsp_entry.resp_valid && !rsp_comp;

  always_comb begin
    rsp_accept   = 1'b0;
    rsp_bad_resp = 1'b0;
    if (rsp_entry.state == L2MshrSent) begin
      unique case (rsp_i.opcode)
        RspComp: begin
          if (is_err(rsp_i.resp_err)) begin
            rsp_accept = rsp_nothing_yet;
          end else begin
            rsp_accept = rsp_nothing_yet && !(rsp_entry.opcode inside {ReqReadShared, ReqReadUnique});
            rsp_bad_resp = !resp_listed(rsp_entry.opcode, PartComp, rsp_i.resp);
          end
        end
        RspRespSepData: begin
          rsp_accept = is_read(rsp_entry.opcode) && !rsp_comp && !rsp_entry.resp_valid &&
              (rsp_separate || rsp_entry.beats == '0);
          rsp_bad_resp = !resp_listed(rsp_entry.opcode, PartSeparate, rsp_i.resp);
        end
        default: rsp_accept = 1'b0;
      endcase
    end
  end

  assign rsp_accept_o = rsp_valid_i && rsp_accept;
  assign rsp_id_o = rsp_id;
  assign rsp_error_o = is_err(rsp_i.resp_err) || rsp_bad_resp;

  always_comb begin
    rsp_err_valid_o = 1'b0;
    rsp_err_o = '0;
    rsp_err_o.node = rsp_i.src_id;
    rsp_err_o.txn_id = rsp_i.txn_id;
    if (rsp_valid_i) begin
      if (rsp_entry.state == L2MshrFree) begin
        rsp_err_valid_o = 1'b1;
        rsp_err_o.code  = L2ErrTxnIdFree;
      end else if (!rsp_accept || (rsp_error_o && !rsp_entry.error)) begin
        rsp_err_valid_o = 1'b1;
        rsp_err_o.slot  = rsp_entry.slot;
        rsp_err_o.line  = rsp_entry.line;
        if (!rsp_accept) begin
          rsp_err_o.code = L2ErrUnexpectedRsp;
        end else if (is_err(rsp_i.resp_err)) begin
          rsp_err_o.code = L2ErrCompletion;
        end else begin
          rsp_err_o.code = L2ErrCompState;
        end
      end
    end
  end

  // data
  // A response accepted in the same cycle for the same MSHR is seen first, so a beat never
  // joins a completion that the response has already ended or made separate.
  l2_mshr_id_t dat_id;
  // verilator lint_off UNUSEDSIGNAL
  l2_mshr_entry_t dat_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic dat_same;
  logic dat_comp;
  logic dat_separate;
  logic dat_resp_valid;
  logic dat_beat_seen;
  logic dat_accept;
  logic dat_bad_resp;

  assign dat_id = dat_i.txn_id[L2MshrIdWidth-1:0];
  assign dat_entry = select_entry(entries_i, dat_select_i);
  assign dat_same = rsp_accept_o && rsp_id == dat_id;
  assign dat_comp = (comp_i & dat_select_i[L2RxSelectControl]) != '0 ||
      (dat_same && rsp_i.opcode == RspComp);
  assign dat_separate = (separate_i & dat_select_i[L2RxSelectControl]) != '0 ||
      (dat_same && rsp_i.opcode == RspRespSepData);
  assign dat_resp_valid = dat_entry.resp_valid || (dat_same && rsp_i.opcode == RspRespSepData);
  assign dat_beat_seen = dat_entry.beats[dat_i.data_id];

  always_comb begin
    dat_accept   = 1'b0;
    dat_bad_resp = 1'b0;
    if (dat_entry.state == L2MshrSent && is_read(
            dat_entry.opcode
        ) && !dat_comp && !dat_beat_seen) begin
      unique case (dat_i.opcode)
        DatCompData: begin
          dat_accept   = !dat_separate && !dat_resp_valid;
          dat_bad_resp = !resp_listed(dat_entry.opcode, PartData, dat_i.resp);
        end
        DatDataSepResp: begin
          dat_accept   = dat_separate || dat_entry.beats == '0;
          dat_bad_resp = !resp_listed(dat_entry.opcode, PartSeparate, dat_i.resp);
        end
        default: dat_accept = 1'b0;
      endcase
    end
  end

  assign dat_accept_o = dat_valid_i && dat_accept;
  assign dat_id_o = dat_id;
  assign dat_error_o = is_err(dat_i.resp_err) || dat_bad_resp;

  always_comb begin
    dat_err_valid_o = 1'b0;
    dat_err_o = '0;
    dat_err_o.node = dat_i.src_id;
    dat_err_o.txn_id = dat_i.txn_id;
    if (dat_valid_i) begin
      if (dat_entry.state == L2MshrFree) begin
        dat_err_valid_o = 1'b1;
        dat_err_o.code  = L2ErrTxnIdFree;
      end else if (!dat_accept || (dat_error_o && !dat_entry.error && !(dat_same && rsp_error_o))) begin
        dat_err_valid_o = 1'b1;
        dat_err_o.slot  = dat_entry.slot;
        dat_err_o.line  = dat_entry.line;
        if (!dat_accept) begin
          dat_err_o.code = L2ErrUnexpectedDat;
        end else if (is_err(dat_i.resp_err)) begin
          dat_err_o.code = L2ErrCompletion;
        end else begin
          dat_err_o.code = L2ErrCompState;
        end
      end
    end
  end

  // checks
  `RHN_ASSERT_KNOWN(RspValidKnown, rsp_valid_i)
  `RHN_ASSERT_KNOWN(DatValidKnown, dat_valid_i)
  `RHN_ASSERT(RspTxnRange, rsp_valid_i |-> rsp_i.txn_id < txn_id_t'(L2NumMshrs))
  `RHN_ASSERT(DatTxnRange, dat_valid_i |-> dat_i.txn_id < txn_id_t'(L2NumMshrs))
  `RHN_ASSERT(RspNotRetry, rsp_valid_i |-> !(rsp_i.opcode inside {RspRetryAck, RspPCrdGrant}))
  `RHN_ASSERT(RspSelectOfTxnId,
              rsp_valid_i |-> rsp_select_i == {L2RxSelectCopies{l2_mshr_mask_t'(1) << rsp_id}})
  `RHN_ASSERT(DatSelectOfTxnId,
              dat_valid_i |-> dat_select_i == {L2RxSelectCopies{l2_mshr_mask_t'(1) << dat_id}})
  `RHN_COVER(SeparateBothInOneCycle, dat_same && dat_accept_o && rsp_i.opcode == RspRespSepData)

endmodule
