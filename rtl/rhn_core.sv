`include "rhn_assert.svh"

module rhn_core
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter int unsigned NumSets = 1024,
    parameter node_id_t HomeNodeId = 7'd32,
    parameter logic [SliceIdWidth-1:0] SliceId = 3'd0,
    parameter bit DmtSupported = 1'b1,
    parameter bit PortReturn = 1'b0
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

    // memory port
    output logic           mem_read_valid_o,
    output mem_read_job_t  mem_read_o,
    output mem_return_t    mem_return_o,
    input  logic           mem_read_ready_i,
    output logic           mem_write_valid_o,
    output mem_write_job_t mem_write_o,
    input  logic           mem_write_ready_i,
    input  logic           mem_data_valid_i,
    input  mem_event_t     mem_data_i,
    input  logic           mem_receipt_valid_i,
    input  mem_event_t     mem_receipt_i,
    input  logic           mem_accept_valid_i,
    input  mem_event_t     mem_accept_i,
    input  logic           mem_write_sent_valid_i,
    input  mem_event_t     mem_write_sent_i,
    input  logic           mem_sent_valid_i,
    input  mem_event_t     mem_sent_i,
    input  logic           mem_txdat_valid_i,
    input  dat_flit_t      mem_txdat_flit_i,
    output logic           mem_txdat_ready_o,
    input  logic           mem_dbuf_valid_i,
    input  dbuf_beat_t     mem_dbuf_beat_i,
    input  data_t          mem_dbuf_data_i,
    output logic           mem_dbuf_ready_o,
    input  logic           mem_wr_req_valid_i,
    input  dbuf_beat_t     mem_wr_req_i,
    output logic           mem_wr_req_ready_o,
    output logic           mem_wr_valid_o,
    output data_t          mem_wr_data_o,
    output be_t            mem_wr_be_o,
    input  logic           mem_wr_ready_i,
    input  logic           mem_err_valid_i,
    input  err_event_t     mem_err_i,
    input  logic           mem_idle_i
);

  localparam int unsigned NumErrSources = 4;

  // allocation stream
  logic                                     alloc_valid;
  alloc_t                                   alloc;

  // hazard
  entry_mask_t                              head;
  logic                                     probe_valid;
  line_t                                    probe_line;
  logic                                     probe_hit;

  // filter
  logic                                     sf_ready;
  logic                                     sf_lookup_valid;
  sf_req_t                                  sf_lookup;
  logic                                     sf_lookup_ready;
  logic                                     sf_update_valid;
  sf_req_t                                  sf_update;
  logic                                     sf_update_ready;
  logic                                     sf_res_valid;
  sf_result_t                               sf_res;
  logic            [           SfBanks-1:0] sf_done_valid;
  sf_done_t        [           SfBanks-1:0] sf_done;
  logic                                     victim_valid;
  sf_victim_t                               victim;
  logic                                     victim_avail;
  logic                                     sf_idle;

  // walker
  logic                                     walk_valid;
  logic            [$clog2(SfSetsFull)-1:0] walk_set;
  cluster_mask_t                            walk_exit;
  way_mask_t                                walk_disabled;
  logic                                     walk_ready;
  logic                                     walk_result_valid;
  way_mask_t                                walk_match;
  line_t           [            SfWays-1:0] walk_line;
  logic                                     walk_bi_valid;
  sf_walk_hit_t                             walk_bi;
  logic                                     walk_bi_ready;
  logic                                     walk_active;

  // configuration
  requester_mask_t                          cfg_dct_en;
  requester_mask_t                          cfg_dmt_en;
  cluster_mask_t                            cfg_member;
  way_mask_t                                cfg_way_enable;
  logic                                     cfg_quiesce;

  // inbound events
  logic                                     rsp_event_valid;
  rsp_event_t                               rsp_event;
  logic                                     dat_event_valid;
  dat_event_t                               dat_event;
  data_t                                    dat_data;

  // outbound sources
  logic                                     snp_valid;
  snp_flit_t                                snp_flit;
  logic                                     snp_ready;
  logic                                     rsp_valid;
  rsp_flit_t                                rsp_flit;
  logic                                     rsp_ready;
  logic                                     dat_valid;
  dat_flit_t                                dat_flit;
  logic                                     dat_ready;
  logic                                     txdat_valid;
  dat_flit_t                                txdat_flit;
  logic                                     txdat_ready;

  // snoop jobs
  logic                                     snp_job_valid;
  snp_job_t                                 snp_job;
  logic                                     snp_job_ready;
  logic                                     snp_done_valid;
  snp_result_t                              snp_done;

  // data buffer jobs
  logic                                     tx_job_valid;
  dbuf_tx_job_t                             tx_job;
  logic                                     tx_job_ready;
  logic                                     tx_done_valid;
  entry_id_t                                tx_done;

  // retirement and status
  logic                                     retire_valid;
  entry_id_t                                retire_entry;
  entry_mask_t                              live;
  logic                                     reservations;
  logic                                     tx_empty;
  logic                                     flow_idle;
  logic                                     snoop_idle;
  logic                                     dbuf_idle;
  logic                                     units_idle;

  // errors
  logic            [     NumErrSources-1:0] err_valid;
  err_event_t      [     NumErrSources-1:0] err;

  // registered port inputs
  // Link-up and the credit returns are delayed together, which keeps the credit count exact
  // across a link change.
  logic                                     rn_link_up_q;
  logic                                     txsnp_crd_q;
  logic            [                   1:0] txrsp_crd_q;
  logic                                     txdat_crd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn_link_up_q <= 1'b0;
      txsnp_crd_q  <= 1'b0;
      txrsp_crd_q  <= '0;
      txdat_crd_q  <= 1'b0;
    end else begin
      rn_link_up_q <= rn_link_up_i;
      txsnp_crd_q  <= txsnp_crd_i;
      txrsp_crd_q  <= txrsp_crd_i;
      txdat_crd_q  <= txdat_crd_i;
    end
  end

  rhn_ingress #(
      .NumEntries(NumEntries),
      .HomeNodeId(HomeNodeId),
      .SliceId   (SliceId)
  ) u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rn_link_up_i     (rn_link_up_q),
      .rn_link_up_o     (rn_link_up_o),
      .rxreq_valid_i    (rxreq_valid_i),
      .rxreq_flit_i     (rxreq_flit_i),
      .rxreq_crd_o      (rxreq_crd_o),
      .rxrsp_valid_i    (rxrsp_valid_i),
      .rxrsp_flit_i     (rxrsp_flit_i),
      .rxrsp_crd_o      (rxrsp_crd_o),
      .rxdat_valid_i    (rxdat_valid_i),
      .rxdat_flit_i     (rxdat_flit_i),
      .rxdat_crd_o      (rxdat_crd_o),
      .txsnp_valid_o    (txsnp_valid_o),
      .txsnp_flit_o     (txsnp_flit_o),
      .txsnp_crd_i      (txsnp_crd_q),
      .txrsp_valid_o    (txrsp_valid_o),
      .txrsp_flit_o     (txrsp_flit_o),
      .txrsp_crd_i      (txrsp_crd_q),
      .txdat_valid_o    (txdat_valid_o),
      .txdat_flit_o     (txdat_flit_o),
      .txdat_crd_i      (txdat_crd_q),
      .sf_ready_i       (sf_ready),
      .cfg_dct_en_i     (cfg_dct_en),
      .cfg_dmt_en_i     (cfg_dmt_en),
      .cfg_member_i     (cfg_member),
      .cfg_way_enable_i (cfg_way_enable),
      .cfg_quiesce_i    (cfg_quiesce),
      .cfg_walk_active_i(walk_active),
      .alloc_valid_o    (alloc_valid),
      .alloc_o          (alloc),
      .victim_valid_i   (victim_valid),
      .victim_i         (victim),
      .victim_avail_o   (victim_avail),
      .walk_bi_valid_i  (walk_bi_valid),
      .walk_bi_i        (walk_bi),
      .walk_bi_ready_o  (walk_bi_ready),
      .retire_valid_i   (retire_valid),
      .retire_entry_i   (retire_entry),
      .rsp_event_valid_o(rsp_event_valid),
      .rsp_event_o      (rsp_event),
      .dat_event_valid_o(dat_event_valid),
      .dat_event_o      (dat_event),
      .dat_data_o       (dat_data),
      .snp_valid_i      (snp_valid),
      .snp_flit_i       (snp_flit),
      .snp_ready_o      (snp_ready),
      .rsp_valid_i      (rsp_valid),
      .rsp_flit_i       (rsp_flit),
      .rsp_ready_o      (rsp_ready),
      .dat_valid_i      (txdat_valid),
      .dat_flit_i       (txdat_flit),
      .dat_ready_o      (txdat_ready),
      .live_o           (live),
      .reservations_o   (reservations),
      .tx_empty_o       (tx_empty),
      .err_valid_o      (err_valid[0]),
      .err_o            (err[0])
  );

  rhn_hazard #(
      .NumEntries(NumEntries)
  ) u_hazard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ins_valid_i   (alloc_valid),
      .ins_entry_i   (alloc.entry),
      .ins_line_i    (alloc.line),
      .retire_valid_i(retire_valid),
      .retire_entry_i(retire_entry),
      .head_o        (head),
      .probe_valid_i (probe_valid),
      .probe_line_i  (probe_line),
      .probe_hit_o   (probe_hit)
  );

  rhn_sf #(
      .NumEntries(NumEntries),
      .NumSets   (NumSets)
  ) u_sf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_o        (sf_ready),
      .lookup_valid_i (sf_lookup_valid),
      .lookup_i       (sf_lookup),
      .lookup_ready_o (sf_lookup_ready),
      .update_valid_i (sf_update_valid),
      .update_i       (sf_update),
      .update_ready_o (sf_update_ready),
      .res_valid_o    (sf_res_valid),
      .res_o          (sf_res),
      .done_valid_o   (sf_done_valid),
      .done_o         (sf_done),
      .victim_valid_o (victim_valid),
      .victim_o       (victim),
      .victim_avail_i (victim_avail),
      .probe_valid_o  (probe_valid),
      .probe_line_o   (probe_line),
      .probe_hit_i    (probe_hit),
      .walk_valid_i   (walk_valid),
      .walk_set_i     (walk_set),
      .walk_exit_i    (walk_exit),
      .walk_disabled_i(walk_disabled),
      .walk_ready_o   (walk_ready),
      .walk_valid_o   (walk_result_valid),
      .walk_match_o   (walk_match),
      .walk_line_o    (walk_line),
      .idle_o         (sf_idle)
  );

  rhn_flow #(
      .NumEntries  (NumEntries),
      .HomeNodeId  (HomeNodeId),
      .DmtSupported(DmtSupported),
      .PortReturn  (PortReturn)
  ) u_flow (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .alloc_valid_i         (alloc_valid),
      .alloc_i               (alloc),
      .head_i                (head),
      .sf_lookup_valid_o     (sf_lookup_valid),
      .sf_lookup_o           (sf_lookup),
      .sf_lookup_ready_i     (sf_lookup_ready),
      .sf_update_valid_o     (sf_update_valid),
      .sf_update_o           (sf_update),
      .sf_update_ready_i     (sf_update_ready),
      .sf_res_valid_i        (sf_res_valid),
      .sf_res_i              (sf_res),
      .sf_done_valid_i       (sf_done_valid),
      .sf_done_i             (sf_done),
      .rsp_event_valid_i     (rsp_event_valid),
      .rsp_event_i           (rsp_event),
      .dat_event_valid_i     (dat_event_valid),
      .dat_event_i           (dat_event),
      .snp_job_valid_o       (snp_job_valid),
      .snp_job_o             (snp_job),
      .snp_job_ready_i       (snp_job_ready),
      .snp_done_valid_i      (snp_done_valid),
      .snp_done_i            (snp_done),
      .mem_read_valid_o      (mem_read_valid_o),
      .mem_read_o            (mem_read_o),
      .mem_return_o          (mem_return_o),
      .mem_read_ready_i      (mem_read_ready_i),
      .mem_write_valid_o     (mem_write_valid_o),
      .mem_write_o           (mem_write_o),
      .mem_write_ready_i     (mem_write_ready_i),
      .mem_data_valid_i      (mem_data_valid_i),
      .mem_data_i            (mem_data_i),
      .mem_receipt_valid_i   (mem_receipt_valid_i),
      .mem_receipt_i         (mem_receipt_i),
      .mem_accept_valid_i    (mem_accept_valid_i),
      .mem_accept_i          (mem_accept_i),
      .mem_write_sent_valid_i(mem_write_sent_valid_i),
      .mem_write_sent_i      (mem_write_sent_i),
      .mem_sent_valid_i      (mem_sent_valid_i),
      .mem_sent_i            (mem_sent_i),
      .rsp_valid_o           (rsp_valid),
      .rsp_flit_o            (rsp_flit),
      .rsp_ready_i           (rsp_ready),
      .tx_job_valid_o        (tx_job_valid),
      .tx_job_o              (tx_job),
      .tx_job_ready_i        (tx_job_ready),
      .tx_done_valid_i       (tx_done_valid),
      .tx_done_i             (tx_done),
      .retire_valid_o        (retire_valid),
      .retire_o              (retire_entry),
      .err_valid_o           (err_valid[1]),
      .err_o                 (err[1]),
      .idle_o                (flow_idle)
  );

  rhn_snoop #(
      .NumEntries(NumEntries),
      .HomeNodeId(HomeNodeId),
      .SliceId   (SliceId)
  ) u_snoop (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (snp_job_valid),
      .job_i            (snp_job),
      .job_ready_o      (snp_job_ready),
      .snp_valid_o      (snp_valid),
      .snp_flit_o       (snp_flit),
      .snp_ready_i      (snp_ready),
      .rsp_event_valid_i(rsp_event_valid),
      .rsp_event_i      (rsp_event),
      .dat_event_valid_i(dat_event_valid),
      .dat_event_i      (dat_event),
      .done_valid_o     (snp_done_valid),
      .done_o           (snp_done),
      .err_valid_o      (err_valid[2]),
      .err_o            (err[2]),
      .idle_o           (snoop_idle)
  );

  // TXDAT shared by the data buffer and the memory port
  rhn_ingress_txdat u_txdat (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .buffer_valid_i(dat_valid),
      .buffer_flit_i (dat_flit),
      .buffer_ready_o(dat_ready),
      .memory_valid_i(mem_txdat_valid_i),
      .memory_flit_i (mem_txdat_flit_i),
      .memory_ready_o(mem_txdat_ready_o),
      .valid_o       (txdat_valid),
      .flit_o        (txdat_flit),
      .ready_i       (txdat_ready)
  );

  rhn_dbuf #(
      .NumEntries(NumEntries),
      .HomeNodeId(HomeNodeId)
  ) u_dbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid),
      .alloc_entry_i   (alloc.entry),
      .rx_valid_i      (dat_event_valid),
      .rx_event_i      (dat_event),
      .rx_data_i       (dat_data),
      .mem_valid_i     (mem_dbuf_valid_i),
      .mem_beat_i      (mem_dbuf_beat_i),
      .mem_data_i      (mem_dbuf_data_i),
      .mem_ready_o     (mem_dbuf_ready_o),
      .job_valid_i     (tx_job_valid),
      .job_i           (tx_job),
      .job_ready_o     (tx_job_ready),
      .dat_valid_o     (dat_valid),
      .dat_flit_o      (dat_flit),
      .dat_ready_i     (dat_ready),
      .job_done_valid_o(tx_done_valid),
      .job_done_o      (tx_done),
      .wr_req_valid_i  (mem_wr_req_valid_i),
      .wr_req_i        (mem_wr_req_i),
      .wr_req_ready_o  (mem_wr_req_ready_o),
      .wr_valid_o      (mem_wr_valid_o),
      .wr_data_o       (mem_wr_data_o),
      .wr_be_o         (mem_wr_be_o),
      .wr_ready_i      (mem_wr_ready_i),
      .idle_o          (dbuf_idle)
  );

  assign err_valid[3] = mem_err_valid_i;
  assign err[3]       = mem_err_i;
  assign units_idle   = flow_idle && snoop_idle && dbuf_idle && sf_idle && mem_idle_i;

  rhn_cfg #(
      .NumEntries   (NumEntries),
      .NumSets      (NumSets),
      .NumErrSources(NumErrSources),
      .DmtSupported (DmtSupported)
  ) u_cfg (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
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
      .dct_en_o           (cfg_dct_en),
      .dmt_en_o           (cfg_dmt_en),
      .member_o           (cfg_member),
      .way_enable_o       (cfg_way_enable),
      .quiesce_o          (cfg_quiesce),
      .walk_active_o      (walk_active),
      .alloc_valid_i      (alloc_valid),
      .alloc_i            (alloc),
      .retire_valid_i     (retire_valid),
      .retire_entry_i     (retire_entry),
      .live_i             (live),
      .reservations_i     (reservations),
      .tx_empty_i         (tx_empty),
      .units_idle_i       (units_idle),
      .walk_valid_o       (walk_valid),
      .walk_set_o         (walk_set),
      .walk_exit_o        (walk_exit),
      .walk_disabled_o    (walk_disabled),
      .walk_ready_i       (walk_ready),
      .walk_result_valid_i(walk_result_valid),
      .walk_match_i       (walk_match),
      .walk_line_i        (walk_line),
      .walk_bi_valid_o    (walk_bi_valid),
      .walk_bi_o          (walk_bi),
      .walk_bi_ready_i    (walk_bi_ready),
      .err_valid_i        (err_valid),
      .err_i              (err)
  );

  // checks
  `RHN_ASSERT_KNOWN(alloc_valid_known, alloc_valid)
  `RHN_ASSERT_KNOWN(retire_valid_known, retire_valid)
  `RHN_ASSERT_KNOWN(sf_lookup_valid_known, sf_lookup_valid)
  `RHN_ASSERT_KNOWN(sf_update_valid_known, sf_update_valid)
  `RHN_ASSERT_KNOWN(sf_res_valid_known, sf_res_valid)
  `RHN_ASSERT_KNOWN(sf_done_valid_known, sf_done_valid)
  `RHN_ASSERT_KNOWN(victim_valid_known, victim_valid)
  `RHN_ASSERT_KNOWN(walk_valid_known, walk_valid)
  `RHN_ASSERT_KNOWN(walk_bi_valid_known, walk_bi_valid)
  `RHN_ASSERT_KNOWN(rsp_event_valid_known, rsp_event_valid)
  `RHN_ASSERT_KNOWN(dat_event_valid_known, dat_event_valid)
  `RHN_ASSERT_KNOWN(snp_valid_known, snp_valid)
  `RHN_ASSERT_KNOWN(rsp_valid_known, rsp_valid)
  `RHN_ASSERT_KNOWN(dat_valid_known, dat_valid)
  `RHN_ASSERT_KNOWN(snp_job_valid_known, snp_job_valid)
  `RHN_ASSERT_KNOWN(snp_done_valid_known, snp_done_valid)
  `RHN_ASSERT_KNOWN(tx_job_valid_known, tx_job_valid)
  `RHN_ASSERT_KNOWN(tx_done_valid_known, tx_done_valid)
  `RHN_ASSERT_KNOWN(mem_read_valid_known, mem_read_valid_o)
  `RHN_ASSERT_KNOWN(mem_write_valid_known, mem_write_valid_o)
  `RHN_ASSERT_KNOWN(mem_wr_valid_known, mem_wr_valid_o)
  `RHN_ASSERT_KNOWN(mem_event_valid_known, {mem_data_valid_i, mem_receipt_valid_i,
                                            mem_accept_valid_i, mem_write_sent_valid_i,
                                            mem_dbuf_valid_i, mem_wr_req_valid_i, mem_sent_valid_i,
                                            mem_txdat_valid_i})
  if (!PortReturn) begin : gen_entry_return
    `RHN_ASSERT(mem_return_unused, !mem_txdat_valid_i && !mem_sent_valid_i)
  end

  // handshakes between the units
  `RHN_ASSERT_STABLE_HANDSHAKE(sf_lookup_hold, sf_lookup_valid, sf_lookup_ready, sf_lookup)
  `RHN_ASSERT_STABLE_HANDSHAKE(sf_update_hold, sf_update_valid, sf_update_ready, sf_update)
  `RHN_ASSERT(sf_one_port_per_entry,
              sf_lookup_valid && sf_update_valid |-> sf_lookup.entry != sf_update.entry)
  `RHN_ASSERT_STABLE_HANDSHAKE(walk_hold, walk_valid, walk_ready, walk_set)
  `RHN_ASSERT_STABLE_HANDSHAKE(walk_bi_hold, walk_bi_valid, walk_bi_ready, walk_bi)
  `RHN_ASSERT_STABLE_HANDSHAKE(snp_job_hold, snp_job_valid, snp_job_ready, snp_job)
  `RHN_ASSERT_STABLE_HANDSHAKE(tx_job_hold, tx_job_valid, tx_job_ready, tx_job)
  `RHN_ASSERT_STABLE_HANDSHAKE(snp_hold, snp_valid, snp_ready, snp_flit)
  `RHN_ASSERT_STABLE_HANDSHAKE(rsp_hold, rsp_valid, rsp_ready, rsp_flit)
  `RHN_ASSERT_STABLE_HANDSHAKE(dat_hold, dat_valid, dat_ready, dat_flit)
  `RHN_ASSERT_STABLE_HANDSHAKE(mem_read_hold, mem_read_valid_o, mem_read_ready_i, mem_read_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(mem_write_hold, mem_write_valid_o, mem_write_ready_i, mem_write_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(mem_dbuf_hold, mem_dbuf_valid_i, mem_dbuf_ready_o, {
                               mem_dbuf_beat_i, mem_dbuf_data_i})
  `RHN_ASSERT_STABLE_HANDSHAKE(mem_wr_req_hold, mem_wr_req_valid_i, mem_wr_req_ready_o,
                               mem_wr_req_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(mem_wr_hold, mem_wr_valid_o, mem_wr_ready_i, {mem_wr_be_o,
                                                                             mem_wr_data_o})

  // allocation
  `RHN_ASSERT_ONEHOT0(one_alloc_source, {victim_valid, walk_bi_valid && walk_bi_ready})
  `RHN_ASSERT(victim_allocated, victim_valid |-> alloc_valid && alloc.kind == AllocVictimBi)
  `RHN_ASSERT(walk_bi_allocated,
              walk_bi_valid && walk_bi_ready |-> alloc_valid && alloc.kind == AllocWalkBi)
  `RHN_ASSERT(alloc_entry_free, alloc_valid |-> !live[alloc.entry])
  `RHN_ASSERT(victim_from_reserve, victim_valid |-> u_ingress.reserve_free != '0)
  `RHN_ASSERT(retire_live, retire_valid |-> live[retire_entry])
  `RHN_ASSERT(no_alloc_during_clear, alloc_valid |-> sf_ready)

  // events reach live entries only
  `RHN_ASSERT(rsp_event_live, rsp_event_valid |-> live[rsp_event.entry])
  `RHN_ASSERT(dat_event_live, dat_event_valid |-> live[dat_event.entry])
  `RHN_ASSERT(sf_res_live, sf_res_valid |-> live[sf_res.entry])
  `RHN_ASSERT(snp_done_live, snp_done_valid |-> live[snp_done.entry])
  `RHN_ASSERT(tx_done_live, tx_done_valid |-> live[tx_done])
  `RHN_ASSERT(mem_data_live, mem_data_valid_i |-> live[mem_data_i.entry])
  `RHN_ASSERT(mem_receipt_live, mem_receipt_valid_i |-> live[mem_receipt_i.entry])
  `RHN_ASSERT(mem_accept_live, mem_accept_valid_i |-> live[mem_accept_i.entry])
  `RHN_ASSERT(mem_dbuf_live, mem_dbuf_valid_i |-> live[mem_dbuf_beat_i.entry])

  for (genvar bank = 0; bank < SfBanks; bank++) begin : gen_sf_done_check
    `RHN_ASSERT(sf_done_live, sf_done_valid[bank] |-> live[sf_done[bank].entry])
  end

`ifdef RHN_ASSERTIONS_ON
  // idle terms
  // Once no entry is live, no grant is reserved, the link is up and every transmit channel
  // holds a credit, each term of the idle status must clear within IdleLimit cycles. The
  // limit covers a walk over every set and the filter clear.
  localparam int unsigned IdleLimit = 4 * NumSets + 1024;
  localparam int unsigned NumIdleTerms = 8;
  localparam int unsigned IdleCountWidth = $clog2(IdleLimit + 1);

  logic quiet;
  logic [NumIdleTerms-1:0] idle_busy;
  logic [IdleCountWidth-1:0] idle_stuck_q[NumIdleTerms];

  assign quiet = live == '0 && !reservations && rn_link_up_o && rn_link_up_q && snp_ready &&
                 rsp_ready && dat_ready;
  assign idle_busy = {
    !mem_idle_i,
    !u_cfg.live_empty,
    u_cfg.walk_busy,
    !tx_empty,
    !flow_idle,
    !snoop_idle,
    !dbuf_idle,
    !sf_idle
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumIdleTerms; t++) begin
        idle_stuck_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NumIdleTerms; t++) begin
        if (quiet && idle_busy[t]) begin
          if (32'(idle_stuck_q[t]) < IdleLimit) begin
            idle_stuck_q[t] <= idle_stuck_q[t] + 1'b1;
          end
        end else begin
          idle_stuck_q[t] <= '0;
        end
      end
    end
  end

  `RHN_ASSERT(mem_busy_stuck, 32'(idle_stuck_q[7]) < IdleLimit)
  `RHN_ASSERT(walker_live_stuck, 32'(idle_stuck_q[6]) < IdleLimit)
  `RHN_ASSERT(walker_busy_stuck, 32'(idle_stuck_q[5]) < IdleLimit)
  `RHN_ASSERT(tx_busy_stuck, 32'(idle_stuck_q[4]) < IdleLimit)
  `RHN_ASSERT(flow_busy_stuck, 32'(idle_stuck_q[3]) < IdleLimit)
  `RHN_ASSERT(snoop_busy_stuck, 32'(idle_stuck_q[2]) < IdleLimit)
  `RHN_ASSERT(dbuf_busy_stuck, 32'(idle_stuck_q[1]) < IdleLimit)
  `RHN_ASSERT(sf_busy_stuck, 32'(idle_stuck_q[0]) < IdleLimit)
  `RHN_ASSERT(walker_live_matches, u_cfg.live_empty == (live == '0))

  // Port outputs are checked against the synchronized reset, which every output flop uses. The
  // link-up inputs are registered, so a credit or flit can still leave in the cycle a link-up
  // input falls and in the next.
  logic rn_outputs;
  logic apb_outputs;

  assign rn_outputs  = rxreq_crd_o || rxrsp_crd_o || rxdat_crd_o || txsnp_valid_o ||
                       txrsp_valid_o != '0 || txdat_valid_o;
  assign apb_outputs = pready_o || pslverr_o || irq_o;

  `RHN_ASSERT(rn_quiet_in_reset, !rst_ni |-> !rn_outputs && !rn_link_up_o, clk_i, 1'b1)
  `RHN_ASSERT(apb_quiet_in_reset, !rst_ni |-> !apb_outputs, clk_i, 1'b1)
  `RHN_ASSERT(rn_quiet_link_down, !$past(rn_link_up_i, 2) || !$past(rn_link_up_o) |-> !rn_outputs,
              clk_i, rst_ni)
  `RHN_ASSERT_KNOWN(rn_outputs_known, {rn_outputs, rn_link_up_o}, clk_i, rst_ni)
  `RHN_ASSERT_KNOWN(apb_outputs_known, apb_outputs, clk_i, rst_ni)
`endif

endmodule
