// scenarios of the rhn_sf unit test, methods of sf_bench

function dir_state_t make_state(cluster_mask_t sharers, bit owner_valid = 1'b0,
                                cluster_id_t owner = '0, bit unique_owner = 1'b0);
  return
  '{sharers: sharers, owner_valid: owner_valid, owner: owner, unique_owner: unique_owner}
  ;
endfunction

function dir_state_t random_state();
  dir_state_t state;
  state.sharers = cluster_mask_t'(next_random());
  if (state.sharers == '0) state.sharers = 16'h0001;
  state.owner_valid = chance(40);
  state.owner = cluster_id_t'(next_random());
  state.unique_owner = state.owner_valid && chance(50);
  return state;
endfunction

// one transaction from lookup to close
task run_txn(line_t line, bit allocate, plan_e plan, dir_state_t state, output int entry,
             input way_mask_t enable = AllWays, input cluster_id_t requester = 4'd3,
             input bit hold = 1'b0);
  entry = start_txn(line, requester, enable, allocate, plan, state, hold, 0);
  wait_txn(entry);
endtask

// a directed expectation
task expect_equal(string what, longint actual, longint expected);
  if (actual != expected) fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
endtask

// an update without its lookup, for an entry that knows the way already
function int start_update(line_t line, int unsigned way, plan_e plan, dir_state_t state);
  int entry = free_entry();
  if (entry < 0) return -1;
  txn[entry] = '{
      phase: TxWaitUpdate,
      line: line,
      requester: 4'd0,
      enable: AllWays,
      allocate: 1'b0,
      plan: plan,
      plan_state: state,
      hold: 1'b0,
      hold_until: 0,
      start: now,
      closed: 1'b0,
      hit: 1'b1,
      seen_state: '0,
      present: 1'b1,
      way: way,
      pending: 1'b0,
      replays: 0,
      victims: 0
  };
  add_live(line);
  send(SfUpdate, entry, 0);
  return entry;
endfunction

// fills an empty set in way order; lines[way] holds the line of each way
task fill_set(int unsigned set, longint unsigned tag_base, output line_t lines[SfWays]);
  int entry;
  for (int way = 0; way < SfWays; way++) begin
    lines[way] = make_line(tag_base + way, set);
    run_txn(lines[way], 1'b1, PlanState, random_state(), entry);
    expect_equal($sformatf("fill of set %0d way", set), txn[entry].way, way);
    expect_equal("fill pending", txn[entry].pending, 0);
  end
endtask

function victim_log_t last_victim();
  if (victim_log.size() == 0) return '{cycle: -1, line: '0, state: '0};
  return victim_log[victim_log.size()-1];
endfunction

task test_clear();
  reset_dut(1'b1);
  wait_quiet();
endtask

task test_hit_miss();
  int entry;
  line_t line = make_line(7, 5);
  dir_state_t state = make_state(16'h0412, 1'b1, 4'd10, 1'b0);

  reset_dut();
  run_txn(line, 1'b0, PlanNone, '0, entry);
  expect_equal("lookup of an absent line hits", txn[entry].hit, 0);
  run_txn(line, 1'b1, PlanState, state, entry);
  expect_equal("allocating miss hits", txn[entry].hit, 0);
  expect_equal("allocating miss pending", txn[entry].pending, 0);
  expect_equal("allocating miss way", txn[entry].way, 0);
  run_txn(line, 1'b0, PlanNone, '0, entry);
  expect_equal("lookup after allocation hits", txn[entry].hit, 1);
  expect_equal("lookup after allocation way", txn[entry].way, 0);
  if (txn[entry].seen_state != state) fail("lookup does not return the updated state");
  run_txn(line, 1'b1, PlanNone, '0, entry);
  expect_equal("allocating hit", txn[entry].hit, 1);
  expect_equal("allocating hit pending", txn[entry].pending, 0);
  run_txn(line, 1'b0, PlanInvalidate, '0, entry);
  expect_equal("lookup before invalidation hits", txn[entry].hit, 1);
  run_txn(line, 1'b0, PlanNone, '0, entry);
  expect_equal("lookup after invalidation hits", txn[entry].hit, 0);
  run_txn(make_line(8, 5), 1'b1, PlanNone, '0, entry);
  expect_equal("invalidated way reused", txn[entry].way, 0);
  wait_quiet();
endtask

task test_alloc_invalid();
  line_t lines[SfWays];
  int entry;
  reset_dut();
  fill_set(6, 40, lines);
  run_txn(lines[9], 1'b0, PlanInvalidate, '0, entry);
  run_txn(lines[3], 1'b0, PlanInvalidate, '0, entry);
  run_txn(make_line(90, 6), 1'b1, PlanNone, '0, entry);
  expect_equal("lowest invalid way", txn[entry].way, 3);
  run_txn(make_line(91, 6), 1'b1, PlanNone, '0, entry);
  expect_equal("next invalid way", txn[entry].way, 9);
  expect_equal("invalid way pending", txn[entry].pending, 0);
  wait_quiet();
endtask

task test_victim_rr();
  line_t lines[SfWays];
  line_t other[SfWays];
  victim_log_t logged;
  int entry;
  int unsigned way;

  reset_dut();
  fill_set(9, 200, lines);
  for (int round = 0; round < 18; round++) begin
    line_t line = make_line(300 + round, 9);
    way = (round + 1) % SfWays;
    run_txn(line, 1'b1, PlanState, random_state(), entry);
    expect_equal("victim pending", txn[entry].pending, 1);
    expect_equal("victim way", txn[entry].way, way);
    expect_equal("victim replays", txn[entry].replays, 0);
    logged = last_victim();
    if (logged.line != lines[way]) begin
      fail($sformatf("victim %h, expected %h of way %0d", logged.line, lines[way], way));
    end
    lines[way] = line;
    wait_bis();
  end

  // the pointer of another bank has not moved
  fill_set(10, 500, other);
  run_txn(make_line(600, 10), 1'b1, PlanNone, '0, entry);
  expect_equal("first victim of another bank", txn[entry].way, 1);
  wait_quiet();
endtask

task test_victim_live();
  line_t lines[SfWays];
  int entry;
  reset_dut();
  fill_set(13, 70, lines);
  add_live(lines[1]);
  run_txn(make_line(170, 13), 1'b1, PlanNone, '0, entry);
  expect_equal("replays on a live candidate", txn[entry].replays, 1);
  expect_equal("way after the live candidate", txn[entry].way, 2);
  if (last_victim().line != lines[2]) fail("victim after the live candidate");
  drop_live(lines[1]);
  wait_bis();
  run_txn(make_line(171, 13), 1'b1, PlanNone, '0, entry);
  expect_equal("next victim way", txn[entry].way, 3);
  expect_equal("next victim replays", txn[entry].replays, 0);
  run_txn(lines[1], 1'b0, PlanNone, '0, entry);
  expect_equal("live candidate kept", txn[entry].hit, 1);
  wait_quiet();
endtask

task test_reserve();
  line_t lines[SfWays];
  line_t full[SfBanks][SfWays];
  int entries[SfBanks];
  int entry;
  int unsigned replays;
  int unsigned victims;

  reset_dut();
  fill_set(14, 80, lines);
  vif.reserve_block = 1'b1;
  entry = start_txn(make_line(180, 14), 4'd1, AllWays, 1'b1, PlanNone, '0, 1'b0, 0);
  step(80);
  if (txn[entry].closed) fail("allocation completes without a reserve entry");
  if (txn[entry].replays < 5) fail("allocation does not replay on an empty reserve");
  if (victim_log.size() != 0) fail("victim taken without a reserve entry");
  vif.reserve_block = 1'b0;
  wait_txn(entry);
  replays = txn[entry].replays;
  expect_equal("way after reserve replays", txn[entry].way, (replays + 1) % SfWays);
  if (last_victim().line != lines[(replays+1)%SfWays]) fail("victim after reserve replays");
  wait_quiet();
  wait_bis();

  // one free entry and four victims in consecutive cycles
  for (int bank = 0; bank < SfBanks; bank++) fill_set(16 + bank, 900 + 100 * bank, full[bank]);
  reserve_refill_off = 1'b1;
  vif.reserve = 1;
  victims = victim_log.size();
  for (int bank = 0; bank < SfBanks; bank++) begin
    entries[bank] =
        start_txn(make_line(1800 + bank, 16 + bank), 4'd5, AllWays, 1'b1, PlanNone, '0, 1'b0, 0);
  end
  step(120);
  expect_equal("victims on one free entry", victim_log.size() - victims, 1);
  reserve_refill_off = 1'b0;
  vif.reserve = ReserveSize;
  for (int bank = 0; bank < SfBanks; bank++) wait_txn(entries[bank]);
  expect_equal("victims after refill", victim_log.size() - victims, SfBanks);
  wait_quiet();
endtask

task test_bypass();
  line_t lines[SfWays];
  line_t fresh[4];
  int entries[8];
  int entry;
  dir_state_t state = make_state(16'h00c0, 1'b1, 4'd7, 1'b0);

  reset_dut();
  for (int way = 0; way < 8; way++) begin
    lines[way] = make_line(20 + way, 17);
    run_txn(lines[way], 1'b1, PlanState, random_state(), entry);
  end
  for (int index = 0; index < 4; index++) fresh[index] = make_line(60 + index, 17);

  // one set, back to back: updates and allocations meet in the pipeline
  entries[0] = start_update(lines[0], 0, PlanInvalidate, '0);
  entries[1] = start_txn(fresh[0], 4'd1, AllWays, 1'b1, PlanState, random_state(), 1'b0, 0);
  entries[2] = start_txn(fresh[1], 4'd2, AllWays, 1'b1, PlanNone, '0, 1'b0, 0);
  entries[3] = start_update(lines[1], 1, PlanState, state);
  entries[4] = start_txn(fresh[2], 4'd4, AllWays, 1'b1, PlanState, random_state(), 1'b0, 0);
  entries[5] = start_txn(lines[2], 4'd5, AllWays, 1'b0, PlanNone, '0, 1'b0, 0);
  entries[6] = start_txn(fresh[3], 4'd6, AllWays, 1'b1, PlanNone, '0, 1'b0, 0);
  entries[7] = start_update(lines[3], 3, PlanInvalidate, '0);
  for (int index = 0; index < 8; index++) wait_txn(entries[index]);
  wait_quiet();

  for (int index = 0; index < 4; index++) begin
    run_txn(fresh[index], 1'b0, PlanNone, '0, entry);
    expect_equal($sformatf("allocated line %0d present", index), txn[entry].hit, 1);
  end
  run_txn(lines[0], 1'b0, PlanNone, '0, entry);
  expect_equal("invalidated line present", txn[entry].hit, 0);
  run_txn(lines[3], 1'b0, PlanNone, '0, entry);
  expect_equal("invalidated line present", txn[entry].hit, 0);
  run_txn(lines[1], 1'b0, PlanNone, '0, entry);
  if (!txn[entry].hit || txn[entry].seen_state != state) fail("updated line lost its state");
  wait_quiet();
endtask

// review case: every way of a set is live, new lines replay without holding
// reserve entries, and complete once the lines are no longer live
task test_all_live();
  line_t lines[SfWays];
  int entries[4];
  int holder;
  int unsigned victims;

  reset_dut();
  fill_set(21, 400, lines);
  for (int way = 0; way < SfWays; way++) begin
    if (way != 1) add_live(lines[way]);
  end
  holder = start_txn(lines[1], 4'd9, AllWays, 1'b1, PlanNone, '0, 1'b1, 0);
  wait_txn(holder);
  expect_equal("live line hits", txn[holder].hit, 1);
  victims = victim_log.size();
  for (int index = 0; index < 4; index++) begin
    entries[index] =
        start_txn(make_line(700 + index, 21), 4'd8, AllWays, 1'b1, PlanNone, '0, 1'b0, 0);
  end
  step(300);
  for (int index = 0; index < 4; index++) begin
    if (txn[entries[index]].closed) fail("allocation into a set of live lines completes");
    if (txn[entries[index]].replays < SfWays) begin
      fail($sformatf("allocation %0d replayed only %0d times", index, txn[entries[index]].replays));
    end
  end
  expect_equal("victims while every way is live", victim_log.size() - victims, 0);
  expect_equal("reserve while every way is live", vif.reserve, ReserveSize);

  release_txn(holder);
  for (int way = 0; way < SfWays; way++) begin
    if (way != 1) drop_live(lines[way]);
  end
  for (int index = 0; index < 4; index++) wait_txn(entries[index], 200);
  expect_equal("victims once released", victim_log.size() - victims, 4);
  wait_quiet();
endtask

task test_way_enable();
  int entry;
  line_t first;
  reset_dut();
  for (int index = 0; index < 4; index++) begin
    run_txn(make_line(30 + index, 25), 1'b1, PlanNone, '0, entry, 16'h00f0);
    expect_equal("enabled invalid way", txn[entry].way, 4 + index);
  end
  first = make_line(30, 25);
  run_txn(make_line(40, 25), 1'b1, PlanNone, '0, entry, 16'h00f0);
  expect_equal("first enabled way after the pointer", txn[entry].way, 4);
  expect_equal("victim with ways free elsewhere", txn[entry].pending, 1);
  if (last_victim().line != first) fail("victim of the enabled ways");
  wait_bis();
  run_txn(make_line(41, 25), 1'b1, PlanNone, '0, entry, 16'h0f00);
  expect_equal("invalid way of another mask", txn[entry].way, 8);
  run_txn(make_line(42, 25), 1'b1, PlanNone, '0, entry, 16'h0010);
  expect_equal("single enabled way", txn[entry].way, 4);
  wait_bis();
  run_txn(make_line(43, 25), 1'b1, PlanNone, '0, entry, 16'h00a0);
  expect_equal("next enabled way", txn[entry].way, 5);
  wait_quiet();
endtask

task test_walk();
  line_t lines[6];
  dir_state_t states[6];
  int entry;
  int unsigned first;
  way_mask_t expected[4];

  reset_dut();
  states[0] = make_state(16'h0002);
  states[1] = make_state(16'h0004, 1'b1, 4'd1);
  states[2] = make_state(16'h0010);
  states[3] = make_state(16'h0006, 1'b1, 4'd2, 1'b0);
  states[4] = make_state(16'h8000, 1'b1, 4'd15, 1'b1);
  states[5] = make_state(16'h0001);
  for (int way = 0; way < 6; way++) begin
    lines[way] = make_line(50 + way, 26);
    run_txn(lines[way], 1'b1, PlanState, states[way], entry);
  end
  run_txn(lines[2], 1'b0, PlanInvalidate, '0, entry);

  first = walk_log.size();
  walk_q.push_back('{set: 26, exit: 16'h0002, disabled: '0});
  walk_q.push_back('{set: 26, exit: '0, disabled: 16'h0034});
  walk_q.push_back('{set: 26, exit: 16'h0001, disabled: 16'h0001});
  walk_q.push_back('{set: 26, exit: '0, disabled: '0});
  wait_quiet();
  expected = '{16'h000b, 16'h0030, 16'h0021, 16'h0000};
  expect_equal("walks", walk_log.size() - first, 4);
  for (int index = 0; index < 4 && first + index < walk_log.size(); index++) begin
    expect_equal($sformatf("walk %0d match", index), walk_log[first+index].match, expected[index]);
  end
  if (walk_log.size() > first && walk_log[first].lines[3] != lines[3]) fail("walk line of way 3");

  // walks of every bank back to back, between lookups
  for (int set = 0; set < 8; set++) walk_q.push_back('{set: set, exit: '1, disabled: '0});
  for (int index = 0; index < 4; index++) begin
    void'(start_txn(make_line(80 + index, index), 4'd3, AllWays, 1'b1, PlanNone, '0, 1'b0, 0));
  end
  wait_quiet();
endtask

// random traffic on a few sets of every bank
// both ports into one bank: the queues fill, lookups take their turn
// between updates, and an update and an allocation of one set meet in the
// pipeline from different queues
task test_two_ports();
  line_t lines[SfWays];
  line_t fresh[8];
  int updates[8];
  int lookups[8];
  int entry;
  int unsigned turns;
  dir_state_t state = make_state(16'h0300, 1'b1, 4'd9, 1'b0);

  reset_dut();
  for (int way = 0; way < 8; way++) begin
    lines[way] = make_line(80 + way, 21);
    run_txn(lines[way], 1'b1, PlanState, random_state(), entry);
  end
  for (int index = 0; index < 8; index++) fresh[index] = make_line(120 + index, 21 + 4 * index);
  wait_quiet();

  // eight of each in the same cycles, more than the queues hold
  turns = stat_lookup_turn;
  for (int index = 0; index < 8; index++) begin
    updates[index] = start_update(lines[index], index, index % 2 ? PlanInvalidate : PlanState,
                                  state);
    lookups[index] = start_txn(fresh[index], 4'd2, AllWays, 1'b1, PlanNone, '0, 1'b0, 0);
  end
  for (int index = 0; index < 8; index++) begin
    wait_txn(updates[index]);
    wait_txn(lookups[index]);
  end
  wait_quiet();
  if (stat_lookup_turn == turns) fail("no lookup took its turn past a waiting update");

  for (int index = 0; index < 8; index++) begin
    run_txn(lines[index], 1'b0, PlanNone, '0, entry);
    expect_equal($sformatf("line of way %0d present", index), txn[entry].hit, index % 2 ? 0 : 1);
    if (index % 2 == 0 && txn[entry].seen_state != state) fail("updated line lost its state");
    run_txn(fresh[index], 1'b0, PlanNone, '0, entry);
    expect_equal($sformatf("allocated line %0d present", index), txn[entry].hit, 1);
  end
  wait_quiet();
endtask

task random_traffic(int unsigned transactions, int unsigned cycles_limit);
  int unsigned sets[8];
  longint unsigned tags[24];
  int unsigned started = 0;
  int unsigned cycles = 0;
  longint block_until = 0;

  for (int index = 0; index < 8; index++) begin
    sets[index] = (index % SfBanks) + SfBanks * (((index / SfBanks) * 37) % bank_sets);
  end
  foreach (tags[index]) tags[index] = (next_random() >> 20) | 1;

  while (started < transactions && cycles < cycles_limit) begin
    if (chance(40)) begin
      int unsigned set = sets[random_below(8)];
      line_t line = make_line(tags[random_below(24)], set);
      if (!is_live(line) && free_entry() >= 0) begin
        int entry;
        plan_e plan;
        cluster_id_t requester;
        bit hold;
        int unsigned delay;
        int unsigned pick = random_below(100);
        way_mask_t enable = AllWays;
        bit allocate = chance(80);
        plan = pick < 60 ? PlanState : (pick < 80 ? PlanInvalidate : PlanNone);
        if (chance(15)) begin
          enable = way_mask_t'(next_random());
          if (enable == '0) enable = 16'h8000;
        end
        requester = cluster_id_t'(random_below(16));
        hold = chance(6);
        delay = random_below(4);
        entry = start_txn(line, requester, enable, allocate, plan, random_state(), hold, delay);
        if (entry >= 0 && txn[entry].hold) txn[entry].hold_until = now + 20 + random_below(200);
        started++;
      end
    end
    if (chance(2) && walk_q.size() < 2) begin
      cluster_mask_t exit = '0;
      way_mask_t disabled = '0;
      exit[random_below(16)] = 1'b1;
      if (chance(30)) disabled = way_mask_t'(next_random());
      walk_q.push_back('{set: sets[random_below(8)], exit: exit, disabled: disabled});
    end
    if (!vif.reserve_block && chance(1)) begin
      vif.reserve_block = 1'b1;
      block_until = now + 5 + random_below(40);
    end
    if (vif.reserve_block && now >= block_until) vif.reserve_block = 1'b0;
    step();
    cycles++;
  end
  vif.reserve_block = 1'b0;
  foreach (txn[entry]) begin
    if (txn[entry].hold) txn[entry].hold_until = now + 1;
  end

  // every set read back through the walk port
  foreach (sets[index]) walk_q.push_back('{set: sets[index], exit: '1, disabled: '0});
endtask

task test_random();
  reset_dut();
  random_traffic(num_sets > 256 ? 2500 : 4000, 200000);
  wait_quiet(40000);
  wait_bis();
endtask

task test_reset_traffic();
  reset_dut();
  random_traffic(300, 600);
  reset_dut(1'b1);
  random_traffic(400, 20000);
  wait_quiet(40000);
endtask

task run_tests(string only);
  string names[$] = '{
      "clear",
      "hit_miss",
      "alloc_invalid",
      "victim_rr",
      "victim_live",
      "reserve",
      "bypass",
      "two_ports",
      "all_live",
      "way_enable",
      "walk",
      "random",
      "reset_traffic"
  };
  bit found = 1'b0;
  foreach (names[index]) begin
    if (only != "all" && only != names[index]) continue;
    found = 1'b1;
    test_name = names[index];
    $display("test %s", test_name);
    case (names[index])
      "clear": test_clear();
      "hit_miss": test_hit_miss();
      "alloc_invalid": test_alloc_invalid();
      "victim_rr": test_victim_rr();
      "victim_live": test_victim_live();
      "reserve": test_reserve();
      "bypass": test_bypass();
      "two_ports": test_two_ports();
      "all_live": test_all_live();
      "way_enable": test_way_enable();
      "walk": test_walk();
      "random": test_random();
      "reset_traffic": test_reset_traffic();
      default: ;
    endcase
  end
  if (!found) fail($sformatf("no test named %s", only));
endtask
