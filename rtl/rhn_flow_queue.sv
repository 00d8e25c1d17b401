`include "rhn_assert.svh"

module rhn_flow_queue
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter type T = logic,
    localparam int unsigned EntryIndexWidth = $clog2(NumEntries),
    localparam type entry_index_t = logic [EntryIndexWidth-1:0],
    localparam type entry_vector_t = logic [NumEntries-1:0]
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // pending jobs, one bit per entry
    input entry_vector_t req_i,

    // registered pick, its job built by the caller
    output entry_index_t pick_entry_o,
    input  T             pick_job_i,
    output logic         pick_sent_o,

    // job that bypasses the pick register
    input  logic         direct_valid_i,
    input  entry_index_t direct_entry_i,
    input  T             direct_job_i,
    output logic         direct_blocked_o,

    // entries held by this queue
    output entry_vector_t busy_o,

    // port
    output logic valid_o,
    output T     job_o,
    input  logic ready_i
);

  logic          pick_valid_q;
  entry_index_t  pick_entry_q;
  logic          hold_valid_q;
  entry_index_t  hold_entry_q;
  T              hold_job_q;
  logic          direct_sent;
  logic          load;
  entry_vector_t candidates;
  entry_vector_t grant;
  entry_index_t  grant_entry;
  logic          grant_valid;
  entry_index_t  sent_entry;

  // A job that was shown and refused stays in the hold register until taken, so the port
  // keeps its payload while a new pick or a decision arrives behind it.
  assign direct_sent = direct_valid_i && !hold_valid_q;
  assign direct_blocked_o = direct_valid_i && hold_valid_q;
  assign pick_sent_o = pick_valid_q && !hold_valid_q && !direct_valid_i;

  always_comb begin
    if (hold_valid_q) begin
      valid_o = 1'b1;
      job_o   = hold_job_q;
    end else if (direct_valid_i) begin
      valid_o = 1'b1;
      job_o   = direct_job_i;
    end else begin
      valid_o = pick_valid_q;
      job_o   = pick_job_i;
    end
  end

  assign sent_entry   = direct_sent ? direct_entry_i : pick_entry_q;
  assign pick_entry_o = pick_entry_q;

  // busy entries
  always_comb begin
    busy_o = '0;
    if (pick_valid_q) begin
      busy_o[pick_entry_q] = 1'b1;
    end
    if (hold_valid_q) begin
      busy_o[hold_entry_q] = 1'b1;
    end
  end

  // pick
  assign candidates = req_i & ~busy_o;
  assign load = !pick_valid_q || pick_sent_o;

  rhn_rr_arbiter #(
      .N(NumEntries)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (candidates),
      .advance_i  (load && grant_valid),
      .grant_o    (grant),
      .grant_idx_o(grant_entry),
      .valid_o    (grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_entry_q <= '0;
      hold_valid_q <= 1'b0;
      hold_entry_q <= '0;
      hold_job_q   <= '0;
    end else begin
      if (load) begin
        pick_valid_q <= grant_valid;
        pick_entry_q <= grant_entry;
      end
      if (hold_valid_q) begin
        hold_valid_q <= !ready_i;
      end else if (valid_o && !ready_i) begin
        hold_valid_q <= 1'b1;
        hold_entry_q <= sent_entry;
        hold_job_q   <= job_o;
      end
    end
  end

  // checks
  `RHN_ASSERT_STABLE_HANDSHAKE(Port, valid_o, ready_i, job_o)
  `RHN_ASSERT_KNOWN(ReadyKnown, ready_i)
  `RHN_ASSERT(PickPending, pick_valid_q |-> !hold_valid_q || (pick_entry_q != hold_entry_q))
  `RHN_ASSERT(DirectNotBusy, direct_valid_i |-> !busy_o[direct_entry_i])
  `RHN_ASSERT_ONEHOT0(GrantOneHot, grant)
  `RHN_COVER(DirectBlocked, direct_blocked_o)
  `RHN_COVER(HeldJob, hold_valid_q && !ready_i)

endmodule
