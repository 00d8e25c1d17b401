// testbench probe of the flow engines: entry lifetime by path and the wait of
// each filter request port, read by the throughput tests
package rhn_tb_probe_pkg;

  typedef enum int {
    PathHomeRead,
    PathDirect,
    PathForward,
    PathWriteback,
    PathIoRead,
    PathBackInvalidate,
    PathOther
  } path_e;

  localparam int unsigned PathCount = 7;
  localparam string PathNames[PathCount] = '{
      "home read", "DMT", "forwarded", "writeback", "I/O read", "BI", "other"
  };
  localparam string PortNames[2] = '{"lookup", "update"};

  longint life_sum[PathCount];
  longint life_count[PathCount];
  longint wait_sum[2];
  longint wait_count[2];
  longint request_count[2];
  longint window_start;
  longint cycle;

  function automatic void clear();
    foreach (life_sum[path]) begin
      life_sum[path]   = 0;
      life_count[path] = 0;
    end
    foreach (wait_sum[port]) begin
      wait_sum[port] = 0;
      wait_count[port] = 0;
      request_count[port] = 0;
    end
    window_start = cycle;
  endfunction

  function automatic void report();
    longint length = cycle - window_start;
    string text = "tb: mean entry lifetime";
    for (int path = 0; path < PathCount; path++) begin
      if (path == PathOther && life_count[path] == 0) continue;
      text = {text, $sformatf(", %s %0.1f (%0d)", PathNames[path],
                              life_count[path] ? real'(life_sum[path]) / real'(life_count[path]) : 0.0,
                              life_count[path])};
    end
    $display("%s cycles", text);
    for (int port = 0; port < 2; port++) begin
      $display("tb: filter %s requests %0.3f a cycle, mean wait from pending to grant %0.2f cycles",
               PortNames[port], length ? real'(request_count[port]) / real'(length) : 0.0,
               wait_count[port] ? real'(wait_sum[port]) / real'(wait_count[port]) : 0.0);
    end
  endfunction

endpackage

module rhn_tb_flow_probe
  import rhn_pkg::*;
  import rhn_tb_probe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entry life
    input logic alloc_valid_i,
    input alloc_t alloc_i,
    input logic decide_valid_i,
    input entry_id_t decide_entry_i,
    input logic decide_snoop_i,
    input snp_op_e decide_snoop_op_i,
    input logic decide_read_i,
    input mem_read_kind_e decide_read_kind_i,
    input logic retire_valid_i,
    input entry_id_t retire_i,

    // filter jobs and ports
    input entry_mask_t pending_i,
    input logic fresh_valid_i,
    input entry_id_t fresh_entry_i,
    input logic [1:0] port_fire_i,
    input entry_id_t [1:0] port_entry_i
);

  longint start[MaxEntries];
  path_e path[MaxEntries];
  longint pending_since[MaxEntries];
  bit waiting[MaxEntries];
  entry_mask_t pending_q;

  function automatic path_e request_path(alloc_t request);
    if (request.kind != AllocRequest) return PathBackInvalidate;
    if (is_copy_back(request.opcode)) return PathWriteback;
    if (int'(request.src_id) >= NumClusters && is_read(request.opcode)) return PathIoRead;
    if (is_read(request.opcode)) return PathHomeRead;
    return PathOther;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      foreach (waiting[entry]) waiting[entry] <= 1'b0;
    end else begin
      cycle += 1;

      // entry life
      if (alloc_valid_i) begin
        start[alloc_i.entry] <= cycle;
        path[alloc_i.entry]  <= request_path(alloc_i);
      end
      if (decide_valid_i && path[decide_entry_i] == PathHomeRead) begin
        if (decide_snoop_i && decide_snoop_op_i inside {SnpSharedFwd, SnpCleanFwd, SnpOnceFwd,
                                                        SnpNotSharedDirtyFwd, SnpUniqueFwd}) begin
          path[decide_entry_i] <= PathForward;
        end else if (decide_read_i && decide_read_kind_i != MemReadHome) begin
          path[decide_entry_i] <= PathDirect;
        end
      end
      if (retire_valid_i) begin
        life_sum[path[retire_i]]   += cycle - start[retire_i];
        life_count[path[retire_i]] += 1;
      end

      // filter jobs, pending from their rise to the grant of their port
      pending_q <= pending_i;
      for (int entry = 0; entry < MaxEntries; entry++) begin
        if ((pending_i[entry] && !pending_q[entry]) ||
            (fresh_valid_i && fresh_entry_i == entry_id_t'(entry))) begin
          if (!waiting[entry]) begin
            waiting[entry] <= 1'b1;
            pending_since[entry] <= cycle;
          end
        end
      end
      for (int port = 0; port < 2; port++) begin
        if (port_fire_i[port]) begin
          request_count[port] += 1;
          if (waiting[port_entry_i[port]]) begin
            wait_sum[port]   += cycle - pending_since[port_entry_i[port]];
            wait_count[port] += 1;
          end
          waiting[port_entry_i[port]] <= 1'b0;
        end
      end
    end
  end

endmodule

bind rhn_flow rhn_tb_flow_probe u_tb_probe (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alloc_valid_i     (alloc_valid_i),
    .alloc_i           (alloc_i),
    .decide_valid_i    (decide_valid),
    .decide_entry_i    (decide_entry),
    .decide_snoop_i    (dec_snp),
    .decide_snoop_op_i (dec_snp_op),
    .decide_read_i     (dec_mrd),
    .decide_read_kind_i(dec_mrd_kind),
    .retire_valid_i    (retire_valid_o),
    .retire_i          (retire_o),
    .pending_i         (sf_pend & head_i & live),
    .fresh_valid_i     (alloc_valid_q && fresh_lookup && head_i[fresh.entry]),
    .fresh_entry_i     (fresh.entry),
    .port_fire_i       ({sf_update_valid_o && sf_update_ready_i, sf_lookup_valid_o && sf_lookup_ready_i}),
    .port_entry_i      ({sf_update_o.entry, sf_lookup_o.entry})
);
