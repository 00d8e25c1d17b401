module rhn_sys_tb;

  import rhn_pkg::*;
  import rhn_l2_pkg::*;

  parameter int unsigned NumEntries = 25;
  parameter int unsigned NumSets = 16;
  parameter int unsigned L2Sets = 64;

  localparam int NumCaches = 4;
  localparam int NumPorts = NumCaches + 1;
  localparam int SlicePort = NumCaches;
  localparam logic [2:0] SliceId = 3'd3;
  localparam node_id_t HomeNodeId = 7'd35;
  localparam node_id_t SubordinateNodeId = 7'd40;
  localparam node_id_t IoNodeId = 7'd16;
  localparam l2_home_table_t HomeTable = {
    7'd39, 7'd38, 7'd37, 7'd36, HomeNodeId, 7'd34, 7'd33, 7'd32
  };
  localparam int MaxHeld = 15;
  localparam int IoTxns = 32;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;

  // cluster cache registers
  localparam logic [11:0] L2RegStatus = 12'h004;
  localparam logic [11:0] L2RegCtrl = 12'h008;
  localparam logic [11:0] L2RegFlush = 12'h00c;
  localparam logic [11:0] L2RegErrStatus = 12'h050;
  localparam logic [11:0] L2RegErrInfo = 12'h054;

  // home slice registers
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegDctEn = 12'h010;
  localparam logic [11:0] RegDmtEn = 12'h014;
  localparam logic [11:0] RegDomainMember = 12'h020;
  localparam logic [11:0] RegDomainExit = 12'h024;
  localparam logic [11:0] RegDomainStatus = 12'h028;
  localparam logic [11:0] RegWayDisable = 12'h030;
  localparam logic [11:0] RegWayStatus = 12'h034;
  localparam logic [11:0] RegErrStatus = 12'h050;
  localparam logic [11:0] RegErrInfo = 12'h054;

  // checker states of a line in one cache
  localparam int StI = 0;
  localparam int StShared = 1;
  localparam int StUnique = 2;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // apb, ports 0 to 3 are the caches and port 4 the slice
  logic apb_psel[NumPorts];
  logic apb_penable[NumPorts];
  logic apb_pwrite[NumPorts];
  logic [11:0] apb_paddr[NumPorts];
  logic [31:0] apb_pwdata[NumPorts];
  logic [31:0] apb_prdata[NumPorts];
  logic apb_pready[NumPorts];
  logic apb_pslverr[NumPorts];
  logic apb_irq[NumPorts];

  // home slice
  logic slice_rst_n;
  logic rn_link_up_in;
  logic rn_link_up_out;
  logic rxreq_valid;
  req_flit_t rxreq_flit;
  logic rxreq_crd;
  logic rxrsp_valid;
  rsp_flit_t rxrsp_flit;
  logic rxrsp_crd;
  logic rxdat_valid;
  dat_flit_t rxdat_flit;
  logic rxdat_crd;
  logic txsnp_valid;
  snp_flit_t txsnp_flit;
  logic txsnp_crd;
  logic [1:0] txrsp_valid;
  rsp_flit_t [1:0] txrsp_flit;
  logic [1:0] txrsp_crd;
  logic txdat_valid;
  dat_flit_t txdat_flit;
  logic txdat_crd;

  // cluster caches
  logic l2_rst_n[NumCaches];
  logic l2_req_valid[NumCaches];
  l2_req_t l2_req[NumCaches];
  logic l2_req_ready[NumCaches];
  logic l2_rsp_valid[NumCaches];
  l2_rsp_t l2_rsp[NumCaches];
  logic l2_link_in[NumCaches];
  logic l2_link_out[NumCaches];
  logic l2_txreq_valid[NumCaches];
  req_flit_t l2_txreq_flit[NumCaches];
  logic l2_txreq_crd[NumCaches];
  logic l2_txrsp_valid[NumCaches];
  rsp_flit_t l2_txrsp_flit[NumCaches];
  logic l2_txrsp_crd[NumCaches];
  logic l2_txdat_valid[NumCaches];
  dat_flit_t l2_txdat_flit[NumCaches];
  logic l2_txdat_crd[NumCaches];
  logic l2_rxrsp_valid[NumCaches];
  rsp_flit_t l2_rxrsp_flit[NumCaches];
  logic l2_rxrsp_crd[NumCaches];
  logic l2_rxdat_valid[NumCaches];
  dat_flit_t l2_rxdat_flit[NumCaches];
  logic l2_rxdat_crd[NumCaches];
  logic l2_rxsnp_valid[NumCaches];
  snp_flit_t l2_rxsnp_flit[NumCaches];
  logic l2_rxsnp_crd[NumCaches];

`ifdef RHN_AXI
  localparam int AxiIdWidth = 7;
  logic [AxiIdWidth-1:0] m_axi_awid;
  pa_t m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  data_t m_axi_wdata;
  be_t m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AxiIdWidth-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AxiIdWidth-1:0] m_axi_arid;
  pa_t m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AxiIdWidth-1:0] m_axi_rid;
  data_t m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  rhn_top_axi #(
    .NumEntries(NumEntries),
    .NumSets(NumSets),
    .HomeNodeId(HomeNodeId),
    .SliceId(SliceId),
    .AxiIdWidth(AxiIdWidth)
  ) slice (
    .clk_i(clk),
    .rst_ni(slice_rst_n),
    .psel_i(apb_psel[SlicePort]),
    .penable_i(apb_penable[SlicePort]),
    .pwrite_i(apb_pwrite[SlicePort]),
    .paddr_i(apb_paddr[SlicePort]),
    .pwdata_i(apb_pwdata[SlicePort]),
    .pstrb_i(4'hf),
    .prdata_o(apb_prdata[SlicePort]),
    .pready_o(apb_pready[SlicePort]),
    .pslverr_o(apb_pslverr[SlicePort]),
    .irq_o(apb_irq[SlicePort]),
    .rn_link_up_i(rn_link_up_in),
    .rn_link_up_o(rn_link_up_out),
    .rxreq_valid_i(rxreq_valid),
    .rxreq_flit_i(rxreq_flit),
    .rxreq_crd_o(rxreq_crd),
    .rxrsp_valid_i(rxrsp_valid),
    .rxrsp_flit_i(rxrsp_flit),
    .rxrsp_crd_o(rxrsp_crd),
    .rxdat_valid_i(rxdat_valid),
    .rxdat_flit_i(rxdat_flit),
    .rxdat_crd_o(rxdat_crd),
    .txsnp_valid_o(txsnp_valid),
    .txsnp_flit_o(txsnp_flit),
    .txsnp_crd_i(txsnp_crd),
    .txrsp_valid_o(txrsp_valid),
    .txrsp_flit_o(txrsp_flit),
    .txrsp_crd_i(txrsp_crd),
    .txdat_valid_o(txdat_valid),
    .txdat_flit_o(txdat_flit),
    .txdat_crd_i(txdat_crd),
    .m_axi_awid_o(m_axi_awid),
    .m_axi_awaddr_o(m_axi_awaddr),
    .m_axi_awlen_o(m_axi_awlen),
    .m_axi_awsize_o(m_axi_awsize),
    .m_axi_awburst_o(m_axi_awburst),
    .m_axi_awvalid_o(m_axi_awvalid),
    .m_axi_awready_i(m_axi_awready),
    .m_axi_wdata_o(m_axi_wdata),
    .m_axi_wstrb_o(m_axi_wstrb),
    .m_axi_wlast_o(m_axi_wlast),
    .m_axi_wvalid_o(m_axi_wvalid),
    .m_axi_wready_i(m_axi_wready),
    .m_axi_bid_i(m_axi_bid),
    .m_axi_bresp_i(m_axi_bresp),
    .m_axi_bvalid_i(m_axi_bvalid),
    .m_axi_bready_o(m_axi_bready),
    .m_axi_arid_o(m_axi_arid),
    .m_axi_araddr_o(m_axi_araddr),
    .m_axi_arlen_o(m_axi_arlen),
    .m_axi_arsize_o(m_axi_arsize),
    .m_axi_arburst_o(m_axi_arburst),
    .m_axi_arvalid_o(m_axi_arvalid),
    .m_axi_arready_i(m_axi_arready),
    .m_axi_rid_i(m_axi_rid),
    .m_axi_rdata_i(m_axi_rdata),
    .m_axi_rresp_i(m_axi_rresp),
    .m_axi_rlast_i(m_axi_rlast),
    .m_axi_rvalid_i(m_axi_rvalid),
    .m_axi_rready_o(m_axi_rready)
  );
`else
  logic sn_link_up_out;
  logic sn_txreq_valid;
  sn_req_flit_t sn_txreq_flit;
  logic sn_txreq_crd;
  logic sn_txdat_valid;
  sn_dat_flit_t sn_txdat_flit;
  logic sn_txdat_crd;
  logic sn_rxrsp_valid;
  sn_rsp_flit_t sn_rxrsp_flit;
  logic sn_rxrsp_crd;
  logic sn_rxdat_valid;
  sn_dat_flit_t sn_rxdat_flit;
  logic sn_rxdat_crd;

  rhn_top_dmt #(
    .NumEntries(NumEntries),
    .NumSets(NumSets),
    .HomeNodeId(HomeNodeId),
    .SliceId(SliceId),
    .SubordinateNodeId(SubordinateNodeId)
  ) slice (
    .clk_i(clk),
    .rst_ni(slice_rst_n),
    .psel_i(apb_psel[SlicePort]),
    .penable_i(apb_penable[SlicePort]),
    .pwrite_i(apb_pwrite[SlicePort]),
    .paddr_i(apb_paddr[SlicePort]),
    .pwdata_i(apb_pwdata[SlicePort]),
    .pstrb_i(4'hf),
    .prdata_o(apb_prdata[SlicePort]),
    .pready_o(apb_pready[SlicePort]),
    .pslverr_o(apb_pslverr[SlicePort]),
    .irq_o(apb_irq[SlicePort]),
    .rn_link_up_i(rn_link_up_in),
    .rn_link_up_o(rn_link_up_out),
    .rxreq_valid_i(rxreq_valid),
    .rxreq_flit_i(rxreq_flit),
    .rxreq_crd_o(rxreq_crd),
    .rxrsp_valid_i(rxrsp_valid),
    .rxrsp_flit_i(rxrsp_flit),
    .rxrsp_crd_o(rxrsp_crd),
    .rxdat_valid_i(rxdat_valid),
    .rxdat_flit_i(rxdat_flit),
    .rxdat_crd_o(rxdat_crd),
    .txsnp_valid_o(txsnp_valid),
    .txsnp_flit_o(txsnp_flit),
    .txsnp_crd_i(txsnp_crd),
    .txrsp_valid_o(txrsp_valid),
    .txrsp_flit_o(txrsp_flit),
    .txrsp_crd_i(txrsp_crd),
    .txdat_valid_o(txdat_valid),
    .txdat_flit_o(txdat_flit),
    .txdat_crd_i(txdat_crd),
    .sn_link_up_i(1'b1),
    .sn_link_up_o(sn_link_up_out),
    .sn_txreq_valid_o(sn_txreq_valid),
    .sn_txreq_flit_o(sn_txreq_flit),
    .sn_txreq_crd_i(sn_txreq_crd),
    .sn_txdat_valid_o(sn_txdat_valid),
    .sn_txdat_flit_o(sn_txdat_flit),
    .sn_txdat_crd_i(sn_txdat_crd),
    .sn_rxrsp_valid_i(sn_rxrsp_valid),
    .sn_rxrsp_flit_i(sn_rxrsp_flit),
    .sn_rxrsp_crd_o(sn_rxrsp_crd),
    .sn_rxdat_valid_i(sn_rxdat_valid),
    .sn_rxdat_flit_i(sn_rxdat_flit),
    .sn_rxdat_crd_o(sn_rxdat_crd)
  );
`endif

  for (genvar g = 0; g < NumCaches; g++) begin : gen_cache
    rhn_l2_top #(
      .NumSets(L2Sets),
      .ClusterId(node_id_t'(5 * g)),
      .HomeNodeIds(HomeTable)
    ) cache (
      .clk_i(clk),
      .rst_ni(l2_rst_n[g]),
      .psel_i(apb_psel[g]),
      .penable_i(apb_penable[g]),
      .pwrite_i(apb_pwrite[g]),
      .paddr_i(apb_paddr[g]),
      .pwdata_i(apb_pwdata[g]),
      .pstrb_i(4'hf),
      .prdata_o(apb_prdata[g]),
      .pready_o(apb_pready[g]),
      .pslverr_o(apb_pslverr[g]),
      .irq_o(apb_irq[g]),
      .req_valid_i(l2_req_valid[g]),
      .req_i(l2_req[g]),
      .req_ready_o(l2_req_ready[g]),
      .rsp_valid_o(l2_rsp_valid[g]),
      .rsp_o(l2_rsp[g]),
      .link_up_i(l2_link_in[g]),
      .link_up_o(l2_link_out[g]),
      .txreq_valid_o(l2_txreq_valid[g]),
      .txreq_flit_o(l2_txreq_flit[g]),
      .txreq_crd_i(l2_txreq_crd[g]),
      .txrsp_valid_o(l2_txrsp_valid[g]),
      .txrsp_flit_o(l2_txrsp_flit[g]),
      .txrsp_crd_i(l2_txrsp_crd[g]),
      .txdat_valid_o(l2_txdat_valid[g]),
      .txdat_flit_o(l2_txdat_flit[g]),
      .txdat_crd_i(l2_txdat_crd[g]),
      .rxrsp_valid_i(l2_rxrsp_valid[g]),
      .rxrsp_flit_i(l2_rxrsp_flit[g]),
      .rxrsp_crd_o(l2_rxrsp_crd[g]),
      .rxdat_valid_i(l2_rxdat_valid[g]),
      .rxdat_flit_i(l2_rxdat_flit[g]),
      .rxdat_crd_o(l2_rxdat_crd[g]),
      .rxsnp_valid_i(l2_rxsnp_valid[g]),
      .rxsnp_flit_i(l2_rxsnp_flit[g]),
      .rxsnp_crd_o(l2_rxsnp_crd[g])
    );
  end

`include "rhn_sys_state.svh"
`include "rhn_sys_check.svh"
`include "rhn_sys_fabric.svh"
`include "rhn_sys_memory.svh"
`include "rhn_sys_io.svh"
`include "rhn_sys_cluster.svh"
`include "rhn_sys_step.svh"
`include "rhn_sys_tests.svh"

endmodule
