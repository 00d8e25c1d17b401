`include "rhn_assert.svh"

module rhn_flow_decide
  import rhn_pkg::*;
#(
    parameter bit DmtSupported = 1'b1
) (
    // clock, reset and valid are seen by the assertions only
    // verilator lint_off UNUSEDSIGNAL
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic valid_i,
    // verilator lint_on UNUSEDSIGNAL

    // allocation (0) or lookup result (1)
    input logic result_i,

    // request
    input alloc_kind_e kind_i,
    input req_op_e opcode_i,
    input req_err_e error_i,
    input node_id_t src_id_i,
    input logic dct_en_i,
    input logic dmt_en_i,
    input logic ordered_i,
    input cluster_mask_t bi_targets_i,
    input way_mask_t way_enable_i,

    // filter result
    input logic hit_i,
    input dir_state_t state_i,
    input way_id_t way_i,
    input logic alloc_pending_i,

    // lookup
    output logic needs_lookup_o,
    output logic allocate_o,

    // first jobs
    output logic snp_valid_o,
    output snp_op_e snp_op_o,
    output cluster_mask_t snp_targets_o,
    output logic mrd_valid_o,
    output mem_read_kind_e mrd_kind_o,
    output cache_state_e grant_o,
    output logic txd_on_data_o,
    output logic txd_sep_o,

    // completion
    output logic comp_now_o,
    output rsp_op_e comp_op_o,
    output cache_state_e comp_state_o,
    output logic comp_nderr_o,
    output logic rcpt_now_o,
    output logic rcpt_on_mem_o,

    // after the snoops
    output logic after_read_o,
    output logic after_rsp_o,
    output logic after_write_o,
    output logic after_discard_o,

    // write data
    output logic wdata_write_o,
    output logic write_partial_o,

    // directory
    output logic present_o,
    output logic alloc_wait_o,
    output logic update_now_o,
    output logic update_later_o,
    output logic update_invalidate_o,
    output dir_state_t update_state_o
);

  cluster_mask_t requester;
  cluster_mask_t owner_bit;
  cluster_mask_t listed;
  cluster_mask_t holder_bit;
  cluster_mask_t others;
  cluster_mask_t clean_others;
  logic          holder;
  logic          requester_listed;
  logic          is_request;
  logic          no_lookup_op;
  logic          shared_read;
  logic          unique_read;
  logic          make_unique_listed;
  logic          walk_exit;
  logic          dir_write;
  logic          dir_invalidate;
  dir_state_t    dir_state;

  // request classes
  assign is_request = (kind_i == AllocRequest) && (error_i == ReqErrNone);
  assign no_lookup_op = opcode_i inside {ReqReadNoSnp, ReqWriteNoSnpFull, ReqWriteNoSnpPtl};
  assign needs_lookup_o = (kind_i == AllocWalkBi) || (is_request && !no_lookup_op);
  assign allocate_o = is_request && is_allocating_read(opcode_i);

  // directory seen by the request
  always_comb begin
    requester = '0;
    if (kind_i == AllocRequest && is_cluster(src_id_i)) begin
      requester[src_id_i[ClusterIdWidth-1:0]] = 1'b1;
    end
    owner_bit = '0;
    if (hit_i && state_i.owner_valid) begin
      owner_bit[state_i.owner] = 1'b1;
    end
  end

  assign listed = hit_i ? (state_i.sharers | owner_bit) : '0;
  assign holder_bit = owner_bit & ~requester;
  assign holder = holder_bit != '0;
  assign others = listed & ~requester;
  assign clean_others = others & ~holder_bit;
  assign requester_listed = (listed & requester) != '0;

  assign shared_read = opcode_i inside {ReqReadClean, ReqReadNotSharedDirty, ReqReadShared};
  assign make_unique_listed = (opcode_i == ReqMakeReadUnique) && requester_listed;
  assign unique_read = (opcode_i inside {ReqReadUnique, ReqReadPreferUnique}) ||
                       ((opcode_i == ReqMakeReadUnique) && !requester_listed);
  assign walk_exit = bi_targets_i != '1;

  always_comb begin
    snp_valid_o     = 1'b0;
    snp_op_o        = SnpCleanInvalid;
    snp_targets_o   = '0;
    mrd_valid_o     = 1'b0;
    mrd_kind_o      = MemReadHome;
    grant_o         = CacheI;
    txd_on_data_o   = 1'b0;
    txd_sep_o       = 1'b0;
    comp_now_o      = 1'b0;
    comp_op_o       = RspComp;
    comp_state_o    = CacheI;
    comp_nderr_o    = 1'b0;
    rcpt_now_o      = 1'b0;
    after_read_o    = 1'b0;
    after_rsp_o     = 1'b0;
    after_write_o   = 1'b0;
    after_discard_o = 1'b0;
    wdata_write_o   = 1'b0;
    write_partial_o = 1'b0;

    if (!result_i) begin
      // allocation: entries without a lookup get their whole plan here
      if (kind_i == AllocVictimBi) begin
        snp_valid_o   = bi_targets_i != '0;
        snp_targets_o = bi_targets_i;
      end else if (kind_i == AllocRequest && error_i != ReqErrNone) begin
        comp_now_o   = 1'b1;
        comp_nderr_o = 1'b1;
        rcpt_now_o   = ordered_i;
      end else if (kind_i == AllocRequest) begin
        unique case (opcode_i)
          ReqReadNoSnp: begin
            mrd_valid_o   = 1'b1;
            mrd_kind_o    = dmt_en_i ? MemReadDirect : MemReadHome;
            txd_on_data_o = !dmt_en_i;
          end
          ReqWriteNoSnpFull, ReqWriteNoSnpPtl: begin
            comp_now_o      = 1'b1;
            comp_op_o       = RspCompDbidResp;
            wdata_write_o   = 1'b1;
            write_partial_o = opcode_i == ReqWriteNoSnpPtl;
          end
          // the completion of a copy-back does not depend on the lookup
          ReqWriteBackFull, ReqWriteBackPtl: begin
            comp_now_o      = 1'b1;
            comp_op_o       = RspCompDbidResp;
            write_partial_o = opcode_i == ReqWriteBackPtl;
          end
          ReqEvict: begin
            comp_now_o = 1'b1;
          end
          default: begin
          end
        endcase
      end
    end else if (kind_i == AllocWalkBi) begin
      if (walk_exit) begin
        snp_targets_o = listed & bi_targets_i;
      end else if (hit_i && !way_enable_i[way_i]) begin
        snp_targets_o = listed;
      end
      snp_valid_o = snp_targets_o != '0;
    end else if (is_request) begin
      if (shared_read) begin
        grant_o = CacheSc;
        if (holder) begin
          snp_valid_o   = 1'b1;
          snp_targets_o = holder_bit;
          after_read_o  = 1'b1;
          unique case (opcode_i)
            ReqReadClean: snp_op_o = dct_en_i ? SnpCleanFwd : SnpClean;
            ReqReadNotSharedDirty: snp_op_o = dct_en_i ? SnpNotSharedDirtyFwd : SnpNotSharedDirty;
            default: snp_op_o = dct_en_i ? SnpSharedFwd : SnpShared;
          endcase
        end else begin
          mrd_valid_o = 1'b1;
        end
      end else if (unique_read || (opcode_i inside {ReqReadOnceCleanInvalid,
                                                    ReqReadOnceMakeInvalid})) begin
        grant_o = unique_read ? CacheUc : CacheI;
        if (holder && unique_read && dct_en_i && clean_others == '0) begin
          snp_valid_o   = 1'b1;
          snp_op_o      = SnpUniqueFwd;
          snp_targets_o = holder_bit;
          after_read_o  = 1'b1;
        end else if (holder) begin
          snp_valid_o   = 1'b1;
          snp_op_o      = SnpUnique;
          snp_targets_o = holder_bit | clean_others;
          after_read_o  = 1'b1;
        end else if (clean_others != '0) begin
          // memory read in parallel with the invalidations
          snp_valid_o   = 1'b1;
          snp_op_o      = SnpUnique;
          snp_targets_o = clean_others;
          mrd_valid_o   = 1'b1;
          txd_sep_o     = 1'b1;
          after_rsp_o   = 1'b1;
          comp_op_o     = RspRespSepData;
          comp_state_o  = grant_o;
        end else begin
          mrd_valid_o = 1'b1;
        end
      end else if (make_unique_listed) begin
        comp_state_o = CacheUc;
        if (others != '0) begin
          snp_valid_o   = 1'b1;
          snp_op_o      = SnpUnique;
          snp_targets_o = others;
          after_rsp_o   = 1'b1;
        end else begin
          comp_now_o = 1'b1;
        end
      end else begin
        unique case (opcode_i)
          ReqReadOnce: begin
            if (holder) begin
              snp_valid_o   = 1'b1;
              snp_op_o      = dct_en_i ? SnpOnceFwd : SnpOnce;
              snp_targets_o = holder_bit;
              after_read_o  = 1'b1;
            end else begin
              mrd_valid_o = 1'b1;
            end
          end
          ReqWriteBackFull, ReqWriteBackPtl: begin
            wdata_write_o   = holder_bit == '0 && hit_i && state_i.owner_valid;
            write_partial_o = opcode_i == ReqWriteBackPtl;
          end
          ReqWriteUniqueFull, ReqWriteUniquePtl: begin
            wdata_write_o   = 1'b1;
            write_partial_o = opcode_i == ReqWriteUniquePtl;
            comp_op_o       = RspCompDbidResp;
            snp_targets_o   = others;
            snp_valid_o     = others != '0;
            after_rsp_o     = snp_valid_o;
            comp_now_o      = !snp_valid_o;
          end
          ReqCleanShared: begin
            if (requester_listed) begin
              comp_state_o = (state_i.owner_valid && state_i.unique_owner) ? CacheUc : CacheSc;
            end
            snp_op_o      = SnpCleanShared;
            snp_targets_o = holder_bit;
            snp_valid_o   = holder;
            after_rsp_o   = holder;
            after_write_o = holder;
            comp_now_o    = !holder;
          end
          ReqCleanInvalid, ReqMakeInvalid: begin
            snp_op_o        = (opcode_i == ReqCleanInvalid) ? SnpCleanInvalid : SnpMakeInvalid;
            snp_targets_o   = others;
            snp_valid_o     = others != '0;
            after_rsp_o     = snp_valid_o;
            after_write_o   = snp_valid_o && (opcode_i == ReqCleanInvalid);
            after_discard_o = opcode_i == ReqMakeInvalid;
            comp_now_o      = !snp_valid_o;
          end
          default: begin
          end
        endcase
      end
    end

    // memory path M(G) or S(G)
    if (mrd_valid_o) begin
      if (txd_sep_o) begin
        mrd_kind_o = dmt_en_i ? MemReadDirectSep : MemReadHome;
      end else begin
        mrd_kind_o = dmt_en_i ? MemReadDirect : MemReadHome;
      end
      txd_on_data_o = !dmt_en_i;
    end
  end

  assign rcpt_on_mem_o = ordered_i && mrd_valid_o;

  // directory
  assign present_o = result_i && (hit_i || (allocate_o && !hit_i));
  assign alloc_wait_o = result_i && allocate_o && !hit_i && alloc_pending_i;

  rhn_flow_dir u_dir (
      .kind_i       (kind_i),
      .opcode_i     (opcode_i),
      .src_id_i     (src_id_i),
      .present_i    (present_o),
      .state_i      (hit_i ? state_i : '0),
      .snp_op_i     (snp_op_o),
      .snooped_i    ('0),
      .kept_i       ('0),
      .kept_dirty_i ('0),
      .kept_unique_i('0),
      .write_o      (dir_write),
      .invalidate_o (dir_invalidate),
      .state_o      (dir_state)
  );

  assign update_later_o = result_i && present_o && snp_valid_o;
  assign update_now_o = result_i && !snp_valid_o && dir_write;
  assign update_invalidate_o = dir_invalidate;
  assign update_state_o = dir_state;

`ifdef RHN_ASSERTIONS_ON
  logic forward_op;
  logic read_decision;
  logic lookup_decision;
  logic path_forward;
  logic path_snoop;
  logic path_parallel;
  logic path_memory;
  logic one_read_path;
  logic one_follow_up;
  logic forward_target;
  logic one_first_job;

  function automatic logic single_holder(dir_state_t state);
    cluster_mask_t owner_only;
    owner_only = '0;
    owner_only[state.owner] = 1'b1;
    return !state.unique_owner || (state.owner_valid && state.sharers == owner_only);
  endfunction

  assign forward_op = snp_op_o inside {SnpSharedFwd, SnpCleanFwd, SnpNotSharedDirtyFwd, SnpOnceFwd,
                                       SnpUniqueFwd};
  assign lookup_decision = valid_i && result_i && is_request;
  assign read_decision = lookup_decision && (shared_read || unique_read ||
      (opcode_i inside {ReqReadOnce, ReqReadOnceCleanInvalid, ReqReadOnceMakeInvalid}));

  // read paths
  assign path_forward = snp_valid_o && forward_op && !mrd_valid_o && after_read_o;
  assign path_snoop = snp_valid_o && !forward_op && !mrd_valid_o && after_read_o;
  assign path_parallel = snp_valid_o && mrd_valid_o && txd_sep_o && after_rsp_o;
  assign path_memory = mrd_valid_o && !snp_valid_o && !txd_sep_o;
  assign one_read_path = $onehot({path_forward, path_snoop, path_parallel, path_memory});
  assign one_follow_up = (snp_valid_o == (after_read_o || after_rsp_o)) &&
                         !(after_read_o && after_rsp_o);
  assign one_first_job = $onehot0({comp_now_o, snp_valid_o, mrd_valid_o});
  assign forward_target = holder && $onehot(holder_bit) && snp_targets_o == holder_bit;

  `RHN_ASSERT(OneReadPath, read_decision |-> one_read_path)
  `RHN_ASSERT(OneLookupPath, lookup_decision |-> $onehot0({comp_now_o, snp_valid_o, path_memory}))
  `RHN_ASSERT(OneFollowUp, lookup_decision |-> one_follow_up)
  `RHN_ASSERT(OneAllocationPath, (valid_i && !result_i) |-> one_first_job)
  `RHN_ASSERT(LookupFirst,
              (valid_i && !result_i && needs_lookup_o) |-> !snp_valid_o && !mrd_valid_o)
  `RHN_ASSERT(MakeReadUniquePath,
              (lookup_decision && make_unique_listed) |-> comp_now_o != snp_valid_o)

  // snoop targets
  `RHN_ASSERT(SnoopTargets, (valid_i && snp_valid_o) |-> snp_targets_o != '0)
  `RHN_ASSERT(NoSnoopOfRequester, (valid_i && snp_valid_o) |-> (snp_targets_o & requester) == '0)
  `RHN_ASSERT(ForwardNeedsDct, (valid_i && snp_valid_o && forward_op) |-> dct_en_i)
  `RHN_ASSERT(ForwardToHolder, (valid_i && snp_valid_o && forward_op) |-> forward_target)
  `RHN_ASSERT(UniqueForwardAlone,
              (valid_i && snp_valid_o && snp_op_o == SnpUniqueFwd) |-> others == holder_bit)

  // memory path
  `RHN_ASSERT(DirectNeedsDmt,
              (valid_i && mrd_valid_o && mrd_kind_o != MemReadHome) |-> dmt_en_i && DmtSupported)
  `RHN_ASSERT(DirectSepParallel,
              (valid_i && mrd_valid_o && mrd_kind_o == MemReadDirectSep) |-> txd_sep_o)
  `RHN_ASSERT(HomeDataSent,
              (valid_i && mrd_valid_o) |-> txd_on_data_o == (mrd_kind_o == MemReadHome))

  // MakeInvalid never writes its snoop data
  `RHN_ASSERT(MakeInvalidDiscards,
              (lookup_decision && opcode_i == ReqMakeInvalid) |-> after_discard_o && !after_write_o)
  `RHN_ASSERT(DiscardWithoutWrite, (valid_i && after_discard_o) |-> !wdata_write_o)

  // directory
  `RHN_ASSERT(UniqueHasOneSharer, (valid_i && update_now_o) |-> single_holder(update_state_o))

  `RHN_COVER(ForwardShared, valid_i && snp_valid_o && forward_op && shared_read)
  `RHN_COVER(ForwardUnique, valid_i && snp_valid_o && snp_op_o == SnpUniqueFwd)
  `RHN_COVER(ForwardOnce, valid_i && snp_valid_o && snp_op_o == SnpOnceFwd)
  `RHN_COVER(UniqueNotForwarded,
             lookup_decision && unique_read && holder && dct_en_i && clean_others != '0)
  `RHN_COVER(ParallelRead, read_decision && path_parallel)
  `RHN_COVER(DirectRead, valid_i && mrd_valid_o && mrd_kind_o == MemReadDirect)
  `RHN_COVER(DirectSepRead, valid_i && mrd_valid_o && mrd_kind_o == MemReadDirectSep)
  `RHN_COVER(MakeInvalidDecided, lookup_decision && opcode_i == ReqMakeInvalid)
  `RHN_COVER(UniqueUpdateNow, valid_i && update_now_o && update_state_o.unique_owner)
`endif

endmodule
