  bit offer_accepted[NumCaches];
  bit stepping;

  function automatic void clear_slice_link();
    slice_req_credits = 0;
    slice_rsp_credits = 0;
    slice_dat_credits = 0;
    for (int ch = HeldSnp; ch <= HeldDat; ch++) held[ch] = 0;
  endfunction

  function automatic void clear_cache_link(int c);
    l2_snp_credits[c] = 0;
    l2_rsp_credits[c] = 0;
    l2_dat_credits[c] = 0;
    held[HeldCacheReq+c] = 0;
    held[HeldCacheRsp+c] = 0;
    held[HeldCacheDat+c] = 0;
  endfunction

  function automatic void drive_idle();
    rxreq_valid = 1'b0;
    rxreq_flit = '0;
    rxrsp_valid = 1'b0;
    rxrsp_flit = '0;
    rxdat_valid = 1'b0;
    rxdat_flit = '0;
    txsnp_crd = 1'b0;
    txrsp_crd = 2'b00;
    txdat_crd = 1'b0;
    for (int c = 0; c < NumCaches; c++) begin
      l2_req_valid[c] = 1'b0;
      l2_req[c] = '0;
      l2_txreq_crd[c] = 1'b0;
      l2_txrsp_crd[c] = 1'b0;
      l2_txdat_crd[c] = 1'b0;
      l2_rxrsp_valid[c] = 1'b0;
      l2_rxrsp_flit[c] = '0;
      l2_rxdat_valid[c] = 1'b0;
      l2_rxdat_flit[c] = '0;
      l2_rxsnp_valid[c] = 1'b0;
      l2_rxsnp_flit[c] = '0;
    end
    memory_reset();
  endfunction

  function automatic void step();
    bit slice_up = rn_link_up_out && rn_link_up_in;
    bit new_req = rxreq_crd && slice_up;
    bit new_rsp = rxrsp_crd && slice_up;
    bit new_dat = rxdat_crd && slice_up;
    bit cache_up[NumCaches];
    bit new_snp_c[NumCaches];
    bit new_rsp_c[NumCaches];
    bit new_dat_c[NumCaches];
    bit new_sn_rsp = 1'b0;
    bit new_sn_dat = 1'b0;
    int i;
    now++;

`ifndef RHN_AXI
    new_sn_rsp = sn_rxrsp_crd;
    new_sn_dat = sn_rxdat_crd;
`endif
    if (!slice_up) clear_slice_link();
    for (int c = 0; c < NumCaches; c++) begin
      cache_up[c] = l2_link_out[c] && l2_link_in[c];
      new_snp_c[c] = l2_rxsnp_crd[c] && cache_up[c];
      new_rsp_c[c] = l2_rxrsp_crd[c] && cache_up[c];
      new_dat_c[c] = l2_rxdat_crd[c] && cache_up[c];
      if (!cache_up[c]) clear_cache_link(c);
    end

    // flits leaving the slice
    if (txsnp_valid) begin
      take_flit(HeldSnp, "slice TXSNP");
      if (txsnp_flit.src_id != HomeNodeId) fail("snoop with a source other than the home");
      route_snp(txsnp_flit);
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (txrsp_valid[lane]) begin
        take_flit(HeldRsp + lane, $sformatf("slice TXRSP lane %0d", lane));
        if ((lane == 1) != (txrsp_flit[lane].opcode inside {RspRetryAck, RspPCrdGrant}))
          fail($sformatf("%s on TXRSP lane %0d", txrsp_flit[lane].opcode.name(), lane));
        route_rsp(txrsp_flit[lane]);
      end
    end
    if (txdat_valid) begin
      take_flit(HeldDat, "slice TXDAT");
      route_dat(txdat_flit);
    end

    // flits leaving the caches, and their cluster responses
    for (int c = 0; c < NumCaches; c++) begin
      if (l2_txreq_valid[c]) begin
        take_flit(HeldCacheReq + c, $sformatf("cluster %0d TXREQ", cluster_node(c)));
        cache_txreq(c, l2_txreq_flit[c]);
      end
      if (l2_txrsp_valid[c]) begin
        take_flit(HeldCacheRsp + c, $sformatf("cluster %0d TXRSP", cluster_node(c)));
        cache_txrsp(c, l2_txrsp_flit[c]);
      end
      if (l2_txdat_valid[c]) begin
        take_flit(HeldCacheDat + c, $sformatf("cluster %0d TXDAT", cluster_node(c)));
        cache_txdat(c, l2_txdat_flit[c]);
      end
      if (l2_rsp_valid[c]) cluster_response(c, l2_rsp[c]);
    end
    memory_sample();

    // deliveries to the slice
    rxreq_valid = 1'b0;
    rxrsp_valid = 1'b0;
    rxdat_valid = 1'b0;
    if (slice_up) begin
      i = pick_slice_req();
      if (i >= 0 && slice_req_credits > 0) begin
        rxreq_valid = 1'b1;
        rxreq_flit = slice_req_q[i].flit;
        slice_req_q.delete(i);
        slice_req_credits--;
      end
      i = pick_slice_rsp();
      if (i >= 0 && slice_rsp_credits > 0) begin
        rxrsp_valid = 1'b1;
        rxrsp_flit = slice_rsp_q[i].flit;
        slice_rsp_q.delete(i);
        slice_rsp_credits--;
      end
      i = pick_slice_dat();
      if (i >= 0 && slice_dat_credits > 0) begin
        rxdat_valid = 1'b1;
        rxdat_flit = slice_dat_q[i].flit;
        slice_dat_q.delete(i);
        slice_dat_credits--;
      end
    end

    // deliveries to the caches
    for (int c = 0; c < NumCaches; c++) begin
      l2_rxsnp_valid[c] = 1'b0;
      l2_rxrsp_valid[c] = 1'b0;
      l2_rxdat_valid[c] = 1'b0;
      if (!cache_up[c]) continue;
      i = pick_cache_snp(c);
      if (i >= 0 && l2_snp_credits[c] > 0) begin
        l2_rxsnp_valid[c] = 1'b1;
        l2_rxsnp_flit[c] = l2_snp_q[c][i].flit;
        l2_snp_q[c].delete(i);
        l2_snp_credits[c]--;
        cache_rxsnp(c, l2_rxsnp_flit[c]);
      end
      i = pick_cache_rsp(c);
      if (i >= 0 && l2_rsp_credits[c] > 0) begin
        l2_rxrsp_valid[c] = 1'b1;
        l2_rxrsp_flit[c] = l2_rsp_q[c][i].flit;
        l2_rsp_q[c].delete(i);
        l2_rsp_credits[c]--;
        cache_rxrsp(c, l2_rxrsp_flit[c]);
      end
      i = pick_cache_dat(c);
      if (i >= 0 && l2_dat_credits[c] > 0) begin
        l2_rxdat_valid[c] = 1'b1;
        l2_rxdat_flit[c] = l2_dat_q[c][i].flit;
        l2_dat_q[c].delete(i);
        l2_dat_credits[c]--;
        cache_rxdat(c, l2_rxdat_flit[c]);
      end
    end

    // deliveries to the i/o requester, which takes one flit a channel a cycle
    i = pick_io_rsp();
    if (i >= 0) begin
      rsp_flit_t flit = io_rsp_q[i].flit;
      io_rsp_q.delete(i);
      io_rsp(flit);
    end
    i = pick_io_dat();
    if (i >= 0) begin
      dat_flit_t flit = io_dat_q[i].flit;
      io_dat_q.delete(i);
      io_dat(flit);
    end

    memory_drive(new_sn_rsp, new_sn_dat);

    // credits to the senders, and new credits from the receivers for the next cycle
    txsnp_crd = slice_up && give_credit(HeldSnp);
    txrsp_crd[0] = slice_up && give_credit(HeldRsp);
    txrsp_crd[1] = slice_up && give_credit(HeldRsp + 1);
    txdat_crd = slice_up && give_credit(HeldDat);
    if (new_req) slice_req_credits++;
    if (new_rsp) slice_rsp_credits++;
    if (new_dat) slice_dat_credits++;
    for (int c = 0; c < NumCaches; c++) begin
      l2_txreq_crd[c] = cache_up[c] && give_credit(HeldCacheReq + c);
      l2_txrsp_crd[c] = cache_up[c] && give_credit(HeldCacheRsp + c);
      l2_txdat_crd[c] = cache_up[c] && give_credit(HeldCacheDat + c);
      if (new_snp_c[c]) l2_snp_credits[c]++;
      if (new_rsp_c[c]) l2_rsp_credits[c]++;
      if (new_dat_c[c]) l2_dat_credits[c]++;
    end

    // cluster ports and the i/o requester
    for (int c = 0; c < NumCaches; c++) begin
      cluster_offer(c, offer_accepted[c]);
      offer_accepted[c] = cluster_accept(c);
    end
    io_issue();
  endfunction

  always @(negedge clk) if (stepping) step();
