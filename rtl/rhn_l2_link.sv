`include "rhn_assert.svh"

module rhn_l2_link
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
(
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // fabric
    input  logic      link_up_i,
    output logic      link_up_o,
    output logic      txreq_valid_o,
    output req_flit_t txreq_flit_o,
    input  logic      txreq_crd_i,
    output logic      txrsp_valid_o,
    output rsp_flit_t txrsp_flit_o,
    input  logic      txrsp_crd_i,
    output logic      txdat_valid_o,
    output dat_flit_t txdat_flit_o,
    input  logic      txdat_crd_i,
    input  logic      rxrsp_valid_i,
    input  rsp_flit_t rxrsp_flit_i,
    output logic      rxrsp_crd_o,
    input  logic      rxdat_valid_i,
    input  dat_flit_t rxdat_flit_i,
    output logic      rxdat_crd_o,
    input  logic      rxsnp_valid_i,
    input  snp_flit_t rxsnp_flit_i,
    output logic      rxsnp_crd_o,

    // snoops
    input  logic      rxsnp_enable_i,
    output logic      rxsnp_valid_o,
    output snp_flit_t rxsnp_o,
    input  logic      rxsnp_ready_i,

    // inbound responses and data
    output logic            mshr_rsp_valid_o,
    output rsp_flit_t       mshr_rsp_o,
    output l2_mshr_select_t mshr_rsp_select_o,
    output logic            wb_rsp_valid_o,
    output rsp_flit_t       wb_rsp_o,
    output logic            retry_valid_o,
    output rsp_flit_t       retry_o,
    output logic            mshr_dat_valid_o,
    output dat_flit_t       mshr_dat_o,
    output l2_mshr_select_t mshr_dat_select_o,

    // transmit sources
    input  logic      mshr_txreq_valid_i,
    input  req_flit_t mshr_txreq_i,
    output logic      mshr_txreq_ready_o,
    input  logic      wb_txreq_valid_i,
    input  req_flit_t wb_txreq_i,
    output logic      wb_txreq_ready_o,
    input  logic      snoop_txrsp_valid_i,
    input  rsp_flit_t snoop_txrsp_i,
    output logic      snoop_txrsp_ready_o,
    input  logic      mshr_txrsp_valid_i,
    input  rsp_flit_t mshr_txrsp_i,
    output logic      mshr_txrsp_ready_o,
    input  logic      snoop_txdat_valid_i,
    input  dat_flit_t snoop_txdat_i,
    output logic      snoop_txdat_ready_o,
    input  logic      wb_txdat_valid_i,
    input  dat_flit_t wb_txdat_i,
    output logic      wb_txdat_ready_o,

    // status
    output logic          link_active_o,
    output logic          tx_idle_o,
    output logic          err_valid_o,
    output l2_err_event_t err_o
);

  localparam int unsigned SnoopRunMax = 4;
  localparam int unsigned ReqRunMax = 4;

  // port registers
  // The link state is registered with the credits, as both ends saw it at the port. A credit or
  // flit that came while link_up_o was still low, in the last cycle of reset, is then discarded.
  logic link_up_out_q;
  logic link_up_q;
  logic txreq_crd_q;
  logic txrsp_crd_q;
  logic txdat_crd_q;
  logic link_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_out_q <= 1'b0;
      link_up_q     <= 1'b0;
      txreq_crd_q   <= 1'b0;
      txrsp_crd_q   <= 1'b0;
      txdat_crd_q   <= 1'b0;
    end else begin
      link_up_out_q <= 1'b1;
      link_up_q     <= link_up_out_q && link_up_i;
      txreq_crd_q   <= txreq_crd_i;
      txrsp_crd_q   <= txrsp_crd_i;
      txdat_crd_q   <= txdat_crd_i;
    end
  end

  assign link_up_o = link_up_out_q;
  assign link_up = link_up_q;
  assign link_active_o = link_up;

  // receive buffers
  logic rsp_arrive;
  logic dat_arrive;
  logic rsp_in_valid;
  rsp_flit_t rsp_in_flit;
  logic dat_in_valid;
  dat_flit_t dat_in_flit;

  assign rsp_arrive = rxrsp_valid_i && link_up;
  assign dat_arrive = rxdat_valid_i && link_up;

  rhn_credit_rx #(
      .T    (snp_flit_t),
      .Depth(L2RxSnpCredits)
  ) u_rxsnp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up),
      .enable_i   (rxsnp_enable_i),
      .valid_i    (rxsnp_valid_i),
      .flit_i     (rxsnp_flit_i),
      .crd_o      (rxsnp_crd_o),
      .pop_valid_o(rxsnp_valid_o),
      .pop_data_o (rxsnp_o),
      .pop_ready_i(rxsnp_ready_i)
  );

  rhn_credit_rx #(
      .T    (rsp_flit_t),
      .Depth(L2RxRspCredits)
  ) u_rxrsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up),
      .enable_i   (1'b1),
      .valid_i    (rxrsp_valid_i),
      .flit_i     (rxrsp_flit_i),
      .crd_o      (rxrsp_crd_o),
      .pop_valid_o(rsp_in_valid),
      .pop_data_o (rsp_in_flit),
      .pop_ready_i(1'b1)
  );

  rhn_credit_rx #(
      .T    (dat_flit_t),
      .Depth(L2RxDatCredits)
  ) u_rxdat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up),
      .enable_i   (1'b1),
      .valid_i    (rxdat_valid_i),
      .flit_i     (rxdat_flit_i),
      .crd_o      (rxdat_crd_o),
      .pop_valid_o(dat_in_valid),
      .pop_data_o (dat_in_flit),
      .pop_ready_i(1'b1)
  );

  // routing by TxnID
  rhn_l2_link_route u_route (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rsp_valid_i      (rsp_arrive),
      .rsp_i            (rxrsp_flit_i),
      .dat_valid_i      (dat_arrive),
      .dat_i            (rxdat_flit_i),
      .rsp_head_valid_i (rsp_in_valid),
      .rsp_head_i       (rsp_in_flit),
      .dat_head_valid_i (dat_in_valid),
      .dat_head_i       (dat_in_flit),
      .mshr_rsp_valid_o (mshr_rsp_valid_o),
      .mshr_rsp_o       (mshr_rsp_o),
      .mshr_rsp_select_o(mshr_rsp_select_o),
      .wb_rsp_valid_o   (wb_rsp_valid_o),
      .wb_rsp_o         (wb_rsp_o),
      .retry_valid_o    (retry_valid_o),
      .retry_o          (retry_o),
      .mshr_dat_valid_o (mshr_dat_valid_o),
      .mshr_dat_o       (mshr_dat_o),
      .mshr_dat_select_o(mshr_dat_select_o),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o)
  );

  // TXREQ, MSHR requests ahead of buffer requests
  logic req_valid;
  logic req_ready;
  req_flit_t req_flit;

  rhn_l2_link_arb #(
      .T     (req_flit_t),
      .MaxRun(ReqRunMax)
  ) u_txreq_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_valid_i (mshr_txreq_valid_i),
      .first_i       (mshr_txreq_i),
      .first_ready_o (mshr_txreq_ready_o),
      .second_valid_i(wb_txreq_valid_i),
      .second_i      (wb_txreq_i),
      .second_ready_o(wb_txreq_ready_o),
      .valid_o       (req_valid),
      .flit_o        (req_flit),
      .ready_i       (req_ready)
  );

  rhn_credit_tx #(
      .T         (req_flit_t),
      .MaxCredits(L2TxMaxCredits)
  ) u_txreq (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .crd_i    (txreq_crd_q),
      .valid_i  (req_valid),
      .flit_i   (req_flit),
      .ready_o  (req_ready),
      .valid_o  (txreq_valid_o),
      .flit_o   (txreq_flit_o)
  );

  // TXRSP, snoop responses ahead of CompAck
  logic rsp_valid;
  logic rsp_ready;
  rsp_flit_t rsp_flit;

  rhn_l2_link_arb #(
      .T     (rsp_flit_t),
      .MaxRun(SnoopRunMax)
  ) u_txrsp_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_valid_i (snoop_txrsp_valid_i),
      .first_i       (snoop_txrsp_i),
      .first_ready_o (snoop_txrsp_ready_o),
      .second_valid_i(mshr_txrsp_valid_i),
      .second_i      (mshr_txrsp_i),
      .second_ready_o(mshr_txrsp_ready_o),
      .valid_o       (rsp_valid),
      .flit_o        (rsp_flit),
      .ready_i       (rsp_ready)
  );

  rhn_credit_tx #(
      .T         (rsp_flit_t),
      .MaxCredits(L2TxMaxCredits)
  ) u_txrsp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .crd_i    (txrsp_crd_q),
      .valid_i  (rsp_valid),
      .flit_i   (rsp_flit),
      .ready_o  (rsp_ready),
      .valid_o  (txrsp_valid_o),
      .flit_o   (txrsp_flit_o)
  );

  // TXDAT, snoop data ahead of CopyBackWrData
  logic dat_valid;
  logic dat_ready;
  dat_flit_t dat_flit;

  rhn_l2_link_arb #(
      .T     (dat_flit_t),
      .MaxRun(SnoopRunMax)
  ) u_txdat_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .first_valid_i (snoop_txdat_valid_i),
      .first_i       (snoop_txdat_i),
      .first_ready_o (snoop_txdat_ready_o),
      .second_valid_i(wb_txdat_valid_i),
      .second_i      (wb_txdat_i),
      .second_ready_o(wb_txdat_ready_o),
      .valid_o       (dat_valid),
      .flit_o        (dat_flit),
      .ready_i       (dat_ready)
  );

  rhn_credit_tx #(
      .T         (dat_flit_t),
      .MaxCredits(L2TxMaxCredits)
  ) u_txdat (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .crd_i    (txdat_crd_q),
      .valid_i  (dat_valid),
      .flit_i   (dat_flit),
      .ready_o  (dat_ready),
      .valid_o  (txdat_valid_o),
      .flit_o   (txdat_flit_o)
  );

  // status
  assign tx_idle_o = !req_valid && !rsp_valid && !dat_valid &&
                     !txreq_valid_o && !txrsp_valid_o && !txdat_valid_o;

  // checks
  `RHN_ASSERT_STABLE_HANDSHAKE(MshrReqHold, mshr_txreq_valid_i, mshr_txreq_ready_o, mshr_txreq_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(WbReqHold, wb_txreq_valid_i, wb_txreq_ready_o, wb_txreq_i)
  `RHN_ASSERT_ONEHOT0(OneRspRoute, {mshr_rsp_valid_o, wb_rsp_valid_o, retry_valid_o})
  `RHN_ASSERT(
      NoReadyLinkDown,
      !link_up |-> !mshr_txreq_ready_o && !wb_txreq_ready_o && !snoop_txrsp_ready_o && !mshr_txrsp_ready_o && !snoop_txdat_ready_o && !wb_txdat_ready_o)
  `RHN_ASSERT(SnoopCreditEnabled, rxsnp_crd_o |-> $past(rxsnp_enable_i))
  `RHN_ASSERT(RxSnpHeadHeld,
              rxsnp_valid_o && !rxsnp_ready_i && link_up |=> rxsnp_valid_o && $stable(rxsnp_o))
  `RHN_COVER(ReqBothWaiting, mshr_txreq_valid_i && wb_txreq_valid_i && req_ready)
  `RHN_COVER(CreditInLastResetCycle, link_up_o && !$past(link_up_o) && $past(txreq_crd_i))

`ifdef RHN_ASSERTIONS_ON
  // link credits seen at the ports: a flit leaves only against a credit received
  // earlier and arrives only against a credit given earlier, and both sides discard
  // their credits while the link is down
  localparam int unsigned NumTx = 3;
  localparam int unsigned NumRx = 3;
  localparam int unsigned CreditWidth = 5;
  localparam logic [NumRx-1:0][CreditWidth-1:0] RxCredits = {
    CreditWidth'(L2RxSnpCredits), CreditWidth'(L2RxDatCredits), CreditWidth'(L2RxRspCredits)
  };

  logic [NumTx-1:0] tx_valid;
  logic [NumTx-1:0] tx_crd;
  logic [NumRx-1:0] rx_valid;
  logic [NumRx-1:0] rx_crd;
  logic [CreditWidth-1:0] tx_credits_q[NumTx];
  logic [CreditWidth-1:0] rx_credits_q[NumRx];

  assign tx_valid = {txdat_valid_o, txrsp_valid_o, txreq_valid_o};
  assign tx_crd   = {txdat_crd_q, txrsp_crd_q, txreq_crd_q};
  assign rx_valid = {rxsnp_valid_i, rxdat_valid_i, rxrsp_valid_i};
  assign rx_crd   = {rxsnp_crd_o, rxdat_crd_o, rxrsp_crd_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumTx; c++) begin
        tx_credits_q[c] <= '0;
      end
      for (int c = 0; c < NumRx; c++) begin
        rx_credits_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumTx; c++) begin
        tx_credits_q[c] <= link_up ?
            tx_credits_q[c] + CreditWidth'(tx_crd[c]) - CreditWidth'(tx_valid[c]) : '0;
      end
      for (int c = 0; c < NumRx; c++) begin
        rx_credits_q[c] <= link_up ?
            rx_credits_q[c] + CreditWidth'(rx_crd[c]) - CreditWidth'(rx_valid[c]) : '0;
      end
    end
  end

  for (genvar c = 0; c < NumTx; c++) begin : gen_tx_credit_check
    `RHN_ASSERT(TxSendWithCredit, tx_valid[c] |-> tx_credits_q[c] != '0)
    `RHN_ASSERT(TxCreditBound, 32'(tx_credits_q[c]) <= L2TxMaxCredits)
  end

  for (genvar c = 0; c < NumRx; c++) begin : gen_rx_credit_check
    `RHN_ASSERT(RxFlitWithCredit, rx_valid[c] && link_up |-> rx_credits_q[c] != '0)
    `RHN_ASSERT(RxCreditBound, rx_credits_q[c] <= RxCredits[c])
  end

  // the receive buffers register their credit pulses, so one may follow the link going down
  logic link_was_up_q;
  logic rsp_arrived_q;
  logic dat_arrived_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_was_up_q <= 1'b0;
      rsp_arrived_q <= 1'b0;
      dat_arrived_q <= 1'b0;
    end else begin
      link_was_up_q <= link_up;
      rsp_arrived_q <= rxrsp_valid_i && link_up;
      dat_arrived_q <= rxdat_valid_i && link_up;
    end
  end

  `RHN_ASSERT(NoCreditLinkDown, !link_up && !link_was_up_q |-> rx_crd == '0)
  `RHN_ASSERT(NoFlitLinkDown, !link_up && !link_was_up_q |-> tx_valid == '0)

  // response and data flits leave their buffer in the cycle after they arrive
  `RHN_ASSERT(RspPoppedNext, rsp_arrived_q |-> rsp_in_valid)
  `RHN_ASSERT(DatPoppedNext, dat_arrived_q |-> dat_in_valid)
`endif

endmodule
