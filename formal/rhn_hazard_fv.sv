module rhn_hazard_fv
  import rhn_pkg::*;
#(
    parameter int unsigned NumEntries = 8,
    parameter int unsigned LineBits   = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     ins_valid_i,
    input entry_id_t                ins_entry_i,
    input logic      [LineBits-1:0] ins_line_i,
    input logic                     retire_valid_i,
    input entry_id_t                retire_entry_i,
    input logic                     probe_valid_i,
    input logic      [LineBits-1:0] probe_line_i
);

  typedef logic [LineBits-1:0] short_line_t;
  typedef logic [NumEntries-1:0] vector_t;

  entry_mask_t head;
  logic probe_hit;

  // The unit compares lines for equality only, so a line domain of more values than entries plus
  // the probe covers every pattern of equal and different lines.
  rhn_hazard #(
      .NumEntries(NumEntries)
  ) u_hazard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ins_valid_i   (ins_valid_i),
      .ins_entry_i   (ins_entry_i),
      .ins_line_i    (line_t'(ins_line_i)),
      .retire_valid_i(retire_valid_i),
      .retire_entry_i(retire_entry_i),
      .head_o        (head),
      .probe_valid_i (probe_valid_i),
      .probe_line_i  (line_t'(probe_line_i)),
      .probe_hit_o   (probe_hit)
  );

  // reference: live entries and, per entry, the older live entries of its line
  vector_t live_q;
  short_line_t line_q[NumEntries];
  vector_t ahead_q[NumEntries];

  // older entries counted at insertion, and those retired since
  typedef logic [$clog2(NumEntries+1)-1:0] count_t;
  count_t ahead_count_q[NumEntries];
  count_t passed_q[NumEntries];
  // history register of the formal build, where the concurrent form uses |=>
  // verilator lint_off UNUSEDSIGNAL
  logic probe_expect_q;
  // verilator lint_on UNUSEDSIGNAL

  vector_t insert_sel;
  vector_t retire_sel;
  vector_t insert_same;
  vector_t probe_same;
  logic probe_expect_d;

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      insert_sel[i]  = ins_valid_i && ins_entry_i == entry_id_t'(i);
      retire_sel[i]  = retire_valid_i && retire_entry_i == entry_id_t'(i);
      insert_same[i] = live_q[i] && line_q[i] == ins_line_i;
      probe_same[i]  = live_q[i] && line_q[i] == probe_line_i;
    end
  end

  // an entry that retires in the probe cycle still hits
  assign probe_expect_d = probe_valid_i &&
      (probe_same != '0 || (ins_valid_i && ins_line_i == probe_line_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      for (int unsigned i = 0; i < NumEntries; i++) begin
        line_q[i] <= '0;
        ahead_q[i] <= '0;
        ahead_count_q[i] <= '0;
        passed_q[i] <= '0;
      end
      probe_expect_q <= 1'b0;
    end else begin
      live_q <= (live_q | insert_sel) & ~retire_sel;
      for (int unsigned i = 0; i < NumEntries; i++) begin
        if (insert_sel[i]) begin
          line_q[i] <= ins_line_i;
          ahead_q[i] <= insert_same & ~retire_sel;
          ahead_count_q[i] <= count_t'($countones(insert_same));
          passed_q[i] <= count_t'((insert_same & retire_sel) != '0);
        end else begin
          ahead_q[i]  <= ahead_q[i] & ~retire_sel;
          passed_q[i] <= passed_q[i] + count_t'((ahead_q[i] & retire_sel) != '0);
        end
      end
      probe_expect_q <= probe_expect_d;
    end
  end

  // checked conditions, read as flags by the formal build
  // verilator lint_off UNUSEDSIGNAL
  vector_t ready;
  logic head_clash;
  logic head_early;
  logic head_late;
  logic head_outside;
  vector_t bound_reached;
  logic bound_late;
  logic ahead_over;
  logic passed_wrong;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    head_clash = 1'b0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      ready[i] = live_q[i] && ahead_q[i] == '0;
      for (int unsigned j = i + 1; j < NumEntries; j++) begin
        head_clash = head_clash || (head[i] && head[j] && line_q[i] == line_q[j]);
      end
    end
  end

  assign head_early = (vector_t'(head) & ~ready) != '0;
  assign head_late = (ready & ~vector_t'(head)) != '0;
  assign head_outside = (head >> NumEntries) != '0;

  // an entry is head once the older entries it found at insertion have retired, and it never finds
  // more than NumEntries - 1
  always_comb begin
    ahead_over   = 1'b0;
    passed_wrong = 1'b0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      bound_reached[i] = live_q[i] && passed_q[i] == ahead_count_q[i];
      if (live_q[i]) begin
        ahead_over = ahead_over || 32'(ahead_count_q[i]) > NumEntries - 1;
        passed_wrong = passed_wrong ||
            32'(passed_q[i]) + $countones(ahead_q[i]) != 32'(ahead_count_q[i]);
      end
    end
  end

  assign bound_late = (bound_reached & ~vector_t'(head)) != '0;

  // Helper invariants tie the unit's rows to the reference, so that induction closes at a small
  // depth. Rows are compared only while live, because a free row keeps stale values.
  logic row_live_wrong;
  logic row_line_wrong;
  logic row_tail_wrong;
  logic row_pred_wrong;
  logic order_wrong;
  vector_t younger;

  always_comb begin
    row_live_wrong = vector_t'(u_hazard.live_q) != live_q;
    row_line_wrong = 1'b0;
    younger = '0;
    row_pred_wrong = 1'b0;
    order_wrong = 1'b0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (live_q[i]) begin
        row_line_wrong = row_line_wrong || u_hazard.line_q[i] != line_t'(line_q[i]);
        if (ahead_q[i] != '0) begin
          row_pred_wrong = row_pred_wrong || 32'(u_hazard.pred_q[i]) >= NumEntries ||
              ahead_q[i] != (ahead_q[u_hazard.pred_q[i][$clog2(NumEntries)-1:0]] |
              (vector_t'(1) << u_hazard.pred_q[i]));
        end
        order_wrong = order_wrong || ahead_q[i][i];
        for (int unsigned j = 0; j < NumEntries; j++) begin
          if (ahead_q[i][j]) begin
            order_wrong = order_wrong || !live_q[j] || line_q[j] != line_q[i] ||
                (ahead_q[j] & ~ahead_q[i]) != '0;
            younger[j] = 1'b1;
          end
          if (j != i && live_q[j] && line_q[j] == line_q[i]) begin
            order_wrong = order_wrong || ahead_q[i][j] == ahead_q[j][i];
          end
        end
      end
    end
    row_tail_wrong = vector_t'(u_hazard.tail_q) != (live_q & ~younger);
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // environment
  always_comb begin
    if (rst_ni) begin
      assume (!ins_valid_i || 32'(ins_entry_i) < NumEntries);
      assume ((insert_sel & live_q) == '0);
      assume (!retire_valid_i || 32'(retire_entry_i) < NumEntries);
      assume ((retire_sel & ~live_q) == '0);
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      one_head_per_line : assert (!head_clash);
      head_waits_for_older : assert (!head_early);
      head_when_older_retired : assert (!head_late);
      head_in_range : assert (!head_outside);
      probe_matches_live : assert (probe_hit == probe_expect_q);
      live_rows : assert (!row_live_wrong);
      line_rows : assert (!row_line_wrong);
      tail_rows : assert (!row_tail_wrong);
      pred_rows : assert (!row_pred_wrong);
      arrival_order : assert (!order_wrong);
      head_within_bound : assert (!bound_late);
      ahead_bounded : assert (!ahead_over);
      passed_counts : assert (!passed_wrong);
    end
  end

  // reachability of the checked cases
  vector_t handover;
  logic back_to_back;
  logic [LineBits-1:0] last_line_q;
  logic last_insert_q;

  always_ff @(posedge clk_i) begin
    last_insert_q <= rst_ni && ins_valid_i;
    last_line_q   <= ins_line_i;
  end

  // the second insertion compares against the first one's row, written a cycle earlier
  assign back_to_back = ins_valid_i && last_insert_q && last_line_q == ins_line_i;

  always_comb begin
    for (int unsigned i = 0; i < NumEntries; i++) begin
      handover[i] = live_q[i] && retire_valid_i && ahead_q[i] == retire_sel;
    end
  end

  always_comb begin
    if (rst_ni) begin
      handover_seen : cover (handover != '0);
      full_chain_seen : cover ($countones(ahead_q[NumEntries-1]) == NumEntries - 1);
      tail_retires_in_compare_seen : cover (u_hazard.behind_retiring && !u_hazard.retiring_head);
      head_tail_retires_in_compare_seen :
      cover (u_hazard.behind_retiring && u_hazard.retiring_head);
      probe_hit_seen : cover (probe_hit);
      back_to_back_seen : cover (back_to_back && $countones(insert_same) >= 2);
      bound_of_three_seen : cover (bound_reached[0] && ahead_count_q[0] == count_t'(3));
    end
  end
`else
  // environment
  insert_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    ins_valid_i |-> 32'(ins_entry_i) < NumEntries && (insert_sel & live_q) == '0);
  retire_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_i |-> 32'(retire_entry_i) < NumEntries && (retire_sel & ~live_q) == '0);

  // properties
  one_head_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_clash);
  head_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_outside);
  probe_hit_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_expect_d |=> probe_hit);
  probe_hit_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !probe_expect_d |=> !probe_hit);

  live_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !row_live_wrong);
  line_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !row_line_wrong);
  tail_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !row_tail_wrong);
  pred_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !row_pred_wrong);
  arrival_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_wrong);
  ahead_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ahead_over);
  passed_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !passed_wrong);

  for (genvar i = 0; i < NumEntries; i++) begin : gen_entry
    head_waits_for_older :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head[i] |-> live_q[i] && ahead_q[i] == '0);
    head_when_older_retired :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q[i] && ahead_q[i] == '0 |-> head[i]);
    head_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q[i] && passed_q[i] == ahead_count_q[i] |-> head[i]);
  end
`endif

endmodule
