  // apb, one transfer at a time per port
  task automatic apb_access(int port, bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata);
    int waited = 0;
    apb_psel[port] = 1'b1;
    apb_penable[port] = 1'b0;
    apb_pwrite[port] = write;
    apb_paddr[port] = addr;
    apb_pwdata[port] = wdata;
    @(negedge clk);
    apb_penable[port] = 1'b1;
    while (!apb_pready[port] && waited < 64) begin
      @(negedge clk);
      waited++;
    end
    if (!apb_pready[port]) fail($sformatf("APB access to %h on port %0d never completes", addr, port));
    if (apb_pslverr[port]) fail($sformatf("APB access to %h on port %0d answered with an error", addr, port));
    rdata = apb_prdata[port];
    @(negedge clk);
    apb_psel[port] = 1'b0;
    apb_penable[port] = 1'b0;
  endtask

  task automatic apb_write(int port, logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    apb_access(port, 1'b1, addr, wdata, unused);
  endtask

  task automatic apb_read(int port, logic [11:0] addr, output logic [31:0] rdata);
    apb_access(port, 1'b0, addr, '0, rdata);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // polls a register until (value & mask) == want
  task automatic poll(int port, logic [11:0] addr, logic [31:0] mask, logic [31:0] want, int limit,
                      string what);
    logic [31:0] value;
    longint start = now;
    forever begin
      apb_read(port, addr, value);
      if ((value & mask) == want) return;
      if (now - start > limit) begin
        fail($sformatf("%s: register %h on port %0d reads %h after %0d cycles", what, addr, port, value, limit));
        return;
      end
      wait_cycles(16);
    end
  endtask

  // directed cluster requests
  function automatic int request(int c, l2_op_e op, int k, logic [7:0] words = 8'hff);
    directed_op_t item;
    item.op = op;
    item.line = k;
    item.words = words;
    item.ticket = ++next_ticket;
    directed[c].push_back(item);
    return item.ticket;
  endfunction

  task automatic wait_ticket(int ticket, output bit error);
    longint start = now;
    while (!ticket_done.exists(ticket) && now - start < 50000) @(negedge clk);
    if (!ticket_done.exists(ticket)) begin
      fail($sformatf("directed request %0d never answered", ticket));
      error = 1'b1;
    end else error = ticket_error[ticket];
  endtask

  task automatic access(int c, l2_op_e op, int k, logic [7:0] words = 8'hff, bit want_error = 1'b0);
    bit error;
    wait_ticket(request(c, op, k, words), error);
    if (error != want_error)
      fail($sformatf("cluster %0d %s of line %0d: error %0b, expected %0b", cluster_node(c), op.name(), k, error,
                     want_error));
  endtask

  function automatic int held_request(int c);
    foreach (slice_req_q[i])
      if (slice_req_q[i].due == Never && cache_of(slice_req_q[i].flit.src_id) == c) return i;
    return -1;
  endfunction

  function automatic bit traffic_done();
    for (int c = 0; c < NumCaches; c++)
      if ((traffic_on[c] && traffic_left[c] != 0) || slots_busy[c] != 0 || offer_on[c] || directed[c].size() != 0)
        return 0;
    return !(io_on && io_left != 0) && io_live == 0;
  endfunction

  task automatic wait_traffic();
    last_progress = now;
    while (!traffic_done()) begin
      @(negedge clk);
      if (now - last_progress > 40000) begin
        fail("no request answered for 40000 cycles");
        dump_outstanding();
        return;
      end
    end
    for (int c = 0; c < NumCaches; c++) traffic_on[c] = 1'b0;
    io_on = 1'b0;
  endtask

  function automatic void dump_outstanding();
    for (int c = 0; c < NumCaches; c++) begin
      for (int id = 0; id < 64; id++)
        if (slots[c][id].busy)
          $display("  cluster %0d ID %0d %s line %0d accepted at %0d", cluster_node(c), id, slots[c][id].op.name(),
                   slots[c][id].line, slots[c][id].accept);
      for (int t = 0; t < 96; t++)
        if (mshrs[c][t].live)
          $display("  cluster %0d TxnID %0d %s line %0d beats %0d", cluster_node(c), t, mshrs[c][t].op.name(),
                   mshrs[c][t].line, mshrs[c][t].beats);
    end
    for (int t = 0; t < IoTxns; t++)
      if (io_txns[t].live)
        $display("  i/o TxnID %0d %s line %0d sent at %0d", t, io_txns[t].op.name(), io_txns[t].line, io_txns[t].sent);
    $display("  fabric queues: req %0d rsp %0d dat %0d", slice_req_q.size(), slice_rsp_q.size(), slice_dat_q.size());
  endfunction

  function automatic void start_traffic(int ops, int io_ops);
    for (int c = 0; c < NumCaches; c++) begin
      traffic_left[c] = ops;
      traffic_on[c] = ops != 0;
    end
    io_left = io_ops;
    io_on = io_ops != 0;
  endfunction

  task automatic reset_system();
    stepping = 1'b0;
    drive_idle();
    slice_rst_n = 1'b0;
    rn_link_up_in = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      apb_psel[p] = 1'b0;
      apb_penable[p] = 1'b0;
      apb_pwrite[p] = 1'b0;
      apb_paddr[p] = '0;
      apb_pwdata[p] = '0;
    end
    for (int c = 0; c < NumCaches; c++) begin
      l2_rst_n[c] = 1'b0;
      l2_link_in[c] = 1'b0;
      hold_copy_back_line[c] = -1;
      free_ids[c].delete();
      for (int id = 0; id < 64; id++) free_ids[c].push_back(id);
    end
    wait_cycles(5);
    slice_rst_n = 1'b1;
    rn_link_up_in = 1'b1;
    for (int c = 0; c < NumCaches; c++) begin
      l2_rst_n[c] = 1'b1;
      l2_link_in[c] = 1'b1;
    end
    stepping = 1'b1;
    wait_cycles(NumSets + L2Sets + 20);
  endtask

  // flush, idle, status and memory
  task automatic final_checks(int slice_error_code = 0);
    logic [31:0] value;
    longint start;
    for (int c = 0; c < NumCaches; c++) apb_write(c, L2RegFlush, 32'h1);
    for (int c = 0; c < NumCaches; c++) poll(c, L2RegStatus, 32'h2, 32'h0, 200000, "flush");
    start = now;
    while ((!fabric_empty() || !memory_idle()) && now - start < 20000) @(negedge clk);
    if (!fabric_empty() || !memory_idle()) fail("fabric or memory still busy after the flush");
    poll(SlicePort, RegStatus, 32'h0000_7f09, 32'h1, 5000, "slice idle");
    for (int c = 0; c < NumCaches; c++) begin
      poll(c, L2RegStatus, 32'h3f3f_7f01, 32'h1, 5000, "cache idle");
      apb_read(c, L2RegErrStatus, value);
      if (value[0] && !errors_allowed[c]) begin
        logic [31:0] info;
        apb_read(c, L2RegErrInfo, info);
        fail($sformatf("cluster %0d error log holds code %0d, info %h", cluster_node(c), value[7:4], info));
      end
    end
    apb_read(SlicePort, RegErrStatus, value);
    if (value[0] && value[7:4] != 4'(slice_error_code)) begin
      logic [31:0] info;
      apb_read(SlicePort, RegErrInfo, info);
      fail($sformatf("slice error log holds code %0d, info %h", value[7:4], info));
    end
    check_memory();
  endtask

  function automatic void defaults();
    credit_percent = 60;
    delay_max = 6;
    long_delay_percent = 2;
    issue_percent = 30;
    max_outstanding = 16;
    store_percent = 40;
    maintenance_percent = 6;
    io_percent = 10;
    memory_latency_min = 80;
    memory_latency_max = 160;
    next_store_id = 1;
    next_seq = 0;
    next_ticket = 0;
`ifdef RHN_AXI
    axi_ready_percent = 70;
`endif
  endfunction

  function automatic void random_knobs();
    credit_percent = range(25, 100);
    delay_max = range(1, 12);
    long_delay_percent = range(0, 4);
    issue_percent = range(10, 60);
    max_outstanding = range(4, 64);
    store_percent = range(25, 55);
`ifdef RHN_AXI
    axi_ready_percent = range(40, 100);
`endif
  endfunction

  function automatic void few_lines_pool();
    pool.delete();
    for (int k = 0; k < 4; k++) begin
      pool.push_back(k);
      pool.push_back(k + 16);
    end
  endfunction

  // four filter sets and two cache sets, so the caches evict and the filter takes victims
  function automatic void many_lines_pool();
    pool.delete();
    for (int j = 0; j < 32; j++) begin
      pool.push_back(16 * j);
      pool.push_back(16 * j + 1);
      pool.push_back(16 * j + 8);
      pool.push_back(16 * j + 9);
    end
  endfunction

  // tests
  task automatic test_random(bit many);
    random_knobs();
    if (many) many_lines_pool();
    else few_lines_pool();
    start_traffic(many ? 1500 : 1200, 200);
    wait_traffic();
    final_checks();
  endtask

  task automatic config_changes();
    logic [31:0] value;
    while (!traffic_done()) begin
      wait_cycles(range(300, 1500));
      case (range(0, 3))
        0: apb_write(SlicePort, RegDctEn, rnd() & 32'h000f_ffff);
        1: apb_write(SlicePort, RegDmtEn, rnd() & 32'h000f_ffff);
        2: begin
          apb_write(SlicePort, RegWayDisable, 32'(1 << range(0, 15)) | 32'(1 << range(0, 15)));
          poll(SlicePort, RegWayStatus, 32'hffff, 32'h0, 100000, "way disable walk");
        end
        default: apb_write(SlicePort, RegWayDisable, 32'h0);
      endcase
    end
    apb_write(SlicePort, RegWayDisable, 32'h0);
    apb_write(SlicePort, RegDctEn, 32'h000f_ffff);
`ifndef RHN_AXI
    apb_write(SlicePort, RegDmtEn, 32'h000f_ffff);
`endif
  endtask

  task automatic test_config_under_traffic();
    random_knobs();
    many_lines_pool();
    start_traffic(2000, 200);
    fork
      wait_traffic();
      config_changes();
    join
    final_checks();
  endtask

  // flush, domain exit, reset of one cache, then traffic again
  task automatic test_cache_reset();
    int c = 1;
    random_knobs();
    few_lines_pool();
    for (int k = 32; k < 48; k++) pool.push_back(k);
    start_traffic(2500, 200);
    wait_cycles(3000);
    traffic_on[c] = 1'b0;
    apb_write(c, L2RegCtrl, 32'h1);
    poll(c, L2RegStatus, 32'h7f00, 32'h0, 50000, "cache hold");
    apb_write(c, L2RegFlush, 32'h1);
    poll(c, L2RegStatus, 32'h2, 32'h0, 100000, "cache flush");
    apb_write(SlicePort, RegDomainExit, 32'(1 << cluster_node(c)));
    poll(SlicePort, RegDomainStatus, 32'(1 << cluster_node(c)), 32'h0, 100000, "domain exit");
    poll(c, L2RegStatus, 32'h1, 32'h1, 5000, "cache idle before reset");
    l2_link_in[c] = 1'b0;
    wait_cycles(4);
    l2_rst_n[c] = 1'b0;
    apb_write(SlicePort, RegDomainMember, 32'(1 << cluster_node(c)));
    wait_cycles(4);
    foreach (latest[k]) begin
      if (get_state(c, k) != StI) fail($sformatf("cluster %0d still holds line %0d at its reset", cluster_node(c), k));
    end

    // a request offered in the first cycle after the reset waits for the tag clear
    void'(request(c, L2OpLoad, pool[0]));
    l2_rst_n[c] = 1'b1;
    l2_link_in[c] = 1'b1;
    traffic_left[c] = 800;
    traffic_on[c] = 1'b1;
    wait_traffic();
    final_checks();
  endtask

  // exit with a ReadUnique in flight
  task automatic test_exit_read_unique_in_flight();
    int c = 1;
    bit error;
    int ticket;
    logic [31:0] value;
    random_knobs();
    few_lines_pool();
    for (int k = 32; k < 64; k++) pool.push_back(k);
    start_traffic(400, 50);
    wait_traffic();
    start_traffic(1500, 100);
    traffic_on[c] = 1'b0;
    wait_cycles(10);
    while (slots_busy[c] != 0) @(negedge clk);

    hold_requests[c] = 1'b1;
    ticket = request(c, L2OpStore, 100, 8'hff);
    while (held_request(c) < 0) @(negedge clk);
    errors_allowed[c] = 1'b1;
    apb_write(SlicePort, RegDomainExit, 32'(1 << cluster_node(c)));
    release_requests(c);
    wait_ticket(ticket, error);
    if (!error) fail("ReadUnique in flight at the domain exit completes without an error");
    access(c, L2OpLoad, 101, 8'hff, 1'b1);
    poll(SlicePort, RegDomainStatus, 32'(1 << cluster_node(c)), 32'h0, 100000, "domain exit");
    access(c, L2OpStore, 102, 8'h0f, 1'b1);

    apb_read(SlicePort, RegErrStatus, value);
    if (!value[0] || value[7:4] != 4'd4) fail($sformatf("slice error log %h, expected ErrNonMember", value));
    apb_write(SlicePort, RegErrStatus, 32'h3);
    apb_read(c, L2RegErrStatus, value);
    if (!value[0] || value[7:4] != 4'd2) fail($sformatf("cluster error log %h, expected L2ErrCompletion", value));
    apb_write(c, L2RegErrStatus, 32'h3);
    if (error_responses[c] != 3) fail($sformatf("%0d error responses, expected 3", error_responses[c]));

    apb_write(SlicePort, RegDomainMember, 32'(1 << cluster_node(c)));
    errors_allowed[c] = 1'b0;
    traffic_left[c] = 600;
    traffic_on[c] = 1'b1;
    access(c, L2OpStore, 100, 8'hff);
    wait_traffic();
    final_checks();
  endtask

  // exit under traffic, then rejoin
  task automatic test_exit_under_traffic();
    int c = 1;
    random_knobs();
    many_lines_pool();
    start_traffic(2500, 200);
    wait_cycles(4000);
    errors_allowed[c] = 1'b1;
    apb_write(SlicePort, RegDomainExit, 32'(1 << cluster_node(c)));
    poll(SlicePort, RegDomainStatus, 32'(1 << cluster_node(c)), 32'h0, 200000, "domain exit");
    foreach (latest[k]) begin
      if (get_state(c, k) != StI) fail($sformatf("cluster %0d holds line %0d after its exit", cluster_node(c), k));
    end
    apb_write(SlicePort, RegDomainMember, 32'(1 << cluster_node(c)));
    wait_traffic();
    final_checks(4);
    $display("requests of the exiting cluster completed with an error: %0d", error_responses[c]);
  endtask

  // MakeReadUnique losing its copy to a racing ReadUnique
  task automatic test_make_read_unique_race();
    int k = 21;
    bit error;
    int first;
    defaults();
    access(0, L2OpLoad, k);
    access(1, L2OpLoad, k);
    hold_requests[0] = 1'b1;
    first = request(0, L2OpStore, k, 8'h0f);
    while (held_request(0) < 0) @(negedge clk);
    if (slice_req_q[held_request(0)].flit.opcode != ReqMakeReadUnique)
      fail($sformatf("store to an SC line sends %s", slice_req_q[held_request(0)].flit.opcode.name()));
    access(2, L2OpStore, k, 8'h3c);
    release_requests(0);
    wait_ticket(first, error);
    if (error) fail("MakeReadUnique that lost its copy completes with an error");
    access(1, L2OpLoad, k);
    access(3, L2OpLoad, k);
    few_lines_pool();
    start_traffic(300, 30);
    wait_traffic();
    final_checks();
  endtask

  // snoop crossing a held WriteBackFull or Evict
  task automatic test_snoop_crosses_copy_back(bit clean);
    int owner = 0;
    int k = 6;
    defaults();
    access(owner, L2OpStore, k, 8'hff);
    if (clean) access(2, L2OpCleanShared, k);
    hold_copy_back_line[owner] = k;
    for (int j = 1; j < 64 && !held_copy_back[owner]; j++) access(owner, L2OpLoad, k + 8 * j);
    if (!held_copy_back[owner]) fail("the owner never evicted the line");
    access(1, L2OpLoad, k);
    access(3, L2OpStore, k, 8'hf0);
    release_copy_back(owner);
    access(owner, L2OpLoad, k);
    few_lines_pool();
    start_traffic(300, 30);
    wait_traffic();
    final_checks();
  endtask

  // victim back-invalidation racing a request to the victim line
  // The victim is predicted from the bank pointer as the specification moves it, so each filter set is used
  // once.
  task automatic test_victim_with_waiting_request();
    int offsets[8] = '{-3, -1, 0, 2, 4, 7, 10, 14};
    int pointer[4] = '{0, 0, 0, 0};
    int waited = 0;
    int replayed = 0;
    bit error;
    defaults();
    for (int f = 0; f < 8; f++) begin
      int bank = f % 4;
      int victim = f + 16 * ((pointer[bank] + 1) % 16);
      int offset = offsets[(f + seed) % 8];
      int load_ticket;
      int store_ticket;
      int first = clean_invalid_order.size();
      for (int j = 0; j < 8; j++) access(0, L2OpLoad, f + 16 * j);
      for (int j = 8; j < 16; j++) access(1, L2OpLoad, f + 16 * j);
      hold_requests[2] = 1'b1;
      hold_requests[3] = 1'b1;
      load_ticket = request(2, L2OpLoad, f + 256);
      store_ticket = request(3, L2OpStore, victim, 8'h5a);
      while (held_request(2) < 0 || held_request(3) < 0) @(negedge clk);
      if (offset < 0) begin
        release_requests(3);
        wait_cycles(-offset);
        release_requests(2);
      end else begin
        release_requests(2);
        wait_cycles(offset);
        release_requests(3);
      end
      wait_ticket(load_ticket, error);
      wait_ticket(store_ticket, error);
      access(0, L2OpLoad, victim);
      if (clean_invalid_order.size() > first && clean_invalid_order[first] == victim) waited++;
      else replayed++;
      for (int i = first; i < clean_invalid_order.size(); i++) begin
        int k = clean_invalid_order[i];
        if (k % 16 == f && k < 256) pointer[bank] = k / 16;
      end
    end
    $display("victims back-invalidated ahead of a waiting request %0d, allocations replayed %0d", waited, replayed);
    if (waited == 0) fail("no victim was back-invalidated while a request to it waited");
    few_lines_pool();
    start_traffic(300, 30);
    wait_traffic();
    final_checks();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "system_random_few_lines";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FAULT=%d", fault)) fault = 0;
    rng_state = 32'h9e37_79b9 ^ (32'(seed) * 32'h0101_0101 + 32'd1);
    defaults();
    reset_system();
    case (test_name)
      "system_random_few_lines": test_random(1'b0);
      "system_random_many_lines": test_random(1'b1);
      "system_config_under_traffic": test_config_under_traffic();
      "system_cache_reset": test_cache_reset();
      "system_exit_read_unique_in_flight": test_exit_read_unique_in_flight();
      "system_exit_under_traffic": test_exit_under_traffic();
      "system_make_read_unique_race": test_make_read_unique_race();
      "system_snoop_crosses_writeback": test_snoop_crosses_copy_back(1'b0);
      "system_forward_to_evicting_owner": test_snoop_crosses_copy_back(1'b1);
      "system_victim_with_waiting_request": test_victim_with_waiting_request();
      default: fail($sformatf("no test %s", test_name));
    endcase
    $display("stats: cycles %0d loads checked %0d stores %0d i/o %0d fills %0d snoops %0d forwards %0d copy-backs %0d direct reads %0d",
             now, loads_checked, stores_done, io_done, fills_seen, snoops_seen, forwards_seen, copy_backs_seen,
             dmt_reads);
    foreach (snoop_kinds[name]) $display("stats: %s %0d", name, snoop_kinds[name]);
    if (failures == 0) $display("TEST %s SEED %0d PASSED", test_name, seed);
    else $display("TEST %s SEED %0d FAILED with %0d errors", test_name, seed, failures);
    $finish;
  end
