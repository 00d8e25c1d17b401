`include "rhn_assert.svh"

module rhn_l2_mshr_retry
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
#(
    parameter l2_home_table_t HomeNodeIds = L2DefaultHomeNodeIds
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // RetryAck and PCrdGrant
    input logic      retry_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input rsp_flit_t retry_i,
    // verilator lint_on UNUSEDSIGNAL

    // MSHRs
    input  l2_mshr_entry_t [L2NumMshrs-1:0] entries_i,
    input  l2_mshr_mask_t                   open_i,
    output logic                            mshr_ack_valid_o,
    output l2_mshr_id_t                     mshr_ack_id_o,
    output logic                            mshr_ack_resend_o,
    output p_crd_type_e                     mshr_ack_p_crd_type_o,
    output logic                            mshr_grant_valid_o,
    output l2_mshr_id_t                     mshr_grant_id_o,

    // buffer entries
    input  logic          wb_alloc_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  l2_wb_alloc_t  wb_alloc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  l2_wb_mask_t   wb_waiting_i,
    output logic          wb_refused_valid_o,
    output l2_wb_id_t     wb_refused_id_o,
    output logic          wb_resend_valid_o,
    output l2_wb_resend_t wb_resend_o,

    // error event
    output logic          err_valid_o,
    output l2_err_event_t err_o
);

  localparam int unsigned NumTxns = L2NumMshrs + L2NumWbEntries;
  localparam l2_grant_count_t MaxGrants = l2_grant_count_t'(NumTxns);

  // flit decode
  logic is_ack;
  logic is_grant;
  l2_txn_ref_t ack_ref;
  // verilator lint_off UNUSEDSIGNAL
  l2_mshr_entry_t ack_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign is_ack = retry_valid_i && retry_i.opcode == RspRetryAck;
  assign is_grant = retry_valid_i && retry_i.opcode == RspPCrdGrant;
  assign ack_ref = '{wb: retry_i.txn_id[6], index: retry_i.txn_id[L2MshrIdWidth-1:0]};
  assign ack_entry = entries_i[ack_ref.index];

  // home of each buffer entry, taken at its allocation
  l2_home_t [L2NumWbEntries-1:0] wb_home_q;
  p_crd_type_e [L2NumWbEntries-1:0] wb_p_crd_type_q;
  l2_wb_mask_t wb_refused_q;
  l2_wb_mask_t wb_refused_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_home_q <= '0;
    end else if (wb_alloc_valid_i) begin
      wb_home_q[wb_alloc_i.wb] <= l2_home_of(wb_alloc_i.line);
    end
  end

  // home of a PCrdGrant
  logic grant_home_known;
  l2_home_t grant_home;

  always_comb begin
    grant_home_known = 1'b0;
    grant_home = '0;
    for (int unsigned h = 0; h < L2NumHomes; h++) begin
      if (retry_i.src_id == HomeNodeIds[h]) begin
        grant_home_known = 1'b1;
        grant_home = l2_home_t'(h);
      end
    end
  end

  // RetryAck acceptance
  logic ack_accept;
  l2_home_t ack_home;
  l2_err_code_e ack_code;
  logic pending_wb_resend;

  assign pending_wb_resend = wb_resend_valid_o && wb_resend_o.wb == ack_ref.index;

  always_comb begin
    ack_accept = 1'b0;
    ack_code   = L2ErrNone;
    if (ack_ref.wb) begin
      ack_home = wb_home_q[ack_ref.index];
      if (wb_waiting_i[ack_ref.index] && !wb_refused_q[ack_ref.index] && !pending_wb_resend) begin
        ack_accept = 1'b1;
      end else begin
        ack_code = L2ErrUnexpectedRsp;
      end
    end else begin
      ack_home = l2_home_of(ack_entry.line);
      if (ack_entry.state == L2MshrFree) begin
        ack_code = L2ErrTxnIdFree;
      end else if (!open_i[ack_ref.index]) begin
        ack_code = L2ErrUnexpectedRsp;
      end else begin
        ack_accept = 1'b1;
        // a RetryAck to a resend breaks the home's rule but is still honoured
        if (!ack_entry.allow_retry) begin
          ack_code = L2ErrUnexpectedRsp;
        end
      end
    end
  end

  // grant counts and refused lists
  // The lists are linked through one next pointer per transaction, because a transaction
  // sits on at most one list at a time.
  l2_grant_count_t [L2NumHomes-1:0] count_q;
  l2_grant_count_t [L2NumHomes-1:0] count_d;
  logic [L2NumHomes-1:0] listed_q;
  logic [L2NumHomes-1:0] listed_d;
  l2_txn_ref_t [L2NumHomes-1:0] head_q;
  l2_txn_ref_t [L2NumHomes-1:0] head_d;
  l2_txn_ref_t [L2NumHomes-1:0] tail_q;
  l2_txn_ref_t [L2NumHomes-1:0] tail_d;
  l2_txn_ref_t [NumTxns-1:0] next_q;
  logic link_valid;
  l2_txn_ref_t link_from;
  l2_txn_ref_t link_to;

  logic resend_valid;
  logic resend_now;
  l2_txn_ref_t resend_ref;
  logic grant_drop;

  always_comb begin
    count_d = count_q;
    listed_d = listed_q;
    head_d = head_q;
    tail_d = tail_q;
    wb_refused_d = wb_refused_q;
    link_valid = 1'b0;
    link_from = tail_q[ack_home];
    link_to = ack_ref;
    resend_valid = 1'b0;
    resend_now = 1'b0;
    resend_ref = ack_ref;
    grant_drop = 1'b0;

    if (is_ack && ack_accept) begin
      if (count_q[ack_home] != '0) begin
        count_d[ack_home] = count_q[ack_home] - 1'b1;
        resend_valid = 1'b1;
        resend_now = 1'b1;
      end else begin
        if (listed_q[ack_home]) begin
          link_valid = 1'b1;
        end else begin
          head_d[ack_home] = ack_ref;
        end
        tail_d[ack_home]   = ack_ref;
        listed_d[ack_home] = 1'b1;
        if (ack_ref.wb) begin
          wb_refused_d[ack_ref.index] = 1'b1;
        end
      end
    end

    if (is_grant) begin
      if (!grant_home_known) begin
        grant_drop = 1'b1;
      end else if (listed_q[grant_home]) begin
        resend_valid = 1'b1;
        resend_ref = head_q[grant_home];
        head_d[grant_home] = next_q[head_q[grant_home]];
        if (head_q[grant_home] == tail_q[grant_home]) begin
          listed_d[grant_home] = 1'b0;
        end
        if (head_q[grant_home].wb) begin
          wb_refused_d[head_q[grant_home].index] = 1'b0;
        end
      end else if (count_q[grant_home] == MaxGrants) begin
        grant_drop = 1'b1;
      end else begin
        count_d[grant_home] = count_q[grant_home] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      listed_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      next_q <= '0;
      wb_refused_q <= '0;
      wb_p_crd_type_q <= '0;
    end else begin
      count_q <= count_d;
      listed_q <= listed_d;
      head_q <= head_d;
      tail_q <= tail_d;
      wb_refused_q <= wb_refused_d;
      if (link_valid) begin
        next_q[link_from] <= link_to;
      end
      if (is_ack && ack_accept && ack_ref.wb) begin
        wb_p_crd_type_q[ack_ref.index] <= retry_i.p_crd_type;
      end
    end
  end

  // MSHR outcomes
  assign mshr_ack_valid_o = is_ack && ack_accept && !ack_ref.wb;
  assign mshr_ack_id_o = ack_ref.index;
  assign mshr_ack_resend_o = resend_now;
  assign mshr_ack_p_crd_type_o = retry_i.p_crd_type;
  assign mshr_grant_valid_o = is_grant && resend_valid && !resend_ref.wb;
  assign mshr_grant_id_o = resend_ref.index;

  // buffer refusals and resends
  // A refusal is registered like a resend, so the buffer hears of it before any resend
  // that a later PCrdGrant makes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_refused_valid_o <= 1'b0;
      wb_refused_id_o <= '0;
      wb_resend_valid_o <= 1'b0;
      wb_resend_o <= '0;
    end else begin
      wb_refused_valid_o <= is_ack && ack_accept && ack_ref.wb && !resend_now;
      wb_refused_id_o <= ack_ref.index;
      wb_resend_valid_o <= resend_valid && resend_ref.wb;
      wb_resend_o.wb <= resend_ref.index;
      wb_resend_o.p_crd_type <= resend_now ? retry_i.p_crd_type : wb_p_crd_type_q[resend_ref.index];
    end
  end

  // error event
  always_comb begin
    err_valid_o = 1'b0;
    err_o = '0;
    err_o.node = retry_i.src_id;
    err_o.txn_id = retry_i.txn_id;
    if (is_ack && ack_code != L2ErrNone) begin
      err_valid_o = 1'b1;
      err_o.code  = ack_code;
      if (!ack_ref.wb && ack_code != L2ErrTxnIdFree) begin
        err_o.slot = ack_entry.slot;
        err_o.line = ack_entry.line;
      end
    end else if (grant_drop) begin
      err_valid_o = 1'b1;
      err_o.code  = L2ErrUnexpectedRsp;
    end
  end

  // checks
  `RHN_ASSERT_INIT(RefWidth, $bits(l2_txn_ref_t) == $clog2(NumTxns))
  `RHN_ASSERT_KNOWN(RetryValidKnown, retry_valid_i)
  `RHN_ASSERT(RetryOpcode, retry_valid_i |-> retry_i.opcode inside {RspRetryAck, RspPCrdGrant})
  `RHN_ASSERT(RetryTxnRange, is_ack |-> retry_i.txn_id[7] == 1'b0 && retry_i.txn_id[5] == 1'b0)

  for (genvar h = 0; h < L2NumHomes; h++) begin : gen_home_checks
    `RHN_ASSERT(GrantsOrRefusals, !(listed_q[h] && count_q[h] != '0))
    `RHN_ASSERT(GrantCountBound, count_q[h] <= MaxGrants)
  end

  `RHN_COVER(GrantBeforeRetryAck, is_ack && ack_accept && count_q[ack_home] != '0)
  `RHN_COVER(GrantToOldest,
             is_grant && listed_q[grant_home] && head_q[grant_home] != tail_q[grant_home])
  `RHN_COVER(BufferRefused, is_ack && ack_accept && ack_ref.wb && count_q[ack_home] == '0)

endmodule
