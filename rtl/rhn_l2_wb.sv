`include "rhn_assert.svh"

module rhn_l2_wb
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
#(
    parameter node_id_t       ClusterId   = '0,
    parameter l2_home_table_t HomeNodeIds = L2DefaultHomeNodeIds
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // allocation
    output logic         wb_free_valid_o,
    output l2_wb_id_t    wb_free_id_o,
    input  logic         alloc_valid_i,
    input  l2_wb_alloc_t alloc_i,
    input  logic         victim_valid_i,
    input  l2_wb_data_t  victim_i,

    // line compare
    input  logic         lookup_valid_i,
    input  line_addr_t   lookup_line_i,
    output l2_wb_match_t match_o,

    // buffer send pass
    output logic      send_valid_o,
    output l2_wb_id_t send_id_o,
    input  logic      send_ready_i,
    input  logic      release_valid_i,
    input  l2_wb_id_t release_id_i,

    // snoop hits
    input  logic          snooped_valid_i,
    input  l2_wb_id_t     snooped_id_i,
    input  logic          rd_valid_i,
    input  l2_wb_id_t     rd_id_i,
    output l2_line_data_t rd_data_o,

    // fabric
    output logic      txreq_valid_o,
    output req_flit_t txreq_o,
    input  logic      txreq_ready_i,
    output logic      txdat_valid_o,
    output dat_flit_t txdat_o,
    input  logic      txdat_ready_i,
    input  logic      rsp_valid_i,
    // Resp, FwdState and PCrdType mean nothing to a buffer entry
    // verilator lint_off UNUSEDSIGNAL
    input  rsp_flit_t rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // retry place
    input  logic          refused_valid_i,
    input  l2_wb_id_t     refused_id_i,
    input  logic          resend_valid_i,
    input  l2_wb_resend_t resend_i,
    output l2_wb_mask_t   waiting_o,

    // status
    output logic                freed_valid_o,
    output l2_wb_id_t           freed_id_o,
    output logic          [5:0] wb_live_o,
    output logic                err_valid_o,
    output l2_err_event_t       err_o
);

  localparam int unsigned LiveWidth = L2WbIdWidth + 1;
  localparam int unsigned QueueCountWidth = $clog2(L2NumWbEntries + 1);
  localparam int unsigned SourceNew = 0;
  localparam int unsigned SourceResend = 1;
  localparam int unsigned NumSources = 2;

  typedef logic [LiveWidth-1:0] live_count_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;

  // bit i set when any bit at or below i is set, log depth
  function automatic l2_wb_mask_t fill_up(l2_wb_mask_t value);
    l2_wb_mask_t result = value;
    for (int unsigned shift = 1; shift < L2NumWbEntries; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic l2_wb_mask_t lowest_one(l2_wb_mask_t value);
    return value & ~(fill_up(value) << 1);
  endfunction

  function automatic l2_wb_id_t encode(l2_wb_mask_t onehot);
    l2_wb_id_t index = '0;
    for (int unsigned i = 0; i < L2NumWbEntries; i++) begin
      if (onehot[i]) begin
        index = index | l2_wb_id_t'(i);
      end
    end
    return index;
  endfunction

  l2_wb_entry_t entries_q [L2NumWbEntries];
  l2_wb_mask_t  live;
  l2_wb_mask_t  free_mask;
  l2_wb_mask_t  sent_mask;

  always_comb begin
    for (int unsigned i = 0; i < L2NumWbEntries; i++) begin
      live[i] = entries_q[i].state != L2WbFree;
      sent_mask[i] = entries_q[i].state == L2WbSent;
    end
  end

  assign free_mask = ~live;
  assign waiting_o = sent_mask;

  // next free entry
  // Two candidates come from registered state only, and the allocation of this cycle picks one,
  // so the allocation input meets only a 2:1 mux on its way to the register.
  l2_wb_mask_t first_free;
  l2_wb_mask_t second_free;
  logic free_valid_q;
  l2_wb_id_t free_id_q;
  logic take_second;

  assign first_free  = lowest_one(free_mask);
  assign second_free = lowest_one(free_mask & ~first_free);
  assign take_second = alloc_valid_i && alloc_i.wb == encode(first_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_id_q    <= '0;
    end else if (take_second) begin
      free_valid_q <= second_free != '0;
      free_id_q    <= encode(second_free);
    end else begin
      free_valid_q <= first_free != '0;
      free_id_q    <= encode(first_free);
    end
  end

  // an entry freed in this cycle is offered two cycles later
  assign wb_free_valid_o = free_valid_q;
  assign wb_free_id_o = free_id_q;

  // inbound responses
  l2_wb_id_t rsp_id;
  // verilator lint_off UNUSEDSIGNAL
  l2_wb_entry_t rsp_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic rsp_free_entry;
  logic rsp_comp_ok;
  logic rsp_comp_err;
  logic rsp_dbid;
  logic rsp_unexpected;
  logic rsp_frees;
  logic rsp_accept_dbid;

  assign rsp_id = l2_wb_id_t'(rsp_i.txn_id);
  assign rsp_entry = entries_q[rsp_id];
  assign rsp_free_entry = rsp_entry.state == L2WbFree;
  assign rsp_comp_ok = rsp_i.opcode == RspComp && rsp_i.resp_err inside {RespErrOk, RespErrExOk};
  assign rsp_comp_err = rsp_i.opcode == RspComp &&
      rsp_i.resp_err inside {RespErrDerr, RespErrNderr};
  assign rsp_dbid = rsp_i.opcode == RspCompDbidResp;

  always_comb begin
    rsp_frees = 1'b0;
    rsp_accept_dbid = 1'b0;
    rsp_unexpected = 1'b0;
    if (rsp_valid_i && !rsp_free_entry) begin
      if (rsp_entry.state != L2WbSent) begin
        rsp_unexpected = 1'b1;
      end else if (rsp_comp_err) begin
        rsp_frees = 1'b1;
      end else if (rsp_comp_ok && rsp_entry.kind == L2WbEvict) begin
        rsp_frees = 1'b1;
      end else if (rsp_dbid && rsp_entry.kind == L2WbWriteBack) begin
        rsp_accept_dbid = 1'b1;
      end else begin
        rsp_unexpected = 1'b1;
      end
    end
  end

  // error events
  l2_err_event_t err_d;
  logic err_valid_q;
  l2_err_event_t err_q;

  always_comb begin
    err_d        = '0;
    err_d.code   = L2ErrNone;
    err_d.node   = rsp_i.src_id;
    err_d.txn_id = rsp_i.txn_id;
    if (rsp_valid_i && rsp_free_entry) begin
      err_d.code = L2ErrTxnIdFree;
    end else if (rsp_unexpected) begin
      err_d.code = L2ErrUnexpectedRsp;
      err_d.line = rsp_entry.line;
    end else if (rsp_frees && rsp_comp_err) begin
      err_d.code = L2ErrCopyBack;
      err_d.line = rsp_entry.line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= err_d.code != L2ErrNone;
      err_q       <= err_d;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // free reports
  // A Comp that frees an entry is reported at once. The last CopyBackWrData beat of the same
  // cycle waits one cycle, and no other line starts while it waits, so one report slot suffices.
  logic data_done_valid;
  l2_wb_id_t data_done_id;
  logic done_pending_q;
  l2_wb_id_t done_pending_id_q;
  logic free_event;
  l2_wb_id_t free_event_id;
  logic freed_valid_q;
  l2_wb_id_t freed_id_q;

  always_comb begin
    free_event = 1'b0;
    free_event_id = rsp_id;
    if (rsp_frees) begin
      free_event = 1'b1;
    end else if (done_pending_q) begin
      free_event = 1'b1;
      free_event_id = done_pending_id_q;
    end else if (data_done_valid) begin
      free_event = 1'b1;
      free_event_id = data_done_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pending_q    <= 1'b0;
      done_pending_id_q <= '0;
      freed_valid_q     <= 1'b0;
      freed_id_q        <= '0;
    end else begin
      if (data_done_valid && rsp_frees) begin
        done_pending_q    <= 1'b1;
        done_pending_id_q <= data_done_id;
      end else if (done_pending_q && !rsp_frees) begin
        done_pending_q <= 1'b0;
      end
      freed_valid_q <= free_event;
      freed_id_q    <= free_event_id;
    end
  end

  assign freed_valid_o = freed_valid_q;
  assign freed_id_o = freed_id_q;

  // request queues, one for first sends and one for resends
  logic new_ready;
  logic new_head_valid;
  l2_wb_id_t new_head;
  logic resend_ready;
  logic resend_head_valid;
  l2_wb_id_t resend_head;
  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0] source_grant;
  logic [$clog2(NumSources)-1:0] source_index;
  logic source_any;
  logic req_load;
  logic req_leaving;
  logic req_valid_q;
  l2_wb_id_t req_id_q;
  req_flit_t req_q;
  l2_wb_id_t req_next_id;
  // verilator lint_off UNUSEDSIGNAL
  l2_wb_entry_t req_next;
  // verilator lint_on UNUSEDSIGNAL
  queue_count_t new_count;
  queue_count_t resend_count;

  rhn_fifo #(
      .T    (l2_wb_id_t),
      .Depth(L2NumWbEntries)
  ) u_new_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc_valid_i),
      .push_data_i (alloc_i.wb),
      .push_ready_o(new_ready),
      .pop_valid_o (new_head_valid),
      .pop_data_o  (new_head),
      .pop_ready_i (req_load && source_grant[SourceNew]),
      .count_o     (new_count)
  );

  rhn_fifo #(
      .T    (l2_wb_id_t),
      .Depth(L2NumWbEntries)
  ) u_resend_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(resend_valid_i),
      .push_data_i (resend_i.wb),
      .push_ready_o(resend_ready),
      .pop_valid_o (resend_head_valid),
      .pop_data_o  (resend_head),
      .pop_ready_i (req_load && source_grant[SourceResend]),
      .count_o     (resend_count)
  );

  assign source_valid[SourceNew] = new_head_valid;
  assign source_valid[SourceResend] = resend_head_valid;

  rhn_rr_arbiter #(
      .N(NumSources)
  ) u_source_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (source_valid),
      .advance_i  (req_load),
      .grant_o    (source_grant),
      .grant_idx_o(source_index),
      .valid_o    (source_any)
  );

  assign req_leaving = req_valid_q && txreq_ready_i;
  assign req_load = source_any && (!req_valid_q || txreq_ready_i);
  assign req_next_id = source_grant[SourceResend] ? resend_head : new_head;
  assign req_next = entries_q[req_next_id];

  // request flit
  req_flit_t req_d;

  always_comb begin
    req_d              = '0;
    req_d.tgt_id       = HomeNodeIds[l2_home_of(req_next.line)];
    req_d.src_id       = ClusterId;
    req_d.txn_id       = l2_txn_id('{wb: 1'b1, index: l2_mshr_id_t'(req_next_id)});
    req_d.opcode       = req_next.kind == L2WbWriteBack ? ReqWriteBackFull : ReqEvict;
    req_d.addr         = {req_next.line, LineOffsetWidth'(0)};
    req_d.order        = OrderNone;
    req_d.allow_retry  = req_next.allow_retry;
    req_d.p_crd_type   = req_next.p_crd_type;
    req_d.exp_comp_ack = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_id_q    <= '0;
      req_q       <= '0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
      req_id_q    <= req_next_id;
      req_q       <= req_d;
    end else if (req_leaving) begin
      req_valid_q <= 1'b0;
    end
  end

  assign txreq_valid_o = req_valid_q;
  assign txreq_o = req_q;

  // send passes, in CompDBIDResp order
  logic send_queue_ready;
  // verilator lint_off UNUSEDSIGNAL
  queue_count_t send_count;
  // verilator lint_on UNUSEDSIGNAL

  rhn_fifo #(
      .T    (l2_wb_id_t),
      .Depth(L2NumWbEntries)
  ) u_send_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rsp_accept_dbid),
      .push_data_i (rsp_id),
      .push_ready_o(send_queue_ready),
      .pop_valid_o (send_valid_o),
      .pop_data_o  (send_id_o),
      .pop_ready_i (send_ready_i),
      .count_o     (send_count)
  );

  // release, with the Resp fixed in order with the snoop passes
  // verilator lint_off UNUSEDSIGNAL
  l2_wb_entry_t release_entry;
  // verilator lint_on UNUSEDSIGNAL
  resp_t release_resp;
  logic data_idle;

  assign release_entry = entries_q[release_id_i];
  assign release_resp = release_entry.snooped ? RespI : release_entry.from_sd ? RespSdPd : RespUdPd;

  rhn_l2_wb_data #(
      .ClusterId(ClusterId)
  ) u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .victim_valid_i (victim_valid_i),
      .victim_i       (victim_i),
      .rd_valid_i     (rd_valid_i),
      .rd_id_i        (rd_id_i),
      .rd_data_o      (rd_data_o),
      .release_valid_i(release_valid_i),
      .release_id_i   (release_id_i),
      .release_resp_i (release_resp),
      .release_tgt_i  (release_entry.data_tgt),
      .release_dbid_i (release_entry.dbid),
      .start_hold_i   (done_pending_q),
      .txdat_valid_o  (txdat_valid_o),
      .txdat_o        (txdat_o),
      .txdat_ready_i  (txdat_ready_i),
      .done_valid_o   (data_done_valid),
      .done_id_o      (data_done_id),
      .idle_o         (data_idle)
  );

  // entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < L2NumWbEntries; i++) begin
        entries_q[i] <= '0;
      end
    end else begin
      if (alloc_valid_i) begin
        entries_q[alloc_i.wb] <= '{
            state: L2WbQueued,
            kind: alloc_i.kind,
            line: alloc_i.line,
            from_sd: alloc_i.from_sd,
            snooped: 1'b0,
            allow_retry: 1'b1,
            p_crd_type: PCrdCluster,
            data_tgt: '0,
            dbid: '0
        };
      end
      if (req_leaving) begin
        entries_q[req_id_q].state <= L2WbSent;
      end
      if (refused_valid_i && entries_q[refused_id_i].state == L2WbSent) begin
        entries_q[refused_id_i].state <= L2WbRefused;
      end
      if (resend_valid_i) begin
        entries_q[resend_i.wb].state       <= L2WbQueued;
        entries_q[resend_i.wb].allow_retry <= 1'b0;
        entries_q[resend_i.wb].p_crd_type  <= resend_i.p_crd_type;
      end
      if (rsp_accept_dbid) begin
        entries_q[rsp_id].state    <= L2WbData;
        entries_q[rsp_id].data_tgt <= rsp_i.src_id;
        entries_q[rsp_id].dbid     <= rsp_i.dbid;
      end
      if (snooped_valid_i) begin
        entries_q[snooped_id_i].snooped <= 1'b1;
      end
      if (free_event) begin
        entries_q[free_event_id].state <= L2WbFree;
      end
    end
  end

  // line compare, P1 to P2
  l2_wb_mask_t  line_hit;
  l2_wb_mask_t  kind_mask;
  l2_wb_mask_t  snooped_mask;
  l2_wb_match_t match_q;

  always_comb begin
    for (int unsigned i = 0; i < L2NumWbEntries; i++) begin
      line_hit[i] = live[i] && entries_q[i].line == lookup_line_i;
      kind_mask[i] = entries_q[i].kind == L2WbWriteBack;
      snooped_mask[i] = entries_q[i].snooped;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q.hit     <= lookup_valid_i && line_hit != '0;
      match_q.wb      <= encode(line_hit);
      match_q.kind    <= l2_wb_kind_e'((line_hit & kind_mask) != '0);
      match_q.snooped <= (line_hit & snooped_mask) != '0;
    end
  end

  assign match_o = match_q;

  // live count
  live_count_t live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (alloc_valid_i && !free_event) begin
      live_q <= live_q + 1'b1;
    end else if (free_event && !alloc_valid_i) begin
      live_q <= live_q - 1'b1;
    end
  end

  assign wb_live_o = live_q;

  // checks
`ifdef RHN_ASSERTIONS_ON
  logic [LiveWidth-1:0] live_popcount;

  always_comb begin
    live_popcount = '0;
    for (int unsigned i = 0; i < L2NumWbEntries; i++) begin
      live_popcount = live_popcount + LiveWidth'(live[i]);
    end
  end

  `RHN_ASSERT(LiveCountAgrees, live_popcount == live_q)
  `RHN_ASSERT_ONEHOT0(OneEntryPerLine, line_hit)
  `RHN_ASSERT(AllocOffered, alloc_valid_i |-> free_valid_q && alloc_i.wb == free_id_q)
  `RHN_ASSERT(AllocFree, alloc_valid_i |-> entries_q[alloc_i.wb].state == L2WbFree)
  `RHN_ASSERT(OfferFree, wb_free_valid_o |-> entries_q[wb_free_id_o].state == L2WbFree)
  `RHN_ASSERT(
      VictimWriteBack,
      victim_valid_i |-> entries_q[victim_i.wb].kind == L2WbWriteBack && entries_q[victim_i.wb].state != L2WbFree)
  `RHN_ASSERT(VictimBeforeSend, victim_valid_i |-> entries_q[victim_i.wb].state != L2WbData)
  `RHN_ASSERT(ResendOfSent,
              resend_valid_i |-> entries_q[resend_i.wb].state inside {L2WbSent, L2WbRefused})
  `RHN_ASSERT(RefusedWhileSent, refused_valid_i |-> entries_q[refused_id_i].state == L2WbSent)
  `RHN_ASSERT(ReleaseAfterDbid, release_valid_i |-> entries_q[release_id_i].state == L2WbData)
  `RHN_ASSERT(
      SnoopedWriteBack,
      snooped_valid_i |-> entries_q[snooped_id_i].kind == L2WbWriteBack && entries_q[snooped_id_i].state != L2WbFree && !entries_q[snooped_id_i].snooped)
  `RHN_ASSERT(
      ReadWriteBack,
      rd_valid_i |-> entries_q[rd_id_i].kind == L2WbWriteBack && entries_q[rd_id_i].state != L2WbFree)
  `RHN_ASSERT(
      RspInRange,
      rsp_valid_i |-> rsp_i.txn_id >= txn_id_t'(L2WbTxnIdBase) && rsp_i.txn_id < txn_id_t'(L2WbTxnIdBase + L2NumWbEntries))
  `RHN_ASSERT(RspNotRetry, rsp_valid_i |-> rsp_i.opcode != RspRetryAck)
  `RHN_ASSERT(NewQueueRoom, alloc_valid_i |-> new_ready)
  `RHN_ASSERT(ResendQueueRoom, resend_valid_i |-> resend_ready)
  `RHN_ASSERT(SendQueueRoom, rsp_accept_dbid |-> send_queue_ready)
  `RHN_ASSERT(QueuedEntriesBound, 32'(new_count) + 32'(resend_count) <= 32'(live_q))
  `RHN_ASSERT(SendPassOfData, send_valid_o |-> entries_q[send_id_o].state == L2WbData)
  `RHN_ASSERT(DataDoneLive, data_done_valid |-> entries_q[data_done_id].state == L2WbData)
  `RHN_ASSERT(NoDoneWhilePending, !(data_done_valid && done_pending_q))
  `RHN_ASSERT(FreedWasLive, free_event |-> entries_q[free_event_id].state != L2WbFree)
  `RHN_ASSERT(PendingClears, done_pending_q && !rsp_frees |=> !done_pending_q || data_done_valid)
  `RHN_ASSERT(FreedNowFree, freed_valid_o |-> entries_q[freed_id_o].state == L2WbFree)
  `RHN_ASSERT(IdleWhenEmpty, live_q == '0 |-> data_idle && !txreq_valid_o && !send_valid_o)
  `RHN_ASSERT(ReqSourceIndex, req_load |-> source_grant[source_index])
  `RHN_ASSERT_STABLE_HANDSHAKE(TxreqHold, txreq_valid_o, txreq_ready_i, txreq_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(SendHold, send_valid_o, send_ready_i, send_id_o)
  `RHN_ASSERT(QueuedWhileHeld, req_valid_q |-> entries_q[req_id_q].state == L2WbQueued)
  `RHN_ASSERT_KNOWN(AllocValidKnown, alloc_valid_i)
  `RHN_ASSERT_KNOWN(RspValidKnown, rsp_valid_i)
  `RHN_ASSERT_KNOWN(ResendValidKnown, resend_valid_i)
  `RHN_ASSERT_KNOWN(TxreqValidKnown, txreq_valid_o)
  `RHN_COVER(AllEntriesLive, live_q == live_count_t'(L2NumWbEntries))
  `RHN_COVER(FreeReportDeferred, data_done_valid && rsp_frees)
  `RHN_COVER(EntryRefused, refused_valid_i)
`endif

endmodule
