package rhn_tb_pkg;

  import rhn_pkg::*;

  // reference model
  import "DPI-C" function void rhn_dpi_init(input int num_sets, input int num_entries, input int home_nid,
                                            input int slice_id, input int sub_nid, input int seed,
                                            input int exact_victims, input int trace, input int axi);
  import "DPI-C" function void rhn_dpi_reset();
  import "DPI-C" function void rhn_dpi_tick(input longint cycle, input int lane1_idle);
  import "DPI-C" function void rhn_dpi_csr(input int dct_en, input int dmt_en, input int way_disable,
                                           input int quiesce);
  import "DPI-C" function void rhn_dpi_domain_exit(input int cluster);
  import "DPI-C" function int rhn_dpi_domain_exit_done(input int cluster);
  import "DPI-C" function void rhn_dpi_way_disable_done(input int ways);
  import "DPI-C" function void rhn_dpi_domain_join(input int cluster);
  import "DPI-C" function void rhn_dpi_rxreq(input int tgt, input int src, input int txn_id, input int opcode,
                                             input longint addr, input int order, input int allow_retry,
                                             input int p_crd_type, input int exp_comp_ack);
  import "DPI-C" function void rhn_dpi_rxreq_popped(input longint cycle);
  import "DPI-C" function void rhn_dpi_data_undefined(input int entry);
  import "DPI-C" function void rhn_dpi_rsp(input int direction, input int lane, input int tgt, input int src,
                                           input int txn_id, input int opcode, input int resp_err,
                                           input int resp, input int fwd_state, input int dbid,
                                           input int p_crd_type);
  import "DPI-C" function void rhn_dpi_dat(input int direction, input int tgt, input int src, input int txn_id,
                                           input int home_nid, input int opcode, input int resp_err,
                                           input int resp, input int fwd_state, input int dbid,
                                           input int data_id, input int be, input bit [255:0] data);
  import "DPI-C" function void rhn_dpi_snp(input int tgt, input int src, input int txn_id, input int fwd_nid,
                                           input int fwd_txn_id, input int opcode, input longint addr);
  import "DPI-C" function void rhn_dpi_sn_req(input int tgt, input int src, input int txn_id, input int opcode,
                                              input longint addr, input int exp_read_receipt,
                                              input int return_nid, input int return_txn_id,
                                              input int return_dbid, input int return_resp);
  import "DPI-C" function void rhn_dpi_sn_rsp(input int tgt, input int src, input int txn_id, input int opcode,
                                              input int resp_err);
  import "DPI-C" function void rhn_dpi_sn_dat(input int direction, input int tgt, input int src,
                                              input int txn_id, input int opcode, input int resp_err,
                                              input int data_id, input int be, input bit [255:0] data);
  import "DPI-C" function void rhn_dpi_cache_state(input int cluster, input longint line, input int state);
  import "DPI-C" function void rhn_dpi_store(input int cluster, input longint line, input bit [511:0] data,
                                             input longint mask);
  import "DPI-C" function void rhn_dpi_initial_line(input longint line, output bit [511:0] data);
  import "DPI-C" function int rhn_dpi_final_check();
  import "DPI-C" function int rhn_dpi_errors();
  import "DPI-C" function int rhn_dpi_live();
  import "DPI-C" function int rhn_dpi_memory_pending();
  import "DPI-C" function void rhn_dpi_stats();
  import "DPI-C" function int rhn_dpi_path_count(input int path);
  import "DPI-C" function int rhn_dpi_entry_reuse(input int same_requester);
  import "DPI-C" function int rhn_dpi_early_retired();
  import "DPI-C" function int rhn_dpi_mem_errors();
  import "DPI-C" function int rhn_dpi_mem_error(input int index, output int code, output int node, output int txn_id,
                                                output int entry, output longint cycle);
  import "DPI-C" function void rhn_dpi_mem_errors_clear();
  import "DPI-C" function int rhn_dpi_read_slot_return(input int slot, output int src, output int txn_id);

  typedef bit [511:0] line_data_t;

  // random AXI backpressure, also for the memory that a reset test builds afresh
  bit axi_backpressure;
  typedef longint unsigned byte_mask_t;

  // cache model states, as the reference model numbers them
  localparam int CacheStI = 0;
  localparam int CacheStSc = 1;
  localparam int CacheStUc = 2;
  localparam int CacheStSd = 3;
  localparam int CacheStUd = 4;

  // reference model path counters
  localparam int PathError = 0;
  localparam int PathHome = 1;
  localparam int PathDirect = 2;
  localparam int PathSepHome = 3;
  localparam int PathSepDirect = 4;
  localparam int PathForward = 5;
  localparam int PathForwardData = 6;
  localparam int PathForwardFail = 7;
  localparam int PathForwardFailData = 8;
  localparam int PathSnoopMemory = 9;
  localparam int PathSnoopData = 10;
  localparam int PathSnoopPartial = 11;
  localparam int PathMakeReadUnique = 12;
  localparam int PathWriteBack = 13;
  localparam int PathWriteBackDropped = 14;
  localparam int PathEvict = 15;
  localparam int PathWriteUnique = 16;
  localparam int PathWriteNoSnp = 17;
  localparam int PathCleanShared = 18;
  localparam int PathCleanInvalid = 19;
  localparam int PathMakeInvalid = 20;
  localparam int PathVictimBi = 21;
  localparam int PathWalkerBi = 22;
  localparam int PathWalkerBiEmpty = 23;

  localparam byte_mask_t AllBytes = 64'hffff_ffff_ffff_ffff;

  function automatic resp_t mk_resp(int state, bit pass_dirty);
    resp_t resp;
    resp.pass_dirty = pass_dirty;
    resp.state = cache_state_e'(state[1:0]);
    return resp;
  endfunction

  function automatic int resp_int(resp_t resp);
    return int'({resp.pass_dirty, resp.state});
  endfunction

  // deterministic generator, one stream per testbench
  class rhn_random;
    longint unsigned state;

    function new(int unsigned seed);
      state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed) * 64'hbf58_476d_1ce4_e5b9;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return int'(state >> 16);
    endfunction

    // value in [low, high]
    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % int'(high - low + 1));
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

  typedef class rhn_env;

  // one outstanding request of a requester
  typedef struct {
    bit valid;
    int opcode;
    longint la;
    int order;
    bit exp_comp_ack;
    bit waiting_grant;
    bit comp;
    bit resp_sep;
    int beats;
    bit receipt;
    bit need_receipt;
    line_data_t rdata;
    int resp;
    int resp_err;
    int dbid;
    int ack_target;
    int prior_state;
    line_data_t wdata;
    byte_mask_t wbe;
    bit data_sent;
    bit finished;
    longint issued;
    bit ack_early;
    bit ack_left;
  } txn_rec_t;

  // a cluster or I/O requester
  class rhn_requester;
    rhn_env env;
    int id;
    bit caching;
    int state[longint];
    line_data_t data[longint];
    byte_mask_t dirty[longint];
    bit busy[longint];
    int pending_snoop[longint];
    bit wb_valid[longint];
    bit wb_taken[longint];
    bit wb_partial[longint];
    int wb_state[longint];
    line_data_t wb_data[longint];
    byte_mask_t wb_mask[longint];
    longint snoop_line[int];
    txn_rec_t txn[256];
    int ack_owner[int];
    int outstanding;
    int next_txn;
    int retry_queue[$];
    int grants;
    bit ordered_busy;
    int max_outstanding;
    int completed;
    int last_dbid;
    int last_resp_err;
    int last_beat_err[2];
    int last_txn;
    int dbid_of[longint];
    int snoops_answered;
    bit hold_resends;
    bit hold_comp_acks;
    rsp_flit_t held_comp_acks[$];
    // the next read with RespSepData sends its CompAck at once, ahead of its data
    bit early_comp_ack;
    longint early_ack_at;
    longint data_done_at;

    function new(rhn_env parent, int node);
      env = parent;
      id = node;
      caching = node < NumClusters;
      max_outstanding = 8;
      next_txn = 0;
    endfunction

    function int get_state(longint la);
      if (!state.exists(la)) return CacheStI;
      return state[la];
    endfunction

    function void set_state(longint la, int value);
      state[la] = value;
      if (caching) rhn_dpi_cache_state(id, la, value);
    endfunction

    function bit idle();
      return outstanding == 0 && retry_queue.size() == 0;
    endfunction

    // an Evict or WriteBack of the line that has not completed, other than TxnID skip
    function bit release_open(longint la, int skip);
      for (int i = 0; i < 256; i++)
        if (txn[i].valid && txn[i].la == la && i != skip &&
            txn[i].opcode inside {int'(ReqEvict), int'(ReqWriteBackFull), int'(ReqWriteBackPtl)})
          return 1;
      return 0;
    endfunction

    function bit line_free(longint la);
      if (busy.exists(la) && busy[la]) return 0;
      if (pending_snoop.exists(la) && pending_snoop[la] != 0) return 0;
      return 1;
    endfunction

    function int alloc_txn();
      for (int i = 0; i < 256; i++) begin
        int candidate = (next_txn + i) & 255;
        if (!txn[candidate].valid) begin
          next_txn = (candidate + 1) & 255;
          return candidate;
        end
      end
      return -1;
    endfunction

    // a resend that holds no reservation, which the slice must refuse
    function void issue_unreserved(req_op_e op, longint la);
      int id_ = alloc_txn();
      txn[id_] = '{default: '0};
      txn[id_].valid = 1;
      txn[id_].opcode = int'(op);
      txn[id_].la = la;
      txn[id_].issued = env.cycle;
      busy[la] = 1;
      outstanding++;
      env.send_req(make_req(id_, int'(op), la, 0, 0));
    endfunction

    function req_flit_t make_req(int id_, int opcode, longint la, int order, bit allow_retry);
      req_flit_t flit;
      flit = '0;
      flit.tgt_id = node_id_t'(env.home_nid);
      flit.src_id = node_id_t'(id);
      flit.txn_id = txn_id_t'(id_);
      flit.opcode = req_op_e'(opcode);
      flit.addr = pa_t'(la << 6);
      flit.order = order_e'(order);
      flit.allow_retry = allow_retry;
      flit.p_crd_type = allow_retry ? PCrdCluster : (caching ? PCrdCluster : PCrdIo);
      flit.exp_comp_ack = txn[id_].exp_comp_ack;
      return flit;
    endfunction

    // issues a request and returns its TxnID, or -1
    function int issue(req_op_e op, longint la, int order = 0, line_data_t wdata = '0, byte_mask_t wbe = '0,
                       int exp_comp_ack = -1);
      int opcode = int'(op);
      int id_;
      if (outstanding >= max_outstanding) return -1;
      id_ = alloc_txn();
      if (id_ < 0) return -1;
      txn[id_] = '{default: '0};
      txn[id_].valid = 1;
      txn[id_].opcode = opcode;
      txn[id_].la = la;
      txn[id_].order = order;
      txn[id_].need_receipt = order != 0 && is_read(req_op_e'(opcode)) && !is_allocating_read(req_op_e'(opcode));
      if (exp_comp_ack >= 0) txn[id_].exp_comp_ack = exp_comp_ack[0];
      else txn[id_].exp_comp_ack = is_allocating_read(req_op_e'(opcode));
      txn[id_].prior_state = get_state(la);
      txn[id_].wdata = wdata;
      txn[id_].wbe = wbe;
      txn[id_].issued = env.cycle;
      busy[la] = 1;
      outstanding++;
      if (txn[id_].need_receipt) ordered_busy = 1;
      last_txn = id_;
      if (opcode == int'(ReqEvict)) begin
        if (caching) set_state(la, CacheStI);
      end else if (opcode == int'(ReqWriteBackFull) || opcode == int'(ReqWriteBackPtl)) begin
        wb_valid[la] = 1;
        wb_taken[la] = 0;
        wb_partial[la] = opcode == int'(ReqWriteBackPtl);
        wb_state[la] = get_state(la);
        wb_data[la] = data[la];
        wb_mask[la] = dirty[la];
        state[la] = CacheStI;
      end
      env.send_req(make_req(id_, opcode, la, order, 1));
      return id_;
    endfunction

    // a cluster drops a clean line or writes bytes of a unique one
    function void store(longint la, line_data_t value, byte_mask_t mask);
      int current = get_state(la);
      line_data_t merged = data[la];
      if (current != CacheStUc && current != CacheStUd) begin
        env.fail($sformatf("cluster %0d stores to line %h in state %0d", id, la, current));
        return;
      end
      for (int i = 0; i < 64; i++) if (mask[i]) merged[8*i+:8] = value[8*i+:8];
      if (current == CacheStUc) set_state(la, CacheStUd);
      data[la] = merged;
      dirty[la] |= mask;
      rhn_dpi_store(id, la, merged, longint'(mask));
    endfunction

    function void silent_drop(longint la);
      int current = get_state(la);
      if (current == CacheStSc || current == CacheStUc) set_state(la, CacheStI);
    endfunction

    function void finish(int id_);
      txn_rec_t rec = txn[id_];
      busy[rec.la] = 0;
      if (rec.need_receipt) ordered_busy = 0;
      txn[id_].valid = 0;
      outstanding--;
      completed++;
      env.completed++;
      env.latency_sum += env.cycle - rec.issued;
      if (!caching) env.completed_io++;
      else if (rec.opcode == int'(ReqWriteBackFull) || rec.opcode == int'(ReqWriteBackPtl)) env.completed_writeback++;
    endfunction

    // requester side of the fabric

    function void on_rsp(rsp_flit_t flit);
      int id_ = int'(flit.txn_id);
      if (flit.opcode == RspPCrdGrant) begin
        grants++;
        use_grants();
        return;
      end
      if (!txn[id_].valid) begin
        env.fail($sformatf("requester %0d: response %s for free txn %0d", id, flit.opcode.name(), id_));
        return;
      end
      case (flit.opcode)
        RspRetryAck: begin
          txn[id_].waiting_grant = 1;
          retry_queue.push_back(id_);
          use_grants();
          return;
        end
        RspReadReceipt: txn[id_].receipt = 1;
        RspRespSepData: begin
          txn[id_].resp_sep = 1;
          txn[id_].resp = resp_int(flit.resp);
          txn[id_].dbid = int'(flit.dbid);
          txn[id_].ack_target = int'(flit.src_id);
          if (early_comp_ack && txn[id_].exp_comp_ack && txn[id_].beats != 3) begin
            early_comp_ack = 0;
            early_ack_at = env.cycle;
            txn[id_].ack_early = 1;
            send_comp_ack(id_);
          end
        end
        RspComp, RspCompDbidResp: begin
          last_dbid = int'(flit.dbid);
          last_resp_err = int'(flit.resp_err);
          txn[id_].comp = 1;
          txn[id_].resp = resp_int(flit.resp);
          txn[id_].resp_err = int'(flit.resp_err);
          txn[id_].dbid = int'(flit.dbid);
          txn[id_].ack_target = int'(flit.src_id);
        end
        default: env.fail($sformatf("requester %0d: response opcode %s", id, flit.opcode.name()));
      endcase
      progress(id_);
    endfunction

    function void on_dat(dat_flit_t flit);
      int id_ = int'(flit.txn_id);
      if (!txn[id_].valid) begin
        env.fail($sformatf("requester %0d: data %s for free txn %0d", id, flit.opcode.name(), id_));
        return;
      end
      if (flit.opcode != DatCompData && flit.opcode != DatDataSepResp) begin
        env.fail($sformatf("requester %0d: data opcode %s", id, flit.opcode.name()));
        return;
      end
      if (txn[id_].beats[flit.data_id]) env.fail($sformatf("requester %0d: beat %0d twice", id, flit.data_id));
      txn[id_].beats[flit.data_id] = 1;
      txn[id_].rdata[256*flit.data_id+:256] = flit.data;
      txn[id_].resp = resp_int(flit.resp);
      txn[id_].resp_err = int'(flit.resp_err);
      last_resp_err = int'(flit.resp_err);
      last_beat_err[flit.data_id] = int'(flit.resp_err);
      dbid_of[txn[id_].la] = int'(flit.dbid);
      if (flit.opcode == DatCompData) begin
        last_dbid = int'(flit.dbid);
        txn[id_].comp = 1;
        txn[id_].dbid = int'(flit.dbid);
        txn[id_].ack_target = int'(flit.home_nid);
      end
      progress(id_);
    endfunction

    function void use_grants();
      while (!hold_resends && grants > 0 && retry_queue.size() > 0) begin
        int id_ = retry_queue.pop_front();
        grants--;
        txn[id_].waiting_grant = 0;
        env.send_req(make_req(id_, txn[id_].opcode, txn[id_].la, txn[id_].order, 0));
      end
    endfunction

    // moves a transaction on once its messages are in
    function void progress(int id_);
      txn_rec_t rec = txn[id_];
      req_op_e op = req_op_e'(rec.opcode);
      bit have_data = rec.beats == 3;
      if (rec.finished) return;
      if (op == ReqWriteBackFull || op == ReqWriteBackPtl || op == ReqWriteUniqueFull ||
          op == ReqWriteUniquePtl || op == ReqWriteNoSnpFull || op == ReqWriteNoSnpPtl) begin
        if (!rec.comp) return;
        txn[id_].finished = 1;
        if (rec.resp_err == int'(RespErrNderr)) begin
          if (op == ReqWriteBackFull || op == ReqWriteBackPtl) restore_writeback(rec.la);
          finish(id_);
          return;
        end
        send_write_data(id_);
        return;
      end
      if (rec.need_receipt && !rec.receipt) return;
      if (is_read(op)) begin
        bit done = 0;
        if (rec.comp && rec.resp_err == int'(RespErrNderr)) done = 1;
        else if (op == ReqMakeReadUnique && rec.comp && rec.beats == 0) done = 1;
        else if (rec.comp && have_data) done = 1;
        else if (rec.resp_sep && have_data) done = 1;
        if (!done) return;
        txn[id_].finished = 1;
        data_done_at = env.cycle;
        if (rec.resp_err != int'(RespErrNderr)) read_done(id_);
        if (rec.ack_early) begin
          if (rec.ack_left) finish(id_);
          return;
        end
      end else begin
        if (!rec.comp) return;
        txn[id_].finished = 1;
      end
      if (txn[id_].exp_comp_ack) begin
        send_comp_ack(id_);
      end else begin
        finish(id_);
      end
    endfunction

    function void restore_writeback(longint la);
      state[la] = wb_state[la];
      wb_valid[la] = 0;
    endfunction

    function void read_done(int id_);
      txn_rec_t rec = txn[id_];
      req_op_e op = req_op_e'(rec.opcode);
      resp_t resp = resp_t'(rec.resp[2:0]);
      int new_state;
      if (!caching || !is_allocating_read(op)) return;
      if (op == ReqMakeReadUnique && rec.beats == 0) begin
        int current = get_state(rec.la);
        if (resp.state != CacheUc) env.fail($sformatf("cluster %0d: MakeReadUnique Comp with resp %0d", id, rec.resp));
        if (current == CacheStSd) set_state(rec.la, CacheStUd);
        else if (current == CacheStSc) set_state(rec.la, CacheStUc);
        else env.fail($sformatf("cluster %0d: Comp for MakeReadUnique of line %h held in state %0d", id, rec.la,
                                current));
        return;
      end
      case (resp.state)
        CacheSc: new_state = CacheStSc;
        CacheUc: new_state = resp.pass_dirty ? CacheStUd : CacheStUc;
        CacheSd: new_state = CacheStSd;
        default: new_state = CacheStI;
      endcase
      data[rec.la] = rec.rdata;
      dirty[rec.la] = (resp.pass_dirty || new_state == CacheStSd) ? AllBytes : '0;
      set_state(rec.la, new_state);
      if (env.mix_mode && (new_state == CacheStUc || new_state == CacheStUd)) begin
        store(rec.la, env.rng.line(), random_mask());
        dirty_lines.push_back(rec.la);
      end
    endfunction

    function void send_comp_ack(int id_);
      rsp_flit_t flit = '0;
      flit.tgt_id = node_id_t'(txn[id_].ack_target);
      flit.src_id = node_id_t'(id);
      flit.txn_id = txn_id_t'(txn[id_].dbid);
      flit.opcode = RspCompAck;
      ack_owner[txn[id_].dbid] = id_;
      if (hold_comp_acks) held_comp_acks.push_back(flit);
      else env.send_rsp(flit);
    endfunction

    function void release_comp_acks();
      hold_comp_acks = 0;
      while (held_comp_acks.size() > 0) env.send_rsp(held_comp_acks.pop_front());
    endfunction

    function void send_write_data(int id_);
      txn_rec_t rec = txn[id_];
      req_op_e op = req_op_e'(rec.opcode);
      line_data_t value = rec.wdata;
      byte_mask_t mask = rec.wbe;
      resp_t resp = '0;
      dat_op_e opcode = DatNonCopyBackWrData;
      if (op == ReqWriteBackFull || op == ReqWriteBackPtl) begin
        opcode = DatCopyBackWrData;
        if (wb_taken[rec.la]) begin
          value = '0;
          mask = '0;
          resp = RespI;
        end else begin
          value = wb_data[rec.la];
          mask = op == ReqWriteBackFull ? AllBytes : wb_mask[rec.la];
          resp = wb_state[rec.la] == CacheStUd ? RespUdPd : RespSdPd;
          if (caching) rhn_dpi_cache_state(id, rec.la, CacheStI);
        end
        wb_valid[rec.la] = 0;
      end
      ack_owner[rec.dbid] = id_;
      for (int beat = 0; beat < 2; beat++) begin
        dat_flit_t flit = '0;
        flit.tgt_id = node_id_t'(rec.ack_target);
        flit.src_id = node_id_t'(id);
        flit.txn_id = txn_id_t'(rec.dbid);
        flit.opcode = opcode;
        flit.resp = resp;
        flit.data_id = beat_id_t'(beat);
        flit.be = mask[32*beat+:32];
        flit.data = value[256*beat+:256];
        env.send_dat(flit);
      end
    endfunction

    // called when the link has taken a flit this requester sent
    function void on_rsp_sent(rsp_flit_t flit);
      if (flit.opcode == RspCompAck) begin
        int dbid = int'(flit.txn_id);
        if (ack_owner.exists(dbid)) begin
          int id_ = ack_owner[dbid];
          ack_owner.delete(dbid);
          if (txn[id_].ack_early && !txn[id_].finished) txn[id_].ack_left = 1;
          else finish(id_);
        end
      end else begin
        snoop_sent(int'(flit.txn_id));
      end
    endfunction

    function void on_dat_sent(dat_flit_t flit);
      if (flit.opcode == DatCopyBackWrData || flit.opcode == DatNonCopyBackWrData) begin
        int dbid = int'(flit.txn_id);
        if (flit.data_id == 1 && ack_owner.exists(dbid)) begin
          int id_ = ack_owner[dbid];
          ack_owner.delete(dbid);
          finish(id_);
        end
      end else begin
        snoop_sent(int'(flit.txn_id));
      end
    endfunction

    function void snoop_sent(int entry);
      if (snoop_line.exists(entry)) begin
        longint la = snoop_line[entry];
        pending_snoop[la]--;
        if (pending_snoop[la] == 0) snoop_line.delete(entry);
      end
    endfunction

    // snoopee

    function void on_snoop(snp_flit_t flit);
      longint la = longint'(flit.addr);
      int current = get_state(la);
      snp_op_e op = flit.opcode;
      bit forward = op inside {SnpSharedFwd, SnpCleanFwd, SnpOnceFwd, SnpNotSharedDirtyFwd, SnpUniqueFwd};
      int choice = env.snoop_random ? env.rng.range(0, 3) : 0;
      int next_state = current;
      bit send_data = 0;
      bit pass_dirty = 0;
      bit partial = 0;
      bit fwd = 0;
      bit fwd_data = 0;
      int fwd_state = CacheStI;
      bit fwd_pd = 0;
      line_data_t value = data.exists(la) ? data[la] : '0;
      byte_mask_t mask = AllBytes;
      int resp_state;
      if (!caching) begin
        env.fail($sformatf("I/O requester %0d snooped", id));
        return;
      end
      if (env.next_choice >= 0) begin
        choice = env.next_choice;
        env.next_choice = -1;
      end
      if (wb_valid.exists(la) && wb_valid[la] && !wb_taken[la]) begin
        // the writeback buffer answers with data and the line is gone
        wb_taken[la] = 1;
        value = wb_data[la];
        if (op == SnpMakeInvalid && env.snoop_random && env.rng.chance(50)) begin
          send_data = 0;
        end else begin
          send_data = 1;
          pass_dirty = 1;
          partial = wb_partial[la];
          mask = partial ? wb_mask[la] : AllBytes;
        end
        rhn_dpi_cache_state(id, la, CacheStI);
        respond(flit, la, send_data, partial, 0, CacheStI, pass_dirty, CacheStI, 0, value, mask);
        return;
      end
      case (op)
        SnpClean, SnpNotSharedDirty, SnpShared: begin
          case (current)
            CacheStSc: next_state = choice == 1 ? CacheStI : CacheStSc;
            CacheStUc: begin
              next_state = (choice == 1 || choice == 3) ? CacheStI : CacheStSc;
              send_data = choice >= 2;
            end
            CacheStUd, CacheStSd: begin
              send_data = 1;
              if (choice == 1) begin
                next_state = CacheStI;
                pass_dirty = 1;
              end else if (choice == 2) begin
                next_state = CacheStSd;
              end else begin
                next_state = CacheStSc;
                pass_dirty = 1;
              end
            end
            default: next_state = CacheStI;
          endcase
        end
        SnpCleanFwd, SnpNotSharedDirtyFwd, SnpSharedFwd: begin
          case (current)
            CacheStUc: begin
              fwd = 1;
              fwd_state = CacheStSc;
              next_state = choice == 1 ? CacheStI : CacheStSc;
            end
            CacheStUd, CacheStSd: begin
              fwd = 1;
              fwd_state = CacheStSc;
              if (choice == 1) begin
                fwd_data = 1;
                next_state = CacheStSc;
                pass_dirty = 1;
              end else if (choice == 2) begin
                fwd_data = 1;
                next_state = CacheStI;
                pass_dirty = 1;
              end else begin
                next_state = CacheStSd;
              end
            end
            CacheStSc: env.fail($sformatf("cluster %0d: forwarding snoop to a clean sharer", id));
            default: next_state = CacheStI;
          endcase
        end
        SnpUnique, SnpCleanInvalid: begin
          case (current)
            CacheStUc: send_data = choice == 1;
            CacheStUd, CacheStSd: begin
              send_data = 1;
              pass_dirty = 1;
            end
            default: ;
          endcase
          next_state = CacheStI;
        end
        SnpUniqueFwd: begin
          case (current)
            CacheStUc: begin
              fwd = 1;
              fwd_state = CacheStUc;
            end
            CacheStUd, CacheStSd: begin
              fwd = 1;
              if (choice == 1) begin
                fwd_data = 1;
                pass_dirty = 1;
                fwd_state = CacheStUc;
              end else begin
                fwd_state = CacheStUc;
                fwd_pd = 1;
              end
            end
            CacheStSc: env.fail($sformatf("cluster %0d: forwarding snoop to a clean sharer", id));
            default: ;
          endcase
          next_state = CacheStI;
        end
        SnpOnce: begin
          case (current)
            CacheStSc: next_state = choice == 1 ? CacheStI : CacheStSc;
            CacheStUc: begin
              next_state = (choice == 1 || choice == 3) ? CacheStI : CacheStUc;
              send_data = choice >= 2;
            end
            CacheStUd: begin
              send_data = 1;
              if (choice == 1) begin
                next_state = CacheStI;
                pass_dirty = 1;
              end
            end
            CacheStSd: begin
              send_data = 1;
              if (choice == 1) begin
                next_state = CacheStI;
                pass_dirty = 1;
              end
            end
            default: next_state = CacheStI;
          endcase
        end
        SnpOnceFwd: begin
          case (current)
            CacheStUc: begin
              fwd = 1;
              next_state = choice == 1 ? CacheStI : CacheStUc;
            end
            CacheStUd, CacheStSd: begin
              fwd = 1;
              if (choice == 1) begin
                fwd_data = 1;
                pass_dirty = 1;
                next_state = CacheStI;
              end
            end
            CacheStSc: env.fail($sformatf("cluster %0d: forwarding snoop to a clean sharer", id));
            default: next_state = CacheStI;
          endcase
          fwd_state = CacheStI;
        end
        SnpCleanShared: begin
          case (current)
            CacheStSc: next_state = choice == 1 ? CacheStI : CacheStSc;
            CacheStUc: next_state = choice == 1 ? CacheStI : CacheStUc;
            CacheStUd: begin
              send_data = 1;
              pass_dirty = 1;
              next_state = choice == 1 ? CacheStSc : (choice == 2 ? CacheStI : CacheStUc);
            end
            CacheStSd: begin
              send_data = 1;
              pass_dirty = 1;
              next_state = choice == 1 ? CacheStI : CacheStSc;
            end
            default: next_state = CacheStI;
          endcase
        end
        SnpMakeInvalid: next_state = CacheStI;
        default: env.fail($sformatf("cluster %0d: snoop opcode %s", id, op.name()));
      endcase
      if (current == CacheStI) begin
        next_state = CacheStI;
        send_data = 0;
        fwd = 0;
      end
      if (forward && current == CacheStI) fwd = 0;
      // the Resp of the response names the state kept
      case (next_state)
        CacheStSc: resp_state = int'(CacheSc);
        CacheStUc, CacheStUd: resp_state = int'(CacheUc);
        CacheStSd: resp_state = int'(CacheSd);
        default: resp_state = int'(CacheI);
      endcase
      if (next_state != current) begin
        if (next_state == CacheStI) set_state(la, CacheStI);
        else set_state(la, next_state);
      end
      if (pass_dirty) dirty[la] = '0;
      if (next_state == CacheStUc && current == CacheStUd && op == SnpCleanShared) dirty[la] = '0;
      if (fwd) begin
        resp_t given = mk_resp(fwd_state, fwd_pd);
        dat_flit_t direct = '0;
        direct.tgt_id = flit.fwd_nid;
        direct.src_id = node_id_t'(id);
        direct.txn_id = flit.fwd_txn_id;
        direct.home_nid = flit.src_id;
        direct.opcode = DatCompData;
        direct.resp = given;
        direct.dbid = flit.txn_id;
        direct.be = '1;
        for (int beat = 0; beat < 2; beat++) begin
          direct.data_id = beat_id_t'(beat);
          direct.data = value[256*beat+:256];
          env.send_direct(direct);
        end
        respond(flit, la, fwd_data, 0, 1, resp_state, pass_dirty, resp_int(given), 0, value, AllBytes);
      end else begin
        respond(flit, la, send_data, 0, 0, resp_state, pass_dirty, 0, 0, value, mask);
      end
    endfunction

    function void respond(snp_flit_t snoop, longint la, bit with_data, bit partial, bit forwarded,
                          int resp_state, bit pass_dirty, int fwd_state, bit unused,
                          line_data_t value, byte_mask_t mask);
      resp_t resp = mk_resp(resp_state, pass_dirty);
      int entry = int'(snoop.txn_id);
      bit data_error = with_data && env.snoop_data_errors > 0;
      if (data_error) env.snoop_data_errors--;
      if (!pending_snoop.exists(la)) pending_snoop[la] = 0;
      snoop_line[entry] = la;
      if (with_data) begin
        pending_snoop[la] += 2;
        for (int beat = 0; beat < 2; beat++) begin
          dat_flit_t flit = '0;
          flit.tgt_id = snoop.src_id;
          flit.src_id = node_id_t'(id);
          flit.txn_id = snoop.txn_id;
          flit.opcode = forwarded ? DatSnpRespDataFwded : (partial ? DatSnpRespDataPtl : DatSnpRespData);
          flit.resp = resp;
          if (data_error && (beat == 0 || env.snoop_error_both_beats)) flit.resp_err = RespErrDerr;
          flit.fwd_state = resp_t'(fwd_state[2:0]);
          flit.data_id = beat_id_t'(beat);
          flit.be = mask[32*beat+:32];
          flit.data = value[256*beat+:256];
          if (env.hold_snoop_data) env.held_snoop_dat.push_back(flit);
          else env.send_dat(flit);
        end
      end else begin
        rsp_flit_t flit = '0;
        pending_snoop[la] += 1;
        flit.tgt_id = snoop.src_id;
        flit.src_id = node_id_t'(id);
        flit.txn_id = snoop.txn_id;
        flit.opcode = forwarded ? RspSnpRespFwded : RspSnpResp;
        flit.resp = resp;
        flit.fwd_state = resp_t'(fwd_state[2:0]);
        if (env.hold_snoop_responses) env.held_snoop_rsp.push_back(flit);
        else env.send_rsp(flit);
      end
      snoops_answered++;
    endfunction

    // random traffic, one decision a cycle
    function void random_step(int issue_percent);
      longint la;
      int current;
      int roll;
      if (!env.rng.chance(issue_percent)) return;
      if (outstanding >= max_outstanding || retry_queue.size() != 0) return;
      if (env.mix_mode) begin
        mix_step();
        return;
      end
      if (!caching) begin
        random_io_step();
        return;
      end
      la = env.lines[env.rng.range(0, env.lines.size() - 1)];
      if (!line_free(la) || (wb_valid.exists(la) && wb_valid[la])) return;
      current = get_state(la);
      roll = env.rng.range(0, 99);
      case (current)
        CacheStI: begin
          if (roll < 22) void'(issue(ReqReadShared, la));
          else if (roll < 30) void'(issue(ReqReadClean, la));
          else if (roll < 38) void'(issue(ReqReadNotSharedDirty, la));
          else if (roll < 56) void'(issue(ReqReadUnique, la));
          else if (roll < 62) void'(issue(ReqReadPreferUnique, la));
          else if (roll < 70) void'(issue(ReqReadOnce, la, 0, '0, '0, env.rng.range(0, 1)));
          else if (roll < 73) void'(issue(ReqReadOnceCleanInvalid, la));
          else if (roll < 75) void'(issue(ReqReadOnceMakeInvalid, la));
          else if (roll < 80) void'(issue(ReqWriteUniqueFull, la, 0, env.rng.line(), AllBytes));
          else if (roll < 85) void'(issue(ReqWriteUniquePtl, la, 0, env.rng.line(), random_mask()));
          else if (roll < 90) void'(issue(ReqCleanShared, la));
          else if (roll < 95) void'(issue(ReqCleanInvalid, la));
          else if (env.allow_make_invalid) void'(issue(ReqMakeInvalid, la));
        end
        CacheStSc: begin
          if (roll < 30) void'(issue(ReqMakeReadUnique, la));
          else if (roll < 55) void'(issue(ReqEvict, la));
          else if (roll < 80) silent_drop(la);
          else void'(issue(ReqCleanShared, la));
        end
        CacheStUc: begin
          if (roll < 45) store(la, env.rng.line(), random_mask());
          else if (roll < 65) silent_drop(la);
          else if (roll < 85) void'(issue(ReqEvict, la));
          else void'(issue(ReqCleanShared, la));
        end
        CacheStUd: begin
          if (roll < 50) store(la, env.rng.line(), random_mask());
          else if (roll < 75 || env.full_writebacks) void'(issue(ReqWriteBackFull, la));
          else void'(issue(ReqWriteBackPtl, la));
        end
        CacheStSd: begin
          if (roll < 35) void'(issue(ReqWriteBackFull, la));
          else if (roll < 65) void'(issue(env.full_writebacks ? ReqWriteBackFull : ReqWriteBackPtl, la));
          else void'(issue(ReqMakeReadUnique, la));
        end
        default: ;
      endcase
    endfunction

    // the sustained-throughput mix: reads, writebacks of dirty lines, and I/O ReadOnce
    longint dirty_lines[$];

    function void mix_step();
      longint la = env.lines[env.rng.range(0, env.lines.size() - 1)];
      if (!caching) begin
        if (env.rng.chance(env.mix_percent_io) && line_free(la)) void'(issue(ReqReadOnce, la));
        return;
      end
      if (get_state(la) == CacheStSc && line_free(la)) begin
        silent_drop(la);
        return;
      end
      if (dirty_lines.size() > 0 && env.rng.chance(45)) begin
        longint victim = dirty_lines.pop_front();
        int current = get_state(victim);
        if ((current == CacheStUd || current == CacheStSd) && line_free(victim)) begin
          void'(issue(ReqWriteBackFull, victim));
          return;
        end
      end
      if (!line_free(la) || get_state(la) != CacheStI) return;
      if (env.rng.chance(42)) void'(issue(ReqReadUnique, la));
      else void'(issue(ReqReadShared, la));
    endfunction

    function void random_io_step();
      int roll = env.rng.range(0, 99);
      longint la;
      int order = 0;
      // WriteNoSnp and ReadNoSnp go only to lines that no cluster caches
      if (roll >= 70 && env.io_lines.size() == 0) roll = env.rng.range(0, 69);
      if (roll < 70) la = env.lines[env.rng.range(0, env.lines.size() - 1)];
      else la = env.io_lines[env.rng.range(0, env.io_lines.size() - 1)];
      if (!line_free(la)) return;
      if (!ordered_busy && env.rng.chance(30)) order = 2;
      if (roll < 40) void'(issue(ReqReadOnce, la, order, '0, '0, env.rng.range(0, 1)));
      else if (roll < 50) void'(issue(ReqReadOnceCleanInvalid, la, order));
      else if (roll < 55) void'(issue(ReqReadOnceMakeInvalid, la, order));
      else if (roll < 62) void'(issue(ReqWriteUniqueFull, la, 0, env.rng.line(), AllBytes));
      else if (roll < 68) void'(issue(ReqWriteUniquePtl, la, 0, env.rng.line(), random_mask()));
      else if (roll < 70) void'(issue(ReqCleanShared, la));
      else if (roll < 85) void'(issue(ReqReadNoSnp, la, order, '0, '0, env.rng.range(0, 1)));
      else if (roll < 93) void'(issue(ReqWriteNoSnpFull, la, 0, env.rng.line(), AllBytes));
      else void'(issue(ReqWriteNoSnpPtl, la, 0, env.rng.line(), random_mask()));
    endfunction

    function byte_mask_t random_mask();
      byte_mask_t mask = {env.rng.next(), env.rng.next()};
      if (env.rng.chance(30)) mask = byte_mask_t'(64'hff) << (8 * env.rng.range(0, 7));
      if (mask == 0) mask = 1;
      return mask;
    endfunction
  endclass

  // a home read's data as a test sets it: RespErr by data_id, the data_id sent first and the cycles between beats
  typedef struct {
    resp_err_e resp_err[2];
    int first;
    int spacing;
  } sn_read_plan_t;

  // memory controller behind the subordinate port
  typedef struct {
    sn_req_flit_t req;
    bit planned;
    sn_read_plan_t plan;
    longint receipt_due;
    longint data_due;
    bit receipt_sent;
    bit sampled;
    bit failed;
    line_data_t value;
  } sn_read_t;

  typedef enum int {
    MemReadIssued,
    MemReadDone,
    MemWriteIssued
  } mem_event_e;

  typedef struct {
    mem_event_e kind;
    longint la;
    longint cycle;
  } mem_event_t;

  typedef struct {
    bit have_req;
    sn_req_flit_t req;
    int beats;
    line_data_t value;
    byte_mask_t mask;
    longint due;
  } sn_write_t;

  // backing store and knobs shared by both memory models
  class rhn_memory;
    rhn_env env;
    line_data_t mem[longint];
    int latency_min;
    int latency_max;
    int reads_done;
    int writes_done;
    int fail_writes;
    int fail_reads;
    int fail_receipts;
    longint slow_write_line;
    int slow_write_delay;
    bit slow_write_once;

    // extra latency for the next read of a line, and the reads and writes seen at the port while logging is on
    int read_hold[longint];
    bit log_events;
    mem_event_t events[$];

    function new(rhn_env parent);
      env = parent;
      latency_min = 80;
      latency_max = 160;
      slow_write_line = -1;
    endfunction

    function line_data_t read_line(longint la);
      if (!mem.exists(la)) begin
        line_data_t value;
        rhn_dpi_initial_line(la, value);
        mem[la] = value;
      end
      return mem[la];
    endfunction

    // extra write latency for the slow line, taken by its first write only when slow_write_once is set
    function int write_delay(longint la);
      int delay = slow_write_delay;
      if (slow_write_line >= 0 && la != slow_write_line) return 0;
      if (slow_write_once) begin
        slow_write_once = 0;
        slow_write_delay = 0;
      end
      return delay;
    endfunction

    function int read_delay(longint la);
      int delay;
      if (!read_hold.exists(la)) return 0;
      delay = read_hold[la];
      read_hold.delete(la);
      return delay;
    endfunction

    function void note(mem_event_e kind, longint la);
      if (log_events) events.push_back('{kind: kind, la: la, cycle: env.cycle});
    endfunction

    // cycle of the n-th event of a kind on a line at or after cycle since, or -1
    function longint event_at(mem_event_e kind, longint la, longint since, int nth = 0);
      foreach (events[i])
        if (events[i].kind == kind && events[i].la == la && events[i].cycle >= since) begin
          if (nth == 0) return events[i].cycle;
          nth--;
        end
      return -1;
    endfunction

    virtual function void on_req(sn_req_flit_t flit);
    endfunction

    virtual function void on_dat(sn_dat_flit_t flit);
    endfunction

    virtual function void step();
    endfunction

    virtual function bit idle();
      return 1;
    endfunction

    virtual function int reads_outstanding();
      return 0;
    endfunction
  endclass

  class rhn_subordinate extends rhn_memory;
    sn_read_t reads[$];
    sn_write_t writes[int];

    // taken in turn by the next home reads, write Comps and ReadReceipts
    sn_read_plan_t read_plans[$];
    resp_err_e comp_errs[$];
    resp_err_e receipt_errs[$];

    // second beats of planned reads waiting for their cycle
    sn_dat_flit_t later_beats[$];
    longint later_due[$];

    function new(rhn_env parent);
      super.new(parent);
    endfunction

    virtual function void on_req(sn_req_flit_t flit);
      if (flit.opcode == SnReqReadNoSnp || flit.opcode == SnReqReadNoSnpSep) begin
        sn_read_t read;
        int latency = env.rng.range(latency_min, latency_max);
        read.req = flit;
        read.data_due = env.cycle + latency + read_delay(longint'(flit.addr));
        note(MemReadIssued, longint'(flit.addr));
        read.receipt_due = env.cycle + env.rng.range(2, latency / 2);
        read.receipt_sent = 0;
        read.sampled = 0;
        read.planned = 0;
        if (flit.return_nid == node_id_t'(env.home_nid) && read_plans.size() > 0) begin
          read.planned = 1;
          read.plan = read_plans.pop_front();
        end
        reads.push_back(read);
      end else begin
        int key = int'(flit.txn_id);
        if (!writes.exists(key)) writes[key] = '{default: '0};
        if (writes[key].have_req) env.fail($sformatf("subordinate: write TxnID %0d reused", key));
        writes[key].have_req = 1;
        writes[key].req = flit;
        note(MemWriteIssued, longint'(flit.addr));
        arm_write(key);
      end
    endfunction

    virtual function void on_dat(sn_dat_flit_t flit);
      int key = int'(flit.txn_id);
      if (!writes.exists(key)) writes[key] = '{default: '0};
      writes[key].beats[flit.data_id] = 1;
      writes[key].value[256*flit.data_id+:256] = flit.data;
      writes[key].mask[32*flit.data_id+:32] = flit.be;
      arm_write(key);
    endfunction

    function void arm_write(int key);
      if (writes[key].have_req && writes[key].beats == 3) begin
        writes[key].due = env.cycle + env.rng.range(latency_min / 2, latency_max);
        writes[key].due += write_delay(longint'(writes[key].req.addr));
      end
    endfunction

    virtual function void step();
      while (later_beats.size() > 0 && later_due[0] <= env.cycle) begin
        env.send_sn_dat(later_beats.pop_front());
        void'(later_due.pop_front());
      end

      // reads
      for (int i = 0; i < reads.size(); i++) begin
        sn_read_t read = reads[i];
        if (!read.sampled && (env.cycle >= read.receipt_due || env.cycle >= read.data_due)) begin
          read.value = read_line(longint'(read.req.addr));
          read.sampled = 1;
        end
        if (read.req.exp_read_receipt && !read.receipt_sent && env.cycle >= read.receipt_due) begin
          sn_rsp_flit_t rsp = '0;
          rsp.tgt_id = node_id_t'(env.home_nid);
          rsp.src_id = node_id_t'(env.sub_nid);
          rsp.txn_id = read.req.txn_id;
          rsp.opcode = SnRspReadReceipt;
          if (receipt_errs.size() > 0) begin
            rsp.resp_err = receipt_errs.pop_front();
            read.failed = rsp.resp_err inside {RespErrDerr, RespErrNderr};
          end else if (fail_receipts > 0) begin
            fail_receipts--;
            rsp.resp_err = RespErrNderr;
            read.failed = 1;
          end
          env.send_sn_rsp(rsp);
          read.receipt_sent = 1;
        end
        reads[i] = read;
      end
      for (int i = 0; i < reads.size(); i++) begin
        sn_read_t read = reads[i];
        bit direct = read.req.return_nid != node_id_t'(env.home_nid);
        if (env.cycle < read.data_due || (read.req.exp_read_receipt && !read.receipt_sent)) continue;
        send_read_data(read, direct);
        note(MemReadDone, longint'(read.req.addr));
        reads.delete(i);
        reads_done++;
        break;
      end
      // writes take effect at their completion, in any order
      foreach (writes[key]) begin
        if (writes[key].have_req && writes[key].beats == 3 && env.cycle >= writes[key].due) begin
          line_data_t value = read_line(longint'(writes[key].req.addr));
          sn_rsp_flit_t rsp = '0;
          for (int i = 0; i < 64; i++)
            if (writes[key].mask[i]) value[8*i+:8] = writes[key].value[8*i+:8];
          mem[longint'(writes[key].req.addr)] = value;
          rsp.tgt_id = node_id_t'(env.home_nid);
          rsp.src_id = node_id_t'(env.sub_nid);
          rsp.txn_id = writes[key].req.txn_id;
          rsp.opcode = SnRspComp;
          if (comp_errs.size() > 0) begin
            rsp.resp_err = comp_errs.pop_front();
          end else if (fail_writes > 0) begin
            fail_writes--;
            rsp.resp_err = RespErrNderr;
          end
          env.send_sn_rsp(rsp);
          writes.delete(key);
          writes_done++;
          break;
        end
      end
    endfunction

    function void send_read_data(sn_read_t read, bit direct);
      int first = env.rng.range(0, 1);
      bit data_error = 0;
      if (!direct && read.planned) begin
        send_planned_data(read);
        return;
      end
      if (!direct && fail_reads > 0) begin
        fail_reads--;
        data_error = 1;
      end
      for (int k = 0; k < 2; k++) begin
        int beat = direct ? k : (k ^ first);
        if (direct) begin
          dat_flit_t flit = '0;
          flit.tgt_id = read.req.return_nid;
          flit.src_id = node_id_t'(env.sub_nid);
          flit.txn_id = read.req.return_txn_id;
          flit.home_nid = node_id_t'(env.home_nid);
          flit.opcode = read.req.opcode == SnReqReadNoSnpSep ? DatDataSepResp : DatCompData;
          flit.resp = read.req.return_resp;
          flit.dbid = read.req.return_dbid;
          if (read.failed) flit.resp_err = RespErrDerr;
          flit.data_id = beat_id_t'(beat);
          flit.be = '1;
          flit.data = read.value[256*beat+:256];
          env.send_direct(flit);
        end else begin
          env.send_sn_dat(home_beat(read, beat, (data_error && beat == 0) ? RespErrDerr : RespErrOk));
        end
      end
    endfunction

    // one beat of a home read's data on SN RXDAT
    function sn_dat_flit_t home_beat(sn_read_t read, int beat, resp_err_e resp_err);
      sn_dat_flit_t flit = '0;
      flit.tgt_id = node_id_t'(env.home_nid);
      flit.src_id = node_id_t'(env.sub_nid);
      flit.txn_id = read.req.txn_id;
      flit.opcode = SnDatCompData;
      flit.resp_err = resp_err;
      flit.data_id = beat_id_t'(beat);
      flit.be = '1;
      flit.data = read.value[256*beat+:256];
      return flit;
    endfunction

    function void send_planned_data(sn_read_t read);
      for (int k = 0; k < 2; k++) begin
        int beat = k == 0 ? read.plan.first : 1 - read.plan.first;
        sn_dat_flit_t flit = home_beat(read, beat, read.plan.resp_err[beat]);
        if (k == 0 || read.plan.spacing <= 1) begin
          env.send_sn_dat(flit);
        end else begin
          later_beats.push_back(flit);
          later_due.push_back(env.cycle + read.plan.spacing);
        end
      end
    endfunction

    virtual function bit idle();
      return reads.size() == 0 && writes.num() == 0 && later_beats.size() == 0;
    endfunction

    virtual function int reads_outstanding();
      return reads.size();
    endfunction
  endclass

`include "rhn_axi_mem.svh"

  // everything outside the slice
  class rhn_env;
    int home_nid;
    int sub_nid;
    int slice_id;
    longint cycle;
    rhn_random rng;
    rhn_requester requester[NumRequesters];
    rhn_memory sub;
    rhn_axi_memory axi;
    bit snoop_random;
    bit allow_make_invalid;
    // random writebacks are all WriteBackFull, so no snoop is answered with partial data
    bit full_writebacks;
    bit mix_mode;
    int mix_percent_io;
    int snoop_data_errors;
    bit snoop_error_both_beats;
    bit hold_snoop_responses;
    rsp_flit_t held_snoop_rsp[$];
    bit hold_snoop_data;
    dat_flit_t held_snoop_dat[$];
    int direct_extra_delay;
    int next_choice;
    longint lines[$];
    longint io_lines[$];
    int errors;
    longint completed;
    longint completed_io;
    longint completed_writeback;
    longint latency_sum;

    // flits waiting for the slice's credits
    req_flit_t q_req[$];
    rsp_flit_t q_rsp[$];
    dat_flit_t q_dat[$];
    sn_rsp_flit_t q_sn_rsp[$];
    sn_dat_flit_t q_sn_dat[$];

    // flits that break the protocol on purpose, kept from the model
    rsp_flit_t inject_rsp[$];
    dat_flit_t inject_dat[$];

    // data carried by the fabric straight to a requester
    dat_flit_t direct_q[$];
    longint direct_due[$];

    // cycle of the last snoop delivered for each line
    longint snoop_seen_at[longint];

    function new(int home, int subordinate, int slice, int unsigned seed);
      home_nid = home;
      sub_nid = subordinate;
      slice_id = slice;
      rng = new(seed);
      for (int i = 0; i < NumRequesters; i++) requester[i] = new(this, i);
`ifdef RHN_AXI
      axi = new(this);
      sub = axi;
`else
      begin
        rhn_subordinate subordinate = new(this);
        sub = subordinate;
      end
`endif
      allow_make_invalid = 1;
      next_choice = -1;
    endfunction

    function void fail(string message);
      errors++;
      if (errors < 40) $display("TB ERROR @%0d: %s", cycle, message);
    endfunction

    function void send_req(req_flit_t flit);
      q_req.push_back(flit);
    endfunction

    function void send_rsp(rsp_flit_t flit);
      q_rsp.push_back(flit);
    endfunction

    function void send_dat(dat_flit_t flit);
      q_dat.push_back(flit);
    endfunction

    function void send_sn_rsp(sn_rsp_flit_t flit);
      q_sn_rsp.push_back(flit);
    endfunction

    function void send_sn_dat(sn_dat_flit_t flit);
      q_sn_dat.push_back(flit);
    endfunction

    function void send_direct(dat_flit_t flit);
      rhn_dpi_dat(2, int'(flit.tgt_id), int'(flit.src_id), int'(flit.txn_id), int'(flit.home_nid),
                  int'(flit.opcode), int'(flit.resp_err), resp_int(flit.resp), resp_int(flit.fwd_state),
                  int'(flit.dbid), int'(flit.data_id), int'(flit.be), flit.data);
      direct_q.push_back(flit);
      direct_due.push_back(cycle + rng.range(2, 12) + direct_extra_delay);
    endfunction

    // fabric deliveries from the slice
    function void deliver_snp(snp_flit_t flit);
      snoop_seen_at[longint'(flit.addr)] = cycle;
      if (int'(flit.tgt_id) >= NumClusters) fail($sformatf("snoop to node %0d", flit.tgt_id));
      else requester[flit.tgt_id].on_snoop(flit);
    endfunction

    function void deliver_rsp(rsp_flit_t flit);
      if (int'(flit.tgt_id) >= NumRequesters) fail($sformatf("response to node %0d", flit.tgt_id));
      else requester[flit.tgt_id].on_rsp(flit);
    endfunction

    function void deliver_dat(dat_flit_t flit);
      if (int'(flit.tgt_id) >= NumRequesters) fail($sformatf("data to node %0d", flit.tgt_id));
      else requester[flit.tgt_id].on_dat(flit);
    endfunction

    function void step_direct();
      // in order, so a late head holds the ones behind it
      while (direct_q.size() > 0 && direct_due[0] <= cycle) begin
        dat_flit_t flit = direct_q.pop_front();
        void'(direct_due.pop_front());
        deliver_dat(flit);
      end
    endfunction

    function void on_rsp_sent(rsp_flit_t flit);
      if (int'(flit.src_id) < NumRequesters) requester[flit.src_id].on_rsp_sent(flit);
    endfunction

    function void on_dat_sent(dat_flit_t flit);
      if (int'(flit.src_id) < NumRequesters) requester[flit.src_id].on_dat_sent(flit);
    endfunction

    function bit requesters_idle();
      for (int i = 0; i < NumRequesters; i++) if (!requester[i].idle()) return 0;
      return 1;
    endfunction

    function bit idle();
      return requesters_idle() && sub.idle() && q_req.size() == 0 && q_rsp.size() == 0 && q_dat.size() == 0 &&
             q_sn_rsp.size() == 0 && q_sn_dat.size() == 0 && direct_q.size() == 0;
    endfunction

    function int outstanding();
      int total = 0;
      for (int i = 0; i < NumRequesters; i++) total += requester[i].outstanding;
      return total;
    endfunction
  endclass

endpackage
