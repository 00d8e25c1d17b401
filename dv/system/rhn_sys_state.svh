  // fabric queues, one per receiving channel
  typedef struct {
    longint due;
    req_flit_t flit;
  } req_item_t;

  typedef struct {
    longint due;
    rsp_flit_t flit;
  } rsp_item_t;

  typedef struct {
    longint due;
    dat_flit_t flit;
  } dat_item_t;

  typedef struct {
    longint due;
    snp_flit_t flit;
  } snp_item_t;

  req_item_t slice_req_q[$];
  rsp_item_t slice_rsp_q[$];
  dat_item_t slice_dat_q[$];
  snp_item_t l2_snp_q[NumCaches][$];
  rsp_item_t l2_rsp_q[NumCaches][$];
  dat_item_t l2_dat_q[NumCaches][$];
  rsp_item_t io_rsp_q[$];
  dat_item_t io_dat_q[$];

  // credits the fabric holds toward each receiver
  int slice_req_credits;
  int slice_rsp_credits;
  int slice_dat_credits;
  int l2_snp_credits[NumCaches];
  int l2_rsp_credits[NumCaches];
  int l2_dat_credits[NumCaches];

  // credits each sender holds from the fabric, by channel
  localparam int HeldSnp = 0;
  localparam int HeldRsp = 1;
  localparam int HeldDat = 3;
  localparam int HeldCacheReq = 4;
  localparam int HeldCacheRsp = 8;
  localparam int HeldCacheDat = 12;
  localparam int HeldSnReq = 16;
  localparam int HeldSnDat = 17;
  localparam int NumHeld = 18;
  int held[NumHeld];

  // fabric knobs
  int credit_percent;
  int delay_max;
  int long_delay_percent;
  bit hold_requests[NumCaches];
  int hold_copy_back_line[NumCaches];
  bit held_copy_back[NumCaches];

  // stores, each with a value of its own
  typedef struct {
    int line;
    logic [7:0] words;
    int writer;
    bit performed;
    bit failed;
    longint seq;
  } store_t;

  typedef struct {
    longint seq[8];
    int id[8];
  } track_t;

  store_t stores[int];
  track_t latest[int];
  track_t seen[int];
  int cache_state[int];
  longint unique_end[int];
  int next_store_id;
  longint next_seq;

  // cluster port
  typedef struct {
    bit busy;
    l2_op_e op;
    int line;
    logic [7:0] words;
    int store_id;
    longint accept;
    longint snap[8];
    int ticket;
  } slot_t;

  typedef struct {
    l2_op_e op;
    int line;
    logic [7:0] words;
    int ticket;
  } directed_op_t;

  slot_t slots[NumCaches][64];
  slot_t slot_empty;
  int slots_busy[NumCaches];
  int free_ids[NumCaches][$];
  bit offer_on[NumCaches];
  slot_t offer_slot[NumCaches];
  int offer_id[NumCaches];
  directed_op_t directed[NumCaches][$];
  bit ticket_done[int];
  bit ticket_error[int];
  int next_ticket;

  // random traffic
  int pool[$];
  bit traffic_on[NumCaches];
  int traffic_left[NumCaches];
  int issue_percent;
  int max_outstanding;
  int store_percent;
  int maintenance_percent;
  bit errors_allowed[NumCaches];
  int error_responses[NumCaches];

  // fabric transactions of each cache by TxnID
  typedef struct {
    bit live;
    req_op_e op;
    int line;
    bit got_rsp;
    int beats;
    resp_t resp;
    bit error;
  } mshr_t;

  mshr_t mshrs[NumCaches][96];
  mshr_t mshr_empty;
  int snoop_line[NumCaches][64];
  snp_op_e snoop_op[NumCaches][64];

  // i/o requester
  typedef struct {
    bit live;
    req_op_e op;
    int line;
    logic [7:0] words;
    int store_id;
    bit ordered;
    bit exp_ack;
    bit got_rsp;
    bit got_receipt;
    int beats;
    node_id_t ack_tgt;
    txn_id_t dbid;
    longint sent;
    longint snap[8];
    logic [511:0] data;
  } io_txn_t;

  io_txn_t io_txns[IoTxns];
  io_txn_t io_empty;
  int io_grants;
  int io_refused[$];
  bit io_line_busy[int];
  bit io_ordered_wait;
  bit io_on;
  int io_left;
  int io_percent;
  int io_live;

  // memory
  logic [511:0] memory[int];
  int memory_busy[int];
  int memory_latency_min;
  int memory_latency_max;

  // run state
  // A planted fault shows that the checks fire: 1 drops every 20th memory write, 2 returns the initial line on
  // every 20th direct read, 3 turns shared grants unique.
  int fault;
  int fault_count;
  longint now;
  longint last_progress;
  int failures;
  string test_name;
  int seed;
  int unsigned rng_state;
  longint loads_checked;
  longint stores_done;
  longint io_done;
  longint fills_seen;
  longint snoops_seen;
  longint forwards_seen;
  longint copy_backs_seen;
  longint dmt_reads;
  longint snoop_kinds[string];
  longint clean_invalid_snoops[int];
  int clean_invalid_order[$];

  function automatic void fail(string message);
    failures++;
    if (failures <= 30) $display("SYS ERROR: cycle %0d %s", now, message);
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int range(int low, int high);
    return low + int'(rnd() % 32'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // line k has PA[47:9] = k and PA[8:6] = SliceId
  function automatic line_addr_t line_addr(int k);
    return line_addr_t'({36'(k), SliceId});
  endfunction

  function automatic int line_of(line_addr_t addr);
    if (addr[2:0] != SliceId) fail($sformatf("address %h outside the slice", addr));
    return int'(addr >> 3);
  endfunction

  function automatic int line_of_pa(pa_t addr);
    return line_of(addr[PaWidth-1:LineOffsetWidth]);
  endfunction

  function automatic node_id_t cluster_node(int c);
    return node_id_t'(5 * c);
  endfunction

  function automatic int cache_of(node_id_t node);
    if (node < 16 && node % 5 == 0) return int'(node) / 5;
    return -1;
  endfunction

  // word w of line k written by store id: id, line, word and writer, so a misplaced word shows
  function automatic logic [63:0] make_word(int id, int k, int w, int writer);
    return {id[31:0], k[15:0], w[7:0], writer[7:0]};
  endfunction

  function automatic logic [511:0] initial_line(int k);
    logic [511:0] value;
    for (int w = 0; w < 8; w++) value[64*w+:64] = make_word(0, k, w, 8'hff);
    return value;
  endfunction

  function automatic logic [63:0] byte_enables(logic [7:0] words);
    logic [63:0] be;
    for (int w = 0; w < 8; w++) be[8*w+:8] = {8{words[w]}};
    return be;
  endfunction

  function automatic longint delay();
    if (chance(long_delay_percent)) return longint'(range(20, 80));
    return longint'(range(1, delay_max));
  endfunction
