package rhn_sf_tb_pkg;

  import rhn_pkg::*;
  import rhn_sf_ref_pkg::*;

  localparam int unsigned NumEntries = 64;
  localparam int unsigned ReserveSize = 4;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned TxnTimeout = 4000;
  localparam way_mask_t AllWays = '1;

  typedef enum int {
    TxFree,
    TxWaitRes,
    TxWaitAlloc,
    TxWaitUpdate,
    TxHold
  } tx_phase_e;

  typedef enum int {
    PlanNone,
    PlanState,
    PlanInvalidate
  } plan_e;

  typedef struct {
    tx_phase_e phase;
    line_t line;
    cluster_id_t requester;
    way_mask_t enable;
    bit allocate;
    plan_e plan;
    dir_state_t plan_state;
    bit hold;
    longint hold_until;
    longint start;
    bit closed;
    bit hit;
    dir_state_t seen_state;
    bit present;
    int unsigned way;
    bit pending;
    int unsigned replays;
    int unsigned victims;
  } txn_t;

  typedef struct {
    sf_req_t req;
    longint  not_before;
  } send_t;

  // a request in a bank queue and the cycle it was accepted in
  typedef struct {
    sf_req_t req;
    longint  cycle;
  } queued_t;

  typedef enum int {
    LookupPort,
    UpdatePort
  } port_e;

  typedef struct {
    int unsigned set;
    cluster_mask_t exit;
    way_mask_t disabled;
  } walk_req_t;

  typedef struct {
    sf_req_t req;
    longint issue;
    ref_alloc_t seen;
  } pend_t;

  typedef struct {
    bit valid;
    line_t line;
    bit claimed;
  } probe_rec_t;

  typedef struct {
    line_t  line;
    longint retire;
  } bi_t;

  typedef struct {
    longint cycle;
    line_t line;
    dir_state_t state;
  } victim_log_t;

  typedef struct {
    longint cycle;
    way_mask_t match;
    line_t lines[SfWays];
  } walk_log_t;

  // The flow, hazard, tracker and walker stand-ins around rhn_sf, with the
  // reference model that checks every result, done event, probe, victim and
  // walk of the filter.
  class sf_bench;

    virtual rhn_sf_tb_if vif;
    int unsigned num_sets;
    int unsigned set_bits;
    int unsigned bank_sets;

    // testbench state
    sf_ref model;
    int unsigned errors;
    longint unsigned rng_state;
    longint now;
    string test_name;

    txn_t txn[NumEntries];
    send_t send_q[2][$];
    walk_req_t walk_q[$];
    queued_t accepted[2][SfBanks][$];
    bit last_update[SfBanks];
    bit lookup_issued[longint];
    walk_req_t walks_in[SfBanks][$];
    pend_t pend[SfBanks][$];
    longint last_issue[SfBanks];
    probe_rec_t probe_rec[longint];
    bit avail_rec[longint];
    bit hit_rec[longint];
    bit expect_victim[longint];
    sf_victim_t expect_victim_data[longint];
    int live_count[line_t];
    bi_t bis[$];
    victim_log_t victim_log[$];
    walk_log_t walk_log[$];

    // ingress and hazard stand-ins
    bit reserve_refill_off;
    int unsigned bi_delay_min;
    int unsigned bi_delay_max;
    bit probe_hit_next;
    bit presenting[2];
    bit checking;

    // statistics
    int unsigned stat_txns;
    int unsigned stat_replays;
    int unsigned stat_victims;
    int unsigned stat_hits;
    int unsigned stat_pending;
    int unsigned stat_walks;
    int unsigned stat_contested;
    int unsigned stat_busy;
    int unsigned stat_probe_lost;
    int unsigned stat_probe_hit;
    int unsigned stat_reserve_short;
    int unsigned stat_both_ports;
    int unsigned stat_lookup_turn;
    int unsigned stat_back_to_back_victims;
    longint last_victim_cycle;

    function longint unsigned next_random();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 7;
      rng_state ^= rng_state << 17;
      return rng_state;
    endfunction

    function int unsigned random_below(int unsigned bound);
      return int'(next_random() % longint'(bound));
    endfunction

    function bit chance(int unsigned percent);
      return random_below(100) < percent;
    endfunction

    task fail(string message);
      errors++;
      $display("[%0t] %s: ERROR %s", $time, test_name, message);
      if (errors >= MaxErrors) $fatal(1, "FAIL: rhn_sf unit test, %0d errors", errors);
    endtask

    function line_t make_line(longint unsigned tag, int unsigned set);
      return line_t'((tag << set_bits) | set);
    endfunction

    function int unsigned set_of(line_t line);
      return int'(line % line_t'(num_sets));
    endfunction

    function int unsigned bank_of(line_t line);
      return int'(line % line_t'(SfBanks));
    endfunction

    function bit is_live(line_t line);
      return live_count.exists(line) && live_count[line] > 0;
    endfunction

    function void add_live(line_t line);
      if (live_count.exists(line)) live_count[line]++;
      else live_count[line] = 1;
    endfunction

    function void drop_live(line_t line);
      if (live_count.exists(line)) begin
        live_count[line]--;
        if (live_count[line] <= 0) live_count.delete(line);
      end
    endfunction

    function string state_text(dir_state_t state);
      return $sformatf(
          "sharers %h owner %0d/%0d unique %0d",
          state.sharers,
          state.owner_valid,
          state.owner,
          state.unique_owner
      );
    endfunction

    function string result_text(sf_result_t result);
      string state = state_text(result.state);
      return $sformatf(
          "hit %0d way %0d pending %0d %s", result.hit, result.way, result.alloc_pending, state
      );
    endfunction

    function string victim_text(sf_victim_t victim);
      string state = state_text(victim.state);
      return $sformatf("%h %s", victim.line, state);
    endfunction

    // requests of the flow stand-in
    function sf_req_t make_req(sf_op_e op, int unsigned entry);
      sf_req_t request;
      request = '0;
      request.op = op;
      request.entry = entry_id_t'(entry);
      request.line = txn[entry].line;
      request.allocate = txn[entry].allocate;
      request.requester = txn[entry].requester;
      request.way_enable = txn[entry].enable;
      if (op == SfUpdate) begin
        request.way = way_id_t'(txn[entry].way);
        request.invalidate = txn[entry].plan == PlanInvalidate;
        request.state = txn[entry].plan_state;
      end
      return request;
    endfunction

    function port_e port_of(sf_op_e op);
      return op == SfLookup ? LookupPort : UpdatePort;
    endfunction

    function void send(sf_op_e op, int unsigned entry, int unsigned delay);
      send_q[port_of(op)].push_back('{req: make_req(op, entry), not_before: now + delay});
    endfunction

    function int free_entry();
      for (int entry = 0; entry < NumEntries; entry++) begin
        if (txn[entry].phase == TxFree && !txn_waits_send(entry)) return entry;
      end
      return -1;
    endfunction

    function bit txn_waits_send(int unsigned entry);
      foreach (send_q[port, index]) begin
        if (send_q[port][index].req.entry == entry_id_t'(entry)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int start_txn(line_t line, cluster_id_t requester, way_mask_t enable, bit allocate,
                           plan_e plan, dir_state_t plan_state, bit hold, int unsigned delay);
      int entry = free_entry();
      if (entry < 0) return -1;
      txn[entry] = '{
          phase: TxWaitRes,
          line: line,
          requester: requester,
          enable: enable,
          allocate: allocate,
          plan: plan,
          plan_state: plan_state,
          hold: hold,
          hold_until: 0,
          start: now,
          closed: 1'b0,
          hit: 1'b0,
          seen_state: '0,
          present: 1'b0,
          way: 0,
          pending: 1'b0,
          replays: 0,
          victims: 0
      };
      add_live(line);
      send(SfLookup, entry, delay);
      stat_txns++;
      return entry;
    endfunction

    function void close_txn(int unsigned entry);
      txn[entry].closed = 1'b1;
      if (txn[entry].hold) begin
        txn[entry].phase = TxHold;
      end else begin
        txn[entry].phase = TxFree;
        drop_live(txn[entry].line);
      end
    endfunction

    function void release_txn(int unsigned entry);
      if (txn[entry].phase == TxHold) begin
        txn[entry].phase = TxFree;
        drop_live(txn[entry].line);
      end
      txn[entry].hold = 1'b0;
    endfunction

    // after the way is known, the final directory state is written
    function void after_way(int unsigned entry);
      txn[entry].present = 1'b1;
      if (txn[entry].plan != PlanNone) begin
        txn[entry].phase = TxWaitUpdate;
        send(SfUpdate, entry, random_below(3));
      end else begin
        close_txn(entry);
      end
    endfunction

    // Bank arbitration: the update head goes first, and the lookup head takes
    // its turn after an update. A request waits in its queue from the cycle
    // after it was accepted.
    function bit waiting(port_e port, int unsigned bank, longint issue);
      return accepted[port][bank].size() > 0 && accepted[port][bank][0].cycle < issue;
    endfunction

    task check_turn(int unsigned bank, longint issue, port_e port);
      if (port == LookupPort) begin
        lookup_issued[issue] = 1'b1;
        if (waiting(UpdatePort, bank, issue)) begin
          stat_lookup_turn++;
          if (!last_update[bank]) begin
            fail($sformatf("bank %0d lookup taken in cycle %0d ahead of a waiting update", bank,
                           issue));
          end
        end
      end else if (waiting(LookupPort, bank, issue) && last_update[bank] &&
                   !lookup_issued.exists(issue)) begin
        fail($sformatf(
             "bank %0d update taken in cycle %0d while a lookup waited for its turn and the slot was free",
             bank, issue));
      end
      last_update[bank] = port == UpdatePort;
    endtask

    // reference predictions and checks
    task check_issue(int unsigned bank, longint issue, string what);
      if (issue <= last_issue[bank]) begin
        fail($sformatf(
             "bank %0d %s taken in cycle %0d, not after cycle %0d",
             bank,
             what,
             issue,
             last_issue[bank]
             ));
      end
      if (model.bank_wrote(issue, bank)) begin
        fail($sformatf(
             "bank %0d %s read in cycle %0d while the set write held the port", bank, what, issue));
      end
      last_issue[bank] = issue;
    endtask

    // the probe of an operation that wants one, and whether it was granted
    function bit probe_granted(int unsigned bank, longint cycle, line_t line, output bit wrong);
      bit probed;
      probed = probe_rec.exists(cycle) && probe_rec[cycle].valid;
      wrong  = !probed;
      if (probed && bank_of(probe_rec[cycle].line) == bank) begin
        probe_rec[cycle].claimed = 1'b1;
        wrong = probe_rec[cycle].line != line;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // check and write stages of an allocation taken in cycle issue; true when written
    task finish_alloc(int unsigned bank, sf_req_t request, longint issue, ref_alloc_t seen,
                      output bit written);
      bit granted;
      bit wrong;
      bit hit_answer;
      bit avail;
      longint write_cycle = issue + 4;

      granted = 1'b0;
      if (seen.probe_want) begin
        granted = probe_granted(bank, issue + 3, seen.victim_line, wrong);
        if (wrong) begin
          fail($sformatf(
               "entry %0d: probe in cycle %0d does not match the victim %h",
               request.entry,
               issue + 3,
               seen.victim_line
               ));
        end
        if (!granted) stat_probe_lost++;
      end
      hit_answer = hit_rec.exists(write_cycle) && hit_rec[write_cycle];
      avail = avail_rec.exists(issue + 3) && avail_rec[issue+3];
      written = !seen.busy && (!seen.victim || (granted && !hit_answer && avail));
      if (seen.busy) stat_busy++;
      if (seen.victim && granted && hit_answer) stat_probe_hit++;
      if (seen.victim && granted && !hit_answer && !avail) stat_reserve_short++;
      if (written) begin
        model.write(write_cycle, set_of(request.line), seen.candidate, model.fresh(
                    request.line, request.requester));
        if (seen.victim) begin
          expect_victim[write_cycle] = 1'b1;
          expect_victim_data[write_cycle] = '{line: seen.victim_line, state: seen.victim_state};
        end
      end
    endtask

    // compare and check stages of an allocating operation, up to the pointer move
    function ref_alloc_t start_alloc(int unsigned bank, sf_req_t request, longint issue);
      ref_alloc_t seen = model.allocate(request.line, request.way_enable, issue);
      if (!seen.hit) begin
        model.note_issue(bank, issue, 1'b1, set_of(request.line), seen.candidate);
        if (seen.victim || seen.busy) model.move(bank, issue + 3, seen.candidate);
        if (seen.contested) stat_contested++;
      end else begin
        model.note_issue(bank, issue, 1'b0, set_of(request.line), seen.hit_way);
      end
      return seen;
    endfunction

    task on_result();
      int unsigned bank;
      sf_req_t request;
      ref_alloc_t seen;
      sf_result_t expected;
      longint issue = now - 3;
      int unsigned entry = vif.res.entry;
      bit written;

      bank = bank_of(txn[entry].line);
      if (accepted[LookupPort][bank].size() == 0) begin
        fail($sformatf("result for entry %0d without a request in bank %0d", entry, bank));
        return;
      end
      check_turn(bank, issue, LookupPort);
      request = accepted[LookupPort][bank].pop_front().req;
      if (request.op != SfLookup || request.entry != vif.res.entry) begin
        fail($sformatf(
             "result for entry %0d, bank %0d expects op %s of entry %0d next",
             vif.res.entry,
             bank,
             request.op.name(),
             request.entry
             ));
        return;
      end
      check_issue(bank, issue, "lookup");

      expected = '0;
      expected.entry = request.entry;
      if (request.allocate) begin
        seen = start_alloc(bank, request, issue);
        expected.hit = seen.hit;
        if (seen.hit) begin
          expected.way   = way_id_t'(seen.hit_way);
          expected.state = seen.hit_state;
        end else begin
          expected.way = way_id_t'(seen.candidate);
          expected.alloc_pending = seen.victim || seen.contested;
        end
      end else begin
        ref_set_t ways;
        int found;
        model.view(set_of(request.line), issue + 1, ways);
        found = model.find(ways, request.line);
        model.note_issue(bank, issue, 1'b0, set_of(request.line), 0);
        if (found >= 0) begin
          expected.hit   = 1'b1;
          expected.way   = way_id_t'(found);
          expected.state = ways[found].state;
        end
      end
      if (vif.res != expected) begin
        string got = result_text(vif.res);
        string want = result_text(expected);
        fail($sformatf("entry %0d line %h: result %s, expected %s", entry, request.line, got, want
             ));
      end

      // without a done event the way is written in the next cycle
      if (request.allocate && !seen.hit && !expected.alloc_pending) begin
        finish_alloc(bank, request, issue, seen, written);
        if (!written)
          fail($sformatf("entry %0d: allocation without done event not written", entry));
      end else if (request.allocate && !seen.hit) begin
        pend[bank].push_back('{req: request, issue: issue, seen: seen});
      end

      // flow stand-in
      if (txn[entry].phase != TxWaitRes) begin
        fail($sformatf("result for entry %0d that waits for none", entry));
        return;
      end
      txn[entry].hit = vif.res.hit;
      txn[entry].seen_state = vif.res.state;
      txn[entry].way = vif.res.way;
      txn[entry].pending = vif.res.alloc_pending;
      if (vif.res.hit) begin
        stat_hits++;
        after_way(entry);
      end else if (!txn[entry].allocate) begin
        close_txn(entry);
      end else if (!vif.res.alloc_pending) begin
        after_way(entry);
      end else begin
        stat_pending++;
        txn[entry].phase = TxWaitAlloc;
      end
    endtask

    task on_done(int unsigned bank);
      sf_req_t request;
      sf_done_t expected;
      longint issue = now - 4;
      ref_alloc_t seen;
      bit written;
      int unsigned entry = vif.done[bank].entry;

      expected = '0;
      if (pend[bank].size() > 0 && pend[bank][0].issue == issue) begin
        pend_t record = pend[bank].pop_front();
        request = record.req;
        finish_alloc(bank, request, issue, record.seen, written);
        expected = '{
            entry: request.entry,
            kind: written ? SfDoneAlloc : SfDoneReplay,
            way: way_id_t'(record.seen.candidate)
        };
      end else begin
        if (accepted[UpdatePort][bank].size() == 0) begin
          fail($sformatf("bank %0d done for entry %0d without a request", bank, entry));
          return;
        end
        check_turn(bank, issue, UpdatePort);
        request = accepted[UpdatePort][bank].pop_front().req;
        check_issue(bank, issue, "operation");
        if (request.op == SfUpdate) begin
          ref_set_t ways;
          int unsigned set = set_of(request.line);
          model.view(set, issue + 3, ways);
          model.note_issue(bank, issue, 1'b1, set, request.way);
          if (!ways[request.way].valid || ways[request.way].line != request.line) begin
            fail($sformatf(
                 "testbench updates way %0d of set %0d, which does not hold %h",
                 request.way,
                 set,
                 request.line
                 ));
          end else begin
            ref_entry_t entry_value;
            entry_value = '{
                valid: !request.invalidate,
                line: request.line,
                state: request.state
            };
            if (request.invalidate) entry_value = '{valid: 1'b0, line: '0, state: '0};
            model.write(issue + 4, set, request.way, entry_value);
          end
          expected = '{entry: request.entry, kind: SfDoneUpdate, way: request.way};
        end else if (request.op == SfAllocate) begin
          seen = start_alloc(bank, request, issue);
          if (seen.hit) begin
            fail($sformatf(
                 "entry %0d: reissued allocation finds %h present", request.entry, request.line));
            expected = '{entry: request.entry, kind: SfDoneAlloc, way: way_id_t'(seen.hit_way)};
          end else begin
            finish_alloc(bank, request, issue, seen, written);
            expected = '{
                entry: request.entry,
                kind: written ? SfDoneAlloc : SfDoneReplay,
                way: way_id_t'(seen.candidate)
            };
          end
        end else begin
          fail($sformatf(
               "bank %0d done for entry %0d, next request is op %s of entry %0d",
               bank,
               entry,
               request.op.name(),
               request.entry
               ));
          return;
        end
      end

      if (vif.done[bank] != expected) begin
        fail($sformatf(
             "bank %0d done entry %0d %s way %0d, expected entry %0d %s way %0d",
             bank,
             vif.done[bank].entry,
             vif.done[bank].kind.name(),
             vif.done[bank].way,
             expected.entry,
             expected.kind.name(),
             expected.way
             ));
      end

      // flow stand-in
      entry = request.entry;
      case (request.op)
        SfUpdate: begin
          if (txn[entry].phase != TxWaitUpdate) fail($sformatf("update done for entry %0d", entry));
          if (request.invalidate) txn[entry].present = 1'b0;
          close_txn(entry);
        end
        default: begin
          if (txn[entry].phase != TxWaitAlloc) fail($sformatf("alloc done for entry %0d", entry));
          if (expected.kind == SfDoneReplay) begin
            txn[entry].replays++;
            stat_replays++;
            send(SfAllocate, entry, random_below(4));
          end else begin
            txn[entry].way = expected.way;
            if (expect_victim.exists(now)) txn[entry].victims++;
            after_way(entry);
          end
        end
      endcase
    endtask

    task on_walk();
      int unsigned set = set_of(vif.walk_line[0]);
      int unsigned bank = bank_of(vif.walk_line[0]);
      longint issue = now - 3;
      walk_req_t request;
      ref_set_t ways;
      way_mask_t expected;
      walk_log_t record;

      if (walks_in[bank].size() == 0) begin
        fail($sformatf("walk result for bank %0d without a request", bank));
        return;
      end
      request = walks_in[bank].pop_front();
      if (request.set != set) begin
        fail($sformatf("walk result for set %0d, expected set %0d", set, request.set));
      end
      check_issue(bank, issue, "walk");
      model.note_issue(bank, issue, 1'b0, request.set, 0);
      model.view(request.set, issue + 1, ways);
      expected = '0;
      for (int way = 0; way < SfWays; way++) begin
        cluster_mask_t listed = ways[way].state.sharers;
        if (ways[way].state.owner_valid) listed[ways[way].state.owner] = 1'b1;
        expected[way] = ways[way].valid &&
            (((listed & request.exit) != '0) || request.disabled[way]);
        if (ways[way].valid && vif.walk_line[way] != ways[way].line) begin
          fail($sformatf(
               "walk of set %0d: way %0d line %h, expected %h",
               set,
               way,
               vif.walk_line[way],
               ways[way].line
               ));
        end
        if (set_of(vif.walk_line[way]) != request.set) begin
          fail($sformatf(
               "walk of set %0d: way %0d line %h is in another set", set, way, vif.walk_line[way]));
        end
      end
      if (vif.walk_match != expected) begin
        fail($sformatf("walk of set %0d: match %h, expected %h", set, vif.walk_match, expected));
      end
      record.cycle = now;
      record.match = vif.walk_match;
      foreach (record.lines[way]) record.lines[way] = vif.walk_line[way];
      walk_log.push_back(record);
      stat_walks++;
    endtask

    // one cycle, sampled after the inputs settled
    task process();
      // handshakes
      if (vif.lookup_valid && vif.lookup_ready) begin
        if (!vif.ready) fail("lookup accepted before ready_o");
        accepted[LookupPort][bank_of(vif.lookup.line)].push_back('{req: vif.lookup, cycle: now});
        void'(send_q[LookupPort].pop_front());
      end
      if (vif.update_valid && vif.update_ready) begin
        if (!vif.ready) fail("update accepted before ready_o");
        accepted[UpdatePort][bank_of(vif.update.line)].push_back('{req: vif.update, cycle: now});
        void'(send_q[UpdatePort].pop_front());
        if (vif.lookup_valid && vif.lookup_ready &&
            bank_of(vif.lookup.line) == bank_of(vif.update.line)) begin
          stat_both_ports++;
        end
      end
      if (vif.walk_valid && vif.walk_ready) begin
        if (!vif.ready) fail("walk accepted before ready_o");
        walks_in[vif.walk_set%SfBanks].push_back(walk_q.pop_front());
      end
      if (!vif.ready && (vif.lookup_ready || vif.update_ready || vif.walk_ready || vif.idle))
        fail("port open or idle during the clear");

      // inputs and probe of this cycle
      hit_rec[now]   = vif.probe_hit;
      probe_rec[now] = '{valid: vif.probe_valid, line: vif.probe_line, claimed: 1'b0};
      if (vif.probe_hit && !(probe_rec.exists(now - 1) && probe_rec[now-1].valid)) begin
        fail("probe answer without a probe");
      end

      // write stage, then compare stage, which is the order the pipeline has them in
      for (int unsigned bank = 0; bank < SfBanks; bank++) begin
        if (vif.done_valid[bank]) on_done(bank);
        else if (pend[bank].size() > 0 && pend[bank][0].issue <= now - 4) begin
          fail($sformatf("bank %0d: no done event for entry %0d", bank, pend[bank][0].req.entry));
          void'(pend[bank].pop_front());
        end
      end
      if (vif.victim_valid != expect_victim.exists(now)) begin
        fail($sformatf(
             "victim_valid_o %0d, expected %0d", vif.victim_valid, expect_victim.exists(now)));
      end else if (vif.victim_valid && vif.victim != expect_victim_data[now]) begin
        string got = victim_text(vif.victim);
        string want = victim_text(expect_victim_data[now]);
        fail($sformatf("victim %s, expected %s", got, want));
      end
      if (vif.res_valid) on_result();
      if (vif.walk_result_valid) on_walk();

      // every probe belongs to an operation that wanted it
      if (probe_rec.exists(now - 2) && probe_rec[now-2].valid && !probe_rec[now-2].claimed) begin
        fail($sformatf("probe of %h in cycle %0d not wanted", probe_rec[now-2].line, now - 2));
      end

      // victim BIs in the tracker stand-in
      if (vif.victim_valid) begin
        if (vif.reserve <= 0) fail("victim with an empty reserve");
        vif.reserve--;
        add_live(vif.victim.line);
        bis.push_back('{line: vif.victim.line,
                      retire: now + bi_delay_min + random_below(bi_delay_max - bi_delay_min + 1)});
        victim_log.push_back('{cycle: now, line: vif.victim.line, state: vif.victim.state});
        stat_victims++;
        if (last_victim_cycle == now - 1) stat_back_to_back_victims++;
        last_victim_cycle = now;
      end
      for (int index = bis.size() - 1; index >= 0; index--) begin
        if (!reserve_refill_off && bis[index].retire <= now) begin
          drop_live(bis[index].line);
          if (vif.reserve < ReserveSize) vif.reserve++;
          bis.delete(index);
        end
      end

      // held entries that release themselves
      for (int entry = 0; entry < NumEntries; entry++) begin
        if (txn[entry].phase == TxHold && txn[entry].hold_until != 0 &&
            txn[entry].hold_until <= now) begin
          release_txn(entry);
        end
        if (txn[entry].phase != TxFree && txn[entry].phase != TxHold &&
            now - txn[entry].start > TxnTimeout) begin
          string phase = txn[entry].phase.name();
          fail($sformatf("entry %0d line %h stuck in phase %s", entry, txn[entry].line, phase));
          txn[entry].start = now;
        end
      end

      probe_hit_next = vif.probe_valid && is_live(vif.probe_line);

      // forget old history
      if (now % 64 == 0) begin
        longint keys[$];
        model.prune(now);
        foreach (probe_rec[cycle]) if (cycle < now - 16) keys.push_back(cycle);
        foreach (keys[index]) begin
          probe_rec.delete(keys[index]);
          lookup_issued.delete(keys[index]);
          avail_rec.delete(keys[index]);
          hit_rec.delete(keys[index]);
          expect_victim.delete(keys[index]);
          expect_victim_data.delete(keys[index]);
        end
      end
      now++;
    endtask

    // inputs of the next cycle, driven just after the edge
    task drive();
      vif.probe_hit = probe_hit_next;
      if (send_q[LookupPort].size() > 0 &&
          (presenting[LookupPort] || send_q[LookupPort][0].not_before <= now)) begin
        vif.lookup_valid = 1'b1;
        vif.lookup = send_q[LookupPort][0].req;
        presenting[LookupPort] = 1'b1;
      end else begin
        vif.lookup_valid = 1'b0;
        vif.lookup = '0;
        presenting[LookupPort] = 1'b0;
      end
      if (send_q[UpdatePort].size() > 0 &&
          (presenting[UpdatePort] || send_q[UpdatePort][0].not_before <= now)) begin
        vif.update_valid = 1'b1;
        vif.update = send_q[UpdatePort][0].req;
        presenting[UpdatePort] = 1'b1;
      end else begin
        vif.update_valid = 1'b0;
        vif.update = '0;
        presenting[UpdatePort] = 1'b0;
      end
      if (walk_q.size() > 0) begin
        vif.walk_valid    = 1'b1;
        vif.walk_set      = ($clog2(SfSetsFull))'(walk_q[0].set);
        vif.walk_exit     = walk_q[0].exit;
        vif.walk_disabled = walk_q[0].disabled;
      end else begin
        vif.walk_valid    = 1'b0;
        vif.walk_set      = '0;
        vif.walk_exit     = '0;
        vif.walk_disabled = '0;
      end
    endtask

    // The reserve is sampled at the edge, where the filter registers it, because
    // a scenario may change it in the middle of a cycle.
    task drive_loop();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && checking) avail_rec[now-1] = vif.victim_avail;
        #1;
        if (vif.rst_n) drive();
      end
    endtask

    task check_loop();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n && checking) begin
          process();
          if (vif.lookup_valid && vif.lookup_ready) presenting[LookupPort] = 1'b0;
          if (vif.update_valid && vif.update_ready) presenting[UpdatePort] = 1'b0;
        end
      end
    endtask

    // the testbench waits in the middle of a cycle, after its checks
    task step(int unsigned cycles = 1);
      repeat (cycles) begin
        @(negedge vif.clk);
        #2;
      end
    endtask

    function bit quiet();
      if (send_q[LookupPort].size() > 0 || send_q[UpdatePort].size() > 0 || walk_q.size() > 0)
        return 1'b0;
      for (int bank = 0; bank < SfBanks; bank++) begin
        if (accepted[LookupPort][bank].size() > 0 || accepted[UpdatePort][bank].size() > 0 ||
            pend[bank].size() > 0 || walks_in[bank].size() > 0) begin
          return 1'b0;
        end
      end
      foreach (txn[entry]) begin
        if (txn[entry].phase != TxFree && txn[entry].phase != TxHold) return 1'b0;
      end
      return 1'b1;
    endfunction

    task wait_quiet(int unsigned limit = 20000);
      int unsigned waited = 0;
      while (!quiet()) begin
        step();
        waited++;
        if (waited > limit) begin
          fail("no progress towards quiet");
          return;
        end
      end
      step(6);
      if (!vif.idle) fail("idle_o low with nothing in flight");
    endtask

    task wait_txn(int entry, int unsigned limit = 20000);
      int unsigned waited = 0;
      if (entry < 0) begin
        fail("no free entry");
        return;
      end
      while (!txn[entry].closed) begin
        step();
        waited++;
        if (waited > limit) begin
          fail($sformatf("entry %0d did not complete", entry));
          return;
        end
      end
    endtask

    task wait_bis();
      while (bis.size() > 0) step();
    endtask

    // reset with a lookup offered from the first cycle after it
    task reset_dut(bit offer = 1'b0);
      int unsigned cycles;
      int entry;
      // asserted in the middle of a cycle, after the inputs of the cycle
      #5;
      checking = 1'b0;
      vif.rst_n = 1'b0;
      vif.lookup_valid = 1'b0;
      vif.lookup = '0;
      vif.update_valid = 1'b0;
      vif.update = '0;
      vif.walk_valid = 1'b0;
      vif.walk_set = '0;
      vif.walk_exit = '0;
      vif.walk_disabled = '0;
      vif.probe_hit = 1'b0;
      probe_hit_next = 1'b0;
      presenting = '{1'b0, 1'b0};
      repeat (2) @(posedge vif.clk);
      #1;
      if (vif.ready || vif.lookup_ready || vif.update_ready || vif.walk_ready || vif.res_valid || vif.done_valid != '0 || vif.victim_valid ||
          vif.probe_valid || vif.walk_result_valid) begin
        fail("outputs active in reset");
      end
      model.clear();
      foreach (txn[entry]) txn[entry].phase = TxFree;
      send_q[LookupPort].delete();
      send_q[UpdatePort].delete();
      walk_q.delete();
      lookup_issued.delete();
      for (int bank = 0; bank < SfBanks; bank++) begin
        accepted[LookupPort][bank].delete();
        accepted[UpdatePort][bank].delete();
        last_update[bank] = 1'b0;
        walks_in[bank].delete();
        pend[bank].delete();
        last_issue[bank] = -1;
      end
      probe_rec.delete();
      avail_rec.delete();
      hit_rec.delete();
      expect_victim.delete();
      expect_victim_data.delete();
      live_count.delete();
      bis.delete();
      victim_log.delete();
      walk_log.delete();
      vif.reserve = ReserveSize;
      vif.reserve_block = 1'b0;
      reserve_refill_off = 1'b0;
      last_victim_cycle = -10;
      now = 0;
      entry = -1;
      if (offer) begin
        entry = start_txn(make_line(5, 3 % num_sets), 4'd2, AllWays, 1'b1, PlanNone, '0, 1'b0, 0);
      end
      @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
      checking  = 1'b1;
      drive();
      cycles = 0;
      while (!vif.ready) begin
        @(negedge vif.clk);
        cycles++;
        if (cycles > bank_sets + 4) begin
          fail("ready_o does not rise after the clear");
          break;
        end
      end
      if (cycles != bank_sets + 1) begin
        fail($sformatf("ready_o after %0d cycles, expected %0d", cycles - 1, bank_sets));
      end
      #2;
      if (offer) begin
        wait_txn(entry);
        if (txn[entry].hit || txn[entry].pending || txn[entry].way != 0) begin
          fail("lookup after the clear does not allocate way 0 at once");
        end
      end
    endtask


    function new(virtual rhn_sf_tb_if vif, int unsigned num_sets, longint unsigned seed);
      this.vif = vif;
      this.num_sets = num_sets;
      this.set_bits = $clog2(num_sets);
      this.bank_sets = num_sets / SfBanks;
      rng_state = seed * 64'h9E37_79B9_7F4A_7C15 + 1;
      model = new(num_sets);
      errors = 0;
      checking = 1'b0;
      bi_delay_min = 4;
      bi_delay_max = 40;
    endfunction

    function void report();
      $display(
          "rhn_sf: %0d transactions, %0d hits, %0d pending allocations, %0d replays (%0d busy way, %0d probe lost, %0d live victim, %0d reserve short), %0d contested, %0d victims (%0d back to back), %0d walks, %0d same-bank pushes on both ports, %0d lookups taken past a waiting update",
          stat_txns, stat_hits, stat_pending, stat_replays, stat_busy, stat_probe_lost,
          stat_probe_hit, stat_reserve_short, stat_contested, stat_victims,
          stat_back_to_back_victims, stat_walks, stat_both_ports, stat_lookup_turn);
    endfunction

    `include "tb_rhn_sf_tests.svh"

  endclass

endpackage
