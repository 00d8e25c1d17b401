`include "rhn_assert.svh"

module rhn_sf_bank
  import rhn_pkg::*;
#(
    parameter int unsigned NumSets = 1024,
    parameter int unsigned BankId = 0,
    parameter int unsigned QueueDepth = 4
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // clear after reset
    input logic clear_valid_i,
    input logic [$clog2(NumSets)-SfBankIdWidth-1:0] clear_index_i,

    // flow requests of this bank
    input  logic    lookup_valid_i,
    input  sf_req_t lookup_i,
    output logic    lookup_ready_o,
    input  logic    update_valid_i,
    input  sf_req_t update_i,
    output logic    update_ready_o,

    // walk requests of this bank
    input  logic                                              walk_valid_i,
    input  logic          [$clog2(NumSets)-SfBankIdWidth-1:0] walk_index_i,
    input  cluster_mask_t                                     walk_exit_i,
    input  way_mask_t                                         walk_disabled_i,
    output logic                                              walk_ready_o,

    // issue slots shared by the banks
    output logic lookup_want_o,
    input  logic lookup_grant_i,
    output logic walk_want_o,
    input  logic walk_grant_i,

    // compare stage
    output logic                    res_valid_o,
    output sf_result_t              res_o,
    output logic                    walk_valid_o,
    output way_mask_t               walk_match_o,
    output line_t      [SfWays-1:0] walk_line_o,

    // check stage
    output logic  probe_want_o,
    output line_t probe_line_o,
    input  logic  probe_grant_i,

    // write stage
    input  logic       probe_hit_i,
    input  logic       victim_avail_i,
    output logic       victim_valid_o,
    output sf_victim_t victim_o,
    output logic       done_valid_o,
    output sf_done_t   done_o,

    output logic idle_o
);

  localparam int unsigned SetWidth = $clog2(NumSets);
  localparam int unsigned IndexWidth = SetWidth - SfBankIdWidth;
  localparam int unsigned TagWidth = LineWidth - SetWidth;
  localparam int unsigned BankSets = NumSets / SfBanks;
  localparam logic [SfBankIdWidth-1:0] Bank = SfBankIdWidth'(BankId);
  localparam int unsigned WalkPatience = 8;
  localparam int unsigned WalkWaitWidth = $clog2(WalkPatience + 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    dir_state_t state;
  } entry_t;

  typedef entry_t [SfWays-1:0] set_t;

  // operation as it moves down the pipeline
  typedef struct packed {
    sf_op_e op;
    entry_id_t entry;
    tag_t tag;
    index_t index;
    logic allocate;
    cluster_id_t requester;
    way_mask_t way_enable;
    way_id_t way;
    logic invalidate;
    dir_state_t state;
    cluster_mask_t exit;
    way_mask_t disabled;
  } op_t;

  // check and write stages
  typedef struct packed {
    op_t op;
    logic alloc;
    logic victim;
    logic done;
    tag_t victim_tag;
    dir_state_t victim_state;
  } late_t;

  function automatic line_t make_line(tag_t tag, index_t index);
    return {tag, index, Bank};
  endfunction

  function automatic op_t flow_op(sf_req_t req);
    op_t op;
    op            = '0;
    op.op         = req.op;
    op.entry      = req.entry;
    op.tag        = req.line[LineWidth-1:SetWidth];
    op.index      = req.line[SetWidth-1:SfBankIdWidth];
    op.allocate   = req.allocate;
    op.requester  = req.requester;
    op.way_enable = req.way_enable;
    op.way        = req.way;
    op.invalidate = req.invalidate;
    op.state      = req.state;
    return op;
  endfunction

  // the requester alone, as provisional sharer
  function automatic entry_t fresh_entry(tag_t tag, cluster_id_t requester);
    entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.tag = tag;
    entry.state.sharers[requester] = 1'b1;
    return entry;
  endfunction

  // The owner counts as listed even where the sharer vector leaves it out. The
  // kind of the line does not matter to a walk.
  // verilator lint_off UNUSEDSIGNAL
  function automatic cluster_mask_t listed(dir_state_t state);
    // verilator lint_on UNUSEDSIGNAL
    cluster_mask_t clusters;
    clusters = state.sharers;
    if (state.owner_valid) begin
      clusters[state.owner] = 1'b1;
    end
    return clusters;
  endfunction

  // stage registers
  logic   rd_valid_q;
  op_t    rd_q;
  logic   cmp_valid_q;
  op_t    cmp_q;
  set_t   cmp_data_q;
  logic   chk_valid_q;
  late_t  chk_q;
  set_t   chk_data_q;
  logic   wr_valid_q;
  late_t  wr_q;
  set_t   wr_data_q;
  logic   wr_busy_q;
  logic   wr_granted_q;
  way_id_t pointer_q;

  logic   walk_pending_q;
  index_t walk_index_q;
  cluster_mask_t walk_exit_q;
  way_mask_t walk_disabled_q;

  // write stage signals, used by the bypasses of every earlier stage
  logic   write;
  set_t   write_set;

  // request queues
  logic    lookup_queued;
  sf_req_t lookup_head;
  logic    lookup_issue;
  logic    update_queued;
  sf_req_t update_head;
  logic    update_issue;
  logic    flow_issue;

  rhn_fifo #(
      .T    (sf_req_t),
      .Depth(QueueDepth)
  ) u_lookup_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(lookup_valid_i),
      .push_data_i (lookup_i),
      .push_ready_o(lookup_ready_o),
      .pop_valid_o (lookup_queued),
      .pop_data_o  (lookup_head),
      .pop_ready_i (lookup_issue),
      // verilator lint_off PINCONNECTEMPTY
      // push_ready_o alone paces the flow port
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  rhn_fifo #(
      .T    (sf_req_t),
      .Depth(QueueDepth)
  ) u_update_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(update_valid_i),
      .push_data_i (update_i),
      .push_ready_o(update_ready_o),
      .pop_valid_o (update_queued),
      .pop_data_o  (update_head),
      .pop_ready_i (update_issue),
      // verilator lint_off PINCONNECTEMPTY
      // push_ready_o alone paces the flow port
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // walk slot
  logic                     walk_issue;
  logic [WalkWaitWidth-1:0] walk_wait_q;
  logic                     walk_urgent;

  assign walk_ready_o = !walk_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pending_q <= 1'b0;
    end else if (walk_valid_i && walk_ready_o) begin
      walk_pending_q <= 1'b1;
    end else if (walk_issue) begin
      walk_pending_q <= 1'b0;
    end
  end

  // A walk normally takes the cycles the flow queues leave free. A bank kept
  // busy by both queues would hold it for ever, so after WalkPatience cycles
  // the walk goes ahead of them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= '0;
    end else if (!walk_pending_q || walk_issue) begin
      walk_wait_q <= '0;
    end else if (!walk_urgent) begin
      walk_wait_q <= walk_wait_q + 1'b1;
    end
  end

  assign walk_urgent = walk_wait_q == WalkWaitWidth'(WalkPatience);

  always_ff @(posedge clk_i) begin
    if (walk_valid_i && walk_ready_o) begin
      walk_index_q    <= walk_index_i;
      walk_exit_q     <= walk_exit_i;
      walk_disabled_q <= walk_disabled_i;
    end
  end

  // Arbitration: the write of this cycle holds the one port, then the update
  // head, then the lookup head, then walk. A lookup goes first when both heads
  // wait and the last flow issue was an update, so updates cannot starve
  // lookups. The write decision follows probe_hit_i, so the hazard answer
  // reaches the RAM address through a few gates and the issue-slot arbiters.
  logic update_ready;
  logic lookup_ready;
  logic issue;
  logic last_update_q;
  op_t  issue_op;

  assign update_ready = update_queued && !write && !walk_urgent;
  assign lookup_ready = lookup_queued && !write && !walk_urgent;
  assign lookup_want_o = lookup_ready && (!update_ready || last_update_q);
  assign lookup_issue = lookup_want_o && lookup_grant_i;
  assign update_issue = update_ready && !lookup_issue;
  assign flow_issue = lookup_issue || update_issue;
  assign walk_want_o = walk_pending_q && !write && !flow_issue;
  assign walk_issue = walk_want_o && walk_grant_i;
  assign issue = flow_issue || walk_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_update_q <= 1'b0;
    end else if (flow_issue) begin
      last_update_q <= update_issue;
    end
  end

  always_comb begin
    if (lookup_issue) begin
      issue_op = flow_op(lookup_head);
    end else if (update_issue) begin
      issue_op = flow_op(update_head);
    end else begin
      issue_op          = '0;
      issue_op.op       = SfWalk;
      issue_op.index    = walk_index_q;
      issue_op.exit     = walk_exit_q;
      issue_op.disabled = walk_disabled_q;
    end
  end

  // set storage
  logic                      ram_req;
  logic                      ram_we;
  index_t                    ram_addr;
  logic   [$bits(set_t)-1:0] ram_wdata;
  logic   [$bits(set_t)-1:0] ram_rdata;

  always_comb begin
    ram_req   = clear_valid_i || issue || write;
    ram_we    = clear_valid_i || write;
    ram_addr  = issue_op.index;
    ram_wdata = write_set;
    if (clear_valid_i) begin
      ram_addr  = clear_index_i;
      ram_wdata = '0;
    end else if (write) begin
      ram_addr = wr_q.op.index;
    end
  end

  rhn_ram_1p #(
      .Depth(BankSets),
      .Width($bits(set_t))
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // read stage: the write of this cycle is not in the RAM output yet
  set_t cmp_data_d;

  assign cmp_data_d = (write && wr_q.op.index == rd_q.index) ? write_set : set_t'(ram_rdata);

  // compare stage
  way_mask_t valid_vector;
  way_mask_t hit_vector;
  logic      hit;
  way_id_t   hit_way;
  way_id_t   candidate;
  logic      cmp_allocating;
  set_t      chk_data_d;
  entry_t    candidate_entry;
  logic      chk_writes;
  logic      contested;
  logic      pending;

  always_comb begin
    hit_way = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      valid_vector[way] = cmp_data_q[way].valid;
      hit_vector[way]   = cmp_data_q[way].valid && (cmp_data_q[way].tag == cmp_q.tag);
      if (hit_vector[way]) begin
        hit_way = hit_way | way_id_t'(way);
      end
    end
  end

  assign hit = hit_vector != '0;

  rhn_sf_victim u_victim (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_vector),
      .enable_i (cmp_q.way_enable),
      .pointer_i(pointer_q),
      .way_o    (candidate)
  );

  assign cmp_allocating = cmp_valid_q && !hit &&
      (cmp_q.op == SfAllocate || (cmp_q.op == SfLookup && cmp_q.allocate));

  // The candidate is rechecked on the set as it enters the check stage, which
  // holds the write of this cycle. A write still in the check stage may land
  // on the candidate, so such an allocation reports a done event.
  assign chk_data_d = (write && wr_q.op.index == cmp_q.index) ? write_set : cmp_data_q;
  assign candidate_entry = chk_data_d[candidate];
  assign chk_writes = chk_valid_q && (chk_q.alloc || chk_q.op.op == SfUpdate);
  assign contested = chk_writes && chk_q.op.index == cmp_q.index && chk_q.op.way == candidate;
  assign pending = candidate_entry.valid || contested;

  assign res_valid_o = cmp_valid_q && cmp_q.op == SfLookup;

  always_comb begin
    res_o = '{
        entry: cmp_q.entry,
        hit: hit,
        way: '0,
        state: '0,
        alloc_pending: cmp_allocating && pending
    };
    if (hit) begin
      res_o.way   = hit_way;
      res_o.state = cmp_data_q[hit_way].state;
    end else if (cmp_allocating) begin
      res_o.way = candidate;
    end
  end

  // walk result
  assign walk_valid_o = cmp_valid_q && cmp_q.op == SfWalk;

  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      walk_match_o[way] = cmp_data_q[way].valid && cmp_q.disabled[way];
      if ((listed(cmp_data_q[way].state) & cmp_q.exit) != '0) begin
        walk_match_o[way] = cmp_data_q[way].valid;
      end
      walk_line_o[way] = make_line(cmp_data_q[way].tag, cmp_q.index);
    end
  end

  // into the check stage
  logic  chk_load;
  late_t chk_d;

  assign chk_load = cmp_valid_q && (cmp_q.op == SfUpdate || cmp_q.op == SfAllocate ||
                                    cmp_allocating);

  always_comb begin
    chk_d              = '0;
    chk_d.op           = cmp_q;
    chk_d.alloc        = cmp_allocating;
    chk_d.victim       = cmp_allocating && candidate_entry.valid;
    chk_d.done         = cmp_q.op != SfLookup || pending;
    chk_d.victim_tag   = candidate_entry.tag;
    chk_d.victim_state = candidate_entry.state;
    if (cmp_q.op != SfUpdate) begin
      chk_d.op.way = hit ? hit_way : candidate;
    end
  end

  // check stage
  logic busy;
  logic chk_alloc;
  set_t wr_data_d;

  assign chk_alloc = chk_valid_q && chk_q.alloc;

  // a write of this cycle to the candidate way is not in the stage's copy of the set
  assign busy = chk_alloc && write && wr_q.op.index == chk_q.op.index &&
                wr_q.op.way == chk_q.op.way;

  assign probe_want_o = chk_alloc && chk_q.victim && !busy;
  assign probe_line_o = make_line(chk_q.victim_tag, chk_q.op.index);
  assign wr_data_d = (write && wr_q.op.index == chk_q.op.index) ? write_set : chk_data_q;

  // The pointer moves to the candidate as soon as the candidate holds a line
  // or is taken under it, whatever the outcome, so a replay tries the next way.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (chk_alloc && (chk_q.victim || busy)) begin
      pointer_q <= chk_q.op.way;
    end
  end

  // write stage
  entry_t written;
  logic   update_found;
  logic   alloc_ok;

  assign update_found = wr_data_q[wr_q.op.way].valid && wr_data_q[wr_q.op.way].tag == wr_q.op.tag;
  assign alloc_ok = !wr_busy_q &&
                    (!wr_q.victim || (wr_granted_q && !probe_hit_i && victim_avail_i));

  always_comb begin
    if (wr_q.op.op == SfUpdate) begin
      write   = wr_valid_q && update_found;
      written = '{valid: 1'b1, tag: wr_q.op.tag, state: wr_q.op.state};
      if (wr_q.op.invalidate) begin
        written = '0;
      end
    end else begin
      write   = wr_valid_q && wr_q.alloc && alloc_ok;
      written = fresh_entry(wr_q.op.tag, wr_q.op.requester);
    end
    write_set = wr_data_q;
    write_set[wr_q.op.way] = written;
  end

  assign victim_valid_o = wr_valid_q && wr_q.alloc && wr_q.victim && alloc_ok;
  assign victim_o = '{line: make_line(wr_q.victim_tag, wr_q.op.index), state: wr_q.victim_state};

  assign done_valid_o = wr_valid_q && wr_q.done;

  always_comb begin
    done_o = '{entry: wr_q.op.entry, kind: SfDoneAlloc, way: wr_q.op.way};
    if (wr_q.op.op == SfUpdate) begin
      done_o.kind = SfDoneUpdate;
    end else if (wr_q.alloc && !alloc_ok) begin
      done_o.kind = SfDoneReplay;
    end
  end

  // pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= 1'b0;
      cmp_valid_q  <= 1'b0;
      chk_valid_q  <= 1'b0;
      wr_valid_q   <= 1'b0;
      wr_busy_q    <= 1'b0;
      wr_granted_q <= 1'b0;
    end else begin
      rd_valid_q   <= issue;
      cmp_valid_q  <= rd_valid_q;
      chk_valid_q  <= chk_load;
      wr_valid_q   <= chk_valid_q;
      wr_busy_q    <= busy;
      wr_granted_q <= probe_want_o && probe_grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      rd_q <= issue_op;
    end
    if (rd_valid_q) begin
      cmp_q      <= rd_q;
      cmp_data_q <= cmp_data_d;
    end
    if (chk_load) begin
      chk_q      <= chk_d;
      chk_data_q <= chk_data_d;
    end
    if (chk_valid_q) begin
      wr_q      <= chk_q;
      wr_data_q <= wr_data_d;
    end
  end

  assign idle_o = !lookup_queued && !update_queued && !walk_pending_q && !rd_valid_q && !cmp_valid_q &&
                  !chk_valid_q && !wr_valid_q;

  // checks
`ifdef RHN_ASSERTIONS_ON
  function automatic logic tags_unique(set_t data);
    for (int unsigned way = 0; way < SfWays; way++) begin
      for (int unsigned other = way + 1; other < SfWays; other++) begin
        if (data[way].valid && data[other].valid && data[way].tag == data[other].tag) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  index_t issue_index;
  assign issue_index = issue_op.index;
`endif

  `RHN_ASSERT_INIT(SizeValid, NumSets >= 16 && (NumSets & (NumSets - 1)) == 0 && BankId < SfBanks)
  `RHN_ASSERT_KNOWN(LookupValidKnown, lookup_valid_i)
  `RHN_ASSERT_KNOWN(UpdateValidKnown, update_valid_i)
  `RHN_ASSERT_KNOWN(ProbeHitKnown, probe_hit_i)
  `RHN_ASSERT(LookupOp, lookup_valid_i |-> lookup_i.op == SfLookup)
  `RHN_ASSERT(UpdateOp, update_valid_i |-> update_i.op == SfUpdate || update_i.op == SfAllocate)
  `RHN_ASSERT(LookupBank, lookup_valid_i |-> lookup_i.line[SfBankIdWidth-1:0] == Bank)
  `RHN_ASSERT(UpdateBank, update_valid_i |-> update_i.line[SfBankIdWidth-1:0] == Bank)
  `RHN_ASSERT(NothingDuringClear,
              clear_valid_i |-> !lookup_valid_i && !update_valid_i && !walk_valid_i && idle_o)
  `RHN_ASSERT(OneFlowIssue, !(lookup_issue && update_issue))
  `RHN_ASSERT(
      LookupAfterUpdate,
      update_queued && lookup_queued && last_update_q && !write && !walk_urgent |-> lookup_want_o)
  `RHN_ASSERT(PortReadOrWrite, !(issue && write))
  `RHN_ASSERT(WriteAfterRead, write |-> $past(issue, 4) && $past(issue_index, 4) == wr_q.op.index)
  `RHN_ASSERT(WrittenTagsUnique, write |-> tags_unique(write_set))
  `RHN_ASSERT(UpdateFindsLine, wr_valid_q && wr_q.op.op == SfUpdate |-> update_found)
  `RHN_ASSERT(AllocateMisses, cmp_valid_q && cmp_q.op == SfAllocate |-> !hit)
  `RHN_ASSERT(SilentAllocationWrites, wr_valid_q && wr_q.alloc && !wr_q.done |-> write)
  `RHN_ASSERT(VictimChecked, victim_valid_o |-> wr_granted_q && write)
  `RHN_ASSERT(GrantRequested, probe_grant_i |-> probe_want_o)
  `RHN_ASSERT(LookupGrantWanted, lookup_grant_i |-> lookup_want_o)
  `RHN_ASSERT(WalkGrantWanted, walk_grant_i |-> walk_want_o)
  `RHN_ASSERT(UrgentWalkAlone, walk_urgent |-> !flow_issue)
  `RHN_COVER(WalkUrgent, walk_urgent && (lookup_queued || update_queued))
  `RHN_COVER(LookupTakesTurn, lookup_issue && update_queued)
  `RHN_COVER(UpdateWhileSlotLost, update_issue && lookup_want_o && !lookup_grant_i)
  `RHN_COVER(ReplayOnLiveLine, wr_valid_q && wr_q.victim && wr_granted_q && probe_hit_i)
  `RHN_COVER(ReplayOnReserve, wr_valid_q && wr_q.victim && wr_granted_q && !victim_avail_i)
  `RHN_COVER(ReplayOnBusyWay, wr_valid_q && wr_busy_q)
  `RHN_COVER(BypassIntoRead, rd_valid_q && write && wr_q.op.index == rd_q.index)
  `RHN_COVER(BypassIntoCheck, cmp_allocating && write && wr_q.op.index == cmp_q.index)
  `RHN_COVER(RecheckFindsVictim,
             cmp_allocating && !valid_vector[candidate] && candidate_entry.valid)

endmodule
