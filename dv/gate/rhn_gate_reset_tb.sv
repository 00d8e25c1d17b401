`timescale 1ns / 1ps

// Icarus cannot read rhn_pkg, so the flit and AXI port widths come from the
// netlist's own port declarations as W_<port> defines set by gate.mk.
module rhn_gate_reset_tb;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up = 1'b0;

  // inputs idle and known from time zero
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [`W_rxreq_flit_i:0] rxreq_flit = '0;
  logic [`W_rxrsp_flit_i:0] rxrsp_flit = '0;
  logic [`W_rxdat_flit_i:0] rxdat_flit = '0;

  // outputs
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic rn_link_up_out;
  logic rxreq_crd;
  logic rxrsp_crd;
  logic rxdat_crd;
  logic txsnp_valid;
  logic [`W_txsnp_flit_o:0] txsnp_flit;
  logic [1:0] txrsp_valid;
  logic [`W_txrsp_flit_o:0] txrsp_flit;
  logic txdat_valid;
  logic [`W_txdat_flit_o:0] txdat_flit;

  always #1.389 clk = ~clk;

`ifdef RHN_AXI
  logic [`W_m_axi_awid_o:0] awid;
  logic [`W_m_axi_awaddr_o:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic [`W_m_axi_wdata_o:0] wdata;
  logic [`W_m_axi_wstrb_o:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic [`W_m_axi_arid_o:0] arid;
  logic [`W_m_axi_araddr_o:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic rready;

  rhn_top_axi dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .irq_o          (irq),
    .rn_link_up_i   (link_up),
    .rn_link_up_o   (rn_link_up_out),
    .rxreq_valid_i  (1'b0),
    .rxreq_flit_i   (rxreq_flit),
    .rxreq_crd_o    (rxreq_crd),
    .rxrsp_valid_i  (1'b0),
    .rxrsp_flit_i   (rxrsp_flit),
    .rxrsp_crd_o    (rxrsp_crd),
    .rxdat_valid_i  (1'b0),
    .rxdat_flit_i   (rxdat_flit),
    .rxdat_crd_o    (rxdat_crd),
    .txsnp_valid_o  (txsnp_valid),
    .txsnp_flit_o   (txsnp_flit),
    .txsnp_crd_i    (1'b0),
    .txrsp_valid_o  (txrsp_valid),
    .txrsp_flit_o   (txrsp_flit),
    .txrsp_crd_i    (2'b00),
    .txdat_valid_o  (txdat_valid),
    .txdat_flit_o   (txdat_flit),
    .txdat_crd_i    (1'b0),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (awlen),
    .m_axi_awsize_o (awsize),
    .m_axi_awburst_o(awburst),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(1'b1),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (1'b1),
    .m_axi_bid_i    ('0),
    .m_axi_bresp_i  (2'b00),
    .m_axi_bvalid_i (1'b0),
    .m_axi_bready_o (bready),
    .m_axi_arid_o   (arid),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (arlen),
    .m_axi_arsize_o (arsize),
    .m_axi_arburst_o(arburst),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(1'b1),
    .m_axi_rid_i    ('0),
    .m_axi_rdata_i  ('0),
    .m_axi_rresp_i  (2'b00),
    .m_axi_rlast_i  (1'b0),
    .m_axi_rvalid_i (1'b0),
    .m_axi_rready_o (rready)
  );

  wire [4:0] memory_control = {awvalid, wvalid, bready, arvalid, rready};

  // wlast and the burst fields are checked only beside their valid, as AXI leaves them free otherwise
  wire [26:0] memory_qualifiers = {
    awvalid ? {awlen, awsize, awburst} : 13'd0, arvalid ? {arlen, arsize, arburst} : 13'd0, wvalid ? wlast : 1'b0
  };
`else
  logic sn_link_up_out;
  logic sn_txreq_valid;
  logic [`W_sn_txreq_flit_o:0] sn_txreq_flit;
  logic sn_txdat_valid;
  logic [`W_sn_txdat_flit_o:0] sn_txdat_flit;
  logic sn_rxrsp_crd;
  logic sn_rxdat_crd;

  rhn_top_dmt dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .psel_i          (psel),
    .penable_i       (penable),
    .pwrite_i        (pwrite),
    .paddr_i         (paddr),
    .pwdata_i        (pwdata),
    .pstrb_i         (pstrb),
    .prdata_o        (prdata),
    .pready_o        (pready),
    .pslverr_o       (pslverr),
    .irq_o           (irq),
    .rn_link_up_i    (link_up),
    .rn_link_up_o    (rn_link_up_out),
    .rxreq_valid_i   (1'b0),
    .rxreq_flit_i    (rxreq_flit),
    .rxreq_crd_o     (rxreq_crd),
    .rxrsp_valid_i   (1'b0),
    .rxrsp_flit_i    (rxrsp_flit),
    .rxrsp_crd_o     (rxrsp_crd),
    .rxdat_valid_i   (1'b0),
    .rxdat_flit_i    (rxdat_flit),
    .rxdat_crd_o     (rxdat_crd),
    .txsnp_valid_o   (txsnp_valid),
    .txsnp_flit_o    (txsnp_flit),
    .txsnp_crd_i     (1'b0),
    .txrsp_valid_o   (txrsp_valid),
    .txrsp_flit_o    (txrsp_flit),
    .txrsp_crd_i     (2'b00),
    .txdat_valid_o   (txdat_valid),
    .txdat_flit_o    (txdat_flit),
    .txdat_crd_i     (1'b0),
    .sn_link_up_i    (link_up),
    .sn_link_up_o    (sn_link_up_out),
    .sn_txreq_valid_o(sn_txreq_valid),
    .sn_txreq_flit_o (sn_txreq_flit),
    .sn_txreq_crd_i  (1'b0),
    .sn_txdat_valid_o(sn_txdat_valid),
    .sn_txdat_flit_o (sn_txdat_flit),
    .sn_txdat_crd_i  (1'b0),
    .sn_rxrsp_valid_i(1'b0),
    .sn_rxrsp_flit_i ('0),
    .sn_rxrsp_crd_o  (sn_rxrsp_crd),
    .sn_rxdat_valid_i(1'b0),
    .sn_rxdat_flit_i ('0),
    .sn_rxdat_crd_o  (sn_rxdat_crd)
  );

  wire [4:0] memory_control = {sn_link_up_out, sn_txreq_valid, sn_txdat_valid, sn_rxrsp_crd, sn_rxdat_crd};
  wire memory_qualifiers = 1'b0;
`endif

  wire [10:0] link_control = {
    pready, pslverr, irq, rn_link_up_out, rxreq_crd, rxrsp_crd, rxdat_crd, txsnp_valid, txrsp_valid, txdat_valid
  };

  // no valid, credit, ready, link-up or interrupt while in reset
  wire [9:0] link_active = {
    pready, irq, rn_link_up_out, rxreq_crd, rxrsp_crd, rxdat_crd, txsnp_valid, txrsp_valid, txdat_valid
  };

  // reset from X, then links up and one register read
  int unsigned unknown_cycles = 0;
  int unsigned active_cycles = 0;
  bit read_done = 1'b0;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #0.5 link_up = 1'b1;
    repeat (20) @(posedge clk);
    #0.5 psel = 1'b1;
    @(posedge clk);
    #0.5 penable = 1'b1;
    while (pready !== 1'b1) begin
      @(posedge clk);
      #0.5;
    end
    if ($isunknown(prdata)) $display("gate: register read returned %h", prdata);
    else read_done = 1'b1;
    @(posedge clk);
    #0.5 psel = 1'b0;
    penable = 1'b0;
  end

  // checked from the second cycle of reset on
  initial begin
    repeat (2) @(posedge clk);
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      // Icarus can report a wide concatenation as unknown when no bit is, so each group is tested alone
      if ($isunknown(link_control) || $isunknown(memory_control) || $isunknown(memory_qualifiers)) begin
        unknown_cycles++;
        if (unknown_cycles <= 5) begin
          $display("gate: cycle %0d unknown control output link %b memory %b %b", cycle, link_control,
                   memory_control, memory_qualifiers);
        end
      end
      if (!rst_n && {link_active, memory_control} != '0) begin
        active_cycles++;
        if (active_cycles <= 5) begin
          $display("gate: cycle %0d output active in reset link %b memory %b", cycle, link_active,
                   memory_control);
        end
      end
    end
    if (!read_done) $display("gate: the register read did not complete with known data");
    if (unknown_cycles == 0 && active_cycles == 0 && read_done) begin
      $display("GATE RESET PASSED: every control output known in %0d cycles", CheckCycles);
    end else begin
      $display("GATE RESET FAILED: control outputs unknown in %0d and active in reset in %0d of %0d cycles",
               unknown_cycles, active_cycles, CheckCycles);
    end
    $finish;
  end

endmodule
