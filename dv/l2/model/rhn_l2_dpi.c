#include <string.h>

#include "rhn_l2_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* svBitVecVal word i holds bits 32i+31 down to 32i, so byte n is bits 8n+7 down to 8n */
static void words_to_bytes(const svBitVecVal *words, uint8_t *bytes, int count) {
  int i;
  for (i = 0; i < count; i++) bytes[i] = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
}

static void bytes_to_words(const uint8_t *bytes, svBitVecVal *words, int count) {
  int i;
  for (i = 0; i < count / 4; i++) words[i] = 0;
  for (i = 0; i < count; i++) words[i / 4] |= (svBitVecVal)bytes[i] << (8 * (i % 4));
}

/* home_nids holds entry n in bits 7n+6 down to 7n */
void rhn_l2_dpi_init(int num_sets, int cluster_id, long long home_nids, int trace) {
  l2m_cfg_t cfg;
  int i;
  memset(&cfg, 0, sizeof(cfg));
  cfg.num_sets = num_sets;
  cfg.cluster_id = cluster_id;
  for (i = 0; i < L2M_HOMES; i++) cfg.home_nids[i] = (int)(((unsigned long long)home_nids >> (7 * i)) & 0x7f);
  cfg.trace = trace;
  l2m_init(&cfg);
}

void rhn_l2_dpi_reset(void) { l2m_reset(); }

void rhn_l2_dpi_cycle(long long cycle) { l2m_cycle((uint64_t)cycle); }

void rhn_l2_dpi_request(int id, int op, long long line, long long be, const svBitVecVal *data) {
  uint8_t bytes[L2M_LINE_BYTES];
  words_to_bytes(data, bytes, L2M_LINE_BYTES);
  l2m_request(id, op, (uint64_t)line, (uint64_t)be, bytes);
}

void rhn_l2_dpi_response(int id, int error, const svBitVecVal *data) {
  uint8_t bytes[L2M_LINE_BYTES];
  words_to_bytes(data, bytes, L2M_LINE_BYTES);
  l2m_response(id, error, bytes);
}

void rhn_l2_dpi_txreq(int tgt, int src, int txn_id, int opcode, long long line, int order, int allow_retry,
                      int p_crd_type, int exp_comp_ack) {
  l2m_req_t req;
  req.tgt = tgt;
  req.src = src;
  req.txn_id = txn_id;
  req.opcode = opcode;
  req.line = (uint64_t)line;
  req.order = order;
  req.allow_retry = allow_retry;
  req.p_crd_type = p_crd_type;
  req.exp_comp_ack = exp_comp_ack;
  l2m_txreq(&req);
}

/* direction: 0 into the cache, 1 out of the cache */
void rhn_l2_dpi_rsp(int direction, int tgt, int src, int txn_id, int opcode, int resp_err, int resp, int fwd_state,
                    int dbid, int p_crd_type) {
  l2m_rsp_t rsp;
  rsp.tgt = tgt;
  rsp.src = src;
  rsp.txn_id = txn_id;
  rsp.opcode = opcode;
  rsp.resp_err = resp_err;
  rsp.resp = resp;
  rsp.fwd_state = fwd_state;
  rsp.dbid = dbid;
  rsp.p_crd_type = p_crd_type;
  if (direction == 0) l2m_rxrsp(&rsp);
  else l2m_txrsp(&rsp);
}

void rhn_l2_dpi_dat(int direction, int tgt, int src, int txn_id, int home_nid, int opcode, int resp_err, int resp,
                    int fwd_state, int dbid, int data_id, int be, const svBitVecVal *data) {
  l2m_dat_t dat;
  dat.tgt = tgt;
  dat.src = src;
  dat.txn_id = txn_id;
  dat.home_nid = home_nid;
  dat.opcode = opcode;
  dat.resp_err = resp_err;
  dat.resp = resp;
  dat.fwd_state = fwd_state;
  dat.dbid = dbid;
  dat.data_id = data_id;
  dat.be = (uint32_t)be;
  words_to_bytes(data, dat.data, L2M_BEAT_BYTES);
  if (direction == 0) l2m_rxdat(&dat);
  else l2m_txdat(&dat);
}

void rhn_l2_dpi_snp(int tgt, int src, int txn_id, int fwd_nid, int fwd_txn_id, int opcode, long long line) {
  l2m_snp_t snp;
  snp.tgt = tgt;
  snp.src = src;
  snp.txn_id = txn_id;
  snp.fwd_nid = fwd_nid;
  snp.fwd_txn_id = fwd_txn_id;
  snp.opcode = opcode;
  snp.line = (uint64_t)line;
  l2m_rxsnp(&snp);
}

void rhn_l2_dpi_flush_start(void) { l2m_flush_start(); }

void rhn_l2_dpi_flush_done(void) { l2m_flush_done(); }

void rhn_l2_dpi_err_clear(void) { l2m_err_clear(); }

void rhn_l2_dpi_err_log(int *valid, int *overflow, int *code, int *node, int *txn_id, int *id, long long *line,
                        int *count, int *same_cycle) {
  l2m_err_log_t log;
  l2m_err_log(&log);
  *valid = log.valid;
  *overflow = log.overflow;
  *code = log.code;
  *node = log.node;
  *txn_id = log.txn_id;
  *id = log.id;
  *line = (long long)log.line;
  *count = log.count;
  *same_cycle = log.same_cycle;
}

int rhn_l2_dpi_line_state(long long line) { return l2m_line_state((uint64_t)line); }

int rhn_l2_dpi_line_data(long long line, svBitVecVal *data) {
  uint8_t bytes[L2M_LINE_BYTES];
  int valid = l2m_line_data((uint64_t)line, bytes);
  if (!valid) memset(bytes, 0, sizeof(bytes));
  bytes_to_words(bytes, data, L2M_LINE_BYTES);
  return valid;
}

int rhn_l2_dpi_live(void) { return l2m_live(); }

int rhn_l2_dpi_slots_live(void) { return l2m_slots_live(); }

int rhn_l2_dpi_mshrs_live(void) { return l2m_mshrs_live(); }

int rhn_l2_dpi_wb_live(void) { return l2m_wb_live(); }

int rhn_l2_dpi_mshrs_live_opcode(int opcode) { return l2m_mshrs_live_opcode(opcode); }

int rhn_l2_dpi_final_check(void) { return l2m_final_check(); }

int rhn_l2_dpi_errors(void) { return l2m_errors(); }

int rhn_l2_dpi_count(int event) { return (int)l2m_count(event); }

#ifdef __cplusplus
}
#endif
