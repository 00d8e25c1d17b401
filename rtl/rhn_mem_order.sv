`include "rhn_assert.svh"

module rhn_mem_order
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter int unsigned WriteSlots = 32,
    parameter int unsigned ReleasePorts = 1,
    localparam int unsigned TableSize = NumEntries + WriteSlots,
    localparam int unsigned IndexWidth = $clog2(TableSize),
    localparam int unsigned SlotWidth = (WriteSlots > 1) ? $clog2(WriteSlots) : 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic new_valid_i,
    input logic new_write_i,
    input entry_id_t new_entry_i,
    input line_t new_line_i,
    input logic new_stays_i,
    input logic new_ordered_i,
    input requester_id_t new_requester_i,
    output logic new_issue_o,
    output logic new_held_o,
    output logic slot_valid_o,
    output logic [SlotWidth-1:0] slot_o,
    input logic issue_ready_i,
    output logic pick_valid_o,
    output logic [IndexWidth-1:0] pick_o,
    output line_t pick_line_o,
    input logic [ReleasePorts-1:0] release_valid_i,
    input logic [ReleasePorts-1:0][IndexWidth-1:0] release_i,
    output logic [TableSize-1:0] busy_o,
    output logic [TableSize-1:0] outstanding_o,
    output logic idle_o
);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [TableSize-1:0] table_mask_t;

  typedef enum logic [1:0] {
    PhaseFree,
    PhaseQueued,
    PhasePicked,
    PhaseIssued
  } phase_e;

  phase_e phase_q[TableSize];
  phase_e phase_d[TableSize];
  table_mask_t line_wait_q;
  table_mask_t line_wait_d;
  table_mask_t order_wait_q;
  table_mask_t order_wait_d;
  table_mask_t stays_q;
  table_mask_t stays_d;
  table_mask_t tail_q;
  table_mask_t tail_d;
  table_mask_t succ_valid_q;
  table_mask_t succ_valid_d;
  table_mask_t ordered_q;
  table_mask_t ordered_d;
  table_mask_t order_succ_valid_q;
  table_mask_t order_succ_valid_d;
  index_t succ_q[TableSize];
  index_t succ_d[TableSize];
  index_t order_succ_q[TableSize];
  index_t order_succ_d[TableSize];
  requester_id_t requester_q[TableSize];
  requester_id_t requester_d[TableSize];
  line_t line_q[TableSize];

  logic [NumRequesters-1:0] order_tail_valid_q;
  logic [NumRequesters-1:0] order_tail_valid_d;
  index_t order_tail_q[NumRequesters];
  index_t order_tail_d[NumRequesters];

  logic pick_valid_q;
  index_t pick_q;

  table_mask_t busy;
  table_mask_t eligible;
  table_mask_t leaving;
  table_mask_t cam_hit;
  table_mask_t link;
  index_t new_index;
  logic new_ordered;
  logic line_hold;
  logic order_hold;
  logic new_store;
  logic issue_now;
  logic pick_leaves;
  logic pick_load;
  logic grant_valid;
  index_t grant_index;

  for (genvar i = 0; i < TableSize; i++) begin : gen_status
    assign busy[i] = phase_q[i] != PhaseFree;
    assign eligible[i] = (phase_q[i] == PhaseQueued) && !line_wait_q[i] && !order_wait_q[i];
    assign outstanding_o[i] = phase_q[i] == PhaseIssued;
    assign cam_hit[i] = busy[i] && tail_q[i] && (line_q[i] == new_line_i);
  end

  assign busy_o = busy;

  // free write slot, lowest first
  always_comb begin
    slot_valid_o = 1'b0;
    slot_o = '0;
    for (int slot = int'(WriteSlots) - 1; slot >= 0; slot--) begin
      if (phase_q[NumEntries+slot] == PhaseFree) begin
        slot_valid_o = 1'b1;
        slot_o = slot_t'(slot);
      end
    end
  end

  assign new_index   = new_write_i ? index_t'(NumEntries + 32'(slot_o)) : index_t'(new_entry_i);
  assign new_ordered = new_ordered_i && !new_write_i && (32'(new_requester_i) < NumRequesters);

  // accesses that leave the table this cycle
  assign issue_now   = pick_valid_q && issue_ready_i;
  assign pick_leaves = issue_now && !stays_q[pick_q];

  always_comb begin
    leaving = '0;
    if (pick_leaves) begin
      leaving[pick_q] = 1'b1;
    end
    for (int unsigned port = 0; port < ReleasePorts; port++) begin
      if (release_valid_i[port]) begin
        leaving[release_i[port]] = 1'b1;
      end
    end
  end

  // line and requester holds
  // A tail that leaves in this cycle is not linked to, because its wake-up would be lost. The new
  // access then heads its line.
  assign link = new_valid_i ? (cam_hit & ~leaving) : '0;
  assign line_hold = |link;
  assign order_hold = new_valid_i && new_ordered && order_tail_valid_q[new_requester_i]
                      && !(issue_now && (pick_q == order_tail_q[new_requester_i]));

  // a held access waits for the issue port behind the picked one
  assign new_issue_o = new_valid_i && !line_hold && !order_hold && !pick_valid_q && issue_ready_i;
  assign new_held_o = new_valid_i && (line_hold || order_hold);
  assign new_store = new_valid_i && (!new_issue_o || new_stays_i);

  // pick of the next eligible access
  assign pick_load = (!pick_valid_q || issue_now) && grant_valid;

  rhn_rr_arbiter #(
      .N(TableSize)
  ) u_pick_arbiter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(eligible),
      .advance_i(pick_load),
      // verilator lint_off PINCONNECTEMPTY
      // the index is registered, the one-hot grant is not needed
      .grant_o(),
      // verilator lint_on PINCONNECTEMPTY
      .grant_idx_o(grant_index),
      .valid_o(grant_valid)
  );

  // table update
  always_comb begin
    for (int unsigned i = 0; i < TableSize; i++) begin
      phase_d[i] = phase_q[i];
      succ_d[i] = succ_q[i];
      order_succ_d[i] = order_succ_q[i];
      requester_d[i] = requester_q[i];
    end
    line_wait_d = line_wait_q;
    order_wait_d = order_wait_q;
    stays_d = stays_q;
    tail_d = tail_q;
    succ_valid_d = succ_valid_q;
    ordered_d = ordered_q;
    order_succ_valid_d = order_succ_valid_q;

    // issued access
    if (issue_now) begin
      if (stays_q[pick_q]) begin
        phase_d[pick_q] = PhaseIssued;
      end else begin
        phase_d[pick_q] = PhaseFree;
        tail_d[pick_q] = 1'b0;
        succ_valid_d[pick_q] = 1'b0;
        if (succ_valid_q[pick_q]) begin
          line_wait_d[succ_q[pick_q]] = 1'b0;
        end
      end
      ordered_d[pick_q] = 1'b0;
      order_succ_valid_d[pick_q] = 1'b0;
      if (order_succ_valid_q[pick_q]) begin
        order_wait_d[order_succ_q[pick_q]] = 1'b0;
      end
    end

    // receipts and completions
    for (int unsigned port = 0; port < ReleasePorts; port++) begin
      if (release_valid_i[port]) begin
        phase_d[release_i[port]] = PhaseFree;
        tail_d[release_i[port]] = 1'b0;
        succ_valid_d[release_i[port]] = 1'b0;
        if (succ_valid_q[release_i[port]]) begin
          line_wait_d[succ_q[release_i[port]]] = 1'b0;
        end
      end
    end

    if (pick_load) begin
      phase_d[grant_index] = PhasePicked;
    end

    // link behind the line tail
    for (int unsigned i = 0; i < TableSize; i++) begin
      if (link[i]) begin
        succ_valid_d[i] = 1'b1;
        succ_d[i] = new_index;
        tail_d[i] = 1'b0;
      end
    end

    // link behind the requester's last ordered read
    if (order_hold) begin
      order_succ_valid_d[order_tail_q[new_requester_i]] = 1'b1;
      order_succ_d[order_tail_q[new_requester_i]] = new_index;
    end

    if (new_store) begin
      phase_d[new_index] = new_issue_o ? PhaseIssued : PhaseQueued;
      line_wait_d[new_index] = line_hold;
      order_wait_d[new_index] = order_hold;
      stays_d[new_index] = new_stays_i;
      tail_d[new_index] = 1'b1;
      succ_valid_d[new_index] = 1'b0;
      ordered_d[new_index] = new_ordered && !new_issue_o;
      order_succ_valid_d[new_index] = 1'b0;
      requester_d[new_index] = new_requester_i;
    end
  end

  // last unissued ordered read of each requester
  always_comb begin
    for (int unsigned requester = 0; requester < NumRequesters; requester++) begin
      order_tail_valid_d[requester] = order_tail_valid_q[requester];
      order_tail_d[requester] = order_tail_q[requester];
      if (new_valid_i && new_ordered && !new_issue_o && (32'(new_requester_i) == requester)) begin
        order_tail_valid_d[requester] = 1'b1;
        order_tail_d[requester] = new_index;
      end else if (issue_now && ordered_q[pick_q] && (32'(requester_q[pick_q]) == requester)
                   && (order_tail_q[requester] == pick_q)) begin
        order_tail_valid_d[requester] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < TableSize; i++) begin
        phase_q[i] <= PhaseFree;
        succ_q[i] <= '0;
        order_succ_q[i] <= '0;
        requester_q[i] <= '0;
      end
      line_wait_q <= '0;
      order_wait_q <= '0;
      stays_q <= '0;
      tail_q <= '0;
      succ_valid_q <= '0;
      ordered_q <= '0;
      order_succ_valid_q <= '0;
      for (int unsigned requester = 0; requester < NumRequesters; requester++) begin
        order_tail_q[requester] <= '0;
      end
      order_tail_valid_q <= '0;
      pick_valid_q <= 1'b0;
      pick_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TableSize; i++) begin
        phase_q[i] <= phase_d[i];
        succ_q[i] <= succ_d[i];
        order_succ_q[i] <= order_succ_d[i];
        requester_q[i] <= requester_d[i];
      end
      line_wait_q <= line_wait_d;
      order_wait_q <= order_wait_d;
      stays_q <= stays_d;
      tail_q <= tail_d;
      succ_valid_q <= succ_valid_d;
      ordered_q <= ordered_d;
      order_succ_valid_q <= order_succ_valid_d;
      for (int unsigned requester = 0; requester < NumRequesters; requester++) begin
        order_tail_q[requester] <= order_tail_d[requester];
      end
      order_tail_valid_q <= order_tail_valid_d;
      if (pick_load) begin
        pick_valid_q <= 1'b1;
        pick_q <= grant_index;
      end else if (issue_now) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  // line addresses
  always_ff @(posedge clk_i) begin
    if (new_store) begin
      line_q[new_index] <= new_line_i;
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_o = pick_q;
  assign pick_line_o = line_q[pick_q];
  assign idle_o = (busy == '0) && !pick_valid_q;

  // checks
  `RHN_ASSERT_INIT(SizesValid, NumEntries >= 2 && NumEntries <= MaxEntries && WriteSlots >= 2)
  `RHN_ASSERT_KNOWN(NewValidKnown, new_valid_i)
  `RHN_ASSERT_KNOWN(ReleaseValidKnown, release_valid_i)
  `RHN_ASSERT_KNOWN(IssueReadyKnown, issue_ready_i)
  `RHN_ASSERT(ReadEntryInRange, (new_valid_i && !new_write_i) |-> 32'(new_entry_i) < NumEntries)
  `RHN_ASSERT(WriteHasSlot, (new_valid_i && new_write_i) |-> slot_valid_o)
  `RHN_ASSERT(WriteStays, (new_valid_i && new_write_i) |-> new_stays_i)
  `RHN_ASSERT(
      OrderedRequesterInRange,
      (new_valid_i && new_ordered_i && !new_write_i) |-> 32'(new_requester_i) < NumRequesters)
  `RHN_ASSERT(OneTailPerLine, new_valid_i |-> $onehot0(cam_hit))
  `RHN_ASSERT(NewIndexFree, new_store |-> phase_q[new_index] == PhaseFree)
  `RHN_ASSERT(PickHeld, pick_valid_q |-> phase_q[pick_q] == PhasePicked)
  `RHN_ASSERT(PickStable, (pick_valid_q && !issue_ready_i) |=> pick_valid_q && $stable(pick_q))

  for (genvar i = 0; i < TableSize; i++) begin : gen_entry_check
    `RHN_ASSERT(SuccessorWaits,
                succ_valid_q[i] |-> (line_wait_q[succ_q[i]] && phase_q[succ_q[i]] == PhaseQueued))
    `RHN_ASSERT(OrderSuccessorWaits,
                order_succ_valid_q[i]
                |-> (order_wait_q[order_succ_q[i]] && phase_q[order_succ_q[i]] == PhaseQueued))
    `RHN_ASSERT(WaitOnlyQueued, (line_wait_q[i] || order_wait_q[i]) |-> phase_q[i] == PhaseQueued)
    `RHN_ASSERT(SuccessorOnlyBusy, (succ_valid_q[i] || tail_q[i]) |-> busy[i])
  end

  // Two releases in one cycle never meet on a line, because only the head of a line is issued and a
  // line has one head.
  for (genvar port = 0; port < ReleasePorts; port++) begin : gen_release_check
    `RHN_ASSERT(ReleaseOutstanding,
                release_valid_i[port] |-> phase_q[release_i[port]] == PhaseIssued)
    `RHN_ASSERT(ReleaseNotPick,
                (release_valid_i[port] && pick_valid_q) |-> release_i[port] != pick_q)
    for (genvar other = port + 1; other < ReleasePorts; other++) begin : gen_pair
      `RHN_ASSERT(
          ReleasesDistinct,
          (release_valid_i[port] && release_valid_i[other]) |-> release_i[port] != release_i[other])
      `RHN_ASSERT(ReleasesOnTwoLines,
                  (release_valid_i[port] && release_valid_i[other])
                  |-> line_q[release_i[port]] != line_q[release_i[other]])
    end
  end

  for (genvar requester = 0; requester < NumRequesters; requester++) begin : gen_order_check
    `RHN_ASSERT(OrderTailUnissued,
                order_tail_valid_q[requester]
                |-> (phase_q[order_tail_q[requester]] inside {PhaseQueued, PhasePicked}))
  end

  `RHN_COVER(LineHold, new_valid_i && line_hold)
  `RHN_COVER(OrderHold, new_valid_i && order_hold)
  `RHN_COVER(LinkToLeavingTail, new_valid_i && |(cam_hit & leaving))
  `RHN_COVER(ChainOfTwoWaiters, new_valid_i && line_hold && |(link & line_wait_q))

  if (ReleasePorts > 1) begin : gen_release_cover
    `RHN_COVER(TwoReleases, release_valid_i[0] && release_valid_i[1])
    `RHN_COVER(TwoReleasesWake,
               release_valid_i[0] && release_valid_i[1]
               && (succ_valid_q[release_i[0]] || succ_valid_q[release_i[1]]))
    `RHN_COVER(TwoReleasesBesideLink,
               release_valid_i[0] && release_valid_i[1] && new_valid_i
               && (line_hold || |(cam_hit & leaving)))
  end

endmodule
