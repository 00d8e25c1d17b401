module rhn_ingress_retry_fv
  import rhn_pkg::*;
#(
    localparam int unsigned CountWidth = $clog2(MaxEntries + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           retry_valid_i,
    input requester_id_t                  retry_requester_i,
    input logic                           consume_valid_i,
    input requester_id_t                  consume_requester_i,
    input logic                           grant_enable_i,
    input logic          [CountWidth-1:0] general_free_i,
    // verilator lint_off UNUSEDSIGNAL
    input requester_id_t                  watch_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned OwedWidth = 7;
  localparam int unsigned RankWidth = 5;
  localparam int unsigned ClassIo = 1;
  localparam logic [OwedWidth-1:0] OwedMax = '1;

  typedef logic [OwedWidth-1:0] owed_t;
  typedef logic [RankWidth-1:0] rank_t;

  logic [NumClasses-1:0] waiting;
  requester_mask_t reserved_mask;
  logic [CountWidth-1:0] reserved;
  logic grant_valid;
  requester_id_t grant_requester;
  p_crd_type_e grant_class;

  rhn_ingress_retry u_retry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .retry_valid_i      (retry_valid_i),
      .retry_requester_i  (retry_requester_i),
      .consume_valid_i    (consume_valid_i),
      .consume_requester_i(consume_requester_i),
      .grant_enable_i     (grant_enable_i),
      .general_free_i     (general_free_i),
      .waiting_o          (waiting),
      .reserved_mask_o    (reserved_mask),
      .reserved_o         (reserved),
      .grant_valid_o      (grant_valid),
      .grant_requester_o  (grant_requester),
      .grant_class_o      (grant_class)
  );

  // reference: per requester the retries not yet granted and its rank among the waiting
  // requesters of its class (0 is the oldest), per class the number waiting, and the class of the
  // last grant
  logic [NumRequesters-1:0] requester_io;
  logic grant_io;
  logic retry_io;
  logic retry_new;
  logic rejoin;
  owed_t owed_q[NumRequesters];
  rank_t rank_q[NumRequesters];
  rank_t length_q[NumClasses];
  requester_mask_t owing;
  logic last_io_q;

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      requester_io[r] = !is_cluster(node_id_t'(r));
      owing[r] = owed_q[r] != '0;
    end
  end

  assign grant_io = !is_cluster(node_id_t'(grant_requester));
  assign retry_io = !is_cluster(node_id_t'(retry_requester_i));
  assign retry_new = retry_valid_i && owed_q[retry_requester_i] == '0;
  assign rejoin = grant_valid && owed_q[grant_requester] > owed_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        owed_q[r] <= '0;
        rank_q[r] <= '0;
      end
      for (int unsigned c = 0; c < NumClasses; c++) begin
        length_q[c] <= '0;
      end
      last_io_q <= 1'b1;
    end else begin
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        owed_q[r] <= owed_q[r] + owed_t'(retry_valid_i && retry_requester_i == requester_id_t'(r))
            - owed_t'(grant_valid && grant_requester == requester_id_t'(r));
        if (retry_new && retry_requester_i == requester_id_t'(r)) begin
          rank_q[r] <= length_q[retry_io];
        end else if (grant_valid && grant_requester == requester_id_t'(r)) begin
          rank_q[r] <= length_q[grant_io] - rank_t'(1);
        end else if (grant_valid && requester_io[r] == grant_io && owing[r]) begin
          rank_q[r] <= rank_q[r] - rank_t'(1);
        end
      end
      if (retry_new) begin
        length_q[retry_io] <= length_q[retry_io] + rank_t'(1);
      end
      if (grant_valid && !rejoin) begin
        length_q[grant_io] <= length_q[grant_io] - rank_t'(1);
      end
      if (grant_valid) begin
        last_io_q <= grant_io;
      end
    end
  end

  // Formal watches one requester, chosen freely by watch_i and held for the whole run, which
  // covers every requester at once. Simulation watches all of them.
`ifdef FORMAL
  localparam int unsigned NumWatched = 1;

  requester_id_t watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end
`else
  localparam int unsigned NumWatched = NumRequesters;
`endif

  // requesters granted since a watched one joined its queue or was last granted
  requester_id_t watched[NumWatched];
  requester_mask_t granted_q[NumWatched];
  logic [NumWatched-1:0] watched_waits;
  logic [NumWatched-1:0] watched_granted;

  always_comb begin
    for (int unsigned w = 0; w < NumWatched; w++) begin
`ifdef FORMAL
      watched[w] = watch_i;
`else
      watched[w] = requester_id_t'(w);
`endif
      watched_waits[w]   = owing[watched[w]];
      watched_granted[w] = grant_valid && grant_requester == watched[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWatched; w++) begin
        granted_q[w] <= '0;
      end
    end else begin
      for (int unsigned w = 0; w < NumWatched; w++) begin
        if (watched_waits[w] && !watched_granted[w]) begin
          granted_q[w] <= granted_q[w] |
              (grant_valid ? requester_mask_t'(1) << grant_requester : '0);
        end else begin
          granted_q[w] <= '0;
        end
      end
    end
  end

  // grants to other requesters since a watched one joined its queue, split by class, and the rank
  // it joined at
  typedef logic [5:0] passed_t;

  passed_t same_q[NumWatched];
  passed_t other_q[NumWatched];
  rank_t join_rank_q[NumWatched];
  rank_t class_size[NumWatched];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWatched; w++) begin
        same_q[w] <= '0;
        other_q[w] <= '0;
        join_rank_q[w] <= '0;
      end
    end else begin
      for (int unsigned w = 0; w < NumWatched; w++) begin
        if (!watched_waits[w] || watched_granted[w]) begin
          same_q[w]  <= '0;
          other_q[w] <= '0;
        end else if (grant_valid && grant_io == requester_io[watched[w]]) begin
          same_q[w] <= same_q[w] + passed_t'(1);
        end else if (grant_valid) begin
          other_q[w] <= other_q[w] + passed_t'(1);
        end
        if (retry_new && retry_requester_i == watched[w]) begin
          join_rank_q[w] <= length_q[requester_io[watched[w]]];
        end else if (watched_granted[w] && rejoin) begin
          join_rank_q[w] <= length_q[requester_io[watched[w]]] - rank_t'(1);
        end
      end
    end
  end

  // checked conditions, read as flags by the formal build
  // verilator lint_off UNUSEDSIGNAL
  logic grant_not_oldest;
  logic waiting_wrong;
  logic [NumWatched-1:0] second_grant;
  logic [NumWatched-1:0] class_skipped;
  logic [NumWatched-1:0] grant_withheld;
  logic [NumWatched-1:0] bound_exceeded;
  logic [NumWatched-1:0] passed_wrong;
  // verilator lint_on UNUSEDSIGNAL

  assign grant_not_oldest = grant_valid &&
      (!owing[grant_requester] || rank_q[grant_requester] != '0 ||
       grant_class != (grant_io ? PCrdIo : PCrdCluster));
  assign waiting_wrong = waiting[0] != (length_q[0] != '0) ||
      waiting[ClassIo] != (length_q[ClassIo] != '0);

  always_comb begin
    for (int unsigned w = 0; w < NumWatched; w++) begin
      // a rival of the same class granted twice in one wait
      second_grant[w] = watched_waits[w] && grant_valid &&
          grant_io == requester_io[watched[w]] && granted_q[w][grant_requester];

      // two grants in a row to the other class while this one waits
      class_skipped[w] = watched_waits[w] && grant_valid &&
          grant_io != requester_io[watched[w]] && last_io_q == grant_io;

      grant_withheld[w] = watched_waits[w] && grant_enable_i && general_free_i > reserved &&
          !grant_valid;

      // Every grant to another requester in a wait takes one freed general entry, so the bound
      // on grants is also the bound on freed entries before the watched grant.
      class_size[w] = requester_io[watched[w]] ? rank_t'(NumIo) : rank_t'(NumClusters);
      bound_exceeded[w] = watched_waits[w] &&
          (32'(same_q[w]) + 32'(other_q[w]) > 2 * 32'(join_rank_q[w]) + 1 ||
           join_rank_q[w] >= class_size[w]);

      // Other-class grants lead own-class grants by at most one, and only right after one of
      // them. Own-class grants to others lower the watched rank one by one.
      passed_wrong[w] = watched_waits[w] &&
          (32'(other_q[w]) > 32'(same_q[w]) + 1 ||
           (other_q[w] == same_q[w] + passed_t'(1) && last_io_q == requester_io[watched[w]]) ||
           32'(same_q[w]) + 32'(rank_q[watched[w]]) != 32'(join_rank_q[w]));
    end
  end

  // Helper invariants: the reference ranks are consistent, every waiting requester sits in the
  // slot its rank names, and the rivals granted during a wait rank behind the watched requester.
  // The slot each waiting requester was written to is tracked as well, so that no step of the
  // induction has to add a rank to a queue pointer. They let induction close at a small depth.
  localparam int unsigned ClusterPtrWidth = $clog2(NumClusters);
  localparam int unsigned IoPtrWidth = $clog2(NumIo);

  typedef logic [ClusterPtrWidth-1:0] slot_t;

  slot_t slot_index_q[NumRequesters];

  // Running counts of waiting requesters over the requester index, kept as state, tie each queue
  // length to the waiting set one requester at a time. A single count over the whole class would
  // leave the solver a pigeonhole argument when a queue is full.
  rank_t prefix_q[NumRequesters];
  requester_mask_t owing_set;
  requester_mask_t owing_clear;

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      owing_set[r]   = retry_new && retry_requester_i == requester_id_t'(r);
      owing_clear[r] = grant_valid && !rejoin && grant_requester == requester_id_t'(r);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        slot_index_q[r] <= '0;
        prefix_q[r] <= '0;
      end
    end else begin
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        for (int unsigned q = 0; q <= r; q++) begin
          if (requester_io[q] == requester_io[r] && owing_set[q]) begin
            prefix_q[r] <= prefix_q[r] + rank_t'(1);
          end
          if (requester_io[q] == requester_io[r] && owing_clear[q]) begin
            prefix_q[r] <= prefix_q[r] - rank_t'(1);
          end
        end
      end
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        if ((retry_new && retry_requester_i == requester_id_t'(r)) ||
            (rejoin && grant_requester == requester_id_t'(r))) begin
          slot_index_q[r] <= requester_io[r] ? slot_t'(u_retry.u_io_queue.tail_q) :
              u_retry.u_cluster_queue.tail_q;
        end
      end
    end
  end

  logic rank_wrong;
  logic slot_wrong;
  logic [NumWatched-1:0] order_wrong;
  logic [NumClusters-1:0] cluster_used;
  logic [NumIo-1:0] io_used;

  always_comb begin
    rank_wrong = prefix_q[NumClusters-1] != length_q[0] ||
        prefix_q[NumRequesters-1] != length_q[ClassIo] || last_io_q != u_retry.last_io_q;
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      if (r == 0 || r == NumClusters) begin
        rank_wrong = rank_wrong || prefix_q[r] != rank_t'(owing[r]);
      end else begin
        rank_wrong = rank_wrong || prefix_q[r] != prefix_q[r-1] + rank_t'(owing[r]) ||
            32'(prefix_q[r]) > (r < NumClusters ? r + 1 : r + 1 - NumClusters);
      end
    end
    slot_wrong = u_retry.u_cluster_queue.count_q != length_q[0] ||
        32'(u_retry.u_io_queue.count_q) != 32'(length_q[ClassIo]) ||
        u_retry.u_cluster_queue.tail_q != u_retry.u_cluster_queue.head_q +
        ClusterPtrWidth'(length_q[0]) ||
        u_retry.u_io_queue.tail_q != u_retry.u_io_queue.head_q + IoPtrWidth'(length_q[ClassIo]);

    // Every waiting requester sits in the slot it was written to, at its rank behind the head,
    // and every occupied slot holds the waiting requester that names it. The checks loop over
    // constant slots and requesters, because a solver handles a queue entry used as an index
    // into the requester state badly.
    for (int unsigned i = 0; i < NumClusters; i++) begin
      cluster_used[i] = 32'(slot_t'(i) - u_retry.u_cluster_queue.head_q) < 32'(length_q[0]);
      slot_wrong = slot_wrong || (cluster_used[i] &&
          u_retry.u_cluster_queue.slot_q[i] >= requester_id_t'(NumClusters));
    end
    for (int unsigned i = 0; i < NumIo; i++) begin
      io_used[i] = 32'(IoPtrWidth'(i) - u_retry.u_io_queue.head_q) < 32'(length_q[ClassIo]);
      slot_wrong = slot_wrong || (io_used[i] &&
          (u_retry.u_io_queue.slot_q[i] < requester_id_t'(NumClusters) ||
           u_retry.u_io_queue.slot_q[i] >= requester_id_t'(NumRequesters)));
    end
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      rank_wrong = rank_wrong || u_retry.owed_q[r] != owed_q[r] ||
          (owing[r] && rank_q[r] >= length_q[requester_io[r]]);
      if (r < NumClusters) begin
        slot_wrong = slot_wrong || (owing[r] && slot_index_q[r] - u_retry.u_cluster_queue.head_q !=
            ClusterPtrWidth'(rank_q[r]));
        for (int unsigned i = 0; i < NumClusters; i++) begin
          slot_wrong = slot_wrong ||
              (owing[r] && slot_index_q[r] == slot_t'(i) &&
               u_retry.u_cluster_queue.slot_q[i] != requester_id_t'(r)) ||
              (cluster_used[i] && u_retry.u_cluster_queue.slot_q[i] == requester_id_t'(r) &&
               (!owing[r] || slot_index_q[r] != slot_t'(i)));
        end
      end else begin
        slot_wrong = slot_wrong || (owing[r] && (slot_index_q[r] >= slot_t'(NumIo) ||
            IoPtrWidth'(slot_index_q[r]) - u_retry.u_io_queue.head_q != IoPtrWidth'(rank_q[r])));
        for (int unsigned i = 0; i < NumIo; i++) begin
          slot_wrong = slot_wrong ||
              (owing[r] && slot_index_q[r] == slot_t'(i) &&
               u_retry.u_io_queue.slot_q[i] != requester_id_t'(r)) ||
              (io_used[i] && u_retry.u_io_queue.slot_q[i] == requester_id_t'(r) &&
               (!owing[r] || slot_index_q[r] != slot_t'(i)));
        end
      end
    end

    for (int unsigned w = 0; w < NumWatched; w++) begin
      order_wrong[w] = 1'b0;
      for (int unsigned s = 0; s < NumRequesters; s++) begin
        order_wrong[w] = order_wrong[w] || (watched_waits[w] && granted_q[w][s] && owing[s] &&
            requester_io[s] == requester_io[watched[w]] && rank_q[s] <= rank_q[watched[w]]);
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q);
    end
  end

  // environment, as ingress drives it
  always_comb begin
    if (rst_ni) begin
      assume (watch_i < requester_id_t'(NumRequesters));
      assume (!retry_valid_i || retry_requester_i < requester_id_t'(NumRequesters));
      assume (!retry_valid_i || owed_q[retry_requester_i] != OwedMax);
      assume (!(retry_valid_i && grant_valid));
      assume (!consume_valid_i || consume_requester_i < requester_id_t'(NumRequesters));
      assume (!consume_valid_i || reserved_mask[consume_requester_i]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      grant_to_oldest : assert (!grant_not_oldest);
      waiting_matches : assert (!waiting_wrong);
      no_second_grant_while_waiting : assert (second_grant == '0);
      classes_alternate : assert (class_skipped == '0);
      grant_when_entry_free : assert (grant_withheld == '0);
      ranks_consistent : assert (!rank_wrong);
      slots_hold_ranks : assert (!slot_wrong);
      granted_behind_watched : assert (order_wrong == '0);
      grant_within_bound : assert (bound_exceeded == '0);
      passed_counts : assert (passed_wrong == '0);
    end
  end

  // reachability of the checked cases
  always_comb begin
    if (rst_ni) begin
      rival_granted_seen : cover (watched_waits[0] && granted_q[0] != '0 && watched_granted[0]);
      rejoin_seen : cover (watched_granted[0] && rejoin && length_q[0] > rank_t'(1));
      full_bound_seen :
      cover (watched_granted[0] && 32'(same_q[0]) + 32'(other_q[0]) == 2 * 32'(class_size[0]) - 1);
      io_waits_seen :
      cover (watched_waits[0] && requester_io[watched[0]] && grant_valid && !grant_io);
    end
  end
`else
  // environment, as ingress drives it
  retry_known :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    retry_valid_i |-> retry_requester_i < requester_id_t'(NumRequesters));
  retry_owed_bound :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    retry_valid_i |-> owed_q[retry_requester_i] != OwedMax);
  retry_not_with_grant :
  assume property (@(posedge clk_i) disable iff (!rst_ni) retry_valid_i |-> !grant_valid);
  consume_reserved :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    consume_valid_i |-> consume_requester_i < requester_id_t'(NumRequesters) &&
    reserved_mask[consume_requester_i]);

  grant_to_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_valid |-> owing[grant_requester] && rank_q[grant_requester] == '0 &&
    grant_class == (grant_io ? PCrdIo : PCrdCluster));
  waiting_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !waiting_wrong);
  ranks_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rank_wrong);
  slots_hold_ranks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_wrong);

  for (genvar w = 0; w < NumWatched; w++) begin : gen_watched
    no_second_grant_while_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched_waits[w] && grant_valid && grant_io == requester_io[watched[w]] |->
      !granted_q[w][grant_requester]);
    classes_alternate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched_waits[w] && grant_valid && grant_io != requester_io[watched[w]] |->
      last_io_q != grant_io);
    grant_when_entry_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched_waits[w] && grant_enable_i && general_free_i > reserved |-> grant_valid);
    granted_behind_watched :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !order_wrong[w]);
    grant_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      watched_waits[w] |-> 32'(same_q[w]) + 32'(other_q[w]) <= 2 * 32'(join_rank_q[w]) + 1 &&
      join_rank_q[w] < class_size[w]);
    passed_counts :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !passed_wrong[w]);
  end
`endif

endmodule
