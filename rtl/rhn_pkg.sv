package rhn_pkg;

  // system
  localparam int unsigned NumClusters = 16;
  localparam int unsigned NumIo = 4;
  localparam int unsigned NumRequesters = NumClusters + NumIo;
  localparam int unsigned ClusterIdWidth = 4;
  localparam int unsigned RequesterIdWidth = 5;
  localparam int unsigned SliceIdWidth = 3;

  // identifiers
  localparam int unsigned NodeIdWidth = 7;
  localparam int unsigned TxnIdWidth = 8;
  localparam int unsigned MaxEntries = 64;
  localparam int unsigned EntryIdWidth = 6;

  // addresses
  localparam int unsigned PaWidth = 48;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned SliceLsb = LineOffsetWidth;
  localparam int unsigned LineLsb = SliceLsb + SliceIdWidth;
  localparam int unsigned LineWidth = PaWidth - LineLsb;
  localparam int unsigned LineAddrWidth = PaWidth - LineOffsetWidth;

  // data
  localparam int unsigned DataWidth = 256;
  localparam int unsigned BeWidth = DataWidth / 8;
  localparam int unsigned BeatsPerLine = 2;
  localparam int unsigned BeatIdWidth = 1;

  // snoop filter, full size
  localparam int unsigned SfWays = 16;
  localparam int unsigned SfWayIdWidth = 4;
  localparam int unsigned SfBanks = 4;
  localparam int unsigned SfBankIdWidth = 2;
  localparam int unsigned SfSetsFull = 1024;

  // requester classes and credit types
  localparam int unsigned NumClasses = 2;
  localparam int unsigned PCrdTypeWidth = 2;

  typedef logic [NodeIdWidth-1:0] node_id_t;
  typedef logic [TxnIdWidth-1:0] txn_id_t;
  typedef logic [EntryIdWidth-1:0] entry_id_t;
  typedef logic [MaxEntries-1:0] entry_mask_t;
  typedef logic [PaWidth-1:0] pa_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [BeWidth-1:0] be_t;
  typedef logic [BeatIdWidth-1:0] beat_id_t;
  typedef logic [NumClusters-1:0] cluster_mask_t;
  typedef logic [NumRequesters-1:0] requester_mask_t;
  typedef logic [ClusterIdWidth-1:0] cluster_id_t;
  typedef logic [RequesterIdWidth-1:0] requester_id_t;
  typedef logic [SfWays-1:0] way_mask_t;
  typedef logic [SfWayIdWidth-1:0] way_id_t;

  // requester channel opcodes
  typedef enum logic [5:0] {
    ReqReadNoSnp = 6'h04,
    ReqReadOnce = 6'h03,
    ReqReadClean = 6'h02,
    ReqReadShared = 6'h01,
    ReqReadUnique = 6'h07,
    ReqReadNotSharedDirty = 6'h26,
    ReqReadPreferUnique = 6'h0c,
    ReqMakeReadUnique = 6'h0d,
    ReqReadOnceCleanInvalid = 6'h24,
    ReqReadOnceMakeInvalid = 6'h25,
    ReqCleanShared = 6'h08,
    ReqCleanInvalid = 6'h09,
    ReqMakeInvalid = 6'h0a,
    ReqEvict = 6'h0b,
    ReqWriteNoSnpPtl = 6'h1c,
    ReqWriteNoSnpFull = 6'h1d,
    ReqWriteUniquePtl = 6'h18,
    ReqWriteUniqueFull = 6'h19,
    ReqWriteBackPtl = 6'h1a,
    ReqWriteBackFull = 6'h1b
  } req_op_e;

  typedef enum logic [4:0] {
    RspRespLcrdReturn = 5'h00,
    RspSnpResp = 5'h01,
    RspCompAck = 5'h02,
    RspRetryAck = 5'h03,
    RspComp = 5'h04,
    RspCompDbidResp = 5'h05,
    RspPCrdGrant = 5'h07,
    RspReadReceipt = 5'h08,
    RspSnpRespFwded = 5'h09,
    RspRespSepData = 5'h0b
  } rsp_op_e;

  typedef enum logic [4:0] {
    SnpShared = 5'h01,
    SnpClean = 5'h02,
    SnpOnce = 5'h03,
    SnpNotSharedDirty = 5'h04,
    SnpUnique = 5'h07,
    SnpCleanShared = 5'h08,
    SnpCleanInvalid = 5'h09,
    SnpMakeInvalid = 5'h0a,
    SnpSharedFwd = 5'h11,
    SnpCleanFwd = 5'h12,
    SnpOnceFwd = 5'h13,
    SnpNotSharedDirtyFwd = 5'h14,
    SnpUniqueFwd = 5'h17
  } snp_op_e;

  typedef enum logic [3:0] {
    DatDataLcrdReturn = 4'h0,
    DatSnpRespData = 4'h1,
    DatCopyBackWrData = 4'h2,
    DatNonCopyBackWrData = 4'h3,
    DatCompData = 4'h4,
    DatSnpRespDataPtl = 4'h5,
    DatSnpRespDataFwded = 4'h6,
    DatDataSepResp = 4'hb
  } dat_op_e;

  // subordinate channel opcodes
  typedef enum logic [2:0] {
    SnReqReadNoSnp = 3'h0,
    SnReqReadNoSnpSep = 3'h1,
    SnReqWriteNoSnpFull = 3'h2,
    SnReqWriteNoSnpPtl = 3'h3
  } sn_req_op_e;

  typedef enum logic [1:0] {
    SnRspReadReceipt = 2'h0,
    SnRspComp = 2'h1
  } sn_rsp_op_e;

  typedef enum logic [1:0] {
    SnDatCompData  = 2'h0,
    SnDatWriteData = 2'h1
  } sn_dat_op_e;

  // cache state in Resp and FwdState
  typedef enum logic [1:0] {
    CacheI  = 2'b00,
    CacheSc = 2'b01,
    CacheUc = 2'b10,
    CacheSd = 2'b11
  } cache_state_e;

  typedef struct packed {
    logic pass_dirty;
    cache_state_e state;
  } resp_t;

  localparam resp_t RespI = '{pass_dirty: 1'b0, state: CacheI};
  localparam resp_t RespSc = '{pass_dirty: 1'b0, state: CacheSc};
  localparam resp_t RespUc = '{pass_dirty: 1'b0, state: CacheUc};
  localparam resp_t RespSd = '{pass_dirty: 1'b0, state: CacheSd};
  localparam resp_t RespIPd = '{pass_dirty: 1'b1, state: CacheI};
  localparam resp_t RespScPd = '{pass_dirty: 1'b1, state: CacheSc};
  localparam resp_t RespUdPd = '{pass_dirty: 1'b1, state: CacheUc};
  localparam resp_t RespSdPd = '{pass_dirty: 1'b1, state: CacheSd};

  typedef enum logic [1:0] {
    RespErrOk = 2'b00,
    RespErrExOk = 2'b01,
    RespErrDerr = 2'b10,
    RespErrNderr = 2'b11
  } resp_err_e;

  typedef enum logic [1:0] {
    OrderNone = 2'b00,
    OrderRequest = 2'b10,
    OrderEndpoint = 2'b11
  } order_e;

  typedef enum logic [PCrdTypeWidth-1:0] {
    PCrdCluster = 2'd0,
    PCrdIo = 2'd1
  } p_crd_type_e;

  // requester-side flits
  typedef struct packed {
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    req_op_e opcode;
    pa_t addr;
    order_e order;
    logic allow_retry;
    p_crd_type_e p_crd_type;
    logic exp_comp_ack;
  } req_flit_t;

  typedef struct packed {
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    rsp_op_e opcode;
    resp_err_e resp_err;
    resp_t resp;
    resp_t fwd_state;
    txn_id_t dbid;
    p_crd_type_e p_crd_type;
  } rsp_flit_t;

  typedef struct packed {
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    node_id_t fwd_nid;
    txn_id_t fwd_txn_id;
    snp_op_e opcode;
    line_addr_t addr;
  } snp_flit_t;

  typedef struct packed {
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    node_id_t home_nid;
    dat_op_e opcode;
    resp_err_e resp_err;
    resp_t resp;
    resp_t fwd_state;
    txn_id_t dbid;
    beat_id_t data_id;
    be_t be;
    data_t data;
  } dat_flit_t;

  // subordinate-side flits
  typedef struct packed {
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    sn_req_op_e opcode;
    line_addr_t addr;
    logic exp_read_receipt;
    node_id_t return_nid;
    txn_id_t return_txn_id;
    txn_id_t return_dbid;
    resp_t return_resp;
  } sn_req_flit_t;

  typedef struct packed {
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    sn_rsp_op_e opcode;
    resp_err_e resp_err;
  } sn_rsp_flit_t;

  typedef struct packed {
    node_id_t tgt_id;
    node_id_t src_id;
    txn_id_t txn_id;
    sn_dat_op_e opcode;
    resp_err_e resp_err;
    beat_id_t data_id;
    be_t be;
    data_t data;
  } sn_dat_flit_t;

  // directory state of one line
  typedef struct packed {
    cluster_mask_t sharers;
    logic owner_valid;
    cluster_id_t owner;
    logic unique_owner;
  } dir_state_t;

  // configuration snapshot of one requester
  typedef struct packed {
    logic dct_en;
    logic dmt_en;
    logic member;
    way_mask_t way_enable;
  } cfg_snap_t;

  // allocation of a tracker entry
  typedef enum logic [1:0] {
    AllocRequest  = 2'd0,
    AllocVictimBi = 2'd1,
    AllocWalkBi   = 2'd2
  } alloc_kind_e;

  typedef enum logic [2:0] {
    ReqErrNone = 3'd0,
    ReqErrWrongSlice = 3'd1,
    ReqErrOpcode = 3'd2,
    ReqErrIoAllocating = 3'd3,
    ReqErrNonMember = 3'd4,
    ReqErrProtocol = 3'd5
  } req_err_e;

  typedef struct packed {
    entry_id_t entry;
    alloc_kind_e kind;
    line_t line;
    req_op_e opcode;
    node_id_t src_id;
    txn_id_t txn_id;
    order_e order;
    logic exp_comp_ack;
    req_err_e error;
    cfg_snap_t snap;
    dir_state_t bi_state;
    cluster_mask_t bi_targets;
  } alloc_t;

  // inbound events routed by entry
  typedef struct packed {
    entry_id_t entry;
    rsp_op_e opcode;
    node_id_t src_id;
    resp_err_e resp_err;
    resp_t resp;
    resp_t fwd_state;
  } rsp_event_t;

  typedef struct packed {
    entry_id_t entry;
    dat_op_e opcode;
    node_id_t src_id;
    resp_err_e resp_err;
    resp_t resp;
    resp_t fwd_state;
    beat_id_t data_id;
    be_t be;
  } dat_event_t;

  // snoop filter operations
  typedef enum logic [1:0] {
    SfLookup = 2'd0,
    SfAllocate = 2'd1,
    SfUpdate = 2'd2,
    SfWalk = 2'd3
  } sf_op_e;

  typedef struct packed {
    sf_op_e op;
    entry_id_t entry;
    line_t line;
    logic allocate;
    cluster_id_t requester;
    way_mask_t way_enable;
    way_id_t way;
    logic invalidate;
    dir_state_t state;
  } sf_req_t;

  typedef struct packed {
    entry_id_t entry;
    logic hit;
    way_id_t way;
    dir_state_t state;
    logic alloc_pending;
  } sf_result_t;

  typedef enum logic [1:0] {
    SfDoneUpdate = 2'd0,
    SfDoneAlloc  = 2'd1,
    SfDoneReplay = 2'd2
  } sf_done_e;

  typedef struct packed {
    entry_id_t entry;
    sf_done_e  kind;
    way_id_t   way;
  } sf_done_t;

  typedef struct packed {
    line_t line;
    dir_state_t state;
  } sf_victim_t;


  // snoop jobs and merged results
  typedef struct packed {
    entry_id_t entry;
    snp_op_e opcode;
    cluster_mask_t targets;
    node_id_t fwd_nid;
    txn_id_t fwd_txn_id;
    line_t line;
  } snp_job_t;

  typedef struct packed {
    entry_id_t entry;
    cluster_mask_t kept;
    cluster_mask_t kept_dirty;
    cluster_mask_t kept_unique;
    logic data_valid;
    logic data_partial;
    logic data_dirty;
    logic forwarded;
    logic forward_data;
    resp_t fwd_state;
    resp_err_e resp_err;
  } snp_result_t;

  // memory jobs and events
  typedef enum logic [1:0] {
    MemReadHome = 2'd0,
    MemReadDirect = 2'd1,
    MemReadDirectSep = 2'd2
  } mem_read_kind_e;

  typedef struct packed {
    entry_id_t entry;
    line_t line;
    mem_read_kind_e kind;
    logic ordered;
    node_id_t return_nid;
    txn_id_t return_txn_id;
    resp_t return_resp;
  } mem_read_job_t;

  typedef struct packed {
    entry_id_t entry;
    line_t line;
    logic partial;
  } mem_write_job_t;

  // return record of a home read whose data the memory port sends itself
  typedef struct packed {
    logic to_requester;
    logic notify;
    node_id_t tgt_id;
    txn_id_t txn_id;
    dat_op_e opcode;
    resp_t resp;
  } mem_return_t;

  typedef struct packed {
    entry_id_t entry;
    resp_err_e resp_err;
  } mem_event_t;

  // data buffer transmit jobs
  typedef struct packed {
    entry_id_t entry;
    node_id_t tgt_id;
    txn_id_t txn_id;
    dat_op_e opcode;
    resp_err_e resp_err;
    resp_t resp;
    txn_id_t dbid;
  } dbuf_tx_job_t;

  // data buffer beat access
  typedef struct packed {
    entry_id_t entry;
    beat_id_t  beat;
  } dbuf_beat_t;

  // walker
  typedef struct packed {logic [$clog2(SfSetsFull)-1:0] set;} sf_walk_req_t;

  typedef struct packed {
    line_t line;
    way_id_t way;
    cluster_mask_t targets;
    logic disabled_way;
  } sf_walk_hit_t;

  // error log
  typedef enum logic [3:0] {
    ErrNone = 4'd0,
    ErrWrongSlice = 4'd1,
    ErrOpcode = 4'd2,
    ErrIoAllocating = 4'd3,
    ErrNonMember = 4'd4,
    ErrFreeEntryRsp = 4'd5,
    ErrFreeEntryDat = 4'd6,
    ErrUnexpectedRsp = 4'd7,
    ErrUnexpectedDat = 4'd8,
    ErrMemRead = 4'd9,
    ErrMemWrite = 4'd10,
    ErrSnoopData = 4'd11,
    ErrReqProtocol = 4'd12
  } err_code_e;

  typedef struct packed {
    err_code_e code;
    node_id_t  node;
    txn_id_t   txn_id;
    entry_id_t entry;
  } err_event_t;

  // opcode classes
  function automatic logic is_read(req_op_e op);
    return op inside {ReqReadNoSnp, ReqReadOnce, ReqReadClean, ReqReadShared, ReqReadUnique,
                      ReqReadNotSharedDirty, ReqReadPreferUnique, ReqMakeReadUnique,
                      ReqReadOnceCleanInvalid, ReqReadOnceMakeInvalid};
  endfunction

  function automatic logic is_allocating_read(req_op_e op);
    return op inside {ReqReadClean, ReqReadShared, ReqReadUnique, ReqReadNotSharedDirty,
                      ReqReadPreferUnique, ReqMakeReadUnique};
  endfunction

  function automatic logic is_copy_back(req_op_e op);
    return op inside {ReqWriteBackFull, ReqWriteBackPtl, ReqEvict};
  endfunction

  function automatic logic has_write_data(req_op_e op);
    return op inside {ReqWriteBackFull, ReqWriteBackPtl, ReqWriteUniqueFull, ReqWriteUniquePtl,
                      ReqWriteNoSnpFull, ReqWriteNoSnpPtl};
  endfunction

  function automatic logic is_known_opcode(req_op_e op);
    return op inside {ReqReadNoSnp, ReqReadOnce, ReqReadClean, ReqReadShared, ReqReadUnique,
                      ReqReadNotSharedDirty, ReqReadPreferUnique, ReqMakeReadUnique,
                      ReqReadOnceCleanInvalid, ReqReadOnceMakeInvalid, ReqCleanShared,
                      ReqCleanInvalid, ReqMakeInvalid, ReqEvict, ReqWriteNoSnpPtl,
                      ReqWriteNoSnpFull, ReqWriteUniquePtl, ReqWriteUniqueFull, ReqWriteBackPtl,
                      ReqWriteBackFull};
  endfunction

  function automatic logic is_cluster(node_id_t node);
    return node < node_id_t'(NumClusters);
  endfunction

  // the slice and offset bits are dropped by design
  // verilator lint_off UNUSEDSIGNAL
  function automatic line_t pa_to_line(pa_t addr);
    return addr[PaWidth-1:LineLsb];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
