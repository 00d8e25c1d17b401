`include "rhn_assert.svh"

module rhn_mem_dmt
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter node_id_t HomeNodeId = 7'd32,
    parameter node_id_t SubordinateNodeId = 7'd40,
    parameter int unsigned WriteSlots = 32,
    parameter logic [SliceIdWidth-1:0] SliceId = 3'd0
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic read_valid_i,
    input mem_read_job_t read_i,
    output logic read_ready_o,
    input logic write_valid_i,
    input mem_write_job_t write_i,
    output logic write_ready_o,
    output logic data_valid_o,
    output mem_event_t data_o,
    output logic receipt_valid_o,
    output mem_event_t receipt_o,
    output logic accept_valid_o,
    output mem_event_t accept_o,
    output logic write_sent_valid_o,
    output mem_event_t write_sent_o,
    output logic dbuf_valid_o,
    output dbuf_beat_t dbuf_beat_o,
    output data_t dbuf_data_o,
    input logic dbuf_ready_i,
    output logic wr_req_valid_o,
    output dbuf_beat_t wr_req_o,
    input logic wr_req_ready_i,
    input logic wr_valid_i,
    input data_t wr_data_i,
    input be_t wr_be_i,
    output logic wr_ready_o,
    output logic err_valid_o,
    output err_event_t err_o,
    output logic idle_o,
    input logic sn_link_up_i,
    output logic sn_link_up_o,
    output logic sn_txreq_valid_o,
    output sn_req_flit_t sn_txreq_flit_o,
    input logic sn_txreq_crd_i,
    output logic sn_txdat_valid_o,
    output sn_dat_flit_t sn_txdat_flit_o,
    input logic sn_txdat_crd_i,
    input logic sn_rxrsp_valid_i,
    input sn_rsp_flit_t sn_rxrsp_flit_i,
    output logic sn_rxrsp_crd_o,
    input logic sn_rxdat_valid_i,
    input sn_dat_flit_t sn_rxdat_flit_i,
    output logic sn_rxdat_crd_o
);

  localparam int unsigned TableSize = NumEntries + WriteSlots;
  localparam int unsigned IndexWidth = $clog2(TableSize);
  localparam int unsigned SlotWidth = (WriteSlots > 1) ? $clog2(WriteSlots) : 1;
  localparam int unsigned RxDepth = 8;
  localparam int unsigned TxCredits = 15;
  localparam int unsigned FetchDepth = 4;
  localparam int unsigned WriteTxnBase = 128;
  localparam beat_id_t LastBeat = beat_id_t'(BeatsPerLine - 1);

  localparam int unsigned EntryIndexWidth = $clog2(NumEntries);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [EntryIndexWidth-1:0] entry_index_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BeatsPerLine-1:0] beat_mask_t;

  typedef struct packed {
    mem_read_kind_e kind;
    node_id_t return_nid;
    txn_id_t return_txn_id;
    resp_t return_resp;
  } read_info_t;

  // entries at or above NumEntries never reach the port, so the upper bits can be dropped
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_index_t entry_index(entry_id_t entry);
    return entry_index_t'(entry);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic line_addr_t line_address(line_t line);
    return {line, SliceId};
  endfunction

  function automatic sn_req_flit_t read_flit(entry_id_t entry, line_t line, read_info_t info);
    sn_req_flit_t flit;
    logic direct;
    direct = info.kind != MemReadHome;
    flit.tgt_id = SubordinateNodeId;
    flit.src_id = HomeNodeId;
    flit.txn_id = txn_id_t'(entry);
    flit.opcode = (info.kind == MemReadDirectSep) ? SnReqReadNoSnpSep : SnReqReadNoSnp;
    flit.addr = line_address(line);
    flit.exp_read_receipt = direct;
    flit.return_nid = direct ? info.return_nid : HomeNodeId;
    flit.return_txn_id = direct ? info.return_txn_id : '0;
    flit.return_dbid = direct ? txn_id_t'(entry) : '0;
    flit.return_resp = direct ? info.return_resp : RespI;
    return flit;
  endfunction

  function automatic sn_req_flit_t write_flit(slot_t slot, line_t line, logic partial);
    sn_req_flit_t flit;
    flit.tgt_id = SubordinateNodeId;
    flit.src_id = HomeNodeId;
    flit.txn_id = txn_id_t'(WriteTxnBase + 32'(slot));
    flit.opcode = partial ? SnReqWriteNoSnpPtl : SnReqWriteNoSnpFull;
    flit.addr = line_address(line);
    flit.exp_read_receipt = 1'b0;
    flit.return_nid = '0;
    flit.return_txn_id = '0;
    flit.return_dbid = '0;
    flit.return_resp = RespI;
    return flit;
  endfunction

  // EXOK counts as OK on every subordinate input
  function automatic logic is_error(resp_err_e resp_err);
    return resp_err inside {RespErrDerr, RespErrNderr};
  endfunction

  function automatic resp_err_e input_error(resp_err_e resp_err);
    return is_error(resp_err) ? resp_err : RespErrOk;
  endfunction

  function automatic resp_err_e line_error(resp_err_e first, resp_err_e second);
    return is_error(first) ? first : input_error(second);
  endfunction

  // link state
  logic link_up_q;
  logic link_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= 1'b1;
    end
  end

  assign sn_link_up_o = link_up_q;
  assign link_up = link_up_q && sn_link_up_i;

  // job intake, one a cycle
  logic prefer_write_q;
  logic slot_valid;
  slot_t free_slot;
  logic write_can;
  logic take_write;
  logic take_read;
  logic new_valid;
  logic new_issue;
  logic new_held;
  logic new_stays;
  logic new_ordered;
  line_t new_line;
  read_info_t new_info;

  assign write_can = write_valid_i && slot_valid;
  assign take_write = write_can && (!read_valid_i || prefer_write_q);
  assign take_read = read_valid_i && !take_write;
  assign read_ready_o = !(write_can && prefer_write_q);
  assign write_ready_o = slot_valid && (!read_valid_i || prefer_write_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
    end else if (read_valid_i && write_can) begin
      prefer_write_q <= !prefer_write_q;
    end
  end

  assign new_valid = take_read || take_write;
  assign new_ordered = take_read && read_i.ordered && (32'(read_i.return_nid) < NumRequesters);
  assign new_line = take_write ? write_i.line : read_i.line;
  assign new_stays = take_write || (read_i.kind != MemReadHome);
  assign new_info = '{
          kind: read_i.kind,
          return_nid: read_i.return_nid,
          return_txn_id: read_i.return_txn_id,
          return_resp: read_i.return_resp
      };

  // ordering table
  logic txreq_ready;
  logic pick_valid;
  index_t pick_index;
  line_t pick_line;
  logic release_valid;
  index_t release_index;
  logic [TableSize-1:0] table_busy;
  logic [TableSize-1:0] table_outstanding;
  logic order_idle;

  rhn_mem_order #(
      .NumEntries(NumEntries),
      .WriteSlots(WriteSlots)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .new_valid_i(new_valid),
      .new_write_i(take_write),
      .new_entry_i(read_i.entry),
      .new_line_i(new_line),
      .new_stays_i(new_stays),
      .new_ordered_i(new_ordered),
      .new_requester_i(requester_id_t'(read_i.return_nid)),
      .new_issue_o(new_issue),
      .new_held_o(new_held),
      .slot_valid_o(slot_valid),
      .slot_o(free_slot),
      .issue_ready_i(txreq_ready),
      .pick_valid_o(pick_valid),
      .pick_o(pick_index),
      .pick_line_o(pick_line),
      .release_valid_i(release_valid),
      .release_i(release_index),
      .busy_o(table_busy),
      .outstanding_o(table_outstanding),
      .idle_o(order_idle)
  );

  // held job fields
  read_info_t read_info_q[NumEntries];
  entry_id_t write_entry_q[WriteSlots];
  logic [WriteSlots-1:0] write_partial_q;

  always_ff @(posedge clk_i) begin
    if (take_read) begin
      read_info_q[entry_index(read_i.entry)] <= new_info;
    end
    if (take_write) begin
      write_entry_q[free_slot]   <= write_i.entry;
      write_partial_q[free_slot] <= write_i.partial;
    end
  end

  // request issue
  logic pick_write;
  entry_id_t pick_entry;
  slot_t pick_slot;
  sn_req_flit_t pick_flit;
  sn_req_flit_t new_flit;
  logic txreq_valid;
  sn_req_flit_t txreq_flit;
  logic issue_read;
  logic issue_write;
  entry_id_t issue_entry;
  slot_t issue_slot;
  mem_read_kind_e issue_kind;

  assign pick_write = 32'(pick_index) >= NumEntries;
  assign pick_entry = entry_id_t'(pick_index);
  assign pick_slot  = slot_t'(32'(pick_index) - NumEntries);

  always_comb begin
    if (pick_write) begin
      pick_flit = write_flit(pick_slot, pick_line, write_partial_q[pick_slot]);
    end else begin
      pick_flit = read_flit(pick_entry, pick_line, read_info_q[entry_index(pick_entry)]);
    end
    if (take_write) begin
      new_flit = write_flit(free_slot, write_i.line, write_i.partial);
    end else begin
      new_flit = read_flit(read_i.entry, read_i.line, new_info);
    end
  end

  // the picked access goes first, a new one only when nothing is picked
  assign txreq_valid = pick_valid || new_issue;
  assign txreq_flit  = pick_valid ? pick_flit : new_flit;

  assign issue_read  = pick_valid ? (txreq_ready && !pick_write) : (new_issue && take_read);
  assign issue_write = pick_valid ? (txreq_ready && pick_write) : (new_issue && take_write);
  assign issue_entry = pick_valid ? pick_entry : read_i.entry;
  assign issue_slot  = pick_valid ? pick_slot : free_slot;
  assign issue_kind  = pick_valid ? read_info_q[entry_index(pick_entry)].kind : read_i.kind;

  rhn_credit_tx #(
      .T(sn_req_flit_t),
      .MaxCredits(TxCredits)
  ) u_txreq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_up_i(link_up),
      .crd_i(sn_txreq_crd_i),
      .valid_i(txreq_valid),
      .flit_i(txreq_flit),
      .ready_o(txreq_ready),
      .valid_o(sn_txreq_valid_o),
      .flit_o(sn_txreq_flit_o)
  );

  // inbound responses and data
  logic rsp_valid;
  sn_rsp_flit_t rsp;
  logic dat_valid;
  // read data is always a whole line, so its byte enables are not looked at
  // verilator lint_off UNUSEDSIGNAL
  sn_dat_flit_t dat;
  // verilator lint_on UNUSEDSIGNAL
  logic dat_pop;

  rhn_credit_rx #(
      .T(sn_rsp_flit_t),
      .Depth(RxDepth)
  ) u_rxrsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_up_i(link_up),
      .enable_i(1'b1),
      .valid_i(sn_rxrsp_valid_i),
      .flit_i(sn_rxrsp_flit_i),
      .crd_o(sn_rxrsp_crd_o),
      .pop_valid_o(rsp_valid),
      .pop_data_o(rsp),
      .pop_ready_i(1'b1)
  );

  rhn_credit_rx #(
      .T(sn_dat_flit_t),
      .Depth(RxDepth)
  ) u_rxdat (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_up_i(link_up),
      .enable_i(1'b1),
      .valid_i(sn_rxdat_valid_i),
      .flit_i(sn_rxdat_flit_i),
      .crd_o(sn_rxdat_crd_o),
      .pop_valid_o(dat_valid),
      .pop_data_o(dat),
      .pop_ready_i(dat_pop)
  );

  // response decode
  logic [WriteSlots-1:0] data_sent_q;
  logic rsp_to_write;
  entry_id_t rsp_entry;
  slot_t rsp_slot;
  logic receipt_ok;
  logic comp_ok;
  entry_id_t rsp_owner;

  assign rsp_to_write = 32'(rsp.txn_id) >= WriteTxnBase;
  assign rsp_entry = entry_id_t'(rsp.txn_id);
  assign rsp_slot = slot_t'(32'(rsp.txn_id) - WriteTxnBase);
  assign receipt_ok = (rsp.opcode == SnRspReadReceipt) && (32'(rsp.txn_id) < NumEntries)
                      && table_outstanding[index_t'(rsp_entry)];
  assign comp_ok = (rsp.opcode == SnRspComp) && rsp_to_write
                   && (32'(rsp.txn_id) < WriteTxnBase + WriteSlots)
                   && table_outstanding[NumEntries+32'(rsp_slot)] && data_sent_q[rsp_slot];
  assign rsp_owner = (rsp_to_write && comp_ok) ? write_entry_q[rsp_slot] : rsp_entry;

  assign release_valid = rsp_valid && (receipt_ok || comp_ok);
  assign release_index = comp_ok ? index_t'(NumEntries + 32'(rsp_slot)) : index_t'(rsp_entry);

  // home read data
  logic [NumEntries-1:0] home_pending_q;
  beat_mask_t beat_seen_q[NumEntries];
  resp_err_e beat_err_q[NumEntries];
  entry_id_t dat_entry;
  logic dat_ok;
  logic dat_take;
  logic dat_last;
  logic err_dat_free;

  assign dat_entry = entry_id_t'(dat.txn_id);
  assign dat_ok = (dat.opcode == SnDatCompData) && (32'(dat.txn_id) < NumEntries)
                  && home_pending_q[entry_index(
      dat_entry
  )] && !beat_seen_q[entry_index(
      dat_entry
  )][dat.data_id];
  assign dat_last = (beat_seen_q[entry_index(dat_entry)] | (beat_mask_t'(1) << dat.data_id)) == '1;

  assign dbuf_valid_o = dat_valid && dat_ok && err_dat_free;
  assign dbuf_beat_o = '{entry: dat_entry, beat: dat.data_id};
  assign dbuf_data_o = dat.data;
  assign dat_take = dbuf_valid_o && dbuf_ready_i;
  assign dat_pop = dat_ok ? dat_take : (dat_valid && err_dat_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_pending_q <= '0;
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        beat_seen_q[entry] <= '0;
      end
    end else begin
      if (issue_read && (issue_kind == MemReadHome)) begin
        home_pending_q[entry_index(issue_entry)] <= 1'b1;
        beat_seen_q[entry_index(issue_entry)] <= '0;
      end
      if (dat_take) begin
        if (dat_last) begin
          home_pending_q[entry_index(dat_entry)] <= 1'b0;
          beat_seen_q[entry_index(dat_entry)] <= '0;
        end else begin
          beat_seen_q[entry_index(dat_entry)][dat.data_id] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_take && !dat_last) begin
      beat_err_q[entry_index(dat_entry)] <= dat.resp_err;
    end
  end

  // write data
  slot_t fetch_slot;
  logic tag_valid;
  slot_t tag_slot;
  beat_id_t tag_beat;
  logic wdata_idle;
  logic send_data;
  logic send_last;
  logic txdat_ready;
  sn_dat_flit_t txdat_flit;

  rhn_mem_wdata #(
      .WriteSlots(WriteSlots),
      .FetchDepth(FetchDepth)
  ) u_wdata (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (issue_write),
      .push_slot_i   (issue_slot),
      // verilator lint_off PINCONNECTEMPTY
      // never full: one entry per write slot, asserted inside
      .push_ready_o  (),
      // verilator lint_on PINCONNECTEMPTY
      .fetch_slot_o  (fetch_slot),
      .fetch_entry_i (write_entry_q[fetch_slot]),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_o      (wr_req_o),
      .wr_req_ready_i(wr_req_ready_i),
      .tag_valid_o   (tag_valid),
      .tag_slot_o    (tag_slot),
      .tag_beat_o    (tag_beat),
      .tag_pop_i     (send_data),
      .idle_o        (wdata_idle)
  );

  assign wr_ready_o = txdat_ready;
  assign send_data = wr_valid_i && txdat_ready;
  assign send_last = send_data && (tag_beat == LastBeat);
  assign txdat_flit = '{
          tgt_id: SubordinateNodeId,
          src_id: HomeNodeId,
          txn_id: txn_id_t'(WriteTxnBase + 32'(tag_slot)),
          opcode: SnDatWriteData,
          resp_err: RespErrOk,
          data_id: tag_beat,
          be: wr_be_i,
          data: wr_data_i
      };

  rhn_credit_tx #(
      .T(sn_dat_flit_t),
      .MaxCredits(TxCredits)
  ) u_txdat (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_up_i(link_up),
      .crd_i(sn_txdat_crd_i),
      .valid_i(wr_valid_i),
      .flit_i(txdat_flit),
      .ready_o(txdat_ready),
      .valid_o(sn_txdat_valid_o),
      .flit_o(sn_txdat_flit_o)
  );

  // a slot frees only at its completion, which must follow its last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_sent_q <= '0;
    end else begin
      if (take_write) begin
        data_sent_q[free_slot] <= 1'b0;
      end
      if (send_last) begin
        data_sent_q[tag_slot] <= 1'b1;
      end
    end
  end

  // events
  logic data_valid_q;
  mem_event_t data_q;
  logic receipt_valid_q;
  mem_event_t receipt_q;
  logic accept_valid_q;
  mem_event_t accept_q;
  logic write_sent_valid_q;
  mem_event_t write_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_q <= '0;
      receipt_valid_q <= 1'b0;
      receipt_q <= '0;
      accept_valid_q <= 1'b0;
      accept_q <= '0;
      write_sent_valid_q <= 1'b0;
      write_sent_q <= '0;
    end else begin
      data_valid_q <= dat_take && dat_last;
      if (dat_take && dat_last) begin
        data_q <= '{
            entry: dat_entry,
            resp_err: line_error(beat_err_q[entry_index(dat_entry)], dat.resp_err)
        };
      end
      receipt_valid_q <= rsp_valid && receipt_ok;
      if (rsp_valid && receipt_ok) begin
        receipt_q <= '{entry: rsp_entry, resp_err: input_error(rsp.resp_err)};
      end
      accept_valid_q <= issue_read;
      if (issue_read) begin
        accept_q <= '{entry: issue_entry, resp_err: RespErrOk};
      end
      write_sent_valid_q <= send_last;
      if (send_last) begin
        write_sent_q <= '{entry: write_entry_q[tag_slot], resp_err: RespErrOk};
      end
    end
  end

  assign data_valid_o = data_valid_q;
  assign data_o = data_q;
  assign receipt_valid_o = receipt_valid_q;
  assign receipt_o = receipt_q;
  assign accept_valid_o = accept_valid_q;
  assign accept_o = accept_q;
  assign write_sent_valid_o = write_sent_valid_q;
  assign write_sent_o = write_sent_q;

  // errors
  // Each inbound channel has its own error register. The response one always drains in the cycle
  // after it is set, so only the data channel ever waits for room.
  logic rsp_error;
  err_code_e rsp_error_code;
  logic dat_error;
  err_code_e dat_error_code;
  logic err_rsp_valid_q;
  err_event_t err_rsp_q;
  logic err_dat_valid_q;
  err_event_t err_dat_q;

  always_comb begin
    rsp_error = 1'b0;
    rsp_error_code = ErrUnexpectedRsp;
    if (rsp_valid) begin
      if (!receipt_ok && !comp_ok) begin
        rsp_error = 1'b1;
      end else if (is_error(rsp.resp_err)) begin
        rsp_error = 1'b1;
        rsp_error_code = comp_ok ? ErrMemWrite : ErrMemRead;
      end
    end
  end

  always_comb begin
    dat_error = 1'b0;
    dat_error_code = ErrUnexpectedDat;
    if (dat_valid && err_dat_free) begin
      if (!dat_ok) begin
        dat_error = 1'b1;
      end else if (dat_take && is_error(dat.resp_err)) begin
        dat_error = 1'b1;
        dat_error_code = ErrMemRead;
      end
    end
  end

  assign err_dat_free = !err_dat_valid_q || !err_rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_rsp_valid_q <= 1'b0;
      err_rsp_q <= '0;
      err_dat_valid_q <= 1'b0;
      err_dat_q <= '0;
    end else begin
      err_rsp_valid_q <= rsp_error;
      if (rsp_error) begin
        err_rsp_q <= '{
            code: rsp_error_code,
            node: (rsp_error_code == ErrUnexpectedRsp) ? rsp.src_id : SubordinateNodeId,
            txn_id: rsp.txn_id,
            entry: rsp_owner
        };
      end
      if (dat_error) begin
        err_dat_valid_q <= 1'b1;
        err_dat_q <= '{
            code: dat_error_code,
            node: (dat_error_code == ErrUnexpectedDat) ? dat.src_id : SubordinateNodeId,
            txn_id: dat.txn_id,
            entry: dat_entry
        };
      end else if (!err_rsp_valid_q) begin
        err_dat_valid_q <= 1'b0;
      end
    end
  end

  assign err_valid_o = err_rsp_valid_q || err_dat_valid_q;
  assign err_o = err_rsp_valid_q ? err_rsp_q : err_dat_q;

  assign idle_o = order_idle && (home_pending_q == '0) && wdata_idle
                  && !rsp_valid && !dat_valid && !sn_txreq_valid_o && !sn_txdat_valid_o
                  && !data_valid_q && !receipt_valid_q && !accept_valid_q && !write_sent_valid_q
                  && !err_valid_o;

  // checks
  `RHN_ASSERT_INIT(EntriesValid, NumEntries >= 2 && NumEntries <= MaxEntries)
  `RHN_ASSERT_INIT(WriteSlotsValid, WriteSlots >= 2 && WriteTxnBase + WriteSlots <= 2 ** TxnIdWidth)
  `RHN_ASSERT_KNOWN(ReadValidKnown, read_valid_i)
  `RHN_ASSERT_KNOWN(WriteValidKnown, write_valid_i)
  `RHN_ASSERT_KNOWN(DbufReadyKnown, dbuf_ready_i)
  `RHN_ASSERT_KNOWN(WrReqReadyKnown, wr_req_ready_i)
  `RHN_ASSERT_KNOWN(WrValidKnown, wr_valid_i)
  `RHN_ASSERT_KNOWN(RxRspValidKnown, sn_rxrsp_valid_i)
  `RHN_ASSERT_KNOWN(RxDatValidKnown, sn_rxdat_valid_i)

  `RHN_ASSERT_STABLE_HANDSHAKE(ReadHandshake, read_valid_i, read_ready_o, read_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(WriteHandshake, write_valid_i, write_ready_o, write_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(DbufHandshake, dbuf_valid_o, dbuf_ready_i, {dbuf_beat_o, dbuf_data_o
                               })
  `RHN_ASSERT_STABLE_HANDSHAKE(WrReqHandshake, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(WrHandshake, wr_valid_i, wr_ready_o, {wr_be_i, wr_data_i})
  `RHN_ASSERT_STABLE_HANDSHAKE(TxReqHandshake, txreq_valid, txreq_ready, txreq_flit)

  // no TxnID is reused while it is outstanding
  `RHN_ASSERT(ReadEntryInRange, read_valid_i |-> 32'(read_i.entry) < NumEntries)
  `RHN_ASSERT(ReadEntryFree,
              take_read |-> (!table_busy[index_t'(read_i.entry)] && !home_pending_q[entry_index(
              read_i.entry)]))
  `RHN_ASSERT(HomeReadNotPending,
              (issue_read && issue_kind == MemReadHome) |-> !home_pending_q[entry_index(issue_entry
              )])
  `RHN_ASSERT(OrderedFromRequester,
              (read_valid_i && read_i.ordered) |-> 32'(read_i.return_nid) < NumRequesters)

  // responses and data match an outstanding request
  `RHN_ASSERT(ReceiptForDirectRead, (rsp_valid && rsp.opcode == SnRspReadReceipt) |-> receipt_ok)
  `RHN_ASSERT(CompForIssuedWrite, (rsp_valid && rsp.opcode == SnRspComp) |-> comp_ok)
  `RHN_ASSERT(DataForHomeRead, dat_valid |-> dat_ok)
  `RHN_ASSERT(RspForHome, rsp_valid |-> rsp.tgt_id == HomeNodeId)
  `RHN_ASSERT(DatForHome, dat_valid |-> dat.tgt_id == HomeNodeId)

  // write data
  `RHN_ASSERT(WriteDataTagged, wr_valid_i |-> tag_valid)
  `RHN_ASSERT(FullWriteAllBytes,
              (wr_valid_i && tag_valid && !write_partial_q[tag_slot]) |-> wr_be_i == '1)
  `RHN_ASSERT(OneIssuePerCycle, !(issue_read && issue_write))
  `RHN_ASSERT(HeldNotIssued, new_held |-> !new_issue)

`ifdef RHN_ASSERTIONS_ON
  // credits as seen at the pins, counted independently of the link-layer modules
  localparam int unsigned CreditCountWidth = 6;

  typedef logic [CreditCountWidth-1:0] credit_count_t;

  credit_count_t txreq_credits_q;
  credit_count_t txdat_credits_q;
  credit_count_t rxrsp_given_q;
  credit_count_t rxdat_given_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txreq_credits_q <= '0;
      txdat_credits_q <= '0;
      rxrsp_given_q   <= '0;
      rxdat_given_q   <= '0;
    end else if (!link_up) begin
      txreq_credits_q <= '0;
      txdat_credits_q <= '0;
      rxrsp_given_q   <= '0;
      rxdat_given_q   <= '0;
    end else begin
      txreq_credits_q <= txreq_credits_q + credit_count_t'(sn_txreq_crd_i)
                         - credit_count_t'(sn_txreq_valid_o);
      txdat_credits_q <= txdat_credits_q + credit_count_t'(sn_txdat_crd_i)
                         - credit_count_t'(sn_txdat_valid_o);
      rxrsp_given_q <= rxrsp_given_q + credit_count_t'(sn_rxrsp_crd_o)
                       - credit_count_t'(sn_rxrsp_valid_i);
      rxdat_given_q <= rxdat_given_q + credit_count_t'(sn_rxdat_crd_o)
                       - credit_count_t'(sn_rxdat_valid_i);
    end
  end

  `RHN_ASSERT(TxReqNeedsCredit, (link_up && sn_txreq_valid_o) |-> txreq_credits_q != '0)
  `RHN_ASSERT(TxDatNeedsCredit, (link_up && sn_txdat_valid_o) |-> txdat_credits_q != '0)
  `RHN_ASSERT(TxReqCreditsBounded, 32'(txreq_credits_q) <= TxCredits)
  `RHN_ASSERT(TxDatCreditsBounded, 32'(txdat_credits_q) <= TxCredits)
  `RHN_ASSERT(RxRspHadCredit, (link_up && sn_rxrsp_valid_i) |-> rxrsp_given_q != '0)
  `RHN_ASSERT(RxDatHadCredit, (link_up && sn_rxdat_valid_i) |-> rxdat_given_q != '0)
  `RHN_ASSERT(RxRspCreditsBounded, 32'(rxrsp_given_q) <= RxDepth)
  `RHN_ASSERT(RxDatCreditsBounded, 32'(rxdat_given_q) <= RxDepth)
  `RHN_ASSERT(NoFlitWhileDown, !link_up_q |-> (!sn_txreq_valid_o && !sn_txdat_valid_o))
`endif

  `RHN_COVER(ReadHeld, take_read && new_held)
  `RHN_COVER(WriteHeld, take_write && new_held)
  `RHN_COVER(ReadIssuedNextCycle, take_read && new_issue)
  `RHN_COVER(WriteSlotsFull, write_valid_i && !slot_valid)
  `RHN_COVER(CompWithOtherWritesOutstanding, release_valid && comp_ok && $countones
             (table_outstanding[TableSize-1:NumEntries]) > 1)

endmodule
