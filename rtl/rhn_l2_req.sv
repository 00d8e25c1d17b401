`include "rhn_assert.svh"

module rhn_l2_req
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
#(
    parameter node_id_t ClusterId = '0
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // cluster port
    input  logic    req_valid_i,
    input  l2_req_t req_i,
    output logic    req_ready_o,
    output logic    rsp_valid_o,
    output l2_rsp_t rsp_o,
    input  logic    hold_i,

    // passes into the pipe
    output logic         new_valid_o,
    output l2_req_pass_t new_o,
    input  logic         new_ready_i,
    output logic         replay_valid_o,
    output l2_req_pass_t replay_o,
    input  logic         replay_ready_i,

    // decisions and results
    input  logic            outcome_valid_i,
    input  l2_req_outcome_t outcome_i,
    input  logic            store_rd_valid_i,
    input  l2_slot_t        store_rd_slot_i,
    output l2_store_data_t  store_rd_data_o,
    input  logic            result_valid_i,
    input  l2_rsp_t         result_i,

    // wake-up
    input logic        mshr_freed_valid_i,
    input l2_mshr_id_t mshr_freed_id_i,
    input logic        wb_freed_valid_i,
    input l2_wb_id_t   wb_freed_id_i,

    // status
    output logic          [L2SlotIdWidth:0] slots_live_o,
    output logic                            err_valid_o,
    output l2_err_event_t                   err_o
);

  localparam int unsigned StoreWidth = $bits(l2_store_data_t);
  localparam int unsigned LiveWidth = L2SlotIdWidth + 1;

  typedef enum logic [3:0] {
    SlotFree = 4'd0,
    SlotWait = 4'd1,
    SlotReady = 4'd2,
    SlotPass = 4'd3,
    SlotOwn = 4'd4,
    SlotParkMshr = 4'd5,
    SlotParkWb = 4'd6,
    SlotParkResource = 4'd7,
    SlotWoken = 4'd8,
    SlotAnswered = 4'd9
  } slot_state_e;

  typedef logic [LiveWidth-1:0] live_count_t;

  // slot table
  slot_state_e [L2NumSlots-1:0] state_q;
  slot_state_e [L2NumSlots-1:0] state_d;
  l2_slot_mask_t tail_q;
  l2_slot_mask_t tail_d;
  l2_slot_mask_t next_valid_q;
  l2_slot_mask_t next_valid_d;
  l2_slot_t [L2NumSlots-1:0] next_q;
  line_addr_t [L2NumSlots-1:0] line_q;
  l2_op_e [L2NumSlots-1:0] op_q;
  l2_slot_mask_t partial_q;
  l2_mshr_id_t [L2NumSlots-1:0] park_q;

  // port registers
  logic ready_q;
  logic in_valid_q;
  l2_req_t in_q;
  logic accept;

  assign accept = req_valid_i && ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      ready_q <= !hold_i;
      in_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_q <= req_i;
    end
  end

  assign req_ready_o = ready_q;

  // outcome decode
  logic outcome_done;
  logic [L2NumSlots-1:0] done_mask;
  l2_slot_t done_next;
  logic done_has_next;

  assign outcome_done = outcome_valid_i && outcome_i.outcome == L2OutcomeDone;
  assign done_mask = outcome_done ? L2NumSlots'(1) << outcome_i.slot : '0;
  assign done_has_next = outcome_done && next_valid_q[outcome_i.slot];
  assign done_next = next_q[outcome_i.slot];

  // insertion behind the youngest live request of the line
  // A slot answered in this cycle is no longer a tail, so a request of its
  // line starts ready instead of waiting for a Done that has already passed.
  logic id_in_use;
  logic insert;
  logic linked;
  logic in_partial;
  l2_slot_mask_t line_match;
  l2_slot_mask_t pred_mask;

  assign id_in_use = state_q[in_q.id] != SlotFree;
  assign insert = in_valid_q && !id_in_use;
  assign in_partial = in_q.op == L2OpStore && !(&in_q.be);

  always_comb begin
    for (int unsigned i = 0; i < L2NumSlots; i++) begin
      line_match[i] = tail_q[i] && line_q[i] == in_q.addr;
    end
  end

  assign pred_mask = insert ? line_match & ~done_mask : '0;
  assign linked = |pred_mask;

  // first passes
  l2_slot_mask_t ready_mask;
  l2_slot_mask_t new_grant;
  l2_slot_t new_grant_idx;
  logic ready_any;
  logic new_load;
  logic new_pick;
  logic bypass;
  logic direct;
  logic direct_taken;
  l2_req_pass_t port_pass;
  logic new_valid_q;
  l2_req_pass_t new_q;

  always_comb begin
    for (int unsigned i = 0; i < L2NumSlots; i++) begin
      ready_mask[i] = state_q[i] == SlotReady;
    end
  end

  assign new_load = !new_valid_q || new_ready_i;
  assign new_pick = new_load && ready_any;

  // A request that starts a chain while no slot is ready skips the table.
  // With the new register empty it is offered to P0 from the port register
  // in the cycle of its insertion, and kept in the register if not taken, so
  // the offer stays stable.
  assign bypass   = insert && !linked && new_load && !ready_any;
  assign direct   = insert && !linked && !ready_any && !new_valid_q;
  assign direct_taken = direct && new_ready_i;

  rhn_rr_arbiter #(
      .N(L2NumSlots)
  ) u_new_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ready_mask),
      .advance_i  (new_pick),
      .grant_o    (new_grant),
      .grant_idx_o(new_grant_idx),
      .valid_o    (ready_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_valid_q <= 1'b0;
    end else if (new_load) begin
      new_valid_q <= ready_any || (bypass && !direct_taken);
    end
  end

  assign port_pass.slot = in_q.id;
  assign port_pass.op = in_q.op;
  assign port_pass.line = in_q.addr;
  assign port_pass.partial = in_partial;

  always_ff @(posedge clk_i) begin
    if (new_pick) begin
      new_q.slot <= new_grant_idx;
      new_q.op <= op_q[new_grant_idx];
      new_q.line <= line_q[new_grant_idx];
      new_q.partial <= partial_q[new_grant_idx];
    end else if (bypass) begin
      new_q <= port_pass;
    end
  end

  assign new_valid_o = new_valid_q || direct;
  assign new_o = new_valid_q ? new_q : port_pass;

  // replays
  l2_slot_mask_t woken_mask;
  l2_slot_mask_t replay_grant;
  l2_slot_t replay_grant_idx;
  logic woken_any;
  logic replay_load;
  logic replay_pick;
  logic replay_valid_q;
  l2_req_pass_t replay_q;

  always_comb begin
    for (int unsigned i = 0; i < L2NumSlots; i++) begin
      woken_mask[i] = state_q[i] == SlotWoken;
    end
  end

  assign replay_load = !replay_valid_q || replay_ready_i;
  assign replay_pick = replay_load && woken_any;

  rhn_rr_arbiter #(
      .N(L2NumSlots)
  ) u_replay_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (woken_mask),
      .advance_i  (replay_pick),
      .grant_o    (replay_grant),
      .grant_idx_o(replay_grant_idx),
      .valid_o    (woken_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
    end else if (replay_load) begin
      replay_valid_q <= woken_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (replay_pick) begin
      replay_q.slot <= replay_grant_idx;
      replay_q.op <= op_q[replay_grant_idx];
      replay_q.line <= line_q[replay_grant_idx];
      replay_q.partial <= partial_q[replay_grant_idx];
    end
  end

  assign replay_valid_o = replay_valid_q;
  assign replay_o = replay_q;

  // wake-up of parked slots
  l2_slot_mask_t wake_mask;

  always_comb begin
    for (int unsigned i = 0; i < L2NumSlots; i++) begin
      unique case (state_q[i])
        SlotParkMshr: wake_mask[i] = mshr_freed_valid_i && park_q[i] == mshr_freed_id_i;
        SlotParkWb: wake_mask[i] = wb_freed_valid_i && park_q[i] == l2_mshr_id_t'(wb_freed_id_i);
        SlotParkResource: wake_mask[i] = mshr_freed_valid_i || wb_freed_valid_i;
        default: wake_mask[i] = 1'b0;
      endcase
    end
  end

  // outcome of a pass
  // The pipe replays a request whose entry is freed in its decision cycle.
  // A park that meets the free of its entry here is still taken as woken, so
  // the slot cannot be left parked on an entry that no longer exists.
  slot_state_e outcome_state;

  always_comb begin
    unique case (outcome_i.outcome)
      L2OutcomeDone: outcome_state = SlotAnswered;
      L2OutcomeOwn: outcome_state = SlotOwn;
      L2OutcomeParkMshr: begin
        if (mshr_freed_valid_i && mshr_freed_id_i == outcome_i.index) begin
          outcome_state = SlotWoken;
        end else begin
          outcome_state = SlotParkMshr;
        end
      end
      L2OutcomeParkWb: begin
        if (wb_freed_valid_i && l2_mshr_id_t'(wb_freed_id_i) == outcome_i.index) begin
          outcome_state = SlotWoken;
        end else begin
          outcome_state = SlotParkWb;
        end
      end
      L2OutcomeParkResource: begin
        if (mshr_freed_valid_i || wb_freed_valid_i) begin
          outcome_state = SlotWoken;
        end else begin
          outcome_state = SlotParkResource;
        end
      end
      default: outcome_state = SlotWoken;
    endcase
  end

  // slot state
  always_comb begin
    state_d = state_q;
    tail_d = tail_q;
    next_valid_d = next_valid_q;

    for (int unsigned i = 0; i < L2NumSlots; i++) begin
      if (insert && in_q.id == l2_slot_t'(i)) begin
        tail_d[i] = 1'b1;
        next_valid_d[i] = 1'b0;
        if (bypass) begin
          state_d[i] = SlotPass;
        end else if (linked) begin
          state_d[i] = SlotWait;
        end else begin
          state_d[i] = SlotReady;
        end
      end

      if (pred_mask[i]) begin
        tail_d[i] = 1'b0;
        next_valid_d[i] = 1'b1;
      end

      if (new_pick && new_grant[i]) begin
        state_d[i] = SlotPass;
      end

      if (replay_pick && replay_grant[i]) begin
        state_d[i] = SlotPass;
      end

      if (wake_mask[i]) begin
        state_d[i] = SlotWoken;
      end

      if (done_has_next && done_next == l2_slot_t'(i)) begin
        state_d[i] = SlotReady;
      end

      if (outcome_valid_i && outcome_i.slot == l2_slot_t'(i)) begin
        state_d[i] = outcome_state;
      end

      if (done_mask[i]) begin
        tail_d[i] = 1'b0;
        next_valid_d[i] = 1'b0;
      end

      if (result_valid_i && result_i.id == l2_slot_t'(i)) begin
        state_d[i] = SlotFree;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < L2NumSlots; i++) begin
        state_q[i] <= SlotFree;
      end
      tail_q <= '0;
      next_valid_q <= '0;
    end else begin
      state_q <= state_d;
      tail_q <= tail_d;
      next_valid_q <= next_valid_d;
    end
  end

  // slot payload
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < L2NumSlots; i++) begin
      if (insert && in_q.id == l2_slot_t'(i)) begin
        line_q[i] <= in_q.addr;
        op_q[i] <= in_q.op;
        partial_q[i] <= in_partial;
      end
      if (pred_mask[i]) begin
        next_q[i] <= in_q.id;
      end
      if (outcome_valid_i && outcome_i.slot == l2_slot_t'(i)) begin
        park_q[i] <= outcome_i.index;
      end
    end
  end

  // store data and byte enables
  l2_store_data_t store_wr_data;

  assign store_wr_data.be   = in_q.be;
  assign store_wr_data.data = in_q.data;

  rhn_ram_1r1w #(
      .Depth(L2NumSlots),
      .Width(StoreWidth)
  ) u_store_ram (
      .clk_i    (clk_i),
      .wr_en_i  (insert && in_q.op == L2OpStore),
      .wr_addr_i(in_q.id),
      .wr_data_i(store_wr_data),
      .wr_mask_i('1),
      .rd_en_i  (store_rd_valid_i),
      .rd_addr_i(store_rd_slot_i),
      .rd_data_o(store_rd_data_o)
  );

  // response port
  logic rsp_valid_q;
  l2_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= result_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      rsp_q <= result_i;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // live slots
  // A request counts from the port transfer, so a hold that starts in that
  // cycle never sees an empty table while the request waits for insertion.
  // A request dropped for an ID in use is not counted in the cycle it is dropped.
  live_count_t live_q;
  logic drop;

  assign drop = in_valid_q && id_in_use;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= live_q + live_count_t'(accept) - live_count_t'(result_valid_i) - live_count_t'(drop);
    end
  end

  assign slots_live_o = live_q - live_count_t'(drop);

  // ID in use
  logic err_valid_q;
  l2_err_event_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drop) begin
      err_q.code   <= L2ErrIdInUse;
      err_q.node   <= ClusterId;
      err_q.txn_id <= '0;
      err_q.slot   <= in_q.id;
      err_q.line   <= in_q.addr;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // checks
  l2_slot_mask_t live_mask;
  slot_state_e outcome_slot_state;
  logic outcome_expected;

  assign outcome_slot_state = state_q[outcome_i.slot];
  assign outcome_expected = outcome_slot_state == SlotPass ||
      (outcome_slot_state == SlotOwn && outcome_i.outcome == L2OutcomeDone);

  always_comb begin
    for (int unsigned i = 0; i < L2NumSlots; i++) begin
      live_mask[i] = state_q[i] != SlotFree;
    end
  end

  `RHN_ASSERT_KNOWN(ReqValidKnown, req_valid_i)
  `RHN_ASSERT_KNOWN(OutcomeValidKnown, outcome_valid_i)
  `RHN_ASSERT_KNOWN(ResultValidKnown, result_valid_i)
  `RHN_ASSERT_KNOWN(StoreReadValidKnown, store_rd_valid_i)
  `RHN_ASSERT_KNOWN(FreedValidKnown, {mshr_freed_valid_i, wb_freed_valid_i})
  `RHN_ASSERT_STABLE_HANDSHAKE(NewHandshake, new_valid_o, new_ready_i, new_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(ReplayHandshake, replay_valid_o, replay_ready_i, replay_o)
  `RHN_ASSERT(HoldDropsReady, hold_i |=> !req_ready_o)
  `RHN_ASSERT(OneTailPerLine, in_valid_q |-> $onehot0(line_match))
  `RHN_ASSERT(OutcomeForPass, outcome_valid_i |-> outcome_expected)
  `RHN_ASSERT(ResultForAnswered, result_valid_i |-> state_q[result_i.id] == SlotAnswered)
  `RHN_ASSERT(StoreReadLive, store_rd_valid_i |-> state_q[store_rd_slot_i] != SlotFree)
  `RHN_ASSERT(TailLive, (tail_q & ~live_mask) == '0)
  `RHN_ASSERT(NextLive, (next_valid_q & ~live_mask) == '0)
  `RHN_ASSERT(LiveCount, slots_live_o == live_count_t'($countones(live_mask)) + live_count_t'(insert))
  `RHN_ASSERT(PassesDistinct, new_valid_o && replay_valid_o |-> new_o.slot != replay_o.slot)
  `RHN_ASSERT(NewIsPass, new_valid_q |-> state_q[new_q.slot] == SlotPass)
  `RHN_ASSERT(DirectIsInserted, direct |-> state_q[in_q.id] == SlotFree && state_d[in_q.id] == SlotPass)
  `RHN_ASSERT(ReplayIsPass, replay_valid_o |-> state_q[replay_o.slot] == SlotPass)
  `RHN_ASSERT(SuccessorWaits, done_has_next |-> state_q[done_next] == SlotWait)

endmodule
