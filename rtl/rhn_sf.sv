`include "rhn_assert.svh"

module rhn_sf
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter int unsigned NumSets = 1024
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic ready_o,
    input logic lookup_valid_i,
    input sf_req_t lookup_i,
    output logic lookup_ready_o,
    input logic update_valid_i,
    input sf_req_t update_i,
    output logic update_ready_o,
    output logic res_valid_o,
    output sf_result_t res_o,
    output logic [SfBanks-1:0] done_valid_o,
    output sf_done_t [SfBanks-1:0] done_o,
    output logic victim_valid_o,
    output sf_victim_t victim_o,
    input logic victim_avail_i,
    output logic probe_valid_o,
    output line_t probe_line_o,
    input logic probe_hit_i,
    input logic walk_valid_i,
    // only the set bits of this size are used
    // verilator lint_off UNUSEDSIGNAL
    input logic [$clog2(SfSetsFull)-1:0] walk_set_i,
    // verilator lint_on UNUSEDSIGNAL
    input cluster_mask_t walk_exit_i,
    input way_mask_t walk_disabled_i,
    output logic walk_ready_o,
    output logic walk_valid_o,
    output way_mask_t walk_match_o,
    output line_t [SfWays-1:0] walk_line_o,
    output logic idle_o
);

  localparam int unsigned SetWidth = $clog2(NumSets);
  localparam int unsigned IndexWidth = SetWidth - SfBankIdWidth;
  localparam int unsigned BankSets = NumSets / SfBanks;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [SfBanks-1:0] bank_mask_t;
  typedef logic [SfBankIdWidth-1:0] bank_id_t;

  // clear after reset
  logic   ready;
  logic   clear_valid;
  index_t clear_index;

  rhn_sf_clear #(
      .Depth(BankSets)
  ) u_clear (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_valid_o(clear_valid),
      .clear_index_o(clear_index),
      .ready_o      (ready)
  );

  assign ready_o = ready;

  // request and walk routing by set[1:0]
  bank_id_t   lookup_bank;
  bank_id_t   update_bank;
  bank_id_t   walk_bank;
  index_t     walk_index;
  bank_mask_t bank_lookup_valid;
  bank_mask_t bank_lookup_ready;
  bank_mask_t bank_update_valid;
  bank_mask_t bank_update_ready;
  bank_mask_t bank_walk_valid;
  bank_mask_t bank_walk_ready;

  assign lookup_bank = lookup_i.line[SfBankIdWidth-1:0];
  assign update_bank = update_i.line[SfBankIdWidth-1:0];
  assign walk_bank   = walk_set_i[SfBankIdWidth-1:0];
  assign walk_index  = walk_set_i[SetWidth-1:SfBankIdWidth];

  always_comb begin
    for (int unsigned bank = 0; bank < SfBanks; bank++) begin
      bank_lookup_valid[bank] = ready && lookup_valid_i && lookup_bank == bank_id_t'(bank);
      bank_update_valid[bank] = ready && update_valid_i && update_bank == bank_id_t'(bank);
      bank_walk_valid[bank]   = ready && walk_valid_i && walk_bank == bank_id_t'(bank);
    end
  end

  assign lookup_ready_o = ready && bank_lookup_ready[lookup_bank];
  assign update_ready_o = ready && bank_update_ready[update_bank];
  assign walk_ready_o   = ready && bank_walk_ready[walk_bank];

  // banks
  bank_mask_t                           lookup_want;
  bank_mask_t                           lookup_grant;
  bank_mask_t                           walk_want;
  bank_mask_t                           walk_grant;
  bank_mask_t                           probe_want;
  bank_mask_t                           probe_grant;
  bank_mask_t                           bank_res_valid;
  sf_result_t [SfBanks-1:0]             bank_res;
  bank_mask_t                           bank_walk_result;
  way_mask_t  [SfBanks-1:0]             bank_walk_match;
  line_t      [SfBanks-1:0][SfWays-1:0] bank_walk_line;
  line_t      [SfBanks-1:0]             bank_probe_line;
  bank_mask_t                           bank_victim_valid;
  sf_victim_t [SfBanks-1:0]             bank_victim;
  bank_mask_t                           bank_idle;
  logic                                 avail_q;

  for (genvar bank = 0; bank < SfBanks; bank++) begin : gen_bank
    rhn_sf_bank #(
        .NumSets(NumSets),
        .BankId (bank)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_valid_i  (clear_valid),
        .clear_index_i  (clear_index),
        .lookup_valid_i (bank_lookup_valid[bank]),
        .lookup_i       (lookup_i),
        .lookup_ready_o (bank_lookup_ready[bank]),
        .update_valid_i (bank_update_valid[bank]),
        .update_i       (update_i),
        .update_ready_o (bank_update_ready[bank]),
        .walk_valid_i   (bank_walk_valid[bank]),
        .walk_index_i   (walk_index),
        .walk_exit_i    (walk_exit_i),
        .walk_disabled_i(walk_disabled_i),
        .walk_ready_o   (bank_walk_ready[bank]),
        .lookup_want_o  (lookup_want[bank]),
        .lookup_grant_i (lookup_grant[bank]),
        .walk_want_o    (walk_want[bank]),
        .walk_grant_i   (walk_grant[bank]),
        .res_valid_o    (bank_res_valid[bank]),
        .res_o          (bank_res[bank]),
        .walk_valid_o   (bank_walk_result[bank]),
        .walk_match_o   (bank_walk_match[bank]),
        .walk_line_o    (bank_walk_line[bank]),
        .probe_want_o   (probe_want[bank]),
        .probe_line_o   (bank_probe_line[bank]),
        .probe_grant_i  (probe_grant[bank]),
        .probe_hit_i    (probe_hit_i),
        .victim_avail_i (avail_q),
        .victim_valid_o (bank_victim_valid[bank]),
        .victim_o       (bank_victim[bank]),
        .done_valid_o   (done_valid_o[bank]),
        .done_o         (done_o[bank]),
        .idle_o         (bank_idle[bank])
    );
  end

  // One lookup a cycle enters the banks, so every result leaves three cycles
  // after its arbitration without an output queue. Walks do the same.
  logic lookup_any;
  logic walk_any;
  logic probe_any;

  rhn_rr_arbiter #(
      .N(SfBanks)
  ) u_lookup_slot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lookup_want),
      .advance_i  (lookup_any),
      .grant_o    (lookup_grant),
      // verilator lint_off PINCONNECTEMPTY
      // the banks take the one-hot grant
      .grant_idx_o(),
      // verilator lint_on PINCONNECTEMPTY
      .valid_o    (lookup_any)
  );

  rhn_rr_arbiter #(
      .N(SfBanks)
  ) u_walk_slot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (walk_want),
      .advance_i  (walk_any),
      .grant_o    (walk_grant),
      // verilator lint_off PINCONNECTEMPTY
      // the banks take the one-hot grant
      .grant_idx_o(),
      // verilator lint_on PINCONNECTEMPTY
      .valid_o    (walk_any)
  );

  // one victim probe a cycle, so at most one set write takes a victim
  bank_id_t probe_bank;

  rhn_rr_arbiter #(
      .N(SfBanks)
  ) u_probe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (probe_want),
      .advance_i  (probe_any),
      .grant_o    (probe_grant),
      .grant_idx_o(probe_bank),
      .valid_o    (probe_any)
  );

  assign probe_valid_o = probe_any;
  assign probe_line_o  = bank_probe_line[probe_bank];

  // The reserve is sampled in the probe cycle and used in the write cycle.
  // Ingress discounts the claim of its own cycle, so writes in consecutive
  // cycles never count the same free entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= 1'b0;
    end else begin
      avail_q <= victim_avail_i;
    end
  end

  // victim to ingress
  always_comb begin
    victim_valid_o = bank_victim_valid != '0;
    victim_o = '0;
    for (int unsigned bank = 0; bank < SfBanks; bank++) begin
      if (bank_victim_valid[bank]) begin
        victim_o = victim_o | bank_victim[bank];
      end
    end
  end

  // lookup result register
  logic       res_valid_q;
  sf_result_t res_q;
  sf_result_t res_d;

  always_comb begin
    res_d = '0;
    for (int unsigned bank = 0; bank < SfBanks; bank++) begin
      if (bank_res_valid[bank]) begin
        res_d = res_d | bank_res[bank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= bank_res_valid != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bank_res_valid != '0) begin
      res_q <= res_d;
    end
  end

  assign res_valid_o = res_valid_q;
  assign res_o = res_q;

  // walk result register
  logic                   walk_valid_q;
  way_mask_t              walk_match_q;
  line_t     [SfWays-1:0] walk_line_q;
  way_mask_t              walk_match_d;
  line_t     [SfWays-1:0] walk_line_d;

  always_comb begin
    walk_match_d = '0;
    walk_line_d  = '0;
    for (int unsigned bank = 0; bank < SfBanks; bank++) begin
      if (bank_walk_result[bank]) begin
        walk_match_d = walk_match_d | bank_walk_match[bank];
        walk_line_d  = walk_line_d | bank_walk_line[bank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
    end else begin
      walk_valid_q <= bank_walk_result != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bank_walk_result != '0) begin
      walk_match_q <= walk_match_d;
      walk_line_q  <= walk_line_d;
    end
  end

  assign walk_valid_o = walk_valid_q;
  assign walk_match_o = walk_match_q;
  assign walk_line_o = walk_line_q;

  assign idle_o = ready && bank_idle == '1 && !res_valid_q && !walk_valid_q;

  // checks
  `RHN_ASSERT_INIT(
      SizeValid,
      NumSets >= 16 && NumSets <= SfSetsFull && (NumSets & (NumSets - 1)) == 0 && NumEntries <= MaxEntries)
  `RHN_ASSERT_KNOWN(LookupValidKnown, lookup_valid_i)
  `RHN_ASSERT_KNOWN(UpdateValidKnown, update_valid_i)
  `RHN_ASSERT_KNOWN(WalkValidKnown, walk_valid_i)
  `RHN_ASSERT_KNOWN(AvailKnown, victim_avail_i)
  `RHN_ASSERT_KNOWN(ResValidKnown, res_valid_o)
  `RHN_ASSERT_KNOWN(DoneValidKnown, done_valid_o)
  `RHN_ASSERT_KNOWN(VictimValidKnown, victim_valid_o)
  `RHN_ASSERT_KNOWN(ProbeValidKnown, probe_valid_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(Lookup, lookup_valid_i, lookup_ready_o, lookup_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(Update, update_valid_i, update_ready_o, update_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(Walk, walk_valid_i, walk_ready_o, walk_set_i)
  `RHN_ASSERT(LookupAfterReady, lookup_valid_i && lookup_ready_o |-> ready_o)
  `RHN_ASSERT(UpdateAfterReady, update_valid_i && update_ready_o |-> ready_o)
  `RHN_ASSERT(WalkAfterReady, walk_valid_i && walk_ready_o |-> ready_o)
  `RHN_ASSERT(LookupEntryInRange, lookup_valid_i |-> 32'(lookup_i.entry) < NumEntries)
  `RHN_ASSERT(UpdateEntryInRange, update_valid_i |-> 32'(update_i.entry) < NumEntries)
  `RHN_ASSERT(LookupPortOp, lookup_valid_i |-> lookup_i.op == SfLookup)
  `RHN_ASSERT(UpdatePortOp, update_valid_i |-> update_i.op == SfUpdate || update_i.op == SfAllocate)
  `RHN_ASSERT(OneRequestPerEntry,
              lookup_valid_i && update_valid_i |-> lookup_i.entry != update_i.entry)
  `RHN_ASSERT(LookupAllocationHasWay,
              lookup_valid_i && lookup_i.allocate |-> lookup_i.way_enable != '0)
  `RHN_ASSERT(AllocationHasWay,
              update_valid_i && update_i.op == SfAllocate |-> update_i.way_enable != '0)
  `RHN_ASSERT(WalkSetInRange, walk_valid_i |-> 32'(walk_set_i) < NumSets)
  `RHN_ASSERT_ONEHOT0(OneResult, bank_res_valid)
  `RHN_ASSERT_ONEHOT0(OneWalkResult, bank_walk_result)
  `RHN_ASSERT_ONEHOT0(OneProbe, probe_grant)
  `RHN_ASSERT_ONEHOT0(OneVictim, bank_victim_valid)
  `RHN_ASSERT(ProbeAnswered, probe_hit_i |-> $past(probe_valid_o))
  `RHN_ASSERT(VictimInWriteCycle, victim_valid_o |-> (bank_victim_valid & done_valid_o) != '0)
  `RHN_COVER(VictimsBackToBack, victim_valid_o && $past(victim_valid_o))
  `RHN_COVER(ProbeContended, $countones(probe_want) > 1)
  `RHN_COVER(LookupContended, $countones(lookup_want) > 1)
  `RHN_COVER(
      BothPortsOneBank,
      lookup_valid_i && lookup_ready_o && update_valid_i && update_ready_o && lookup_bank == update_bank)

endmodule
