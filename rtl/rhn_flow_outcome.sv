`include "rhn_assert.svh"

module rhn_flow_outcome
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

    // entry
    input alloc_kind_e kind_i,
    input req_op_e opcode_i,
    input node_id_t src_id_i,
    input logic ordered_i,
    input logic dmt_en_i,
    input logic after_read_i,
    input logic after_rsp_i,
    input logic after_write_i,
    input logic after_discard_i,
    input logic update_later_i,
    input logic present_i,
    input dir_state_t state_i,
    input snp_op_e snp_op_i,
    input cluster_mask_t snp_targets_i,

    // merged snoop responses; the entry index and the forwarded state are not needed here
    // verilator lint_off UNUSEDSIGNAL
    input snp_result_t result_i,
    // verilator lint_on UNUSEDSIGNAL

    // data path
    output logic mrd_valid_o,
    output mem_read_kind_e mrd_kind_o,
    output logic txd_now_o,
    output logic txd_on_data_o,
    output logic mwr_now_o,
    output logic mwr_on_data_o,
    output logic write_partial_o,
    output logic data_err_o,

    // messages to the requester
    output logic rcpt_now_o,
    output logic rcpt_on_mem_o,
    output logic comp_now_o,
    output logic comp_on_write_o,

    // directory
    output logic update_o,
    output logic update_invalidate_o,
    output dir_state_t update_state_o
);

  logic dirty_data;
  logic write_unique;
  logic dir_write;

  assign write_unique = opcode_i inside {ReqWriteUniqueFull, ReqWriteUniquePtl};
  assign dirty_data   = (result_i.data_valid || result_i.data_partial) && result_i.data_dirty;
  assign data_err_o   = result_i.resp_err inside {RespErrDerr, RespErrNderr};

  always_comb begin
    mrd_valid_o     = 1'b0;
    mrd_kind_o      = MemReadHome;
    txd_now_o       = 1'b0;
    txd_on_data_o   = 1'b0;
    mwr_now_o       = 1'b0;
    mwr_on_data_o   = 1'b0;
    write_partial_o = 1'b0;
    rcpt_now_o      = 1'b0;
    rcpt_on_mem_o   = 1'b0;
    comp_now_o      = 1'b0;
    comp_on_write_o = 1'b0;

    if (after_read_i) begin
      if (result_i.forwarded) begin
        mwr_now_o  = result_i.forward_data;
        rcpt_now_o = ordered_i;
      end else if (result_i.data_valid) begin
        txd_now_o  = 1'b1;
        mwr_now_o  = result_i.data_dirty;
        rcpt_now_o = ordered_i;
      end else if (result_i.data_partial) begin
        // partial snoop bytes are merged over a home read, then sent and written back
        mrd_valid_o   = 1'b1;
        txd_on_data_o = 1'b1;
        mwr_on_data_o = 1'b1;
        rcpt_now_o    = ordered_i;
      end else begin
        mrd_valid_o   = 1'b1;
        mrd_kind_o    = dmt_en_i ? MemReadDirect : MemReadHome;
        txd_on_data_o = !dmt_en_i;
        rcpt_on_mem_o = ordered_i;
      end
    end else begin
      // write unique data joins the snoop data in the data buffer and is written once
      mwr_now_o       = dirty_data && !after_discard_i && !write_unique;
      write_partial_o = !result_i.data_valid;
      comp_on_write_o = after_rsp_i && after_write_i && mwr_now_o;
      comp_now_o      = after_rsp_i && !comp_on_write_o;
    end
  end

  rhn_flow_dir u_dir (
      .kind_i       (kind_i),
      .opcode_i     (opcode_i),
      .src_id_i     (src_id_i),
      .present_i    (present_i),
      .state_i      (state_i),
      .snp_op_i     (snp_op_i),
      .snooped_i    (snp_targets_i),
      .kept_i       (result_i.kept),
      .kept_dirty_i (result_i.kept_dirty),
      .kept_unique_i(result_i.kept_unique),
      .write_o      (dir_write),
      .invalidate_o (update_invalidate_o),
      .state_o      (update_state_o)
  );

  assign update_o = update_later_i && dir_write;

`ifdef RHN_ASSERTIONS_ON
  logic direct_allowed;
  logic dirty_kept;
  logic one_read_follow_up;
  logic holder_kept_unique;

  function automatic logic single_holder(dir_state_t state);
    cluster_mask_t owner_only;
    owner_only = '0;
    owner_only[state.owner] = 1'b1;
    return !state.unique_owner || (state.owner_valid && state.sharers == owner_only);
  endfunction

  assign direct_allowed = mrd_kind_o == MemReadDirect && dmt_en_i && DmtSupported &&
                          !result_i.data_partial;
  assign dirty_kept = dirty_data && !after_discard_i && !write_unique;
  assign one_read_follow_up = $onehot({result_i.forwarded, txd_now_o, mrd_valid_o});
  assign holder_kept_unique = update_state_o.unique_owner &&
                              (result_i.kept_unique & snp_targets_i) != '0;

  // follow-up paths
  `RHN_ASSERT(OneReadFollowUp, (valid_i && after_read_i) |-> one_read_follow_up)
  `RHN_ASSERT(NoDataWithoutRead,
              (valid_i && !after_read_i) |-> !mrd_valid_o && !txd_now_o && !txd_on_data_o)
  `RHN_ASSERT(OneCompletion, valid_i |-> !(comp_now_o && comp_on_write_o))
  `RHN_ASSERT(DirectNeedsDmt,
              (valid_i && mrd_valid_o && mrd_kind_o != MemReadHome) |-> direct_allowed)

  // dirty data at the home
  `RHN_ASSERT(DirtyDataWritten, (valid_i && dirty_kept) |-> mwr_now_o || mwr_on_data_o)
  `RHN_ASSERT(ForwardDataWritten, (valid_i && result_i.forward_data) |-> mwr_now_o)
  `RHN_ASSERT(DiscardNotWritten,
              (valid_i && after_discard_i) |-> !mwr_now_o && !mwr_on_data_o && !comp_on_write_o)

  // directory
  `RHN_ASSERT(UniqueHasOneSharer, (valid_i && update_o) |-> single_holder(update_state_o))

  `RHN_COVER(ForwardDone, valid_i && after_read_i && result_i.forwarded)
  `RHN_COVER(ForwardWithData, valid_i && result_i.forward_data)
  `RHN_COVER(FailedForwardDirect, valid_i && mrd_valid_o && mrd_kind_o == MemReadDirect)
  `RHN_COVER(PartialMerge, valid_i && after_read_i && mrd_valid_o && mwr_on_data_o)
  `RHN_COVER(DirtyDataWrite, valid_i && dirty_data && mwr_now_o)
  `RHN_COVER(DirtyDataDiscarded, valid_i && dirty_data && after_discard_i)
  `RHN_COVER(HolderKeptUnique, valid_i && update_later_i && holder_kept_unique)
  `RHN_COVER(UniqueUpdate, valid_i && update_o && update_state_o.unique_owner)
`endif

endmodule
