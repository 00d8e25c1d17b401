  int copy_back_line[NumCaches][256];

  function automatic void make_offer(int c, l2_op_e op, int k, logic [7:0] words, int ticket);
    l2_req_t req = '0;
    int id = free_ids[c].pop_front();
    slot_t slot = slot_empty;
    slot.busy = 1'b1;
    slot.op = op;
    slot.line = k;
    slot.ticket = ticket;
    req.id = l2_slot_t'(id);
    req.op = op;
    req.addr = line_addr(k);
    if (op == L2OpStore) begin
      slot.store_id = next_store_id++;
      slot.words = words;
      req.be = byte_enables(words);
      for (int w = 0; w < 8; w++) req.data[64*w+:64] = make_word(slot.store_id, k, w, cluster_node(c));
    end
    offer_slot[c] = slot;
    offer_id[c] = id;
    offer_on[c] = 1'b1;
    l2_req_valid[c] = 1'b1;
    l2_req[c] = req;
  endfunction

  function automatic void random_offer(int c);
    int pick = range(0, 99);
    l2_op_e op;
    logic [7:0] words = '0;
    int k = pool[range(0, pool.size() - 1)];
    if (pick < store_percent) begin
      op = L2OpStore;
      words = chance(50) ? 8'hff : 8'(range(1, 255));
    end else if (pick < store_percent + maintenance_percent / 2) op = L2OpCleanShared;
    else if (pick < store_percent + maintenance_percent) op = L2OpCleanInvalid;
    else op = L2OpLoad;
    make_offer(c, op, k, words, 0);
    traffic_left[c]--;
  endfunction

  // the offer on the port in this cycle is transferred when ready is high in the same cycle
  function automatic void cluster_offer(int c, bit accepted_last);
    if (accepted_last) begin
      l2_req_valid[c] = 1'b0;
      l2_req[c] = '0;
    end
    if (!offer_on[c] && free_ids[c].size() != 0 && l2_rst_n[c]) begin
      if (directed[c].size() != 0) begin
        directed_op_t op = directed[c].pop_front();
        make_offer(c, op.op, op.line, op.words, op.ticket);
      end else if (traffic_on[c] && traffic_left[c] > 0 && slots_busy[c] < max_outstanding &&
                   pool.size() != 0 && chance(issue_percent)) begin
        random_offer(c);
      end
    end
  endfunction

  function automatic bit cluster_accept(int c);
    int id = offer_id[c];
    if (!offer_on[c] || !l2_req_ready[c]) return 1'b0;
    slots[c][id] = offer_slot[c];
    slots[c][id].accept = now;
    snapshot(slots[c][id].line, slots[c][id].snap);
    if (slots[c][id].op == L2OpStore)
      stores[slots[c][id].store_id] = '{line: slots[c][id].line, words: slots[c][id].words, writer: c,
                                        performed: 1'b0, failed: 1'b0, seq: 0};
    slots_busy[c]++;
    offer_on[c] = 1'b0;
    return 1'b1;
  endfunction

  function automatic void cluster_response(int c, l2_rsp_t rsp);
    int id = int'(rsp.id);
    slot_t slot = slots[c][id];
    string what;
    if (!slot.busy) begin
      fail($sformatf("cluster %0d answers ID %0d, which has no request", cluster_node(c), id));
      return;
    end
    what = $sformatf("cluster %0d %s of line %0d", cluster_node(c), slot.op.name(), slot.line);
    if (rsp.error) begin
      error_responses[c]++;
      if (!errors_allowed[c]) fail($sformatf("%s answered with an error", what));
      if (slot.op == L2OpStore) begin
        if (stores[slot.store_id].performed)
          fail($sformatf("%s answered with an error after its data was seen", what));
        stores[slot.store_id].failed = 1'b1;
      end
    end else if (slot.op == L2OpLoad) begin
      check_read(cluster_node(c), slot.line, rsp.data, slot.snap, what);
    end else if (slot.op == L2OpStore) begin
      int k = slot.line;
      int key = state_key(c, k);
      track_t own = seen_of(cluster_node(c), k);
      if (get_state(c, k) != StUnique && !(unique_end.exists(key) && unique_end[key] >= slot.accept))
        fail($sformatf("%s performed while the cluster never held the line unique", what));
      perform_upto(slot.store_id);
      for (int w = 0; w < 8; w++)
        if (slot.words[w] && own.seq[w] < stores[slot.store_id].seq) own.seq[w] = stores[slot.store_id].seq;
      seen[(cluster_node(c) << 20) | k] = own;
      stores_done++;
    end
    if (slot.ticket != 0) begin
      ticket_done[slot.ticket] = 1'b1;
      ticket_error[slot.ticket] = rsp.error;
    end
    slots[c][id].busy = 1'b0;
    slots_busy[c]--;
    free_ids[c].push_back(id);
    last_progress = now;
  endfunction

  // what leaves a cache
  function automatic void cache_txreq(int c, req_flit_t flit);
    int txn = int'(flit.txn_id);
    int k = line_of_pa(flit.addr);
    if (flit.src_id != cluster_node(c)) fail($sformatf("cluster %0d sends a request as node %0d", cluster_node(c),
                                                        flit.src_id));
    if (txn >= 96) fail($sformatf("cluster %0d request TxnID %0d", cluster_node(c), txn));
    else if (flit.allow_retry) begin
      mshrs[c][txn] = mshr_empty;
      mshrs[c][txn].live = 1'b1;
      mshrs[c][txn].op = flit.opcode;
      mshrs[c][txn].line = k;
    end
    if (flit.opcode inside {ReqWriteBackFull, ReqEvict} && flit.allow_retry) begin
      set_state(c, k, StI);
      copy_backs_seen++;
    end
    route_req(flit, c);
  endfunction

  function automatic void cache_txrsp(int c, rsp_flit_t flit);
    if (flit.opcode inside {RspSnpResp, RspSnpRespFwded}) begin
      int k = snoop_line[c][flit.txn_id[5:0]];
      set_state(c, k, state_of_resp(flit.resp));
      if (flit.opcode == RspSnpRespFwded) forwards_seen++;
    end
    route_rsp(flit);
  endfunction

  function automatic void cache_txdat(int c, dat_flit_t flit);
    int k;
    case (flit.opcode)
      DatSnpRespData, DatSnpRespDataPtl, DatSnpRespDataFwded: begin
        k = snoop_line[c][flit.txn_id[5:0]];
        set_state(c, k, state_of_resp(flit.resp));
        data_out(c, k, flit);
      end
      DatCopyBackWrData: begin
        k = copy_back_line[c][flit.txn_id];
        data_out(c, k, flit);
      end
      DatCompData: begin
        int entry = int'(flit.dbid[5:0]);
        k = snoop_line[c][entry];
        case (snoop_op[c][entry])
          SnpUniqueFwd: set_state(c, k, StI);
          SnpOnceFwd: ;
          default: if (get_state(c, k) != StI) set_state(c, k, StShared);
        endcase
        data_out(c, k, flit);
      end
      default: fail($sformatf("cluster %0d sends %s", cluster_node(c), flit.opcode.name()));
    endcase
    route_dat(flit);
  endfunction

  // what arrives at a cache
  function automatic void fill_done(int c, int txn);
    mshr_t m = mshrs[c][txn];
    int state;
    mshrs[c][txn].live = 1'b0;
    if (m.error) return;
    if (m.op inside {ReqCleanShared, ReqCleanInvalid}) return;
    state = state_of_resp(m.resp);
    if (m.op == ReqReadShared && state != StShared)
      fail($sformatf("ReadShared of line %0d granted %0d", m.line, m.resp));
    if (m.op inside {ReqReadUnique, ReqMakeReadUnique} && state != StUnique)
      fail($sformatf("%s of line %0d granted %0d", m.op.name(), m.line, m.resp));
    check_grant(c, m.line, state, $sformatf("%s", m.op.name()));
    set_state(c, m.line, state);
    fills_seen++;
  endfunction

  function automatic void cache_rxsnp(int c, snp_flit_t flit);
    snoop_line[c][flit.txn_id[5:0]] = line_of(flit.addr);
    snoop_op[c][flit.txn_id[5:0]] = flit.opcode;
    snoops_seen++;
    snoop_kinds[flit.opcode.name()] = snoop_kinds.exists(flit.opcode.name()) ? snoop_kinds[flit.opcode.name()] + 1 : 1;
    if (flit.opcode == SnpCleanInvalid) begin
      int k = line_of(flit.addr);
      clean_invalid_snoops[k] = clean_invalid_snoops.exists(k) ? clean_invalid_snoops[k] + 1 : 1;
      clean_invalid_order.push_back(k);
    end
  endfunction

  function automatic void cache_rxrsp(int c, rsp_flit_t flit);
    int txn = int'(flit.txn_id);
    if (flit.opcode inside {RspRetryAck, RspPCrdGrant}) return;
    if (txn >= 96 || !mshrs[c][txn].live) begin
      fail($sformatf("%s to cluster %0d for TxnID %0d, which has no request", flit.opcode.name(),
                     cluster_node(c), txn));
      return;
    end
    if (txn >= 64) begin
      if (flit.opcode == RspCompDbidResp) copy_back_line[c][flit.dbid] = mshrs[c][txn].line;
      if (flit.resp_err inside {RespErrDerr, RespErrNderr} && !errors_allowed[c])
        fail($sformatf("%s of line %0d from cluster %0d completes with an error", mshrs[c][txn].op.name(),
                       mshrs[c][txn].line, cluster_node(c)));
      mshrs[c][txn].live = 1'b0;
      return;
    end
    if (flit.resp_err inside {RespErrDerr, RespErrNderr}) mshrs[c][txn].error = 1'b1;
    mshrs[c][txn].resp = flit.resp;
    if (flit.opcode == RspComp) fill_done(c, txn);
    else if (flit.opcode == RspRespSepData) begin
      mshrs[c][txn].got_rsp = 1'b1;
      if (mshrs[c][txn].beats == 2) fill_done(c, txn);
    end else fail($sformatf("%s to cluster %0d for an MSHR", flit.opcode.name(), cluster_node(c)));
  endfunction

  function automatic void cache_rxdat(int c, dat_flit_t flit);
    int txn = int'(flit.txn_id);
    if (txn >= 32 || !mshrs[c][txn].live) begin
      fail($sformatf("%s to cluster %0d for TxnID %0d, which has no read", flit.opcode.name(),
                     cluster_node(c), txn));
      return;
    end
    if (flit.resp_err inside {RespErrDerr, RespErrNderr}) mshrs[c][txn].error = 1'b1;
    mshrs[c][txn].resp = flit.resp;
    mshrs[c][txn].beats++;
    if (mshrs[c][txn].beats == 2 && (flit.opcode == DatCompData || mshrs[c][txn].got_rsp)) fill_done(c, txn);
  endfunction
