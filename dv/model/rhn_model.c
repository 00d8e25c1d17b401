#include "rhn_model.h"

#include <inttypes.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <stddef.h>
#include <string.h>

#define MAX_ERRORS_PRINTED 40
#define LINE_HASH_SIZE 65536
#define MAX_SETS 1024
#define ALL_BYTES UINT64_C(0xffffffffffffffff)
#define READ_SLOTS 64
#define ENTRY_HISTORY 8
#define NEVER UINT64_MAX
#define FIRST_SNOOP_CYCLES 5
#define PORT_RETURN_CYCLES 2
#define MEM_LOG_SIZE 16

/* directory state of one cluster */
enum { DIR_I = 0, DIR_SC, DIR_SD, DIR_U };

/* transaction kinds */
enum { K_REQ = 0, K_VICTIM_BI, K_WALK_BI };

/* memory read paths */
enum { MR_NONE = 0, MR_HOME, MR_DIRECT, MR_SEP };

/* snoop response kinds */
enum { SR_NONE = 0, SR_RESP, SR_DATA, SR_PTL, SR_FWDED, SR_DATA_FWDED };

/* lane 0 responses */
enum { W_COMP = 1, W_COMP_DBID = 2, W_RESP_SEP = 4, W_RECEIPT = 8 };

/* what follows the snoops */
enum {
  AFTER_NONE = 0,   /* nothing more, or already planned */
  AFTER_DATA_SNOOP, /* data snoop outcome of h */
  AFTER_FORWARD,    /* forwarding outcome of h */
  AFTER_MRU,        /* Comp_UC */
  AFTER_SEP,        /* RespSepData of S(G) */
  AFTER_WRITE_UNIQUE,
  AFTER_CMO,
  AFTER_BI
};

typedef struct line line_t;
typedef struct txn txn_t;
typedef struct memw memw_t;

struct memw {
  memw_t *next;
  line_t *ln;
  txn_t *owner;
  int txn_serial;
  uint8_t data[RHN_LINE_BYTES];
  uint64_t be;
  int sn_txn_id;
  int entry;
  int beats_seen;
  int full;
};

struct line {
  line_t *hash_next;
  uint64_t la; /* PA[47:6] */
  int set;
  int present;
  int way;
  uint8_t dst[RHN_CLUSTERS];
  uint8_t golden[RHN_LINE_BYTES];
  uint8_t mem[RHN_LINE_BYTES];
  uint8_t cst[RHN_CLUSTERS];
  txn_t *qh, *qt;
  memw_t *wh, *wt;
  int sn_busy;
  int walk_exit_mask_done;
};

struct txn {
  int serial;
  int kind;
  line_t *ln;
  txn_t *lnext;
  txn_t *unext, *uprev; /* not yet activated */
  int in_unactivated;
  int confirmed, activated, started, retired, closed, retried;
  uint64_t t_arrive;

  /* request */
  int src, txn_id, opcode, order, exp_comp_ack, allow_retry, p_crd_type;
  uint64_t pa;
  int dct, dmt, member;
  uint32_t way_enable;
  int error;
  int entry;
  int bi_exit_cluster;
  int bi_way_disable;
  uint16_t bi_targets;
  uint8_t bi_dst[RHN_CLUSTERS];

  int must_retry;
  uint64_t popped_at;
  txn_t *pnext;
  txn_t *wnext; /* RetryAck window still open */
  uint64_t lane1_at_pop;
  int credit_cycles;
  int credit_gap; /* lane 1 lacked a credit in a cycle of the window, so only the flit bound applies */
  int window_closed;
  txn_t *fnext; /* fairness still to be checked */
  int data_undefined;
  int quiesce_seen;

  /* plan, cleared when a premature activation is undone */
  int plan_start;
  int r;
  int g;
  int h;
  uint16_t others;
  uint16_t clean_others;
  int dcase;
  int after;
  int alloc_way;
  int alloc_lazy;
  int bi_clear;
  txn_t *victim_bi;
  int ptr_before;

  /* snoops */
  uint16_t snp_todo;
  uint8_t snp_op[RHN_CLUSTERS];
  int snp_fwd;
  uint16_t snp_wait;
  uint16_t snp_done;
  uint8_t snp_beats[RHN_CLUSTERS];
  uint8_t snp_kind[RHN_CLUSTERS];
  uint8_t snp_resp[RHN_CLUSTERS];
  uint8_t snp_fwd_state[RHN_CLUSTERS];
  uint8_t snp_data[RHN_CLUSTERS][RHN_LINE_BYTES];
  uint64_t snp_be[RHN_CLUSTERS];

  /* memory read */
  int mrd;
  int mrd_ready;
  int mrd_sent;
  int mrd_resp;
  int mrd_beats;
  int mrd_receipt;
  int mrd_merge;
  int mrd_err_beats;
  uint64_t mrd_beat_at[2];
  uint8_t mrd_val[RHN_LINE_BYTES];

  /* lane 0 responses */
  int rsp_want;
  int rsp_ready;
  int rsp_done;
  int rsp_resp;
  int rsp_err;
  int receipt_after_sn; /* ReadReceipt only after the subordinate's */

  /* home data */
  int dat_op;
  int dat_ready;
  int dat_beats;
  uint8_t dat_val[RHN_LINE_BYTES];

  /* data sent straight to the requester */
  int direct_op;   /* expected opcode from the subordinate, 0 for none */
  int direct_beats;
  int fwd_beats;   /* forwarded CompData seen from the holder */
  int fwd_resp;
  int fwd_expected;

  /* write data from the requester */
  int wr_want;
  int wr_beats;
  uint8_t wr_data[RHN_LINE_BYTES];
  uint64_t wr_be;
  int wr_resp;

  int compack_want;
  int compack_done;
  int data_err;
  uint16_t snp_err;
  int writes_unsent;
  int alloc_pending;
  int path; /* for statistics */
  int granted_state;

  /* entry life as seen at the ports, for the reuse checks */
  int read_slot;
  uint64_t entry_seen_at;
  uint64_t retired_at;
  uint64_t closed_at;
};

static rhn_model_cfg_t cfg;
static rhn_model_csr_t csr;
static uint64_t now;
static int errors;
static int serial_next;
static int set_mask;
static line_t *line_hash[LINE_HASH_SIZE];
static line_t *dir_way[MAX_SETS][RHN_WAYS];
static int victim_ptr[RHN_BANKS];
static uint8_t bank_ambiguous[RHN_BANKS];
static txn_t *by_entry[256];
static txn_t *by_requester[RHN_REQUESTERS][256];
static txn_t *unact_head, *unact_tail;
static txn_t *pending_alloc[256];
static int pending_allocs;
static txn_t *pop_head, *pop_tail;
static txn_t *window_head, *window_tail;
static txn_t *fair_head;
static uint64_t lane1_flits;
static uint64_t lane1_flits_seen;
static memw_t *sn_writes[256];
static rhn_sndat_t early_data[256][2];
static int early_beats[256];
static txn_t *sn_reads[256];
static txn_t *read_slots[READ_SLOTS];
static txn_t *entry_history[64][ENTRY_HISTORY];
static int entry_history_next[64];
static long stat_reuse_same, stat_reuse_other, stat_early_retire;
static int owed[RHN_REQUESTERS];
static int grants_unused[RHN_REQUESTERS];
static int fifo[2][RHN_REQUESTERS];
static int fifo_since[2][RHN_REQUESTERS]; /* serial of the first request that each waiter was retried for */
static int fifo_len[2];
static uint32_t exit_pending;
static uint32_t exit_walking;
static uint32_t disable_walking;
static uint64_t last_csr_cycle;
static uint64_t quiesce_cycle;
static long stat_paths[32];
static long stat_ops[64];
static long stat_clean_bytes;
static long stat_retry, stat_grant, stat_victims, stat_walk_bi, stat_fwd_fail, stat_ptl_merge;
static rhn_log_t mem_log[MEM_LOG_SIZE];
static int mem_log_count;

static const char *path_names[32] = {
    "error completion", "home CompData", "direct CompData", "separate home", "separate direct",
    "forward", "forward with data", "forward failed", "forward failed with data",
    "data snoop, memory", "data snoop, data", "data snoop, partial merge", "MakeReadUnique Comp",
    "writeback", "writeback dropped", "evict", "write unique", "write no snoop", "clean shared",
    "clean invalid", "make invalid", "victim BI", "walker BI", "walker BI empty"};
enum {
  P_ERROR, P_HOME, P_DIRECT, P_SEP_HOME, P_SEP_DIRECT, P_FWD, P_FWD_DATA, P_FWD_FAIL, P_FWD_FAIL_DATA,
  P_SNP_MEM, P_SNP_DATA, P_SNP_PTL, P_MRU, P_WB, P_WB_DROP, P_EVICT, P_WU, P_WNS, P_CS, P_CI, P_MI,
  P_VBI, P_WBI, P_WBI_EMPTY
};

static void fail(const char *fmt, ...) {
  va_list ap;
  errors++;
  if (errors > MAX_ERRORS_PRINTED) return;
  fprintf(stdout, "MODEL ERROR @%" PRIu64 ": ", now);
  va_start(ap, fmt);
  vfprintf(stdout, fmt, ap);
  va_end(ap);
  fputc('\n', stdout);
  fflush(stdout);
}

static void trace(const char *fmt, ...) {
  va_list ap;
  if (!cfg.trace) return;
  fprintf(stdout, "model @%" PRIu64 ": ", now);
  va_start(ap, fmt);
  vfprintf(stdout, fmt, ap);
  va_end(ap);
  fputc('\n', stdout);
}

/* helpers */

static uint64_t mix64(uint64_t x) {
  x += UINT64_C(0x9e3779b97f4a7c15);
  x = (x ^ (x >> 30)) * UINT64_C(0xbf58476d1ce4e5b9);
  x = (x ^ (x >> 27)) * UINT64_C(0x94d049bb133111eb);
  return x ^ (x >> 31);
}

void rhn_model_initial_line(uint64_t la, uint8_t *data) {
  int i;
  for (i = 0; i < RHN_LINE_BYTES; i += 8) {
    uint64_t word = mix64(((uint64_t)cfg.seed << 40) ^ (la << 3) ^ (uint64_t)(i >> 3));
    memcpy(&data[i], &word, 8);
  }
}

static uint64_t beat_mask(int beat, uint32_t be) { return (uint64_t)be << (beat * 32); }

static void merge_bytes(uint8_t *dst, const uint8_t *src, uint64_t mask) {
  int i;
  for (i = 0; i < RHN_LINE_BYTES; i++)
    if ((mask >> i) & 1u) dst[i] = src[i];
}

static int first_diff(const uint8_t *a, const uint8_t *b, uint64_t mask) {
  int i;
  for (i = 0; i < RHN_LINE_BYTES; i++)
    if (((mask >> i) & 1u) && a[i] != b[i]) return i;
  return -1;
}

static const char *state_name(int resp) {
  static const char *names[8] = {"I", "SC", "UC", "SD", "I_PD", "SC_PD", "UD_PD", "SD_PD"};
  return names[resp & 7];
}

static int is_cluster(int node) { return node >= 0 && node < RHN_CLUSTERS; }

/* EXOK is taken as OK on every input */
static int is_resp_error(int resp_err) { return resp_err == RHN_ERR_DERR || resp_err == RHN_ERR_NDERR; }

static int memory_nid(void) { return cfg.axi ? 0 : cfg.sub_nid; }

/* each flit with an error is one log event, so a second one sets OVERFLOW */
static void log_mem_error(int code, int node, int txn_id, int entry) {
  if (mem_log_count < MEM_LOG_SIZE) {
    rhn_log_t *e = &mem_log[mem_log_count];
    e->code = code;
    e->node = node;
    e->txn_id = txn_id;
    e->entry = entry;
    e->cycle = now;
  }
  mem_log_count++;
  trace("log code %d node %d txn %d entry %d", code, node, txn_id, entry);
}

static int is_allocating(int op) {
  return op == RHN_REQ_READ_CLEAN || op == RHN_REQ_READ_SHARED || op == RHN_REQ_READ_UNIQUE ||
         op == RHN_REQ_READ_NOT_SHARED_DIRTY || op == RHN_REQ_READ_PREFER_UNIQUE ||
         op == RHN_REQ_MAKE_READ_UNIQUE;
}

static int is_shared_read(int op) {
  return op == RHN_REQ_READ_CLEAN || op == RHN_REQ_READ_SHARED || op == RHN_REQ_READ_NOT_SHARED_DIRTY;
}

static int is_read(int op) {
  return is_allocating(op) || op == RHN_REQ_READ_NO_SNP || op == RHN_REQ_READ_ONCE ||
         op == RHN_REQ_READ_ONCE_CLEAN_INVALID || op == RHN_REQ_READ_ONCE_MAKE_INVALID;
}

static int is_known_op(int op) {
  switch (op) {
    case RHN_REQ_READ_NO_SNP: case RHN_REQ_READ_ONCE: case RHN_REQ_READ_CLEAN:
    case RHN_REQ_READ_SHARED: case RHN_REQ_READ_UNIQUE: case RHN_REQ_READ_NOT_SHARED_DIRTY:
    case RHN_REQ_READ_PREFER_UNIQUE: case RHN_REQ_MAKE_READ_UNIQUE:
    case RHN_REQ_READ_ONCE_CLEAN_INVALID: case RHN_REQ_READ_ONCE_MAKE_INVALID:
    case RHN_REQ_CLEAN_SHARED: case RHN_REQ_CLEAN_INVALID: case RHN_REQ_MAKE_INVALID:
    case RHN_REQ_EVICT: case RHN_REQ_WRITE_NO_SNP_PTL: case RHN_REQ_WRITE_NO_SNP_FULL:
    case RHN_REQ_WRITE_UNIQUE_PTL: case RHN_REQ_WRITE_UNIQUE_FULL: case RHN_REQ_WRITE_BACK_PTL:
    case RHN_REQ_WRITE_BACK_FULL:
      return 1;
    default:
      return 0;
  }
}

static const char *op_name(int op) {
  switch (op) {
    case RHN_REQ_READ_NO_SNP: return "ReadNoSnp";
    case RHN_REQ_READ_ONCE: return "ReadOnce";
    case RHN_REQ_READ_CLEAN: return "ReadClean";
    case RHN_REQ_READ_SHARED: return "ReadShared";
    case RHN_REQ_READ_UNIQUE: return "ReadUnique";
    case RHN_REQ_READ_NOT_SHARED_DIRTY: return "ReadNotSharedDirty";
    case RHN_REQ_READ_PREFER_UNIQUE: return "ReadPreferUnique";
    case RHN_REQ_MAKE_READ_UNIQUE: return "MakeReadUnique";
    case RHN_REQ_READ_ONCE_CLEAN_INVALID: return "ReadOnceCleanInvalid";
    case RHN_REQ_READ_ONCE_MAKE_INVALID: return "ReadOnceMakeInvalid";
    case RHN_REQ_CLEAN_SHARED: return "CleanShared";
    case RHN_REQ_CLEAN_INVALID: return "CleanInvalid";
    case RHN_REQ_MAKE_INVALID: return "MakeInvalid";
    case RHN_REQ_EVICT: return "Evict";
    case RHN_REQ_WRITE_NO_SNP_PTL: return "WriteNoSnpPtl";
    case RHN_REQ_WRITE_NO_SNP_FULL: return "WriteNoSnpFull";
    case RHN_REQ_WRITE_UNIQUE_PTL: return "WriteUniquePtl";
    case RHN_REQ_WRITE_UNIQUE_FULL: return "WriteUniqueFull";
    case RHN_REQ_WRITE_BACK_PTL: return "WriteBackPtl";
    case RHN_REQ_WRITE_BACK_FULL: return "WriteBackFull";
    default: return "unknown";
  }
}

static const char *txn_name(const txn_t *t) {
  static char buffer[4][160];
  static int slot;
  char *out = buffer[slot++ & 3];
  if (t->kind == K_REQ)
    snprintf(out, 160, "#%d %s from %d txn %d line 0x%" PRIx64, t->serial, op_name(t->opcode), t->src,
             t->txn_id, t->ln ? t->ln->la : (uint64_t)0);
  else
    snprintf(out, 160, "#%d %s BI line 0x%" PRIx64, t->serial, t->kind == K_VICTIM_BI ? "victim" : "walker",
             t->ln ? t->ln->la : (uint64_t)0);
  return out;
}

/* lines */

static line_t *line_get(uint64_t la) {
  uint64_t hash = mix64(la) & (LINE_HASH_SIZE - 1);
  line_t *ln;
  for (ln = line_hash[hash]; ln; ln = ln->hash_next)
    if (ln->la == la) return ln;
  ln = (line_t *)calloc(1, sizeof(*ln));
  ln->la = la;
  ln->set = (int)((la >> 3) & (uint64_t)set_mask);
  ln->way = -1;
  rhn_model_initial_line(la, ln->mem);
  memcpy(ln->golden, ln->mem, RHN_LINE_BYTES);
  ln->hash_next = line_hash[hash];
  line_hash[hash] = ln;
  return ln;
}

static int line_live(const line_t *ln) {
  const txn_t *t;
  for (t = ln->qh; t; t = t->lnext)
    if (!t->retired && !t->retried && !t->must_retry) return 1;
  return 0;
}

static int dir_listed(const line_t *ln) {
  int c, mask = 0;
  for (c = 0; c < RHN_CLUSTERS; c++)
    if (ln->dst[c] != DIR_I) mask |= 1 << c;
  return mask;
}

static void dir_remove_line(line_t *ln) {
  if (ln->present && ln->way >= 0 && dir_way[ln->set][ln->way] == ln) dir_way[ln->set][ln->way] = NULL;
  ln->present = 0;
  ln->way = -1;
  memset(ln->dst, DIR_I, sizeof(ln->dst));
}

/* transaction lists */

static void unact_remove(txn_t *t) {
  if (!t->in_unactivated) return;
  if (t->uprev) t->uprev->unext = t->unext; else unact_head = t->unext;
  if (t->unext) t->unext->uprev = t->uprev; else unact_tail = t->uprev;
  t->unext = t->uprev = NULL;
  t->in_unactivated = 0;
}

static void unact_append(txn_t *t) {
  t->uprev = unact_tail;
  t->unext = NULL;
  if (unact_tail) unact_tail->unext = t; else unact_head = t;
  unact_tail = t;
  t->in_unactivated = 1;
}

static void line_append(line_t *ln, txn_t *t) {
  t->ln = ln;
  t->lnext = NULL;
  if (ln->qt) ln->qt->lnext = t; else ln->qh = t;
  ln->qt = t;
}

/* insert ahead of every transaction that has not started */
static void line_insert_bi(line_t *ln, txn_t *t) {
  txn_t **link = &ln->qh;
  txn_t *prev = NULL;
  while (*link && ((*link)->started || (*link)->retired)) {
    prev = *link;
    link = &(*link)->lnext;
  }
  t->ln = ln;
  t->lnext = *link;
  *link = t;
  if (!t->lnext) ln->qt = t;
  (void)prev;
}

static void line_remove(line_t *ln, txn_t *t) {
  txn_t **link = &ln->qh;
  txn_t *prev = NULL;
  while (*link && *link != t) {
    prev = *link;
    link = &(*link)->lnext;
  }
  if (!*link) return;
  *link = t->lnext;
  if (ln->qt == t) ln->qt = prev;
}

static txn_t *line_head(const line_t *ln) {
  txn_t *t;
  for (t = ln->qh; t; t = t->lnext)
    if (!t->retired && !t->retried && !t->must_retry) return t;
  return NULL;
}

static txn_t *txn_new(int kind) {
  txn_t *t = (txn_t *)calloc(1, sizeof(*t));
  t->serial = serial_next++;
  t->kind = kind;
  t->entry = -1;
  t->h = -1;
  t->r = -1;
  t->alloc_way = -1;
  t->bi_exit_cluster = -1;
  t->read_slot = -1;
  t->t_arrive = now;
  return t;
}

static void activate(txn_t *t);
static void advance(txn_t *t);

/* An entry is held from acceptance, two cycles before the RXREQ credit comes back, to retirement. The model
   retires a transaction at the event that completes it, which is never later than the slice does, so two
   transactions whose spans overlap here have shared an entry. */
static uint64_t entry_start(const txn_t *t) {
  if (t->kind == K_REQ && t->popped_at >= 2) return t->popped_at - 2;
  return t->entry_seen_at;
}

static uint64_t entry_end(const txn_t *t) { return t->retired ? t->retired_at : NEVER; }

/* a home read of the axi variant without CompAck may retire once its memory read has been issued, so its entry
   can serve another transaction while its data is still on its way from memory */
static int data_outstanding_at(const txn_t *t, uint64_t cycle) { return !t->closed || cycle < t->closed_at; }

static void check_entry_history(txn_t *t, int entry, const char *what) {
  int i;
  for (i = 0; i < ENTRY_HISTORY; i++) {
    txn_t *other = entry_history[entry][i];
    txn_t *older, *newer;
    uint64_t start, end;
    if (!other || other == t) continue;
    /* without exact victims a BI is told from a request's own snoop by timing alone, so only requests are
       compared */
    if (!cfg.exact_victims && (t->kind != K_REQ || other->kind != K_REQ)) continue;
    start = entry_start(t) > entry_start(other) ? entry_start(t) : entry_start(other);
    end = entry_end(t) < entry_end(other) ? entry_end(t) : entry_end(other);
    if (start < end) {
      fail("%s: %s carries entry %d, which %s held at the same time", txn_name(t), what, entry, txn_name(other));
      continue;
    }
    older = entry_start(t) < entry_start(other) ? t : other;
    newer = older == t ? other : t;
    if (!data_outstanding_at(older, entry_start(newer))) continue;
    if (older->kind == K_REQ && newer->kind == K_REQ && older->src == newer->src) stat_reuse_same++;
    else stat_reuse_other++;
    trace("entry %d reused by %s while the data of %s was outstanding", entry, txn_name(newer), txn_name(older));
  }
  entry_history[entry][entry_history_next[entry]] = t;
  entry_history_next[entry] = (entry_history_next[entry] + 1) % ENTRY_HISTORY;
}

static void learn_entry(txn_t *t, int entry, const char *what) {
  if (entry < 0 || entry >= cfg.num_entries) {
    fail("%s: %s carries entry %d outside the tracker", txn_name(t), what, entry);
    return;
  }
  if (t->entry < 0) {
    if (!t->retired && by_entry[entry] && by_entry[entry] != t)
      fail("%s: %s uses entry %d, still held by %s", txn_name(t), what, entry, txn_name(by_entry[entry]));
    t->entry = entry;
    t->entry_seen_at = now;
    if (!t->retired) by_entry[entry] = t;
    check_entry_history(t, entry, what);
  } else if (t->entry != entry) {
    fail("%s: %s carries entry %d, expected %d", txn_name(t), what, entry, t->entry);
  }
}

static void check_line_head(txn_t *t) {
  txn_t *p;
  if (!t->ln) return;
  for (p = t->ln->qh; p && p != t; p = p->lnext) {
    if (p->retired || p->retried || p->must_retry) continue;
    if (!p->started && !p->activated && p->kind == K_REQ && !p->confirmed) {
      /* a request that only looked accepted, whose RetryAck must still come */
      p->retried = 2;
      unact_remove(p);
      continue;
    }
    fail("%s started while %s on the same line has not retired", txn_name(t), txn_name(p));
    return;
  }
}

static void maybe_start(txn_t *t) {
  if (!t->activated) {
    check_line_head(t);
    activate(t);
  }
  t->started = 1;
  t->confirmed = 1;
}

/* victim choice */

static int next_enabled_way(int from, uint32_t enable) {
  int step;
  for (step = 1; step <= RHN_WAYS; step++) {
    int way = (from + step) & (RHN_WAYS - 1);
    if ((enable >> way) & 1u) return way;
  }
  return -1;
}

static txn_t *make_victim_bi(line_t *victim) {
  txn_t *bi = txn_new(K_VICTIM_BI);
  memcpy(bi->bi_dst, victim->dst, sizeof(bi->bi_dst));
  dir_remove_line(victim);
  bi->confirmed = 1;
  line_insert_bi(victim, bi);
  stat_victims++;
  trace("victim %s", txn_name(bi));
  activate(bi);
  return bi;
}

/* gives the line a way, or returns 0 when every candidate is live and the lookup must replay */
static int allocate_way(txn_t *t) {
  line_t *ln = t->ln;
  int set = ln->set, bank = set & (RHN_BANKS - 1), way, tries;
  uint32_t enable = t->way_enable & 0xffffu;
  if (!cfg.exact_victims) {
    /* ways are not tracked: a victim is taken when its back-invalidation is seen */
    ln->present = 1;
    ln->way = -1;
    t->alloc_lazy = 1;
    return 1;
  }
  for (way = 0; way < RHN_WAYS; way++) {
    if (((enable >> way) & 1u) && !dir_way[set][way]) {
      dir_way[set][way] = ln;
      ln->present = 1;
      ln->way = way;
      t->alloc_way = way;
      return 1;
    }
  }
  t->ptr_before = victim_ptr[bank];
  for (tries = 0; tries < RHN_WAYS; tries++) {
    line_t *victim;
    way = next_enabled_way(victim_ptr[bank], enable);
    if (way < 0) {
      fail("%s: no enabled filter way", txn_name(t));
      return 1;
    }
    victim_ptr[bank] = way;
    victim = dir_way[set][way];
    if (victim && line_live(victim)) continue;
    if (victim) t->victim_bi = make_victim_bi(victim);
    dir_way[set][way] = ln;
    ln->present = 1;
    ln->way = way;
    t->alloc_way = way;
    return 1;
  }
  return 0;
}

/* plans */

static void plan_memory(txn_t *t, int kind, int g) {
  t->mrd = kind;
  t->mrd_resp = g;
  t->mrd_ready = 1;
  memcpy(t->mrd_val, t->ln->mem, RHN_LINE_BYTES);
  if (kind == MR_HOME) {
    t->dat_op = RHN_DAT_COMP_DATA;
    t->path = P_HOME;
  } else if (kind == MR_DIRECT) {
    t->direct_op = RHN_DAT_COMP_DATA;
    t->path = P_DIRECT;
  }
  if (t->order && (t->rsp_want & W_RECEIPT) && kind != MR_HOME) t->receipt_after_sn = 1;
}

/* M(G) */
static void plan_m(txn_t *t, int g) { plan_memory(t, t->dmt ? MR_DIRECT : MR_HOME, g); }

static void add_snoop(txn_t *t, int cluster, int op) {
  t->snp_todo |= (uint16_t)(1u << cluster);
  t->snp_op[cluster] = (uint8_t)op;
}

static int fwd_op_of(int op) {
  switch (op) {
    case RHN_REQ_READ_CLEAN: return RHN_SNP_CLEAN_FWD;
    case RHN_REQ_READ_NOT_SHARED_DIRTY: return RHN_SNP_NOT_SHARED_DIRTY_FWD;
    case RHN_REQ_READ_SHARED: return RHN_SNP_SHARED_FWD;
    case RHN_REQ_READ_ONCE: return RHN_SNP_ONCE_FWD;
    default: return RHN_SNP_UNIQUE_FWD;
  }
}

static int data_op_of(int op) {
  switch (op) {
    case RHN_REQ_READ_CLEAN: return RHN_SNP_CLEAN;
    case RHN_REQ_READ_NOT_SHARED_DIRTY: return RHN_SNP_NOT_SHARED_DIRTY;
    case RHN_REQ_READ_SHARED: return RHN_SNP_SHARED;
    case RHN_REQ_READ_ONCE: return RHN_SNP_ONCE;
    default: return RHN_SNP_UNIQUE;
  }
}

static void classify(txn_t *t) {
  line_t *ln = t->ln;
  int c;
  t->h = -1;
  t->others = 0;
  for (c = 0; c < RHN_CLUSTERS; c++) {
    if (ln->dst[c] == DIR_I || c == t->r) continue;
    t->others |= (uint16_t)(1u << c);
    if (ln->dst[c] == DIR_SD || ln->dst[c] == DIR_U) t->h = c;
  }
  t->clean_others = t->others;
  if (t->h >= 0) t->clean_others &= (uint16_t)~(1u << t->h);
  if (t->h < 0) t->dcase = t->clean_others ? 2 : 1;
  else t->dcase = t->clean_others ? 4 : 3;
}

enum { CASE_A = 1, CASE_B = 2, CASE_C1 = 3, CASE_C2 = 4 };

static void plan_unique_read(txn_t *t, int g) {
  int c;
  switch (t->dcase) {
    case CASE_A:
      plan_m(t, g);
      break;
    case CASE_B:
      for (c = 0; c < RHN_CLUSTERS; c++)
        if ((t->clean_others >> c) & 1u) add_snoop(t, c, RHN_SNP_UNIQUE);
      t->mrd = t->dmt ? MR_SEP : MR_HOME;
      t->mrd_resp = g;
      t->mrd_ready = 1;
      memcpy(t->mrd_val, t->ln->mem, RHN_LINE_BYTES);
      t->rsp_want |= W_RESP_SEP;
      t->rsp_resp = g;
      if (t->mrd == MR_HOME) {
        t->dat_op = RHN_DAT_DATA_SEP_RESP;
        t->path = P_SEP_HOME;
      } else {
        t->direct_op = RHN_DAT_DATA_SEP_RESP;
        t->path = P_SEP_DIRECT;
      }
      t->after = AFTER_SEP;
      if (t->order && (t->rsp_want & W_RECEIPT) && t->mrd != MR_HOME) t->receipt_after_sn = 1;
      break;
    case CASE_C1:
      if (t->dct && t->opcode != RHN_REQ_READ_ONCE_CLEAN_INVALID && t->opcode != RHN_REQ_READ_ONCE_MAKE_INVALID) {
        add_snoop(t, t->h, RHN_SNP_UNIQUE_FWD);
        t->snp_fwd = 1;
        t->after = AFTER_FORWARD;
      } else {
        add_snoop(t, t->h, RHN_SNP_UNIQUE);
        t->after = AFTER_DATA_SNOOP;
      }
      break;
    default:
      for (c = 0; c < RHN_CLUSTERS; c++)
        if ((t->others >> c) & 1u) add_snoop(t, c, RHN_SNP_UNIQUE);
      t->after = AFTER_DATA_SNOOP;
      break;
  }
}

static void plan_request(txn_t *t) {
  line_t *ln = t->ln;
  int op = t->opcode, c;
  t->r = is_cluster(t->src) ? t->src : -1;
  t->compack_want = is_allocating(op) || (is_read(op) && t->exp_comp_ack);
  if (t->order && is_read(op) && !is_allocating(op)) t->rsp_want |= W_RECEIPT;

  /* error completions */
  if (t->error) {
    t->rsp_want = W_COMP | (t->rsp_want & W_RECEIPT);
    t->rsp_ready = t->rsp_want;
    t->rsp_resp = RHN_I;
    t->rsp_err = RHN_ERR_NDERR;
    t->compack_want = t->exp_comp_ack;
    t->path = P_ERROR;
    return;
  }

  /* no directory lookup */
  if (op == RHN_REQ_READ_NO_SNP) {
    t->g = RHN_I;
    plan_m(t, RHN_I);
    return;
  }
  if (op == RHN_REQ_WRITE_NO_SNP_FULL || op == RHN_REQ_WRITE_NO_SNP_PTL) {
    t->rsp_want = W_COMP_DBID;
    t->rsp_ready = W_COMP_DBID;
    t->wr_want = 1;
    t->path = P_WNS;
    return;
  }

  classify(t);

  /* a replayed allocation does not hold up the plan, which stands on the miss */
  if (is_allocating(op) && !ln->present && !allocate_way(t)) {
    t->alloc_pending = 1;
    if (pending_allocs < 256) pending_alloc[pending_allocs++] = t;
  }

  if (is_shared_read(op)) {
    t->g = RHN_SC;
    if (t->dcase <= CASE_B) {
      plan_m(t, RHN_SC);
    } else if (t->dct) {
      add_snoop(t, t->h, fwd_op_of(op));
      t->snp_fwd = 1;
      t->after = AFTER_FORWARD;
    } else {
      add_snoop(t, t->h, data_op_of(op));
      t->after = AFTER_DATA_SNOOP;
    }
    return;
  }

  if (op == RHN_REQ_MAKE_READ_UNIQUE && t->r >= 0 && ln->dst[t->r] != DIR_I) {
    t->g = RHN_UC;
    for (c = 0; c < RHN_CLUSTERS; c++)
      if ((t->others >> c) & 1u) add_snoop(t, c, RHN_SNP_UNIQUE);
    t->rsp_want = W_COMP;
    t->rsp_resp = RHN_UC;
    t->after = AFTER_MRU;
    t->path = P_MRU;
    return;
  }

  if (op == RHN_REQ_READ_UNIQUE || op == RHN_REQ_READ_PREFER_UNIQUE || op == RHN_REQ_MAKE_READ_UNIQUE) {
    t->g = RHN_UC;
    plan_unique_read(t, RHN_UC);
    return;
  }

  if (op == RHN_REQ_READ_ONCE) {
    t->g = RHN_I;
    if (t->dcase <= CASE_B) {
      plan_m(t, RHN_I);
    } else if (t->dct) {
      add_snoop(t, t->h, RHN_SNP_ONCE_FWD);
      t->snp_fwd = 1;
      t->after = AFTER_FORWARD;
    } else {
      add_snoop(t, t->h, RHN_SNP_ONCE);
      t->after = AFTER_DATA_SNOOP;
    }
    return;
  }

  if (op == RHN_REQ_READ_ONCE_CLEAN_INVALID || op == RHN_REQ_READ_ONCE_MAKE_INVALID) {
    t->g = RHN_I;
    plan_unique_read(t, RHN_I);
    return;
  }

  if (op == RHN_REQ_WRITE_BACK_FULL || op == RHN_REQ_WRITE_BACK_PTL) {
    t->rsp_want = W_COMP_DBID;
    t->rsp_ready = W_COMP_DBID;
    t->wr_want = 1;
    t->path = P_WB;
    return;
  }

  if (op == RHN_REQ_EVICT) {
    t->rsp_want = W_COMP;
    t->rsp_ready = W_COMP;
    t->rsp_resp = RHN_I;
    t->path = P_EVICT;
    return;
  }

  if (op == RHN_REQ_WRITE_UNIQUE_FULL || op == RHN_REQ_WRITE_UNIQUE_PTL) {
    for (c = 0; c < RHN_CLUSTERS; c++)
      if ((t->others >> c) & 1u) add_snoop(t, c, RHN_SNP_CLEAN_INVALID);
    t->rsp_want = W_COMP_DBID;
    t->after = AFTER_WRITE_UNIQUE;
    t->path = P_WU;
    return;
  }

  if (op == RHN_REQ_CLEAN_SHARED) {
    static const int resp_of_dir[4] = {RHN_I, RHN_SC, RHN_SD, RHN_UC};
    if (t->h >= 0) add_snoop(t, t->h, RHN_SNP_CLEAN_SHARED);
    t->rsp_want = W_COMP;
    t->rsp_resp = t->r >= 0 ? resp_of_dir[ln->dst[t->r]] : RHN_I;
    t->after = AFTER_CMO;
    t->path = P_CS;
    return;
  }

  if (op == RHN_REQ_CLEAN_INVALID || op == RHN_REQ_MAKE_INVALID) {
    int snp = op == RHN_REQ_CLEAN_INVALID ? RHN_SNP_CLEAN_INVALID : RHN_SNP_MAKE_INVALID;
    for (c = 0; c < RHN_CLUSTERS; c++)
      if ((t->others >> c) & 1u) add_snoop(t, c, snp);
    t->rsp_want = W_COMP;
    t->rsp_resp = RHN_I;
    t->after = AFTER_CMO;
    t->path = op == RHN_REQ_CLEAN_INVALID ? P_CI : P_MI;
    return;
  }

  fail("%s: no plan", txn_name(t));
}

static void plan_bi(txn_t *t) {
  line_t *ln = t->ln;
  int c;
  t->after = AFTER_BI;
  if (t->kind == K_VICTIM_BI) {
    for (c = 0; c < RHN_CLUSTERS; c++)
      if (t->bi_dst[c] != DIR_I) add_snoop(t, c, RHN_SNP_CLEAN_INVALID);
    t->path = P_VBI;
    return;
  }
  if (t->bi_way_disable) {
    if (ln->present) {
      t->bi_clear = 1;
      for (c = 0; c < RHN_CLUSTERS; c++)
        if (ln->dst[c] != DIR_I) add_snoop(t, c, RHN_SNP_CLEAN_INVALID);
    }
  } else {
    for (c = 0; c < RHN_CLUSTERS; c++)
      if (((t->bi_targets >> c) & 1u) && ln->dst[c] != DIR_I) add_snoop(t, c, RHN_SNP_CLEAN_INVALID);
  }
  t->path = t->snp_todo ? P_WBI : P_WBI_EMPTY;
}

static void activate(txn_t *t) {
  if (t->activated || t->retired) return;
  t->activated = 1;
  unact_remove(t);
  if (t->kind == K_REQ) plan_request(t);
  else plan_bi(t);
  if (!t->activated) {
    unact_append(t);
    return;
  }
  t->snp_wait = 0;
  trace("activate %s case %d h %d others %04x snoops %04x mrd %d", txn_name(t), t->dcase, t->h, t->others,
        t->snp_todo, t->mrd);
  advance(t);
}

/* memory writes */

static void push_write(txn_t *t, const uint8_t *data, uint64_t be) {
  line_t *ln = t->ln;
  memw_t *w;
  if (!be) return;
  w = (memw_t *)calloc(1, sizeof(*w));
  w->ln = ln;
  w->owner = t;
  t->writes_unsent++;
  w->txn_serial = t->serial;
  memcpy(w->data, ln->mem, RHN_LINE_BYTES);
  merge_bytes(w->data, data, be);
  w->be = be;
  w->sn_txn_id = -1;
  memcpy(ln->mem, w->data, RHN_LINE_BYTES);
  if (ln->wt) ln->wt->next = w; else ln->wh = w;
  ln->wt = w;
}

/* directory update at the end of a transaction */

static int dir_of_resp(int resp) {
  switch (resp & 3) {
    case RHN_SC: return DIR_SC;
    case RHN_UC: return DIR_U;
    case RHN_SD: return DIR_SD;
    default: return DIR_I;
  }
}

static void check_dir_shape(line_t *ln, const char *who) {
  int c, u = 0, sd = 0, listed = 0;
  for (c = 0; c < RHN_CLUSTERS; c++) {
    if (ln->dst[c] == DIR_U) u++;
    if (ln->dst[c] == DIR_SD) sd++;
    if (ln->dst[c] != DIR_I) listed++;
  }
  if (u > 1 || sd > 1 || (u && listed > 1))
    fail("directory of line 0x%" PRIx64 " after %s is not a legal kind (unique %d, owners %d, listed %d)", ln->la,
         who, u, sd, listed);
}

static void check_coverage(line_t *ln) {
  int c;
  for (c = 0; c < RHN_CLUSTERS; c++) {
    if (ln->cst[c] != RHN_CACHE_I && ln->dst[c] == DIR_I) {
      if (line_live(ln)) continue;
      fail("line 0x%" PRIx64 ": cluster %d holds state %d but the directory does not list it", ln->la, c,
           ln->cst[c]);
    }
  }
}

static void directory_update(txn_t *t) {
  line_t *ln = t->ln;
  int c, op = t->opcode, listed;
  uint8_t next[RHN_CLUSTERS];

  if (t->kind == K_VICTIM_BI) return;
  if (t->kind == K_REQ && (t->error || op == RHN_REQ_READ_NO_SNP || op == RHN_REQ_WRITE_NO_SNP_FULL ||
                           op == RHN_REQ_WRITE_NO_SNP_PTL))
    return;
  memcpy(next, ln->dst, sizeof(next));
  for (c = 0; c < RHN_CLUSTERS; c++)
    if ((t->snp_done >> c) & 1u) next[c] = (uint8_t)dir_of_resp(t->snp_resp[c]);
  if (t->kind == K_REQ && t->r >= 0) {
    if (is_allocating(op)) next[t->r] = (uint8_t)dir_of_resp(t->granted_state);
    else if (op == RHN_REQ_WRITE_BACK_FULL || op == RHN_REQ_WRITE_BACK_PTL || op == RHN_REQ_EVICT ||
             op == RHN_REQ_WRITE_UNIQUE_FULL || op == RHN_REQ_WRITE_UNIQUE_PTL || op == RHN_REQ_CLEAN_INVALID ||
             op == RHN_REQ_MAKE_INVALID)
      next[t->r] = DIR_I;
  }
  if (t->kind == K_WALK_BI && t->bi_clear) memset(next, DIR_I, sizeof(next));
  memcpy(ln->dst, next, sizeof(next));
  listed = dir_listed(ln);
  if (!listed) {
    if (ln->present) dir_remove_line(ln);
  } else if (!ln->present) {
    fail("%s leaves clusters %04x listed on a line that has no filter way", txn_name(t), listed);
  }
  check_dir_shape(ln, txn_name(t));
}

/* retirement */

static void close_if_done(txn_t *t) {
  if (t->closed || !t->retired) return;
  if (t->direct_op && t->direct_beats != 3) return;
  if (t->fwd_expected && t->fwd_beats != 3) return;
  if (t->dat_op && t->dat_beats != 3) return;
  if (t->mrd == MR_HOME && t->mrd_beats != 3) return;
  t->closed = 1;
  t->closed_at = now;
  if (t->kind == K_REQ && t->src >= 0 && t->src < RHN_REQUESTERS && by_requester[t->src][t->txn_id] == t)
    by_requester[t->src][t->txn_id] = NULL;
}

static void retry_allocations(void);

static void retire(txn_t *t) {
  line_t *ln = t->ln;
  txn_t *next;
  if (t->alloc_pending) {
    retry_allocations();
    if (t->alloc_pending) fail("%s retired while every candidate way of its set was live", txn_name(t));
  }
  t->retired = 1;
  t->retired_at = now;
  stat_paths[t->path]++;
  if ((t->mrd == MR_HOME && t->mrd_beats != 3) || (t->direct_op && t->direct_beats != 3)) stat_early_retire++;
  if (t->entry >= 0 && by_entry[t->entry] == t) by_entry[t->entry] = NULL;
  directory_update(t);
  trace("retire %s", txn_name(t));
  if (ln) {
    line_remove(ln, t);
    check_coverage(ln);
    next = line_head(ln);
    if (next && !next->activated && next->confirmed) activate(next);
  }
  close_if_done(t);
}

/* On axi the memory port returns a home read's data to TXDAT itself, so a read that does not wait for CompAck
   is no longer held by its data once the read has been issued. A read that waits for CompAck retires at the
   later of CompAck and its last data beat, and a merge read stays, because its merged line is written back. */
static int read_returns_by_port(const txn_t *t) {
  return cfg.axi && t->mrd == MR_HOME && !t->mrd_merge && t->mrd_sent && !t->compack_want;
}

/* the AXI port sends each beat of a home read that is not merged as it arrives */
static int port_sends_data(const txn_t *t) { return cfg.axi && t->mrd == MR_HOME && !t->mrd_merge && t->dat_op; }

/* data the port sends carries DERR on a beat whose own R beat, or the first R beat of its burst, had an error */
static int expected_data_err(const txn_t *t, int beat) {
  if (port_sends_data(t)) return (t->mrd_err_beats & 1) || ((t->mrd_err_beats >> beat) & 1);
  return t->data_err;
}

static int home_side_done(const txn_t *t) {
  if (!t->activated) return 0;
  if (t->snp_todo || t->snp_wait) return 0;
  if (t->after != AFTER_NONE) return 0;
  if (t->mrd && !t->mrd_sent) return 0;
  if (t->mrd == MR_HOME && t->mrd_beats != 3 && !read_returns_by_port(t)) return 0;
  if ((t->mrd == MR_DIRECT || t->mrd == MR_SEP) && !t->mrd_receipt) return 0;
  if (t->rsp_want & ~t->rsp_done) return 0;
  if (t->dat_op && t->dat_beats != 3 && !read_returns_by_port(t)) return 0;
  if (t->wr_want && t->wr_beats != 3) return 0;
  if (t->compack_want && !t->compack_done) return 0;
  if (t->writes_unsent) return 0;
  return 1;
}

/* the data snoop outcome, once every snoop has been answered */
static void data_snoop_outcome(txn_t *t) {
  int h = t->h;
  int kind = h >= 0 ? t->snp_kind[h] : SR_RESP;
  if (h >= 0 && ((t->snp_err >> h) & 1u) && kind != SR_RESP) t->data_err = 1;
  if (kind == SR_DATA) {
    t->dat_op = RHN_DAT_COMP_DATA;
    t->dat_ready = 1;
    memcpy(t->dat_val, t->snp_data[h], RHN_LINE_BYTES);
    if (t->snp_resp[h] & RHN_PD) push_write(t, t->snp_data[h], ALL_BYTES);
    t->path = P_SNP_DATA;
    if (t->rsp_want & W_RECEIPT) t->rsp_ready |= W_RECEIPT;
  } else if (kind == SR_PTL) {
    t->mrd = MR_HOME;
    t->mrd_ready = 1;
    t->mrd_merge = 1;
    memcpy(t->mrd_val, t->ln->mem, RHN_LINE_BYTES);
    t->dat_op = RHN_DAT_COMP_DATA;
    t->path = P_SNP_PTL;
    stat_ptl_merge++;
    if (t->rsp_want & W_RECEIPT) t->rsp_ready |= W_RECEIPT;
  } else {
    plan_m(t, t->g);
    t->path = P_SNP_MEM;
  }
}

static void forward_outcome(txn_t *t) {
  int h = t->h;
  int kind = t->snp_kind[h];
  int want = t->g;
  if (t->rsp_want & W_RECEIPT) {
    if (kind == SR_FWDED || kind == SR_DATA_FWDED || kind == SR_DATA || kind == SR_PTL) t->rsp_ready |= W_RECEIPT;
  }
  if (kind == SR_FWDED || kind == SR_DATA_FWDED) {
    int fwd = t->snp_fwd_state[h];
    int legal = t->opcode == RHN_REQ_READ_ONCE ? fwd == RHN_I
                : is_shared_read(t->opcode)    ? fwd == RHN_SC
                                               : (fwd == RHN_UC || fwd == (RHN_UC | RHN_PD));
    if (!legal) fail("%s: forwarded state %s is not allowed", txn_name(t), state_name(fwd));
    t->granted_state = fwd;
    t->fwd_expected = 1;
    if (kind == SR_DATA_FWDED) {
      push_write(t, t->snp_data[h], ALL_BYTES);
      t->path = P_FWD_DATA;
    } else {
      t->path = P_FWD;
    }
    (void)want;
    return;
  }
  stat_fwd_fail++;
  if (((t->snp_err >> h) & 1u) && kind != SR_RESP) t->data_err = 1;
  if (kind == SR_DATA) {
    t->dat_op = RHN_DAT_COMP_DATA;
    t->dat_ready = 1;
    memcpy(t->dat_val, t->snp_data[h], RHN_LINE_BYTES);
    push_write(t, t->snp_data[h], ALL_BYTES);
    t->path = P_FWD_FAIL_DATA;
  } else if (kind == SR_PTL) {
    t->mrd = MR_HOME;
    t->mrd_ready = 1;
    t->mrd_merge = 1;
    memcpy(t->mrd_val, t->ln->mem, RHN_LINE_BYTES);
    t->dat_op = RHN_DAT_COMP_DATA;
    t->path = P_FWD_FAIL_DATA;
    stat_ptl_merge++;
  } else {
    plan_m(t, t->g);
    t->path = P_FWD_FAIL;
  }
}

static void after_snoops(txn_t *t) {
  int c;
  uint8_t merged[RHN_LINE_BYTES];
  uint64_t dirty = 0;
  switch (t->after) {
    case AFTER_DATA_SNOOP:
      t->after = AFTER_NONE;
      data_snoop_outcome(t);
      break;
    case AFTER_FORWARD:
      t->after = AFTER_NONE;
      forward_outcome(t);
      break;
    case AFTER_MRU:
      t->after = AFTER_NONE;
      t->rsp_ready |= W_COMP;
      for (c = 0; c < RHN_CLUSTERS; c++)
        if (((t->snp_done >> c) & 1u) && t->snp_kind[c] != SR_RESP && (t->snp_resp[c] & RHN_PD))
          push_write(t, t->snp_data[c], t->snp_be[c]);
      break;
    case AFTER_SEP:
      t->after = AFTER_NONE;
      t->rsp_ready |= W_RESP_SEP;
      break;
    case AFTER_WRITE_UNIQUE:
      t->rsp_ready |= W_COMP_DBID;
      t->wr_want = 1;
      if (t->wr_beats != 3) break;
      t->after = AFTER_NONE;
      memcpy(merged, t->ln->mem, RHN_LINE_BYTES);
      for (c = 0; c < RHN_CLUSTERS; c++)
        if (((t->snp_done >> c) & 1u) && t->snp_kind[c] != SR_RESP && (t->snp_resp[c] & RHN_PD)) {
          merge_bytes(merged, t->snp_data[c], t->snp_be[c]);
          dirty |= t->snp_be[c];
        }
      merge_bytes(merged, t->wr_data, t->wr_be);
      push_write(t, merged, dirty | t->wr_be);
      memcpy(t->ln->golden, t->ln->mem, RHN_LINE_BYTES);
      break;
    case AFTER_CMO:
      t->after = AFTER_NONE;
      t->rsp_ready |= W_COMP;
      /* Comp of CleanShared carries the requester's state after the directory update */
      if (t->opcode == RHN_REQ_CLEAN_SHARED && t->r >= 0) {
        static const int resp_of_dir[4] = {RHN_I, RHN_SC, RHN_SD, RHN_UC};
        t->rsp_resp = resp_of_dir[t->ln->dst[t->r]];
      }
      if (t->opcode != RHN_REQ_MAKE_INVALID) {
        for (c = 0; c < RHN_CLUSTERS; c++)
          if (((t->snp_done >> c) & 1u) && t->snp_kind[c] != SR_RESP && (t->snp_resp[c] & RHN_PD))
            push_write(t, t->snp_data[c], t->snp_be[c]);
      } else {
        memcpy(t->ln->golden, t->ln->mem, RHN_LINE_BYTES);
      }
      break;
    case AFTER_BI:
      t->after = AFTER_NONE;
      for (c = 0; c < RHN_CLUSTERS; c++)
        if (((t->snp_done >> c) & 1u) && t->snp_kind[c] != SR_RESP && (t->snp_resp[c] & RHN_PD))
          push_write(t, t->snp_data[c], t->snp_be[c]);
      break;
    default:
      break;
  }
}

static void take_memory_data(txn_t *t) {
  if (t->mrd == MR_HOME && t->mrd_beats == 3 && t->dat_op && !t->dat_ready) {
    memcpy(t->dat_val, t->mrd_val, RHN_LINE_BYTES);
    if (t->mrd_merge) {
      merge_bytes(t->dat_val, t->snp_data[t->h], t->snp_be[t->h]);
      push_write(t, t->dat_val, ALL_BYTES);
    }
    t->dat_ready = 1;
  }
}

static void advance(txn_t *t) {
  if (!t->activated || t->retired) return;
  if (!t->snp_todo && !t->snp_wait && t->after != AFTER_NONE) after_snoops(t);
  take_memory_data(t);
  if ((t->mrd == MR_DIRECT || t->mrd == MR_SEP) && t->receipt_after_sn && t->mrd_receipt) t->rsp_ready |= W_RECEIPT;
  if (t->kind == K_REQ && is_allocating(t->opcode) && !t->error && !t->granted_state && t->g != RHN_I &&
      t->path != P_FWD && t->path != P_FWD_DATA)
    t->granted_state = t->g;
  if (home_side_done(t)) retire(t);
}

/* configuration */

static uint32_t way_enable_now(void) { return ~csr.way_disable & 0xffffu; }

/* requests */

void rhn_model_rxreq(const rhn_req_t *req) {
  txn_t *t;
  int slice = (int)((req->addr >> 6) & 7);
  stat_ops[req->opcode & 63]++;
  if (req->src < 0 || req->src >= RHN_REQUESTERS) {
    fail("request from node %d, which is no requester", req->src);
    return;
  }
  if (by_requester[req->src][req->txn_id & 255])
    fail("requester %d reuses txn %d while %s is open", req->src, req->txn_id,
         txn_name(by_requester[req->src][req->txn_id & 255]));
  t = txn_new(K_REQ);
  t->src = req->src;
  t->txn_id = req->txn_id & 255;
  t->opcode = req->opcode;
  t->pa = req->addr;
  t->order = is_read(req->opcode) && !is_allocating(req->opcode) && req->order != 0;
  t->exp_comp_ack = req->exp_comp_ack;
  t->allow_retry = req->allow_retry;
  t->p_crd_type = req->p_crd_type;
  t->dct = (int)((csr.dct_en >> req->src) & 1u);
  t->dmt = (int)((csr.dmt_en >> req->src) & 1u);
  t->member = is_cluster(req->src) ? (int)((csr.member >> req->src) & 1u) : 0;
  t->way_enable = way_enable_now();
  if (slice != cfg.slice_id || !is_known_op(req->opcode)) t->error = 1;
  else if ((is_allocating(req->opcode)) && (!is_cluster(req->src) || !t->member)) t->error = 1;
  if (now - last_csr_cycle < 4 && last_csr_cycle)
    trace("request %s arrives within 4 cycles of a register change", txn_name(t));
  if (!req->allow_retry) {
    if (grants_unused[req->src] <= 0) {
      /* a protocol error: never retried, answered with an error completion */
      t->error = 1;
      t->confirmed = 1;
      trace("%s resends without a reservation", txn_name(t));
    } else {
      grants_unused[req->src]--;
      t->confirmed = 1;
    }
  }
  t->pnext = NULL;
  if (pop_tail) pop_tail->pnext = t; else pop_head = t;
  pop_tail = t;
  by_requester[t->src][t->txn_id] = t;
  line_append(line_get(req->addr >> 6), t);
  unact_append(t);
  trace("request %s", txn_name(t));
  if (t->must_retry) {
    unact_remove(t);
    return;
  }
  if (t->confirmed && line_head(t->ln) == t) activate(t);
}

static int undo_activation(txn_t *t);

/* the enables and the way mask are copied when the request leaves the buffer; a resend may already have been
   planned from the values at its arrival */
static void take_snapshot(txn_t *t) {
  int dct = (int)((csr.dct_en >> t->src) & 1u);
  int dmt = (int)((csr.dmt_en >> t->src) & 1u);
  uint32_t way_enable = way_enable_now();
  if (dct == t->dct && dmt == t->dmt && way_enable == t->way_enable) return;
  if (t->retired || t->retried || t->must_retry) {
    t->dct = dct;
    t->dmt = dmt;
    t->way_enable = way_enable;
    return;
  }
  if (t->activated && !undo_activation(t)) {
    fail("%s changed its configuration after it had started", txn_name(t));
    return;
  }
  t->dct = dct;
  t->dmt = dmt;
  t->way_enable = way_enable;
  if (t->activated) return;
  if (!t->in_unactivated) unact_append(t);
  if (t->confirmed && line_head(t->ln) == t) activate(t);
}

/* the slice returned an RXREQ credit, so the oldest request still in its buffer has left it */
void rhn_model_rxreq_popped(uint64_t cycle) {
  txn_t *t = pop_head;
  if (!t) {
    fail("RXREQ credit returned with no request in the buffer");
    return;
  }
  pop_head = t->pnext;
  if (!pop_head) pop_tail = NULL;
  t->popped_at = cycle;
  if (t->allow_retry) {
    t->lane1_at_pop = lane1_flits;
    t->wnext = NULL;
    if (window_tail) window_tail->wnext = t; else window_head = t;
    window_tail = t;
  }
  take_snapshot(t);
  t->quiesce_seen = csr.quiesce && now > quiesce_cycle + 8;
}

static void confirm(txn_t *t) {
  t->confirmed = 1;
  if (t->allow_retry && t->quiesce_seen && csr.quiesce)
    fail("%s was accepted while RHN_QUIESCE was set", txn_name(t));
  if (t->allow_retry) {
    t->fnext = fair_head;
    fair_head = t;
  }
  if (line_head(t->ln) == t) activate(t);
}

/* RetryAcks and grants leave lane 1 some cycles after their decision, and RXREQ credits can lag the decode, so
   an accepted request is checked once lane 1 has drained, against the waiters retried for a request that
   arrived before it and not granted since. */
static void check_fairness(uint64_t cycle, int lane1_idle) {
  txn_t *t, *next, **link = &fair_head;
  for (t = fair_head; t; t = next) {
    int cls = is_cluster(t->src) ? 0 : 1, i, waiter = -1;
    next = t->fnext;
    if (!lane1_idle || t->popped_at + RHN_RETRY_ACK_CYCLES > cycle) {
      link = &t->fnext;
      continue;
    }
    for (i = 0; i < fifo_len[cls]; i++)
      if (fifo_since[cls][i] < t->serial) waiter = fifo[cls][i];
    if (!t->retried && waiter >= 0)
      fail("%s was accepted while requester %d of its class was waiting", txn_name(t), waiter);
    *link = next;
    t->fnext = NULL;
  }
}

static void retry_allocations(void) {
  int i = 0;
  while (i < pending_allocs) {
    txn_t *t = pending_alloc[i];
    if (!t->alloc_pending || allocate_way(t)) {
      t->alloc_pending = 0;
      pending_alloc[i] = pending_alloc[--pending_allocs];
    } else {
      i++;
    }
  }
}

/* lane1_credit tells whether lane 1 held a credit in the cycle sampled now, or is -1 at the start of a cycle */
void rhn_model_tick(uint64_t cycle, int lane1_credit) {
  txn_t *t, *next, **link;
  now = cycle;
  if (lane1_credit < 0) {
    if (pending_allocs) retry_allocations();
    return;
  }

  /* a request whose RetryAck window closed without one is accepted */
  link = &window_head;
  window_tail = NULL;
  for (t = window_head; t; t = next) {
    next = t->wnext;
    if (!t->retried && !t->retired) {
      if (t->popped_at < cycle) t->credit_cycles += lane1_credit;
      if (!lane1_credit) t->credit_gap = 1;
      if (lane1_flits - t->lane1_at_pop <= RHN_RETRY_ACK_FLITS &&
          (t->credit_gap || t->credit_cycles < RHN_RETRY_ACK_CYCLES)) {
        *link = t;
        link = &t->wnext;
        window_tail = t;
        continue;
      }
      t->window_closed = 1;
      if (!t->confirmed) confirm(t);
    }
    t->wnext = NULL;
  }
  *link = NULL;
  check_fairness(cycle, lane1_credit && lane1_flits == lane1_flits_seen);
  lane1_flits_seen = lane1_flits;
  for (t = unact_head; t; t = next) {
    next = t->unext;
    if (t->confirmed && !t->activated && line_head(t->ln) == t) activate(t);
  }
}

void rhn_model_data_undefined(int entry) {
  if (entry >= 0 && entry < 256 && by_entry[entry]) by_entry[entry]->data_undefined = 1;
}

/* takes back the plan of a transaction that has sent nothing, or returns 0 when it cannot */
static int undo_activation(txn_t *t) {
  line_t *ln = t->ln;
  txn_t *bi = t->victim_bi;
  if (t->started) return 0;
  if (bi && (bi->started || bi->retired)) return 0;
  if (t->alloc_lazy) {
    ln->present = 0;
    ln->way = -1;
  }
  if (t->alloc_way >= 0 && dir_way[ln->set][t->alloc_way] == ln) {
    dir_way[ln->set][t->alloc_way] = NULL;
    ln->present = 0;
    ln->way = -1;
  }
  if (bi) {
    line_t *victim = bi->ln;
    line_remove(victim, bi);
    unact_remove(bi);
    victim->present = 1;
    victim->way = t->alloc_way;
    memcpy(victim->dst, bi->bi_dst, sizeof(victim->dst));
    dir_way[victim->set][t->alloc_way] = victim;
    stat_victims--;
    free(bi);
  }
  if (t->alloc_way >= 0 && bi) victim_ptr[ln->set & (RHN_BANKS - 1)] = t->ptr_before;
  memset((char *)t + offsetof(txn_t, plan_start), 0, sizeof(txn_t) - offsetof(txn_t, plan_start));
  t->r = -1;
  t->h = -1;
  t->alloc_way = -1;
  t->activated = 0;
  if (t->entry >= 0 && by_entry[t->entry] == t) by_entry[t->entry] = NULL;
  t->entry = -1;
  return 1;
}

static void got_retry(const rhn_rsp_t *rsp) {
  txn_t *t;
  int cls;
  if (rsp->tgt < 0 || rsp->tgt >= RHN_REQUESTERS) {
    fail("RetryAck to node %d", rsp->tgt);
    return;
  }
  t = by_requester[rsp->tgt][rsp->txn_id & 255];
  stat_retry++;
  if (!t || t->retired) {
    fail("RetryAck to %d txn %d matches no open request", rsp->tgt, rsp->txn_id);
    return;
  }
  if (t->window_closed)
    fail("%s: RetryAck after its bound (%d other lane 1 flits, %d cycles with a lane 1 credit since the RXREQ "
         "credit return)",
         txn_name(t), (int)(lane1_flits - t->lane1_at_pop), t->credit_cycles);
  if (!t->allow_retry && !t->must_retry) fail("%s has AllowRetry clear and was retried", txn_name(t));
  if (t->started) fail("%s was retried after it was served", txn_name(t));
  else if (t->activated && !undo_activation(t)) fail("%s was retried after its victim was snooped", txn_name(t));
  cls = is_cluster(rsp->tgt) ? 0 : 1;
  if (rsp->p_crd_type != cls) fail("RetryAck to %d carries credit type %d", rsp->tgt, rsp->p_crd_type);
  if (rsp->src != cfg.home_nid) fail("RetryAck src %d", rsp->src);
  unact_remove(t);
  t->retried = 1;
  t->retired = 1;
  t->closed = 1;
  line_remove(t->ln, t);
  by_requester[t->src][t->txn_id] = NULL;
  owed[rsp->tgt]++;
  {
    int i, found = 0;
    for (i = 0; i < fifo_len[cls]; i++)
      if (fifo[cls][i] == rsp->tgt) found = 1;
    if (!found) {
      fifo_since[cls][fifo_len[cls]] = t->serial;
      fifo[cls][fifo_len[cls]++] = rsp->tgt;
    }
  }
  {
    txn_t *next = line_head(t->ln);
    if (next && !next->activated && next->confirmed) activate(next);
  }
}

static void got_grant(const rhn_rsp_t *rsp) {
  int cls, node = rsp->tgt, i;
  stat_grant++;
  if (node < 0 || node >= RHN_REQUESTERS) {
    fail("PCrdGrant to node %d", node);
    return;
  }
  cls = is_cluster(node) ? 0 : 1;
  if (rsp->p_crd_type != cls) fail("PCrdGrant to %d carries credit type %d", node, rsp->p_crd_type);
  if (owed[node] <= 0) {
    fail("PCrdGrant to %d, which is owed no credit", node);
    return;
  }
  if (csr.quiesce && now > quiesce_cycle + 8) fail("PCrdGrant to %d while quiesce is set", node);
  if (fifo_len[cls] == 0 || fifo[cls][0] != node)
    fail("PCrdGrant to %d out of turn (head of its class is %d)", node, fifo_len[cls] ? fifo[cls][0] : -1);
  for (i = 0; i < fifo_len[cls]; i++)
    if (fifo[cls][i] == node) break;
  if (i < fifo_len[cls]) {
    memmove(&fifo[cls][i], &fifo[cls][i + 1], sizeof(int) * (size_t)(fifo_len[cls] - i - 1));
    memmove(&fifo_since[cls][i], &fifo_since[cls][i + 1], sizeof(int) * (size_t)(fifo_len[cls] - i - 1));
    fifo_len[cls]--;
  }
  owed[node]--;
  grants_unused[node]++;
  if (owed[node] > 0) {
    fifo_since[cls][fifo_len[cls]] = serial_next;
    fifo[cls][fifo_len[cls]++] = node;
  }
}

/* finding the transaction an outgoing message belongs to */

enum { FIND_SNOOP, FIND_READ };

static int find_opcode;
static int find_nid = -1;
static int find_txn_id = -1;

static int expects(const txn_t *t, int what, int tgt) {
  if (what == FIND_SNOOP) return is_cluster(tgt) && ((t->snp_todo >> tgt) & 1u) && t->snp_op[tgt] == find_opcode;
  return t->mrd && !t->mrd_sent;
}

static txn_t *try_victims(line_t *ln) {
  txn_t *t, *next, *head;
  for (t = unact_head; t; t = next) {
    next = t->unext;
    if (t->kind != K_REQ || !is_allocating(t->opcode) || t->error || t->ln == ln || t->ln->set != ln->set) continue;
    if (line_head(t->ln) != t || t->ln->present) continue;
    t->confirmed = 1;
    activate(t);
    head = line_head(ln);
    if (head && head->kind == K_VICTIM_BI && !head->started) return head;
  }
  return NULL;
}

static txn_t *walker_bi(line_t *ln) {
  txn_t *t;
  if (!exit_walking && !disable_walking) return NULL;
  if (!ln->present) return NULL;
  t = txn_new(K_WALK_BI);
  t->confirmed = 1;
  t->way_enable = way_enable_now();
  if (disable_walking && ln->way >= 0 && ((disable_walking >> ln->way) & 1u)) {
    t->bi_way_disable = 1;
  } else {
    t->bi_targets = (uint16_t)(exit_walking & (uint32_t)dir_listed(ln));
    if (!t->bi_targets) {
      free(t);
      return NULL;
    }
  }
  stat_walk_bi++;
  line_insert_bi(ln, t);
  activate(t);
  return t;
}

/* requests that left the RXREQ buffer only just before may have been accepted after a victim BI of their line */
static int lazy_victim_allowed(const line_t *ln) {
  const txn_t *t;
  if (cfg.exact_victims || !ln->present) return 0;
  for (t = ln->qh; t; t = t->lnext) {
    if (t->retired || t->retried || t->must_retry) continue;
    if (t->started) return 0;
    if (t->popped_at && now >= t->popped_at + 12) return 0;
  }
  return 1;
}

static txn_t *find_for_line(line_t *ln, int entry, int what, int tgt, const char *name) {
  txn_t *t, *bi;
  if (entry >= 0 && entry < 256 && by_entry[entry]) {
    t = by_entry[entry];
    if (t->ln != ln) {
      fail("%s for line 0x%" PRIx64 " carries entry %d of %s", name, ln->la, entry, txn_name(t));
      return NULL;
    }
    return t;
  }
  t = line_head(ln);
  if (t && t->started) {
    if (entry >= 0 && t->entry >= 0 && t->entry != entry) {
      fail("%s for line 0x%" PRIx64 " with entry %d while %s (entry %d) is live on the line", name, ln->la, entry,
           txn_name(t), t->entry);
      return NULL;
    }
    return t;
  }
  /* a snoop this soon after the head left the buffer cannot be its own */
  /* a snoop to an exiting cluster may also come from a walker BI, which is tried further down */
  if (t && what == FIND_SNOOP && find_opcode == RHN_SNP_CLEAN_INVALID && is_cluster(tgt) && ln->dst[tgt] != DIR_I &&
      !((exit_walking >> tgt) & 1u) && (!t->popped_at || now < t->popped_at + 5) && lazy_victim_allowed(ln)) {
    if (t->activated && !undo_activation(t)) t = NULL;
    else if (!t->in_unactivated) unact_append(t);
    if (t) {
      bi = make_victim_bi(ln);
      if (expects(bi, what, tgt)) {
        bi->started = 1;
        return bi;
      }
      fail("%s for line 0x%" PRIx64 " (entry %d, target %d) fits neither %s nor a victim BI", name, ln->la, entry,
           tgt, txn_name(t));
      return NULL;
    }
  }
  /* a forward or DMT read names its requester, so an unconfirmed head it does not name was retried */
  if (t && !t->confirmed && find_nid >= 0 && (t->kind != K_REQ || t->src != find_nid || t->txn_id != find_txn_id)) {
    txn_t *named;
    for (named = t->lnext; named; named = named->lnext)
      if (named->kind == K_REQ && !named->retired && !named->retried && !named->must_retry && !named->started &&
          named->src == find_nid && named->txn_id == find_txn_id)
        break;
    if (named && (!t->activated || undo_activation(t))) {
      txn_t **link = &ln->qh;
      if (!t->in_unactivated) unact_append(t);
      line_remove(ln, named);
      while (*link && *link != t) link = &(*link)->lnext;
      named->lnext = t;
      *link = named;
      t = named;
    }
  }
  /* a request's first snoop leaves several cycles after its flit, so a snoop sooner than that is a BI's */
  if (t && t->kind == K_REQ && what == FIND_SNOOP && !t->started && now < t->t_arrive + FIRST_SNOOP_CYCLES) {
    if (t->activated && !undo_activation(t)) {
      fail("%s for line 0x%" PRIx64 " (entry %d) does not fit %s", name, ln->la, entry, txn_name(t));
      return NULL;
    }
    if (!t->in_unactivated) unact_append(t);
    t = NULL;
  }
  if (t) {
    t->confirmed = 1;
    if (!t->activated) activate(t);
    if (t->activated && expects(t, what, tgt)) {
      t->started = 1;
      return t;
    }
    /* not the head's message, so a back-invalidation went ahead of it */
    if (t->activated && !undo_activation(t)) {
      fail("%s for line 0x%" PRIx64 " (entry %d) does not fit %s", name, ln->la, entry, txn_name(t));
      return NULL;
    }
    if (!t->in_unactivated) unact_append(t);
  }
  bi = try_victims(ln);
  if (bi && expects(bi, what, tgt)) {
    bi->started = 1;
    return bi;
  }
  bi = walker_bi(ln);
  if (bi && expects(bi, what, tgt)) {
    bi->started = 1;
    return bi;
  }
  if (bi) {
    line_remove(ln, bi);
    stat_walk_bi--;
    free(bi);
  }
  if (what == FIND_SNOOP && lazy_victim_allowed(ln)) {
    bi = make_victim_bi(ln);
    if (expects(bi, what, tgt)) {
      bi->started = 1;
      return bi;
    }
  }
  if (t && !t->activated && line_head(ln) == t) activate(t);
  fail("%s for line 0x%" PRIx64 " (entry %d, target %d) matches no transaction", name, ln->la, entry, tgt);
  return NULL;
}

static txn_t *find_for_requester(int tgt, int txn_id, const char *what) {
  txn_t *t;
  if (tgt < 0 || tgt >= RHN_REQUESTERS) {
    fail("%s to node %d, which is no requester", what, tgt);
    return NULL;
  }
  t = by_requester[tgt][txn_id & 255];
  if (!t) {
    fail("%s to %d txn %d matches no open request", what, tgt, txn_id);
    return NULL;
  }
  if (t->retired && !t->closed) return t;
  if (t->retired) {
    fail("%s to %d txn %d after %s retired", what, tgt, txn_id, txn_name(t));
    return NULL;
  }
  maybe_start(t);
  if (!t->activated) {
    fail("%s for %s, which is not the head of its line", what, txn_name(t));
    return NULL;
  }
  return t;
}

/* outgoing messages */

void rhn_model_txsnp(const rhn_snp_t *snp) {
  line_t *ln = line_get(snp->addr);
  txn_t *t;
  int c = snp->tgt;
  if (!is_cluster(c)) {
    fail("snoop to node %d", c);
    return;
  }
  if (snp->src != cfg.home_nid) fail("snoop src %d", snp->src);
  find_opcode = snp->opcode;
  find_nid = snp->fwd_nid;
  find_txn_id = snp->fwd_txn_id;
  if (snp->opcode != RHN_SNP_SHARED_FWD && snp->opcode != RHN_SNP_CLEAN_FWD && snp->opcode != RHN_SNP_ONCE_FWD &&
      snp->opcode != RHN_SNP_NOT_SHARED_DIRTY_FWD && snp->opcode != RHN_SNP_UNIQUE_FWD)
    find_nid = -1;
  t = find_for_line(ln, snp->txn_id, FIND_SNOOP, c, "snoop");
  find_nid = -1;
  if (!t) return;
  learn_entry(t, snp->txn_id, "snoop");
  if (!((t->snp_todo >> c) & 1u)) {
    fail("%s: unexpected snoop 0x%02x to cluster %d (expected %04x)", txn_name(t), snp->opcode, c, t->snp_todo);
    return;
  }
  if (snp->opcode != t->snp_op[c])
    fail("%s: snoop to %d is 0x%02x, expected 0x%02x", txn_name(t), c, snp->opcode, t->snp_op[c]);
  if (t->snp_fwd && (snp->fwd_nid != t->src || snp->fwd_txn_id != t->txn_id))
    fail("%s: forwarding snoop carries fwd_nid %d fwd_txn_id %d", txn_name(t), snp->fwd_nid, snp->fwd_txn_id);
  t->snp_todo &= (uint16_t)~(1u << c);
  t->snp_wait |= (uint16_t)(1u << c);
  t->started = 1;
  trace("snoop 0x%02x to %d for %s", snp->opcode, c, txn_name(t));
}

void rhn_model_txrsp(int lane, const rhn_rsp_t *rsp) {
  txn_t *t;
  int bit;
  if (lane == 1) {
    lane1_flits++;
    if (rsp->opcode == RHN_RSP_RETRY_ACK) got_retry(rsp);
    else if (rsp->opcode == RHN_RSP_PCRD_GRANT) got_grant(rsp);
    else fail("opcode 0x%x on response lane 1", rsp->opcode);
    return;
  }
  if (rsp->opcode == RHN_RSP_RETRY_ACK || rsp->opcode == RHN_RSP_PCRD_GRANT) {
    fail("opcode 0x%x on response lane 0", rsp->opcode);
    return;
  }
  t = find_for_requester(rsp->tgt, rsp->txn_id, "response");
  if (!t) return;
  switch (rsp->opcode) {
    case RHN_RSP_COMP: bit = W_COMP; break;
    case RHN_RSP_COMP_DBID_RESP: bit = W_COMP_DBID; break;
    case RHN_RSP_RESP_SEP_DATA: bit = W_RESP_SEP; break;
    case RHN_RSP_READ_RECEIPT: bit = W_RECEIPT; break;
    default:
      fail("%s: response opcode 0x%x", txn_name(t), rsp->opcode);
      return;
  }
  if (rsp->src != cfg.home_nid) fail("%s: response src %d", txn_name(t), rsp->src);
  if (!(t->rsp_want & bit) || (t->rsp_done & bit)) {
    fail("%s: unexpected response 0x%x", txn_name(t), rsp->opcode);
    return;
  }
  if (bit == W_COMP && (t->opcode == RHN_REQ_CLEAN_SHARED || t->opcode == RHN_REQ_CLEAN_INVALID) && !t->error &&
      t->writes_unsent)
    fail("%s: Comp sent before the dirty data left for memory", txn_name(t));
  if (bit == W_COMP && t->error && (t->rsp_want & W_RECEIPT) && !(t->rsp_done & W_RECEIPT))
    fail("%s: error Comp sent ahead of its ReadReceipt", txn_name(t));
  if (!(t->rsp_ready & bit)) {
    fail("%s: response 0x%x sent before it may be (snoops waiting %04x/%04x)", txn_name(t), rsp->opcode,
         t->snp_todo, t->snp_wait);
  }
  if (bit != W_RECEIPT) {
    learn_entry(t, rsp->dbid, "response");
    if (bit == W_COMP || bit == W_RESP_SEP) {
      int want = bit == W_RESP_SEP ? t->mrd_resp : t->rsp_resp;
      if (rsp->resp != want) fail("%s: response resp %s, expected %s", txn_name(t), state_name(rsp->resp), state_name(want));
      if (rsp->resp_err != t->rsp_err)
        fail("%s: response resp_err %d, expected %d", txn_name(t), rsp->resp_err, t->rsp_err);
      if (bit == W_COMP && t->opcode == RHN_REQ_MAKE_READ_UNIQUE && !t->error) t->granted_state = RHN_UC;
    }
  }
  if ((bit == W_COMP_DBID || bit == W_RECEIPT) && (rsp->resp != 0 || rsp->resp_err != RHN_ERR_OK))
    fail("%s: response 0x%x carries resp %d resp_err %d", txn_name(t), rsp->opcode, rsp->resp, rsp->resp_err);
  t->rsp_done |= bit;
  t->started = 1;
  if (bit == W_COMP_DBID) t->wr_want = 1;
  advance(t);
}

void rhn_model_txdat(const rhn_dat_t *dat) {
  txn_t *t = find_for_requester(dat->tgt, dat->txn_id, "data");
  int beat = dat->data_id & 1, diff;
  if (!t) return;
  t->started = 1;
  if (!t->dat_op) {
    fail("%s: unexpected data 0x%x from the home", txn_name(t), dat->opcode);
    return;
  }
  if (dat->opcode != t->dat_op) fail("%s: data opcode 0x%x, expected 0x%x", txn_name(t), dat->opcode, t->dat_op);
  if (port_sends_data(t)) {
    if (!((t->mrd_beats >> beat) & 1)) fail("%s: data beat %d sent before memory returned it", txn_name(t), beat);
    else if (now < t->mrd_beat_at[beat] + PORT_RETURN_CYCLES)
      fail("%s: data beat %d on TXDAT %d cycles after its R beat", txn_name(t), beat, (int)(now - t->mrd_beat_at[beat]));
  } else if (!t->dat_ready) {
    fail("%s: data sent before its value is known", txn_name(t));
  }
  if ((t->dat_beats >> beat) & 1) fail("%s: data beat %d sent twice", txn_name(t), beat);
  if (beat == 1 && !(t->dat_beats & 1)) fail("%s: data beat 1 sent before beat 0", txn_name(t));
  learn_entry(t, dat->dbid, "data");
  if (dat->src != cfg.home_nid || dat->home_nid != cfg.home_nid)
    fail("%s: data src %d home_nid %d", txn_name(t), dat->src, dat->home_nid);
  {
    int want = t->dat_op == RHN_DAT_DATA_SEP_RESP ? t->mrd_resp : t->g;
    if (dat->resp != want) fail("%s: data resp %s, expected %s", txn_name(t), state_name(dat->resp), state_name(want));
  }
  {
    int want_err = expected_data_err(t, beat) ? RHN_ERR_DERR : RHN_ERR_OK;
    if (dat->resp_err != want_err)
      fail("%s: data beat %d resp_err %d, expected %d", txn_name(t), beat, dat->resp_err, want_err);
  }
  if (dat->be != 0xffffffffu) fail("%s: data be 0x%08x", txn_name(t), dat->be);
  {
    const uint8_t *want = port_sends_data(t) ? t->mrd_val : t->dat_val;
    int known = port_sends_data(t) ? (t->mrd_beats >> beat) & 1 : t->dat_ready;
    diff = t->data_err || t->data_undefined ? -1 : first_diff(dat->data, &want[beat * 32], 0xffffffffu);
    if (diff >= 0 && known)
      fail("%s: data beat %d byte %d is 0x%02x, expected 0x%02x", txn_name(t), beat, diff, dat->data[diff],
           want[beat * 32 + diff]);
  }
  t->dat_beats |= 1 << beat;
  advance(t);
  close_if_done(t);
}

void rhn_model_sn_txreq(const rhn_snreq_t *req) {
  line_t *ln = line_get(req->addr);
  txn_t *t;
  if (req->tgt != cfg.sub_nid || req->src != cfg.home_nid)
    fail("memory request tgt %d src %d", req->tgt, req->src);
  if (req->opcode == RHN_SN_WRITE_NO_SNP_FULL || req->opcode == RHN_SN_WRITE_NO_SNP_PTL) {
    memw_t *w = ln->wh;
    if (!w) {
      fail("memory write to line 0x%" PRIx64 " that no transaction writes", ln->la);
      return;
    }
    if (ln->sn_busy) fail("memory write to line 0x%" PRIx64 " while an earlier access is unacknowledged", ln->la);
    if (req->txn_id < 128 || req->txn_id > 255) fail("memory write txn_id %d", req->txn_id);
    else if (sn_writes[req->txn_id]) fail("memory write reuses txn_id %d before its Comp", req->txn_id);
    w->full = req->opcode == RHN_SN_WRITE_NO_SNP_FULL;
    ln->wh = w->next;
    if (!ln->wh) ln->wt = NULL;
    w->next = NULL;
    w->sn_txn_id = req->txn_id & 255;
    w->entry = w->owner ? w->owner->entry : -1;
    sn_writes[req->txn_id & 255] = w;
    ln->sn_busy++;
    {
      int beat, id = req->txn_id & 255, beats = early_beats[id];
      early_beats[id] = 0;
      for (beat = 0; beat < 2; beat++)
        if ((beats >> beat) & 1) rhn_model_sn_txdat(&early_data[id][beat]);
    }
    return;
  }
  find_nid = req->return_nid != cfg.home_nid ? req->return_nid : -1;
  find_txn_id = req->return_txn_id;
  /* on axi the ARID names a read slot of the memory port, not the entry */
  t = find_for_line(ln, cfg.axi ? -1 : req->txn_id, FIND_READ, -1, "memory read");
  find_nid = -1;
  if (!t) return;
  if (cfg.axi) {
    if (req->txn_id < 0 || req->txn_id >= READ_SLOTS) {
      fail("%s: memory read ID %d names no read slot", txn_name(t), req->txn_id);
      return;
    }
    if (read_slots[req->txn_id]) {
      fail("%s: memory read ID %d still in use by %s", txn_name(t), req->txn_id, txn_name(read_slots[req->txn_id]));
      return;
    }
  } else {
    learn_entry(t, req->txn_id, "memory read");
  }
  t->started = 1;
  if (!t->mrd || t->mrd_sent) {
    fail("%s: unexpected memory read", txn_name(t));
    return;
  }
  if (!t->mrd_ready) fail("%s: memory read before the snoops allow it", txn_name(t));
  if (ln->wh || ln->sn_busy)
    fail("%s: memory read while an earlier write or direct read of the line is unacknowledged", txn_name(t));
  {
    int op = t->mrd == MR_SEP ? RHN_SN_READ_NO_SNP_SEP : RHN_SN_READ_NO_SNP;
    if (req->opcode != op) fail("%s: memory read opcode %d, expected %d", txn_name(t), req->opcode, op);
  }
  if (t->mrd == MR_HOME) {
    if (req->return_nid != cfg.home_nid) fail("%s: home read with return_nid %d", txn_name(t), req->return_nid);
  } else {
    if (!req->exp_read_receipt) fail("%s: direct read without exp_read_receipt", txn_name(t));
    if (req->return_nid != t->src || req->return_txn_id != t->txn_id || req->return_dbid != t->entry)
      fail("%s: direct read returns to %d txn %d dbid %d", txn_name(t), req->return_nid, req->return_txn_id,
           req->return_dbid);
    if (req->return_resp != t->mrd_resp)
      fail("%s: direct read return_resp %s, expected %s", txn_name(t), state_name(req->return_resp),
           state_name(t->mrd_resp));
    ln->sn_busy++;
  }
  if (cfg.axi && t->mrd == MR_HOME) {
    /* pending in the memory ordering table until its last beat */
    read_slots[req->txn_id] = t;
    t->read_slot = req->txn_id;
    ln->sn_busy++;
  }
  if (req->exp_read_receipt) sn_reads[t->entry & 255] = t;
  t->mrd_sent = 1;
  if (t->mrd == MR_HOME && (t->rsp_want & W_RECEIPT) && !t->receipt_after_sn) t->rsp_ready |= W_RECEIPT;
  advance(t);
}

void rhn_model_sn_txdat(const rhn_sndat_t *dat) {
  memw_t *w;
  int beat = dat->data_id & 1, diff;
  uint64_t mask;
  if (dat->txn_id < 128 || dat->txn_id > 255) {
    fail("memory write data with txn_id %d", dat->txn_id);
    return;
  }
  if (!(w = sn_writes[dat->txn_id])) {
    if ((early_beats[dat->txn_id] >> beat) & 1) fail("memory write data beat %d of txn %d twice", beat, dat->txn_id);
    early_data[dat->txn_id][beat] = *dat;
    early_beats[dat->txn_id] |= 1 << beat;
    return;
  }
  if (dat->opcode != RHN_SN_DAT_WRITE_DATA) fail("memory write data opcode %d", dat->opcode);
  if (w->full && dat->be != 0xffffffffu) fail("WriteNoSnpFull to line 0x%" PRIx64 " with be 0x%08x", w->ln->la, dat->be);
  mask = (w->be >> (beat * 32)) & 0xffffffffu;
  if (dat->be & ~(uint32_t)mask) {
    /* bytes beyond the expected enables that hold the current memory value: clean data written back */
    uint32_t extra = dat->be & ~(uint32_t)mask;
    if (first_diff(dat->data, &w->data[beat * 32], extra) < 0) {
      stat_clean_bytes++;
      trace("memory write to line 0x%" PRIx64 " beat %d enables clean bytes 0x%08x beyond 0x%08x", w->ln->la, beat,
            extra, (uint32_t)mask);
    } else {
      fail("memory write to line 0x%" PRIx64 " beat %d be 0x%08x, expected 0x%08x", w->ln->la, beat, dat->be,
           (uint32_t)mask);
    }
  } else if (dat->be != (uint32_t)mask) {
    fail("memory write to line 0x%" PRIx64 " beat %d be 0x%08x, expected 0x%08x", w->ln->la, beat, dat->be,
         (uint32_t)mask);
  }
  diff = first_diff(dat->data, &w->data[beat * 32], mask & dat->be);
  if (diff >= 0)
    fail("memory write to line 0x%" PRIx64 " beat %d byte %d is 0x%02x, expected 0x%02x", w->ln->la, beat, diff,
         dat->data[diff], w->data[beat * 32 + diff]);
  if ((w->beats_seen >> beat) & 1) fail("memory write beat %d sent twice", beat);
  w->beats_seen |= 1 << beat;
  if (w->beats_seen == 3 && w->owner) {
    txn_t *t = w->owner;
    w->owner = NULL;
    t->writes_unsent--;
    advance(t);
  }
}

/* incoming messages */

void rhn_model_rxrsp(const rhn_rsp_t *rsp) {
  txn_t *t;
  int c = rsp->src;
  if (rsp->opcode == RHN_RSP_COMP_ACK) {
    t = (rsp->txn_id >= 0 && rsp->txn_id < 256) ? by_entry[rsp->txn_id] : NULL;
    if (!t || t->src != rsp->src) {
      fail("CompAck from %d txn %d matches no entry waiting for it", rsp->src, rsp->txn_id);
      return;
    }
    if (!t->compack_want || t->compack_done) fail("%s: unexpected CompAck", txn_name(t));
    t->compack_done = 1;
    advance(t);
    return;
  }
  if (rsp->opcode != RHN_RSP_SNP_RESP && rsp->opcode != RHN_RSP_SNP_RESP_FWDED) {
    fail("testbench sent response opcode 0x%x", rsp->opcode);
    return;
  }
  t = (rsp->txn_id >= 0 && rsp->txn_id < 256) ? by_entry[rsp->txn_id] : NULL;
  if (!t || !is_cluster(c) || !((t->snp_wait >> c) & 1u)) {
    fail("snoop response from %d txn %d matches no snoop", c, rsp->txn_id);
    return;
  }
  t->snp_wait &= (uint16_t)~(1u << c);
  t->snp_done |= (uint16_t)(1u << c);
  if (rsp->resp_err == RHN_ERR_DERR || rsp->resp_err == RHN_ERR_NDERR) t->snp_err |= (uint16_t)(1u << c);
  t->snp_kind[c] = rsp->opcode == RHN_RSP_SNP_RESP ? SR_RESP : SR_FWDED;
  t->snp_resp[c] = (uint8_t)rsp->resp;
  t->snp_fwd_state[c] = (uint8_t)rsp->fwd_state;
  if (rsp->opcode == RHN_RSP_SNP_RESP_FWDED && !t->snp_fwd) fail("%s: SnpRespFwded to a snoop that did not forward", txn_name(t));
  advance(t);
}

void rhn_model_rxdat(const rhn_dat_t *dat) {
  txn_t *t = (dat->txn_id >= 0 && dat->txn_id < 256) ? by_entry[dat->txn_id] : NULL;
  int beat = dat->data_id & 1, c = dat->src;
  if (!t) {
    fail("data 0x%x from %d txn %d matches no entry", dat->opcode, dat->src, dat->txn_id);
    return;
  }
  if (dat->opcode == RHN_DAT_COPY_BACK_WR_DATA || dat->opcode == RHN_DAT_NON_COPY_BACK_WR_DATA) {
    if (t->src != dat->src || !t->wr_want) {
      fail("%s: unexpected write data from %d", txn_name(t), dat->src);
      return;
    }
    memcpy(&t->wr_data[beat * 32], dat->data, 32);
    t->wr_be |= beat_mask(beat, dat->be);
    t->wr_resp = dat->resp;
    t->wr_beats |= 1 << beat;
    if (t->wr_beats == 3 && t->kind == K_REQ) {
      line_t *ln = t->ln;
      int op = t->opcode;
      if (op == RHN_REQ_WRITE_BACK_FULL || op == RHN_REQ_WRITE_BACK_PTL) {
        int listed_owner = t->r >= 0 && (ln->dst[t->r] == DIR_SD || ln->dst[t->r] == DIR_U);
        if (listed_owner) {
          uint8_t merged[RHN_LINE_BYTES];
          push_write(t, t->wr_data, t->wr_be);
          memcpy(merged, ln->mem, RHN_LINE_BYTES);
          if (first_diff(merged, ln->golden, ALL_BYTES) >= 0)
            fail("%s: memory after the writeback differs from the latest value (byte %d)", txn_name(t),
                 first_diff(merged, ln->golden, ALL_BYTES));
        } else {
          t->path = P_WB_DROP;
          if (t->wr_be) fail("%s: dropped writeback carries byte enables 0x%016" PRIx64, txn_name(t), t->wr_be);
        }
      } else if (op == RHN_REQ_WRITE_NO_SNP_FULL || op == RHN_REQ_WRITE_NO_SNP_PTL) {
        push_write(t, t->wr_data, t->wr_be);
        memcpy(ln->golden, ln->mem, RHN_LINE_BYTES);
      }
    }
    advance(t);
    return;
  }
  if (!is_cluster(c) || !((t->snp_wait >> c) & 1u)) {
    fail("%s: snoop data from %d that was not snooped", txn_name(t), c);
    return;
  }
  memcpy(&t->snp_data[c][beat * 32], dat->data, 32);
  t->snp_be[c] |= beat_mask(beat, dat->be);
  if (dat->resp_err == RHN_ERR_DERR || dat->resp_err == RHN_ERR_NDERR) t->snp_err |= (uint16_t)(1u << c);
  if ((t->snp_beats[c] >> beat) & 1) fail("%s: snoop data beat %d twice from %d", txn_name(t), beat, c);
  t->snp_beats[c] |= (uint8_t)(1 << beat);
  if (t->snp_beats[c] != 3) return;
  {
    int diff = first_diff(t->snp_data[c], t->ln->golden, t->snp_be[c]);
    if (diff >= 0)
      fail("%s: snoop data from %d byte %d is 0x%02x, latest value 0x%02x", txn_name(t), c, diff,
           t->snp_data[c][diff], t->ln->golden[diff]);
  }
  if (dat->opcode == RHN_DAT_SNP_RESP_DATA_PTL) {
    uint8_t merged[RHN_LINE_BYTES];
    memcpy(merged, t->ln->mem, RHN_LINE_BYTES);
    merge_bytes(merged, t->snp_data[c], t->snp_be[c]);
    if (first_diff(merged, t->ln->golden, ALL_BYTES) >= 0)
      fail("%s: partial snoop data from %d leaves out a byte that differs from memory", txn_name(t), c);
  } else if (t->snp_be[c] != ALL_BYTES) {
    fail("%s: full snoop data from %d with byte enables 0x%016" PRIx64, txn_name(t), c, t->snp_be[c]);
  }
  t->snp_wait &= (uint16_t)~(1u << c);
  t->snp_done |= (uint16_t)(1u << c);
  t->snp_kind[c] = dat->opcode == RHN_DAT_SNP_RESP_DATA       ? SR_DATA
                   : dat->opcode == RHN_DAT_SNP_RESP_DATA_PTL ? SR_PTL
                                                              : SR_DATA_FWDED;
  t->snp_resp[c] = (uint8_t)dat->resp;
  t->snp_fwd_state[c] = (uint8_t)dat->fwd_state;
  if (t->snp_kind[c] == SR_DATA_FWDED && !t->snp_fwd) fail("%s: SnpRespDataFwded to a snoop that did not forward", txn_name(t));
  advance(t);
}

void rhn_model_sn_rxrsp(const rhn_snrsp_t *rsp) {
  if (rsp->opcode == RHN_SN_RSP_COMP) {
    memw_t *w = (rsp->txn_id >= 0 && rsp->txn_id < 256) ? sn_writes[rsp->txn_id] : NULL;
    if (!w) {
      fail("subordinate Comp for txn %d, no write outstanding", rsp->txn_id);
      return;
    }
    if (w->beats_seen != 3) fail("subordinate Comp for line 0x%" PRIx64 " before its data", w->ln->la);
    if (is_resp_error(rsp->resp_err)) log_mem_error(RHN_CODE_MEM_WRITE, memory_nid(), rsp->txn_id, w->entry);
    sn_writes[rsp->txn_id] = NULL;
    w->ln->sn_busy--;
    free(w);
    return;
  }
  {
    txn_t *t = (rsp->txn_id >= 0 && rsp->txn_id < 256) ? sn_reads[rsp->txn_id] : NULL;
    if (!t) {
      fail("subordinate ReadReceipt for txn %d, no read outstanding", rsp->txn_id);
      return;
    }
    sn_reads[rsp->txn_id] = NULL;
    if (is_resp_error(rsp->resp_err)) log_mem_error(RHN_CODE_MEM_READ, cfg.sub_nid, rsp->txn_id, rsp->txn_id);
    t->mrd_receipt = 1;
    if (t->mrd == MR_DIRECT || t->mrd == MR_SEP) t->ln->sn_busy--;
    advance(t);
  }
}

void rhn_model_sn_rxdat(const rhn_sndat_t *dat) {
  txn_t *t;
  int beat = dat->data_id & 1, diff;
  if (cfg.axi) t = dat->txn_id >= 0 && dat->txn_id < READ_SLOTS ? read_slots[dat->txn_id] : NULL;
  else t = dat->txn_id >= 0 && dat->txn_id < 256 ? by_entry[dat->txn_id] : NULL;
  if (!t || t->mrd != MR_HOME || !t->mrd_sent) {
    fail("memory data for txn %d matches no home read", dat->txn_id);
    return;
  }
  if ((t->mrd_beats >> beat) & 1) fail("%s: memory data beat %d twice", txn_name(t), beat);
  if (is_resp_error(dat->resp_err)) {
    t->data_err = 1;
    t->mrd_err_beats |= 1 << beat;
    /* on axi the entry may have retired, so the log names the requester and the read slot */
    if (cfg.axi) log_mem_error(RHN_CODE_MEM_READ, t->src, t->txn_id, t->read_slot);
    else log_mem_error(RHN_CODE_MEM_READ, cfg.sub_nid, dat->txn_id, dat->txn_id);
  }
  diff = t->data_err ? -1 : first_diff(dat->data, &t->mrd_val[beat * 32], 0xffffffffu);
  if (diff >= 0)
    fail("%s: memory returned byte %d of beat %d as 0x%02x, expected 0x%02x (write order at the memory port)",
         txn_name(t), diff, beat, dat->data[diff], t->mrd_val[beat * 32 + diff]);
  t->mrd_beats |= 1 << beat;
  t->mrd_beat_at[beat] = now;
  if (cfg.axi && t->mrd_beats == 3) {
    read_slots[t->read_slot] = NULL;
    t->ln->sn_busy--;
  }
  if (t->retired) {
    take_memory_data(t);
    close_if_done(t);
  }
  advance(t);
}

void rhn_model_direct_dat(const rhn_dat_t *dat) {
  txn_t *t;
  int beat = dat->data_id & 1, diff;
  if (dat->tgt < 0 || dat->tgt >= RHN_REQUESTERS || !(t = by_requester[dat->tgt][dat->txn_id & 255])) {
    fail("direct data from %d to %d txn %d matches no open request", dat->src, dat->tgt, dat->txn_id);
    return;
  }
  if (dat->home_nid != cfg.home_nid) fail("%s: direct data home_nid %d", txn_name(t), dat->home_nid);
  if (t->entry >= 0 && dat->dbid != t->entry) fail("%s: direct data dbid %d, entry %d", txn_name(t), dat->dbid, t->entry);
  if (dat->src == cfg.sub_nid) {
    if (!t->direct_op || !t->mrd_sent) {
      fail("%s: unexpected data from the subordinate", txn_name(t));
      return;
    }
    if (dat->opcode != t->direct_op) fail("%s: subordinate data opcode 0x%x, expected 0x%x", txn_name(t), dat->opcode, t->direct_op);
    if (dat->resp != t->mrd_resp) fail("%s: subordinate data resp %s", txn_name(t), state_name(dat->resp));
    diff = first_diff(dat->data, &t->mrd_val[beat * 32], 0xffffffffu);
    if (diff >= 0)
      fail("%s: direct data beat %d byte %d is 0x%02x, expected 0x%02x", txn_name(t), beat, diff, dat->data[diff],
           t->mrd_val[beat * 32 + diff]);
    t->direct_beats |= 1 << beat;
  } else {
    if (!is_cluster(dat->src) || !t->snp_fwd) {
      fail("%s: forwarded data from %d without a forwarding snoop", txn_name(t), dat->src);
      return;
    }
    if (dat->opcode != RHN_DAT_COMP_DATA) fail("%s: forwarded opcode 0x%x", txn_name(t), dat->opcode);
    diff = first_diff(dat->data, &t->ln->golden[beat * 32], 0xffffffffu);
    if (diff >= 0)
      fail("%s: forwarded data beat %d byte %d is 0x%02x, latest value 0x%02x", txn_name(t), beat, diff,
           dat->data[diff], t->ln->golden[beat * 32 + diff]);
    t->fwd_beats |= 1 << beat;
    t->fwd_resp = dat->resp;
  }
  close_if_done(t);
}

/* cache models */

void rhn_model_cache_state(int cluster, uint64_t la, int state) {
  line_t *ln = line_get(la);
  int c;
  if (!is_cluster(cluster)) return;
  if (state == RHN_CACHE_UC || state == RHN_CACHE_UD) {
    for (c = 0; c < RHN_CLUSTERS; c++)
      if (c != cluster && ln->cst[c] != RHN_CACHE_I)
        fail("line 0x%" PRIx64 ": cluster %d becomes unique while cluster %d holds state %d", la, cluster, c,
             ln->cst[c]);
  } else if (state != RHN_CACHE_I) {
    for (c = 0; c < RHN_CLUSTERS; c++)
      if (c != cluster && (ln->cst[c] == RHN_CACHE_UC || ln->cst[c] == RHN_CACHE_UD))
        fail("line 0x%" PRIx64 ": cluster %d gains a copy while cluster %d holds it unique", la, cluster, c);
  }
  ln->cst[cluster] = (uint8_t)state;
}

void rhn_model_store(int cluster, uint64_t la, const uint8_t *data, uint64_t mask) {
  line_t *ln = line_get(la);
  if (!is_cluster(cluster) || (ln->cst[cluster] != RHN_CACHE_UD && ln->cst[cluster] != RHN_CACHE_UC)) {
    fail("cluster %d stores to line 0x%" PRIx64 " without a unique copy", cluster, la);
    return;
  }
  merge_bytes(ln->golden, data, mask);
}

void rhn_model_golden(uint64_t la, uint8_t *data) { memcpy(data, line_get(la)->golden, RHN_LINE_BYTES); }

/* configuration */

void rhn_model_csr(const rhn_model_csr_t *next) {
  uint32_t newly = next->way_disable & ~csr.way_disable;
  uint32_t member = csr.member;
  if (next->quiesce && !csr.quiesce) quiesce_cycle = now;
  csr = *next;
  csr.member = member;
  if (cfg.axi) csr.dmt_en = 0;
  last_csr_cycle = now;
  if (newly) disable_walking |= newly;
}

void rhn_model_domain_exit(int cluster) {
  exit_walking |= 1u << cluster;
  csr.member &= ~(1u << cluster);
  last_csr_cycle = now;
}

void rhn_model_domain_join(int cluster) {
  csr.member |= 1u << cluster;
  last_csr_cycle = now;
}

int rhn_model_domain_exit_done(int cluster) {
  int i, bad = 0;
  line_t *ln;
  exit_walking &= ~(1u << cluster);
  for (i = 0; i < LINE_HASH_SIZE; i++)
    for (ln = line_hash[i]; ln; ln = ln->hash_next)
      if (ln->dst[cluster] != DIR_I && !line_live(ln)) {
        if (!bad) fail("domain exit of cluster %d done, line 0x%" PRIx64 " still lists it", cluster, ln->la);
        bad++;
      }
  return bad;
}

void rhn_model_way_disable_done(uint32_t ways) {
  int set, way;
  disable_walking &= ~ways;
  for (set = 0; set <= set_mask; set++)
    for (way = 0; way < RHN_WAYS; way++)
      if (((ways >> way) & 1u) && dir_way[set][way] && !line_live(dir_way[set][way]))
        fail("way %d disabled, set %d still holds line 0x%" PRIx64, way, set, dir_way[set][way]->la);
}

/* life cycle */

void rhn_model_init(const rhn_model_cfg_t *init) {
  cfg = *init;
  if (cfg.num_sets <= 0 || cfg.num_sets > MAX_SETS) cfg.num_sets = MAX_SETS;
  if (cfg.num_entries <= 0 || cfg.num_entries > 64) cfg.num_entries = 64;
  set_mask = cfg.num_sets - 1;
  rhn_model_reset();
}

static void free_all(void) {
  int i;
  line_t *ln, *next_line;
  for (i = 0; i < LINE_HASH_SIZE; i++) {
    for (ln = line_hash[i]; ln; ln = next_line) {
      memw_t *w, *next_write;
      next_line = ln->hash_next;
      for (w = ln->wh; w; w = next_write) {
        next_write = w->next;
        free(w);
      }
      free(ln);
    }
    line_hash[i] = NULL;
  }
}

void rhn_model_reset(void) {
  free_all();
  memset(dir_way, 0, sizeof(dir_way));
  memset(victim_ptr, 0, sizeof(victim_ptr));
  memset(bank_ambiguous, 0, sizeof(bank_ambiguous));
  memset(by_entry, 0, sizeof(by_entry));
  memset(by_requester, 0, sizeof(by_requester));
  memset(sn_writes, 0, sizeof(sn_writes));
  memset(sn_reads, 0, sizeof(sn_reads));
  memset(read_slots, 0, sizeof(read_slots));
  memset(entry_history, 0, sizeof(entry_history));
  memset(entry_history_next, 0, sizeof(entry_history_next));
  memset(owed, 0, sizeof(owed));
  memset(grants_unused, 0, sizeof(grants_unused));
  fifo_len[0] = fifo_len[1] = 0;
  unact_head = unact_tail = NULL;
  pop_head = pop_tail = NULL;
  window_head = window_tail = NULL;
  fair_head = NULL;
  pending_allocs = 0;
  exit_walking = disable_walking = exit_pending = 0;
  memset(early_beats, 0, sizeof(early_beats));
  mem_log_count = 0;
  memset(&csr, 0, sizeof(csr));
  csr.member = 0xffffu;
  csr.dct_en = 0xfffffu;
  csr.dmt_en = cfg.axi ? 0 : 0xfffffu;
}

int rhn_model_errors(void) { return errors; }

int rhn_model_live(void) {
  int i, live = 0;
  line_t *ln;
  for (i = 0; i < LINE_HASH_SIZE; i++)
    for (ln = line_hash[i]; ln; ln = ln->hash_next) {
      txn_t *t;
      for (t = ln->qh; t; t = t->lnext)
        if (!t->retired && !t->retried) live++;
    }
  return live;
}

int rhn_model_memory_pending(void) {
  int i, pending = 0;
  line_t *ln;
  for (i = 0; i < LINE_HASH_SIZE; i++)
    for (ln = line_hash[i]; ln; ln = ln->hash_next)
      if (ln->wh || ln->sn_busy) pending++;
  return pending;
}

int rhn_model_dir_holders(uint64_t la) { return dir_listed(line_get(la)); }

long rhn_model_path_count(int path) { return path >= 0 && path < 32 ? stat_paths[path] : 0; }

long rhn_model_entry_reuse(int same_requester) { return same_requester ? stat_reuse_same : stat_reuse_other; }

long rhn_model_early_retired(void) { return stat_early_retire; }

int rhn_model_mem_errors(void) { return mem_log_count; }

int rhn_model_mem_error(int index, rhn_log_t *out) {
  if (index < 0 || index >= mem_log_count || index >= MEM_LOG_SIZE) return 0;
  *out = mem_log[index];
  return 1;
}

void rhn_model_mem_errors_clear(void) { mem_log_count = 0; }

int rhn_model_read_slot_return(int slot, int *src, int *txn_id) {
  txn_t *t;
  if (!cfg.axi || slot < 0 || slot >= READ_SLOTS || !(t = read_slots[slot])) return -1;
  *src = t->src;
  *txn_id = t->txn_id;
  return port_sends_data(t);
}

int rhn_model_final_check(void) {
  int i, c, before = errors;
  line_t *ln;
  for (i = 0; i < LINE_HASH_SIZE; i++) {
    for (ln = line_hash[i]; ln; ln = ln->hash_next) {
      txn_t *t;
      for (t = ln->qh; t; t = t->lnext) {
        if (t->retired || t->retried) continue;
        if (t->kind == K_REQ && !t->confirmed && !t->started) {
          fail("%s was neither retried nor served%s", txn_name(t), t->must_retry ? " (it had no reservation)" : "");
          continue;
        }
        fail("%s did not finish: snoops to send %04x, responses %04x, memory read %d sent %d beats %d receipt %d, "
             "responses %x of %x, data beats %d, write beats %d, CompAck %d/%d",
             txn_name(t), t->snp_todo, t->snp_wait, t->mrd, t->mrd_sent, t->mrd_beats, t->mrd_receipt, t->rsp_done,
             t->rsp_want, t->dat_beats, t->wr_beats, t->compack_done, t->compack_want);
      }
      if (ln->wh) fail("line 0x%" PRIx64 ": a memory write was never sent", ln->la);
      if (ln->sn_busy) fail("line 0x%" PRIx64 ": a memory access was never acknowledged", ln->la);
      check_coverage(ln);
      for (c = 0; c < RHN_CLUSTERS; c++)
        if (ln->cst[c] == RHN_CACHE_UD || ln->cst[c] == RHN_CACHE_UC) {
          int other;
          for (other = 0; other < RHN_CLUSTERS; other++)
            if (other != c && ln->cst[other] != RHN_CACHE_I)
              fail("line 0x%" PRIx64 ": cluster %d unique while cluster %d holds a copy", ln->la, c, other);
        }
    }
  }
  for (i = 0; i < RHN_REQUESTERS; i++) {
    int id;
    if (owed[i] > 0) fail("requester %d is still owed %d credit grants", i, owed[i]);
    for (id = 0; id < 256; id++) {
      txn_t *t = by_requester[i][id];
      if (t && t->retired && !t->closed)
        fail("%s retired, and its data never reached the requester (memory beats %d, data beats %d)", txn_name(t),
             t->mrd_beats, t->dat_beats);
    }
  }
  {
    static int occupancy[MAX_SETS];
    memset(occupancy, 0, sizeof(occupancy));
    for (i = 0; i < LINE_HASH_SIZE; i++)
      for (ln = line_hash[i]; ln; ln = ln->hash_next)
        if (ln->present) occupancy[ln->set]++;
    for (i = 0; i <= set_mask; i++)
      if (occupancy[i] > RHN_WAYS) fail("filter set %d holds %d lines", i, occupancy[i]);
  }
  return errors - before;
}

void rhn_model_stats(void) {
  int i;
  printf("model: retries %ld, grants %ld, victims %ld, walker BIs %ld, failed forwards %ld, partial merges %ld\n",
         stat_retry, stat_grant, stat_victims, stat_walk_bi, stat_fwd_fail, stat_ptl_merge);
  if (stat_clean_bytes) printf("model: %ld memory write beats enabled clean bytes\n", stat_clean_bytes);
  if (stat_early_retire || stat_reuse_same || stat_reuse_other)
    printf("model: %ld entries retired before their memory data, %ld reused with data outstanding by the same "
           "requester and %ld by another\n",
           stat_early_retire, stat_reuse_same, stat_reuse_other);
  for (i = 0; i < 32; i++)
    if (stat_paths[i] && path_names[i]) printf("model: path %-28s %ld\n", path_names[i], stat_paths[i]);
}
