task automatic wait_read_issued(int limit, output int entry);
  longint start = cycle;
  while (last_sn_read_txn < 0 && cycle - start < limit) @(posedge clk);
  if (last_sn_read_txn < 0) begin
    fail($sformatf("no memory read issued within %0d cycles", limit));
    finish_test();
  end
  entry = last_sn_read_txn;
endtask

// A read entry that stays live with a known index. On dmt the memory read names the entry. On axi the read slot
// does not, so the requester sends the read with ExpCompAck, takes the entry from the DBID of its data and holds
// its CompAck until release_live_read.
task automatic live_read_entry(int node, req_op_e opcode, longint la, output int entry);
  if (!AxiVariant) begin
    last_sn_read_txn = -1;
    request(node, opcode, la);
    wait_read_issued(2000, entry);
  end else begin
    longint start = cycle;
    int id_;
    env.requester[node].hold_comp_acks = 1;
    id_ = env.requester[node].issue(opcode, la, 0, '0, '0, 1);
    if (id_ < 0) fail($sformatf("requester %0d could not issue %s", node, opcode.name()));
    while (env.requester[node].held_comp_acks.size() == 0 && cycle - start < 4000) @(posedge clk);
    if (env.requester[node].held_comp_acks.size() == 0) begin
      fail($sformatf("requester %0d: %s of line %h never completed", node, opcode.name(), la));
      finish_test();
    end
    entry = env.requester[node].txn[id_].dbid;
  end
endtask

task automatic release_live_read(int node);
  if (!AxiVariant) return;
  while (env.inject_rsp.size() > 0 || env.inject_dat.size() > 0) @(posedge clk);
  wait_cycles(12);
  env.requester[node].release_comp_acks();
endtask

// reads the error log, checks that it holds one of the given errors whole with OVERFLOW set, and clears it
task automatic expect_one_of_errors(int code_a, int node_a, int code_b, int node_b, int txn, int entry,
                                    string what, output int code_seen);
  logic [31:0] status;
  logic [31:0] info;
  apb_read(RegErrStatus, status);
  apb_read(RegErrInfo, info);
  code_seen = int'(status[7:4]);
  if (!status[0]) fail($sformatf("%s: no error logged", what));
  else if (!status[1]) fail($sformatf("%s: OVERFLOW clear", what));
  else if (!((code_seen == code_a && int'(info[6:0]) == node_a) || (code_seen == code_b && int'(info[6:0]) == node_b)))
    fail($sformatf("%s: code %0d node %0d logged, expected code %0d node %0d or code %0d node %0d", what, code_seen,
                   info[6:0], code_a, node_a, code_b, node_b));
  else if (int'(info[15:8]) != txn || int'(info[21:16]) != entry)
    fail($sformatf("%s: txn %0d entry %0d logged, expected %0d and %0d", what, info[15:8], info[21:16], txn, entry));
  apb_write(RegErrStatus, 32'h3);
  apb_read(RegErrStatus, status);
  apb_read(RegErrInfo, info);
  if (status != 0 || info != 0) fail($sformatf("%s: log reads 0x%08h 0x%08h after the clear", what, status, info));
endtask

// an unexpected response and unexpected data for one live read entry, the data a cycle before, with or after
task automatic test_errors_flow_same_cycle();
  int seen[2];
  set_config(AllRequesters, 0);
  slow_memory(300, 400);
  for (int round = 0; round < 6; round++) begin
    int offset = round % 3 - 1;
    bit io_read = round >= 3;
    int reader = io_read ? 16 + round % 3 : 4 + round;
    bit comp_ack = io_read && !AxiVariant;
    int rsp_node = comp_ack ? reader : 15;
    int dat_node = io_read ? 19 : 7;
    longint la = line_of(7700 + round);
    int entry;
    int code;
    rsp_flit_t rsp = '0;
    dat_flit_t dat = '0;

    live_read_entry(reader, io_read ? ReqReadNoSnp : ReqReadShared, la, entry);

    // a CompAck to a read without exp_comp_ack, or a snoop response from a cluster not snooped
    rsp.tgt_id = HomeNodeId;
    rsp.src_id = node_id_t'(rsp_node);
    rsp.txn_id = txn_id_t'(entry);
    rsp.opcode = comp_ack ? RspCompAck : RspSnpResp;
    dat.tgt_id = HomeNodeId;
    dat.src_id = node_id_t'(dat_node);
    dat.txn_id = txn_id_t'(entry);
    dat.opcode = io_read ? DatNonCopyBackWrData : DatCopyBackWrData;
    dat.be = '1;
    if (offset < 0) begin
      env.inject_dat.push_back(dat);
      wait_cycles(1);
      env.inject_rsp.push_back(rsp);
    end else if (offset == 0) begin
      env.inject_rsp.push_back(rsp);
      env.inject_dat.push_back(dat);
    end else begin
      env.inject_rsp.push_back(rsp);
      wait_cycles(1);
      env.inject_dat.push_back(dat);
    end
    rhn_dpi_data_undefined(entry);
    release_live_read(reader);
    wait_quiet();

    // in different cycles the earlier flit is the first error
    if (offset == 0) begin
      expect_one_of_errors(7, rsp_node, 8, dat_node, entry, entry, $sformatf("round %0d, same cycle", round), code);
      seen[code == 8]++;
    end else if (offset > 0) begin
      expect_one_of_errors(7, rsp_node, 7, rsp_node, entry, entry, $sformatf("round %0d, data a cycle later", round),
                           code);
    end else begin
      expect_one_of_errors(8, dat_node, 8, dat_node, entry, entry, $sformatf("round %0d, data a cycle earlier", round),
                           code);
    end
  end
  $display("tb: same-cycle pairs logged the response %0d times and the data %0d times", seen[0], seen[1]);
  slow_memory(80, 160);
endtask

// snoop responses and snoop data, all with RespErr, in consecutive cycles with two cycles carrying both
task automatic test_snoop_errors_back_to_back();
  int sharers[4] = '{2, 3, 4, 11};
  int holder = 1;
  int reader = 12;
  set_config(AllRequesters, AllRequesters);
  for (int round = 0; round < 2; round++) begin
    longint la = line_of(7720 + round);
    int entry;
    int first_node;
    int code;
    longint start;

    // the holder ends in SD with four clean sharers
    request_wait(holder, ReqReadUnique, la);
    store_random(holder, la);
    foreach (sharers[i]) request_wait(sharers[i], ReqReadShared, la);
    expect_state(holder, la, CacheStSd);

    // without DCT the ReadUnique takes the holder's data and invalidates the sharers
    set_config(0, AllRequesters);
    env.hold_snoop_responses = 1;
    env.hold_snoop_data = 1;
    request(reader, ReqReadUnique, la);
    start = cycle;
    while ((env.held_snoop_rsp.size() < 4 || env.held_snoop_dat.size() < 2) && cycle - start < 2000) @(posedge clk);
    if (env.held_snoop_rsp.size() != 4 || env.held_snoop_dat.size() != 2) begin
      fail($sformatf("round %0d: %0d snoop responses and %0d data beats held, expected 4 and 2", round,
                     env.held_snoop_rsp.size(), env.held_snoop_dat.size()));
      finish_test();
    end
    entry = int'(env.held_snoop_rsp[0].txn_id);
    first_node = int'(env.held_snoop_rsp[0].src_id);
    foreach (env.held_snoop_rsp[i]) env.held_snoop_rsp[i].resp_err = round ? RespErrDerr : RespErrNderr;
    foreach (env.held_snoop_dat[i]) env.held_snoop_dat[i].resp_err = RespErrDerr;
    env.hold_snoop_responses = 0;
    env.hold_snoop_data = 0;

    // responses in cycles c to c + 3, the two data beats in c + 1 and c + 2
    while (env.held_snoop_rsp.size() > 0) env.send_rsp(env.held_snoop_rsp.pop_front());
    wait_cycles(1);
    while (env.held_snoop_dat.size() > 0) env.send_dat(env.held_snoop_dat.pop_front());
    wait_quiet();

    if (env.requester[reader].last_resp_err != int'(RespErrDerr))
      fail($sformatf("round %0d: the holder's data reached the requester with RespErr %0d", round,
                     env.requester[reader].last_resp_err));
    expect_state(reader, la, CacheStUc);
    foreach (sharers[i]) expect_state(sharers[i], la, CacheStI);
    expect_one_of_errors(11, first_node, 11, first_node, entry, entry, $sformatf("round %0d", round), code);
    request_wait(reader, ReqEvict, la);
    set_config(AllRequesters, AllRequesters);
  end
endtask

// MakeInvalid whose snoop meets the holder's WriteBack, so the snoop data and the WriteBack data are both dropped
task automatic test_make_invalid_writeback_crossing();
  int holder = 8;
  int invalidator = 9;
  int reader = 10;
  for (int round = 0; round < 4; round++) begin
    longint la = line_of(7740 + round);
    bit partial = round % 2;
    int made_invalid = rhn_dpi_path_count(PathMakeInvalid);
    int dropped = rhn_dpi_path_count(PathWriteBackDropped);
    int writes;
    line_data_t original;

    set_config(AllRequesters, round < 2 ? AllRequesters : 0);
    request_wait(holder, ReqReadUnique, la);
    env.requester[holder].store(la, env.rng.line(), partial ? 64'h00ff_0000_f0f0_000f : AllBytes);
    wait_quiet();
    original = env.sub.read_line(la);
    writes = env.sub.writes_done;

    request(invalidator, ReqMakeInvalid, la);
    wait_cycles(1);
    request(holder, partial ? ReqWriteBackPtl : ReqWriteBackFull, la);
    wait_quiet();

    expect_path(PathMakeInvalid, made_invalid, 1, $sformatf("round %0d MakeInvalid", round));
    expect_path(PathWriteBackDropped, dropped, 1, $sformatf("round %0d WriteBack after the crossing", round));
    if (!env.requester[holder].wb_taken[la]) fail($sformatf("round %0d: the snoop did not meet the WriteBack", round));
    if (env.sub.writes_done != writes)
      fail($sformatf("round %0d: %0d memory writes after the MakeInvalid", round, env.sub.writes_done - writes));
    if (env.sub.read_line(la) != original) fail($sformatf("round %0d: memory of line %h changed", round, la));
    expect_state(holder, la, CacheStI);
    expect_state(invalidator, la, CacheStI);

    // memory still holds the line as before the MakeInvalid
    request_wait(reader, ReqReadShared, la);
    if (env.requester[reader].data[la] != original) fail($sformatf("round %0d: the read after returned other data", round));
    request_wait(reader, ReqEvict, la);
  end
endtask

task automatic hold_next_write(longint la);
  env.sub.slow_write_line = la;
  env.sub.slow_write_delay = 1500;
  env.sub.slow_write_once = 1;
endtask

task automatic expect_still_busy(int node, longint la, string what);
  wait_cycles(400);
  if (!env.requester[node].busy[la]) fail($sformatf("%s completed before the held write", what));
endtask

// a write held at memory, and behind it a transaction that both reads and writes the line
task automatic test_mem_order_two_waiters();
  int holder = 5;
  byte_mask_t mask = 64'h0f00_ff00_0000_f00f;
  int partial = rhn_dpi_path_count(PathSnoopPartial);
  int failed_forward = rhn_dpi_path_count(PathForwardFailData);
  int write_unique = rhn_dpi_path_count(PathWriteUnique);

  // a CleanShared writes the holder's dirty line and leaves it UC, and the held write is that one
  for (int round = 0; round < 3; round++) begin
    longint la = line_of(7760 + round);
    set_config(round == 1 ? AllRequesters : 0, AllRequesters);
    request_wait(holder, ReqReadUnique, la);
    store_random(holder, la);
    hold_next_write(la);
    request_wait(16, ReqCleanShared, la);
    expect_state(holder, la, CacheStUc);
    env.requester[holder].store(la, env.rng.line(), mask);
    case (round)
      // SnpClean, then SnpSharedFwd, meets the WriteBackPtl and the partial data is merged into a home read
      0, 1: begin
        request(6, round ? ReqReadShared : ReqReadClean, la);
        wait_cycles(1);
        request(holder, ReqWriteBackPtl, la);
        expect_still_busy(6, la, $sformatf("round %0d: the read", round));
      end
      // the holder's dirty data under the write data, then a read that must wait for the merged write
      default: begin
        request(17, ReqWriteUniquePtl, la, 0, env.rng.line(), 64'h00ff_00ff_0000_0ff0);
        request(6, ReqReadShared, la);
        expect_still_busy(6, la, "the read after the WriteUniquePtl");
      end
    endcase
    wait_quiet();
    expect_state(holder, la, CacheStI);
  end
  expect_path(PathSnoopPartial, partial, 1, "partial snoop data merged behind a held write");
  expect_path(PathForwardFailData, failed_forward, 1, "failed forward with partial data behind a held write");
  expect_path(PathWriteUnique, write_unique, 1, "WriteUniquePtl behind a held write");

  // four WriteNoSnpFull, the first held, and memory ends with the last
  begin
    longint la = line_of(7763);
    line_data_t last;
    set_config(AllRequesters, AllRequesters);
    hold_next_write(la);
    for (int node = 16; node < 20; node++) begin
      line_data_t value = env.rng.line();
      request(node, ReqWriteNoSnpFull, la, 0, value, AllBytes);
      last = value;
    end
    expect_still_busy(19, la, "the last WriteNoSnpFull");
    wait_quiet();
    if (env.sub.read_line(la) != last) fail("memory does not hold the last of four WriteNoSnpFull");
  end
endtask

// an erroneous request waits in the order of its line like any other
task automatic test_error_request_in_chain();
  set_config(AllRequesters, AllRequesters);
  slow_memory(600, 700);
  for (int round = 0; round < 4; round++) begin
    longint la = line_of(7780 + round);
    int io = 16 + round;
    request(1 + round, ReqReadUnique, la);
    wait_cycles(round * 3);
    request(io, round % 2 ? ReqReadUnique : ReqReadShared, la);
    wait_cycles(1);
    request(6 + round, ReqReadShared, la);
    wait_cycles(300);
    if (!env.requester[io].busy[la])
      fail($sformatf("round %0d: the error completion came before the read ahead of it completed", round));
    wait_quiet();
    if (env.requester[io].last_resp_err != int'(RespErrNderr))
      fail($sformatf("round %0d: allocating read from I/O not answered with NDERR", round));
    expect_error(3, io, last_txn(io), env.requester[io].last_dbid, $sformatf("round %0d", round));
    expect_state(6 + round, la, CacheStSc);
  end
  slow_memory(80, 160);
endtask
