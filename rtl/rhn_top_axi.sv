`include "rhn_assert.svh"

module rhn_top_axi
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter int unsigned NumSets = 1024,
    parameter node_id_t HomeNodeId = 7'd32,
    parameter logic [SliceIdWidth-1:0] SliceId = 3'd0,
    parameter int unsigned AxiIdWidth = 7
) (
    input logic clk_i,
    input logic rst_ni,

    // configuration port
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,
    output logic        irq_o,

    // requester-side link
    input  logic            rn_link_up_i,
    output logic            rn_link_up_o,
    input  logic            rxreq_valid_i,
    input  req_flit_t       rxreq_flit_i,
    output logic            rxreq_crd_o,
    input  logic            rxrsp_valid_i,
    input  rsp_flit_t       rxrsp_flit_i,
    output logic            rxrsp_crd_o,
    input  logic            rxdat_valid_i,
    input  dat_flit_t       rxdat_flit_i,
    output logic            rxdat_crd_o,
    output logic            txsnp_valid_o,
    output snp_flit_t       txsnp_flit_o,
    input  logic            txsnp_crd_i,
    output logic      [1:0] txrsp_valid_o,
    output rsp_flit_t [1:0] txrsp_flit_o,
    input  logic      [1:0] txrsp_crd_i,
    output logic            txdat_valid_o,
    output dat_flit_t       txdat_flit_o,
    input  logic            txdat_crd_i,

    // AXI4 manager port
    output logic [AxiIdWidth-1:0] m_axi_awid_o,
    output logic [PaWidth-1:0] m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output data_t m_axi_wdata_o,
    output be_t m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    input logic [AxiIdWidth-1:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    output logic [AxiIdWidth-1:0] m_axi_arid_o,
    output logic [PaWidth-1:0] m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic [AxiIdWidth-1:0] m_axi_rid_i,
    input data_t m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o
);

  logic           rst_n;

  // memory port
  logic           mem_read_valid;
  mem_read_job_t  mem_read;
  mem_return_t    mem_return;
  logic           mem_read_ready;
  logic           mem_write_valid;
  mem_write_job_t mem_write;
  logic           mem_write_ready;
  logic           mem_data_valid;
  mem_event_t     mem_data;
  logic           mem_receipt_valid;
  mem_event_t     mem_receipt;
  logic           mem_accept_valid;
  mem_event_t     mem_accept;
  logic           mem_write_sent_valid;
  mem_event_t     mem_write_sent;
  logic           mem_sent_valid;
  mem_event_t     mem_sent;
  logic           mem_txdat_valid;
  dat_flit_t      mem_txdat_flit;
  logic           mem_txdat_ready;
  logic           mem_dbuf_valid;
  dbuf_beat_t     mem_dbuf_beat;
  data_t          mem_dbuf_data;
  logic           mem_dbuf_ready;
  logic           mem_wr_req_valid;
  dbuf_beat_t     mem_wr_req;
  logic           mem_wr_req_ready;
  logic           mem_wr_valid;
  data_t          mem_wr_data;
  be_t            mem_wr_be;
  logic           mem_wr_ready;
  logic           mem_err_valid;
  err_event_t     mem_err;
  logic           mem_idle;

  rhn_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  rhn_core #(
      .DmtSupported(1'b0),
      .PortReturn(1'b1),
      .NumEntries(NumEntries),
      .NumSets   (NumSets),
      .HomeNodeId(HomeNodeId),
      .SliceId   (SliceId)
  ) u_core (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .prdata_o              (prdata_o),
      .pready_o              (pready_o),
      .pslverr_o             (pslverr_o),
      .irq_o                 (irq_o),
      .rn_link_up_i          (rn_link_up_i),
      .rn_link_up_o          (rn_link_up_o),
      .rxreq_valid_i         (rxreq_valid_i),
      .rxreq_flit_i          (rxreq_flit_i),
      .rxreq_crd_o           (rxreq_crd_o),
      .rxrsp_valid_i         (rxrsp_valid_i),
      .rxrsp_flit_i          (rxrsp_flit_i),
      .rxrsp_crd_o           (rxrsp_crd_o),
      .rxdat_valid_i         (rxdat_valid_i),
      .rxdat_flit_i          (rxdat_flit_i),
      .rxdat_crd_o           (rxdat_crd_o),
      .txsnp_valid_o         (txsnp_valid_o),
      .txsnp_flit_o          (txsnp_flit_o),
      .txsnp_crd_i           (txsnp_crd_i),
      .txrsp_valid_o         (txrsp_valid_o),
      .txrsp_flit_o          (txrsp_flit_o),
      .txrsp_crd_i           (txrsp_crd_i),
      .txdat_valid_o         (txdat_valid_o),
      .txdat_flit_o          (txdat_flit_o),
      .txdat_crd_i           (txdat_crd_i),
      .mem_read_valid_o      (mem_read_valid),
      .mem_read_o            (mem_read),
      .mem_return_o          (mem_return),
      .mem_read_ready_i      (mem_read_ready),
      .mem_write_valid_o     (mem_write_valid),
      .mem_write_o           (mem_write),
      .mem_write_ready_i     (mem_write_ready),
      .mem_data_valid_i      (mem_data_valid),
      .mem_data_i            (mem_data),
      .mem_receipt_valid_i   (mem_receipt_valid),
      .mem_receipt_i         (mem_receipt),
      .mem_accept_valid_i    (mem_accept_valid),
      .mem_accept_i          (mem_accept),
      .mem_write_sent_valid_i(mem_write_sent_valid),
      .mem_write_sent_i      (mem_write_sent),
      .mem_sent_valid_i      (mem_sent_valid),
      .mem_sent_i            (mem_sent),
      .mem_txdat_valid_i     (mem_txdat_valid),
      .mem_txdat_flit_i      (mem_txdat_flit),
      .mem_txdat_ready_o     (mem_txdat_ready),
      .mem_dbuf_valid_i      (mem_dbuf_valid),
      .mem_dbuf_beat_i       (mem_dbuf_beat),
      .mem_dbuf_data_i       (mem_dbuf_data),
      .mem_dbuf_ready_o      (mem_dbuf_ready),
      .mem_wr_req_valid_i    (mem_wr_req_valid),
      .mem_wr_req_i          (mem_wr_req),
      .mem_wr_req_ready_o    (mem_wr_req_ready),
      .mem_wr_valid_o        (mem_wr_valid),
      .mem_wr_data_o         (mem_wr_data),
      .mem_wr_be_o           (mem_wr_be),
      .mem_wr_ready_i        (mem_wr_ready),
      .mem_err_valid_i       (mem_err_valid),
      .mem_err_i             (mem_err),
      .mem_idle_i            (mem_idle)
  );

  rhn_mem_axi #(
      .NumEntries(NumEntries),
      .SliceId(SliceId),
      .HomeNodeId(HomeNodeId),
      .AxiIdWidth(AxiIdWidth)
  ) u_mem (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .read_valid_i      (mem_read_valid),
      .read_i            (mem_read),
      .return_i          (mem_return),
      .read_ready_o      (mem_read_ready),
      .write_valid_i     (mem_write_valid),
      .write_i           (mem_write),
      .write_ready_o     (mem_write_ready),
      .data_valid_o      (mem_data_valid),
      .data_o            (mem_data),
      .receipt_valid_o   (mem_receipt_valid),
      .receipt_o         (mem_receipt),
      .accept_valid_o    (mem_accept_valid),
      .accept_o          (mem_accept),
      .write_sent_valid_o(mem_write_sent_valid),
      .write_sent_o      (mem_write_sent),
      .sent_valid_o      (mem_sent_valid),
      .sent_o            (mem_sent),
      .txdat_valid_o     (mem_txdat_valid),
      .txdat_flit_o      (mem_txdat_flit),
      .txdat_ready_i     (mem_txdat_ready),
      .dbuf_valid_o      (mem_dbuf_valid),
      .dbuf_beat_o       (mem_dbuf_beat),
      .dbuf_data_o       (mem_dbuf_data),
      .dbuf_ready_i      (mem_dbuf_ready),
      .wr_req_valid_o    (mem_wr_req_valid),
      .wr_req_o          (mem_wr_req),
      .wr_req_ready_i    (mem_wr_req_ready),
      .wr_valid_i        (mem_wr_valid),
      .wr_data_i         (mem_wr_data),
      .wr_be_i           (mem_wr_be),
      .wr_ready_o        (mem_wr_ready),
      .err_valid_o       (mem_err_valid),
      .err_o             (mem_err),
      .idle_o            (mem_idle),
      .m_axi_awid_o      (m_axi_awid_o),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_bid_i       (m_axi_bid_i),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_arid_o      (m_axi_arid_o),
      .m_axi_araddr_o    (m_axi_araddr_o),
      .m_axi_arlen_o     (m_axi_arlen_o),
      .m_axi_arsize_o    (m_axi_arsize_o),
      .m_axi_arburst_o   (m_axi_arburst_o),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i),
      .m_axi_rid_i       (m_axi_rid_i),
      .m_axi_rdata_i     (m_axi_rdata_i),
      .m_axi_rresp_i     (m_axi_rresp_i),
      .m_axi_rlast_i     (m_axi_rlast_i),
      .m_axi_rvalid_i    (m_axi_rvalid_i),
      .m_axi_rready_o    (m_axi_rready_o)
  );

  // checks
`ifdef RHN_ASSERTIONS_ON
  // The requester-side and APB outputs are checked in rhn_core.
  logic axi_outputs;

  assign axi_outputs = m_axi_arvalid_o || m_axi_awvalid_o || m_axi_wvalid_o || m_axi_bready_o ||
                       m_axi_rready_o;

  `RHN_ASSERT(axi_quiet_in_reset, !rst_n |-> !axi_outputs, clk_i, 1'b1)
  `RHN_ASSERT_KNOWN(axi_outputs_known, axi_outputs, clk_i, rst_n)
`endif

endmodule
