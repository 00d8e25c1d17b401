  function automatic int state_key(int c, int k);
    return (c << 20) | k;
  endfunction

  function automatic int get_state(int c, int k);
    int key = state_key(c, k);
    return cache_state.exists(key) ? cache_state[key] : StI;
  endfunction

  function automatic void set_state(int c, int k, int state);
    int key = state_key(c, k);
    if (get_state(c, k) == StUnique && state != StUnique) unique_end[key] = now;
    cache_state[key] = state;
  endfunction

  function automatic int state_of_resp(resp_t resp);
    case (resp.state)
      CacheI: return StI;
      CacheUc: return StUnique;
      default: return StShared;
    endcase
  endfunction

  function automatic void touch_line(int k);
    track_t fresh;
    if (latest.exists(k)) return;
    for (int w = 0; w < 8; w++) begin
      fresh.seq[w] = 0;
      fresh.id[w] = 0;
    end
    latest[k] = fresh;
  endfunction

  function automatic track_t seen_of(int node, int k);
    track_t fresh;
    int key = (node << 20) | k;
    if (seen.exists(key)) return seen[key];
    for (int w = 0; w < 8; w++) begin
      fresh.seq[w] = 0;
      fresh.id[w] = 0;
    end
    return fresh;
  endfunction

  // single writer or only readers, at a grant to cache c
  function automatic void check_grant(int c, int k, int state, string what);
    for (int d = 0; d < NumCaches; d++) begin
      if (d == c) continue;
      if (state == StUnique && get_state(d, k) != StI)
        fail($sformatf("%s: cluster %0d gets line %0d unique while cluster %0d holds it (state %0d)",
                       what, cluster_node(c), k, cluster_node(d), get_state(d, k)));
      if (state == StShared && get_state(d, k) == StUnique)
        fail($sformatf("%s: cluster %0d gets line %0d shared while cluster %0d holds it unique", what,
                       cluster_node(c), k, cluster_node(d)));
    end
  endfunction

  function automatic void perform(int id);
    int k = stores[id].line;
    touch_line(k);
    stores[id].performed = 1'b1;
    stores[id].seq = ++next_seq;
    for (int w = 0; w < 8; w++) begin
      if (stores[id].words[w]) begin
        latest[k].seq[w] = stores[id].seq;
        latest[k].id[w] = id;
      end
    end
  endfunction

  // A visible store has been performed, and so has every older store of its cache to the line, because the
  // cache performs them in port order.
  function automatic void perform_upto(int id);
    int k = stores[id].line;
    int c = stores[id].writer;
    int older[$];
    if (c < NumCaches) begin
      for (int i = 0; i < 64; i++) begin
        if (slots[c][i].busy && slots[c][i].op == L2OpStore && slots[c][i].line == k &&
            slots[c][i].store_id < id && !stores[slots[c][i].store_id].performed)
          older.push_back(slots[c][i].store_id);
      end
      older.sort();
    end
    foreach (older[i]) perform(older[i]);
    if (!stores[id].performed) perform(id);
  endfunction

  // seq of a word value, or -1 if it names nothing valid
  function automatic longint word_seq(logic [63:0] value, int k, int w, string where);
    int id = int'(value[63:32]);
    if (value[31:16] != k[15:0] || value[15:8] != w[7:0]) begin
      fail($sformatf("%s: line %0d word %0d holds %h, a word of another line or position", where, k, w,
                     value));
      return -1;
    end
    if (id == 0) return 0;
    if (!stores.exists(id)) begin
      fail($sformatf("%s: line %0d word %0d holds store %0d, which was never made", where, k, w, id));
      return -1;
    end
    if (stores[id].failed) begin
      fail($sformatf("%s: line %0d word %0d holds store %0d, which failed", where, k, w, id));
      return -1;
    end
    if (!stores[id].words[w]) begin
      fail($sformatf("%s: line %0d word %0d holds store %0d, which did not write it", where, k, w, id));
      return -1;
    end
    if (!stores[id].performed) begin
      fail($sformatf("%s: line %0d word %0d holds store %0d before it was performed", where, k, w, id));
      return -1;
    end
    return stores[id].seq;
  endfunction

  // data leaving cache c shows which of its stores have been performed
  function automatic void data_out(int c, int k, dat_flit_t flit);
    for (int i = 0; i < 4; i++) begin
      int w = 4 * int'(flit.data_id) + i;
      logic [63:0] value = flit.data[64*i+:64];
      int id = int'(value[63:32]);
      if (id == 0 || !stores.exists(id)) continue;
      if (stores[id].failed) begin
        fail($sformatf("cluster %0d sends line %0d with failed store %0d", cluster_node(c), k, id));
        continue;
      end
      if (!stores[id].performed) perform_upto(id);
    end
  endfunction

  // read window and per-requester order
  function automatic void check_read(int node, int k, logic [511:0] data, longint snap[8], string what);
    track_t earlier = seen_of(node, k);
    track_t updated = earlier;
    for (int w = 0; w < 8; w++) begin
      longint seq = word_seq(data[64*w+:64], k, w, what);
      if (seq < 0) continue;
      if (seq < snap[w])
        fail($sformatf("%s: line %0d word %0d returns store %0d, older than store %0d, the latest when it was issued",
                       what, k, w, data[64*w+32+:32], latest[k].id[w]));
      else if (seq < earlier.seq[w])
        fail($sformatf("%s: line %0d word %0d returns store %0d after the requester saw a newer one",
                       what, k, w, data[64*w+32+:32]));
      else updated.seq[w] = seq;
    end
    seen[(node << 20) | k] = updated;
    loads_checked++;
  endfunction

  function automatic void snapshot(int k, output longint snap[8]);
    touch_line(k);
    for (int w = 0; w < 8; w++) snap[w] = latest[k].seq[w];
  endfunction

  // after every cache has been flushed, memory holds the last store of every word
  function automatic void check_memory();
    foreach (latest[k]) begin
      logic [511:0] value = memory.exists(k) ? memory[k] : initial_line(k);
      for (int w = 0; w < 8; w++) begin
        if (value[64*w+32+:32] != latest[k].id[w])
          fail($sformatf("memory line %0d word %0d holds store %0d, the last store is %0d", k, w,
                         value[64*w+32+:32], latest[k].id[w]));
      end
    end
    for (int c = 0; c < NumCaches; c++) begin
      foreach (latest[k]) begin
        if (get_state(c, k) != StI)
          fail($sformatf("cluster %0d still holds line %0d after its flush", cluster_node(c), k));
      end
    end
  endfunction
