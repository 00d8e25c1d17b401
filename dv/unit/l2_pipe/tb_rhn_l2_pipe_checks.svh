// reference decisions of every pass and the cycle rules of the pipe

function p3_out_t sample_p3();
  p3_out_t o;
  o.outcome_valid = vif.outcome_valid;
  o.outcome = vif.outcome;
  o.store_rd_valid = vif.store_rd_valid;
  o.store_rd_slot = vif.store_rd_slot;
  o.mshr_alloc_valid = vif.mshr_alloc_valid;
  o.mshr_alloc = vif.mshr_alloc;
  o.fill_done_valid = vif.fill_done_valid;
  o.fill_done_id = vif.fill_done_id;
  o.fill_rd_valid = vif.fill_rd_valid;
  o.fill_rd_id = vif.fill_rd_id;
  o.wb_alloc_valid = vif.wb_alloc_valid;
  o.wb_alloc = vif.wb_alloc;
  o.wb_snooped_valid = vif.wb_snooped_valid;
  o.wb_snooped_id = vif.wb_snooped_id;
  o.wb_release_valid = vif.wb_release_valid;
  o.wb_release_id = vif.wb_release_id;
  o.wb_rd_valid = vif.wb_rd_valid;
  o.wb_rd_id = vif.wb_rd_id;
  o.snoop_result_valid = vif.snoop_result_valid;
  o.snoop_result = vif.snoop_result;
  // a command that neither touches the array nor delivers anything is no command
  o.data_cmd_valid = vif.data_cmd_valid && !(vif.data_cmd.op == L2DataNone && vif.data_cmd.dst == L2DstNone);
  o.data_cmd = vif.data_cmd;
  o.walk_result_valid = vif.walk_result_valid;
  o.walk_result = vif.walk_result;
  o.err_valid = vif.err_valid;
  o.err = vif.err;
  return o;
endfunction

function p3_out_t no_outputs();
  p3_out_t e;
  e.outcome_valid = 1'b0;
  e.outcome = '0;
  e.store_rd_valid = 1'b0;
  e.store_rd_slot = '0;
  e.mshr_alloc_valid = 1'b0;
  e.mshr_alloc = '0;
  e.fill_done_valid = 1'b0;
  e.fill_done_id = '0;
  e.fill_rd_valid = 1'b0;
  e.fill_rd_id = '0;
  e.wb_alloc_valid = 1'b0;
  e.wb_alloc = '0;
  e.wb_snooped_valid = 1'b0;
  e.wb_snooped_id = '0;
  e.wb_release_valid = 1'b0;
  e.wb_release_id = '0;
  e.wb_rd_valid = 1'b0;
  e.wb_rd_id = '0;
  e.snoop_result_valid = 1'b0;
  e.snoop_result = '0;
  e.data_cmd_valid = 1'b0;
  e.data_cmd = '0;
  e.walk_result_valid = 1'b0;
  e.walk_result = '0;
  e.err_valid = 1'b0;
  e.err = '0;
  return e;
endfunction

function bit any_output(p3_out_t o);
  return o.outcome_valid || o.store_rd_valid || o.mshr_alloc_valid || o.fill_done_valid ||
      o.fill_rd_valid || o.wb_alloc_valid || o.wb_snooped_valid || o.wb_release_valid ||
      o.wb_rd_valid || o.snoop_result_valid || o.data_cmd_valid || o.walk_result_valid ||
      o.err_valid;
endfunction

function string outcome_text(l2_req_outcome_t value);
  case (value.outcome)
    L2OutcomeDone: return $sformatf("slot %0d Done", value.slot);
    L2OutcomeOwn: return $sformatf("slot %0d Own %0d", value.slot, value.index);
    L2OutcomeParkMshr: return $sformatf("slot %0d ParkMshr %0d", value.slot, value.index);
    L2OutcomeReplay: return $sformatf("slot %0d Replay", value.slot);
    L2OutcomeParkWb: return $sformatf("slot %0d ParkWb %0d", value.slot, value.index);
    default: return $sformatf("slot %0d ParkResource", value.slot);
  endcase
endfunction

function string cmd_text(l2_data_cmd_t c);
  return $sformatf("op %0d set %0d way %0d src %0d dst %0d slot %0d mshr %0d wb %0d snoop %0d err %0d",
                   c.op, c.set, c.way, c.src, c.dst, c.slot, c.mshr, c.wb, c.snoop_slot, c.error);
endfunction

function bit array_op(l2_data_op_e op);
  return op inside {L2DataRead, L2DataWrite, L2DataReadMerge};
endfunction

// fields of a data command that matter for its operation
function string cmd_diff(l2_data_cmd_t e, l2_data_cmd_t o, bit error_response);
  string text = "";
  if (error_response) begin
    if (o.op inside {L2DataWrite, L2DataReadMerge}) text = {text, " writes the array"};
  end else if (o.op != e.op) begin
    text = {text, $sformatf(" op %0d/%0d", o.op, e.op)};
  end
  if (!error_response && array_op(e.op)) begin
    if (o.set != e.set) text = {text, $sformatf(" set %0d/%0d", o.set, e.set)};
    if (o.way != e.way) text = {text, $sformatf(" way %0d/%0d", o.way, e.way)};
  end
  if (!error_response && e.op inside {L2DataWrite, L2DataReadMerge} && o.src != e.src) begin
    text = {text, $sformatf(" src %0d/%0d", o.src, e.src)};
  end
  if (o.dst != e.dst) text = {text, $sformatf(" dst %0d/%0d", o.dst, e.dst)};
  if ((e.dst == L2DstResponse || (e.op inside {L2DataWrite, L2DataReadMerge} &&
       e.src inside {L2SrcStore, L2SrcFillStore})) && o.slot != e.slot) begin
    text = {text, $sformatf(" slot %0d/%0d", o.slot, e.slot)};
  end
  if (e.op inside {L2DataWrite} && e.src inside {L2SrcFill, L2SrcFillStore} && o.mshr != e.mshr) begin
    text = {text, $sformatf(" mshr %0d/%0d", o.mshr, e.mshr)};
  end
  if ((e.dst == L2DstWb || e.op == L2DataWbRead) && o.wb != e.wb) begin
    text = {text, $sformatf(" wb %0d/%0d", o.wb, e.wb)};
  end
  if (e.dst == L2DstSnoop && o.snoop_slot != e.snoop_slot) begin
    text = {text, $sformatf(" snoop slot %0d/%0d", o.snoop_slot, e.snoop_slot)};
  end
  if (e.dst == L2DstResponse && o.error != e.error) text = {text, $sformatf(" error %0d/%0d", o.error, e.error)};
  return text;
endfunction

// every difference between the outputs seen (first) and expected (second)
function string output_diff(p3_out_t e, p3_out_t o, bit error_response);
  string text = "";
  if (o.outcome_valid != e.outcome_valid) begin
    text = {text, $sformatf(" outcome valid %0d/%0d", o.outcome_valid, e.outcome_valid)};
  end else if (e.outcome_valid) begin
    if (o.outcome.slot != e.outcome.slot || o.outcome.outcome != e.outcome.outcome ||
        (e.outcome.outcome inside {L2OutcomeOwn, L2OutcomeParkMshr, L2OutcomeParkWb} &&
         o.outcome.index != e.outcome.index)) begin
      text = {text, " outcome ", outcome_text(o.outcome), " expected ", outcome_text(e.outcome)};
    end
  end
  if (o.store_rd_valid != e.store_rd_valid) text = {text, $sformatf(" store read %0d/%0d", o.store_rd_valid, e.store_rd_valid)};
  else if (e.store_rd_valid && o.store_rd_slot != e.store_rd_slot) text = {text, " store read slot"};
  if (o.mshr_alloc_valid != e.mshr_alloc_valid) begin
    text = {text, $sformatf(" MSHR allocation %0d/%0d", o.mshr_alloc_valid, e.mshr_alloc_valid)};
  end else if (e.mshr_alloc_valid) begin
    l2_mshr_alloc_t a = o.mshr_alloc;
    l2_mshr_alloc_t b = e.mshr_alloc;
    if (a.mshr != b.mshr || a.opcode != b.opcode || a.line != b.line || a.way_valid != b.way_valid ||
        (b.way_valid && a.way != b.way) || a.slot != b.slot || a.op != b.op || a.partial != b.partial) begin
      text = {text, $sformatf(" MSHR allocation %0d %s line %h way %0d/%0d slot %0d partial %0d, expected %0d %s line %h way %0d/%0d slot %0d partial %0d",
                              a.mshr, a.opcode.name(), a.line, a.way_valid, a.way, a.slot, a.partial,
                              b.mshr, b.opcode.name(), b.line, b.way_valid, b.way, b.slot, b.partial)};
    end
  end
  if (o.fill_done_valid != e.fill_done_valid) text = {text, $sformatf(" fill done %0d/%0d", o.fill_done_valid, e.fill_done_valid)};
  else if (e.fill_done_valid && o.fill_done_id != e.fill_done_id) text = {text, " fill done MSHR"};
  if (o.fill_rd_valid != e.fill_rd_valid) text = {text, $sformatf(" fill read %0d/%0d", o.fill_rd_valid, e.fill_rd_valid)};
  else if (e.fill_rd_valid && o.fill_rd_id != e.fill_rd_id) text = {text, " fill read MSHR"};
  if (o.wb_alloc_valid != e.wb_alloc_valid) begin
    text = {text, $sformatf(" buffer allocation %0d/%0d", o.wb_alloc_valid, e.wb_alloc_valid)};
  end else if (e.wb_alloc_valid) begin
    if (o.wb_alloc != e.wb_alloc) begin
      text = {text, $sformatf(" buffer allocation %0d kind %0d line %h sd %0d, expected %0d kind %0d line %h sd %0d",
                              o.wb_alloc.wb, o.wb_alloc.kind, o.wb_alloc.line, o.wb_alloc.from_sd,
                              e.wb_alloc.wb, e.wb_alloc.kind, e.wb_alloc.line, e.wb_alloc.from_sd)};
    end
  end
  if (o.wb_snooped_valid != e.wb_snooped_valid) text = {text, $sformatf(" buffer snooped %0d/%0d", o.wb_snooped_valid, e.wb_snooped_valid)};
  else if (e.wb_snooped_valid && o.wb_snooped_id != e.wb_snooped_id) text = {text, " buffer snooped entry"};
  if (o.wb_release_valid != e.wb_release_valid) text = {text, $sformatf(" buffer release %0d/%0d", o.wb_release_valid, e.wb_release_valid)};
  else if (e.wb_release_valid && o.wb_release_id != e.wb_release_id) text = {text, " buffer release entry"};
  if (o.wb_rd_valid != e.wb_rd_valid) text = {text, $sformatf(" buffer read %0d/%0d", o.wb_rd_valid, e.wb_rd_valid)};
  else if (e.wb_rd_valid && o.wb_rd_id != e.wb_rd_id) text = {text, " buffer read entry"};
  if (o.snoop_result_valid != e.snoop_result_valid) begin
    text = {text, $sformatf(" snoop result %0d/%0d", o.snoop_result_valid, e.snoop_result_valid)};
  end else if (e.snoop_result_valid) begin
    l2_snoop_result_t a = o.snoop_result;
    l2_snoop_result_t b = e.snoop_result;
    if (a.slot != b.slot || a.answer != b.answer || a.resp != b.resp || a.resp_err != b.resp_err ||
        (b.answer == L2SnpAnswerFwded && a.fwd_state != b.fwd_state)) begin
      text = {text, $sformatf(" snoop answer %0d resp %b fwd %b err %0d slot %0d, expected %0d resp %b fwd %b err %0d slot %0d",
                              a.answer, a.resp, a.fwd_state, a.resp_err, a.slot,
                              b.answer, b.resp, b.fwd_state, b.resp_err, b.slot)};
    end
  end
  if (o.data_cmd_valid != e.data_cmd_valid) begin
    text = {text, $sformatf(" data command %0d/%0d", o.data_cmd_valid, e.data_cmd_valid)};
    if (o.data_cmd_valid) text = {text, " (", cmd_text(o.data_cmd), ")"};
  end else if (e.data_cmd_valid) begin
    string diff = cmd_diff(e.data_cmd, o.data_cmd, error_response);
    if (diff != "") text = {text, " data command", diff};
  end
  if (o.walk_result_valid != e.walk_result_valid) begin
    text = {text, $sformatf(" walk result %0d/%0d", o.walk_result_valid, e.walk_result_valid)};
  end else if (e.walk_result_valid) begin
    if (o.walk_result.kind != e.walk_result.kind || o.walk_result.set != e.walk_result.set ||
        o.walk_result.retry != e.walk_result.retry ||
        (e.walk_result.kind == L2WalkSet && o.walk_result.valid_ways != e.walk_result.valid_ways)) begin
      text = {text, $sformatf(" walk result kind %0d set %0d ways %b retry %0d, expected kind %0d set %0d ways %b retry %0d",
                              o.walk_result.kind, o.walk_result.set, o.walk_result.valid_ways, o.walk_result.retry,
                              e.walk_result.kind, e.walk_result.set, e.walk_result.valid_ways, e.walk_result.retry)};
    end
  end
  if (o.err_valid != e.err_valid) begin
    text = {text, $sformatf(" error event %0d/%0d", o.err_valid, e.err_valid)};
  end else if (e.err_valid) begin
    if (o.err.code != e.err.code || o.err.line != e.err.line || o.err.txn_id != e.err.txn_id ||
        o.err.node != e.err.node) begin
      text = {text, $sformatf(" error event code %0d line %h, expected code %0d line %h",
                              o.err.code, o.err.line, e.err.code, e.err.line)};
    end
  end
  return text;
endfunction

function l2_data_cmd_t make_cmd(l2_data_op_e op, int unsigned set, int way,
                                          l2_data_src_e src, l2_data_dst_e dst);
  l2_data_cmd_t c = '0;
  c.op = op;
  c.set = l2_set_t'(set);
  c.way = l2_way_t'(way);
  c.src = src;
  c.dst = dst;
  return c;
endfunction

function l2_req_outcome_t make_outcome(int unsigned slot, l2_outcome_e kind,
                                                 int unsigned index = 0);
  l2_req_outcome_t value;
  value.slot = l2_slot_t'(slot);
  value.outcome = kind;
  value.index = l2_mshr_id_t'(index);
  return value;
endfunction

function void add_effect(ref decision_t d, input int way, line_addr_t line, l2_state_e state,
                                   bit set_value = 1'b0, l2_line_data_t value = '0);
  d.effect[d.effects].way = way;
  d.effect[d.effects].write = 1'b1;
  d.effect[d.effects].line = line;
  d.effect[d.effects].state = state;
  d.effect[d.effects].set_value = set_value;
  d.effect[d.effects].value = value;
  d.effects++;
endfunction

function decision_t park_resource(int unsigned slot);
  decision_t d;
  d.out = no_outputs();
  d.effects = 0;
  d.check_value = 1'b0;
  d.needs_mshr = 1'b0;
  d.hit = 1'b0;
  d.out.outcome_valid = 1'b1;
  d.out.outcome = make_outcome(slot, L2OutcomeParkResource);
  d.what = "park for a resource";
  return d;
endfunction

// the state table of cluster operations on a line without an outstanding transaction
function decision_t decide_request(pass_t p, p3_out_t o, bit mshr_free, bit wb_free);
  decision_t d;
  l2_req_pass_t r = p.req;
  int unsigned slot = r.slot;
  int unsigned set = set_of(r.line);
  int way = model.find(r.line);
  l2_state_e state = (way < 0) ? L2StateI : model.way_state[set][way];
  l2_line_data_t store_data = slots[slot].data;
  l2_line_be_t store_be = slots[slot].be;

  d.out = no_outputs();
  d.effects = 0;
  d.check_value = 1'b0;
  d.needs_mshr = 1'b0;
  d.hit = 1'b0;
  d.out.outcome_valid = 1'b1;
  d.out.outcome = make_outcome(slot, L2OutcomeDone);

  if (state == L2StateR) begin
    d.what = "request to a line in R";
    return d;
  end

  if (l2_is_valid(state)) begin
    case (r.op)
      L2OpLoad: begin
        d.what = "load hit";
        d.hit = 1'b1;
        d.out.data_cmd_valid = 1'b1;
        d.out.data_cmd = make_cmd(L2DataRead, set, way, L2SrcStore, L2DstResponse);
        d.out.data_cmd.slot = l2_slot_t'(slot);
        d.check_value = 1'b1;
        d.value = model.value[r.line];
      end
      L2OpStore: begin
        if (state inside {L2StateUc, L2StateUd}) begin
          d.what = r.partial ? "partial store hit" : "store hit";
          d.hit = 1'b1;
          d.out.store_rd_valid = 1'b1;
          d.out.store_rd_slot = l2_slot_t'(slot);
          d.out.data_cmd_valid = 1'b1;
          d.out.data_cmd = make_cmd(r.partial ? L2DataReadMerge : L2DataWrite, set, way, L2SrcStore,
                                    L2DstResponse);
          d.out.data_cmd.slot = l2_slot_t'(slot);
          add_effect(d, way, r.line, L2StateUd, 1'b1, merge_line(model.value[r.line], store_data, store_be));
        end else begin
          d.what = "store to a shared line";
          d.needs_mshr = 1'b1;
          if (!mshr_free) return park_resource(slot);
          d.out.mshr_alloc_valid = 1'b1;
          d.out.mshr_alloc = '{mshr: vif.mshr_free_id, opcode: ReqMakeReadUnique, line: r.line, way_valid: 1'b1,
                               way: l2_way_t'(way), slot: r.slot, op: r.op, partial: r.partial};
          d.out.outcome = make_outcome(slot, L2OutcomeOwn, vif.mshr_free_id);
        end
      end
      default: begin
        if (r.op == L2OpCleanShared && state inside {L2StateSc, L2StateUc}) begin
          d.what = "clean shared of a clean line";
          d.needs_mshr = 1'b1;
          if (!mshr_free) return park_resource(slot);
          d.out.mshr_alloc_valid = 1'b1;
          d.out.mshr_alloc = '{mshr: vif.mshr_free_id, opcode: ReqCleanShared, line: r.line, way_valid: 1'b1,
                               way: l2_way_t'(way), slot: r.slot, op: r.op, partial: r.partial};
          d.out.outcome = make_outcome(slot, L2OutcomeOwn, vif.mshr_free_id);
        end else begin
          bit dirty = l2_is_dirty(state);
          d.what = dirty ? "maintenance writeback" : "maintenance evict";
          if (!wb_free) return park_resource(slot);
          d.out.wb_alloc_valid = 1'b1;
          d.out.wb_alloc = '{wb: vif.wb_free_id, kind: dirty ? L2WbWriteBack : L2WbEvict, line: r.line,
                             from_sd: (state == L2StateSd)};
          if (dirty) begin
            d.out.data_cmd_valid = 1'b1;
            d.out.data_cmd = make_cmd(L2DataRead, set, way, L2SrcStore, L2DstWb);
            d.out.data_cmd.wb = vif.wb_free_id;
            d.check_value = 1'b1;
            d.value = model.value[r.line];
          end
          add_effect(d, way, r.line, L2StateI);
          d.out.outcome = make_outcome(slot, L2OutcomeParkWb, vif.wb_free_id);
        end
      end
    endcase
    return d;
  end

  // miss
  d.needs_mshr = 1'b1;
  if (r.op inside {L2OpCleanShared, L2OpCleanInvalid}) begin
    d.what = "maintenance of a line in I";
    if (!mshr_free) return park_resource(slot);
    d.out.mshr_alloc_valid = 1'b1;
    d.out.mshr_alloc = '{mshr: vif.mshr_free_id, opcode: (r.op == L2OpCleanShared) ? ReqCleanShared : ReqCleanInvalid,
                         line: r.line, way_valid: 1'b0, way: '0, slot: r.slot, op: r.op, partial: r.partial};
    d.out.outcome = make_outcome(slot, L2OutcomeOwn, vif.mshr_free_id);
    return d;
  end

  d.what = (r.op == L2OpLoad) ? "load miss" : "store miss";
  if (!mshr_free) return park_resource(slot);
  begin
    int victim = model.lowest_invalid(set);
    l2_way_mask_t eligible = model.victim_ways(set, p.mshr_match.held_ways);
    if (victim < 0) begin
      if (eligible == '0) begin
        d = park_resource(slot);
        d.what = "miss to a set with every way in R or held";
        d.needs_mshr = 1'b1;
        return d;
      end
      if (o.mshr_alloc_valid && eligible[o.mshr_alloc.way]) begin
        victim = o.mshr_alloc.way;
      end else begin
        for (int w = L2NumWays - 1; w >= 0; w--) if (eligible[w]) victim = w;
        if (o.mshr_alloc_valid) begin
          d.what = $sformatf("%s: way %0d is not a legal victim (set%s, held %b)", d.what,
                             o.mshr_alloc.way, model.set_text(set), p.mshr_match.held_ways);
        end
      end
      if (!wb_free) return park_resource(slot);
      begin
        l2_state_e victim_state = model.way_state[set][victim];
        line_addr_t victim_line = model.way_line[set][victim];
        bit dirty = l2_is_dirty(victim_state);
        d.out.wb_alloc_valid = 1'b1;
        d.out.wb_alloc = '{wb: vif.wb_free_id, kind: dirty ? L2WbWriteBack : L2WbEvict, line: victim_line,
                           from_sd: (victim_state == L2StateSd)};
        if (dirty) begin
          d.out.data_cmd_valid = 1'b1;
          d.out.data_cmd = make_cmd(L2DataRead, set, victim, L2SrcStore, L2DstWb);
          d.out.data_cmd.wb = vif.wb_free_id;
          d.check_value = 1'b1;
          d.value = model.value[victim_line];
        end
      end
    end
    d.out.mshr_alloc_valid = 1'b1;
    d.out.mshr_alloc = '{mshr: vif.mshr_free_id, opcode: (r.op == L2OpLoad) ? ReqReadShared : ReqReadUnique,
                         line: r.line, way_valid: 1'b1, way: l2_way_t'(victim), slot: r.slot, op: r.op,
                         partial: r.partial};
    d.out.outcome = make_outcome(slot, L2OutcomeOwn, vif.mshr_free_id);
    add_effect(d, victim, r.line, L2StateR);
  end
  return d;
endfunction

function void apply_effects(decision_t d, int unsigned set);
  for (int i = 0; i < d.effects; i++) begin
    model.write_way(set, d.effect[i].way, d.effect[i].line, d.effect[i].state);
    if (d.effect[i].set_value) model.value[d.effect[i].line] = d.effect[i].value;
  end
endfunction

function bit changes_tags(decision_t d, int unsigned set);
  for (int i = 0; i < d.effects; i++) begin
    int w = d.effect[i].way;
    if (model.way_state[set][w] != d.effect[i].state || model.way_line[set][w] != d.effect[i].line) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// neighbours act on what the pipe sent
task forward_outputs(p3_out_t o, pass_t p, decision_t d);
  if (o.mshr_alloc_valid) mshr_allocate(o.mshr_alloc);
  if (o.wb_alloc_valid) wb_allocate(o.wb_alloc, d.value);
  if (o.outcome_valid) slot_outcome(o.outcome);
  if (o.wb_snooped_valid) begin
    if (!wbs[o.wb_snooped_id].live || wbs[o.wb_snooped_id].alloc.kind != L2WbWriteBack) begin
      fail($sformatf("buffer entry %0d marked snooped but holds no WriteBack (freed at cycle %0d, pass entered at %0d)",
                     o.wb_snooped_id, wb_freed_at[o.wb_snooped_id], p.cycle));
    end
    wbs[o.wb_snooped_id].snooped = 1'b1;
  end
  if (o.wb_release_valid) begin
    int i = int'(o.wb_release_id);
    if (!wbs[i].live || !wbs[i].sending || wbs[i].released) begin
      fail($sformatf("buffer entry %0d released out of turn", i));
    end
    wbs[i].released = 1'b1;
    // two CopyBackWrData beats read from the buffer RAM take at least three cycles
    wbs[i].free_at = now + random_range(3, 6) + release_hold;
  end
  if (o.fill_done_valid) begin
    int i = int'(o.fill_done_id);
    if (!mshrs[i].live || !mshrs[i].sent_fill || mshrs[i].filled) begin
      fail($sformatf("fill done for MSHR %0d out of turn", i));
    end else begin
      mshrs[i].filled = 1'b1;
      // CompAck no earlier than the P4 cycle, and the fill row read in P4
      mshrs[i].free_at = now + 1 + (expects_comp_ack(mshrs[i].alloc.opcode) ? ack_delay_min + random_below(ack_delay_max + 1) : 0);
    end
  end
  if (o.snoop_result_valid) begin
    int i = int'(o.snoop_result.slot);
    if (!snoop_busy[i] || snoop_answered[i]) fail($sformatf("snoop result for slot %0d not in the pipe", i));
    snoop_answered[i] = 1'b1;
    snoop_free_at[i] = now + 2;
    last_snoop_result = o.snoop_result;
  end
  if (o.data_cmd_valid) run_data_cmd(o.data_cmd, d.check_value, d.value, d.what);
endtask

function void trace_pass(pass_t p, string what);
  if (trace) $display("[%0d] %s: %s line %h set %0d:%s", now, test_name, what, p.line, p.set, model.set_text(p.set));
endfunction

task report_diff(pass_t p, string what, string diff);
  fail($sformatf("%s of line %h (P0 cycle %0d):%s", what, p.line, p.cycle, diff));
endtask

// request pass: new or replay
task check_request(pass_t p, p3_out_t o, output bit tag_write);
  decision_t d;
  decision_t alternative;
  bit has_alternative = 1'b0;
  string diff;
  int unsigned set = set_of(p.req.line);

  if (p.mshr_match.hit || p.wb_match.hit) begin
    // an MSHR of the line first, then a buffer entry of the line
    bit on_mshr = p.mshr_match.hit;
    longint freed = on_mshr ? mshr_freed_at[p.mshr_match.mshr] : wb_freed_at[p.wb_match.wb];
    d.out = no_outputs();
    d.effects = 0;
    d.check_value = 1'b0;
    d.hit = 1'b0;
    d.out.outcome_valid = 1'b1;
    d.what = on_mshr ? "request to a line with a live MSHR" : "request to a buffered line";
    if (freed > p.cycle && freed <= p.cycle + 2) begin
      d.what = {d.what, " freed since P1"};
      d.out.outcome = make_outcome(p.req.slot, L2OutcomeReplay);
    end else begin
      d.out.outcome = on_mshr ? make_outcome(p.req.slot, L2OutcomeParkMshr, p.mshr_match.mshr) :
          make_outcome(p.req.slot, L2OutcomeParkWb, p.wb_match.wb);
      if (freed == p.cycle + 3) begin
        alternative = d;
        alternative.out.outcome = make_outcome(p.req.slot, L2OutcomeReplay);
        has_alternative = 1'b1;
      end
    end
  end else begin
    d = decide_request(p, o, vif.mshr_free_valid, vif.wb_free_valid);
    if (d.out.outcome.outcome == L2OutcomeParkResource && last_free > p.cycle) begin
      // a free during the pass: Replay, since no later free may come
      alternative = d;
      alternative.out.outcome = make_outcome(p.req.slot, L2OutcomeReplay);
      has_alternative = 1'b1;
    end else if (d.out.wb_alloc_valid && d.out.mshr_alloc_valid == 1'b0 &&
                 p.req.op inside {L2OpCleanShared, L2OpCleanInvalid} && !vif.mshr_free_valid) begin
      alternative = park_resource(p.req.slot);
      has_alternative = 1'b1;
    end
  end

  diff = output_diff(d.out, o, 1'b0);
  if (diff != "" && has_alternative && output_diff(alternative.out, o, 1'b0) == "") begin
    d = alternative;
    diff = "";
  end
  if (diff != "") report_diff(p, d.what, diff);

  if (d.hit) stat_hits++;
  if (d.out.mshr_alloc_valid && d.out.mshr_alloc.opcode inside {ReqReadShared, ReqReadUnique}) stat_misses++;
  if (d.out.wb_alloc_valid) stat_victims++;

  tag_write = changes_tags(d, set);
  forward_outputs(o, p, d);
  apply_effects(d, set);
  trace_pass(p, d.what);
endtask

// fill pass of an MSHR
task check_fill(pass_t p, p3_out_t o, output bit tag_write);
  decision_t d;
  string diff;
  l2_fill_t f = p.fill;
  int unsigned set = set_of(f.line);
  int unsigned slot = f.slot;
  int way = f.way;
  bit store = (f.op == L2OpStore);
  l2_state_e state = model.way_state[set][way];
  bit error_response = 1'b0;
  l2_line_data_t fill_data = mshrs[f.mshr].line_data;

  d.out = no_outputs();
  d.effects = 0;
  d.check_value = 1'b0;
  d.out.fill_done_valid = 1'b1;
  d.out.fill_done_id = f.mshr;
  d.out.outcome_valid = 1'b1;
  d.out.outcome = make_outcome(slot, L2OutcomeDone);
  d.out.data_cmd_valid = 1'b1;
  d.out.data_cmd = make_cmd(L2DataNone, set, way, L2SrcStore, L2DstResponse);
  d.out.data_cmd.slot = l2_slot_t'(slot);

  if (slots[slot].phase != SlotOwn || slots[slot].index != f.mshr) begin
    fail($sformatf("fill of MSHR %0d answers slot %0d, which does not own it", f.mshr, slot));
  end
  if (f.error) begin
    d.what = $sformatf("error fill of %s", f.opcode.name());
    error_response = 1'b1;
    d.out.data_cmd.error = 1'b1;
    if (f.way_valid && state == L2StateR && model.way_line[set][way] == f.line) add_effect(d, way, f.line, L2StateI);
  end else if (f.opcode inside {ReqCleanShared, ReqCleanInvalid}) begin
    d.what = $sformatf("fill of %s", f.opcode.name());
  end else if (f.data_valid) begin
    d.what = $sformatf("fill of %s", f.opcode.name());
    if (!(state == L2StateR || (f.opcode == ReqMakeReadUnique && state inside {L2StateSc, L2StateSd})) ||
        model.way_line[set][way] != f.line) begin
      fail($sformatf("fill of line %h finds way %0d as %s", f.line, way, model.set_text(set)));
    end
    d.out.fill_rd_valid = 1'b1;
    d.out.fill_rd_id = f.mshr;
    d.out.store_rd_valid = store;
    d.out.store_rd_slot = l2_slot_t'(slot);
    d.out.data_cmd = make_cmd(L2DataWrite, set, way, store ? L2SrcFillStore : L2SrcFill, L2DstResponse);
    d.out.data_cmd.slot = l2_slot_t'(slot);
    d.out.data_cmd.mshr = f.mshr;
    d.value = store ? merge_line(fill_data, slots[slot].data, slots[slot].be) : fill_data;
    d.check_value = (f.op == L2OpLoad);
    add_effect(d, way, f.line, f.state, 1'b1, d.value);
  end else begin
    d.what = "fill of MakeReadUnique after Comp";
    if (!(state inside {L2StateSc, L2StateSd}) || model.way_line[set][way] != f.line) begin
      fail($sformatf("Comp fill of line %h finds way %0d as %s", f.line, way, model.set_text(set)));
    end
    d.out.store_rd_valid = 1'b1;
    d.out.store_rd_slot = l2_slot_t'(slot);
    d.out.data_cmd = make_cmd(f.partial ? L2DataReadMerge : L2DataWrite, set, way, L2SrcStore, L2DstResponse);
    d.out.data_cmd.slot = l2_slot_t'(slot);
    add_effect(d, way, f.line, f.state, 1'b1,
               merge_line(model.value.exists(f.line) ? model.value[f.line] : '0, slots[slot].data, slots[slot].be));
  end
  if (f.error) stat_error_fills++;

  diff = output_diff(d.out, o, error_response);
  if (diff != "") report_diff(p, d.what, diff);
  tag_write = changes_tags(d, set);
  forward_outputs(o, p, d);
  apply_effects(d, set);
  trace_pass(p, d.what);
endtask

// snoop pass
task check_snoop(pass_t p, p3_out_t o, output bit tag_write);
  decision_t d;
  string diff;
  snoop_expect_t s;
  l2_snoop_t snoop = p.snoop;
  int unsigned set = set_of(snoop.line);
  int way = model.find(snoop.line);
  l2_state_e state = (way < 0) ? L2StateI : model.way_state[set][way];
  int mshr = mshr_of_line(snoop.line);
  bit held_for_unique = (mshr >= 0) && mshrs[mshr].alloc.opcode == ReqMakeReadUnique && l2_is_valid(state);
  bit entry_freed;

  d.out = no_outputs();
  d.effects = 0;
  d.check_value = 1'b0;
  d.what = $sformatf("%s to %s", snoop.opcode.name(), state_name(state));

  // a buffer entry freed since P1 no longer holds the line, which is then absent
  entry_freed = p.wb_match.hit && wb_freed_at[p.wb_match.wb] > p.cycle && wb_freed_at[p.wb_match.wb] <= p.cycle + 2;
  if (entry_freed) d.what = {d.what, ", its buffer entry freed since P1"};
  // a WriteBack entry whose CopyBackWrData has been released gives no more data
  if (p.wb_match.hit && !p.wb_match.snooped && !wbs[p.wb_match.wb].released && is_known_snoop(snoop.opcode) &&
      !entry_freed) begin
    s = snoop_from_buffer(p.wb_match.kind);
    d.what = $sformatf("%s to buffer entry %0d (sent %0d, released %0d, freed at %0d)", snoop.opcode.name(),
                       p.wb_match.wb, wbs[p.wb_match.wb].sending, wbs[p.wb_match.wb].released,
                       wb_freed_at[p.wb_match.wb]);
    if (s.data) begin
      d.out.wb_snooped_valid = 1'b1;
      d.out.wb_snooped_id = p.wb_match.wb;
      d.out.wb_rd_valid = 1'b1;
      d.out.wb_rd_id = p.wb_match.wb;
      d.out.data_cmd_valid = 1'b1;
      d.out.data_cmd = make_cmd(L2DataWbRead, set, 0, L2SrcStore, L2DstSnoop);
      d.out.data_cmd.wb = p.wb_match.wb;
      d.out.data_cmd.snoop_slot = snoop.slot;
      d.check_value = 1'b1;
      d.value = wbs[p.wb_match.wb].expect_data;
    end
  end else begin
    s = snoop_from_array(snoop.opcode, state, held_for_unique);
    if (s.data) begin
      d.out.data_cmd_valid = 1'b1;
      d.out.data_cmd = make_cmd(L2DataRead, set, way, L2SrcStore, L2DstSnoop);
      d.out.data_cmd.snoop_slot = snoop.slot;
      d.check_value = 1'b1;
      d.value = model.value[snoop.line];
      stat_snoop_data++;
    end
    if (way >= 0 && s.next != state) add_effect(d, way, snoop.line, s.next);
    if (s.next == L2StateR && state != L2StateR) stat_held_r++;
    if (s.error) begin
      d.out.err_valid = 1'b1;
      d.out.err.code = s.code;
      d.out.err.node = snoop.src_id;
      d.out.err.txn_id = snoop.txn_id;
      d.out.err.line = snoop.line;
    end
  end
  d.out.snoop_result_valid = 1'b1;
  d.out.snoop_result.slot = snoop.slot;
  d.out.snoop_result.answer = s.answer;
  d.out.snoop_result.resp = s.resp;
  d.out.snoop_result.fwd_state = s.fwd_state;
  d.out.snoop_result.resp_err = s.resp_err;

  diff = output_diff(d.out, o, 1'b0);
  if (diff != "") report_diff(p, d.what, diff);
  tag_write = changes_tags(d, set);
  forward_outputs(o, p, d);
  apply_effects(d, set);
  trace_pass(p, d.what);
endtask

// buffer send pass
task check_send(pass_t p, p3_out_t o);
  decision_t d;
  string diff;
  d.out = no_outputs();
  d.effects = 0;
  d.check_value = 1'b0;
  d.what = "buffer send";
  d.out.wb_release_valid = 1'b1;
  d.out.wb_release_id = p.send_id;
  diff = output_diff(d.out, o, 1'b0);
  if (diff != "") report_diff(p, d.what, diff);
  forward_outputs(o, p, d);
endtask

// walker pass
task check_walk(pass_t p, p3_out_t o, output bit tag_write);
  decision_t d;
  string diff;
  l2_walk_t w = p.walk;
  int unsigned set = w.set;

  d.out = no_outputs();
  d.effects = 0;
  d.check_value = 1'b0;
  d.out.walk_result_valid = 1'b1;
  d.out.walk_result.kind = w.kind;
  d.out.walk_result.set = w.set;
  if (w.kind == L2WalkSet) begin
    d.what = "walker set pass";
    d.out.walk_result.valid_ways = model.valid_ways(set);
  end else begin
    l2_state_e state = model.way_state[set][w.way];
    line_addr_t line = model.way_line[set][w.way];
    d.what = $sformatf("walker line pass of way %0d in %s", w.way, state_name(state));
    if (l2_is_valid(state)) begin
      if (!vif.wb_free_valid) begin
        d.out.walk_result.retry = 1'b1;
      end else begin
        bit dirty = l2_is_dirty(state);
        d.out.wb_alloc_valid = 1'b1;
        d.out.wb_alloc = '{wb: vif.wb_free_id, kind: dirty ? L2WbWriteBack : L2WbEvict, line: line,
                           from_sd: (state == L2StateSd)};
        if (dirty) begin
          d.out.data_cmd_valid = 1'b1;
          d.out.data_cmd = make_cmd(L2DataRead, set, w.way, L2SrcStore, L2DstWb);
          d.out.data_cmd.wb = vif.wb_free_id;
          d.check_value = 1'b1;
          d.value = model.value[line];
        end
        add_effect(d, w.way, line, L2StateI);
      end
    end
  end
  diff = output_diff(d.out, o, 1'b0);
  if (diff != "") report_diff(p, d.what, diff);
  tag_write = changes_tags(d, set);
  forward_outputs(o, p, d);
  apply_effects(d, set);
  trace_pass(p, d.what);
  if (o.walk_result_valid) walk_result_seen(o.walk_result, w);
endtask

function void walk_result_seen(l2_walk_result_t result, l2_walk_t pass);
  walk_waiting = 1'b0;
  if (pass.kind == L2WalkSet) begin
    for (int w = L2NumWays - 1; w >= 0; w--) begin
      if (result.valid_ways[w]) walk_queue.push_front('{kind: L2WalkLine, set: pass.set, way: l2_way_t'(w)});
    end
  end else if (result.retry) begin
    walk_queue.push_front(pass);
    walk_retry_wait = 1'b1;
  end
endfunction

// set and bank of a waiting source, -1 when the pipe cannot know it
function int source_set(source_e source);
  case (source)
    SrcSnoop: return set_of(vif.snp.line);
    SrcFill: return set_of(vif.fill.line);
    SrcReplay: return set_of(vif.replay.line);
    SrcWalk: return vif.walk.set;
    SrcNew: return set_of(vif.new_pass.line);
    default: return -1;
  endcase
endfunction

function bit source_valid(source_e source);
  case (source)
    SrcSnoop: return vif.snp_valid;
    SrcFill: return vif.fill_valid;
    SrcSend: return vif.wb_send_valid;
    SrcReplay: return vif.replay_valid;
    SrcWalk: return vif.walk_valid;
    SrcNew: return vif.new_valid;
    default: return 1'b0;
  endcase
endfunction

function bit source_ready(source_e source);
  case (source)
    SrcSnoop: return vif.snp_ready;
    SrcFill: return vif.fill_ready;
    SrcSend: return vif.wb_send_ready;
    SrcReplay: return vif.replay_ready;
    SrcWalk: return vif.walk_ready;
    SrcNew: return vif.new_ready;
    default: return 1'b0;
  endcase
endfunction

// a same-set pass in P1 to P4, or in P5 with its merge write pending
function bit interlocked(int set);
  if (set < 0) return 1'b0;
  foreach (flight[i]) begin
    longint age = now - flight[i].cycle;
    if (!flight[i].has_line || flight[i].set != set || age < 1) continue;
    if (age <= 4 || (flight[i].merge && age <= 5)) return 1'b1;
  end
  return 1'b0;
endfunction

// the pipe may hold a source for a reason the bench cannot rule out
function bit maybe_held(int set, int p3_bank);
  foreach (flight[i]) begin
    if (now - flight[i].cycle == 1 && pass_partial(flight[i])) return 1'b1;
  end
  if (set < 0) return 1'b0;
  if (interlocked(set)) return 1'b1;
  if (p3_bank >= 0 && bank_of(set) == p3_bank) return 1'b1;
  return 1'b0;
endfunction

// passes that may read, merge and write: partial stores, and the Comp fill of a MakeReadUnique
// with a partial Store
function bit pass_partial(pass_t p);
  return (p.source inside {SrcNew, SrcReplay} && p.req.partial) ||
      (p.source == SrcFill && p.fill.partial && p.fill.opcode == ReqMakeReadUnique && !p.fill.data_valid &&
       !p.fill.error);
endfunction

// P0: one pass a cycle, priority, set interlock and the tag bank rule
task check_p0(int p3_bank, int p3_write_bank);
  source_e taken = SrcNone;
  int count = 0;
  pass_t p;

  for (int s = SrcSnoop; s < SrcNone; s++) begin
    if (source_valid(source_e'(s)) && source_ready(source_e'(s))) begin
      count++;
      if (taken == SrcNone) taken = source_e'(s);
    end
  end
  if (count > 1) fail($sformatf("%0d sources taken in one cycle", count));
  if (!vif.clear_done && count != 0) fail("pass taken before the tag clear is done");

  // every source of higher priority that was free to go
  if (vif.clear_done) begin
    for (int s = SrcSnoop; s < int'(taken) && s < SrcNone; s++) begin
      if (source_valid(source_e'(s)) && !maybe_held(source_set(source_e'(s)), p3_bank)) begin
        fail($sformatf("source %0d waited, free to go, while source %0d was taken (6: none)", s, taken));
      end
    end
    if (taken == SrcNone && vif.snp_valid && !maybe_held(source_set(SrcSnoop), p3_bank)) begin
      fail($sformatf("snoop of line %h waited with no set or bank conflict", vif.snp.line));
    end
    if (vif.snp_valid && taken != SrcSnoop && interlocked(source_set(SrcSnoop))) stat_interlock_waits++;
  end
  if (taken == SrcNone) return;

  p.source = taken;
  p.cycle = now;
  p.has_line = 1'b1;
  p.matched = 1'b0;
  p.merge = 1'b0;
  p.mshr_match = '0;
  p.wb_match = '0;
  case (taken)
    SrcSnoop: begin
      p.snoop = vif.snp;
      p.line = vif.snp.line;
      snoop_offered = 1'b0;
      snoop_busy[vif.snp.slot] = 1'b1;
    end
    SrcFill: begin
      p.fill = vif.fill;
      p.line = vif.fill.line;
      mshrs[fill_offer].sent_fill = 1'b1;
      fill_offer = -1;
      if (snoop_after_fill_armed && !snoop_offered && set_of(directed_snoop.line) == set_of(vif.fill.line)) begin
        void'(offer_snoop_now(directed_snoop));
        snoop_after_fill_armed = 1'b0;
      end
    end
    SrcSend: begin
      p.send_id = vif.wb_send_id;
      wbs[vif.wb_send_id].sending = 1'b1;
      send_offer = -1;
      p.has_line = 1'b0;
      p.line = wbs[vif.wb_send_id].alloc.line;
    end
    SrcReplay: begin
      p.req = vif.replay;
      p.line = vif.replay.line;
      replay_offer = -1;
    end
    SrcWalk: begin
      p.walk = vif.walk;
      p.has_line = 1'b0;
      p.line = '0;
      void'(walk_queue.pop_front());
      walk_waiting = 1'b1;
    end
    default: begin
      p.req = vif.new_pass;
      p.line = vif.new_pass.line;
      new_offer = -1;
    end
  endcase
  p.set = (taken == SrcWalk) ? int'(p.walk.set) : set_of(p.line);
  if (taken == SrcWalk) p.has_line = 1'b1;
  if (taken inside {SrcNew, SrcReplay}) begin
    slots[p.req.slot].phase = SlotInPass;
    slots[p.req.slot].since = now;
    slots[p.req.slot].passes++;
  end

  foreach (flight[i]) begin
    if (now - flight[i].cycle == 1 && pass_partial(flight[i])) begin
      fail($sformatf("pass of source %0d taken in the cycle after a pass with partial set", taken));
    end
  end
  if (p.has_line && interlocked(p.set)) begin
    fail($sformatf("set interlock: pass of source %0d on set %0d enters while the set is in P1 to P5", taken, p.set));
  end
  if (p.has_line && p3_write_bank >= 0 && bank_of(p.set) == p3_write_bank) begin
    fail($sformatf("tag bank %0d: pass on set %0d enters P0 while P3 writes the bank", p3_write_bank, p.set));
  end
  stat_passes[taken]++;
  flight.push_back(p);

  // directed scenarios: a free timed from the pass, and sources released behind a partial pass
  if (free_trigger_armed && taken inside {SrcNew, SrcReplay} && p.line == free_trigger_line) begin
    int m = mshr_of_line(p.line);
    int w = wb_of_line(p.line);
    if (m >= 0 && mshrs[m].filled) begin
      mshrs[m].free_at = now + free_trigger_delay;
      free_trigger_armed = 1'b0;
    end else if (w >= 0) begin
      wbs[w].responded = 1'b1;
      wbs[w].released = 1'b1;
      wbs[w].free_at = now + free_trigger_delay;
      free_trigger_armed = 1'b0;
    end
  end
  if (hold_sources && pass_partial(p)) hold_sources = 1'b0;
endtask

// one clock edge seen by the bench
task sample_edge();
  p3_out_t o = sample_p3();
  int p3_index = -1;
  int p3_bank = -1;
  int p3_write_bank = -1;
  bit tag_write = 1'b0;

  // P1 compare request, answered registered in P2
  next_match_valid = 1'b0;
  foreach (flight[i]) begin
    if (now - flight[i].cycle == 1) begin
      if (flight[i].source inside {SrcSnoop, SrcNew, SrcReplay}) begin
        if (!vif.lookup_valid) fail($sformatf("no line compare in P1 of the pass of line %h", flight[i].line));
        else if (vif.lookup_line != flight[i].line) begin
          fail($sformatf("line compare of %h in P1 of the pass of line %h", vif.lookup_line, flight[i].line));
        end
      end
    end
    if (now - flight[i].cycle == 2) begin
      flight[i].matched = 1'b1;
      flight[i].mshr_match = vif.mshr_match;
      flight[i].wb_match = vif.wb_match;
    end
    if (now - flight[i].cycle == P3Delay) p3_index = i;
  end
  if (vif.lookup_valid) begin
    next_match_valid = 1'b1;
    next_mshr_match = compute_mshr_match(vif.lookup_line);
    next_wb_match = compute_wb_match(vif.lookup_line);
  end

  // P3 decision
  if (p3_index < 0) begin
    if (any_output(o)) fail("P3 outputs with no pass in P3");
  end else begin
    pass_t p = flight[p3_index];
    if (p.has_line) p3_bank = bank_of(p.set);
    case (p.source)
      SrcSnoop: check_snoop(p, o, tag_write);
      SrcFill: check_fill(p, o, tag_write);
      SrcSend: check_send(p, o);
      SrcWalk: check_walk(p, o, tag_write);
      default: check_request(p, o, tag_write);
    endcase
    if (o.data_cmd_valid && o.data_cmd.op == L2DataReadMerge) flight[p3_index].merge = 1'b1;
    if (tag_write) p3_write_bank = p3_bank;
  end

  // P0
  check_p0(p3_bank, p3_write_bank);

  // busy while a pass is in P1 to P4
  begin
    bit inside_pipe = 1'b0;
    foreach (flight[i]) if (now - flight[i].cycle >= 1 && now - flight[i].cycle <= 4) inside_pipe = 1'b1;
    if (check_busy && inside_pipe && !vif.busy) begin
      string text = "";
      foreach (flight[i]) text = {text, $sformatf(" source %0d age %0d line %h;", flight[i].source, now - flight[i].cycle, flight[i].line)};
      fail({"busy low with a pass in P1 to P4:", text});
    end
  end
  while (flight.size() != 0 && now - flight[0].cycle > 8) void'(flight.pop_front());

  advance_neighbours();
endtask

// reset: no transfer accepted and no decision made
task check_reset_outputs();
  if (vif.snp_ready || vif.fill_ready || vif.wb_send_ready || vif.replay_ready || vif.walk_ready || vif.new_ready) begin
    fail("a source is taken in reset");
  end
  if (vif.outcome_valid || vif.mshr_alloc_valid || vif.wb_alloc_valid || vif.fill_done_valid || vif.snoop_result_valid ||
      vif.data_cmd_valid || vif.walk_result_valid || vif.wb_release_valid || vif.wb_snooped_valid || vif.err_valid) begin
    fail("a decision output is valid in reset");
  end
endtask

task cycle_loop();
  forever begin
    @(posedge vif.clk);
    now++;
    if (!vif.rst_n) begin
      // requests and snoops are offered through reset, so one waits in the first cycle after it
      if (checking) reset_bench();
      checking = 1'b0;
      check_reset_outputs();
      admit_requests();
      update_ready();
      if (new_offer < 0) new_offer = oldest_slot(SlotReady);
      if (!snoop_offered && snoop_queue.size() != 0) begin
        if (offer_snoop_now(snoop_queue[0])) void'(snoop_queue.pop_front());
      end
    end else begin
      checking = 1'b1;
      sample_edge();
    end
    #1;
    drive();
  end
endtask
