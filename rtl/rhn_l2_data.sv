`include "rhn_assert.svh"

module rhn_l2_data
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
#(
    parameter int unsigned NumSets = L2NumSets
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // command from P3
    input logic data_cmd_valid_i,
    // the pipe addresses the fill buffer row itself, and a reduced array leaves the top set bits unused
    // verilator lint_off UNUSEDSIGNAL
    input l2_data_cmd_t data_cmd_i,
    // verilator lint_on UNUSEDSIGNAL

    // line sources in P4
    input l2_store_data_t store_data_i,
    input l2_line_data_t  fill_data_i,
    input l2_line_data_t  wb_data_i,

    // destinations in P5
    output logic           result_valid_o,
    output l2_rsp_t        result_o,
    output logic           snoop_data_valid_o,
    output l2_snoop_data_t snoop_data_o,
    output logic           victim_valid_o,
    output l2_wb_data_t    victim_o
);

  localparam int unsigned SetBits = $clog2(NumSets);
  localparam int unsigned RowIdWidth = SetBits + L2WayIdWidth;

  typedef logic [RowIdWidth-1:0] row_t;

  // byte merge of a new line over an old one
  function automatic l2_line_data_t merge_line(l2_line_data_t old_line, l2_line_data_t new_line,
                                               l2_line_be_t mask);
    l2_line_data_t merged;
    for (int unsigned i = 0; i < L2LineBytes; i++) begin
      merged[8*i+:8] = mask[i] ? new_line[8*i+:8] : old_line[8*i+:8];
    end
    return merged;
  endfunction

  // P4 command
  logic p4_valid_q;
  l2_data_op_e p4_op_q;
  row_t p4_row_q;
  l2_data_src_e p4_src_q;
  l2_data_dst_e p4_dst_q;
  l2_slot_t p4_slot_q;
  l2_wb_id_t p4_wb_q;
  l2_snoop_slot_t p4_snoop_slot_q;
  logic p4_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q <= 1'b0;
      p4_op_q <= L2DataNone;
      p4_row_q <= '0;
      p4_src_q <= L2SrcStore;
      p4_dst_q <= L2DstNone;
      p4_slot_q <= '0;
      p4_wb_q <= '0;
      p4_snoop_slot_q <= '0;
      p4_error_q <= 1'b0;
    end else begin
      p4_valid_q <= data_cmd_valid_i;
      if (data_cmd_valid_i) begin
        p4_op_q <= data_cmd_i.op;
        p4_row_q <= {data_cmd_i.set[SetBits-1:0], data_cmd_i.way};
        p4_src_q <= data_cmd_i.src;
        p4_dst_q <= data_cmd_i.dst;
        p4_slot_q <= data_cmd_i.slot;
        p4_wb_q <= data_cmd_i.wb;
        p4_snoop_slot_q <= data_cmd_i.snoop_slot;
        p4_error_q <= data_cmd_i.error;
      end
    end
  end

  // P4 access
  logic p4_read;
  logic p4_write;
  l2_line_be_t p4_store_mask;
  l2_line_data_t p4_write_line;

  assign p4_read = p4_valid_q && p4_op_q inside {L2DataRead, L2DataReadMerge};
  assign p4_write = p4_valid_q && p4_op_q == L2DataWrite && !p4_error_q;

  assign p4_store_mask = (p4_src_q == L2SrcFill) ? '0 : store_data_i.be;
  assign p4_write_line = merge_line(fill_data_i, store_data_i.data, p4_store_mask);

  // P5 command
  logic p5_valid_q;
  l2_data_op_e p5_op_q;
  row_t p5_row_q;
  l2_data_dst_e p5_dst_q;
  l2_slot_t p5_slot_q;
  l2_wb_id_t p5_wb_q;
  l2_snoop_slot_t p5_snoop_slot_q;
  logic p5_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q <= 1'b0;
      p5_op_q <= L2DataNone;
      p5_row_q <= '0;
      p5_dst_q <= L2DstNone;
      p5_slot_q <= '0;
      p5_wb_q <= '0;
      p5_snoop_slot_q <= '0;
      p5_error_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_valid_q;
      if (p4_valid_q) begin
        p5_op_q <= p4_op_q;
        p5_row_q <= p4_row_q;
        p5_dst_q <= p4_dst_q;
        p5_slot_q <= p4_slot_q;
        p5_wb_q <= p4_wb_q;
        p5_snoop_slot_q <= p4_snoop_slot_q;
        p5_error_q <= p4_error_q;
      end
    end
  end

  // P5 line, taken from the array where the mask is clear
  l2_line_data_t p4_line;
  l2_line_be_t   p4_mask;
  l2_line_data_t p5_line_q;
  l2_line_be_t   p5_mask_q;

  always_comb begin
    p4_line = p4_write_line;
    p4_mask = '1;
    unique case (p4_op_q)
      L2DataRead: p4_mask = '0;
      L2DataReadMerge: begin
        p4_line = store_data_i.data;
        p4_mask = store_data_i.be;
      end
      L2DataWbRead: p4_line = wb_data_i;
      L2DataNone: p4_line = '0;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (p4_valid_q) begin
      p5_line_q <= p4_line;
      p5_mask_q <= p4_mask;
    end
  end

  // array
  l2_line_data_t array_rdata;
  l2_line_data_t p5_line;
  logic merge_write;
  logic array_req;
  logic array_we;
  row_t array_row;
  l2_line_data_t array_wdata;

  assign p5_line = merge_line(array_rdata, p5_line_q, p5_mask_q);

  // The merged line is written in the P4 slot of the cycle it is in P5. The pipe
  // leaves that slot empty, and the merge write takes the port if it is not.
  assign merge_write = p5_valid_q && p5_op_q == L2DataReadMerge && !p5_error_q;
  assign array_req = merge_write || p4_read || p4_write;
  assign array_we = merge_write || !p4_read;
  assign array_row = merge_write ? p5_row_q : p4_row_q;
  assign array_wdata = merge_write ? p5_line : p4_write_line;

  rhn_l2_data_array #(
      .NumSets(NumSets)
  ) u_array (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (array_req),
      .we_i   (array_we),
      .row_i  (array_row),
      .wdata_i(array_wdata),
      .rdata_o(array_rdata)
  );

  // destinations
  // The P5 line is registered here, next to the array, and the three outputs
  // share that register. The receivers take it one cycle after P5, so no path
  // runs from the macro outputs into another unit.
  logic out_valid_q;
  l2_data_dst_e out_dst_q;
  l2_slot_t out_slot_q;
  l2_wb_id_t out_wb_q;
  l2_snoop_slot_t out_snoop_slot_q;
  logic out_error_q;
  l2_line_data_t out_line_q;
  logic p5_deliver;

  assign p5_deliver = p5_valid_q && p5_dst_q != L2DstNone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_dst_q   <= L2DstNone;
    end else begin
      out_valid_q <= p5_deliver;
      if (p5_deliver) begin
        out_dst_q <= p5_dst_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p5_deliver) begin
      out_slot_q <= p5_slot_q;
      out_wb_q <= p5_wb_q;
      out_snoop_slot_q <= p5_snoop_slot_q;
      out_error_q <= p5_error_q;
      out_line_q <= p5_line;
    end
  end

  assign result_valid_o = out_valid_q && out_dst_q == L2DstResponse;
  assign result_o = '{id: out_slot_q, error: out_error_q, data: out_line_q};

  assign snoop_data_valid_o = out_valid_q && out_dst_q == L2DstSnoop;
  assign snoop_data_o = '{slot: out_snoop_slot_q, data: out_line_q};

  assign victim_valid_o = out_valid_q && out_dst_q == L2DstWb;
  assign victim_o = '{wb: out_wb_q, data: out_line_q};

  // checks
  `RHN_ASSERT_INIT(SetsInRange, NumSets >= 64 && NumSets <= L2NumSets && (1 << SetBits) == NumSets)
  `RHN_ASSERT_KNOWN(CmdValidKnown, data_cmd_valid_i)
  `RHN_ASSERT(CmdKnown, data_cmd_valid_i |-> !$isunknown(data_cmd_i))
  `RHN_ASSERT(CmdSetInRange, data_cmd_valid_i |-> 32'(data_cmd_i.set) < NumSets)
  `RHN_ASSERT(MergeSlotFree, merge_write |-> !(p4_read || p4_write))
  `RHN_ASSERT(MergeFromStore,
              data_cmd_valid_i && data_cmd_i.op == L2DataReadMerge |-> data_cmd_i.src == L2SrcStore)
  `RHN_ASSERT(
      MergeAnswersRequest,
      data_cmd_valid_i && data_cmd_i.op == L2DataReadMerge |-> data_cmd_i.dst inside {L2DstResponse, L2DstNone})
  `RHN_ASSERT(VictimFromArray,
              data_cmd_valid_i && data_cmd_i.dst == L2DstWb |-> data_cmd_i.op == L2DataRead)
  `RHN_ASSERT(BufferLineToSnoop,
              data_cmd_valid_i && data_cmd_i.op == L2DataWbRead |-> data_cmd_i.dst == L2DstSnoop)
  `RHN_ASSERT(
      SnoopDataHasLine,
      data_cmd_valid_i && data_cmd_i.dst == L2DstSnoop |-> data_cmd_i.op inside {L2DataRead, L2DataWbRead})
  `RHN_ASSERT(FullStoreWrite, p4_write && p4_src_q == L2SrcStore |-> store_data_i.be == '1)
  `RHN_ASSERT(
      StoreDataKnown,
      p4_valid_q && (p4_op_q == L2DataReadMerge || (p4_write && p4_src_q != L2SrcFill)) |-> !$isunknown
      (store_data_i))
  `RHN_ASSERT(FillDataKnown, p4_write && p4_src_q != L2SrcStore |-> !$isunknown(fill_data_i))
  `RHN_ASSERT(WbDataKnown, p4_valid_q && p4_op_q == L2DataWbRead |-> !$isunknown(wb_data_i))
  `RHN_ASSERT_ONEHOT0(OneDestination, {result_valid_o, snoop_data_valid_o, victim_valid_o})
  `RHN_ASSERT(ResultKnown, result_valid_o |-> !$isunknown(result_o))
  `RHN_ASSERT(SnoopDataKnown, snoop_data_valid_o |-> !$isunknown(snoop_data_o))
  `RHN_ASSERT(VictimKnown, victim_valid_o |-> !$isunknown(victim_o))
  `RHN_COVER(MergeThenWrite, merge_write ##1 p4_write)
  `RHN_COVER(FillStoreWrite, p4_write && p4_src_q == L2SrcFillStore && store_data_i.be != '1)

endmodule
