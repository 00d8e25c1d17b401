localparam int StatusWalkQueued = 2;
localparam int IrqReconfDone = 1;
localparam int IrqQuiesced = 2;

// port monitors shared by the tests below
bit monitor_on;
bit lane1_waiting[NumRequesters];
int lane1_grants_since[NumRequesters][NumRequesters];
int fairness_windows;
int fairness_checked;
int retries_by_class[2];
int grants_by_class[2];
longint grants_total;
longint pops_old_value;
longint pops_new_value;
time last_write_time;

function automatic int class_of(int node);
  return node < NumClusters ? 0 : 1;
endfunction

task automatic slow_memory(int low, int high);
  env.sub.latency_min = low;
  env.sub.latency_max = high;
endtask

// APB write that reports PSLVERR instead of failing on it
task automatic apb_write_response(logic [11:0] addr, logic [31:0] data, output bit error);
  int waited = 0;
  @(posedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= addr;
  pwdata <= data;
  pstrb <= 4'hf;
  @(posedge clk);
  penable <= 1'b1;
  do begin
    @(posedge clk);
    waited++;
  end while (!pready && waited < 1000);
  if (!pready) fail($sformatf("APB write to 0x%03h never completed", addr));
  error = pslverr;
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
endtask

// requests to one line in consecutive cycles, and a second request arriving as the first retires
task automatic test_hazard_back_to_back();
  set_config(AllRequesters, AllRequesters);

  // sixteen clusters on one line, one flit a cycle
  for (int round = 0; round < 12; round++) begin
    longint la = line_of(4000 + round);
    for (int node = 0; node < NumClusters; node++) begin
      req_op_e opcode = round % 3 == 0 ? ReqReadUnique : round % 3 == 1 ? ReqReadShared :
                        node % 2 ? ReqReadUnique : ReqReadClean;
      request(node, opcode, la);
    end
    wait_quiet();
    if (round % 3 == 0) begin
      for (int node = 0; node < NumClusters - 1; node++)
        if (env.requester[node].get_state(la) != CacheStI)
          fail($sformatf("round %0d: cluster %0d still holds line %h after later ReadUniques", round, node, la));
    end
  end

  // pairs and triples offset by 0 to 39 cycles, with a short memory latency so that the later
  // request reaches the line CAM in every cycle of the earlier one's life, the retiring cycle included
  slow_memory(6, 10);
  for (int offset = 0; offset < 40; offset++) begin
    longint la = line_of(4100 + offset);
    int first = offset % 16;
    int second = (offset + 5) % 16;
    int third = (offset + 11) % 16;
    request(first, ReqReadUnique, la);
    wait_cycles(offset);
    request(second, ReqReadUnique, la);
    if (offset % 2) begin
      wait_cycles(1);
      request(third, ReqReadShared, la);
    end
    wait_quiet();
    expect_state(first, la, CacheStI);
    if (offset % 2) begin
      expect_state(third, la, CacheStSc);
      if (!(env.requester[second].get_state(la) inside {CacheStSc, CacheStSd}))
        fail($sformatf("offset %0d: cluster %0d holds line %h in state %0d, expected SC or SD", offset, second, la,
                       env.requester[second].get_state(la)));
    end else begin
      expect_state(second, la, CacheStUc);
    end
  end

  // a WriteBack followed at once by another cluster's read, so the tail retires early in a chain
  for (int offset = 0; offset < 12; offset++) begin
    longint la = line_of(4200 + offset);
    request_wait(1, ReqReadUnique, la);
    store_random(1, la);
    request(1, ReqWriteBackFull, la);
    wait_cycles(offset);
    request(2, ReqReadShared, la);
    request(3, ReqReadShared, la);
    wait_quiet();
    expect_state(2, la, CacheStSc);
    expect_state(3, la, CacheStSc);
  end
  slow_memory(80, 160);
endtask

// random traffic from every requester on four lines
task automatic test_random_few_lines();
  for (int i = 0; i < 4; i++) env.lines.push_back(line_of(4300 + i * 3));
  for (int i = 0; i < 2; i++) env.io_lines.push_back(line_of(4320 + i));
  for (int i = 0; i < NumTxChannels; i++) begin
    depth[i] = env.rng.range(2, MaxHeld);
    consume_percent[i] = env.rng.range(40, 100);
    credit_percent[i] = env.rng.range(50, 100);
  end
  depth[ChRsp1] = MaxHeld;
  consume_percent[ChRsp1] = 100;
  credit_percent[ChRsp1] = 100;
  env.snoop_random = 1;
  slow_memory(20, 60);
  set_config(env.rng.next() & AllRequesters, env.rng.next() & AllRequesters);
  issue_percent = 20;
  traffic_on = 1;
  for (int step = 0; step < 16; step++) begin
    wait_cycles(500);
    if (env.rng.chance(30)) set_config(env.rng.next() & AllRequesters, env.rng.next() & AllRequesters);
  end
  traffic_on = 0;
  wait_quiet();
  if (env.completed < 400) fail($sformatf("only %0d requests completed on four lines", env.completed));
endtask

// a request to the candidate victim line offered in each cycle around the allocating miss
task automatic test_victim_insert_same_cycle();
  int pointer[4] = '{0, 0, 0, 0};
  int ahead = 0;
  int behind = 0;
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < 44; round++) begin
    int set = 300 + round;
    int bank = set % 4;
    int offset = round / 2 - 2;
    int candidate = (pointer[bank] + 1) % 16;
    int next_way = (candidate + 1) % 16;
    bit upgrade = round % 2;
    longint victim = line_of(candidate * int'(NumSets) + set);
    int mru = rhn_dpi_path_count(PathMakeReadUnique);
    int issuer = upgrade ? candidate : (candidate + 8) % 16;

    slow_memory(10, 20);
    for (int way = 0; way < 16; way++) request_wait(way, ReqReadShared, line_of(way * int'(NumSets) + set));
    wait_quiet();
    slow_memory(80, 160);

    // negative offsets put the victim-line request ahead of the miss
    if (offset < 0) begin
      request(issuer, upgrade ? ReqMakeReadUnique : ReqReadShared, victim);
      wait_cycles(-offset);
      request(0, ReqReadShared, line_of(16 * int'(NumSets) + set));
    end else begin
      request(0, ReqReadShared, line_of(16 * int'(NumSets) + set));
      wait_cycles(offset);
      request(issuer, upgrade ? ReqMakeReadUnique : ReqReadShared, victim);
    end
    wait_quiet();

    // the request came first when the lookup replayed past its line and took the next way
    if (upgrade) begin
      expect_state(candidate, victim, CacheStUc);
      if (rhn_dpi_path_count(PathMakeReadUnique) != mru) ahead++;
      else behind++;
    end else begin
      expect_state(issuer, victim, CacheStSc);
      if (env.requester[candidate].get_state(victim) != CacheStI) ahead++;
      else behind++;
    end
    pointer[bank] = env.requester[next_way].get_state(line_of(next_way * int'(NumSets) + set)) == CacheStI ?
                    next_way : candidate;
  end
  $display("tb: victim-line request ahead of the victim check in %0d rounds, behind it in %0d", ahead, behind);
  if (ahead == 0 || behind == 0) fail("the offsets did not straddle the victim check");
endtask

// four sets holding far more lines than ways under saturation, so nearly every allocating miss evicts
task automatic test_saturation_small_filter();
  longint done_mark;
  int victims = rhn_dpi_path_count(PathVictimBi);
  longint retries = retry_seen;
  int stalled_windows = 0;
  int windows = 0;
  set_config(AllRequesters, AllRequesters);
  for (int k = 0; k < 48; k++)
    for (int set = 0; set < 4; set++) env.lines.push_back(line_of(k * int'(NumSets) + 200 + set));
  for (int i = 0; i < 8; i++) env.io_lines.push_back(line_of(100000 + i));
  for (int node = 0; node < NumRequesters; node++) env.requester[node].max_outstanding = 8;
  env.allow_make_invalid = 0;
  env.snoop_random = 1;
  slow_memory(40, 80);
  issue_percent = 60;
  traffic_on = 1;
  wait_cycles(2000);
  victims = rhn_dpi_path_count(PathVictimBi);
  for (int window = 0; window < 12; window++) begin
    int victims_start = rhn_dpi_path_count(PathVictimBi);
    done_mark = env.completed;
    wait_cycles(1000);
    windows++;
    if (env.completed == done_mark || rhn_dpi_path_count(PathVictimBi) == victims_start) stalled_windows++;
  end
  traffic_on = 0;
  wait_quiet();
  $display("tb: %0d victim BIs and %0d RetryAcks in 12,000 cycles, %0d requests completed",
           rhn_dpi_path_count(PathVictimBi) - victims, retry_seen - retries, env.completed);
  if (stalled_windows) fail($sformatf("%0d of %0d windows of 1,000 cycles completed no request or took no victim",
                                      stalled_windows, windows));
  if (retry_seen == retries) fail("the tracker never filled, so no request was retried");
  if (rhn_dpi_path_count(PathVictimBi) - victims < 200) fail("fewer than 200 victim BIs under saturation");
endtask

// lane 1 monitor: every RetryAck and PCrdGrant at the port, and the fairness rule checked on the trace
task automatic watch_lane1();
  while (monitor_on) begin
    @(posedge clk);
    if (txrsp_valid[1] && rn_link_up_out && rn_link_up_in) begin
      rsp_flit_t flit = txrsp_flit[1];
      int node = int'(flit.tgt_id);
      if (node >= NumRequesters) continue;
      if (flit.opcode == RspRetryAck) begin
        retries_by_class[class_of(node)]++;
        if (!lane1_waiting[node]) begin
          lane1_waiting[node] = 1;
          for (int other = 0; other < NumRequesters; other++) lane1_grants_since[node][other] = 0;
        end
      end else if (flit.opcode == RspPCrdGrant) begin
        grants_by_class[class_of(node)]++;
        grants_total++;
        if (lane1_waiting[node]) begin
          fairness_windows++;
          lane1_waiting[node] = 0;
        end
        for (int waiter = 0; waiter < NumRequesters; waiter++) begin
          if (!lane1_waiting[waiter] || class_of(waiter) != class_of(node)) continue;
          lane1_grants_since[waiter][node]++;
          if (lane1_grants_since[waiter][node] == 1) fairness_checked++;
          if (lane1_grants_since[waiter][node] == 2)
            fail($sformatf("requester %0d got a second PCrdGrant while requester %0d waited after its RetryAck",
                           node, waiter));
        end
      end
    end
  end
endtask

// both classes saturate the tracker, each requester with several requests retried at once
task automatic test_retry_fairness();
  int index = 0;
  set_config(AllRequesters, AllRequesters);
  monitor_on = 1;
  fork
    watch_lane1();
  join_none
  for (int node = 0; node < NumRequesters; node++) env.requester[node].max_outstanding = 24;
  slow_memory(150, 250);
  for (int round = 0; round < 20; round++) begin
    for (int node = 0; node < NumRequesters; node++) begin
      longint la = line_of(5000 + index++);
      if (node < NumClusters) request(node, round % 4 == 3 ? ReqReadUnique : ReqReadShared, la);
      else request(node, round % 2 ? ReqReadOnce : ReqReadNoSnp, la);
    end
    wait_cycles(30);
  end
  wait_quiet();
  monitor_on = 0;
  wait_cycles(2);
  slow_memory(80, 160);
  $display("tb: RetryAcks %0d cluster, %0d I/O; PCrdGrants %0d cluster, %0d I/O; %0d waits, %0d grants to others checked",
           retries_by_class[0], retries_by_class[1], grants_by_class[0], grants_by_class[1], fairness_windows,
           fairness_checked);
  if (retries_by_class[0] < 20 || retries_by_class[1] < 20) fail("too few RetryAcks in one class to check fairness");
  if (fairness_checked < 20) fail("too few grants to other requesters fell inside a wait to check the order");
  for (int node = 0; node < NumRequesters; node++)
    if (lane1_waiting[node]) fail($sformatf("requester %0d never got a PCrdGrant after its last RetryAck", node));
endtask

// quiesce with PCrdGrant reservations outstanding whose resends are held by their requesters
task automatic test_quiesce_grant_resend();
  logic [31:0] status;
  logic [31:0] irq_status;
  longint start;
  longint grants_at_quiesce;
  int held_grants = 0;
  set_config(AllRequesters, AllRequesters);
  monitor_on = 1;
  fork
    watch_lane1();
  join_none
  for (int node = 0; node < NumRequesters; node++) begin
    env.requester[node].max_outstanding = 12;
    env.requester[node].hold_resends = 1;
  end
  slow_memory(150, 250);
  for (int round = 0; round < 12; round++)
    for (int node = 0; node < NumRequesters; node++)
      request(node, node < NumClusters ? ReqReadShared : ReqReadOnce, line_of(5600 + round * 32 + node));

  // quiesce right after grants start to flow
  start = cycle;
  while (grants_total < 6 && cycle - start < 5000) @(posedge clk);
  if (grants_total < 6) fail("no PCrdGrants were sent under saturation");
  set_quiesce(1);
  wait_cycles(8);
  grants_at_quiesce = grants_total;
  apb_write(RegIrqEn, 32'h1 << IrqQuiesced);

  // the entries drain, but the reservations keep the slice busy
  start = cycle;
  do begin
    wait_cycles(20);
    apb_read(RegStatus, status);
  end while (status[14:8] != 0 && cycle - start < 15000);
  for (int node = 0; node < NumRequesters; node++) held_grants += env.requester[node].grants;
  $display("tb: %0d grants held by their requesters under quiesce, %0d sent after the write",
           held_grants, grants_total - grants_at_quiesce);
  if (held_grants == 0) fail("no PCrdGrant was held when quiesce was set");
  if (grants_total != grants_at_quiesce) fail("PCrdGrants kept coming after RHN_QUIESCE was set");
  if (status[14:8] != 0) fail($sformatf("%0d entries still live under quiesce", status[14:8]));
  if (status[StatusIdle]) fail("RHN_STATUS reports idle with PCrdGrant reservations outstanding");
  if (!status[StatusGrantPending]) fail("RHN_STATUS.GRANT_PENDING clear with reservations outstanding");
  apb_read(RegIrqStatus, irq_status);
  if (irq_status[IrqQuiesced] || irq) fail("RHN_IRQ_STATUS.QUIESCED set with reservations outstanding");

  // the resends are accepted under quiesce, then idle follows
  for (int node = 0; node < NumRequesters; node++) release_resends(node);
  start = cycle;
  do begin
    wait_cycles(20);
    apb_read(RegStatus, status);
  end while (!status[StatusIdle] && cycle - start < 15000);
  if (!status[StatusIdle]) fail("idle not reported after the held resends completed under quiesce");
  if (status[StatusGrantPending]) fail("RHN_STATUS.GRANT_PENDING set after every resend was used");
  wait_cycles(2);
  apb_read(RegIrqStatus, irq_status);
  if (!irq_status[IrqQuiesced]) fail("RHN_IRQ_STATUS.QUIESCED clear under quiesce and idle");
  if (!irq) fail("irq_o low with the quiesced interrupt enabled");

  apb_write(RegIrqEn, 0);
  set_quiesce(0);
  wait_quiet();
  monitor_on = 0;
  slow_memory(80, 160);
endtask

// reset under saturation with a walk running, then an APB write and an RXREQ flit in the first cycle
task automatic test_reset_mid_traffic();
  logic [31:0] value;
  for (int i = 0; i < 256; i++) env.lines.push_back(line_of(6000 + i * 13));
  for (int i = 0; i < 32; i++) env.io_lines.push_back(line_of(100000 + i));
  for (int node = 0; node < NumRequesters; node++) env.requester[node].max_outstanding = 16;
  env.snoop_random = 1;
  issue_percent = 60;
  traffic_on = 1;
  wait_cycles(1500);
  domain_exit(9);
  wait_cycles(300 + env.rng.range(0, 300));
  if (retry_seen == 0) fail("the tracker was not full before the reset");
  traffic_on = 0;
  running = 0;
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (5) begin
    @(posedge clk);
    if (rn_link_up_out || sn_link_up_out || pready || irq || rxreq_crd || rxrsp_crd || rxdat_crd || txsnp_valid ||
        txrsp_valid != 0 || txdat_valid || sn_txreq_valid || sn_txdat_valid || sn_rxrsp_crd || sn_rxdat_crd)
      fail("an output is active while the slice is in reset");
  end
  restart_env();
  @(posedge clk);
  rst_n <= 1'b1;

  // first cycle after reset: a write to RHN_DCT_EN in its setup phase and a request flit without a credit
  raw_req_active = 1;
  rxreq_valid <= 1'b1;
  begin
    req_flit_t flit = '0;
    flit.tgt_id = HomeNodeId;
    flit.src_id = node_id_t'(3);
    flit.txn_id = 8'd9;
    flit.opcode = ReqReadUnique;
    flit.addr = pa_t'(line_of(6000) << 6);
    flit.allow_retry = 1'b1;
    flit.exp_comp_ack = 1'b1;
    rxreq_flit <= flit;
  end
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= RegDctEn;
  pwdata <= 32'h0000_5555;
  pstrb <= 4'hf;
  begin
    int waited = 0;
    @(posedge clk);
    rxreq_valid <= 1'b0;
    raw_req_active = 0;
    running = 1;
    last_activity = cycle;
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 100);
    if (!pready) fail("APB write in the first cycle after reset never completed");
    if (pslverr) fail("APB write in the first cycle after reset answered with PSLVERR");
  end
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
  csr_dct = 32'h0000_5555;
  rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), int'(csr_quiesce));

  // reset values, the first write kept, and no walk left over
  apb_read(RegDctEn, value);
  if (value != 32'h0000_5555) fail($sformatf("RHN_DCT_EN reads 0x%08h after the write in the first cycle", value));
  apb_read(RegDomainStatus, value);
  if (value != 0) fail($sformatf("RHN_DOMAIN_STATUS reads 0x%08h after reset", value));
  apb_read(RegDomainMember, value);
  if (value[15:0] != 16'hffff) fail($sformatf("RHN_DOMAIN_MEMBER reads 0x%08h after reset", value));
  apb_read(RegDmtEn, value);
  if (value != (AxiVariant ? 0 : ResetTransferEnable))
    fail($sformatf("RHN_DMT_EN reads 0x%08h after reset", value));
  begin
    longint start = cycle;
    while (rx_credits[ChReq] == 0 && cycle - start < 2000) @(posedge clk);
    if (rx_credits[ChReq] == 0) fail("no RXREQ credit after reset");
  end

  // saturation again on lines of the earlier traffic, then idle
  for (int i = 0; i < 256; i++) env.lines.push_back(line_of(6000 + i * 13));
  for (int i = 0; i < 32; i++) env.io_lines.push_back(line_of(100000 + i));
  for (int node = 0; node < NumRequesters; node++) env.requester[node].max_outstanding = 16;
  env.snoop_random = 1;
  issue_percent = 60;
  traffic_on = 1;
  wait_cycles(3000);
  traffic_on = 0;
  wait_quiet();
  request_wait(3, ReqReadUnique, line_of(6000));
  expect_state(3, line_of(6000), CacheStUc);
endtask

// a victim BI of a line held by the exiting cluster, created while the walk runs and kept live past its end
task automatic test_exit_victim_bi();
  longint victim = line_of(int'(NumSets) + 1000);
  longint start;
  logic [31:0] status;
  bit victim_held = 0;
  set_config(AllRequesters, AllRequesters);
  for (int way = 0; way < 16; way++)
    request_wait(way == 1 || way == 7 ? 5 : way, ReqReadShared, line_of(way * int'(NumSets) + 1000));
  for (int i = 0; i < 8; i++) request_wait(5, ReqReadShared, line_of(7000 + i));
  wait_quiet();

  // cluster 5 holds back its answer to the BI of the victim line and answers every other snoop
  env.hold_snoop_responses = 1;
  domain_exit(5);
  request(0, ReqReadShared, line_of(16 * int'(NumSets) + 1000));
  start = cycle;
  while (cycle - start < 6000) begin
    @(posedge clk);
    for (int i = env.held_snoop_rsp.size() - 1; i >= 0; i--) begin
      rsp_flit_t flit = env.held_snoop_rsp[i];
      if (int'(flit.src_id) == 5 && env.requester[5].snoop_line.exists(int'(flit.txn_id)) &&
          env.requester[5].snoop_line[int'(flit.txn_id)] == victim) begin
        victim_held = 1;
        continue;
      end
      env.held_snoop_rsp.delete(i);
      env.send_rsp(flit);
    end
    // the walk of 1,024 sets takes about 2,048 cycles, so the status bit must outlast it only through the BI
    if ((cycle - start) % 200 == 0 && victim_held) begin
      apb_read(RegDomainStatus, status);
      if (!status[5]) begin
        fail("RHN_DOMAIN_STATUS bit 5 cleared while a victim BI still waited for cluster 5");
        break;
      end
    end
  end
  if (!victim_held) fail("no BI of the victim line reached cluster 5");
  apb_read(RegWalkStatus, status);
  if (int'(status[10:0]) != int'(NumSets)) fail($sformatf("the walk had read %0d sets after 6,000 cycles", status[10:0]));
  release_snoop_responses();
  wait_status_clear(RegDomainStatus, 32'h1 << 5, 2000, start);
  wait_quiet();
  void'(rhn_dpi_domain_exit_done(5));
  expect_state(5, victim, CacheStI);
  expect_state(5, line_of(7 * int'(NumSets) + 1000), CacheStI);
  for (int i = 0; i < 8; i++) expect_state(5, line_of(7000 + i), CacheStI);
  domain_join(5);
  request_wait(5, ReqReadShared, victim);
endtask

// the throughput load at saturation, with tracker occupancy read from RHN_STATUS.LIVE
task automatic test_throughput_saturation();
  real rate;
  longint done;
  longint retries;
  longint requests;
  longint live_sum = 0;
  int polls = 0;
  mix_load(0, 4096);
  traffic_on = 1;
  wait_cycles(3000);
  rhn_tb_probe_pkg::clear();
  fork
    measure_window(10000, rate, done, retries, requests);
    begin
      longint start = cycle;
      while (cycle - start < 9950) begin
        logic [31:0] status;
        apb_read(RegStatus, status);
        live_sum += status[14:8];
        polls++;
      end
    end
  join
  rhn_tb_probe_pkg::report();
  traffic_on = 0;
  $display("tb: sustained throughput %0.3f at saturation, target 0.45; mean tracker occupancy %0.1f of 60 entries",
           rate, real'(live_sum) / real'(polls));
  if (rate < 0.45) fail($sformatf("sustained throughput %0.3f is below the target of 0.45", rate));
  if (retries == 0) fail("the load did not saturate the tracker, so no RetryAck was sent");
  wait_quiet();
endtask

// RHN_DCT_EN and RHN_DMT_EN written under traffic with no request held back
task automatic watch_pops();
  while (monitor_on) begin
    @(posedge clk);
    if (rxreq_crd && rn_link_up_out && rn_link_up_in) begin
      if ($time == last_write_time + 20) pops_old_value++;
      else if ($time == last_write_time + 30) pops_new_value++;
    end
  end
endtask

// the write takes effect at the end of its access cycle, and a request's credit comes back in the second cycle
// after its acceptance, so the model is told of the write just after the second edge that follows
task automatic write_transfer_enable(bit dmt, int unsigned value);
  apb_write(dmt ? RegDmtEn : RegDctEn, value);
  last_write_time = $time;
  repeat (2) @(posedge clk);
  #1;
  if (dmt) csr_dmt = value;
  else csr_dct = value;
  rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), int'(csr_quiesce));
endtask

task automatic test_config_toggle_under_traffic();
  int writes = 0;
  for (int i = 0; i < 192; i++) env.lines.push_back(line_of(7100 + i * 5));
  for (int i = 0; i < 32; i++) env.io_lines.push_back(line_of(100000 + i));
  depth[ChSnp] = 4;
  credit_percent[ChSnp] = 60;
  env.snoop_random = 1;
  set_config(AllRequesters, AllRequesters);
  monitor_on = 1;
  last_write_time = 0;
  fork
    watch_pops();
  join_none
  issue_percent = 25;
  traffic_on = 1;
  wait_cycles(1500);
  for (int step = 0; step < 400; step++) begin
    int unsigned flip = env.rng.next() & AllRequesters;
    bit dmt = env.rng.chance(50);
    write_transfer_enable(dmt, (dmt ? csr_dmt : csr_dct) ^ flip);
    writes++;
    wait_cycles(env.rng.range(0, 40));
  end
  traffic_on = 0;
  wait_quiet();
  monitor_on = 0;
  depth[ChSnp] = MaxHeld;
  credit_percent[ChSnp] = 100;
  $display("tb: %0d enable writes, %0d requests accepted in the cycle a write took effect, %0d in the cycle after",
           writes, pops_old_value, pops_new_value);
  if (pops_old_value < 10 || pops_new_value < 10) fail("too few requests accepted next to a configuration write");
endtask

// walk changes merged into a draining walk and queued behind a running one, and a refused way disable
task automatic test_walk_changes();
  logic [31:0] value;
  bit error;
  longint taken;
  set_config(AllRequesters, AllRequesters);
  for (int i = 0; i < 12; i++) begin
    request_wait(3, ReqReadShared, line_of(7400 + i));
    request_wait(4, i % 2 ? ReqReadUnique : ReqReadShared, line_of(7420 + i));
    request_wait(8, ReqReadShared, line_of(i * int'(NumSets) + 600));
  end
  apb_write(RegIrqEn, 32'h1 << IrqReconfDone);

  // a slow read keeps the drain of the first exit open while a way disable joins it
  slow_memory(900, 950);
  last_sn_read_txn = -1;
  request(10, ReqReadShared, line_of(7450));
  while (last_sn_read_txn < 0) @(posedge clk);
  domain_exit(3);
  wait_cycles(100);
  set_way_disable(32'h0000_0002);
  apb_read(RegStatus, value);
  if (!value[StatusWalkBusy]) fail("RHN_STATUS.WALK_BUSY clear during the drain");
  if (value[StatusWalkQueued]) fail("a way disable written during the drain was queued instead of merged");
  apb_read(RegWayStatus, value);
  if (value != 32'h2) fail($sformatf("RHN_SF_WAY_STATUS reads 0x%08h during the drain", value));
  slow_memory(80, 160);

  // all 16 ways disabled would leave the filter without a way
  apb_write_response(RegWayDisable, 32'hffff, error);
  if (!error) fail("a write disabling all 16 ways was not refused");
  apb_read(RegWayDisable, value);
  if (value != 32'h2) fail($sformatf("RHN_SF_WAY_DISABLE reads 0x%08h after the refused write", value));
  apb_read(RegErrStatus, value);
  if (value != 0) fail("the refused APB write was logged as an error");
  apb_read(RegErrInfo, value);
  if (value != 0) fail($sformatf("RHN_ERR_INFO reads 0x%08h with the log empty", value));

  // once the walk reads sets, a second exit waits for the next walk
  do begin
    wait_cycles(20);
    apb_read(RegWalkStatus, value);
  end while (value[10:0] == 0);
  domain_exit(4);
  wait_cycles(2);
  apb_read(RegStatus, value);
  if (!value[StatusWalkQueued]) fail("RHN_STATUS.WALK_QUEUED clear after an exit written during a walk");
  apb_read(RegIrqStatus, value);
  if (value[IrqReconfDone]) fail("RHN_IRQ_STATUS.RECONF_DONE set before any walk ended");

  // the first walk ends with cluster 3 and way 1, the queued one with cluster 4
  wait_status_clear(RegDomainStatus, 32'h1 << 3, 40000, taken);
  apb_read(RegWayStatus, value);
  if (value != 0) fail($sformatf("RHN_SF_WAY_STATUS reads 0x%08h after the first walk", value));
  apb_read(RegDomainStatus, value);
  if (!value[4]) fail("the exit of cluster 4 ended with the walk it was queued behind");
  wait_cycles(2);
  apb_read(RegIrqStatus, value);
  if (!value[IrqReconfDone] || !irq) fail("RECONF_DONE or irq_o not set after the first walk");
  apb_write(RegIrqStatus, 32'h1 << IrqReconfDone);
  wait_cycles(2);
  apb_read(RegIrqStatus, value);
  if (value[IrqReconfDone]) fail("RECONF_DONE did not clear on a write of 1");
  wait_status_clear(RegDomainStatus, 32'h1 << 4, 40000, taken);
  wait_cycles(2);
  apb_read(RegIrqStatus, value);
  if (!value[IrqReconfDone]) fail("RECONF_DONE not set after the queued walk");
  apb_write(RegIrqStatus, 32'h1 << IrqReconfDone);
  apb_write(RegIrqEn, 0);
  wait_quiet();
  void'(rhn_dpi_domain_exit_done(3));
  void'(rhn_dpi_domain_exit_done(4));
  rhn_dpi_way_disable_done(32'h2);
  for (int i = 0; i < 12; i++) begin
    expect_state(3, line_of(7400 + i), CacheStI);
    expect_state(4, line_of(7420 + i), CacheStI);
  end
  domain_join(3);
  domain_join(4);
  set_way_disable(0);
  request_wait(3, ReqReadShared, line_of(7400));
  request_wait(4, ReqReadUnique, line_of(7420));
endtask

// two errors in one cycle, of which the log keeps one whole and sets OVERFLOW
task automatic test_errors_same_cycle();
  logic [31:0] status;
  logic [31:0] info;
  set_config(AllRequesters, AllRequesters);
  request_wait(1, ReqReadShared, line_of(7500));
  wait_quiet();
  for (int round = 0; round < 3; round++) begin
    rsp_flit_t rsp = '0;
    dat_flit_t dat = '0;
    rsp.tgt_id = HomeNodeId;
    rsp.src_id = node_id_t'(3 + round);
    rsp.txn_id = txn_id_t'(NumEntries - 1 - round);
    rsp.opcode = RspCompAck;
    dat.tgt_id = HomeNodeId;
    dat.src_id = node_id_t'(9 + round);
    dat.txn_id = txn_id_t'(NumEntries - 10 - round);
    dat.opcode = DatCopyBackWrData;
    dat.be = '1;
    env.inject_rsp.push_back(rsp);
    env.inject_dat.push_back(dat);
    wait_cycles(6);
    apb_read(RegErrStatus, status);
    apb_read(RegErrInfo, info);
    if (!status[0]) fail("two errors in one cycle: no error logged");
    if (!status[1]) fail("two errors in one cycle: OVERFLOW clear");
    if (int'(status[7:4]) == 5) begin
      if (int'(info[6:0]) != 3 + round || int'(info[15:8]) != int'(NumEntries) - 1 - round ||
          int'(info[21:16]) != int'(NumEntries) - 1 - round)
        fail($sformatf("code 5 logged with the details of another error: 0x%08h", info));
    end else if (int'(status[7:4]) == 6) begin
      if (int'(info[6:0]) != 9 + round || int'(info[15:8]) != int'(NumEntries) - 10 - round ||
          int'(info[21:16]) != int'(NumEntries) - 10 - round)
        fail($sformatf("code 6 logged with the details of another error: 0x%08h", info));
    end else begin
      fail($sformatf("two errors in one cycle logged code %0d", status[7:4]));
    end
    apb_write(RegErrStatus, 32'h3);
    apb_read(RegErrStatus, status);
    if (status != 0) fail($sformatf("RHN_ERR_STATUS reads 0x%08h after the clear", status));
    apb_read(RegErrInfo, info);
    if (info != 0) fail($sformatf("RHN_ERR_INFO reads 0x%08h after the clear", info));
  end
endtask

// two allocating misses per bank at once with the victim BIs slowed, so the reserve runs empty
task automatic test_victim_burst();
  int victims;
  set_config(AllRequesters, AllRequesters);
  slow_memory(10, 20);
  for (int set = 0; set < 8; set++)
    for (int way = 0; way < 16; way++) request_wait(way, ReqReadShared, line_of(way * int'(NumSets) + 800 + set));
  wait_quiet();
  slow_memory(80, 160);
  for (int round = 0; round < 3; round++) begin
    victims = rhn_dpi_path_count(PathVictimBi);
    env.hold_snoop_responses = round != 2;
    for (int set = 0; set < 8; set++) request(set, ReqReadShared, line_of((16 + round) * int'(NumSets) + 800 + set));
    if (round == 2)
      for (int set = 0; set < 8; set++)
        request(8 + set, ReqReadShared, line_of((19 + round) * int'(NumSets) + 800 + set));
    wait_cycles(300);
    release_snoop_responses();
    wait_quiet();
    if (rhn_dpi_path_count(PathVictimBi) - victims < (round == 2 ? 16 : 8))
      fail($sformatf("round %0d: %0d victim BIs for misses in full sets", round, rhn_dpi_path_count(PathVictimBi) - victims));
  end
endtask

// accesses waiting in the memory port behind a slow write to their line
task automatic test_mem_order_waiters();
  longint x = line_of(7600);
  longint y = line_of(7601);
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < 2; round++) begin
    set_config(AllRequesters, round ? 0 : AllRequesters);
    request_wait(1, ReqReadUnique, x);
    store_random(1, x);
    request_wait(2, ReqReadUnique, y);
    store_random(2, y);
    env.sub.slow_write_line = x;
    env.sub.slow_write_delay = 1500;
    request(1, ReqWriteBackFull, x);
    request(2, ReqWriteBackFull, y);
    wait_cycles(30);
    request(17, ReqWriteNoSnpFull, x, 0, env.rng.line(), AllBytes);
    request(18, ReqWriteNoSnpPtl, x, 0, env.rng.line(), 64'h0f0f_0000_ffff_0001);
    request(16, ReqReadNoSnp, x);
    request(19, ReqReadOnce, x);
    request(3, ReqReadShared, x);
    request(4, ReqReadShared, y);
    wait_cycles(400);
    if (!env.requester[16].busy[x] || !env.requester[3].busy[x]) fail("a read of X completed before the slow write");
    wait_quiet();
    env.sub.slow_write_line = -1;
    env.sub.slow_write_delay = 0;
    request_wait(5, ReqReadUnique, x);
    request_wait(6, ReqReadUnique, y);
    request_wait(5, ReqEvict, x);
    request_wait(6, ReqEvict, y);
  end

  // an Evict retires once its directory update is written, a few cycles after its Comp
  begin
    logic [31:0] status;
    longint start = cycle;
    do apb_read(RegStatus, status); while (!status[StatusIdle] && cycle - start < 200);
    if (!status[StatusIdle]) fail($sformatf("RHN_STATUS 0x%08h 200 cycles after the last Evict", status));
  end
endtask

// two or three allocating misses to one set in consecutive cycles, with 0 to 15 ways already valid
task automatic test_alloc_same_way_back_to_back();
  set_config(AllRequesters, AllRequesters);
  for (int filled = 0; filled < 16; filled++) begin
    int set = 900 + filled;
    int misses = filled % 2 ? 3 : 2;
    slow_memory(10, 20);
    for (int way = 0; way < filled; way++) request_wait(way, ReqReadShared, line_of(way * int'(NumSets) + set));
    wait_quiet();
    slow_memory(80, 160);
    for (int k = 0; k < misses; k++) request(k, ReqReadShared, line_of((16 + k) * int'(NumSets) + set));
    wait_quiet();

    // each new line must still be listed, so a ReadUnique snoops its reader
    for (int k = 0; k < misses; k++) begin
      longint la = line_of((16 + k) * int'(NumSets) + set);
      request_wait(8 + k, ReqReadUnique, la);
      expect_state(k, la, CacheStI);
      expect_state(8 + k, la, CacheStUc);
    end
  end
endtask
