interface rhn_l2_tb_if
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
(
  input logic clk_i
);

  logic rst_ni;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [L2ApbAddrWidth-1:0] paddr;
  logic [L2ApbDataWidth-1:0] pwdata;
  logic [3:0] pstrb;
  logic [L2ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // cluster port
  logic req_valid;
  l2_req_t req;
  logic req_ready;
  logic rsp_valid;
  l2_rsp_t rsp;

  // fabric
  logic link_up_in;
  logic link_up_out;
  logic txreq_valid;
  req_flit_t txreq_flit;
  logic txreq_crd;
  logic txrsp_valid;
  rsp_flit_t txrsp_flit;
  logic txrsp_crd;
  logic txdat_valid;
  dat_flit_t txdat_flit;
  logic txdat_crd;
  logic rxrsp_valid;
  rsp_flit_t rxrsp_flit;
  logic rxrsp_crd;
  logic rxdat_valid;
  dat_flit_t rxdat_flit;
  logic rxdat_crd;
  logic rxsnp_valid;
  snp_flit_t rxsnp_flit;
  logic rxsnp_crd;

  // inputs change one step after the edge, outputs are sampled just before it
  clocking cb @(posedge clk_i);
    default input #1step output #1;
    output rst_ni, psel, penable, pwrite, paddr, pwdata, pstrb;
    input prdata, pready, pslverr, irq;
    output req_valid, req;
    input req_ready, rsp_valid, rsp;
    output link_up_in;
    input link_up_out;
    input txreq_valid, txreq_flit, txrsp_valid, txrsp_flit, txdat_valid, txdat_flit;
    output txreq_crd, txrsp_crd, txdat_crd;
    output rxrsp_valid, rxrsp_flit, rxdat_valid, rxdat_flit, rxsnp_valid, rxsnp_flit;
    input rxrsp_crd, rxdat_crd, rxsnp_crd;
  endclocking

endinterface
