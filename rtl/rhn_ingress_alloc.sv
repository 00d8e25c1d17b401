`include "rhn_assert.svh"

module rhn_ingress_alloc
  import rhn_pkg::*;
#(
    parameter  int unsigned NumEntries    = 64,
    parameter  int unsigned VictimReserve = 4,
    parameter  int unsigned WalkerPool    = 10,
    localparam int unsigned CountWidth    = $clog2(MaxEntries + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         walk_active_i,
    input  logic        [CountWidth-1:0] reserved_i,
    input  logic                         victim_take_i,
    input  logic                         walker_take_i,
    input  logic                         general_take_i,
    input  logic                         retire_valid_i,
    input  entry_id_t                    retire_entry_i,
    output logic                         pick_valid_o,
    output entry_id_t                    pick_entry_o,
    output logic        [CountWidth-1:0] reserve_free_o,
    output logic        [CountWidth-1:0] walker_free_o,
    output logic        [CountWidth-1:0] general_free_o,
    output entry_mask_t                  live_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = MaxEntries / GroupSize;
  localparam int unsigned GroupIdWidth = $clog2(NumGroups);
  localparam int unsigned SlotIdWidth = $clog2(GroupSize);
  localparam entry_mask_t EntriesMask = entry_mask_t'((65'(1) << NumEntries) - 65'(1));
  localparam logic [CountWidth-1:0] ReserveSize = CountWidth'(VictimReserve);
  localparam logic [CountWidth-1:0] WalkerSize = CountWidth'(WalkerPool);
  localparam logic [CountWidth-1:0] GeneralSize = CountWidth'(NumEntries - VictimReserve);

  // a transfer into the walker pool leaves room for one grant and one accept
  localparam logic [CountWidth-1:0] TransferMargin = CountWidth'(3);

  entry_mask_t free_q;
  entry_mask_t free_d;
  entry_mask_t live_q;
  entry_mask_t walker_entry_q;
  logic pick_valid_q;
  logic pick_valid_d;
  entry_id_t pick_q;
  entry_id_t pick_d;

  logic retire_q;
  entry_id_t retire_entry_q;
  logic retire_walker_q;

  logic [CountWidth-1:0] reserve_q;
  logic [CountWidth-1:0] walker_free_q;
  logic [CountWidth-1:0] walker_live_q;
  logic [CountWidth-1:0] general_q;
  logic [CountWidth-1:0] walker_occupancy;

  logic take;
  logic refill_pick;
  logic refill_reserve;
  logic refill_walker;
  logic refill_general;
  logic transfer;

  // lowest free entry, in two levels of eight
  logic [NumGroups-1:0] group_any;
  logic [SlotIdWidth-1:0] group_slot[NumGroups];
  logic [GroupIdWidth-1:0] first_group;
  logic free_any;
  entry_id_t free_first;
  entry_mask_t free_first_mask;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_any[g]  = |free_q[g*GroupSize+:GroupSize];
      group_slot[g] = '0;
      for (int s = GroupSize - 1; s >= 0; s--) begin
        if (free_q[g*GroupSize+s]) begin
          group_slot[g] = SlotIdWidth'(s);
        end
      end
    end
    first_group = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        first_group = GroupIdWidth'(g);
      end
    end
  end

  assign free_any = |group_any;
  assign free_first = {first_group, group_slot[first_group]};
  assign free_first_mask = entry_mask_t'(1) << free_first;

  // pick register refill
  assign take = victim_take_i || walker_take_i || general_take_i;
  assign refill_pick = !pick_valid_q || take;

  always_comb begin
    free_d = free_q;
    pick_d = pick_q;
    pick_valid_d = pick_valid_q;
    if (refill_pick) begin
      if (free_any) begin
        pick_d = free_first;
        pick_valid_d = 1'b1;
        free_d = free_d & ~free_first_mask;
      end else begin
        pick_d = retire_entry_q;
        pick_valid_d = retire_q;
      end
    end
    if (retire_q && !(refill_pick && !free_any)) begin
      free_d[retire_entry_q] = 1'b1;
    end
  end

  // free list, pick register and live entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q          <= EntriesMask & ~entry_mask_t'(1);
      pick_valid_q    <= 1'b1;
      pick_q          <= '0;
      live_q          <= '0;
      walker_entry_q  <= '0;
      retire_q        <= 1'b0;
      retire_entry_q  <= '0;
      retire_walker_q <= 1'b0;
    end else begin
      free_q       <= free_d;
      pick_valid_q <= pick_valid_d;
      pick_q       <= pick_d;
      if (take) begin
        live_q[pick_q]         <= 1'b1;
        walker_entry_q[pick_q] <= walker_take_i;
      end
      if (retire_valid_i) begin
        live_q[retire_entry_i] <= 1'b0;
      end
      retire_q        <= retire_valid_i;
      retire_entry_q  <= retire_entry_i;
      retire_walker_q <= retire_valid_i && walker_entry_q[retire_entry_i];
    end
  end

  // pool refill: victim reserve, then walker pool, then general pool
  assign walker_occupancy = walker_free_q + walker_live_q;
  assign refill_reserve = retire_q && reserve_q < ReserveSize;
  assign refill_walker = retire_q && !refill_reserve && walk_active_i &&
                         walker_occupancy < WalkerSize;
  assign refill_general = retire_q && !refill_reserve && !refill_walker;

  // an idle slice retires nothing, so a walk that starts then fills its pool
  // from free general entries that no grant holds
  assign transfer = walk_active_i && !refill_walker && walker_occupancy < WalkerSize &&
                    general_q >= reserved_i + TransferMargin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q     <= ReserveSize;
      walker_free_q <= '0;
      walker_live_q <= '0;
      general_q     <= GeneralSize;
    end else begin
      reserve_q <= reserve_q + CountWidth'(refill_reserve) - CountWidth'(victim_take_i);
      if (walk_active_i) begin
        walker_free_q <= walker_free_q + CountWidth'(refill_walker) + CountWidth'(transfer)
                       - CountWidth'(walker_take_i);
        general_q <= general_q + CountWidth'(refill_general) - CountWidth'(transfer)
                   - CountWidth'(general_take_i);
      end else begin
        walker_free_q <= '0;
        general_q <= general_q + walker_free_q + CountWidth'(refill_general)
                   - CountWidth'(general_take_i);
      end
      walker_live_q <= walker_live_q + CountWidth'(walker_take_i) - CountWidth'(retire_walker_q);
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_entry_o = pick_q;
  assign reserve_free_o = reserve_q;
  assign walker_free_o = walker_free_q;
  assign general_free_o = general_q;
  assign live_o = live_q;

  // checks
  `RHN_ASSERT_INIT(pools_fit, VictimReserve + WalkerPool < NumEntries && NumEntries <= MaxEntries)
  `RHN_ASSERT_ONEHOT0(one_take, {victim_take_i, walker_take_i, general_take_i})
  `RHN_ASSERT(take_has_pick, take |-> pick_valid_q)
  `RHN_ASSERT(pick_not_live, pick_valid_q |-> !live_q[pick_q])
  `RHN_ASSERT(pick_not_free, pick_valid_q |-> !free_q[pick_q])
  `RHN_ASSERT(free_not_live, (free_q & live_q) == '0)
  `RHN_ASSERT(free_in_range, (free_q & ~EntriesMask) == '0)
  `RHN_ASSERT(retire_live, retire_valid_i |-> live_q[retire_entry_i])
  `RHN_ASSERT(retire_not_taken, retire_valid_i && take |-> retire_entry_i != pick_q)
  `RHN_ASSERT(victim_from_reserve, victim_take_i |-> reserve_q != '0)
  `RHN_ASSERT(walker_from_pool, walker_take_i |-> walk_active_i && walker_free_q != '0)
  `RHN_ASSERT(general_from_pool, general_take_i |-> general_q != '0)
  `RHN_ASSERT(reserve_bound, reserve_q <= ReserveSize)
  `RHN_ASSERT(walker_bound, walker_occupancy <= WalkerSize || !walk_active_i)

`ifdef RHN_ASSERTIONS_ON
  logic [CountWidth-1:0] pool_sum;
  logic [CountWidth-1:0] free_count;
  logic [CountWidth-1:0] used_count;

  assign pool_sum   = reserve_q + walker_free_q + general_q;
  assign free_count = CountWidth'($countones(free_q)) + CountWidth'(pick_valid_q);
  assign used_count = CountWidth'($countones(live_q)) + CountWidth'(retire_q);

  `RHN_ASSERT(pools_match_free_list, pool_sum == free_count)
  `RHN_ASSERT(pools_add_up, pool_sum + used_count == CountWidth'(NumEntries))
`endif

endmodule
