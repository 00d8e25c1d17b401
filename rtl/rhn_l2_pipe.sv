`include "rhn_assert.svh"

module rhn_l2_pipe
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
#(
    parameter int unsigned NumSets = L2NumSets
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // sources
    input  logic         snp_valid_i,
    input  l2_snoop_t    snp_i,
    output logic         snp_ready_o,
    input  logic         fill_valid_i,
    input  l2_fill_t     fill_i,
    output logic         fill_ready_o,
    input  logic         wb_send_valid_i,
    input  l2_wb_id_t    wb_send_id_i,
    output logic         wb_send_ready_o,
    input  logic         replay_valid_i,
    input  l2_req_pass_t replay_i,
    output logic         replay_ready_o,
    input  logic         walk_valid_i,
    input  l2_walk_t     walk_i,
    output logic         walk_ready_o,
    input  logic         new_valid_i,
    input  l2_req_pass_t new_i,
    output logic         new_ready_o,

    // line compares
    output logic           lookup_valid_o,
    output line_addr_t     lookup_line_o,
    input  l2_mshr_match_t mshr_match_i,
    input  l2_wb_match_t   wb_match_i,

    // free and freed entries
    input logic        mshr_free_valid_i,
    input l2_mshr_id_t mshr_free_id_i,
    input logic        wb_free_valid_i,
    input l2_wb_id_t   wb_free_id_i,
    input logic        mshr_freed_valid_i,
    input l2_mshr_id_t mshr_freed_id_i,
    input logic        wb_freed_valid_i,
    input l2_wb_id_t   wb_freed_id_i,

    // P3 decision
    output logic             outcome_valid_o,
    output l2_req_outcome_t  outcome_o,
    output logic             store_rd_valid_o,
    output l2_slot_t         store_rd_slot_o,
    output logic             mshr_alloc_valid_o,
    output l2_mshr_alloc_t   mshr_alloc_o,
    output logic             fill_done_valid_o,
    output l2_mshr_id_t      fill_done_id_o,
    output logic             fill_rd_valid_o,
    output l2_mshr_id_t      fill_rd_id_o,
    output logic             wb_alloc_valid_o,
    output l2_wb_alloc_t     wb_alloc_o,
    output logic             wb_snooped_valid_o,
    output l2_wb_id_t        wb_snooped_id_o,
    output logic             wb_release_valid_o,
    output l2_wb_id_t        wb_release_id_o,
    output logic             wb_rd_valid_o,
    output l2_wb_id_t        wb_rd_id_o,
    output logic             snoop_result_valid_o,
    output l2_snoop_result_t snoop_result_o,
    output logic             data_cmd_valid_o,
    output l2_data_cmd_t     data_cmd_o,
    output logic             walk_result_valid_o,
    output l2_walk_result_t  walk_result_o,

    // status
    output logic          clear_done_o,
    output logic          busy_o,
    output logic          err_valid_o,
    output l2_err_event_t err_o
);

  localparam int unsigned SetWidth = $clog2(NumSets);
  localparam int unsigned EntryWidth = LineAddrWidth - SetWidth + $bits(l2_state_e);
  localparam int unsigned SetDataWidth = L2NumWays * EntryWidth;
  localparam int unsigned NumHolds = 5;
  localparam bit SizeSupported = NumSets >= 64 && NumSets <= L2NumSets &&
      (NumSets & (NumSets - 1)) == 0;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [SetDataWidth-1:0] set_data_t;

  // the set bits are the low bits of the line
  // verilator lint_off UNUSEDSIGNAL
  function automatic set_t set_of(line_addr_t line);
    return line[SetWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A pass may write its tag in P3 unless P2 already knows that it will not.
  // The P0 bank check uses this registered hint instead of the decision, to
  // keep the P3 decision off the tag RAM address path.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic may_write(l2_pass_t pass, l2_lookup_t lookup);
    // verilator lint_on UNUSEDSIGNAL
    logic hit_valid;
    hit_valid = lookup.hit && l2_is_valid(lookup.state);
    unique case (pass.kind)
      L2PassRequest: begin
        if (lookup.mshr_hit || lookup.wb_hit) begin
          return 1'b0;
        end else if (hit_valid) begin
          return (pass.op == L2OpStore && lookup.state == L2StateUc) ||
                 (pass.op == L2OpCleanShared && l2_is_dirty(lookup.state)) ||
              pass.op == L2OpCleanInvalid;
        end
        return pass.op inside {L2OpLoad, L2OpStore};
      end
      L2PassSnoop: return hit_valid && !lookup.wb_hit;
      L2PassFill:
      return pass.fill.way_valid && !(pass.fill.op inside {L2OpCleanShared, L2OpCleanInvalid});
      L2PassWalkLine: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // stage registers
  logic                                             p1_valid_q;
  l2_pipe_op_t                                      p1_q;
  logic                                             p2_valid_q;
  l2_pipe_op_t                                      p2_q;
  set_data_t                                        p2_data_q;
  logic                                             p3_valid_q;
  l2_pipe_op_t                                      p3_q;
  set_data_t                                        p3_data_q;
  logic                                             p3_may_write_q;
  logic                                             p3_mshr_gone_q;
  logic                                             p3_wb_gone_q;
  logic                                             p3_wb_snooped_q;
  logic                                             p4_valid_q;
  // P4 keeps the whole operation for waveforms, of which the interlock reads the set and data op
  // verilator lint_off UNUSEDSIGNAL
  l2_pipe_op_t                                      p4_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                             p5_valid_q;
  logic                                             p5_merge_q;
  set_t                                             p5_set_q;

  // P0 arbitration
  logic                                             tags_ready;
  logic                                             send;
  l2_wb_id_t                                        send_id;
  logic                                             issue;
  l2_pass_t                                         issue_pass;
  set_t                                             issue_set;
  logic                                             reserve;
  logic        [        NumHolds-1:0]               hold_valid;
  logic        [        NumHolds-1:0][SetWidth-1:0] hold_set;
  logic                                             bank_busy_valid;
  logic        [L2TagBankIdWidth-1:0]               bank_busy;

  assign hold_valid = {p5_valid_q && p5_merge_q, p4_valid_q, p3_valid_q, p2_valid_q, p1_valid_q};
  assign hold_set = {
    p5_set_q,
    set_of(p4_q.pass.line),
    set_of(p3_q.pass.line),
    set_of(p2_q.pass.line),
    set_of(p1_q.pass.line)
  };

  assign bank_busy_valid = p3_valid_q && p3_may_write_q;
  assign bank_busy = p3_q.pass.line[L2TagBankIdWidth-1:0];

  rhn_l2_pipe_arb #(
      .NumSets (NumSets),
      .NumHolds(NumHolds)
  ) u_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (tags_ready),
      .snp_valid_i      (snp_valid_i),
      .snp_i            (snp_i),
      .snp_ready_o      (snp_ready_o),
      .fill_valid_i     (fill_valid_i),
      .fill_i           (fill_i),
      .fill_ready_o     (fill_ready_o),
      .wb_send_valid_i  (wb_send_valid_i),
      .wb_send_id_i     (wb_send_id_i),
      .wb_send_ready_o  (wb_send_ready_o),
      .replay_valid_i   (replay_valid_i),
      .replay_i         (replay_i),
      .replay_ready_o   (replay_ready_o),
      .walk_valid_i     (walk_valid_i),
      .walk_i           (walk_i),
      .walk_ready_o     (walk_ready_o),
      .new_valid_i      (new_valid_i),
      .new_i            (new_i),
      .new_ready_o      (new_ready_o),
      .hold_valid_i     (hold_valid),
      .hold_set_i       (hold_set),
      .bank_busy_valid_i(bank_busy_valid),
      .bank_busy_i      (bank_busy),
      .issue_o          (issue),
      .pass_o           (issue_pass),
      .send_o           (send),
      .send_id_o        (send_id),
      .set_o            (issue_set),
      .reserve_o        (reserve)
  );

  // tag RAM, read in P0 for P1 and written in P3
  logic      tag_write;
  set_data_t tag_write_data;
  set_data_t tag_read_data;

  rhn_l2_pipe_tags #(
      .NumSets (NumSets),
      .NumBanks(2 ** L2TagBankIdWidth),
      .Width   (SetDataWidth)
  ) u_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_o      (tags_ready),
      .read_valid_i (issue),
      .read_set_i   (issue_set),
      .write_valid_i(tag_write),
      .write_set_i  (set_of(p3_q.pass.line)),
      .write_data_i (tag_write_data),
      .read_data_o  (tag_read_data)
  );

  // P1 line compares in rhn_l2_mshr and rhn_l2_wb
  assign lookup_valid_o = p1_valid_q &&
                          p1_q.pass.kind inside {L2PassRequest, L2PassSnoop, L2PassFill};
  assign lookup_line_o = p1_q.pass.line;

  // P2 tag compare, state decode and victim
  l2_lookup_t lookup;
  logic       victim_taken;
  logic       p2_compared;

  // walker passes carry only a set, so their compares and matches mean nothing
  assign p2_compared = p2_valid_q && p2_q.pass.kind inside {L2PassRequest, L2PassSnoop, L2PassFill};

  rhn_l2_pipe_lookup #(
      .NumSets(NumSets)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (p2_compared),
      .line_i        (p2_q.pass.line),
      .set_data_i    (p2_data_q),
      .mshr_match_i  (mshr_match_i),
      .wb_match_i    (wb_match_i),
      .victim_taken_i(victim_taken),
      .lookup_o      (lookup)
  );

  // An MSHR or buffer entry matched in P1 may be freed before P3. Frees of
  // the matched entry in P1 to P3 are collected, and P3 then replays the
  // request instead of parking it.
  logic        mshr_freed_valid_q;
  l2_mshr_id_t mshr_freed_id_q;
  logic        wb_freed_valid_q;
  l2_wb_id_t   wb_freed_id_q;
  logic        p2_mshr_gone;
  logic        p2_wb_gone;
  logic        p3_mshr_gone;
  logic        p3_wb_gone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_freed_valid_q <= 1'b0;
      mshr_freed_id_q    <= '0;
      wb_freed_valid_q   <= 1'b0;
      wb_freed_id_q      <= '0;
    end else begin
      mshr_freed_valid_q <= mshr_freed_valid_i;
      mshr_freed_id_q    <= mshr_freed_id_i;
      wb_freed_valid_q   <= wb_freed_valid_i;
      wb_freed_id_q      <= wb_freed_id_i;
    end
  end

  assign p2_mshr_gone = (mshr_freed_valid_q && mshr_freed_id_q == mshr_match_i.mshr) ||
                        (mshr_freed_valid_i && mshr_freed_id_i == mshr_match_i.mshr);
  assign p2_wb_gone = (wb_freed_valid_q && wb_freed_id_q == wb_match_i.wb) ||
                      (wb_freed_valid_i && wb_freed_id_i == wb_match_i.wb);
  assign p3_mshr_gone = p3_mshr_gone_q ||
                        (mshr_freed_valid_i && mshr_freed_id_i == p3_q.lookup.mshr_id);
  assign p3_wb_gone = p3_wb_gone_q || (wb_freed_valid_i && wb_freed_id_i == p3_q.lookup.wb_id);

  // MSHRs of MakeReadUnique, whose way an invalidating snoop leaves in R
  l2_mshr_mask_t keeps_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keeps_way_q <= '0;
    end else if (mshr_alloc_valid_o) begin
      keeps_way_q[mshr_alloc_o.mshr] <= mshr_alloc_o.opcode == ReqMakeReadUnique;
    end
  end

  // Buffer sends pass P1 to P5 beside the tag passes and release their entry
  // in P3, in order with the snoop passes of P3.
  logic      [4:0] send_valid_q;
  l2_wb_id_t [2:0] send_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= '0;
    end else begin
      send_valid_q <= {send_valid_q[3:0], send};
    end
  end

  always_ff @(posedge clk_i) begin
    send_id_q <= {send_id_q[1:0], send_id};
  end

  assign wb_release_valid_o = send_valid_q[2];
  assign wb_release_id_o    = send_id_q[2];

  // WriteBack entries that a snoop has taken or that have been released give
  // no more data. The mark is the unit's own record of its P3 outputs, so it
  // also covers a snoop whose compare came before the release.
  l2_wb_mask_t spent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent_q <= '0;
    end else begin
      if (wb_snooped_valid_o) begin
        spent_q[wb_snooped_id_o] <= 1'b1;
      end
      if (wb_release_valid_o) begin
        spent_q[wb_release_id_o] <= 1'b1;
      end
      if (wb_alloc_valid_o) begin
        spent_q[wb_alloc_o.wb] <= 1'b0;
      end
    end
  end

  // P3 decision
  l2_action_t action;

  rhn_l2_pipe_decide #(
      .NumSets(NumSets)
  ) u_decide (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .valid_i             (p3_valid_q),
      .pass_i              (p3_q.pass),
      .lookup_i            (p3_q.lookup),
      .set_data_i          (p3_data_q),
      .mshr_gone_i         (p3_mshr_gone),
      .wb_gone_i           (p3_wb_gone),
      .wb_spent_i          (p3_wb_snooped_q || spent_q[p3_q.lookup.wb_id]),
      .freed_now_i         (mshr_freed_valid_i || wb_freed_valid_i),
      .mshr_keeps_way_i    (keeps_way_q[p3_q.lookup.mshr_id]),
      .mshr_free_valid_i   (mshr_free_valid_i),
      .mshr_free_id_i      (mshr_free_id_i),
      .wb_free_valid_i     (wb_free_valid_i),
      .wb_free_id_i        (wb_free_id_i),
      .action_o            (action),
      .tag_write_o         (tag_write),
      .tag_write_data_o    (tag_write_data),
      .victim_taken_o      (victim_taken),
      .outcome_valid_o     (outcome_valid_o),
      .outcome_o           (outcome_o),
      .store_rd_valid_o    (store_rd_valid_o),
      .store_rd_slot_o     (store_rd_slot_o),
      .mshr_alloc_valid_o  (mshr_alloc_valid_o),
      .mshr_alloc_o        (mshr_alloc_o),
      .fill_done_valid_o   (fill_done_valid_o),
      .fill_done_id_o      (fill_done_id_o),
      .fill_rd_valid_o     (fill_rd_valid_o),
      .fill_rd_id_o        (fill_rd_id_o),
      .wb_alloc_valid_o    (wb_alloc_valid_o),
      .wb_alloc_o          (wb_alloc_o),
      .wb_snooped_valid_o  (wb_snooped_valid_o),
      .wb_snooped_id_o     (wb_snooped_id_o),
      .wb_rd_valid_o       (wb_rd_valid_o),
      .wb_rd_id_o          (wb_rd_id_o),
      .snoop_result_valid_o(snoop_result_valid_o),
      .snoop_result_o      (snoop_result_o),
      .data_cmd_valid_o    (data_cmd_valid_o),
      .data_cmd_o          (data_cmd_o),
      .walk_result_valid_o (walk_result_valid_o),
      .walk_result_o       (walk_result_o),
      .err_valid_o         (err_valid_o),
      .err_o               (err_o)
  );

  // stage valids and the merge flag
  logic p4_merge;

  assign p4_merge = p4_valid_q && p4_q.action.data_op == L2DataReadMerge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
      p5_merge_q <= 1'b0;
    end else begin
      p1_valid_q <= issue;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
      p5_valid_q <= p4_valid_q;
      p5_merge_q <= p4_merge;
    end
  end

  // stage contents
  always_ff @(posedge clk_i) begin
    if (issue) begin
      p1_q       <= '0;
      p1_q.valid <= 1'b1;
      p1_q.pass  <= issue_pass;
    end
    if (p1_valid_q) begin
      p2_q      <= p1_q;
      p2_data_q <= tag_read_data;
    end
    if (p2_valid_q) begin
      p3_q            <= p2_q;
      p3_q.lookup     <= lookup;
      p3_data_q       <= p2_data_q;
      p3_may_write_q  <= may_write(p2_q.pass, lookup);
      p3_mshr_gone_q  <= p2_mshr_gone;
      p3_wb_gone_q    <= p2_wb_gone;
      p3_wb_snooped_q <= wb_match_i.snooped;
    end
    if (p3_valid_q) begin
      p4_q        <= p3_q;
      p4_q.action <= action;
    end
    if (p4_valid_q) begin
      p5_set_q <= set_of(p4_q.pass.line);
    end
  end

  assign clear_done_o = tags_ready;
  assign busy_o = send_valid_q != '0 || p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q ||
                  p5_valid_q;

  // checks
`ifdef RHN_ASSERTIONS_ON
  logic same_set_in_flight;

  always_comb begin
    same_set_in_flight = 1'b0;
    for (int unsigned stage = 0; stage < 4; stage++) begin
      for (int unsigned other = stage + 1; other < 4; other++) begin
        if (hold_valid[stage] && hold_valid[other] && hold_set[stage] == hold_set[other]) begin
          same_set_in_flight = 1'b1;
        end
      end
    end
  end
`endif

  `RHN_ASSERT_INIT(SizeValid, SizeSupported)
  `RHN_ASSERT_KNOWN(SnoopValidKnown, snp_valid_i)
  `RHN_ASSERT_KNOWN(FillValidKnown, fill_valid_i)
  `RHN_ASSERT_KNOWN(ReplayValidKnown, replay_valid_i)
  `RHN_ASSERT_KNOWN(WalkValidKnown, walk_valid_i)
  `RHN_ASSERT_KNOWN(NewValidKnown, new_valid_i)
  `RHN_ASSERT_KNOWN(MshrFreedValidKnown, mshr_freed_valid_i)
  `RHN_ASSERT_KNOWN(WbFreedValidKnown, wb_freed_valid_i)
  `RHN_ASSERT(OnePassPerSet, !same_set_in_flight)
  `RHN_ASSERT(WriteAnnounced, tag_write |-> p3_may_write_q)
  `RHN_ASSERT(MergeSlotFree, p5_valid_q && p5_merge_q |-> !p4_valid_q)
  `RHN_ASSERT(ReserveOnlyForMerge, p4_merge |-> $past(reserve, 4))
  `RHN_ASSERT(MshrAllocNotRepeated, mshr_alloc_valid_o && $past(mshr_alloc_valid_o)
                                    |-> mshr_alloc_o.mshr != $past(mshr_alloc_o.mshr))
  `RHN_ASSERT(WbAllocNotRepeated, wb_alloc_valid_o && $past(wb_alloc_valid_o)
                                  |-> wb_alloc_o.wb != $past(wb_alloc_o.wb))
  `RHN_COVER(BankWait, (snp_valid_i || new_valid_i) && bank_busy_valid && !issue)
  `RHN_COVER(MergeWrite, p5_valid_q && p5_merge_q)
  `RHN_COVER(BackToBack, p1_valid_q && p2_valid_q && p3_valid_q && p4_valid_q)

endmodule
