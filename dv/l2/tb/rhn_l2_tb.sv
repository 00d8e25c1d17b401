module rhn_l2_tb;

  import rhn_pkg::*;
  import rhn_l2_pkg::*;
  import rhn_l2_tb_pkg::*;

  parameter int NumSets = 64;
  localparam int ClusterId = 5;
  localparam int TxCredits = 15;
  localparam longint Watchdog = 200000;

  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegFlush = 12'h00c;
  localparam logic [11:0] RegIrqStatus = 12'h044;
  localparam logic [11:0] RegErrStatus = 12'h050;
  localparam logic [11:0] RegErrInfo = 12'h054;
  localparam logic [11:0] RegErrAddrLo = 12'h058;
  localparam logic [11:0] RegErrAddrHi = 12'h05c;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  rhn_l2_tb_if bus (.clk_i(clk));

  rhn_l2_top #(
    .NumSets(NumSets),
    .ClusterId(ClusterId),
    .HomeNodeIds(L2DefaultHomeNodeIds)
  ) dut (
    .clk_i(clk),
    .rst_ni(bus.rst_ni),
    .psel_i(bus.psel),
    .penable_i(bus.penable),
    .pwrite_i(bus.pwrite),
    .paddr_i(bus.paddr),
    .pwdata_i(bus.pwdata),
    .pstrb_i(bus.pstrb),
    .prdata_o(bus.prdata),
    .pready_o(bus.pready),
    .pslverr_o(bus.pslverr),
    .irq_o(bus.irq),
    .req_valid_i(bus.req_valid),
    .req_i(bus.req),
    .req_ready_o(bus.req_ready),
    .rsp_valid_o(bus.rsp_valid),
    .rsp_o(bus.rsp),
    .link_up_i(bus.link_up_in),
    .link_up_o(bus.link_up_out),
    .txreq_valid_o(bus.txreq_valid),
    .txreq_flit_o(bus.txreq_flit),
    .txreq_crd_i(bus.txreq_crd),
    .txrsp_valid_o(bus.txrsp_valid),
    .txrsp_flit_o(bus.txrsp_flit),
    .txrsp_crd_i(bus.txrsp_crd),
    .txdat_valid_o(bus.txdat_valid),
    .txdat_flit_o(bus.txdat_flit),
    .txdat_crd_i(bus.txdat_crd),
    .rxrsp_valid_i(bus.rxrsp_valid),
    .rxrsp_flit_i(bus.rxrsp_flit),
    .rxrsp_crd_o(bus.rxrsp_crd),
    .rxdat_valid_i(bus.rxdat_valid),
    .rxdat_flit_i(bus.rxdat_flit),
    .rxdat_crd_o(bus.rxdat_crd),
    .rxsnp_valid_i(bus.rxsnp_valid),
    .rxsnp_flit_i(bus.rxsnp_flit),
    .rxsnp_crd_o(bus.rxsnp_crd)
  );

  rhn_l2_tb_sva checks (.bus(bus));

  rhn_l2_knobs knobs;
  rhn_l2_random rng;
  rhn_l2_home home;
  rhn_l2_cluster cluster;
  string test_name;
  int failures;
  longint cycle;

  // credits held by each side
  int txreq_held, txrsp_held, txdat_held;
  bit link_up;
  int rxrsp_credits, rxdat_credits, rxsnp_credits;

  // what the testbench drives this cycle, reported when it is on the port
  bit req_on;
  l2_req_t req_now;
  bit rxrsp_on, rxdat_on, rxsnp_on;
  rsp_flit_t rxrsp_now;
  dat_flit_t rxdat_now;
  snp_flit_t rxsnp_now;

  // measurements
  int hit_latency_max, miss_latency_max, snoop_latency_max, snoops_measured;
  int miss_latency_alone;
  longint miss_latency_cycle;
  longint victim_sent_at = -1;
  bit hit_measured[L2NumSlots];
  longint miss_offered[longint];
  longint snoop_offered[int];
  longint window_start;
  bit window_open;
  int window_responses, window_fills;
  longint window_first, window_last;
  longint flush_started, flush_cycles;
  bit flushed;
  bit flushing;
  bit traffic_on;
  int tb_counts[int];
  real hit_rate_alone, hit_rate_under_misses;
  int misses_left;
  longint last_flit_cycle = -1;
  longint link_dropped_at = -1;
  int idle_drops;
  int hits_expected;
  longint hit_span;

  // requests placed on the port in a given cycle, and the cycles each ID was taken and answered
  l2_req_t timed_req[$];
  longint timed_at[$];
  longint taken_log[L2NumSlots][$];
  longint answer_log[L2NumSlots][$];

  function automatic void fail(string message);
    failures++;
    if (failures <= 20) $display("TB ERROR: cycle %0d %s", cycle, message);
  endfunction

  // apb
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                            input bit expect_error = 0);
    bus.cb.psel <= 1'b1;
    bus.cb.penable <= 1'b0;
    bus.cb.pwrite <= write;
    bus.cb.paddr <= addr;
    bus.cb.pwdata <= wdata;
    bus.cb.pstrb <= 4'hf;
    cycle_once();
    bus.cb.penable <= 1'b1;
    for (int wait_cycles = 0; wait_cycles < 64; wait_cycles++) begin
      cycle_once();
      if (bus.cb.pready) break;
    end
    if (!bus.cb.pready) fail($sformatf("APB access at %h never completed", addr));
    rdata = bus.cb.prdata;
    if (bus.cb.pslverr != expect_error) fail($sformatf("APB access at %h: pslverr %b", addr, bus.cb.pslverr));
    bus.cb.psel <= 1'b0;
    bus.cb.penable <= 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] wdata);
    logic [31:0] unused;
    apb_access(1'b1, addr, wdata, unused);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    apb_access(1'b0, addr, '0, rdata);
  endtask

  // monitor: outputs of the cache first, because nothing on an input this cycle can reach them
  function automatic void observe();
    if (bus.cb.txreq_valid || bus.cb.txrsp_valid || bus.cb.txdat_valid) begin
      last_flit_cycle = cycle;
      if (link_dropped_at >= 0 && cycle > link_dropped_at)
        fail("a flit left after the link was taken down at IDLE, and the fabric discards it");
    end
    if (bus.cb.txreq_valid) begin
      req_flit_t flit = bus.cb.txreq_flit;
      longint line = longint'(flit.addr) >> 6;
      txreq_held--;
      if (flit.addr[5:0] != 0) fail("TXREQ address not line aligned");
      rhn_l2_dpi_txreq(int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.opcode), line,
                       int'(flit.order), int'(flit.allow_retry), int'(flit.p_crd_type), int'(flit.exp_comp_ack));
      home.on_txreq(flit, cycle);
      if (miss_offered.exists(line)) begin
        int latency = int'(cycle - miss_offered[line]);
        if (latency > miss_latency_max) begin
          miss_latency_max = latency;
          miss_latency_cycle = cycle;
        end
        if (victim_sent_at < miss_offered[line] && latency > miss_latency_alone) miss_latency_alone = latency;
        miss_offered.delete(line);
      end
      if (flit.opcode inside {ReqWriteBackFull, ReqEvict}) victim_sent_at = cycle;
    end
    if (bus.cb.txdat_valid) begin
      dat_flit_t flit = bus.cb.txdat_flit;
      txdat_held--;
      rhn_l2_dpi_dat(1, int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.home_nid),
                     int'(flit.opcode), int'(flit.resp_err), int'(flit.resp), int'(flit.fwd_state), int'(flit.dbid),
                     int'(flit.data_id), int'(flit.be), flit.data);
      home.on_txdat(flit);
    end
    if (bus.cb.txrsp_valid) begin
      rsp_flit_t flit = bus.cb.txrsp_flit;
      txrsp_held--;
      rhn_l2_dpi_rsp(1, int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.opcode),
                     int'(flit.resp_err), int'(flit.resp), int'(flit.fwd_state), int'(flit.dbid),
                     int'(flit.p_crd_type));
      home.on_txrsp(flit);
      if (flit.opcode == RspSnpResp && snoop_offered.exists(int'(flit.txn_id))) begin
        int latency = int'(cycle - snoop_offered[int'(flit.txn_id)]);
        if (latency > snoop_latency_max) snoop_latency_max = latency;
        snoops_measured++;
        snoop_offered.delete(int'(flit.txn_id));
      end
    end
    if (bus.cb.rsp_valid) begin
      l2_rsp_t rsp = bus.cb.rsp;
      int hits = rhn_l2_dpi_count(EvHit);
      answer_log[rsp.id].push_back(cycle);
      rhn_l2_dpi_response(int'(rsp.id), int'(rsp.error), rsp.data);
      if (rhn_l2_dpi_count(EvHit) != hits && hit_measured[rsp.id]) begin
        int latency = int'(cycle - cluster.offered_at[rsp.id]);
        if (latency > hit_latency_max) hit_latency_max = latency;
      end
      cluster.on_response(rsp);
      if (window_open) begin
        if (window_responses == 0) window_first = cycle;
        window_last = cycle;
        window_responses++;
      end
    end

    // inputs that were on the port in this cycle
    // latencies are measured only on a cache with nothing else to do, taking the request in its first cycle
    if (req_on && bus.cb.req_ready) begin
      bit unloaded = rhn_l2_dpi_live() == 0 && home.idle() && cycle == cluster.offered_at[req_now.id];
      rhn_l2_dpi_request(int'(req_now.id), int'(req_now.op), longint'(req_now.addr), longint'(req_now.be),
                         req_now.data);
      cluster.accepted(req_now);
      taken_log[req_now.id].push_back(cycle);
      hit_measured[req_now.id] = unloaded;
      if (req_now.op == L2OpLoad && rhn_l2_dpi_line_state(longint'(req_now.addr)) == 0 && unloaded)
        miss_offered[longint'(req_now.addr)] = cluster.offered_at[req_now.id];
      req_on = 0;
    end
    if (rxrsp_on) rhn_l2_dpi_rsp(0, int'(rxrsp_now.tgt_id), int'(rxrsp_now.src_id), int'(rxrsp_now.txn_id),
                                 int'(rxrsp_now.opcode), int'(rxrsp_now.resp_err), int'(rxrsp_now.resp),
                                 int'(rxrsp_now.fwd_state), int'(rxrsp_now.dbid), int'(rxrsp_now.p_crd_type));
    if (rxdat_on) begin
      rhn_l2_dpi_dat(0, int'(rxdat_now.tgt_id), int'(rxdat_now.src_id), int'(rxdat_now.txn_id),
                     int'(rxdat_now.home_nid), int'(rxdat_now.opcode), int'(rxdat_now.resp_err),
                     int'(rxdat_now.resp), int'(rxdat_now.fwd_state), int'(rxdat_now.dbid),
                     int'(rxdat_now.data_id), int'(rxdat_now.be), rxdat_now.data);
      if (window_open && rxdat_now.data_id == 1) window_fills++;
    end
    if (rxsnp_on) begin
      if (rhn_l2_dpi_live() == 0) snoop_offered[int'(rxsnp_now.txn_id)] = cycle;
      else snoop_offered.delete(int'(rxsnp_now.txn_id));
      rhn_l2_dpi_snp(int'(rxsnp_now.tgt_id), int'(rxsnp_now.src_id), int'(rxsnp_now.txn_id),
                     int'(rxsnp_now.fwd_nid), int'(rxsnp_now.fwd_txn_id), int'(rxsnp_now.opcode),
                     longint'(rxsnp_now.addr));
    end

    if (bus.cb.rxrsp_crd) rxrsp_credits++;
    if (bus.cb.rxdat_crd) rxdat_credits++;
    if (bus.cb.rxsnp_crd) rxsnp_credits++;
    if (rxrsp_credits > L2RxRspCredits || rxdat_credits > L2RxDatCredits || rxsnp_credits > L2RxSnpCredits)
      fail($sformatf("receive credits above the buffer size (%0d %0d %0d)", rxrsp_credits, rxdat_credits,
                     rxsnp_credits));
    if (txreq_held < 0 || txrsp_held < 0 || txdat_held < 0) begin
      fail("a flit left without a credit");
      if (txreq_held < 0) txreq_held = 0;
      if (txrsp_held < 0) txrsp_held = 0;
      if (txdat_held < 0) txdat_held = 0;
    end
  endfunction

  function automatic bit rsp_credits_held();
    return knobs.rsp_credit_hold > 0 && cycle % longint'(2 * knobs.rsp_credit_hold) < longint'(knobs.rsp_credit_hold);
  endfunction

  // drive the next cycle
  function automatic void drive();
    rsp_flit_t rsp_flit;
    dat_flit_t dat_flit;
    snp_flit_t snp_flit;

    home.active = traffic_on || (flushing && knobs.flush_snoops);
    home.step(cycle);

    bus.cb.txreq_crd <= 1'b0;
    bus.cb.txrsp_crd <= 1'b0;
    bus.cb.txdat_crd <= 1'b0;
    if (bus.cb.link_up_out && link_up) begin
      if (txreq_held < TxCredits && rng.chance(knobs.tx_credit_pct)) begin
        bus.cb.txreq_crd <= 1'b1;
        txreq_held++;
      end
      if (txrsp_held < TxCredits && !rsp_credits_held() &&
          (knobs.rsp_credit_hold > 0 || rng.chance(knobs.tx_credit_pct))) begin
        bus.cb.txrsp_crd <= 1'b1;
        txrsp_held++;
      end
      if (txdat_held < knobs.txdat_credit_limit && cycle + 1 >= knobs.txdat_credit_from &&
          rng.chance(knobs.tx_credit_pct)) begin
        bus.cb.txdat_crd <= 1'b1;
        txdat_held++;
      end
    end

    rxrsp_on = rxrsp_credits > 0 && home.pop_rsp(cycle, rsp_flit);
    rxdat_on = rxdat_credits > 0 && home.pop_dat(cycle, dat_flit);
    rxsnp_on = rxsnp_credits > 0 && home.pop_snp(cycle, snp_flit);
    if (rxrsp_on) begin
      rxrsp_credits--;
      rxrsp_now = rsp_flit;
    end
    if (rxdat_on) begin
      rxdat_credits--;
      rxdat_now = dat_flit;
    end
    if (rxsnp_on) begin
      rxsnp_credits--;
      rxsnp_now = snp_flit;
    end
    bus.cb.rxrsp_valid <= rxrsp_on;
    bus.cb.rxrsp_flit <= rxrsp_now;
    bus.cb.rxdat_valid <= rxdat_on;
    bus.cb.rxdat_flit <= rxdat_now;
    bus.cb.rxsnp_valid <= rxsnp_on;
    bus.cb.rxsnp_flit <= rxsnp_now;

    if (!req_on && timed_req.size() != 0 && timed_at[0] <= cycle + 1) begin
      req_now = timed_req.pop_front();
      void'(timed_at.pop_front());
      req_on = 1;
      cluster.offered_at[req_now.id] = cycle + 1;
    end

    // the request stays on the port until it is taken
    if (!req_on && traffic_on && cluster.next_request(req_now)) begin
      req_on = 1;
      cluster.offered_at[req_now.id] = cycle + 1;
    end
    bus.cb.req_valid <= req_on;
    bus.cb.req <= req_now;
  endfunction

  task automatic cycle_once();
    @(bus.cb);
    cycle++;
    rhn_l2_dpi_cycle(cycle);
    observe();
    drive();
  endtask

  // credit pulses stop with the link, because the cache counts one credit for every cycle a pulse is high
  task automatic reset_cache(bit offer_first_cycle);
    link_up = 0;
    bus.cb.rst_ni <= 1'b0;
    bus.cb.txreq_crd <= 1'b0;
    bus.cb.txrsp_crd <= 1'b0;
    bus.cb.txdat_crd <= 1'b0;
    bus.cb.req_valid <= 1'b0;
    bus.cb.rxrsp_valid <= 1'b0;
    bus.cb.rxdat_valid <= 1'b0;
    bus.cb.rxsnp_valid <= 1'b0;
    bus.cb.link_up_in <= 1'b0;
    bus.cb.psel <= 1'b0;
    bus.cb.penable <= 1'b0;
    repeat (4) @(bus.cb);
    if (bus.cb.req_ready || bus.cb.link_up_out || bus.cb.rsp_valid || bus.cb.txreq_valid || bus.cb.txrsp_valid ||
        bus.cb.txdat_valid || bus.cb.rxrsp_crd || bus.cb.rxdat_crd || bus.cb.rxsnp_crd)
      fail("an output is active in reset");
    rhn_l2_dpi_reset();
    home.clear();
    cluster.clear();
    req_on = 0;
    rxrsp_on = 0;
    rxdat_on = 0;
    rxsnp_on = 0;
    txreq_held = 0;
    txrsp_held = 0;
    txdat_held = 0;
    rxrsp_credits = 0;
    rxdat_credits = 0;
    rxsnp_credits = 0;
    miss_offered.delete();
    snoop_offered.delete();
    bus.cb.rst_ni <= 1'b1;

    // a request and a snoop in the first cycle after reset, neither of which may be taken
    if (offer_first_cycle) begin
      l2_req_t early;
      snp_flit_t early_snoop;
      early = '0;
      early.addr = line_addr_t'(home.pick_line());
      early_snoop = '0;
      early_snoop.src_id = node_id_t'(home.home_of(longint'(early.addr)));
      early_snoop.txn_id = txn_id_t'(255);
      early_snoop.opcode = SnpUnique;
      early_snoop.addr = early.addr;
      bus.cb.req_valid <= 1'b1;
      bus.cb.req <= early;
      bus.cb.rxsnp_valid <= 1'b1;
      bus.cb.rxsnp_flit <= early_snoop;
      bus.cb.psel <= 1'b1;
      bus.cb.penable <= 1'b0;
      bus.cb.pwrite <= 1'b0;
      bus.cb.paddr <= RegCtrl;
      @(bus.cb);
      if (bus.cb.req_ready) fail("request taken in the first cycle after reset");
      bus.cb.req_valid <= 1'b0;
      bus.cb.rxsnp_valid <= 1'b0;
      tb_counts[TbFirstCycleOffers]++;
    end

    // credits given while the link comes up are counted by the monitor
    bus.cb.link_up_in <= 1'b1;
    link_up = 1;

    // the APB read set up in the first cycle returns the reset value of RHN_L2_CTRL
    if (offer_first_cycle) begin
      bus.cb.penable <= 1'b1;
      for (int wait_cycles = 0; wait_cycles < 64; wait_cycles++) begin
        cycle_once();
        if (bus.cb.pready) break;
      end
      if (!bus.cb.pready || bus.cb.pslverr || bus.cb.prdata != 0)
        fail($sformatf("APB read of RHN_L2_CTRL from the first cycle after reset: ready %b error %b data %h",
                       bus.cb.pready, bus.cb.pslverr, bus.cb.prdata));
      bus.cb.psel <= 1'b0;
      bus.cb.penable <= 1'b0;
    end
    repeat (8) cycle_once();
    if (!bus.cb.link_up_out) fail("link_up_o is low four cycles after reset");
  endtask

  task automatic flush();
    logic [31:0] status;
    rhn_l2_dpi_flush_start();
    flushed = 1;
    flushing = 1;
    flush_started = cycle;
    apb_write(RegFlush, 32'h1);
    do begin
      repeat (16) cycle_once();
      apb_read(RegStatus, status);
    end while (status[1] && cycle - flush_started < Watchdog);
    flush_cycles = cycle - flush_started;
    flushing = 0;
    if (status[1]) fail("flush never ended");
    rhn_l2_dpi_flush_done();
    apb_read(RegIrqStatus, status);
    if (!status[1]) fail("FLUSH_DONE not set after a flush");
    apb_write(RegIrqStatus, 32'h2);
  endtask

  task automatic drain();
    longint start = cycle;
    traffic_on = 0;
    while ((!cluster.idle() || !home.idle() || rhn_l2_dpi_live() != 0) && cycle - start < Watchdog) cycle_once();
    if (cycle - start >= Watchdog) fail("traffic did not drain");
  endtask

  // Loads for the cluster port, in order
  function automatic void script_loads(longint lines[$]);
    foreach (lines[i]) cluster.script.push_back(load_of(0, lines[i]));
  endfunction

  // responses counted until the script is taken and the given number has come
  task automatic run_window(int responses);
    longint start = cycle;
    window_responses = 0;
    window_open = 1;
    while ((cluster.script.size() != 0 || window_responses < responses) && cycle - start < Watchdog) cycle_once();
    window_open = 0;
  endtask

  // scripted Loads, measured from the first to the last response
  task automatic run_loads(longint lines[$], output real rate);
    script_loads(lines);
    run_window(lines.size());
    rate = window_responses > 1 ? real'(window_responses - 1) / real'(window_last - window_first) : 0.0;
  endtask

  // hits to one line of every set, alone and then behind 32 misses that the home holds back
  task automatic measure_hit_under_miss();
    longint hit_lines[$];
    longint miss_lines[$];
    longint start;
    real unused;
    cluster.scripted = 1;
    for (int set = 0; set < NumSets; set++) hit_lines.push_back(longint'(NumSets) + longint'(set));
    run_loads(hit_lines, unused);
    hit_lines.delete();
    for (int i = 0; i < 8 * NumSets; i++) hit_lines.push_back(longint'(NumSets) + longint'(i % NumSets));
    run_loads(hit_lines, hit_rate_alone);

    knobs.delay_min = 4000;
    knobs.delay_max = 4000;
    for (int i = 0; i < L2NumMshrs; i++)
      cluster.script.push_back(load_of(0, longint'((2 + i / NumSets) * NumSets + i % NumSets)));
    start = cycle;
    while (rhn_l2_dpi_mshrs_live() < L2NumMshrs && cycle - start < Watchdog) cycle_once();
    run_loads(hit_lines, hit_rate_under_misses);
    misses_left = rhn_l2_dpi_mshrs_live();
    cluster.scripted = 0;
    knobs.requests = 0;
  endtask

  typedef int set_list_t[$];

  // sets of parked Loads, each with three hit sets, every set used once; the second hit's set shares the parked
  // Load's tag bank whether banks are taken from the low or the high set bits
  function automatic set_list_t pick_parked_sets(int groups);
    set_list_t parked_sets;
    bit used[int];
    for (int set = 0; set < NumSets && parked_sets.size() < groups; set++) begin
      int group_sets[4] = '{set, set ^ 'h21, set ^ 'h04, set ^ 'h12};
      bit free = 1;
      foreach (group_sets[i]) if (used.exists(group_sets[i])) free = 0;
      if (!free) continue;
      foreach (group_sets[i]) used[group_sets[i]] = 1;
      parked_sets.push_back(set);
    end
    return parked_sets;
  endfunction

  // one Load a cycle in groups of a Load to a parked line and three hits, timed from the first hit to the last
  task automatic stream_hits(int parked_sets[$], longint parked_lines[$]);
    longint lines[$];
    foreach (parked_sets[group]) begin
      int parked = parked_sets[group];
      lines.push_back(parked_lines[group]);
      lines.push_back(longint'(NumSets) + longint'(parked ^ 'h21));
      lines.push_back(longint'(NumSets) + longint'(parked ^ 'h04));
      lines.push_back(longint'(NumSets) + longint'(parked ^ 'h12));
    end
    hits_expected = 3 * parked_sets.size();
    script_loads(lines);
    run_window(hits_expected);
    hit_span = window_last - window_first;
  endtask

  // a Load parked on an outstanding miss in every group
  task automatic hits_beside_parked_loads();
    localparam int Groups = 12;
    int parked_sets[$];
    longint parked_lines[$];
    longint lines[$];
    longint start;
    real unused;
    parked_sets = pick_parked_sets(Groups);
    cluster.scripted = 1;
    for (int set = 0; set < NumSets; set++) lines.push_back(longint'(NumSets) + longint'(set));
    run_loads(lines, unused);

    knobs.delay_min = 4000;
    knobs.delay_max = 4000;
    for (int group = 0; group < Groups; group++)
      cluster.script.push_back(load_of(0, 2 * longint'(NumSets) + longint'(parked_sets[group])));
    start = cycle;
    while (rhn_l2_dpi_mshrs_live() < Groups && cycle - start < Watchdog) cycle_once();
    repeat (8) cycle_once();

    foreach (parked_sets[group]) parked_lines.push_back(2 * longint'(NumSets) + longint'(parked_sets[group]));
    stream_hits(parked_sets, parked_lines);
    cluster.scripted = 0;
  endtask

  import "DPI-C" function int rhn_l2_dpi_line_data(input longint line, output bit [511:0] data);

  localparam int FreeByCompDbid = 0;
  localparam int FreeByCredit = 1;
  localparam int FreeByErrorComp = 2;
  localparam int FreeSweepRuns = 41;
  localparam int FreeAnswerBound = 300;
  localparam int FreeOffsetsNeeded = 24;
  localparam int AnswerHeld = 1000000;

  // one cycle, noting a WriteBackFull or Evict that left in it
  task automatic cycle_noting_victim(inout longint victim, inout int victim_txn);
    cycle_once();
    if (bus.cb.txreq_valid && bus.cb.txreq_flit.opcode inside {ReqWriteBackFull, ReqEvict}) begin
      if (bus.cb.txreq_flit.opcode == ReqEvict)
        fail($sformatf("Evict of line %h, where every valid line of the set is dirty",
                       bus.cb.txreq_flit.addr >> 6));
      else if (victim >= 0)
        fail($sformatf("second WriteBackFull (line %h) where one was expected", bus.cb.txreq_flit.addr >> 6));
      victim = longint'(bus.cb.txreq_flit.addr) >> 6;
      victim_txn = int'(bus.cb.txreq_flit.txn_id);
    end
  endtask

  // a Store misses in a set of dirty lines and sends one to the buffer, then a request to that line meets the entry,
  // which is freed a number of cycles later set by delay
  task automatic meet_writeback_free(int path, bit store, int delay, int set, inout int next_tag,
                                     output bit usable, output bit met, output int offset);
    longint fill_line = longint'(next_tag) * longint'(NumSets) + longint'(set);
    line_data_t array_lines[longint];
    bit [511:0] data;
    longint victim = -1;
    int victim_txn = 0;
    int dbid = -1;
    int answers_moved = 0;
    int beats = 0;
    longint request_at, freed = -1, taken = -1, start;
    l2_req_t req;
    usable = 0;
    met = 0;
    offset = 0;
    next_tag++;

    // the set as it is before one of its lines leaves
    for (int tag = 1; tag < next_tag; tag++) begin
      longint line = longint'(tag) * longint'(NumSets) + longint'(set);
      if (rhn_l2_dpi_line_data(line, data) != 0) array_lines[line] = data;
    end

    knobs.wb_delay_min = AnswerHeld;
    knobs.wb_delay_max = AnswerHeld;
    knobs.wb_error_pct = path == FreeByErrorComp ? 100 : 0;
    offer_at(full_store_of(1, fill_line), cycle + 2);
    start = cycle;
    while (victim < 0 && cycle - start < 200) cycle_noting_victim(victim, victim_txn);
    knobs.wb_delay_min = 6;
    knobs.wb_delay_max = 6;
    knobs.wb_error_pct = 0;
    if (victim < 0) begin
      fail($sformatf("Store to line %h in a full set sent no WriteBackFull", fill_line));
      return;
    end

    // the fill and its CompAck go first, so the buffer entry is all that is live when the request comes
    start = cycle;
    while ((req_on || timed_req.size() != 0 || rhn_l2_dpi_slots_live() != 0 || rhn_l2_dpi_mshrs_live() != 0) &&
           cycle - start < 2000)
      cycle_noting_victim(victim, victim_txn);
    repeat (4) cycle_noting_victim(victim, victim_txn);
    if (rhn_l2_dpi_wb_live() != 1) begin
      fail($sformatf("%0d buffer entries live before the request, one expected", rhn_l2_dpi_wb_live()));
      return;
    end

    // a flit due in cycle t is on the port in t + 1, and a TXDAT credit on the port in t carries a beat from t + 3
    request_at = cycle + 20;
    foreach (home.rsp_out[i])
      if (int'(home.rsp_out[i].flit.txn_id) == victim_txn) begin
        dbid = int'(home.rsp_out[i].flit.dbid);
        answers_moved++;
        case (path)
          FreeByCompDbid: home.rsp_out[i].due = request_at + longint'(delay) - 15;
          FreeByErrorComp: home.rsp_out[i].due = request_at + longint'(delay) - 5;
          default: home.rsp_out[i].due = cycle + 1;
        endcase
      end
    if (answers_moved != 1) begin
      fail($sformatf("the home holds %0d answers to the WriteBackFull of line %h", answers_moved, victim));
      return;
    end
    if (path == FreeByCredit) knobs.txdat_credit_from = request_at + longint'(delay) - 10;

    req = load_of(2, victim);
    if (store) begin
      req.op = L2OpStore;
      req.be = {rng.next(), rng.next()};
      req.data = rng.line();
    end
    offer_at(req, request_at);
    taken_log[2].delete();

    // the entry is freed when its second CopyBackWrData beat leaves, or when its error Comp arrives
    forever begin
      cycle_once();
      if (taken_log[2].size() != 0) taken = taken_log[2][0];
      if (freed < 0 && path != FreeByErrorComp && bus.cb.txdat_valid &&
          bus.cb.txdat_flit.opcode == DatCopyBackWrData && int'(bus.cb.txdat_flit.txn_id) == dbid && ++beats == 2)
        freed = cycle;
      if (freed < 0 && path == FreeByErrorComp && rxrsp_on && int'(rxrsp_now.txn_id) == victim_txn) freed = cycle + 1;
      if (bus.cb.rsp_valid && bus.cb.rsp.id == 2) begin
        if (freed < 0 || freed > cycle) begin
          fail($sformatf("request to line %h answered while the buffer entry of the line is live", victim));
          return;
        end
        if (!store && path != FreeByErrorComp && array_lines.exists(victim) &&
            bus.cb.rsp.data != array_lines[victim])
          fail($sformatf("Load of line %h after its WriteBackFull does not return the line as it left the array",
                         victim));
        break;
      end
      if (freed < 0 && cycle > request_at + 200) begin
        fail($sformatf("buffer entry of line %h not freed within 200 cycles of the request", victim));
        return;
      end
      if (freed >= 0 && cycle > (freed > request_at ? freed : request_at) + longint'(FreeAnswerBound)) begin
        fail($sformatf("%s to line %h, taken in cycle %0d, not answered within %0d cycles of its buffer entry %s",
                       store ? "Store" : "Load", victim, taken, FreeAnswerBound,
                       $sformatf("being freed in cycle %0d, so it was never woken", freed)));
        return;
      end
    end
    knobs.txdat_credit_from = 0;
    offset = int'(freed - taken);
    met = freed > taken;

    // a Load leaves the line clean, and a later eviction must find it dirty
    if (!store) offer_at(full_store_of(3, victim), cycle + 2);
    settle(2);
    usable = rhn_l2_dpi_live() == 0 && home.idle() && failures == 0;
  endtask

  // the sweep runs each way of freeing the entry with a Load and with a partial Store, one delay at a time
  task automatic request_meets_writeback_free();
    int set = rng.range(0, NumSets - 1);
    int next_tag = 1;
    int runs = 0;
    string path_names[3] = '{"CompDBIDResp", "TXDAT credit", "error Comp"};
    int paths[3] = '{FreeByCredit, FreeByCompDbid, FreeByErrorComp};

    // eight dirty lines fill the set
    for (int way = 0; way < L2NumWays; way++) begin
      longint line = longint'(next_tag) * longint'(NumSets) + longint'(set);
      offer_at(full_store_of(10 + way, line), cycle + 2 + longint'(way));
      next_tag++;
    end
    settle(2);

    foreach (paths[p]) begin
      for (int op = 0; op < 2; op++) begin
        bit store = op == 1;
        bit seen[int];
        int met_runs = 0;
        int low = 1 << 30, high = -(1 << 30);
        bit usable = 1;
        for (int delay = 0; delay < FreeSweepRuns && usable; delay++) begin
          bit met;
          int offset;
          meet_writeback_free(paths[p], store, delay, set, next_tag, usable, met, offset);
          if (!usable) break;
          runs++;
          if (!met) continue;
          met_runs++;
          seen[offset] = 1;
          if (offset < low) low = offset;
          if (offset > high) high = offset;
        end
        if (!usable) begin
          $display("l2_request_meets_writeback_free: sweep stopped at %s, %s", path_names[paths[p]],
                   store ? "Store" : "Load");
          return;
        end
        $display("l2_request_meets_writeback_free: freed by %s, %s: %0d runs met the entry, %0d offsets %s",
                 path_names[paths[p]], store ? "Store" : "Load", met_runs, seen.size(),
                 $sformatf("from %0d to %0d cycles after the request was taken", low, high));
        if (low > 1 || high < FreeOffsetsNeeded)
          fail($sformatf("freed by %s, %s: the runs met the entry %0d to %0d cycles after the request, 1 to %0d needed",
                         path_names[paths[p]], store ? "Store" : "Load", low, high, FreeOffsetsNeeded));

        // only the CompDBIDResp path leaves the free to the cache, whose buffer send can wait behind the request
        if (paths[p] != FreeByCompDbid)
          for (int offset = 1; offset <= FreeOffsetsNeeded; offset++)
            if (!seen.exists(offset))
              fail($sformatf("freed by %s, %s: no run freed the entry %0d cycles after the request was taken",
                             path_names[paths[p]], store ? "Store" : "Load", offset));
      end
      knobs.txdat_credit_limit = TxCredits;
    end
    $display("l2_request_meets_writeback_free: %0d runs", runs);
  endtask

  int parked_unanswered, entries_held;

  // as hits_beside_parked_loads, but each parked Load meets a WriteBackFull whose CompDBIDResp the home holds for
  // 4,000 cycles: eight dirty lines fill every parked set, and a ninth Store sends one of them to the buffer
  task automatic hits_beside_loads_parked_on_writeback();
    localparam int Groups = 12;
    int parked_sets[$];
    longint victims[int];
    longint parked_lines[$];
    longint start;
    parked_sets = pick_parked_sets(Groups);

    cluster.scripted = 1;
    for (int set = 0; set < NumSets; set++)
      if (!(set inside {parked_sets})) cluster.script.push_back(load_of(0, longint'(NumSets) + longint'(set)));
    for (int tag = 1; tag <= L2NumWays + 1; tag++) begin
      if (tag == L2NumWays + 1) begin
        start = cycle;
        while ((cluster.script.size() != 0 || rhn_l2_dpi_live() != 0) && cycle - start < Watchdog) cycle_once();
        knobs.wb_delay_min = 4000;
        knobs.wb_delay_max = 4000;
      end
      foreach (parked_sets[group])
        cluster.script.push_back(full_store_of(0, longint'(tag) * longint'(NumSets) + longint'(parked_sets[group])));
    end

    // the ninth Stores complete, and their victims stay in the buffer
    start = cycle;
    while ((cluster.script.size() != 0 || rhn_l2_dpi_slots_live() != 0 || rhn_l2_dpi_mshrs_live() != 0) &&
           cycle - start < Watchdog) begin
      cycle_once();
      if (bus.cb.txreq_valid && bus.cb.txreq_flit.opcode inside {ReqWriteBackFull, ReqEvict}) begin
        longint line = longint'(bus.cb.txreq_flit.addr) >> 6;
        if (bus.cb.txreq_flit.opcode == ReqEvict) fail($sformatf("Evict of line %h from a set of dirty lines", line));
        else victims[int'(line % longint'(NumSets))] = line;
      end
    end
    knobs.wb_delay_min = -1;
    knobs.wb_delay_max = -1;
    if (victims.size() != Groups || rhn_l2_dpi_wb_live() != Groups) begin
      fail($sformatf("%0d lines sent WriteBackFull and %0d buffer entries are live, %0d expected", victims.size(),
                     rhn_l2_dpi_wb_live(), Groups));
      cluster.scripted = 0;
      return;
    end
    repeat (8) cycle_once();

    foreach (parked_sets[group]) parked_lines.push_back(victims[parked_sets[group]]);
    stream_hits(parked_sets, parked_lines);
    parked_unanswered = rhn_l2_dpi_slots_live();
    entries_held = rhn_l2_dpi_wb_live();
    cluster.scripted = 0;
  endtask

  function automatic l2_req_t load_of(int id, longint line);
    l2_req_t req = '0;
    req.id = l2_slot_t'(id);
    req.op = L2OpLoad;
    req.addr = line_addr_t'(line);
    return req;
  endfunction

  function automatic l2_req_t full_store_of(int id, longint line);
    l2_req_t req = load_of(id, line);
    req.op = L2OpStore;
    req.be = '1;
    req.data = rng.line();
    return req;
  endfunction

  // a request placed on the port in the given cycle
  function automatic void offer_at(l2_req_t req, longint at);
    timed_req.push_back(req);
    timed_at.push_back(at);
  endfunction

  task automatic settle(int extra);
    longint start = cycle;
    while ((timed_req.size() != 0 || req_on || rhn_l2_dpi_live() != 0 || !home.idle()) && cycle - start < 20000)
      cycle_once();
    repeat (extra) cycle_once();
  endtask

  // a Load hit, and the same ID offered again one cycle before, in or one cycle after the cycle of its response
  task automatic reuse_ids_at_response();
    longint line_a = longint'(NumSets);
    longint line_b = longint'(NumSets) + 1;
    int latency = -1;
    offer_at(load_of(0, line_a), cycle + 2);
    offer_at(load_of(1, line_b), cycle + 3);
    settle(4);

    for (int trial = 0; trial < knobs.reuse_trials; trial++) begin
      int id = 2 + trial % (L2NumSlots - 2);
      int offset = trial % 3 - 1;
      longint first_taken, first_answer, reuse_taken;
      l2_req_t reuse;
      taken_log[id].delete();
      answer_log[id].delete();

      offer_at(load_of(id, line_a), cycle + 2);
      repeat (2) cycle_once();
      if (taken_log[id].size() != 1) begin
        fail($sformatf("reuse trial %0d: the first request of ID %0d was not taken when offered", trial, id));
        settle(4);
        continue;
      end
      first_taken = taken_log[id][0];

      // the first trial learns the hit latency, and the reuse then follows well after the response
      reuse = load_of(id, (trial / 3) % 2 == 0 ? line_a : line_b);
      if ((trial / 6) % 2 == 1) begin
        reuse.op = L2OpStore;
        reuse.be = {rng.next(), rng.next()};
        reuse.data = rng.line();
      end
      offer_at(reuse, latency < 0 ? first_taken + 20 : first_taken + longint'(latency + offset));
      settle(12);

      if (answer_log[id].size() == 0 || taken_log[id].size() != 2) begin
        fail($sformatf("reuse trial %0d: ID %0d taken %0d times and answered %0d times", trial, id,
                       taken_log[id].size(), answer_log[id].size()));
        continue;
      end
      first_answer = answer_log[id][0];
      reuse_taken = taken_log[id][1];
      if (latency < 0) latency = int'(first_answer - first_taken);
      $display("reuse trial %0d: ID %0d taken in cycle %0d, answered in %0d, taken again in %0d", trial, id,
               first_taken, first_answer, reuse_taken);
      case (reuse_taken - first_answer)
        -1: tb_counts[TbReuseBefore]++;
        0: tb_counts[TbReuseAt]++;
        1: tb_counts[TbReuseAfter]++;
        default: ;
      endcase

      // the trials after a mismatch would only repeat it
      if (failures != 0 || rhn_l2_dpi_errors() != 0) break;
    end
  endtask

  // SnpOnce to clean lines of a drained cache, one at a time, so that every one meets an idle cache
  task automatic snoop_idle_lines();
    int sent = 0;
    for (int tag = 1; tag <= knobs.tags && sent < 8; tag++) begin
      for (int set = 0; set < knobs.sets && sent < 8; set++) begin
        longint line = longint'(tag) * longint'(NumSets) + longint'(set) * longint'(NumSets / knobs.sets);
        int state = rhn_l2_dpi_line_state(line);
        if (state != 1 && state != 2) continue;
        home.busy[line] = 1;
        home.send_snoop(line, SnpOnce, 0, 0, cycle, cycle + 1);
        sent++;
        settle(4);
      end
    end
  endtask

  // IDLE read in cycle c reflects the cache in cycle c - 2, one cycle for the register and one for prdata
  task automatic poll_idle(output bit idle);
    logic [31:0] status;
    apb_read(RegStatus, status);
    idle = status[0];
    if (idle && last_flit_cycle >= cycle - 2)
      fail($sformatf("IDLE read in cycle %0d with a flit on a transmit port in cycle %0d", cycle, last_flit_cycle));
  endtask

  // single snoops to an idle cache, and the link taken down at the first IDLE after each answer
  task automatic link_down_at_idle();
    int sent = 0;
    for (int tag = 1; tag <= knobs.tags && sent < knobs.idle_snoops; tag++) begin
      for (int set = 0; set < knobs.sets && sent < knobs.idle_snoops; set++) begin
        longint line = longint'(tag) * longint'(NumSets) + longint'(set) * longint'(NumSets / knobs.sets);
        int state = rhn_l2_dpi_line_state(line);
        longint start;
        bit idle = 1;
        bit busy_seen = 0;
        if (state == 0) continue;

        // the snoop lands at a different phase of the polling in each trial
        repeat (sent % 3) cycle_once();
        home.busy[line] = 1;
        home.send_snoop(line, SnpOnce, 0, 0, cycle, cycle + 1);
        sent++;
        start = cycle;
        while (!(busy_seen && idle) && cycle - start < 200) begin
          poll_idle(idle);
          if (!idle) busy_seen = 1;
        end
        if (!busy_seen || !idle) begin
          fail($sformatf("snoop of line %h: IDLE did not fall and rise again", line));
          continue;
        end

        link_up = 0;
        link_dropped_at = cycle;
        bus.cb.link_up_in <= 1'b0;
        idle_drops++;
        repeat (6) cycle_once();
        if (!home.idle()) fail($sformatf("snoop of line %h unanswered at the home after the link went down", line));

        // credits held on both sides are lost with the link
        link_dropped_at = -1;
        txreq_held = 0;
        txrsp_held = 0;
        txdat_held = 0;
        rxrsp_credits = 0;
        rxdat_credits = 0;
        rxsnp_credits = 0;
        bus.cb.link_up_in <= 1'b1;
        link_up = 1;
        repeat (16) cycle_once();
      end
    end
    if (idle_drops < knobs.idle_snoops)
      fail($sformatf("only %0d of %0d snoops met a cached line", idle_drops, knobs.idle_snoops));
  endtask

  task automatic read_error_log(output logic [31:0] status, info, addr_lo, addr_hi);
    apb_read(RegErrStatus, status);
    apb_read(RegErrInfo, info);
    apb_read(RegErrAddrLo, addr_lo);
    apb_read(RegErrAddrHi, addr_hi);
  endtask

  // the error log must hold exactly what the model predicts
  function automatic void compare_error_log(logic [31:0] status, info, addr_lo, addr_hi);
    int valid, overflow, code, node, txn_id, id, count, same_cycle;
    longint line;
    rhn_l2_dpi_err_log(valid, overflow, code, node, txn_id, id, line, count, same_cycle);
    if (status[0] != valid[0] || (valid != 0 && status[1] != overflow[0]) ||
        (valid != 0 && same_cycle == 0 && int'(status[7:4]) != code))
      fail($sformatf("error log %h, model predicts valid %0d overflow %0d code %0d", status, valid, overflow, code));
    if (valid != 0 && count == 1 && (int'(info[6:0]) != node || int'(info[15:8]) != txn_id ||
                                     int'(info[21:16]) != id || {addr_hi[15:0], addr_lo[31:6]} != line[41:0]))
      fail($sformatf("error info %h address %h_%h, model predicts node %0d txn %0d id %0d line %h", info, addr_hi,
                     addr_lo, node, txn_id, id, line));
  endfunction

  task automatic check_error_log();
    logic [31:0] status, info, addr_lo, addr_hi;
    read_error_log(status, info, addr_lo, addr_hi);
    compare_error_log(status, info, addr_lo, addr_hi);
  endtask

  task automatic clear_error_log();
    apb_write(RegErrStatus, 32'h3);
    rhn_l2_dpi_err_clear();
  endtask

  // reset values of the register map at this build's size
  task automatic check_reset_values();
    logic [31:0] value;
    logic [31:0] id_expected = {4'd1, 4'd0, 8'd0, 4'd3, 4'($clog2(NumSets)), 4'd0, 4'(ClusterId)};
    logic [11:0] offsets[9] = '{12'h000, 12'h008, 12'h010, 12'h040, 12'h044, 12'h050, 12'h054, 12'h058, 12'h05c};
    apb_read(12'h000, value);
    if (value != id_expected) fail($sformatf("RHN_L2_ID %h, expected %h", value, id_expected));
    for (int i = 1; i < 9; i++) begin
      apb_read(offsets[i], value);
      if (value != 0) fail($sformatf("register %h reads %h after reset", offsets[i], value));
    end
    apb_read(12'h00c, value);
    if (value != 0) fail("RHN_L2_FLUSH does not read 0");
    apb_access(1'b0, 12'h002, '0, value, 1'b1);
    if (value != 0) fail("an unaligned read returns data");
    apb_access(1'b0, 12'h0f0, '0, value, 1'b1);
    if (value != 0) fail("a read of an unlisted offset returns data");
  endtask

  // an idle cache reports no live slot, MSHR or buffer entry
  task automatic check_idle();
    logic [31:0] status;
    repeat (4) cycle_once();
    apb_read(RegStatus, status);
    if (!status[0] || status[14:8] != 0 || status[21:16] != 0 || status[29:24] != 0 || !status[3])
      fail($sformatf("RHN_L2_STATUS %h after the traffic drained", status));
  endtask

  // drain, compare the log with the model and clear both
  int logs_compared[int];

  task automatic check_error_round();
    int valid, overflow, code, node, txn_id, id, count, same_cycle;
    longint line;
    drain();
    // a stray flit holds no entry, so the drain can end while the last one is still on its way to the log
    if (knobs.stray_per_mille > 0) repeat (8) cycle_once();
    rhn_l2_dpi_err_log(valid, overflow, code, node, txn_id, id, line, count, same_cycle);
    check_error_log();
    if (valid != 0 && count == 1) logs_compared[code]++;
    if (valid != 0) clear_error_log();
    traffic_on = 1;
  endtask

  // the codes of the test, as numbered in the error table
  function automatic void check_error_rounds();
    foreach (knobs.logged_codes[i])
      if (!logs_compared.exists(knobs.logged_codes[i]))
        fail($sformatf("no round ended with error code %0d alone in the log", knobs.logged_codes[i]));
  endfunction

  // flits that no entry can take, on the idle cache after reset. A row is one flit or two: channel (1 RXRSP,
  // 0 RXDAT), opcode and TxnID of the first, cycles from the first to the second or -1 for none, channel, opcode
  // and TxnID of the second, then the code of the Error table for each. The rows of l2_dropped_flits come
  // first, then those of l2_retry_ack_to_free_entries.
  localparam int DropRows = 27;
  localparam int RetryAckRows = 2;
  localparam int DropCases[DropRows+RetryAckRows][9] = '{
    // TxnID of a free MSHR, of a free buffer entry, and outside the two ranges, with the opcodes RXRSP accepts
    '{1, 32'h04,   0, -1, 0, 0, 0, 5, 5},
    '{1, 32'h05,  31, -1, 0, 0, 0, 5, 5},
    '{1, 32'h04,  64, -1, 0, 0, 0, 5, 5},
    '{1, 32'h0b,  95, -1, 0, 0, 0, 5, 5},
    '{1, 32'h04,  32, -1, 0, 0, 0, 5, 5},
    '{1, 32'h05,  63, -1, 0, 0, 0, 5, 5},
    '{1, 32'h03,  96, -1, 0, 0, 0, 5, 5},
    '{1, 32'h0b, 255, -1, 0, 0, 0, 5, 5},
    // opcodes the cache never accepts on RXRSP, whatever the TxnID
    '{1, 32'h00,  40, -1, 0, 0, 0, 6, 6},
    '{1, 32'h01,  12, -1, 0, 0, 0, 6, 6},
    '{1, 32'h02,  70, -1, 0, 0, 0, 6, 6},
    '{1, 32'h08, 130, -1, 0, 0, 0, 6, 6},
    '{1, 32'h09,  33, -1, 0, 0, 0, 6, 6},
    '{1, 32'h06, 200, -1, 0, 0, 0, 6, 6},
    '{1, 32'h1f,   3, -1, 0, 0, 0, 6, 6},
    // CompData and DataSepResp beats for a free MSHR and outside the two ranges
    '{0, 32'h04,   0, -1, 0, 0, 0, 5, 5},
    '{0, 32'h0b,  31, -1, 0, 0, 0, 5, 5},
    '{0, 32'h04,  63, -1, 0, 0, 0, 5, 5},
    '{0, 32'h0b, 255, -1, 0, 0, 0, 5, 5},
    // data for a buffer entry, and RXDAT opcodes other than CompData and DataSepResp, whatever the TxnID
    '{0, 32'h04,  64, -1, 0, 0, 0, 7, 7},
    '{0, 32'h0b,  95, -1, 0, 0, 0, 7, 7},
    '{0, 32'h02,  20, -1, 0, 0, 0, 7, 7},
    '{0, 32'h01,  90, -1, 0, 0, 0, 7, 7},
    '{0, 32'h00,  70, -1, 0, 0, 0, 7, 7},
    '{0, 32'h0f, 150, -1, 0, 0, 0, 7, 7},
    // an RXRSP and an RXDAT flit in one cycle, then an RXDAT flit one cycle ahead of an RXRSP flit
    '{1, 32'h01, 100,  0, 0, 32'h04, 101, 6, 5},
    '{0, 32'h0b,  50,  1, 1, 32'h04,  51, 5, 5},
    // RetryAck to a free MSHR and to a free buffer entry
    '{1, 32'h03,   0, -1, 0, 0, 0, 5, 5},
    '{1, 32'h03,  64, -1, 0, 0, 0, 5, 5}
  };

  // A row of one flit must leave its record alone in the log. A row of two must set the overflow bit and keep
  // the record of the first, or of either when both arrive in one cycle. The record names no entry, so its ID
  // and address are 0. The model predicts every field as well.
  task automatic drops_on_idle(int first, int rows);
    traffic_on = 0;
    for (int row = first; row < first + rows; row++) begin
      logic [31:0] status, info, addr_lo, addr_hi;
      bit pair = DropCases[row][3] >= 0;
      bit same_cycle = DropCases[row][3] == 0;
      int src[2] = '{32 + row % 8, 40 + row % 8};
      bit recorded[2];
      for (int flit = 0; flit < (pair ? 2 : 1); flit++) begin
        int opcode = DropCases[row][1 + 4 * flit];
        int txn_id = DropCases[row][2 + 4 * flit];
        longint at = cycle + 2 + (flit == 0 ? 0 : longint'(DropCases[row][3]));
        if (DropCases[row][4 * flit] != 0)
          home.send_rsp(src[flit], txn_id, rsp_op_e'(opcode), RespErrOk, 0, 0, 0, at);
        else
          home.send_dat(src[flit], src[flit] + 16, txn_id, dat_op_e'(opcode), RespErrOk, 0, 0, 0, rng.line(), at);
        home.injected_errors++;
      end
      settle(8);
      read_error_log(status, info, addr_lo, addr_hi);
      foreach (recorded[flit])
        recorded[flit] = int'(status[7:4]) == DropCases[row][7 + flit] && int'(info[6:0]) == src[flit] &&
                         int'(info[15:8]) == DropCases[row][2 + 4 * flit];
      if (!status[0] || status[1] != pair || info[21:16] != 0 || addr_lo != 0 || addr_hi != 0 ||
          !(recorded[0] || (same_cycle && recorded[1])))
        fail($sformatf("dropped flits of row %0d: error log %h info %h address %h_%h, expected code %0d node %0d TxnID %0d%s",
                       row, status, info, addr_hi, addr_lo, DropCases[row][7], src[0], DropCases[row][2],
                       same_cycle ? " or those of the second flit" : ""));
      compare_error_log(status, info, addr_lo, addr_hi);
      clear_error_log();
    end
    traffic_on = 1;
  endtask

  function automatic int event_count(int event_id);
    if (event_id < NumEvents) return rhn_l2_dpi_count(event_id);
    return tb_counts.exists(event_id) ? tb_counts[event_id] : 0;
  endfunction

  function automatic string event_name(int event_id);
    if (event_id < NumEvents) return EventNames[event_id];
    return TbCountNames[event_id-NumEvents];
  endfunction

  function automatic void print_summary();
    string line = "summary:";
    for (int i = 0; i <= TbLastCount; i++) line = {line, $sformatf(" %s %0d", event_name(i), event_count(i))};
    $display("%s outside_rules %0d injected_errors %0d", line, home.outside_rules, home.injected_errors);
  endfunction

  // a directed test fails unless its summary shows that its situation happened
  function automatic void check_needs();
    foreach (knobs.need[i])
      if (event_count(i) < knobs.need[i])
        fail($sformatf("%s is %0d, the test needs at least %0d", event_name(i), event_count(i), knobs.need[i]));
  endfunction

  task automatic check_targets();
    real rate;
    case (test_name)
      "l2_hit_latency": begin
        $display("l2_hit_latency: %0d cycles at most", hit_latency_max);
        if (hit_latency_max > HitLatencyMax) fail($sformatf("hit latency %0d", hit_latency_max));
        if (hit_latency_max == 0) fail("no unloaded hit was measured");
      end
      "l2_miss_latency": begin
        $display("l2_miss_latency: %0d cycles at most (request on TXREQ in cycle %0d), %0d where no WriteBackFull or Evict went first",
                 miss_latency_max, miss_latency_cycle, miss_latency_alone);
        if (miss_latency_max > MissLatencyMax) fail($sformatf("miss latency %0d", miss_latency_max));
        if (miss_latency_max == 0) fail("no unloaded miss was measured");
      end
      "l2_snoop_latency": begin
        $display("l2_snoop_latency: %0d cycles at most over %0d snoops", snoop_latency_max, snoops_measured);
        if (snoop_latency_max > SnoopLatencyMax) fail($sformatf("snoop latency %0d", snoop_latency_max));
        if (snoop_latency_max == 0) fail("no unloaded snoop was measured");
      end
      "l2_hit_rate": begin
        rate = real'(window_responses - 1) / real'(window_last - window_first);
        $display("l2_hit_rate: %0.3f responses a cycle", rate);
        if (rate < 1.0) fail("hit rate below one a cycle");
      end
      "l2_partial_store_rate": begin
        rate = real'(window_responses - 1) / real'(window_last - window_first);
        $display("l2_partial_store_rate: %0.3f responses a cycle", rate);
        if (rate < 0.5) fail("partial store rate below one every two cycles");
      end
      "l2_miss_stream": begin
        rate = real'(window_fills) / real'(window_last - window_start);
        $display("l2_miss_stream: %0.3f fills a cycle", rate);
        if (rate < MissStreamFills) fail("miss stream below target");
      end
      "l2_hit_under_miss": begin
        $display("l2_hit_under_miss: %0.3f hits a cycle alone, %0.3f with 32 misses outstanding, ratio %0.3f",
                 hit_rate_alone, hit_rate_under_misses, hit_rate_under_misses / hit_rate_alone);
        if (misses_left != L2NumMshrs) fail($sformatf("%0d misses left outstanding at the end of the window", misses_left));
        if (hit_rate_under_misses < HitUnderMissRatio * hit_rate_alone) fail("hit rate under misses below target");
      end
      // the first hit follows the first parked Load and the last hit ends the stream
      "l2_hits_beside_parked_loads": begin
        $display("l2_hits_beside_parked_loads: %0d hits answered over %0d cycles", window_responses, hit_span);
        if (window_responses != hits_expected)
          fail($sformatf("%0d responses in the window, %0d hits expected", window_responses, hits_expected));
        if (hit_span > longint'(4 * hits_expected / 3 - 2))
          fail($sformatf("hits answered over %0d cycles, one request a cycle gives %0d", hit_span,
                         4 * hits_expected / 3 - 2));
      end
      "l2_hits_beside_loads_parked_on_writeback": begin
        $display("l2_hits_beside_loads_parked_on_writeback: %0d hits answered over %0d cycles, %s",
                 window_responses, hit_span,
                 $sformatf("%0d Loads still parked on %0d buffer entries", parked_unanswered, entries_held));
        if (window_responses != hits_expected)
          fail($sformatf("%0d responses in the window, %0d hits expected", window_responses, hits_expected));
        if (parked_unanswered != hits_expected / 3 || entries_held != hits_expected / 3)
          fail($sformatf("%0d Loads unanswered and %0d buffer entries live after the hits, %0d of each expected",
                         parked_unanswered, entries_held, hits_expected / 3));
        if (hit_span > longint'(4 * hits_expected / 3 - 2))
          fail($sformatf("hits answered over %0d cycles, one request a cycle gives %0d", hit_span,
                         4 * hits_expected / 3 - 2));
      end
      "l2_flush_full": begin
        $display("l2_flush_full: %0d cycles", flush_cycles);
        if (flush_cycles > longint'(FlushCyclesMax)) fail("flush slower than target");
      end
      default: ;
    endcase
  endtask

  initial begin
    static int seed = 1;
    static int resets_done = 0;
    static int next_error_round = 0;
    knobs = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "l2_random";
    void'($value$plusargs("SEED=%d", seed));
    if (!configure(test_name, knobs)) begin
      $display("FAIL %s: unknown test", test_name);
      $finish;
    end
    rng = new(seed);
    home = new(knobs, rng, ClusterId, NumSets);
    cluster = new(knobs, rng, home);
    rhn_l2_dpi_init(NumSets, ClusterId, longint'(L2DefaultHomeNodeIds), $test$plusargs("TRACE"));
    window_start = -1;

    reset_cache(test_name == "l2_first_cycle_after_reset");
    if (test_name == "l2_register_reset_values") check_reset_values();
    traffic_on = 1;
    if (test_name == "l2_hit_under_miss") measure_hit_under_miss();
    if (test_name == "l2_id_reuse_at_response") reuse_ids_at_response();
    if (test_name == "l2_hits_beside_parked_loads") hits_beside_parked_loads();
    if (test_name == "l2_request_meets_writeback_free") request_meets_writeback_free();
    if (test_name == "l2_hits_beside_loads_parked_on_writeback") hits_beside_loads_parked_on_writeback();
    if (test_name == "l2_dropped_flits") drops_on_idle(0, DropRows);
    if (test_name == "l2_retry_ack_to_free_entries") drops_on_idle(DropRows, RetryAckRows);
    while (cluster.issued < knobs.requests && cycle < Watchdog * 4) begin
      cycle_once();
      if (knobs.error_round > 0 && cluster.issued >= next_error_round) begin
        next_error_round += knobs.error_round;
        check_error_round();
      end
      if (!window_open && window_start < 0 && cluster.issued >= knobs.requests / 4) begin
        window_start = cycle;
        window_open = 1;
      end
      if (knobs.flush_at >= 0 && cluster.issued >= knobs.flush_at && !flushed &&
          (!knobs.flush_on_make_read_unique || rhn_l2_dpi_mshrs_live_opcode(int'(ReqMakeReadUnique)) > 0)) begin
        traffic_on = 0;
        flush();
        traffic_on = 1;
      end
      if (resets_done < knobs.resets && cluster.issued >= (resets_done + 1) * knobs.requests / (knobs.resets + 1)) begin
        resets_done++;
        if (rhn_l2_dpi_live() > 0) tb_counts[TbResetsInTraffic]++;
        apb_write(RegCtrl, 32'h1);
        reset_cache(1);
      end
    end
    window_open = 0;
    if (cluster.issued < knobs.requests)
      fail($sformatf("only %0d of %0d requests issued in %0d cycles", cluster.issued, knobs.requests, Watchdog * 4));
    drain();
    if (test_name == "l2_snoop_latency") snoop_idle_lines();
    if (knobs.idle_snoops > 0) link_down_at_idle();
    if (knobs.error_round > 0) check_error_rounds();
    if (knobs.flush_at >= 0 && !flushed) flush();

    check_idle();
    check_error_log();
    check_targets();
    failures += rhn_l2_dpi_final_check() + home.failures + checks.failures;
    print_summary();
    check_needs();
    if (failures == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, failures);
    $finish;
  end

endmodule
