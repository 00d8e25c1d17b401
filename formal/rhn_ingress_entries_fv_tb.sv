module rhn_ingress_entries_fv_tb;

  import rhn_pkg::*;

  localparam int unsigned NumEntries = 12;
  localparam int unsigned Cycles = 200000;

  logic clk;
  // the testbench samples the reset that the units take asynchronously
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET
  logic walk_active;
  logic victim_valid;
  logic walk_bi_valid;
  logic req_valid;
  logic req_resend;
  requester_id_t req_requester;
  logic retry_valid;
  requester_id_t retry_requester;
  logic grant_enable;
  logic retire_valid;
  entry_id_t retire_entry;

  rhn_ingress_entries_fv #(
      .NumEntries   (NumEntries),
      .VictimReserve(4),
      .WalkerPool   (4)
  ) u_fv (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .walk_active_i    (walk_active),
      .victim_valid_i   (victim_valid),
      .walk_bi_valid_i  (walk_bi_valid),
      .req_valid_i      (req_valid),
      .req_resend_i     (req_resend),
      .req_requester_i  (req_requester),
      .retry_valid_i    (retry_valid),
      .retry_requester_i(retry_requester),
      .grant_enable_i   (grant_enable),
      .retire_valid_i   (retire_valid),
      .retire_entry_i   (retire_entry)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed;
  int unsigned backed_full;
  int unsigned resends;
  int unsigned all_live;
  int unsigned retire_rate;

  // pick a random set bit of a mask, or none
  function automatic int pick(logic [NumEntries-1:0] mask);
    int unsigned start;
    start = $urandom % NumEntries;
    for (int unsigned k = 0; k < NumEntries; k++) begin
      if (mask[(start+k)%NumEntries]) begin
        return int'((start + k) % NumEntries);
      end
    end
    return -1;
  endfunction

  // stimulus, changed on the falling edge
  initial begin
    int chosen;
    int start;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    backed_full = 0;
    resends = 0;
    all_live = 0;
    retire_rate = 4;
    rst_n = 1'b0;
    walk_active = 1'b0;
    victim_valid = 1'b0;
    walk_bi_valid = 1'b0;
    req_valid = 1'b0;
    req_resend = 1'b0;
    req_requester = '0;
    retry_valid = 1'b0;
    retry_requester = '0;
    grant_enable = 1'b0;
    retire_valid = 1'b0;
    retire_entry = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = ($urandom % 20000) != 0;
      if ($urandom % 300 == 0) begin
        walk_active = !walk_active;
      end

      // retirement rate changes in phases, so the tracker both fills and drains
      if (cycle % 1000 == 0) begin
        retire_rate = 2 + $urandom % 12;
      end
      retire_valid = 1'b0;
      chosen = pick(u_fv.live_q);
      if (chosen >= 0 && ($urandom % retire_rate) == 0) begin
        retire_valid = 1'b1;
        retire_entry = entry_id_t'(chosen);
      end

      victim_valid = u_fv.reserve_count != '0 && ($urandom % 16) == 0;
      walk_bi_valid = walk_active && ($urandom % 4) == 0;
      grant_enable = ($urandom % 3) != 0;

      // a holder of a reservation resends, others send new requests
      req_valid = ($urandom % 2) != 0;
      req_resend = 1'b0;
      req_requester = requester_id_t'($urandom % NumRequesters);
      start = int'($urandom % NumRequesters);
      for (int k = 0; k < NumRequesters; k++) begin
        if (!req_resend && u_fv.reserved_mask[(start+k)%NumRequesters] && ($urandom % 2) != 0) begin
          req_resend = 1'b1;
          req_requester = requester_id_t'((start + k) % NumRequesters);
        end
      end
      #1;

      // a RetryAck never meets a grant, as in ingress
      retry_requester = requester_id_t'($urandom % NumRequesters);
      retry_valid = !u_fv.grant_valid && u_fv.owed_q[retry_requester] != '1 && ($urandom % 3) == 0;
    end
    $display("entries harness: seed %0d, %0d cycles, %0d resends, %0d all reserved, %0d all live",
             seed, Cycles, resends, backed_full, all_live);
    if (resends == 0 || backed_full == 0 || all_live == 0) begin
      $fatal(1, "entries harness: stimulus missed its targets");
    end
    $finish;
  end

  // stimulus reach
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.resend_take) begin
        resends <= resends + 1;
      end
      if (u_fv.reserved_count == u_fv.general_count && u_fv.reserved_count != '0) begin
        backed_full <= backed_full + 1;
      end
      if (u_fv.live_q == '1) begin
        all_live <= all_live + 1;
      end
    end
  end

endmodule
