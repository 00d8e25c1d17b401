  typedef struct {
    longint due;
    int line;
    int txn;
  } home_read_t;

  typedef struct {
    bit request;
    int line;
    int beats;
    logic [511:0] data;
    logic [63:0] be;
  } write_job_t;

  typedef struct {
    longint due;
    int line;
    int txn;
    logic [511:0] data;
    logic [63:0] be;
  } write_done_t;

  home_read_t home_reads[$];
  write_done_t writes_done[$];

  function automatic int memory_latency();
    return range(memory_latency_min, memory_latency_max);
  endfunction

  function automatic logic [511:0] memory_read(int k);
    return memory.exists(k) ? memory[k] : initial_line(k);
  endfunction

  function automatic void memory_write(int k, logic [511:0] data, logic [63:0] be);
    logic [511:0] value = memory_read(k);
    if (fault == 1 && ++fault_count % 20 == 0) return;
    for (int b = 0; b < 64; b++) if (be[b]) value[8*b+:8] = data[8*b+:8];
    memory[k] = value;
  endfunction

  // an access to a line with an unfinished write or unreceipted direct read breaks the memory order
  function automatic void memory_claim(int k, string what);
    if (memory_busy.exists(k) && memory_busy[k] != 0)
      fail($sformatf("%s of line %0d issued while an earlier access to it is pending", what, k));
    memory_busy[k] = memory_busy.exists(k) ? memory_busy[k] + 1 : 1;
  endfunction

  function automatic void memory_release(int k);
    memory_busy[k] = memory_busy[k] - 1;
  endfunction

  function automatic bit memory_idle_pending();
    foreach (memory_busy[k]) if (memory_busy[k] != 0) return 0;
    return home_reads.size() == 0 && writes_done.size() == 0;
  endfunction

  // direct data goes to the requester through the fabric, never through the slice
  function automatic void send_direct(int k, node_id_t tgt, txn_id_t txn, txn_id_t dbid, resp_t resp,
                                      bit separate, longint data_due);
    logic [511:0] value = memory_read(k);
    if (fault == 2 && ++fault_count % 20 == 0) value = initial_line(k);
    for (int beat = 0; beat < 2; beat++) begin
      dat_flit_t flit = '0;
      dat_item_t item;
      int c = cache_of(tgt);
      flit.tgt_id = tgt;
      flit.src_id = SubordinateNodeId;
      flit.txn_id = txn;
      flit.home_nid = HomeNodeId;
      flit.opcode = separate ? DatDataSepResp : DatCompData;
      flit.resp = resp;
      flit.dbid = dbid;
      flit.data_id = beat_id_t'(beat);
      flit.be = '1;
      flit.data = value[256*beat+:256];
      item.flit = flit;
      item.due = (data_due > now ? data_due : now) + delay();
      if (c >= 0) l2_dat_q[c].push_back(item);
      else if (tgt == IoNodeId) io_dat_q.push_back(item);
      else fail($sformatf("direct read for node %0d, which is not a requester", tgt));
    end
    dmt_reads++;
  endfunction

`ifndef RHN_AXI
  typedef struct {
    longint due;
    sn_rsp_flit_t flit;
    int line;
    bit receipt;
    node_id_t tgt;
    txn_id_t return_txn;
    txn_id_t return_dbid;
    resp_t return_resp;
    bit separate;
    longint data_due;
  } sn_rsp_item_t;

  sn_rsp_item_t sn_rsp_out[$];
  sn_dat_flit_t sn_dat_out[$];
  write_job_t sn_writes[int];
  int sn_rsp_credits;
  int sn_dat_credits;

  function automatic void sn_write_ready(int txn);
    write_done_t done;
    if (!sn_writes[txn].request || sn_writes[txn].beats != 2) return;
    done.due = now + memory_latency();
    done.line = sn_writes[txn].line;
    done.txn = txn;
    done.data = sn_writes[txn].data;
    done.be = sn_writes[txn].be;
    writes_done.push_back(done);
    sn_writes.delete(txn);
  endfunction

  function automatic void memory_sample();
    if (sn_txreq_valid) begin
      sn_req_flit_t flit = sn_txreq_flit;
      int k = line_of(flit.addr);
      take_flit(HeldSnReq, "SN TXREQ");
      if (flit.tgt_id != SubordinateNodeId || flit.src_id != HomeNodeId)
        fail($sformatf("memory request with target %0d and source %0d", flit.tgt_id, flit.src_id));
      if (flit.opcode inside {SnReqReadNoSnp, SnReqReadNoSnpSep}) begin
        if (flit.return_nid == HomeNodeId) begin
          home_read_t read;
          if (flit.exp_read_receipt) fail("home read asks for ReadReceipt");
          read.due = now + memory_latency();
          read.line = k;
          read.txn = int'(flit.txn_id);
          home_reads.push_back(read);
        end else begin
          sn_rsp_item_t item = '{default: '0};
          if (!flit.exp_read_receipt) fail("direct read without ReadReceipt");
          memory_claim(k, "direct read");
          item.due = now + range(4, 40);
          item.flit.tgt_id = HomeNodeId;
          item.flit.src_id = SubordinateNodeId;
          item.flit.txn_id = flit.txn_id;
          item.flit.opcode = SnRspReadReceipt;
          item.line = k;
          item.receipt = 1'b1;
          item.tgt = flit.return_nid;
          item.return_txn = flit.return_txn_id;
          item.return_dbid = flit.return_dbid;
          item.return_resp = flit.return_resp;
          item.separate = flit.opcode == SnReqReadNoSnpSep;
          item.data_due = now + memory_latency();
          sn_rsp_out.push_back(item);
        end
      end else begin
        int txn = int'(flit.txn_id);
        if (!sn_writes.exists(txn)) sn_writes[txn] = '{default: '0};
        if (sn_writes[txn].request) fail($sformatf("memory write TxnID %0d reused while in use", txn));
        memory_claim(k, "memory write");
        sn_writes[txn].request = 1'b1;
        sn_writes[txn].line = k;
        sn_write_ready(txn);
      end
    end

    if (sn_txdat_valid) begin
      sn_dat_flit_t flit = sn_txdat_flit;
      int txn = int'(flit.txn_id);
      take_flit(HeldSnDat, "SN TXDAT");
      if (!sn_writes.exists(txn)) sn_writes[txn] = '{default: '0};
      sn_writes[txn].beats++;
      for (int b = 0; b < 32; b++) begin
        if (flit.be[b]) begin
          sn_writes[txn].data[256*flit.data_id+8*b+:8] = flit.data[8*b+:8];
          sn_writes[txn].be[32*flit.data_id+b] = 1'b1;
        end
      end
      sn_write_ready(txn);
    end
  endfunction

  function automatic void memory_drive(bit credits_new_rsp, bit credits_new_dat);
    sn_rxrsp_valid = 1'b0;
    sn_rxrsp_flit = '0;
    sn_rxdat_valid = 1'b0;
    sn_rxdat_flit = '0;

    // home reads due
    for (int i = 0; i < home_reads.size(); i++) begin
      if (home_reads[i].due <= now) begin
        logic [511:0] value = memory_read(home_reads[i].line);
        for (int beat = 0; beat < 2; beat++) begin
          sn_dat_flit_t flit = '0;
          flit.tgt_id = HomeNodeId;
          flit.src_id = SubordinateNodeId;
          flit.txn_id = txn_id_t'(home_reads[i].txn);
          flit.opcode = SnDatCompData;
          flit.data_id = beat_id_t'(beat);
          flit.be = '1;
          flit.data = value[256*beat+:256];
          sn_dat_out.push_back(flit);
        end
        home_reads.delete(i);
        i--;
      end
    end

    // writes become visible at their Comp
    for (int i = 0; i < writes_done.size(); i++) begin
      if (writes_done[i].due <= now) begin
        sn_rsp_item_t item = '{default: '0};
        item.due = now;
        item.flit.tgt_id = HomeNodeId;
        item.flit.src_id = SubordinateNodeId;
        item.flit.txn_id = txn_id_t'(writes_done[i].txn);
        item.flit.opcode = SnRspComp;
        item.line = writes_done[i].line;
        sn_rsp_out.push_back(item);
        memory_write(writes_done[i].line, writes_done[i].data, writes_done[i].be);
        memory_release(writes_done[i].line);
        writes_done.delete(i);
        i--;
      end
    end

    if (sn_rsp_credits > 0) begin
      foreach (sn_rsp_out[i]) begin
        if (sn_rsp_out[i].due <= now) begin
          sn_rxrsp_valid = 1'b1;
          sn_rxrsp_flit = sn_rsp_out[i].flit;
          sn_rsp_credits--;
          if (sn_rsp_out[i].receipt) begin
            send_direct(sn_rsp_out[i].line, sn_rsp_out[i].tgt, sn_rsp_out[i].return_txn,
                        sn_rsp_out[i].return_dbid, sn_rsp_out[i].return_resp, sn_rsp_out[i].separate,
                        sn_rsp_out[i].data_due);
            memory_release(sn_rsp_out[i].line);
          end
          sn_rsp_out.delete(i);
          break;
        end
      end
    end

    if (sn_dat_credits > 0 && sn_dat_out.size() != 0) begin
      sn_rxdat_valid = 1'b1;
      sn_rxdat_flit = sn_dat_out.pop_front();
      sn_dat_credits--;
    end

    sn_txreq_crd = give_credit(HeldSnReq);
    sn_txdat_crd = give_credit(HeldSnDat);
    if (credits_new_rsp) sn_rsp_credits++;
    if (credits_new_dat) sn_dat_credits++;
  endfunction

  function automatic bit memory_idle();
    return memory_idle_pending() && sn_rsp_out.size() == 0 && sn_dat_out.size() == 0 && sn_writes.size() == 0;
  endfunction

  function automatic void memory_reset();
    held[HeldSnReq] = 0;
    held[HeldSnDat] = 0;
    sn_rsp_credits = 0;
    sn_dat_credits = 0;
    sn_txreq_crd = 1'b0;
    sn_txdat_crd = 1'b0;
    sn_rxrsp_valid = 1'b0;
    sn_rxdat_valid = 1'b0;
    sn_rxrsp_flit = '0;
    sn_rxdat_flit = '0;
  endfunction
`else
  typedef struct {
    int id;
    int line;
  } aw_item_t;

  typedef struct {
    data_t data;
    be_t strb;
  } w_item_t;

  typedef struct {
    int id;
    data_t data;
    bit last;
  } r_item_t;

  aw_item_t aw_q[$];
  w_item_t w_q[$];
  r_item_t r_q[$];
  int axi_ready_percent;

  function automatic void memory_sample();
  endfunction

  // AXI ready and valid are decided here for the current cycle, so every handshake is known at once
  function automatic void memory_drive(bit unused_rsp, bit unused_dat);
    m_axi_arready = m_axi_arvalid && chance(axi_ready_percent);
    m_axi_awready = m_axi_awvalid && chance(axi_ready_percent);
    m_axi_wready = m_axi_wvalid && chance(axi_ready_percent);

    if (m_axi_arvalid && m_axi_arready) begin
      home_read_t read;
      if (m_axi_arlen != 8'd1 || m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01)
        fail("AXI read burst is not two beats of 32 bytes");
      read.due = now + memory_latency();
      read.line = line_of_pa(m_axi_araddr);
      read.txn = int'(m_axi_arid);
      home_reads.push_back(read);
    end
    if (m_axi_awvalid && m_axi_awready) begin
      aw_item_t aw;
      if (m_axi_awlen != 8'd1 || m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01)
        fail("AXI write burst is not two beats of 32 bytes");
      aw.id = int'(m_axi_awid);
      aw.line = line_of_pa(m_axi_awaddr);
      memory_claim(aw.line, "AXI write");
      aw_q.push_back(aw);
    end
    if (m_axi_wvalid && m_axi_wready) begin
      w_item_t w;
      w.data = m_axi_wdata;
      w.strb = m_axi_wstrb;
      if (m_axi_wlast != (w_q.size() % 2 == 1)) fail("AXI WLAST on the wrong beat");
      w_q.push_back(w);
    end

    // write data is paired with addresses in order
    while (aw_q.size() != 0 && w_q.size() >= 2) begin
      write_done_t done;
      aw_item_t aw = aw_q.pop_front();
      w_item_t first = w_q.pop_front();
      w_item_t second = w_q.pop_front();
      done.due = now + memory_latency();
      done.line = aw.line;
      done.txn = aw.id;
      done.data = {second.data, first.data};
      done.be = {second.strb, first.strb};
      writes_done.push_back(done);
    end

    for (int i = 0; i < home_reads.size(); i++) begin
      if (home_reads[i].due <= now) begin
        logic [511:0] value = memory_read(home_reads[i].line);
        for (int beat = 0; beat < 2; beat++) begin
          r_item_t r;
          r.id = home_reads[i].txn;
          r.data = value[256*beat+:256];
          r.last = beat == 1;
          r_q.push_back(r);
        end
        home_reads.delete(i);
        i--;
      end
    end

    // a beat is offered only while RREADY is high, so it is taken in the same cycle
    m_axi_rvalid = 1'b0;
    if (m_axi_rready && r_q.size() != 0) begin
      r_item_t r = r_q.pop_front();
      m_axi_rvalid = 1'b1;
      m_axi_rid = AxiIdWidth'(r.id);
      m_axi_rdata = r.data;
      m_axi_rlast = r.last;
      m_axi_rresp = 2'b00;
    end

    m_axi_bvalid = 1'b0;
    if (m_axi_bready) begin
      foreach (writes_done[i]) begin
        if (writes_done[i].due <= now) begin
          m_axi_bvalid = 1'b1;
          m_axi_bid = AxiIdWidth'(writes_done[i].txn);
          m_axi_bresp = 2'b00;
          memory_write(writes_done[i].line, writes_done[i].data, writes_done[i].be);
          memory_release(writes_done[i].line);
          writes_done.delete(i);
          break;
        end
      end
    end
  endfunction

  function automatic bit memory_idle();
    return memory_idle_pending() && r_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0;
  endfunction

  function automatic void memory_reset();
    m_axi_arready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rlast = 1'b0;
    m_axi_rresp = 2'b00;
    m_axi_bid = '0;
    m_axi_bresp = 2'b00;
  endfunction
`endif
