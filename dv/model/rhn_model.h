#ifndef RHN_MODEL_H
#define RHN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define RHN_CLUSTERS 16
#define RHN_IO 4
#define RHN_REQUESTERS (RHN_CLUSTERS + RHN_IO)
#define RHN_LINE_BYTES 64
#define RHN_BEAT_BYTES 32
#define RHN_WAYS 16
#define RHN_BANKS 4

/* cache and response states, as in the Resp field */
enum { RHN_I = 0, RHN_SC = 1, RHN_UC = 2, RHN_SD = 3 };
#define RHN_PD 4
/* cache model states reported by the testbench */
enum { RHN_CACHE_I = 0, RHN_CACHE_SC, RHN_CACHE_UC, RHN_CACHE_SD, RHN_CACHE_UD };

/* requester channel opcodes */
enum {
  RHN_REQ_READ_NO_SNP = 0x04,
  RHN_REQ_READ_ONCE = 0x03,
  RHN_REQ_READ_CLEAN = 0x02,
  RHN_REQ_READ_SHARED = 0x01,
  RHN_REQ_READ_UNIQUE = 0x07,
  RHN_REQ_READ_NOT_SHARED_DIRTY = 0x26,
  RHN_REQ_READ_PREFER_UNIQUE = 0x0c,
  RHN_REQ_MAKE_READ_UNIQUE = 0x0d,
  RHN_REQ_READ_ONCE_CLEAN_INVALID = 0x24,
  RHN_REQ_READ_ONCE_MAKE_INVALID = 0x25,
  RHN_REQ_CLEAN_SHARED = 0x08,
  RHN_REQ_CLEAN_INVALID = 0x09,
  RHN_REQ_MAKE_INVALID = 0x0a,
  RHN_REQ_EVICT = 0x0b,
  RHN_REQ_WRITE_NO_SNP_PTL = 0x1c,
  RHN_REQ_WRITE_NO_SNP_FULL = 0x1d,
  RHN_REQ_WRITE_UNIQUE_PTL = 0x18,
  RHN_REQ_WRITE_UNIQUE_FULL = 0x19,
  RHN_REQ_WRITE_BACK_PTL = 0x1a,
  RHN_REQ_WRITE_BACK_FULL = 0x1b
};

enum {
  RHN_RSP_SNP_RESP = 0x01,
  RHN_RSP_COMP_ACK = 0x02,
  RHN_RSP_RETRY_ACK = 0x03,
  RHN_RSP_COMP = 0x04,
  RHN_RSP_COMP_DBID_RESP = 0x05,
  RHN_RSP_PCRD_GRANT = 0x07,
  RHN_RSP_READ_RECEIPT = 0x08,
  RHN_RSP_SNP_RESP_FWDED = 0x09,
  RHN_RSP_RESP_SEP_DATA = 0x0b
};

enum {
  RHN_SNP_SHARED = 0x01,
  RHN_SNP_CLEAN = 0x02,
  RHN_SNP_ONCE = 0x03,
  RHN_SNP_NOT_SHARED_DIRTY = 0x04,
  RHN_SNP_UNIQUE = 0x07,
  RHN_SNP_CLEAN_SHARED = 0x08,
  RHN_SNP_CLEAN_INVALID = 0x09,
  RHN_SNP_MAKE_INVALID = 0x0a,
  RHN_SNP_SHARED_FWD = 0x11,
  RHN_SNP_CLEAN_FWD = 0x12,
  RHN_SNP_ONCE_FWD = 0x13,
  RHN_SNP_NOT_SHARED_DIRTY_FWD = 0x14,
  RHN_SNP_UNIQUE_FWD = 0x17
};

enum {
  RHN_DAT_SNP_RESP_DATA = 0x1,
  RHN_DAT_COPY_BACK_WR_DATA = 0x2,
  RHN_DAT_NON_COPY_BACK_WR_DATA = 0x3,
  RHN_DAT_COMP_DATA = 0x4,
  RHN_DAT_SNP_RESP_DATA_PTL = 0x5,
  RHN_DAT_SNP_RESP_DATA_FWDED = 0x6,
  RHN_DAT_DATA_SEP_RESP = 0xb
};

enum { RHN_SN_READ_NO_SNP = 0, RHN_SN_READ_NO_SNP_SEP = 1, RHN_SN_WRITE_NO_SNP_FULL = 2, RHN_SN_WRITE_NO_SNP_PTL = 3 };
enum { RHN_SN_RSP_READ_RECEIPT = 0, RHN_SN_RSP_COMP = 1 };
enum { RHN_SN_DAT_COMP_DATA = 0, RHN_SN_DAT_WRITE_DATA = 1 };

enum { RHN_ERR_OK = 0, RHN_ERR_EXOK = 1, RHN_ERR_DERR = 2, RHN_ERR_NDERR = 3 };

/* error log codes of the memory port */
enum { RHN_CODE_MEM_READ = 9, RHN_CODE_MEM_WRITE = 10 };

typedef struct {
  int tgt, src, txn_id, opcode;
  uint64_t addr; /* physical address */
  int order, allow_retry, p_crd_type, exp_comp_ack;
} rhn_req_t;

typedef struct {
  int tgt, src, txn_id, opcode, resp_err, resp, fwd_state, dbid, p_crd_type;
} rhn_rsp_t;

typedef struct {
  int tgt, src, txn_id, fwd_nid, fwd_txn_id, opcode;
  uint64_t addr; /* PA[47:6] */
} rhn_snp_t;

typedef struct {
  int tgt, src, txn_id, home_nid, opcode, resp_err, resp, fwd_state, dbid, data_id;
  uint32_t be;
  uint8_t data[RHN_BEAT_BYTES];
} rhn_dat_t;

typedef struct {
  int tgt, src, txn_id, opcode;
  uint64_t addr; /* PA[47:6] */
  int exp_read_receipt, return_nid, return_txn_id, return_dbid, return_resp;
} rhn_snreq_t;

typedef struct {
  int tgt, src, txn_id, opcode, resp_err;
} rhn_snrsp_t;

typedef struct {
  int tgt, src, txn_id, opcode, resp_err, data_id;
  uint32_t be;
  uint8_t data[RHN_BEAT_BYTES];
} rhn_sndat_t;

/* one error the slice must log, with the cycle its flit reached the port */
typedef struct {
  int code, node, txn_id, entry;
  uint64_t cycle;
} rhn_log_t;

typedef struct {
  int num_sets;
  int num_entries;
  int home_nid;
  int slice_id;
  int sub_nid;
  uint32_t seed;
  int exact_victims; /* a victim that differs from the prediction is an error */
  int trace;
  int axi;           /* rhn_top_axi: no direct memory transfer, RHN_DMT_EN reads 0 */
} rhn_model_cfg_t;

/* RetryAck bound: after the RXREQ credit return of a retried request, at most this many other lane 1
   flits leave before its RetryAck, and while lane 1 holds a credit it leaves within this many cycles */
#define RHN_RETRY_ACK_FLITS 3
#define RHN_RETRY_ACK_CYCLES 4

/* live configuration, as the registers hold it */
typedef struct {
  uint32_t dct_en;      /* per requester */
  uint32_t dmt_en;      /* per requester */
  uint32_t member;      /* per cluster */
  uint32_t way_disable; /* per way */
  int quiesce;
} rhn_model_csr_t;

void rhn_model_init(const rhn_model_cfg_t *cfg);
void rhn_model_reset(void);
void rhn_model_tick(uint64_t cycle, int lane1_credit);
void rhn_model_csr(const rhn_model_csr_t *csr);
void rhn_model_domain_exit(int cluster);
int rhn_model_domain_exit_done(int cluster);
void rhn_model_domain_join(int cluster);
void rhn_model_way_disable_done(uint32_t ways);

/* messages into the slice */
void rhn_model_rxreq(const rhn_req_t *req);
void rhn_model_rxreq_popped(uint64_t cycle);
void rhn_model_rxrsp(const rhn_rsp_t *rsp);
void rhn_model_rxdat(const rhn_dat_t *dat);
void rhn_model_sn_rxrsp(const rhn_snrsp_t *rsp);
void rhn_model_sn_rxdat(const rhn_sndat_t *dat);
/* the entry took data it did not expect, so the line data it sends later is not checked */
void rhn_model_data_undefined(int entry);

/* messages out of the slice */
void rhn_model_txsnp(const rhn_snp_t *snp);
void rhn_model_txrsp(int lane, const rhn_rsp_t *rsp);
void rhn_model_txdat(const rhn_dat_t *dat);
void rhn_model_sn_txreq(const rhn_snreq_t *req);
void rhn_model_sn_txdat(const rhn_sndat_t *dat);

/* data sent to a requester through the fabric by a snoopee or the subordinate */
void rhn_model_direct_dat(const rhn_dat_t *dat);

/* cache models */
void rhn_model_cache_state(int cluster, uint64_t line, int state);
void rhn_model_store(int cluster, uint64_t line, const uint8_t *data, uint64_t mask);
void rhn_model_initial_line(uint64_t line, uint8_t *data);
void rhn_model_golden(uint64_t line, uint8_t *data);

/* end of test */
int rhn_model_final_check(void);
int rhn_model_errors(void);
int rhn_model_live(void);
int rhn_model_memory_pending(void);
void rhn_model_stats(void);
int rhn_model_dir_holders(uint64_t line);
long rhn_model_path_count(int path);
long rhn_model_entry_reuse(int same_requester);
long rhn_model_early_retired(void);
/* requester and TxnID of the home read in an AXI read slot: 1 when the port sends its data to TXDAT, 0 when the
   data goes to the data buffer, -1 when the slot is free */
int rhn_model_read_slot_return(int slot, int *src, int *txn_id);

/* memory port errors since the last clear, oldest first */
int rhn_model_mem_errors(void);
int rhn_model_mem_error(int index, rhn_log_t *out);
void rhn_model_mem_errors_clear(void);

#ifdef __cplusplus
}
#endif

#endif
