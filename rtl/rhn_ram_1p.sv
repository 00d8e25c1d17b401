`include "rhn_assert.svh"

module rhn_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256
) (
    input logic clk_i,
    input logic req_i,
    input logic we_i,
    input logic [$clog2(Depth)-1:0] addr_i,
    input logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned MacroWidth = 256;
  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned NumColumns = (Width + MacroWidth - 1) / MacroWidth;
  // a RAM of up to 256 rows takes the smallest macro that holds it; the rows above Depth stay unused
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : 256;
  localparam bit UseMacro = (Depth <= 256) && (Depth * Width > FlopLimit);

  if (UseMacro) begin : gen_macro
    for (genvar column = 0; column < NumColumns; column++) begin : gen_column
      localparam int unsigned Lsb = column * MacroWidth;
      localparam int unsigned ColumnWidth = (Width - Lsb > MacroWidth) ? MacroWidth : Width - Lsb;

      logic [$clog2(MacroDepth)-1:0] addr;
      logic [MacroWidth-1:0] wdata;
      // the last column may be wider than the data it holds
      // verilator lint_off UNUSEDSIGNAL
      logic [MacroWidth-1:0] rdata;
      // verilator lint_on UNUSEDSIGNAL

      assign addr = $clog2(MacroDepth)'(addr_i);
      assign wdata = MacroWidth'(wdata_i[Lsb+:ColumnWidth]);
      assign rdata_o[Lsb+:ColumnWidth] = rdata[ColumnWidth-1:0];

      if (MacroDepth == 256) begin : gen_deep
        fakeram7_256x256 u_macro (
            .rd_out(rdata),
            .addr_in(addr),
            .we_in(we_i),
            .wd_in(wdata),
            .clk(clk_i),
            .ce_in(req_i)
        );
      end else begin : gen_shallow
        fakeram7_64x256 u_macro (
            .rd_out(rdata),
            .addr_in(addr),
            .we_in(we_i),
            .wd_in(wdata),
            .clk(clk_i),
            .ce_in(req_i)
        );
      end
    end
  end else begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // checks
  `RHN_ASSERT_INIT(DepthValid, Depth >= 2)
  `RHN_ASSERT_KNOWN(ReqKnown, req_i, clk_i, 1'b1)
  `RHN_ASSERT(AddrInRange, req_i |-> 32'(addr_i) < Depth, clk_i, 1'b1)

endmodule
