`include "rhn_assert.svh"

module rhn_snoop
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter node_id_t HomeNodeId = 7'd32,
    parameter logic [SliceIdWidth-1:0] SliceId = 3'd0,
    parameter int unsigned JobDepth = 2
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // jobs from the flow engines
    input  logic     job_valid_i,
    input  snp_job_t job_i,
    output logic     job_ready_o,

    // TXSNP
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_ready_i,

    // responses by entry
    input logic       rsp_event_valid_i,
    input rsp_event_t rsp_event_i,
    input logic       dat_event_valid_i,
    // byte enables belong to the data buffer
    // verilator lint_off UNUSEDSIGNAL
    input dat_event_t dat_event_i,
    // verilator lint_on UNUSEDSIGNAL

    // results
    output logic        done_valid_o,
    output snp_result_t done_o,
    output logic        err_valid_o,
    output err_event_t  err_o,
    output logic        idle_o
);

  localparam int unsigned JobCountWidth = $clog2(JobDepth + 1);

  typedef struct packed {
    cluster_mask_t pending;
    cluster_mask_t first_beat;
    cluster_mask_t kept;
    cluster_mask_t kept_dirty;
    cluster_mask_t kept_unique;
    logic          data_valid;
    logic          data_partial;
    logic          data_dirty;
    logic          forwarded;
    logic          forward_data;
    resp_t         fwd_state;
    resp_err_e     resp_err;
  } merge_t;

  // fan-out
  logic                              job_take;
  logic                              fifo_push;
  logic                              fifo_ready;
  logic                              fifo_valid;
  snp_job_t                          fifo_head;
  logic                              fifo_pop;
  logic          [JobCountWidth-1:0] fifo_count;
  logic                              active_q;
  logic                              active_d;
  snp_job_t                          current_q;
  snp_job_t                          current_d;
  cluster_mask_t                     remaining_q;
  cluster_mask_t                     remaining_d;
  logic                              source_valid;
  snp_job_t                          source_job;
  cluster_mask_t                     source_targets;
  cluster_mask_t                     target;
  cluster_id_t                       target_id;
  cluster_mask_t                     rest;
  logic                              snp_fire;

  // responses
  logic                              rsp_snoop;
  logic                              dat_snoop;
  cluster_mask_t                     rsp_node;
  cluster_mask_t                     dat_node;
  cluster_mask_t                     rsp_pending;
  cluster_mask_t                     dat_pending;
  cluster_mask_t                     dat_first_beat;
  logic                              rsp_take;
  logic                              dat_take;
  logic                              dat_clash;
  logic                              dat_last;
  logic                              rsp_bad;
  logic                              dat_bad;
  logic                              rsp_log;
  logic                              dat_log;

  // entry state
  merge_t        [   MaxEntries-1:0] state_q;
  merge_t        [   MaxEntries-1:0] state_d;
  entry_mask_t                       complete;
  entry_mask_t                       done_pending_q;
  entry_mask_t                       done_pending_d;
  entry_mask_t                       entry_busy;

  // result
  entry_mask_t                       grant;
  entry_id_t                         grant_entry;
  logic                              grant_valid;
  merge_t                            granted;
  logic                              done_valid_q;
  snp_result_t                       done_q;

  // errors
  err_event_t                        rsp_error;
  err_event_t                        dat_error;
  logic                              err_valid_q;
  logic                              err_valid_d;
  err_event_t                        err_q;
  err_event_t                        err_d;
  logic                              spill_valid_q;
  logic                              spill_valid_d;
  err_event_t                        spill_q;
  err_event_t                        spill_d;
  logic                              idle_q;

  function automatic cluster_mask_t node_bit(node_id_t node);
    cluster_mask_t mask = '0;
    if (is_cluster(node)) begin
      mask[node[ClusterIdWidth-1:0]] = 1'b1;
    end
    return mask;
  endfunction

  // EXOK counts as OK on input
  function automatic resp_err_e worse(resp_err_e held, resp_err_e seen);
    resp_err_e value;
    value = (seen == RespErrExOk) ? RespErrOk : seen;
    return (value > held) ? value : held;
  endfunction

  // A unique keeper without PassDirty may have turned UD silently, so it counts as dirty.
  function automatic logic keeps_dirty(resp_t resp);
    return (resp.state == CacheSd) || ((resp.state == CacheUc) && !resp.pass_dirty);
  endfunction

  // job queue
  assign job_ready_o = fifo_ready;
  assign job_take = job_valid_i && job_ready_o;
  assign fifo_push = job_take && (active_q || fifo_valid);
  assign fifo_pop = !active_q && fifo_valid;

  rhn_fifo #(
      .T    (snp_job_t),
      .Depth(JobDepth)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fifo_push),
      .push_data_i (job_i),
      .push_ready_o(fifo_ready),
      .pop_valid_o (fifo_valid),
      .pop_data_o  (fifo_head),
      .pop_ready_i (fifo_pop),
      .count_o     (fifo_count)
  );

  // An idle engine takes a new job straight from the port, so its first flit leaves in the
  // cycle of acceptance.
  always_comb begin
    if (active_q) begin
      source_valid   = 1'b1;
      source_job     = current_q;
      source_targets = remaining_q;
    end else if (fifo_valid) begin
      source_valid   = 1'b1;
      source_job     = fifo_head;
      source_targets = fifo_head.targets;
    end else begin
      source_valid   = job_valid_i;
      source_job     = job_i;
      source_targets = job_i.targets;
    end
  end

  // lowest target first
  assign target = source_targets & (~source_targets + 1'b1);

  always_comb begin
    target_id = '0;
    for (int unsigned cluster = 0; cluster < NumClusters; cluster++) begin
      if (target[cluster]) begin
        target_id = target_id | cluster_id_t'(cluster);
      end
    end
  end

  assign snp_valid_o = source_valid;
  assign snp_flit_o.tgt_id = node_id_t'(target_id);
  assign snp_flit_o.src_id = HomeNodeId;
  assign snp_flit_o.txn_id = txn_id_t'(source_job.entry);
  assign snp_flit_o.fwd_nid = source_job.fwd_nid;
  assign snp_flit_o.fwd_txn_id = source_job.fwd_txn_id;
  assign snp_flit_o.opcode = source_job.opcode;
  assign snp_flit_o.addr = {source_job.line, SliceId};
  assign snp_fire = snp_valid_o && snp_ready_i;
  assign rest = snp_fire ? (source_targets & ~target) : source_targets;

  always_comb begin
    active_d    = 1'b0;
    current_d   = current_q;
    remaining_d = remaining_q;
    if (source_valid) begin
      active_d    = rest != '0;
      current_d   = source_job;
      remaining_d = rest;
    end
  end

  // response decode
  assign rsp_snoop = rsp_event_valid_i && (rsp_event_i.opcode inside {RspSnpResp, RspSnpRespFwded});
  assign dat_snoop = dat_event_valid_i &&
                     (dat_event_i.opcode inside {DatSnpRespData, DatSnpRespDataPtl,
                                                 DatSnpRespDataFwded});
  assign rsp_node = node_bit(rsp_event_i.src_id);
  assign dat_node = node_bit(dat_event_i.src_id);
  assign rsp_pending = state_q[rsp_event_i.entry].pending;
  assign dat_pending = state_q[dat_event_i.entry].pending;
  assign dat_first_beat = state_q[dat_event_i.entry].first_beat;

  assign rsp_take = rsp_snoop && ((rsp_pending & rsp_node) != '0);
  assign dat_clash = rsp_take && (rsp_event_i.entry == dat_event_i.entry) && (rsp_node == dat_node);
  assign dat_take = dat_snoop && ((dat_pending & dat_node) != '0) && !dat_clash;

  // Beats may arrive in either order, so a data response counts at its second beat.
  assign dat_last = dat_take && ((dat_first_beat & dat_node) != '0);
  assign rsp_bad = rsp_snoop && !rsp_take;
  assign dat_bad = dat_snoop && !dat_take;

  // every flit with DERR or NDERR is logged, unexpected ones as such
  assign rsp_log = rsp_bad || (rsp_take && rsp_event_i.resp_err inside {RespErrDerr, RespErrNderr});
  assign dat_log = dat_bad || (dat_take && dat_event_i.resp_err inside {RespErrDerr, RespErrNderr});

  // entry state
  always_comb begin
    for (int unsigned entry = 0; entry < MaxEntries; entry++) begin
      state_d[entry]  = state_q[entry];
      complete[entry] = 1'b0;

      if (entry < NumEntries) begin
        if (job_take && (32'(job_i.entry) == entry)) begin
          state_d[entry]         = '0;
          state_d[entry].pending = job_i.targets;
        end

        if (rsp_take && (32'(rsp_event_i.entry) == entry)) begin
          state_d[entry].pending  = state_d[entry].pending & ~rsp_node;
          state_d[entry].resp_err = worse(state_d[entry].resp_err, rsp_event_i.resp_err);
          if (rsp_event_i.resp.state != CacheI) begin
            state_d[entry].kept = state_d[entry].kept | rsp_node;
          end
          if (keeps_dirty(rsp_event_i.resp)) begin
            state_d[entry].kept_dirty = state_d[entry].kept_dirty | rsp_node;
          end
          if (rsp_event_i.resp.state == CacheUc) begin
            state_d[entry].kept_unique = state_d[entry].kept_unique | rsp_node;
          end
          if (rsp_event_i.opcode == RspSnpRespFwded) begin
            state_d[entry].forwarded = 1'b1;
            state_d[entry].fwd_state = rsp_event_i.fwd_state;
          end
        end

        if (dat_take && (32'(dat_event_i.entry) == entry)) begin
          state_d[entry].resp_err = worse(state_d[entry].resp_err, dat_event_i.resp_err);
          if (dat_last) begin
            state_d[entry].pending    = state_d[entry].pending & ~dat_node;
            state_d[entry].first_beat = state_d[entry].first_beat & ~dat_node;
            if (dat_event_i.resp.state != CacheI) begin
              state_d[entry].kept = state_d[entry].kept | dat_node;
            end
            if (keeps_dirty(dat_event_i.resp)) begin
              state_d[entry].kept_dirty = state_d[entry].kept_dirty | dat_node;
            end
            if (dat_event_i.resp.state == CacheUc) begin
              state_d[entry].kept_unique = state_d[entry].kept_unique | dat_node;
            end
            if (dat_event_i.resp.pass_dirty) begin
              state_d[entry].data_dirty = 1'b1;
            end
            if (dat_event_i.opcode == DatSnpRespDataPtl) begin
              state_d[entry].data_partial = 1'b1;
            end else begin
              state_d[entry].data_valid = 1'b1;
            end
            if (dat_event_i.opcode == DatSnpRespDataFwded) begin
              state_d[entry].forwarded    = 1'b1;
              state_d[entry].forward_data = 1'b1;
              state_d[entry].fwd_state    = dat_event_i.fwd_state;
            end
          end else begin
            state_d[entry].first_beat = state_d[entry].first_beat | dat_node;
          end
        end

        complete[entry] = (((rsp_take && (32'(rsp_event_i.entry) == entry)) ||
                            (dat_last && (32'(dat_event_i.entry) == entry))) &&
                           (state_d[entry].pending == '0));
      end
    end
  end

  assign done_pending_d = (done_pending_q & ~grant) | complete;

  // one result a cycle
  rhn_rr_arbiter #(
      .N(MaxEntries)
  ) u_done_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (done_pending_q),
      .advance_i  (grant_valid),
      .grant_o    (grant),
      .grant_idx_o(grant_entry),
      .valid_o    (grant_valid)
  );

  always_comb begin
    granted = '0;
    for (int unsigned entry = 0; entry < MaxEntries; entry++) begin
      granted = granted | (state_q[entry] & {$bits(merge_t) {grant[entry]}});
    end
  end

  // errors
  assign rsp_error = '{
          code: rsp_bad ? ErrUnexpectedRsp : ErrSnoopData,
          node: rsp_event_i.src_id,
          txn_id: txn_id_t'(rsp_event_i.entry),
          entry: rsp_event_i.entry
      };
  assign dat_error = '{
          code: dat_bad ? ErrUnexpectedDat : ErrSnoopData,
          node: dat_event_i.src_id,
          txn_id: txn_id_t'(dat_event_i.entry),
          entry: dat_event_i.entry
      };

  // A held-back error leaves first, and a third one arriving in the same cycle is dropped.
  always_comb begin
    err_valid_d   = 1'b0;
    err_d         = err_q;
    spill_valid_d = 1'b0;
    spill_d       = spill_q;
    if (spill_valid_q) begin
      err_valid_d   = 1'b1;
      err_d         = spill_q;
      spill_valid_d = rsp_log || dat_log;
      spill_d       = rsp_log ? rsp_error : dat_error;
    end else if (rsp_log) begin
      err_valid_d   = 1'b1;
      err_d         = rsp_error;
      spill_valid_d = dat_log;
      spill_d       = dat_error;
    end else if (dat_log) begin
      err_valid_d = 1'b1;
      err_d       = dat_error;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < MaxEntries; entry++) begin
      entry_busy[entry] = state_q[entry].pending != '0;
    end
  end

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      current_q      <= '0;
      remaining_q    <= '0;
      state_q        <= '0;
      done_pending_q <= '0;
      done_valid_q   <= 1'b0;
      done_q         <= '0;
      err_valid_q    <= 1'b0;
      err_q          <= '0;
      spill_valid_q  <= 1'b0;
      spill_q        <= '0;
      idle_q         <= 1'b0;
    end else begin
      active_q       <= active_d;
      current_q      <= current_d;
      remaining_q    <= remaining_d;
      state_q        <= state_d;
      done_pending_q <= done_pending_d;
      done_valid_q   <= grant_valid;
      if (grant_valid) begin
        done_q.entry        <= grant_entry;
        done_q.kept         <= granted.kept;
        done_q.kept_dirty   <= granted.kept_dirty;
        done_q.kept_unique  <= granted.kept_unique;
        done_q.data_valid   <= granted.data_valid;
        done_q.data_partial <= granted.data_partial;
        done_q.data_dirty   <= granted.data_dirty;
        done_q.forwarded    <= granted.forwarded;
        done_q.forward_data <= granted.forward_data;
        done_q.fwd_state    <= granted.fwd_state;
        done_q.resp_err     <= granted.resp_err;
      end
      err_valid_q <= err_valid_d;
      err_q <= err_d;
      spill_valid_q <= spill_valid_d;
      spill_q <= spill_d;
      idle_q         <= !active_d && (fifo_count == '0) && (entry_busy == '0) &&
                        (done_pending_q == '0) && !done_valid_q && !spill_valid_q;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign idle_o = idle_q;

  // checks
  `RHN_ASSERT_INIT(EntriesValid, NumEntries >= 1 && NumEntries <= MaxEntries)
  `RHN_ASSERT_INIT(DepthValid, JobDepth >= 1)
  `RHN_ASSERT_STABLE_HANDSHAKE(Job, job_valid_i, job_ready_o, job_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(Flit, snp_valid_o, snp_ready_i, snp_flit_o)
  `RHN_ASSERT_KNOWN(JobValidKnown, job_valid_i)
  `RHN_ASSERT_KNOWN(SnpReadyKnown, snp_ready_i)
  `RHN_ASSERT_KNOWN(RspValidKnown, rsp_event_valid_i)
  `RHN_ASSERT_KNOWN(DatValidKnown, dat_event_valid_i)
  `RHN_ASSERT(JobHasTargets, job_valid_i |-> job_i.targets != '0)
  `RHN_ASSERT(JobInRange, job_valid_i |-> 32'(job_i.entry) < NumEntries)
  `RHN_ASSERT(OneJobPerEntry, job_take |-> !entry_busy[job_i.entry] && !done_pending_q[job_i.entry])
  `RHN_ASSERT(FlitHasTarget, snp_valid_o |-> source_targets != '0)
  `RHN_ASSERT(DoneOnce, (complete & done_pending_q) == '0)
  `RHN_ASSERT(DoneIdleEntry, (done_pending_q & entry_busy) == '0)
  `RHN_ASSERT_ONEHOT0(TargetOneHot, target)
  `RHN_COVER(FirstFlitBypass, job_take && !active_q && !fifo_valid && snp_fire)
  `RHN_COVER(FlitBackpressure, snp_valid_o && !snp_ready_i)
  `RHN_COVER(TwoComplete, $countones(complete) == 2)
  `RHN_COVER(ResultWaits, grant_valid && $countones(done_pending_q) > 1)
  `RHN_COVER(ErrorDropped, spill_valid_q && rsp_log && dat_log)

endmodule
