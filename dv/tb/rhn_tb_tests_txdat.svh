// TXDAT shared by the data buffer and the memory port (axi)
typedef struct {
  int id;
  int beat;
  int target;
  int txn;
  data_t data;
  longint taken;
  int passed;
} return_beat_t;

localparam int ReturnQueueDepth = 4;
localparam int SourceNone = 0;
localparam int SourceMemory = 1;
localparam int SourceBuffer = 2;

bit return_check_on;
return_beat_t return_queue[$];
bit return_known[AxiReadSlots];
int return_target[AxiReadSlots];
int return_txn[AxiReadSlots];
int return_beats_in[AxiReadSlots];
int return_last_source;
longint return_credits_upto[3];
longint return_flits_upto;

// results
longint return_cycles;
longint return_checked;
longint return_no_credit;
longint return_memory_beats;
longint return_buffer_beats;
longint return_contended;
longint return_failures;
longint return_idle;
longint return_buffer_twice;
int return_passed_max;

function automatic string return_beat_name(return_beat_t beat);
  return $sformatf("memory beat %0d of ARID %0d to requester %0d txn %0d (R beat at cycle %0d)", beat.beat, beat.id,
                   beat.target, beat.txn, beat.taken);
endfunction

function automatic void return_fail(string message);
  return_failures++;
  fail(message);
endfunction

function automatic void return_pop(int index);
  if (return_queue[index].passed > return_passed_max) return_passed_max = return_queue[index].passed;
  return_queue.delete(index);
endfunction

// Called every cycle from sample_outputs. A flit on TXDAT was chosen one cycle earlier, so the queue and the
// credits are checked as they stood in that cycle. Credits are counted in every test, because the slice holds
// them from link-up on.
function automatic void check_txdat_return(bit rn_up);
`ifdef RHN_AXI
  longint chosen = cycle - 1;
  bit held = return_credits_upto[2] > return_flits_upto;
  bit ready;
  int source = SourceNone;
  int match = -1;

  if (return_check_on) begin
    ready = return_queue.size() > 0 && return_queue[0].taken < chosen;
    return_cycles++;
    if (!held) return_no_credit++;

    // source of the flit by requester and TxnID
    if (txdat_valid) begin
      foreach (return_queue[i])
        if (match < 0 && int'(txdat_flit.tgt_id) == return_queue[i].target &&
            int'(txdat_flit.txn_id) == return_queue[i].txn)
          match = i;
      if (match < 0) begin
        source = SourceBuffer;
        return_buffer_beats++;
      end else begin
        return_beat_t beat = return_queue[match];
        source = SourceMemory;
        return_memory_beats++;
        if (match != 0)
          return_fail($sformatf("TXDAT at cycle %0d carries %s ahead of the queue head, %s", cycle,
                                return_beat_name(beat), return_beat_name(return_queue[0])));
        else if (beat.taken >= chosen)
          return_fail($sformatf("TXDAT at cycle %0d carries %s, before it could head the read data queue", cycle,
                                return_beat_name(beat)));
        if (int'(txdat_flit.data_id) != beat.beat || txdat_flit.data != beat.data)
          return_fail($sformatf("TXDAT at cycle %0d carries data_id %0d with other data than %s", cycle,
                                txdat_flit.data_id, return_beat_name(beat)));
      end
    end

    // alternation while a memory beat is ready
    if (ready && held) begin
      return_checked++;
      if (source == SourceNone) begin
        return_idle++;
        return_fail($sformatf(
            "TXDAT idle at cycle %0d although %s was ready at cycle %0d with a credit held (%0d beats queued)",
            cycle, return_beat_name(return_queue[0]), chosen, return_queue.size()));
      end else if (source == SourceBuffer) begin
        return_contended++;
        return_queue[0].passed++;
        if (return_last_source == SourceBuffer) begin
          return_buffer_twice++;
          return_fail($sformatf(
              "TXDAT at cycle %0d carries data buffer beat %0d to requester %0d txn %0d after a data buffer beat, while %s was ready at cycle %0d with a credit held",
              cycle, txdat_flit.data_id, txdat_flit.tgt_id, txdat_flit.txn_id, return_beat_name(return_queue[0]),
              chosen));
        end
      end
    end

    if (trace_level >= 2 && source == SourceMemory)
      $display("tb @%0d: TXDAT beat from the memory port, R beat at cycle %0d", cycle, return_queue[match].taken);
    if (trace_level >= 2 && source == SourceBuffer)
      $display("tb @%0d: TXDAT beat from the data buffer, %0d memory beats queued, head ready %0d", cycle,
               return_queue.size(), ready);
    if (source == SourceMemory) return_pop(match);
    if (source != SourceNone) return_last_source = source;
    if (return_queue.size() > ReturnQueueDepth)
      return_fail($sformatf("%0d beats in the read data queue at the end of cycle %0d", return_queue.size(), chosen));

    // return record from the model
    if (env.axi.read_issued) begin
      int id = env.axi.last_read_id;
      int target;
      int txn;
      int sends = rhn_dpi_read_slot_return(id, target, txn);
      return_known[id] = sends == 1;
      return_target[id] = target;
      return_txn[id] = txn;
      return_beats_in[id] = 0;
      if (sends == 0)
        return_fail($sformatf("ARID %0d at cycle %0d returns its data through the data buffer, which this check cannot follow",
                              id, cycle));
    end

    // R beats into the queue
    if (axi_out.rvalid && m_axi_rready) begin
      int id = int'(axi_out.rid);
      if (!return_known[id]) begin
        return_fail($sformatf("R beat of ARID %0d at cycle %0d has no return record", id, cycle));
      end else begin
        return_queue.push_back('{id: id, beat: return_beats_in[id], target: return_target[id], txn: return_txn[id],
                                 data: axi_out.rdata, taken: cycle, passed: 0});
        if (++return_beats_in[id] == 2) return_known[id] = 0;
        if (trace_level >= 2)
          $display("tb @%0d: R beat of ARID %0d for requester %0d txn %0d", cycle, id, return_target[id],
                   return_txn[id]);
      end
    end
  end

  // TXDAT holds a credit when more credits came back up to two cycles ago than flits have left up to now
  return_credits_upto[2] = return_credits_upto[1];
  return_credits_upto[1] = return_credits_upto[0];
  if (rn_up && txdat_crd) return_credits_upto[0]++;
  if (rn_up && txdat_valid) return_flits_upto++;
  if (!rn_up) begin
    return_credits_upto = '{default: 0};
    return_flits_upto = 0;
  end
`endif
endfunction

task automatic start_txdat_return_check();
  return_queue.delete();
  return_known = '{default: 0};
  return_last_source = SourceNone;
  return_check_on = 1;
endtask

task automatic report_txdat_return_check();
  return_check_on = 0;
  foreach (return_queue[i]) if (return_queue[i].passed > return_passed_max) return_passed_max = return_queue[i].passed;
  $display("tb: TXDAT return check over %0d cycles: %0d cycles with a memory beat ready and a credit held, %0d without a credit",
           return_cycles, return_checked, return_no_credit);
  $display("tb: %0d memory port beats and %0d data buffer beats on TXDAT, %0d data buffer beats sent past a ready memory beat, at most %0d past one memory beat",
           return_memory_beats, return_buffer_beats, return_contended, return_passed_max);
  $display("tb: %0d failures, TXDAT idle %0d times and a second data buffer beat %0d times with a memory beat ready",
           return_failures, return_idle, return_buffer_twice);
  if (return_queue.size() != 0) fail($sformatf("%0d memory beats never left on TXDAT", return_queue.size()));
endtask

// A cluster's random choices seldom meet a line it holds unique, so few lines become dirty and fewer are written
// back. Every few cycles a random cluster therefore writes back a dirty line it holds, or else stores into a
// unique one.
function automatic void dirty_and_write_back();
  rhn_requester cluster = env.requester[env.rng.range(0, NumClusters - 1)];
  longint unique_line = -1;
  foreach (cluster.state[la]) begin
    if (!cluster.line_free(la) || (cluster.wb_valid.exists(la) && cluster.wb_valid[la])) continue;
    if (cluster.state[la] inside {CacheStUd, CacheStSd} && cluster.outstanding < cluster.max_outstanding &&
        cluster.retry_queue.size() == 0) begin
      void'(cluster.issue(ReqWriteBackFull, la));
      return;
    end
    if (unique_line < 0 && cluster.state[la] == CacheStUc) unique_line = la;
  end
  if (unique_line >= 0) cluster.store(unique_line, env.rng.line(), cluster.random_mask());
endfunction

// Random traffic on 256 coherent and 16 I/O lines from every requester, with a 20 to 60 cycle memory that
// interleaves R beats and answers writes in any order, and TXDAT credits returned at once. Writebacks are
// all WriteBackFull, because a read merged with partial snoop data takes its memory beats into the data buffer
// at a time the ports do not show.
task automatic test_txdat_return_alternation();
`ifdef RHN_AXI
  for (int i = 0; i < 256; i++) env.lines.push_back(line_of(6000 + i * 37));
  for (int i = 0; i < 16; i++) env.io_lines.push_back(line_of(110000 + i));
  env.snoop_random = 1;
  env.full_writebacks = 1;
  slow_memory(20, 60);
  env.axi.ar_ready_percent = 100;
  env.axi.aw_ready_percent = 100;
  env.axi.w_ready_percent = 100;
  env.axi.r_valid_percent = 100;
  env.axi.b_valid_percent = 100;
  env.axi.interleave_percent = 50;
  for (int i = ChSnp; i <= ChDat; i++) begin
    depth[i] = MaxHeld;
    consume_percent[i] = 100;
    credit_percent[i] = 100;
  end
  set_config(env.rng.next() & env.rng.next() & AllRequesters, 0);

  start_txdat_return_check();
  issue_percent = 15;
  traffic_on = 1;
  for (int elapsed = 0; elapsed < 8000; elapsed += 8) begin
    wait_cycles(8);
    dirty_and_write_back();
  end
  traffic_on = 0;
  wait_quiet();
  report_txdat_return_check();

  // the load must have met the rule
  if (return_no_credit != 0) fail($sformatf("TXDAT held no credit in %0d cycles", return_no_credit));
  if (return_checked < 1000)
    fail($sformatf("only %0d cycles with a memory beat ready, fewer than 1,000", return_checked));
  if (return_contended < 100)
    fail($sformatf("only %0d data buffer beats sent past a ready memory beat, fewer than 100", return_contended));
`else
  fail("txdat_return_alternation needs the axi variant");
`endif
endtask
