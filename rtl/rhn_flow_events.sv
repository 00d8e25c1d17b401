`include "rhn_assert.svh"

module rhn_flow_events
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 64,
    localparam int unsigned EntryIndexWidth = $clog2(NumEntries),
    localparam type entry_index_t = logic [EntryIndexWidth-1:0],
    localparam type entry_vector_t = logic [NumEntries-1:0]
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // filter, memory and data buffer events
    input logic       [SfBanks-1:0] sf_done_valid_i,
    input sf_done_t   [SfBanks-1:0] sf_done_i,
    input logic                     mem_data_valid_i,
    input mem_event_t               mem_data_i,
    input logic                     mem_receipt_valid_i,
    // the subordinate's receipt error is logged by the memory port
    // verilator lint_off UNUSEDSIGNAL
    input mem_event_t               mem_receipt_i,
    input logic                     mem_accept_valid_i,
    input mem_event_t               mem_accept_i,
    input logic                     mem_write_sent_valid_i,
    input mem_event_t               mem_write_sent_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     tx_done_valid_i,
    input entry_id_t                tx_done_i,

    // inbound responses and data
    input logic       rsp_event_valid_i,
    // only the header and the kept state of a snoop response are seen here
    // verilator lint_off UNUSEDSIGNAL
    input rsp_event_t rsp_event_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic       dat_event_valid_i,
    // data beats are stored by the data buffer, only the header is seen here
    // verilator lint_off UNUSEDSIGNAL
    input dat_event_t dat_event_i,
    // verilator lint_on UNUSEDSIGNAL

    // entries that accept them
    input entry_vector_t ack_wait_i,
    input entry_vector_t wdata_expect_i,
    input entry_vector_t copy_back_i,
    input entry_vector_t beat0_i,
    input entry_vector_t beat1_i,

    // events by entry
    output entry_vector_t update_done_hot_o,
    output entry_vector_t alloc_done_hot_o,
    output entry_vector_t replay_hot_o,
    output entry_vector_t mdata_hot_o,
    output logic          mdata_err_o,
    output entry_vector_t mrcpt_hot_o,
    output entry_vector_t maccept_hot_o,
    output entry_vector_t wsent_hot_o,
    output entry_vector_t txdone_hot_o,
    output entry_vector_t ack_hot_o,
    output entry_vector_t beat0_hot_o,
    output entry_vector_t beat1_hot_o,

    // errors
    output logic       err_valid_o,
    output err_event_t err_o,
    output logic       err_busy_o
);

  logic         rsp_ack;
  logic         rsp_unexpected;
  logic         dat_write;
  entry_index_t dat_entry;
  logic         dat_expected;
  logic         dat_unexpected;
  err_event_t   rsp_error;
  err_event_t   dat_error;
  logic         err_valid_q;
  err_event_t   err_q;
  logic         spill_valid_q;
  err_event_t   spill_q;

  // entry IDs stay below NumEntries, so the bits above the index are dropped
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_index_t entry_index(entry_id_t entry);
    return entry_index_t'(entry);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic entry_vector_t hot(logic valid, entry_id_t entry);
    entry_vector_t mask = '0;
    mask[entry_index(entry)] = valid;
    return mask;
  endfunction

  // filter and memory events
  always_comb begin
    update_done_hot_o = '0;
    alloc_done_hot_o  = '0;
    replay_hot_o      = '0;
    for (int unsigned bank = 0; bank < SfBanks; bank++) begin
      update_done_hot_o |= hot(
          sf_done_valid_i[bank] && sf_done_i[bank].kind == SfDoneUpdate, sf_done_i[bank].entry
      );
      alloc_done_hot_o |= hot(
          sf_done_valid_i[bank] && sf_done_i[bank].kind == SfDoneAlloc, sf_done_i[bank].entry
      );
      replay_hot_o |= hot(
          sf_done_valid_i[bank] && sf_done_i[bank].kind == SfDoneReplay, sf_done_i[bank].entry
      );
    end
  end

  assign mdata_hot_o = hot(mem_data_valid_i, mem_data_i.entry);
  assign mdata_err_o = mem_data_i.resp_err inside {RespErrDerr, RespErrNderr};
  assign mrcpt_hot_o = hot(mem_receipt_valid_i, mem_receipt_i.entry);
  assign maccept_hot_o = hot(mem_accept_valid_i, mem_accept_i.entry);
  assign wsent_hot_o = hot(mem_write_sent_valid_i, mem_write_sent_i.entry);
  assign txdone_hot_o = hot(tx_done_valid_i, tx_done_i);

  // CompAck; snoop responses belong to rhn_snoop
  assign rsp_ack = rsp_event_valid_i && rsp_event_i.opcode == RspCompAck && ack_wait_i[entry_index(
      rsp_event_i.entry
  )];
  assign rsp_unexpected = rsp_event_valid_i && !rsp_ack &&
                          !(rsp_event_i.opcode inside {RspSnpResp, RspSnpRespFwded});
  assign ack_hot_o = hot(rsp_ack, rsp_event_i.entry);

  // write data beats of a granted DBID
  assign dat_entry = entry_index(dat_event_i.entry);

  always_comb begin
    dat_write = dat_event_valid_i &&
                (dat_event_i.opcode inside {DatCopyBackWrData, DatNonCopyBackWrData});
    dat_expected = wdata_expect_i[dat_entry] &&
        (copy_back_i[dat_entry] == (dat_event_i.opcode == DatCopyBackWrData)) &&
        !(dat_event_i.data_id == 1'b0 ? beat0_i[dat_entry] : beat1_i[dat_entry]);
  end

  assign dat_unexpected = dat_event_valid_i && !(dat_write && dat_expected) &&
                          !(dat_event_i.opcode inside {DatSnpRespData, DatSnpRespDataPtl,
                                                       DatSnpRespDataFwded});
  assign beat0_hot_o = hot(
      dat_write && dat_expected && dat_event_i.data_id == 1'b0, dat_event_i.entry
  );
  assign beat1_hot_o = hot(
      dat_write && dat_expected && dat_event_i.data_id == 1'b1, dat_event_i.entry
  );

  // errors, a second one in the same cycle waits one cycle
  assign rsp_error = '{
          code: ErrUnexpectedRsp,
          node: rsp_event_i.src_id,
          txn_id: txn_id_t'(rsp_event_i.entry),
          entry: rsp_event_i.entry
      };
  assign dat_error = '{
          code: ErrUnexpectedDat,
          node: dat_event_i.src_id,
          txn_id: txn_id_t'(dat_event_i.entry),
          entry: dat_event_i.entry
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q   <= 1'b0;
      err_q         <= '0;
      spill_valid_q <= 1'b0;
      spill_q       <= '0;
    end else begin
      err_valid_q   <= spill_valid_q || rsp_unexpected || dat_unexpected;
      spill_valid_q <= 1'b0;
      if (spill_valid_q) begin
        err_q         <= spill_q;
        spill_valid_q <= rsp_unexpected || dat_unexpected;
        spill_q       <= rsp_unexpected ? rsp_error : dat_error;
      end else if (rsp_unexpected) begin
        err_q         <= rsp_error;
        spill_valid_q <= dat_unexpected;
        spill_q       <= dat_error;
      end else if (dat_unexpected) begin
        err_q <= dat_error;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;
  assign err_busy_o = err_valid_q || spill_valid_q;


  // checks
  `RHN_ASSERT_KNOWN(RspValidKnown, rsp_event_valid_i)
  `RHN_ASSERT_KNOWN(DatValidKnown, dat_event_valid_i)
  `RHN_COVER(TwoErrors, rsp_unexpected && dat_unexpected)
  `RHN_COVER(WriteBeat, dat_write && dat_expected)

endmodule
