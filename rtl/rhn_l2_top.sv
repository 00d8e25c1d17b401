`include "rhn_assert.svh"

module rhn_l2_top
  import rhn_pkg::*;
  import rhn_l2_pkg::*;
#(
    parameter int unsigned    NumSets     = L2NumSets,
    parameter node_id_t       ClusterId   = '0,
    parameter l2_home_table_t HomeNodeIds = L2DefaultHomeNodeIds
) (
    input logic clk_i,
    input logic rst_ni,

    // configuration port
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [L2ApbAddrWidth-1:0] paddr_i,
    input  logic [L2ApbDataWidth-1:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    output logic [L2ApbDataWidth-1:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    output logic                      irq_o,

    // cluster port
    input  logic    req_valid_i,
    input  l2_req_t req_i,
    output logic    req_ready_o,
    output logic    rsp_valid_o,
    output l2_rsp_t rsp_o,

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
    output logic      rxsnp_crd_o
);

  // synchronized reset
  logic rst_n;

  rhn_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // request table and pipe
  logic                               new_valid;
  l2_req_pass_t                       new_pass;
  logic                               new_ready;
  logic                               replay_valid;
  l2_req_pass_t                       replay_pass;
  logic                               replay_ready;
  logic                               outcome_valid;
  l2_req_outcome_t                    outcome;
  logic                               store_rd_valid;
  l2_slot_t                           store_rd_slot;
  l2_store_data_t                     store_rd_data;
  logic                               result_valid;
  l2_rsp_t                            result;

  // snoops
  logic                               snp_valid;
  l2_snoop_t                          snp;
  logic                               snp_ready;
  logic                               snoop_result_valid;
  l2_snoop_result_t                   snoop_result;
  logic                               snoop_data_valid;
  l2_snoop_data_t                     snoop_data;
  logic                               rxsnp_enable;
  logic                               rxsnp_valid;
  snp_flit_t                          rxsnp;
  logic                               rxsnp_ready;
  logic                               snoops_idle;

  // line compares
  logic                               lookup_valid;
  line_addr_t                         lookup_line;
  l2_mshr_match_t                     mshr_match;
  l2_wb_match_t                       wb_match;

  // MSHRs
  logic                               mshr_free_valid;
  l2_mshr_id_t                        mshr_free_id;
  logic                               mshr_alloc_valid;
  l2_mshr_alloc_t                     mshr_alloc;
  logic                               mshr_freed_valid;
  l2_mshr_id_t                        mshr_freed_id;
  logic                               fill_valid;
  l2_fill_t                           fill;
  logic                               fill_ready;
  logic                               fill_rd_valid;
  l2_mshr_id_t                        fill_rd_id;
  l2_line_data_t                      fill_rd_data;
  logic                               fill_done_valid;
  l2_mshr_id_t                        fill_done_id;

  // writeback buffer
  logic                               wb_free_valid;
  l2_wb_id_t                          wb_free_id;
  logic                               wb_alloc_valid;
  l2_wb_alloc_t                       wb_alloc;
  logic                               wb_freed_valid;
  l2_wb_id_t                          wb_freed_id;
  logic                               wb_send_valid;
  l2_wb_id_t                          wb_send_id;
  logic                               wb_send_ready;
  logic                               wb_release_valid;
  l2_wb_id_t                          wb_release_id;
  logic                               wb_snooped_valid;
  l2_wb_id_t                          wb_snooped_id;
  logic                               wb_rd_valid;
  l2_wb_id_t                          wb_rd_id;
  l2_line_data_t                      wb_rd_data;
  logic                               victim_valid;
  l2_wb_data_t                        victim;
  l2_wb_mask_t                        wb_waiting;
  logic                               wb_refused_valid;
  l2_wb_id_t                          wb_refused_id;
  logic                               wb_resend_valid;
  l2_wb_resend_t                      wb_resend;

  // data array
  logic                               data_cmd_valid;
  l2_data_cmd_t                       data_cmd;

  // flush walker
  logic                               walk_valid;
  l2_walk_t                           walk;
  logic                               walk_ready;
  logic                               walk_result_valid;
  l2_walk_result_t                    walk_result;

  // link routing
  logic                               mshr_rsp_valid;
  rsp_flit_t                          mshr_rsp;
  l2_mshr_select_t                    mshr_rsp_select;
  logic                               wb_rsp_valid;
  rsp_flit_t                          wb_rsp;
  logic                               retry_valid;
  rsp_flit_t                          retry;
  logic                               mshr_dat_valid;
  dat_flit_t                          mshr_dat;
  l2_mshr_select_t                    mshr_dat_select;

  // link transmit sources
  logic                               mshr_txreq_valid;
  req_flit_t                          mshr_txreq;
  logic                               mshr_txreq_ready;
  logic                               wb_txreq_valid;
  req_flit_t                          wb_txreq;
  logic                               wb_txreq_ready;
  logic                               snoop_txrsp_valid;
  rsp_flit_t                          snoop_txrsp;
  logic                               snoop_txrsp_ready;
  logic                               mshr_txrsp_valid;
  rsp_flit_t                          mshr_txrsp;
  logic                               mshr_txrsp_ready;
  logic                               snoop_txdat_valid;
  dat_flit_t                          snoop_txdat;
  logic                               snoop_txdat_ready;
  logic                               wb_txdat_valid;
  dat_flit_t                          wb_txdat;
  logic                               wb_txdat_ready;

  // status and errors
  logic                               clear_done;
  logic                               pipe_busy;
  logic                               link_active;
  logic                               tx_idle;
  logic             [L2SlotIdWidth:0] slots_live;
  logic             [L2MshrIdWidth:0] mshrs_live;
  logic             [  L2WbIdWidth:0] wb_live;
  l2_status_t                         status;
  l2_cfg_t                            cfg;
  logic                               req_err_valid;
  l2_err_event_t                      req_err;
  logic                               pipe_err_valid;
  l2_err_event_t                      pipe_err;
  logic                               mshr_err_valid;
  l2_err_event_t                      mshr_err;
  logic                               wb_err_valid;
  l2_err_event_t                      wb_err;
  logic                               link_err_valid;
  l2_err_event_t                      link_err;

  rhn_l2_req #(
      .ClusterId(ClusterId)
  ) u_req (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_ready_o       (req_ready_o),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_o             (rsp_o),
      .hold_i            (cfg.hold),
      .new_valid_o       (new_valid),
      .new_o             (new_pass),
      .new_ready_i       (new_ready),
      .replay_valid_o    (replay_valid),
      .replay_o          (replay_pass),
      .replay_ready_i    (replay_ready),
      .outcome_valid_i   (outcome_valid),
      .outcome_i         (outcome),
      .store_rd_valid_i  (store_rd_valid),
      .store_rd_slot_i   (store_rd_slot),
      .store_rd_data_o   (store_rd_data),
      .result_valid_i    (result_valid),
      .result_i          (result),
      .mshr_freed_valid_i(mshr_freed_valid),
      .mshr_freed_id_i   (mshr_freed_id),
      .wb_freed_valid_i  (wb_freed_valid),
      .wb_freed_id_i     (wb_freed_id),
      .slots_live_o      (slots_live),
      .err_valid_o       (req_err_valid),
      .err_o             (req_err)
  );

  rhn_l2_pipe #(
      .NumSets(NumSets)
  ) u_pipe (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .snp_valid_i         (snp_valid),
      .snp_i               (snp),
      .snp_ready_o         (snp_ready),
      .fill_valid_i        (fill_valid),
      .fill_i              (fill),
      .fill_ready_o        (fill_ready),
      .wb_send_valid_i     (wb_send_valid),
      .wb_send_id_i        (wb_send_id),
      .wb_send_ready_o     (wb_send_ready),
      .replay_valid_i      (replay_valid),
      .replay_i            (replay_pass),
      .replay_ready_o      (replay_ready),
      .walk_valid_i        (walk_valid),
      .walk_i              (walk),
      .walk_ready_o        (walk_ready),
      .new_valid_i         (new_valid),
      .new_i               (new_pass),
      .new_ready_o         (new_ready),
      .lookup_valid_o      (lookup_valid),
      .lookup_line_o       (lookup_line),
      .mshr_match_i        (mshr_match),
      .wb_match_i          (wb_match),
      .mshr_free_valid_i   (mshr_free_valid),
      .mshr_free_id_i      (mshr_free_id),
      .wb_free_valid_i     (wb_free_valid),
      .wb_free_id_i        (wb_free_id),
      .mshr_freed_valid_i  (mshr_freed_valid),
      .mshr_freed_id_i     (mshr_freed_id),
      .wb_freed_valid_i    (wb_freed_valid),
      .wb_freed_id_i       (wb_freed_id),
      .outcome_valid_o     (outcome_valid),
      .outcome_o           (outcome),
      .store_rd_valid_o    (store_rd_valid),
      .store_rd_slot_o     (store_rd_slot),
      .mshr_alloc_valid_o  (mshr_alloc_valid),
      .mshr_alloc_o        (mshr_alloc),
      .fill_done_valid_o   (fill_done_valid),
      .fill_done_id_o      (fill_done_id),
      .fill_rd_valid_o     (fill_rd_valid),
      .fill_rd_id_o        (fill_rd_id),
      .wb_alloc_valid_o    (wb_alloc_valid),
      .wb_alloc_o          (wb_alloc),
      .wb_snooped_valid_o  (wb_snooped_valid),
      .wb_snooped_id_o     (wb_snooped_id),
      .wb_release_valid_o  (wb_release_valid),
      .wb_release_id_o     (wb_release_id),
      .wb_rd_valid_o       (wb_rd_valid),
      .wb_rd_id_o          (wb_rd_id),
      .snoop_result_valid_o(snoop_result_valid),
      .snoop_result_o      (snoop_result),
      .data_cmd_valid_o    (data_cmd_valid),
      .data_cmd_o          (data_cmd),
      .walk_result_valid_o (walk_result_valid),
      .walk_result_o       (walk_result),
      .clear_done_o        (clear_done),
      .busy_o              (pipe_busy),
      .err_valid_o         (pipe_err_valid),
      .err_o               (pipe_err)
  );

  // The P5 outputs come straight from the data macros through the bank select and the
  // merge. Every receiver takes them into a register or RAM in that cycle, so none may
  // be routed through further logic here.
  rhn_l2_data #(
      .NumSets(NumSets)
  ) u_data (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .data_cmd_valid_i  (data_cmd_valid),
      .data_cmd_i        (data_cmd),
      .store_data_i      (store_rd_data),
      .fill_data_i       (fill_rd_data),
      .wb_data_i         (wb_rd_data),
      .result_valid_o    (result_valid),
      .result_o          (result),
      .snoop_data_valid_o(snoop_data_valid),
      .snoop_data_o      (snoop_data),
      .victim_valid_o    (victim_valid),
      .victim_o          (victim)
  );

  rhn_l2_mshr #(
      .NumSets    (NumSets),
      .ClusterId  (ClusterId),
      .HomeNodeIds(HomeNodeIds)
  ) u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .mshr_free_valid_o (mshr_free_valid),
      .mshr_free_id_o    (mshr_free_id),
      .alloc_valid_i     (mshr_alloc_valid),
      .alloc_i           (mshr_alloc),
      .lookup_valid_i    (lookup_valid),
      .lookup_line_i     (lookup_line),
      .match_o           (mshr_match),
      .fill_valid_o      (fill_valid),
      .fill_o            (fill),
      .fill_ready_i      (fill_ready),
      .fill_rd_valid_i   (fill_rd_valid),
      .fill_rd_id_i      (fill_rd_id),
      .fill_rd_data_o    (fill_rd_data),
      .fill_done_valid_i (fill_done_valid),
      .fill_done_id_i    (fill_done_id),
      .txreq_valid_o     (mshr_txreq_valid),
      .txreq_o           (mshr_txreq),
      .txreq_ready_i     (mshr_txreq_ready),
      .txrsp_valid_o     (mshr_txrsp_valid),
      .txrsp_o           (mshr_txrsp),
      .txrsp_ready_i     (mshr_txrsp_ready),
      .rsp_valid_i       (mshr_rsp_valid),
      .rsp_i             (mshr_rsp),
      .rsp_select_i      (mshr_rsp_select),
      .retry_valid_i     (retry_valid),
      .retry_i           (retry),
      .dat_valid_i       (mshr_dat_valid),
      .dat_i             (mshr_dat),
      .dat_select_i      (mshr_dat_select),
      .wb_alloc_valid_i  (wb_alloc_valid),
      .wb_alloc_i        (wb_alloc),
      .wb_waiting_i      (wb_waiting),
      .wb_refused_valid_o(wb_refused_valid),
      .wb_refused_id_o   (wb_refused_id),
      .wb_resend_valid_o (wb_resend_valid),
      .wb_resend_o       (wb_resend),
      .freed_valid_o     (mshr_freed_valid),
      .freed_id_o        (mshr_freed_id),
      .mshrs_live_o      (mshrs_live),
      .err_valid_o       (mshr_err_valid),
      .err_o             (mshr_err)
  );

  rhn_l2_wb #(
      .ClusterId  (ClusterId),
      .HomeNodeIds(HomeNodeIds)
  ) u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .wb_free_valid_o(wb_free_valid),
      .wb_free_id_o   (wb_free_id),
      .alloc_valid_i  (wb_alloc_valid),
      .alloc_i        (wb_alloc),
      .victim_valid_i (victim_valid),
      .victim_i       (victim),
      .lookup_valid_i (lookup_valid),
      .lookup_line_i  (lookup_line),
      .match_o        (wb_match),
      .send_valid_o   (wb_send_valid),
      .send_id_o      (wb_send_id),
      .send_ready_i   (wb_send_ready),
      .release_valid_i(wb_release_valid),
      .release_id_i   (wb_release_id),
      .snooped_valid_i(wb_snooped_valid),
      .snooped_id_i   (wb_snooped_id),
      .rd_valid_i     (wb_rd_valid),
      .rd_id_i        (wb_rd_id),
      .rd_data_o      (wb_rd_data),
      .txreq_valid_o  (wb_txreq_valid),
      .txreq_o        (wb_txreq),
      .txreq_ready_i  (wb_txreq_ready),
      .txdat_valid_o  (wb_txdat_valid),
      .txdat_o        (wb_txdat),
      .txdat_ready_i  (wb_txdat_ready),
      .rsp_valid_i    (wb_rsp_valid),
      .rsp_i          (wb_rsp),
      .refused_valid_i(wb_refused_valid),
      .refused_id_i   (wb_refused_id),
      .resend_valid_i (wb_resend_valid),
      .resend_i       (wb_resend),
      .waiting_o      (wb_waiting),
      .freed_valid_o  (wb_freed_valid),
      .freed_id_o     (wb_freed_id),
      .wb_live_o      (wb_live),
      .err_valid_o    (wb_err_valid),
      .err_o          (wb_err)
  );

  rhn_l2_snoop #(
      .ClusterId(ClusterId)
  ) u_snoop (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_done_i  (clear_done),
      .rxsnp_enable_o(rxsnp_enable),
      .rxsnp_valid_i (rxsnp_valid),
      .rxsnp_i       (rxsnp),
      .rxsnp_ready_o (rxsnp_ready),
      .snp_valid_o   (snp_valid),
      .snp_o         (snp),
      .snp_ready_i   (snp_ready),
      .result_valid_i(snoop_result_valid),
      .result_i      (snoop_result),
      .data_valid_i  (snoop_data_valid),
      .data_i        (snoop_data),
      .txrsp_valid_o (snoop_txrsp_valid),
      .txrsp_o       (snoop_txrsp),
      .txrsp_ready_i (snoop_txrsp_ready),
      .txdat_valid_o (snoop_txdat_valid),
      .txdat_o       (snoop_txdat),
      .txdat_ready_i (snoop_txdat_ready),
      .idle_o        (snoops_idle)
  );

  rhn_l2_link u_link (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .link_up_i          (link_up_i),
      .link_up_o          (link_up_o),
      .txreq_valid_o      (txreq_valid_o),
      .txreq_flit_o       (txreq_flit_o),
      .txreq_crd_i        (txreq_crd_i),
      .txrsp_valid_o      (txrsp_valid_o),
      .txrsp_flit_o       (txrsp_flit_o),
      .txrsp_crd_i        (txrsp_crd_i),
      .txdat_valid_o      (txdat_valid_o),
      .txdat_flit_o       (txdat_flit_o),
      .txdat_crd_i        (txdat_crd_i),
      .rxrsp_valid_i      (rxrsp_valid_i),
      .rxrsp_flit_i       (rxrsp_flit_i),
      .rxrsp_crd_o        (rxrsp_crd_o),
      .rxdat_valid_i      (rxdat_valid_i),
      .rxdat_flit_i       (rxdat_flit_i),
      .rxdat_crd_o        (rxdat_crd_o),
      .rxsnp_valid_i      (rxsnp_valid_i),
      .rxsnp_flit_i       (rxsnp_flit_i),
      .rxsnp_crd_o        (rxsnp_crd_o),
      .rxsnp_enable_i     (rxsnp_enable),
      .rxsnp_valid_o      (rxsnp_valid),
      .rxsnp_o            (rxsnp),
      .rxsnp_ready_i      (rxsnp_ready),
      .mshr_rsp_valid_o   (mshr_rsp_valid),
      .mshr_rsp_o         (mshr_rsp),
      .mshr_rsp_select_o  (mshr_rsp_select),
      .wb_rsp_valid_o     (wb_rsp_valid),
      .wb_rsp_o           (wb_rsp),
      .retry_valid_o      (retry_valid),
      .retry_o            (retry),
      .mshr_dat_valid_o   (mshr_dat_valid),
      .mshr_dat_o         (mshr_dat),
      .mshr_dat_select_o  (mshr_dat_select),
      .mshr_txreq_valid_i (mshr_txreq_valid),
      .mshr_txreq_i       (mshr_txreq),
      .mshr_txreq_ready_o (mshr_txreq_ready),
      .wb_txreq_valid_i   (wb_txreq_valid),
      .wb_txreq_i         (wb_txreq),
      .wb_txreq_ready_o   (wb_txreq_ready),
      .snoop_txrsp_valid_i(snoop_txrsp_valid),
      .snoop_txrsp_i      (snoop_txrsp),
      .snoop_txrsp_ready_o(snoop_txrsp_ready),
      .mshr_txrsp_valid_i (mshr_txrsp_valid),
      .mshr_txrsp_i       (mshr_txrsp),
      .mshr_txrsp_ready_o (mshr_txrsp_ready),
      .snoop_txdat_valid_i(snoop_txdat_valid),
      .snoop_txdat_i      (snoop_txdat),
      .snoop_txdat_ready_o(snoop_txdat_ready),
      .wb_txdat_valid_i   (wb_txdat_valid),
      .wb_txdat_i         (wb_txdat),
      .wb_txdat_ready_o   (wb_txdat_ready),
      .link_active_o      (link_active),
      .tx_idle_o          (tx_idle),
      .err_valid_o        (link_err_valid),
      .err_o              (link_err)
  );

  // status seen by the registers
  assign status = '{
          slots_live: slots_live,
          mshrs_live: mshrs_live,
          wb_live: wb_live,
          snoops_idle: snoops_idle,
          tx_idle: tx_idle,
          link_up: link_active,
          clear_done: clear_done
      };

  rhn_l2_cfg #(
      .NumSets  (NumSets),
      .ClusterId(int'(ClusterId))
  ) u_cfg (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .irq_o              (irq_o),
      .status_i           (status),
      .busy_i             (pipe_busy),
      .cfg_o              (cfg),
      .walk_valid_o       (walk_valid),
      .walk_o             (walk),
      .walk_ready_i       (walk_ready),
      .walk_result_valid_i(walk_result_valid),
      .walk_result_i      (walk_result),
      .wb_freed_valid_i   (wb_freed_valid),
      .req_err_valid_i    (req_err_valid),
      .req_err_i          (req_err),
      .pipe_err_valid_i   (pipe_err_valid),
      .pipe_err_i         (pipe_err),
      .mshr_err_valid_i   (mshr_err_valid),
      .mshr_err_i         (mshr_err),
      .wb_err_valid_i     (wb_err_valid),
      .wb_err_i           (wb_err),
      .link_err_valid_i   (link_err_valid),
      .link_err_i         (link_err)
  );


`ifdef RHN_ASSERTIONS_ON
  // cross-unit invariants
  // Helper registers keep the line of every live MSHR and buffer entry as the allocation and
  // free ports show them, and the request passes on their way from P0 to P3, so that every
  // check below is one expression of the current cycle.
  localparam int unsigned PassDelay = 3;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned NumTxns = L2NumMshrs + L2NumWbEntries;

  typedef logic [CountWidth-1:0] count_t;

  l2_mshr_mask_t mshr_live_q;
  line_addr_t [L2NumMshrs-1:0] mshr_line_q;
  l2_wb_mask_t wb_live_q;
  line_addr_t [L2NumWbEntries-1:0] wb_line_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mshr_live_q <= '0;
      mshr_line_q <= '0;
      wb_live_q   <= '0;
      wb_line_q   <= '0;
    end else begin
      if (mshr_freed_valid) begin
        mshr_live_q[mshr_freed_id] <= 1'b0;
      end
      if (mshr_alloc_valid) begin
        mshr_live_q[mshr_alloc.mshr] <= 1'b1;
        mshr_line_q[mshr_alloc.mshr] <= mshr_alloc.line;
      end
      if (wb_freed_valid) begin
        wb_live_q[wb_freed_id] <= 1'b0;
      end
      if (wb_alloc_valid) begin
        wb_live_q[wb_alloc.wb] <= 1'b1;
        wb_line_q[wb_alloc.wb] <= wb_alloc.line;
      end
    end
  end

  // request passes from P0 to P3, the pipe never stalls after P0
  logic [PassDelay-1:0] pass_valid_q;
  l2_req_pass_t [PassDelay-1:0] pass_q;
  logic p0_request;
  l2_req_pass_t p0_pass;

  assign p0_request = (new_valid && new_ready) || (replay_valid && replay_ready);
  assign p0_pass = (replay_valid && replay_ready) ? replay_pass : new_pass;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_q <= '0;
      pass_q <= '0;
    end else begin
      pass_valid_q <= {pass_valid_q[PassDelay-2:0], p0_request};
      pass_q <= {pass_q[PassDelay-2:0], p0_pass};
    end
  end

  logic p3_request;
  // only the slot and line of the pass are checked
  // verilator lint_off UNUSEDSIGNAL
  l2_req_pass_t p3_pass;
  // verilator lint_on UNUSEDSIGNAL
  logic p3_performs;

  assign p3_request = pass_valid_q[PassDelay-1];
  assign p3_pass = pass_q[PassDelay-1];
  assign p3_performs = p3_request &&
      (outcome.outcome == L2OutcomeDone || outcome.outcome == L2OutcomeOwn);

  // lines held by live transactions
  l2_mshr_mask_t mshr_has_alloc_line;
  l2_mshr_mask_t mshr_has_wb_line;
  l2_mshr_mask_t mshr_has_p3_line;
  l2_wb_mask_t   wb_has_alloc_line;
  l2_wb_mask_t   wb_has_wb_line;
  l2_wb_mask_t   wb_has_p3_line;

  always_comb begin
    for (int unsigned i = 0; i < L2NumMshrs; i++) begin
      mshr_has_alloc_line[i] = mshr_live_q[i] && mshr_line_q[i] == mshr_alloc.line;
      mshr_has_wb_line[i] = mshr_live_q[i] && mshr_line_q[i] == wb_alloc.line;
      mshr_has_p3_line[i] = mshr_live_q[i] && mshr_line_q[i] == p3_pass.line;
    end
    for (int unsigned i = 0; i < L2NumWbEntries; i++) begin
      wb_has_alloc_line[i] = wb_live_q[i] && wb_line_q[i] == mshr_alloc.line;
      wb_has_wb_line[i] = wb_live_q[i] && wb_line_q[i] == wb_alloc.line;
      wb_has_p3_line[i] = wb_live_q[i] && wb_line_q[i] == p3_pass.line;
    end
  end

  // retried requests and grants per home, seen at the ports of the retry place and at TXREQ
  // Grants are matched by home alone, because a home grants a cluster only the PCrdType of its
  // class. The type is checked on the resend against its RetryAck.
  logic retry_ack;
  logic retry_grant;
  logic grant_home_known;
  l2_home_t grant_home;
  l2_txn_ref_t ack_ref;
  logic resend;
  l2_txn_ref_t sent_ref;
  l2_home_t resend_home;
  count_t [L2NumHomes-1:0] grants_q;
  count_t [L2NumHomes-1:0] grants_d;
  logic [NumTxns-1:0] refused_q;
  p_crd_type_e [NumTxns-1:0] refused_type_q;

  assign retry_ack = retry_valid && retry.opcode == RspRetryAck;
  assign retry_grant = retry_valid && retry.opcode == RspPCrdGrant;
  assign ack_ref = '{wb: retry.txn_id[6], index: retry.txn_id[L2MshrIdWidth-1:0]};
  assign resend = txreq_valid_o && !txreq_flit_o.allow_retry;
  assign sent_ref = '{wb: txreq_flit_o.txn_id[6], index: txreq_flit_o.txn_id[L2MshrIdWidth-1:0]};
  assign resend_home = l2_home_of(txreq_flit_o.addr[PaWidth-1:LineOffsetWidth]);

  always_comb begin
    grant_home_known = 1'b0;
    grant_home = '0;
    for (int unsigned h = 0; h < L2NumHomes; h++) begin
      if (retry.src_id == HomeNodeIds[h]) begin
        grant_home_known = 1'b1;
        grant_home = l2_home_t'(h);
      end
    end
  end

  always_comb begin
    grants_d = grants_q;
    if (retry_grant && grant_home_known) begin
      grants_d[grant_home] = grants_q[grant_home] + 1'b1;
    end
    if (resend) begin
      grants_d[resend_home] = grants_d[resend_home] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      grants_q <= '0;
      refused_q <= '0;
      refused_type_q <= '0;
    end else begin
      grants_q <= grants_d;
      if (txreq_valid_o) begin
        refused_q[sent_ref] <= 1'b0;
      end
      if (retry_ack) begin
        refused_q[ack_ref] <= 1'b1;
        refused_type_q[ack_ref] <= retry.p_crd_type;
      end
    end
  end
`endif

  // checks
  `RHN_ASSERT_INIT(SetsInRange,
                   NumSets >= 64 && NumSets <= L2NumSets && (NumSets & (NumSets - 1)) == 0)
  `RHN_ASSERT(NoRequestBeforeClear, req_ready_o |-> clear_done, clk_i, rst_n)
  `RHN_ASSERT(NoSnoopBeforeClear, rxsnp_enable |-> clear_done, clk_i, rst_n)
  `RHN_ASSERT(WalkOnlyInFlush, walk_valid |-> cfg.flush_busy, clk_i, rst_n)
  `RHN_ASSERT_ONEHOT0(OneP5Destination, {result_valid, snoop_data_valid, victim_valid}, clk_i,
                      rst_n)

  // one transaction per line
  `RHN_ASSERT(OneMshrPerLine, !(mshr_alloc_valid && mshr_has_alloc_line != '0), clk_i, rst_n)
  `RHN_ASSERT(MshrNotBuffered, !(mshr_alloc_valid && wb_has_alloc_line != '0), clk_i, rst_n)
  `RHN_ASSERT(BufferedNotInMshr, !(wb_alloc_valid && mshr_has_wb_line != '0), clk_i, rst_n)
  `RHN_ASSERT(OneBufferEntryPerLine, !(wb_alloc_valid && wb_has_wb_line != '0), clk_i, rst_n)
  `RHN_ASSERT(VictimNotMissLine,
              !(mshr_alloc_valid && wb_alloc_valid && mshr_alloc.line == wb_alloc.line), clk_i,
              rst_n)
  `RHN_ASSERT(MshrAllocFree, !(mshr_alloc_valid && mshr_live_q[mshr_alloc.mshr]), clk_i, rst_n)
  `RHN_ASSERT(MshrFreedLive, !(mshr_freed_valid && !mshr_live_q[mshr_freed_id]), clk_i, rst_n)
  `RHN_ASSERT(WbAllocFree, !(wb_alloc_valid && wb_live_q[wb_alloc.wb]), clk_i, rst_n)
  `RHN_ASSERT(WbFreedLive, !(wb_freed_valid && !wb_live_q[wb_freed_id]), clk_i, rst_n)

  // a request is performed only on a line without a live transaction, fills and snoops aside
  `RHN_ASSERT(RequestPassOutcome,
              !(p3_request && !(outcome_valid && outcome.slot == p3_pass.slot)), clk_i, rst_n)
  `RHN_ASSERT(NoHitOnMshrLine, !(p3_performs && mshr_has_p3_line != '0), clk_i, rst_n)
  `RHN_ASSERT(NoHitOnBufferedLine, !(p3_performs && wb_has_p3_line != '0), clk_i, rst_n)

  // every grant is used once, and a resend follows a RetryAck and carries its PCrdType
  `RHN_ASSERT(ResendAfterGrant, !(resend && grants_q[resend_home] == '0), clk_i, rst_n)
  `RHN_ASSERT(ResendAfterRetryAck, !(resend && !refused_q[sent_ref]), clk_i, rst_n)
  `RHN_ASSERT(ResendCreditType, !(resend && txreq_flit_o.p_crd_type != refused_type_q[sent_ref]),
              clk_i, rst_n)

endmodule
