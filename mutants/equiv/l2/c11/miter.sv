module rhn_l2_data_miter
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic data_cmd_valid_i,
    input l2_data_cmd_t data_cmd_i,
    input l2_store_data_t store_data_i,
    input l2_line_data_t fill_data_i,
    input l2_line_data_t wb_data_i,
    input l2_line_data_t array_rdata_i
);

  localparam int unsigned NumSets = 64;
  localparam int unsigned RowWidth = $clog2(NumSets) + L2WayIdWidth;

  typedef struct packed {
    logic result_valid;
    l2_rsp_t result;
    logic snoop_valid;
    l2_snoop_data_t snoop;
    logic victim_valid;
    l2_wb_data_t victim;
    logic array_req;
    logic array_we;
    logic [RowWidth-1:0] array_row;
    l2_line_data_t array_wdata;
  } view_t;

  view_t gold;
  view_t gate;

  rhn_l2_data_gold #(
      .NumSets(NumSets)
  ) u_gold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .data_cmd_valid_i  (data_cmd_valid_i),
      .data_cmd_i        (data_cmd_i),
      .store_data_i      (store_data_i),
      .fill_data_i       (fill_data_i),
      .wb_data_i         (wb_data_i),
      .result_valid_o    (gold.result_valid),
      .result_o          (gold.result),
      .snoop_data_valid_o(gold.snoop_valid),
      .snoop_data_o      (gold.snoop),
      .victim_valid_o    (gold.victim_valid),
      .victim_o          (gold.victim),
      .array_req_o       (gold.array_req),
      .array_we_o        (gold.array_we),
      .array_row_o       (gold.array_row),
      .array_wdata_o     (gold.array_wdata),
      .array_rdata_i     (array_rdata_i)
  );

  rhn_l2_data_gate #(
      .NumSets(NumSets)
  ) u_gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .data_cmd_valid_i  (data_cmd_valid_i),
      .data_cmd_i        (data_cmd_i),
      .store_data_i      (store_data_i),
      .fill_data_i       (fill_data_i),
      .wb_data_i         (wb_data_i),
      .result_valid_o    (gate.result_valid),
      .result_o          (gate.result),
      .snoop_data_valid_o(gate.snoop_valid),
      .snoop_data_o      (gate.snoop),
      .victim_valid_o    (gate.victim_valid),
      .victim_o          (gate.victim),
      .array_req_o       (gate.array_req),
      .array_we_o        (gate.array_we),
      .array_row_o       (gate.array_row),
      .array_wdata_o     (gate.array_wdata),
      .array_rdata_i     (array_rdata_i)
  );

  // reset in the first cycle, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // every valid, and each payload and array input while it is used
  always_comb begin
    if (!first_q) begin
      assert (gold.result_valid == gate.result_valid);
      assert (!gold.result_valid || gold.result == gate.result);
      assert (gold.snoop_valid == gate.snoop_valid);
      assert (!gold.snoop_valid || gold.snoop == gate.snoop);
      assert (gold.victim_valid == gate.victim_valid);
      assert (!gold.victim_valid || gold.victim == gate.victim);
      assert (gold.array_req == gate.array_req);
      assert (!gold.array_req || (gold.array_we == gate.array_we && gold.array_row == gate.array_row));
      assert (!(gold.array_req && gold.array_we) || gold.array_wdata == gate.array_wdata);
    end
  end

endmodule
