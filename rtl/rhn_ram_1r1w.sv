`include "rhn_assert.svh"

module rhn_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256
) (
    input logic clk_i,
    input logic wr_en_i,
    input logic [$clog2(Depth)-1:0] wr_addr_i,
    input logic [Width-1:0] wr_data_i,
    input logic [Width-1:0] wr_mask_i,
    input logic rd_en_i,
    input logic [$clog2(Depth)-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int unsigned MacroWidth = 64;
  localparam int unsigned NumColumns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned FlopLimit = 4096;
  // a RAM of up to 64 rows takes the macro; the rows above Depth stay unused
  localparam int unsigned MacroDepth = 64;
  localparam bit UseMacro = (Depth <= MacroDepth) && (Depth * Width > FlopLimit);

  if (UseMacro) begin : gen_macro
    for (genvar column = 0; column < NumColumns; column++) begin : gen_column
      localparam int unsigned Lsb = column * MacroWidth;
      localparam int unsigned ColumnWidth = (Width - Lsb > MacroWidth) ? MacroWidth : Width - Lsb;

      logic [$clog2(MacroDepth)-1:0] waddr;
      logic [$clog2(MacroDepth)-1:0] raddr;
      logic [MacroWidth-1:0] wdata;
      logic [MacroWidth-1:0] wmask;
      // the last column may be wider than the data it holds
      // verilator lint_off UNUSEDSIGNAL
      logic [MacroWidth-1:0] rdata;
      // verilator lint_on UNUSEDSIGNAL

      // padding bits are never written, so they need no mask
      assign waddr = $clog2(MacroDepth)'(wr_addr_i);
      assign raddr = $clog2(MacroDepth)'(rd_addr_i);
      assign wdata = MacroWidth'(wr_data_i[Lsb+:ColumnWidth]);
      assign wmask = MacroWidth'(wr_mask_i[Lsb+:ColumnWidth]);
      assign rd_data_o[Lsb+:ColumnWidth] = rdata[ColumnWidth-1:0];

      fakeregfile_64x64 u_macro (
          .rdata_out(rdata),
          .raddr_in(raddr),
          .ren_in(rd_en_i),
          .rclk(clk_i),
          .wdata_in(wdata),
          .waddr_in(waddr),
          .wen_in(wr_en_i),
          .wmask_in(wmask),
          .wclk(clk_i)
      );
    end
  end else begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
      if (rd_en_i) begin
        rdata_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rdata_q;
  end

  // checks
  `RHN_ASSERT_INIT(DepthValid, Depth >= 2)
  `RHN_ASSERT_KNOWN(WriteEnableKnown, wr_en_i, clk_i, 1'b1)
  `RHN_ASSERT_KNOWN(ReadEnableKnown, rd_en_i, clk_i, 1'b1)
  `RHN_ASSERT(WriteAddrInRange, wr_en_i |-> 32'(wr_addr_i) < Depth, clk_i, 1'b1)
  `RHN_ASSERT(ReadAddrInRange, rd_en_i |-> 32'(rd_addr_i) < Depth, clk_i, 1'b1)

endmodule
