`include "rhn_assert.svh"

module rhn_flow_jobs
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter node_id_t HomeNodeId = 7'd32,
    parameter bit PortReturn = 1'b0,
    localparam int unsigned EntryIndexWidth = $clog2(NumEntries),
    localparam type entry_index_t = logic [EntryIndexWidth-1:0],
    localparam type entry_vector_t = logic [NumEntries-1:0]
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input entry_vector_t head_i,
    input entry_vector_t live_i,

    // requests and their plans
    input alloc_t         [NumEntries-1:0] table_i,
    input cache_state_e   [NumEntries-1:0] grant_i,
    input entry_vector_t                   ordered_i,
    input way_id_t        [NumEntries-1:0] way_i,
    input snp_op_e        [NumEntries-1:0] snp_op_i,
    input cluster_mask_t  [NumEntries-1:0] snp_targets_i,
    input mem_read_kind_e [NumEntries-1:0] mrd_kind_i,
    input entry_vector_t                   txd_sep_i,
    input entry_vector_t                   merge_i,
    input entry_vector_t                   ack_expected_i,
    input rsp_op_e        [NumEntries-1:0] comp_op_i,
    input cache_state_e   [NumEntries-1:0] comp_state_i,
    input entry_vector_t                   comp_nderr_i,
    input entry_vector_t                   data_err_i,
    input entry_vector_t                   write_partial_i,
    input entry_vector_t                   update_invalidate_i,
    input dir_state_t     [NumEntries-1:0] update_state_i,

    // lookup of a new entry that is head at once
    input  logic   fresh_valid_i,
    // only the line, requester and way mask of a new entry are looked up
    // verilator lint_off UNUSEDSIGNAL
    input  alloc_t fresh_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic   fresh_allocate_i,
    output logic   fresh_sent_o,

    // first jobs of a decision
    input logic           decide_valid_i,
    input entry_index_t   decide_entry_i,
    input logic           dec_snp_i,
    input snp_op_e        dec_snp_op_i,
    input cluster_mask_t  dec_snp_targets_i,
    input logic           dec_mrd_i,
    input mem_read_kind_e dec_mrd_kind_i,
    input cache_state_e   dec_grant_i,
    input logic           dec_txd_sep_i,

    // pending jobs
    input entry_vector_t sf_pend_i,
    input entry_vector_t lookup_pend_i,
    input entry_vector_t realloc_pend_i,
    input entry_vector_t snp_pend_i,
    input entry_vector_t mrd_pend_i,
    input entry_vector_t mwr_pend_i,
    input entry_vector_t rsp_pend_i,
    input entry_vector_t rcpt_pend_i,
    input entry_vector_t txd_pend_i,

    // jobs shown on their ports
    output entry_vector_t lookup_sent_hot_o,
    output entry_vector_t realloc_sent_hot_o,
    output entry_vector_t update_sent_hot_o,
    output entry_vector_t snp_sent_hot_o,
    output entry_vector_t snp_blocked_hot_o,
    output entry_vector_t mrd_sent_hot_o,
    output entry_vector_t mrd_blocked_hot_o,
    output entry_vector_t mwr_sent_hot_o,
    output entry_vector_t rcpt_sent_hot_o,
    output entry_vector_t comp_sent_hot_o,
    output entry_vector_t dbid_sent_hot_o,
    output entry_vector_t txd_sent_hot_o,
    output entry_vector_t busy_o,
    output entry_vector_t snp_accept_hot_o,

    // ports
    output logic           sf_lookup_valid_o,
    output sf_req_t        sf_lookup_o,
    input  logic           sf_lookup_ready_i,
    output logic           sf_update_valid_o,
    output sf_req_t        sf_update_o,
    input  logic           sf_update_ready_i,
    output logic           snp_job_valid_o,
    output snp_job_t       snp_job_o,
    input  logic           snp_job_ready_i,
    output logic           mem_read_valid_o,
    output mem_read_job_t  mem_read_o,
    output mem_return_t    mem_return_o,
    input  logic           mem_read_ready_i,
    output logic           mem_write_valid_o,
    output mem_write_job_t mem_write_o,
    input  logic           mem_write_ready_i,
    output logic           rsp_valid_o,
    output rsp_flit_t      rsp_flit_o,
    input  logic           rsp_ready_i,
    output logic           tx_job_valid_o,
    output dbuf_tx_job_t   tx_job_o,
    input  logic           tx_job_ready_i
);

  typedef struct packed {
    mem_read_job_t job;
    mem_return_t   ret;
  } read_req_t;

  // first jobs of a decision, shown in the cycle after it
  typedef struct packed {
    logic      snp_valid;
    snp_job_t  snp;
    logic      mrd_valid;
    read_req_t mrd;
  } issue_t;

  function automatic entry_vector_t others_first(entry_vector_t want, entry_vector_t last);
    return (want & ~last) != '0 ? want & ~last : want;
  endfunction

  // entry IDs stay below NumEntries, so the bits above the index are dropped
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_index_t entry_index(entry_id_t entry);
    return entry_index_t'(entry);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic entry_vector_t hot(logic valid, entry_index_t entry);
    entry_vector_t mask = '0;
    mask[entry] = valid;
    return mask;
  endfunction

  function automatic snp_job_t snoop_job(entry_index_t entry, line_t line, node_id_t src_id,
                                         txn_id_t txn_id, snp_op_e opcode, cluster_mask_t targets);
    snp_job_t job;
    job = '{
        entry: entry_id_t'(entry),
        opcode: opcode,
        targets: targets,
        fwd_nid: '0,
        fwd_txn_id: '0,
        line: line
    };
    if (opcode inside {SnpSharedFwd, SnpCleanFwd, SnpOnceFwd, SnpNotSharedDirtyFwd,
                       SnpUniqueFwd}) begin
      job.fwd_nid    = src_id;
      job.fwd_txn_id = txn_id;
    end
    return job;
  endfunction

  function automatic mem_read_job_t read_job(entry_index_t entry, line_t line, node_id_t src_id,
                                             txn_id_t txn_id, logic ordered, mem_read_kind_e kind,
                                             cache_state_e grant);
    mem_read_job_t job;
    job = '{
        entry: entry_id_t'(entry),
        line: line,
        kind: kind,
        ordered: ordered,
        return_nid: '0,
        return_txn_id: '0,
        return_resp: RespI
    };
    if (kind != MemReadHome) begin
      job.return_nid        = src_id;
      job.return_txn_id     = txn_id;
      job.return_resp.state = grant;
    end
    return job;
  endfunction

  // A home read that is not merged leaves its data to the memory port, which needs the
  // requester's fields. Only entries that wait for CompAck hear when the data has left.
  function automatic mem_return_t return_record(
      mem_read_kind_e kind, logic merge, logic ack_expected, node_id_t src_id, txn_id_t txn_id,
      logic separate, cache_state_e grant);
    mem_return_t record;
    record = '{
        to_requester: PortReturn && kind == MemReadHome && !merge,
        notify: 1'b0,
        tgt_id: src_id,
        txn_id: txn_id,
        opcode: separate ? DatDataSepResp : DatCompData,
        resp: RespI
    };
    record.notify = record.to_requester && ack_expected;
    record.resp.state = grant;
    return record;
  endfunction

  // the first jobs need only the line and the requester of the entry
  // verilator lint_off UNUSEDSIGNAL
  alloc_t         decide_request;
  // verilator lint_on UNUSEDSIGNAL
  issue_t         issue_d;
  issue_t         issue_q;
  entry_index_t   issue_entry_q;
  logic           sf_direct_blocked;
  sf_req_t        sf_direct_req;
  entry_index_t   lookup_pick_entry;
  sf_req_t        lookup_pick_req;
  logic           lookup_pick_allocate;
  logic           lookup_pick_sent;
  entry_vector_t  lookup_busy;
  entry_index_t   update_pick_entry;
  sf_req_t        update_pick_req;
  logic           update_pick_allocate;
  logic           update_pick_sent;
  entry_vector_t  update_busy;
  entry_vector_t  walk_bi;
  entry_vector_t  lookup_want;
  entry_vector_t  update_want;
  entry_vector_t  lookup_req;
  entry_vector_t  update_req;
  entry_index_t   snp_pick_entry;
  snp_job_t       snp_pick_job;
  logic           snp_pick_sent;
  logic           snp_blocked;
  entry_vector_t  snp_busy;
  entry_index_t   mrd_pick_entry;
  read_req_t      mrd_pick_job;
  read_req_t      mrd_head;
  logic           mrd_pick_sent;
  logic           mrd_blocked;
  entry_vector_t  mrd_busy;
  entry_index_t   mwr_pick_entry;
  mem_write_job_t mwr_pick_job;
  logic           mwr_pick_sent;
  entry_vector_t  mwr_busy;
  entry_index_t   rsp_pick_entry;
  rsp_flit_t      rsp_pick_flit;
  logic           rsp_pick_receipt;
  logic           rsp_pick_sent;
  entry_vector_t  rsp_busy;
  entry_index_t   txd_pick_entry;
  dbuf_tx_job_t   txd_pick_job;
  logic           txd_pick_sent;
  entry_vector_t  txd_busy;

  // The first snoop and memory read leave from this register in the cycle after the
  // decision, without passing an arbiter.
  assign decide_request = table_i[decide_entry_i];

  always_comb begin
    issue_d = '0;
    issue_d.snp_valid = decide_valid_i && dec_snp_i;
    issue_d.snp = snoop_job(
      decide_entry_i,
      decide_request.line,
      decide_request.src_id,
      decide_request.txn_id,
      dec_snp_op_i,
      dec_snp_targets_i
    );
    issue_d.mrd_valid = decide_valid_i && dec_mrd_i;
    issue_d.mrd.job = read_job(
      decide_entry_i,
      decide_request.line,
      decide_request.src_id,
      decide_request.txn_id,
      ordered_i[decide_entry_i],
      dec_mrd_kind_i,
      dec_grant_i
    );
    issue_d.mrd.ret = return_record(
      dec_mrd_kind_i,
      1'b0,
      ack_expected_i[decide_entry_i],
      decide_request.src_id,
      decide_request.txn_id,
      dec_txd_sep_i,
      dec_grant_i
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q       <= '0;
      issue_entry_q <= '0;
    end else begin
      issue_q.snp_valid <= issue_d.snp_valid;
      issue_q.mrd_valid <= issue_d.mrd_valid;
      if (decide_valid_i) begin
        issue_q.snp   <= issue_d.snp;
        issue_q.mrd   <= issue_d.mrd;
        issue_entry_q <= decide_entry_i;
      end
    end
  end

  assign snp_blocked_hot_o = hot(snp_blocked, issue_entry_q);
  assign mrd_blocked_hot_o = hot(mrd_blocked, issue_entry_q);

  // filter requests
  assign sf_direct_req = '{
          op: SfLookup,
          entry: fresh_i.entry,
          line: fresh_i.line,
          allocate: fresh_allocate_i,
          requester: fresh_i.src_id[ClusterIdWidth-1:0],
          way_enable: fresh_i.snap.way_enable,
          way: '0,
          invalidate: 1'b0,
          state: '0
      };

  // Walker BIs take a filter port only when no other entry waits for it, so a
  // domain exit does not crowd the other requesters out of the filter.
  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      walk_bi[entry] = table_i[entry].kind == AllocWalkBi;
    end
  end

  assign lookup_want = sf_pend_i & lookup_pend_i & head_i & live_i;
  assign update_want = sf_pend_i & ~lookup_pend_i & head_i & live_i;
  assign lookup_req = others_first(lookup_want, walk_bi);
  assign update_req = others_first(update_want, walk_bi);

  assign lookup_pick_allocate = table_i[lookup_pick_entry].kind == AllocRequest &&
      is_allocating_read(
      table_i[lookup_pick_entry].opcode
  );

  assign lookup_pick_req = '{
          op: SfLookup,
          entry: entry_id_t'(lookup_pick_entry),
          line: table_i[lookup_pick_entry].line,
          allocate: lookup_pick_allocate,
          requester: table_i[lookup_pick_entry].src_id[ClusterIdWidth-1:0],
          way_enable: table_i[lookup_pick_entry].snap.way_enable,
          way: '0,
          invalidate: 1'b0,
          state: '0
      };

  rhn_flow_queue #(
      .NumEntries(NumEntries),
      .T(sf_req_t)
  ) u_lookup_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (lookup_req),
      .pick_entry_o    (lookup_pick_entry),
      .pick_job_i      (lookup_pick_req),
      .pick_sent_o     (lookup_pick_sent),
      .direct_valid_i  (fresh_valid_i),
      .direct_entry_i  (entry_index(fresh_i.entry)),
      .direct_job_i    (sf_direct_req),
      .direct_blocked_o(sf_direct_blocked),
      .busy_o          (lookup_busy),
      .valid_o         (sf_lookup_valid_o),
      .job_o           (sf_lookup_o),
      .ready_i         (sf_lookup_ready_i)
  );

  // updates and reissued allocations
  always_comb begin
    update_pick_allocate = realloc_pend_i[update_pick_entry];
    update_pick_req = '{
        op: SfUpdate,
        entry: entry_id_t'(update_pick_entry),
        line: table_i[update_pick_entry].line,
        allocate: 1'b0,
        requester: table_i[update_pick_entry].src_id[ClusterIdWidth-1:0],
        way_enable: table_i[update_pick_entry].snap.way_enable,
        way: way_i[update_pick_entry],
        invalidate: update_invalidate_i[update_pick_entry],
        state: update_state_i[update_pick_entry]
    };
    if (update_pick_allocate) begin
      update_pick_req.op         = SfAllocate;
      update_pick_req.allocate   = 1'b1;
      update_pick_req.way        = '0;
      update_pick_req.invalidate = 1'b0;
      update_pick_req.state      = '0;
    end
  end

  rhn_flow_queue #(
      .NumEntries(NumEntries),
      .T(sf_req_t)
  ) u_update_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (update_req),
      .pick_entry_o    (update_pick_entry),
      .pick_job_i      (update_pick_req),
      .pick_sent_o     (update_pick_sent),
      .direct_valid_i  (1'b0),
      .direct_entry_i  ('0),
      .direct_job_i    ('0),
      // verilator lint_off PINCONNECTEMPTY
      // nothing bypasses the update pick
      .direct_blocked_o(),
      // verilator lint_on PINCONNECTEMPTY
      .busy_o          (update_busy),
      .valid_o         (sf_update_valid_o),
      .job_o           (sf_update_o),
      .ready_i         (sf_update_ready_i)
  );

  assign lookup_sent_hot_o = hot(lookup_pick_sent, lookup_pick_entry);
  assign realloc_sent_hot_o = hot(update_pick_sent && update_pick_allocate, update_pick_entry);
  assign update_sent_hot_o = hot(update_pick_sent && !update_pick_allocate, update_pick_entry);

  // snoop jobs
  assign snp_pick_job = snoop_job(
      snp_pick_entry,
      table_i[snp_pick_entry].line,
      table_i[snp_pick_entry].src_id,
      table_i[snp_pick_entry].txn_id,
      snp_op_i[snp_pick_entry],
      snp_targets_i[snp_pick_entry]
  );

  rhn_flow_queue #(
      .NumEntries(NumEntries),
      .T(snp_job_t)
  ) u_snp_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (snp_pend_i & head_i & live_i),
      .pick_entry_o    (snp_pick_entry),
      .pick_job_i      (snp_pick_job),
      .pick_sent_o     (snp_pick_sent),
      .direct_valid_i  (issue_q.snp_valid),
      .direct_entry_i  (issue_entry_q),
      .direct_job_i    (issue_q.snp),
      .direct_blocked_o(snp_blocked),
      .busy_o          (snp_busy),
      .valid_o         (snp_job_valid_o),
      .job_o           (snp_job_o),
      .ready_i         (snp_job_ready_i)
  );

  assign snp_sent_hot_o = hot(snp_pick_sent, snp_pick_entry);

  // memory reads
  assign mrd_pick_job.job = read_job(
      mrd_pick_entry,
      table_i[mrd_pick_entry].line,
      table_i[mrd_pick_entry].src_id,
      table_i[mrd_pick_entry].txn_id,
      ordered_i[mrd_pick_entry],
      mrd_kind_i[mrd_pick_entry],
      grant_i[mrd_pick_entry]
  );
  assign mrd_pick_job.ret = return_record(
      mrd_kind_i[mrd_pick_entry],
      merge_i[mrd_pick_entry],
      ack_expected_i[mrd_pick_entry],
      table_i[mrd_pick_entry].src_id,
      table_i[mrd_pick_entry].txn_id,
      txd_sep_i[mrd_pick_entry],
      grant_i[mrd_pick_entry]
  );

  rhn_flow_queue #(
      .NumEntries(NumEntries),
      .T(read_req_t)
  ) u_mrd_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (mrd_pend_i & head_i & live_i),
      .pick_entry_o    (mrd_pick_entry),
      .pick_job_i      (mrd_pick_job),
      .pick_sent_o     (mrd_pick_sent),
      .direct_valid_i  (issue_q.mrd_valid),
      .direct_entry_i  (issue_entry_q),
      .direct_job_i    (issue_q.mrd),
      .direct_blocked_o(mrd_blocked),
      .busy_o          (mrd_busy),
      .valid_o         (mem_read_valid_o),
      .job_o           (mrd_head),
      .ready_i         (mem_read_ready_i)
  );

  assign mem_read_o = mrd_head.job;
  assign mem_return_o = mrd_head.ret;

  assign mrd_sent_hot_o = hot(mrd_pick_sent, mrd_pick_entry);

  // memory writes
  assign mwr_pick_job = '{
          entry: entry_id_t'(mwr_pick_entry),
          line: table_i[mwr_pick_entry].line,
          partial: write_partial_i[mwr_pick_entry]
      };

  rhn_flow_queue #(
      .NumEntries(NumEntries),
      .T(mem_write_job_t)
  ) u_mwr_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (mwr_pend_i & head_i & live_i),
      .pick_entry_o    (mwr_pick_entry),
      .pick_job_i      (mwr_pick_job),
      .pick_sent_o     (mwr_pick_sent),
      .direct_valid_i  (1'b0),
      .direct_entry_i  ('0),
      .direct_job_i    ('0),
      // verilator lint_off PINCONNECTEMPTY
      .direct_blocked_o(),
      // verilator lint_on PINCONNECTEMPTY
      .busy_o          (mwr_busy),
      .valid_o         (mem_write_valid_o),
      .job_o           (mem_write_o),
      .ready_i         (mem_write_ready_i)
  );

  assign mwr_sent_hot_o = hot(mwr_pick_sent, mwr_pick_entry);

  // TXRSP lane 0, ReadReceipt ahead of the completion of the same entry
  always_comb begin
    rsp_pick_receipt = rcpt_pend_i[rsp_pick_entry];
    rsp_pick_flit = '{
        tgt_id: table_i[rsp_pick_entry].src_id,
        src_id: HomeNodeId,
        txn_id: table_i[rsp_pick_entry].txn_id,
        opcode: RspReadReceipt,
        resp_err: RespErrOk,
        resp: RespI,
        fwd_state: RespI,
        dbid: '0,
        p_crd_type: PCrdCluster
    };
    if (!rsp_pick_receipt) begin
      rsp_pick_flit.opcode     = comp_op_i[rsp_pick_entry];
      rsp_pick_flit.resp.state = comp_state_i[rsp_pick_entry];
      rsp_pick_flit.dbid       = txn_id_t'(rsp_pick_entry);
      if (comp_nderr_i[rsp_pick_entry]) begin
        rsp_pick_flit.resp_err = RespErrNderr;
      end
    end
  end

  rhn_flow_queue #(
      .NumEntries(NumEntries),
      .T(rsp_flit_t)
  ) u_rsp_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (rsp_pend_i & head_i & live_i),
      .pick_entry_o    (rsp_pick_entry),
      .pick_job_i      (rsp_pick_flit),
      .pick_sent_o     (rsp_pick_sent),
      .direct_valid_i  (1'b0),
      .direct_entry_i  ('0),
      .direct_job_i    ('0),
      // verilator lint_off PINCONNECTEMPTY
      .direct_blocked_o(),
      // verilator lint_on PINCONNECTEMPTY
      .busy_o          (rsp_busy),
      .valid_o         (rsp_valid_o),
      .job_o           (rsp_flit_o),
      .ready_i         (rsp_ready_i)
  );

  assign rcpt_sent_hot_o = hot(rsp_pick_sent && rsp_pick_receipt, rsp_pick_entry);
  assign comp_sent_hot_o = hot(rsp_pick_sent && !rsp_pick_receipt, rsp_pick_entry);
  assign dbid_sent_hot_o = hot(
      rsp_pick_sent && !rsp_pick_receipt &&
                             rsp_pick_flit.opcode == RspCompDbidResp &&
                             !comp_nderr_i[rsp_pick_entry],
      rsp_pick_entry
  );

  // TXDAT jobs
  always_comb begin
    txd_pick_job = '{
        entry: entry_id_t'(txd_pick_entry),
        tgt_id: table_i[txd_pick_entry].src_id,
        txn_id: table_i[txd_pick_entry].txn_id,
        opcode: txd_sep_i[txd_pick_entry] ? DatDataSepResp : DatCompData,
        resp_err: data_err_i[txd_pick_entry] ? RespErrDerr : RespErrOk,
        resp: RespI,
        dbid: txn_id_t'(txd_pick_entry)
    };
    txd_pick_job.resp.state = grant_i[txd_pick_entry];
  end

  rhn_flow_queue #(
      .NumEntries(NumEntries),
      .T(dbuf_tx_job_t)
  ) u_txd_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (txd_pend_i & head_i & live_i),
      .pick_entry_o    (txd_pick_entry),
      .pick_job_i      (txd_pick_job),
      .pick_sent_o     (txd_pick_sent),
      .direct_valid_i  (1'b0),
      .direct_entry_i  ('0),
      .direct_job_i    ('0),
      // verilator lint_off PINCONNECTEMPTY
      .direct_blocked_o(),
      // verilator lint_on PINCONNECTEMPTY
      .busy_o          (txd_busy),
      .valid_o         (tx_job_valid_o),
      .job_o           (tx_job_o),
      .ready_i         (tx_job_ready_i)
  );

  assign txd_sent_hot_o = hot(txd_pick_sent, txd_pick_entry);


  assign fresh_sent_o = fresh_valid_i && !sf_direct_blocked;
  assign busy_o = lookup_busy | update_busy | snp_busy | mrd_busy | mwr_busy | rsp_busy | txd_busy;
  assign snp_accept_hot_o = hot(snp_job_valid_o && snp_job_ready_i, entry_index(snp_job_o.entry));

  // checks
  `RHN_ASSERT(SfLookupLive, sf_lookup_valid_o |-> live_i[entry_index(sf_lookup_o.entry
                            )] && head_i[entry_index(sf_lookup_o.entry)])
  `RHN_ASSERT(SfUpdateLive, sf_update_valid_o |-> live_i[entry_index(sf_update_o.entry
                            )] && head_i[entry_index(sf_update_o.entry)])
  `RHN_ASSERT(SfLookupOp, sf_lookup_valid_o |-> sf_lookup_o.op == SfLookup)
  `RHN_ASSERT(SfUpdateOp, sf_update_valid_o |-> sf_update_o.op != SfLookup)
  `RHN_ASSERT(OneFilterRequest, (lookup_busy & update_busy) == '0)
  `RHN_ASSERT(SnpJobLive, snp_job_valid_o |-> live_i[entry_index(snp_job_o.entry
                          )] && head_i[entry_index(snp_job_o.entry)])
  `RHN_ASSERT(MemReadLive, mem_read_valid_o |-> live_i[entry_index(mem_read_o.entry
                           )] && head_i[entry_index(mem_read_o.entry)])
  `RHN_ASSERT(MemWriteLive, mem_write_valid_o |-> live_i[entry_index(mem_write_o.entry
                            )] && head_i[entry_index(mem_write_o.entry)])
  `RHN_ASSERT(TxJobLive, tx_job_valid_o |-> live_i[entry_index(tx_job_o.entry
                         )] && head_i[entry_index(tx_job_o.entry)])
  `RHN_ASSERT(RspLive, rsp_valid_o |-> (rsp_busy & live_i & head_i) != '0)
  `RHN_ASSERT(NoHomeDirty, tx_job_valid_o |-> !tx_job_o.resp.pass_dirty)
  `RHN_ASSERT(ReturnOnlyHome,
              (mem_read_valid_o && mem_return_o.to_requester) |-> mem_read_o.kind == MemReadHome)
  `RHN_ASSERT(NotifyOnlyReturned,
              (mem_read_valid_o && mem_return_o.notify) |-> mem_return_o.to_requester)
  `RHN_COVER(ReturnedRead, mem_read_valid_o && mem_read_ready_i && mem_return_o.to_requester)
  `RHN_COVER(ReturnedReadNotify, mem_read_valid_o && mem_read_ready_i && mem_return_o.notify)
  `RHN_COVER(DirectLookup, fresh_sent_o)
  `RHN_COVER(DirectSnoopBlocked, snp_blocked)

endmodule
