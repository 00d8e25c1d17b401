#include <string.h>

#include "rhn_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* svBitVecVal words hold bits 32*i+31 down to 32*i, so byte n is bits 8n+7 down to 8n */
static void words_to_bytes(const svBitVecVal *words, uint8_t *bytes, int count) {
  int i;
  for (i = 0; i < count; i++) bytes[i] = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
}

static void bytes_to_words(const uint8_t *bytes, svBitVecVal *words, int count) {
  int i;
  for (i = 0; i < count / 4; i++) words[i] = 0;
  for (i = 0; i < count; i++) words[i / 4] |= (svBitVecVal)bytes[i] << (8 * (i % 4));
}

void rhn_dpi_init(int num_sets, int num_entries, int home_nid, int slice_id, int sub_nid, int seed,
                  int exact_victims, int trace, int axi) {
  rhn_model_cfg_t cfg;
  memset(&cfg, 0, sizeof(cfg));
  cfg.num_sets = num_sets;
  cfg.num_entries = num_entries;
  cfg.home_nid = home_nid;
  cfg.slice_id = slice_id;
  cfg.sub_nid = sub_nid;
  cfg.seed = (uint32_t)seed;
  cfg.exact_victims = exact_victims;
  cfg.trace = trace;
  cfg.axi = axi;
  rhn_model_init(&cfg);
}

void rhn_dpi_reset(void) { rhn_model_reset(); }

void rhn_dpi_tick(long long cycle, int lane1_idle) { rhn_model_tick((uint64_t)cycle, lane1_idle); }

void rhn_dpi_csr(int dct_en, int dmt_en, int way_disable, int quiesce) {
  rhn_model_csr_t csr;
  memset(&csr, 0, sizeof(csr));
  csr.dct_en = (uint32_t)dct_en;
  csr.dmt_en = (uint32_t)dmt_en;
  csr.way_disable = (uint32_t)way_disable;
  csr.quiesce = quiesce;
  rhn_model_csr(&csr);
}

void rhn_dpi_domain_exit(int cluster) { rhn_model_domain_exit(cluster); }

int rhn_dpi_domain_exit_done(int cluster) { return rhn_model_domain_exit_done(cluster); }

void rhn_dpi_domain_join(int cluster) { rhn_model_domain_join(cluster); }

void rhn_dpi_way_disable_done(int ways) { rhn_model_way_disable_done((uint32_t)ways); }

void rhn_dpi_rxreq(int tgt, int src, int txn_id, int opcode, long long addr, int order, int allow_retry,
                   int p_crd_type, int exp_comp_ack) {
  rhn_req_t req;
  req.tgt = tgt;
  req.src = src;
  req.txn_id = txn_id;
  req.opcode = opcode;
  req.addr = (uint64_t)addr;
  req.order = order;
  req.allow_retry = allow_retry;
  req.p_crd_type = p_crd_type;
  req.exp_comp_ack = exp_comp_ack;
  rhn_model_rxreq(&req);
}

void rhn_dpi_rxreq_popped(long long cycle) { rhn_model_rxreq_popped((uint64_t)cycle); }

void rhn_dpi_data_undefined(int entry) { rhn_model_data_undefined(entry); }

/* direction: 0 into the slice, 1 out of the slice */
void rhn_dpi_rsp(int direction, int lane, int tgt, int src, int txn_id, int opcode, int resp_err, int resp,
                 int fwd_state, int dbid, int p_crd_type) {
  rhn_rsp_t rsp;
  rsp.tgt = tgt;
  rsp.src = src;
  rsp.txn_id = txn_id;
  rsp.opcode = opcode;
  rsp.resp_err = resp_err;
  rsp.resp = resp;
  rsp.fwd_state = fwd_state;
  rsp.dbid = dbid;
  rsp.p_crd_type = p_crd_type;
  if (direction == 0) rhn_model_rxrsp(&rsp);
  else rhn_model_txrsp(lane, &rsp);
}

/* direction: 0 into the slice, 1 out of the slice, 2 straight to a requester */
void rhn_dpi_dat(int direction, int tgt, int src, int txn_id, int home_nid, int opcode, int resp_err, int resp,
                 int fwd_state, int dbid, int data_id, int be, const svBitVecVal *data) {
  rhn_dat_t dat;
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
  words_to_bytes(data, dat.data, RHN_BEAT_BYTES);
  if (direction == 0) rhn_model_rxdat(&dat);
  else if (direction == 1) rhn_model_txdat(&dat);
  else rhn_model_direct_dat(&dat);
}

void rhn_dpi_snp(int tgt, int src, int txn_id, int fwd_nid, int fwd_txn_id, int opcode, long long addr) {
  rhn_snp_t snp;
  snp.tgt = tgt;
  snp.src = src;
  snp.txn_id = txn_id;
  snp.fwd_nid = fwd_nid;
  snp.fwd_txn_id = fwd_txn_id;
  snp.opcode = opcode;
  snp.addr = (uint64_t)addr;
  rhn_model_txsnp(&snp);
}

void rhn_dpi_sn_req(int tgt, int src, int txn_id, int opcode, long long addr, int exp_read_receipt, int return_nid,
                    int return_txn_id, int return_dbid, int return_resp) {
  rhn_snreq_t req;
  req.tgt = tgt;
  req.src = src;
  req.txn_id = txn_id;
  req.opcode = opcode;
  req.addr = (uint64_t)addr;
  req.exp_read_receipt = exp_read_receipt;
  req.return_nid = return_nid;
  req.return_txn_id = return_txn_id;
  req.return_dbid = return_dbid;
  req.return_resp = return_resp;
  rhn_model_sn_txreq(&req);
}

void rhn_dpi_sn_rsp(int tgt, int src, int txn_id, int opcode, int resp_err) {
  rhn_snrsp_t rsp;
  rsp.tgt = tgt;
  rsp.src = src;
  rsp.txn_id = txn_id;
  rsp.opcode = opcode;
  rsp.resp_err = resp_err;
  rhn_model_sn_rxrsp(&rsp);
}

/* direction: 0 into the slice, 1 out of the slice */
void rhn_dpi_sn_dat(int direction, int tgt, int src, int txn_id, int opcode, int resp_err, int data_id, int be,
                    const svBitVecVal *data) {
  rhn_sndat_t dat;
  dat.tgt = tgt;
  dat.src = src;
  dat.txn_id = txn_id;
  dat.opcode = opcode;
  dat.resp_err = resp_err;
  dat.data_id = data_id;
  dat.be = (uint32_t)be;
  words_to_bytes(data, dat.data, RHN_BEAT_BYTES);
  if (direction == 0) rhn_model_sn_rxdat(&dat);
  else rhn_model_sn_txdat(&dat);
}

void rhn_dpi_cache_state(int cluster, long long line, int state) {
  rhn_model_cache_state(cluster, (uint64_t)line, state);
}

void rhn_dpi_store(int cluster, long long line, const svBitVecVal *data, long long mask) {
  uint8_t bytes[RHN_LINE_BYTES];
  words_to_bytes(data, bytes, RHN_LINE_BYTES);
  rhn_model_store(cluster, (uint64_t)line, bytes, (uint64_t)mask);
}

void rhn_dpi_initial_line(long long line, svBitVecVal *data) {
  uint8_t bytes[RHN_LINE_BYTES];
  rhn_model_initial_line((uint64_t)line, bytes);
  bytes_to_words(bytes, data, RHN_LINE_BYTES);
}

void rhn_dpi_golden(long long line, svBitVecVal *data) {
  uint8_t bytes[RHN_LINE_BYTES];
  rhn_model_golden((uint64_t)line, bytes);
  bytes_to_words(bytes, data, RHN_LINE_BYTES);
}

int rhn_dpi_final_check(void) { return rhn_model_final_check(); }

int rhn_dpi_errors(void) { return rhn_model_errors(); }

int rhn_dpi_live(void) { return rhn_model_live(); }

int rhn_dpi_memory_pending(void) { return rhn_model_memory_pending(); }

void rhn_dpi_stats(void) { rhn_model_stats(); }

int rhn_dpi_dir_holders(long long line) { return rhn_model_dir_holders((uint64_t)line); }

int rhn_dpi_path_count(int path) { return (int)rhn_model_path_count(path); }

int rhn_dpi_entry_reuse(int same_requester) { return (int)rhn_model_entry_reuse(same_requester); }

int rhn_dpi_early_retired(void) { return (int)rhn_model_early_retired(); }

int rhn_dpi_mem_errors(void) { return rhn_model_mem_errors(); }

int rhn_dpi_mem_error(int index, int *code, int *node, int *txn_id, int *entry, long long *cycle) {
  rhn_log_t e;
  if (!rhn_model_mem_error(index, &e)) return 0;
  *code = e.code;
  *node = e.node;
  *txn_id = e.txn_id;
  *entry = e.entry;
  *cycle = (long long)e.cycle;
  return 1;
}

void rhn_dpi_mem_errors_clear(void) { rhn_model_mem_errors_clear(); }

int rhn_dpi_read_slot_return(int slot, int *src, int *txn_id) { return rhn_model_read_slot_return(slot, src, txn_id); }

#ifdef __cplusplus
}
#endif
