`include "rhn_assert.svh"

module rhn_ingress
  import rhn_pkg::*;
#(
    parameter int unsigned       NumEntries    = 64,
    parameter int unsigned       VictimReserve = 4,
    parameter int unsigned       WalkerPool    = 10,
    parameter int unsigned       RxDepth       = 8,
    parameter node_id_t          HomeNodeId    = 7'd32,
    parameter logic        [2:0] SliceId       = 3'd0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  rn_link_up_i,
    output logic                  rn_link_up_o,
    input  logic                  rxreq_valid_i,
    input  req_flit_t             rxreq_flit_i,
    output logic                  rxreq_crd_o,
    input  logic                  rxrsp_valid_i,
    input  rsp_flit_t             rxrsp_flit_i,
    output logic                  rxrsp_crd_o,
    input  logic                  rxdat_valid_i,
    input  dat_flit_t             rxdat_flit_i,
    output logic                  rxdat_crd_o,
    output logic                  txsnp_valid_o,
    output snp_flit_t             txsnp_flit_o,
    input  logic                  txsnp_crd_i,
    output logic            [1:0] txrsp_valid_o,
    output rsp_flit_t       [1:0] txrsp_flit_o,
    input  logic            [1:0] txrsp_crd_i,
    output logic                  txdat_valid_o,
    output dat_flit_t             txdat_flit_o,
    input  logic                  txdat_crd_i,
    input  logic                  sf_ready_i,
    input  requester_mask_t       cfg_dct_en_i,
    input  requester_mask_t       cfg_dmt_en_i,
    input  cluster_mask_t         cfg_member_i,
    input  way_mask_t             cfg_way_enable_i,
    input  logic                  cfg_quiesce_i,
    input  logic                  cfg_walk_active_i,
    output logic                  alloc_valid_o,
    output alloc_t                alloc_o,
    input  logic                  victim_valid_i,
    input  sf_victim_t            victim_i,
    output logic                  victim_avail_o,
    input  logic                  walk_bi_valid_i,
    input  sf_walk_hit_t          walk_bi_i,
    output logic                  walk_bi_ready_o,
    input  logic                  retire_valid_i,
    input  entry_id_t             retire_entry_i,
    output logic                  rsp_event_valid_o,
    output rsp_event_t            rsp_event_o,
    output logic                  dat_event_valid_o,
    output dat_event_t            dat_event_o,
    output data_t                 dat_data_o,
    input  logic                  snp_valid_i,
    input  snp_flit_t             snp_flit_i,
    output logic                  snp_ready_o,
    input  logic                  rsp_valid_i,
    input  rsp_flit_t             rsp_flit_i,
    output logic                  rsp_ready_o,
    input  logic                  dat_valid_i,
    input  dat_flit_t             dat_flit_i,
    output logic                  dat_ready_o,
    output entry_mask_t           live_o,
    output logic                  reservations_o,
    output logic                  tx_empty_o,
    output logic                  err_valid_o,
    output err_event_t            err_o
);

  localparam int unsigned CountWidth = $clog2(MaxEntries + 1);
  localparam int unsigned RspLaneCompletion = 0;
  localparam int unsigned RspLaneRetry = 1;
  localparam int unsigned RetryDepth = 4;
  localparam int unsigned RetryCountWidth = $clog2(RetryDepth + 1);

  // link up
  logic link_up_q;
  logic link_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= 1'b1;
    end
  end

  assign rn_link_up_o = link_up_q;
  assign link_up = link_up_q && rn_link_up_i;

  // receive channels
  logic req_valid;
  logic req_pop;
  logic rsp_in_valid;
  logic dat_in_valid;

  // the fabric routed these flits by tgt_id, the resend class follows from
  // src_id, and no TxnID of this home is carried in dbid or home_nid
  // verilator lint_off UNUSEDSIGNAL
  req_flit_t req_flit;
  rsp_flit_t rsp_in_flit;
  dat_flit_t dat_in_flit;
  // verilator lint_on UNUSEDSIGNAL

  rhn_credit_rx #(
      .T    (req_flit_t),
      .Depth(RxDepth)
  ) u_rxreq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up),
      .enable_i   (sf_ready_i),
      .valid_i    (rxreq_valid_i),
      .flit_i     (rxreq_flit_i),
      .crd_o      (rxreq_crd_o),
      .pop_valid_o(req_valid),
      .pop_data_o (req_flit),
      .pop_ready_i(req_pop)
  );

  rhn_credit_rx #(
      .T    (rsp_flit_t),
      .Depth(RxDepth)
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
      .Depth(RxDepth)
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

  // request decode
  logic req_cluster;
  logic req_known_source;
  logic req_allocating;
  logic req_member;
  requester_id_t req_requester;
  p_crd_type_e req_class;
  logic req_io;
  req_err_e decode_error;
  cfg_snap_t req_snap;

  assign req_cluster = is_cluster(req_flit.src_id);
  assign req_known_source = req_flit.src_id < node_id_t'(NumRequesters);
  assign req_requester = requester_id_t'(req_flit.src_id);
  assign req_class = req_cluster ? PCrdCluster : PCrdIo;
  assign req_io = !req_cluster;
  assign req_allocating = is_allocating_read(req_flit.opcode);
  assign req_member = cfg_member_i[cluster_id_t'(req_flit.src_id)];

  always_comb begin
    decode_error = ReqErrNone;
    if (req_flit.addr[SliceLsb+:SliceIdWidth] != SliceId) begin
      decode_error = ReqErrWrongSlice;
    end else if (!is_known_opcode(req_flit.opcode)) begin
      decode_error = ReqErrOpcode;
    end else if (req_allocating && !req_cluster) begin
      decode_error = ReqErrIoAllocating;
    end else if (req_allocating && !req_member) begin
      decode_error = ReqErrNonMember;
    end
  end

  assign req_snap = '{
          dct_en: req_known_source && cfg_dct_en_i[req_requester],
          dmt_en: req_known_source && cfg_dmt_en_i[req_requester],
          member: !req_cluster || req_member,
          way_enable: cfg_way_enable_i
      };

  // allocation and retry
  logic [CountWidth-1:0] reserve_free;
  logic [CountWidth-1:0] walker_free;
  logic [CountWidth-1:0] general_free;
  logic [CountWidth-1:0] reserved;
  logic [NumClasses-1:0] class_waiting;
  requester_mask_t holds_reservation;
  logic pick_valid;
  entry_id_t pick_entry;
  entry_mask_t live;

  logic grant_valid;
  requester_id_t grant_requester;
  p_crd_type_e grant_class;
  logic lane_ready;

  logic victim_take;
  logic walker_take;
  logic slot_free;
  logic req_resend;
  logic req_protocol_error;
  logic req_open;
  logic req_take_want;
  logic req_retry_want;
  logic req_take;
  logic req_retry;
  logic req_consume;
  logic req_logged;

  logic retry_push_ready;
  logic retry_head_valid;
  rsp_flit_t retry_flit;
  rsp_flit_t retry_head;
  logic retry_head_io;
  logic retry_send;
  logic [RetryCountWidth-1:0] retry_held_q[NumClasses];
  logic [NumClasses-1:0] class_blocked;

  assign victim_take = victim_valid_i;
  assign walk_bi_ready_o = cfg_walk_active_i && walker_free != '0 && !victim_valid_i;
  assign walker_take = walk_bi_valid_i && walk_bi_ready_o;
  assign slot_free = !victim_take && !walker_take;
  assign victim_avail_o = reserve_free > CountWidth'(victim_valid_i);

  assign req_resend = !req_flit.allow_retry;
  assign req_protocol_error = !req_known_source ||
                              (req_resend && !holds_reservation[req_requester]);
  assign req_open = !cfg_quiesce_i && !class_blocked[req_io] &&
                    general_free > reserved + CountWidth'(grant_valid);

  // a request that breaks the retry protocol can be neither retried nor held
  // without blocking the resends behind it, so it takes any free general entry,
  // even under quiesce, and is answered as an erroneous request
  always_comb begin
    req_take_want  = 1'b0;
    req_retry_want = 1'b0;
    if (req_protocol_error || req_resend) begin
      req_take_want = general_free != '0;
    end else if (req_open) begin
      req_take_want = 1'b1;
    end else begin
      req_retry_want = 1'b1;
    end
  end

  assign req_take = req_valid && slot_free && req_take_want;
  assign req_retry = req_valid && req_retry_want && retry_push_ready;
  assign req_pop = req_take || req_retry;
  assign req_consume = req_take && req_resend && !req_protocol_error;

  // RetryAck queue
  // A retried request leaves the receive buffer at once and its RetryAck waits here, so
  // decode never stalls behind a PCrdGrant. Queued RetryAcks go ahead of grants to keep
  // their latency within the queue depth. The owed counter and the class FIFO follow the
  // RetryAck when it is sent, and a queued retry blocks its class like a waiter.
  always_comb begin
    retry_flit = '0;
    retry_flit.tgt_id = req_flit.src_id;
    retry_flit.src_id = HomeNodeId;
    retry_flit.txn_id = req_flit.txn_id;
    retry_flit.opcode = RspRetryAck;
    retry_flit.p_crd_type = req_class;
  end

  rhn_fifo #(
      .T    (rsp_flit_t),
      .Depth(RetryDepth)
  ) u_retry_acks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_retry),
      .push_data_i (retry_flit),
      .push_ready_o(retry_push_ready),
      .pop_valid_o (retry_head_valid),
      .pop_data_o  (retry_head),
      .pop_ready_i (retry_send),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign retry_head_io = !is_cluster(retry_head.tgt_id);
  assign retry_send = retry_head_valid && lane_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumClasses; c++) begin
        retry_held_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        retry_held_q[c] <= retry_held_q[c]
                         + RetryCountWidth'(req_retry && 32'(req_io) == c)
                         - RetryCountWidth'(retry_send && 32'(retry_head_io) == c);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      class_blocked[c] = class_waiting[c] || retry_held_q[c] != '0;
    end
  end

  rhn_ingress_alloc #(
      .NumEntries   (NumEntries),
      .VictimReserve(VictimReserve),
      .WalkerPool   (WalkerPool)
  ) u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .walk_active_i (cfg_walk_active_i),
      .reserved_i    (reserved),
      .victim_take_i (victim_take),
      .walker_take_i (walker_take),
      .general_take_i(req_take),
      .retire_valid_i(retire_valid_i),
      .retire_entry_i(retire_entry_i),
      .pick_valid_o  (pick_valid),
      .pick_entry_o  (pick_entry),
      .reserve_free_o(reserve_free),
      .walker_free_o (walker_free),
      .general_free_o(general_free),
      .live_o        (live)
  );

  rhn_ingress_retry u_retry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .retry_valid_i      (retry_send),
      .retry_requester_i  (requester_id_t'(retry_head.tgt_id)),
      .consume_valid_i    (req_consume),
      .consume_requester_i(req_requester),
      .grant_enable_i     (lane_ready && !cfg_quiesce_i && !retry_head_valid),
      .general_free_i     (general_free),
      .waiting_o          (class_waiting),
      .reserved_mask_o    (holds_reservation),
      .reserved_o         (reserved),
      .grant_valid_o      (grant_valid),
      .grant_requester_o  (grant_requester),
      .grant_class_o      (grant_class)
  );

  // allocation stream
  always_comb begin
    alloc_o = '{
        entry: pick_entry,
        kind: AllocRequest,
        line: pa_to_line(req_flit.addr),
        opcode: req_flit.opcode,
        src_id: req_flit.src_id,
        txn_id: req_flit.txn_id,
        order: req_flit.order,
        exp_comp_ack: req_flit.exp_comp_ack,
        error: decode_error,
        snap: req_snap,
        bi_state: '0,
        bi_targets: '0
    };
    if (decode_error == ReqErrNone && req_protocol_error) begin
      alloc_o.error = ReqErrProtocol;
    end
    if (victim_take || walker_take) begin
      alloc_o.kind = victim_take ? AllocVictimBi : AllocWalkBi;
      alloc_o.opcode = ReqCleanInvalid;
      alloc_o.src_id = HomeNodeId;
      alloc_o.txn_id = txn_id_t'(pick_entry);
      alloc_o.order = OrderNone;
      alloc_o.exp_comp_ack = 1'b0;
      alloc_o.error = ReqErrNone;
      alloc_o.snap = '0;
    end
    if (victim_take) begin
      alloc_o.line = victim_i.line;
      alloc_o.bi_state = victim_i.state;
      alloc_o.bi_targets = victim_i.state.sharers;
      if (victim_i.state.owner_valid) begin
        alloc_o.bi_targets[victim_i.state.owner] = 1'b1;
      end
    end else if (walker_take) begin
      alloc_o.line = walk_bi_i.line;
      alloc_o.bi_state.sharers = walk_bi_i.targets;
      alloc_o.bi_targets = walk_bi_i.targets;
    end
  end

  assign alloc_valid_o = victim_take || walker_take || req_take;

  // retry lane
  logic lane_valid;
  rsp_flit_t lane_flit;

  always_comb begin
    lane_flit = retry_head;
    if (grant_valid) begin
      lane_flit = '0;
      lane_flit.src_id = HomeNodeId;
      lane_flit.tgt_id = node_id_t'(grant_requester);
      lane_flit.opcode = RspPCrdGrant;
      lane_flit.p_crd_type = grant_class;
    end
  end

  assign lane_valid = grant_valid || retry_send;

  // transmit channels
  rhn_credit_tx #(
      .T(snp_flit_t)
  ) u_txsnp (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .crd_i    (txsnp_crd_i),
      .valid_i  (snp_valid_i),
      .flit_i   (snp_flit_i),
      .ready_o  (snp_ready_o),
      .valid_o  (txsnp_valid_o),
      .flit_o   (txsnp_flit_o)
  );

  rhn_credit_tx #(
      .T(rsp_flit_t)
  ) u_txrsp_completion (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .crd_i    (txrsp_crd_i[RspLaneCompletion]),
      .valid_i  (rsp_valid_i),
      .flit_i   (rsp_flit_i),
      .ready_o  (rsp_ready_o),
      .valid_o  (txrsp_valid_o[RspLaneCompletion]),
      .flit_o   (txrsp_flit_o[RspLaneCompletion])
  );

  rhn_credit_tx #(
      .T(rsp_flit_t)
  ) u_txrsp_retry (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .crd_i    (txrsp_crd_i[RspLaneRetry]),
      .valid_i  (lane_valid),
      .flit_i   (lane_flit),
      .ready_o  (lane_ready),
      .valid_o  (txrsp_valid_o[RspLaneRetry]),
      .flit_o   (txrsp_flit_o[RspLaneRetry])
  );

  rhn_credit_tx #(
      .T(dat_flit_t)
  ) u_txdat (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .link_up_i(link_up),
      .crd_i    (txdat_crd_i),
      .valid_i  (dat_valid_i),
      .flit_i   (dat_flit_i),
      .ready_o  (dat_ready_o),
      .valid_o  (txdat_valid_o),
      .flit_o   (txdat_flit_o)
  );

  // response and data routing by TxnID
  entry_id_t rsp_entry;
  entry_id_t dat_entry;
  logic rsp_live;
  logic dat_live;
  logic rsp_drop;
  logic dat_drop;

  assign rsp_entry = entry_id_t'(rsp_in_flit.txn_id);
  assign dat_entry = entry_id_t'(dat_in_flit.txn_id);
  assign rsp_live = rsp_in_flit.txn_id < txn_id_t'(NumEntries) && live[rsp_entry];
  assign dat_live = dat_in_flit.txn_id < txn_id_t'(NumEntries) && live[dat_entry];
  assign rsp_drop = rsp_in_valid && !rsp_live;
  assign dat_drop = dat_in_valid && !dat_live;

  assign rsp_event_valid_o = rsp_in_valid && rsp_live;
  assign rsp_event_o = '{
          entry: rsp_entry,
          opcode: rsp_in_flit.opcode,
          src_id: rsp_in_flit.src_id,
          resp_err: rsp_in_flit.resp_err,
          resp: rsp_in_flit.resp,
          fwd_state: rsp_in_flit.fwd_state
      };

  assign dat_event_valid_o = dat_in_valid && dat_live;
  assign dat_event_o = '{
          entry: dat_entry,
          opcode: dat_in_flit.opcode,
          src_id: dat_in_flit.src_id,
          resp_err: dat_in_flit.resp_err,
          resp: dat_in_flit.resp,
          fwd_state: dat_in_flit.fwd_state,
          data_id: dat_in_flit.data_id,
          be: dat_in_flit.be
      };
  assign dat_data_o = dat_in_flit.data;

  // error log, one event a cycle; request errors first
  // a second error of the same cycle is sent one event later, so the error log
  // sees two events and sets its overflow bit
  logic err_valid_q;
  err_event_t err_q;
  logic extra_valid_q;
  err_event_t extra_q;
  logic err_new;
  logic err_multiple;
  err_event_t req_err;
  err_event_t rsp_err;
  err_event_t dat_err;
  err_event_t first_err;
  err_event_t second_err;

  assign req_logged = req_take && alloc_o.error != ReqErrNone;
  assign err_new = req_logged || rsp_drop || dat_drop;
  assign err_multiple = (req_logged && (rsp_drop || dat_drop)) || (rsp_drop && dat_drop);

  always_comb begin
    req_err = '{
        code: ErrNone,
        node: req_flit.src_id,
        txn_id: req_flit.txn_id,
        entry: pick_entry
    };
    unique case (alloc_o.error)
      ReqErrWrongSlice: req_err.code = ErrWrongSlice;
      ReqErrOpcode: req_err.code = ErrOpcode;
      ReqErrIoAllocating: req_err.code = ErrIoAllocating;
      ReqErrNonMember: req_err.code = ErrNonMember;
      ReqErrProtocol: req_err.code = ErrReqProtocol;
      default: req_err.code = ErrNone;
    endcase
  end

  assign rsp_err = '{
          code: ErrFreeEntryRsp,
          node: rsp_in_flit.src_id,
          txn_id: rsp_in_flit.txn_id,
          entry: rsp_entry
      };
  assign dat_err = '{
          code: ErrFreeEntryDat,
          node: dat_in_flit.src_id,
          txn_id: dat_in_flit.txn_id,
          entry: dat_entry
      };
  assign first_err = req_logged ? req_err : (rsp_drop ? rsp_err : dat_err);
  assign second_err = (req_logged && rsp_drop) ? rsp_err : dat_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q   <= 1'b0;
      err_q         <= '{code: ErrNone, node: '0, txn_id: '0, entry: '0};
      extra_valid_q <= 1'b0;
      extra_q       <= '{code: ErrNone, node: '0, txn_id: '0, entry: '0};
    end else begin
      err_valid_q <= err_new || extra_valid_q;
      if (err_new) begin
        err_q <= first_err;
      end else if (extra_valid_q) begin
        err_q <= extra_q;
      end
      extra_valid_q <= err_multiple || (extra_valid_q && err_new);
      if (err_multiple) begin
        extra_q <= second_err;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // status
  assign live_o = live;
  assign reservations_o = reserved != '0;
  // a request still in the receive buffer owes a RetryAck or an allocation
  assign tx_empty_o = !txsnp_valid_o && txrsp_valid_o == '0 && !txdat_valid_o && !req_valid &&
                      !retry_head_valid;

  // checks
  `RHN_ASSERT_ONEHOT0(one_alloc, {victim_take, walker_take, req_take})
  `RHN_ASSERT(alloc_has_entry, alloc_valid_o |-> pick_valid)
  `RHN_ASSERT(alloc_entry_free, alloc_valid_o |-> !live[alloc_o.entry])
  `RHN_ASSERT(alloc_in_range, alloc_valid_o |-> 32'(alloc_o.entry) < NumEntries)
  `RHN_ASSERT(victim_has_reserve, victim_valid_i |-> reserve_free != '0)
  `RHN_ASSERT(one_lane_flit, !(grant_valid && retry_send))
  `RHN_ASSERT(quiesce_no_grant, cfg_quiesce_i |-> !grant_valid)
  `RHN_ASSERT(quiesce_no_open_accept,
              cfg_quiesce_i && req_take |-> req_resend || req_protocol_error)
  `RHN_ASSERT(resend_never_retried, req_retry |-> !req_resend && req_known_source)
  `RHN_ASSERT(no_accept_past_waiting,
              req_take && !req_resend && !req_protocol_error |-> !class_blocked[req_io])
  `RHN_ASSERT(no_ready_in_reset_link, !link_up |-> !snp_ready_o && !rsp_ready_o && !dat_ready_o)
  `RHN_ASSERT_KNOWN(alloc_valid_known, alloc_valid_o)
  `RHN_ASSERT_KNOWN(req_pop_known, req_pop)
  `RHN_ASSERT_STABLE_HANDSHAKE(walk_bi_hold, walk_bi_valid_i, walk_bi_ready_o, walk_bi_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(snp_hold, snp_valid_i, snp_ready_o, snp_flit_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(rsp_hold, rsp_valid_i, rsp_ready_o, rsp_flit_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(dat_hold, dat_valid_i, dat_ready_o, dat_flit_i)

`ifdef RHN_ASSERTIONS_ON
  // link credits seen at the ports: a flit leaves only against a credit
  // returned earlier and arrives only against a credit given earlier, and both
  // sides discard their credits while the link is down
  localparam int unsigned NumTx = 4;
  localparam int unsigned NumRx = 3;
  localparam int unsigned TxMaxCredits = 15;
  localparam int unsigned CreditWidth = 5;

  logic [NumTx-1:0] tx_valid;
  logic [NumTx-1:0] tx_crd;
  logic [NumRx-1:0] rx_valid;
  logic [NumRx-1:0] rx_crd;
  logic [CreditWidth-1:0] tx_credits_q[NumTx];
  logic [CreditWidth-1:0] rx_credits_q[NumRx];

  assign tx_valid = {txdat_valid_o, txrsp_valid_o, txsnp_valid_o};
  assign tx_crd   = {txdat_crd_i, txrsp_crd_i, txsnp_crd_i};
  assign rx_valid = {rxdat_valid_i, rxrsp_valid_i, rxreq_valid_i};
  assign rx_crd   = {rxdat_crd_o, rxrsp_crd_o, rxreq_crd_o};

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
    `RHN_ASSERT(tx_send_with_credit, tx_valid[c] |-> tx_credits_q[c] != '0)
    `RHN_ASSERT(tx_credit_bound, tx_credits_q[c] <= CreditWidth'(TxMaxCredits))
  end

  for (genvar c = 0; c < NumRx; c++) begin : gen_rx_credit_check
    `RHN_ASSERT(rx_flit_with_credit, rx_valid[c] && link_up |-> rx_credits_q[c] != '0)
    `RHN_ASSERT(rx_credit_bound, rx_credits_q[c] <= CreditWidth'(RxDepth))
  end

  `RHN_ASSERT(rxreq_credit_after_clear, rxreq_crd_o |-> sf_ready_i)

  // the receive buffers register their credit pulses, so one may follow the link going down
  logic link_was_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_was_up_q <= 1'b0;
    end else begin
      link_was_up_q <= link_up;
    end
  end

  `RHN_ASSERT(no_credit_link_down, !link_up && !link_was_up_q |-> rx_crd == '0)

  // RetryAck bound
  // Each queued RetryAck counts the other lane 1 flits sent since it was queued and the
  // cycles in which lane 1 could send but took another flit. The queue holds at most three
  // RetryAcks ahead of it, and no grant is sent while the queue is not empty.
  localparam int unsigned RetryAhead = RetryDepth - 1;
  localparam int unsigned RetrySlotWidth = $clog2(RetryDepth);

  logic lane_send;
  logic [RetrySlotWidth-1:0] retry_wr_q;
  logic [RetrySlotWidth-1:0] retry_rd_q;
  logic [2:0] retry_passed_q[RetryDepth];
  logic [2:0] retry_ready_q[RetryDepth];
  logic [RetryDepth-1:0] retry_queued_q;

  assign lane_send = lane_valid && lane_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_wr_q <= '0;
      retry_rd_q <= '0;
      retry_queued_q <= '0;
      for (int i = 0; i < RetryDepth; i++) begin
        retry_passed_q[i] <= '0;
        retry_ready_q[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < RetryDepth; i++) begin
        if (retry_queued_q[i] && !(retry_send && retry_rd_q == RetrySlotWidth'(i))) begin
          retry_passed_q[i] <= retry_passed_q[i] + 3'(lane_send);
          retry_ready_q[i]  <= retry_ready_q[i] + 3'(lane_ready);
        end
      end
      if (retry_send) begin
        retry_queued_q[retry_rd_q] <= 1'b0;
        retry_rd_q <= retry_rd_q + 1'b1;
      end
      if (req_retry) begin
        retry_queued_q[retry_wr_q] <= 1'b1;
        retry_passed_q[retry_wr_q] <= 3'(lane_send);
        retry_ready_q[retry_wr_q] <= '0;
        retry_wr_q <= retry_wr_q + 1'b1;
      end
    end
  end

  `RHN_ASSERT(retry_ack_in_order, retry_send |-> retry_queued_q[retry_rd_q])
  `RHN_ASSERT(retry_ack_passed, retry_send |-> 32'(retry_passed_q[retry_rd_q]) <= RetryAhead)
  `RHN_ASSERT(retry_ack_latency, retry_send |-> 32'(retry_ready_q[retry_rd_q]) <= RetryAhead)
  `RHN_ASSERT(retry_ack_first, retry_head_valid |-> !grant_valid)
`endif

endmodule
