`include "rhn_assert.svh"

module rhn_flow
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter node_id_t HomeNodeId = 7'd32,
    parameter bit DmtSupported = 1'b1,
    parameter bit PortReturn = 1'b0
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // allocation and line order
    input logic        alloc_valid_i,
    input alloc_t      alloc_i,
    input entry_mask_t head_i,

    // snoop filter
    output logic                     sf_lookup_valid_o,
    output sf_req_t                  sf_lookup_o,
    input  logic                     sf_lookup_ready_i,
    output logic                     sf_update_valid_o,
    output sf_req_t                  sf_update_o,
    input  logic                     sf_update_ready_i,
    input  logic                     sf_res_valid_i,
    input  sf_result_t               sf_res_i,
    input  logic       [SfBanks-1:0] sf_done_valid_i,
    input  sf_done_t   [SfBanks-1:0] sf_done_i,

    // inbound responses and data by entry
    input logic       rsp_event_valid_i,
    input rsp_event_t rsp_event_i,
    input logic       dat_event_valid_i,
    input dat_event_t dat_event_i,

    // snoops
    output logic        snp_job_valid_o,
    output snp_job_t    snp_job_o,
    input  logic        snp_job_ready_i,
    input  logic        snp_done_valid_i,
    input  snp_result_t snp_done_i,

    // memory
    output logic           mem_read_valid_o,
    output mem_read_job_t  mem_read_o,
    output mem_return_t    mem_return_o,
    input  logic           mem_read_ready_i,
    output logic           mem_write_valid_o,
    output mem_write_job_t mem_write_o,
    input  logic           mem_write_ready_i,
    input  logic           mem_data_valid_i,
    input  mem_event_t     mem_data_i,
    input  logic           mem_receipt_valid_i,
    input  mem_event_t     mem_receipt_i,
    input  logic           mem_accept_valid_i,
    input  mem_event_t     mem_accept_i,
    input  logic           mem_write_sent_valid_i,
    input  mem_event_t     mem_write_sent_i,
    input  logic           mem_sent_valid_i,
    // the sent event carries no error
    // verilator lint_off UNUSEDSIGNAL
    input  mem_event_t     mem_sent_i,
    // verilator lint_on UNUSEDSIGNAL

    // TXRSP lane 0
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_ready_i,

    // TXDAT jobs
    output logic         tx_job_valid_o,
    output dbuf_tx_job_t tx_job_o,
    input  logic         tx_job_ready_i,
    input  logic         tx_done_valid_i,
    input  entry_id_t    tx_done_i,

    // retirement, errors, status
    output logic       retire_valid_o,
    output entry_id_t  retire_o,
    output logic       err_valid_o,
    output err_event_t err_o,
    output logic       idle_o
);

  localparam int unsigned EntryIndexWidth = $clog2(NumEntries);

  typedef logic [EntryIndexWidth-1:0] entry_index_t;
  typedef logic [NumEntries-1:0] entry_vector_t;

  // per-entry plan, written at allocation, at the decision and at the snoop outcome
  typedef struct packed {
    cache_state_e   grant;
    logic           ordered;
    logic           after_read;
    logic           after_rsp;
    logic           after_write;
    logic           after_discard;
    logic           update_later;
    logic           present;
    dir_state_t     state;
    way_id_t        way;
    snp_op_e        snp_op;
    cluster_mask_t  snp_targets;
    mem_read_kind_e mrd_kind;
    logic           txd_sep;
    rsp_op_e        comp_op;
    cache_state_e   comp_state;
    logic           comp_nderr;
    logic           data_err;
    logic           write_partial;
    logic           update_invalidate;
    dir_state_t     update_state;
  } plan_t;

  // entry IDs stay below NumEntries, so the bits above the index are dropped
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_index_t entry_index(entry_id_t entry);
    return entry_index_t'(entry);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic in_range(entry_id_t entry);
    return 32'(entry) < NumEntries;
  endfunction

  function automatic entry_vector_t hot(logic valid, entry_index_t entry);
    entry_vector_t mask = '0;
    mask[entry] = valid;
    return mask;
  endfunction

  function automatic logic ordered_read(alloc_kind_e kind, req_op_e opcode, order_e order);
    return kind == AllocRequest && order != OrderNone &&
           (opcode inside {ReqReadNoSnp, ReqReadOnce, ReqReadOnceCleanInvalid,
                           ReqReadOnceMakeInvalid});
  endfunction

  function automatic logic expects_comp_ack(alloc_kind_e kind, req_err_e error, req_op_e opcode,
                                            logic exp_comp_ack);
    logic expected = 1'b0;
    if (kind == AllocRequest) begin
      if (error != ReqErrNone) begin
        expected = exp_comp_ack;
      end else if (is_allocating_read(opcode)) begin
        expected = 1'b1;
      end else if (is_read(opcode)) begin
        expected = exp_comp_ack;
      end
    end
    return expected;
  endfunction

  // allocation register
  logic                            alloc_valid_q;
  alloc_t                          alloc_q;
  alloc_t         [NumEntries-1:0] table_q;
  plan_t          [NumEntries-1:0] plan_q;
  plan_t          [NumEntries-1:0] plan_d;

  // entry state
  entry_vector_t                   head;
  entry_vector_t                   alloc_hot;
  entry_vector_t                   live;
  entry_vector_t                   lookup_wait;
  entry_vector_t                   sf_pend;
  entry_vector_t                   lookup_pend;
  entry_vector_t                   realloc_pend;
  entry_vector_t                   snp_pend;
  entry_vector_t                   mrd_pend;
  entry_vector_t                   mwr_pend;
  entry_vector_t                   rsp_pend;
  entry_vector_t                   rcpt_pend;
  entry_vector_t                   txd_pend;
  entry_vector_t                   ack_wait;
  entry_vector_t                   wdata_expect;
  entry_vector_t                   beat0;
  entry_vector_t                   beat1;
  entry_vector_t                   snp_out_q;
  logic                            engine_busy;

  // allocation plan
  alloc_t                          fresh;
  entry_index_t                    fresh_entry;
  entry_vector_t                   fresh_hot;
  logic                            fresh_lookup;
  logic                            fresh_allocate;
  logic                            fresh_snp;
  snp_op_e                         fresh_snp_op;
  cluster_mask_t                   fresh_snp_targets;
  logic                            fresh_mrd;
  mem_read_kind_e                  fresh_mrd_kind;
  logic                            fresh_txd_on_data;
  logic                            fresh_txd_sep;
  cache_state_e                    fresh_grant;
  logic                            fresh_comp;
  rsp_op_e                         fresh_comp_op;
  cache_state_e                    fresh_comp_state;
  logic                            fresh_comp_nderr;
  logic                            fresh_rcpt;
  logic                            fresh_rcpt_on_mem;
  logic                            fresh_wdata_write;
  logic                            fresh_partial;

  // decision
  logic                            decide_valid;
  entry_index_t                    decide_entry;
  // the decision reads only the request fields it needs
  // verilator lint_off UNUSEDSIGNAL
  alloc_t                          decide_request;
  // verilator lint_on UNUSEDSIGNAL
  entry_vector_t                   decide_hot;
  logic                            dec_snp;
  snp_op_e                         dec_snp_op;
  cluster_mask_t                   dec_snp_targets;
  logic                            dec_mrd;
  mem_read_kind_e                  dec_mrd_kind;
  cache_state_e                    dec_grant;
  logic                            dec_txd_on_data;
  logic                            dec_txd_sep;
  logic                            dec_comp;
  rsp_op_e                         dec_comp_op;
  cache_state_e                    dec_comp_state;
  logic                            dec_comp_nderr;
  logic                            dec_rcpt_on_mem;
  logic                            dec_after_read;
  logic                            dec_after_rsp;
  logic                            dec_after_write;
  logic                            dec_after_discard;
  logic                            dec_wdata_write;
  logic                            dec_partial;
  logic                            dec_present;
  logic                            dec_alloc_wait;
  logic                            dec_update_now;
  logic                            dec_update_later;
  logic                            dec_update_invalidate;
  dir_state_t                      dec_update_state;

  // snoop outcome
  entry_index_t                    out_entry;
  // the outcome reads only the fields it needs
  // verilator lint_off UNUSEDSIGNAL
  alloc_t                          out_request;
  // verilator lint_on UNUSEDSIGNAL
  // the outcome reads only the fields it needs
  // verilator lint_off UNUSEDSIGNAL
  plan_t                           out_plan;
  // verilator lint_on UNUSEDSIGNAL
  entry_vector_t                   out_hot;
  logic                            out_mrd;
  mem_read_kind_e                  out_mrd_kind;
  logic                            out_txd_now;
  logic                            out_txd_on_data;
  logic                            out_mwr_now;
  logic                            out_mwr_on_data;
  logic                            out_partial;
  logic                            out_data_err;
  logic                            out_rcpt_now;
  logic                            out_rcpt_on_mem;
  logic                            out_comp_now;
  logic                            out_comp_on_write;
  logic                            out_update;
  logic                            out_update_invalidate;
  dir_state_t                      out_update_state;

  // events
  entry_vector_t                   update_done_hot;
  entry_vector_t                   alloc_done_hot;
  entry_vector_t                   replay_hot;
  entry_vector_t                   mdata_hot;
  entry_vector_t                   mrcpt_hot;
  entry_vector_t                   maccept_hot;
  entry_vector_t                   msent_hot;
  entry_vector_t                   ack_expected;
  entry_vector_t                   merge;
  entry_vector_t                   wsent_hot;
  entry_vector_t                   txdone_hot;
  entry_vector_t                   ack_hot;
  entry_vector_t                   beat0_hot;
  entry_vector_t                   beat1_hot;

  // jobs
  entry_vector_t                   jobs_busy;
  logic                            fresh_sent;
  entry_vector_t                   lookup_sent_hot;
  entry_vector_t                   realloc_sent_hot;
  entry_vector_t                   update_sent_hot;
  entry_vector_t                   snp_sent_hot;
  entry_vector_t                   snp_blocked_hot;
  entry_vector_t                   mrd_sent_hot;
  entry_vector_t                   mrd_blocked_hot;
  entry_vector_t                   mwr_sent_hot;
  entry_vector_t                   rcpt_sent_hot;
  entry_vector_t                   comp_sent_hot;
  entry_vector_t                   dbid_sent_hot;
  entry_vector_t                   txd_sent_hot;
  entry_vector_t                   snp_accept_hot;
  cache_state_e   [NumEntries-1:0] plan_grant;
  entry_vector_t                   plan_ordered;
  way_id_t        [NumEntries-1:0] plan_way;
  snp_op_e        [NumEntries-1:0] plan_snp_op;
  cluster_mask_t  [NumEntries-1:0] plan_snp_targets;
  mem_read_kind_e [NumEntries-1:0] plan_mrd_kind;
  entry_vector_t                   plan_txd_sep;
  rsp_op_e        [NumEntries-1:0] plan_comp_op;
  cache_state_e   [NumEntries-1:0] plan_comp_state;
  entry_vector_t                   plan_comp_nderr;
  entry_vector_t                   plan_data_err;
  entry_vector_t                   plan_write_partial;
  entry_vector_t                   plan_update_invalidate;
  dir_state_t     [NumEntries-1:0] plan_update_state;

  // retirement

  // errors
  logic                            mdata_err;
  logic                            err_busy;
  entry_vector_t                   copy_back;
  logic                            idle_q;


  // allocation register and request table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_q       <= '0;
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        table_q[entry] <= '0;
      end
    end else begin
      alloc_valid_q <= alloc_valid_i;
      if (alloc_valid_i) begin
        alloc_q                             <= alloc_i;
        table_q[entry_index(alloc_i.entry)] <= alloc_i;
      end
    end
  end

  // bits of head_i at and above NumEntries are zero
  assign head = head_i[NumEntries-1:0];

  // plan of a new entry
  assign fresh = alloc_q;
  assign fresh_entry = entry_index(alloc_q.entry);
  assign fresh_hot = hot(alloc_valid_q, fresh_entry);

  // the outputs that depend on a lookup result are not used at allocation
  // verilator lint_off PINCONNECTEMPTY
  rhn_flow_decide #(
      .DmtSupported(DmtSupported)
  ) u_start (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (alloc_valid_q),
      .result_i           (1'b0),
      .kind_i             (fresh.kind),
      .opcode_i           (fresh.opcode),
      .error_i            (fresh.error),
      .src_id_i           (fresh.src_id),
      .dct_en_i           (fresh.snap.dct_en),
      .dmt_en_i           (fresh.snap.dmt_en),
      .ordered_i          (ordered_read(fresh.kind, fresh.opcode, fresh.order)),
      .bi_targets_i       (fresh.bi_targets),
      .way_enable_i       (fresh.snap.way_enable),
      .hit_i              (1'b0),
      .state_i            ('0),
      .way_i              ('0),
      .alloc_pending_i    (1'b0),
      .needs_lookup_o     (fresh_lookup),
      .allocate_o         (fresh_allocate),
      .snp_valid_o        (fresh_snp),
      .snp_op_o           (fresh_snp_op),
      .snp_targets_o      (fresh_snp_targets),
      .mrd_valid_o        (fresh_mrd),
      .mrd_kind_o         (fresh_mrd_kind),
      .grant_o            (fresh_grant),
      .txd_on_data_o      (fresh_txd_on_data),
      .txd_sep_o          (fresh_txd_sep),
      .comp_now_o         (fresh_comp),
      .comp_op_o          (fresh_comp_op),
      .comp_state_o       (fresh_comp_state),
      .comp_nderr_o       (fresh_comp_nderr),
      .rcpt_now_o         (fresh_rcpt),
      .rcpt_on_mem_o      (fresh_rcpt_on_mem),
      .after_read_o       (),
      .after_rsp_o        (),
      .after_write_o      (),
      .after_discard_o    (),
      .wdata_write_o      (fresh_wdata_write),
      .write_partial_o    (fresh_partial),
      .present_o          (),
      .alloc_wait_o       (),
      .update_now_o       (),
      .update_later_o     (),
      .update_invalidate_o(),
      .update_state_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // decision on the lookup result
  assign decide_entry = entry_index(sf_res_i.entry);
  assign decide_request = table_q[decide_entry];
  assign decide_valid = sf_res_valid_i && lookup_wait[decide_entry];
  assign decide_hot = hot(decide_valid, decide_entry);

  // lookup and receipt outputs only matter at allocation
  // verilator lint_off PINCONNECTEMPTY
  rhn_flow_decide #(
      .DmtSupported(DmtSupported)
  ) u_decide (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(decide_valid),
      .result_i(1'b1),
      .kind_i(decide_request.kind),
      .opcode_i(decide_request.opcode),
      .error_i(decide_request.error),
      .src_id_i(decide_request.src_id),
      .dct_en_i(decide_request.snap.dct_en),
      .dmt_en_i(decide_request.snap.dmt_en),
      .ordered_i(ordered_read(decide_request.kind, decide_request.opcode, decide_request.order)),
      .bi_targets_i(decide_request.bi_targets),
      .way_enable_i(decide_request.snap.way_enable),
      .hit_i(sf_res_i.hit),
      .state_i(sf_res_i.state),
      .way_i(sf_res_i.way),
      .alloc_pending_i(sf_res_i.alloc_pending),
      .needs_lookup_o(),
      .allocate_o(),
      .snp_valid_o(dec_snp),
      .snp_op_o(dec_snp_op),
      .snp_targets_o(dec_snp_targets),
      .mrd_valid_o(dec_mrd),
      .mrd_kind_o(dec_mrd_kind),
      .grant_o(dec_grant),
      .txd_on_data_o(dec_txd_on_data),
      .txd_sep_o(dec_txd_sep),
      .comp_now_o(dec_comp),
      .comp_op_o(dec_comp_op),
      .comp_state_o(dec_comp_state),
      .comp_nderr_o(dec_comp_nderr),
      .rcpt_now_o(),
      .rcpt_on_mem_o(dec_rcpt_on_mem),
      .after_read_o(dec_after_read),
      .after_rsp_o(dec_after_rsp),
      .after_write_o(dec_after_write),
      .after_discard_o(dec_after_discard),
      .wdata_write_o(dec_wdata_write),
      .write_partial_o(dec_partial),
      .present_o(dec_present),
      .alloc_wait_o(dec_alloc_wait),
      .update_now_o(dec_update_now),
      .update_later_o(dec_update_later),
      .update_invalidate_o(dec_update_invalidate),
      .update_state_o(dec_update_state)
  );
  // verilator lint_on PINCONNECTEMPTY

  // snoop outcome
  assign out_entry = entry_index(snp_done_i.entry);
  assign out_request = table_q[out_entry];
  assign out_plan = plan_q[out_entry];
  assign out_hot = hot(snp_done_valid_i, out_entry);

  rhn_flow_outcome #(
      .DmtSupported(DmtSupported)
  ) u_outcome (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (snp_done_valid_i),
      .kind_i             (out_request.kind),
      .opcode_i           (out_request.opcode),
      .src_id_i           (out_request.src_id),
      .ordered_i          (out_plan.ordered),
      .dmt_en_i           (out_request.snap.dmt_en),
      .after_read_i       (out_plan.after_read),
      .after_rsp_i        (out_plan.after_rsp),
      .after_write_i      (out_plan.after_write),
      .after_discard_i    (out_plan.after_discard),
      .update_later_i     (out_plan.update_later),
      .present_i          (out_plan.present),
      .state_i            (out_plan.state),
      .snp_op_i           (out_plan.snp_op),
      .snp_targets_i      (out_plan.snp_targets),
      .result_i           (snp_done_i),
      .mrd_valid_o        (out_mrd),
      .mrd_kind_o         (out_mrd_kind),
      .txd_now_o          (out_txd_now),
      .txd_on_data_o      (out_txd_on_data),
      .mwr_now_o          (out_mwr_now),
      .mwr_on_data_o      (out_mwr_on_data),
      .write_partial_o    (out_partial),
      .data_err_o         (out_data_err),
      .rcpt_now_o         (out_rcpt_now),
      .rcpt_on_mem_o      (out_rcpt_on_mem),
      .comp_now_o         (out_comp_now),
      .comp_on_write_o    (out_comp_on_write),
      .update_o           (out_update),
      .update_invalidate_o(out_update_invalidate),
      .update_state_o     (out_update_state)
  );

  // plan storage
  always_comb begin
    plan_d = plan_q;

    if (alloc_valid_q) begin
      plan_d[fresh_entry] = '{
          grant: fresh_grant,
          ordered: ordered_read(fresh.kind, fresh.opcode, fresh.order),
          after_read: 1'b0,
          after_rsp: 1'b0,
          after_write: 1'b0,
          after_discard: 1'b0,
          update_later: 1'b0,
          present: 1'b0,
          state: '0,
          way: '0,
          snp_op: fresh_snp_op,
          snp_targets: fresh_snp_targets,
          mrd_kind: fresh_mrd_kind,
          txd_sep: fresh_txd_sep,
          comp_op: fresh_comp_op,
          comp_state: fresh_comp_state,
          comp_nderr: fresh_comp_nderr,
          data_err: 1'b0,
          write_partial: fresh_partial,
          update_invalidate: 1'b0,
          update_state: '0
      };
    end

    if (decide_valid) begin
      plan_d[decide_entry].grant             = dec_grant;
      plan_d[decide_entry].after_read        = dec_after_read;
      plan_d[decide_entry].after_rsp         = dec_after_rsp;
      plan_d[decide_entry].after_write       = dec_after_write;
      plan_d[decide_entry].after_discard     = dec_after_discard;
      plan_d[decide_entry].update_later      = dec_update_later;
      plan_d[decide_entry].present           = dec_present;
      plan_d[decide_entry].state             = sf_res_i.hit ? sf_res_i.state : '0;
      plan_d[decide_entry].way               = sf_res_i.way;
      plan_d[decide_entry].snp_op            = dec_snp_op;
      plan_d[decide_entry].snp_targets       = dec_snp_targets;
      plan_d[decide_entry].mrd_kind          = dec_mrd_kind;
      plan_d[decide_entry].txd_sep           = dec_txd_sep;
      plan_d[decide_entry].update_invalidate = dec_update_invalidate;
      plan_d[decide_entry].update_state      = dec_update_state;
      // a completion queued at allocation keeps its fields
      if (dec_comp || dec_after_rsp) begin
        plan_d[decide_entry].comp_op    = dec_comp_op;
        plan_d[decide_entry].comp_state = dec_comp_state;
        plan_d[decide_entry].comp_nderr = dec_comp_nderr;
      end
      if (dec_wdata_write) begin
        plan_d[decide_entry].write_partial = dec_partial;
      end
    end

    if (snp_done_valid_i) begin
      if (out_mrd) begin
        plan_d[out_entry].mrd_kind = out_mrd_kind;
      end
      if (out_mwr_now || out_mwr_on_data) begin
        plan_d[out_entry].write_partial = out_partial;
      end
      if (out_data_err) begin
        plan_d[out_entry].data_err = 1'b1;
      end
      if (out_update) begin
        plan_d[out_entry].update_invalidate = out_update_invalidate;
        plan_d[out_entry].update_state      = out_update_state;
      end
    end

    for (int unsigned bank = 0; bank < SfBanks; bank++) begin
      if (sf_done_valid_i[bank] && sf_done_i[bank].kind == SfDoneAlloc) begin
        plan_d[entry_index(sf_done_i[bank].entry)].way = sf_done_i[bank].way;
      end
    end

    if (mem_data_valid_i && mdata_err) begin
      plan_d[entry_index(mem_data_i.entry)].data_err = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q <= '0;
    end else begin
      plan_q <= plan_d;
    end
  end

  // plan fields seen by the job queues
  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      plan_grant[entry]             = plan_q[entry].grant;
      plan_ordered[entry]           = plan_q[entry].ordered;
      plan_way[entry]               = plan_q[entry].way;
      plan_snp_op[entry]            = plan_q[entry].snp_op;
      plan_snp_targets[entry]       = plan_q[entry].snp_targets;
      plan_mrd_kind[entry]          = plan_q[entry].mrd_kind;
      plan_txd_sep[entry]           = plan_q[entry].txd_sep;
      plan_comp_op[entry]           = plan_q[entry].comp_op;
      plan_comp_state[entry]        = plan_q[entry].comp_state;
      plan_comp_nderr[entry]        = plan_q[entry].comp_nderr;
      plan_data_err[entry]          = plan_q[entry].data_err;
      plan_write_partial[entry]     = plan_q[entry].write_partial;
      plan_update_invalidate[entry] = plan_q[entry].update_invalidate;
      plan_update_state[entry]      = plan_q[entry].update_state;
    end
  end

  rhn_flow_jobs #(
      .NumEntries(NumEntries),
      .HomeNodeId(HomeNodeId),
      .PortReturn(PortReturn)
  ) u_jobs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .head_i             (head),
      .live_i             (live),
      .table_i            (table_q),
      .grant_i            (plan_grant),
      .ordered_i          (plan_ordered),
      .way_i              (plan_way),
      .snp_op_i           (plan_snp_op),
      .snp_targets_i      (plan_snp_targets),
      .mrd_kind_i         (plan_mrd_kind),
      .txd_sep_i          (plan_txd_sep),
      .merge_i            (merge),
      .ack_expected_i     (ack_expected),
      .comp_op_i          (plan_comp_op),
      .comp_state_i       (plan_comp_state),
      .comp_nderr_i       (plan_comp_nderr),
      .data_err_i         (plan_data_err),
      .write_partial_i    (plan_write_partial),
      .update_invalidate_i(plan_update_invalidate),
      .update_state_i     (plan_update_state),
      .fresh_valid_i      (alloc_valid_q && fresh_lookup && head[fresh_entry]),
      .fresh_i            (fresh),
      .fresh_allocate_i   (fresh_allocate),
      .fresh_sent_o       (fresh_sent),
      .decide_valid_i     (decide_valid),
      .decide_entry_i     (decide_entry),
      .dec_snp_i          (dec_snp),
      .dec_snp_op_i       (dec_snp_op),
      .dec_snp_targets_i  (dec_snp_targets),
      .dec_mrd_i          (dec_mrd),
      .dec_mrd_kind_i     (dec_mrd_kind),
      .dec_grant_i        (dec_grant),
      .dec_txd_sep_i      (dec_txd_sep),
      .sf_pend_i          (sf_pend),
      .lookup_pend_i      (lookup_pend),
      .realloc_pend_i     (realloc_pend),
      .snp_pend_i         (snp_pend),
      .mrd_pend_i         (mrd_pend),
      .mwr_pend_i         (mwr_pend),
      .rsp_pend_i         (rsp_pend),
      .rcpt_pend_i        (rcpt_pend),
      .txd_pend_i         (txd_pend),
      .lookup_sent_hot_o  (lookup_sent_hot),
      .realloc_sent_hot_o (realloc_sent_hot),
      .update_sent_hot_o  (update_sent_hot),
      .snp_sent_hot_o     (snp_sent_hot),
      .snp_blocked_hot_o  (snp_blocked_hot),
      .mrd_sent_hot_o     (mrd_sent_hot),
      .mrd_blocked_hot_o  (mrd_blocked_hot),
      .mwr_sent_hot_o     (mwr_sent_hot),
      .rcpt_sent_hot_o    (rcpt_sent_hot),
      .comp_sent_hot_o    (comp_sent_hot),
      .dbid_sent_hot_o    (dbid_sent_hot),
      .txd_sent_hot_o     (txd_sent_hot),
      .busy_o             (jobs_busy),
      .snp_accept_hot_o   (snp_accept_hot),
      .sf_lookup_valid_o  (sf_lookup_valid_o),
      .sf_lookup_o        (sf_lookup_o),
      .sf_lookup_ready_i  (sf_lookup_ready_i),
      .sf_update_valid_o  (sf_update_valid_o),
      .sf_update_o        (sf_update_o),
      .sf_update_ready_i  (sf_update_ready_i),
      .snp_job_valid_o    (snp_job_valid_o),
      .snp_job_o          (snp_job_o),
      .snp_job_ready_i    (snp_job_ready_i),
      .mem_read_valid_o   (mem_read_valid_o),
      .mem_read_o         (mem_read_o),
      .mem_return_o       (mem_return_o),
      .mem_read_ready_i   (mem_read_ready_i),
      .mem_write_valid_o  (mem_write_valid_o),
      .mem_write_o        (mem_write_o),
      .mem_write_ready_i  (mem_write_ready_i),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_flit_o         (rsp_flit_o),
      .rsp_ready_i        (rsp_ready_i),
      .tx_job_valid_o     (tx_job_valid_o),
      .tx_job_o           (tx_job_o),
      .tx_job_ready_i     (tx_job_ready_i)
  );

  // inbound events
  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      copy_back[entry] = is_copy_back(table_q[entry].opcode);
    end
  end

  rhn_flow_events #(
      .NumEntries(NumEntries)
  ) u_events (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sf_done_valid_i       (sf_done_valid_i),
      .sf_done_i             (sf_done_i),
      .mem_data_valid_i      (mem_data_valid_i),
      .mem_data_i            (mem_data_i),
      .mem_receipt_valid_i   (mem_receipt_valid_i),
      .mem_receipt_i         (mem_receipt_i),
      .mem_accept_valid_i    (mem_accept_valid_i),
      .mem_accept_i          (mem_accept_i),
      .mem_write_sent_valid_i(mem_write_sent_valid_i),
      .mem_write_sent_i      (mem_write_sent_i),
      .tx_done_valid_i       (tx_done_valid_i),
      .tx_done_i             (tx_done_i),
      .rsp_event_valid_i     (rsp_event_valid_i),
      .rsp_event_i           (rsp_event_i),
      .dat_event_valid_i     (dat_event_valid_i),
      .dat_event_i           (dat_event_i),
      .ack_wait_i            (ack_wait),
      .wdata_expect_i        (wdata_expect),
      .copy_back_i           (copy_back),
      .beat0_i               (beat0),
      .beat1_i               (beat1),
      .update_done_hot_o     (update_done_hot),
      .alloc_done_hot_o      (alloc_done_hot),
      .replay_hot_o          (replay_hot),
      .mdata_hot_o           (mdata_hot),
      .mdata_err_o           (mdata_err),
      .mrcpt_hot_o           (mrcpt_hot),
      .maccept_hot_o         (maccept_hot),
      .wsent_hot_o           (wsent_hot),
      .txdone_hot_o          (txdone_hot),
      .ack_hot_o             (ack_hot),
      .beat0_hot_o           (beat0_hot),
      .beat1_hot_o           (beat1_hot),
      .err_valid_o           (err_valid_o),
      .err_o                 (err_o),
      .err_busy_o            (err_busy)
  );

  // entry engines
  assign alloc_hot = hot(alloc_valid_i, entry_index(alloc_i.entry));

  // last beat of a returned read sent on TXDAT
  assign msent_hot = hot(mem_sent_valid_i, entry_index(mem_sent_i.entry));

  rhn_flow_engine #(
      .NumEntries(NumEntries),
      .PortReturn(PortReturn)
  ) u_engine (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_hot_i(alloc_hot),
      .head_i(head),
      .fresh_hot_i(fresh_hot),
      .fresh_lookup_i(fresh_lookup),
      .fresh_lookup_sent_i(fresh_sent),
      .fresh_ack_i(expects_comp_ack(fresh.kind, fresh.error, fresh.opcode, fresh.exp_comp_ack)),
      .fresh_snp_i(fresh_snp),
      .fresh_mrd_i(fresh_mrd),
      .fresh_mrd_kind_i(fresh_mrd_kind),
      .fresh_txd_on_data_i(fresh_txd_on_data),
      .fresh_comp_i(fresh_comp),
      .fresh_rcpt_i(fresh_rcpt),
      .fresh_rcpt_on_mem_i(fresh_rcpt_on_mem),
      .fresh_wdata_write_i(fresh_wdata_write),
      .decide_hot_i(decide_hot),
      .dec_snp_i(dec_snp),
      .dec_mrd_i(dec_mrd),
      .dec_mrd_kind_i(dec_mrd_kind),
      .dec_txd_on_data_i(dec_txd_on_data),
      .dec_comp_i(dec_comp),
      .dec_rcpt_on_mem_i(dec_rcpt_on_mem),
      .dec_alloc_wait_i(dec_alloc_wait),
      .dec_update_now_i(dec_update_now),
      .dec_wdata_write_i(dec_wdata_write),
      .out_hot_i(out_hot),
      .out_mrd_i(out_mrd),
      .out_mrd_kind_i(out_mrd_kind),
      .out_txd_now_i(out_txd_now),
      .out_txd_on_data_i(out_txd_on_data),
      .out_mwr_now_i(out_mwr_now),
      .out_mwr_on_data_i(out_mwr_on_data),
      .out_rcpt_now_i(out_rcpt_now),
      .out_rcpt_on_mem_i(out_rcpt_on_mem),
      .out_comp_now_i(out_comp_now),
      .out_comp_on_write_i(out_comp_on_write),
      .out_update_i(out_update),
      .update_done_hot_i(update_done_hot),
      .alloc_done_hot_i(alloc_done_hot),
      .replay_hot_i(replay_hot),
      .mdata_hot_i(mdata_hot),
      .mrcpt_hot_i(mrcpt_hot),
      .maccept_hot_i(maccept_hot),
      .msent_hot_i(msent_hot),
      .wsent_hot_i(wsent_hot),
      .txdone_hot_i(txdone_hot),
      .ack_hot_i(ack_hot),
      .beat0_hot_i(beat0_hot),
      .beat1_hot_i(beat1_hot),
      .lookup_sent_hot_i(lookup_sent_hot),
      .realloc_sent_hot_i(realloc_sent_hot),
      .update_sent_hot_i(update_sent_hot),
      .snp_sent_hot_i(snp_sent_hot),
      .snp_blocked_hot_i(snp_blocked_hot),
      .mrd_sent_hot_i(mrd_sent_hot),
      .mrd_blocked_hot_i(mrd_blocked_hot),
      .mwr_sent_hot_i(mwr_sent_hot),
      .rcpt_sent_hot_i(rcpt_sent_hot),
      .comp_sent_hot_i(comp_sent_hot),
      .dbid_sent_hot_i(dbid_sent_hot),
      .txd_sent_hot_i(txd_sent_hot),
      .queue_busy_i(jobs_busy),
      .live_o(live),
      .lookup_wait_o(lookup_wait),
      .sf_pend_o(sf_pend),
      .lookup_pend_o(lookup_pend),
      .realloc_pend_o(realloc_pend),
      .snp_pend_o(snp_pend),
      .mrd_pend_o(mrd_pend),
      .mwr_pend_o(mwr_pend),
      .rsp_pend_o(rsp_pend),
      .rcpt_pend_o(rcpt_pend),
      .txd_pend_o(txd_pend),
      .ack_wait_o(ack_wait),
      .ack_expected_o(ack_expected),
      .merge_o(merge),
      .wdata_expect_o(wdata_expect),
      .beat0_o(beat0),
      .beat1_o(beat1),
      .busy_o(engine_busy),
      .retire_valid_o(retire_valid_o),
      .retire_o(retire_o)
  );

  // idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !engine_busy && !alloc_valid_i && !alloc_valid_q && !err_busy;
    end
  end

  assign idle_o = idle_q;

  // outstanding snoop jobs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_out_q <= '0;
    end else begin
      snp_out_q <= (snp_out_q & ~out_hot) | snp_accept_hot;
    end
  end

  // checks
  `RHN_ASSERT_INIT(EntriesValid, NumEntries >= 2 && NumEntries <= MaxEntries)
  `RHN_ASSERT_STABLE_HANDSHAKE(SfLookup, sf_lookup_valid_o, sf_lookup_ready_i, sf_lookup_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(SfUpdate, sf_update_valid_o, sf_update_ready_i, sf_update_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(SnpJob, snp_job_valid_o, snp_job_ready_i, snp_job_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(MemRead, mem_read_valid_o, mem_read_ready_i, mem_read_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(MemWrite, mem_write_valid_o, mem_write_ready_i, mem_write_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(Rsp, rsp_valid_o, rsp_ready_i, rsp_flit_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(TxJob, tx_job_valid_o, tx_job_ready_i, tx_job_o)
  `RHN_ASSERT(OneRetire, retire_valid_o |-> !live[entry_index(retire_o)])
  `RHN_ASSERT(OneSnoopJob, (snp_job_valid_o && snp_job_ready_i) |-> !snp_out_q[entry_index(
                           snp_job_o.entry)])
  `RHN_ASSERT(SnoopDoneExpected, snp_done_valid_i |-> snp_out_q[out_entry])
  `RHN_ASSERT(LookupResultExpected, sf_res_valid_i |-> live[decide_entry])
  `RHN_ASSERT(NoHomeDirty, tx_job_valid_o |-> !tx_job_o.resp.pass_dirty)
  `RHN_ASSERT_KNOWN(AllocValidKnown, alloc_valid_i)
  `RHN_ASSERT_KNOWN(ResValidKnown, sf_res_valid_i)
  `RHN_ASSERT_KNOWN(DoneValidKnown, snp_done_valid_i)
  `RHN_COVER(ReplayedAllocation, replay_hot != '0)

  // entry IDs from the other units
  `RHN_ASSERT(HeadInRange, head_i == entry_mask_t'(head))
  `RHN_ASSERT(AllocInRange, alloc_valid_i |-> in_range(alloc_i.entry))
  `RHN_ASSERT(ResultInRange, sf_res_valid_i |-> in_range(sf_res_i.entry))
  `RHN_ASSERT(RspInRange, rsp_event_valid_i |-> in_range(rsp_event_i.entry))
  `RHN_ASSERT(DatInRange, dat_event_valid_i |-> in_range(dat_event_i.entry))
  `RHN_ASSERT(SnoopDoneInRange, snp_done_valid_i |-> in_range(snp_done_i.entry))
  `RHN_ASSERT(MemDataInRange, mem_data_valid_i |-> in_range(mem_data_i.entry))
  `RHN_ASSERT(MemReceiptInRange, mem_receipt_valid_i |-> in_range(mem_receipt_i.entry))
  `RHN_ASSERT(MemAcceptInRange, mem_accept_valid_i |-> in_range(mem_accept_i.entry))
  `RHN_ASSERT(MemSentInRange, mem_sent_valid_i |-> in_range(mem_sent_i.entry))
  if (!PortReturn) begin : gen_entry_return
    `RHN_ASSERT(NoMemSent, !mem_sent_valid_i)
  end
  `RHN_ASSERT(WriteSentInRange, mem_write_sent_valid_i |-> in_range(mem_write_sent_i.entry))
  `RHN_ASSERT(TxDoneInRange, tx_done_valid_i |-> in_range(tx_done_i))

  for (genvar bank = 0; bank < SfBanks; bank++) begin : gen_done_check
    `RHN_ASSERT(SfDoneInRange, sf_done_valid_i[bank] |-> in_range(sf_done_i[bank].entry))
  end

endmodule
