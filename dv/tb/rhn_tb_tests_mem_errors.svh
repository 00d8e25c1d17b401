function automatic rhn_subordinate subordinate_model();
  rhn_subordinate memory;
  if (!$cast(memory, env.sub)) begin
    fail("test needs the subordinate port of rhn_top_dmt");
    return null;
  end
  return memory;
endfunction

function automatic bit is_resp_error(resp_err_e value);
  return value inside {RespErrDerr, RespErrNderr};
endfunction

// the log must hold what the model predicts for the memory port, and is cleared in both after the check
task automatic expect_model_log(string what);
  logic [31:0] status;
  logic [31:0] info;
  int count;
  bit matched = 0;
  int code[16];
  int node[16];
  int txn[16];
  int entry[16];
  longint at[16];
  wait_cycles(4);
  apb_read(RegErrStatus, status);
  apb_read(RegErrInfo, info);
  count = rhn_dpi_mem_errors();
  if (count == 0) begin
    if (status != 0 || info != 0) fail($sformatf("%s: log reads 0x%08h 0x%08h, expected empty", what, status, info));
  end else if (!status[0]) begin
    fail($sformatf("%s: no error logged, expected %0d", what, count));
  end else begin
    if (status[1] != (count > 1)) fail($sformatf("%s: OVERFLOW %0d with %0d errors expected", what, status[1], count));

    // errors whose flits reached the port in one cycle may be recorded in either order
    for (int i = 0; i < count && i < 16; i++) begin
      void'(rhn_dpi_mem_error(i, code[i], node[i], txn[i], entry[i], at[i]));
      if (at[i] == at[0] && int'(status[7:4]) == code[i] && int'(info[6:0]) == node[i] &&
          int'(info[15:8]) == txn[i] && (entry[i] < 0 || int'(info[21:16]) == entry[i]))
        matched = 1;
    end
    if (!matched)
      fail($sformatf("%s: code %0d node %0d txn %0d entry %0d logged, expected %0d %0d %0d %0d", what, status[7:4],
                     info[6:0], info[15:8], info[21:16], code[0], node[0], txn[0], entry[0]));
  end

  apb_write(RegErrStatus, 32'h3);
  rhn_dpi_mem_errors_clear();
  apb_read(RegErrStatus, status);
  if (status[0]) fail($sformatf("%s: error log did not clear", what));
endtask

// one ReadShared served by a home read whose data follows the plan
task automatic planned_home_read(int node, longint la, sn_read_plan_t plan, string what);
  rhn_subordinate memory = subordinate_model();
  int home = rhn_dpi_path_count(PathHome);
  bit data_error = is_resp_error(plan.resp_err[0]) || is_resp_error(plan.resp_err[1]);
  int expected_err = data_error ? int'(RespErrDerr) : int'(RespErrOk);
  int expected_logs = int'(is_resp_error(plan.resp_err[0])) + int'(is_resp_error(plan.resp_err[1]));
  if (memory == null) return;
  record_sn_rxdat = 1;
  sn_rxdat_sent.delete();
  sn_rxdat_sent_at.delete();
  env.requester[node].last_beat_err = '{-1, -1};
  memory.read_plans.push_back(plan);
  request_wait(node, ReqReadShared, la);
  wait_quiet();
  record_sn_rxdat = 0;
  expect_path(PathHome, home, 1, what);

  // the beats as driven
  if (sn_rxdat_sent.size() != 2) begin
    fail($sformatf("%s: %0d SN RXDAT beats driven, expected 2", what, sn_rxdat_sent.size()));
  end else begin
    if (int'(sn_rxdat_sent[0].data_id) != plan.first)
      fail($sformatf("%s: beat %0d driven first, planned %0d", what, sn_rxdat_sent[0].data_id, plan.first));
    if (sn_rxdat_sent_at[1] - sn_rxdat_sent_at[0] != longint'(plan.spacing))
      fail($sformatf("%s: beats driven %0d cycles apart, planned %0d", what,
                     sn_rxdat_sent_at[1] - sn_rxdat_sent_at[0], plan.spacing));
    foreach (sn_rxdat_sent[i])
      if (sn_rxdat_sent[i].resp_err != plan.resp_err[sn_rxdat_sent[i].data_id])
        fail($sformatf("%s: beat %0d driven with RespErr %0d", what, sn_rxdat_sent[i].data_id,
                       sn_rxdat_sent[i].resp_err));
  end

  // the requester's beats and the log
  for (int beat = 0; beat < 2; beat++)
    if (env.requester[node].last_beat_err[beat] != expected_err)
      fail($sformatf("%s: CompData beat %0d carries RespErr %0d, expected %0d", what, beat,
                     env.requester[node].last_beat_err[beat], expected_err));
  if (rhn_dpi_mem_errors() != expected_logs)
    fail($sformatf("%s: model predicts %0d log events, expected %0d", what, rhn_dpi_mem_errors(), expected_logs));
  expect_model_log(what);
  request_wait(node, ReqEvict, la);
endtask

// DERR or NDERR on one beat of a home read and EXOK on the other, in either beat order, back to back and apart
task automatic test_mem_read_error_after_exok();
  resp_err_e errors[2] = '{RespErrDerr, RespErrNderr};
  int spacings[2] = '{1, 4};
  set_config(AllRequesters, AllRequesters & ~(32'h1 << 4));
  for (int round = 0; round < 16; round++) begin
    sn_read_plan_t plan;
    int bad_beat = (round / 2) % 2;
    plan.resp_err[bad_beat] = errors[round % 2];
    plan.resp_err[1 - bad_beat] = RespErrExOk;
    plan.first = 1 - (round / 4) % 2;
    plan.spacing = spacings[round / 8];
    planned_home_read(4, line_of(940 + round), plan,
                      $sformatf("round %0d, %s on beat %0d, beat %0d first, %0d cycles apart", round,
                                plan.resp_err[bad_beat].name(), bad_beat, plan.first, plan.spacing));
  end
endtask

// EXOK on the memory port's inputs is OK: home read data, the Comp of a memory write and the ReadReceipt of a
// DMT read
task automatic test_mem_exok_not_error();
  rhn_subordinate memory = subordinate_model();
  int writes = rhn_dpi_path_count(PathWriteNoSnp);
  int writebacks = rhn_dpi_path_count(PathWriteBack);
  int direct;
  if (memory == null) return;
  set_config(AllRequesters, AllRequesters & ~(32'h1 << 4));
  for (int round = 0; round < 4; round++) begin
    sn_read_plan_t plan;
    plan.resp_err = '{RespErrExOk, RespErrExOk};
    plan.first = round % 2;
    plan.spacing = round < 2 ? 1 : 3;
    planned_home_read(4, line_of(960 + round), plan,
                      $sformatf("EXOK on both beats, beat %0d first, %0d cycles apart", plan.first, plan.spacing));
  end

  // memory writes
  memory.comp_errs.push_back(RespErrExOk);
  request_wait(16, ReqWriteNoSnpFull, line_of(964), 0, env.rng.line(), AllBytes);
  wait_quiet();
  expect_path(PathWriteNoSnp, writes, 1, "WriteNoSnpFull");
  expect_model_log("EXOK on the Comp of a WriteNoSnpFull");

  request_wait(5, ReqReadUnique, line_of(965));
  store_random(5, line_of(965));
  memory.comp_errs.push_back(RespErrExOk);
  request_wait(5, ReqWriteBackFull, line_of(965));
  wait_quiet();
  expect_path(PathWriteBack, writebacks, 1, "WriteBackFull");
  expect_model_log("EXOK on the Comp of a writeback");

  // DMT reads, the I/O read ordered
  set_config(AllRequesters, AllRequesters);
  direct = rhn_dpi_path_count(PathDirect);
  env.requester[4].last_beat_err = '{-1, -1};
  memory.receipt_errs.push_back(RespErrExOk);
  request_wait(4, ReqReadShared, line_of(966));
  wait_quiet();
  for (int beat = 0; beat < 2; beat++)
    if (env.requester[4].last_beat_err[beat] != int'(RespErrOk))
      fail($sformatf("DMT read with EXOK ReadReceipt: beat %0d RespErr %0d", beat,
                     env.requester[4].last_beat_err[beat]));
  expect_model_log("EXOK on the ReadReceipt of a DMT ReadShared");
  env.requester[16].last_beat_err = '{-1, -1};
  memory.receipt_errs.push_back(RespErrExOk);
  request_wait(16, ReqReadOnce, line_of(967), 2);
  wait_quiet();
  for (int beat = 0; beat < 2; beat++)
    if (env.requester[16].last_beat_err[beat] != int'(RespErrOk))
      fail($sformatf("ordered DMT ReadOnce with EXOK ReadReceipt: beat %0d RespErr %0d", beat,
                     env.requester[16].last_beat_err[beat]));
  expect_model_log("EXOK on the ReadReceipt of an ordered DMT ReadOnce");
  expect_path(PathDirect, direct, 2, "DMT reads");

  if (memory.comp_errs.size() != 0 || memory.receipt_errs.size() != 0 || memory.read_plans.size() != 0)
    fail("a planned RespErr was never sent");
endtask

// the log must be empty, and is cleared if it is not so that the next check starts clean
task automatic expect_log_empty(string what);
  logic [31:0] status;
  logic [31:0] info;
  apb_read(RegErrStatus, status);
  if (status[0]) begin
    apb_read(RegErrInfo, info);
    fail($sformatf("%s: code %0d node %0d txn %0d entry %0d logged, expected none", what, status[7:4], info[6:0],
                   info[15:8], info[21:16]));
    apb_write(RegErrStatus, 32'h3);
  end
endtask

// one B response offered with the given BID and BRESP, which must be dropped and logged as an unexpected response
task automatic unexpected_b(int bid, logic [1:0] bresp, string what);
  longint start = cycle;
  int taken = env.axi.injected_b_taken;
  string name = $sformatf("%s, BID %0d BRESP %0d", what, bid, bresp);
  env.axi.inject_bresp = bresp;
  env.axi.inject_bid = bid;
  while (env.axi.injected_b_taken == taken && cycle - start < 200) @(posedge clk);
  if (env.axi.injected_b_taken == taken) begin
    fail($sformatf("%s: BREADY never rose for the B response", name));
    return;
  end
  expect_error(7, int'(MemoryNodeId), 128 + bid, bid % 64, name);
endtask

// B responses whose BID is no write slot, names a write slot with no write outstanding, or names the slot of a
// write that still holds W beats back, each with BRESP OKAY and SLVERR
task automatic test_axi_unexpected_b();
  logic [1:0] codes[2] = '{AxiOkay, AxiSlvErr};
  int beyond[3] = '{AxiWriteSlots, 77, (1 << AxiIdWidth) - 1};
  int edge_slots[3] = '{0, 13, AxiWriteSlots - 1};
  int idle_slots[$];
  set_config(AllRequesters, 0);

  // one write first, so that its slot has been used and freed
  request_wait(16, ReqWriteNoSnpFull, line_of(1200), 0, env.rng.line(), AllBytes);
  wait_quiet();
  idle_slots.push_back(env.axi.last_write_id);
  foreach (edge_slots[i]) if (edge_slots[i] != env.axi.last_write_id) idle_slots.push_back(edge_slots[i]);

  // IDs of no write slot, idle slice
  foreach (beyond[i])
    foreach (codes[k]) unexpected_b(beyond[i], codes[k], "BID beyond the write slots");

  // write slots with no write outstanding, idle slice
  foreach (idle_slots[i])
    foreach (codes[k]) unexpected_b(idle_slots[i], codes[k], "BID of a free write slot");
  expect_log_empty("after the free-slot B responses");
  request_wait(17, ReqWriteNoSnpFull, line_of(1201), 0, env.rng.line(), AllBytes);
  request_wait(17, ReqReadNoSnp, line_of(1201));
  wait_quiet();
  expect_log_empty("write after the free-slot B responses");

  // a write past its AW handshake with no W beat or one W beat taken
  for (int round = 0; round < 4; round++) begin
    longint la = line_of(1202 + round);
    int writer = 16 + round;
    int held_beats = round / 2;
    line_data_t value = env.rng.line();
    string what = $sformatf("write with %0d of 2 W beats taken", held_beats);
    longint start = cycle;
    int slot = -1;
    env.axi.w_beat_budget = held_beats;
    request(writer, ReqWriteNoSnpFull, la, 0, value, AllBytes);
    while (slot < 0 && cycle - start < 2000) begin
      @(posedge clk);
      foreach (env.axi.writes[i])
        if (env.axi.writes[i].la == la && env.axi.writes[i].aw_taken && env.axi.writes[i].beats == held_beats)
          slot = int'(env.axi.writes[i].id);
    end
    if (slot < 0) begin
      fail($sformatf("%s: no AW handshake with the W beats held", what));
      env.axi.w_beat_budget = -1;
      continue;
    end

    // WREADY stays low until the log has been checked
    unexpected_b(slot, codes[round % 2], what);

    // the write then completes through its own B
    env.axi.w_beat_budget = -1;
    wait_quiet();
    expect_log_empty($sformatf("%s, after its own B", what));
    if (env.requester[writer].busy[la]) fail($sformatf("%s: the requester's write never completed", what));
    else if (env.requester[writer].last_resp_err != int'(RespErrOk))
      fail($sformatf("%s: the requester saw RespErr %0d", what, env.requester[writer].last_resp_err));
    if (!env.axi.mem.exists(la) || env.axi.mem[la] != value)
      fail($sformatf("%s: memory does not hold the data written", what));
    request_wait(19, ReqReadNoSnp, la);
  end
  wait_quiet();
  check_idle_status();
  $display("tb: %0d B responses injected, %0d W beats taken before AWREADY", env.axi.injected_b_taken,
           env.axi.early_beats);
endtask
