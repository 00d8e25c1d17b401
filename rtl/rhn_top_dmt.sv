`include "rhn_assert.svh"

module rhn_top_dmt
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter int unsigned NumSets = 1024,
    parameter node_id_t HomeNodeId = 7'd32,
    parameter logic [SliceIdWidth-1:0] SliceId = 3'd0,
    parameter node_id_t SubordinateNodeId = 7'd40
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

    // subordinate link
    input  logic         sn_link_up_i,
    output logic         sn_link_up_o,
    output logic         sn_txreq_valid_o,
    output sn_req_flit_t sn_txreq_flit_o,
    input  logic         sn_txreq_crd_i,
    output logic         sn_txdat_valid_o,
    output sn_dat_flit_t sn_txdat_flit_o,
    input  logic         sn_txdat_crd_i,
    input  logic         sn_rxrsp_valid_i,
    input  sn_rsp_flit_t sn_rxrsp_flit_i,
    output logic         sn_rxrsp_crd_o,
    input  logic         sn_rxdat_valid_i,
    input  sn_dat_flit_t sn_rxdat_flit_i,
    output logic         sn_rxdat_crd_o
);

  logic           rst_n;

  // memory port
  logic           mem_read_valid;
  mem_read_job_t  mem_read;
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

  // registered port inputs
  logic sn_link_up_q;
  logic sn_txreq_crd_q;
  logic sn_txdat_crd_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sn_link_up_q   <= 1'b0;
      sn_txreq_crd_q <= 1'b0;
      sn_txdat_crd_q <= 1'b0;
    end else begin
      sn_link_up_q   <= sn_link_up_i;
      sn_txreq_crd_q <= sn_txreq_crd_i;
      sn_txdat_crd_q <= sn_txdat_crd_i;
    end
  end

  rhn_core #(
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
      // verilator lint_off PINCONNECTEMPTY
      // home reads return through their entries on this variant
      .mem_return_o          (),
      // verilator lint_on PINCONNECTEMPTY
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
      .mem_sent_valid_i      (1'b0),
      .mem_sent_i            ('0),
      .mem_txdat_valid_i     (1'b0),
      .mem_txdat_flit_i      ('0),
      // verilator lint_off PINCONNECTEMPTY
      .mem_txdat_ready_o     (),
      // verilator lint_on PINCONNECTEMPTY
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

  rhn_mem_dmt #(
      .NumEntries       (NumEntries),
      .HomeNodeId       (HomeNodeId),
      .SliceId          (SliceId),
      .SubordinateNodeId(SubordinateNodeId)
  ) u_mem (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .read_valid_i      (mem_read_valid),
      .read_i            (mem_read),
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
      .sn_link_up_i      (sn_link_up_q),
      .sn_link_up_o      (sn_link_up_o),
      .sn_txreq_valid_o  (sn_txreq_valid_o),
      .sn_txreq_flit_o   (sn_txreq_flit_o),
      .sn_txreq_crd_i    (sn_txreq_crd_q),
      .sn_txdat_valid_o  (sn_txdat_valid_o),
      .sn_txdat_flit_o   (sn_txdat_flit_o),
      .sn_txdat_crd_i    (sn_txdat_crd_q),
      .sn_rxrsp_valid_i  (sn_rxrsp_valid_i),
      .sn_rxrsp_flit_i   (sn_rxrsp_flit_i),
      .sn_rxrsp_crd_o    (sn_rxrsp_crd_o),
      .sn_rxdat_valid_i  (sn_rxdat_valid_i),
      .sn_rxdat_flit_i   (sn_rxdat_flit_i),
      .sn_rxdat_crd_o    (sn_rxdat_crd_o)
  );

  // checks
`ifdef RHN_ASSERTIONS_ON
  // The requester-side and APB outputs are checked in rhn_core. The subordinate link-up input is
  // registered, so a credit or flit can still leave in the cycle it falls and in the next.
  logic sn_outputs;

  assign sn_outputs = sn_txreq_valid_o || sn_txdat_valid_o || sn_rxrsp_crd_o || sn_rxdat_crd_o;

  `RHN_ASSERT(sn_quiet_in_reset, !rst_n |-> !sn_outputs && !sn_link_up_o, clk_i, 1'b1)
  `RHN_ASSERT(sn_quiet_link_down, !$past(sn_link_up_i, 2) || !$past(sn_link_up_o) |-> !sn_outputs,
              clk_i, rst_n)
  `RHN_ASSERT_KNOWN(sn_outputs_known, {sn_outputs, sn_link_up_o}, clk_i, rst_n)
`endif

endmodule
