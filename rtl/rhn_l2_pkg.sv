package rhn_l2_pkg;

  import rhn_pkg::*;

  // array geometry, full size
  localparam int unsigned L2NumSets = 1024;
  localparam int unsigned L2SetIdWidth = 10;
  localparam int unsigned L2NumWays = 8;
  localparam int unsigned L2WayIdWidth = 3;
  localparam int unsigned L2TagWidth = LineAddrWidth - L2SetIdWidth;
  localparam int unsigned L2TagBanks = 4;
  localparam int unsigned L2TagBankIdWidth = 2;
  localparam int unsigned L2LineBytes = 64;
  localparam int unsigned L2LineDataWidth = 8 * L2LineBytes;

  // home slices, chosen by PA[8:6]
  localparam int unsigned L2NumHomes = 8;
  localparam int unsigned L2HomeIdWidth = 3;

  // cluster port
  localparam int unsigned L2NumSlots = 64;
  localparam int unsigned L2SlotIdWidth = 6;

  // fabric transactions
  localparam int unsigned L2NumMshrs = 32;
  localparam int unsigned L2MshrIdWidth = 5;
  localparam int unsigned L2NumWbEntries = 32;
  localparam int unsigned L2WbIdWidth = 5;
  localparam int unsigned L2WbTxnIdBase = 64;
  localparam int unsigned L2GrantCountWidth = 7;

  // link credits and snoop slots
  localparam int unsigned L2RxSnpCredits = 8;
  localparam int unsigned L2RxRspCredits = 8;
  localparam int unsigned L2RxDatCredits = 8;
  localparam int unsigned L2TxMaxCredits = 15;
  localparam int unsigned L2NumSnoopSlots = 8;
  localparam int unsigned L2SnoopSlotIdWidth = 3;

  // registers
  localparam int unsigned L2ApbAddrWidth = 12;
  localparam int unsigned L2ApbDataWidth = 32;
  localparam logic [3:0] L2VersionMajor = 4'd1;
  localparam logic [3:0] L2VersionMinor = 4'd0;

  typedef logic [L2SetIdWidth-1:0] l2_set_t;
  typedef logic [L2WayIdWidth-1:0] l2_way_t;
  typedef logic [L2NumWays-1:0] l2_way_mask_t;
  typedef logic [L2TagWidth-1:0] l2_tag_t;
  typedef logic [L2HomeIdWidth-1:0] l2_home_t;
  typedef logic [L2SlotIdWidth-1:0] l2_slot_t;
  typedef logic [L2NumSlots-1:0] l2_slot_mask_t;
  typedef logic [L2MshrIdWidth-1:0] l2_mshr_id_t;
  typedef logic [L2NumMshrs-1:0] l2_mshr_mask_t;

  // registered copies of an inbound flit's MSHR select, one per group of entry fields
  localparam int unsigned L2RxSelectCopies = 3;
  localparam int unsigned L2RxSelectControl = 0;
  localparam int unsigned L2RxSelectLineLow = 1;
  localparam int unsigned L2RxSelectLineHigh = 2;
  typedef l2_mshr_mask_t [L2RxSelectCopies-1:0] l2_mshr_select_t;
  typedef logic [L2WbIdWidth-1:0] l2_wb_id_t;
  typedef logic [L2NumWbEntries-1:0] l2_wb_mask_t;
  typedef logic [L2SnoopSlotIdWidth-1:0] l2_snoop_slot_t;
  typedef logic [L2GrantCountWidth-1:0] l2_grant_count_t;
  typedef logic [L2LineDataWidth-1:0] l2_line_data_t;
  typedef logic [L2LineBytes-1:0] l2_line_be_t;

  // node ID of the home of each PA[8:6] value
  typedef logic [L2NumHomes-1:0][NodeIdWidth-1:0] l2_home_table_t;

  localparam l2_home_table_t L2DefaultHomeNodeIds = {
    7'd39, 7'd38, 7'd37, 7'd36, 7'd35, 7'd34, 7'd33, 7'd32
  };

  // cluster port
  typedef enum logic [1:0] {
    L2OpLoad = 2'd0,
    L2OpStore = 2'd1,
    L2OpCleanShared = 2'd2,
    L2OpCleanInvalid = 2'd3
  } l2_op_e;

  typedef struct packed {
    l2_slot_t id;
    l2_op_e op;
    line_addr_t addr;
    l2_line_be_t be;
    l2_line_data_t data;
  } l2_req_t;

  typedef struct packed {
    l2_slot_t id;
    logic error;
    l2_line_data_t data;
  } l2_rsp_t;

  // line state in the tag array
  typedef enum logic [2:0] {
    L2StateI  = 3'd0,
    L2StateSc = 3'd1,
    L2StateUc = 3'd2,
    L2StateUd = 3'd3,
    L2StateSd = 3'd4,
    L2StateR  = 3'd5
  } l2_state_e;

  typedef struct packed {
    l2_tag_t   tag;
    l2_state_e state;
  } l2_tag_entry_t;

  // MSHR and writeback-buffer entries
  typedef enum logic [2:0] {
    L2MshrFree = 3'd0,
    L2MshrQueued = 3'd1,
    L2MshrSent = 3'd2,
    L2MshrRefused = 3'd3,
    L2MshrComplete = 3'd4,
    L2MshrAck = 3'd5
  } l2_mshr_state_e;

  typedef enum logic [2:0] {
    L2WbFree = 3'd0,
    L2WbQueued = 3'd1,
    L2WbSent = 3'd2,
    L2WbRefused = 3'd3,
    L2WbData = 3'd4
  } l2_wb_state_e;

  typedef enum logic {
    L2WbEvict = 1'b0,
    L2WbWriteBack = 1'b1
  } l2_wb_kind_e;

  typedef struct packed {
    l2_mshr_state_e state;
    req_op_e opcode;
    line_addr_t line;
    logic way_valid;
    l2_way_t way;
    l2_slot_t slot;
    l2_op_e op;
    logic allow_retry;
    p_crd_type_e p_crd_type;
    logic resp_valid;
    logic [BeatsPerLine-1:0] beats;
    resp_t resp;
    logic error;
    logic unexpected;
    node_id_t ack_tgt;
    txn_id_t dbid;
  } l2_mshr_entry_t;

  typedef struct packed {
    l2_wb_state_e state;
    l2_wb_kind_e kind;
    line_addr_t line;
    logic from_sd;
    logic snooped;
    logic allow_retry;
    p_crd_type_e p_crd_type;
    node_id_t data_tgt;
    txn_id_t dbid;
  } l2_wb_entry_t;

  // a fabric transaction of the cache: an MSHR or a buffer entry
  typedef struct packed {
    logic wb;
    l2_mshr_id_t index;
  } l2_txn_ref_t;

  // rhn_l2_req to rhn_l2_pipe
  typedef struct packed {
    l2_slot_t slot;
    l2_op_e op;
    line_addr_t line;
    logic partial;
  } l2_req_pass_t;

  // rhn_l2_snoop to rhn_l2_pipe
  typedef struct packed {
    l2_snoop_slot_t slot;
    snp_op_e opcode;
    node_id_t src_id;
    txn_id_t txn_id;
    node_id_t fwd_nid;
    txn_id_t fwd_txn_id;
    line_addr_t line;
  } l2_snoop_t;

  // rhn_l2_mshr to rhn_l2_pipe
  typedef struct packed {
    l2_mshr_id_t mshr;
    req_op_e opcode;
    line_addr_t line;
    logic way_valid;
    l2_way_t way;
    l2_slot_t slot;
    l2_op_e op;
    logic partial;
    logic data_valid;
    l2_state_e state;
    logic error;
  } l2_fill_t;

  // rhn_l2_cfg walker to rhn_l2_pipe
  typedef enum logic {
    L2WalkSet  = 1'b0,
    L2WalkLine = 1'b1
  } l2_walk_kind_e;

  typedef struct packed {
    l2_walk_kind_e kind;
    l2_set_t set;
    l2_way_t way;
  } l2_walk_t;

  // rhn_l2_pipe operation, P0 to P5
  typedef enum logic [2:0] {
    L2PassRequest = 3'd0,
    L2PassSnoop = 3'd1,
    L2PassFill = 3'd2,
    L2PassWalkSet = 3'd3,
    L2PassWalkLine = 3'd4
  } l2_pass_kind_e;

  typedef struct packed {
    l2_pass_kind_e kind;
    logic replay;
    line_addr_t line;
    l2_way_t way;
    l2_slot_t slot;
    l2_op_e op;
    logic partial;
    l2_fill_t fill;
    l2_snoop_t snoop;
  } l2_pass_t;

  typedef struct packed {
    logic hit;
    l2_way_t hit_way;
    l2_state_e state;
    l2_way_mask_t valid_ways;
    l2_way_mask_t held_ways;
    logic victim_valid;
    l2_way_t victim_way;
    l2_state_e victim_state;
    line_addr_t victim_line;
    logic mshr_hit;
    l2_mshr_id_t mshr_id;
    logic wb_hit;
    l2_wb_id_t wb_id;
    l2_wb_kind_e wb_kind;
  } l2_lookup_t;

  typedef enum logic [2:0] {
    L2DataNone = 3'd0,
    L2DataRead = 3'd1,
    L2DataWrite = 3'd2,
    L2DataReadMerge = 3'd3,
    L2DataWbRead = 3'd4
  } l2_data_op_e;

  typedef enum logic [1:0] {
    L2SrcStore = 2'd0,
    L2SrcFill = 2'd1,
    L2SrcFillStore = 2'd2
  } l2_data_src_e;

  typedef enum logic [1:0] {
    L2DstNone = 2'd0,
    L2DstResponse = 2'd1,
    L2DstSnoop = 2'd2,
    L2DstWb = 2'd3
  } l2_data_dst_e;

  typedef struct packed {
    logic tag_write;
    l2_way_t way;
    l2_state_e new_state;
    l2_data_op_e data_op;
    l2_data_src_e data_src;
    l2_data_dst_e data_dst;
    logic respond;
    logic error;
  } l2_action_t;

  typedef struct packed {
    logic valid;
    l2_pass_t pass;
    l2_lookup_t lookup;
    l2_action_t action;
  } l2_pipe_op_t;

  // rhn_l2_pipe to rhn_l2_req, decision in P3
  typedef enum logic [2:0] {
    L2OutcomeDone = 3'd0,
    L2OutcomeOwn = 3'd1,
    L2OutcomeParkMshr = 3'd2,
    L2OutcomeParkWb = 3'd3,
    L2OutcomeParkResource = 3'd4,
    L2OutcomeReplay = 3'd5
  } l2_outcome_e;

  typedef struct packed {
    l2_slot_t slot;
    l2_outcome_e outcome;
    logic [L2MshrIdWidth-1:0] index;
  } l2_req_outcome_t;

  // rhn_l2_pipe to rhn_l2_mshr and rhn_l2_wb
  typedef struct packed {
    l2_mshr_id_t mshr;
    req_op_e opcode;
    line_addr_t line;
    logic way_valid;
    l2_way_t way;
    l2_slot_t slot;
    l2_op_e op;
    logic partial;
  } l2_mshr_alloc_t;

  typedef struct packed {
    l2_wb_id_t wb;
    l2_wb_kind_e kind;
    line_addr_t line;
    logic from_sd;
  } l2_wb_alloc_t;

  // rhn_l2_mshr and rhn_l2_wb to rhn_l2_pipe, line compare over P1 and P2
  typedef struct packed {
    logic hit;
    l2_mshr_id_t mshr;
    l2_way_mask_t held_ways;
  } l2_mshr_match_t;

  typedef struct packed {
    logic hit;
    l2_wb_id_t wb;
    l2_wb_kind_e kind;
    logic snooped;
  } l2_wb_match_t;

  // rhn_l2_pipe to rhn_l2_data, issued in P3 for P4
  typedef struct packed {
    l2_data_op_e op;
    l2_set_t set;
    l2_way_t way;
    l2_data_src_e src;
    l2_data_dst_e dst;
    l2_slot_t slot;
    l2_mshr_id_t mshr;
    l2_wb_id_t wb;
    l2_snoop_slot_t snoop_slot;
    logic error;
  } l2_data_cmd_t;

  // rhn_l2_data outputs in P5
  typedef struct packed {
    l2_snoop_slot_t slot;
    l2_line_data_t  data;
  } l2_snoop_data_t;

  typedef struct packed {
    l2_wb_id_t wb;
    l2_line_data_t data;
  } l2_wb_data_t;

  typedef struct packed {
    l2_line_be_t   be;
    l2_line_data_t data;
  } l2_store_data_t;

  // rhn_l2_pipe to rhn_l2_snoop, decision in P3
  typedef enum logic [1:0] {
    L2SnpAnswerResp  = 2'd0,
    L2SnpAnswerData  = 2'd1,
    L2SnpAnswerFwded = 2'd2
  } l2_snoop_answer_e;

  typedef struct packed {
    l2_snoop_slot_t slot;
    l2_snoop_answer_e answer;
    resp_t resp;
    resp_t fwd_state;
    resp_err_e resp_err;
  } l2_snoop_result_t;

  // rhn_l2_mshr to rhn_l2_wb, retry place
  typedef struct packed {
    l2_wb_id_t   wb;
    p_crd_type_e p_crd_type;
  } l2_wb_resend_t;

  // rhn_l2_pipe to rhn_l2_cfg walker
  typedef struct packed {
    l2_walk_kind_e kind;
    l2_set_t set;
    l2_way_mask_t valid_ways;
    logic retry;
  } l2_walk_result_t;

  // rhn_l2_link routing of inbound responses
  typedef enum logic [1:0] {
    L2RouteMshr = 2'd0,
    L2RouteWb = 2'd1,
    L2RouteRetry = 2'd2,
    L2RouteNone = 2'd3
  } l2_route_e;

  // error log
  typedef enum logic [3:0] {
    L2ErrNone = 4'd0,
    L2ErrIdInUse = 4'd1,
    L2ErrCompletion = 4'd2,
    L2ErrCompState = 4'd3,
    L2ErrCopyBack = 4'd4,
    L2ErrTxnIdFree = 4'd5,
    L2ErrUnexpectedRsp = 4'd6,
    L2ErrUnexpectedDat = 4'd7,
    L2ErrSnoopState = 4'd8,
    L2ErrSnoopOpcode = 4'd9
  } l2_err_code_e;

  typedef struct packed {
    l2_err_code_e code;
    node_id_t node;
    txn_id_t txn_id;
    l2_slot_t slot;
    line_addr_t line;
  } l2_err_event_t;

  // rhn_l2_cfg status inputs and controls
  typedef struct packed {
    logic [L2SlotIdWidth:0] slots_live;
    logic [L2MshrIdWidth:0] mshrs_live;
    logic [L2WbIdWidth:0] wb_live;
    logic snoops_idle;
    logic tx_idle;
    logic link_up;
    logic clear_done;
  } l2_status_t;

  typedef struct packed {
    logic hold;
    logic flush_busy;
  } l2_cfg_t;

  // the home is named by PA[8:6], the low bits of the line address
  // verilator lint_off UNUSEDSIGNAL
  function automatic l2_home_t l2_home_of(line_addr_t line);
    return line[L2HomeIdWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic txn_id_t l2_txn_id(l2_txn_ref_t ref_id);
    return ref_id.wb ? txn_id_t'(L2WbTxnIdBase) | txn_id_t'(ref_id.index) : txn_id_t'(ref_id.index);
  endfunction

  // state kept, as the Resp field of a snoop response encodes it
  function automatic cache_state_e l2_resp_state(l2_state_e state);
    unique case (state)
      L2StateSc: return CacheSc;
      L2StateUc, L2StateUd: return CacheUc;
      L2StateSd: return CacheSd;
      default: return CacheI;
    endcase
  endfunction

  function automatic logic l2_is_dirty(l2_state_e state);
    return state inside {L2StateUd, L2StateSd};
  endfunction

  function automatic logic l2_is_valid(l2_state_e state);
    return state inside {L2StateSc, L2StateUc, L2StateUd, L2StateSd};
  endfunction

endpackage
