`include "rhn_assert.svh"

module rhn_mem_wdata
  import rhn_pkg::*;
#(
    parameter  int unsigned WriteSlots = 32,
    parameter  int unsigned FetchDepth = 4,
    localparam int unsigned SlotWidth  = (WriteSlots > 1) ? $clog2(WriteSlots) : 1
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // writes in issue order
    input  logic                 push_valid_i,
    input  logic [SlotWidth-1:0] push_slot_i,
    output logic                 push_ready_o,

    // beat fetch from the data buffer
    output logic       [SlotWidth-1:0] fetch_slot_o,
    input  entry_id_t                  fetch_entry_i,
    output logic                       wr_req_valid_o,
    output dbuf_beat_t                 wr_req_o,
    input  logic                       wr_req_ready_i,

    // tags of fetched beats, in fetch order
    output logic                     tag_valid_o,
    output logic     [SlotWidth-1:0] tag_slot_o,
    output beat_id_t                 tag_beat_o,
    input  logic                     tag_pop_i,

    output logic idle_o
);

  localparam beat_id_t LastBeat = beat_id_t'(BeatsPerLine - 1);

  typedef logic [SlotWidth-1:0] slot_t;

  typedef struct packed {
    slot_t    slot;
    beat_id_t beat;
  } fetch_tag_t;

  logic wdq_valid;
  logic wdq_pop;
  beat_id_t fetch_beat_q;
  logic fetch;
  fetch_tag_t tag;
  fetch_tag_t fetch_tag;
  logic tag_push_ready;
  logic [$clog2(FetchDepth+1)-1:0] tag_count;

  rhn_fifo #(
      .T(slot_t),
      .Depth(WriteSlots)
  ) u_write_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(push_valid_i),
      .push_data_i(push_slot_i),
      .push_ready_o(push_ready_o),
      .pop_valid_o(wdq_valid),
      .pop_data_o(fetch_slot_o),
      .pop_ready_i(wdq_pop),
      // verilator lint_off PINCONNECTEMPTY
      // never full: one entry per write slot
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign wr_req_valid_o = wdq_valid && tag_push_ready;
  assign wr_req_o = '{entry: fetch_entry_i, beat: fetch_beat_q};
  assign fetch = wr_req_valid_o && wr_req_ready_i;
  assign wdq_pop = fetch && (fetch_beat_q == LastBeat);
  assign fetch_tag = '{slot: fetch_slot_o, beat: fetch_beat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_beat_q <= '0;
    end else if (fetch) begin
      fetch_beat_q <= (fetch_beat_q == LastBeat) ? '0 : fetch_beat_q + 1'b1;
    end
  end

  rhn_fifo #(
      .T(fetch_tag_t),
      .Depth(FetchDepth)
  ) u_fetch_tags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(fetch),
      .push_data_i(fetch_tag),
      .push_ready_o(tag_push_ready),
      .pop_valid_o(tag_valid_o),
      .pop_data_o(tag),
      .pop_ready_i(tag_pop_i),
      .count_o(tag_count)
  );

  assign tag_slot_o = tag.slot;
  assign tag_beat_o = tag.beat;
  assign idle_o = !wdq_valid && (tag_count == '0);

  // checks
  `RHN_ASSERT(WriteQueueNoOverflow, push_valid_i |-> push_ready_o)
  `RHN_ASSERT(TagPopValid, tag_pop_i |-> tag_valid_o)

endmodule
