`include "rhn_assert.svh"

module rhn_l2_mshr
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
#(
    parameter int unsigned NumSets = L2NumSets,
    parameter node_id_t ClusterId = '0,
    parameter l2_home_table_t HomeNodeIds = L2DefaultHomeNodeIds
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // allocation
    output logic           mshr_free_valid_o,
    output l2_mshr_id_t    mshr_free_id_o,
    input  logic           alloc_valid_i,
    input  l2_mshr_alloc_t alloc_i,

    // line compare
    input  logic           lookup_valid_i,
    input  line_addr_t     lookup_line_i,
    output l2_mshr_match_t match_o,

    // fill pass
    output logic          fill_valid_o,
    output l2_fill_t      fill_o,
    input  logic          fill_ready_i,
    input  logic          fill_rd_valid_i,
    input  l2_mshr_id_t   fill_rd_id_i,
    output l2_line_data_t fill_rd_data_o,
    input  logic          fill_done_valid_i,
    input  l2_mshr_id_t   fill_done_id_i,

    // fabric
    output logic            txreq_valid_o,
    output req_flit_t       txreq_o,
    input  logic            txreq_ready_i,
    output logic            txrsp_valid_o,
    output rsp_flit_t       txrsp_o,
    input  logic            txrsp_ready_i,
    input  logic            rsp_valid_i,
    input  rsp_flit_t       rsp_i,
    input  l2_mshr_select_t rsp_select_i,
    input  logic            retry_valid_i,
    input  rsp_flit_t       retry_i,
    input  logic            dat_valid_i,
    input  dat_flit_t       dat_i,
    input  l2_mshr_select_t dat_select_i,

    // writeback buffer
    input  logic          wb_alloc_valid_i,
    input  l2_wb_alloc_t  wb_alloc_i,
    input  l2_wb_mask_t   wb_waiting_i,
    output logic          wb_refused_valid_o,
    output l2_wb_id_t     wb_refused_id_o,
    output logic          wb_resend_valid_o,
    output l2_wb_resend_t wb_resend_o,

    // status
    output logic                            freed_valid_o,
    output l2_mshr_id_t                     freed_id_o,
    output logic          [L2MshrIdWidth:0] mshrs_live_o,
    output logic                            err_valid_o,
    output l2_err_event_t                   err_o
);

  localparam int unsigned SetBits = $clog2(NumSets);
  localparam int unsigned BeatWidth = L2LineDataWidth / BeatsPerLine;
  localparam int unsigned NumErrSources = 3;
  localparam logic [BeatsPerLine-1:0] AllBeats = '1;

  typedef logic [SetBits-1:0] set_t;

  function automatic logic is_read(req_op_e opcode);
    return opcode inside {ReqReadShared, ReqReadUnique, ReqMakeReadUnique};
  endfunction

  function automatic l2_state_e fill_state(req_op_e opcode);
    unique case (opcode)
      ReqReadShared: return L2StateSc;
      ReqReadUnique, ReqMakeReadUnique: return L2StateUd;
      default: return L2StateI;
    endcase
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic set_t set_of(line_addr_t line);
    return line[SetBits-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic l2_mshr_mask_t lowest_one(l2_mshr_mask_t value);
    return value & (~value + 1'b1);
  endfunction

  function automatic l2_mshr_id_t encode(l2_mshr_mask_t one_hot);
    l2_mshr_id_t index;
    index = '0;
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      if (one_hot[i]) begin
        index = index | l2_mshr_id_t'(i);
      end
    end
    return index;
  endfunction

  function automatic l2_mshr_mask_t free_states(l2_mshr_entry_t [L2NumMshrs-1:0] entries);
    l2_mshr_mask_t mask;
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      mask[i] = entries[i].state == L2MshrFree;
    end
    return mask;
  endfunction

  // entries
  // each reader below takes a few fields of one entry
  // verilator lint_off UNUSEDSIGNAL
  l2_mshr_entry_t issue_entry;
  l2_mshr_entry_t fill_entry;
  l2_mshr_entry_t release_entry;
  // verilator lint_on UNUSEDSIGNAL
  l2_mshr_entry_t [L2NumMshrs-1:0] entry_q;
  l2_mshr_entry_t [L2NumMshrs-1:0] entry_d;
  l2_mshr_mask_t partial_q;
  l2_mshr_mask_t partial_d;
  l2_mshr_mask_t comp_q;
  l2_mshr_mask_t comp_d;
  l2_mshr_mask_t separate_q;
  l2_mshr_mask_t separate_d;
  l2_mshr_mask_t issue_picked_q;
  l2_mshr_mask_t issue_picked_d;
  l2_mshr_mask_t fill_picked_q;
  l2_mshr_mask_t fill_picked_d;
  l2_mshr_mask_t free_mask;
  l2_mshr_mask_t open_mask;

  // inbound checks
  logic rsp_accept;
  l2_mshr_id_t rsp_id;
  logic rsp_error;
  logic dat_accept;
  l2_mshr_id_t dat_id;
  logic dat_error;
  logic [NumErrSources-1:0] err_new_valid;
  l2_err_event_t [NumErrSources-1:0] err_new;

  rhn_l2_mshr_rx u_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entries_i      (entry_q),
      .comp_i         (comp_q),
      .separate_i     (separate_q),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_i          (rsp_i),
      .rsp_select_i   (rsp_select_i),
      .rsp_accept_o   (rsp_accept),
      .rsp_id_o       (rsp_id),
      .rsp_error_o    (rsp_error),
      .rsp_err_valid_o(err_new_valid[0]),
      .rsp_err_o      (err_new[0]),
      .dat_valid_i    (dat_valid_i),
      .dat_i          (dat_i),
      .dat_select_i   (dat_select_i),
      .dat_accept_o   (dat_accept),
      .dat_id_o       (dat_id),
      .dat_error_o    (dat_error),
      .dat_err_valid_o(err_new_valid[1]),
      .dat_err_o      (err_new[1])
  );

  // retry place
  logic mshr_ack_valid;
  l2_mshr_id_t mshr_ack_id;
  logic mshr_ack_resend;
  p_crd_type_e mshr_ack_p_crd_type;
  logic mshr_grant_valid;
  l2_mshr_id_t mshr_grant_id;

  // A RetryAck is open only while nothing of the completion has arrived, this cycle included.
  always_comb begin
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      open_mask[i] = entry_q[i].state == L2MshrSent && entry_q[i].beats == '0 &&
          !entry_q[i].resp_valid && !comp_q[i];
    end
    if (rsp_accept) begin
      open_mask[rsp_id] = 1'b0;
    end
    if (dat_accept) begin
      open_mask[dat_id] = 1'b0;
    end
  end

  rhn_l2_mshr_retry #(
      .HomeNodeIds(HomeNodeIds)
  ) u_retry (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .retry_valid_i        (retry_valid_i),
      .retry_i              (retry_i),
      .entries_i            (entry_q),
      .open_i               (open_mask),
      .mshr_ack_valid_o     (mshr_ack_valid),
      .mshr_ack_id_o        (mshr_ack_id),
      .mshr_ack_resend_o    (mshr_ack_resend),
      .mshr_ack_p_crd_type_o(mshr_ack_p_crd_type),
      .mshr_grant_valid_o   (mshr_grant_valid),
      .mshr_grant_id_o      (mshr_grant_id),
      .wb_alloc_valid_i     (wb_alloc_valid_i),
      .wb_alloc_i           (wb_alloc_i),
      .wb_waiting_i         (wb_waiting_i),
      .wb_refused_valid_o   (wb_refused_valid_o),
      .wb_refused_id_o      (wb_refused_id_o),
      .wb_resend_valid_o    (wb_resend_valid_o),
      .wb_resend_o          (wb_resend_o),
      .err_valid_o          (err_new_valid[2]),
      .err_o                (err_new[2])
  );

  // request issue
  // A request allocated while no other waits is offered in its allocation cycle, so its flit
  // goes from P3 straight into the link's port register. One that is not taken then waits in
  // the issue register like any other.
  l2_mshr_mask_t issue_request;
  l2_mshr_mask_t issue_grant;
  l2_mshr_id_t issue_id;
  logic issue_any;
  logic issue_load;
  logic issue_fire;
  logic bypass_valid;
  logic bypass_fire;
  logic alloc_load;
  logic txreq_valid_q;
  l2_mshr_id_t txreq_id_q;
  req_flit_t txreq_q;
  req_flit_t issue_flit;
  req_flit_t alloc_flit;

  always_comb begin
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      issue_request[i] = entry_q[i].state == L2MshrQueued && !issue_picked_q[i];
    end
  end

  rhn_rr_arbiter #(
      .N(L2NumMshrs)
  ) u_issue_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (issue_request),
      .advance_i  (issue_load),
      .grant_o    (issue_grant),
      .grant_idx_o(issue_id),
      .valid_o    (issue_any)
  );

  assign issue_fire = txreq_valid_q && txreq_ready_i;
  assign issue_load = issue_any && (!txreq_valid_q || txreq_ready_i);
  assign bypass_valid = alloc_valid_i && !txreq_valid_q && !issue_any;
  assign bypass_fire = bypass_valid && txreq_ready_i;
  assign alloc_load   = alloc_valid_i && !issue_any && (txreq_valid_q ? txreq_ready_i : !txreq_ready_i);
  assign issue_entry = entry_q[issue_id];

  always_comb begin
    issue_flit = '0;
    issue_flit.tgt_id = HomeNodeIds[l2_home_of(issue_entry.line)];
    issue_flit.src_id = ClusterId;
    issue_flit.txn_id = txn_id_t'(issue_id);
    issue_flit.opcode = issue_entry.opcode;
    issue_flit.addr = {issue_entry.line, LineOffsetWidth'(0)};
    issue_flit.order = OrderNone;
    issue_flit.allow_retry = issue_entry.allow_retry;
    issue_flit.p_crd_type = issue_entry.p_crd_type;
    issue_flit.exp_comp_ack = is_read(issue_entry.opcode);
  end

  always_comb begin
    alloc_flit = '0;
    alloc_flit.tgt_id = HomeNodeIds[l2_home_of(alloc_i.line)];
    alloc_flit.src_id = ClusterId;
    alloc_flit.txn_id = txn_id_t'(alloc_i.mshr);
    alloc_flit.opcode = alloc_i.opcode;
    alloc_flit.addr = {alloc_i.line, LineOffsetWidth'(0)};
    alloc_flit.order = OrderNone;
    alloc_flit.allow_retry = 1'b1;
    alloc_flit.p_crd_type = PCrdCluster;
    alloc_flit.exp_comp_ack = is_read(alloc_i.opcode);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txreq_valid_q <= 1'b0;
      txreq_id_q <= '0;
      txreq_q <= '0;
    end else if (issue_load) begin
      txreq_valid_q <= 1'b1;
      txreq_id_q <= issue_id;
      txreq_q <= issue_flit;
    end else if (alloc_load) begin
      txreq_valid_q <= 1'b1;
      txreq_id_q <= alloc_i.mshr;
      txreq_q <= alloc_flit;
    end else if (issue_fire) begin
      txreq_valid_q <= 1'b0;
    end
  end

  assign txreq_valid_o = txreq_valid_q || bypass_valid;
  assign txreq_o = txreq_valid_q ? txreq_q : alloc_flit;

  // fill pass requests
  // An MSHR whose completion becomes whole while no other fill waits loads the fill register
  // in that cycle, one cycle ahead of the arbiter.
  l2_mshr_mask_t fill_request;
  l2_mshr_mask_t fill_grant;
  l2_mshr_mask_t complete_now;
  l2_mshr_id_t fill_id;
  l2_mshr_id_t fill_bypass_id;
  logic fill_any;
  logic fill_room;
  logic fill_load;
  logic fill_bypass;
  logic fill_valid_q;
  l2_fill_t fill_q;
  l2_fill_t fill_next;

  // verilator lint_off UNUSEDSIGNAL
  function automatic l2_fill_t make_fill(l2_mshr_id_t id, l2_mshr_entry_t entry, logic partial);
    return
    '{
        mshr: id,
        opcode: entry.opcode,
        line: entry.line,
        way_valid: entry.way_valid,
        way: entry.way,
        slot: entry.slot,
        op: entry.op,
        partial: partial,
        data_valid: entry.beats == AllBeats && !entry.error,
        state: entry.error ? L2StateI : fill_state(entry.opcode),
        error: entry.error
    }
    ;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      fill_request[i] = entry_q[i].state == L2MshrComplete && !fill_picked_q[i];
    end
  end

  rhn_rr_arbiter #(
      .N(L2NumMshrs)
  ) u_fill_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fill_request),
      .advance_i  (fill_load),
      .grant_o    (fill_grant),
      .grant_idx_o(fill_id),
      .valid_o    (fill_any)
  );

  assign fill_room = !fill_valid_q || fill_ready_i;
  assign fill_load = fill_any && fill_room;
  assign fill_entry = entry_q[fill_id];
  assign fill_bypass_id = (dat_accept && complete_now[dat_id]) ? dat_id : rsp_id;
  assign fill_bypass = !fill_any && fill_room &&
      ((dat_accept && complete_now[dat_id]) || (rsp_accept && complete_now[rsp_id]));

  always_comb begin
    if (fill_any) begin
      fill_next = make_fill(fill_id, fill_entry, partial_q[fill_id]);
    end else begin
      fill_next = make_fill(fill_bypass_id, entry_d[fill_bypass_id], partial_q[fill_bypass_id]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_q <= '0;
    end else if (fill_room) begin
      fill_valid_q <= fill_any || fill_bypass;
      if (fill_any || fill_bypass) begin
        fill_q <= fill_next;
      end
    end
  end

  assign fill_valid_o = fill_valid_q;
  assign fill_o = fill_q;

  // CompAck and release, in fill order
  // Every fill passes through this queue, so that MSHRs are freed one a cycle and never
  // before the P4 read of their fill row.
  logic release_valid;
  l2_mshr_id_t release_id;
  logic release_pop;
  logic release_push_ready;
  logic [L2MshrIdWidth:0] release_count;
  logic release_ack;

  rhn_fifo #(
      .T    (l2_mshr_id_t),
      .Depth(L2NumMshrs)
  ) u_release (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fill_done_valid_i),
      .push_data_i (fill_done_id_i),
      .push_ready_o(release_push_ready),
      .pop_valid_o (release_valid),
      .pop_data_o  (release_id),
      .pop_ready_i (release_pop),
      .count_o     (release_count)
  );

  assign release_entry = entry_q[release_id];
  assign release_ack   = is_read(release_entry.opcode);
  assign release_pop   = release_valid && (!release_ack || txrsp_ready_i);

  always_comb begin
    txrsp_o = '0;
    txrsp_o.tgt_id = release_entry.ack_tgt;
    txrsp_o.src_id = ClusterId;
    txrsp_o.txn_id = release_entry.dbid;
    txrsp_o.opcode = RspCompAck;
    txrsp_o.resp_err = RespErrOk;
  end

  assign txrsp_valid_o = release_valid && release_ack;
  assign freed_valid_o = release_pop;
  assign freed_id_o = release_id;

  // entry updates
  always_comb begin
    entry_d = entry_q;
    partial_d = partial_q;
    comp_d = comp_q;
    separate_d = separate_q;
    issue_picked_d = issue_picked_q;
    fill_picked_d = fill_picked_q;

    // sent
    if (issue_load) begin
      issue_picked_d[issue_id] = 1'b1;
    end
    if (issue_fire) begin
      issue_picked_d[txreq_id_q] = 1'b0;
      entry_d[txreq_id_q].state  = L2MshrSent;
    end

    // completion parts
    if (rsp_accept) begin
      entry_d[rsp_id].error = entry_q[rsp_id].error || rsp_error;
      if (rsp_i.opcode == RspRespSepData) begin
        entry_d[rsp_id].resp_valid = 1'b1;
        separate_d[rsp_id] = 1'b1;
      end else begin
        comp_d[rsp_id] = 1'b1;
      end
      entry_d[rsp_id].resp = rsp_i.resp;
      entry_d[rsp_id].ack_tgt = rsp_i.src_id;
      entry_d[rsp_id].dbid = rsp_i.dbid;
    end
    if (dat_accept) begin
      entry_d[dat_id].beats[dat_i.data_id] = 1'b1;
      entry_d[dat_id].error = entry_d[dat_id].error || dat_error;
      if (dat_i.opcode == DatDataSepResp) begin
        separate_d[dat_id] = 1'b1;
      end else begin
        entry_d[dat_id].resp = dat_i.resp;
        entry_d[dat_id].ack_tgt = dat_i.home_nid;
        entry_d[dat_id].dbid = dat_i.dbid;
      end
    end
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      complete_now[i] = entry_q[i].state == L2MshrSent && (comp_d[i] ||
          (entry_d[i].beats == AllBeats && (!separate_d[i] || entry_d[i].resp_valid)));
      if (complete_now[i]) begin
        entry_d[i].state = L2MshrComplete;
      end
    end

    // retry
    if (mshr_ack_valid) begin
      entry_d[mshr_ack_id].state = mshr_ack_resend ? L2MshrQueued : L2MshrRefused;
      entry_d[mshr_ack_id].allow_retry = 1'b0;
      entry_d[mshr_ack_id].p_crd_type = mshr_ack_p_crd_type;
    end
    if (mshr_grant_valid) begin
      entry_d[mshr_grant_id].state = L2MshrQueued;
    end

    // fill pass and release
    if (fill_load) begin
      fill_picked_d[fill_id] = 1'b1;
    end
    if (fill_bypass) begin
      fill_picked_d[fill_bypass_id] = 1'b1;
    end
    if (fill_done_valid_i) begin
      entry_d[fill_done_id_i].state = L2MshrAck;
    end
    if (release_pop) begin
      entry_d[release_id].state = L2MshrFree;
    end

    // allocation
    if (alloc_valid_i) begin
      entry_d[alloc_i.mshr] = '{
          state: L2MshrQueued,
          opcode: alloc_i.opcode,
          line: alloc_i.line,
          way_valid: alloc_i.way_valid,
          way: alloc_i.way,
          slot: alloc_i.slot,
          op: alloc_i.op,
          allow_retry: 1'b1,
          p_crd_type: PCrdCluster,
          resp_valid: 1'b0,
          beats: '0,
          resp: RespI,
          error: 1'b0,
          unexpected: 1'b0,
          ack_tgt: '0,
          dbid: '0
      };
      partial_d[alloc_i.mshr] = alloc_i.partial;
      comp_d[alloc_i.mshr] = 1'b0;
      separate_d[alloc_i.mshr] = 1'b0;
      issue_picked_d[alloc_i.mshr] = alloc_load;
      fill_picked_d[alloc_i.mshr] = 1'b0;
      if (bypass_fire) begin
        entry_d[alloc_i.mshr].state = L2MshrSent;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      partial_q <= '0;
      comp_q <= '0;
      separate_q <= '0;
      issue_picked_q <= '0;
      fill_picked_q <= '0;
    end else begin
      entry_q <= entry_d;
      partial_q <= partial_d;
      comp_q <= comp_d;
      separate_q <= separate_d;
      issue_picked_q <= issue_picked_d;
      fill_picked_q <= fill_picked_d;
    end
  end

  // free MSHR and live count, registered for the P3 decision
  l2_mshr_mask_t free_next;
  logic free_valid_q;
  l2_mshr_id_t free_id_q;
  logic [L2MshrIdWidth:0] live_q;

  // only allocation and release change the free set, so the decode stays off the entry logic
  always_comb begin
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      free_mask[i] = entry_q[i].state == L2MshrFree;
    end
    free_next = free_mask;
    if (alloc_valid_i) begin
      free_next[alloc_i.mshr] = 1'b0;
    end
    if (release_pop) begin
      free_next[release_id] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_id_q <= '0;
      live_q <= '0;
    end else begin
      free_valid_q <= free_next != '0;
      free_id_q <= encode(lowest_one(free_next));
      live_q <= live_q + (L2MshrIdWidth + 1)'(alloc_valid_i) - (L2MshrIdWidth + 1)'(release_pop);
    end
  end

  assign mshr_free_valid_o = free_valid_q;
  assign mshr_free_id_o = free_id_q;
  assign mshrs_live_o = live_q;

  // line compare, P1 to P2
  l2_mshr_mask_t  line_hit;
  l2_way_mask_t   held_ways;
  l2_mshr_match_t match_q;

  always_comb begin
    held_ways = '0;
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      line_hit[i] = !free_mask[i] && entry_q[i].line == lookup_line_i;
      if (!free_mask[i] && entry_q[i].way_valid && set_of(
              entry_q[i].line
          ) == set_of(
              lookup_line_i
          )) begin
        held_ways[entry_q[i].way] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else if (lookup_valid_i) begin
      match_q.hit <= line_hit != '0;
      match_q.mshr <= encode(line_hit);
      match_q.held_ways <= held_ways;
    end
  end

  assign match_o = match_q;

  // fill buffer
  logic [L2LineDataWidth-1:0] fill_wr_mask;

  assign fill_wr_mask = dat_i.data_id == 1'b1 ? {{BeatWidth{1'b1}}, {BeatWidth{1'b0}}} :
      {{BeatWidth{1'b0}}, {BeatWidth{1'b1}}};

  rhn_ram_1r1w #(
      .Depth(L2NumMshrs),
      .Width(L2LineDataWidth)
  ) u_fill_buffer (
      .clk_i    (clk_i),
      .wr_en_i  (dat_accept),
      .wr_addr_i(dat_id),
      .wr_data_i({BeatsPerLine{dat_i.data}}),
      .wr_mask_i(fill_wr_mask),
      .rd_en_i  (fill_rd_valid_i),
      .rd_addr_i(fill_rd_id_i),
      .rd_data_o(fill_rd_data_o)
  );

  // error events, one a cycle
  // A channel whose previous event still waits drops the new one, which the error log
  // would only count as overflow.
  logic [NumErrSources-1:0] err_pending_q;
  l2_err_event_t [NumErrSources-1:0] err_pending_event_q;
  logic [NumErrSources-1:0] err_out;

  always_comb begin
    err_out = '0;
    for (int unsigned c = 0; c < NumErrSources; c++) begin
      if (err_pending_q[c] && err_out == '0) begin
        err_out[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pending_q <= '0;
      err_pending_event_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumErrSources; c++) begin
        if (!err_pending_q[c] || err_out[c]) begin
          err_pending_q[c] <= err_new_valid[c];
          if (err_new_valid[c]) begin
            err_pending_event_q[c] <= err_new[c];
          end
        end
      end
    end
  end

  always_comb begin
    err_o = '0;
    for (int unsigned c = 0; c < NumErrSources; c++) begin
      if (err_out[c]) begin
        err_o = err_pending_event_q[c];
      end
    end
  end

  assign err_valid_o = err_pending_q != '0;

  // checks
  `RHN_ASSERT_INIT(SetBitsValid, SetBits >= L2HomeIdWidth && SetBits <= L2SetIdWidth)
  `RHN_ASSERT_KNOWN(AllocValidKnown, alloc_valid_i)
  `RHN_ASSERT_KNOWN(FillDoneKnown, fill_done_valid_i)
  `RHN_ASSERT(AllocFree, alloc_valid_i |-> entry_q[alloc_i.mshr].state == L2MshrFree)
  `RHN_ASSERT(AllocOffered, alloc_valid_i |-> mshr_free_valid_o)
  `RHN_ASSERT(
      AllocOpcode,
      alloc_valid_i |-> alloc_i.opcode inside {ReqReadShared, ReqReadUnique, ReqMakeReadUnique, ReqCleanShared, ReqCleanInvalid})
  `RHN_ASSERT(AllocNotReleased, alloc_valid_i |-> !(release_pop && release_id == alloc_i.mshr))
  `RHN_ASSERT(
      FillDoneComplete,
      fill_done_valid_i |-> entry_q[fill_done_id_i].state == L2MshrComplete && fill_picked_q[fill_done_id_i])
  `RHN_ASSERT(FillReadComplete, fill_rd_valid_i |-> entry_q[fill_rd_id_i].state == L2MshrComplete)
  `RHN_ASSERT(ReleaseRoom, fill_done_valid_i |-> release_push_ready)
  `RHN_ASSERT(ReleaseBound, 32'(release_count) <= L2NumMshrs)
  `RHN_ASSERT(ReleaseAcked, release_valid |-> release_entry.state == L2MshrAck)
  `RHN_ASSERT(FreeSetAgrees, free_next == l2_mshr_mask_t'(free_states(entry_d)))
  `RHN_ASSERT(LiveCount, 32'(live_q) == L2NumMshrs - 32'($countones(free_mask)))
  `RHN_ASSERT(IssueQueued, txreq_valid_q |-> entry_q[txreq_id_q].state == L2MshrQueued)
  `RHN_ASSERT(BypassAlone, bypass_valid |-> !issue_load && !issue_fire)
  `RHN_ASSERT(AllocLoadOnce, !(issue_load && alloc_load))
  `RHN_ASSERT(FillBypassWhole, fill_bypass |-> complete_now[fill_bypass_id])
  `RHN_ASSERT_ONEHOT0(IssueGrantOneHot, issue_grant)
  `RHN_ASSERT_ONEHOT0(FillGrantOneHot, fill_grant)
  `RHN_ASSERT_ONEHOT0(MatchOneMshr, line_hit)
  `RHN_ASSERT_STABLE_HANDSHAKE(TxReqHold, txreq_valid_o, txreq_ready_i, txreq_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(TxRspHold, txrsp_valid_o, txrsp_ready_i, txrsp_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(FillHold, fill_valid_o, fill_ready_i, fill_o)
  `RHN_COVER(AllBusy, free_mask == '0)
  `RHN_COVER(BypassSent, bypass_fire)
  `RHN_COVER(FillBypassed, fill_bypass)
  `RHN_COVER(TwoCompleteTogether, $countones(complete_now) == 2)
  `RHN_COVER(BypassHeld, bypass_valid && !txreq_ready_i)
  `RHN_COVER(CompAckWaits, txrsp_valid_o && !txrsp_ready_i)
  `RHN_COVER(FillBehindFill, fill_valid_o && !fill_ready_i && fill_any)

`ifdef RHN_ASSERTIONS_ON
  l2_mshr_mask_t alloc_line_hit;

  always_comb begin
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      alloc_line_hit[i] = !free_mask[i] && entry_q[i].line == alloc_i.line;
    end
  end

  `RHN_ASSERT(OneMshrPerLine, alloc_valid_i |-> alloc_line_hit == '0)
`endif

endmodule
