module rhn_ingress_retry_fv_tb;

  import rhn_pkg::*;

  localparam int unsigned CountWidth = $clog2(MaxEntries + 1);
  localparam int unsigned Cycles = 100000;

  logic clk;
  // the testbench samples the reset that the units take asynchronously
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET
  logic retry_valid;
  requester_id_t retry_requester;
  logic consume_valid;
  requester_id_t consume_requester;
  logic grant_enable;
  logic [CountWidth-1:0] general_free;

  rhn_ingress_retry_fv u_fv (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .retry_valid_i      (retry_valid),
      .retry_requester_i  (retry_requester),
      .consume_valid_i    (consume_valid),
      .consume_requester_i(consume_requester),
      .grant_enable_i     (grant_enable),
      .general_free_i     (general_free),
      .watch_i            ('0)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned seed;
  int unsigned rejoins;
  int unsigned both_waiting;
  int unsigned rival_grants;
  int unsigned longest_wait;

  // stimulus, changed on the falling edge, where a RetryAck never meets a grant as in ingress
  initial begin
    int start;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    rejoins = 0;
    both_waiting = 0;
    rival_grants = 0;
    longest_wait = 0;
    rst_n = 1'b0;
    retry_valid = 1'b0;
    retry_requester = '0;
    consume_valid = 1'b0;
    consume_requester = '0;
    grant_enable = 1'b0;
    general_free = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = ($urandom % 20000) != 0;
      grant_enable = ($urandom % 3) == 0;
      general_free = CountWidth'($urandom % 12);

      // a resend uses one reservation of its requester
      consume_valid = 1'b0;
      start = int'($urandom % NumRequesters);
      for (int k = 0; k < NumRequesters; k++) begin
        if (!consume_valid && u_fv.reserved_mask[(start+k)%NumRequesters] &&
            ($urandom % 2) != 0) begin
          consume_valid = 1'b1;
          consume_requester = requester_id_t'((start + k) % NumRequesters);
        end
      end
      #1;

      // retries come from a few busy requesters and, now and then, from any
      if ($urandom % 4 == 0) begin
        retry_requester = requester_id_t'($urandom % NumRequesters);
      end else begin
        retry_requester = requester_id_t'(($urandom % 2 == 0) ? $urandom % 4 : 16 + $urandom % 2);
      end
      retry_valid = !u_fv.grant_valid && u_fv.owed_q[retry_requester] < 7'd100 &&
          ($urandom % 2) != 0;
    end
    $display("retry harness: seed %0d, %0d cycles, %0d rejoins, %0d both waiting, %0d rival grants",
             seed, Cycles, rejoins, both_waiting, rival_grants);
    $display("retry harness: longest wait %0d grants to others", longest_wait);
    if (rejoins == 0 || both_waiting == 0 || rival_grants == 0 || longest_wait < 4) begin
      $fatal(1, "retry harness: stimulus missed its targets");
    end
    $finish;
  end

  // stimulus reach
  always @(posedge clk) begin
    if (rst_n && u_fv.grant_valid) begin
      if (u_fv.u_retry.owed_q[u_fv.grant_requester] > 7'd1) begin
        rejoins <= rejoins + 1;
      end
      if (u_fv.waiting == '1) begin
        both_waiting <= both_waiting + 1;
      end
      for (int unsigned w = 0; w < NumRequesters; w++) begin
        if (u_fv.watched_waits[w] && u_fv.granted_q[w] != '0 && u_fv.watched_granted[w]) begin
          rival_grants <= rival_grants + 1;
        end
        if (u_fv.watched_granted[w] && u_fv.same_q[w] + u_fv.other_q[w] > longest_wait) begin
          longest_wait = u_fv.same_q[w] + u_fv.other_q[w];
        end
      end
    end
  end

endmodule
