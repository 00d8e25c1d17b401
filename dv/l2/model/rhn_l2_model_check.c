#include <stdio.h>
#include <string.h>

#include "rhn_l2_model.h"

#define HOME(line) (32 + (int)((line) & 7))

static int failures;
static int next_dbid = 1;
static int next_snoop_txn = 100;

static void expect(int condition, const char *what) {
  if (!condition) {
    failures++;
    printf("FAIL: %s\n", what);
  }
}

static void fill_line(uint8_t *data, int seed) {
  int i;
  for (i = 0; i < L2M_LINE_BYTES; i++) data[i] = (uint8_t)(seed * 7 + i);
}

static void send_req(int txn, int opcode, uint64_t line, int allow_retry, int p_crd_type) {
  l2m_req_t req = {HOME(line), 0, txn, opcode, line, 0, allow_retry, p_crd_type, 0};
  req.exp_comp_ack = opcode == L2M_REQ_READ_SHARED || opcode == L2M_REQ_READ_UNIQUE || opcode == L2M_REQ_MAKE_READ_UNIQUE;
  l2m_txreq(&req);
}

static void rsp_in(int src, int txn, int opcode, int resp_err, int resp, int dbid, int p_crd_type) {
  l2m_rsp_t rsp = {0, src, txn, opcode, resp_err, resp, 0, dbid, p_crd_type};
  l2m_rxrsp(&rsp);
}

static void dat_in(int src, int home, int txn, int opcode, int resp_err, int resp, int dbid, int beat, const uint8_t *line) {
  l2m_dat_t dat;
  memset(&dat, 0, sizeof(dat));
  dat.src = src;
  dat.txn_id = txn;
  dat.home_nid = home;
  dat.opcode = opcode;
  dat.resp_err = resp_err;
  dat.resp = resp;
  dat.dbid = dbid;
  dat.data_id = beat;
  dat.be = 0xffffffffu;
  memcpy(dat.data, line + 32 * beat, 32);
  l2m_rxdat(&dat);
}

static void dat_out(int tgt, int txn, int opcode, int resp, int home, int dbid, int beat, const uint8_t *line) {
  l2m_dat_t dat;
  memset(&dat, 0, sizeof(dat));
  dat.tgt = tgt;
  dat.txn_id = txn;
  dat.opcode = opcode;
  dat.resp = resp;
  dat.home_nid = home;
  dat.dbid = dbid;
  dat.data_id = beat;
  dat.be = 0xffffffffu;
  memcpy(dat.data, line + 32 * beat, 32);
  l2m_txdat(&dat);
}

static void compack(uint64_t line, int dbid) {
  l2m_rsp_t rsp = {HOME(line), 0, dbid, L2M_RSP_COMP_ACK, 0, 0, 0, 0, 0};
  l2m_txrsp(&rsp);
}

/* a miss completed by CompData from the home */
static void miss(int id, int op, uint64_t line, int mshr, int resp, const uint8_t *memory, uint64_t be,
                 const uint8_t *store) {
  int dbid = next_dbid++;
  uint8_t expected[64];
  int i;
  l2m_request(id, op, line, be, store);
  send_req(mshr, op == L2M_LOAD ? L2M_REQ_READ_SHARED : L2M_REQ_READ_UNIQUE, line, 1, 0);
  dat_in(HOME(line), HOME(line), mshr, L2M_DAT_COMP_DATA, 0, resp, dbid, 1, memory);
  dat_in(HOME(line), HOME(line), mshr, L2M_DAT_COMP_DATA, 0, resp, dbid, 0, memory);
  memcpy(expected, memory, 64);
  for (i = 0; i < 64; i++)
    if (op == L2M_STORE && ((be >> i) & 1)) expected[i] = store[i];
  l2m_response(id, 0, expected);
  compack(line, dbid);
}

/* snoop the line and answer as the cache would, returning whether the model accepted it */
static int snoop(uint64_t line, int opcode, int kind, int resp, int fwd_state, int resp_err, const uint8_t *data) {
  int before = l2m_errors(), txn = next_snoop_txn++;
  l2m_snp_t snp = {0, HOME(line), txn, 5, 77, opcode, line};
  l2m_rxsnp(&snp);
  if (kind == 0 || kind == 2) {
    l2m_rsp_t rsp = {HOME(line), 0, txn, kind == 0 ? L2M_RSP_SNP_RESP : L2M_RSP_SNP_RESP_FWDED, resp_err, resp,
                     kind == 2 ? fwd_state : 0, 0, 0};
    l2m_txrsp(&rsp);
  }
  if (kind == 1) {
    dat_out(HOME(line), txn, L2M_DAT_SNP_RESP_DATA, resp, 0, 0, 0, data);
    dat_out(HOME(line), txn, L2M_DAT_SNP_RESP_DATA, resp, 0, 0, 1, data);
  }
  if (kind == 2) {
    dat_out(5, 77, L2M_DAT_COMP_DATA, fwd_state, HOME(line), txn, 0, data);
    dat_out(5, 77, L2M_DAT_COMP_DATA, fwd_state, HOME(line), txn, 1, data);
  }
  return l2m_errors() == before;
}

/* reach a state on a line in I: SC by ReadShared, UD by ReadUnique, UC and SD from UD by a snoop */
static void reach(uint64_t line, int state, uint8_t *data) {
  uint8_t memory[64];
  fill_line(memory, (int)line);
  if (state == L2M_SC) {
    miss(1, L2M_LOAD, line, 3, L2M_RESP_SC, memory, 0, NULL);
    memcpy(data, memory, 64);
    return;
  }
  fill_line(data, (int)line + 100);
  miss(2, L2M_STORE, line, 4, L2M_RESP_UC, memory, ~0ull, data);
  if (state == L2M_UC) snoop(line, L2M_SNP_CLEAN_SHARED, 1, L2M_RESP_UC_PD, 0, 0, data);
  if (state == L2M_SD) snoop(line, L2M_SNP_SHARED_FWD, 2, L2M_RESP_SD, L2M_RESP_SC, 0, data);
}

typedef struct {
  int kind, resp, fwd, next;
} cell_t;

/* snoopee table, states I, SC, UC, UD, SD; kind 0 SnpResp, 1 SnpRespData, 2 forwarded */
static const struct {
  int opcode;
  cell_t cell[5];
} table[] = {
    {L2M_SNP_SHARED, {{0, 0, 0, L2M_I}, {0, 1, 0, L2M_SC}, {0, 1, 0, L2M_SC}, {1, 5, 0, L2M_SC}, {1, 5, 0, L2M_SC}}},
    {L2M_SNP_CLEAN, {{0, 0, 0, L2M_I}, {0, 1, 0, L2M_SC}, {0, 1, 0, L2M_SC}, {1, 5, 0, L2M_SC}, {1, 5, 0, L2M_SC}}},
    {L2M_SNP_NOT_SHARED_DIRTY, {{0, 0, 0, L2M_I}, {0, 1, 0, L2M_SC}, {0, 1, 0, L2M_SC}, {1, 5, 0, L2M_SC}, {1, 5, 0, L2M_SC}}},
    {L2M_SNP_SHARED_FWD, {{0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {2, 1, 1, L2M_SC}, {2, 3, 1, L2M_SD}, {2, 3, 1, L2M_SD}}},
    {L2M_SNP_CLEAN_FWD, {{0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {2, 1, 1, L2M_SC}, {2, 3, 1, L2M_SD}, {2, 3, 1, L2M_SD}}},
    {L2M_SNP_NOT_SHARED_DIRTY_FWD, {{0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {2, 1, 1, L2M_SC}, {2, 3, 1, L2M_SD}, {2, 3, 1, L2M_SD}}},
    {L2M_SNP_UNIQUE, {{0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {1, 4, 0, L2M_I}, {1, 4, 0, L2M_I}}},
    {L2M_SNP_UNIQUE_FWD, {{0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {2, 0, 2, L2M_I}, {2, 0, 6, L2M_I}, {2, 0, 6, L2M_I}}},
    {L2M_SNP_ONCE, {{0, 0, 0, L2M_I}, {0, 1, 0, L2M_SC}, {0, 2, 0, L2M_UC}, {1, 2, 0, L2M_UD}, {1, 3, 0, L2M_SD}}},
    {L2M_SNP_ONCE_FWD, {{0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {2, 2, 0, L2M_UC}, {2, 2, 0, L2M_UD}, {2, 3, 0, L2M_SD}}},
    {L2M_SNP_CLEAN_SHARED, {{0, 0, 0, L2M_I}, {0, 1, 0, L2M_SC}, {0, 2, 0, L2M_UC}, {1, 6, 0, L2M_UC}, {1, 5, 0, L2M_SC}}},
    {L2M_SNP_CLEAN_INVALID, {{0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {1, 4, 0, L2M_I}, {1, 4, 0, L2M_I}}},
    {L2M_SNP_MAKE_INVALID, {{0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}, {0, 0, 0, L2M_I}}},
};

static const int states[5] = {L2M_I, L2M_SC, L2M_UC, L2M_UD, L2M_SD};

static void init(void) {
  l2m_cfg_t cfg;
  int i;
  memset(&cfg, 0, sizeof(cfg));
  cfg.num_sets = 64;
  cfg.cluster_id = 0;
  for (i = 0; i < L2M_HOMES; i++) cfg.home_nids[i] = 32 + i;
  l2m_init(&cfg);
}

static void check_snoop_table(void) {
  unsigned t, s;
  char what[160];
  for (t = 0; t < sizeof(table) / sizeof(table[0]); t++) {
    for (s = 0; s < 5; s++) {
      const cell_t *cell = &table[t].cell[s];
      uint64_t line = 0x1000 + t * 64 * 8 + s * 64;
      uint8_t data[64];
      l2m_err_log_t log;
      memset(data, 0, sizeof(data));
      init();
      if (states[s] != L2M_I) reach(line, states[s], data);
      snprintf(what, sizeof(what), "snoop %#x on state %d", table[t].opcode, states[s]);
      expect(snoop(line, table[t].opcode, cell->kind, cell->resp, cell->fwd, 0, data), what);
      snprintf(what, sizeof(what), "snoop %#x on state %d leaves %d", table[t].opcode, states[s], cell->next);
      expect(l2m_line_state(line) == cell->next, what);
      l2m_err_log(&log);
      snprintf(what, sizeof(what), "snoop %#x on state %d logs", table[t].opcode, states[s]);
      expect(log.valid == (table[t].opcode >= 0x11 && states[s] == L2M_SC) &&
                 (!log.valid || log.code == L2M_ERR_SNOOP_STATE),
             what);
      snprintf(what, sizeof(what), "wrong answer to snoop %#x on state %d is caught", table[t].opcode, states[s]);
      init();
      if (states[s] != L2M_I) reach(line, states[s], data);
      expect(!snoop(line, table[t].opcode, cell->kind == 0 ? 1 : 0, L2M_RESP_I_PD, 0, 0, data), what);
    }
  }
}

static void check_request_table(void) {
  uint8_t memory[64], store[64], expected[64];
  uint64_t line = 0x2000;
  l2m_err_log_t log;
  int i;

  /* load miss, hit, store on SC by MakeReadUnique and Comp */
  init();
  fill_line(memory, 1);
  fill_line(store, 2);
  miss(0, L2M_LOAD, line, 0, L2M_RESP_SC, memory, 0, NULL);
  l2m_request(1, L2M_LOAD, line, 0, NULL);
  l2m_response(1, 0, memory);
  l2m_request(2, L2M_STORE, line, 0xff, store);
  send_req(1, L2M_REQ_MAKE_READ_UNIQUE, line, 1, 0);
  rsp_in(HOME(line), 1, L2M_RSP_COMP, 0, L2M_RESP_UC, 9, 0);
  l2m_response(2, 0, NULL);
  compack(line, 9);
  memcpy(expected, memory, 64);
  memcpy(expected, store, 8);
  l2m_request(3, L2M_LOAD, line, 0, NULL);
  l2m_response(3, 0, expected);
  expect(l2m_line_state(line) == L2M_UD && l2m_errors() == 0, "load, store by MakeReadUnique, load");

  /* a stale load is caught */
  l2m_request(4, L2M_LOAD, line, 0, NULL);
  l2m_response(4, 0, memory);
  expect(l2m_errors() == 1, "stale load caught");

  /* separate response and data in both orders, and data from another cluster */
  init();
  l2m_request(0, L2M_LOAD, line, 0, NULL);
  send_req(0, L2M_REQ_READ_SHARED, line, 1, 0);
  dat_in(40, 0, 0, L2M_DAT_DATA_SEP_RESP, 0, L2M_RESP_SC, 3, 0, memory);
  rsp_in(HOME(line), 0, L2M_RSP_RESP_SEP_DATA, 0, L2M_RESP_SC, 3, 0);
  dat_in(40, 0, 0, L2M_DAT_DATA_SEP_RESP, 0, L2M_RESP_SC, 3, 1, memory);
  l2m_response(0, 0, memory);
  compack(line, 3);
  l2m_request(1, L2M_STORE, line + 8, ~0ull, store);
  send_req(1, L2M_REQ_READ_UNIQUE, line + 8, 1, 0);
  dat_in(7, HOME(line + 8), 1, L2M_DAT_COMP_DATA, 0, L2M_RESP_UD_PD, 4, 1, memory);
  dat_in(7, HOME(line + 8), 1, L2M_DAT_COMP_DATA, 0, L2M_RESP_UD_PD, 4, 0, memory);
  compack(line + 8, 4);
  l2m_response(1, 0, NULL);
  expect(l2m_errors() == 0 && l2m_line_state(line + 8) == L2M_UD, "separate and forwarded completions");

  /* retry, a grant before its RetryAck, and a resend without a grant */
  init();
  l2m_request(0, L2M_LOAD, line, 0, NULL);
  send_req(0, L2M_REQ_READ_SHARED, line, 1, 0);
  rsp_in(HOME(line), 0, L2M_RSP_PCRD_GRANT, 0, 0, 0, 0);
  rsp_in(HOME(line), 0, L2M_RSP_RETRY_ACK, 0, 0, 0, 2);
  send_req(0, L2M_REQ_READ_SHARED, line, 0, 2);
  l2m_request(1, L2M_LOAD, line + 1, 0, NULL);
  send_req(1, L2M_REQ_READ_SHARED, line + 1, 1, 0);
  rsp_in(HOME(line + 1), 1, L2M_RSP_RETRY_ACK, 0, 0, 0, 1);
  expect(l2m_errors() == 0, "grant before RetryAck");
  send_req(1, L2M_REQ_READ_SHARED, line + 1, 0, 1);
  expect(l2m_errors() == 1, "resend without a grant caught");
  rsp_in(HOME(line + 1), 1, L2M_RSP_PCRD_GRANT, 0, 0, 0, 0);
  send_req(1, L2M_REQ_READ_SHARED, line + 1, 0, 1);
  expect(l2m_errors() == 1, "resend after grant");

  /* error completion of a ReadUnique */
  init();
  l2m_request(0, L2M_STORE, line, ~0ull, store);
  send_req(0, L2M_REQ_READ_UNIQUE, line, 1, 0);
  rsp_in(HOME(line), 0, L2M_RSP_COMP, L2M_ERR_NDERR, 0, 6, 0);
  l2m_response(0, 1, NULL);
  compack(line, 6);
  l2m_err_log(&log);
  expect(l2m_errors() == 0 && log.valid && log.code == L2M_ERR_COMPLETION && l2m_line_state(line) == L2M_I,
         "error completion");
  dat_in(HOME(line), HOME(line), 0, L2M_DAT_COMP_DATA, 0, L2M_RESP_SC, 6, 0, memory);
  l2m_err_log(&log);
  expect(log.overflow && log.count == 2, "data for a free MSHR logged");

  /* MakeReadUnique loses its copy to a snoop and completes with data */
  init();
  fill_line(memory, 3);
  miss(0, L2M_LOAD, line, 0, L2M_RESP_SC, memory, 0, NULL);
  l2m_request(1, L2M_STORE, line, 0xf, store);
  send_req(2, L2M_REQ_MAKE_READ_UNIQUE, line, 1, 0);
  expect(snoop(line, L2M_SNP_UNIQUE, 0, L2M_RESP_I, 0, 0, memory), "snoop of a MakeReadUnique line");
  expect(l2m_line_state(line) == L2M_R, "MakeReadUnique way in R");
  fill_line(memory, 4);
  dat_in(HOME(line), HOME(line), 2, L2M_DAT_COMP_DATA, 0, L2M_RESP_UC, 8, 0, memory);
  dat_in(HOME(line), HOME(line), 2, L2M_DAT_COMP_DATA, 0, L2M_RESP_UC, 8, 1, memory);
  l2m_response(1, 0, NULL);
  compack(line, 8);
  memcpy(expected, memory, 64);
  memcpy(expected, store, 4);
  l2m_request(2, L2M_LOAD, line, 0, NULL);
  l2m_response(2, 0, expected);
  expect(l2m_errors() == 0, "MakeReadUnique after a lost copy");

  /* victims: nine misses to one set, a snoop answered from the buffer, WriteBackFull snooped */
  init();
  for (i = 0; i < 8; i++) {
    uint64_t victim_line = 0x3000 + (uint64_t)i * 64;
    fill_line(memory, 10 + i);
    if (i < 4) miss(i, L2M_LOAD, victim_line, i, L2M_RESP_SC, memory, 0, NULL);
    else miss(i, L2M_STORE, victim_line, i, L2M_RESP_UC, memory, ~0ull, store);
  }
  l2m_request(10, L2M_LOAD, 0x3000 + 8 * 64, 0, NULL);
  send_req(10, L2M_REQ_READ_SHARED, 0x3000 + 8 * 64, 1, 0);
  fill_line(memory, 10);
  expect(snoop(0x3000, L2M_SNP_SHARED, 0, L2M_RESP_I, 0, 0, memory), "snoop of a victim answered from the buffer");
  send_req(64, L2M_REQ_EVICT, 0x3000, 1, 0);
  l2m_request(11, L2M_LOAD, 0x3000 + 9 * 64, 0, NULL);
  send_req(65, L2M_REQ_WRITE_BACK_FULL, 0x3000 + 5 * 64, 1, 0);
  send_req(11, L2M_REQ_READ_SHARED, 0x3000 + 9 * 64, 1, 0);
  expect(snoop(0x3000 + 5 * 64, L2M_SNP_SHARED, 1, L2M_RESP_I_PD, 0, 0, store), "snoop of a buffered WriteBackFull");
  expect(snoop(0x3000 + 5 * 64, L2M_SNP_UNIQUE, 0, L2M_RESP_I, 0, 0, store), "second snoop of a buffered WriteBackFull");
  rsp_in(HOME(0x3000), 64, L2M_RSP_COMP, 0, 0, 0, 0);
  rsp_in(HOME(0x3000 + 5 * 64), 65, L2M_RSP_COMP_DBID_RESP, 0, 0, 12, 0);
  dat_out(HOME(0x3000 + 5 * 64), 12, L2M_DAT_COPY_BACK_WR_DATA, L2M_RESP_I, 0, 0, 0, store);
  dat_out(HOME(0x3000 + 5 * 64), 12, L2M_DAT_COPY_BACK_WR_DATA, L2M_RESP_I, 0, 0, 1, store);
  expect(l2m_errors() == 0 && l2m_wb_live() == 0, "victims and buffered WriteBackFull");
  l2m_request(12, L2M_LOAD, 0x3000 + 10 * 64, 0, NULL);
  send_req(12, L2M_REQ_READ_SHARED, 0x3000 + 10 * 64, 1, 0);
  send_req(66, L2M_REQ_EVICT, 0x3000 + 64, 1, 0);
  expect(l2m_errors() == 0, "victim of a miss to a full set");
  init();
  fill_line(memory, 6);
  miss(0, L2M_LOAD, line, 0, L2M_RESP_SC, memory, 0, NULL);
  send_req(64, L2M_REQ_EVICT, line, 1, 0);
  expect(l2m_errors() == 1, "victim taken while the set had an invalid way caught");

  /* CleanShared on UD writes back and then cleans */
  init();
  fill_line(memory, 5);
  miss(0, L2M_STORE, line, 0, L2M_RESP_UC, memory, ~0ull, store);
  l2m_request(1, L2M_CLEAN_SHARED, line, 0, NULL);
  send_req(64, L2M_REQ_WRITE_BACK_FULL, line, 1, 0);
  rsp_in(HOME(line), 64, L2M_RSP_COMP_DBID_RESP, 0, 0, 5, 0);
  dat_out(HOME(line), 5, L2M_DAT_COPY_BACK_WR_DATA, L2M_RESP_UD_PD, 0, 0, 0, store);
  dat_out(HOME(line), 5, L2M_DAT_COPY_BACK_WR_DATA, L2M_RESP_UD_PD, 0, 0, 1, store);
  send_req(0, L2M_REQ_CLEAN_SHARED, line, 1, 0);
  rsp_in(HOME(line), 0, L2M_RSP_COMP, 0, L2M_RESP_SC, 0, 0);
  l2m_response(1, 0, NULL);
  expect(l2m_errors() == 0 && l2m_line_state(line) == L2M_I && l2m_final_check() == 0, "CleanShared on UD");
}

/* a snoop and a waiting hit of its line are performed in either order */
static void check_snoop_order(void) {
  uint8_t memory[64], store[64], merged[64];
  uint64_t line = 0x4000;
  init();
  fill_line(memory, 7);
  fill_line(store, 8);
  miss(0, L2M_STORE, line, 0, L2M_RESP_UC, memory, ~0ull, memory);
  l2m_request(1, L2M_STORE, line, 0xffff, store);
  memcpy(merged, memory, 64);
  memcpy(merged, store, 16);
  expect(snoop(line, L2M_SNP_ONCE, 1, L2M_RESP_UC, 0, 0, merged), "snoop after a waiting store hit");
  l2m_response(1, 0, NULL);
  expect(l2m_errors() == 0, "store answered after the snoop that saw it");

  init();
  miss(0, L2M_STORE, line, 0, L2M_RESP_UC, memory, ~0ull, memory);
  l2m_request(1, L2M_STORE, line, 0xffff, store);
  expect(snoop(line, L2M_SNP_ONCE, 1, L2M_RESP_UC, 0, 0, memory), "snoop ahead of a waiting store hit");
  l2m_response(1, 0, NULL);
  expect(snoop(line, L2M_SNP_ONCE, 1, L2M_RESP_UC, 0, 0, merged), "store seen by a later snoop");

  /* SnpRespFwded ahead of its CompData leaves the order open until the data shows it */
  for (int order = 0; order < 2; order++) {
    int txn = next_snoop_txn++;
    l2m_snp_t snp = {0, HOME(line), txn, 5, 77, L2M_SNP_SHARED_FWD, line};
    l2m_rsp_t rsp = {HOME(line), 0, txn, L2M_RSP_SNP_RESP_FWDED, 0, L2M_RESP_SD, L2M_RESP_SC, 0, 0};
    const uint8_t *forwarded = order ? merged : memory;
    init();
    miss(0, L2M_STORE, line, 0, L2M_RESP_UC, memory, ~0ull, memory);
    l2m_request(1, L2M_STORE, line, 0xffff, store);
    l2m_rxsnp(&snp);
    l2m_txrsp(&rsp);
    dat_out(5, 77, L2M_DAT_COMP_DATA, L2M_RESP_SC, HOME(line), txn, 0, forwarded);
    dat_out(5, 77, L2M_DAT_COMP_DATA, L2M_RESP_SC, HOME(line), txn, 1, forwarded);
    if (order) {
      l2m_response(1, 0, NULL);
    } else {
      send_req(1, L2M_REQ_MAKE_READ_UNIQUE, line, 1, 0);
      rsp_in(HOME(line), 1, L2M_RSP_COMP, 0, L2M_RESP_UC, 30, 0);
      l2m_response(1, 0, NULL);
      compack(line, 30);
    }
    expect(l2m_errors() == 0 && l2m_line_state(line) == (order ? L2M_SD : L2M_UD), "SnpRespFwded ahead of its data");
  }

  init();
  miss(0, L2M_STORE, line, 0, L2M_RESP_UC, memory, ~0ull, memory);
  l2m_request(1, L2M_STORE, line, 0xffff, store);
  fill_line(merged, 9);
  expect(!snoop(line, L2M_SNP_ONCE, 1, L2M_RESP_UC, 0, 0, merged), "snoop data from no order caught");
}

/* buffer crossings, maintenance, flush and logged errors */
static void check_buffer_and_errors(void) {
  uint8_t memory[64], store[64];
  uint64_t line = 0x5000;
  l2m_err_log_t log;

  /* a CleanInvalid whose WriteBackFull is refused, granted and snooped meanwhile */
  init();
  fill_line(memory, 11);
  fill_line(store, 12);
  miss(0, L2M_STORE, line, 0, L2M_RESP_UC, memory, ~0ull, store);
  l2m_request(1, L2M_CLEAN_INVALID, line, 0, NULL);
  expect(snoop(line, L2M_SNP_SHARED, 1, L2M_RESP_I_PD, 0, 0, store), "snoop of a line its CleanInvalid wrote back");
  send_req(70, L2M_REQ_WRITE_BACK_FULL, line, 1, 0);
  rsp_in(HOME(line), 70, L2M_RSP_RETRY_ACK, 0, 0, 0, 1);
  expect(snoop(line, L2M_SNP_UNIQUE, 0, L2M_RESP_I, 0, 0, store), "second snoop of a refused WriteBackFull");
  rsp_in(HOME(line), 0, L2M_RSP_PCRD_GRANT, 0, 0, 0, 1);
  send_req(70, L2M_REQ_WRITE_BACK_FULL, line, 0, 1);
  rsp_in(HOME(line), 70, L2M_RSP_COMP_DBID_RESP, 0, 0, 21, 0);
  dat_out(HOME(line), 21, L2M_DAT_COPY_BACK_WR_DATA, L2M_RESP_I, 0, 0, 0, store);
  dat_out(HOME(line), 21, L2M_DAT_COPY_BACK_WR_DATA, L2M_RESP_I, 0, 0, 1, store);
  send_req(5, L2M_REQ_CLEAN_INVALID, line, 1, 0);
  rsp_in(HOME(line), 5, L2M_RSP_COMP, 0, 0, 0, 0);
  /* the MSHR is free at its Comp, so its TxnID can be sent again before the response leaves */
  l2m_request(2, L2M_LOAD, line + 8, 0, NULL);
  send_req(5, L2M_REQ_READ_SHARED, line + 8, 1, 0);
  l2m_response(1, 0, NULL);
  expect(l2m_errors() == 0 && l2m_line_state(line) == L2M_I, "CleanInvalid after a snooped WriteBackFull");

  /* a request that reuses a live ID, an unknown snoop opcode, a PCrdGrant from an unknown node */
  init();
  l2m_request(3, L2M_LOAD, line, 0, NULL);
  l2m_request(3, L2M_LOAD, line + 1, 0, NULL);
  l2m_err_log(&log);
  expect(log.valid && log.code == L2M_ERR_ID_IN_USE && log.id == 3 && log.line == line + 1, "ID in use logged");
  l2m_err_clear();
  expect(snoop(line + 2, 0x1f, 0, L2M_RESP_I, 0, L2M_ERR_NDERR, memory), "unknown snoop opcode answered");
  l2m_err_log(&log);
  expect(log.valid && log.code == L2M_ERR_SNOOP_OPCODE && !log.overflow, "unknown snoop opcode logged");
  l2m_err_clear();
  rsp_in(3, 0, L2M_RSP_PCRD_GRANT, 0, 0, 0, 0);
  l2m_err_log(&log);
  expect(log.valid && log.code == L2M_ERR_UNEXPECTED_RSP, "grant from an unknown node logged");

  /* a flit with an opcode the cache never accepts, or data for a buffer entry, is logged as unexpected
     whatever its TxnID, and other flits whose TxnID names no live entry as a free TxnID */
  l2m_err_clear();
  dat_in(HOME(line), HOME(line), 150, L2M_DAT_COPY_BACK_WR_DATA, 0, 0, 0, 0, memory);
  l2m_err_log(&log);
  expect(log.valid && log.code == L2M_ERR_UNEXPECTED_DAT && log.id == 0 && log.line == 0 && !log.overflow,
         "RXDAT opcode never accepted, TxnID outside the ranges, logged as unexpected data");
  l2m_err_clear();
  dat_in(HOME(line), HOME(line), 150, L2M_DAT_COMP_DATA, 0, 0, 0, 0, memory);
  l2m_err_log(&log);
  expect(log.valid && log.code == L2M_ERR_TXN_ID_FREE && log.txn_id == 150 && !log.overflow,
         "CompData with a TxnID outside the ranges logged as a free TxnID");
  l2m_err_clear();
  dat_in(HOME(line), HOME(line), L2M_WB_TXN_BASE, L2M_DAT_COMP_DATA, 0, 0, 0, 0, memory);
  l2m_err_log(&log);
  expect(log.valid && log.code == L2M_ERR_UNEXPECTED_DAT && log.id == 0 && log.line == 0 && !log.overflow,
         "CompData with the TxnID of a free buffer entry logged as unexpected data");
  l2m_err_clear();
  rsp_in(HOME(line), 150, L2M_RSP_SNP_RESP, 0, 0, 0, 0);
  l2m_err_log(&log);
  expect(log.valid && log.code == L2M_ERR_UNEXPECTED_RSP && log.id == 0 && log.line == 0 && !log.overflow,
         "RXRSP opcode never accepted, TxnID outside the ranges, logged as unexpected response");

  /* WriteBackFull answered with an error, Evict completed */
  init();
  miss(0, L2M_STORE, line, 0, L2M_RESP_UC, memory, ~0ull, store);
  l2m_request(1, L2M_CLEAN_SHARED, line, 0, NULL);
  send_req(64, L2M_REQ_WRITE_BACK_FULL, line, 1, 0);
  rsp_in(HOME(line), 64, L2M_RSP_COMP, L2M_ERR_NDERR, 0, 0, 0);
  l2m_err_log(&log);
  expect(log.valid && log.code == L2M_ERR_COPY_BACK && l2m_wb_live() == 0, "WriteBackFull error completion");
  send_req(0, L2M_REQ_CLEAN_SHARED, line, 1, 0);
  rsp_in(HOME(line), 0, L2M_RSP_COMP, 0, L2M_RESP_I, 0, 0);
  l2m_response(1, 0, NULL);
  expect(l2m_errors() == 0, "CleanShared after a lost WriteBackFull");

  /* flush: every valid line leaves, and a line left behind is caught */
  init();
  miss(0, L2M_LOAD, line, 0, L2M_RESP_SC, memory, 0, NULL);
  miss(1, L2M_STORE, line + 64, 1, L2M_RESP_UC, memory, ~0ull, store);
  l2m_flush_start();
  send_req(64, L2M_REQ_EVICT, line, 1, 0);
  expect(snoop(line + 64, L2M_SNP_CLEAN_SHARED, 1, L2M_RESP_UC_PD, 0, 0, store), "snoop during a flush");
  send_req(65, L2M_REQ_WRITE_BACK_FULL, line + 64, 1, 0);
  rsp_in(HOME(line), 64, L2M_RSP_COMP, 0, 0, 0, 0);
  rsp_in(HOME(line + 64), 65, L2M_RSP_COMP_DBID_RESP, 0, 0, 3, 0);
  dat_out(HOME(line + 64), 3, L2M_DAT_COPY_BACK_WR_DATA, L2M_RESP_UD_PD, 0, 0, 0, store);
  expect(l2m_errors() == 1, "WriteBackFull of a line a snoop cleaned caught");
  init();
  miss(0, L2M_LOAD, line, 0, L2M_RESP_SC, memory, 0, NULL);
  l2m_flush_start();
  l2m_flush_done();
  expect(l2m_errors() == 1, "flush done with a valid line caught");

  /* the walk must wait for a refused miss */
  init();
  miss(0, L2M_LOAD, line, 0, L2M_RESP_SC, memory, 0, NULL);
  l2m_request(1, L2M_LOAD, line + 64, 0, NULL);
  send_req(1, L2M_REQ_READ_SHARED, line + 64, 1, 0);
  rsp_in(HOME(line), 1, L2M_RSP_RETRY_ACK, 0, 0, 0, 0);
  l2m_flush_start();
  send_req(64, L2M_REQ_EVICT, line, 1, 0);
  expect(l2m_errors() == 1, "walk ahead of a refused miss caught");
}

/* a snoop that arrives now and is answered later, without data (kind 0) or with SnpRespData (kind 1) */
static int snoop_arrive(uint64_t line, int opcode) {
  int txn = next_snoop_txn++;
  l2m_snp_t snp = {0, HOME(line), txn, 5, 77, opcode, line};
  l2m_rxsnp(&snp);
  return txn;
}

static void snoop_answer(uint64_t line, int txn, int kind, int resp, const uint8_t *data) {
  if (kind == 0) {
    l2m_rsp_t rsp = {HOME(line), 0, txn, L2M_RSP_SNP_RESP, 0, resp, 0, 0, 0};
    l2m_txrsp(&rsp);
    return;
  }
  dat_out(HOME(line), txn, L2M_DAT_SNP_RESP_DATA, resp, 0, 0, 0, data);
  dat_out(HOME(line), txn, L2M_DAT_SNP_RESP_DATA, resp, 0, 0, 1, data);
}

/* a dirty line written back for its CleanInvalid, up to its WriteBackFull on TXREQ as buffer entry 0 */
static void buffered_writeback(uint64_t line, uint8_t *store) {
  uint8_t memory[64];
  init();
  fill_line(memory, 21);
  fill_line(store, 22);
  miss(0, L2M_STORE, line, 0, L2M_RESP_UC, memory, ~0ull, store);
  l2m_request(1, L2M_CLEAN_INVALID, line, 0, NULL);
  send_req(64, L2M_REQ_WRITE_BACK_FULL, line, 1, 0);
}

static void finish_clean_invalid(uint64_t line) {
  send_req(5, L2M_REQ_CLEAN_INVALID, line, 1, 0);
  rsp_in(HOME(line), 5, L2M_RSP_COMP, 0, 0, 0, 0);
  l2m_response(1, 0, NULL);
}

static void copy_back(uint64_t line, int dbid, int resp, int beat, const uint8_t *data) {
  dat_out(HOME(line), dbid, L2M_DAT_COPY_BACK_WR_DATA, resp, 0, 0, beat, data);
}

static void check_buffer_crossings(void) {
  uint8_t store[64], other[64];
  uint64_t line = 0x6000;
  int txn, before, i, j;

  /* a snoop that passed while the entry was live, answered after an error Comp freed it */
  buffered_writeback(line, store);
  txn = snoop_arrive(line, L2M_SNP_UNIQUE);
  rsp_in(HOME(line), 64, L2M_RSP_COMP, L2M_ERR_NDERR, 0, 0, 0);
  snoop_answer(line, txn, 1, L2M_RESP_I_PD, store);
  finish_clean_invalid(line);
  expect(l2m_errors() == 0 && l2m_final_check() == 0 && l2m_count(L2M_EV_SNOOP_WB_FREED) == 1,
         "snoop answered from a WriteBack entry that an error Comp freed later");
  buffered_writeback(line, store);
  txn = snoop_arrive(line, L2M_SNP_UNIQUE);
  rsp_in(HOME(line), 64, L2M_RSP_COMP, L2M_ERR_NDERR, 0, 0, 0);
  snoop_answer(line, txn, 0, L2M_RESP_I, store);
  finish_clean_invalid(line);
  expect(l2m_errors() == 0 && l2m_final_check() == 0, "snoop answered from the line in I after an error Comp");
  buffered_writeback(line, store);
  txn = snoop_arrive(line, L2M_SNP_UNIQUE);
  rsp_in(HOME(line), 64, L2M_RSP_COMP, L2M_ERR_NDERR, 0, 0, 0);
  fill_line(other, 23);
  before = l2m_errors();
  snoop_answer(line, txn, 1, L2M_RESP_I_PD, other);
  expect(l2m_errors() > before, "freed entry answered with other data caught");
  buffered_writeback(line, store);
  rsp_in(HOME(line), 64, L2M_RSP_COMP, L2M_ERR_NDERR, 0, 0, 0);
  txn = snoop_arrive(line, L2M_SNP_UNIQUE);
  before = l2m_errors();
  snoop_answer(line, txn, 1, L2M_RESP_I_PD, store);
  expect(l2m_errors() > before, "data from an entry freed before the snoop arrived caught");

  /* snoops between CompDBIDResp and the first CopyBackWrData beat go either side of the release */
  buffered_writeback(line, store);
  rsp_in(HOME(line), 64, L2M_RSP_COMP_DBID_RESP, 0, 0, 9, 0);
  txn = snoop_arrive(line, L2M_SNP_SHARED);
  snoop_answer(line, txn, 0, L2M_RESP_I, store);
  copy_back(line, 9, L2M_RESP_UD_PD, 0, store);
  copy_back(line, 9, L2M_RESP_UD_PD, 1, store);
  finish_clean_invalid(line);
  expect(l2m_errors() == 0 && l2m_final_check() == 0 && l2m_count(L2M_EV_SNOOP_WB_RELEASED) == 1,
         "snoop after the release answered SnpResp_I");
  buffered_writeback(line, store);
  rsp_in(HOME(line), 64, L2M_RSP_COMP_DBID_RESP, 0, 0, 9, 0);
  txn = snoop_arrive(line, L2M_SNP_SHARED);
  snoop_answer(line, txn, 1, L2M_RESP_I_PD, store);
  copy_back(line, 9, L2M_RESP_I, 0, store);
  copy_back(line, 9, L2M_RESP_I, 1, store);
  finish_clean_invalid(line);
  expect(l2m_errors() == 0 && l2m_final_check() == 0, "snoop ahead of the release answered with data");
  buffered_writeback(line, store);
  rsp_in(HOME(line), 64, L2M_RSP_COMP_DBID_RESP, 0, 0, 9, 0);
  txn = snoop_arrive(line, L2M_SNP_SHARED);
  copy_back(line, 9, L2M_RESP_I, 0, store);
  snoop_answer(line, txn, 1, L2M_RESP_I_PD, store);
  copy_back(line, 9, L2M_RESP_I, 1, store);
  finish_clean_invalid(line);
  expect(l2m_errors() == 0 && l2m_final_check() == 0, "CopyBackWrData Resp I ahead of the snoop data");
  buffered_writeback(line, store);
  rsp_in(HOME(line), 64, L2M_RSP_COMP_DBID_RESP, 0, 0, 9, 0);
  txn = snoop_arrive(line, L2M_SNP_SHARED);
  copy_back(line, 9, L2M_RESP_UD_PD, 0, store);
  before = l2m_errors();
  snoop_answer(line, txn, 1, L2M_RESP_I_PD, store);
  expect(l2m_errors() > before, "data after a release with Resp UD_PD caught");
  buffered_writeback(line, store);
  rsp_in(HOME(line), 64, L2M_RSP_COMP_DBID_RESP, 0, 0, 9, 0);
  before = l2m_errors();
  copy_back(line, 9, L2M_RESP_I, 0, store);
  expect(l2m_errors() > before, "CopyBackWrData Resp I with no snoop caught");
  buffered_writeback(line, store);
  txn = snoop_arrive(line, L2M_SNP_SHARED);
  before = l2m_errors();
  snoop_answer(line, txn, 0, L2M_RESP_I, store);
  expect(l2m_errors() > before, "SnpResp_I before CompDBIDResp caught");

  /* a released entry passes nothing on to the next WriteBack in the same buffer entry */
  buffered_writeback(line, store);
  rsp_in(HOME(line), 64, L2M_RSP_COMP_DBID_RESP, 0, 0, 9, 0);
  copy_back(line, 9, L2M_RESP_UD_PD, 0, store);
  copy_back(line, 9, L2M_RESP_UD_PD, 1, store);
  finish_clean_invalid(line);
  miss(2, L2M_STORE, line, 0, L2M_RESP_UC, other, ~0ull, store);
  l2m_request(3, L2M_CLEAN_INVALID, line, 0, NULL);
  send_req(64, L2M_REQ_WRITE_BACK_FULL, line, 1, 0);
  expect(snoop(line, L2M_SNP_SHARED, 1, L2M_RESP_I_PD, 0, 0, store) && l2m_errors() == 0,
         "snoop of a new WriteBack in a buffer entry that was released before");

  /* two victims of a full set leave before the ReadShared of either miss */
  init();
  for (i = 0; i < L2M_WAYS; i++) {
    fill_line(other, i);
    miss(i, L2M_LOAD, (uint64_t)(i + 1) * 64, i, L2M_RESP_SC, other, 0, NULL);
  }
  l2m_request(20, L2M_LOAD, 9 * 64, 0, NULL);
  l2m_request(21, L2M_LOAD, 10 * 64, 0, NULL);
  send_req(64, L2M_REQ_EVICT, 64, 1, 0);
  send_req(65, L2M_REQ_EVICT, 2 * 64, 1, 0);
  send_req(8, L2M_REQ_READ_SHARED, 9 * 64, 1, 0);
  send_req(9, L2M_REQ_READ_SHARED, 10 * 64, 1, 0);
  expect(l2m_errors() == 0, "two victims ahead of their misses");
  init();
  for (i = 0; i < L2M_WAYS; i++) {
    fill_line(other, i);
    miss(i, L2M_LOAD, (uint64_t)(i + 1) * 64, i, L2M_RESP_SC, other, 0, NULL);
  }
  send_req(64, L2M_REQ_EVICT, 64, 1, 0);
  send_req(65, L2M_REQ_EVICT, 2 * 64, 1, 0);
  expect(l2m_errors() > 0, "victims with no miss of their set waiting caught");

  /* a snoop answered after the miss's ReadShared freed the way the miss took, or came after its pass */
  for (j = 0; j < 2; j++) {
    init();
    for (i = 0; i < L2M_WAYS; i++) {
      fill_line(other, i);
      miss(i, L2M_LOAD, (uint64_t)(i + 1) * 64, i, L2M_RESP_SC, other, 0, NULL);
    }
    l2m_request(20, L2M_LOAD, 9 * 64, 0, NULL);
    txn = snoop_arrive(64, L2M_SNP_UNIQUE);
    send_req(8, L2M_REQ_READ_SHARED, 9 * 64, 1, 0);
    snoop_answer(64, txn, 0, L2M_RESP_I, other);
    if (j) {
      send_req(64, L2M_REQ_EVICT, 2 * 64, 1, 0);
      rsp_in(HOME(2 * 64), 64, L2M_RSP_COMP, 0, 0, 0, 0);
    }
    fill_line(other, 30);
    dat_in(HOME(9 * 64), HOME(9 * 64), 8, L2M_DAT_COMP_DATA, 0, L2M_RESP_SC, 40, 0, other);
    dat_in(HOME(9 * 64), HOME(9 * 64), 8, L2M_DAT_COMP_DATA, 0, L2M_RESP_SC, 40, 1, other);
    l2m_response(20, 0, other);
    compack(9 * 64, 40);
    expect(l2m_errors() == 0 && l2m_final_check() == 0,
           j ? "victim after a snoop that freed a way of its set" : "miss that took the way a snoop freed");
  }
}

int main(void) {
  check_snoop_order();
  check_buffer_and_errors();
  check_buffer_crossings();
  check_snoop_table();
  check_request_table();
  printf("%s: %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
