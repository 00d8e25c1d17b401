  // AXI4 memory controller behind rhn_top_axi
  localparam int AxiIdWidth = 7;
  localparam int AxiWriteSlots = 32;
  localparam int AxiReadSlots = 64;
  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [1:0] AxiSlvErr = 2'b10;
  localparam logic [1:0] AxiDecErr = 2'b11;

  typedef logic [AxiIdWidth-1:0] axi_id_t;

  // W before AWREADY under random backpressure
  bit axi_wdata_first;

  // what the slice drives
  typedef struct packed {
    axi_id_t awid;
    pa_t awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic awvalid;
    data_t wdata;
    be_t wstrb;
    logic wlast;
    logic wvalid;
    logic bready;
    axi_id_t arid;
    pa_t araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic arvalid;
    logic rready;
  } axi_manager_t;

  // what the memory drives
  typedef struct packed {
    logic awready;
    logic wready;
    axi_id_t bid;
    logic [1:0] bresp;
    logic bvalid;
    logic arready;
    axi_id_t rid;
    data_t rdata;
    logic [1:0] rresp;
    logic rlast;
    logic rvalid;
  } axi_subordinate_t;

  typedef struct {
    axi_id_t id;
    longint la;
    longint due;
    int beats_sent;
    int error_beat;
    logic [1:0] error_resp;
    line_data_t value;
  } axi_read_t;

  typedef struct {
    axi_id_t id;
    longint la;
    int beats;
    line_data_t value;
    byte_mask_t mask;
    longint due;
    bit applied;
    bit aw_taken;
    logic [1:0] resp;
  } axi_write_t;

  typedef struct {
    data_t data;
    be_t strb;
  } axi_beat_t;

  class rhn_axi_memory extends rhn_memory;
    axi_read_t reads[$];
    axi_write_t writes[$];
    axi_subordinate_t out;
    axi_manager_t last_in;
    axi_subordinate_t last_out;
    int slice_id;
    int reading;
    bit read_issued;
    int last_read_id;

    // backpressure in percent, and the chance that a read beat switches to another ID
    int ar_ready_percent;
    int aw_ready_percent;
    int w_ready_percent;
    int r_valid_percent;
    int b_valid_percent;
    int interleave_percent;

    // in the wdata_first mode W beats are taken once their AW is offered, before AWREADY; a beat waits here only
    // until it is given to its write in AW order
    bit wdata_first;
    axi_beat_t w_beats[$];
    int w_stream_beat;
    longint early_beats;
    rhn_random wready_rng;

    // RVALID waiting for RREADY, the most reads outstanding at once, and the R beat injected for a free slot
    longint r_held_cycles;
    longint r_beats_taken;
    int r_held_run;
    int r_held_longest;
    int reads_peak;
    int inject_rid;
    bit inject_driven;
    int injected_taken;

    // B response injected with a chosen ID and BRESP, the AWID of the last write recorded, and the W beats
    // still to be taken before WREADY is held low (-1 for no limit)
    int inject_bid;
    logic [1:0] inject_bresp;
    bit inject_b_driven;
    int injected_b_taken;
    int last_write_id;
    int w_beat_budget;

    // injected errors: next read (on one beat) and next write, SLVERR or DECERR
    logic [1:0] read_error_resp;
    int read_error_beat;
    logic [1:0] write_error_resp;
    int last_read_error_id;
    int last_write_error_id;

    function new(rhn_env parent);
      super.new(parent);
      slice_id = parent.slice_id;
      out = '0;
      last_in = '0;
      last_out = '0;
      reading = -1;
      last_read_id = -1;
      ar_ready_percent = 100;
      aw_ready_percent = 100;
      w_ready_percent = 100;
      r_valid_percent = 100;
      b_valid_percent = 100;
      interleave_percent = 0;
      read_error_resp = AxiSlvErr;
      read_error_beat = -1;
      write_error_resp = AxiSlvErr;
      last_read_error_id = -1;
      last_write_error_id = -1;
      inject_rid = -1;
      inject_bid = -1;
      inject_bresp = AxiOkay;
      last_write_id = -1;
      w_beat_budget = -1;
      // WREADY draws from a generator of its own in the wdata_first mode
      wready_rng = new(int'(env.rng.state ^ (env.rng.state >> 32)) ^ 32'h6a09_e667);
      if (axi_backpressure) random_backpressure();
    endfunction

    function void random_backpressure();
      ar_ready_percent = env.rng.range(30, 100);
      aw_ready_percent = env.rng.range(30, 100);
      w_ready_percent = env.rng.range(30, 100);
      r_valid_percent = env.rng.range(40, 100);
      b_valid_percent = env.rng.range(30, 100);
      interleave_percent = env.rng.range(0, 60);
      wdata_first = axi_wdata_first;
    endfunction

    function bit read_outstanding(axi_id_t id);
      foreach (reads[i]) if (reads[i].id == id) return 1;
      return 0;
    endfunction

    function bit write_outstanding(axi_id_t id);
      foreach (writes[i]) if (writes[i].id == id) return 1;
      return 0;
    endfunction

    function int data_waiting();
      foreach (writes[i]) if (writes[i].beats < 2) return i;
      return -1;
    endfunction

    // beats that recorded write addresses still lack, less those already buffered
    function int beats_needed();
      int total = 0;
      foreach (writes[i]) total += 2 - writes[i].beats;
      return total - w_beats.size();
    endfunction

    // AXI4 has no write interleaving, so beats go to the oldest addresses in order
    function void bind_write_data();
      while (w_beats.size() > 0 && data_waiting() >= 0) begin
        int index = data_waiting();
        int beat = writes[index].beats;
        axi_beat_t next = w_beats.pop_front();
        writes[index].value[256*beat+:256] = next.data;
        writes[index].mask[32*beat+:32] = next.strb;
        writes[index].beats++;
        rhn_dpi_sn_dat(1, env.sub_nid, env.home_nid, 128 + int'(writes[index].id), int'(SnDatWriteData), 0, beat,
                       int'(next.strb), next.data);
        if (writes[index].beats == 2) begin
          writes[index].due = env.cycle + env.rng.range(latency_min, latency_max) + write_delay(writes[index].la);
          if (fail_writes > 0) begin
            fail_writes--;
            writes[index].resp = write_error_resp;
            last_write_error_id = int'(writes[index].id);
          end
        end
      end
    endfunction

    function void check_burst(string channel, pa_t addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst);
      if (len != 8'd1 || size != 3'd5 || burst != 2'b01)
        env.fail($sformatf("AXI %s len %0d size %0d burst %0d, expected 1, 5 and INCR", channel, len, size, burst));
      if (addr[5:0] != 0) env.fail($sformatf("AXI %s address %h not line aligned", channel, addr));
      if (int'(addr[8:6]) != slice_id) env.fail($sformatf("AXI %s address %h of another slice", channel, addr));
    endfunction

    // valid held until ready and payload stable while it waits; last_in was sampled while last_out was driven
    function void check_handshakes(axi_manager_t in);
      if (last_in.arvalid && !last_out.arready) begin
        if (!in.arvalid) env.fail("AXI ARVALID dropped before ARREADY");
        else if (in.arid != last_in.arid || in.araddr != last_in.araddr || in.arlen != last_in.arlen ||
                 in.arsize != last_in.arsize || in.arburst != last_in.arburst)
          env.fail("AXI AR payload changed while ARVALID waited");
      end
      if (last_in.awvalid && !last_out.awready) begin
        if (!in.awvalid) env.fail("AXI AWVALID dropped before AWREADY");
        else if (in.awid != last_in.awid || in.awaddr != last_in.awaddr || in.awlen != last_in.awlen ||
                 in.awsize != last_in.awsize || in.awburst != last_in.awburst)
          env.fail("AXI AW payload changed while AWVALID waited");
      end
      if (last_in.wvalid && !last_out.wready) begin
        if (!in.wvalid) env.fail("AXI WVALID dropped before WREADY");
        else if (in.wdata != last_in.wdata || in.wstrb != last_in.wstrb || in.wlast != last_in.wlast)
          env.fail("AXI W payload changed while WVALID waited");
      end
    endfunction

    // one clock edge: every handshake of the cycle, in the order the slice may depend on
    function bit sample(axi_manager_t in);
      bit moved = 0;
      read_issued = 0;
      check_handshakes(in);

      // read address
      if (in.arvalid && out.arready) begin
        axi_read_t read;
        check_burst("AR", in.araddr, in.arlen, in.arsize, in.arburst);
        if (int'(in.arid) >= AxiReadSlots) env.fail($sformatf("AXI ARID %0d names no read slot", in.arid));
        if (read_outstanding(in.arid)) env.fail($sformatf("AXI ARID %0d reused while outstanding", in.arid));
        read.id = in.arid;
        read.la = longint'(in.araddr >> 6);
        read.due = env.cycle + env.rng.range(latency_min, latency_max) + read_delay(longint'(in.araddr >> 6));
        read.beats_sent = 0;
        read.error_beat = -1;
        read.error_resp = AxiOkay;
        if (fail_reads > 0) begin
          fail_reads--;
          read.error_beat = read_error_beat >= 0 ? read_error_beat : env.rng.range(0, 1);
          read.error_resp = read_error_resp;
          last_read_error_id = int'(in.arid);
        end
        reads.push_back(read);
        if (reads.size() > reads_peak) reads_peak = reads.size();
        note(MemReadIssued, read.la);
        last_read_id = int'(in.arid);
        read_issued = 1;
        rhn_dpi_sn_req(env.sub_nid, env.home_nid, int'(in.arid), int'(SnReqReadNoSnp), read.la, 0, env.home_nid, 0, 0,
                       0);
        moved = 1;
      end

      // write address; in the wdata_first mode a write is recorded in the first cycle its AW is offered, so that
      // the model hears of data taken before AWREADY with its write slot
      if (in.awvalid && (wdata_first ? !(last_in.awvalid && !last_out.awready) : out.awready)) begin
        axi_write_t write;
        check_burst("AW", in.awaddr, in.awlen, in.awsize, in.awburst);
        if (int'(in.awid) >= AxiWriteSlots) env.fail($sformatf("AXI AWID %0d is no write slot", in.awid));
        if (write_outstanding(in.awid)) env.fail($sformatf("AXI AWID %0d reused while outstanding", in.awid));
        write = '{default: '0};
        write.id = in.awid;
        write.la = longint'(in.awaddr >> 6);
        write.aw_taken = out.awready;
        writes.push_back(write);
        last_write_id = int'(in.awid);
        note(MemWriteIssued, write.la);
        rhn_dpi_sn_req(env.sub_nid, env.home_nid, 128 + int'(in.awid), int'(SnReqWriteNoSnpPtl), write.la, 0, 0, 0, 0,
                       0);
        moved = 1;
      end else if (in.awvalid && out.awready) begin
        foreach (writes[i])
          if (writes[i].id == in.awid && !writes[i].aw_taken) begin
            writes[i].aw_taken = 1;
            break;
          end
        moved = 1;
      end

      // write data, ahead of AWREADY only in the wdata_first mode
      if (in.wvalid && out.wready) begin
        axi_beat_t beat;
        beat.data = in.wdata;
        beat.strb = in.wstrb;
        if (in.wlast != (w_stream_beat == 1))
          env.fail($sformatf("AXI WLAST %0d on beat %0d", in.wlast, w_stream_beat));
        if (beats_needed() <= 0) env.fail("AXI W beat with no write address waiting for data");
        else if (!writes[data_waiting()].aw_taken) early_beats++;
        w_stream_beat ^= 1;
        w_beats.push_back(beat);
        if (w_beat_budget > 0) w_beat_budget--;
        moved = 1;
      end
      bind_write_data();

      // write response, where an injected one is kept from the model
      if (out.bvalid && in.bready && inject_b_driven) begin
        inject_b_driven = 0;
        inject_bid = -1;
        injected_b_taken++;
        moved = 1;
      end else if (out.bvalid && in.bready) begin
        foreach (writes[i])
          if (writes[i].id == out.bid && writes[i].applied) begin
            rhn_dpi_sn_rsp(env.home_nid, env.sub_nid, 128 + int'(out.bid), int'(SnRspComp),
                           out.bresp == AxiOkay ? int'(RespErrOk) : int'(RespErrNderr));
            writes.delete(i);
            writes_done++;
            break;
          end
        moved = 1;
      end

      // read data, where a beat injected for a free slot is kept from the model
      if (out.rvalid && !in.rready) begin
        r_held_cycles++;
        r_held_run++;
        if (r_held_run > r_held_longest) r_held_longest = r_held_run;
      end else begin
        r_held_run = 0;
      end
      if (out.rvalid && in.rready) r_beats_taken++;
      if (out.rvalid && in.rready && inject_driven) begin
        inject_driven = 0;
        inject_rid = -1;
        injected_taken++;
        moved = 1;
      end else if (out.rvalid && in.rready) begin
        foreach (reads[i])
          if (reads[i].id == out.rid) begin
            int beat = reads[i].beats_sent;
            rhn_dpi_sn_dat(0, env.home_nid, env.sub_nid, int'(out.rid), int'(SnDatCompData),
                           out.rresp == AxiOkay ? int'(RespErrOk) : int'(RespErrDerr), beat, -1, out.rdata);
            reads[i].beats_sent++;
            if (reads[i].beats_sent == 2) begin
              note(MemReadDone, reads[i].la);
              reads.delete(i);
              reads_done++;
              reading = -1;
            end
            break;
          end
        moved = 1;
      end

      last_in = in;
      last_out = out;
      return moved;
    endfunction

    // drives the next cycle; a valid that was not taken stays as it was
    function void drive(axi_manager_t in);
      bit r_taken = out.rvalid && in.rready;
      bit b_taken = out.bvalid && in.bready;
      out.arready = env.rng.chance(ar_ready_percent);
      out.awready = env.rng.chance(aw_ready_percent);
      // the model names write data by write slot, so no beat is taken before its AW is offered
      if (wdata_first) out.wready = beats_needed() > 0 && wready_rng.chance(w_ready_percent);
      else out.wready = data_waiting() >= 0 && env.rng.chance(w_ready_percent);
      if (w_beat_budget == 0) out.wready = 0;

      // a write takes effect when its response is first offered, in any order across IDs
      if (!out.bvalid || b_taken) begin
        int ready[$];
        out.bvalid = 0;
        foreach (writes[i])
          if (writes[i].beats == 2 && writes[i].aw_taken && env.cycle >= writes[i].due) ready.push_back(i);
        if (inject_bid >= 0) begin
          out.bvalid = 1;
          out.bid = axi_id_t'(inject_bid);
          out.bresp = inject_bresp;
          inject_b_driven = 1;
        end else if (ready.size() > 0 && env.rng.chance(b_valid_percent)) begin
          int index = ready[env.rng.range(0, ready.size() - 1)];
          line_data_t value = read_line(writes[index].la);
          for (int i = 0; i < 64; i++) if (writes[index].mask[i]) value[8*i+:8] = writes[index].value[8*i+:8];
          mem[writes[index].la] = value;
          writes[index].applied = 1;
          out.bvalid = 1;
          out.bid = writes[index].id;
          out.bresp = writes[index].resp;
        end
      end

      // read beats in order within an ID, interleaved across IDs
      if (!out.rvalid || r_taken) begin
        int ready[$];
        int index = -1;
        out.rvalid = 0;
        if (inject_rid >= 0) begin
          out.rvalid = 1;
          out.rid = axi_id_t'(inject_rid);
          out.rdata = env.rng.line()[255:0];
          out.rlast = 1;
          out.rresp = AxiOkay;
          inject_driven = 1;
          return;
        end
        foreach (reads[i]) if (env.cycle >= reads[i].due) ready.push_back(i);
        if (reading >= 0 && !env.rng.chance(interleave_percent))
          foreach (reads[i]) if (int'(reads[i].id) == reading && env.cycle >= reads[i].due) index = i;
        if (index < 0 && ready.size() > 0) index = ready[env.rng.range(0, ready.size() - 1)];
        if (index >= 0 && env.rng.chance(r_valid_percent)) begin
          int beat = reads[index].beats_sent;
          if (beat == 0) reads[index].value = read_line(reads[index].la);
          reading = int'(reads[index].id);
          out.rvalid = 1;
          out.rid = reads[index].id;
          out.rdata = reads[index].value[256*beat+:256];
          out.rlast = beat == 1;
          out.rresp = beat == reads[index].error_beat ? reads[index].error_resp : AxiOkay;
        end
      end
    endfunction

    virtual function bit idle();
      return reads.size() == 0 && writes.size() == 0 && w_beats.size() == 0 && inject_rid < 0 &&
             inject_bid < 0;
    endfunction

    virtual function int reads_outstanding();
      return reads.size();
    endfunction
  endclass
