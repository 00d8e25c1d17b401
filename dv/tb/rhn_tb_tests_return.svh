// waits until the memory port has issued a read of the line in or after cycle since
task automatic wait_line_read(longint la, longint since, int limit = 4000);
  longint start = cycle;
  while (env.sub.event_at(MemReadIssued, la, since) < 0) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("no memory read of line %h within %0d cycles", la, limit));
      finish_test();
    end
  end
endtask

function automatic int io_outstanding();
  int total = 0;
  for (int node = NumClusters; node < NumRequesters; node++) total += env.requester[node].outstanding;
  return total;
endfunction

// Fifty-nine reads with CompAck wait 3,000 cycles at memory, so that the general pool keeps one free entry.
// Eight ReadOnce without CompAck then take it in turn while the data of the ones before is held at memory.
task automatic test_read_entry_reuse();
  int reader[8] = '{16, 16, 17, 18, 18, 16, 19, 17};
  int same = rhn_dpi_entry_reuse(1);
  int other = rhn_dpi_entry_reuse(0);
  int early = rhn_dpi_early_retired();
  longint since;
  logic [31:0] status;
  bit idle_seen;

  set_config(AllRequesters, AllRequesters);
  env.sub.log_events = 1;
  slow_memory(3000, 3000);
  since = cycle;
  for (int i = 0; i < 59; i++) request(i % 15, ReqReadShared, line_of(4000 + i));
  for (int i = 0; i < 59; i++) wait_line_read(line_of(4000 + i), since);
  slow_memory(80, 160);

  since = cycle;
  for (int k = 0; k < 8; k++) begin
    env.sub.read_hold[line_of(4300 + k)] = 1600 - 150 * k;
    request(reader[k], ReqReadOnce, line_of(4300 + k));
    wait_line_read(line_of(4300 + k), since);
    wait_cycles(20);
  end
  wait_quiet();
  same = rhn_dpi_entry_reuse(1) - same;
  other = rhn_dpi_entry_reuse(0) - other;
  early = rhn_dpi_early_retired() - early;
  $display("tb: %0d reads retired before their data, entry reused with data outstanding %0d times by the same requester and %0d by another",
           early, same, other);
  for (int k = 0; k < 8; k++)
    $display("tb: ReadOnce of requester %0d read at cycle %0d, data from memory at cycle %0d, DBID %0d", reader[k],
             env.sub.event_at(MemReadIssued, line_of(4300 + k), since),
             env.sub.event_at(MemReadDone, line_of(4300 + k), since), env.requester[reader[k]].dbid_of[line_of(4300 + k)]);
  if (same == 0) fail("no entry was reused by the same requester while its read data was outstanding");
  if (other == 0) fail("no entry was reused by another requester while its read data was outstanding");

  // Idle must wait for read data that no entry holds any more. The reads are home reads on dmt, because the data
  // of a direct read does not pass the slice.
  if (!AxiVariant) set_config(AllRequesters, 0);
  for (int k = 0; k < 4; k++) env.sub.read_hold[line_of(4310 + k)] = 600;
  since = cycle;
  for (int k = 0; k < 4; k++) request(16 + k, ReqReadOnce, line_of(4310 + k));
  for (int k = 0; k < 4; k++) wait_line_read(line_of(4310 + k), since);
  wait_cycles(10);
  set_quiesce(1);
  idle_seen = 0;
  while (io_outstanding() > 0) begin
    apb_read(RegStatus, status);
    // the status is that of a cycle before the read completed, so only data still due now makes IDLE wrong
    if (status[StatusIdle] && io_outstanding() > 0 && !idle_seen) begin
      idle_seen = 1;
      fail($sformatf("RHN_STATUS.IDLE set at cycle %0d while read data was still due from memory", cycle));
    end
    wait_cycles(20);
  end
  wait_quiet();
  check_idle_status();
  set_quiesce(0);
endtask

// A home read held at memory, then a WriteBackFull, a WriteUniqueFull and a ReadUnique that snoops a sharer,
// each on the line of the held read. On axi the later transaction runs while the read is outstanding, and its
// memory access waits for the read's last beat.
task automatic test_home_read_same_line();
  set_config(AllRequesters, 0);
  env.sub.log_events = 1;
  for (int round = 0; round < 3; round++) begin
    longint la = line_of(4400 + round);
    longint since;
    longint read_at;
    longint read_done;
    longint next_access;
    longint later_done;
    longint snoop_at = -1;
    string what;

    case (round)
      0: begin
        request_wait(2, ReqReadUnique, la);
        store_random(2, la);
      end
      2: request_wait(5, ReqReadShared, la);
      default: ;
    endcase
    env.sub.read_hold[la] = 600;
    since = cycle;
    case (round)
      0: request(16, ReqReadNoSnp, la);
      1: request(17, ReqReadOnce, la);
      default: request(19, ReqReadOnce, la);
    endcase
    wait_line_read(la, since);
    wait_cycles(10);

    case (round)
      0: begin
        what = "WriteBackFull";
        request_wait(2, ReqWriteBackFull, la);
      end
      1: begin
        what = "WriteUniqueFull";
        request_wait(18, ReqWriteUniqueFull, la, 0, env.rng.line(), AllBytes);
      end
      default: begin
        what = "ReadUnique over a sharer";
        request_wait(6, ReqReadUnique, la);
        snoop_at = env.snoop_seen_at.exists(la) && env.snoop_seen_at[la] >= since ? env.snoop_seen_at[la] : -1;
      end
    endcase
    later_done = cycle;
    wait_quiet();

    read_at = env.sub.event_at(MemReadIssued, la, since);
    read_done = env.sub.event_at(MemReadDone, la, since);
    next_access = round == 2 ? env.sub.event_at(MemReadIssued, la, since, 1) : env.sub.event_at(MemWriteIssued, la, since);
    $display("tb: %s on a line read at cycle %0d with data at cycle %0d: requester done at %0d, snoop at %0d, next memory access at %0d",
             what, read_at, read_done, later_done, snoop_at, next_access);
    if (next_access <= read_done)
      fail($sformatf("%s: memory access at cycle %0d, not after the held read's last beat at %0d", what, next_access,
                     read_done));
    if (AxiVariant && round < 2 && later_done >= read_done)
      fail($sformatf("%s completed at cycle %0d, after the held read's data at %0d, so it never met the outstanding read",
                     what, later_done, read_done));
    if (AxiVariant && round == 2 && (snoop_at < 0 || snoop_at >= read_done))
      fail($sformatf("%s snooped at cycle %0d, not while the held read was outstanding (data at %0d)", what, snoop_at,
                     read_done));
  end
  request_wait(8, ReqReadShared, line_of(4400));
  request_wait(9, ReqReadShared, line_of(4401));
endtask

// TXDAT gets no credit for 500 cycles while about a hundred reads return from memory. TXRSP lane 0 gets none for
// the first 200, so ordered reads wait for their ReadReceipt. A ReadUnique over a sharer gets RespSepData while
// its DataSepResp waits, and a second ReadUnique of that line must not snoop the first reader before its data.
task automatic test_txdat_starved_reads();
  longint shared_line = line_of(4500);
  longint start;
  longint txdat_start;
  longint reads_start;
  longint held_start;
  longint beats_start;
  int beats_during;
  int txdat_during;
  int reads_during;
  int held_during;

  set_config(AllRequesters, 0);
  env.sub.log_events = 1;
  for (int node = 16; node < 20; node++) env.requester[node].max_outstanding = 32;
  request_wait(1, ReqReadShared, shared_line);
  wait_quiet();

  credit_percent[ChDat] = 0;
  credit_percent[ChRsp0] = 0;
  start = cycle;
  txdat_start = flits_out[ChDat];
  reads_start = env.sub.reads_done;
  held_start = AxiVariant ? env.axi.r_held_cycles : 0;
  beats_start = AxiVariant ? env.axi.r_beats_taken : 0;
  for (int i = 0; i < 96; i++)
    request(16 + i % 4, i % 3 == 0 ? ReqReadNoSnp : ReqReadOnce, line_of(4600 + i), i % 5 == 0 ? 2 : 0);
  env.requester[3].early_comp_ack = 1;
  request(3, ReqReadUnique, shared_line);
  for (int node = 8; node < 12; node++) request(node, ReqReadShared, line_of(4700 + node));
  while (cycle - start < 200) @(posedge clk);
  credit_percent[ChRsp0] = 100;
  wait_cycles(20);
  request(4, ReqReadUnique, shared_line);
  while (cycle - start < 500) @(posedge clk);
  txdat_during = int'(flits_out[ChDat] - txdat_start);
  reads_during = env.sub.reads_done - reads_start;
  held_during = AxiVariant ? int'(env.axi.r_held_cycles - held_start) : 0;
  beats_during = AxiVariant ? int'(env.axi.r_beats_taken - beats_start) : 0;
  credit_percent[ChDat] = 100;
  wait_quiet();

  $display("tb: TXDAT without credits for 500 cycles: %0d TXDAT flits, %0d reads and %0d R beats returned by memory, RVALID held %0d cycles (longest %0d)",
           txdat_during, reads_during, beats_during, held_during, AxiVariant ? env.axi.r_held_longest : 0);
  if (txdat_during > MaxHeld) fail($sformatf("%0d TXDAT flits left on at most %0d credits", txdat_during, MaxHeld));

  // On axi the port takes no more R beats than it has sent on TXDAT plus the four its queue holds. On dmt the
  // data buffer takes every read.
  if (AxiVariant) begin
    if (held_during == 0) fail("RREADY never held back a read beat while TXDAT had no credits");
    if (beats_during > txdat_during + 4)
      fail($sformatf("%0d R beats taken while only %0d TXDAT flits left, beyond the read data queue of four",
                     beats_during, txdat_during));
  end else if (reads_during < 16) begin
    fail($sformatf("only %0d reads returned from memory while TXDAT was stopped", reads_during));
  end
  $display("tb: cluster 3 sent CompAck at cycle %0d after RespSepData, had its data at %0d, and was snooped at %0d",
           env.requester[3].early_ack_at, env.requester[3].data_done_at, env.snoop_seen_at[shared_line]);
  if (env.requester[3].early_ack_at == 0) fail("cluster 3 never sent its CompAck ahead of its data");
  if (env.snoop_seen_at[shared_line] < env.requester[3].data_done_at)
    fail("cluster 3 was snooped for the second ReadUnique before its own data had arrived");
  if (env.requester[4].get_state(shared_line) != CacheStUc || env.requester[3].get_state(shared_line) != CacheStI)
    fail("the second ReadUnique did not leave the line unique with its own requester");

  // random traffic with TXDAT stopped in bursts, by withheld credits or by flits left unconsumed
  begin
    longint stop;
    int stalls = 0;
    for (int i = 0; i < 256; i++) env.lines.push_back(line_of(5200 + i * 37));
    for (int i = 0; i < 32; i++) env.io_lines.push_back(line_of(100000 + i));
    env.snoop_random = 1;
    set_config(env.rng.next() & AllRequesters, 0);
    held_start = AxiVariant ? env.axi.r_held_cycles : 0;
    issue_percent = 15;
    traffic_on = 1;
    stop = cycle + 8000;
    while (cycle < stop) begin
      wait_cycles(env.rng.range(20, 300));
      if (env.rng.chance(50)) consume_percent[ChDat] = 0;
      else credit_percent[ChDat] = 0;
      wait_cycles(env.rng.range(50, 400));
      consume_percent[ChDat] = 100;
      credit_percent[ChDat] = 100;
      stalls++;
    end
    traffic_on = 0;
    wait_quiet();
    $display("tb: random traffic with %0d TXDAT stops, RVALID held %0d cycles, %0d requests completed", stalls,
             AxiVariant ? int'(env.axi.r_held_cycles - held_start) : 0, env.completed);
  end
endtask

// An I/O read without CompAck whose memory data carries SLVERR or DECERR on its first or second beat, held at
// memory until after its entry has retired and been given to other requests. Then a home read merged with partial
// snoop data, whose second beat carries the error.
task automatic test_axi_read_error_retired();
  logic [1:0] codes[2] = '{AxiSlvErr, AxiDecErr};
  set_config(AllRequesters, 0);
  env.sub.log_events = 1;
  for (int round = 0; round < 4; round++) begin
    longint la = line_of(4800 + round);
    int reader = 16 + round;
    int order = round % 2 ? 2 : 0;
    int txn;
    int early = rhn_dpi_early_retired();
    longint since;

    env.axi.read_error_resp = codes[round % 2];
    env.axi.read_error_beat = round == 1 || round == 2;
    env.sub.fail_reads = 1;
    env.sub.read_hold[la] = 400;
    since = cycle;
    txn = env.requester[reader].issue(round < 2 ? ReqReadOnce : ReqReadNoSnp, la, order);
    if (txn < 0) fail($sformatf("requester %0d could not issue its read", reader));
    wait_line_read(la, since);
    for (int k = 0; k < 6; k++) request(8 + k, ReqReadShared, line_of(4810 + 8 * round + k));
    while (env.requester[reader].busy[la]) @(posedge clk);
    wait_quiet();
    $display("tb: read of requester %0d txn %0d: ARID %0d issued at cycle %0d, error beat from memory by cycle %0d, %0d reads retired early",
             reader, txn, env.axi.last_read_error_id, env.sub.event_at(MemReadIssued, la, since),
             env.sub.event_at(MemReadDone, la, since), rhn_dpi_early_retired() - early);
    if (rhn_dpi_early_retired() == early) fail("the read's entry did not retire before its data arrived");
    if (env.requester[reader].last_resp_err != int'(RespErrDerr))
      fail($sformatf("RRESP %0d not passed on as DERR", codes[round % 2]));
    expect_error(9, reader, txn, env.axi.last_read_error_id, "AXI read error on a retired entry");
  end

  // the merged line carries DERR on both beats
  begin
    longint la = line_of(4808);
    int partial = rhn_dpi_path_count(PathSnoopPartial);
    set_config(0, 0);
    request_wait(5, ReqReadUnique, la);
    store_random(5, la);
    env.axi.read_error_resp = AxiSlvErr;
    env.axi.read_error_beat = 1;
    env.sub.fail_reads = 1;
    request(6, ReqReadClean, la);
    wait_cycles(1);
    request(5, ReqWriteBackPtl, la);
    wait_quiet();
    expect_path(PathSnoopPartial, partial, 1, "read merged with partial snoop data");
    if (env.requester[6].last_resp_err != int'(RespErrDerr)) fail("merged read with an R error not passed on as DERR");
    expect_error(9, 6, env.requester[6].last_txn, env.axi.last_read_error_id, "AXI read error on a merged read");
    env.axi.read_error_beat = -1;
  end
endtask

// A reset while reads wait at memory and TXDAT has had no credit for 450 cycles or more, so that returned data
// waits in the slice. The memory is reset with the slice. In the first cycle after the reset an APB read, a request flit
// without a credit and, on axi, an R beat with an ID from before the reset are offered.
task automatic test_reset_mid_read();
  logic [31:0] id;
  logic [31:0] expected_id;
  int set_bits = $clog2(NumSets);
  int stale_rid = -1;
  expected_id = 32'h1000_0000 | (32'd4 << 12) | (32'(set_bits) << 8) | 32'(NumEntries);

  set_config(AllRequesters, 0);
  env.sub.log_events = 1;
  slow_memory(400, 600);
  for (int node = 16; node < 20; node++) env.requester[node].max_outstanding = 16;
  for (int i = 0; i < 48; i++) request(i < 16 ? i : 16 + i % 4, i < 16 ? ReqReadShared : ReqReadOnce, line_of(5000 + i));
  wait_cycles(100);
  credit_percent[ChDat] = 0;
  wait_cycles(450 + env.rng.range(0, 200));
  if (AxiVariant) $display("tb: RVALID waited %0d cycles for RREADY before the reset", env.axi.r_held_cycles);
  $display("tb: reset with %0d reads outstanding at memory", env.sub.reads_outstanding());
  if (env.sub.reads_outstanding() == 0) fail("no read outstanding at memory when the reset came");
  else if (AxiVariant) stale_rid = int'(env.axi.reads[0].id);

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
  credit_percent[ChDat] = 100;
  slow_memory(80, 160);
  env.sub.log_events = 1;
`ifdef RHN_AXI
  // The slice flags an R beat for a free read slot with an assertion, as the specification says, so assertions
  // are off from here until the beat has been taken.
  if (stale_rid >= 0) begin
    $assertoff;
    env.axi.inject_rid = stale_rid;
  end
  running = 1;
`endif
  @(posedge clk);
  rst_n <= 1'b1;

  raw_req_active = 1;
  rxreq_valid <= 1'b1;
  begin
    req_flit_t flit = '0;
    flit.tgt_id = HomeNodeId;
    flit.src_id = node_id_t'(16);
    flit.txn_id = 8'd3;
    flit.opcode = ReqReadOnce;
    flit.addr = pa_t'(line_of(5000) << 6);
    flit.allow_retry = 1'b1;
    rxreq_flit <= flit;
  end
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= RegId;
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
    if (!pready) fail("APB read in the first cycle after reset never completed");
  end
  id = prdata;
  psel <= 1'b0;
  penable <= 1'b0;
  if (id != expected_id) fail($sformatf("RHN_ID after reset reads 0x%08h, expected 0x%08h", id, expected_id));
  begin
    longint start = cycle;
    while (rx_credits[ChReq] == 0 && cycle - start < 2000) @(posedge clk);
    if (rx_credits[ChReq] == 0) fail("no RXREQ credit after reset");
  end

`ifdef RHN_AXI
  // the beat from before the reset names a free read slot
  if (stale_rid >= 0) begin
    longint start = cycle;
    while (env.axi.injected_taken == 0 && cycle - start < 200) @(posedge clk);
    wait_cycles(4);
    $asserton;
    if (env.axi.injected_taken == 0) fail("the R beat offered after reset was never taken");
    else expect_error(8, int'(MemoryNodeId), stale_rid, stale_rid, "R beat for a free read slot after reset");
  end
`endif

  // the lines read before the reset, read again
  for (int i = 0; i < 48; i++) request(i < 16 ? i : 16 + i % 4, i < 16 ? ReqReadShared : ReqReadOnce, line_of(5000 + i));
  wait_quiet();
  if (env.completed < 48) fail($sformatf("only %0d of 48 reads completed after the reset", env.completed));

`ifdef RHN_AXI
  // an R beat whose ID names no outstanding read, with reads of other IDs in flight
  begin
    longint since = cycle;
    int taken = env.axi.injected_taken;
    for (int k = 0; k < 4; k++) env.sub.read_hold[line_of(5100 + k)] = 300;
    for (int k = 0; k < 4; k++) request(16 + k, ReqReadOnce, line_of(5100 + k));
    for (int k = 0; k < 4; k++) wait_line_read(line_of(5100 + k), since);
    stale_rid = 0;
    while (env.axi.read_outstanding(axi_id_t'(stale_rid))) stale_rid++;
    $assertoff;
    env.axi.inject_rid = stale_rid;
    while (env.axi.injected_taken == taken && cycle - since < 2000) @(posedge clk);
    wait_cycles(4);
    $asserton;
    if (env.axi.injected_taken == taken) fail("the R beat for a free read slot was never taken");
    wait_quiet();
    expect_error(8, int'(MemoryNodeId), stale_rid, stale_rid, "R beat for a free read slot");
  end
`endif
endtask
