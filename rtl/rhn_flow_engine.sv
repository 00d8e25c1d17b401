`include "rhn_assert.svh"

module rhn_flow_engine
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    parameter bit PortReturn = 1'b0,
    localparam int unsigned EntryIndexWidth = $clog2(NumEntries),
    localparam type entry_index_t = logic [EntryIndexWidth-1:0],
    localparam type entry_vector_t = logic [NumEntries-1:0]
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input entry_vector_t alloc_hot_i,
    input entry_vector_t head_i,

    // plan of a new entry
    input entry_vector_t  fresh_hot_i,
    input logic           fresh_lookup_i,
    input logic           fresh_lookup_sent_i,
    input logic           fresh_ack_i,
    input logic           fresh_snp_i,
    input logic           fresh_mrd_i,
    input mem_read_kind_e fresh_mrd_kind_i,
    input logic           fresh_txd_on_data_i,
    input logic           fresh_comp_i,
    input logic           fresh_rcpt_i,
    input logic           fresh_rcpt_on_mem_i,
    input logic           fresh_wdata_write_i,

    // decision
    input entry_vector_t  decide_hot_i,
    input logic           dec_snp_i,
    input logic           dec_mrd_i,
    input mem_read_kind_e dec_mrd_kind_i,
    input logic           dec_txd_on_data_i,
    input logic           dec_comp_i,
    input logic           dec_rcpt_on_mem_i,
    input logic           dec_alloc_wait_i,
    input logic           dec_update_now_i,
    input logic           dec_wdata_write_i,

    // snoop outcome
    input entry_vector_t  out_hot_i,
    input logic           out_mrd_i,
    input mem_read_kind_e out_mrd_kind_i,
    input logic           out_txd_now_i,
    input logic           out_txd_on_data_i,
    input logic           out_mwr_now_i,
    input logic           out_mwr_on_data_i,
    input logic           out_rcpt_now_i,
    input logic           out_rcpt_on_mem_i,
    input logic           out_comp_now_i,
    input logic           out_comp_on_write_i,
    input logic           out_update_i,

    // events
    input entry_vector_t update_done_hot_i,
    input entry_vector_t alloc_done_hot_i,
    input entry_vector_t replay_hot_i,
    input entry_vector_t mdata_hot_i,
    input entry_vector_t mrcpt_hot_i,
    input entry_vector_t maccept_hot_i,
    input entry_vector_t msent_hot_i,
    input entry_vector_t wsent_hot_i,
    input entry_vector_t txdone_hot_i,
    input entry_vector_t ack_hot_i,
    input entry_vector_t beat0_hot_i,
    input entry_vector_t beat1_hot_i,

    // jobs shown on their ports
    input entry_vector_t lookup_sent_hot_i,
    input entry_vector_t realloc_sent_hot_i,
    input entry_vector_t update_sent_hot_i,
    input entry_vector_t snp_sent_hot_i,
    input entry_vector_t snp_blocked_hot_i,
    input entry_vector_t mrd_sent_hot_i,
    input entry_vector_t mrd_blocked_hot_i,
    input entry_vector_t mwr_sent_hot_i,
    input entry_vector_t rcpt_sent_hot_i,
    input entry_vector_t comp_sent_hot_i,
    input entry_vector_t dbid_sent_hot_i,
    input entry_vector_t txd_sent_hot_i,
    input entry_vector_t queue_busy_i,

    // state
    output entry_vector_t live_o,
    output entry_vector_t lookup_wait_o,
    output entry_vector_t sf_pend_o,
    output entry_vector_t lookup_pend_o,
    output entry_vector_t realloc_pend_o,
    output entry_vector_t snp_pend_o,
    output entry_vector_t mrd_pend_o,
    output entry_vector_t mwr_pend_o,
    output entry_vector_t rsp_pend_o,
    output entry_vector_t rcpt_pend_o,
    output entry_vector_t txd_pend_o,
    output entry_vector_t ack_wait_o,
    output entry_vector_t ack_expected_o,
    output entry_vector_t merge_o,
    output entry_vector_t wdata_expect_o,
    output entry_vector_t beat0_o,
    output entry_vector_t beat1_o,
    output logic          busy_o,

    // retirement
    output logic      retire_valid_o,
    output entry_id_t retire_o
);

  entry_vector_t live_q;
  entry_vector_t ack_wait_q;
  entry_vector_t lookup_wait_q;
  entry_vector_t lookup_pend_q;
  entry_vector_t alloc_wait_q;
  entry_vector_t realloc_pend_q;
  entry_vector_t update_pend_q;
  entry_vector_t update_wait_q;
  entry_vector_t snp_pend_q;
  entry_vector_t snp_wait_q;
  entry_vector_t mrd_pend_q;
  entry_vector_t mdata_wait_q;
  entry_vector_t mrcpt_wait_q;
  entry_vector_t txd_on_data_q;
  entry_vector_t mwr_on_data_q;
  entry_vector_t rcpt_on_receipt_q;
  entry_vector_t rcpt_on_accept_q;
  entry_vector_t txd_pend_q;
  entry_vector_t txd_wait_q;
  entry_vector_t mwr_pend_q;
  entry_vector_t wsent_wait_q;
  entry_vector_t comp_on_write_q;
  entry_vector_t comp_pend_q;
  entry_vector_t rcpt_pend_q;
  entry_vector_t wdata_expect_q;
  entry_vector_t wdata_write_q;
  entry_vector_t beat0_q;
  entry_vector_t beat1_q;
  entry_vector_t ack_expected_q;
  entry_vector_t accept_wait_q;
  entry_vector_t return_wait_q;

  entry_vector_t fresh_lookup;
  entry_vector_t fresh_mrd;
  entry_vector_t dec_mrd;
  entry_vector_t out_mrd;
  entry_vector_t home_read;
  entry_vector_t direct_read;
  entry_vector_t port_read;
  entry_vector_t entry_read;
  entry_vector_t ack_expected;
  entry_vector_t receipt_on_mem;
  entry_vector_t wdata_done;
  entry_vector_t entry_busy;
  entry_vector_t retire_ready;
  entry_vector_t retire_hot;
  logic          retire_pick_valid;
  entry_index_t  retire_pick_entry;

  function automatic entry_vector_t when(logic condition, entry_vector_t mask);
    return condition ? mask : '0;
  endfunction

  // memory reads planned this cycle
  assign fresh_lookup = when(fresh_lookup_i, fresh_hot_i);
  assign fresh_mrd = when(fresh_mrd_i, fresh_hot_i);
  assign dec_mrd = when(dec_mrd_i, decide_hot_i);
  assign out_mrd = when(out_mrd_i, out_hot_i);
  assign home_read = when(
      fresh_mrd_kind_i == MemReadHome, fresh_mrd
  ) | when(
      dec_mrd_kind_i == MemReadHome, dec_mrd
  ) | when(
      out_mrd_kind_i == MemReadHome, out_mrd
  );
  assign direct_read = (fresh_mrd | dec_mrd | out_mrd) & ~home_read;

  // home reads whose data the memory port sends, all but merges
  assign port_read = PortReturn ? home_read & ~when(out_mwr_on_data_i, out_mrd) : '0;
  assign entry_read = home_read & ~port_read;
  assign ack_expected = (ack_expected_q & ~fresh_hot_i) | when(fresh_ack_i, fresh_hot_i);
  assign receipt_on_mem = when(
      fresh_rcpt_on_mem_i, fresh_mrd
  ) | when(
      dec_rcpt_on_mem_i, dec_mrd
  ) | when(
      out_rcpt_on_mem_i, out_mrd
  );

  // write data of a granted DBID, both beats in
  assign wdata_done = wdata_write_q & beat0_q & beat1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q            <= '0;
      ack_wait_q        <= '0;
      lookup_wait_q     <= '0;
      lookup_pend_q     <= '0;
      alloc_wait_q      <= '0;
      realloc_pend_q    <= '0;
      update_pend_q     <= '0;
      update_wait_q     <= '0;
      snp_pend_q        <= '0;
      snp_wait_q        <= '0;
      mrd_pend_q        <= '0;
      mdata_wait_q      <= '0;
      mrcpt_wait_q      <= '0;
      txd_on_data_q     <= '0;
      mwr_on_data_q     <= '0;
      rcpt_on_receipt_q <= '0;
      rcpt_on_accept_q  <= '0;
      txd_pend_q        <= '0;
      txd_wait_q        <= '0;
      mwr_pend_q        <= '0;
      wsent_wait_q      <= '0;
      comp_on_write_q   <= '0;
      comp_pend_q       <= '0;
      rcpt_pend_q       <= '0;
      wdata_expect_q    <= '0;
      wdata_write_q     <= '0;
      beat0_q           <= '0;
      beat1_q           <= '0;
      ack_expected_q    <= '0;
      accept_wait_q     <= '0;
      return_wait_q     <= '0;
    end else begin
      live_q <= (live_q & ~retire_hot) | alloc_hot_i;
      ack_wait_q <= (ack_wait_q & ~ack_hot_i) | when(fresh_ack_i, fresh_hot_i);
      ack_expected_q <= ack_expected;

      // filter
      lookup_wait_q <= (lookup_wait_q & ~decide_hot_i) | fresh_lookup;
      lookup_pend_q <= (lookup_pend_q & ~lookup_sent_hot_i) | when(
          !fresh_lookup_sent_i, fresh_lookup
      );
      alloc_wait_q <= (alloc_wait_q & ~alloc_done_hot_i) | when(dec_alloc_wait_i, decide_hot_i);
      realloc_pend_q <= (realloc_pend_q & ~realloc_sent_hot_i) | replay_hot_i;
      update_pend_q <= (update_pend_q & ~update_sent_hot_i) | when(
          dec_update_now_i, decide_hot_i
      ) | when(
          out_update_i, out_hot_i
      );
      update_wait_q <= (update_wait_q & ~update_done_hot_i) | when(
          dec_update_now_i, decide_hot_i
      ) | when(
          out_update_i, out_hot_i
      );

      // snoops
      snp_pend_q <= (snp_pend_q & ~snp_sent_hot_i) | when(
          fresh_snp_i, fresh_hot_i
      ) | snp_blocked_hot_i;
      snp_wait_q <= (snp_wait_q & ~out_hot_i) | when(
          fresh_snp_i, fresh_hot_i
      ) | when(
          dec_snp_i, decide_hot_i
      );

      // memory reads and their data
      mrd_pend_q <= (mrd_pend_q & ~mrd_sent_hot_i) | fresh_mrd | out_mrd | mrd_blocked_hot_i;
      mdata_wait_q <= (mdata_wait_q & ~mdata_hot_i) | entry_read;
      mrcpt_wait_q <= (mrcpt_wait_q & ~mrcpt_hot_i) | direct_read;
      txd_on_data_q <= (txd_on_data_q & ~mdata_hot_i) | (when(
          fresh_txd_on_data_i, fresh_mrd
      ) | when(
          dec_txd_on_data_i, dec_mrd
      ) | when(
          out_txd_on_data_i, out_mrd
      )) & ~port_read;
      mwr_on_data_q <= (mwr_on_data_q & ~mdata_hot_i) | when(out_mwr_on_data_i, out_hot_i);
      rcpt_on_receipt_q <= (rcpt_on_receipt_q & ~mrcpt_hot_i) | (receipt_on_mem & direct_read);
      rcpt_on_accept_q <= (rcpt_on_accept_q & ~maccept_hot_i) | (receipt_on_mem & home_read);

      // A returned read holds its entry until the AR handshake, and past it only when
      // CompAck is due, so that no snoop of the next head can pass the data.
      accept_wait_q <= (accept_wait_q & ~maccept_hot_i) | port_read;
      return_wait_q <= (return_wait_q & ~msent_hot_i) | (port_read & ack_expected);

      // data to the requester
      txd_pend_q <= (txd_pend_q & ~txd_sent_hot_i) | (txd_on_data_q & mdata_hot_i) | when(
          out_txd_now_i, out_hot_i
      );
      txd_wait_q <= (txd_wait_q & ~txdone_hot_i) | txd_sent_hot_i;

      // memory writes
      mwr_pend_q <= (mwr_pend_q & ~mwr_sent_hot_i) | when(
          out_mwr_now_i, out_hot_i
      ) | (mwr_on_data_q & mdata_hot_i) | wdata_done;
      wsent_wait_q <= (wsent_wait_q & ~wsent_hot_i) | mwr_sent_hot_i;
      wdata_write_q <= (wdata_write_q & ~wdata_done) | when(
          fresh_wdata_write_i, fresh_hot_i
      ) | when(
          dec_wdata_write_i, decide_hot_i
      );

      // responses to the requester
      comp_on_write_q <= (comp_on_write_q & ~wsent_hot_i) | when(out_comp_on_write_i, out_hot_i);
      comp_pend_q <= (comp_pend_q & ~comp_sent_hot_i) | when(
          fresh_comp_i, fresh_hot_i
      ) | when(
          dec_comp_i, decide_hot_i
      ) | when(
          out_comp_now_i, out_hot_i
      ) | (comp_on_write_q & wsent_hot_i);
      rcpt_pend_q <= (rcpt_pend_q & ~rcpt_sent_hot_i) | when(
          fresh_rcpt_i, fresh_hot_i
      ) | when(
          out_rcpt_now_i, out_hot_i
      ) | (rcpt_on_receipt_q & mrcpt_hot_i) | (rcpt_on_accept_q & maccept_hot_i);

      // write data
      wdata_expect_q <= (wdata_expect_q & ~fresh_hot_i) | dbid_sent_hot_i;
      beat0_q <= (beat0_q & ~fresh_hot_i) | beat0_hot_i;
      beat1_q <= (beat1_q & ~fresh_hot_i) | beat1_hot_i;
    end
  end

  // retirement
  assign entry_busy = ack_wait_q | lookup_wait_q | lookup_pend_q | alloc_wait_q | realloc_pend_q |
                      update_pend_q | update_wait_q | snp_pend_q | snp_wait_q | mrd_pend_q |
                      mdata_wait_q | mrcpt_wait_q | txd_on_data_q | mwr_on_data_q |
                      rcpt_on_receipt_q | rcpt_on_accept_q | txd_pend_q | txd_wait_q |
                      mwr_pend_q | wsent_wait_q | comp_on_write_q | comp_pend_q | rcpt_pend_q |
                      wdata_write_q | (wdata_expect_q & ~(beat0_q & beat1_q)) | queue_busy_i |
                      accept_wait_q | return_wait_q | fresh_hot_i;
  assign retire_ready = live_q & head_i & ~entry_busy;

  rhn_flow_retire #(
      .NumEntries(NumEntries)
  ) u_retire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_i       (retire_ready),
      .pick_valid_o  (retire_pick_valid),
      .pick_entry_o  (retire_pick_entry),
      .retire_valid_o(retire_valid_o),
      .retire_o      (retire_o)
  );

  always_comb begin
    retire_hot = '0;
    retire_hot[retire_pick_entry] = retire_pick_valid;
  end

  // state seen by the queues
  assign live_o = live_q;
  assign lookup_wait_o = lookup_wait_q;
  assign sf_pend_o = lookup_pend_q | realloc_pend_q | (update_pend_q & ~alloc_wait_q);
  assign lookup_pend_o = lookup_pend_q;
  assign realloc_pend_o = realloc_pend_q;
  assign snp_pend_o = snp_pend_q;
  assign mrd_pend_o = mrd_pend_q;
  assign mwr_pend_o = mwr_pend_q;
  assign rsp_pend_o = rcpt_pend_q | comp_pend_q;
  assign rcpt_pend_o = rcpt_pend_q;
  assign txd_pend_o = txd_pend_q;
  assign ack_wait_o = ack_wait_q;
  assign ack_expected_o = ack_expected;
  assign merge_o = mwr_on_data_q;
  assign wdata_expect_o = wdata_expect_q;
  assign beat0_o = beat0_q;
  assign beat1_o = beat1_q;
  assign busy_o = (live_q != '0) || retire_valid_o;

  // checks
  `RHN_ASSERT_INIT(EntriesValid, NumEntries >= 2 && NumEntries <= MaxEntries)
  `RHN_ASSERT(AllocFree, (alloc_hot_i & live_q) == '0)
  `RHN_ASSERT(RetireLive, retire_pick_valid |-> live_q[retire_pick_entry])
  `RHN_ASSERT(RetireHead, retire_pick_valid |-> head_i[retire_pick_entry])
  `RHN_ASSERT(
      SentLive,
      ((snp_sent_hot_i | mrd_sent_hot_i | mwr_sent_hot_i | txd_sent_hot_i | rcpt_sent_hot_i | comp_sent_hot_i | lookup_sent_hot_i | realloc_sent_hot_i | update_sent_hot_i) & ~live_q) == '0)
  `RHN_ASSERT(DecideLive, (decide_hot_i & ~live_q) == '0)
  `RHN_ASSERT(OutcomeExpected, (out_hot_i & ~snp_wait_q) == '0)
  `RHN_ASSERT(DataExpected, (mdata_hot_i & ~mdata_wait_q) == '0)
  `RHN_ASSERT(ReceiptExpected, (mrcpt_hot_i & ~mrcpt_wait_q) == '0)
  `RHN_ASSERT(WriteSentExpected, (wsent_hot_i & ~wsent_wait_q) == '0)
  `RHN_ASSERT(TxDoneExpected, (txdone_hot_i & ~txd_wait_q) == '0)
  `RHN_ASSERT(ReturnSentExpected, (msent_hot_i & ~return_wait_q) == '0)
  `RHN_ASSERT(ReturnAfterAccept, (msent_hot_i & accept_wait_q) == '0)
  if (!PortReturn) begin : gen_entry_return
    `RHN_ASSERT(NoPortRead, (accept_wait_q | return_wait_q) == '0)
  end
  `RHN_ASSERT(UpdateDoneExpected, (update_done_hot_i & ~update_wait_q) == '0)
  `RHN_ASSERT(AllocDoneExpected, ((alloc_done_hot_i | replay_hot_i) & ~alloc_wait_q) == '0)
  `RHN_COVER(RetireBackToBack, retire_valid_o && retire_pick_valid)
  `RHN_COVER(ReturnedWithoutAck, (maccept_hot_i & accept_wait_q & ~ack_expected_q) != '0)
  `RHN_COVER(ReturnedWithAck, (msent_hot_i & return_wait_q) != '0)

`ifdef RHN_ASSERTIONS_ON
  entry_vector_t event_hot;

  assign event_hot = update_done_hot_i | alloc_done_hot_i | replay_hot_i | mdata_hot_i |
                     mrcpt_hot_i | maccept_hot_i | msent_hot_i | wsent_hot_i | txdone_hot_i |
                     ack_hot_i | beat0_hot_i | beat1_hot_i | out_hot_i | decide_hot_i;

  // a late response never meets the retirement pick of its entry
  `RHN_ASSERT(NoEventAtRetire, (retire_hot & event_hot) == '0)
  `RHN_ASSERT(IdleWhenFree, (entry_busy & ~live_q) == '0)

  // memory writes owed by an entry, from the plan until the write data has left
  entry_vector_t write_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_owed_q <= '0;
    end else begin
      write_owed_q <= (write_owed_q & ~wsent_hot_i) |
          when(out_mwr_now_i || out_mwr_on_data_i, out_hot_i) | wdata_done;
    end
  end

  `RHN_ASSERT(WriteBeforeRetire, (retire_hot & write_owed_q) == '0)
  `RHN_ASSERT(WriteOwedLive, (write_owed_q & ~live_q) == '0)
  `RHN_COVER(OwedWriteSent, (write_owed_q & wsent_hot_i) != '0)
`endif

endmodule
