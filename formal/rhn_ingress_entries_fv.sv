module rhn_ingress_entries_fv
  import rhn_pkg::*;
#(
    parameter  int unsigned NumEntries    = 12,
    parameter  int unsigned VictimReserve = 4,
    parameter  int unsigned WalkerPool    = 4,
    localparam int unsigned CountWidth    = $clog2(MaxEntries + 1)
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          walk_active_i,
    input logic          victim_valid_i,
    input logic          walk_bi_valid_i,
    input logic          req_valid_i,
    input logic          req_resend_i,
    input requester_id_t req_requester_i,
    input logic          retry_valid_i,
    input requester_id_t retry_requester_i,
    input logic          grant_enable_i,
    input logic          retire_valid_i,
    input entry_id_t     retire_entry_i
);

  typedef logic [NumEntries-1:0] vector_t;
  // sums are taken two bits wider than the counters, so that they cannot wrap
  typedef logic [CountWidth+1:0] count_t;
  typedef logic [1:0] owed_t;

  logic pick_valid;
  entry_id_t pick_entry;
  logic [CountWidth-1:0] reserve_count;
  logic [CountWidth-1:0] walker_count;
  logic [CountWidth-1:0] general_count;
  entry_mask_t live;

  logic [NumClasses-1:0] waiting;
  requester_mask_t reserved_mask;
  logic [CountWidth-1:0] reserved_count;
  logic grant_valid;
  requester_id_t grant_requester;
  p_crd_type_e grant_class;

  // allocation decisions, as ingress takes them
  logic slot_free;
  logic victim_take;
  logic walker_take;
  logic resend_take;
  logic open_take;
  logic general_take;

  assign victim_take = victim_valid_i;
  assign walker_take = walk_bi_valid_i && walk_active_i && walker_count != '0 && !victim_valid_i;
  assign slot_free = !victim_take && !walker_take;
  assign resend_take = req_valid_i && req_resend_i && slot_free && general_count != '0;
  assign open_take = req_valid_i && !req_resend_i && slot_free &&
      general_count > reserved_count + CountWidth'(grant_valid);
  assign general_take = resend_take || open_take;

  rhn_ingress_alloc #(
      .NumEntries   (NumEntries),
      .VictimReserve(VictimReserve),
      .WalkerPool   (WalkerPool)
  ) u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .walk_active_i (walk_active_i),
      .reserved_i    (reserved_count),
      .victim_take_i (victim_take),
      .walker_take_i (walker_take),
      .general_take_i(general_take),
      .retire_valid_i(retire_valid_i),
      .retire_entry_i(retire_entry_i),
      .pick_valid_o  (pick_valid),
      .pick_entry_o  (pick_entry),
      .reserve_free_o(reserve_count),
      .walker_free_o (walker_count),
      .general_free_o(general_count),
      .live_o        (live)
  );

  rhn_ingress_retry u_retry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .retry_valid_i      (retry_valid_i),
      .retry_requester_i  (retry_requester_i),
      .consume_valid_i    (resend_take),
      .consume_requester_i(req_requester_i),
      .grant_enable_i     (grant_enable_i),
      .general_free_i     (general_count),
      .waiting_o          (waiting),
      .reserved_mask_o    (reserved_mask),
      .reserved_o         (reserved_count),
      .grant_valid_o      (grant_valid),
      .grant_requester_o  (grant_requester),
      .grant_class_o      (grant_class)
  );

  // reference: entries handed out and not retired, the retiring index that is off the free list
  // for one cycle, RetryAcks not yet granted and grants not yet used per requester
  logic take;
  vector_t take_sel;
  vector_t retire_sel;
  vector_t live_q;
  logic retiring_q;
  owed_t owed_q[NumRequesters];
  logic [CountWidth-1:0] held_q[NumRequesters];

  assign take = victim_take || walker_take || general_take;

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      take_sel[i]   = take && pick_entry == entry_id_t'(i);
      retire_sel[i] = retire_valid_i && retire_entry_i == entry_id_t'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      retiring_q <= 1'b0;
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        owed_q[r] <= '0;
        held_q[r] <= '0;
      end
    end else begin
      live_q <= (live_q | take_sel) & ~retire_sel;
      retiring_q <= retire_valid_i;
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        owed_q[r] <= owed_q[r] + owed_t'(retry_valid_i && retry_requester_i == requester_id_t'(r))
            - owed_t'(grant_valid && grant_requester == requester_id_t'(r));
        held_q[r] <= held_q[r] + CountWidth'(grant_valid && grant_requester == requester_id_t'(r))
            - CountWidth'(resend_take && req_requester_i == requester_id_t'(r));
      end
    end
  end

  // checked conditions, read as flags by the formal build
  // verilator lint_off UNUSEDSIGNAL
  count_t pool_sum;
  count_t used;
  count_t held_sum;
  requester_mask_t holding;
  logic pools_wrong;
  logic live_wrong;
  logic pick_wrong;
  logic pick_missing;
  logic reserve_over;
  logic unbacked;
  logic held_wrong;
  logic resend_stuck;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    held_sum = '0;
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      held_sum   = held_sum + count_t'(held_q[r]);
      holding[r] = held_q[r] != '0;
    end
  end

  assign pool_sum = count_t'(reserve_count) + count_t'(walker_count) + count_t'(general_count);
  assign used = count_t'($countones(live_q)) + count_t'(retiring_q);
  assign pools_wrong = pool_sum + used != count_t'(NumEntries);
  assign live_wrong = live != entry_mask_t'(live_q);
  assign pick_wrong = pick_valid && (32'(pick_entry) >= NumEntries || live_q[pick_entry[$clog2(
      NumEntries
  )-1:0]]);
  assign pick_missing = pool_sum != '0 && !pick_valid;
  assign reserve_over = reserve_count > CountWidth'(VictimReserve);
  assign unbacked = reserved_count > general_count;
  assign held_wrong = count_t'(reserved_count) != held_sum || reserved_mask != holding;
  assign resend_stuck = req_valid_i && req_resend_i && slot_free && !resend_take;

  // Helper invariants tie the free list, the walker count and the reservations held per requester
  // to the reference, and keep the queued requester numbers in range, so that induction closes at
  // a small depth.
  logic [NumEntries-1:0] walker_q;
  logic retiring_walker_q;
  vector_t pick_sel;
  vector_t retiring_sel;
  vector_t free_list;
  count_t walker_used;
  logic partition_wrong;
  logic walker_wrong;
  logic holders_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walker_q <= '0;
      retiring_walker_q <= 1'b0;
    end else begin
      walker_q <= (walker_q | (take_sel & {NumEntries{walker_take}})) & ~retire_sel;
      retiring_walker_q <= (retire_sel & walker_q) != '0;
    end
  end

  assign free_list = vector_t'(u_alloc.free_q);
  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      pick_sel[i] = pick_valid && pick_entry == entry_id_t'(i);
      retiring_sel[i] = retiring_q && u_alloc.retire_entry_q == entry_id_t'(i);
    end
  end

  assign walker_used = count_t'($countones(walker_q)) + count_t'(retiring_walker_q);
  assign partition_wrong = (free_list | pick_sel | live_q | retiring_sel) != '1 ||
      (free_list & (pick_sel | live_q | retiring_sel)) != '0 ||
      (pick_sel & (live_q | retiring_sel)) != '0 || (live_q & retiring_sel) != '0 ||
      (u_alloc.free_q >> NumEntries) != '0 ||
      count_t'($countones(
      free_list
  )) + count_t'(pick_valid) != pool_sum ||
      (retiring_q && 32'(u_alloc.retire_entry_q) >= NumEntries);
  assign walker_wrong = count_t'(u_alloc.walker_live_q) != walker_used ||
      (vector_t'(u_alloc.walker_entry_q) & live_q) != walker_q ||
      walker_count + walker_used > count_t'(WalkerPool);

  always_comb begin
    holders_wrong = 1'b0;
    for (int unsigned i = 0; i < NumClusters; i++) begin
      holders_wrong = holders_wrong ||
          u_retry.u_cluster_queue.slot_q[i] >= requester_id_t'(NumRequesters);
    end
    for (int unsigned i = 0; i < NumIo; i++) begin
      holders_wrong = holders_wrong ||
          u_retry.u_io_queue.slot_q[i] >= requester_id_t'(NumRequesters);
    end
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      holders_wrong = holders_wrong || u_retry.held_q[r] != held_q[r] ||
          32'(held_q[r]) > NumEntries;
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // environment: requesters keep the retry protocol, retirement names a live entry
  always_comb begin
    if (rst_ni) begin
      assume (!victim_valid_i || reserve_count != '0);
      assume (!req_valid_i || req_requester_i < requester_id_t'(NumRequesters));
      assume (!(req_valid_i && req_resend_i) || reserved_mask[req_requester_i]);
      assume (!retry_valid_i || retry_requester_i < requester_id_t'(NumRequesters));
      assume (!retry_valid_i || owed_q[retry_requester_i] != '1);
      assume (!(retry_valid_i && grant_valid));
      assume (!retire_valid_i || 32'(retire_entry_i) < NumEntries);
      assume ((retire_sel & ~live_q) == '0);
    end
  end

  always_comb begin
    if (rst_ni) begin
      entries_add_up : assert (!pools_wrong);
      live_matches : assert (!live_wrong);
      pick_is_free : assert (!pick_wrong);
      pick_when_pooled : assert (!pick_missing);
      reserve_bounded : assert (!reserve_over);
      reservations_backed : assert (!unbacked);
      reservations_held : assert (!held_wrong);
      resend_finds_entry : assert (!resend_stuck);
      entries_partitioned : assert (!partition_wrong);
      walker_count_matches : assert (!walker_wrong);
      holders_match : assert (!holders_wrong);
    end
  end

  // reachability of the checked cases
  always_comb begin
    if (rst_ni) begin
      reservations_fill_general_seen :
      cover (reserved_count == general_count && reserved_count >= CountWidth'(2));
      resend_with_walk_seen : cover (resend_take && walk_active_i && walker_count != '0);
      all_live_seen : cover (live_q == '1);
    end
  end
`else
  // environment: requesters keep the retry protocol, retirement names a live entry
  victim_with_reserve :
  assume property (@(posedge clk_i) disable iff (!rst_ni) victim_valid_i |-> reserve_count != '0);
  request_known :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> req_requester_i < requester_id_t'(NumRequesters));
  resend_holds_grant :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_resend_i |-> reserved_mask[req_requester_i]);
  retry_known :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    retry_valid_i |-> retry_requester_i < requester_id_t'(NumRequesters) &&
    owed_q[retry_requester_i] != '1 && !grant_valid);
  retire_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_i |-> 32'(retire_entry_i) < NumEntries && (retire_sel & ~live_q) == '0);

  entries_add_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pools_wrong);
  live_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live == entry_mask_t'(live_q));
  pick_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid |-> 32'(pick_entry) < NumEntries && !live_q[pick_entry[$clog2(
      NumEntries
  )-1:0]]);
  pick_when_pooled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_sum != '0 |-> pick_valid);
  reserve_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve_count <= CountWidth'(VictimReserve));
  reservations_backed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_count <= general_count);
  reservations_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_wrong);
  resend_finds_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_resend_i && slot_free |-> resend_take);
  entries_partitioned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !partition_wrong);
  holders_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !holders_wrong);
`endif

endmodule
