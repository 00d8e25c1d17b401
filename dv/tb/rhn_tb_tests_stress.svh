// lane 1 flits seen at the port, and the count at each retried request's credit return
bit depth_monitor_on;
longint lane1_flits_seen;
longint lane1_at_credit[int];
bit retry_before_credit[int];
req_flit_t requests_in_buffer[$];
int retry_depth_max;
longint retry_depth_count[5];
longint retry_matched;

// configuration writes under traffic
semaphore apb_lock = new(1);
bit config_writes_on;
time last_enable_write;
longint enable_writes;
longint credits_old_value;
longint credits_new_value;
int exits_done;

function automatic int request_key(int node, int txn);
  return node * 256 + txn;
endfunction

// the credit of every request flit after the initial eight names the oldest flit still in the buffer
task automatic watch_retry_depth();
  while (depth_monitor_on) begin
    @(posedge clk);
    if (!(rn_link_up_out && rn_link_up_in)) continue;
    if (txrsp_valid[1]) begin
      rsp_flit_t flit = txrsp_flit[1];
      int key = request_key(int'(flit.tgt_id), int'(flit.txn_id));
      if (flit.opcode == RspRetryAck) begin
        if (lane1_at_credit.exists(key)) begin
          int others = int'(lane1_flits_seen - lane1_at_credit[key]);
          lane1_at_credit.delete(key);
          retry_matched++;
          if (others > retry_depth_max) retry_depth_max = others;
          retry_depth_count[others > 4 ? 4 : others]++;
        end else begin
          // a RetryAck can leave in the cycle of its credit return or before it, with no other flit between
          retry_before_credit[key] = 1;
          retry_matched++;
          retry_depth_count[0]++;
        end
      end
      lane1_flits_seen++;
    end
    if (rxreq_valid) begin
      int key = request_key(int'(rxreq_flit.src_id), int'(rxreq_flit.txn_id));
      lane1_at_credit.delete(key);
      requests_in_buffer.push_back(rxreq_flit);
    end
    if (rxreq_crd) begin
      if (requests_in_buffer.size() == 0) begin
        fail("RXREQ credit returned with no request in the buffer");
      end else begin
        req_flit_t flit = requests_in_buffer.pop_front();
        int key = request_key(int'(flit.src_id), int'(flit.txn_id));
        if (retry_before_credit.exists(key)) retry_before_credit.delete(key);
        else if (flit.allow_retry) lane1_at_credit[key] = lane1_flits_seen;
      end
    end
  end
endtask

// lane 1 stops in bursts, either by withholding credits or by leaving its flits unconsumed
task automatic stall_lane1(longint length, output int stalls);
  longint stop = cycle + length;
  stalls = 0;
  while (cycle < stop) begin
    wait_cycles(env.rng.range(10, 150));
    if (env.rng.chance(50)) consume_percent[ChRsp1] = 0;
    else credit_percent[ChRsp1] = 0;
    wait_cycles(env.rng.range(5, 100));
    consume_percent[ChRsp1] = 100;
    credit_percent[ChRsp1] = 100;
    stalls++;
  end
endtask

task automatic test_retry_lane1_backpressure();
  int stalls;
  int waited = 0;
  longint retries = retry_seen;
  for (int i = 0; i < 1024; i++) env.lines.push_back(line_of(3000 + i * 13));
  for (int i = 0; i < 64; i++) env.io_lines.push_back(line_of(110000 + i));
  for (int node = 0; node < NumRequesters; node++) env.requester[node].max_outstanding = 24;
  env.snoop_random = 1;
  slow_memory(150, 250);
  depth[ChRsp1] = env.rng.range(1, 8);
  set_config(AllRequesters, AllRequesters);

  // the initial credits must have passed before the monitor counts credits as requests
  while (rxreq_initial > 0 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (rxreq_initial > 0) fail("the initial RXREQ credits were not all given");
  depth_monitor_on = 1;
  fork
    watch_retry_depth();
  join_none

  issue_percent = 60;
  traffic_on = 1;
  wait_cycles(1500);
  stall_lane1(16000, stalls);
  traffic_on = 0;
  wait_quiet();
  depth_monitor_on = 0;
  wait_cycles(2);
  depth[ChRsp1] = MaxHeld;
  slow_memory(80, 160);

  $display("tb: %0d lane 1 stalls, %0d RetryAcks, %0d matched to their requests", stalls, retry_seen - retries,
           retry_matched);
  $display("tb: largest number of other lane 1 flits between a credit return and its RetryAck %0d", retry_depth_max);
  $display("tb: RetryAcks behind 0, 1, 2, 3 and more other lane 1 flits: %0d %0d %0d %0d %0d", retry_depth_count[0],
           retry_depth_count[1], retry_depth_count[2], retry_depth_count[3], retry_depth_count[4]);
  if (retry_matched < 200) fail("fewer than 200 RetryAcks were matched to their requests");
  if (retry_depth_max <= 1) fail("no RetryAck waited behind more than one other lane 1 flit");
endtask

// AXI write data taken ahead of its address, with writes and reads on a few lines
task automatic test_axi_wdata_first();
`ifdef RHN_AXI
  for (int i = 0; i < 64; i++) env.lines.push_back(line_of(9000 + i * 3));
  for (int i = 0; i < 32; i++) env.io_lines.push_back(line_of(120000 + i));
  env.snoop_random = 1;
  set_config(AllRequesters, 0);
  env.axi.wdata_first = 1;
  env.axi.aw_ready_percent = 25;
  env.axi.w_ready_percent = 80;

  // writes back dirty lines, so most memory writes carry data that a later read must see
  issue_percent = 25;
  traffic_on = 1;
  wait_cycles(15000);
  traffic_on = 0;
  wait_quiet();
  $display("tb: %0d AXI writes, %0d W beats taken before AWREADY", env.axi.writes_done, env.axi.early_beats);
  if (env.axi.early_beats < 100) fail("fewer than 100 W beats were taken before AWREADY");
`else
  fail("axi_wdata_first needs the axi variant");
`endif
endtask

// the write takes effect at the end of its access cycle and a request's credit returns two cycles after its
// acceptance, so the model hears of the write just after the second edge that follows
task automatic write_enable_live(bit dmt, int unsigned value);
  apb_lock.get(1);
  apb_write(dmt ? RegDmtEn : RegDctEn, value);
  last_enable_write = $time;
  repeat (2) @(posedge clk);
  #1;
  if (dmt) csr_dmt = value;
  else csr_dct = value;
  rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), int'(csr_quiesce));
  apb_lock.put(1);
  enable_writes++;
endtask

task automatic poll_clear(logic [11:0] addr, logic [31:0] bits, int limit, output longint taken);
  logic [31:0] value;
  longint start = cycle;
  do begin
    apb_lock.get(1);
    apb_read(addr, value);
    apb_lock.put(1);
    wait_cycles(env.rng.range(0, 20));
    if (cycle - start > limit) begin
      fail($sformatf("status 0x%03h bits 0x%08h still set after %0d cycles", addr, value & bits, limit));
      break;
    end
  end while ((value & bits) != 0);
  taken = cycle - start;
endtask

task automatic watch_enable_credits();
  while (config_writes_on) begin
    @(posedge clk);
    if (rxreq_crd && rn_link_up_out && rn_link_up_in) begin
      if ($time == last_enable_write + 20) credits_old_value++;
      else if ($time == last_enable_write + 30) credits_new_value++;
    end
  end
endtask

// a cluster is stopped before its exit, because its own membership is the only snapshot field the exit changes,
// and the other requesters run on
task automatic exit_and_rejoin(int cluster);
  int saved = env.requester[cluster].max_outstanding;
  longint start = cycle;
  longint taken;
  env.requester[cluster].max_outstanding = 0;
  while (!env.requester[cluster].idle()) begin
    @(posedge clk);
    if (cycle - start > 20000) begin
      fail($sformatf("cluster %0d did not go idle before its exit", cluster));
      return;
    end
  end
  apb_lock.get(1);
  apb_write(RegDomainExit, 32'h1 << cluster);
  rhn_dpi_domain_exit(cluster);
  apb_lock.put(1);
  poll_clear(RegDomainStatus, 32'h1 << cluster, 60000, taken);
  void'(rhn_dpi_domain_exit_done(cluster));
  apb_lock.get(1);
  apb_write(RegDomainMember, 32'h1 << cluster);
  rhn_dpi_domain_join(cluster);
  apb_lock.put(1);
  env.requester[cluster].max_outstanding = saved;
  exits_done++;
  $display("tb: cluster %0d left the domain under traffic in %0d cycles and joined again", cluster, taken);
endtask

// enable writes and domain exits at random times while the random traffic runs, with no request held back
task automatic random_config_writes(longint duration);
  longint stop = cycle + duration;
  config_writes_on = 1;
  fork
    watch_enable_credits();
  join_none
  fork
    while (cycle < stop) begin
      int unsigned flip = env.rng.next() & AllRequesters;
      bit dmt = env.rng.chance(50);
      wait_cycles(env.rng.range(0, 80));
      write_enable_live(dmt, (dmt ? csr_dmt : csr_dct) ^ flip);
    end
    while (cycle < stop) begin
      wait_cycles(env.rng.range(500, 3000));
      if (cycle < stop) exit_and_rejoin(env.rng.range(0, NumClusters - 1));
    end
  join
  config_writes_on = 0;
  $display("tb: %0d enable writes, %0d requests accepted in the cycle a write took effect, %0d in the cycle after",
           enable_writes, credits_old_value, credits_new_value);
  if (credits_old_value < 5 || credits_new_value < 5) fail("too few requests accepted next to an enable write");
  if (exits_done == 0) fail("no domain exit ran under traffic");
endtask
