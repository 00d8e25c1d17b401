#ifndef RHN_L2_MODEL_H
#define RHN_L2_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define L2M_LINE_BYTES 64
#define L2M_BEAT_BYTES 32
#define L2M_WAYS 8
#define L2M_SLOTS 64
#define L2M_MSHRS 32
#define L2M_WB 32
#define L2M_WB_TXN_BASE 64
#define L2M_HOMES 8
#define L2M_SNOOPS 64

/* cluster port operations */
enum { L2M_LOAD = 0, L2M_STORE = 1, L2M_CLEAN_SHARED = 2, L2M_CLEAN_INVALID = 3 };

/* line states, as the tag array holds them */
enum { L2M_I = 0, L2M_SC = 1, L2M_UC = 2, L2M_UD = 3, L2M_SD = 4, L2M_R = 5 };

/* resp field encodings */
enum {
  L2M_RESP_I = 0,
  L2M_RESP_SC = 1,
  L2M_RESP_UC = 2,
  L2M_RESP_SD = 3,
  L2M_RESP_I_PD = 4,
  L2M_RESP_SC_PD = 5,
  L2M_RESP_UC_PD = 6,
  L2M_RESP_SD_PD = 7
};
#define L2M_RESP_UD L2M_RESP_UC
#define L2M_RESP_UD_PD L2M_RESP_UC_PD

enum { L2M_ERR_OK = 0, L2M_ERR_EXOK = 1, L2M_ERR_DERR = 2, L2M_ERR_NDERR = 3 };

/* opcodes, as in the flit formats */
enum {
  L2M_REQ_READ_SHARED = 0x01,
  L2M_REQ_READ_UNIQUE = 0x07,
  L2M_REQ_MAKE_READ_UNIQUE = 0x0d,
  L2M_REQ_CLEAN_SHARED = 0x08,
  L2M_REQ_CLEAN_INVALID = 0x09,
  L2M_REQ_EVICT = 0x0b,
  L2M_REQ_WRITE_BACK_FULL = 0x1b
};

enum {
  L2M_RSP_SNP_RESP = 0x01,
  L2M_RSP_COMP_ACK = 0x02,
  L2M_RSP_RETRY_ACK = 0x03,
  L2M_RSP_COMP = 0x04,
  L2M_RSP_COMP_DBID_RESP = 0x05,
  L2M_RSP_PCRD_GRANT = 0x07,
  L2M_RSP_READ_RECEIPT = 0x08,
  L2M_RSP_SNP_RESP_FWDED = 0x09,
  L2M_RSP_RESP_SEP_DATA = 0x0b
};

enum {
  L2M_SNP_SHARED = 0x01,
  L2M_SNP_CLEAN = 0x02,
  L2M_SNP_ONCE = 0x03,
  L2M_SNP_NOT_SHARED_DIRTY = 0x04,
  L2M_SNP_UNIQUE = 0x07,
  L2M_SNP_CLEAN_SHARED = 0x08,
  L2M_SNP_CLEAN_INVALID = 0x09,
  L2M_SNP_MAKE_INVALID = 0x0a,
  L2M_SNP_SHARED_FWD = 0x11,
  L2M_SNP_CLEAN_FWD = 0x12,
  L2M_SNP_ONCE_FWD = 0x13,
  L2M_SNP_NOT_SHARED_DIRTY_FWD = 0x14,
  L2M_SNP_UNIQUE_FWD = 0x17
};

enum { L2M_DAT_SNP_RESP_DATA = 0x1, L2M_DAT_COPY_BACK_WR_DATA = 0x2, L2M_DAT_COMP_DATA = 0x4, L2M_DAT_DATA_SEP_RESP = 0xb };

/* error log codes */
enum {
  L2M_ERR_NONE = 0,
  L2M_ERR_ID_IN_USE = 1,
  L2M_ERR_COMPLETION = 2,
  L2M_ERR_COMP_STATE = 3,
  L2M_ERR_COPY_BACK = 4,
  L2M_ERR_TXN_ID_FREE = 5,
  L2M_ERR_UNEXPECTED_RSP = 6,
  L2M_ERR_UNEXPECTED_DAT = 7,
  L2M_ERR_SNOOP_STATE = 8,
  L2M_ERR_SNOOP_OPCODE = 9
};

typedef struct {
  int tgt, src, txn_id, opcode;
  uint64_t line; /* PA[47:6] */
  int order, allow_retry, p_crd_type, exp_comp_ack;
} l2m_req_t;

typedef struct {
  int tgt, src, txn_id, opcode, resp_err, resp, fwd_state, dbid, p_crd_type;
} l2m_rsp_t;

typedef struct {
  int tgt, src, txn_id, fwd_nid, fwd_txn_id, opcode;
  uint64_t line;
} l2m_snp_t;

typedef struct {
  int tgt, src, txn_id, home_nid, opcode, resp_err, resp, fwd_state, dbid, data_id;
  uint32_t be;
  uint8_t data[L2M_BEAT_BYTES];
} l2m_dat_t;

typedef struct {
  int num_sets;
  int cluster_id;
  int home_nids[L2M_HOMES];
  int trace;
} l2m_cfg_t;

typedef struct {
  int valid, overflow, code, node, txn_id, id;
  uint64_t line;
  int count;
  int same_cycle; /* another error came in the cycle of the recorded one, so the record depends on priority */
} l2m_err_log_t;

void l2m_init(const l2m_cfg_t *cfg);
void l2m_reset(void);
void l2m_cycle(uint64_t cycle);

/* cluster port */
void l2m_request(int id, int op, uint64_t line, uint64_t be, const uint8_t *data);
void l2m_response(int id, int error, const uint8_t *data);

/* fabric, as seen at the cache's ports */
void l2m_txreq(const l2m_req_t *req);
void l2m_txrsp(const l2m_rsp_t *rsp);
void l2m_txdat(const l2m_dat_t *dat);
void l2m_rxrsp(const l2m_rsp_t *rsp);
void l2m_rxdat(const l2m_dat_t *dat);
void l2m_rxsnp(const l2m_snp_t *snp);

/* configuration */
void l2m_flush_start(void);
void l2m_flush_done(void);
void l2m_err_clear(void);
void l2m_err_log(l2m_err_log_t *log);

/* queries and end of test */
int l2m_line_state(uint64_t line);
int l2m_line_data(uint64_t line, uint8_t *data);
int l2m_live(void);
int l2m_slots_live(void);
int l2m_mshrs_live(void);
int l2m_wb_live(void);
int l2m_mshrs_live_opcode(int opcode);
int l2m_final_check(void);
int l2m_errors(void);
long l2m_count(int event);

enum { L2M_EV_HIT, L2M_EV_FILL, L2M_EV_ERROR_FILL, L2M_EV_SNOOP, L2M_EV_SNOOP_FWD, L2M_EV_SNOOP_WB, L2M_EV_VICTIM,
       L2M_EV_RETRY, L2M_EV_EARLY_GRANT, L2M_EV_MRU_LOST, L2M_EV_SNOOP_REORDER, L2M_EV_SNOOP_FILL, L2M_EV_SNOOP_FWD_WB,
       L2M_EV_MRU_LOST_UNIQUE, L2M_EV_SET_RESERVED, L2M_EV_MSHRS_FULL, L2M_EV_WB_FULL, L2M_EV_SLOTS_FULL,
       L2M_EV_FLUSH_SNOOP, L2M_EV_WB_RETRIED_WAIT, L2M_EV_CLEAN_SHARED_DIRTY, L2M_EV_FLUSH_DRAIN, L2M_EV_FLUSH_MRU,
       L2M_EV_SNOOP_WB_RETRIED, L2M_EV_COUNT };

#ifdef __cplusplus
}
#endif

#endif
