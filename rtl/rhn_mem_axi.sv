`include "rhn_assert.svh"

module rhn_mem_axi
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter int unsigned ReadSlots = 64,
    parameter int unsigned WriteSlots = 32,
    parameter int unsigned ReturnDepth = 4,
    parameter int unsigned RequestDepth = 4,
    parameter logic [SliceIdWidth-1:0] SliceId = 3'd0,
    parameter node_id_t HomeNodeId = 7'd32,
    parameter int unsigned AxiIdWidth = 7
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic read_valid_i,
    input mem_read_job_t read_i,
    input mem_return_t return_i,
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
    output logic sent_valid_o,
    output mem_event_t sent_o,
    output logic txdat_valid_o,
    output dat_flit_t txdat_flit_o,
    input logic txdat_ready_i,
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

  localparam int unsigned TableSize = ReadSlots + WriteSlots;
  localparam int unsigned IndexWidth = $clog2(TableSize);
  localparam int unsigned SlotWidth = (WriteSlots > 1) ? $clog2(WriteSlots) : 1;
  localparam int unsigned ReadSlotWidth = $clog2(ReadSlots);
  localparam int unsigned FetchDepth = 4;
  localparam int unsigned WriteTxnBase = 128;
  localparam int unsigned ReleasePorts = 2;
  localparam int unsigned ReleaseWrite = 0;
  localparam int unsigned ReleaseRead = 1;
  localparam beat_id_t LastBeat = beat_id_t'(BeatsPerLine - 1);

  // every burst is one line of two 32-byte beats
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(BeWidth));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] AxiSlvErr = 2'b10;
  localparam logic [1:0] AxiDecErr = 2'b11;
  localparam node_id_t MemoryNode = '0;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [ReadSlotWidth-1:0] read_slot_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;

  typedef struct packed {
    read_slot_t slot;
    line_t line;
  } ar_req_t;

  typedef struct packed {
    entry_id_t   entry;
    mem_return_t ret;
  } record_t;

  typedef struct packed {
    slot_t slot;
    line_t line;
  } aw_req_t;

  typedef struct packed {
    slot_t slot;
    logic  last;
    be_t   strb;
    data_t data;
  } w_beat_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
    logic last;
    data_t data;
  } r_beat_t;

  function automatic logic [PaWidth-1:0] line_address(line_t line);
    return {line, SliceId, LineOffsetWidth'(0)};
  endfunction

  // SLVERR and DECERR; EXOKAY is never asked for and counts as OK
  function automatic logic axi_error(logic [1:0] resp);
    return resp inside {AxiSlvErr, AxiDecErr};
  endfunction

  // ready outputs stay low until the first cycle after reset
  logic ports_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ports_up_q <= 1'b0;
    end else begin
      ports_up_q <= 1'b1;
    end
  end

  // job intake, one a cycle
  logic prefer_write_q;
  logic slot_valid;
  slot_t free_slot;
  logic read_slot_valid;
  read_slot_t free_read_slot;
  logic read_can;
  logic write_can;
  logic take_write;
  logic take_read;
  logic new_valid;
  logic new_issue;
  logic new_held;
  logic new_ordered;
  line_t new_line;

  assign read_can = read_valid_i && read_slot_valid;
  assign write_can = write_valid_i && slot_valid;
  assign take_write = write_can && (!read_can || prefer_write_q);
  assign take_read = read_can && !take_write;
  assign read_ready_o = read_slot_valid && !(write_can && prefer_write_q);
  assign write_ready_o = slot_valid && (!read_can || prefer_write_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
    end else if (read_can && write_can) begin
      prefer_write_q <= !prefer_write_q;
    end
  end

  assign new_valid = take_read || take_write;
  assign new_ordered = take_read && read_i.ordered && (32'(read_i.return_nid) < NumRequesters);
  assign new_line = take_write ? write_i.line : read_i.line;

  // ordering table
  // A read keeps its place, which is also its read slot, until its second beat has left the port,
  // because its entry may retire at the AR handshake. A write stays until its B response.
  logic issue_ready;
  logic pick_valid;
  index_t pick_index;
  line_t pick_line;
  logic [ReleasePorts-1:0] release_valid;
  index_t [ReleasePorts-1:0] release_index;
  logic [TableSize-1:0] table_busy;
  logic [TableSize-1:0] table_outstanding;
  logic order_idle;

  rhn_mem_order #(
      .NumEntries  (ReadSlots),
      .WriteSlots  (WriteSlots),
      .ReleasePorts(ReleasePorts)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .new_valid_i(new_valid),
      .new_write_i(take_write),
      .new_entry_i(entry_id_t'(free_read_slot)),
      .new_line_i(new_line),
      .new_stays_i(1'b1),
      .new_ordered_i(new_ordered),
      .new_requester_i(requester_id_t'(read_i.return_nid)),
      .new_issue_o(new_issue),
      .new_held_o(new_held),
      .slot_valid_o(slot_valid),
      .slot_o(free_slot),
      .issue_ready_i(issue_ready),
      .pick_valid_o(pick_valid),
      .pick_o(pick_index),
      .pick_line_o(pick_line),
      .release_valid_i(release_valid),
      .release_i(release_index),
      .busy_o(table_busy),
      .outstanding_o(table_outstanding),
      .idle_o(order_idle)
  );

  // lowest free read slot
  always_comb begin
    read_slot_valid = 1'b0;
    free_read_slot  = '0;
    for (int slot = int'(ReadSlots) - 1; slot >= 0; slot--) begin
      if (!table_busy[slot]) begin
        read_slot_valid = 1'b1;
        free_read_slot  = read_slot_t'(slot);
      end
    end
  end

  // return records
  record_t record_q[ReadSlots];

  always_ff @(posedge clk_i) begin
    if (take_read) begin
      record_q[free_read_slot] <= '{entry: read_i.entry, ret: return_i};
    end
  end

  // write slot owners
  entry_id_t write_entry_q[WriteSlots];

  always_ff @(posedge clk_i) begin
    if (take_write) begin
      write_entry_q[free_slot] <= write_i.entry;
    end
  end

  // request issue
  logic pick_write;
  read_slot_t pick_read_slot;
  slot_t pick_slot;
  logic ar_room;
  logic aw_room;
  logic wdq_push_ready;
  logic issue_read;
  logic issue_write;
  ar_req_t ar_push;
  aw_req_t aw_push;
  ar_req_t ar_head;
  aw_req_t aw_head;
  logic ar_push_ready;
  logic aw_push_ready;

  assign pick_write = 32'(pick_index) >= ReadSlots;
  assign pick_read_slot = read_slot_t'(pick_index);
  assign pick_slot = slot_t'(32'(pick_index) - ReadSlots);

  // the picked access goes first, a new one only when nothing is picked
  assign aw_room = aw_push_ready && wdq_push_ready;
  assign ar_room = ar_push_ready;
  assign issue_ready = (pick_valid ? pick_write : take_write) ? aw_room : ar_room;

  assign issue_read = pick_valid ? (issue_ready && !pick_write) : (new_issue && take_read);
  assign issue_write = pick_valid ? (issue_ready && pick_write) : (new_issue && take_write);
  assign ar_push = pick_valid ?
      '{slot: pick_read_slot, line: pick_line} :
      '{slot: free_read_slot, line: read_i.line};
  assign aw_push = pick_valid ?
      '{slot: pick_slot, line: pick_line} :
      '{slot: free_slot, line: write_i.line};

  // The address queues ride out short ARREADY and AWREADY gaps, so that a picked access whose own
  // channel is stalled holds up the other channel less often.
  rhn_fifo #(
      .T(ar_req_t),
      .Depth(RequestDepth)
  ) u_ar_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(issue_read),
      .push_data_i(ar_push),
      .push_ready_o(ar_push_ready),
      .pop_valid_o(m_axi_arvalid_o),
      .pop_data_o(ar_head),
      .pop_ready_i(m_axi_arready_i),
      // verilator lint_off PINCONNECTEMPTY
      // emptiness is seen on the valid
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  rhn_fifo #(
      .T(aw_req_t),
      .Depth(RequestDepth)
  ) u_aw_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(issue_write),
      .push_data_i(aw_push),
      .push_ready_o(aw_push_ready),
      .pop_valid_o(m_axi_awvalid_o),
      .pop_data_o(aw_head),
      .pop_ready_i(m_axi_awready_i),
      // verilator lint_off PINCONNECTEMPTY
      // emptiness is seen on the valid
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign m_axi_arid_o = axi_id_t'(ar_head.slot);
  assign m_axi_araddr_o = line_address(ar_head.line);
  assign m_axi_arlen_o = BurstLen;
  assign m_axi_arsize_o = BurstSize;
  assign m_axi_arburst_o = BurstIncr;

  assign m_axi_awid_o = axi_id_t'(aw_head.slot);
  assign m_axi_awaddr_o = line_address(aw_head.line);
  assign m_axi_awlen_o = BurstLen;
  assign m_axi_awsize_o = BurstSize;
  assign m_axi_awburst_o = BurstIncr;

  // write data
  slot_t fetch_slot;
  logic tag_valid;
  slot_t tag_slot;
  beat_id_t tag_beat;
  logic wdata_idle;
  logic w_push_ready;
  logic w_push;
  w_beat_t w_beat;
  w_beat_t w_head;
  logic w_sent;
  logic w_sent_last;

  rhn_mem_wdata #(
      .WriteSlots(WriteSlots),
      .FetchDepth(FetchDepth)
  ) u_wdata (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (issue_write),
      .push_slot_i   (aw_push.slot),
      .push_ready_o  (wdq_push_ready),
      .fetch_slot_o  (fetch_slot),
      .fetch_entry_i (write_entry_q[fetch_slot]),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_o      (wr_req_o),
      .wr_req_ready_i(wr_req_ready_i),
      .tag_valid_o   (tag_valid),
      .tag_slot_o    (tag_slot),
      .tag_beat_o    (tag_beat),
      .tag_pop_i     (w_push),
      .idle_o        (wdata_idle)
  );

  // W beats leave in AW order, from a two-beat queue so that the outputs come from flops
  assign wr_ready_o = w_push_ready;
  assign w_push = wr_valid_i && w_push_ready;
  assign w_beat = '{slot: tag_slot, last: tag_beat == LastBeat, strb: wr_be_i, data: wr_data_i};

  rhn_fifo #(
      .T(w_beat_t),
      .Depth(2)
  ) u_w_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(w_push),
      .push_data_i(w_beat),
      .push_ready_o(w_push_ready),
      .pop_valid_o(m_axi_wvalid_o),
      .pop_data_o(w_head),
      .pop_ready_i(m_axi_wready_i),
      // verilator lint_off PINCONNECTEMPTY
      // emptiness is seen on the valid
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign m_axi_wdata_o = w_head.data;
  assign m_axi_wstrb_o = w_head.strb;
  assign m_axi_wlast_o = w_head.last;
  assign w_sent = m_axi_wvalid_o && m_axi_wready_i;
  assign w_sent_last = w_sent && w_head.last;

  // a slot may take its B response only after its last beat
  logic [WriteSlots-1:0] data_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_sent_q <= '0;
    end else begin
      if (take_write) begin
        data_sent_q[free_slot] <= 1'b0;
      end
      if (w_sent_last) begin
        data_sent_q[w_head.slot] <= 1'b1;
      end
    end
  end

  // write responses, registered at the port
  logic b_valid_q;
  axi_id_t b_id_q;
  logic [1:0] b_resp_q;
  logic b_to_slot;
  slot_t b_slot;
  logic b_ok;

  assign m_axi_bready_o = ports_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && m_axi_bready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i && m_axi_bready_o) begin
      b_id_q   <= m_axi_bid_i;
      b_resp_q <= m_axi_bresp_i;
    end
  end

  assign b_to_slot = 32'(b_id_q) < WriteSlots;
  assign b_slot = slot_t'(b_id_q);
  assign b_ok = b_to_slot && table_outstanding[ReadSlots+32'(b_slot)] && data_sent_q[b_slot];

  // read data queue
  // rready is a count compare, so a beat is taken only when the queue has room for it.
  logic r_push_ready;
  logic r_valid;
  r_beat_t r_beat;
  logic r_pop;

  assign m_axi_rready_o = ports_up_q && r_push_ready;

  rhn_fifo #(
      .T(r_beat_t),
      .Depth(ReturnDepth)
  ) u_r_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(m_axi_rvalid_i && m_axi_rready_o),
      .push_data_i(
      '{id: m_axi_rid_i, resp: m_axi_rresp_i, last: m_axi_rlast_i, data: m_axi_rdata_i}
      ),
      .push_ready_o(r_push_ready),
      .pop_valid_o(r_valid),
      .pop_data_o(r_beat),
      .pop_ready_i(r_pop),
      // verilator lint_off PINCONNECTEMPTY
      // emptiness is seen on the valid
      .count_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // reads in flight, by read slot
  logic [ReadSlots-1:0] ar_done_q;
  logic [ReadSlots-1:0] first_seen_q;
  logic [ReadSlots-1:0] first_err_q;
  read_slot_t r_slot;
  record_t r_record;
  beat_id_t r_beat_id;
  logic r_err;
  logic r_beat_err;
  logic r_ok;
  logic r_last;
  logic r_to_requester;
  logic err_dat_free;
  logic ar_sent;

  assign ar_sent = m_axi_arvalid_o && m_axi_arready_i;
  assign r_slot = read_slot_t'(r_beat.id);
  assign r_record = record_q[r_slot];
  assign r_ok = (32'(r_beat.id) < ReadSlots) && ar_done_q[r_slot];
  assign r_beat_id = beat_id_t'(first_seen_q[r_slot]);
  assign r_last = r_beat_id == LastBeat;
  assign r_err = axi_error(r_beat.resp);
  assign r_beat_err = r_err || (r_last && first_err_q[r_slot]);
  assign r_to_requester = r_record.ret.to_requester;

  // head beat shown to TXDAT or the data buffer
  // A beat with SLVERR or DECERR is logged when it is first shown, so its first showing waits while
  // both error registers are full. Any other beat is shown in the cycle it heads the queue, and every
  // beat stays shown until it is taken.
  logic showing_q;
  logic show_room;
  logic show;
  logic show_start;
  logic r_take;

  assign show_room = !r_err || err_dat_free;
  assign show = r_valid && r_ok && (showing_q || show_room);
  assign show_start = show && !showing_q;

  assign txdat_valid_o = show && r_to_requester;
  assign dbuf_valid_o = show && !r_to_requester;
  assign r_take = (txdat_valid_o && txdat_ready_i) || (dbuf_valid_o && dbuf_ready_i);
  assign r_pop = r_ok ? r_take : (r_valid && err_dat_free);

  assign dbuf_beat_o = '{entry: r_record.entry, beat: r_beat_id};
  assign dbuf_data_o = r_beat.data;

  always_comb begin
    txdat_flit_o = '{
        tgt_id: r_record.ret.tgt_id,
        src_id: HomeNodeId,
        txn_id: r_record.ret.txn_id,
        home_nid: HomeNodeId,
        opcode: r_record.ret.opcode,
        resp_err: r_beat_err ? RespErrDerr : RespErrOk,
        resp: r_record.ret.resp,
        fwd_state: RespI,
        dbid: txn_id_t'(r_record.entry),
        data_id: r_beat_id,
        be: '1,
        data: r_beat.data
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      showing_q    <= 1'b0;
      ar_done_q    <= '0;
      first_seen_q <= '0;
      first_err_q  <= '0;
    end else begin
      showing_q <= show && !r_take;
      if (ar_sent) begin
        ar_done_q[ar_head.slot] <= 1'b1;
      end
      if (r_take) begin
        if (r_last) begin
          ar_done_q[r_slot]    <= 1'b0;
          first_seen_q[r_slot] <= 1'b0;
          first_err_q[r_slot]  <= 1'b0;
        end else begin
          first_seen_q[r_slot] <= 1'b1;
          first_err_q[r_slot]  <= r_err;
        end
      end
    end
  end

  // releases of the ordering table, one port each for writes and reads
  logic r_release;
  logic b_release;

  assign r_release = r_take && r_last;
  assign b_release = b_valid_q && b_ok;

  assign release_valid[ReleaseWrite] = b_release;
  assign release_index[ReleaseWrite] = index_t'(ReadSlots + 32'(b_slot));
  assign release_valid[ReleaseRead] = r_release;
  assign release_index[ReleaseRead] = index_t'(r_slot);

  // events
  logic data_valid_q;
  mem_event_t data_q;
  logic accept_valid_q;
  mem_event_t accept_q;
  logic sent_valid_q;
  mem_event_t sent_q;
  logic write_sent_valid_q;
  mem_event_t write_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_q <= '0;
      accept_valid_q <= 1'b0;
      accept_q <= '0;
      sent_valid_q <= 1'b0;
      sent_q <= '0;
      write_sent_valid_q <= 1'b0;
      write_sent_q <= '0;
    end else begin
      data_valid_q <= dbuf_valid_o && dbuf_ready_i && r_last;
      if (dbuf_valid_o && dbuf_ready_i && r_last) begin
        data_q <= '{entry: r_record.entry, resp_err: r_beat_err ? RespErrDerr : RespErrOk};
      end
      accept_valid_q <= ar_sent;
      if (ar_sent) begin
        accept_q <= '{entry: record_q[ar_head.slot].entry, resp_err: RespErrOk};
      end
      sent_valid_q <= txdat_valid_o && txdat_ready_i && r_last && r_record.ret.notify;
      if (txdat_valid_o && txdat_ready_i && r_last) begin
        sent_q <= '{entry: r_record.entry, resp_err: RespErrOk};
      end
      write_sent_valid_q <= w_sent_last;
      if (w_sent_last) begin
        write_sent_q <= '{entry: write_entry_q[w_head.slot], resp_err: RespErrOk};
      end
    end
  end

  assign data_valid_o = data_valid_q;
  assign data_o = data_q;
  assign accept_valid_o = accept_valid_q;
  assign accept_o = accept_q;
  assign sent_valid_o = sent_valid_q;
  assign sent_o = sent_q;
  assign write_sent_valid_o = write_sent_valid_q;
  assign write_sent_o = write_sent_q;

  // no ReadReceipt on AXI
  assign receipt_valid_o = 1'b0;
  assign receipt_o = '0;

  // errors
  // Each response channel has its own error register. The B one always drains in the cycle after
  // it is set, so only the R channel ever waits for room.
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
    if (b_valid_q) begin
      if (!b_ok) begin
        rsp_error = 1'b1;
      end else if (axi_error(b_resp_q)) begin
        rsp_error = 1'b1;
        rsp_error_code = ErrMemWrite;
      end
    end
  end

  always_comb begin
    dat_error = 1'b0;
    dat_error_code = ErrUnexpectedDat;
    if (r_valid && !r_ok && err_dat_free) begin
      dat_error = 1'b1;
    end else if (show_start && r_err) begin
      dat_error = 1'b1;
      dat_error_code = ErrMemRead;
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
            node: MemoryNode,
            txn_id: txn_id_t'(WriteTxnBase + 32'(b_id_q)),
            entry: b_ok ? write_entry_q[b_slot] : entry_id_t'(b_id_q)
        };
      end
      // a read error names the requester from the return record, and the read slot
      if (dat_error) begin
        err_dat_valid_q <= 1'b1;
        err_dat_q <= '{
            code: dat_error_code,
            node: r_ok ? r_record.ret.tgt_id : MemoryNode,
            txn_id: r_ok ? r_record.ret.txn_id : txn_id_t'(r_beat.id),
            entry: entry_id_t'(r_beat.id)
        };
      end else if (!err_rsp_valid_q) begin
        err_dat_valid_q <= 1'b0;
      end
    end
  end

  assign err_valid_o = err_rsp_valid_q || err_dat_valid_q;
  assign err_o = err_rsp_valid_q ? err_rsp_q : err_dat_q;

  assign idle_o = order_idle && (ar_done_q == '0) && wdata_idle
                  && !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o && !r_valid
                  && !b_valid_q && !data_valid_q && !accept_valid_q && !sent_valid_q
                  && !write_sent_valid_q && !err_valid_o;

  // checks
  `RHN_ASSERT_INIT(EntriesValid, NumEntries >= 2 && NumEntries <= MaxEntries)
  `RHN_ASSERT_INIT(WriteSlotsValid, WriteSlots >= 2 && WriteTxnBase + WriteSlots <= 2 ** TxnIdWidth)
  `RHN_ASSERT_INIT(ReadSlotsValid,
                   ReadSlots >= 2 && ReadSlots <= MaxEntries && ReadSlots == 2 ** ReadSlotWidth)
  `RHN_ASSERT_INIT(ReturnDepthValid, ReturnDepth >= 2)
  `RHN_ASSERT_INIT(RequestDepthValid, RequestDepth >= 2)
  `RHN_ASSERT_INIT(IdsFit, AxiIdWidth >= ReadSlotWidth && AxiIdWidth >= SlotWidth)
  `RHN_ASSERT_KNOWN(ReadValidKnown, read_valid_i)
  `RHN_ASSERT_KNOWN(WriteValidKnown, write_valid_i)
  `RHN_ASSERT_KNOWN(DbufReadyKnown, dbuf_ready_i)
  `RHN_ASSERT_KNOWN(TxdatReadyKnown, txdat_ready_i)
  `RHN_ASSERT_KNOWN(WrReqReadyKnown, wr_req_ready_i)
  `RHN_ASSERT_KNOWN(WrValidKnown, wr_valid_i)
  `RHN_ASSERT_KNOWN(AwReadyKnown, m_axi_awready_i)
  `RHN_ASSERT_KNOWN(WReadyKnown, m_axi_wready_i)
  `RHN_ASSERT_KNOWN(ArReadyKnown, m_axi_arready_i)
  `RHN_ASSERT_KNOWN(BValidKnown, m_axi_bvalid_i)
  `RHN_ASSERT_KNOWN(RValidKnown, m_axi_rvalid_i)

  // core-side handshakes
  `RHN_ASSERT_STABLE_HANDSHAKE(ReadHandshake, read_valid_i, read_ready_o, read_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(WriteHandshake, write_valid_i, write_ready_o, write_i)
  `RHN_ASSERT_STABLE_HANDSHAKE(DbufHandshake, dbuf_valid_o, dbuf_ready_i, {dbuf_beat_o, dbuf_data_o
                               })
  `RHN_ASSERT_STABLE_HANDSHAKE(TxdatHandshake, txdat_valid_o, txdat_ready_i, txdat_flit_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(WrReqHandshake, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `RHN_ASSERT_STABLE_HANDSHAKE(WrHandshake, wr_valid_i, wr_ready_o, {wr_be_i, wr_data_i})

  // AXI handshakes, both directions
  `RHN_ASSERT_STABLE_HANDSHAKE(ArHandshake, m_axi_arvalid_o, m_axi_arready_i, {
                               m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o,
                               m_axi_arburst_o})
  `RHN_ASSERT_STABLE_HANDSHAKE(AwHandshake, m_axi_awvalid_o, m_axi_awready_i, {
                               m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                               m_axi_awburst_o})
  `RHN_ASSERT_STABLE_HANDSHAKE(WHandshake, m_axi_wvalid_o, m_axi_wready_i, {
                               m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o})
  `RHN_ASSERT_STABLE_HANDSHAKE(RHandshake, m_axi_rvalid_i, m_axi_rready_o, {
                               m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i})
  `RHN_ASSERT_STABLE_HANDSHAKE(BHandshake, m_axi_bvalid_i, m_axi_bready_o, {m_axi_bid_i,
                                                                            m_axi_bresp_i})

  // the axi top never offers direct reads
  `RHN_ASSERT(ReadHomeOnly, read_valid_i |-> read_i.kind == MemReadHome)

  // no ID is reused while it is outstanding
  `RHN_ASSERT(ReadEntryInRange, read_valid_i |-> 32'(read_i.entry) < NumEntries)
  `RHN_ASSERT(ReadSlotFree, take_read |-> !table_busy[index_t'(free_read_slot)])
  `RHN_ASSERT(ArSlotNotOutstanding, ar_sent |-> !ar_done_q[ar_head.slot])
  `RHN_ASSERT(ArSlotBusy, m_axi_arvalid_o |-> table_busy[index_t'(ar_head.slot)])
  `RHN_ASSERT(ReadSlotsKeepRecords, (ar_done_q & ~table_busy[ReadSlots-1:0]) == '0)

  // return records
  `RHN_ASSERT(NotifyOnlyReturned, (read_valid_i && return_i.notify) |-> return_i.to_requester)
  `RHN_ASSERT(ReturnedNeverDirty,
              (read_valid_i && return_i.to_requester) |-> !return_i.resp.pass_dirty)
  `RHN_ASSERT(
      ReturnedOpcode,
      (read_valid_i && return_i.to_requester) |-> return_i.opcode inside {DatCompData, DatDataSepResp})

  // A beat for a free read slot breaks the AXI protocol. It is logged and dropped.
  `RHN_ASSERT(RBeatForOutstandingRead, r_valid |-> r_ok)

  // read data queue and its outputs
  `RHN_ASSERT(ShownUntilTaken, (show && !r_take) |=> show)
  `RHN_ASSERT(OneReadOutput, !(txdat_valid_o && dbuf_valid_o))
  `RHN_ASSERT(WriteReleaseOutstanding, b_release |-> table_outstanding[release_index[ReleaseWrite]])
  `RHN_ASSERT(ReadReleaseOutstanding, r_release |-> table_outstanding[release_index[ReleaseRead]])
  `RHN_ASSERT(HeadShownAtOnce, (r_valid && r_ok && !r_err) |-> show)
  `RHN_ASSERT(ErrorHeadWaitsForRegister, (r_valid && r_ok && !show) |-> (r_err && !err_dat_free))
  `RHN_ASSERT(ReadyOnlyWithRoom, m_axi_rready_o |-> r_push_ready)
  `RHN_ASSERT(OrderedFromRequester,
              (read_valid_i && read_i.ordered) |-> 32'(read_i.return_nid) < NumRequesters)

  // the memory keeps the burst shape
  `RHN_ASSERT(RLastOnSecondBeat, (r_valid && r_ok) |-> r_beat.last == r_last)

  // write data
  `RHN_ASSERT(WriteDataTagged, wr_valid_i |-> tag_valid)
  `RHN_ASSERT(OneIssuePerCycle, !(issue_read && issue_write))
  `RHN_ASSERT(HeldNotIssued, new_held |-> !new_issue)
  `RHN_ASSERT(NoReadyInReset, !ports_up_q |-> (!m_axi_rready_o && !m_axi_bready_o))

`ifdef RHN_ASSERTIONS_ON
  logic [WriteSlots-1:0] write_partial_q;

  always_ff @(posedge clk_i) begin
    if (take_write) begin
      write_partial_q[free_slot] <= write_i.partial;
    end
  end

  `RHN_ASSERT(FullWriteAllBytes,
              (wr_valid_i && tag_valid && !write_partial_q[tag_slot]) |-> wr_be_i == '1)
`endif

  `RHN_COVER(ReadHeld, take_read && new_held)
  `RHN_COVER(WriteHeld, take_write && new_held)
  `RHN_COVER(ReadIssuedNextCycle, take_read && new_issue)
  `RHN_COVER(WriteSlotsFull, write_valid_i && !slot_valid)
  `RHN_COVER(ReadBeatsInterleaved, r_take && !r_last && (first_seen_q != '0))
  `RHN_COVER(BOutOfOrder, b_release && $countones(table_outstanding[TableSize-1:ReadSlots]) > 1)
  `RHN_COVER(ReadSlotsFull, read_valid_i && !read_slot_valid)
  `RHN_COVER(ReturnQueueFull, m_axi_rvalid_i && !r_push_ready)
  `RHN_COVER(TxdatStalled, txdat_valid_o && !txdat_ready_i)
  `RHN_COVER(ReturnedReadError, txdat_valid_o && txdat_ready_i && r_beat_err)
  `RHN_COVER(MergedReadBeat, dbuf_valid_o && dbuf_ready_i)

endmodule
