`include "rhn_assert.svh"

module rhn_flow_retire
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    localparam int unsigned EntryIndexWidth = $clog2(NumEntries),
    localparam type entry_index_t = logic [EntryIndexWidth-1:0],
    localparam type entry_vector_t = logic [NumEntries-1:0]
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input entry_vector_t ready_i,

    // entry picked this cycle, announced in the next
    output logic         pick_valid_o,
    output entry_index_t pick_entry_o,

    output logic      retire_valid_o,
    output entry_id_t retire_o
);

  entry_vector_t grant;
  logic          retire_valid_q;
  entry_index_t  retire_q;

  rhn_rr_arbiter #(
      .N(NumEntries)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ready_i),
      .advance_i  (pick_valid_o),
      .grant_o    (grant),
      .grant_idx_o(pick_entry_o),
      .valid_o    (pick_valid_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_q       <= '0;
    end else begin
      retire_valid_q <= pick_valid_o;
      if (pick_valid_o) begin
        retire_q <= pick_entry_o;
      end
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_o = entry_id_t'(retire_q);

  // checks
  `RHN_ASSERT_ONEHOT0(GrantOneHot, grant)
  `RHN_ASSERT(NoRepeat, (retire_valid_q && pick_valid_o) |-> pick_entry_o != retire_q)

endmodule
