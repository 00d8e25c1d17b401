package rhn_l2_tb_pkg;

  import rhn_pkg::*;
  import rhn_l2_pkg::*;

  // reference model
  import "DPI-C" function void rhn_l2_dpi_init(input int num_sets, input int cluster_id, input longint home_nids,
                                               input int trace);
  import "DPI-C" function void rhn_l2_dpi_reset();
  import "DPI-C" function void rhn_l2_dpi_cycle(input longint cycle);
  import "DPI-C" function void rhn_l2_dpi_request(input int id, input int op, input longint line, input longint be,
                                                  input bit [511:0] data);
  import "DPI-C" function void rhn_l2_dpi_response(input int id, input int error, input bit [511:0] data);
  import "DPI-C" function void rhn_l2_dpi_txreq(input int tgt, input int src, input int txn_id, input int opcode,
                                                input longint line, input int order, input int allow_retry,
                                                input int p_crd_type, input int exp_comp_ack);
  import "DPI-C" function void rhn_l2_dpi_rsp(input int direction, input int tgt, input int src, input int txn_id,
                                              input int opcode, input int resp_err, input int resp,
                                              input int fwd_state, input int dbid, input int p_crd_type);
  import "DPI-C" function void rhn_l2_dpi_dat(input int direction, input int tgt, input int src, input int txn_id,
                                              input int home_nid, input int opcode, input int resp_err,
                                              input int resp, input int fwd_state, input int dbid,
                                              input int data_id, input int be, input bit [255:0] data);
  import "DPI-C" function void rhn_l2_dpi_snp(input int tgt, input int src, input int txn_id, input int fwd_nid,
                                              input int fwd_txn_id, input int opcode, input longint line);
  import "DPI-C" function void rhn_l2_dpi_flush_start();
  import "DPI-C" function void rhn_l2_dpi_flush_done();
  import "DPI-C" function void rhn_l2_dpi_err_clear();
  import "DPI-C" function void rhn_l2_dpi_err_log(output int valid, output int overflow, output int code,
                                                  output int node, output int txn_id, output int id,
                                                  output longint line, output int count,
                                                  output int same_cycle);
  import "DPI-C" function int rhn_l2_dpi_line_state(input longint line);
  import "DPI-C" function int rhn_l2_dpi_live();
  import "DPI-C" function int rhn_l2_dpi_slots_live();
  import "DPI-C" function int rhn_l2_dpi_mshrs_live();
  import "DPI-C" function int rhn_l2_dpi_wb_live();
  import "DPI-C" function int rhn_l2_dpi_mshrs_live_opcode(input int opcode);
  import "DPI-C" function int rhn_l2_dpi_final_check();
  import "DPI-C" function int rhn_l2_dpi_errors();
  import "DPI-C" function int rhn_l2_dpi_count(input int event_id);

  typedef bit [511:0] line_data_t;
  typedef bit [255:0] beat_data_t;
  typedef longint unsigned byte_mask_t;

  // fabric nodes other than the cache and its homes
  localparam int MemoryNode = 48;
  localparam int OtherCluster = 5;
  localparam int IoNode = 20;

  // home directory entry for this cluster
  localparam int ListedNone = 0;
  localparam int ListedShared = 1;
  localparam int ListedUnique = 2;
  localparam int ListedOwner = 3;

  // model event counters
  localparam int EvHit = 0;
  localparam int EvFill = 1;
  localparam int EvErrorFill = 2;
  localparam int EvSnoop = 3;
  localparam int EvSnoopFwd = 4;
  localparam int EvSnoopWb = 5;
  localparam int EvVictim = 6;
  localparam int EvRetry = 7;
  localparam int EvEarlyGrant = 8;
  localparam int EvMruLost = 9;
  localparam int EvSnoopReorder = 10;
  localparam int EvSnoopFill = 11;
  localparam int EvSnoopFwdWb = 12;
  localparam int EvMruLostUnique = 13;
  localparam int EvSetReserved = 14;
  localparam int EvMshrsFull = 15;
  localparam int EvWbFull = 16;
  localparam int EvSlotsFull = 17;
  localparam int EvFlushSnoop = 18;
  localparam int EvWbRetriedWait = 19;
  localparam int EvCleanSharedDirty = 20;
  localparam int EvFlushDrain = 21;
  localparam int EvFlushMru = 22;
  localparam int EvSnoopWbRetried = 23;
  localparam int EvSnoopWbFreed = 24;
  localparam int EvSnoopWbReleased = 25;
  localparam int NumEvents = 26;

  // summary names of the model counters
  localparam string EventNames[NumEvents] = '{
    "hits", "fills", "error_fills", "snoops", "forwarded", "buffered", "victims", "retries", "early_grants",
    "lost_copies", "reordered", "snoops_on_fill", "forwards_to_buffer", "lost_to_snp_unique", "sets_reserved",
    "mshrs_full", "buffer_full", "slots_full", "snoops_in_flush", "waits_on_retried_buffer", "clean_shared_dirty",
    "flush_drains", "flush_over_make_read_unique", "snoops_on_retried_buffer", "snoops_on_freed_buffer",
    "snoops_after_release"
  };

  // testbench counters, numbered after the model's
  localparam int TbResetsInTraffic = NumEvents;
  localparam int TbFirstCycleOffers = NumEvents + 1;
  localparam int TbReuseBefore = NumEvents + 2;
  localparam int TbReuseAt = NumEvents + 3;
  localparam int TbReuseAfter = NumEvents + 4;
  localparam int TbLastCount = TbReuseAfter;

  localparam string TbCountNames[TbLastCount-NumEvents+1] = '{
    "resets_in_traffic", "first_cycle_offers", "reuse_before_response", "reuse_at_response", "reuse_after_response"
  };

  // performance targets of the specification
  localparam int HitLatencyMax = 8;
  localparam int MissLatencyMax = 8;
  localparam int SnoopLatencyMax = 8;
  localparam real HitUnderMissRatio = 0.9;
  localparam real MissStreamFills = 0.192;
  localparam int FlushCyclesMax = 40000;

  class rhn_l2_random;
    longint unsigned state;

    function new(int unsigned seed);
      state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) * 64'hbf58_476d_1ce4_e5b9);
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return int'(state >> 16);
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction

    function line_data_t line();
      line_data_t value;
      for (int i = 0; i < 16; i++) value[32*i+:32] = next();
      return value;
    endfunction
  endclass

  class rhn_l2_knobs;
    int requests = 2000;
    int sets = 4;
    int tags = 12;
    int load_pct = 55;
    int store_pct = 35;
    int clean_shared_pct = 5;
    int partial_pct = 40;
    int id_reuse_pct = 0;
    int retry_pct = 10;
    int retry_wb_pct = 10;
    int grant_first_pct = 30;
    int separate_pct = 25;
    int data_first_pct = 50;
    int direct_pct = 20;
    int forward_pct = 20;
    int error_pct = 2;
    int wb_error_pct = 1;
    int agent_per_mille = 20;
    int agent_ahead_pct = 50;
    int rogue_per_mille = 5;
    int unknown_snoop_pct = 0;
    int fwd_to_shared_pct = 0;
    int delay_min = 2;
    int delay_max = 40;
    int beat_spread = 3;
    int tx_credit_pct = 80;
    // TXDAT credits the cache may hold, and the first cycle a TXDAT credit may be given
    int txdat_credit_limit = 15;
    longint txdat_credit_from = 0;
    int request_gap_pct = 30;
    int flush_at = -1;
    int resets = 0;
    bit sequential = 0;
    int fill_snoop_pct = 0;
    int wb_delay_min = -1;
    int wb_delay_max = -1;
    bit flush_snoops = 0;
    bit flush_on_make_read_unique = 0;
    int reuse_trials = 0;
    int error_round = 0;
    // error codes that some round must end with alone in the log
    int logged_codes[$];
    // RXRSP and RXDAT flits with a TxnID that no entry can have, per thousand cycles of traffic
    int stray_per_mille = 0;
    int rsp_credit_hold = 0;
    bit repeat_wb_retry = 0;
    int idle_snoops = 0;
    // least count of each event that the test must show, by event number
    int need[int];

    // no retries, error completions, other agents or rogue snoops
    function void quiet_home();
      retry_pct = 0;
      retry_wb_pct = 0;
      error_pct = 0;
      wb_error_pct = 0;
      agent_per_mille = 0;
      rogue_per_mille = 0;
    endfunction
  endclass

  typedef struct {
    rsp_flit_t flit;
    longint due;
  } rsp_item_t;

  typedef struct {
    dat_flit_t flit;
    longint due;
  } dat_item_t;

  typedef struct {
    snp_flit_t flit;
    longint due;
  } snp_item_t;

  // one job of a line at the home: a request of the cache or an operation of another agent
  typedef struct {
    bit agent;
    req_flit_t req;
    int agent_kind;
  } job_t;

  typedef enum int {
    AgentReadShared,
    AgentReadUnique,
    AgentReadOnce,
    AgentCleanShared,
    AgentWrite
  } agent_e;

  typedef struct {
    longint line;
    int opcode;
    bit agent_write;
    bit rogue;
    bit rsp_seen;
    int beats;
    int fwd_beats;
    line_data_t data;
    line_data_t fwd_data;
    int resp;
    int fwd_state;
    bit forwarded;
    bit with_data;
  } snoop_rec_t;

  typedef struct {
    longint line;
    bit writeback;
    int beats;
    line_data_t data;
    int resp;
  } dbid_rec_t;

  // behavioural home of every line: serializes each line, keeps a directory, and answers the cache
  class rhn_l2_home;
    rhn_l2_knobs knobs;
    rhn_l2_random rng;
    int cluster_id;
    int home_nids[L2NumHomes];
    int num_sets;

    line_data_t memory[longint];
    int listed[longint];
    bit busy[longint];
    job_t queue[longint][$];
    snoop_rec_t snoops[int];
    dbid_rec_t dbids[int];
    int next_snoop_txn;
    int next_dbid;
    int failures;
    int injected_errors;
    bit active;
    int outside_rules;

    rsp_item_t rsp_out[$];
    dat_item_t dat_out[$];
    snp_item_t snp_out[$];

    function new(rhn_l2_knobs knobs_, rhn_l2_random rng_, int cluster_id_, int num_sets_);
      knobs = knobs_;
      rng = rng_;
      cluster_id = cluster_id_;
      num_sets = num_sets_;
      for (int i = 0; i < L2NumHomes; i++) home_nids[i] = 32 + i;
    endfunction

    function void clear();
      listed.delete();
      busy.delete();
      queue.delete();
      snoops.delete();
      dbids.delete();
      rsp_out.delete();
      dat_out.delete();
      snp_out.delete();
    endfunction

    function void fail(string message);
      failures++;
      if (failures <= 20) $display("HOME ERROR: %s", message);
    endfunction

    function int home_of(longint line);
      return home_nids[line[2:0]];
    endfunction

    function line_data_t line_value(longint line);
      if (!memory.exists(line)) memory[line] = {16{line[31:0] ^ 32'h5a5a_0000}};
      return memory[line];
    endfunction

    function int get_listed(longint line);
      return listed.exists(line) ? listed[line] : ListedNone;
    endfunction

    function longint due(int extra = 0);
      return longint'(rng.range(knobs.delay_min, knobs.delay_max)) + longint'(extra);
    endfunction

    function longint wb_due();
      if (knobs.wb_delay_min < 0) return due();
      return longint'(rng.range(knobs.wb_delay_min, knobs.wb_delay_max));
    endfunction

    function int alloc_dbid();
      for (int i = 0; i < 256; i++) begin
        int candidate = (next_dbid + i) % 256;
        if (!dbids.exists(candidate)) begin
          next_dbid = candidate + 1;
          return candidate;
        end
      end
      fail("no free DBID");
      return 0;
    endfunction

    function int alloc_snoop_txn();
      for (int i = 0; i < 256; i++) begin
        int candidate = (next_snoop_txn + i) % 256;
        if (!snoops.exists(candidate)) begin
          next_snoop_txn = candidate + 1;
          return candidate;
        end
      end
      fail("no free snoop TxnID");
      return 0;
    endfunction

    // outbound flits
    function void send_rsp(int src, int txn_id, rsp_op_e opcode, resp_err_e resp_err, int resp, int dbid,
                           int p_crd_type, longint at);
      rsp_item_t item;
      item.flit = '0;
      item.flit.tgt_id = node_id_t'(cluster_id);
      item.flit.src_id = node_id_t'(src);
      item.flit.txn_id = txn_id_t'(txn_id);
      item.flit.opcode = opcode;
      item.flit.resp_err = resp_err;
      item.flit.resp = resp_t'(resp);
      item.flit.dbid = txn_id_t'(dbid);
      item.flit.p_crd_type = p_crd_type_e'(p_crd_type);
      item.due = at;
      rsp_out.push_back(item);
    endfunction

    function void send_dat(int src, int home, int txn_id, dat_op_e opcode, resp_err_e resp_err, int resp,
                           int dbid, int beat, line_data_t value, longint at);
      dat_item_t item;
      item.flit = '0;
      item.flit.tgt_id = node_id_t'(cluster_id);
      item.flit.src_id = node_id_t'(src);
      item.flit.txn_id = txn_id_t'(txn_id);
      item.flit.home_nid = node_id_t'(home);
      item.flit.opcode = opcode;
      item.flit.resp_err = resp_err;
      item.flit.resp = resp_t'(resp);
      item.flit.dbid = txn_id_t'(dbid);
      item.flit.data_id = beat_id_t'(beat);
      item.flit.be = '1;
      item.flit.data = value[256*beat+:256];
      item.due = at;
      dat_out.push_back(item);
    endfunction

    function void send_snoop(longint line, snp_op_e opcode, bit agent_write, bit rogue, longint now,
                             longint at = -1);
      snp_item_t item;
      snoop_rec_t rec;
      int txn_id = alloc_snoop_txn();
      rec = '{default: 0};
      rec.line = line;
      rec.opcode = int'(opcode);
      rec.agent_write = agent_write;
      rec.rogue = rogue;
      snoops[txn_id] = rec;
      if (rogue) outside_rules++;
      item.flit = '0;
      item.flit.tgt_id = node_id_t'(cluster_id);
      item.flit.src_id = node_id_t'(home_of(line));
      item.flit.txn_id = txn_id_t'(txn_id);
      item.flit.fwd_nid = node_id_t'(OtherCluster);
      item.flit.fwd_txn_id = txn_id_t'(rng.range(0, 255));
      item.flit.opcode = opcode;
      item.flit.addr = line_addr_t'(line);
      item.due = at >= 0 ? at : now + longint'(rng.range(1, 4));
      snp_out.push_back(item);
    endfunction

    // an RXRSP or RXDAT flit with a TxnID outside 0 to 31 and 64 to 95, which the cache drops and logs. Half
    // carry an opcode the cache accepts, so that free TxnIDs are logged as often as unexpected opcodes.
    // PCrdGrant is left out because it is taken whatever its TxnID.
    function void send_stray(longint now);
      int txn_id = rng.chance(50) ? rng.range(32, 63) : rng.range(96, 255);
      int src = rng.range(0, 127);
      longint at = now + longint'(rng.range(1, 4));
      bit accepted = rng.chance(50);
      injected_errors++;
      if (rng.chance(50)) begin
        dat_op_e data_ops[2] = '{DatCompData, DatDataSepResp};
        dat_op_e opcode = accepted ? data_ops[rng.range(0, 1)] : dat_op_e'(rng.range(0, 15));
        send_dat(src, rng.range(0, 127), txn_id, opcode, RespErrOk, 0, 0, rng.range(0, 1), rng.line(), at);
      end else begin
        rsp_op_e rsp_ops[4] = '{RspRetryAck, RspComp, RspCompDbidResp, RspRespSepData};
        rsp_op_e opcode = accepted ? rsp_ops[rng.range(0, 3)] : rsp_op_e'(rng.range(0, 31));
        if (opcode == RspPCrdGrant) opcode = RspComp;
        send_rsp(src, txn_id, opcode, RespErrOk, 0, 0, 0, at);
      end
    endfunction

    // first flit in each queue whose time has come, so delays reorder flits
    function bit pop_rsp(longint now, output rsp_flit_t flit);
      foreach (rsp_out[i]) if (rsp_out[i].due <= now) begin
        flit = rsp_out[i].flit;
        rsp_out.delete(i);
        return 1;
      end
      return 0;
    endfunction

    function bit pop_dat(longint now, output dat_flit_t flit);
      foreach (dat_out[i]) if (dat_out[i].due <= now) begin
        flit = dat_out[i].flit;
        dat_out.delete(i);
        return 1;
      end
      return 0;
    endfunction

    // snoops keep their order
    function bit pop_snp(longint now, output snp_flit_t flit);
      if (snp_out.size() == 0 || snp_out[0].due > now) return 0;
      flit = snp_out[0].flit;
      void'(snp_out.pop_front());
      return 1;
    endfunction

    // requests from the cache
    function void on_txreq(req_flit_t flit, longint now);
      longint line = longint'(flit.addr) >> 6;
      int retry_pct = flit.opcode inside {ReqWriteBackFull, ReqEvict} ? knobs.retry_wb_pct : knobs.retry_pct;
      job_t job;
      if (int'(flit.tgt_id) != home_of(line)) fail($sformatf("request for line %h sent to node %0d", line, flit.tgt_id));
      if (flit.allow_retry && rng.chance(retry_pct)) begin
        longint ack_at = now + due();
        longint grant_at = rng.chance(knobs.grant_first_pct) ? now + 1 : ack_at + due();
        int p_crd_type = rng.range(0, 1);
        send_rsp(home_of(line), int'(flit.txn_id), RspRetryAck, RespErrOk, 0, 0, p_crd_type, ack_at);

        // the second RetryAck breaks the home's rules and must reach the cache before the grant
        if (knobs.repeat_wb_retry && flit.opcode inside {ReqWriteBackFull, ReqEvict}) begin
          outside_rules++;
          send_rsp(home_of(line), int'(flit.txn_id), RspRetryAck, RespErrOk, 0, 0, p_crd_type, ack_at + 2);
          grant_at = ack_at + 8 + due();
        end
        send_rsp(home_of(line), 0, RspPCrdGrant, RespErrOk, 0, 0, p_crd_type, grant_at);
        return;
      end
      job = '{default: 0};
      job.req = flit;
      queue[line].push_back(job);
    endfunction

    // data completion of a read, by one of the four paths
    function void complete_read(longint line, req_flit_t req, int resp, longint now);
      int home = home_of(line);
      int dbid = alloc_dbid();
      line_data_t value = line_value(line);
      longint at = now + due();
      resp_err_e data_err = RespErrOk;

      // SnpOnce leaves every state as it was, so this snoop outside the home's rules keeps the directory right
      if (rng.chance(knobs.fill_snoop_pct)) send_snoop(line, SnpOnce, 0, 1, now, at + longint'(rng.range(-2, 8)));

      dbids[dbid] = '{line: line, writeback: 0, beats: 0, data: '0, resp: 0};
      if (rng.chance(knobs.error_pct)) begin
        injected_errors++;
        if (rng.chance(50)) begin
          send_rsp(home, int'(req.txn_id), RspComp, RespErrNderr, 0, dbid, 0, at);
          return;
        end
        data_err = RespErrDerr;
      end
      if (rng.chance(knobs.separate_pct)) begin
        int data_src = rng.chance(knobs.direct_pct) ? MemoryNode : home;
        longint data_at = rng.chance(knobs.data_first_pct) ? at - 1 : at + longint'(rng.range(1, 20));
        send_rsp(home, int'(req.txn_id), RspRespSepData, RespErrOk, resp, dbid, 0, at);
        send_dat(data_src, home, int'(req.txn_id), DatDataSepResp, data_err, resp, dbid, 1, value, data_at);
        send_dat(data_src, home, int'(req.txn_id), DatDataSepResp, data_err, resp, dbid, 0, value,
                 data_at + longint'(rng.range(0, 3)));
      end else begin
        int src = home;
        int data_resp = resp;
        if (rng.chance(knobs.direct_pct)) src = MemoryNode;
        else if (rng.chance(knobs.forward_pct)) begin
          src = OtherCluster;
          if (resp == 2 && rng.chance(50)) data_resp = 6;
        end
        send_dat(src, home, int'(req.txn_id), DatCompData, data_err, data_resp, dbid, rng.range(0, 1), value, at);
        send_dat(src, home, int'(req.txn_id), DatCompData, data_err, data_resp, dbid,
                 int'(dat_out[$].flit.data_id) ^ 1, value, at + longint'(rng.range(0, knobs.beat_spread)));
      end
    endfunction

    function void start_cache_job(longint line, req_flit_t req, longint now);
      int home = home_of(line);
      case (req.opcode)
        ReqReadShared: begin
          complete_read(line, req, 1, now);
          listed[line] = ListedShared;
          busy[line] = 1;
        end
        ReqReadUnique: begin
          complete_read(line, req, 2, now);
          listed[line] = ListedUnique;
          busy[line] = 1;
        end
        ReqMakeReadUnique: begin
          if (get_listed(line) == ListedNone) begin
            complete_read(line, req, 2, now);
          end else begin
            int dbid = alloc_dbid();
            dbids[dbid] = '{line: line, writeback: 0, beats: 0, data: '0, resp: 0};
            if (rng.chance(knobs.error_pct)) begin
              injected_errors++;
              send_rsp(home, int'(req.txn_id), RspComp, RespErrNderr, 0, dbid, 0, now + due());
            end else begin
              send_rsp(home, int'(req.txn_id), RspComp, RespErrOk, 2, dbid, 0, now + due());
            end
          end
          listed[line] = ListedUnique;
          busy[line] = 1;
        end
        ReqCleanShared, ReqCleanInvalid: begin
          send_rsp(home, int'(req.txn_id), RspComp, RespErrOk, rng.range(0, 1), 0, 0, now + due());
          if (req.opcode == ReqCleanInvalid) listed[line] = ListedNone;
        end
        ReqWriteBackFull: begin
          if (rng.chance(knobs.wb_error_pct)) begin
            injected_errors++;
            send_rsp(home, int'(req.txn_id), RspComp, RespErrNderr, 0, 0, 0, now + wb_due());
            listed[line] = ListedNone;
          end else begin
            int dbid = alloc_dbid();
            dbids[dbid] = '{line: line, writeback: 1, beats: 0, data: '0, resp: 0};
            send_rsp(home, int'(req.txn_id), RspCompDbidResp, RespErrOk, 0, dbid, 0, now + wb_due());
            busy[line] = 1;
          end
        end
        ReqEvict: begin
          send_rsp(home, int'(req.txn_id), RspComp, RespErrOk, 0, 0, 0, now + wb_due());
          listed[line] = ListedNone;
        end
        default: fail($sformatf("opcode %h from the cache", req.opcode));
      endcase
    endfunction

    function snp_op_e agent_snoop(int kind, int held);
      bit fwd = held inside {ListedUnique, ListedOwner} || rng.chance(knobs.fwd_to_shared_pct);
      case (kind)
        AgentReadShared: begin
          if (fwd && rng.chance(50)) begin
            case (rng.range(0, 2))
              0: return SnpSharedFwd;
              1: return SnpCleanFwd;
              default: return SnpNotSharedDirtyFwd;
            endcase
          end
          case (rng.range(0, 2))
            0: return SnpShared;
            1: return SnpClean;
            default: return SnpNotSharedDirty;
          endcase
        end
        AgentReadUnique: begin
          if (fwd && rng.chance(50)) return SnpUniqueFwd;
          return rng.chance(50) ? SnpUnique : SnpCleanInvalid;
        end
        AgentReadOnce: return fwd && rng.chance(50) ? SnpOnceFwd : SnpOnce;
        AgentCleanShared: return SnpCleanShared;
        default: return rng.chance(50) ? SnpMakeInvalid : SnpCleanInvalid;
      endcase
    endfunction

    function void start_agent_job(longint line, int kind, longint now);
      if (get_listed(line) == ListedNone) begin
        if (kind == AgentWrite) memory[line] = rng.line();
        return;
      end
      if (rng.chance(knobs.unknown_snoop_pct)) begin
        injected_errors++;
        send_snoop(line, snp_op_e'(5'h1f), 0, 0, now);
      end else begin
        snp_op_e opcode = agent_snoop(kind, get_listed(line));
        send_snoop(line, opcode, kind == AgentWrite, 0, now);
      end
      busy[line] = 1;
    endfunction

    // a snoop outside the home's rules, to a line that no copy of this cluster can be in
    function void rogue_snoop(longint line, longint now);
      if (get_listed(line) != ListedNone) return;
      if (busy.exists(line) && busy[line]) return;
      if (queue.exists(line)) foreach (queue[line][i]) if (queue[line][i].req.opcode inside {ReqWriteBackFull, ReqEvict}) return;
      send_snoop(line, agent_snoop(rng.range(0, 4), ListedNone), 0, 1, now);
    endfunction

    int walk_position;

    // sets = 0 spreads lines over every set; sequential walks set by set, then tag by tag
    function longint pick_line();
      int sets = knobs.sets == 0 ? num_sets : knobs.sets;
      int set = rng.range(0, sets - 1);
      int tag = rng.range(1, knobs.tags);
      int stride = num_sets / sets;
      if (knobs.sequential) begin
        set = walk_position % sets;
        tag = 1 + (walk_position / sets) % knobs.tags;
        walk_position++;
      end
      return longint'(tag) * longint'(num_sets) + longint'(set) * longint'(stride);
    endfunction

    function void step(longint now);
      longint lines[$];
      if (active && rng.range(0, 999) < knobs.agent_per_mille) begin
        longint line = pick_line();
        job_t job = '{default: 0};
        job.agent = 1;
        job.agent_kind = rng.range(0, 4);
        if (rng.chance(knobs.agent_ahead_pct)) queue[line].push_front(job);
        else queue[line].push_back(job);
      end
      if (active && rng.range(0, 999) < knobs.rogue_per_mille) rogue_snoop(pick_line(), now);
      // drawn only when strays are on, so the other tests keep their draws
      if (active && knobs.stray_per_mille > 0 && rng.range(0, 999) < knobs.stray_per_mille) send_stray(now);

      foreach (queue[line]) lines.push_back(line);
      foreach (lines[i]) begin
        longint line = lines[i];
        job_t job;
        if (busy.exists(line) && busy[line]) continue;
        job = queue[line].pop_front();
        if (queue[line].size() == 0) queue.delete(line);
        if (job.agent) start_agent_job(line, job.agent_kind, now);
        else start_cache_job(line, job.req, now);
      end
    endfunction

    // responses and data from the cache
    function void on_txrsp(rsp_flit_t flit);
      int txn_id = int'(flit.txn_id);
      if (flit.opcode == RspCompAck) begin
        if (!dbids.exists(txn_id) || dbids[txn_id].writeback) begin
          fail($sformatf("CompAck with DBID %0d names no read", txn_id));
          return;
        end
        busy[dbids[txn_id].line] = 0;
        dbids.delete(txn_id);
        return;
      end
      if (!snoops.exists(txn_id)) begin
        fail($sformatf("snoop response TxnID %0d names no snoop", txn_id));
        return;
      end
      snoops[txn_id].rsp_seen = 1;
      snoops[txn_id].resp = int'(flit.resp);
      snoops[txn_id].fwd_state = int'(flit.fwd_state);
      snoops[txn_id].forwarded = flit.opcode == RspSnpRespFwded;
      snoop_done(txn_id);
    endfunction

    function void on_txdat(dat_flit_t flit);
      int txn_id = int'(flit.txn_id);
      int beat = int'(flit.data_id);
      if (flit.opcode == DatCopyBackWrData) begin
        if (!dbids.exists(txn_id) || !dbids[txn_id].writeback) begin
          fail($sformatf("CopyBackWrData with DBID %0d names no WriteBackFull", txn_id));
          return;
        end
        dbids[txn_id].data[256*beat+:256] = flit.data;
        dbids[txn_id].resp = int'(flit.resp);
        dbids[txn_id].beats++;
        if (dbids[txn_id].beats == 2) begin
          longint line = dbids[txn_id].line;
          if (dbids[txn_id].resp[2]) memory[line] = dbids[txn_id].data;
          listed[line] = ListedNone;
          busy[line] = 0;
          dbids.delete(txn_id);
        end
        return;
      end
      if (flit.opcode == DatCompData) begin
        txn_id = int'(flit.dbid);
        if (!snoops.exists(txn_id)) begin
          fail($sformatf("forwarded CompData names snoop %0d, which is not outstanding", txn_id));
          return;
        end
        snoops[txn_id].fwd_data[256*beat+:256] = flit.data;
        snoops[txn_id].fwd_beats++;
        snoop_done(txn_id);
        return;
      end
      if (!snoops.exists(txn_id)) begin
        fail($sformatf("SnpRespData TxnID %0d names no snoop", txn_id));
        return;
      end
      snoops[txn_id].data[256*beat+:256] = flit.data;
      snoops[txn_id].beats++;
      snoops[txn_id].resp = int'(flit.resp);
      snoops[txn_id].with_data = 1;
      snoop_done(txn_id);
    endfunction

    // the directory follows the state the snoop response reports
    function void snoop_done(int txn_id);
      snoop_rec_t rec = snoops[txn_id];
      resp_t resp = resp_t'(rec.resp);
      longint line = rec.line;
      if (rec.with_data ? rec.beats < 2 : !rec.rsp_seen) return;
      if (rec.forwarded && rec.fwd_beats < 2) return;
      snoops.delete(txn_id);

      // a buffered WriteBack gives its data to any snoop, and its CopyBackWrData then carries none
      if (rec.with_data && resp.pass_dirty) memory[line] = rec.data;
      if (rec.rogue) return;
      if (rec.forwarded && rec.fwd_state[2]) memory[line] = rec.fwd_data;
      case (resp.state)
        CacheI: listed[line] = ListedNone;
        CacheSc: listed[line] = ListedShared;
        CacheUc: listed[line] = ListedUnique;
        default: listed[line] = ListedOwner;
      endcase
      if (rec.agent_write) memory[line] = rng.line();
      busy[line] = 0;
    endfunction

    function bit idle();
      foreach (busy[line]) if (busy[line]) return 0;
      foreach (queue[line]) if (queue[line].size() != 0) return 0;
      return snoops.size() == 0 && rsp_out.size() == 0 && dat_out.size() == 0 && snp_out.size() == 0;
    endfunction
  endclass

  // cluster port stimulus: IDs from a free pool, lines from the home's pool
  class rhn_l2_cluster;
    rhn_l2_knobs knobs;
    rhn_l2_random rng;
    rhn_l2_home home;
    bit live[L2NumSlots];
    longint line_of[L2NumSlots];
    int issued;
    int answered;
    longint offered_at[L2NumSlots];

    function new(rhn_l2_knobs knobs_, rhn_l2_random rng_, rhn_l2_home home_);
      knobs = knobs_;
      rng = rng_;
      home = home_;
    endfunction

    // requests of a measurement, issued in order instead of random ones
    l2_req_t script[$];
    bit scripted;

    function void clear();
      foreach (live[i]) live[i] = 0;
    endfunction

    function int free_id();
      int start = rng.range(0, L2NumSlots - 1);
      for (int i = 0; i < L2NumSlots; i++) if (!live[(start + i) % L2NumSlots]) return (start + i) % L2NumSlots;
      return -1;
    endfunction

    function bit next_request(output l2_req_t req);
      int id;
      int pick;
      if (scripted) begin
        id = free_id();
        if (script.size() == 0 || id < 0) return 0;
        req = script.pop_front();
        req.id = l2_slot_t'(id);
        return 1;
      end
      if (issued >= knobs.requests || rng.chance(knobs.request_gap_pct)) return 0;
      id = free_id();
      if (knobs.id_reuse_pct > 0 && rng.chance(knobs.id_reuse_pct)) begin
        for (int i = 0; i < L2NumSlots; i++) if (live[i]) id = i;
      end
      if (id < 0) return 0;
      req = '0;
      req.id = l2_slot_t'(id);
      req.addr = line_addr_t'(home.pick_line());
      pick = rng.range(0, 99);
      if (pick < knobs.load_pct) req.op = L2OpLoad;
      else if (pick < knobs.load_pct + knobs.store_pct) req.op = L2OpStore;
      else if (pick < knobs.load_pct + knobs.store_pct + knobs.clean_shared_pct) req.op = L2OpCleanShared;
      else req.op = L2OpCleanInvalid;
      if (req.op == L2OpStore) begin
        req.data = rng.line();
        req.be = rng.chance(knobs.partial_pct) ? {rng.next(), rng.next()} : '1;
      end
      return 1;
    endfunction

    function void accepted(l2_req_t req);
      if (live[req.id]) return;
      live[req.id] = 1;
      line_of[req.id] = longint'(req.addr);
      issued++;
    endfunction

    // no other request of the line is live, so the request meets an unloaded line
    function bit alone(l2_req_t req);
      foreach (live[i]) if (live[i] && i != int'(req.id) && line_of[i] == longint'(req.addr)) return 0;
      return 1;
    endfunction

    function void on_response(l2_rsp_t rsp);
      live[rsp.id] = 0;
      answered++;
    endfunction

    function bit idle();
      foreach (live[i]) if (live[i]) return 0;
      return 1;
    endfunction
  endclass

  // test list: knobs for every named test, 0 for an unknown name
  function automatic bit configure(string name, rhn_l2_knobs knobs);
    case (name)
      "l2_random": ;
      "l2_register_reset_values": knobs.requests = 0;
      "l2_completion_paths": begin
        knobs.separate_pct = 50;
        knobs.direct_pct = 40;
        knobs.forward_pct = 50;
        knobs.error_pct = 0;
      end
      "l2_snoop_any_time": begin
        knobs.agent_per_mille = 120;
        knobs.agent_ahead_pct = 80;
        knobs.rogue_per_mille = 60;
      end
      "l2_errors": begin
        knobs.error_pct = 25;
        knobs.wb_error_pct = 25;
        knobs.unknown_snoop_pct = 10;
        knobs.fwd_to_shared_pct = 20;
        knobs.id_reuse_pct = 2;
      end
      "l2_reset_traffic": begin
        knobs.resets = 3;
        knobs.need[TbResetsInTraffic] = 3;
        knobs.need[TbFirstCycleOffers] = 3;
      end
      "l2_first_cycle_after_reset": begin
        knobs.resets = 1;
        knobs.requests = 200;
        knobs.need[TbFirstCycleOffers] = 2;
      end
      "l2_id_reuse_at_response": begin
        knobs.requests = 0;
        knobs.reuse_trials = 60;
        knobs.quiet_home();
        knobs.tx_credit_pct = 100;
        knobs.need[TbReuseBefore] = 10;
        knobs.need[TbReuseAt] = 10;
        knobs.need[TbReuseAfter] = 10;
      end
      "l2_snoop_crosses_fill": begin
        knobs.requests = 1500;
        knobs.tags = 3;
        knobs.fill_snoop_pct = 60;
        knobs.delay_min = 2;
        knobs.delay_max = 20;
        knobs.need[EvSnoopFill] = 5;
      end
      "l2_forward_to_evicted_line": begin
        knobs.sets = 1;
        knobs.tags = 12;
        knobs.load_pct = 30;
        knobs.store_pct = 65;
        knobs.agent_per_mille = 200;
        knobs.agent_ahead_pct = 100;
        knobs.wb_delay_min = 20;
        knobs.wb_delay_max = 60;
        knobs.need[EvSnoopFwdWb] = 1;
      end
      "l2_all_ways_reserved": begin
        knobs.requests = 400;
        knobs.sets = 1;
        knobs.tags = 16;
        knobs.load_pct = 100;
        knobs.store_pct = 0;
        knobs.clean_shared_pct = 0;
        knobs.retry_pct = 0;
        knobs.agent_per_mille = 0;
        knobs.rogue_per_mille = 0;
        knobs.delay_min = 100;
        knobs.delay_max = 200;
        knobs.request_gap_pct = 0;
        knobs.need[EvSetReserved] = 1;
      end
      "l2_all_mshrs_busy", "l2_all_slots_live": begin
        knobs.requests = 800;
        knobs.sets = name == "l2_all_mshrs_busy" ? 0 : 8;
        knobs.tags = name == "l2_all_mshrs_busy" ? 4 : 1;
        knobs.load_pct = 70;
        knobs.store_pct = 30;
        knobs.clean_shared_pct = 0;
        knobs.retry_pct = 0;
        knobs.agent_per_mille = 0;
        knobs.rogue_per_mille = 0;
        knobs.delay_min = 200;
        knobs.delay_max = 300;
        knobs.request_gap_pct = 0;
        if (name == "l2_all_mshrs_busy") knobs.need[EvMshrsFull] = 1;
        else knobs.need[EvSlotsFull] = 1;
      end
      "l2_buffer_full": begin
        knobs.requests = 2500;
        knobs.sets = 0;
        knobs.tags = 12;
        knobs.load_pct = 0;
        knobs.store_pct = 100;
        knobs.clean_shared_pct = 0;
        knobs.partial_pct = 0;
        knobs.retry_pct = 0;
        knobs.retry_wb_pct = 0;
        knobs.agent_per_mille = 0;
        knobs.rogue_per_mille = 0;
        knobs.delay_min = 10;
        knobs.delay_max = 30;
        knobs.wb_delay_min = 300;
        knobs.wb_delay_max = 400;
        knobs.request_gap_pct = 0;
        knobs.need[EvWbFull] = 1;
      end
      "l2_flush_under_snoops": begin
        knobs.requests = 1200;
        knobs.flush_at = 600;
        knobs.flush_snoops = 1;
        knobs.agent_per_mille = 150;
        knobs.need[EvFlushSnoop] = 1;
      end
      "l2_flush_with_make_read_unique": begin
        knobs.requests = 800;
        knobs.tags = 3;
        knobs.load_pct = 50;
        knobs.store_pct = 50;
        knobs.clean_shared_pct = 0;
        knobs.delay_min = 60;
        knobs.delay_max = 120;
        knobs.flush_at = 200;
        knobs.flush_on_make_read_unique = 1;
        knobs.need[EvFlushMru] = 1;
        knobs.need[EvFlushDrain] = 1;
      end
      "l2_load_parks_on_retried_writeback": begin
        knobs.sets = 1;
        knobs.tags = 16;
        knobs.store_pct = 60;
        knobs.load_pct = 40;
        knobs.retry_wb_pct = 100;
        knobs.grant_first_pct = 0;
        knobs.delay_min = 40;
        knobs.delay_max = 120;
        knobs.need[EvWbRetriedWait] = 1;
        knobs.need[EvSnoopWb] = 1;
        knobs.need[EvSnoopWbRetried] = 1;
      end
      // every answer on the port at a planned cycle, and the cache holding one TXDAT credit at a time
      "l2_request_meets_writeback_free": begin
        knobs.requests = 0;
        knobs.quiet_home();
        knobs.separate_pct = 0;
        knobs.direct_pct = 0;
        knobs.forward_pct = 0;
        knobs.beat_spread = 0;
        knobs.delay_min = 4;
        knobs.delay_max = 4;
        knobs.wb_delay_min = 6;
        knobs.wb_delay_max = 6;
        knobs.tx_credit_pct = 100;
        knobs.txdat_credit_limit = 1;
      end
      "l2_clean_shared_dirty_gives_up_line": begin
        knobs.tags = 4;
        knobs.load_pct = 30;
        knobs.store_pct = 40;
        knobs.clean_shared_pct = 30;
        knobs.agent_per_mille = 60;
        knobs.need[EvCleanSharedDirty] = 1;
      end
      "l2_grant_before_retry_ack": begin
        knobs.retry_pct = 100;
        knobs.retry_wb_pct = 100;
        knobs.grant_first_pct = 100;
        knobs.need[EvEarlyGrant] = 1;
      end
      "l2_snoop_after_compack_before_fill": begin
        knobs.tags = 2;
        knobs.agent_per_mille = 300;
        knobs.agent_ahead_pct = 0;
        knobs.delay_min = 1;
        knobs.delay_max = 3;
      end
      "l2_flush_waits_for_outstanding_miss": begin
        knobs.requests = 600;
        knobs.retry_pct = 100;
        knobs.grant_first_pct = 0;
        knobs.delay_min = 100;
        knobs.delay_max = 300;
        knobs.flush_at = 300;
        knobs.need[EvFlushDrain] = 1;
      end
      "l2_mru_loses_copy_keeps_way": begin
        knobs.tags = 2;
        knobs.load_pct = 50;
        knobs.store_pct = 50;
        knobs.agent_per_mille = 200;
        knobs.agent_ahead_pct = 100;
        knobs.delay_min = 20;
        knobs.delay_max = 60;
        knobs.need[EvMruLost] = 1;
        knobs.need[EvMruLostUnique] = 1;
      end
      "l2_clean_shared_comp_overtaken_by_snoop": begin
        knobs.tags = 2;
        knobs.load_pct = 40;
        knobs.store_pct = 20;
        knobs.clean_shared_pct = 40;
        knobs.agent_per_mille = 300;
        knobs.delay_min = 30;
        knobs.delay_max = 60;
      end
      "l2_store_after_snp_clean_shared": begin
        knobs.tags = 2;
        knobs.load_pct = 20;
        knobs.store_pct = 80;
        knobs.agent_per_mille = 150;
      end
      "l2_hit_latency", "l2_miss_latency", "l2_snoop_latency": begin
        knobs.requests = 64;
        knobs.request_gap_pct = 95;
        knobs.quiet_home();
        knobs.agent_per_mille = name == "l2_snoop_latency" ? 50 : 0;
        knobs.tx_credit_pct = 100;
      end
      "l2_hit_rate", "l2_partial_store_rate", "l2_hit_under_miss", "l2_miss_stream": begin
        knobs.requests = 4000;
        knobs.sets = 0;
        knobs.tags = 1;
        knobs.sequential = 1;
        knobs.load_pct = name == "l2_hit_rate" ? 50 : 0;
        knobs.store_pct = 100 - knobs.load_pct;
        knobs.clean_shared_pct = 0;
        knobs.request_gap_pct = 0;
        knobs.quiet_home();
        knobs.tx_credit_pct = 100;
        knobs.partial_pct = name == "l2_partial_store_rate" ? 100 : 0;
        // a flit due in cycle t is on the port in t + 1, and the second beat follows the first, so the last
        // beat of a completion is on RXDAT exactly 150 cycles after its request was on TXREQ
        if (name == "l2_miss_stream") begin
          knobs.delay_min = 148;
          knobs.delay_max = 148;
          knobs.beat_spread = 0;
          knobs.separate_pct = 0;
          knobs.tags = 64;
          knobs.load_pct = 100;
          knobs.store_pct = 0;
        end
      end
      "l2_flush_full": begin
        knobs.requests = 8192;
        knobs.sets = 0;
        knobs.tags = 8;
        knobs.sequential = 1;
        knobs.load_pct = 75;
        knobs.store_pct = 25;
        knobs.clean_shared_pct = 0;
        knobs.partial_pct = 0;
        knobs.request_gap_pct = 0;
        knobs.quiet_home();
        knobs.delay_min = 29;
        knobs.delay_max = 29;
        knobs.flush_at = 8192;
      end
      // rounds of 20 requests, so that a round often ends with exactly one error in the log
      "l2_error_log_fields": begin
        knobs.requests = 3000;
        knobs.error_round = 20;
        knobs.logged_codes = '{1, 4};
        knobs.error_pct = 0;
        knobs.wb_error_pct = 8;
        knobs.id_reuse_pct = 2;
        knobs.unknown_snoop_pct = 0;
        knobs.fwd_to_shared_pct = 0;
      end
      // flits that no entry can take: on the idle cache each case of the Error table alone and two together,
      // then at random among traffic in rounds of 20 requests whose log is compared with the model and cleared
      "l2_dropped_flits": begin
        knobs.requests = 3000;
        knobs.error_round = 20;
        knobs.logged_codes = '{5, 6, 7};
        knobs.stray_per_mille = 10;
        knobs.error_pct = 0;
        knobs.wb_error_pct = 0;
      end
      "l2_retry_ack_to_free_entries": begin
        knobs.requests = 0;
      end
      // snoop responses pile up behind TXRSP credits held back, ahead of CompAcks, then credits return one a cycle
      "l2_compack_behind_snoop_responses": begin
        knobs.requests = 3000;
        knobs.rsp_credit_hold = 40;
        knobs.load_pct = 70;
        knobs.store_pct = 25;
        knobs.error_pct = 0;
        knobs.wb_error_pct = 0;
        knobs.agent_per_mille = 250;
        knobs.agent_ahead_pct = 80;
        knobs.rogue_per_mille = 150;
        knobs.delay_min = 2;
        knobs.delay_max = 10;
        knobs.request_gap_pct = 0;
      end
      "l2_repeated_retry_to_writeback": begin
        knobs.requests = 1500;
        knobs.sets = 1;
        knobs.tags = 16;
        knobs.load_pct = 40;
        knobs.store_pct = 60;
        knobs.clean_shared_pct = 0;
        knobs.quiet_home();
        knobs.retry_wb_pct = 100;
        knobs.grant_first_pct = 0;
        knobs.repeat_wb_retry = 1;
        knobs.need[EvRetry] = 20;
      end
      "l2_link_down_at_first_idle": begin
        knobs.requests = 400;
        knobs.sets = 4;
        knobs.tags = 4;
        knobs.load_pct = 50;
        knobs.store_pct = 50;
        knobs.clean_shared_pct = 0;
        knobs.quiet_home();
        knobs.tx_credit_pct = 100;
        knobs.idle_snoops = 16;
      end
      "l2_hits_beside_parked_loads", "l2_hits_beside_loads_parked_on_writeback": begin
        knobs.requests = 0;
        knobs.quiet_home();
        knobs.tx_credit_pct = 100;
        knobs.delay_min = 4;
        knobs.delay_max = 10;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

endpackage
