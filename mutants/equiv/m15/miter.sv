// gold rhn_flow and the row's copy (rhn_flow_gate) side by side
module rhn_flow_miter
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        alloc_valid_i,
    input alloc_t      alloc_i,
    input entry_mask_t head_i,

    input logic                     sf_lookup_ready_i,
    input logic                     sf_update_ready_i,
    input logic                     sf_res_valid_i,
    input sf_result_t               sf_res_i,
    input logic       [SfBanks-1:0] sf_done_valid_i,
    input sf_done_t   [SfBanks-1:0] sf_done_i,

    input logic       rsp_event_valid_i,
    input rsp_event_t rsp_event_i,
    input logic       dat_event_valid_i,
    input dat_event_t dat_event_i,

    input logic        snp_job_ready_i,
    input logic        snp_done_valid_i,
    input snp_result_t snp_done_i,

    input logic       mem_read_ready_i,
    input logic       mem_write_ready_i,
    input logic       mem_data_valid_i,
    input mem_event_t mem_data_i,
    input logic       mem_receipt_valid_i,
    input mem_event_t mem_receipt_i,
    input logic       mem_accept_valid_i,
    input mem_event_t mem_accept_i,
    input logic       mem_write_sent_valid_i,
    input mem_event_t mem_write_sent_i,

    input logic      rsp_ready_i,
    input logic      tx_job_ready_i,
    input logic      tx_done_valid_i,
    input entry_id_t tx_done_i
);

  typedef struct packed {
    logic           sf_lookup_valid;
    sf_req_t        sf_lookup;
    logic           sf_update_valid;
    sf_req_t        sf_update;
    logic           snp_job_valid;
    snp_job_t       snp_job;
    logic           mem_read_valid;
    mem_read_job_t  mem_read;
    logic           mem_write_valid;
    mem_write_job_t mem_write;
    logic           rsp_valid;
    rsp_flit_t      rsp_flit;
    logic           tx_job_valid;
    dbuf_tx_job_t   tx_job;
    logic           retire_valid;
    entry_id_t      retire;
    logic           err_valid;
    err_event_t     err;
    logic           idle;
  } ports_t;

  ports_t gold;
  ports_t gate;

  // both copies
  rhn_flow #(
      .NumEntries(NumEntries)
  ) u_gold (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sf_lookup_valid_o(gold.sf_lookup_valid),
      .sf_lookup_o      (gold.sf_lookup),
      .sf_update_valid_o(gold.sf_update_valid),
      .sf_update_o      (gold.sf_update),
      .snp_job_valid_o  (gold.snp_job_valid),
      .snp_job_o        (gold.snp_job),
      .mem_read_valid_o (gold.mem_read_valid),
      .mem_read_o       (gold.mem_read),
      .mem_write_valid_o(gold.mem_write_valid),
      .mem_write_o      (gold.mem_write),
      .rsp_valid_o      (gold.rsp_valid),
      .rsp_flit_o       (gold.rsp_flit),
      .tx_job_valid_o   (gold.tx_job_valid),
      .tx_job_o         (gold.tx_job),
      .retire_valid_o   (gold.retire_valid),
      .retire_o         (gold.retire),
      .err_valid_o      (gold.err_valid),
      .err_o            (gold.err),
      .idle_o           (gold.idle),
      .*
  );

  rhn_flow_gate #(
      .NumEntries(NumEntries)
  ) u_gate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sf_lookup_valid_o(gate.sf_lookup_valid),
      .sf_lookup_o      (gate.sf_lookup),
      .sf_update_valid_o(gate.sf_update_valid),
      .sf_update_o      (gate.sf_update),
      .snp_job_valid_o  (gate.snp_job_valid),
      .snp_job_o        (gate.snp_job),
      .mem_read_valid_o (gate.mem_read_valid),
      .mem_read_o       (gate.mem_read),
      .mem_write_valid_o(gate.mem_write_valid),
      .mem_write_o      (gate.mem_write),
      .rsp_valid_o      (gate.rsp_valid),
      .rsp_flit_o       (gate.rsp_flit),
      .tx_job_valid_o   (gate.tx_job_valid),
      .tx_job_o         (gate.tx_job),
      .retire_valid_o   (gate.retire_valid),
      .retire_o         (gate.retire),
      .err_valid_o      (gate.err_valid),
      .err_o            (gate.err),
      .idle_o           (gate.idle),
      .*
  );

  // port comparison
  logic same;

  assign same = gold.sf_lookup_valid == gate.sf_lookup_valid &&
      (!gold.sf_lookup_valid || gold.sf_lookup == gate.sf_lookup) &&
      gold.sf_update_valid == gate.sf_update_valid &&
      (!gold.sf_update_valid || gold.sf_update == gate.sf_update) &&
      gold.snp_job_valid == gate.snp_job_valid &&
      (!gold.snp_job_valid || gold.snp_job == gate.snp_job) &&
      gold.mem_read_valid == gate.mem_read_valid &&
      (!gold.mem_read_valid || gold.mem_read == gate.mem_read) &&
      gold.mem_write_valid == gate.mem_write_valid &&
      (!gold.mem_write_valid || gold.mem_write == gate.mem_write) &&
      gold.rsp_valid == gate.rsp_valid &&
      (!gold.rsp_valid || gold.rsp_flit == gate.rsp_flit) &&
      gold.tx_job_valid == gate.tx_job_valid &&
      (!gold.tx_job_valid || gold.tx_job == gate.tx_job) &&
      gold.retire_valid == gate.retire_valid &&
      (!gold.retire_valid || gold.retire == gate.retire) &&
      gold.err_valid == gate.err_valid &&
      (!gold.err_valid || gold.err == gate.err) &&
      gold.idle == gate.idle;

  // entries as the neighbours see them, from the gold ports
  entry_mask_t live_q;
  entry_mask_t snoop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      snoop_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < MaxEntries; entry++) begin
        if (gold.retire_valid && gold.retire == entry_id_t'(entry)) begin
          live_q[entry] <= 1'b0;
        end
        if (alloc_valid_i && alloc_i.entry == entry_id_t'(entry)) begin
          live_q[entry] <= 1'b1;
        end

        if (snp_done_valid_i && snp_done_i.entry == entry_id_t'(entry)) begin
          snoop_q[entry] <= 1'b0;
        end
        if (gold.snp_job_valid && snp_job_ready_i && gold.snp_job.entry == entry_id_t'(entry)) begin
          snoop_q[entry] <= 1'b1;
        end
      end
    end
  end

  // port rules
  always_comb begin
    if (rst_ni) begin
      assume (!alloc_valid_i || !live_q[alloc_i.entry]);
      assume (!snp_done_valid_i || snoop_q[snp_done_i.entry]);
    end
  end

  // Strengthening for the induction, proved together with the ports. The two plans may differ
  // only in update_invalidate of an entry without a pending UPDATE, and an UPDATE is set pending
  // only by the decision or the snoop outcome, which write the field in the same cycle.
  logic held;

  always_comb begin
    held = u_gold.u_jobs.u_update_queue.hold_job_q == u_gate.u_jobs.u_update_queue.hold_job_q;
    if (u_gold.alloc_valid_q) begin
      held = held && !u_gold.u_engine.update_pend_q[u_gold.alloc_q.entry] &&
          !u_gold.u_engine.lookup_wait_q[u_gold.alloc_q.entry] &&
          !u_gold.u_engine.snp_wait_q[u_gold.alloc_q.entry] && !snoop_q[u_gold.alloc_q.entry];
    end
    if (u_gold.u_jobs.u_update_queue.pick_valid_q) begin
      held = held && (u_gold.u_engine.realloc_pend_q[u_gold.u_jobs.u_update_queue.pick_entry_q] ||
          u_gold.u_engine.update_pend_q[u_gold.u_jobs.u_update_queue.pick_entry_q]);
    end
    for (int unsigned entry = 0; entry < MaxEntries; entry++) begin
      held = held && (u_gold.plan_q[entry].update_invalidate ==
          u_gate.plan_q[entry].update_invalidate || !u_gold.u_engine.update_pend_q[entry]);
      held = held && (u_gold.u_engine.live_q[entry] || !u_gold.u_engine.update_pend_q[entry] &&
          !u_gold.u_engine.lookup_wait_q[entry] && !u_gold.u_engine.snp_wait_q[entry]);
      held = held && (u_gold.u_engine.snp_wait_q[entry] || !snoop_q[entry]);
      held = held && (live_q[entry] || !u_gold.u_engine.live_q[entry]);
    end
  end

  // outputs
  always_comb begin
    if (rst_ni) begin
`ifdef PORTS_ONLY
      assert (same);
`else
      assert (same && held);
`endif
    end
  end

endmodule
