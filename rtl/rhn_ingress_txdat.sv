`include "rhn_assert.svh"

module rhn_ingress_txdat
  import rhn_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic      buffer_valid_i,
    input  dat_flit_t buffer_flit_i,
    output logic      buffer_ready_o,

    input  logic      memory_valid_i,
    input  dat_flit_t memory_flit_i,
    output logic      memory_ready_o,

    output logic      valid_o,
    output dat_flit_t flit_o,
    input  logic      ready_i
);

  logic prefer_memory_q;
  logic locked_q;
  logic locked_memory_q;
  logic take_memory;
  logic sent;

  // A choice shown without a credit is kept until it is taken, so the flit stays stable.
  always_comb begin
    if (locked_q) begin
      take_memory = locked_memory_q;
    end else begin
      take_memory = memory_valid_i && (!buffer_valid_i || prefer_memory_q);
    end
  end

  assign valid_o = buffer_valid_i || memory_valid_i;
  assign flit_o = take_memory ? memory_flit_i : buffer_flit_i;
  assign buffer_ready_o = ready_i && !take_memory;
  assign memory_ready_o = ready_i && take_memory;
  assign sent = valid_o && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_memory_q <= 1'b0;
      locked_q <= 1'b0;
      locked_memory_q <= 1'b0;
    end else begin
      locked_q <= valid_o && !ready_i;
      locked_memory_q <= take_memory;
      if (sent) begin
        prefer_memory_q <= !take_memory;
      end
    end
  end

  // checks
  `RHN_ASSERT_KNOWN(BufferValidKnown, buffer_valid_i)
  `RHN_ASSERT_KNOWN(MemoryValidKnown, memory_valid_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(BufferHandshake, buffer_valid_i, buffer_ready_o, buffer_flit_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(MemoryHandshake, memory_valid_i, memory_ready_o, memory_flit_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(OutHandshake, valid_o, ready_i, flit_o)
  `RHN_ASSERT(LockedSourceValid, locked_q |-> (locked_memory_q ? memory_valid_i : buffer_valid_i))
  `RHN_ASSERT(TakenSourceValid, valid_o |-> (take_memory ? memory_valid_i : buffer_valid_i))

`ifdef RHN_ASSERTIONS_ON
  // a ready beat waits for at most one beat of the other source
  logic [1:0] buffer_passed_q;
  logic [1:0] memory_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_passed_q <= '0;
      memory_passed_q <= '0;
    end else begin
      if (!buffer_valid_i || buffer_ready_o) begin
        buffer_passed_q <= '0;
      end else if (memory_ready_o && memory_valid_i) begin
        buffer_passed_q <= buffer_passed_q + 2'd1;
      end
      if (!memory_valid_i || memory_ready_o) begin
        memory_passed_q <= '0;
      end else if (buffer_ready_o && buffer_valid_i) begin
        memory_passed_q <= memory_passed_q + 2'd1;
      end
    end
  end

  `RHN_ASSERT(BufferNotStarved, buffer_passed_q <= 2'd1)
  `RHN_ASSERT(MemoryNotStarved, memory_passed_q <= 2'd1)
`endif

  `RHN_COVER(BothWaiting, buffer_valid_i && memory_valid_i && ready_i)
  `RHN_COVER(LockedAcrossStall, locked_q && buffer_valid_i && memory_valid_i)

endmodule
