#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

/* Some simulators compile this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* ENCODINGS (as in the shared package) */
enum { ST_I = 0, ST_S = 1, ST_E = 2, ST_M = 3, ST_O = 4 };

enum {
  REQ_READ_SHARED = 0,
  REQ_READ_UNIQUE = 1,
  REQ_UPGRADE = 2,
  REQ_EVICT_CLEAN = 3,
  REQ_EVICT_DIRTY = 4,
  REQ_READ_ONCE = 5,
  REQ_WRITE_UNIQUE_FULL = 6,
  REQ_WRITE_UNIQUE_PTL = 7,
  REQ_CLEAN_SHARED = 8,
  REQ_CLEAN_INVALID = 9,
  REQ_READ_EXCL = 10,
  REQ_STORE_EXCL = 11,
  REQ_ATOMIC = 12,
  REQ_STASH_ONCE_SHARED = 13,
  REQ_STASH_ONCE_UNIQUE = 14,
  REQ_WRITE_CLEAN = 15
};

enum { RSP_COMP = 0, RSP_COMP_DBID = 1, RSP_RETRY_ACK = 2, RSP_CREDIT_GRANT = 3, RSP_EXCL_FAIL = 4 };

enum { SNP_STASH_SHARED = 7, SNP_STASH_UNIQUE = 8 };

enum { EVB_NONE = 0, EVB_CLEAN = 1, EVB_DIRTY = 2, EVB_SNOOPED = 3 };

enum { DATA_SNOOP = 0, DATA_EVICT = 1, DATA_FORWARD = 2 };

enum { ATOMIC_ADD = 0, ATOMIC_SWAP = 1, ATOMIC_CAS = 2, ATOMIC_SMIN = 3, ATOMIC_SMAX = 4, ATOMIC_UMIN = 5, ATOMIC_UMAX = 6 };

#define SLICES 2
#define SLICE_AGENTS 64
#define ALL_AGENTS (SLICES * SLICE_AGENTS)
#define NUM_TXN 256
#define NUM_CLASSES 4
#define LINE_WORDS 16
#define HASH_BITS 14
#define MAX_HOMES 16
#define UNIT_SHIFT 14 /* line address bits below a 1 MiB unit */

/* Every value a line has had, oldest first. A ReadOnce may return any of those current since it was sent. */
typedef struct line_rec {
  long long line;
  int home;
  uint32_t cur[LINE_WORDS];
  uint32_t mem[SLICES][LINE_WORDS];
  uint8_t state[ALL_AGENTS];
  uint8_t evb[ALL_AGENTS];
  uint32_t (*versions)[LINE_WORDS];
  int version_count;
  int version_room;
  struct line_rec *next;
  struct line_rec *all_next;
} line_rec_t;

typedef struct {
  int valid;
  int op;
  long long line;
  int qos;
  int retried;
  int dbid;
  int first_version; /* index of the line's value when the request was first sent */
  int atomic_op;
  int atomic_dword;
  int offset;
  int result_due;
  uint64_t old_value;
} txn_rec_t;

typedef struct {
  long long first_unit;
  long long units;
  int home;
} home_range_t;

static line_rec_t *table[1 << HASH_BITS];
static line_rec_t *all_lines;
static txn_rec_t txns[ALL_AGENTS][NUM_TXN];
static int monitor_valid[ALL_AGENTS];
static long long monitor_line[ALL_AGENTS];
static int gateway[SLICES] = {-1, -1};
static home_range_t homes[MAX_HOMES];
static int home_count;
static int slice_now;
static int allow_errors;
static int verbose_level;
static int error_count;
static char first_error[512] = "";
static int counts[8];

static const char *state_name[] = {"I", "S", "E", "M", "O", "?", "?", "?"};
static const char *slice_name[] = {"A", "B"};

/* ERRORS */
static int model_error(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  if (error_count == 0) vsnprintf(first_error, sizeof(first_error), fmt, args);
  va_end(args);
  va_start(args, fmt);
  printf("MODEL ERROR: ");
  vprintf(fmt, args);
  printf("\n");
  fflush(stdout);
  va_end(args);
  error_count++;
  return 1;
}

/* Agents are told apart by slice, so agent 3 of slice B is global agent 67 */
static int global_of(int agent) { return slice_now * SLICE_AGENTS + agent; }

static const char *who(int global) {
  static char text[4][24];
  static int turn;
  turn = (turn + 1) % 4;
  snprintf(text[turn], sizeof(text[turn]), "%s%d", slice_name[global / SLICE_AGENTS], global % SLICE_AGENTS);
  return text[turn];
}

static int agent_ok(int agent) { return agent >= 0 && agent < SLICE_AGENTS; }

static int is_gateway(int agent) { return gateway[slice_now] == agent; }

/* LINES */
static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static int home_of(long long line) {
  long long unit = line >> UNIT_SHIFT;
  int idx;
  for (idx = 0; idx < home_count; idx++) {
    if (unit >= homes[idx].first_unit && unit < homes[idx].first_unit + homes[idx].units) return homes[idx].home;
  }
  return -1;
}

static void version_push(line_rec_t *rec) {
  if (rec->version_count == rec->version_room) {
    rec->version_room = rec->version_room ? 2 * rec->version_room : 16;
    rec->versions = (uint32_t(*)[LINE_WORDS])realloc(rec->versions, (size_t)rec->version_room * sizeof(*rec->versions));
    if (!rec->versions) {
      fprintf(stderr, "MODEL ERROR: out of memory\n");
      exit(2);
    }
  }
  memcpy(rec->versions[rec->version_count++], rec->cur, sizeof(rec->cur));
}

static line_rec_t *find_line(long long line) {
  unsigned idx = (unsigned)(mix64((uint64_t)line) & ((1u << HASH_BITS) - 1));
  line_rec_t *rec;
  int word, slice;
  for (rec = table[idx]; rec; rec = rec->next) {
    if (rec->line == line) return rec;
  }
  rec = (line_rec_t *)calloc(1, sizeof(line_rec_t));
  if (!rec) {
    fprintf(stderr, "MODEL ERROR: out of memory\n");
    exit(2);
  }
  rec->line = line;
  rec->home = home_of(line);
  for (word = 0; word < LINE_WORDS; word += 2) {
    uint64_t value = mix64(((uint64_t)line << 4) | (uint64_t)word);
    for (slice = 0; slice < SLICES; slice++) {
      rec->mem[slice][word] = (uint32_t)value;
      rec->mem[slice][word + 1] = (uint32_t)(value >> 32);
    }
  }
  memcpy(rec->cur, rec->mem[0], sizeof(rec->cur));
  version_push(rec);
  rec->next = table[idx];
  table[idx] = rec;
  rec->all_next = all_lines;
  all_lines = rec;
  if (rec->home < 0) model_error("line 0x%llx lies in no range of the two-slice map", line);
  return rec;
}

static int data_equal(const uint32_t *a, const svBitVecVal *b) {
  int word;
  for (word = 0; word < LINE_WORDS; word++) {
    if (a[word] != (uint32_t)b[word]) return 0;
  }
  return 1;
}

static int first_diff(const uint32_t *a, const svBitVecVal *b) {
  int word;
  for (word = 0; word < LINE_WORDS; word++) {
    if (a[word] != (uint32_t)b[word]) return word;
  }
  return 0;
}

static int stale_data(int global, const char *what, line_rec_t *line, const svBitVecVal *data) {
  int word = first_diff(line->cur, data);
  return model_error("agent %s line 0x%llx %s: word %d is 0x%08x, current value 0x%08x", who(global), line->line, what,
                     word, (unsigned)data[word], line->cur[word]);
}

/* COHERENCE */
static int check_swmr(line_rec_t *rec, const char *when) {
  int agent, unique = -1, owners = 0, holders = 0;
  for (agent = 0; agent < ALL_AGENTS; agent++) {
    int st = rec->state[agent];
    if (st != ST_I) holders++;
    if (st == ST_E || st == ST_M) unique = agent;
    if (st == ST_M || st == ST_O) owners++;
  }
  if (owners > 1) return model_error("line 0x%llx: %d owners (M or O) after %s", rec->line, owners, when);
  if (unique >= 0 && holders > 1) {
    return model_error("line 0x%llx: agent %s holds %s while %d agents hold copies, after %s", rec->line, who(unique),
                       state_name[rec->state[unique]], holders, when);
  }
  return 0;
}

static int nobody_else(line_rec_t *line, int global, const char *what) {
  int other;
  for (other = 0; other < ALL_AGENTS; other++) {
    if (other != global && line->state[other] != ST_I) {
      return model_error("agent %s line 0x%llx %s while agent %s holds %s", who(global), line->line, what, who(other),
                         state_name[line->state[other]]);
    }
  }
  return 0;
}

/* Any unique grant or write of the line at its home clears every other monitor on it, in both sockets */
static void monitor_clear_others(int global, long long line) {
  int other;
  for (other = 0; other < ALL_AGENTS; other++) {
    if (other != global && monitor_valid[other] && monitor_line[other] == line) monitor_valid[other] = 0;
  }
}

/* SETUP */
void two_select(int slice) { slice_now = slice & 1; }

void two_home(int home, long long first_unit, long long units) {
  if (home_count < MAX_HOMES) {
    homes[home_count].first_unit = first_unit;
    homes[home_count].units = units;
    homes[home_count].home = home;
    home_count++;
  }
}

void two_gateway(int slice, int agent) { gateway[slice & 1] = agent; }

void two_allow_errors(int allow) { allow_errors = allow; }

int two_count(int what) { return what >= 0 && what < 8 ? counts[what] : 0; }

void fbm_init(int agents, int agents_in_build, int verbose) {
  (void)agents;
  (void)agents_in_build;
  verbose_level = verbose;
  memset(txns, 0, sizeof(txns));
  memset(monitor_valid, 0, sizeof(monitor_valid));
}

/* A slice is reset with its agents. Dirty data they held is lost, so the memory of the slice is the value of
   every line it is home of. */
void fbm_reset(void) {
  line_rec_t *rec;
  int base = slice_now * SLICE_AGENTS;
  for (rec = all_lines; rec; rec = rec->all_next) {
    memset(&rec->state[base], 0, SLICE_AGENTS);
    memset(&rec->evb[base], 0, SLICE_AGENTS);
    if (rec->home == slice_now && memcmp(rec->cur, rec->mem[slice_now], sizeof(rec->cur)) != 0) {
      memcpy(rec->cur, rec->mem[slice_now], sizeof(rec->cur));
      version_push(rec);
    }
  }
  memset(&txns[base], 0, SLICE_AGENTS * sizeof(txns[0]));
  memset(&monitor_valid[base], 0, SLICE_AGENTS * sizeof(monitor_valid[0]));
}

void fbm_set_online(int agent, int online) {
  (void)agent;
  (void)online;
}

void fbm_offline_done(int agent) { (void)agent; }

void fbm_set_stash_enable(long long mask) { (void)mask; }

/* The map of each slice is the complement of the other's, so the homes given by two_home stand for both */
void fbm_map_range(int range, long long base, long long size, int enable) {
  (void)range;
  (void)base;
  (void)size;
  (void)enable;
}

void fbm_map_commit(void) {}

void fbm_map_settle(void) {}

int fbm_map_remote(long long line) { return home_of(line) >= 0 && home_of(line) != slice_now; }

int fbm_map_refusals(void) { return 0; }

int fbm_map_resend_refusals(void) { return 0; }

/* REMOTE HOME MODEL of the one-slice bench. Here the other slice is the remote home, so only the map query has
   a meaning, and the model calls of a remote home must not come. */
void fbm_link_enable(int enable) { (void)enable; }

void fbm_link_gateway(int agent) { (void)agent; }

int fbm_link_remote(long long line) { return fbm_map_remote(line); }

void fbm_remote_mem_read(long long line, int beat, svBitVecVal *data) {
  int word;
  for (word = 0; word < 8; word++) data[word] = 0;
  if (beat == 0) model_error("remote home model read of line 0x%llx in the two-slice bench", line);
}

void fbm_remote_mem_write(long long line, int beat, const svBitVecVal *data, unsigned int strb) {
  (void)data;
  (void)strb;
  if (beat == 0) model_error("remote home model write of line 0x%llx in the two-slice bench", line);
}

int fbm_remote_check(long long line, const svBitVecVal *data, const char *what, int older) {
  (void)data;
  (void)older;
  return model_error("remote home model check of line 0x%llx (%s) in the two-slice bench", line, what);
}

int fbm_remote_agent(long long line, int state) {
  (void)state;
  return model_error("remote home model agent of line 0x%llx in the two-slice bench", line);
}

int fbm_remote_store(long long line, int word, long long value) {
  (void)word;
  (void)value;
  return model_error("remote home model store to line 0x%llx in the two-slice bench", line);
}

void fbm_remote_read_once(long long line) {
  model_error("remote home model ReadOnce of line 0x%llx in the two-slice bench", line);
}

void fbm_link_err_allow(long long line) { (void)line; }

/* MEMORY IMAGES, one per slice. A remote line never reaches the memory of its proxy. */
void fbm_mem_read(long long line, int beat, svBitVecVal *data) {
  line_rec_t *rec = find_line(line);
  int word;
  if (beat == 0 && rec->home != slice_now) {
    model_error("slice %s reads line 0x%llx from its memory, but slice %s is its home", slice_name[slice_now], line,
                rec->home < 0 ? "none" : slice_name[rec->home]);
  }
  for (word = 0; word < 8; word++) data[word] = rec->mem[slice_now][beat * 8 + word];
}

void fbm_mem_write(long long line, int beat, const svBitVecVal *data, unsigned int strb) {
  line_rec_t *rec = find_line(line);
  int byte;
  if (beat == 0 && rec->home != slice_now) {
    model_error("slice %s writes line 0x%llx to its memory, but slice %s is its home", slice_name[slice_now], line,
                rec->home < 0 ? "none" : slice_name[rec->home]);
  }
  for (byte = 0; byte < 32; byte++) {
    if ((strb >> byte) & 1u) {
      int word = beat * 8 + byte / 4;
      uint32_t mask = 0xffu << ((byte % 4) * 8);
      rec->mem[slice_now][word] = (rec->mem[slice_now][word] & ~mask) | (data[byte / 4] & mask);
    }
  }
}

/* REQUESTS */
static txn_rec_t *txn_of(int global, int txn) {
  if (txn < 0 || txn >= NUM_TXN || !txns[global][txn].valid) return NULL;
  return &txns[global][txn];
}

int fbm_req(int agent, int op, long long line, int txn, int qos, int allow_retry, int atomic_op, int atomic_dword,
            int offset, int stash, int stash_tgt) {
  int global;
  txn_rec_t *rec;
  line_rec_t *line_rec;
  (void)stash_tgt;
  if (!agent_ok(agent) || txn < 0 || txn >= NUM_TXN) return model_error("request from bad agent %d txn %d", agent, txn);
  if (is_gateway(agent)) {
    counts[0]++;
    return 0;
  }
  global = global_of(agent);
  line_rec = find_line(line);
  if (stash) return model_error("agent %s sends a stash, which the two-slice bench does not model", who(global));
  if (!allow_retry) {
    rec = txn_of(global, txn);
    if (!rec || !rec->retried) {
      return model_error("agent %s resends txn %d with no retried request of that id", who(global), txn);
    }
    rec->retried = 0;
    return 0;
  }
  if (txns[global][txn].valid) return model_error("agent %s reuses txn %d while it is outstanding", who(global), txn);
  rec = &txns[global][txn];
  memset(rec, 0, sizeof(*rec));
  rec->valid = 1;
  rec->op = op;
  rec->line = line;
  rec->qos = qos;
  rec->first_version = line_rec->version_count - 1;
  rec->atomic_op = atomic_op;
  rec->atomic_dword = atomic_dword;
  rec->offset = offset;
  if (verbose_level) {
    printf("MODEL: %s op %d line 0x%llx txn %d (home %s)\n", who(global), op, line, txn,
           line_rec->home < 0 ? "none" : slice_name[line_rec->home]);
  }
  return 0;
}

static int upgrade_done(int global, txn_rec_t *rec, int state) {
  line_rec_t *line = find_line(rec->line);
  int held = line->state[global];
  if (held == ST_I || (rec->op == REQ_UPGRADE && held != ST_S && held != ST_O)) {
    return model_error("agent %s op %d line 0x%llx answered RSP_COMP without data while it holds %s, so it would write "
                       "a line it does not have", who(global), rec->op, rec->line, state_name[held]);
  }
  if (state != ST_E && state != ST_M) {
    return model_error("agent %s op %d line 0x%llx granted %s by RSP_COMP", who(global), rec->op, rec->line,
                       state_name[state & 7]);
  }
  if (rec->op == REQ_STORE_EXCL && !(monitor_valid[global] && monitor_line[global] == rec->line)) {
    return model_error("StoreExcl of agent %s line 0x%llx succeeded after a write of another agent", who(global),
                       rec->line);
  }
  if (nobody_else(line, global, "upgraded")) return 1;
  line->state[global] = (uint8_t)((held == ST_O || held == ST_M || state == ST_M) ? ST_M : ST_E);
  monitor_clear_others(global, rec->line);
  rec->valid = 0;
  return 0;
}

int fbm_rsp(int agent, int opcode, int txn, int state, int err, int qos, int slot) {
  int global, other;
  txn_rec_t *rec;
  (void)slot;
  if (!agent_ok(agent)) return model_error("response to bad agent %d", agent);
  global = global_of(agent);
  if (opcode == RSP_CREDIT_GRANT) {
    for (other = 0; other < NUM_TXN; other++) {
      if (txns[global][other].valid && txns[global][other].retried && txns[global][other].qos == qos) return 0;
    }
    return model_error("credit grant of class %d to agent %s, which has no retried request of that class", qos,
                       who(global));
  }
  rec = txn_of(global, txn);
  if (!rec) return model_error("response opcode %d to agent %s txn %d, which has no request outstanding", opcode, who(global), txn);
  if (rec->retried) return model_error("response opcode %d to agent %s txn %d while it waits for a credit grant", opcode, who(global), txn);
  if (err) {
    counts[1]++;
    if (!allow_errors) {
      return model_error("agent %s op %d line 0x%llx got an error response (opcode %d)", who(global), rec->op, rec->line,
                         opcode);
    }
    if (rec->op == REQ_EVICT_CLEAN || rec->op == REQ_EVICT_DIRTY) find_line(rec->line)->evb[global] = EVB_NONE;
    rec->valid = 0;
    return 0;
  }
  switch (opcode) {
    case RSP_RETRY_ACK:
      rec->retried = 1;
      counts[2]++;
      return 0;
    case RSP_COMP:
      switch (rec->op) {
        case REQ_EVICT_CLEAN:
        case REQ_EVICT_DIRTY:
          find_line(rec->line)->evb[global] = EVB_NONE;
          rec->valid = 0;
          return 0;
        case REQ_UPGRADE:
        case REQ_STORE_EXCL:
          return upgrade_done(global, rec, state);
        case REQ_WRITE_CLEAN:
          if (find_line(rec->line)->state[global] == ST_M || find_line(rec->line)->state[global] == ST_O) {
            return model_error("WriteClean of agent %s line 0x%llx answered RSP_COMP while it holds %s, so it was the owner",
                               who(global), rec->line, state_name[find_line(rec->line)->state[global]]);
          }
          rec->valid = 0;
          return 0;
        case REQ_CLEAN_SHARED:
        case REQ_CLEAN_INVALID:
          rec->valid = 0;
          return 0;
        default:
          return model_error("agent %s op %d line 0x%llx answered RSP_COMP", who(global), rec->op, rec->line);
      }
    case RSP_EXCL_FAIL:
      if (rec->op != REQ_STORE_EXCL) return model_error("agent %s op %d answered RSP_EXCL_FAIL", who(global), rec->op);
      rec->valid = 0;
      counts[3]++;
      return 0;
    case RSP_COMP_DBID:
      if (rec->op != REQ_WRITE_UNIQUE_FULL && rec->op != REQ_WRITE_UNIQUE_PTL && rec->op != REQ_ATOMIC &&
          rec->op != REQ_EVICT_DIRTY && rec->op != REQ_WRITE_CLEAN) {
        return model_error("agent %s op %d line 0x%llx answered RSP_COMP_DBID", who(global), rec->op, rec->line);
      }
      if (rec->op == REQ_WRITE_CLEAN && find_line(rec->line)->state[global] == ST_S) {
        return model_error("WriteClean of agent %s line 0x%llx answered RSP_COMP_DBID while it holds S", who(global),
                           rec->line);
      }
      rec->dbid = 1;
      return 0;
    default:
      return model_error("agent %s got response opcode %d", who(global), opcode);
  }
}

/* GRANTS. A grant of S, E or M is ordered before every later request of the line by its CompAck, so its data
   must be the current value. ReadOnce has no CompAck and may return any value the line had since it was sent. */
int fbm_grant(int agent, int txn, int state, const svBitVecVal *data, int err, int forwarded) {
  int global, ok_state, other, version;
  txn_rec_t *rec;
  line_rec_t *line;
  if (!agent_ok(agent)) return model_error("grant to bad agent %d", agent);
  global = global_of(agent);
  rec = txn_of(global, txn);
  if (!rec) return model_error("data grant to agent %s txn %d, which has no request outstanding", who(global), txn);
  if (rec->retried) return model_error("data grant to agent %s txn %d while it waits for a credit grant", who(global), txn);
  line = find_line(rec->line);
  switch (rec->op) {
    case REQ_READ_SHARED: ok_state = state == ST_S || state == ST_E; break;
    case REQ_READ_UNIQUE:
    case REQ_UPGRADE:
    case REQ_STORE_EXCL: ok_state = state == ST_E || state == ST_M; break;
    case REQ_READ_ONCE: ok_state = state == ST_I; break;
    case REQ_READ_EXCL: ok_state = state == ST_S; break;
    default: return model_error("data grant to agent %s txn %d op %d", who(global), txn, rec->op);
  }
  if (!ok_state) {
    return model_error("agent %s op %d line 0x%llx granted %s (%s)", who(global), rec->op, rec->line,
                       state_name[state & 7], forwarded ? "forwarded" : "from home");
  }
  if (rec->op == REQ_STORE_EXCL && !(monitor_valid[global] && monitor_line[global] == rec->line)) {
    return model_error("StoreExcl of agent %s line 0x%llx succeeded with data after a write of another agent",
                       who(global), rec->line);
  }
  if (err) {
    counts[1]++;
    if (!allow_errors) return model_error("agent %s line 0x%llx got data flagged with an error", who(global), rec->line);
  } else if (state == ST_I) {
    for (version = line->version_count - 1; version >= rec->first_version; version--) {
      if (data_equal(line->versions[version], data)) break;
    }
    if (version < rec->first_version) {
      return stale_data(global, "ReadOnce returned a value older than its request", line, data);
    }
  } else if (!data_equal(line->cur, data)) {
    return stale_data(global, forwarded ? "granted stale data (forwarded)" : "granted stale data (from home)", line, data);
  }
  for (other = 0; other < ALL_AGENTS; other++) {
    if (other == global) continue;
    if ((state == ST_E || state == ST_M) && line->state[other] != ST_I) {
      return model_error("agent %s line 0x%llx granted %s while agent %s holds %s", who(global), rec->line,
                         state_name[state], who(other), state_name[line->state[other]]);
    }
    if (state == ST_S && (line->state[other] == ST_E || line->state[other] == ST_M)) {
      return model_error("agent %s line 0x%llx granted S while agent %s holds %s", who(global), rec->line, who(other),
                         state_name[line->state[other]]);
    }
  }
  line->state[global] = (uint8_t)state;
  if (state == ST_E || state == ST_M) monitor_clear_others(global, rec->line);
  if (rec->op == REQ_READ_EXCL) {
    monitor_valid[global] = 1;
    monitor_line[global] = rec->line;
  }
  if (line->home != slice_now) counts[4]++;
  rec->valid = 0;
  return check_swmr(line, "a data grant");
}

/* WRITES AND ATOMICS */
static uint64_t line_get(const uint32_t *words, int offset, int size) {
  uint64_t value = 0;
  int byte;
  for (byte = size - 1; byte >= 0; byte--) {
    int at = offset + byte;
    value = (value << 8) | ((words[at / 4] >> ((at % 4) * 8)) & 0xffu);
  }
  return value;
}

static void line_put(uint32_t *words, int offset, int size, uint64_t value) {
  int byte;
  for (byte = 0; byte < size; byte++) {
    int at = offset + byte;
    uint32_t mask = 0xffu << ((at % 4) * 8);
    words[at / 4] = (words[at / 4] & ~mask) | ((uint32_t)((value >> (8 * byte)) & 0xffu) << ((at % 4) * 8));
  }
}

static int64_t sign_extend(uint64_t value, int size) {
  if (size == 8) return (int64_t)value;
  return (int64_t)(int32_t)(uint32_t)value;
}

/* The home has snooped every holder before it asks for the data, in both sockets */
int fbm_write_data(int agent, int txn, const svBitVecVal *data, const svBitVecVal *be) {
  int global, byte;
  txn_rec_t *rec;
  line_rec_t *line;
  if (!agent_ok(agent)) return model_error("write data from bad agent %d", agent);
  global = global_of(agent);
  rec = txn_of(global, txn);
  if (!rec || !rec->dbid || (rec->op != REQ_WRITE_UNIQUE_FULL && rec->op != REQ_WRITE_UNIQUE_PTL)) {
    return model_error("write data from agent %s txn %d without a CompDBID", who(global), txn);
  }
  line = find_line(rec->line);
  if (nobody_else(line, global, "sends WriteUnique data")) return 1;
  for (byte = 0; byte < 64; byte++) {
    if ((be[byte / 32] >> (byte % 32)) & 1u) line_put(line->cur, byte, 1, (data[byte / 4] >> ((byte % 4) * 8)) & 0xffu);
  }
  version_push(line);
  monitor_clear_others(global, rec->line);
  rec->valid = 0;
  return 0;
}

int fbm_atomic_data(int agent, int txn, long long operand, long long swap) {
  int global, size;
  txn_rec_t *rec;
  line_rec_t *line;
  uint64_t old_value, new_value, mask, arg;
  if (!agent_ok(agent)) return model_error("atomic data from bad agent %d", agent);
  global = global_of(agent);
  rec = txn_of(global, txn);
  if (!rec || !rec->dbid || rec->op != REQ_ATOMIC) {
    return model_error("atomic data from agent %s txn %d without a CompDBID", who(global), txn);
  }
  line = find_line(rec->line);
  if (nobody_else(line, global, "sends atomic operands")) return 1;
  size = rec->atomic_dword ? 8 : 4;
  mask = size == 8 ? ~0ULL : 0xffffffffULL;
  arg = (uint64_t)operand & mask;
  old_value = line_get(line->cur, rec->offset, size);
  new_value = old_value;
  switch (rec->atomic_op) {
    case ATOMIC_ADD: new_value = (old_value + arg) & mask; break;
    case ATOMIC_SWAP: new_value = arg; break;
    case ATOMIC_CAS:
      if (old_value == arg) new_value = (uint64_t)swap & mask;
      break;
    case ATOMIC_SMIN: new_value = sign_extend(arg, size) < sign_extend(old_value, size) ? arg : old_value; break;
    case ATOMIC_SMAX: new_value = sign_extend(arg, size) > sign_extend(old_value, size) ? arg : old_value; break;
    case ATOMIC_UMIN: new_value = arg < old_value ? arg : old_value; break;
    case ATOMIC_UMAX: new_value = arg > old_value ? arg : old_value; break;
    default: return model_error("atomic op %d from agent %s", rec->atomic_op, who(global));
  }
  line_put(line->cur, rec->offset, size, new_value);
  version_push(line);
  monitor_clear_others(global, rec->line);
  rec->old_value = old_value;
  rec->result_due = 1;
  return 0;
}

int fbm_atomic_result(int agent, int txn, const svBitVecVal *data, const svBitVecVal *be, int err) {
  int global, size, byte;
  txn_rec_t *rec;
  uint64_t seen;
  if (!agent_ok(agent)) return model_error("atomic result to bad agent %d", agent);
  global = global_of(agent);
  rec = txn_of(global, txn);
  if (!rec || !rec->result_due) return model_error("atomic result to agent %s txn %d before its operand", who(global), txn);
  rec->valid = 0;
  if (err) {
    counts[1]++;
    if (!allow_errors) return model_error("atomic result to agent %s line 0x%llx flagged with an error", who(global), rec->line);
    return 0;
  }
  size = rec->atomic_dword ? 8 : 4;
  for (byte = 0; byte < 64; byte++) {
    int want = byte >= rec->offset && byte < rec->offset + size;
    int got = (be[byte / 32] >> (byte % 32)) & 1u;
    if (want != got) {
      return model_error("atomic result to agent %s line 0x%llx: byte enable %d is %d, expected %d", who(global),
                         rec->line, byte, got, want);
    }
  }
  seen = line_get((const uint32_t *)data, rec->offset, size);
  if (seen != rec->old_value) {
    return model_error("atomic result to agent %s line 0x%llx op %d: old value 0x%llx, expected 0x%llx", who(global),
                       rec->line, rec->atomic_op, (unsigned long long)seen, (unsigned long long)rec->old_value);
  }
  return 0;
}

int fbm_write_clean_data(int agent, int txn, const svBitVecVal *data, const svBitVecVal *be) {
  int global, held;
  txn_rec_t *rec;
  line_rec_t *line;
  int all = be[0] == 0xffffffffu && be[1] == 0xffffffffu;
  int none = be[0] == 0 && be[1] == 0;
  if (!agent_ok(agent)) return model_error("WriteClean data from bad agent %d", agent);
  global = global_of(agent);
  rec = txn_of(global, txn);
  if (!rec || !rec->dbid || rec->op != REQ_WRITE_CLEAN) {
    return model_error("WriteClean data from agent %s txn %d without a CompDBID", who(global), txn);
  }
  line = find_line(rec->line);
  held = line->state[global];
  if (!all && !none) return model_error("WriteClean data from agent %s with partial byte enables", who(global));
  if (all != (held == ST_M || held == ST_O)) {
    return model_error("WriteClean data from agent %s in %s with byte enables %s", who(global), state_name[held],
                       all ? "set" : "clear");
  }
  if (all && !data_equal(line->cur, data)) return stale_data(global, "WriteClean data differs", line, data);
  if (held == ST_M) line->state[global] = ST_E;
  if (held == ST_O) line->state[global] = ST_S;
  rec->valid = 0;
  return 0;
}

/* SNOOPS AND AGENT DATA */
int fbm_snoop(int agent, int opcode, long long line_addr, int fwd_agent, int fwd_txn, int slot) {
  (void)fwd_agent;
  (void)fwd_txn;
  (void)slot;
  if (!agent_ok(agent)) return model_error("snoop to bad agent %d", agent);
  if (opcode == SNP_STASH_SHARED || opcode == SNP_STASH_UNIQUE || opcode > SNP_STASH_UNIQUE) {
    return model_error("snoop opcode %d to agent %s line 0x%llx, and no stash was sent", opcode, who(global_of(agent)),
                       line_addr);
  }
  counts[5]++;
  return 0;
}

int fbm_data_out(int agent, long long line_addr, int kind, const svBitVecVal *data, int be_all) {
  int global, txn;
  line_rec_t *line;
  if (!agent_ok(agent)) return model_error("data from bad agent %d", agent);
  global = global_of(agent);
  line = find_line(line_addr);
  if (kind == DATA_EVICT) {
    if (be_all && line->evb[global] != EVB_DIRTY) {
      return model_error("agent %s sends eviction data of line 0x%llx with byte enables set after a snoop took it",
                         who(global), line_addr);
    }
    if (be_all && !data_equal(line->cur, data)) return stale_data(global, "eviction data differs", line, data);
    for (txn = 0; txn < NUM_TXN; txn++) {
      txn_rec_t *rec = &txns[global][txn];
      if (rec->valid && rec->line == line_addr && rec->op == REQ_EVICT_DIRTY) rec->valid = 0;
    }
    line->evb[global] = EVB_NONE;
    return 0;
  }
  if (!data_equal(line->cur, data)) {
    return stale_data(global, kind == DATA_FORWARD ? "forwarded data differs" : "snoop data differs", line, data);
  }
  if (kind == DATA_SNOOP && line->evb[global] == EVB_DIRTY) line->evb[global] = EVB_SNOOPED;
  return 0;
}

int fbm_state(int agent, long long line_addr, int state) {
  int global, old;
  line_rec_t *line;
  if (!agent_ok(agent)) return model_error("state change of bad agent %d", agent);
  global = global_of(agent);
  line = find_line(line_addr);
  old = line->state[global];
  if ((state == ST_M || state == ST_E) && old != ST_E && old != ST_M) {
    return model_error("agent %s line 0x%llx moves %s to %s without a grant", who(global), line_addr, state_name[old],
                       state_name[state]);
  }
  if (state == ST_O && old != ST_M && old != ST_O) {
    return model_error("agent %s line 0x%llx moves %s to O", who(global), line_addr, state_name[old]);
  }
  line->state[global] = (uint8_t)state;
  return check_swmr(line, "a state change");
}

int fbm_store(int agent, long long line_addr, int word, long long value) {
  int global;
  line_rec_t *line;
  if (!agent_ok(agent) || word < 0 || word > 7) return model_error("bad store by agent %d", agent);
  global = global_of(agent);
  line = find_line(line_addr);
  if (line->state[global] != ST_M) {
    return model_error("agent %s stores to line 0x%llx in state %s", who(global), line_addr,
                       state_name[line->state[global]]);
  }
  if (nobody_else(line, global, "stores")) return 1;
  line->cur[word * 2] = (uint32_t)(unsigned long long)value;
  line->cur[word * 2 + 1] = (uint32_t)((unsigned long long)value >> 32);
  version_push(line);
  counts[6]++;
  return 0;
}

int fbm_evict(int agent, long long line_addr, int dirty) {
  int global, old;
  line_rec_t *line;
  if (!agent_ok(agent)) return model_error("eviction by bad agent %d", agent);
  global = global_of(agent);
  line = find_line(line_addr);
  old = line->state[global];
  if (old == ST_I) return model_error("agent %s evicts line 0x%llx that it does not hold", who(global), line_addr);
  if (dirty != (old == ST_M || old == ST_O)) {
    return model_error("agent %s evicts line 0x%llx in %s as %s", who(global), line_addr, state_name[old],
                       dirty ? "dirty" : "clean");
  }
  line->state[global] = ST_I;
  line->evb[global] = dirty ? EVB_DIRTY : EVB_CLEAN;
  return 0;
}

/* STASHES are not sent in this bench */
int fbm_stash_answer(int agent, int slot, long long line, int accept, int txn) {
  (void)slot;
  (void)accept;
  (void)txn;
  return model_error("stash answer of agent %d line 0x%llx, and no stash was sent", agent, line);
}

int fbm_stash_grant(int agent, int txn, int state, const svBitVecVal *data, int err) {
  (void)txn;
  (void)state;
  (void)data;
  (void)err;
  return model_error("stash grant to agent %d, and no stash was sent", agent);
}

int fbm_stash_settle(void) { return 0; }

void fbm_stash_counts(int *offers, int *accepts, int *declines, int *drops, int *grants) {
  *offers = *accepts = *declines = *drops = *grants = 0;
}

/* QUERIES */
int fbm_holders(long long line_addr) {
  line_rec_t *line = find_line(line_addr);
  int agent, count = 0;
  for (agent = 0; agent < ALL_AGENTS; agent++) count += line->state[agent] != ST_I;
  return count;
}

int two_holds(int slice, int agent, long long line_addr) {
  return find_line(line_addr)->state[(slice & 1) * SLICE_AGENTS + agent];
}

/* RESULTS. After every agent has given its lines back, the memory of each slice holds the current value of every
   line it is home of. */
int fbm_final(void) {
  line_rec_t *rec;
  int bad = 0, agent, word;
  for (rec = all_lines; rec; rec = rec->all_next) {
    for (agent = 0; agent < ALL_AGENTS; agent++) {
      if (rec->state[agent] != ST_I || rec->evb[agent] != EVB_NONE) {
        bad++;
        model_error("final: agent %s still holds line 0x%llx (%s, eviction buffer %d)", who(agent), rec->line,
                    state_name[rec->state[agent]], rec->evb[agent]);
      }
    }
    if (rec->home < 0) continue;
    for (word = 0; word < LINE_WORDS; word++) {
      if (rec->mem[rec->home][word] != rec->cur[word]) {
        bad++;
        model_error("final: memory of slice %s line 0x%llx word %d is 0x%08x, expected 0x%08x", slice_name[rec->home],
                    rec->line, word, rec->mem[rec->home][word], rec->cur[word]);
        break;
      }
    }
  }
  return bad;
}

int fbm_errors(void) { return error_count; }

const char *fbm_first_error(void) { return first_error; }

#ifdef __cplusplus
}
#endif
