module rhn_tb;

  import rhn_pkg::*;
  import rhn_tb_pkg::*;

  parameter int unsigned NumEntries = 64;
  parameter int unsigned NumSets = 1024;

  localparam node_id_t HomeNodeId = 7'd32;
  localparam logic [2:0] SliceId = 3'd0;
  localparam node_id_t SubordinateNodeId = 7'd40;
`ifdef RHN_AXI
  localparam bit AxiVariant = 1'b1;
  localparam node_id_t MemoryNodeId = 7'd0;
`else
  localparam bit AxiVariant = 1'b0;
  localparam node_id_t MemoryNodeId = SubordinateNodeId;
`endif

  // outbound channels, as the testbench receives them
  localparam int ChSnp = 0;
  localparam int ChRsp0 = 1;
  localparam int ChRsp1 = 2;
  localparam int ChDat = 3;
  localparam int ChSnReq = 4;
  localparam int ChSnDat = 5;
  localparam int NumTxChannels = 6;
  localparam int MaxHeld = 15;

  // inbound channels, as the testbench sends them
  localparam int ChReq = 0;
  localparam int ChRxRsp = 1;
  localparam int ChRxDat = 2;
  localparam int ChSnRsp = 3;
  localparam int ChSnRxDat = 4;
  localparam int NumRxChannels = 5;

  // register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegQuiesce = 12'h008;
  localparam logic [11:0] RegDctEn = 12'h010;
  localparam logic [11:0] RegDmtEn = 12'h014;
  localparam logic [11:0] RegDomainMember = 12'h020;
  localparam logic [11:0] RegDomainExit = 12'h024;
  localparam logic [11:0] RegDomainStatus = 12'h028;
  localparam logic [11:0] RegWayDisable = 12'h030;
  localparam logic [11:0] RegWayStatus = 12'h034;
  localparam logic [11:0] RegWalkStatus = 12'h038;
  localparam logic [11:0] RegIrqEn = 12'h040;
  localparam logic [11:0] RegIrqStatus = 12'h044;
  localparam logic [11:0] RegErrStatus = 12'h050;
  localparam logic [11:0] RegErrInfo = 12'h054;
  localparam int StatusIdle = 0;
  localparam int StatusWalkBusy = 1;
  localparam int StatusGrantPending = 3;
  localparam int unsigned ResetTransferEnable = 32'h000f_ffff;

  logic clk;
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic rn_link_up_in;
  logic rn_link_up_out;
  logic sn_link_up_in;
  logic sn_link_up_out;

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

`ifdef RHN_AXI
  axi_manager_t axi_in;
  axi_subordinate_t axi_out;
  axi_id_t m_axi_awid;
  pa_t m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  data_t m_axi_wdata;
  be_t m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  axi_id_t m_axi_arid;
  pa_t m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_rready;

  always_comb begin
    axi_in.awid = m_axi_awid;
    axi_in.awaddr = m_axi_awaddr;
    axi_in.awlen = m_axi_awlen;
    axi_in.awsize = m_axi_awsize;
    axi_in.awburst = m_axi_awburst;
    axi_in.awvalid = m_axi_awvalid;
    axi_in.wdata = m_axi_wdata;
    axi_in.wstrb = m_axi_wstrb;
    axi_in.wlast = m_axi_wlast;
    axi_in.wvalid = m_axi_wvalid;
    axi_in.bready = m_axi_bready;
    axi_in.arid = m_axi_arid;
    axi_in.araddr = m_axi_araddr;
    axi_in.arlen = m_axi_arlen;
    axi_in.arsize = m_axi_arsize;
    axi_in.arburst = m_axi_arburst;
    axi_in.arvalid = m_axi_arvalid;
    axi_in.rready = m_axi_rready;
  end

  // the reset and link tests look at the memory side through the subordinate names
  assign sn_link_up_out = 1'b0;
  assign sn_txreq_valid = m_axi_arvalid | m_axi_awvalid;
  assign sn_txdat_valid = m_axi_wvalid;
  assign sn_rxrsp_crd = m_axi_bready;
  assign sn_rxdat_crd = m_axi_rready;

  rhn_top_axi #(
    .NumEntries(NumEntries),
    .NumSets(NumSets),
    .HomeNodeId(HomeNodeId),
    .SliceId(SliceId),
    .AxiIdWidth(AxiIdWidth)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .paddr_i(paddr),
    .pwdata_i(pwdata),
    .pstrb_i(pstrb),
    .prdata_o(prdata),
    .pready_o(pready),
    .pslverr_o(pslverr),
    .irq_o(irq),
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
    .m_axi_awready_i(axi_out.awready),
    .m_axi_wdata_o(m_axi_wdata),
    .m_axi_wstrb_o(m_axi_wstrb),
    .m_axi_wlast_o(m_axi_wlast),
    .m_axi_wvalid_o(m_axi_wvalid),
    .m_axi_wready_i(axi_out.wready),
    .m_axi_bid_i(axi_out.bid),
    .m_axi_bresp_i(axi_out.bresp),
    .m_axi_bvalid_i(axi_out.bvalid),
    .m_axi_bready_o(m_axi_bready),
    .m_axi_arid_o(m_axi_arid),
    .m_axi_araddr_o(m_axi_araddr),
    .m_axi_arlen_o(m_axi_arlen),
    .m_axi_arsize_o(m_axi_arsize),
    .m_axi_arburst_o(m_axi_arburst),
    .m_axi_arvalid_o(m_axi_arvalid),
    .m_axi_arready_i(axi_out.arready),
    .m_axi_rid_i(axi_out.rid),
    .m_axi_rdata_i(axi_out.rdata),
    .m_axi_rresp_i(axi_out.rresp),
    .m_axi_rlast_i(axi_out.rlast),
    .m_axi_rvalid_i(axi_out.rvalid),
    .m_axi_rready_o(m_axi_rready)
  );
`else
  rhn_top_dmt #(
    .NumEntries(NumEntries),
    .NumSets(NumSets),
    .HomeNodeId(HomeNodeId),
    .SliceId(SliceId),
    .SubordinateNodeId(SubordinateNodeId)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .paddr_i(paddr),
    .pwdata_i(pwdata),
    .pstrb_i(pstrb),
    .prdata_o(prdata),
    .pready_o(pready),
    .pslverr_o(pslverr),
    .irq_o(irq),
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
    .sn_link_up_i(sn_link_up_in),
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

  // test state
  rhn_env env;
  string test_name;
  int unsigned seed;
  longint cycle;
  int trace_level;
  int exact_victims;
  bit traffic_on;
  bit hold_requests;
  int errors_injected;
  bit irq_enabled;
  bit raw_req_active;
  int last_sn_read_txn;
  int issue_percent;
  bit running;
  longint last_activity;
  longint watchdog_limit;

  // link layer state
  int held[NumTxChannels];
  int depth[NumTxChannels];
  int to_give[NumTxChannels];
  int consume_percent[NumTxChannels];
  int credit_percent[NumTxChannels];
  int rx_credits[NumRxChannels];
  int send_percent;
  int rxreq_initial;
  // lane 1 credits returned up to this cycle and the two before it, and lane 1 flits, since the link came up
  longint lane1_credits_upto[3];
  longint lane1_flits_upto;
  bit rn_up_q;
  bit sn_up_q;

  snp_flit_t buf_snp[$];
  rsp_flit_t buf_rsp0[$];
  rsp_flit_t buf_rsp1[$];
  dat_flit_t buf_dat[$];
  sn_req_flit_t buf_sn_req[$];
  sn_dat_flit_t buf_sn_dat[$];

  // SN RXDAT beats and the cycles they were driven, kept while a test watches them
  bit record_sn_rxdat;
  sn_dat_flit_t sn_rxdat_sent[$];
  longint sn_rxdat_sent_at[$];

  // configuration mirror
  int unsigned csr_dct;
  int unsigned csr_dmt;
  int unsigned csr_way_disable;
  bit csr_quiesce;

  // latency probe
  bit probe_armed;
  longint probe_start;
  longint probe_end;

  // statistics
  longint flits_out[NumTxChannels];
  longint flits_in[NumRxChannels];
  longint retry_seen;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic longint line_of(int index);
    return (longint'(index) << 3) | longint'(SliceId);
  endfunction

  function automatic bit tx_buffers_empty();
    return buf_snp.size() == 0 && buf_rsp0.size() == 0 && buf_rsp1.size() == 0 && buf_dat.size() == 0 &&
           buf_sn_req.size() == 0 && buf_sn_dat.size() == 0;
  endfunction

  function automatic void fail(string message);
    env.fail(message);
  endfunction

  // outbound flits: count the credit, tell the model, queue for the agent
  function automatic void take_tx(int channel);
    held[channel]--;
    flits_out[channel]++;
    last_activity = cycle;
    if (held[channel] < 0) begin
      fail($sformatf("slice sent on outbound channel %0d without a credit", channel));
      held[channel] = 0;
    end
  endfunction

  function automatic void sample_outputs();
    bit rn_up = rn_link_up_out && rn_link_up_in;
    bit sn_up = sn_link_up_out && sn_link_up_in;
    // the memory port first: a ReadReceipt or Comp may leave in the cycle its memory access does
`ifdef RHN_AXI
    if (axi_in.arvalid && probe_armed && probe_end == 0) probe_end = cycle;
    if (env.axi.sample(axi_in)) last_activity = cycle;
    if (env.axi.read_issued) last_sn_read_txn = env.axi.last_read_id;
    check_txdat_return(rn_up);
`else
    if (sn_txreq_valid) begin
      take_tx(ChSnReq);
      if (!sn_up) fail("SN TXREQ flit while the link is down");
      rhn_dpi_sn_req(int'(sn_txreq_flit.tgt_id), int'(sn_txreq_flit.src_id), int'(sn_txreq_flit.txn_id),
                     int'(sn_txreq_flit.opcode), longint'(sn_txreq_flit.addr),
                     int'(sn_txreq_flit.exp_read_receipt), int'(sn_txreq_flit.return_nid),
                     int'(sn_txreq_flit.return_txn_id), int'(sn_txreq_flit.return_dbid),
                     resp_int(sn_txreq_flit.return_resp));
      if (sn_txreq_flit.return_nid == HomeNodeId || sn_txreq_flit.opcode inside {SnReqWriteNoSnpFull,
                                                                                 SnReqWriteNoSnpPtl}) begin
        if (sn_txreq_flit.exp_read_receipt || sn_txreq_flit.return_txn_id != 0 ||
            sn_txreq_flit.return_dbid != 0 || sn_txreq_flit.return_resp != '0)
          fail("home read or write with DMT return fields set");
      end
      if (probe_armed && probe_end == 0) probe_end = cycle;
      if (sn_txreq_flit.opcode inside {SnReqReadNoSnp, SnReqReadNoSnpSep}) last_sn_read_txn = int'(sn_txreq_flit.txn_id);
      if (trace_level >= 2)
        $display("tb @%0d: SN TXREQ %s txn %0d line %h return %0d", cycle, sn_txreq_flit.opcode.name(),
                 sn_txreq_flit.txn_id, sn_txreq_flit.addr, sn_txreq_flit.return_nid);
      buf_sn_req.push_back(sn_txreq_flit);
    end
    if (sn_txdat_valid) begin
      take_tx(ChSnDat);
      if (!sn_up) fail("SN TXDAT flit while the link is down");
      rhn_dpi_sn_dat(1, int'(sn_txdat_flit.tgt_id), int'(sn_txdat_flit.src_id), int'(sn_txdat_flit.txn_id),
                     int'(sn_txdat_flit.opcode), int'(sn_txdat_flit.resp_err), int'(sn_txdat_flit.data_id),
                     int'(sn_txdat_flit.be), sn_txdat_flit.data);
      buf_sn_dat.push_back(sn_txdat_flit);
    end
`endif
    if (txsnp_valid) begin
      take_tx(ChSnp);
      if (!rn_up) fail("TXSNP flit while the link is down");
      rhn_dpi_snp(int'(txsnp_flit.tgt_id), int'(txsnp_flit.src_id), int'(txsnp_flit.txn_id),
                  int'(txsnp_flit.fwd_nid), int'(txsnp_flit.fwd_txn_id), int'(txsnp_flit.opcode),
                  longint'(txsnp_flit.addr));
      if (!(txsnp_flit.opcode inside {SnpSharedFwd, SnpCleanFwd, SnpOnceFwd, SnpNotSharedDirtyFwd, SnpUniqueFwd}) &&
          (txsnp_flit.fwd_nid != 0 || txsnp_flit.fwd_txn_id != 0))
        fail("non-forwarding snoop with forward fields set");
      if (probe_armed && probe_end == 0) probe_end = cycle;
      if (trace_level >= 2)
        $display("tb @%0d: TXSNP %s to %0d txn %0d line %h", cycle, txsnp_flit.opcode.name(), txsnp_flit.tgt_id,
                 txsnp_flit.txn_id, txsnp_flit.addr);
      buf_snp.push_back(txsnp_flit);
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (txrsp_valid[lane]) begin
        rsp_flit_t flit = txrsp_flit[lane];
        take_tx(lane == 0 ? ChRsp0 : ChRsp1);
        if (!rn_up) fail("TXRSP flit while the link is down");
        rhn_dpi_rsp(1, lane, int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.opcode),
                    int'(flit.resp_err), resp_int(flit.resp), resp_int(flit.fwd_state), int'(flit.dbid),
                    int'(flit.p_crd_type));
        if (flit.fwd_state != '0) fail("TXRSP flit with fwd_state set");
        if (flit.opcode inside {RspReadReceipt, RspRetryAck, RspPCrdGrant} && flit.dbid != 0)
          fail($sformatf("%s with dbid %0d", flit.opcode.name(), flit.dbid));
        if (flit.opcode == RspPCrdGrant && flit.txn_id != 0) fail("PCrdGrant with txn_id set");
        if (flit.opcode == RspRetryAck) retry_seen++;
        if (trace_level >= 2)
          $display("tb @%0d: TXRSP%0d %s to %0d txn %0d dbid %0d resp %0d err %0d", cycle, lane, flit.opcode.name(),
                   flit.tgt_id, flit.txn_id, flit.dbid, flit.resp, flit.resp_err);
        if (lane == 0) buf_rsp0.push_back(flit);
        else buf_rsp1.push_back(flit);
      end
    end
    if (txdat_valid) begin
      take_tx(ChDat);
      if (!rn_up) fail("TXDAT flit while the link is down");
      rhn_dpi_dat(1, int'(txdat_flit.tgt_id), int'(txdat_flit.src_id), int'(txdat_flit.txn_id),
                  int'(txdat_flit.home_nid), int'(txdat_flit.opcode), int'(txdat_flit.resp_err),
                  resp_int(txdat_flit.resp), resp_int(txdat_flit.fwd_state), int'(txdat_flit.dbid),
                  int'(txdat_flit.data_id), int'(txdat_flit.be), txdat_flit.data);
      if (trace_level >= 2)
        $display("tb @%0d: TXDAT %s to %0d txn %0d dbid %0d beat %0d err %0d", cycle, txdat_flit.opcode.name(),
                 txdat_flit.tgt_id, txdat_flit.txn_id, txdat_flit.dbid, txdat_flit.data_id, txdat_flit.resp_err);
      buf_dat.push_back(txdat_flit);
    end
    if (rn_up) begin
      // credits past the first eight each mean that a request left the slice's buffer
      if (rxreq_crd) begin
        rx_credits[ChReq]++;
        if (rxreq_initial > 0) rxreq_initial--;
        else rhn_dpi_rxreq_popped(cycle);
      end
      if (rxrsp_crd) rx_credits[ChRxRsp]++;
      if (rxdat_crd) rx_credits[ChRxDat]++;
    end
    if (sn_up) begin
      if (sn_rxrsp_crd) rx_credits[ChSnRsp]++;
      if (sn_rxdat_crd) rx_credits[ChSnRxDat]++;
    end
    for (int i = 0; i < NumRxChannels; i++)
      if (rx_credits[i] > 8) fail($sformatf("slice gave more than 8 credits on inbound channel %0d", i));
  endfunction

  // the agents take flits out of the receive buffers at their own pace
  function automatic void consume();
    if (buf_snp.size() > 0 && env.rng.chance(consume_percent[ChSnp])) begin
      env.deliver_snp(buf_snp.pop_front());
      to_give[ChSnp]++;
    end
    if (buf_rsp0.size() > 0 && env.rng.chance(consume_percent[ChRsp0])) begin
      env.deliver_rsp(buf_rsp0.pop_front());
      to_give[ChRsp0]++;
    end
    if (buf_rsp1.size() > 0 && env.rng.chance(consume_percent[ChRsp1])) begin
      env.deliver_rsp(buf_rsp1.pop_front());
      to_give[ChRsp1]++;
    end
    if (buf_dat.size() > 0 && env.rng.chance(consume_percent[ChDat])) begin
      env.deliver_dat(buf_dat.pop_front());
      to_give[ChDat]++;
    end
    if (buf_sn_req.size() > 0 && env.rng.chance(consume_percent[ChSnReq])) begin
      env.sub.on_req(buf_sn_req.pop_front());
      to_give[ChSnReq]++;
    end
    if (buf_sn_dat.size() > 0 && env.rng.chance(consume_percent[ChSnDat])) begin
      env.sub.on_dat(buf_sn_dat.pop_front());
      to_give[ChSnDat]++;
    end
  endfunction

  // one testbench cycle
  always @(posedge clk) begin
    automatic bit rn_up;
    automatic bit sn_up;
    cycle = cycle + 1;
    env.cycle = cycle;
    rhn_dpi_tick(cycle, -1);
    rn_up = rn_link_up_out && rn_link_up_in;
    sn_up = sn_link_up_out && sn_link_up_in;

    // lane 1 holds a credit when more credits came back up to two cycles ago than flits have left up to now
    if (running) begin
      sample_outputs();
      lane1_credits_upto[2] = lane1_credits_upto[1];
      lane1_credits_upto[1] = lane1_credits_upto[0];
      if (rn_up && txrsp_crd[1]) lane1_credits_upto[0]++;
      if (rn_up && txrsp_valid[1]) lane1_flits_upto++;
      rhn_dpi_tick(cycle, int'(lane1_credits_upto[2] > lane1_flits_upto));
    end

    // link state changes discard credits on both sides
    if (rn_up && !rn_up_q) begin
      rxreq_initial = 8;
      for (int i = ChSnp; i <= ChDat; i++) begin
        held[i] = 0;
        to_give[i] = depth[i];
      end
    end
    if (!rn_up) begin
      for (int i = ChSnp; i <= ChDat; i++) begin
        held[i] = 0;
        to_give[i] = 0;
      end
      lane1_credits_upto = '{default: 0};
      lane1_flits_upto = 0;
      rx_credits[ChReq] = 0;
      rx_credits[ChRxRsp] = 0;
      rx_credits[ChRxDat] = 0;
    end
    if (sn_up && !sn_up_q) begin
      for (int i = ChSnReq; i <= ChSnDat; i++) begin
        held[i] = 0;
        to_give[i] = depth[i];
      end
    end
    if (!sn_up) begin
      for (int i = ChSnReq; i <= ChSnDat; i++) begin
        held[i] = 0;
        to_give[i] = 0;
      end
      rx_credits[ChSnRsp] = 0;
      rx_credits[ChSnRxDat] = 0;
    end
    rn_up_q = rn_up;
    sn_up_q = sn_up;

    if (running) begin
      consume();
      env.step_direct();
      env.sub.step();
`ifdef RHN_AXI
      env.axi.drive(axi_in);
`endif
      if (traffic_on)
        for (int i = 0; i < NumRequesters; i++) env.requester[i].random_step(issue_percent);
    end

`ifdef RHN_AXI
    // While the testbench pauses the memory holds its outputs, so a valid waiting for its ready stays up until
    // the memory is reset with the slice.
    if (running) axi_out <= env.axi.out;
    else if (!rst_n) axi_out <= '0;
`endif

    // credits toward the slice
    txsnp_crd <= 1'b0;
    txrsp_crd <= 2'b00;
    txdat_crd <= 1'b0;
    sn_txreq_crd <= 1'b0;
    sn_txdat_crd <= 1'b0;
    for (int i = 0; i < NumTxChannels; i++) begin
      automatic bit up = i >= ChSnReq ? sn_up : rn_up;
      if (up && to_give[i] > 0 && held[i] < depth[i] && env.rng.chance(credit_percent[i])) begin
        to_give[i]--;
        held[i]++;
        case (i)
          ChSnp: txsnp_crd <= 1'b1;
          ChRsp0: txrsp_crd[0] <= 1'b1;
          ChRsp1: txrsp_crd[1] <= 1'b1;
          ChDat: txdat_crd <= 1'b1;
          ChSnReq: sn_txreq_crd <= 1'b1;
          default: sn_txdat_crd <= 1'b1;
        endcase
      end
    end

    // flits toward the slice
    if (!raw_req_active) rxreq_valid <= 1'b0;
    rxrsp_valid <= 1'b0;
    rxdat_valid <= 1'b0;
    sn_rxrsp_valid <= 1'b0;
    sn_rxdat_valid <= 1'b0;
    if (running && rn_up && !hold_requests && rx_credits[ChReq] > 0 && env.q_req.size() > 0 &&
        env.rng.chance(send_percent)) begin
      automatic req_flit_t flit = env.q_req.pop_front();
      rx_credits[ChReq]--;
      flits_in[ChReq]++;
      last_activity = cycle;
      rxreq_valid <= 1'b1;
      rxreq_flit <= flit;
      if (probe_armed && probe_start == 0) probe_start = cycle;
      if (int'(flit.src_id) < NumClusters &&
          env.requester[flit.src_id].release_open(longint'(flit.addr >> 6), int'(flit.txn_id)))
        fail($sformatf("cluster %0d sends %s txn %0d for line %h before its Evict or WriteBack of the line completed",
                       flit.src_id, flit.opcode.name(), flit.txn_id, flit.addr >> 6));
      if (trace_level >= 2)
        $display("tb @%0d: RXREQ %s from %0d txn %0d addr %h allow_retry %0d", cycle, flit.opcode.name(), flit.src_id,
                 flit.txn_id, flit.addr, flit.allow_retry);
      rhn_dpi_rxreq(int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.opcode),
                    longint'(flit.addr), int'(flit.order), int'(flit.allow_retry), int'(flit.p_crd_type),
                    int'(flit.exp_comp_ack));
    end
    if (running && rn_up && rx_credits[ChRxRsp] > 0 && env.inject_rsp.size() > 0) begin
      rx_credits[ChRxRsp]--;
      rxrsp_valid <= 1'b1;
      rxrsp_flit <= env.inject_rsp.pop_front();
    end else if (running && rn_up && rx_credits[ChRxRsp] > 0 && env.q_rsp.size() > 0 &&
                 env.rng.chance(send_percent)) begin
      automatic rsp_flit_t flit = env.q_rsp.pop_front();
      rx_credits[ChRxRsp]--;
      flits_in[ChRxRsp]++;
      last_activity = cycle;
      rxrsp_valid <= 1'b1;
      rxrsp_flit <= flit;
      if (trace_level >= 2)
        $display("tb @%0d: RXRSP %s from %0d txn %0d resp %0d fwd %0d", cycle, flit.opcode.name(), flit.src_id,
                 flit.txn_id, flit.resp, flit.fwd_state);
      rhn_dpi_rsp(0, 0, int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.opcode),
                  int'(flit.resp_err), resp_int(flit.resp), resp_int(flit.fwd_state), int'(flit.dbid),
                  int'(flit.p_crd_type));
      env.on_rsp_sent(flit);
    end
    if (running && rn_up && rx_credits[ChRxDat] > 0 && env.inject_dat.size() > 0) begin
      rx_credits[ChRxDat]--;
      rxdat_valid <= 1'b1;
      rxdat_flit <= env.inject_dat.pop_front();
    end else if (running && rn_up && rx_credits[ChRxDat] > 0 && env.q_dat.size() > 0 &&
                 env.rng.chance(send_percent)) begin
      automatic dat_flit_t flit = env.q_dat.pop_front();
      rx_credits[ChRxDat]--;
      flits_in[ChRxDat]++;
      last_activity = cycle;
      rxdat_valid <= 1'b1;
      rxdat_flit <= flit;
      if (trace_level >= 2)
        $display("tb @%0d: RXDAT %s from %0d txn %0d resp %0d beat %0d be %h", cycle, flit.opcode.name(), flit.src_id,
                 flit.txn_id, flit.resp, flit.data_id, flit.be);
      rhn_dpi_dat(0, int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.home_nid),
                  int'(flit.opcode), int'(flit.resp_err), resp_int(flit.resp), resp_int(flit.fwd_state),
                  int'(flit.dbid), int'(flit.data_id), int'(flit.be), flit.data);
      env.on_dat_sent(flit);
    end
    if (running && sn_up && rx_credits[ChSnRsp] > 0 && env.q_sn_rsp.size() > 0) begin
      automatic sn_rsp_flit_t flit = env.q_sn_rsp.pop_front();
      rx_credits[ChSnRsp]--;
      flits_in[ChSnRsp]++;
      last_activity = cycle;
      sn_rxrsp_valid <= 1'b1;
      sn_rxrsp_flit <= flit;
      rhn_dpi_sn_rsp(int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.opcode),
                     int'(flit.resp_err));
    end
    if (running && sn_up && rx_credits[ChSnRxDat] > 0 && env.q_sn_dat.size() > 0) begin
      automatic sn_dat_flit_t flit = env.q_sn_dat.pop_front();
      rx_credits[ChSnRxDat]--;
      flits_in[ChSnRxDat]++;
      last_activity = cycle;
      sn_rxdat_valid <= 1'b1;
      sn_rxdat_flit <= flit;
      rhn_dpi_sn_dat(0, int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.opcode),
                     int'(flit.resp_err), int'(flit.data_id), int'(flit.be), flit.data);
      if (record_sn_rxdat) begin
        sn_rxdat_sent.push_back(flit);
        sn_rxdat_sent_at.push_back(cycle);
      end
    end

    if (running && cycle - last_activity > watchdog_limit && !(env.idle() && tx_buffers_empty())) begin
      fail($sformatf("no flit moved for %0d cycles with work outstanding", watchdog_limit));
      finish_test();
    end
  end

  // APB

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    int waited = 0;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= addr;
    pwdata <= data;
    pstrb <= 4'hf;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 1000);
    if (!pready) fail($sformatf("APB write to 0x%03h never completed", addr));
    if (pslverr) fail($sformatf("APB write to 0x%03h answered with PSLVERR", addr));
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    int waited = 0;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 1000);
    if (!pready) fail($sformatf("APB read of 0x%03h never completed", addr));
    data = prdata;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // requests are held off the link around a configuration write until the slice's request buffer is
  // empty, so every request is decoded wholly before or wholly after the write
  task automatic hold_and_drain();
    int waited = 0;
    hold_requests = 1;
    wait_cycles(2);
    while (rx_credits[ChReq] < 8 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(3);
  endtask

  task automatic set_config(int unsigned dct, int unsigned dmt);
    hold_and_drain();
    apb_write(RegDctEn, dct);
    apb_write(RegDmtEn, dmt);
    if (AxiVariant) begin
      logic [31:0] value;
      apb_read(RegDmtEn, value);
      if (value != 0) fail($sformatf("RHN_DMT_EN reads 0x%08h on the axi variant", value));
    end
    csr_dct = dct;
    csr_dmt = dmt;
    rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), int'(csr_quiesce));
    wait_cycles(3);
    hold_requests = 0;
  endtask

  // reconfiguration writes, with requests held off the link as in set_config

  task automatic domain_exit(int cluster);
    hold_and_drain();
    apb_write(RegDomainExit, 32'h1 << cluster);
    rhn_dpi_domain_exit(cluster);
    wait_cycles(3);
    hold_requests = 0;
  endtask

  task automatic domain_join(int cluster);
    hold_and_drain();
    apb_write(RegDomainMember, 32'h1 << cluster);
    rhn_dpi_domain_join(cluster);
    wait_cycles(3);
    hold_requests = 0;
  endtask

  task automatic set_way_disable(int unsigned ways);
    hold_and_drain();
    apb_write(RegWayDisable, ways);
    csr_way_disable = ways;
    rhn_dpi_csr(int'(csr_dct), int'(csr_dmt), int'(csr_way_disable), int'(csr_quiesce));
    wait_cycles(3);
    hold_requests = 0;
  endtask

  // polls a status register until the given bits clear and returns the cycles taken
  task automatic wait_status_clear(logic [11:0] addr, logic [31:0] bits, int limit, output longint taken);
    logic [31:0] value;
    longint start = cycle;
    do begin
      apb_read(addr, value);
      if (cycle - start > limit) begin
        fail($sformatf("status 0x%03h bits 0x%08h still set after %0d cycles", addr, value & bits, limit));
        break;
      end
    end while ((value & bits) != 0);
    taken = cycle - start;
  endtask

  // test helpers

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_quiet(int limit = 200000);
    longint start = cycle;
    while (!(env.idle() && tx_buffers_empty() && rhn_dpi_live() == 0 && rhn_dpi_memory_pending() == 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("traffic did not drain within %0d cycles (%0d requests open, %0d model transactions live)",
                       limit, env.outstanding(), rhn_dpi_live()));
        finish_test();
      end
    end
    wait_cycles(4);
  endtask

  task automatic request(int node, req_op_e opcode, longint la, int order = 0, line_data_t wdata = '0,
                         byte_mask_t wbe = '0);
    int id_;
    longint start = cycle;
    // requester rule: nothing else for a line until its Evict or WriteBack of it has completed
    while ((node < NumClusters && env.requester[node].release_open(la, -1)) ||
           env.requester[node].outstanding >= env.requester[node].max_outstanding) begin
      @(posedge clk);
      if (cycle - start > 20000) break;
    end
    id_ = env.requester[node].issue(opcode, la, order, wdata, wbe);
    if (id_ < 0) fail($sformatf("requester %0d could not issue %s", node, opcode.name()));
  endtask

  task automatic request_wait(int node, req_op_e opcode, longint la, int order = 0, line_data_t wdata = '0,
                              byte_mask_t wbe = '0);
    longint start = cycle;
    request(node, opcode, la, order, wdata, wbe);
    while (env.requester[node].busy[la]) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("requester %0d: %s of line %h did not complete", node, opcode.name(), la));
        finish_test();
      end
    end
  endtask

  function automatic void expect_state(int node, longint la, int state);
    int got = env.requester[node].get_state(la);
    if (got != state) fail($sformatf("cluster %0d holds line %h in state %0d, expected %0d", node, la, got, state));
  endfunction

  // on axi every memory read returns through the home
  function automatic int memory_path(int path);
    if (AxiVariant && path == PathDirect) return PathHome;
    if (AxiVariant && path == PathSepDirect) return PathSepHome;
    return path;
  endfunction

  function automatic void expect_path(int path, int base, int count, string what);
    int now_count = rhn_dpi_path_count(path);
    if (now_count - base != count)
      fail($sformatf("%s: %0d transactions took path %0d, expected %0d", what, now_count - base, path, count));
  endfunction

  function automatic void store_random(int node, longint la);
    env.requester[node].store(la, env.rng.line(), env.requester[node].random_mask());
  endfunction

  // end of test

  task automatic finish_test();
    int model_errors;
    traffic_on = 0;
    void'(rhn_dpi_final_check());
    model_errors = rhn_dpi_errors();
    rhn_dpi_stats();
    $display("tb: %0d requests completed, mean requester latency %0d cycles, %0d RetryAcks, cycle %0d",
             env.completed, env.completed ? env.latency_sum / env.completed : 0, retry_seen, cycle);
    if (model_errors == 0 && env.errors == 0) $display("TEST %s SEED %0d PASSED", test_name, seed);
    else $display("TEST %s SEED %0d FAILED (model errors %0d, testbench errors %0d)", test_name, seed, model_errors,
                  env.errors);
    $finish;
  endtask

  // the error log must hold exactly the error a test injected, and is cleared after the check
  task automatic expect_error(int code, int node, int txn, int entry, string what, bit overflow = 0);
    logic [31:0] status;
    logic [31:0] info;
    wait_cycles(4);
    apb_read(RegErrStatus, status);
    apb_read(RegErrInfo, info);
    if (!status[0]) fail($sformatf("%s: no error logged", what));
    else if (int'(status[7:4]) != code) fail($sformatf("%s: error code %0d logged, expected %0d", what, status[7:4], code));
    else if (int'(info[6:0]) != node || (txn >= 0 && int'(info[15:8]) != txn) ||
             (entry >= 0 && int'(info[21:16]) != entry))
      fail($sformatf("%s: error info node %0d txn %0d entry %0d, expected %0d %0d %0d", what, info[6:0], info[15:8],
                     info[21:16], node, txn, entry));
    if (status[1] != overflow)
      fail($sformatf("%s: error log overflow bit %0d, expected %0d", what, status[1], overflow));
    if (irq_enabled && !irq) fail($sformatf("%s: irq_o low with the error interrupt enabled", what));
    apb_write(RegErrStatus, 32'h3);
    apb_read(RegErrStatus, status);
    if (status[0]) fail($sformatf("%s: error log did not clear", what));
    wait_cycles(2);
    if (irq) fail($sformatf("%s: irq_o still high after the log was cleared", what));
    errors_injected++;
  endtask

  task automatic check_no_error();
    logic [31:0] status;
    logic [31:0] info;
    if (irq) fail("irq_o is high at the end of the test");
    apb_read(RegErrStatus, status);
    if (status[0]) begin
      apb_read(RegErrInfo, info);
      fail($sformatf("error logged without injection: code %0d node %0d txn %0d entry %0d", status[7:4], info[6:0],
                     info[15:8], info[21:16]));
    end
  endtask

  // entries retire one a cycle, a few cycles after their last message, so idle is polled for the
  // specification's bound of NumEntries + 32 cycles
  task automatic check_idle_status();
    logic [31:0] status;
    longint start = cycle;
    do apb_read(RegStatus, status); while (!status[StatusIdle] && cycle - start < longint'(NumEntries) + 32);
    if (!status[StatusIdle]) fail($sformatf("RHN_STATUS reports busy (0x%08h) after the traffic drained", status));
  endtask

  `include "rhn_tb_tests_stress.svh"
  `include "rhn_tb_tests.svh"

  // reset and start

  initial begin
    int num;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TRACE=%d", trace_level)) trace_level = 0;
    env = new(int'(HomeNodeId), int'(SubordinateNodeId), int'(SliceId), seed);
    // runs with concurrent misses in one bank check victims when they are seen, not by prediction
    if (!$value$plusargs("EXACT_VICTIMS=%d", exact_victims))
      exact_victims = !(test_name inside {"random", "random_small", "victim_window", "throughput",
                                          "domain_exit_under_load", "reset", "exit_victim",
                                          "mru_loses_copy_to_back_invalidation", "victim_bi_with_waiting_request",
                                          "victim_token_deadlock", "writeback_snoop_crossing",
                                          "reset_link_credits", "random_few_lines", "victim_insert_same_cycle",
                                          "saturation_small_filter", "reset_mid_traffic", "throughput_saturation",
                                          "config_toggle_under_traffic", "victim_burst",
                                          "alloc_same_way_back_to_back", "retry_lane1_backpressure",
                                          "random_config", "axi_wdata_first"});
    rhn_dpi_init(int'(NumSets), int'(NumEntries), int'(HomeNodeId), int'(SliceId), int'(SubordinateNodeId),
                 int'(seed), exact_victims, trace_level, int'(AxiVariant));
    watchdog_limit = 20000;
    issue_percent = 5;
    send_percent = 100;
    for (int i = 0; i < NumTxChannels; i++) begin
      depth[i] = MaxHeld;
      consume_percent[i] = 100;
      credit_percent[i] = 100;
    end
    for (int i = 0; i < NumRxChannels; i++) rx_credits[i] = 0;
    cycle = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    rn_link_up_in = 1'b1;
    sn_link_up_in = 1'b1;
    rxreq_valid = 1'b0;
    rxreq_flit = '0;
    rxrsp_valid = 1'b0;
    rxrsp_flit = '0;
    rxdat_valid = 1'b0;
    rxdat_flit = '0;
    sn_rxrsp_valid = 1'b0;
    sn_rxrsp_flit = '0;
    sn_rxdat_valid = 1'b0;
    sn_rxdat_flit = '0;
    txsnp_crd = 1'b0;
    txrsp_crd = 2'b00;
    txdat_crd = 1'b0;
    sn_txreq_crd = 1'b0;
    sn_txdat_crd = 1'b0;
`ifdef RHN_AXI
    axi_out = '0;
    // the measured tests run without memory backpressure
    if (!$value$plusargs("AXI_BACKPRESSURE=%d", num))
      num = !(test_name inside {"throughput", "throughput_saturation", "domain_exit_under_load", "latency"});
    axi_backpressure = num != 0;
    // the test name and the seed pick the W-first mode, so one seed runs both modes across the suite
    if (!$value$plusargs("AXI_WDATA_FIRST=%d", num)) begin
      num = int'(seed);
      for (int i = 0; i < test_name.len(); i++) num += int'(test_name[i]);
    end
    axi_wdata_first = num[0];
    if (axi_backpressure) env.axi.random_backpressure();
    if (env.axi.wdata_first) $display("tb: AXI memory takes write data ahead of its address");
`endif
    csr_dct = ResetTransferEnable;
    csr_dmt = AxiVariant ? 0 : ResetTransferEnable;
    csr_way_disable = 0;
    csr_quiesce = 0;
    $display("tb: test %s seed %0d variant %s NumSets %0d NumEntries %0d", test_name, seed, AxiVariant ? "axi" : "dmt",
             NumSets, NumEntries);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    running = 1;
    last_activity = cycle;
    // the first request credit comes after the filter clear
    num = 0;
    while (rx_credits[ChReq] == 0) begin
      @(posedge clk);
      if (++num > 4 * int'(NumSets) + 200) begin
        fail("no RXREQ credit after reset");
        finish_test();
      end
    end
    run_test();
    wait_quiet();
    check_idle_status();
    check_no_error();
    finish_test();
  end

endmodule
