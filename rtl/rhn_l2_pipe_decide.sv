`include "rhn_assert.svh"

module rhn_l2_pipe_decide
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
#(
    parameter int unsigned NumSets = L2NumSets,
    localparam int unsigned SetWidth = $clog2(NumSets),
    localparam int unsigned EntryWidth = LineAddrWidth - SetWidth + $bits(l2_state_e)
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // P3 pass
    input logic                                  valid_i,
    // a replay is decided exactly as a first pass
    // verilator lint_off UNUSEDSIGNAL
    input l2_pass_t                              pass_i,
    // verilator lint_on UNUSEDSIGNAL
    input l2_lookup_t                            lookup_i,
    input logic       [L2NumWays*EntryWidth-1:0] set_data_i,
    input logic                                  mshr_gone_i,
    input logic                                  wb_gone_i,
    input logic                                  wb_spent_i,
    input logic                                  freed_now_i,
    input logic                                  mshr_keeps_way_i,

    // free entries
    input logic        mshr_free_valid_i,
    input l2_mshr_id_t mshr_free_id_i,
    input logic        wb_free_valid_i,
    input l2_wb_id_t   wb_free_id_i,

    // decision
    output l2_action_t                            action_o,
    output logic                                  tag_write_o,
    output logic       [L2NumWays*EntryWidth-1:0] tag_write_data_o,
    output logic                                  victim_taken_o,

    output logic            outcome_valid_o,
    output l2_req_outcome_t outcome_o,

    output logic     store_rd_valid_o,
    output l2_slot_t store_rd_slot_o,

    output logic           mshr_alloc_valid_o,
    output l2_mshr_alloc_t mshr_alloc_o,

    output logic        fill_done_valid_o,
    output l2_mshr_id_t fill_done_id_o,
    output logic        fill_rd_valid_o,
    output l2_mshr_id_t fill_rd_id_o,

    output logic         wb_alloc_valid_o,
    output l2_wb_alloc_t wb_alloc_o,
    output logic         wb_snooped_valid_o,
    output l2_wb_id_t    wb_snooped_id_o,
    output logic         wb_rd_valid_o,
    output l2_wb_id_t    wb_rd_id_o,

    output logic             snoop_result_valid_o,
    output l2_snoop_result_t snoop_result_o,

    output logic         data_cmd_valid_o,
    output l2_data_cmd_t data_cmd_o,

    output logic            walk_result_valid_o,
    output l2_walk_result_t walk_result_o,

    output logic          err_valid_o,
    output l2_err_event_t err_o
);

  localparam int unsigned TagWidth = LineAddrWidth - SetWidth;

  typedef logic [TagWidth-1:0] tag_t;

  typedef struct packed {
    tag_t      tag;
    l2_state_e state;
  } entry_t;

  typedef entry_t [L2NumWays-1:0] set_word_t;

  // snoopee answer of a line held in the tag array
  typedef struct packed {
    logic allowed;
    l2_snoop_answer_e answer;
    resp_t resp;
    resp_t fwd_state;
    l2_state_e next;
  } snoop_answer_t;

  function automatic snoop_answer_t answer(l2_snoop_answer_e kind, resp_t resp, resp_t fwd_state,
                                           l2_state_e next);
    return '{allowed: 1'b1, answer: kind, resp: resp, fwd_state: fwd_state, next: next};
  endfunction

  function automatic logic snoop_known(snp_op_e opcode);
    return opcode inside {SnpClean, SnpNotSharedDirty, SnpShared, SnpCleanFwd, SnpNotSharedDirtyFwd,
                          SnpSharedFwd, SnpUnique, SnpUniqueFwd, SnpOnce, SnpOnceFwd,
                          SnpCleanShared, SnpCleanInvalid, SnpMakeInvalid};
  endfunction

  // A forwarding snoop is never sent to a clean sharer. One that reaches SC
  // is answered SnpResp/I without a forward and logged.
  function automatic snoop_answer_t snoop_table(snp_op_e opcode, l2_state_e state);
    snoop_answer_t result;
    snoop_answer_t refused;
    logic dirty;
    logic shared;
    dirty = l2_is_dirty(state);
    shared = state == L2StateSc;
    refused = answer(L2SnpAnswerResp, RespI, RespI, L2StateI);
    refused.allowed = 1'b0;
    result = answer(L2SnpAnswerResp, RespI, RespI, L2StateI);
    unique case (opcode)
      SnpClean, SnpNotSharedDirty, SnpShared: begin
        result = dirty ? answer(L2SnpAnswerData, RespScPd, RespI, L2StateSc) :
            answer(L2SnpAnswerResp, RespSc, RespI, L2StateSc);
      end
      SnpCleanFwd, SnpNotSharedDirtyFwd, SnpSharedFwd: begin
        if (shared) begin
          result = refused;
        end else if (dirty) begin
          result = answer(L2SnpAnswerFwded, RespSd, RespSc, L2StateSd);
        end else begin
          result = answer(L2SnpAnswerFwded, RespSc, RespSc, L2StateSc);
        end
      end
      SnpUnique, SnpCleanInvalid: begin
        result = dirty ? answer(L2SnpAnswerData, RespIPd, RespI, L2StateI) :
            answer(L2SnpAnswerResp, RespI, RespI, L2StateI);
      end
      SnpUniqueFwd: begin
        if (shared) begin
          result = refused;
        end else begin
          result = answer(L2SnpAnswerFwded, RespI, dirty ? RespUdPd : RespUc, L2StateI);
        end
      end
      SnpOnce: begin
        result = dirty ? answer(L2SnpAnswerData, resp_t'{1'b0, l2_resp_state(state)}, RespI, state)
            : answer(L2SnpAnswerResp, resp_t'{1'b0, l2_resp_state(state)}, RespI, state);
      end
      SnpOnceFwd: begin
        result = answer(L2SnpAnswerFwded, resp_t'{1'b0, l2_resp_state(state)}, RespI, state);
        if (shared) begin
          result = refused;
        end
      end
      SnpCleanShared: begin
        if (state == L2StateUd) begin
          result = answer(L2SnpAnswerData, RespUdPd, RespI, L2StateUc);
        end else if (state == L2StateSd) begin
          result = answer(L2SnpAnswerData, RespScPd, RespI, L2StateSc);
        end else begin
          result = answer(L2SnpAnswerResp, resp_t'{1'b0, l2_resp_state(state)}, RespI, state);
        end
      end
      SnpMakeInvalid: begin
        result = answer(L2SnpAnswerResp, RespI, RespI, L2StateI);
      end
      default: begin
      end
    endcase
    return result;
  endfunction

  set_word_t set_word;
  tag_t      tag;
  l2_set_t   set;

  assign set_word = set_word_t'(set_data_i);
  assign tag = pass_i.line[LineAddrWidth-1:SetWidth];
  assign set = l2_set_t'(pass_i.line[SetWidth-1:0]);

  // lookup as seen by each kind of pass
  logic          hit_valid;
  logic          hit_dirty;
  logic          held;
  // the opcode and line of a fill are for rhn_l2_mshr
  // verilator lint_off UNUSEDSIGNAL
  l2_fill_t      fill;
  // verilator lint_on UNUSEDSIGNAL
  logic          fill_maintenance;
  l2_state_e     fill_way_state;
  l2_state_e     walk_state;
  snoop_answer_t table_answer;

  assign hit_valid = lookup_i.hit && l2_is_valid(lookup_i.state);
  assign hit_dirty = hit_valid && l2_is_dirty(lookup_i.state);
  assign held = lookup_i.mshr_hit && mshr_keeps_way_i && lookup_i.held_ways[lookup_i.hit_way];
  assign fill = pass_i.fill;
  assign fill_maintenance = fill.op inside {L2OpCleanShared, L2OpCleanInvalid};
  assign fill_way_state = set_word[fill.way].state;
  assign walk_state = set_word[pass_i.way].state;
  assign table_answer = snoop_table(pass_i.snoop.opcode, lookup_i.state);

  // decision
  logic                              tag_write;
  l2_way_t                           tag_way;
  entry_t                            tag_entry;
  logic                              mshr_alloc;
  req_op_e                           mshr_opcode;
  logic                              mshr_way_valid;
  l2_way_t                           mshr_way;
  logic                              wb_alloc;
  l2_wb_kind_e                       wb_kind;
  line_addr_t                        wb_line;
  logic                              wb_from_sd;
  logic                              respond;
  l2_outcome_e                       outcome;
  logic          [L2MshrIdWidth-1:0] outcome_index;
  l2_data_cmd_t                      cmd;
  logic                              answer_snoop;
  // the checks and the next state of the answer are taken from table_answer
  // verilator lint_off UNUSEDSIGNAL
  snoop_answer_t                     snoop;
  // verilator lint_on UNUSEDSIGNAL
  logic                              snoop_error;
  resp_err_e                         snoop_resp_err;
  logic                              walk_retry;

  always_comb begin
    tag_write      = 1'b0;
    tag_way        = lookup_i.hit_way;
    tag_entry      = '{tag: tag, state: L2StateI};
    mshr_alloc     = 1'b0;
    mshr_opcode    = ReqReadShared;
    mshr_way_valid = 1'b0;
    mshr_way       = lookup_i.victim_way;
    wb_alloc       = 1'b0;
    wb_kind        = L2WbEvict;
    wb_line        = pass_i.line;
    wb_from_sd     = 1'b0;
    respond        = 1'b0;
    outcome        = L2OutcomeDone;
    outcome_index  = '0;
    cmd            = '0;
    cmd.set        = set;
    cmd.way        = lookup_i.hit_way;
    cmd.slot       = pass_i.slot;
    cmd.mshr       = fill.mshr;
    cmd.wb         = wb_free_id_i;
    cmd.snoop_slot = pass_i.snoop.slot;
    answer_snoop   = 1'b0;
    snoop          = answer(L2SnpAnswerResp, RespI, RespI, L2StateI);
    snoop_error    = 1'b0;
    snoop_resp_err = RespErrOk;
    walk_retry     = 1'b0;

    unique case (pass_i.kind)
      L2PassRequest: begin
        respond = 1'b1;
        // an entry freed since the compare would never wake a request parked on it
        if (lookup_i.mshr_hit) begin
          outcome       = mshr_gone_i ? L2OutcomeReplay : L2OutcomeParkMshr;
          outcome_index = lookup_i.mshr_id;
        end else if (lookup_i.wb_hit) begin
          outcome       = wb_gone_i ? L2OutcomeReplay : L2OutcomeParkWb;
          outcome_index = L2MshrIdWidth'(lookup_i.wb_id);
        end else if (pass_i.op == L2OpLoad && hit_valid) begin
          cmd.op  = L2DataRead;
          cmd.dst = L2DstResponse;
        end else if (pass_i.op == L2OpStore && lookup_i.state inside {L2StateUc, L2StateUd}) begin
          tag_write       = lookup_i.state == L2StateUc;
          tag_entry.state = L2StateUd;
          cmd.op          = pass_i.partial ? L2DataReadMerge : L2DataWrite;
          cmd.src         = L2SrcStore;
          cmd.dst         = L2DstResponse;
        end else if (pass_i.op == L2OpStore && hit_valid) begin
          // MakeReadUnique keeps the copy and holds its way
          mshr_alloc     = mshr_free_valid_i;
          mshr_opcode    = ReqMakeReadUnique;
          mshr_way_valid = 1'b1;
          mshr_way       = lookup_i.hit_way;
        end else if (pass_i.op inside {L2OpLoad, L2OpStore}) begin
          // miss: the victim leaves in this pass and its way waits in R for the fill
          mshr_alloc = mshr_free_valid_i && lookup_i.victim_valid &&
              (!l2_is_valid(lookup_i.victim_state) || wb_free_valid_i);
          mshr_opcode = (pass_i.op == L2OpStore) ? ReqReadUnique : ReqReadShared;
          mshr_way_valid = 1'b1;
          tag_write = mshr_alloc;
          tag_way = lookup_i.victim_way;
          tag_entry = '{tag: tag, state: L2StateR};
          wb_alloc = mshr_alloc && l2_is_valid(lookup_i.victim_state);
          wb_kind = l2_is_dirty(lookup_i.victim_state) ? L2WbWriteBack : L2WbEvict;
          wb_line = lookup_i.victim_line;
          wb_from_sd = lookup_i.victim_state == L2StateSd;
          if (wb_alloc && wb_kind == L2WbWriteBack) begin
            cmd.op  = L2DataRead;
            cmd.way = lookup_i.victim_way;
            cmd.dst = L2DstWb;
          end
        end else if (hit_dirty || (pass_i.op == L2OpCleanInvalid && hit_valid)) begin
          // the line leaves first, and the request goes to the home once its
          // WriteBack or Evict has completed
          wb_alloc   = wb_free_valid_i;
          wb_kind    = hit_dirty ? L2WbWriteBack : L2WbEvict;
          wb_from_sd = lookup_i.state == L2StateSd;
          tag_write  = wb_alloc;
          if (wb_alloc && hit_dirty) begin
            cmd.op  = L2DataRead;
            cmd.dst = L2DstWb;
          end
        end else begin
          // a CleanShared of a clean copy holds the way until its Comp
          mshr_alloc     = mshr_free_valid_i;
          mshr_opcode    = (pass_i.op == L2OpCleanShared) ? ReqCleanShared : ReqCleanInvalid;
          mshr_way_valid = hit_valid;
          mshr_way       = lookup_i.hit_way;
        end

        if (mshr_alloc) begin
          outcome       = L2OutcomeOwn;
          outcome_index = mshr_free_id_i;
        end else if (wb_alloc) begin
          outcome       = L2OutcomeParkWb;
          outcome_index = L2MshrIdWidth'(wb_free_id_i);
        end else if (outcome == L2OutcomeDone && cmd.dst != L2DstResponse) begin
          // a resource freed in this cycle would not wake the request
          outcome = freed_now_i ? L2OutcomeReplay : L2OutcomeParkResource;
        end
      end

      L2PassSnoop: begin
        answer_snoop = 1'b1;
        if (!snoop_known(pass_i.snoop.opcode)) begin
          // an unknown snoop changes nothing and reports the state kept
          snoop.resp.state = l2_resp_state(hit_valid ? lookup_i.state : L2StateI);
          snoop_resp_err   = RespErrNderr;
        end else if (lookup_i.wb_hit) begin
          // a WriteBack gives its data to the first snoop only, and not after its release
          if (lookup_i.wb_kind == L2WbWriteBack && !wb_spent_i) begin
            snoop   = answer(L2SnpAnswerData, RespIPd, RespI, L2StateI);
            cmd.op  = L2DataWbRead;
            cmd.wb  = lookup_i.wb_id;
            cmd.dst = L2DstSnoop;
          end
        end else if (hit_valid) begin
          snoop           = table_answer;
          snoop_error     = !table_answer.allowed;
          tag_write       = table_answer.next != lookup_i.state;
          // a MakeReadUnique in flight keeps its way, so invalidation leaves R
          tag_entry.state = (table_answer.next == L2StateI && held) ? L2StateR : table_answer.next;
          if (table_answer.answer != L2SnpAnswerResp) begin
            cmd.op  = L2DataRead;
            cmd.dst = L2DstSnoop;
          end
        end
      end

      L2PassFill: begin
        respond   = 1'b1;
        tag_way   = fill.way;
        cmd.way   = fill.way;
        cmd.slot  = fill.slot;
        cmd.dst   = L2DstResponse;
        cmd.error = fill.error;
        if (fill_maintenance || !fill.way_valid) begin
          // CleanShared and CleanInvalid change no line, error or not
        end else if (fill.error || (!fill.data_valid && fill_way_state == L2StateR)) begin
          // nothing is filled, and a way in R returns to I
          tag_write       = fill_way_state == L2StateR;
          tag_entry.state = L2StateI;
          cmd.error       = 1'b1;
        end else begin
          tag_write       = 1'b1;
          tag_entry.state = fill.state;
          if (fill.data_valid) begin
            cmd.op  = L2DataWrite;
            cmd.src = (fill.op == L2OpStore) ? L2SrcFillStore : L2SrcFill;
          end else if (fill.op == L2OpStore) begin
            cmd.op  = fill.partial ? L2DataReadMerge : L2DataWrite;
            cmd.src = L2SrcStore;
          end
        end
      end

      L2PassWalkLine: begin
        tag_way = pass_i.way;
        if (l2_is_valid(walk_state)) begin
          wb_alloc   = wb_free_valid_i;
          walk_retry = !wb_free_valid_i;
          wb_kind    = l2_is_dirty(walk_state) ? L2WbWriteBack : L2WbEvict;
          wb_line    = {set_word[pass_i.way].tag, pass_i.line[SetWidth-1:0]};
          wb_from_sd = walk_state == L2StateSd;
          tag_write  = wb_alloc;
          if (wb_alloc && l2_is_dirty(walk_state)) begin
            cmd.op  = L2DataRead;
            cmd.way = pass_i.way;
            cmd.dst = L2DstWb;
          end
        end
      end

      default: begin
      end
    endcase
  end

  // tag write of the whole set
  always_comb begin
    set_word_t written;
    written          = set_word;
    written[tag_way] = tag_entry;
    tag_write_data_o = written;
  end

  assign tag_write_o = valid_i && tag_write;
  assign victim_taken_o = valid_i && pass_i.kind == L2PassRequest && mshr_alloc && mshr_way_valid &&
                          !hit_valid;

  always_comb begin
    action_o           = '0;
    action_o.tag_write = tag_write;
    action_o.way       = tag_way;
    action_o.new_state = tag_entry.state;
    action_o.data_op   = cmd.op;
    action_o.data_src  = cmd.src;
    action_o.data_dst  = cmd.dst;
    action_o.respond   = respond && outcome == L2OutcomeDone;
    action_o.error     = cmd.error;
  end

  // request table
  assign outcome_valid_o = valid_i && respond;
  assign outcome_o = '{slot: pass_i.slot, outcome: outcome, index: outcome_index};

  // allocations
  assign mshr_alloc_valid_o = valid_i && mshr_alloc;
  assign mshr_alloc_o = '{
          mshr: mshr_free_id_i,
          opcode: mshr_opcode,
          line: pass_i.line,
          way_valid: mshr_way_valid,
          way: mshr_way,
          slot: pass_i.slot,
          op: pass_i.op,
          partial: pass_i.partial
      };

  assign wb_alloc_valid_o = valid_i && wb_alloc;
  assign wb_alloc_o = '{wb: wb_free_id_i, kind: wb_kind, line: wb_line, from_sd: wb_from_sd};

  // fill
  assign fill_done_valid_o = valid_i && pass_i.kind == L2PassFill;
  assign fill_done_id_o = fill.mshr;

  // reads for P4
  assign store_rd_valid_o = valid_i && cmd.src inside {L2SrcStore, L2SrcFillStore} &&
                            cmd.op inside {L2DataWrite, L2DataReadMerge};
  assign store_rd_slot_o = pass_i.slot;
  assign fill_rd_valid_o  = valid_i && cmd.src inside {L2SrcFill, L2SrcFillStore} &&
                            cmd.op == L2DataWrite;
  assign fill_rd_id_o = fill.mshr;
  assign wb_rd_valid_o = valid_i && cmd.op == L2DataWbRead;
  assign wb_rd_id_o = lookup_i.wb_id;

  // snoop
  assign wb_snooped_valid_o = valid_i && answer_snoop && cmd.op == L2DataWbRead;
  assign wb_snooped_id_o = lookup_i.wb_id;

  assign snoop_result_valid_o = valid_i && answer_snoop;
  assign snoop_result_o = '{
          slot: pass_i.snoop.slot,
          answer: snoop.answer,
          resp: snoop.resp,
          fwd_state: snoop.fwd_state,
          resp_err: snoop_resp_err
      };

  // data command
  assign data_cmd_valid_o = valid_i && (cmd.op != L2DataNone || cmd.dst != L2DstNone);
  assign data_cmd_o = cmd;

  // walker
  assign walk_result_valid_o = valid_i && pass_i.kind inside {L2PassWalkSet, L2PassWalkLine};
  // a line pass reports only its own way, and only while that line was still valid
  always_comb begin
    walk_result_o = '{
        kind: L2WalkSet,
        set: set,
        valid_ways: lookup_i.valid_ways,
        retry: walk_retry
    };
    if (pass_i.kind == L2PassWalkLine) begin
      walk_result_o.kind = L2WalkLine;
      walk_result_o.valid_ways = l2_is_valid(walk_state) ? l2_way_mask_t'(1) << pass_i.way : '0;
    end
  end

  // errors
  assign err_valid_o = valid_i && answer_snoop && (snoop_error || snoop_resp_err != RespErrOk);
  assign err_o = '{
          code: snoop_error ? L2ErrSnoopState : L2ErrSnoopOpcode,
          node: pass_i.snoop.src_id,
          txn_id: pass_i.snoop.txn_id,
          slot: '0,
          line: pass_i.line
      };

  // checks
`ifdef RHN_ASSERTIONS_ON
  logic line_fill;
  logic done;
  logic resource_park;
  logic changes;

  assign line_fill = valid_i && pass_i.kind == L2PassFill && fill.way_valid && !fill_maintenance;
  assign done = outcome_valid_o && outcome_o.outcome == L2OutcomeDone;
  assign resource_park = outcome_valid_o && outcome_o.outcome == L2OutcomeParkResource;
  assign changes = tag_write_o || mshr_alloc_valid_o || wb_alloc_valid_o || data_cmd_valid_o;
`endif

  `RHN_ASSERT_KNOWN(ValidKnown, valid_i)
  `RHN_ASSERT(AllocFree, mshr_alloc_valid_o |-> mshr_free_valid_i)
  `RHN_ASSERT(WbAllocFree, wb_alloc_valid_o |-> wb_free_valid_i)
  `RHN_ASSERT(DoneResponds, done |-> data_cmd_valid_o && data_cmd_o.dst == L2DstResponse)
  `RHN_ASSERT(ParkChangesNothing, resource_park |-> !changes)
  `RHN_ASSERT(FillFindsLine,
              line_fill |-> fill_way_state != L2StateI && set_word[fill.way].tag == tag)
  `RHN_ASSERT(FillStateValid, line_fill && !fill.error |-> l2_is_valid(fill.state))
  `RHN_ASSERT(StoreFillsUnique,
              line_fill && !fill.error && fill.op == L2OpStore |-> fill.state == L2StateUd)
  `RHN_ASSERT(SnoopChangesOnlyHeldLine,
              valid_i && pass_i.kind == L2PassSnoop && tag_write_o |-> hit_valid)
  `RHN_COVER(VictimWriteBack, wb_alloc_valid_o && mshr_alloc_valid_o && wb_kind == L2WbWriteBack)
  `RHN_COVER(VictimEvict, wb_alloc_valid_o && mshr_alloc_valid_o && wb_kind == L2WbEvict)
  `RHN_COVER(ParkForSetFull, resource_park && !lookup_i.victim_valid && !lookup_i.mshr_hit)
  `RHN_COVER(
      ReplayOnFreedResource,
      outcome_valid_o && outcome == L2OutcomeReplay && !lookup_i.mshr_hit && !lookup_i.wb_hit)
  `RHN_COVER(ReplayOnFreedMshr,
             valid_i && pass_i.kind == L2PassRequest && lookup_i.mshr_hit && mshr_gone_i)
  `RHN_COVER(ReplayOnFreedEntry,
             valid_i && pass_i.kind == L2PassRequest && lookup_i.wb_hit && wb_gone_i)
  `RHN_COVER(SnoopKeepsReserved,
             tag_write_o && pass_i.kind == L2PassSnoop && tag_entry.state == L2StateR)
  `RHN_COVER(SnoopOfSpentEntry, snoop_result_valid_o && lookup_i.wb_hit && wb_spent_i)
  `RHN_COVER(FillAfterLostCopy,
             line_fill && !fill.error && !fill.data_valid && fill_way_state == L2StateR)
  `RHN_COVER(Forwarded, snoop_result_valid_o && snoop.answer == L2SnpAnswerFwded)

endmodule
