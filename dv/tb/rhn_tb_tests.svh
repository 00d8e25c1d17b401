localparam int unsigned AllRequesters = 32'h000f_ffff;

task automatic test_smoke();
  longint la = line_of(1);
  int direct = rhn_dpi_path_count(memory_path(PathDirect));
  int writeback = rhn_dpi_path_count(PathWriteBack);
  set_config(AllRequesters, AllRequesters);
  request_wait(0, ReqReadUnique, la);
  expect_state(0, la, CacheStUc);
  store_random(0, la);
  request_wait(0, ReqWriteBackFull, la);
  expect_state(0, la, CacheStI);
  wait_quiet();
  expect_path(memory_path(PathDirect), direct, 1, "ReadUnique from memory");
  expect_path(PathWriteBack, writeback, 1, "WriteBackFull");
endtask

// every read of the grant table that is served from memory through the home
task automatic test_read_home();
  longint la = line_of(2);
  longint io_line = line_of(3);
  int home = rhn_dpi_path_count(PathHome);
  set_config(AllRequesters, 0);
  request_wait(0, ReqReadShared, la);
  expect_state(0, la, CacheStSc);
  request_wait(1, ReqReadClean, la);
  request_wait(2, ReqReadNotSharedDirty, la);
  request_wait(16, ReqReadOnce, la);
  request_wait(17, ReqReadOnce, la, 2);
  request_wait(18, ReqReadNoSnp, io_line);
  request_wait(18, ReqReadNoSnp, io_line, 3);
  request_wait(3, ReqReadUnique, line_of(4));
  expect_state(3, line_of(4), CacheStUc);
  wait_quiet();
  expect_path(PathHome, home, 8, "home CompData reads");
endtask

// S(G) through the home: RespSepData after the snoops, DataSepResp with the memory data
task automatic test_read_sep();
  longint la = line_of(5);
  int sep = rhn_dpi_path_count(PathSepHome);
  set_config(AllRequesters, 0);
  request_wait(1, ReqReadShared, la);
  request_wait(2, ReqReadShared, la);
  request_wait(3, ReqReadUnique, la);
  expect_state(1, la, CacheStI);
  expect_state(2, la, CacheStI);
  expect_state(3, la, CacheStUc);
  request_wait(4, ReqReadShared, line_of(6));
  request_wait(19, ReqReadOnceCleanInvalid, line_of(6));
  request_wait(5, ReqReadShared, line_of(6));
  request_wait(18, ReqReadOnceMakeInvalid, line_of(6), 2);
  request_wait(6, ReqReadShared, line_of(7));
  request_wait(7, ReqReadPreferUnique, line_of(7));
  wait_quiet();
  expect_path(PathSepHome, sep, 4, "separate response and data from the home");
endtask

task automatic test_read_dmt();
  longint la = line_of(8);
  int direct = rhn_dpi_path_count(PathDirect);
  set_config(AllRequesters, AllRequesters);
  request_wait(0, ReqReadShared, la);
  request_wait(1, ReqReadClean, la);
  request_wait(16, ReqReadOnce, la, 2);
  request_wait(17, ReqReadNoSnp, line_of(9), 2);
  request_wait(17, ReqReadNoSnp, line_of(9));
  request_wait(2, ReqReadUnique, line_of(10));
  wait_quiet();
  expect_path(PathDirect, direct, 6, "direct CompData reads");
endtask

task automatic test_read_dmt_sep();
  longint la = line_of(11);
  int sep = rhn_dpi_path_count(PathSepDirect);
  set_config(AllRequesters, AllRequesters);
  request_wait(1, ReqReadShared, la);
  request_wait(2, ReqReadClean, la);
  request_wait(3, ReqReadUnique, la);
  request_wait(4, ReqReadShared, la);
  request_wait(16, ReqReadOnceCleanInvalid, la, 2);
  wait_quiet();
  expect_path(PathSepDirect, sep, 2, "ReadNoSnpSep reads");
endtask

// forwarding snoops and their four outcomes
task automatic test_forward();
  int fwd = rhn_dpi_path_count(PathForward);
  int fail_mem = rhn_dpi_path_count(PathForwardFail);
  int fail_data = rhn_dpi_path_count(PathForwardFailData);
  int dropped = rhn_dpi_path_count(PathWriteBackDropped);
  set_config(AllRequesters, AllRequesters);

  // shared read from a dirty holder
  request_wait(1, ReqReadUnique, line_of(12));
  store_random(1, line_of(12));
  request_wait(2, ReqReadShared, line_of(12));
  expect_state(1, line_of(12), CacheStSd);
  expect_state(2, line_of(12), CacheStSc);

  // unique read from a clean holder, then from a dirty one
  request_wait(3, ReqReadUnique, line_of(13));
  request_wait(4, ReqReadUnique, line_of(13));
  expect_state(3, line_of(13), CacheStI);
  expect_state(4, line_of(13), CacheStUc);
  store_random(4, line_of(13));
  request_wait(5, ReqReadUnique, line_of(13));
  expect_state(5, line_of(13), CacheStUd);

  // ReadOnce from a dirty holder
  request_wait(16, ReqReadOnce, line_of(13), 2);
  expect_state(5, line_of(13), CacheStUd);

  // the holder dropped its clean copy
  request_wait(6, ReqReadUnique, line_of(14));
  env.requester[6].silent_drop(line_of(14));
  request_wait(7, ReqReadShared, line_of(14));

  // the snoop crosses the holder's WriteBackFull
  request_wait(8, ReqReadUnique, line_of(15));
  store_random(8, line_of(15));
  request(9, ReqReadShared, line_of(15));
  wait_cycles(1);
  request(8, ReqWriteBackFull, line_of(15));
  wait_quiet();
  expect_state(9, line_of(15), CacheStSc);

  expect_path(PathForward, fwd, 4, "forwarded reads");
  expect_path(PathForwardFail, fail_mem, 1, "forward to a dropped copy");
  expect_path(PathForwardFailData, fail_data, 1, "forward answered from the writeback buffer");
  expect_path(PathWriteBackDropped, dropped, 1, "writeback after the crossing snoop");
endtask

// data snoops with DCT off, including a partial answer merged with memory
task automatic test_snoop_data();
  int data = rhn_dpi_path_count(PathSnoopData);
  int memory = rhn_dpi_path_count(PathSnoopMemory);
  int partial = rhn_dpi_path_count(PathSnoopPartial);
  set_config(0, AllRequesters);

  request_wait(1, ReqReadUnique, line_of(16));
  store_random(1, line_of(16));
  request_wait(2, ReqReadShared, line_of(16));
  expect_state(1, line_of(16), CacheStSc);

  request_wait(3, ReqReadUnique, line_of(17));
  request_wait(4, ReqReadNotSharedDirty, line_of(17));
  expect_state(4, line_of(17), CacheStSc);

  request_wait(5, ReqReadUnique, line_of(18));
  store_random(5, line_of(18));
  request(6, ReqReadClean, line_of(18));
  wait_cycles(1);
  request(5, ReqWriteBackPtl, line_of(18));
  wait_quiet();

  // unique read of a shared-dirty line with clean others
  request_wait(7, ReqReadUnique, line_of(19));
  store_random(7, line_of(19));
  set_config(AllRequesters, AllRequesters);
  request_wait(8, ReqReadShared, line_of(19));
  request_wait(9, ReqReadShared, line_of(19));
  request_wait(10, ReqReadUnique, line_of(19));
  expect_state(7, line_of(19), CacheStI);
  expect_state(8, line_of(19), CacheStI);
  expect_state(10, line_of(19), CacheStUc);
  wait_quiet();

  expect_path(PathSnoopData, data, 2, "data snoop answered with data");
  expect_path(PathSnoopMemory, memory, 1, "data snoop answered without data");
  expect_path(PathSnoopPartial, partial, 1, "partial snoop data merged");
endtask

task automatic test_make_read_unique();
  longint la = line_of(20);
  int mru = rhn_dpi_path_count(PathMakeReadUnique);
  set_config(AllRequesters, AllRequesters);
  request_wait(1, ReqReadShared, la);
  request_wait(2, ReqReadShared, la);
  request_wait(1, ReqMakeReadUnique, la);
  expect_state(1, la, CacheStUc);
  expect_state(2, la, CacheStI);

  // from SD, the requester becomes UD
  request_wait(3, ReqReadUnique, line_of(21));
  store_random(3, line_of(21));
  request_wait(4, ReqReadShared, line_of(21));
  request_wait(3, ReqMakeReadUnique, line_of(21));
  expect_state(3, line_of(21), CacheStUd);

  // a racing ReadUnique takes the copy first, so the upgrade returns data
  request_wait(5, ReqReadShared, line_of(22));
  request_wait(6, ReqReadShared, line_of(22));
  request(7, ReqReadUnique, line_of(22));
  request(5, ReqMakeReadUnique, line_of(22));
  wait_quiet();
  expect_state(5, line_of(22), CacheStUc);
  expect_state(6, line_of(22), CacheStI);
  expect_state(7, line_of(22), CacheStI);
  expect_path(PathMakeReadUnique, mru, 2, "MakeReadUnique with the requester listed");
endtask

task automatic test_writes();
  int wb = rhn_dpi_path_count(PathWriteBack);
  int evict = rhn_dpi_path_count(PathEvict);
  int wu = rhn_dpi_path_count(PathWriteUnique);
  int wns = rhn_dpi_path_count(PathWriteNoSnp);
  set_config(AllRequesters, AllRequesters);

  request_wait(1, ReqReadUnique, line_of(24));
  store_random(1, line_of(24));
  request_wait(1, ReqWriteBackPtl, line_of(24));
  request_wait(2, ReqReadShared, line_of(24));
  request_wait(2, ReqEvict, line_of(24));

  // WriteUnique over a dirty holder and over clean sharers
  request_wait(3, ReqReadUnique, line_of(25));
  store_random(3, line_of(25));
  request_wait(16, ReqWriteUniquePtl, line_of(25), 0, env.rng.line(), 64'h0000_00ff_ff00_0f0f);
  request_wait(4, ReqReadShared, line_of(25));
  request_wait(5, ReqReadShared, line_of(25));
  request_wait(17, ReqWriteUniqueFull, line_of(25), 0, env.rng.line(), AllBytes);
  request_wait(6, ReqWriteUniquePtl, line_of(26), 0, env.rng.line(), 64'hf000_0000_0000_0001);
  request_wait(6, ReqReadShared, line_of(26));

  // a clean unique holder answers SnpCleanInvalid with SnpRespData_I, whose bytes are not dirty
  request_wait(7, ReqReadUnique, line_of(23));
  env.next_choice = 1;
  request_wait(18, ReqWriteUniquePtl, line_of(23), 0, env.rng.line(), 64'h0000_0000_00ff_0000);

  // WriteNoSnp to lines no cluster caches
  request_wait(18, ReqWriteNoSnpFull, line_of(27), 0, env.rng.line(), AllBytes);
  request_wait(19, ReqWriteNoSnpPtl, line_of(27), 0, env.rng.line(), 64'h8000_0000_0000_00f0);
  request_wait(18, ReqReadNoSnp, line_of(27));
  wait_quiet();
  expect_path(PathWriteBack, wb, 1, "WriteBackPtl");
  expect_path(PathEvict, evict, 1, "Evict");
  expect_path(PathWriteUnique, wu, 4, "WriteUnique");
  expect_path(PathWriteNoSnp, wns, 2, "WriteNoSnp");
endtask

task automatic test_cmo();
  int cs = rhn_dpi_path_count(PathCleanShared);
  int ci = rhn_dpi_path_count(PathCleanInvalid);
  int mi = rhn_dpi_path_count(PathMakeInvalid);
  set_config(AllRequesters, AllRequesters);

  request_wait(1, ReqReadUnique, line_of(28));
  store_random(1, line_of(28));
  request_wait(16, ReqCleanShared, line_of(28));
  expect_state(1, line_of(28), CacheStUc);
  request_wait(2, ReqReadShared, line_of(28));
  request_wait(2, ReqCleanShared, line_of(28));

  request_wait(3, ReqReadUnique, line_of(29));
  store_random(3, line_of(29));
  request_wait(4, ReqCleanInvalid, line_of(29));
  expect_state(3, line_of(29), CacheStI);

  request_wait(5, ReqReadShared, line_of(30));
  request_wait(6, ReqReadShared, line_of(30));
  request_wait(17, ReqCleanInvalid, line_of(30));

  // CleanShared on a shared-dirty line: the owner answers SnpRespData_SC_PD and is no longer a holder
  request_wait(10, ReqReadUnique, line_of(32));
  store_random(10, line_of(32));
  request_wait(11, ReqReadShared, line_of(32));
  expect_state(10, line_of(32), CacheStSd);
  request_wait(12, ReqCleanShared, line_of(32));
  expect_state(10, line_of(32), CacheStSc);
  request_wait(16, ReqReadOnce, line_of(32));
  request_wait(13, ReqReadUnique, line_of(32));

  // CleanShared on a unique dirty line answered SnpRespData_SC_PD, the second legal answer of UD
  request_wait(14, ReqReadUnique, line_of(33));
  store_random(14, line_of(33));
  env.next_choice = 1;
  request_wait(15, ReqCleanShared, line_of(33));
  expect_state(14, line_of(33), CacheStSc);
  request_wait(17, ReqReadOnce, line_of(33));
  request_wait(0, ReqReadUnique, line_of(33));

  request_wait(7, ReqReadUnique, line_of(31));
  store_random(7, line_of(31));
  request_wait(8, ReqMakeInvalid, line_of(31));
  expect_state(7, line_of(31), CacheStI);
  request_wait(9, ReqReadShared, line_of(31));
  wait_quiet();
  expect_path(PathCleanShared, cs, 4, "CleanShared");
  expect_path(PathCleanInvalid, ci, 2, "CleanInvalid");
  expect_path(PathMakeInvalid, mi, 1, "MakeInvalid");
endtask

// more requests than entries: RetryAck, PCrdGrant and fairness
task automatic test_retry();
  int index = 0;
  set_config(AllRequesters, AllRequesters);
  for (int node = 0; node < NumRequesters; node++) env.requester[node].max_outstanding = 12;
  for (int round = 0; round < 12; round++) begin
    for (int node = 0; node < NumRequesters; node++) begin
      longint la = line_of(1000 + index++);
      if (node < NumClusters) request(node, ReqReadShared, la);
      else request(node, ReqReadOnce, la);
    end
  end
  wait_quiet();
  if (retry_seen == 0) fail("no request was retried with 240 requests offered at once");
endtask

// quiesce holds new requests back until it clears
task automatic test_quiesce();
  logic [31:0] status;
  set_config(AllRequesters, AllRequesters);
  request_wait(0, ReqReadShared, line_of(40));
  hold_and_drain();
  apb_write(RegQuiesce, 1);
  csr_quiesce = 1;
  rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), 1);
  hold_requests = 0;
  wait_cycles(20);
  check_idle_status();
  request(1, ReqReadShared, line_of(41));
  request(16, ReqReadOnce, line_of(42));
  wait_cycles(200);
  if (retry_seen < 2) fail("requests under quiesce were not retried");
  if (!env.requester[1].busy[line_of(41)]) fail("a request completed under quiesce");
  hold_and_drain();
  apb_write(RegQuiesce, 0);
  csr_quiesce = 0;
  rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), 0);
  hold_requests = 0;
  wait_quiet();

  // quiesce set while grants are on their way: their resends are still accepted, and idle follows
  for (int node = 0; node < NumRequesters; node++) env.requester[node].max_outstanding = 8;
  for (int round = 0; round < 8; round++)
    for (int node = 0; node < NumRequesters; node++)
      request(node, node < NumClusters ? ReqReadShared : ReqReadOnce, line_of(600 + round * 32 + node));
  wait_cycles(180);
  apb_write(RegQuiesce, 1);
  csr_quiesce = 1;
  rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), 1);
  begin
    logic [31:0] status;
    int polls = 0;
    do begin
      wait_cycles(20);
      apb_read(RegStatus, status);
      polls++;
    end while (!status[StatusIdle] && polls < 200);
    if (!status[StatusIdle]) fail("the slice never reported idle under quiesce");
    if (status[StatusGrantPending]) fail("idle reported with a grant reservation outstanding");
  end
  apb_write(RegQuiesce, 0);
  csr_quiesce = 0;
  rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), 0);
  wait_quiet();
endtask

// a victim BI that snoops the exiting cluster while its walk runs, which the exit waits for
task automatic test_exit_victim();
  longint taken;
  set_config(AllRequesters, AllRequesters);
  for (int way = 0; way < 16; way++) request_wait(way % 3 == 1 ? 5 : way, ReqReadShared, set0_line(way));
  domain_exit(5);
  for (int index = 16; index < 22; index++) request(index < 21 ? index - 16 : 6, ReqReadShared, set0_line(index));
  wait_status_clear(RegDomainStatus, 32'h1 << 5, 40000, taken);
  wait_quiet();
  void'(rhn_dpi_domain_exit_done(5));
  for (int way = 1; way < 16; way += 3) expect_state(5, set0_line(way), CacheStI);
  domain_join(5);
  request_wait(5, ReqReadShared, set0_line(30));
endtask

// unloaded latency from the request flit to the memory read or the forwarding snoop
task automatic measure_latency(int node, req_op_e opcode, longint la, string what);
  longint latency;
  wait_quiet();
  wait_cycles(50);
  probe_start = 0;
  probe_end = 0;
  probe_armed = 1;
  request_wait(node, opcode, la);
  probe_armed = 0;
  latency = probe_end - 1 - probe_start;
  $display("tb: unloaded latency, %s: %0d cycles", what, latency);
  if (probe_start == 0 || probe_end == 0) fail($sformatf("latency of %s not measured", what));
  else if (latency > 8) fail($sformatf("unloaded latency of %s is %0d cycles, the target is 8", what, latency));
endtask

task automatic test_latency();
  set_config(AllRequesters, AllRequesters);
  measure_latency(0, ReqReadShared, line_of(50), "ReadShared to ReadNoSnp");
  request_wait(1, ReqReadUnique, line_of(51));
  store_random(1, line_of(51));
  measure_latency(2, ReqReadShared, line_of(51), "ReadShared to SnpSharedFwd");
  set_config(AllRequesters, 0);
  measure_latency(3, ReqReadUnique, line_of(52), "ReadUnique to home read");
endtask

// random traffic with backpressure on every channel and a warm-up from random memory contents
task automatic test_random();
  int lines;
  longint duration;
  if (!$value$plusargs("LINES=%d", lines)) lines = 256;
  if (!$value$plusargs("CYCLES=%d", duration)) duration = 20000;
  // random_small crowds its lines into 16 sets, so that most misses take a victim
  for (int i = 0; i < lines; i++)
    env.lines.push_back(test_name == "random_small" ? line_of(i % 16 + (i / 16 + 3) * int'(NumSets))
                                                    : line_of(2000 + i * 37));
  for (int i = 0; i < 32; i++) env.io_lines.push_back(line_of(100000 + i));
  for (int i = 0; i < NumTxChannels; i++) begin
    depth[i] = env.rng.range(2, MaxHeld);
    consume_percent[i] = env.rng.range(30, 100);
    credit_percent[i] = env.rng.range(40, 100);
  end
  depth[ChRsp1] = MaxHeld;
  consume_percent[ChRsp1] = 100;
  credit_percent[ChRsp1] = 100;
  send_percent = env.rng.range(50, 100);
  env.snoop_random = 1;
  env.sub.latency_min = 80;
  env.sub.latency_max = 160;
  set_config(env.rng.next() & AllRequesters, env.rng.next() & AllRequesters);

  // warm-up: fill the caches with clean and dirty lines
  issue_percent = 20;
  traffic_on = 1;
  wait_cycles(2000);

  // mixed traffic with configuration changes
  issue_percent = 10;
  if (test_name == "random_config") random_config_writes(duration);
  else
    for (longint elapsed = 0; elapsed < duration; elapsed += 500) begin
      wait_cycles(500);
      if (env.rng.chance(30)) set_config(env.rng.next() & AllRequesters, env.rng.next() & AllRequesters);
    end
  traffic_on = 0;
  wait_quiet();
endtask

function automatic int last_txn(int node);
  return (env.requester[node].next_txn + 255) & 255;
endfunction

// every error of the error table that a requester or the memory can cause
task automatic test_errors();
  int txn;
  int entry;
  set_config(AllRequesters, AllRequesters);
  apb_write(RegIrqEn, 32'h1);
  irq_enabled = 1;

  request_wait(16, ReqReadOnce, (longint'(300) << 3) | 5);
  if (env.requester[16].last_resp_err != int'(RespErrNderr)) fail("wrong-slice request not answered with NDERR");
  expect_error(1, 16, last_txn(16), env.requester[16].last_dbid, "request to another slice");

  request_wait(17, req_op_e'(6'h3e), line_of(301));
  if (env.requester[17].last_resp_err != int'(RespErrNderr)) fail("unsupported opcode not answered with NDERR");
  expect_error(2, 17, last_txn(17), env.requester[17].last_dbid, "unsupported opcode");

  request_wait(18, ReqReadShared, line_of(302));
  if (env.requester[18].last_resp_err != int'(RespErrNderr)) fail("allocating read from I/O not answered with NDERR");
  expect_error(3, 18, last_txn(18), env.requester[18].last_dbid, "allocating read from an I/O requester");

  wait_quiet();
  begin
    rsp_flit_t flit = '0;
    flit.tgt_id = HomeNodeId;
    flit.src_id = node_id_t'(3);
    flit.txn_id = txn_id_t'(NumEntries - 1);
    flit.opcode = RspCompAck;
    env.inject_rsp.push_back(flit);
  end
  expect_error(5, 3, int'(NumEntries) - 1, int'(NumEntries) - 1, "CompAck to a free entry");
  begin
    rsp_flit_t flit = '0;
    flit.tgt_id = HomeNodeId;
    flit.src_id = node_id_t'(4);
    flit.txn_id = 8'd200;
    flit.opcode = RspSnpResp;
    env.inject_rsp.push_back(flit);
  end
  expect_error(5, 4, 200, 200 & 63, "response with a TxnID beyond the tracker");
  begin
    dat_flit_t flit = '0;
    flit.tgt_id = HomeNodeId;
    flit.src_id = node_id_t'(5);
    flit.txn_id = txn_id_t'(NumEntries - 2);
    flit.opcode = DatCopyBackWrData;
    flit.be = '1;
    env.inject_dat.push_back(flit);
  end
  expect_error(6, 5, int'(NumEntries) - 2, int'(NumEntries) - 2, "data to a free entry");

  env.requester[19].issue_unreserved(ReqReadOnce, line_of(303));
  txn = last_txn(19);
  wait_quiet();
  if (env.requester[19].last_resp_err != int'(RespErrNderr)) fail("resend without a reservation not answered with NDERR");
  expect_error(12, 19, txn, env.requester[19].last_dbid, "resend without a reservation");

  env.sub.fail_writes = 1;
  request_wait(1, ReqReadUnique, line_of(304));
  store_random(1, line_of(304));
  request_wait(1, ReqWriteBackFull, line_of(304));
  wait_quiet();
  expect_error(10, int'(MemoryNodeId), -1, -1, "memory write error");

  set_config(AllRequesters, AllRequesters & ~(32'h1 << 2));
  env.sub.fail_reads = 1;
  request_wait(2, ReqReadShared, line_of(305));
  if (env.requester[2].last_resp_err != int'(RespErrDerr)) fail("home read error not passed on as DERR");
  // on axi the log names the requester and the read slot
  if (AxiVariant)
    expect_error(9, 2, env.requester[2].last_txn, env.axi.last_read_error_id, "memory read error");
  else
    expect_error(9, int'(MemoryNodeId), env.requester[2].last_dbid, env.requester[2].last_dbid, "memory read error");
  request_wait(2, ReqEvict, line_of(305));

  // a DMT read whose ReadReceipt carries an error, with DERR data from the subordinate
  set_config(AllRequesters, AllRequesters);
  if (!AxiVariant) begin
    env.sub.fail_receipts = 1;
    last_sn_read_txn = -1;
    request_wait(16, ReqReadOnce, line_of(309));
    if (env.requester[16].last_resp_err != int'(RespErrDerr)) fail("DMT read error not seen by the requester");
    expect_error(9, int'(SubordinateNodeId), last_sn_read_txn, last_sn_read_txn, "DMT read error");
  end

  // a snoop response from a cluster that was not snooped, for a live entry
  set_config(AllRequesters, AllRequesters);
  live_read_entry(6, ReqReadShared, line_of(306), entry);
  begin
    rsp_flit_t flit = '0;
    flit.tgt_id = HomeNodeId;
    flit.src_id = node_id_t'(15);
    flit.txn_id = txn_id_t'(entry);
    flit.opcode = RspSnpResp;
    env.inject_rsp.push_back(flit);
  end
  release_live_read(6);
  wait_quiet();
  expect_error(7, 15, entry, entry, "snoop response from a cluster not snooped");

  // write data for a live read entry that gave no DBID
  live_read_entry(7, ReqReadShared, line_of(307), entry);
  begin
    dat_flit_t flit = '0;
    flit.tgt_id = HomeNodeId;
    flit.src_id = node_id_t'(7);
    flit.txn_id = txn_id_t'(entry);
    flit.opcode = DatCopyBackWrData;
    flit.be = '1;
    env.inject_dat.push_back(flit);
    rhn_dpi_data_undefined(entry);
  end
  release_live_read(7);
  wait_quiet();
  expect_error(8, 7, entry, entry, "write data for an entry that gave no DBID");

  // dirty snoop data with DERR still reaches memory, and the requester's data carries DERR
  set_config(0, 0);
  request_wait(8, ReqReadUnique, line_of(308));
  store_random(8, line_of(308));
  env.snoop_data_errors = 1;
  request_wait(9, ReqReadShared, line_of(308));
  if (env.requester[9].last_resp_err != int'(RespErrDerr)) fail("snoop data error not passed on as DERR");
  expect_error(11, 8, env.requester[9].last_dbid, env.requester[9].last_dbid, "snoop data error");
  request_wait(10, ReqReadShared, line_of(308));

  // DERR on both beats of one message: the first beat is logged and the second sets the overflow bit
  request_wait(11, ReqReadUnique, line_of(310));
  store_random(11, line_of(310));
  env.snoop_data_errors = 1;
  env.snoop_error_both_beats = 1;
  request_wait(12, ReqReadShared, line_of(310));
  env.snoop_error_both_beats = 0;
  if (env.requester[12].last_resp_err != int'(RespErrDerr)) fail("snoop data error on both beats not passed on");
  expect_error(11, 11, env.requester[12].last_dbid, env.requester[12].last_dbid, "snoop data error on both beats",
               1);
endtask

// SLVERR and DECERR on RRESP (combined and separate data) and on BRESP
task automatic test_axi_mem_errors();
  logic [1:0] codes[2] = '{AxiSlvErr, AxiDecErr};
  set_config(AllRequesters, 0);
  for (int round = 0; round < 4; round++) begin
    longint la = line_of(880 + round);
    longint written = line_of(886 + round);
    int reader = 2 + round;
    int writer = 8 + round;
    env.axi.read_error_resp = codes[round % 2];
    env.axi.write_error_resp = codes[round / 2];

    // a home read, with RespSepData and DataSepResp in the odd rounds
    if (round % 2) request_wait(12, ReqReadShared, la);
    env.sub.fail_reads = 1;
    request_wait(reader, round % 2 ? ReqReadUnique : ReqReadShared, la);
    if (env.requester[reader].last_resp_err != int'(RespErrDerr))
      fail($sformatf("RRESP %0d not passed on as DERR", codes[round % 2]));
    expect_error(9, reader, env.requester[reader].last_txn, env.axi.last_read_error_id, "AXI read error");
    request_wait(reader, ReqEvict, la);

    // a writeback whose B carries the error; the requester has completed long before
    request_wait(writer, ReqReadUnique, written);
    store_random(writer, written);
    env.sub.fail_writes = 1;
    request_wait(writer, ReqWriteBackFull, written);
    wait_quiet();
    expect_error(10, int'(MemoryNodeId), 128 + env.axi.last_write_error_id, env.requester[writer].last_dbid,
                 "AXI write error");
  end
endtask

// a writeback and then a WriteNoSnp or WriteUniquePtl to its line, with the first memory write held back while
// other writes complete out of order; the reads after them return the later write
task automatic test_axi_write_order();
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < 6; round++) begin
    longint la = line_of(890 + round);
    int writer = round;
    for (int k = 0; k < 4; k++) begin
      request_wait(10 + k, ReqReadUnique, line_of(900 + 4 * round + k));
      store_random(10 + k, line_of(900 + 4 * round + k));
    end
    request_wait(writer, ReqReadUnique, la);
    store_random(writer, la);
    env.sub.slow_write_line = la;
    env.sub.slow_write_delay = 300;
    env.sub.slow_write_once = 1;
    request(writer, round % 2 ? ReqWriteBackPtl : ReqWriteBackFull, la);
    for (int k = 0; k < 4; k++) request(10 + k, ReqWriteBackFull, line_of(900 + 4 * round + k));
    wait_cycles(round);
    case (round % 3)
      0: request(16, ReqWriteNoSnpPtl, la, 0, env.rng.line(), env.requester[16].random_mask());
      1: request(17, ReqWriteUniquePtl, la, 0, env.rng.line(), env.requester[17].random_mask());
      default: request(18, ReqWriteNoSnpFull, la, 0, env.rng.line(), AllBytes);
    endcase
    wait_quiet();
    if (env.sub.slow_write_once) fail("the held-back memory write was never issued");
    request_wait(19, ReqReadNoSnp, la);
    request_wait(9, ReqReadShared, la);
  end
endtask

// victim choice in one full set, where lines a multiple of NumSets apart share set 0
function automatic longint set0_line(int way);
  return line_of(way * int'(NumSets));
endfunction

task automatic test_victims();
  int victims;
  set_config(AllRequesters, AllRequesters);
  for (int way = 0; way < 16; way++) request_wait(way, ReqReadShared, set0_line(way));

  // all ways valid and the pointer at 0 after reset, so way 1 goes first
  victims = rhn_dpi_path_count(PathVictimBi);
  request_wait(0, ReqReadShared, set0_line(16));
  wait_quiet();
  expect_state(1, set0_line(1), CacheStI);
  request_wait(0, ReqReadShared, set0_line(17));
  wait_quiet();
  expect_state(2, set0_line(2), CacheStI);
  expect_path(PathVictimBi, victims, 2, "victims of a full set");

  // an invalid way is taken before any victim
  // the Evict updates the filter a few cycles after its Comp, so the next miss waits for it
  request_wait(5, ReqEvict, set0_line(5));
  wait_cycles(16);
  victims = rhn_dpi_path_count(PathVictimBi);
  request_wait(0, ReqReadShared, set0_line(18));
  wait_quiet();
  expect_path(PathVictimBi, victims, 0, "miss with an invalid way");

  // the candidate way 3 is live, so the lookup replays and way 4 goes
  request(10, ReqReadUnique, set0_line(3));
  wait_cycles(2);
  request(11, ReqReadShared, set0_line(19));
  wait_quiet();
  expect_state(4, set0_line(4), CacheStI);
  expect_state(10, set0_line(3), CacheStUc);

  // a request to the victim line accepted after the BI waits behind it, misses and takes the next victim
  request(12, ReqReadShared, set0_line(20));
  wait_cycles(12);
  request(13, ReqReadUnique, set0_line(18));
  wait_quiet();
  expect_state(0, set0_line(18), CacheStI);
  expect_state(6, set0_line(6), CacheStI);
  expect_state(13, set0_line(18), CacheStUc);
endtask

// a request to the candidate victim line offered in each cycle around the lookup (lazy victim checking)
task automatic test_victim_window();
  set_config(AllRequesters, AllRequesters);
  for (int delay = 0; delay < 14; delay++) begin
    int base = 1000 + delay * 40;
    for (int way = 0; way < 16; way++) request_wait(way, ReqReadShared, line_of((base + way) * int'(NumSets)));
    request(0, ReqReadShared, line_of((base + 16) * int'(NumSets)));
    wait_cycles(delay);
    request(1 + delay % 15, ReqReadUnique, line_of((base + 1) * int'(NumSets)));
    wait_quiet();
  end
endtask

task automatic test_way_disable();
  longint taken;
  set_config(AllRequesters, AllRequesters);
  for (int way = 0; way < 16; way++) request_wait(way, ReqReadShared, set0_line(way));
  for (int way = 0; way < 8; way++) request_wait(way, ReqReadUnique, line_of(way * int'(NumSets) + 1));
  store_random(2, line_of(2 * int'(NumSets) + 1));
  set_way_disable(32'h0000_00c0);
  wait_status_clear(RegWayStatus, 32'h0000_00c0, 20000, taken);
  $display("tb: way disable walk took %0d cycles", taken);
  rhn_dpi_way_disable_done(32'h0000_00c0);
  expect_state(6, set0_line(6), CacheStI);
  expect_state(7, set0_line(7), CacheStI);
  expect_state(6, line_of(6 * int'(NumSets) + 1), CacheStI);

  // disabled ways are never victims
  for (int index = 16; index < 24; index++) request_wait(index % 16, ReqReadShared, set0_line(index));
  wait_quiet();

  // an enabled way again takes the next miss before any victim
  set_way_disable(32'h0000_0080);
  begin
    int victims = rhn_dpi_path_count(PathVictimBi);
    request_wait(3, ReqReadShared, set0_line(40));
    wait_quiet();
    expect_path(PathVictimBi, victims, 0, "miss with a way enabled again");
  end
  set_way_disable(0);
endtask

// cluster 5 leaves the domain with clean, dirty and shared lines and a ReadUnique in flight
task automatic test_domain_exit();
  longint taken;
  longint la;
  set_config(AllRequesters, AllRequesters);
  for (int i = 0; i < 48; i++) begin
    la = line_of(400 + i);
    case (i % 4)
      0: request_wait(5, ReqReadShared, la);
      1: begin
        request_wait(5, ReqReadUnique, la);
        store_random(5, la);
      end
      2: begin
        request_wait(6, ReqReadShared, la);
        request_wait(5, ReqReadShared, la);
      end
      default: request_wait(5, ReqReadUnique, la);
    endcase
  end
  wait_quiet();

  // the ReadUnique accepted before the write completes with data and is walked afterwards
  last_sn_read_txn = -1;
  request(5, ReqReadUnique, line_of(460));
  while (last_sn_read_txn < 0) @(posedge clk);
  domain_exit(5);
  wait_status_clear(RegDomainStatus, 32'h1 << 5, 40000, taken);
  $display("tb: domain exit of cluster 5 took %0d cycles", taken);
  begin
    logic [31:0] walk;
    apb_read(RegWalkStatus, walk);
    if (int'(walk[10:0]) != int'(NumSets)) fail($sformatf("RHN_WALK_STATUS.SETS is %0d after the walk", walk[10:0]));
    if (int'(walk[31:16]) != 49) fail($sformatf("RHN_WALK_STATUS.BI_COUNT is %0d, 49 lines listed cluster 5", walk[31:16]));
  end
  wait_quiet();
  void'(rhn_dpi_domain_exit_done(5));
  for (int i = 0; i < 48; i++) expect_state(5, line_of(400 + i), CacheStI);
  expect_state(5, line_of(460), CacheStI);
  expect_state(6, line_of(402), CacheStSc);

  // allocating reads of a cluster outside the domain end in an error
  request_wait(5, ReqReadShared, line_of(470));
  if (env.requester[5].last_resp_err != int'(RespErrNderr)) fail("read from a non-member not refused");
  expect_error(4, 5, last_txn(5), env.requester[5].last_dbid, "allocating read from a non-member");
  request_wait(5, ReqReadOnce, line_of(401));

  domain_join(5);
  request_wait(5, ReqReadShared, line_of(471));
  expect_state(5, line_of(471), CacheStSc);
endtask

// load of the throughput target: 16 clusters on 4,096 lines, reads, writebacks and I/O reads, no backpressure
task automatic mix_load(int base, int count);
  env.lines.delete();
  for (int i = 0; i < count; i++) env.lines.push_back(line_of(base + i));
  env.mix_mode = 1;
  env.mix_percent_io = 2;
  for (int node = 0; node < NumRequesters; node++) env.requester[node].max_outstanding = 16;
  issue_percent = 100;
endtask

task automatic measure_window(int length, output real rate, output longint done, output longint retries,
                              output longint requests);
  longint done_start = env.completed;
  longint retry_start = retry_seen;
  longint req_start = flits_in[ChReq];
  longint rsp0_start = flits_out[ChRsp0];
  longint rsp1_start = flits_out[ChRsp1];
  longint dat_start = flits_out[ChDat];
  longint lat_start = env.latency_sum;
  longint io_start = env.completed_io;
  longint wb_start = env.completed_writeback;
  longint held_start = AxiVariant ? env.axi.r_held_cycles : 0;
  if (AxiVariant) env.axi.reads_peak = env.axi.reads.size();
  wait_cycles(length);
  done = env.completed - done_start;
  retries = retry_seen - retry_start;
  requests = flits_in[ChReq] - req_start;
  rate = real'(done) / real'(length);
  if (done)
    $display("tb: mix %0.0f%% cluster reads, %0.0f%% writebacks, %0.0f%% I/O reads",
             100.0 * real'(done - (env.completed_io - io_start) - (env.completed_writeback - wb_start)) / real'(done),
             100.0 * real'(env.completed_writeback - wb_start) / real'(done),
             100.0 * real'(env.completed_io - io_start) / real'(done));
  $display("tb: window of %0d cycles: %0d transactions, %0.3f a cycle, mean requester latency %0.1f cycles, %0.1f in flight",
           length, done, rate, done ? real'(env.latency_sum - lat_start) / real'(done) : 0.0,
           done ? real'(env.latency_sum - lat_start) / real'(length) : 0.0);
  $display("tb: RetryAck for %0.1f%% of %0d request flits; utilisation RXREQ %0.2f, TXRSP0 %0.2f, TXRSP1 %0.2f, TXDAT %0.2f",
           requests ? 100.0 * real'(retries) / real'(requests) : 0.0, requests, real'(requests) / real'(length),
           real'(flits_out[ChRsp0] - rsp0_start) / real'(length), real'(flits_out[ChRsp1] - rsp1_start) / real'(length),
           real'(flits_out[ChDat] - dat_start) / real'(length));
  if (AxiVariant)
    $display("tb: at most %0d of %0d read slots in use at memory, RVALID waiting for RREADY %0d cycles",
             env.axi.reads_peak, AxiReadSlots, env.axi.r_held_cycles - held_start);
endtask

task automatic test_throughput();
  real rate;
  longint done;
  longint retries;
  longint requests;
  mix_load(0, 4096);
  traffic_on = 1;
  wait_cycles(3000);
  rhn_tb_probe_pkg::clear();
  measure_window(10000, rate, done, retries, requests);
  rhn_tb_probe_pkg::report();
  traffic_on = 0;
  $display("tb: sustained throughput %0.3f line transactions a cycle, target 0.45", rate);
  if (rate < 0.45) fail($sformatf("sustained throughput %0.3f is below the target of 0.45", rate));
  wait_quiet();
endtask

// exit of a cluster holding 4,000 lines while the other clusters keep the throughput load running
task automatic test_domain_exit_under_load();
  real sustained;
  real during;
  longint done;
  longint retries;
  longint requests;
  longint taken;
  int held_lines = 0;
  int dirty_lines = 0;
  real dirty_share;
  if (!$value$plusargs("EXIT_LINES=%d", held_lines)) held_lines = 4000;
  set_config(AllRequesters, AllRequesters);
  env.requester[5].max_outstanding = 32;

  // three lines in ten are taken unique and written, so their BIs carry data to memory
  for (int i = 0; i < held_lines; i++) begin
    while (env.requester[5].outstanding >= 32) @(posedge clk);
    request(5, i % 10 < 3 ? ReqReadUnique : ReqReadShared, line_of(20000 + i));
  end
  wait_quiet();
  for (int i = 0; i < held_lines; i++) begin
    int state = env.requester[5].get_state(line_of(20000 + i));
    if (state == CacheStUc) store_random(5, line_of(20000 + i));
    state = env.requester[5].get_state(line_of(20000 + i));
    if (state == CacheStUd || state == CacheStSd) dirty_lines++;
  end
  dirty_share = held_lines ? real'(dirty_lines) / real'(held_lines) : 0.0;
  $display("tb: exiting cluster holds %0d lines, %0d of them dirty (%0.0f%%)", held_lines, dirty_lines,
           100.0 * dirty_share);
  if (dirty_share < 0.25) fail($sformatf("only %0.0f%% of the exiting cluster's lines are dirty, at least 25%% needed",
                                         100.0 * dirty_share));

  mix_load(0, 4096);
  env.requester[5].max_outstanding = 0;
  traffic_on = 1;
  wait_cycles(2000);
  rhn_tb_probe_pkg::clear();
  measure_window(6000, sustained, done, retries, requests);
  rhn_tb_probe_pkg::report();
  domain_exit(5);
  begin
    longint start = cycle;
    longint done_start = env.completed;
    rhn_tb_probe_pkg::clear();
    wait_status_clear(RegDomainStatus, 32'h1 << 5, 60000, taken);
    during = real'(env.completed - done_start) / real'(cycle - start);
    $display("tb: during the exit:");
    rhn_tb_probe_pkg::report();
  end
  traffic_on = 0;
  $display("tb: exit of a cluster holding %0d lines took %0d cycles (target 20000); others kept %0.3f a cycle, %0.0f%% of %0.3f",
           held_lines, taken, during, 100.0 * during / sustained, sustained);
  if (taken > 20000) fail($sformatf("domain exit took %0d cycles, the target is 20000", taken));
  if (during < 0.7 * sustained) fail($sformatf("throughput during the exit fell to %0.0f%% of the sustained figure",
                                              100.0 * during / sustained));
  wait_quiet();
  void'(rhn_dpi_domain_exit_done(5));
endtask

// reset in mid-traffic, then an APB access and an RXREQ flit in the first cycle after reset
task automatic test_reset();
  logic [31:0] id;
  logic [31:0] expected_id;
  int set_bits = $clog2(NumSets);
  expected_id = 32'h1000_0000 | (32'd4 << 12) | (32'(set_bits) << 8) | 32'(NumEntries);
  for (int i = 0; i < 256; i++) env.lines.push_back(line_of(3000 + i * 13));
  for (int i = 0; i < 32; i++) env.io_lines.push_back(line_of(100000 + i));
  env.snoop_random = 1;
  issue_percent = 10;
  traffic_on = 1;
  wait_cycles(1500 + env.rng.range(0, 500));
  traffic_on = 0;
  running = 0;
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (6) begin
    @(posedge clk);
    if (rn_link_up_out || sn_link_up_out || pready || rxreq_crd || rxrsp_crd || rxdat_crd || txsnp_valid ||
        txrsp_valid != 0 || txdat_valid || sn_txreq_valid || sn_txdat_valid || sn_rxrsp_crd || sn_rxdat_crd)
      fail("an output is active while the slice is in reset");
  end
  restart_env();
  // release, then an APB setup phase and a flit without credit in the first cycle after
  @(posedge clk);
  rst_n <= 1'b1;
  raw_req_active = 1;
  rxreq_valid <= 1'b1;
  rxreq_flit <= '0;
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= RegId;
  begin
    int waited = 0;
    @(posedge clk);
    rxreq_valid <= 1'b0;
    raw_req_active = 0;
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (waited == 4 && !rn_link_up_out) fail("rn_link_up_o still low four cycles after reset");
    end while (!pready && waited < 100);
  end
  id = prdata;
  psel <= 1'b0;
  penable <= 1'b0;
  if (id != expected_id) fail($sformatf("RHN_ID after reset reads 0x%08h, expected 0x%08h", id, expected_id));
  running = 1;
  last_activity = cycle;
  while (rx_credits[ChReq] == 0) @(posedge clk);
  for (int i = 0; i < 256; i++) env.lines.push_back(line_of(3000 + i * 13));
  for (int i = 0; i < 32; i++) env.io_lines.push_back(line_of(100000 + i));
  env.snoop_random = 1;
  traffic_on = 1;
  wait_cycles(3000);
  traffic_on = 0;
endtask

// a fresh set of caches, requesters and memory, as after a system reset
task automatic restart_env();
  int errors_before = env.errors;
  env = new(int'(HomeNodeId), int'(SubordinateNodeId), int'(SliceId), seed + 17);
  // the failures found before the reset still count
  env.errors = errors_before;
  rhn_dpi_reset();
  buf_snp.delete();
  buf_rsp0.delete();
  buf_rsp1.delete();
  buf_dat.delete();
  buf_sn_req.delete();
  buf_sn_dat.delete();
  for (int i = 0; i < NumTxChannels; i++) begin
    held[i] = 0;
    to_give[i] = 0;
  end
  for (int i = 0; i < NumRxChannels; i++) rx_credits[i] = 0;
  csr_dct = ResetTransferEnable;
  csr_dmt = ResetTransferEnable;
  csr_way_disable = 0;
  csr_quiesce = 0;
endtask

// the fabric takes the requester link down while the slice is idle and brings it up again
task automatic test_link_toggle();
  set_config(AllRequesters, AllRequesters);
  request_wait(0, ReqReadShared, line_of(500));
  request_wait(1, ReqReadUnique, line_of(501));
  wait_quiet();
  rn_link_up_in <= 1'b0;
  repeat (20) begin
    @(posedge clk);
    if (rxreq_crd || rxrsp_crd || rxdat_crd || txsnp_valid || txrsp_valid != 0 || txdat_valid)
      fail("a credit or flit moved while the requester link was down");
  end
  rn_link_up_in <= 1'b1;
  wait_cycles(20);
  if (rx_credits[ChReq] != 8 || rx_credits[ChRxRsp] != 8 || rx_credits[ChRxDat] != 8)
    fail($sformatf("credits after the link came up: %0d %0d %0d", rx_credits[ChReq], rx_credits[ChRxRsp],
                   rx_credits[ChRxDat]));
  request_wait(2, ReqReadShared, line_of(501));
  request_wait(1, ReqReadShared, line_of(500));
endtask

// directed cases of the design review and of the protocol model

task automatic set_quiesce(bit value);
  hold_and_drain();
  apb_write(RegQuiesce, 32'(value));
  csr_quiesce = value;
  rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), int'(value));
  hold_requests = 0;
endtask

task automatic release_snoop_responses();
  env.hold_snoop_responses = 0;
  while (env.held_snoop_rsp.size() > 0) env.send_rsp(env.held_snoop_rsp.pop_front());
endtask

task automatic wait_for(ref bit flag, input int limit, input string what);
  longint start = cycle;
  while (!flag) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("%s not seen within %0d cycles", what, limit));
      finish_test();
    end
  end
endtask

// a retried request whose resend is held back by its requester
task automatic retry_under_quiesce(int node, req_op_e opcode, longint la);
  longint retries = retry_seen;
  longint start = cycle;
  set_quiesce(1);
  env.requester[node].hold_resends = 1;
  request(node, opcode, la);
  while (retry_seen == retries && cycle - start < 2000) @(posedge clk);
  if (retry_seen == retries) fail($sformatf("%s under quiesce was not retried", opcode.name()));
  set_quiesce(0);
  start = cycle;
  while (env.requester[node].grants == 0 && cycle - start < 2000) @(posedge clk);
  if (env.requester[node].grants == 0) fail($sformatf("no PCrdGrant for the retried %s", opcode.name()));
endtask

task automatic release_resends(int node);
  env.requester[node].hold_resends = 0;
  env.requester[node].use_grants();
endtask

// the requester's CompAck reaches the home before the holder's SnpRespFwded
task automatic test_compack_before_snprespfwded();
  int forwards = rhn_dpi_path_count(PathForward);
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < 4; round++) begin
    longint la = line_of(700 + round);
    request_wait(1, ReqReadUnique, la);
    if (round % 2 == 1) store_random(1, la);
    env.hold_snoop_responses = 1;
    request_wait(2, round < 2 ? ReqReadShared : ReqReadUnique, la);
    wait_cycles(20);
    if (env.held_snoop_rsp.size() == 0) fail("no SnpRespFwded was held back behind the CompAck");
    release_snoop_responses();
    wait_quiet();
    expect_state(2, la, round < 2 ? CacheStSc : (round % 2 == 1 ? CacheStUd : CacheStUc));
    // the entry retires a few cycles after the late response, so idle is polled for a bounded time
    begin
      logic [31:0] status;
      longint start = cycle;
      do apb_read(RegStatus, status); while (!status[StatusIdle] && cycle - start < 200);
      if (!status[StatusIdle])
        fail($sformatf("round %0d: RHN_STATUS 0x%08h, %0d entries still live 200 cycles after the late SnpRespFwded",
                       round, status, status[14:8]));
    end
  end
  expect_path(PathForward, forwards, 4, "forwards completed after an early CompAck");
endtask

// with DCT off, the holder answers SnpOnce keeping UC and writes before the memory data is back
task automatic test_read_once_holder_writes_after_snoop();
  for (int round = 0; round < 4; round++) begin
    longint la = line_of(710 + round);
    int answered;
    set_config(0, round % 2 ? AllRequesters : 0);
    request_wait(3, ReqReadUnique, la);
    env.sub.latency_min = 200;
    env.sub.latency_max = 240;
    answered = env.requester[3].snoops_answered;
    request(16 + round, ReqReadOnce, la, round >= 2 ? 2 : 0);
    while (env.requester[3].snoops_answered == answered) @(posedge clk);
    while (env.q_rsp.size() > 0) @(posedge clk);
    if (env.requester[3].get_state(la) != CacheStUc) fail("holder did not keep UC after SnpOnce");
    if (!env.requester[16 + round].busy[la]) fail("ReadOnce completed before the holder wrote");
    store_random(3, la);
    wait_quiet();
    env.sub.latency_min = 80;
    env.sub.latency_max = 160;
    request_wait(4, ReqReadShared, la);
    expect_state(4, la, CacheStSc);
  end
endtask

// ReadUnique to an SD line with clean sharers under TXSNP backpressure is never forwarded
task automatic test_read_unique_sd_with_sharers_no_forward();
  int forwards;
  int forwards_with_data;
  set_config(AllRequesters, AllRequesters);
  depth[ChSnp] = 2;
  credit_percent[ChSnp] = 10;
  consume_percent[ChSnp] = 25;
  for (int round = 0; round < 4; round++) begin
    longint la = line_of(720 + round);
    request_wait(1, ReqReadUnique, la);
    store_random(1, la);
    request_wait(2, ReqReadShared, la);
    if (round % 2) request_wait(3, ReqReadShared, la);
    wait_quiet();
    expect_state(1, la, CacheStSd);
    forwards = rhn_dpi_path_count(PathForward);
    forwards_with_data = rhn_dpi_path_count(PathForwardData);
    request_wait(4 + round, ReqReadUnique, la);
    wait_quiet();
    expect_path(PathForward, forwards, 0, "ReadUnique of a shared-dirty line with sharers");
    expect_path(PathForwardData, forwards_with_data, 0, "ReadUnique of a shared-dirty line with sharers");
    expect_state(1, la, CacheStI);
    expect_state(2, la, CacheStI);
    expect_state(3, la, CacheStI);
    if (!(env.requester[4 + round].get_state(la) inside {CacheStUc, CacheStUd}))
      fail($sformatf("cluster %0d holds line %h in state %0d after ReadUnique", 4 + round, la,
                     env.requester[4 + round].get_state(la)));
  end
  depth[ChSnp] = MaxHeld;
  credit_percent[ChSnp] = 100;
  consume_percent[ChSnp] = 100;
endtask

// the line of a waiting MakeReadUnique is a filter victim and its BI removes the copy first
task automatic test_mru_loses_copy_to_back_invalidation();
  int mru = rhn_dpi_path_count(PathMakeReadUnique);
  int rounds = 6;
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < rounds; round++) begin
    int set = 40 + round;
    for (int way = 0; way < 16; way++) request_wait(way, ReqReadShared, line_of(way * int'(NumSets) + set));
    request(0, ReqReadShared, line_of(16 * int'(NumSets) + set));
    wait_cycles(6 + 2 * round);
    request(1, ReqMakeReadUnique, line_of(int'(NumSets) + set));
    wait_quiet();
    expect_state(1, line_of(int'(NumSets) + set), CacheStUc);
  end
  if (rhn_dpi_path_count(PathMakeReadUnique) - mru == rounds)
    fail("every MakeReadUnique kept its copy, so the BI never came first");
endtask

// a ReadUnique accepted just ahead of a MakeReadUnique takes the copy, so the upgrade returns data
task automatic test_mru_loses_copy_to_racing_read_unique();
  int mru = rhn_dpi_path_count(PathMakeReadUnique);
  for (int round = 0; round < 6; round++) begin
    longint la = line_of(730 + round);
    set_config(round % 2 ? AllRequesters : 0, round % 3 ? AllRequesters : 0);
    request_wait(5, ReqReadShared, la);
    request_wait(6, ReqReadShared, la);
    if (round >= 4) begin
      request_wait(8, ReqReadUnique, line_of(736));
    end
    request(7, ReqReadUnique, la);
    wait_cycles(round);
    request(5, ReqMakeReadUnique, la);
    wait_quiet();
    expect_state(5, la, CacheStUc);
    expect_state(6, la, CacheStI);
    expect_state(7, la, CacheStI);
  end
  expect_path(PathMakeReadUnique, mru, 0, "MakeReadUnique after losing its copy");
endtask

// a retried WriteBackFull is resent after another cluster took the line, wrote it and wrote it back
task automatic test_stale_writeback_dropped();
  int dropped = rhn_dpi_path_count(PathWriteBackDropped);
  for (int round = 0; round < 2; round++) begin
    longint la = line_of(740 + round);
    set_config(round ? 0 : AllRequesters, AllRequesters);
    request_wait(1, ReqReadUnique, la);
    store_random(1, la);
    retry_under_quiesce(1, round ? ReqWriteBackPtl : ReqWriteBackFull, la);
    request_wait(2, ReqReadUnique, la);
    store_random(2, la);
    request_wait(2, ReqWriteBackFull, la);
    release_resends(1);
    wait_quiet();
    request_wait(3, ReqReadShared, la);
    expect_state(3, la, CacheStSc);
  end
  expect_path(PathWriteBackDropped, dropped, 2, "stale writebacks");
endtask

// snoops crossing WriteBacks while random traffic keeps the tracker busy, so entries are reused
task automatic test_writeback_snoop_crossing();
  int dropped = rhn_dpi_path_count(PathWriteBackDropped);
  set_config(AllRequesters, AllRequesters);
  for (int i = 0; i < 128; i++) env.lines.push_back(line_of(3000 + i * 13));
  for (int i = 0; i < 32; i++) env.io_lines.push_back(line_of(100000 + i));
  for (int node = 0; node < NumRequesters; node++) env.requester[node].max_outstanding = 12;
  issue_percent = 30;
  traffic_on = 1;
  wait_cycles(1000);
  for (int round = 0; round < 32; round++) begin
    longint la = line_of(760 + round);
    int owner = round % 16;
    int reader = (round + 5) % 16;
    request_wait(owner, ReqReadUnique, la);
    store_random(owner, la);
    request(reader, round % 3 == 0 ? ReqReadUnique : ReqReadShared, la);
    wait_cycles(round % 4);
    request(owner, round % 2 ? ReqWriteBackPtl : ReqWriteBackFull, la);
  end
  traffic_on = 0;
  wait_quiet();
  if (rhn_dpi_path_count(PathWriteBackDropped) == dropped) fail("no snoop crossed a WriteBack");
endtask

// the forward reaches a holder that dropped its clean unique copy
task automatic test_forward_to_silently_evicted_owner();
  int failed = rhn_dpi_path_count(PathForwardFail);
  req_op_e ops[5] = '{ReqReadShared, ReqReadUnique, ReqReadClean, ReqReadNotSharedDirty, ReqReadOnce};
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < 5; round++) begin
    longint la = line_of(780 + round);
    int reader = round == 4 ? 16 : 7 + round;
    request_wait(6, ReqReadUnique, la);
    env.requester[6].silent_drop(la);
    request_wait(reader, ops[round], la);
    wait_quiet();
    if (round != 4) expect_state(reader, la, round == 1 ? CacheStUc : CacheStSc);
  end
  expect_path(PathForwardFail, failed, 5, "forwards to a dropped copy");
endtask

// a ReadUnique behind a DMT read: its snoop must wait for the reader's CompAck
task automatic test_dmt_read_then_snoop_before_data();
  set_config(AllRequesters, AllRequesters);
  env.direct_extra_delay = 150;
  for (int round = 0; round < 4; round++) begin
    longint la = line_of(790 + round);
    request(1, round % 2 ? ReqReadClean : ReqReadShared, la);
    wait_cycles(5 + 10 * round);
    request(2, round == 3 ? ReqMakeReadUnique : ReqReadUnique, la);
    wait_quiet();
    expect_state(1, la, CacheStI);
    expect_state(2, la, CacheStUc);
  end
  env.direct_extra_delay = 0;
endtask

// a retried Evict: the cluster's next read of the line waits until the Evict has completed
task automatic test_evict_retried_then_read_shared();
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < 2; round++) begin
    longint la = line_of(800 + round);
    request_wait(3, ReqReadShared, la);
    if (round == 1) begin
      request_wait(3, ReqMakeReadUnique, la);
      store_random(3, la);
    end
    retry_under_quiesce(3, round ? ReqWriteBackFull : ReqEvict, la);
    fork
      request(3, ReqReadShared, la);
    join_none
    wait_cycles(40);
    if (!env.requester[3].release_open(la, -1)) fail("the release completed before its resend");
    release_resends(3);
    while (env.requester[3].release_open(la, -1)) @(posedge clk);
    wait_cycles(2);
    while (env.requester[3].busy[la]) @(posedge clk);
    wait_quiet();
    expect_state(3, la, CacheStSc);
    request_wait(4, ReqReadUnique, la);
    expect_state(3, la, CacheStI);
  end
endtask

// a filter victim is back-invalidated while a request to its line waits
task automatic test_victim_bi_with_waiting_request();
  int victims = rhn_dpi_path_count(PathVictimBi);
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < 5; round++) begin
    int set = 60 + round;
    longint victim = line_of(int'(NumSets) + set);
    for (int way = 0; way < 16; way++) request_wait(way, ReqReadShared, line_of(way * int'(NumSets) + set));
    request(0, ReqReadShared, line_of(16 * int'(NumSets) + set));
    wait_cycles(4 + 3 * round);
    request(13, round % 2 ? ReqReadShared : ReqReadUnique, victim);
    wait_quiet();
    expect_state(13, victim, round % 2 ? CacheStSc : CacheStUc);
  end
  if (rhn_dpi_path_count(PathVictimBi) - victims < 5) fail("fewer victim BIs than full-set misses");
endtask

// cluster 5 exits with a ReadUnique from memory and one served by a forward in flight
task automatic test_exit_with_read_unique_in_flight();
  longint taken;
  set_config(AllRequesters, AllRequesters);
  for (int i = 0; i < 8; i++) request_wait(5, i % 2 ? ReqReadUnique : ReqReadShared, line_of(810 + i));
  request_wait(6, ReqReadUnique, line_of(819));
  store_random(6, line_of(819));
  env.sub.latency_min = 300;
  env.sub.latency_max = 340;
  last_sn_read_txn = -1;
  request(5, ReqReadUnique, line_of(818));
  request(5, ReqReadUnique, line_of(819));
  while (last_sn_read_txn < 0) @(posedge clk);
  domain_exit(5);
  wait_status_clear(RegDomainStatus, 32'h1 << 5, 40000, taken);
  env.sub.latency_min = 80;
  env.sub.latency_max = 160;
  wait_quiet();
  void'(rhn_dpi_domain_exit_done(5));
  for (int i = 0; i < 10; i++) expect_state(5, line_of(810 + i), CacheStI);
  domain_join(5);
  request_wait(5, ReqReadUnique, line_of(818));
  expect_state(5, line_of(818), CacheStUc);
endtask

// out-of-order write completions: a read of X waits for X's Comp while writes to Y reuse slots
task automatic test_mem_write_txnid_reuse();
  longint x = line_of(820);
  longint y = line_of(821);
  set_config(AllRequesters, AllRequesters);
  request_wait(1, ReqReadUnique, x);
  store_random(1, x);
  request_wait(2, ReqReadUnique, y);
  store_random(2, y);
  env.sub.slow_write_line = x;
  env.sub.slow_write_delay = 4000;
  request(1, ReqWriteBackFull, x);
  request(2, ReqWriteBackFull, y);
  wait_cycles(40);
  request(3, ReqReadShared, x);
  for (int k = 0; k < 6; k++) begin
    request_wait(4 + k, ReqReadUnique, y);
    store_random(4 + k, y);
    request_wait(4 + k, ReqWriteBackFull, y);
  end
  if (!env.requester[3].busy[x]) fail("the read of X completed before the delayed write to X");
  request(17, ReqWriteNoSnpPtl, line_of(822), 0, env.rng.line(), 64'h00ff_0000_0000_ff00);
  request(18, ReqWriteUniqueFull, line_of(823), 0, env.rng.line(), AllBytes);
  wait_quiet();
  env.sub.slow_write_line = -1;
  env.sub.slow_write_delay = 0;
  request_wait(11, ReqReadShared, x);
  request_wait(16, ReqReadNoSnp, line_of(822));
endtask

// ordered reads of X and Y: X waits behind a ReadUnique that waits for memory, Y is dirty in a cluster
task automatic test_ordered_read_snoop();
  for (int round = 0; round < 2; round++) begin
    longint x = line_of(830 + 2 * round);
    longint y = line_of(831 + 2 * round);
    int id_x;
    set_config(AllRequesters, round ? AllRequesters : 0);
    request_wait(2, ReqReadUnique, y);
    store_random(2, y);
    env.sub.latency_min = 300;
    env.sub.latency_max = 340;
    request(1, ReqReadUnique, x);
    wait_cycles(10);
    request(16, ReqReadOnce, x, 2);
    id_x = last_txn(16);
    fork
      begin
        while (env.requester[1].busy[x]) @(posedge clk);
        store_random(1, x);
      end
    join_none
    while (env.requester[16].txn[id_x].valid && !env.requester[16].txn[id_x].receipt) @(posedge clk);
    if (env.requester[1].busy[x]) fail("ReadReceipt of X before the ReadUnique ahead of it completed");
    request(16, ReqReadOnce, y, 2);
    wait_cycles(2);
    store_random(2, y);
    wait_quiet();
    env.sub.latency_min = 80;
    env.sub.latency_max = 160;
  end
endtask

// a full set, four allocating misses at once and then a request to the live victim line
task automatic test_victim_token_deadlock();
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < 3; round++) begin
    int set = 70 + round;
    for (int way = 0; way < 16; way++) request_wait(way, ReqReadShared, line_of(way * int'(NumSets) + set));
    for (int k = 0; k < 4; k++) request(k, ReqReadShared, line_of((16 + k) * int'(NumSets) + set));
    wait_cycles(round);
    for (int k = 0; k <= round; k++) request(8 + k, ReqReadUnique, line_of((1 + k) * int'(NumSets) + set));
    wait_quiet(40000);
  end
endtask

// idle is not reported while a memory write or a PCrdGrant reservation is outstanding
task automatic test_idle_with_mem_writes();
  logic [31:0] status;
  int polls = 0;
  bit seen_busy = 0;
  set_config(AllRequesters, AllRequesters);
  for (int k = 0; k < 4; k++) begin
    request_wait(k, ReqReadUnique, line_of(840 + k));
    store_random(k, line_of(840 + k));
  end
  env.sub.slow_write_line = -1;
  env.sub.slow_write_delay = 600;
  for (int k = 0; k < 4; k++) request(k, ReqWriteBackFull, line_of(840 + k));
  while (env.outstanding() > 0) @(posedge clk);
  set_quiesce(1);
  do begin
    int pending;
    apb_read(RegStatus, status);
    pending = rhn_dpi_memory_pending();
    if (status[StatusIdle] && pending > 0)
      fail($sformatf("RHN_STATUS idle with %0d memory writes outstanding", pending));
    if (!status[StatusIdle]) seen_busy = 1;
    polls++;
  end while (!(status[StatusIdle] && rhn_dpi_memory_pending() == 0) && polls < 500);
  if (!seen_busy) fail("the memory writes had completed before the first poll");
  if (!status[StatusIdle]) fail("idle never reported after the memory writes completed");
  set_quiesce(0);
  env.sub.slow_write_delay = 0;
  wait_quiet();

  // a PCrdGrant that its requester has not used yet
  retry_under_quiesce(19, ReqReadOnce, line_of(845));
  set_quiesce(1);
  for (int poll = 0; poll < 20; poll++) begin
    apb_read(RegStatus, status);
    if (status[StatusIdle]) fail("RHN_STATUS idle with a PCrdGrant reservation outstanding");
  end
  release_resends(19);
  wait_quiet();
  apb_read(RegStatus, status);
  if (!status[StatusIdle]) fail("idle not reported after the resend completed");
  set_quiesce(0);
endtask

// slice reset in mid-traffic: credits are discarded, given afresh, and nothing moves while the link is down
task automatic test_reset_link_credits();
  test_reset();
  wait_quiet();
  wait_cycles(20);
  if (rx_credits[ChReq] != 8 || rx_credits[ChRxRsp] != 8 || rx_credits[ChRxDat] != 8 ||
      (!AxiVariant && (rx_credits[ChSnRsp] != 8 || rx_credits[ChSnRxDat] != 8)))
    fail($sformatf("inbound credits after reset and drain: %0d %0d %0d %0d %0d", rx_credits[ChReq],
                   rx_credits[ChRxRsp], rx_credits[ChRxDat], rx_credits[ChSnRsp], rx_credits[ChSnRxDat]));
  request_wait(0, ReqReadUnique, line_of(850));
  store_random(0, line_of(850));
  request_wait(1, ReqReadShared, line_of(850));
endtask

`include "rhn_tb_tests_review.svh"
`include "rhn_tb_tests_mutants.svh"
`include "rhn_tb_tests_cover.svh"
`include "rhn_tb_tests_return.svh"
`include "rhn_tb_tests_mem_errors.svh"
`include "rhn_tb_tests_txdat.svh"

// Each test runs from an initial block of its own, which Verilator turns into a C++ function of its own,
// so the test code compiles in parallel. A single case statement over all tests inlines them into one
// function that one compiler process takes about half an hour over.
bit test_started;
bit test_finished;
bit known_tests[string];

`define rhn_tb_test(call, names) \
  initial begin \
    static string run_names[$] = names; \
    foreach (run_names[i]) known_tests[run_names[i]] = 1'b1; \
    wait (test_started); \
    foreach (run_names[i]) begin \
      if (run_names[i] == test_name) begin \
        call(); \
        test_finished = 1'b1; \
      end \
    end \
  end

`rhn_tb_test(test_smoke, '{"smoke"})
`rhn_tb_test(test_read_home, '{"read_home"})
`rhn_tb_test(test_read_sep, '{"read_sep"})
`rhn_tb_test(test_read_dmt, '{"read_dmt"})
`rhn_tb_test(test_read_dmt_sep, '{"read_dmt_sep"})
`rhn_tb_test(test_forward, '{"forward"})
`rhn_tb_test(test_snoop_data, '{"snoop_data"})
`rhn_tb_test(test_make_read_unique, '{"make_read_unique"})
`rhn_tb_test(test_writes, '{"writes"})
`rhn_tb_test(test_cmo, '{"cmo"})
`rhn_tb_test(test_retry, '{"retry"})
`rhn_tb_test(test_quiesce, '{"quiesce"})
`rhn_tb_test(test_latency, '{"latency"})
`rhn_tb_test(test_random, '{"random", "random_small", "random_config"})
`rhn_tb_test(test_errors, '{"errors"})
`rhn_tb_test(test_axi_mem_errors, '{"axi_mem_errors"})
`rhn_tb_test(test_axi_write_order, '{"axi_write_order"})
`rhn_tb_test(test_victims, '{"victims"})
`rhn_tb_test(test_victim_window, '{"victim_window"})
`rhn_tb_test(test_way_disable, '{"way_disable"})
`rhn_tb_test(test_domain_exit, '{"domain_exit"})
`rhn_tb_test(test_exit_victim, '{"exit_victim"})
`rhn_tb_test(test_retry_lane1_backpressure, '{"retry_lane1_backpressure"})
`rhn_tb_test(test_axi_wdata_first, '{"axi_wdata_first"})
`rhn_tb_test(test_throughput, '{"throughput"})
`rhn_tb_test(test_domain_exit_under_load, '{"domain_exit_under_load"})
`rhn_tb_test(test_reset, '{"reset"})
`rhn_tb_test(test_link_toggle, '{"link_toggle"})
`rhn_tb_test(test_compack_before_snprespfwded, '{"compack_before_snprespfwded"})
`rhn_tb_test(test_read_once_holder_writes_after_snoop, '{"read_once_holder_writes_after_snoop"})
`rhn_tb_test(test_read_unique_sd_with_sharers_no_forward, '{"read_unique_sd_with_sharers_no_forward"})
`rhn_tb_test(test_mru_loses_copy_to_back_invalidation, '{"mru_loses_copy_to_back_invalidation"})
`rhn_tb_test(test_mru_loses_copy_to_racing_read_unique, '{"mru_loses_copy_to_racing_read_unique"})
`rhn_tb_test(test_stale_writeback_dropped, '{"stale_writeback_dropped"})
`rhn_tb_test(test_writeback_snoop_crossing, '{"writeback_snoop_crossing"})
`rhn_tb_test(test_forward_to_silently_evicted_owner, '{"forward_to_silently_evicted_owner"})
`rhn_tb_test(test_dmt_read_then_snoop_before_data, '{"dmt_read_then_snoop_before_data"})
`rhn_tb_test(test_evict_retried_then_read_shared, '{"evict_retried_then_read_shared"})
`rhn_tb_test(test_victim_bi_with_waiting_request, '{"victim_bi_with_waiting_request"})
`rhn_tb_test(test_exit_with_read_unique_in_flight, '{"exit_with_read_unique_in_flight"})
`rhn_tb_test(test_mem_write_txnid_reuse, '{"mem_write_txnid_reuse"})
`rhn_tb_test(test_ordered_read_snoop, '{"ordered_read_snoop"})
`rhn_tb_test(test_victim_token_deadlock, '{"victim_token_deadlock"})
`rhn_tb_test(test_idle_with_mem_writes, '{"idle_with_mem_writes"})
`rhn_tb_test(test_reset_link_credits, '{"reset_link_credits"})
`rhn_tb_test(test_hazard_back_to_back, '{"hazard_back_to_back"})
`rhn_tb_test(test_random_few_lines, '{"random_few_lines"})
`rhn_tb_test(test_victim_insert_same_cycle, '{"victim_insert_same_cycle"})
`rhn_tb_test(test_saturation_small_filter, '{"saturation_small_filter"})
`rhn_tb_test(test_retry_fairness, '{"retry_fairness"})
`rhn_tb_test(test_quiesce_grant_resend, '{"quiesce_grant_resend"})
`rhn_tb_test(test_reset_mid_traffic, '{"reset_mid_traffic"})
`rhn_tb_test(test_exit_victim_bi, '{"exit_victim_bi"})
`rhn_tb_test(test_throughput_saturation, '{"throughput_saturation"})
`rhn_tb_test(test_config_toggle_under_traffic, '{"config_toggle_under_traffic"})
`rhn_tb_test(test_walk_changes, '{"walk_changes"})
`rhn_tb_test(test_errors_same_cycle, '{"errors_same_cycle"})
`rhn_tb_test(test_victim_burst, '{"victim_burst"})
`rhn_tb_test(test_mem_order_waiters, '{"mem_order_waiters"})
`rhn_tb_test(test_alloc_same_way_back_to_back, '{"alloc_same_way_back_to_back"})
`rhn_tb_test(test_register_reset_values, '{"register_reset_values"})
`rhn_tb_test(test_errors_flow_same_cycle, '{"errors_flow_same_cycle"})
`rhn_tb_test(test_snoop_errors_back_to_back, '{"snoop_errors_back_to_back"})
`rhn_tb_test(test_make_invalid_writeback_crossing, '{"make_invalid_writeback_crossing"})
`rhn_tb_test(test_mem_order_two_waiters, '{"mem_order_two_waiters"})
`rhn_tb_test(test_error_request_in_chain, '{"error_request_in_chain"})
`rhn_tb_test(test_read_entry_reuse, '{"read_entry_reuse"})
`rhn_tb_test(test_home_read_same_line, '{"home_read_same_line"})
`rhn_tb_test(test_txdat_starved_reads, '{"txdat_starved_reads"})
`rhn_tb_test(test_axi_read_error_retired, '{"axi_read_error_retired"})
`rhn_tb_test(test_reset_mid_read, '{"reset_mid_read"})
`rhn_tb_test(test_mem_read_error_after_exok, '{"mem_read_error_after_exok"})
`rhn_tb_test(test_mem_exok_not_error, '{"mem_exok_not_error"})
`rhn_tb_test(test_txdat_return_alternation, '{"txdat_return_alternation"})
`rhn_tb_test(test_axi_unexpected_b, '{"axi_unexpected_b"})

task automatic run_test();
  if (!known_tests.exists(test_name)) begin
    fail($sformatf("unknown test %s", test_name));
    finish_test();
  end
  test_started = 1'b1;
  wait (test_finished);
endtask
