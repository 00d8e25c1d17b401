#include "rhn_l2_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAP_SIZE (1 << 16)
#define MAX_STEPS 4

enum { PH_SENT = 1, PH_REFUSED, PH_GRANTED, PH_COMPLETE, PH_DBID };
enum { ANS_RESP, ANS_DATA, ANS_FWD };

typedef struct {
  int used;
  uint64_t addr;
  int state;
  uint8_t data[L2M_LINE_BYTES];
  int mshr;
  int wb;
  int head, tail;
  int mru_possible;
  int victim_pending, victim_state, victim_snooped;
  int victim_kind;
  int victim_alt, alt_state, alt_snooped, alt_kind;
  int hit_alt, hit_slot, hit_state, hit_opcode;
  uint8_t hit_data[L2M_LINE_BYTES];
  uint8_t victim_data[L2M_LINE_BYTES];
  uint8_t alt_data[L2M_LINE_BYTES];
  int gone_valid, gone_writeback, gone_snooped, gone_released;
  long gone_freed;
  uint8_t gone_data[L2M_LINE_BYTES];
} line_t;

typedef struct {
  int live, op, next, performed, exp_error, mshr;
  uint64_t line, be;
  uint8_t data[L2M_LINE_BYTES];
  uint8_t exp_data[L2M_LINE_BYTES];
} slot_t;

typedef struct {
  int live, opcode, slot, phase, resent, p_crd_type, home;
  uint64_t line;
  int cd_beats, rsd, dsr_beats, comp;
  int resp, error, error_code, ack_tgt, dbid, sender;
  int lost, filled;
  uint8_t data[L2M_LINE_BYTES];
} mshr_t;

typedef struct {
  int live, writeback, phase, resent, p_crd_type, home;
  uint64_t line;
  int leave_state, snooped, released, tgt, dbid, beats;
  long created;
  uint8_t data[L2M_LINE_BYTES];
} wb_t;

/* what the cache has sent for a snoop before its order is fixed */
typedef struct {
  int has_rsp, kind, resp, fwd_state, resp_err;
  int has_beat, beat_kind, beat_resp, beat_err, data_id;
  uint8_t beat[L2M_BEAT_BYTES];
} observed_t;

typedef struct {
  int live, committed, deferred;
  observed_t seen;
  long arrived;
  l2m_snp_t snp;
  int kind, resp, fwd_state, resp_err;
  int rsp_left, dat_beats_left, dat_opcode;
  uint8_t data[L2M_LINE_BYTES];
} snoop_t;

typedef struct {
  int kind, resp, fwd_state, resp_err, next_state, log_code, from_wb;
  uint8_t data[L2M_LINE_BYTES];
} answer_t;

static l2m_cfg_t cfg;
static int set_bits;
static line_t *lines;
static int *set_used, *set_owed, *set_ahead, *set_reserved, *set_spare;
static slot_t slots[L2M_SLOTS];
static mshr_t mshrs[L2M_MSHRS];
static wb_t wbs[L2M_WB];
static snoop_t snoops[L2M_SNOOPS];
static int grant_count[L2M_HOMES];
static int retry_list[L2M_HOMES][L2M_MSHRS + L2M_WB];
static int retry_len[L2M_HOMES];
static int flush_active, walk_started;
static l2m_err_log_t err_log;
static uint64_t now, err_cycle;
static int errors;
static long counts[L2M_EV_COUNT];
static long events;

static void settle_line(uint64_t addr, const snoop_t *except);
static int nothing_received(const mshr_t *mshr);
static void array_answer(int opcode, int state, answer_t *answer);

static void fail(const char *format, ...) {
  va_list args;
  errors++;
  if (errors > 50) return;
  fprintf(stderr, "L2 MODEL ERROR: cycle %llu ", (unsigned long long)now);
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
}

static void trace(const char *format, ...) {
  va_list args;
  if (!cfg.trace) return;
  fprintf(stderr, "l2m: ");
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
}

static void log_error(int code, int node, int txn_id, int id, uint64_t line) {
  err_log.count++;
  if (err_log.valid) {
    err_log.overflow = 1;
    if (now == err_cycle) err_log.same_cycle = 1;
    return;
  }
  err_cycle = now;
  err_log.valid = 1;
  err_log.code = code;
  err_log.node = node;
  err_log.txn_id = txn_id;
  err_log.id = id;
  err_log.line = line;
}

/* line map */

static line_t *find_line(uint64_t addr, int create) {
  uint32_t index = (uint32_t)((addr * 0x9e3779b97f4a7c15ull) >> 48) & (MAP_SIZE - 1);
  int probes;
  for (probes = 0; probes < MAP_SIZE; probes++) {
    line_t *line = &lines[index];
    if (!line->used) {
      if (!create) return NULL;
      memset(line, 0, sizeof(*line));
      line->used = 1;
      line->addr = addr;
      line->mshr = -1;
      line->wb = -1;
      line->head = -1;
      line->tail = -1;
      return line;
    }
    if (line->addr == addr) return line;
    index = (index + 1) & (MAP_SIZE - 1);
  }
  fail("line map full");
  exit(2);
}

static int set_of(uint64_t addr) { return (int)(addr & (uint64_t)(cfg.num_sets - 1)); }

static int home_of(uint64_t addr) { return (int)(addr & 7); }

static int home_index(int node) {
  int i;
  for (i = 0; i < L2M_HOMES; i++)
    if (cfg.home_nids[i] == node) return i;
  return -1;
}

static int valid_state(int state) { return state == L2M_SC || state == L2M_UC || state == L2M_UD || state == L2M_SD; }

static void set_state(line_t *line, int state) {
  int set = set_of(line->addr);
  if (line->state != L2M_I && state == L2M_I) set_used[set]--;
  if (line->state == L2M_I && state != L2M_I) set_used[set]++;
  if (line->state == L2M_R && state != L2M_R) set_reserved[set]--;
  if (line->state != L2M_R && state == L2M_R && ++set_reserved[set] == L2M_WAYS) counts[L2M_EV_SET_RESERVED]++;
  line->state = state;
}

static void merge(uint8_t *line_data, const uint8_t *store, uint64_t be) {
  int i;
  for (i = 0; i < L2M_LINE_BYTES; i++)
    if ((be >> i) & 1) line_data[i] = store[i];
}

static int first_pending(const line_t *line) {
  int index = line->head;
  while (index >= 0 && slots[index].performed) index = slots[index].next;
  return index;
}

/* a way is held while an MSHR of its line keeps the line valid in the array */
static int line_held(const line_t *line) { return line->mshr >= 0 && line->state != L2M_I; }

void l2m_init(const l2m_cfg_t *config) {
  cfg = *config;
  for (set_bits = 0; (1 << set_bits) < cfg.num_sets; set_bits++) {
  }
  if ((1 << set_bits) != cfg.num_sets) {
    fail("set count %d is not a power of two", cfg.num_sets);
    exit(2);
  }
  free(lines);
  free(set_used);
  free(set_owed);
  free(set_ahead);
  free(set_reserved);
  free(set_spare);
  lines = (line_t *)calloc(MAP_SIZE, sizeof(line_t));
  set_used = (int *)calloc((size_t)cfg.num_sets, sizeof(int));
  set_owed = (int *)calloc((size_t)cfg.num_sets, sizeof(int));
  set_ahead = (int *)calloc((size_t)cfg.num_sets, sizeof(int));
  set_reserved = (int *)calloc((size_t)cfg.num_sets, sizeof(int));
  set_spare = (int *)calloc((size_t)cfg.num_sets, sizeof(int));
  errors = 0;
  memset(counts, 0, sizeof(counts));
  l2m_reset();
}

void l2m_cycle(uint64_t cycle) { now = cycle; }

void l2m_reset(void) {
  memset(lines, 0, MAP_SIZE * sizeof(line_t));
  memset(set_used, 0, (size_t)cfg.num_sets * sizeof(int));
  memset(set_owed, 0, (size_t)cfg.num_sets * sizeof(int));
  memset(set_ahead, 0, (size_t)cfg.num_sets * sizeof(int));
  memset(set_reserved, 0, (size_t)cfg.num_sets * sizeof(int));
  memset(set_spare, 0, (size_t)cfg.num_sets * sizeof(int));
  memset(slots, 0, sizeof(slots));
  memset(mshrs, 0, sizeof(mshrs));
  memset(wbs, 0, sizeof(wbs));
  memset(snoops, 0, sizeof(snoops));
  memset(grant_count, 0, sizeof(grant_count));
  memset(retry_len, 0, sizeof(retry_len));
  memset(&err_log, 0, sizeof(err_log));
  flush_active = 0;
  walk_started = 0;
}

/* cluster port */

void l2m_request(int id, int op, uint64_t addr, uint64_t be, const uint8_t *data) {
  slot_t *slot = &slots[id & (L2M_SLOTS - 1)];
  line_t *line;
  if (slot->live) {
    log_error(L2M_ERR_ID_IN_USE, cfg.cluster_id, 0, id, addr);
    trace("request %d dropped, slot in use", id);
    return;
  }
  memset(slot, 0, sizeof(*slot));
  slot->live = 1;
  slot->op = op;
  slot->line = addr;
  slot->be = op == L2M_STORE ? be : 0;
  slot->next = -1;
  slot->mshr = -1;
  if (data) memcpy(slot->data, data, L2M_LINE_BYTES);
  line = find_line(addr, 1);
  if (line->tail >= 0) slots[line->tail].next = id;
  else line->head = id;
  line->tail = id;
  if (l2m_slots_live() == L2M_SLOTS) counts[L2M_EV_SLOTS_FULL]++;
  if (line->wb >= 0 && (wbs[line->wb].phase == PH_REFUSED || wbs[line->wb].phase == PH_GRANTED || wbs[line->wb].resent))
    counts[L2M_EV_WB_RETRIED_WAIT]++;
  trace("request %d op %d line %llx", id, op, (unsigned long long)addr);
}

static int hit_possible(const line_t *line, int state, const slot_t *slot) {
  if (line->mshr >= 0 || line->wb >= 0 || line->victim_pending) return 0;
  if (slot->op == L2M_LOAD) return valid_state(state);
  if (slot->op == L2M_STORE) return state == L2M_UC || state == L2M_UD;
  return 0;
}

static void perform_hit(line_t *line, slot_t *slot) {
  line->victim_alt = 0;
  line->hit_alt = 0;
  if (slot->op == L2M_STORE) {
    merge(line->data, slot->data, slot->be);
    set_state(line, L2M_UD);
  }
  memcpy(slot->exp_data, line->data, L2M_LINE_BYTES);
  slot->exp_error = 0;
  slot->performed = 1;
  counts[L2M_EV_HIT]++;
}

static int mshr_whole(const mshr_t *mshr) {
  if (mshr->error && mshr->comp) return 1;
  if (mshr->comp) return 1;
  if (mshr->cd_beats == 3) return 1;
  return mshr->rsd && mshr->dsr_beats == 3;
}

static void fill_result(const mshr_t *mshr, const line_t *line, const slot_t *slot, int *state, uint8_t *data) {
  *state = line->state;
  memcpy(data, line->data, L2M_LINE_BYTES);
  if (mshr->error) {
    if (mshr->opcode == L2M_REQ_READ_SHARED || mshr->opcode == L2M_REQ_READ_UNIQUE || mshr->lost) *state = L2M_I;
    return;
  }
  switch (mshr->opcode) {
  case L2M_REQ_READ_SHARED:
    *state = L2M_SC;
    memcpy(data, mshr->data, L2M_LINE_BYTES);
    break;
  case L2M_REQ_READ_UNIQUE:
  case L2M_REQ_MAKE_READ_UNIQUE:
    if (!mshr->comp) memcpy(data, mshr->data, L2M_LINE_BYTES);
    merge(data, slot->data, slot->be);
    *state = L2M_UD;
    break;
  default:
    break;
  }
}

static int read_opcode(int opcode);

static void free_mshr(mshr_t *mshr) {
  line_t *line = find_line(mshr->line, 1);
  line->mshr = -1;
  mshr->live = 0;
}

static void perform_fill(mshr_t *mshr) {
  line_t *line = find_line(mshr->line, 1);
  slot_t *slot = &slots[mshr->slot];
  int state;
  uint8_t data[L2M_LINE_BYTES];
  fill_result(mshr, line, slot, &state, data);
  line->victim_alt = 0;
  line->hit_alt = 0;
  if (line->state == L2M_R && state == L2M_R) state = L2M_I;
  set_state(line, state);
  memcpy(line->data, data, L2M_LINE_BYTES);
  slot->exp_error = mshr->error;
  memcpy(slot->exp_data, data, L2M_LINE_BYTES);
  slot->performed = 1;
  mshr->filled = 1;
  if (!read_opcode(mshr->opcode)) free_mshr(mshr);
  counts[mshr->error ? L2M_EV_ERROR_FILL : L2M_EV_FILL]++;
  trace("fill mshr %ld line %llx state %d error %d", (long)(mshr - mshrs), (unsigned long long)mshr->line, state,
        mshr->error);
}

static int read_opcode(int opcode) {
  return opcode == L2M_REQ_READ_SHARED || opcode == L2M_REQ_READ_UNIQUE || opcode == L2M_REQ_MAKE_READ_UNIQUE;
}

void l2m_response(int id, int error, const uint8_t *data) {
  slot_t *slot = &slots[id & (L2M_SLOTS - 1)];
  line_t *line;
  if (!slot->live) {
    fail("response for ID %d, which has no live request", id);
    return;
  }
  settle_line(slot->line, NULL);
  line = find_line(slot->line, 1);
  trace("response %d line %llx error %d", id, (unsigned long long)slot->line, error);
  if (line->head != id) {
    fail("response for ID %d of line %llx ahead of ID %d, accepted earlier", id, (unsigned long long)slot->line,
         line->head);
    return;
  }
  if (!slot->performed) {
    if (line->mshr >= 0 && mshrs[line->mshr].slot == id) {
      mshr_t *mshr = &mshrs[line->mshr];
      if (mshr->phase != PH_COMPLETE) {
        fail("response for ID %d before its completion is whole (MSHR %d)", id, line->mshr);
        return;
      }
      perform_fill(mshr);
    } else if (hit_possible(line, line->state, slot)) {
      perform_hit(line, slot);
    } else if (line->hit_alt && line->hit_slot == id && hit_possible(line, line->hit_state, slot)) {
      answer_t answer;
      set_state(line, line->hit_state);
      memcpy(line->data, line->hit_data, L2M_LINE_BYTES);
      perform_hit(line, slot);
      array_answer(line->hit_opcode, line->state, &answer);
      set_state(line, answer.next_state);
      counts[L2M_EV_SNOOP_REORDER]++;
      trace("response %d was performed ahead of the snoop before it", id);
    } else {
      fail("response for ID %d op %d on line %llx in state %d, which needs a transaction first (MSHR %d, buffer %d)", id,
           slot->op, (unsigned long long)slot->line, line->state, line->mshr, line->wb);
      return;
    }
  }
  if (error != slot->exp_error) fail("response for ID %d has error %d, expected %d", id, error, slot->exp_error);
  else if (!error && slot->op == L2M_LOAD && data && memcmp(data, slot->exp_data, L2M_LINE_BYTES) != 0)
    fail("Load ID %d of line %llx returned data other than the latest", id, (unsigned long long)slot->line);
  line->head = slot->next;
  if (line->head < 0) line->tail = -1;
  slot->live = 0;
}

/* snoops */

static int kept_encoding(int state) {
  switch (state) {
  case L2M_SC:
    return L2M_RESP_SC;
  case L2M_UC:
  case L2M_UD:
    return L2M_RESP_UC;
  case L2M_SD:
    return L2M_RESP_SD;
  default:
    return L2M_RESP_I;
  }
}

static int forwarding(int opcode) { return opcode >= L2M_SNP_SHARED_FWD && opcode <= L2M_SNP_UNIQUE_FWD && opcode != 0x15 && opcode != 0x16; }

static int known_snoop(int opcode) {
  return (opcode >= 0x01 && opcode <= 0x04) || (opcode >= 0x07 && opcode <= 0x0a) || forwarding(opcode);
}

static void set_answer(answer_t *answer, int kind, int resp, int fwd_state, int next_state) {
  answer->kind = kind;
  answer->resp = resp;
  answer->fwd_state = fwd_state;
  answer->next_state = next_state;
}

/* snoopee table: the answer and state after, from the state in the array */
static void array_answer(int opcode, int state, answer_t *answer) {
  answer->resp_err = L2M_ERR_OK;
  answer->log_code = 0;
  answer->from_wb = 0;
  if (!known_snoop(opcode)) {
    set_answer(answer, ANS_RESP, kept_encoding(state), 0, state);
    answer->resp_err = L2M_ERR_NDERR;
    answer->log_code = L2M_ERR_SNOOP_OPCODE;
    return;
  }
  if (!valid_state(state)) {
    set_answer(answer, ANS_RESP, L2M_RESP_I, 0, state);
    return;
  }
  if (forwarding(opcode) && state == L2M_SC) {
    set_answer(answer, ANS_RESP, L2M_RESP_I, 0, L2M_I);
    answer->log_code = L2M_ERR_SNOOP_STATE;
    return;
  }
  switch (opcode) {
  case L2M_SNP_CLEAN:
  case L2M_SNP_NOT_SHARED_DIRTY:
  case L2M_SNP_SHARED:
    if (state == L2M_SC || state == L2M_UC) set_answer(answer, ANS_RESP, L2M_RESP_SC, 0, L2M_SC);
    else set_answer(answer, ANS_DATA, L2M_RESP_SC_PD, 0, L2M_SC);
    break;
  case L2M_SNP_CLEAN_FWD:
  case L2M_SNP_NOT_SHARED_DIRTY_FWD:
  case L2M_SNP_SHARED_FWD:
    if (state == L2M_UC) set_answer(answer, ANS_FWD, L2M_RESP_SC, L2M_RESP_SC, L2M_SC);
    else set_answer(answer, ANS_FWD, L2M_RESP_SD, L2M_RESP_SC, L2M_SD);
    break;
  case L2M_SNP_UNIQUE:
  case L2M_SNP_CLEAN_INVALID:
    if (state == L2M_UD || state == L2M_SD) set_answer(answer, ANS_DATA, L2M_RESP_I_PD, 0, L2M_I);
    else set_answer(answer, ANS_RESP, L2M_RESP_I, 0, L2M_I);
    break;
  case L2M_SNP_UNIQUE_FWD:
    if (state == L2M_UC) set_answer(answer, ANS_FWD, L2M_RESP_I, L2M_RESP_UC, L2M_I);
    else set_answer(answer, ANS_FWD, L2M_RESP_I, L2M_RESP_UD_PD, L2M_I);
    break;
  case L2M_SNP_ONCE:
    if (state == L2M_UD) set_answer(answer, ANS_DATA, L2M_RESP_UC, 0, L2M_UD);
    else if (state == L2M_SD) set_answer(answer, ANS_DATA, L2M_RESP_SD, 0, L2M_SD);
    else set_answer(answer, ANS_RESP, kept_encoding(state), 0, state);
    break;
  case L2M_SNP_ONCE_FWD:
    if (state == L2M_SD) set_answer(answer, ANS_FWD, L2M_RESP_SD, L2M_RESP_I, L2M_SD);
    else set_answer(answer, ANS_FWD, L2M_RESP_UC, L2M_RESP_I, state);
    break;
  case L2M_SNP_CLEAN_SHARED:
    if (state == L2M_UD) set_answer(answer, ANS_DATA, L2M_RESP_UC_PD, 0, L2M_UC);
    else if (state == L2M_SD) set_answer(answer, ANS_DATA, L2M_RESP_SC_PD, 0, L2M_SC);
    else set_answer(answer, ANS_RESP, kept_encoding(state), 0, state);
    break;
  default:
    set_answer(answer, ANS_RESP, L2M_RESP_I, 0, L2M_I);
    break;
  }
}

/* the answer of a line in the buffer: a WriteBack gives its data to the first snoop only */
static void buffer_answer(int opcode, int writeback, int snooped, answer_t *answer) {
  answer->resp_err = L2M_ERR_OK;
  answer->log_code = known_snoop(opcode) ? 0 : L2M_ERR_SNOOP_OPCODE;
  if (!known_snoop(opcode)) answer->resp_err = L2M_ERR_NDERR;
  answer->from_wb = 1;
  if (writeback && !snooped && known_snoop(opcode)) set_answer(answer, ANS_DATA, L2M_RESP_I_PD, 0, L2M_I);
  else set_answer(answer, ANS_RESP, L2M_RESP_I, 0, L2M_I);
}

/* candidate orders: the snoop before or after the line's next fill and hits */
typedef struct {
  int steps;
  int victim;
  int before_leave;
  int gone;
  int after_release;
  int state;
  uint8_t data[L2M_LINE_BYTES];
  answer_t answer;
} candidate_t;

static int pending_misses_in_set(int set, const line_t *except) {
  int i, count = 0;
  for (i = 0; i < L2M_SLOTS; i++) {
    const line_t *line;
    if (!slots[i].live || slots[i].performed || set_of(slots[i].line) != set) continue;
    line = find_line(slots[i].line, 0);
    if (!line || line == except || line->head != i) continue;
    if (line->mshr < 0 && line->wb < 0 && !line->victim_pending && line->state == L2M_I &&
        (slots[i].op == L2M_LOAD || slots[i].op == L2M_STORE))
      count++;
  }
  return count;
}

static int pending_miss_in_set(int set, const line_t *except) { return pending_misses_in_set(set, except) > 0; }

/* a maintenance request writes back or evicts its own line first */
static int maintenance_leaves(const line_t *line, const slot_t *slot) {
  return slot->op == L2M_CLEAN_INVALID || (slot->op == L2M_CLEAN_SHARED && (line->state == L2M_UD || line->state == L2M_SD));
}

/* a buffer entry freed since the snoop arrived may still have answered it, because the pass can come first */
static int add_gone(const line_t *line, long arrived, int opcode, candidate_t *list, int count) {
  if (!line->gone_valid || arrived > line->gone_freed) return count;
  buffer_answer(opcode, line->gone_writeback, line->gone_snooped || line->gone_released, &list[count].answer);
  memcpy(list[count].answer.data, line->gone_data, L2M_LINE_BYTES);
  list[count].gone = 1;
  return count + 1;
}

static int build_candidates(const line_t *line, long arrived, int opcode, candidate_t *list) {
  int count = 0, state = line->state, steps, slot_index = line->head;
  uint8_t data[L2M_LINE_BYTES];
  memcpy(data, line->data, L2M_LINE_BYTES);
  memset(list, 0, sizeof(candidate_t) * (MAX_STEPS + 5));

  if (line->wb >= 0) {
    const wb_t *wb = &wbs[line->wb];
    buffer_answer(opcode, wb->writeback, wb->snooped || wb->released, &list[0].answer);
    memcpy(list[0].answer.data, wb->data, L2M_LINE_BYTES);
    count = 1;
    /* after CompDBIDResp the CopyBackWrData may have been released ahead of the snoop's pass */
    if (wb->writeback && !wb->snooped && !wb->released && wb->phase == PH_DBID) {
      buffer_answer(opcode, 1, 1, &list[1].answer);
      list[1].after_release = 1;
      count = 2;
    }
    /* the buffer entry was made after the snoop arrived, so the snoop may have met the line in the array, as long
       as the line then still left by the same message */
    if (wb->created > arrived && !wb->snooped && wb->phase != PH_DBID) {
      array_answer(opcode, wb->leave_state, &list[1].answer);
      memcpy(list[1].answer.data, wb->data, L2M_LINE_BYTES);
      if (valid_state(list[1].answer.next_state) &&
          (list[1].answer.next_state == L2M_UD || list[1].answer.next_state == L2M_SD) == wb->writeback) {
        list[1].before_leave = 1;
        count = 2;
      }
    }
    return add_gone(line, arrived, opcode, list, count);
  }
  if (line->victim_pending) {
    list[0].steps = 0;
    list[0].victim = 0;
    buffer_answer(opcode, line->victim_state == L2M_UD || line->victim_state == L2M_SD, line->victim_snooped,
                  &list[0].answer);
    memcpy(list[0].answer.data, line->victim_data, L2M_LINE_BYTES);
    return add_gone(line, arrived, opcode, list, 1);
  }

  for (steps = 0; steps <= MAX_STEPS; steps++) {
    list[count].steps = steps;
    list[count].victim = 0;
    list[count].state = state;
    memcpy(list[count].data, data, L2M_LINE_BYTES);
    if (state == L2M_R) {
      array_answer(opcode, L2M_I, &list[count].answer);
      list[count].answer.next_state = L2M_R;
    } else {
      array_answer(opcode, state, &list[count].answer);
    }
    memcpy(list[count].answer.data, data, L2M_LINE_BYTES);
    count++;

    if (line->mshr >= 0) {
      const mshr_t *mshr = &mshrs[line->mshr];
      if (steps > 0 || mshr->phase != PH_COMPLETE || mshr->filled) break;
      fill_result(mshr, line, &slots[mshr->slot], &state, data);
      if (state == L2M_R) state = L2M_I;
      list[count].steps = 1;
      list[count].victim = 0;
      list[count].state = state;
      memcpy(list[count].data, data, L2M_LINE_BYTES);
      array_answer(opcode, state, &list[count].answer);
      memcpy(list[count].answer.data, data, L2M_LINE_BYTES);
      count++;
      break;
    }
    while (slot_index >= 0 && slots[slot_index].performed) slot_index = slots[slot_index].next;
    if (slot_index < 0 || !hit_possible(line, state, &slots[slot_index])) break;
    if (slots[slot_index].op == L2M_STORE) {
      merge(data, slots[slot_index].data, slots[slot_index].be);
      state = L2M_UD;
    }
    slot_index = slots[slot_index].next;
  }

  if (valid_state(line->state) && line->mshr < 0) {
    int set = set_of(line->addr), head = first_pending(line), kind = 0;
    if (set_owed[set] > 0 || (set_used[set] == L2M_WAYS && pending_miss_in_set(set, line))) kind = 1;
    else if (flush_active || (head >= 0 && maintenance_leaves(line, &slots[head]))) kind = 2;
    if (kind) {
      list[count].steps = 0;
      list[count].victim = kind;
      list[count].state = line->state;
      memcpy(list[count].data, line->data, L2M_LINE_BYTES);
      buffer_answer(opcode, line->state == L2M_UD || line->state == L2M_SD, 0, &list[count].answer);
      memcpy(list[count].answer.data, line->data, L2M_LINE_BYTES);
      count++;
    }
  }
  return add_gone(line, arrived, opcode, list, count);
}

static void victim_accounting(int set, int kind) {
  if (kind != 1) return;
  if (set_owed[set] > 0) set_owed[set]--;
  else set_ahead[set]++;
}

static void take_victim(line_t *line, int kind) {
  victim_accounting(set_of(line->addr), kind);
  line->victim_pending = 1;
  line->victim_kind = kind;
  line->victim_state = line->state;
  line->victim_snooped = 0;
  memcpy(line->victim_data, line->data, L2M_LINE_BYTES);
  set_state(line, L2M_I);
  counts[L2M_EV_VICTIM]++;
}

static int same_answer(const answer_t *a, const answer_t *b) {
  return a->kind == b->kind && a->resp == b->resp && a->fwd_state == b->fwd_state && a->resp_err == b->resp_err &&
         (a->kind == ANS_RESP || memcmp(a->data, b->data, L2M_LINE_BYTES) == 0);
}

static void commit_snoop(snoop_t *snoop, const candidate_t *chosen, const candidate_t *alternative) {
  line_t *line = find_line(snoop->snp.line, 1);
  int i;
  const answer_t *answer = &chosen->answer;

  /* situations the directed tests must show */
  if (line->mshr >= 0 && !nothing_received(&mshrs[line->mshr])) counts[L2M_EV_SNOOP_FILL]++;
  if (flush_active) counts[L2M_EV_FLUSH_SNOOP]++;
  if (forwarding(snoop->snp.opcode) && (answer->from_wb || chosen->victim || chosen->before_leave))
    counts[L2M_EV_SNOOP_FWD_WB]++;
  if (chosen->gone) counts[L2M_EV_SNOOP_WB_FREED]++;
  if (chosen->after_release) counts[L2M_EV_SNOOP_WB_RELEASED]++;
  if (answer->from_wb && !chosen->gone && line->wb >= 0 && wbs[line->wb].writeback &&
      (wbs[line->wb].phase == PH_REFUSED || wbs[line->wb].phase == PH_GRANTED || wbs[line->wb].resent))
    counts[L2M_EV_SNOOP_WB_RETRIED]++;

  /* a victim that left before the snoop can give the same answer as the array, and its message tells later */
  if (!chosen->victim && alternative) {
    line->victim_alt = 1;
    line->alt_state = line->state;
    line->alt_snooped = alternative->answer.kind == ANS_DATA;
    line->alt_kind = alternative->victim;
    memcpy(line->alt_data, line->data, L2M_LINE_BYTES);
  }
  if (chosen->victim) take_victim(line, chosen->victim);
  if (chosen->before_leave) {
    wbs[line->wb].leave_state = answer->next_state;
    if (answer->log_code) log_error(answer->log_code, snoop->snp.src, snoop->snp.txn_id, 0, snoop->snp.line);
    snoop->committed = 1;
    snoop->kind = answer->kind;
    snoop->resp = answer->resp;
    snoop->fwd_state = answer->fwd_state;
    snoop->resp_err = answer->resp_err;
    memcpy(snoop->data, answer->data, L2M_LINE_BYTES);
    snoop->rsp_left = answer->kind != ANS_DATA;
    snoop->dat_beats_left = answer->kind == ANS_RESP ? 0 : 3;
    counts[L2M_EV_SNOOP_REORDER]++;
    return;
  }
  for (i = 0; i < chosen->steps; i++) {
    if (line->mshr >= 0) {
      perform_fill(&mshrs[line->mshr]);
    } else {
      int index = line->head;
      while (index >= 0 && slots[index].performed) index = slots[index].next;
      if (index >= 0) perform_hit(line, &slots[index]);
    }
  }
  if (chosen->steps) counts[L2M_EV_SNOOP_REORDER]++;
  trace("snoop txn %d line %llx answered kind %d resp %d after %d steps%s", snoop->snp.txn_id,
        (unsigned long long)snoop->snp.line, answer->kind, answer->resp, chosen->steps,
        chosen->victim ? " from the buffer" : "");

  snoop->committed = 1;
  snoop->kind = answer->kind;
  snoop->resp = answer->resp;
  snoop->fwd_state = answer->fwd_state;
  snoop->resp_err = answer->resp_err;
  memcpy(snoop->data, answer->data, L2M_LINE_BYTES);
  snoop->rsp_left = answer->kind != ANS_DATA;
  snoop->dat_beats_left = answer->kind == ANS_RESP ? 0 : 3;
  snoop->dat_opcode = answer->kind == ANS_DATA ? L2M_DAT_SNP_RESP_DATA : L2M_DAT_COMP_DATA;
  if (answer->log_code) log_error(answer->log_code, snoop->snp.src, snoop->snp.txn_id, 0, snoop->snp.line);
  counts[answer->from_wb || chosen->victim ? L2M_EV_SNOOP_WB : answer->kind == ANS_FWD ? L2M_EV_SNOOP_FWD : L2M_EV_SNOOP]++;

  if (answer->from_wb || chosen->victim) {
    if (answer->kind == ANS_DATA) {
      if (chosen->gone) line->gone_snooped = 1;
      else if (line->wb >= 0) wbs[line->wb].snooped = 1;
      else line->victim_snooped = 1;
    }
    return;
  }
  if (line->state == L2M_R) return;
  if (answer->next_state == L2M_I && line->mshr >= 0 && mshrs[line->mshr].opcode == L2M_REQ_MAKE_READ_UNIQUE &&
      !mshrs[line->mshr].filled && valid_state(line->state)) {
    mshrs[line->mshr].lost = 1;
    set_state(line, L2M_R);
    counts[L2M_EV_MRU_LOST]++;
    if (snoop->snp.opcode == L2M_SNP_UNIQUE) counts[L2M_EV_MRU_LOST_UNIQUE]++;
    return;
  }
  if (answer->next_state == L2M_I && line->mshr < 0 && first_pending(line) >= 0 && slots[first_pending(line)].op == L2M_STORE &&
      (line->state == L2M_SC || line->state == L2M_SD))
    line->mru_possible = 1;

  /* a miss of the set seen owing a victim may have taken this way instead, so its victim becomes optional */
  if (answer->next_state == L2M_I && valid_state(line->state) && set_owed[set_of(line->addr)] > 0) {
    set_owed[set_of(line->addr)]--;
    set_spare[set_of(line->addr)]++;
  }
  set_state(line, answer->next_state);
}

static snoop_t *find_snoop(int src, int txn_id) {
  int i;
  for (i = 0; i < L2M_SNOOPS; i++)
    if (snoops[i].live && snoops[i].snp.src == src && snoops[i].snp.txn_id == txn_id) return &snoops[i];
  return NULL;
}

static snoop_t *find_forward(int fwd_nid, int fwd_txn_id, int home_nid, int dbid) {
  int i;
  for (i = 0; i < L2M_SNOOPS; i++)
    if (snoops[i].live && forwarding(snoops[i].snp.opcode) && snoops[i].snp.fwd_nid == fwd_nid &&
        snoops[i].snp.fwd_txn_id == fwd_txn_id && snoops[i].snp.src == home_nid && snoops[i].snp.txn_id == dbid)
      return &snoops[i];
  return NULL;
}

static int fits(const answer_t *answer, const observed_t *seen) {
  if (seen->has_rsp && (answer->kind != seen->kind || answer->resp != seen->resp || answer->resp_err != seen->resp_err ||
                        (seen->kind == ANS_FWD && answer->fwd_state != seen->fwd_state)))
    return 0;
  if (seen->has_beat) {
    if (answer->kind != seen->beat_kind || answer->resp_err != seen->beat_err) return 0;
    if (seen->beat_kind == ANS_FWD ? answer->fwd_state != seen->beat_resp : answer->resp != seen->beat_resp) return 0;
    if (memcmp(seen->beat, answer->data + L2M_BEAT_BYTES * (seen->data_id & 1), L2M_BEAT_BYTES) != 0) return 0;
  }
  return 1;
}

/* the first message of a snoop fixes the order in which its pass met the line, except that a SnpRespFwded
   that fits orders with different data waits for its CompData or for the next event of the line */
static void first_message(snoop_t *snoop, const observed_t *seen, int may_defer) {
  candidate_t list[MAX_STEPS + 5];
  line_t *line = find_line(snoop->snp.line, 1);
  int count, i, pick = -1;
  settle_line(snoop->snp.line, snoop);
  count = build_candidates(line, snoop->arrived, snoop->snp.opcode, list);
  for (i = 0; i < count && pick < 0; i++)
    if (fits(&list[i].answer, seen)) pick = i;
  if (pick < 0) {
    fail("snoop %#x txn %d of line %llx in state %d: answer kind %d resp %d fwd %d err %d fits no order (expected kind "
         "%d resp %d fwd %d err %d)",
         snoop->snp.opcode, snoop->snp.txn_id, (unsigned long long)snoop->snp.line, line->state, seen->kind, seen->resp,
         seen->fwd_state, seen->resp_err, list[0].answer.kind, list[0].answer.resp, list[0].answer.fwd_state,
         list[0].answer.resp_err);
    pick = 0;
  }
  if (may_defer && !seen->has_beat && seen->kind == ANS_FWD) {
    for (i = pick + 1; i < count; i++)
      if (fits(&list[i].answer, seen) && memcmp(list[i].answer.data, list[pick].answer.data, L2M_LINE_BYTES) != 0) {
        snoop->deferred = 1;
        snoop->seen = *seen;
        return;
      }
  }
  for (i = pick + 1; i < count; i++)
    if (list[i].victim && list[pick].steps == 0 && same_answer(&list[i].answer, &list[pick].answer)) break;
  snoop->deferred = 0;
  {
    /* a waiting hit may also have gone first with the same answer, and its response will tell */
    int hit_first = list[pick].steps == 0 && !list[pick].victim && line->mshr < 0 && count > pick + 1 &&
                    list[pick + 1].steps == 1 && !list[pick + 1].victim && fits(&list[pick + 1].answer, seen);
    int state_before = line->state;
    uint8_t data_before[L2M_LINE_BYTES];
    memcpy(data_before, line->data, L2M_LINE_BYTES);
    commit_snoop(snoop, &list[pick], i < count ? &list[i] : NULL);
    line->hit_alt = hit_first;
    if (hit_first) {
      line->hit_slot = first_pending(line);
      line->hit_state = state_before;
      line->hit_opcode = snoop->snp.opcode;
      memcpy(line->hit_data, data_before, L2M_LINE_BYTES);
    }
  }
  if (seen->has_rsp) snoop->rsp_left = 0;
}

static void settle_line(uint64_t addr, const snoop_t *except) {
  int i;
  for (i = 0; i < L2M_SNOOPS; i++) {
    snoop_t *snoop = &snoops[i];
    if (snoop->live && snoop->deferred && snoop != except && snoop->snp.line == addr) {
      observed_t seen = snoop->seen;
      snoop->deferred = 0;
      first_message(snoop, &seen, 0);
    }
  }
}

static void retire_snoop(snoop_t *snoop) {
  if (snoop->rsp_left == 0 && snoop->dat_beats_left == 0) snoop->live = 0;
}

void l2m_rxsnp(const l2m_snp_t *snp) {
  int i;
  for (i = 0; i < L2M_SNOOPS; i++) {
    if (snoops[i].live) continue;
    memset(&snoops[i], 0, sizeof(snoops[i]));
    snoops[i].live = 1;
    snoops[i].arrived = ++events;
    snoops[i].snp = *snp;
    find_line(snp->line, 1);
    trace("snoop %#x txn %d line %llx", snp->opcode, snp->txn_id, (unsigned long long)snp->line);
    return;
  }
  fail("more than %d snoops outstanding", L2M_SNOOPS);
}

/* a snoop that has arrived but not been answered may already have passed, and a request of its line that
   fits only the state after it shows that it did */
static int apply_pending_snoop(uint64_t addr) {
  int i, oldest = -1;
  candidate_t list[MAX_STEPS + 5];
  for (i = 0; i < L2M_SNOOPS; i++)
    if (snoops[i].live && !snoops[i].committed && !snoops[i].deferred && snoops[i].snp.line == addr &&
        (oldest < 0 || snoops[i].arrived < snoops[oldest].arrived))
      oldest = i;
  if (oldest < 0) return 0;
  build_candidates(find_line(addr, 1), snoops[oldest].arrived, snoops[oldest].snp.opcode, list);
  commit_snoop(&snoops[oldest], &list[0], NULL);
  trace("snoop txn %d taken as passed ahead of a request", snoops[oldest].snp.txn_id);
  return 1;
}

/* requests sent */

static void check_common(const l2m_req_t *req) {
  if (req->src != cfg.cluster_id) fail("TXREQ txn %d src %d, expected %d", req->txn_id, req->src, cfg.cluster_id);
  if (req->tgt != cfg.home_nids[home_of(req->line)])
    fail("TXREQ txn %d to node %d, the line's home is %d", req->txn_id, req->tgt, cfg.home_nids[home_of(req->line)]);
  if (req->order != 0) fail("TXREQ txn %d order %d", req->txn_id, req->order);
}

static int resend(int phase, int p_crd_type, uint64_t line, const l2m_req_t *req) {
  if (phase != PH_GRANTED) {
    fail("TXREQ txn %d sent again without a grant", req->txn_id);
    return 0;
  }
  if (line != req->line) fail("resend of txn %d names another line", req->txn_id);
  if (req->allow_retry != 0 || req->p_crd_type != p_crd_type)
    fail("resend of txn %d has allow_retry %d PCrdType %d, expected 0 and %d", req->txn_id, req->allow_retry,
         req->p_crd_type, p_crd_type);
  return 1;
}

static void txreq_mshr(const l2m_req_t *req) {
  mshr_t *mshr = &mshrs[req->txn_id];
  line_t *line = find_line(req->line, 1);
  slot_t *slot;
  int expected = -1, lost = 0, set = set_of(req->line), head;

  /* a CleanShared or CleanInvalid MSHR is free once its Comp is in, even before its response leaves */
  if (mshr->live && mshr->phase == PH_COMPLETE && !read_opcode(mshr->opcode)) perform_fill(mshr);
  if (mshr->live) {
    if (mshr->opcode != req->opcode) fail("resend of MSHR %d with opcode %#x, sent as %#x", req->txn_id, req->opcode, mshr->opcode);
    if (resend(mshr->phase, mshr->p_crd_type, mshr->line, req)) {
      mshr->phase = PH_SENT;
      mshr->resent = 1;
    }
    return;
  }
  if (req->allow_retry != 1 || req->p_crd_type != 0)
    fail("first send of MSHR %d has allow_retry %d PCrdType %d", req->txn_id, req->allow_retry, req->p_crd_type);
  if (req->exp_comp_ack != read_opcode(req->opcode))
    fail("TXREQ %#x txn %d exp_comp_ack %d", req->opcode, req->txn_id, req->exp_comp_ack);
  if (walk_started) fail("request %#x for line %llx sent after the flush walk began", req->opcode, (unsigned long long)req->line);
  if (line->mshr >= 0) {
    fail("second MSHR %d for line %llx, MSHR %d is live", req->txn_id, (unsigned long long)req->line, line->mshr);
    return;
  }
  if (line->wb >= 0 || line->victim_pending) {
    fail("request %#x for line %llx while the line is in the buffer", req->opcode, (unsigned long long)req->line);
    return;
  }
  head = first_pending(line);
  if (head < 0) {
    fail("request %#x for line %llx with no request waiting", req->opcode, (unsigned long long)req->line);
    return;
  }
  slot = &slots[head];
  for (;;) {
  expected = -1;
  switch (slot->op) {
  case L2M_LOAD:
    if (line->state == L2M_I) expected = L2M_REQ_READ_SHARED;
    break;
  case L2M_STORE:
    if (line->state == L2M_I) expected = L2M_REQ_READ_UNIQUE;
    if (line->state == L2M_SC || line->state == L2M_SD) expected = L2M_REQ_MAKE_READ_UNIQUE;
    if (line->state == L2M_I && line->mru_possible && req->opcode == L2M_REQ_MAKE_READ_UNIQUE) {
      expected = L2M_REQ_MAKE_READ_UNIQUE;
      lost = 1;
    }
    break;
  case L2M_CLEAN_SHARED:
    if (line->state == L2M_I || line->state == L2M_SC || line->state == L2M_UC) expected = L2M_REQ_CLEAN_SHARED;
    break;
  default:
    if (line->state == L2M_I) expected = L2M_REQ_CLEAN_INVALID;
    break;
  }
  if (expected == req->opcode || !apply_pending_snoop(req->line)) break;
  }
  if (expected != req->opcode) {
    fail("request %#x for ID %d op %d on line %llx in state %d, expected %#x", req->opcode, head, slot->op,
         (unsigned long long)req->line, line->state, expected);
    return;
  }

  memset(mshr, 0, sizeof(*mshr));
  mshr->live = 1;
  mshr->opcode = req->opcode;
  mshr->slot = head;
  mshr->line = req->line;
  mshr->phase = PH_SENT;
  mshr->home = home_of(req->line);
  mshr->lost = lost;
  slot->mshr = req->txn_id;
  line->mshr = req->txn_id;
  if (l2m_mshrs_live() == L2M_MSHRS) counts[L2M_EV_MSHRS_FULL]++;
  line->mru_possible = 0;
  line->victim_alt = 0;
  line->hit_alt = 0;
  if (req->opcode == L2M_REQ_READ_SHARED || req->opcode == L2M_REQ_READ_UNIQUE || lost) {
    if (set_ahead[set] > 0) set_ahead[set]--;
    else if (set_used[set] >= L2M_WAYS) {
      set_owed[set]++;
      trace("set %d owes a victim for line %llx", set, (unsigned long long)req->line);
    }
    set_state(line, L2M_R);
  }
  trace("MSHR %d %#x line %llx", req->txn_id, req->opcode, (unsigned long long)req->line);
}

static void txreq_wb(const l2m_req_t *req) {
  int index = req->txn_id - L2M_WB_TXN_BASE;
  wb_t *wb = &wbs[index];
  line_t *line = find_line(req->line, 1);
  int writeback = req->opcode == L2M_REQ_WRITE_BACK_FULL, set = set_of(req->line), leave_state, snooped = 0;

  if (wb->live) {
    if (wb->writeback != writeback) fail("resend of buffer entry %d with another opcode", index);
    if (resend(wb->phase, wb->p_crd_type, wb->line, req)) {
      wb->phase = PH_SENT;
      wb->resent = 1;
    }
    return;
  }
  if (req->allow_retry != 1 || req->p_crd_type != 0 || req->exp_comp_ack != 0)
    fail("first send of buffer entry %d has allow_retry %d PCrdType %d exp_comp_ack %d", index, req->allow_retry,
         req->p_crd_type, req->exp_comp_ack);
  if (line->wb >= 0) {
    fail("second buffer entry for line %llx", (unsigned long long)req->line);
    return;
  }

  if (line->victim_pending) {
    leave_state = line->victim_state;
    snooped = line->victim_snooped;
    line->victim_pending = 0;
    memcpy(wb->data, line->victim_data, L2M_LINE_BYTES);
  } else if (line->victim_alt && line->state == L2M_I) {
    leave_state = line->alt_state;
    snooped = line->alt_snooped;
    line->victim_alt = 0;
    victim_accounting(set, line->alt_kind);
    memcpy(wb->data, line->alt_data, L2M_LINE_BYTES);
    counts[L2M_EV_VICTIM]++;
  } else {
    int head;
    int maintenance;
    while ((!valid_state(line->state) || (line->state == L2M_UD || line->state == L2M_SD) != writeback) &&
           apply_pending_snoop(req->line)) {
    }
    head = first_pending(line);
    if (!valid_state(line->state)) {
      fail("%s for line %llx in state %d", writeback ? "WriteBackFull" : "Evict", (unsigned long long)req->line,
           line->state);
      return;
    }
    if (line_held(line)) {
      fail("held line %llx of MSHR %d leaves the array", (unsigned long long)req->line, line->mshr);
      return;
    }
    maintenance = head >= 0 && maintenance_leaves(line, &slots[head]);
    if (maintenance && writeback && slots[head].op == L2M_CLEAN_SHARED) counts[L2M_EV_CLEAN_SHARED_DIRTY]++;
    if (set_owed[set] > 0) {
      set_owed[set]--;
      counts[L2M_EV_VICTIM]++;
    } else if (flush_active && !maintenance && !(set_used[set] == L2M_WAYS && pending_miss_in_set(set, line))) {
      /* the walk may begin only once every accepted request is answered and no MSHR is live */
      if (!walk_started && (l2m_slots_live() || l2m_mshrs_live()))
        fail("flush walk began with %d requests and %d MSHRs live", l2m_slots_live(), l2m_mshrs_live());
      walk_started = 1;
    } else if (!maintenance) {
      /* a victim that went ahead of its miss left its way in R, so that way is not free */
      if (set_spare[set] > 0)
        set_spare[set]--;
      else if (set_used[set] + set_ahead[set] < L2M_WAYS)
        fail("victim line %llx taken while its set has an invalid way", (unsigned long long)req->line);
      else if (pending_misses_in_set(set, line) <= set_ahead[set])
        fail("victim line %llx taken with no miss of its set waiting", (unsigned long long)req->line);
      else set_ahead[set]++;
      counts[L2M_EV_VICTIM]++;
    }
    leave_state = line->state;
    memcpy(wb->data, line->data, L2M_LINE_BYTES);
    line->victim_alt = 0;
    set_state(line, L2M_I);
  }
  if (writeback != (leave_state == L2M_UD || leave_state == L2M_SD))
    fail("%s for line %llx that left in state %d", writeback ? "WriteBackFull" : "Evict", (unsigned long long)req->line,
         leave_state);

  wb->live = 1;
  wb->created = ++events;
  wb->writeback = writeback;
  wb->phase = PH_SENT;
  wb->resent = 0;
  wb->home = home_of(req->line);
  wb->line = req->line;
  wb->leave_state = leave_state;
  wb->snooped = snooped;
  wb->released = 0;
  wb->beats = 0;
  line->wb = index;
  if (l2m_wb_live() == L2M_WB) counts[L2M_EV_WB_FULL]++;
  trace("buffer %d %s line %llx", index, writeback ? "WriteBackFull" : "Evict", (unsigned long long)req->line);
}

void l2m_txreq(const l2m_req_t *req) {
  check_common(req);
  settle_line(req->line, NULL);
  switch (req->opcode) {
  case L2M_REQ_READ_SHARED:
  case L2M_REQ_READ_UNIQUE:
  case L2M_REQ_MAKE_READ_UNIQUE:
  case L2M_REQ_CLEAN_SHARED:
  case L2M_REQ_CLEAN_INVALID:
    if (req->txn_id < 0 || req->txn_id >= L2M_MSHRS) fail("TXREQ %#x with TxnID %d", req->opcode, req->txn_id);
    else txreq_mshr(req);
    break;
  case L2M_REQ_WRITE_BACK_FULL:
  case L2M_REQ_EVICT:
    if (req->txn_id < L2M_WB_TXN_BASE || req->txn_id >= L2M_WB_TXN_BASE + L2M_WB)
      fail("TXREQ %#x with TxnID %d", req->opcode, req->txn_id);
    else txreq_wb(req);
    break;
  default:
    fail("TXREQ opcode %#x, which the cache never sends", req->opcode);
  }
}

/* retry and credit grants */

static void refuse(int entry, int home, int p_crd_type, int *phase, int *stored_type, int resent, int sender, int txn_id,
                   int id, uint64_t line) {
  if (resent) log_error(L2M_ERR_UNEXPECTED_RSP, sender, txn_id, id, line);
  *stored_type = p_crd_type;
  counts[L2M_EV_RETRY]++;
  if (grant_count[home] > 0) {
    grant_count[home]--;
    *phase = PH_GRANTED;
    counts[L2M_EV_EARLY_GRANT]++;
  } else {
    retry_list[home][retry_len[home]++] = entry;
    *phase = PH_REFUSED;
  }
}

static void grant(const l2m_rsp_t *rsp) {
  int home = home_index(rsp->src), entry, i;
  if (home < 0) {
    log_error(L2M_ERR_UNEXPECTED_RSP, rsp->src, rsp->txn_id, 0, 0);
    return;
  }
  if (retry_len[home] == 0) {
    if (grant_count[home] >= L2M_MSHRS + L2M_WB) log_error(L2M_ERR_UNEXPECTED_RSP, rsp->src, rsp->txn_id, 0, 0);
    else grant_count[home]++;
    return;
  }
  entry = retry_list[home][0];
  for (i = 1; i < retry_len[home]; i++) retry_list[home][i - 1] = retry_list[home][i];
  retry_len[home]--;
  if (entry < L2M_MSHRS) mshrs[entry].phase = PH_GRANTED;
  else wbs[entry - L2M_MSHRS].phase = PH_GRANTED;
}

/* responses and data received */

static int error_resp(int resp_err) { return resp_err == L2M_ERR_DERR || resp_err == L2M_ERR_NDERR; }

static int nothing_received(const mshr_t *mshr) { return !mshr->cd_beats && !mshr->rsd && !mshr->dsr_beats && !mshr->comp; }

static int resp_listed(const mshr_t *mshr, int combined_data, int resp) {
  switch (mshr->opcode) {
  case L2M_REQ_READ_SHARED:
    return resp == L2M_RESP_SC;
  case L2M_REQ_READ_UNIQUE:
  case L2M_REQ_MAKE_READ_UNIQUE:
    return resp == L2M_RESP_UC || (combined_data && resp == L2M_RESP_UD_PD);
  default:
    return 1;
  }
}

static void check_whole(mshr_t *mshr, int sender, int txn_id) {
  if (!mshr_whole(mshr)) return;
  mshr->phase = PH_COMPLETE;
  if (mshr->error) {
    log_error(mshr->error_code, sender, txn_id, mshr->slot, mshr->line);
    return;
  }
  if (!mshr->comp && !resp_listed(mshr, mshr->cd_beats == 3, mshr->resp)) {
    mshr->error = 1;
    log_error(L2M_ERR_COMP_STATE, sender, txn_id, mshr->slot, mshr->line);
  }
}

static void rxrsp_mshr(mshr_t *mshr, const l2m_rsp_t *rsp) {
  int unexpected = 0;
  switch (rsp->opcode) {
  case L2M_RSP_RETRY_ACK:
    if (mshr->phase == PH_SENT && nothing_received(mshr))
      refuse(rsp->txn_id, mshr->home, rsp->p_crd_type, &mshr->phase, &mshr->p_crd_type, mshr->resent, rsp->src,
             rsp->txn_id, mshr->slot, mshr->line);
    else unexpected = 1;
    break;
  case L2M_RSP_COMP:
    if (mshr->phase != PH_SENT || !nothing_received(mshr)) {
      unexpected = 1;
    } else if (error_resp(rsp->resp_err)) {
      mshr->comp = 1;
      mshr->error = 1;
      mshr->error_code = L2M_ERR_COMPLETION;
    } else if (mshr->opcode == L2M_REQ_READ_SHARED || mshr->opcode == L2M_REQ_READ_UNIQUE) {
      unexpected = 1;
    } else {
      mshr->comp = 1;
      if (mshr->opcode == L2M_REQ_MAKE_READ_UNIQUE && rsp->resp != L2M_RESP_UC) {
        mshr->error = 1;
        mshr->error_code = L2M_ERR_COMP_STATE;
      } else if (mshr->opcode == L2M_REQ_MAKE_READ_UNIQUE && mshr->lost) {
        fail("MakeReadUnique MSHR %d completed by Comp after its copy was taken", rsp->txn_id);
      }
    }
    if (!unexpected) {
      mshr->ack_tgt = rsp->src;
      mshr->dbid = rsp->dbid;
    }
    break;
  case L2M_RSP_RESP_SEP_DATA:
    if (mshr->phase != PH_SENT || mshr->rsd || mshr->cd_beats || mshr->comp || !read_opcode(mshr->opcode)) {
      unexpected = 1;
    } else {
      mshr->rsd = 1;
      mshr->resp = rsp->resp;
      mshr->ack_tgt = rsp->src;
      mshr->dbid = rsp->dbid;
      if (error_resp(rsp->resp_err)) {
        mshr->error = 1;
        mshr->error_code = L2M_ERR_COMPLETION;
      }
    }
    break;
  default:
    unexpected = 1;
  }
  if (unexpected) {
    log_error(L2M_ERR_UNEXPECTED_RSP, rsp->src, rsp->txn_id, mshr->slot, mshr->line);
    return;
  }
  check_whole(mshr, rsp->src, rsp->txn_id);
}

static void free_wb(wb_t *wb, int released) {
  line_t *line = find_line(wb->line, 1);
  line->gone_valid = 1;
  line->gone_writeback = wb->writeback;
  line->gone_snooped = wb->snooped;
  line->gone_released = released;
  line->gone_freed = ++events;
  memcpy(line->gone_data, wb->data, L2M_LINE_BYTES);
  wb->live = 0;
  line->wb = -1;
}

static void rxrsp_wb(wb_t *wb, const l2m_rsp_t *rsp) {
  int index = (int)(wb - wbs);
  int unexpected = 0;
  switch (rsp->opcode) {
  case L2M_RSP_RETRY_ACK:
    if (wb->phase == PH_SENT)
      refuse(L2M_MSHRS + index, wb->home, rsp->p_crd_type, &wb->phase, &wb->p_crd_type, wb->resent, rsp->src,
             rsp->txn_id, 0, wb->line);
    else unexpected = 1;
    break;
  case L2M_RSP_COMP_DBID_RESP:
    if (wb->phase == PH_SENT && wb->writeback) {
      wb->phase = PH_DBID;
      wb->tgt = rsp->src;
      wb->dbid = rsp->dbid;
    } else {
      unexpected = 1;
    }
    break;
  case L2M_RSP_COMP:
    if (wb->phase != PH_SENT || (wb->writeback && !error_resp(rsp->resp_err))) {
      unexpected = 1;
    } else {
      if (error_resp(rsp->resp_err)) log_error(L2M_ERR_COPY_BACK, rsp->src, rsp->txn_id, 0, wb->line);
      free_wb(wb, 0);
    }
    break;
  default:
    unexpected = 1;
  }
  if (unexpected) log_error(L2M_ERR_UNEXPECTED_RSP, rsp->src, rsp->txn_id, 0, wb->line);
}

void l2m_rxrsp(const l2m_rsp_t *rsp) {
  if (rsp->opcode == L2M_RSP_PCRD_GRANT) {
    grant(rsp);
    return;
  }
  if (rsp->opcode != L2M_RSP_RETRY_ACK && rsp->opcode != L2M_RSP_COMP && rsp->opcode != L2M_RSP_COMP_DBID_RESP &&
      rsp->opcode != L2M_RSP_RESP_SEP_DATA) {
    log_error(L2M_ERR_UNEXPECTED_RSP, rsp->src, rsp->txn_id, 0, 0);
    return;
  }
  if (rsp->txn_id >= 0 && rsp->txn_id < L2M_MSHRS && mshrs[rsp->txn_id].live) {
    rxrsp_mshr(&mshrs[rsp->txn_id], rsp);
    return;
  }
  if (rsp->txn_id >= L2M_WB_TXN_BASE && rsp->txn_id < L2M_WB_TXN_BASE + L2M_WB &&
      wbs[rsp->txn_id - L2M_WB_TXN_BASE].live) {
    rxrsp_wb(&wbs[rsp->txn_id - L2M_WB_TXN_BASE], rsp);
    return;
  }
  log_error(L2M_ERR_TXN_ID_FREE, rsp->src, rsp->txn_id, 0, 0);
}

void l2m_rxdat(const l2m_dat_t *dat) {
  mshr_t *mshr;
  int beat = 1 << (dat->data_id & 1), unexpected = 0;
  /* an opcode the cache never accepts is logged as such whatever the TxnID, as on RXRSP */
  if (dat->opcode != L2M_DAT_COMP_DATA && dat->opcode != L2M_DAT_DATA_SEP_RESP) {
    log_error(L2M_ERR_UNEXPECTED_DAT, dat->src, dat->txn_id, 0, 0);
    return;
  }
  /* no buffer entry takes data, live or free */
  if (dat->txn_id >= L2M_WB_TXN_BASE && dat->txn_id < L2M_WB_TXN_BASE + L2M_WB) {
    log_error(L2M_ERR_UNEXPECTED_DAT, dat->src, dat->txn_id, 0, 0);
    return;
  }
  if (dat->txn_id < 0 || dat->txn_id >= L2M_MSHRS || !mshrs[dat->txn_id].live) {
    log_error(L2M_ERR_TXN_ID_FREE, dat->src, dat->txn_id, 0, 0);
    return;
  }
  mshr = &mshrs[dat->txn_id];
  if (mshr->phase != PH_SENT || !read_opcode(mshr->opcode)) {
    unexpected = 1;
  } else if (dat->opcode == L2M_DAT_COMP_DATA) {
    if (mshr->rsd || mshr->dsr_beats || mshr->comp || (mshr->cd_beats & beat)) {
      unexpected = 1;
    } else {
      mshr->cd_beats |= beat;
      mshr->resp = dat->resp;
      mshr->ack_tgt = dat->home_nid;
      mshr->dbid = dat->dbid;
    }
  } else {
    if (mshr->cd_beats || mshr->comp || (mshr->dsr_beats & beat)) unexpected = 1;
    else mshr->dsr_beats |= beat;
  }
  if (unexpected) {
    log_error(L2M_ERR_UNEXPECTED_DAT, dat->src, dat->txn_id, mshr->slot, mshr->line);
    return;
  }
  memcpy(mshr->data + L2M_BEAT_BYTES * (dat->data_id & 1), dat->data, L2M_BEAT_BYTES);
  if (error_resp(dat->resp_err)) {
    mshr->error = 1;
    mshr->error_code = L2M_ERR_COMPLETION;
  }
  check_whole(mshr, dat->src, dat->txn_id);
}

/* responses and data sent */

void l2m_txrsp(const l2m_rsp_t *rsp) {
  if (rsp->src != cfg.cluster_id) fail("TXRSP opcode %#x src %d", rsp->opcode, rsp->src);
  if (rsp->opcode == L2M_RSP_COMP_ACK) {
    int i;
    for (i = 0; i < L2M_MSHRS; i++) {
      mshr_t *mshr = &mshrs[i];
      if (!mshr->live || !read_opcode(mshr->opcode) || mshr->phase != PH_COMPLETE) continue;
      if (mshr->ack_tgt != rsp->tgt || mshr->dbid != rsp->txn_id) continue;
      settle_line(mshr->line, NULL);
      if (!mshr->filled) perform_fill(mshr);
      if (rsp->resp != 0 || rsp->fwd_state != 0 || rsp->resp_err != 0 || rsp->dbid != 0)
        fail("CompAck of MSHR %d carries nonzero unused fields", i);
      free_mshr(mshr);
      return;
    }
    fail("CompAck to node %d TxnID %d matches no whole completion", rsp->tgt, rsp->txn_id);
    return;
  }
  if (rsp->opcode == L2M_RSP_SNP_RESP || rsp->opcode == L2M_RSP_SNP_RESP_FWDED) {
    snoop_t *snoop = find_snoop(rsp->tgt, rsp->txn_id);
    int kind = rsp->opcode == L2M_RSP_SNP_RESP ? ANS_RESP : ANS_FWD;
    if (!snoop) {
      fail("TXRSP opcode %#x to node %d TxnID %d answers no snoop", rsp->opcode, rsp->tgt, rsp->txn_id);
      return;
    }
    if (rsp->dbid != 0) fail("snoop response TxnID %d has DBID %d", rsp->txn_id, rsp->dbid);
    if (!snoop->committed) {
      observed_t seen;
      memset(&seen, 0, sizeof(seen));
      seen.has_rsp = 1;
      seen.kind = kind;
      seen.resp = rsp->resp;
      seen.fwd_state = rsp->fwd_state;
      seen.resp_err = rsp->resp_err;
      if (snoop->deferred) fail("snoop TxnID %d answered twice", rsp->txn_id);
      first_message(snoop, &seen, 1);
      if (snoop->deferred) return;
    } else if (!snoop->rsp_left || snoop->kind != kind || snoop->resp != rsp->resp ||
             (kind == ANS_FWD && snoop->fwd_state != rsp->fwd_state) || snoop->resp_err != rsp->resp_err)
      fail("snoop TxnID %d: response opcode %#x resp %d fwd %d does not fit its answer", rsp->txn_id, rsp->opcode,
           rsp->resp, rsp->fwd_state);
    if (kind == ANS_RESP && rsp->fwd_state != 0) fail("SnpResp TxnID %d has FwdState %d", rsp->txn_id, rsp->fwd_state);
    snoop->rsp_left = 0;
    retire_snoop(snoop);
    return;
  }
  fail("TXRSP opcode %#x, which the cache never sends", rsp->opcode);
}

/* the release of CopyBackWrData is ordered with the snoops of its line, and Resp I at the first beat shows that a
   snoop not yet answered passed ahead of it and took the data */
static void release_wb(wb_t *wb, int snooped_first) {
  candidate_t list[MAX_STEPS + 5];
  line_t *line = find_line(wb->line, 1);
  int i, j, oldest = -1, count;
  if (!snooped_first) {
    wb->released = 1;
    return;
  }
  for (i = 0; i < L2M_SNOOPS; i++)
    if (snoops[i].live && !snoops[i].committed && !snoops[i].deferred && snoops[i].snp.line == wb->line &&
        known_snoop(snoops[i].snp.opcode) && (oldest < 0 || snoops[i].arrived < snoops[oldest].arrived))
      oldest = i;
  if (oldest < 0) return;
  count = build_candidates(line, snoops[oldest].arrived, snoops[oldest].snp.opcode, list);
  for (j = 0; j < count; j++)
    if (list[j].answer.from_wb && !list[j].gone && list[j].answer.kind == ANS_DATA) {
      commit_snoop(&snoops[oldest], &list[j], NULL);
      trace("snoop txn %d taken as passed ahead of the CopyBackWrData release", snoops[oldest].snp.txn_id);
      return;
    }
}

static void first_beat(snoop_t *snoop, int kind, const l2m_dat_t *dat) {
  observed_t seen;
  if (snoop->deferred) seen = snoop->seen;
  else memset(&seen, 0, sizeof(seen));
  seen.has_beat = 1;
  seen.beat_kind = kind;
  seen.beat_resp = dat->resp;
  seen.beat_err = dat->resp_err;
  seen.data_id = dat->data_id;
  memcpy(seen.beat, dat->data, L2M_BEAT_BYTES);
  if (!seen.has_rsp) {
    seen.kind = kind;
    seen.resp = dat->resp;
    seen.resp_err = dat->resp_err;
  }
  first_message(snoop, &seen, 0);
}

static void check_beat(const char *what, int txn_id, const l2m_dat_t *dat, const uint8_t *line_data, int *beats) {
  int beat = 1 << (dat->data_id & 1);
  if (!(*beats & beat)) {
    fail("%s TxnID %d: beat %d not expected", what, txn_id, dat->data_id);
    return;
  }
  if (beat == 2 && (*beats & 1)) fail("%s TxnID %d: beat 1 before beat 0", what, txn_id);
  if (dat->be != 0xffffffffu) fail("%s TxnID %d: be %08x", what, txn_id, dat->be);
  if (memcmp(dat->data, line_data + L2M_BEAT_BYTES * (dat->data_id & 1), L2M_BEAT_BYTES) != 0)
    fail("%s TxnID %d beat %d: data differs from the line", what, txn_id, dat->data_id);
  *beats &= ~beat;
}

void l2m_txdat(const l2m_dat_t *dat) {
  if (dat->src != cfg.cluster_id) fail("TXDAT opcode %#x src %d", dat->opcode, dat->src);
  if (dat->resp_err != 0) fail("TXDAT opcode %#x TxnID %d has RespErr %d", dat->opcode, dat->txn_id, dat->resp_err);

  if (dat->opcode == L2M_DAT_COPY_BACK_WR_DATA) {
    int i;
    for (i = 0; i < L2M_WB; i++) {
      wb_t *wb = &wbs[i];
      int resp;
      if (!wb->live || wb->phase != PH_DBID || wb->tgt != dat->tgt || wb->dbid != dat->txn_id) continue;
      if (wb->beats == 0 && !wb->snooped) release_wb(wb, dat->resp == L2M_RESP_I);
      resp = wb->snooped ? L2M_RESP_I : wb->leave_state == L2M_SD ? L2M_RESP_SD_PD : L2M_RESP_UD_PD;
      if (dat->resp != resp) fail("CopyBackWrData of buffer %d resp %d, expected %d", i, dat->resp, resp);
      if (dat->home_nid != 0 || dat->dbid != 0) fail("CopyBackWrData of buffer %d has nonzero unused fields", i);
      if (wb->beats == 0) wb->beats = 3;
      check_beat("CopyBackWrData", dat->txn_id, dat, wb->data, &wb->beats);
      if (wb->beats == 0) free_wb(wb, 1);
      return;
    }
    fail("CopyBackWrData to node %d TxnID %d matches no buffer entry after CompDBIDResp", dat->tgt, dat->txn_id);
    return;
  }

  if (dat->opcode == L2M_DAT_SNP_RESP_DATA) {
    snoop_t *snoop = find_snoop(dat->tgt, dat->txn_id);
    if (!snoop) {
      fail("SnpRespData to node %d TxnID %d answers no snoop", dat->tgt, dat->txn_id);
      return;
    }
    if (!snoop->committed) first_beat(snoop, ANS_DATA, dat);
    if (snoop->kind != ANS_DATA || snoop->resp != dat->resp)
      fail("SnpRespData TxnID %d resp %d does not fit its answer (kind %d resp %d)", dat->txn_id, dat->resp,
           snoop->kind, snoop->resp);
    if (dat->home_nid != 0 || dat->dbid != 0 || dat->fwd_state != 0) fail("SnpRespData TxnID %d has nonzero unused fields", dat->txn_id);
    check_beat("SnpRespData", dat->txn_id, dat, snoop->data, &snoop->dat_beats_left);
    retire_snoop(snoop);
    return;
  }

  if (dat->opcode == L2M_DAT_COMP_DATA) {
    snoop_t *snoop = find_forward(dat->tgt, dat->txn_id, dat->home_nid, dat->dbid);
    if (!snoop) {
      fail("forwarded CompData to node %d TxnID %d answers no forwarding snoop", dat->tgt, dat->txn_id);
      return;
    }
    if (!snoop->committed) first_beat(snoop, ANS_FWD, dat);
    if (snoop->kind != ANS_FWD || snoop->fwd_state != dat->resp)
      fail("forwarded CompData TxnID %d resp %d does not fit its answer (kind %d fwd %d)", dat->txn_id, dat->resp,
           snoop->kind, snoop->fwd_state);
    check_beat("forwarded CompData", dat->txn_id, dat, snoop->data, &snoop->dat_beats_left);
    retire_snoop(snoop);
    return;
  }
  fail("TXDAT opcode %#x, which the cache never sends", dat->opcode);
}

/* configuration */

void l2m_flush_start(void) {
  if (l2m_slots_live() || l2m_mshrs_live()) counts[L2M_EV_FLUSH_DRAIN]++;
  if (l2m_mshrs_live_opcode(L2M_REQ_MAKE_READ_UNIQUE)) counts[L2M_EV_FLUSH_MRU]++;
  flush_active = 1;
  walk_started = 0;
}

void l2m_flush_done(void) {
  int i;
  if (!flush_active) fail("flush done without a flush");
  flush_active = 0;
  walk_started = 0;
  for (i = 0; i < MAP_SIZE; i++)
    if (lines[i].used && (lines[i].state != L2M_I || lines[i].victim_pending))
      fail("line %llx in state %d after the flush", (unsigned long long)lines[i].addr, lines[i].state);
  if (l2m_mshrs_live() || l2m_wb_live() || l2m_slots_live())
    fail("flush done with %d slots, %d MSHRs and %d buffer entries live", l2m_slots_live(), l2m_mshrs_live(),
         l2m_wb_live());
}

void l2m_err_clear(void) { memset(&err_log, 0, sizeof(err_log)); }

void l2m_err_log(l2m_err_log_t *log) { *log = err_log; }

/* queries */

int l2m_line_state(uint64_t addr) {
  line_t *line = find_line(addr, 0);
  return line ? line->state : L2M_I;
}

int l2m_line_data(uint64_t addr, uint8_t *data) {
  line_t *line = find_line(addr, 0);
  if (!line || !valid_state(line->state)) return 0;
  memcpy(data, line->data, L2M_LINE_BYTES);
  return 1;
}

int l2m_slots_live(void) {
  int i, count = 0;
  for (i = 0; i < L2M_SLOTS; i++) count += slots[i].live;
  return count;
}

int l2m_mshrs_live(void) {
  int i, count = 0;
  for (i = 0; i < L2M_MSHRS; i++) count += mshrs[i].live;
  return count;
}

int l2m_wb_live(void) {
  int i, count = 0;
  for (i = 0; i < L2M_WB; i++) count += wbs[i].live;
  return count;
}

int l2m_mshrs_live_opcode(int opcode) {
  int i, count = 0;
  for (i = 0; i < L2M_MSHRS; i++) count += mshrs[i].live && mshrs[i].opcode == opcode;
  return count;
}

int l2m_live(void) {
  int i, count = l2m_slots_live() + l2m_mshrs_live() + l2m_wb_live();
  for (i = 0; i < L2M_SNOOPS; i++) count += snoops[i].live;
  return count;
}

int l2m_final_check(void) {
  int i;
  for (i = 0; i < L2M_SNOOPS; i++)
    if (snoops[i].live && snoops[i].deferred) settle_line(snoops[i].snp.line, NULL);
  for (i = 0; i < L2M_SLOTS; i++)
    if (slots[i].live) fail("request ID %d of line %llx never answered", i, (unsigned long long)slots[i].line);
  for (i = 0; i < L2M_MSHRS; i++)
    if (mshrs[i].live) fail("MSHR %d of line %llx never retired (phase %d)", i, (unsigned long long)mshrs[i].line, mshrs[i].phase);
  for (i = 0; i < L2M_WB; i++)
    if (wbs[i].live) fail("buffer entry %d of line %llx never retired (phase %d)", i, (unsigned long long)wbs[i].line, wbs[i].phase);
  for (i = 0; i < L2M_SNOOPS; i++)
    if (snoops[i].live) fail("snoop TxnID %d of line %llx never answered", snoops[i].snp.txn_id, (unsigned long long)snoops[i].snp.line);
  for (i = 0; i < cfg.num_sets; i++)
    if (set_owed[i] || set_ahead[i]) fail("set %d: %d victims owed, %d announced early", i, set_owed[i], set_ahead[i]);
  for (i = 0; i < MAP_SIZE; i++)
    if (lines[i].used && lines[i].victim_pending)
      fail("line %llx answered a snoop from the buffer but never left", (unsigned long long)lines[i].addr);
  for (i = 0; i < L2M_HOMES; i++)
    if (retry_len[i]) fail("home %d: %d refused transactions never granted", i, retry_len[i]);
  return errors;
}

int l2m_errors(void) { return errors; }

long l2m_count(int event) { return event >= 0 && event < L2M_EV_COUNT ? counts[event] : 0; }
