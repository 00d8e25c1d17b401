  function automatic req_flit_t io_flit(int t);
    req_flit_t flit = '0;
    flit.tgt_id = HomeNodeId;
    flit.src_id = IoNodeId;
    flit.txn_id = txn_id_t'(t);
    flit.opcode = io_txns[t].op;
    flit.addr = {line_addr(io_txns[t].line), 6'b0};
    flit.order = io_txns[t].ordered ? OrderRequest : OrderNone;
    flit.allow_retry = 1'b1;
    flit.exp_comp_ack = io_txns[t].exp_ack;
    return flit;
  endfunction

  function automatic void io_issue();
    int t = -1;
    int k;
    int pick;
    if (!io_on || io_left == 0 || !chance(io_percent) || pool.size() == 0) return;
    for (int i = 0; i < IoTxns; i++) begin
      if (!io_txns[i].live) begin
        t = i;
        break;
      end
    end
    if (t < 0) return;
    k = pool[range(0, pool.size() - 1)];
    if (io_line_busy.exists(k) && io_line_busy[k]) return;

    io_txns[t] = io_empty;
    io_txns[t].live = 1'b1;
    io_txns[t].line = k;
    pick = range(0, 99);
    if (pick < 40) io_txns[t].op = ReqReadOnce;
    else if (pick < 50) io_txns[t].op = ReqReadOnceCleanInvalid;
    else if (pick < 75) io_txns[t].op = ReqWriteUniqueFull;
    else io_txns[t].op = ReqWriteUniquePtl;
    if (io_txns[t].op inside {ReqReadOnce, ReqReadOnceCleanInvalid}) begin
      io_txns[t].ordered = !io_ordered_wait && chance(30);
      io_txns[t].exp_ack = chance(30);
      if (io_txns[t].ordered) io_ordered_wait = 1'b1;
    end else begin
      io_txns[t].store_id = next_store_id++;
      io_txns[t].words = io_txns[t].op == ReqWriteUniqueFull ? 8'hff : 8'(range(1, 255));
      stores[io_txns[t].store_id] = '{line: k, words: io_txns[t].words, writer: NumCaches,
                                     performed: 1'b0, failed: 1'b0, seq: 0};
    end
    io_txns[t].sent = now;
    snapshot(k, io_txns[t].snap);
    io_line_busy[k] = 1'b1;
    io_live++;
    io_left--;
    route_req(io_flit(t), -1);
  endfunction

  function automatic void io_resend(int t);
    req_flit_t flit = io_flit(t);
    flit.allow_retry = 1'b0;
    flit.p_crd_type = PCrdIo;
    route_req(flit, -1);
  endfunction

  function automatic void io_finish(int t);
    io_line_busy[io_txns[t].line] = 1'b0;
    io_txns[t].live = 1'b0;
    io_live--;
    io_done++;
    last_progress = now;
  endfunction

  function automatic void io_read_done(int t);
    if (io_txns[t].beats != 2 || (io_txns[t].ordered && !io_txns[t].got_receipt)) return;
    if (io_txns[t].op != ReqReadOnce && io_txns[t].op != ReqReadOnceCleanInvalid) return;
    check_read(IoNodeId, io_txns[t].line, io_txns[t].data, io_txns[t].snap,
               $sformatf("i/o %s", io_txns[t].op.name()));
    if (io_txns[t].ordered) io_ordered_wait = 1'b0;
    if (io_txns[t].exp_ack) begin
      rsp_flit_t ack = '0;
      ack.tgt_id = io_txns[t].ack_tgt;
      ack.src_id = IoNodeId;
      ack.txn_id = io_txns[t].dbid;
      ack.opcode = RspCompAck;
      route_rsp(ack);
    end
    io_finish(t);
  endfunction

  function automatic void io_rsp(rsp_flit_t flit);
    int t = int'(flit.txn_id);
    if (flit.opcode == RspPCrdGrant) begin
      if (flit.p_crd_type != PCrdIo) fail("PCrdGrant to the i/o requester with the cluster class");
      if (io_refused.size() != 0) io_resend(io_refused.pop_front());
      else io_grants++;
      return;
    end
    if (t >= IoTxns || !io_txns[t].live) begin
      fail($sformatf("%s to the i/o requester for TxnID %0d, which is not live", flit.opcode.name(), t));
      return;
    end
    if (flit.resp_err inside {RespErrDerr, RespErrNderr}) begin
      fail($sformatf("i/o %s of line %0d completes with an error", io_txns[t].op.name(), io_txns[t].line));
      if (io_txns[t].store_id != 0) stores[io_txns[t].store_id].failed = 1'b1;
      io_finish(t);
      return;
    end
    case (flit.opcode)
      RspRetryAck: begin
        if (io_grants > 0) begin
          io_grants--;
          io_resend(t);
        end else io_refused.push_back(t);
      end
      RspCompDbidResp: begin
        int k = io_txns[t].line;
        logic [511:0] value;
        if (io_txns[t].store_id == 0) begin
          fail("CompDBIDResp for an i/o read");
          return;
        end
        for (int c = 0; c < NumCaches; c++) begin
          if (get_state(c, k) != StI)
            fail($sformatf("i/o write of line %0d gets CompDBIDResp while cluster %0d holds it",
                           k, cluster_node(c)));
        end
        for (int w = 0; w < 8; w++) value[64*w+:64] = make_word(io_txns[t].store_id, k, w, IoNodeId);
        for (int beat = 0; beat < 2; beat++) begin
          dat_flit_t data = '0;
          data.tgt_id = flit.src_id;
          data.src_id = IoNodeId;
          data.txn_id = flit.dbid;
          data.opcode = DatNonCopyBackWrData;
          data.data_id = beat_id_t'(beat);
          data.be = byte_enables(io_txns[t].words)[32*beat+:32];
          data.data = value[256*beat+:256];
          route_dat(data);
        end
        perform(io_txns[t].store_id);
        io_finish(t);
      end
      RspRespSepData: begin
        io_txns[t].got_rsp = 1'b1;
        io_txns[t].ack_tgt = flit.src_id;
        io_txns[t].dbid = flit.dbid;
        if (flit.resp != RespI) fail($sformatf("i/o read granted %0d", flit.resp));
        io_read_done(t);
      end
      RspReadReceipt: begin
        if (!io_txns[t].ordered || io_txns[t].got_receipt) fail("ReadReceipt the i/o requester did not ask for");
        io_txns[t].got_receipt = 1'b1;
        io_read_done(t);
      end
      default: fail($sformatf("%s to the i/o requester", flit.opcode.name()));
    endcase
  endfunction

  function automatic void io_dat(dat_flit_t flit);
    int t = int'(flit.txn_id);
    if (t >= IoTxns || !io_txns[t].live || io_txns[t].store_id != 0) begin
      fail($sformatf("%s to the i/o requester for TxnID %0d, which has no read", flit.opcode.name(), t));
      return;
    end
    if (flit.resp_err inside {RespErrDerr, RespErrNderr}) fail("i/o read data with an error");
    if (flit.opcode == DatCompData) begin
      io_txns[t].ack_tgt = flit.home_nid;
      io_txns[t].dbid = flit.dbid;
    end else if (flit.opcode == DatDataSepResp) begin
      if (!io_txns[t].got_rsp) io_txns[t].dbid = flit.dbid;
      if (!io_txns[t].got_rsp) io_txns[t].ack_tgt = flit.home_nid;
    end else fail($sformatf("%s to the i/o requester", flit.opcode.name()));
    io_txns[t].data[256*flit.data_id+:256] = flit.data;
    io_txns[t].beats++;
    if (flit.opcode == DatDataSepResp && !io_txns[t].got_rsp) return;
    io_read_done(t);
  endfunction
