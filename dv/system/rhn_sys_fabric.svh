  // routing by node ID
  function automatic void route_req(req_flit_t flit, int from_cache);
    req_item_t item;
    if (flit.tgt_id != HomeNodeId) fail($sformatf("request to node %0d, not the home", flit.tgt_id));
    item.flit = flit;
    item.due = now + delay();
    if (from_cache >= 0) begin
      if (hold_requests[from_cache]) item.due = Never;
      if (flit.opcode inside {ReqWriteBackFull, ReqEvict} &&
          line_of_pa(flit.addr) == hold_copy_back_line[from_cache]) begin
        item.due = Never;
        held_copy_back[from_cache] = 1'b1;
      end
    end
    slice_req_q.push_back(item);
  endfunction

  function automatic void route_rsp(rsp_flit_t flit);
    rsp_item_t item;
    int c = cache_of(flit.tgt_id);
    item.flit = flit;
    item.due = now + delay();
    if (flit.tgt_id == HomeNodeId) slice_rsp_q.push_back(item);
    else if (c >= 0) l2_rsp_q[c].push_back(item);
    else if (flit.tgt_id == IoNodeId) io_rsp_q.push_back(item);
    else fail($sformatf("response %s to node %0d, which is not in the system", flit.opcode.name(),
                        flit.tgt_id));
  endfunction

  function automatic void route_dat(dat_flit_t flit);
    dat_item_t item;
    int c = cache_of(flit.tgt_id);
    if (fault == 3 && c >= 0 && flit.opcode == DatCompData && flit.resp == RespSc && ++fault_count >= 40)
      flit.resp = RespUc;
    item.flit = flit;
    item.due = now + delay();
    if (flit.tgt_id == HomeNodeId) slice_dat_q.push_back(item);
    else if (c >= 0) l2_dat_q[c].push_back(item);
    else if (flit.tgt_id == IoNodeId) io_dat_q.push_back(item);
    else fail($sformatf("data %s to node %0d, which is not in the system", flit.opcode.name(),
                        flit.tgt_id));
  endfunction

  function automatic void route_snp(snp_flit_t flit);
    snp_item_t item;
    int c = cache_of(flit.tgt_id);
    item.flit = flit;
    item.due = now + delay();
    if (c < 0) fail($sformatf("snoop %s to node %0d, which holds no cache", flit.opcode.name(), flit.tgt_id));
    else l2_snp_q[c].push_back(item);
  endfunction

  function automatic void release_requests(int c);
    hold_requests[c] = 1'b0;
    foreach (slice_req_q[i]) begin
      if (slice_req_q[i].due == Never && cache_of(slice_req_q[i].flit.src_id) == c)
        slice_req_q[i].due = now + 1;
    end
  endfunction

  function automatic void release_copy_back(int c);
    hold_copy_back_line[c] = -1;
    foreach (slice_req_q[i]) begin
      if (slice_req_q[i].due == Never && cache_of(slice_req_q[i].flit.src_id) == c)
        slice_req_q[i].due = now + delay();
    end
  endfunction

  // first item due, in arrival order among those due
  function automatic int pick_slice_req();
    foreach (slice_req_q[i]) if (slice_req_q[i].due <= now) return i;
    return -1;
  endfunction

  function automatic int pick_slice_rsp();
    foreach (slice_rsp_q[i]) if (slice_rsp_q[i].due <= now) return i;
    return -1;
  endfunction

  function automatic int pick_slice_dat();
    foreach (slice_dat_q[i]) if (slice_dat_q[i].due <= now) return i;
    return -1;
  endfunction

  function automatic int pick_cache_snp(int c);
    foreach (l2_snp_q[c][i]) if (l2_snp_q[c][i].due <= now) return i;
    return -1;
  endfunction

  function automatic int pick_cache_rsp(int c);
    foreach (l2_rsp_q[c][i]) if (l2_rsp_q[c][i].due <= now) return i;
    return -1;
  endfunction

  function automatic int pick_cache_dat(int c);
    foreach (l2_dat_q[c][i]) if (l2_dat_q[c][i].due <= now) return i;
    return -1;
  endfunction

  function automatic int pick_io_rsp();
    foreach (io_rsp_q[i]) if (io_rsp_q[i].due <= now) return i;
    return -1;
  endfunction

  function automatic int pick_io_dat();
    foreach (io_dat_q[i]) if (io_dat_q[i].due <= now) return i;
    return -1;
  endfunction

  function automatic bit fabric_empty();
    if (slice_req_q.size() != 0 || slice_rsp_q.size() != 0 || slice_dat_q.size() != 0) return 0;
    if (io_rsp_q.size() != 0 || io_dat_q.size() != 0) return 0;
    for (int c = 0; c < NumCaches; c++)
      if (l2_snp_q[c].size() != 0 || l2_rsp_q[c].size() != 0 || l2_dat_q[c].size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit give_credit(int channel);
    if (held[channel] < MaxHeld && chance(credit_percent)) begin
      held[channel]++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void take_flit(int channel, string name);
    if (held[channel] == 0) fail($sformatf("%s sends without a credit", name));
    else held[channel]--;
  endfunction
