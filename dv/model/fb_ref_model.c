#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fb_ref_model.h"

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

enum {
  RSP_COMP = 0,
  RSP_COMP_DBID = 1,
  RSP_RETRY_ACK = 2,
  RSP_CREDIT_GRANT = 3,
  RSP_EXCL_FAIL = 4
};

enum {
  SNP_SHARED = 0,
  SNP_UNIQUE = 1,
  SNP_CLEAN_INVALID = 2,
  SNP_SHARED_FWD = 3,
  SNP_UNIQUE_FWD = 4,
  SNP_UNIQUE_FWD_CLEAN = 5,
  SNP_CLEAN_SHARED = 6,
  SNP_STASH_SHARED = 7,
  SNP_STASH_UNIQUE = 8
};

/* Eviction buffer states */
enum { EVB_NONE = 0, EVB_CLEAN = 1, EVB_DIRTY = 2, EVB_SNOOPED = 3 };

enum { DATA_SNOOP = 0, DATA_EVICT = 1, DATA_FORWARD = 2 };

enum { ATOMIC_ADD = 0, ATOMIC_SWAP = 1, ATOMIC_CAS = 2, ATOMIC_SMIN = 3, ATOMIC_SMAX = 4, ATOMIC_UMIN = 5, ATOMIC_UMAX = 6 };

#define MAX_AGENTS 64
#define NUM_TXN 256
#define NUM_CLASSES 4
#define LINE_WORDS 16
#define HASH_BITS 16
#define MAX_STASHES 4096
#define OP_STASH_GRANT 100 /* a target's accepted stash, outstanding under the accept's txn_id */

typedef struct line_rec {
  long long line;
  uint32_t cur[LINE_WORDS];
  uint32_t mem[LINE_WORDS];
  uint8_t state[MAX_AGENTS];
  uint8_t evb[MAX_AGENTS];
  /* An accepted write stash leaves memory alone until its target gives the line back */
  int skip_armed;
  int skip_agent;
  int returns; /* snoop and eviction data sent to the home */
  uint32_t skip_old[LINE_WORDS];
  uint32_t skip_new[LINE_WORDS];
  /* Remote lines: the remote home's memory image and its own agents' copy */
  uint32_t rmem[LINE_WORDS];
  int ra_state;
  int err_allowed; /* link error responses that a local request of the line may pass on */
  uint32_t sent[LINE_WORDS]; /* last whole line a local agent sent to the home */
  int axi_touched;
  int rmem_touched;
  struct line_rec *next;
  struct line_rec *all_next;
} line_rec_t;

typedef struct {
  int valid;
  int op;
  long long line;
  int qos;
  int allow_retry;
  int retried;   /* answered with RetryAck, waiting for a credit grant */
  int granted;   /* grant seen, CompAck may follow */
  int dbid;      /* write data requested */
  int offline;   /* sent while the agent was offline */
  int retired;   /* sent after the agent's offline operation completed */
  int malformed; /* the home must refuse it */
  int atomic_op;
  int atomic_dword;
  int offset;
  int result_due; /* operand sent, DAT_ATOMIC_RESULT expected */
  uint64_t old_value;
  int returns_at_req;            /* Atomic: the line's returns to the home at admission */
  int snoop_data;                /* Atomic: snoop or eviction data came in before the operand */
  uint32_t before[LINE_WORDS];   /* Atomic: line value before the operation */
  int snooped;                   /* ReadOnce: an owner answered SNP_CLEAN_SHARED */
  uint32_t at_snoop[LINE_WORDS]; /* ReadOnce: line value at that answer */
  long long seq;                 /* order of admission at the REQ port */
  int stash_idx;                 /* stash record of a write stash or StashOnce, or -1 */
  int remote;                    /* the line is remote under the map its admission saw */
  int remote_unsure;             /* taken while a map commit was in progress, so either map may apply */
  int linked;                    /* remote line served over the link */
  int gateway;                   /* sent by the gateway agent */
} txn_rec_t;

/* STASHES */
enum { STASH_FREE = 0, STASH_OPEN, STASH_OFFERED, STASH_ACCEPTED, STASH_DECLINED, STASH_GRANTED, STASH_DROPPED };

enum { DROP_NONE = 0, DROP_REQUESTER, DROP_OFFLINE, DROP_DISABLED };

static const char *drop_name[] = {"none", "target is the requester", "target offline", "target's stash enable clear"};

typedef struct {
  int phase;
  long long seq;
  int requester;
  int txn;
  int op;
  long long line;
  int tgt;
  int must_drop; /* a drop the model can tell from the request alone */
  int retried;
  int base_done; /* StashOnce RSP_COMP, or the write data sent */
  int slot;      /* from the requester's RSP_COMP or RSP_COMP_DBID, or -1 before it */
  int offer;     /* offer record while that offer is open, or -1 */
  int wrote;
  long long wrote_at;
  uint32_t old_value[LINE_WORDS];
  uint32_t new_value[LINE_WORDS];
} stash_rec_t;

/* OFFERS */
enum { OFFER_FREE = 0, OFFER_SENT, OFFER_ACCEPTED, OFFER_DECLINED, OFFER_GRANTED };

#define MAX_OFFERS 256

typedef struct {
  int phase;
  int slot;
  int tgt;
  long long line;
  int unique;
  long long seq_limit; /* only stashes admitted below this order can own the offer */
  long long order;
  int owner;           /* stash record, or -1 while more than one stash fits */
  int tgt_online;
  int grant_state;
  long long granted_at;
  int returns;         /* the line's returns to the home at the accept */
} offer_rec_t;

static stash_rec_t stashes[MAX_STASHES];
static offer_rec_t offer_table[MAX_OFFERS];
static long long offer_order;
static long long event_clock; /* orders write data and stash grants */
static int stash_offers, stash_accepts, stash_declines, stash_drops, stash_grants;

static line_rec_t *table[1 << HASH_BITS];
static line_rec_t *all_lines;
static txn_rec_t txns[MAX_AGENTS][NUM_TXN];
static int credit_wait[MAX_AGENTS][NUM_CLASSES];
static int grants_open[MAX_AGENTS][NUM_CLASSES];
static int online[MAX_AGENTS];
static int retired[MAX_AGENTS];
static int monitor_valid[MAX_AGENTS];
static long long monitor_line[MAX_AGENTS];
static int num_agents = MAX_AGENTS;
static int build_agents = MAX_AGENTS;
static long long req_seq;
static int monitor_unsure[MAX_AGENTS]; /* StoreExcl outcome left open after a declined unique offer */
static unsigned long long stash_enable = ~0ULL;
static int verbose_level;
static int error_count;
static char first_error[512] = "";

static const char *state_name[] = {"I", "S", "E", "M", "O", "?", "?", "?"};

/* ERRORS */
static int model_error(const char *fmt, ...) {
  va_list args;
  va_start(args, fmt);
  if (error_count == 0) {
    vsnprintf(first_error, sizeof(first_error), fmt, args);
  }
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

/* INITIAL MEMORY PATTERN */
static uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static line_rec_t *find_line(long long line) {
  unsigned idx = (unsigned)(mix64((uint64_t)line) & ((1u << HASH_BITS) - 1));
  line_rec_t *rec;
  int word;
  for (rec = table[idx]; rec; rec = rec->next) {
    if (rec->line == line) return rec;
  }
  rec = (line_rec_t *)calloc(1, sizeof(line_rec_t));
  if (!rec) {
    fprintf(stderr, "MODEL ERROR: out of memory\n");
    exit(2);
  }
  rec->line = line;
  for (word = 0; word < LINE_WORDS; word += 2) {
    uint64_t value = mix64(((uint64_t)line << 4) | (uint64_t)word);
    rec->mem[word] = (uint32_t)value;
    rec->mem[word + 1] = (uint32_t)(value >> 32);
  }
  memcpy(rec->cur, rec->mem, sizeof(rec->cur));
  memcpy(rec->rmem, rec->mem, sizeof(rec->rmem));
  rec->next = table[idx];
  table[idx] = rec;
  rec->all_next = all_lines;
  all_lines = rec;
  return rec;
}

static int agent_ok(int agent) { return agent >= 0 && agent < num_agents; }

/* ADDRESS MAP */
#define MAP_RANGES 8
#define MAP_UNIT_SHIFT 14 /* line address bits below a 1 MiB unit */

typedef struct {
  int enable;
  long long base;
  long long size;
} map_range_t;

static int link_enabled;
static int gateway_agent = -1;
static map_range_t map_shadow[MAP_RANGES];
static map_range_t map_active[MAP_RANGES];
static map_range_t map_before[MAP_RANGES];
static int map_window;
static int map_refusals;
static int map_resend_refusals; /* of those, resends on a credit grant */

static void map_clear(void) {
  memset(map_shadow, 0, sizeof(map_shadow));
  memset(map_active, 0, sizeof(map_active));
  memset(map_before, 0, sizeof(map_before));
  map_window = 0;
  map_refusals = 0;
  map_resend_refusals = 0;
}

/* The sum of base and size is not cut to the field width, so a range may reach the top of the address space */
static int map_holds(const map_range_t *map, long long line) {
  long long unit = (long long)((unsigned long long)line >> MAP_UNIT_SHIFT);
  int range;
  for (range = 0; range < MAP_RANGES; range++) {
    if (map[range].enable && unit >= map[range].base && unit < map[range].base + map[range].size) return 1;
  }
  return 0;
}

static void map_judge(txn_rec_t *rec) {
  int now_remote = map_holds(map_active, rec->line);
  if (link_enabled) {
    rec->remote = now_remote && rec->gateway;
    rec->remote_unsure = 0;
    rec->linked = now_remote && !rec->gateway;
    return;
  }
  rec->remote_unsure = map_window && now_remote != map_holds(map_before, rec->line);
  rec->remote = now_remote && !rec->remote_unsure;
}

void fbm_map_range(int range, long long base, long long size, int enable) {
  if (range < 0 || range >= MAP_RANGES) return;
  map_shadow[range].base = base & 0xfffffffLL;
  map_shadow[range].size = size & 0xfffffffLL;
  map_shadow[range].enable = enable != 0;
}

/* From here until fbm_map_settle, a request whose line the commit moves may see the old or the new map, and so
   may one taken earlier that has not been answered yet. A retried request is judged again at its resend. */
void fbm_map_commit(void) {
  int agent, txn;
  memcpy(map_before, map_active, sizeof(map_before));
  memcpy(map_active, map_shadow, sizeof(map_active));
  map_window = 1;
  for (agent = 0; agent < MAX_AGENTS; agent++) {
    for (txn = 0; txn < NUM_TXN; txn++) {
      txn_rec_t *rec = &txns[agent][txn];
      if (!rec->valid || rec->retried) continue;
      if (map_holds(map_before, rec->line) != map_holds(map_active, rec->line)) {
        rec->remote_unsure = 1;
        rec->remote = 0;
      }
    }
  }
}

void fbm_map_settle(void) { map_window = 0; }

int fbm_map_remote(long long line) { return map_holds(map_active, line); }

/* LINK
   With the link enabled the map cannot change any more, and the remote home's memory image holds the remote
   lines. A line's current value is still one per line, whichever socket changed it last. */
static int line_linked(long long line) { return link_enabled && map_holds(map_active, line); }

void fbm_link_enable(int enable) { link_enabled = enable != 0; }

/* The gateway's requests come from the remote home and are all for local lines, so one for a remote line is
   refused */
void fbm_link_gateway(int agent) { gateway_agent = agent; }

int fbm_link_remote(long long line) { return line_linked(line); }

int fbm_map_refusals(void) { return map_refusals; }

int fbm_map_resend_refusals(void) { return map_resend_refusals; }

/* SETUP */
static void stash_clear(void) {
  memset(stashes, 0, sizeof(stashes));
  memset(offer_table, 0, sizeof(offer_table));
  offer_order = 0;
  event_clock = 0;
  stash_offers = stash_accepts = stash_declines = stash_drops = stash_grants = 0;
  stash_enable = ~0ULL;
  memset(monitor_unsure, 0, sizeof(monitor_unsure));
}

static line_rec_t *find_line(long long line);
static int check_swmr(line_rec_t *rec, const char *when);
static int data_equal(const uint32_t *a, const svBitVecVal *b);
static void read_once_note(line_rec_t *line, int snooped);

void fbm_remote_mem_read(long long line, int beat, svBitVecVal *data) {
  line_rec_t *rec = find_line(line);
  int word;
  for (word = 0; word < 8; word++) data[word] = rec->rmem[beat * 8 + word];
}

void fbm_remote_mem_write(long long line, int beat, const svBitVecVal *data, unsigned int strb) {
  line_rec_t *rec = find_line(line);
  int byte;
  if (strb != 0) rec->rmem_touched = 1;
  for (byte = 0; byte < 32; byte++) {
    if ((strb >> byte) & 1u) {
      int word = beat * 8 + byte / 4;
      uint32_t mask = 0xffu << ((byte % 4) * 8);
      rec->rmem[word] = (rec->rmem[word] & ~mask) | (data[byte / 4] & mask);
    }
  }
}

/* Data that reaches the remote home from the link must be the line's current value. A socket that keeps the line
   unique may write it again after a local agent gave it to the home, so with older set the line that a local agent
   last sent to the home stands too. */
int fbm_remote_check(long long line_addr, const svBitVecVal *data, const char *what, int older) {
  line_rec_t *line = find_line(line_addr);
  int word;
  if (older && data_equal(line->sent, data)) return 0;
  for (word = 0; word < LINE_WORDS; word++) {
    if (line->cur[word] != (uint32_t)data[word]) {
      return model_error("%s of line 0x%llx at the remote home: word %d is 0x%08x, current value 0x%08x", what, line_addr,
                         word, (unsigned)data[word], line->cur[word]);
    }
  }
  return 0;
}

/* The remote home's own agents, taken together as one holder */
int fbm_remote_agent(long long line_addr, int state) {
  line_rec_t *line = find_line(line_addr);
  int agent;
  line->ra_state = state;
  if (state == ST_I) return 0;
  for (agent = 0; agent < num_agents; agent++) {
    int st = line->state[agent];
    if (st == ST_I) continue;
    if (state == ST_E || state == ST_M || st == ST_E || st == ST_M || st == ST_O) {
      return model_error("line 0x%llx: a remote agent takes %s while agent %d holds %s", line_addr, state_name[state & 7],
                         agent, state_name[st]);
    }
  }
  return 0;
}

int fbm_remote_store(long long line_addr, int word, long long value) {
  line_rec_t *line = find_line(line_addr);
  if (word < 0 || word > 7) return model_error("bad remote store to line 0x%llx", line_addr);
  if (line->ra_state != ST_E && line->ra_state != ST_M) {
    return model_error("remote agent stores to line 0x%llx in %s", line_addr, state_name[line->ra_state & 7]);
  }
  if (fbm_remote_agent(line_addr, ST_M)) return 1;
  line->cur[word * 2] = (uint32_t)(unsigned long long)value;
  line->cur[word * 2 + 1] = (uint32_t)((unsigned long long)value >> 32);
  return 0;
}

/* The remote home answered a link ReadOnce, so a local ReadOnce of the line may get the value of that moment */
void fbm_remote_read_once(long long line_addr) { read_once_note(find_line(line_addr), 1); }

void fbm_link_err_allow(long long line_addr) { find_line(line_addr)->err_allowed++; }

void fbm_init(int agents, int agents_in_build, int verbose) {
  int agent;
  num_agents = agents > MAX_AGENTS ? MAX_AGENTS : agents;
  build_agents = agents_in_build > MAX_AGENTS ? MAX_AGENTS : agents_in_build;
  verbose_level = verbose;
  memset(txns, 0, sizeof(txns));
  memset(credit_wait, 0, sizeof(credit_wait));
  memset(grants_open, 0, sizeof(grants_open));
  for (agent = 0; agent < MAX_AGENTS; agent++) online[agent] = 1;
  memset(retired, 0, sizeof(retired));
  memset(monitor_valid, 0, sizeof(monitor_valid));
  stash_clear();
  map_clear();
  link_enabled = 0;
  gateway_agent = -1;
}

/* Agents are reset with the slice, so dirty data they held is gone and memory is the truth again. The stash
   enable mask and the counters return to their reset values with the slice. */
void fbm_reset(void) {
  line_rec_t *rec;
  for (rec = all_lines; rec; rec = rec->all_next) {
    memset(rec->state, 0, sizeof(rec->state));
    memset(rec->evb, 0, sizeof(rec->evb));
    memcpy(rec->cur, line_linked(rec->line) ? rec->rmem : rec->mem, sizeof(rec->cur));
    rec->skip_armed = 0;
    rec->ra_state = ST_I;
    rec->err_allowed = 0;
  }
  link_enabled = 0;
  memset(txns, 0, sizeof(txns));
  memset(credit_wait, 0, sizeof(credit_wait));
  memset(grants_open, 0, sizeof(grants_open));
  memset(monitor_valid, 0, sizeof(monitor_valid));
  stash_clear();
  map_clear();
}

/* Active stash enable mask, as the last accepted commit left it */
void fbm_set_stash_enable(long long mask) { stash_enable = (unsigned long long)mask; }

/* Taking an agent offline clears its monitor */
void fbm_set_online(int agent, int value) {
  if (!agent_ok(agent)) return;
  online[agent] = value;
  if (!value) monitor_valid[agent] = 0;
  if (value) retired[agent] = 0;
}

/* Once the offline operation has completed, evictions are refused too */
void fbm_offline_done(int agent) {
  if (agent_ok(agent)) retired[agent] = 1;
}

/* EXCLUSIVE MONITORS */
static int monitor_armed(int agent, long long line) { return monitor_valid[agent] && monitor_line[agent] == line; }

static void monitor_clear_others(int agent, long long line) {
  int other;
  for (other = 0; other < MAX_AGENTS; other++) {
    if (other != agent && monitor_valid[other] && monitor_line[other] == line) {
      monitor_valid[other] = 0;
      monitor_unsure[other] = 0;
    }
  }
}

/* The other monitors on the line may or may not have been cleared, so the next StoreExcl of each decides */
static void monitor_unsure_others(int agent, long long line) {
  int other;
  for (other = 0; other < MAX_AGENTS; other++) {
    if (other != agent && monitor_valid[other] && monitor_line[other] == line) monitor_unsure[other] = 1;
  }
}

/* MEMORY IMAGE */
void fbm_mem_read(long long line, int beat, svBitVecVal *data) {
  line_rec_t *rec = find_line(line);
  int word;
  for (word = 0; word < 8; word++) data[word] = rec->mem[beat * 8 + word];
}

static uint32_t byte_of(const uint32_t *words, int byte) { return (words[byte / 4] >> ((byte % 4) * 8)) & 0xffu; }

/* A memory write that carries the new bytes of an accepted write stash, before its target gave the line back,
   is the write that the accept must skip. Bytes that the stash left as they were tell nothing, and snoop data
   written for the same transaction holds the old bytes. */
static void skip_check(line_rec_t *rec, int beat, const svBitVecVal *data, unsigned int strb) {
  int byte, changed = 0, matched = 0;
  if (!rec->skip_armed) return;
  for (byte = 0; byte < 32; byte++) {
    int at = beat * 32 + byte;
    if (!((strb >> byte) & 1u)) continue;
    if (byte_of(rec->skip_old, at) == byte_of(rec->skip_new, at)) continue;
    changed++;
    if (byte_of((const uint32_t *)data, byte) == byte_of(rec->skip_new, at)) matched++;
  }
  if (changed != 0 && matched == changed) {
    model_error("line 0x%llx written to memory with the data of a write stash that agent %d accepted", rec->line,
                rec->skip_agent);
    rec->skip_armed = 0;
  }
}

static void skip_arm(line_rec_t *rec, const stash_rec_t *stash);

void fbm_mem_write(long long line, int beat, const svBitVecVal *data, unsigned int strb) {
  line_rec_t *rec = find_line(line);
  int byte;
  if (line_linked(line) && !rec->axi_touched) {
    rec->axi_touched = 1;
    model_error("line 0x%llx is remote and was written to AXI memory", line);
  }
  skip_check(rec, beat, data, strb);
  for (byte = 0; byte < 32; byte++) {
    if ((strb >> byte) & 1u) {
      int word = beat * 8 + byte / 4;
      int shift = (byte % 4) * 8;
      uint32_t mask = 0xffu << shift;
      rec->mem[word] = (rec->mem[word] & ~mask) | (data[byte / 4] & mask);
    }
  }
}

/* COHERENCE INVARIANT */
static int check_swmr(line_rec_t *rec, const char *when) {
  int agent, unique = -1, owners = 0, holders = 0;
  for (agent = 0; agent < num_agents; agent++) {
    int st = rec->state[agent];
    if (st != ST_I) holders++;
    if (st == ST_E || st == ST_M) unique = agent;
    if (st == ST_M || st == ST_O) owners++;
  }
  if (owners > 1) {
    return model_error("line 0x%llx: %d owners (M or O) after %s", rec->line, owners, when);
  }
  if (unique >= 0 && holders > 1) {
    return model_error("line 0x%llx: agent %d holds %s while %d agents hold copies, after %s", rec->line,
                       unique, state_name[rec->state[unique]], holders, when);
  }
  if (holders != 0 && (rec->ra_state == ST_E || rec->ra_state == ST_M || (rec->ra_state == ST_S && (unique >= 0 || owners)))) {
    return model_error("line 0x%llx: %d local agents hold copies while a remote agent holds %s, after %s", rec->line,
                       holders, state_name[rec->ra_state & 7], when);
  }
  return 0;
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
  return -1;
}

/* PORT EVENTS */
static int is_eviction(int op) { return op == REQ_EVICT_CLEAN || op == REQ_EVICT_DIRTY; }

static int is_write(int op) { return op == REQ_WRITE_UNIQUE_FULL || op == REQ_WRITE_UNIQUE_PTL || op == REQ_ATOMIC; }

/* Operand size and alignment as the request carries them */
static int atomic_misaligned(int op, int dword, int offset) {
  int size = dword ? 8 : 4;
  int align = op == ATOMIC_CAS ? 2 * size : size;
  if (op > ATOMIC_UMAX) return 1;
  return offset % align != 0;
}

static int refusal_due(txn_rec_t *rec);

/* STASH RECORDS */
static int is_stash_once(int op) { return op == REQ_STASH_ONCE_SHARED || op == REQ_STASH_ONCE_UNIQUE; }

static int is_write_unique(int op) { return op == REQ_WRITE_UNIQUE_FULL || op == REQ_WRITE_UNIQUE_PTL; }

static int is_stash_request(int op, int stash) { return is_stash_once(op) || (is_write_unique(op) && stash); }

/* The stash flag belongs to the write opcodes and the StashOnce opcodes, and a StashOnce always carries it */
static int stash_fields_malformed(int op, int stash, int tgt) {
  if (is_stash_once(op) && !stash) return 1;
  if (stash && !is_stash_once(op) && !is_write_unique(op)) return 1;
  return is_stash_request(op, stash) && tgt >= build_agents;
}

static int stash_must_drop(int requester, int tgt) {
  if (tgt == requester) return DROP_REQUESTER;
  if (tgt >= MAX_AGENTS || !online[tgt]) return DROP_OFFLINE;
  if (!((stash_enable >> tgt) & 1ULL)) return DROP_DISABLED;
  return DROP_NONE;
}

static int stash_finished(const stash_rec_t *rec) {
  return rec->phase == STASH_DECLINED || rec->phase == STASH_GRANTED || rec->phase == STASH_DROPPED;
}

/* A finished record is kept until its requester's part is over too, because the write data may still come */
static void stash_release(int idx) {
  if (stash_finished(&stashes[idx]) && stashes[idx].base_done) stashes[idx].phase = STASH_FREE;
}

static int stash_alloc(void) {
  int idx;
  for (idx = 0; idx < MAX_STASHES; idx++) {
    if (stashes[idx].phase == STASH_FREE) return idx;
  }
  return -1;
}

static void stash_drop(int idx) {
  stash_rec_t *rec = &stashes[idx];
  rec->phase = STASH_DROPPED;
  stash_drops++;

  /* A StashOnceUnique dropped at the offer pass had cleared the monitors at its first pass, one dropped at the
     first pass had not */
  if (rec->op == REQ_STASH_ONCE_UNIQUE && rec->must_drop == DROP_NONE) monitor_unsure_others(rec->tgt, rec->line);
  if (verbose_level > 1) {
    printf("MODEL: stash of agent %d txn %d line 0x%llx to agent %d dropped\n", rec->requester, rec->txn, rec->line,
           rec->tgt);
  }
  stash_release(idx);
}

/* OFFER ATTRIBUTION
   An offer carries the slot of its stash's transaction, which the requester's RSP_COMP (StashOnce) or
   RSP_COMP_DBID (write stash) names as well. Either can come first, so an offer whose slot fits more than one
   stash is held, with its answer and grant, until the responses leave exactly one. As for every request, the
   model takes a stash's response to leave while the stash is served, so the first response that names the slot
   of a held offer is its owner's. */
static int offer_closed(const offer_rec_t *offer) {
  return offer->phase == OFFER_DECLINED || offer->phase == OFFER_GRANTED;
}

static int grant_allowed(const stash_rec_t *rec, const offer_rec_t *offer) {
  switch (rec->op) {
    case REQ_STASH_ONCE_SHARED: return offer->grant_state == ST_S || offer->grant_state == ST_E;
    case REQ_STASH_ONCE_UNIQUE: return offer->grant_state == ST_E;
    default: return offer->grant_state == ST_M && rec->wrote && rec->wrote_at < offer->granted_at;
  }
}

/* The stash can own the offer: admitted before it, not yet offered, and on its slot or on a slot still unknown */
static int offer_fits(const offer_rec_t *offer, const stash_rec_t *rec) {
  if (rec->phase != STASH_OPEN || rec->retried || rec->seq >= offer->seq_limit) return 0;
  if (rec->line != offer->line || rec->tgt != offer->tgt || (rec->op == REQ_STASH_ONCE_SHARED) == offer->unique) return 0;
  if (rec->slot >= 0 && rec->slot != offer->slot) return 0;
  return offer->phase != OFFER_GRANTED || grant_allowed(rec, offer);
}

static int offer_held(const offer_rec_t *offer) { return offer->phase != OFFER_FREE && offer->owner < 0; }

static int stash_held(int idx) {
  int o;
  for (o = 0; o < MAX_OFFERS; o++) {
    if (offer_held(&offer_table[o]) && offer_fits(&offer_table[o], &stashes[idx])) return 1;
  }
  return 0;
}

/* A target that is online at the offer may have come back online before the stash's first pass */
static int offer_must_drop(const offer_rec_t *offer, const stash_rec_t *rec) {
  if (rec->must_drop == DROP_OFFLINE && offer->tgt_online) return DROP_NONE;
  return rec->must_drop;
}

static int stash_phase_of(const offer_rec_t *offer) {
  switch (offer->phase) {
    case OFFER_ACCEPTED: return STASH_ACCEPTED;
    case OFFER_DECLINED: return STASH_DECLINED;
    case OFFER_GRANTED: return STASH_GRANTED;
    default: return STASH_OFFERED;
  }
}

/* An offer is kept until it is closed and its owner known */
static void offer_settle(int o) {
  offer_rec_t *offer = &offer_table[o];
  int owner = offer->owner;
  if (owner < 0 || !offer_closed(offer)) return;
  stashes[owner].offer = -1;
  offer->phase = OFFER_FREE;
  stash_release(owner);
}

static int stash_finish_older(long long line, long long seq, long long before_order, const char *what);

static int offer_take(int o, int idx) {
  offer_rec_t *offer = &offer_table[o];
  stash_rec_t *rec = &stashes[idx];
  line_rec_t *line = find_line(offer->line);
  int must = offer_must_drop(offer, rec);
  offer->owner = idx;
  rec->offer = o;
  rec->slot = offer->slot;
  rec->phase = stash_phase_of(offer);
  if (verbose_level > 1) {
    printf("MODEL: offer on slot %d to agent %d line 0x%llx is the stash of agent %d txn %d\n", offer->slot, offer->tgt,
           offer->line, rec->requester, rec->txn);
  }
  if (must) {
    return model_error("stash of agent %d (op %d) line 0x%llx was offered to agent %d on slot %d, but it must be dropped (%s)",
                       rec->requester, rec->op, rec->line, rec->tgt, offer->slot, drop_name[must]);
  }
  if (stash_finish_older(rec->line, rec->seq, offer->order, "a stash offer was sent")) return 1;

  /* An accept resolved after the target gave the line back has nothing left for the skip check */
  if ((rec->phase == STASH_ACCEPTED || rec->phase == STASH_GRANTED) && rec->wrote && line->returns == offer->returns) {
    skip_arm(line, rec);
  }
  offer_settle(o);
  return 0;
}

/* Held offers with exactly one stash left are taken, oldest offer first, until nothing changes */
static int offers_resolve(void) {
  int changed = 1;
  while (changed) {
    int o, idx;
    int pick = -1;
    changed = 0;
    for (o = 0; o < MAX_OFFERS; o++) {
      if (offer_held(&offer_table[o]) && (pick < 0 || offer_table[o].order < offer_table[pick].order)) {
        int count = 0;
        for (idx = 0; idx < MAX_STASHES && count < 2; idx++) count += offer_fits(&offer_table[o], &stashes[idx]);
        if (count < 2) pick = o;
      }
    }
    if (pick >= 0) {
      offer_rec_t *offer = &offer_table[pick];
      int found = -1;
      for (idx = 0; idx < MAX_STASHES; idx++) {
        if (offer_fits(offer, &stashes[idx])) found = idx;
      }
      if (found < 0) {
        offer->phase = OFFER_FREE;
        return model_error("stash offer on slot %d to agent %d line 0x%llx fits no open stash", offer->slot, offer->tgt,
                           offer->line);
      }
      if (offer_take(pick, found)) return 1;
      changed = 1;
    }
  }
  return 0;
}

/* The requester's response names the stash's slot. Every other stash still waiting on that slot held it before
   and was dropped. */
static int stash_bind(int idx, int slot) {
  stash_rec_t *rec = &stashes[idx];
  int o, other;
  if (rec->slot >= 0 && rec->slot != slot) {
    return model_error("stash of agent %d txn %d line 0x%llx: the response names slot %d, but its offer came on slot %d",
                       rec->requester, rec->txn, rec->line, slot, rec->slot);
  }
  rec->slot = slot;
  for (o = 0; o < MAX_OFFERS; o++) {
    offer_rec_t *offer = &offer_table[o];
    int older = -1;
    if (!offer_held(offer) || offer->slot != slot || !offer_fits(offer, rec)) continue;
    for (other = 0; other < MAX_STASHES; other++) {
      if (other != idx && stashes[other].slot == slot && offer_fits(offer, &stashes[other])) older = other;
    }

    /* A stash that named the slot before this one owns the offer only if the offer was closed before this stash
       came. Once the offer is closed the messages cannot tell the two apart, so the older one takes it if it may,
       which leaves this one free for an offer of its own. */
    if (older >= 0 && offer_closed(offer) && offer_must_drop(offer, &stashes[older]) == DROP_NONE) {
      if (offer_take(o, older)) return 1;
    } else if (offer_take(o, idx)) {
      return 1;
    }
  }
  for (other = 0; other < MAX_STASHES; other++) {
    stash_rec_t *prev = &stashes[other];
    if (other == idx || prev->slot != slot) continue;
    if (prev->phase == STASH_OFFERED || prev->phase == STASH_ACCEPTED) {
      return model_error("agent %d txn %d got slot %d while the stash of agent %d to agent %d was still %s there",
                         rec->requester, rec->txn, slot, prev->requester, prev->tgt,
                         prev->phase == STASH_OFFERED ? "unanswered" : "waiting for its data");
    }
    if (prev->phase == STASH_OPEN && !prev->retried && !stash_held(other)) stash_drop(other);
  }
  return offers_resolve();
}

/* Requests to a line are served in admission order, and a stash holds the line until its target has answered and
   taken its data. Once a later request on the line is served, every older stash there is over, and an offer sent
   before belongs to that request or to an older stash. */
static int stash_finish_older(long long line, long long seq, long long before_order, const char *what) {
  int idx, o;
  for (o = 0; o < MAX_OFFERS; o++) {
    offer_rec_t *offer = &offer_table[o];
    if (offer_held(offer) && offer->line == line && offer->order < before_order && offer->seq_limit > seq + 1) {
      offer->seq_limit = seq + 1;
    }
  }
  if (offers_resolve()) return 1;
  for (o = 0; o < MAX_OFFERS; o++) {
    offer_rec_t *offer = &offer_table[o];
    int own = 0;
    if (!offer_held(offer) || offer->line != line || offer->order >= before_order || offer_closed(offer)) continue;
    for (idx = 0; idx < MAX_STASHES; idx++) own |= stashes[idx].seq == seq && offer_fits(offer, &stashes[idx]);
    if (!own) {
      return model_error("%s on line 0x%llx while the offer on slot %d to agent %d was still %s", what, line, offer->slot,
                         offer->tgt, offer->phase == OFFER_SENT ? "unanswered" : "waiting for its data");
    }
  }
  for (idx = 0; idx < MAX_STASHES; idx++) {
    stash_rec_t *rec = &stashes[idx];
    if (rec->phase == STASH_FREE || rec->retried || rec->line != line || rec->seq >= seq) continue;
    if (rec->phase == STASH_OPEN && !stash_held(idx)) {
      stash_drop(idx);
    } else if (rec->phase == STASH_OFFERED || rec->phase == STASH_ACCEPTED) {
      return model_error("%s on line 0x%llx while the stash of agent %d to agent %d was still %s", what, line,
                         rec->requester, rec->tgt, rec->phase == STASH_OFFERED ? "unanswered" : "waiting for its data");
    }
  }
  return 0;
}

static int stash_accepted_by(int agent, long long line) {
  int o;
  for (o = 0; o < MAX_OFFERS; o++) {
    if (offer_table[o].phase == OFFER_ACCEPTED && offer_table[o].tgt == agent && offer_table[o].line == line) return 1;
  }
  return 0;
}

int fbm_req(int agent, int op, long long line, int txn, int qos, int allow_retry, int atomic_op, int atomic_dword,
            int offset, int stash, int stash_tgt) {
  txn_rec_t *rec;
  int other;
  if (!agent_ok(agent) || txn < 0 || txn >= NUM_TXN) return model_error("request from bad agent %d txn %d", agent, txn);
  rec = &txns[agent][txn];
  if (stash_accepted_by(agent, line)) {
    return model_error("agent %d sends op %d to line 0x%llx while it waits for the data of a stash it accepted", agent, op,
                       line);
  }

  /* Resend of a retried request */
  if (rec->valid && rec->retried) {
    if (allow_retry) return model_error("agent %d txn %d resent with allow_retry set", agent, txn);
    if (rec->line != line || rec->op != op) return model_error("agent %d txn %d resent with other fields", agent, txn);
    if (grants_open[agent][rec->qos] == 0) {
      return model_error("agent %d txn %d resent without a credit grant", agent, txn);
    }
    grants_open[agent][rec->qos]--;
    credit_wait[agent][rec->qos]--;
    rec->retried = 0;
    rec->allow_retry = 0;
    rec->offline = !online[agent];
    rec->retired = retired[agent];
    map_judge(rec);
    rec->snooped = 0;
    rec->seq = ++req_seq;
    if (rec->stash_idx >= 0) {
      stash_rec_t *entry = &stashes[rec->stash_idx];
      if (entry->tgt != stash_tgt) return model_error("agent %d txn %d resent with another stash target", agent, txn);
      entry->retried = 0;
      entry->seq = rec->seq;
      entry->must_drop = stash_must_drop(agent, stash_tgt);
    }
    return 0;
  }
  if (rec->valid) return model_error("agent %d reuses txn %d while it is outstanding", agent, txn);

  for (other = 0; other < NUM_TXN; other++) {
    if (txns[agent][other].valid && txns[agent][other].line == line) {
      return model_error("agent %d sends a second request to line 0x%llx (txn %d and %d)", agent, line, other, txn);
    }
  }
  memset(rec, 0, sizeof(*rec));
  rec->valid = 1;
  rec->op = op;
  rec->line = line;
  rec->qos = qos & (NUM_CLASSES - 1);
  rec->allow_retry = allow_retry;
  rec->offline = !online[agent];
  rec->retired = retired[agent];
  rec->atomic_op = atomic_op;
  rec->atomic_dword = atomic_dword;
  rec->offset = offset;
  rec->seq = ++req_seq;
  rec->stash_idx = -1;
  rec->gateway = agent == gateway_agent;
  if (op == REQ_ATOMIC) rec->returns_at_req = find_line(line)->returns;
  rec->malformed = op > REQ_WRITE_CLEAN || (op == REQ_ATOMIC && atomic_misaligned(atomic_op, atomic_dword, offset)) ||
                   stash_fields_malformed(op, stash, stash_tgt);
  map_judge(rec);
  if (is_stash_request(op, stash) && !rec->malformed && !refusal_due(rec)) {
    int idx = stash_alloc();
    stash_rec_t *entry;
    if (idx < 0) return model_error("more than %d stashes outstanding", MAX_STASHES);
    entry = &stashes[idx];
    memset(entry, 0, sizeof(*entry));
    entry->phase = STASH_OPEN;
    entry->seq = rec->seq;
    entry->requester = agent;
    entry->txn = txn;
    entry->op = op;
    entry->line = line;
    entry->tgt = stash_tgt;
    entry->must_drop = stash_must_drop(agent, stash_tgt);
    entry->slot = -1;
    entry->offer = -1;
    rec->stash_idx = idx;
  }
  if (verbose_level > 1) {
    printf("MODEL: agent %d txn %d op %d line 0x%llx stash %d to %d\n", agent, txn, op, line, stash, stash_tgt);
  }
  return 0;
}

static void txn_close(int agent, int txn) { txns[agent][txn].valid = 0; }

/* An owner that keeps E after SNP_CLEAN_SHARED may store silently before the ReadOnce data arrives, so the
   ReadOnce value is the one the owner had when it answered. A write through the home makes that value old. */
static void read_once_note(line_rec_t *line, int snooped) {
  int agent, txn;
  for (agent = 0; agent < num_agents; agent++) {
    for (txn = 0; txn < NUM_TXN; txn++) {
      txn_rec_t *rec = &txns[agent][txn];
      if (!rec->valid || rec->retried || rec->op != REQ_READ_ONCE || rec->line != line->line) continue;
      rec->snooped = snooped;
      if (snooped) memcpy(rec->at_snoop, line->cur, sizeof(rec->at_snoop));
    }
  }
}

/* A request that must be refused may only get RSP_COMP with err */
static int refusal_due(txn_rec_t *rec) {
  return rec->malformed || rec->retired || (rec->offline && !is_eviction(rec->op)) || rec->remote;
}

static const char *refusal_name(const txn_rec_t *rec) {
  if (rec->malformed) return "malformed";
  if (rec->retired || (rec->offline && !is_eviction(rec->op))) return "agent offline";
  return "remote line, link disabled";
}

/* A refusal for a remote line changes nothing at the home. A dirty eviction refused so loses its data, and the
   line keeps the value memory holds. */
static int remote_refused(int agent, txn_rec_t *rec, line_rec_t *line) {
  if (rec->malformed || rec->retired || (rec->offline && !is_eviction(rec->op))) return 0;
  if (!rec->remote && !rec->remote_unsure) return 0;
  map_refusals++;
  if (!rec->allow_retry) map_resend_refusals++;
  if (rec->op == REQ_EVICT_DIRTY && line->evb[agent] == EVB_DIRTY) {
    if (verbose_level) printf("MODEL: EvictDirty of agent %d line 0x%llx refused as remote, its data is lost\n", agent, rec->line);
    memcpy(line->cur, line->mem, sizeof(line->cur));
    line->evb[agent] = EVB_NONE;
  }
  return 1;
}

static int nobody_holds(line_rec_t *line, const char *what, int agent) {
  int other;
  for (other = 0; other < num_agents; other++) {
    if (line->state[other] != ST_I) {
      return model_error("%s to agent %d line 0x%llx while agent %d still holds %s", what, agent, line->line, other,
                         state_name[line->state[other]]);
    }
  }
  return 0;
}

/* Upgrade or StoreExcl answered without data */
static int upgrade_done(int agent, txn_rec_t *rec, line_rec_t *line, int state) {
  int other;
  int held = line->state[agent];
  if (state != ST_E && state != ST_M) {
    return model_error("op %d of agent %d line 0x%llx completed with state %s", rec->op, agent, rec->line, state_name[state & 7]);
  }
  if (held == ST_I || (rec->op == REQ_UPGRADE && held != ST_S && held != ST_O)) {
    return model_error("op %d of agent %d line 0x%llx completed without data, but the agent holds %s", rec->op, agent,
                       rec->line, state_name[held]);
  }
  for (other = 0; other < num_agents; other++) {
    if (other != agent && line->state[other] != ST_I) {
      return model_error("op %d of agent %d line 0x%llx completed while agent %d still holds %s", rec->op, agent, rec->line,
                         other, state_name[line->state[other]]);
    }
  }
  /* An owner that upgrades keeps its dirty data */
  line->state[agent] = (held == ST_O || held == ST_M || state == ST_M) ? ST_M : ST_E;
  monitor_clear_others(agent, rec->line);
  return 0;
}

/* WRITECLEAN
   The home decides at the first pass, and no snoop reaches the writer between that pass and its answer, except one
   of a later transaction overtaking an RSP_COMP. Snoops only take M or O away, and the writer writes only in M, so
   a writer in M or O at RSP_COMP was an owner when the home answered it. An owner pointer never names an agent in
   S, so RSP_COMP_DBID may find the writer in M, O or E, or in I after a broadcast of a tag-lost set. */
static int write_clean_comp(int agent, int txn, txn_rec_t *rec, line_rec_t *line) {
  int held = line->state[agent];
  if (held == ST_M || held == ST_O) {
    return model_error("WriteClean of agent %d line 0x%llx answered RSP_COMP while the agent holds %s, so it was the owner",
                       agent, rec->line, state_name[held]);
  }
  txn_close(agent, txn);
  return 0;
}

static int write_clean_dbid(int agent, int txn, txn_rec_t *rec, line_rec_t *line) {
  int held = line->state[agent];
  if (held == ST_S) {
    return model_error("WriteClean of agent %d line 0x%llx answered RSP_COMP_DBID while the agent holds S, which no owner "
                       "pointer names", agent, rec->line);
  }
  rec->dbid = 1;
  if (verbose_level > 1) printf("MODEL: WriteClean of agent %d txn %d line 0x%llx asked for data in %s\n", agent, txn,
                                rec->line, state_name[held]);
  return 0;
}

/* DAT_EVICT_DATA of a WriteClean carries the current line, every byte enable set in M or O and clear otherwise.
   A test may send fewer byte enables, and the enabled bytes must still be current. The writer then keeps a clean
   copy (M to E, O to S). */
int fbm_write_clean_data(int agent, int txn, const svBitVecVal *data, const svBitVecVal *be) {
  txn_rec_t *rec;
  line_rec_t *line;
  int byte, held, enabled = 0;
  if (!agent_ok(agent) || txn < 0 || txn >= NUM_TXN || !txns[agent][txn].valid) {
    return model_error("WriteClean data from agent %d txn %d, which has no request outstanding", agent, txn);
  }
  rec = &txns[agent][txn];
  if (rec->op != REQ_WRITE_CLEAN || !rec->dbid) {
    return model_error("WriteClean data from agent %d txn %d op %d without a CompDBID", agent, txn, rec->op);
  }
  line = find_line(rec->line);
  held = line->state[agent];
  for (byte = 0; byte < 64; byte++) {
    if (!((be[byte / 32] >> (byte % 32)) & 1u)) continue;
    enabled++;
    if (((data[byte / 4] >> ((byte % 4) * 8)) & 0xffu) != ((line->cur[byte / 4] >> ((byte % 4) * 8)) & 0xffu)) {
      return model_error("agent %d WriteClean data for line 0x%llx differs from the current value at byte %d", agent,
                         rec->line, byte);
    }
  }
  if (enabled != 0 && held != ST_M && held != ST_O) {
    return model_error("agent %d sends WriteClean data for line 0x%llx with byte enables set while it holds %s", agent,
                       rec->line, state_name[held]);
  }
  if (enabled == 0 && (held == ST_M || held == ST_O)) {
    return model_error("agent %d sends WriteClean data for line 0x%llx with byte enables clear while it holds %s", agent,
                       rec->line, state_name[held]);
  }
  line->skip_armed = 0;
  line->returns++;
  if (enabled == 64) memcpy(line->sent, line->cur, sizeof(line->sent));
  if (held == ST_M) line->state[agent] = ST_E;
  if (held == ST_O) line->state[agent] = ST_S;
  txn_close(agent, txn);
  return check_swmr(line, "a WriteClean");
}

int fbm_rsp(int agent, int opcode, int txn, int state, int err, int qos, int slot) {
  txn_rec_t *rec;
  line_rec_t *line;
  if (!agent_ok(agent)) return model_error("response to bad agent %d", agent);

  if (opcode == RSP_CREDIT_GRANT) {
    qos &= NUM_CLASSES - 1;
    if (credit_wait[agent][qos] <= grants_open[agent][qos]) {
      return model_error("credit grant to agent %d class %d without a retried request waiting", agent, qos);
    }
    grants_open[agent][qos]++;
    return 0;
  }

  if (txn < 0 || txn >= NUM_TXN || !txns[agent][txn].valid) {
    return model_error("response opcode %d to agent %d txn %d, which has no request outstanding", opcode, agent, txn);
  }
  rec = &txns[agent][txn];
  if (rec->retried) return model_error("response opcode %d to agent %d txn %d while it waits for a credit grant", opcode, agent, txn);
  line = find_line(rec->line);

  if (err) {
    if (opcode == RSP_COMP && rec->linked && line->err_allowed > 0 && !refusal_due(rec)) {
      line->err_allowed--;
      if (rec->stash_idx >= 0) stashes[rec->stash_idx].phase = STASH_FREE;
      txn_close(agent, txn);
      return offers_resolve();
    }
    if (opcode == RSP_COMP && (refusal_due(rec) || rec->remote_unsure || !online[agent])) {
      remote_refused(agent, rec, line);
      if (is_eviction(rec->op)) {
        if (line->evb[agent] == EVB_DIRTY) {
          return model_error("EvictDirty of agent %d line 0x%llx refused while its buffer holds the only dirty copy", agent,
                             rec->line);
        }
        line->evb[agent] = EVB_NONE;
      }
      /* A refused request was never admitted, so its stash is neither offered nor dropped */
      if (rec->stash_idx >= 0) stashes[rec->stash_idx].phase = STASH_FREE;
      txn_close(agent, txn);
      return offers_resolve();
    }
    return model_error("error response (opcode %d) to agent %d txn %d op %d line 0x%llx", opcode, agent, txn, rec->op, rec->line);
  }
  if (opcode != RSP_RETRY_ACK && refusal_due(rec)) {
    return model_error("agent %d txn %d op %d line 0x%llx was served (opcode %d) but must be refused (%s)", agent, txn,
                       rec->op, rec->line, opcode, refusal_name(rec));
  }
  /* An EvictClean, EvictDirty or WriteClean behind a miss that waits for a way or a back-invalidation entry gets
     RSP_COMP ahead of that miss, so such an answer says nothing about the order of older stashes */
  if (opcode != RSP_RETRY_ACK && !(opcode == RSP_COMP && (is_eviction(rec->op) || rec->op == REQ_WRITE_CLEAN)) &&
      stash_finish_older(rec->line, rec->seq, offer_order + 1, "a later request was answered")) {
    return 1;
  }

  switch (opcode) {
    case RSP_RETRY_ACK:
      if (!rec->allow_retry) return model_error("RetryAck to agent %d txn %d sent with allow_retry clear", agent, txn);
      rec->retried = 1;
      credit_wait[agent][rec->qos]++;
      if (rec->stash_idx >= 0) stashes[rec->stash_idx].retried = 1;
      return offers_resolve();

    case RSP_COMP:
      if (rec->op == REQ_WRITE_CLEAN) return write_clean_comp(agent, txn, rec, line);
      if (is_stash_once(rec->op)) {
        if (state != ST_I) return model_error("StashOnce of agent %d txn %d answered with state %s", agent, txn, state_name[state & 7]);
        if (rec->stash_idx >= 0) {
          stashes[rec->stash_idx].base_done = 1;
          if (stash_bind(rec->stash_idx, slot)) return 1;
          stash_release(rec->stash_idx);
        }
        txn_close(agent, txn);
        return 0;
      }
      if (rec->op == REQ_EVICT_CLEAN) {
        line->evb[agent] = EVB_NONE;
        txn_close(agent, txn);
        return 0;
      }
      if (rec->op == REQ_EVICT_DIRTY) {
        if (line->evb[agent] == EVB_DIRTY) {
          return model_error("EvictDirty of agent %d line 0x%llx completed without data while the line was dirty and never snooped",
                             agent, rec->line);
        }
        line->evb[agent] = EVB_NONE;
        txn_close(agent, txn);
        return 0;
      }
      if (rec->op == REQ_UPGRADE || rec->op == REQ_STORE_EXCL) {
        if (rec->op == REQ_STORE_EXCL && !monitor_armed(agent, rec->line)) {
          return model_error("StoreExcl of agent %d line 0x%llx succeeded, but its monitor was cleared", agent, rec->line);
        }
        if (rec->op == REQ_STORE_EXCL) monitor_unsure[agent] = 0;
        if (upgrade_done(agent, rec, line, state)) return 1;
        rec->granted = 1;
        txn_close(agent, txn);
        return check_swmr(line, "an upgrade");
      }
      if (rec->op == REQ_CLEAN_INVALID) {
        if (line->state[agent] != ST_I) {
          return model_error("CleanInvalid of agent %d line 0x%llx completed while the requester holds %s", agent, rec->line,
                             state_name[line->state[agent]]);
        }
        txn_close(agent, txn);
        return 0;
      }
      if (rec->op == REQ_CLEAN_SHARED) {
        if (line->state[agent] == ST_M || line->state[agent] == ST_O) {
          return model_error("CleanShared of agent %d line 0x%llx completed while the requester holds %s", agent, rec->line,
                             state_name[line->state[agent]]);
        }
        txn_close(agent, txn);
        return 0;
      }
      return model_error("Comp without data to agent %d txn %d op %d line 0x%llx", agent, txn, rec->op, rec->line);

    case RSP_COMP_DBID:
      if (rec->dbid) return model_error("second CompDBID to agent %d txn %d", agent, txn);
      if (rec->op == REQ_WRITE_CLEAN) return write_clean_dbid(agent, txn, rec, line);
      if (rec->op == REQ_EVICT_DIRTY) {
        if (line->evb[agent] != EVB_DIRTY && line->evb[agent] != EVB_SNOOPED) {
          return model_error("CompDBID to agent %d line 0x%llx without a dirty eviction pending", agent, rec->line);
        }
        rec->dbid = 1;
        return 0;
      }
      if (is_write(rec->op)) {
        if (nobody_holds(line, "CompDBID of a write", agent)) return 1;
        monitor_clear_others(agent, rec->line);
        if (rec->stash_idx >= 0 && stashes[rec->stash_idx].must_drop == DROP_NONE && monitor_armed(agent, rec->line)) {
          monitor_unsure[agent] = 1;
        }
        if (rec->stash_idx >= 0 && stash_bind(rec->stash_idx, slot)) return 1;
        rec->dbid = 1;
        return 0;
      }
      return model_error("CompDBID to agent %d txn %d op %d", agent, txn, rec->op);

    case RSP_EXCL_FAIL:
      if (rec->op != REQ_STORE_EXCL) return model_error("ExclFail to agent %d txn %d op %d", agent, txn, rec->op);
      if (monitor_armed(agent, rec->line) && !monitor_unsure[agent] && !rec->linked) {
        return model_error("StoreExcl of agent %d line 0x%llx failed, but its monitor is armed on the line", agent, rec->line);
      }
      /* A remote line's monitors are cleared whenever its socket state goes to I, at a link snoop or a socket
         eviction that the agent ports do not show in order, so the model cannot tell a cleared monitor there */
      if (monitor_unsure[agent] || rec->linked) {
        monitor_valid[agent] = 0;
        monitor_unsure[agent] = 0;
      }
      txn_close(agent, txn);
      return 0;

    default:
      return model_error("unexpected response opcode %d to agent %d txn %d op %d", opcode, agent, txn, rec->op);
  }
}

/* Eviction data sent after a CompDBID closes the eviction */
static void evict_data_sent(int agent, line_rec_t *line) {
  int txn;
  for (txn = 0; txn < NUM_TXN; txn++) {
    if (txns[agent][txn].valid && txns[agent][txn].line == line->line && txns[agent][txn].op == REQ_EVICT_DIRTY) {
      txn_close(agent, txn);
    }
  }
  line->evb[agent] = EVB_NONE;
}

int fbm_grant(int agent, int txn, int state, const svBitVecVal *data, int err, int forwarded) {
  txn_rec_t *rec;
  line_rec_t *line;
  int other, ok_state;
  if (!agent_ok(agent) || txn < 0 || txn >= NUM_TXN || !txns[agent][txn].valid) {
    return model_error("data grant to agent %d txn %d, which has no request outstanding", agent, txn);
  }
  rec = &txns[agent][txn];
  if (rec->retried) return model_error("data grant to agent %d txn %d while it waits for a credit grant", agent, txn);
  if (refusal_due(rec)) {
    return model_error("agent %d txn %d op %d line 0x%llx got data but must be refused (%s)", agent, txn, rec->op, rec->line,
                       refusal_name(rec));
  }
  line = find_line(rec->line);
  if (stash_finish_older(rec->line, rec->seq, offer_order + 1, "a later request got its data")) return 1;

  switch (rec->op) {
    case REQ_READ_SHARED: ok_state = state == ST_S || state == ST_E; break;
    case REQ_READ_UNIQUE:
    case REQ_UPGRADE:
    case REQ_STORE_EXCL: ok_state = state == ST_E || state == ST_M; break;
    case REQ_READ_ONCE: ok_state = state == ST_I; break;
    case REQ_READ_EXCL: ok_state = state == ST_S; break;
    default: return model_error("data grant to agent %d txn %d op %d", agent, txn, rec->op);
  }
  if (!ok_state) {
    return model_error("agent %d op %d line 0x%llx granted state %s (%s)", agent, rec->op, rec->line, state_name[state & 7],
                       forwarded ? "forwarded" : "from home");
  }
  if (rec->op == REQ_STORE_EXCL && !monitor_armed(agent, rec->line)) {
    return model_error("StoreExcl of agent %d line 0x%llx succeeded with data, but its monitor was cleared", agent, rec->line);
  }
  if (rec->op == REQ_STORE_EXCL) monitor_unsure[agent] = 0;
  if (state == ST_M && !forwarded && !rec->linked) {
    return model_error("agent %d op %d line 0x%llx granted M with data from the home", agent, rec->op, rec->line);
  }
  if (err) {
    if (verbose_level) printf("MODEL: agent %d line 0x%llx got data with error status\n", agent, rec->line);
  } else if (rec->op == REQ_READ_ONCE && rec->snooped && data_equal(rec->at_snoop, data)) {
    if (verbose_level > 1) printf("MODEL: agent %d ReadOnce line 0x%llx got the value at the owner's snoop answer\n", agent,
                                  rec->line);
  } else if (!data_equal(line->cur, data)) {
    int word = first_diff(line->cur, data);
    return model_error("agent %d op %d line 0x%llx got stale data (%s): word %d is 0x%08x, current value 0x%08x", agent, rec->op,
                       rec->line, forwarded ? "forwarded" : "from home", word, (unsigned)data[word], line->cur[word]);
  }
  for (other = 0; other < num_agents; other++) {
    if (other == agent) continue;
    if ((state == ST_E || state == ST_M) && line->state[other] != ST_I) {
      return model_error("agent %d line 0x%llx granted %s while agent %d holds %s", agent, rec->line, state_name[state], other,
                         state_name[line->state[other]]);
    }
    if (state == ST_S && (line->state[other] == ST_E || line->state[other] == ST_M)) {
      return model_error("agent %d line 0x%llx granted S while agent %d holds %s", agent, rec->line, other,
                         state_name[line->state[other]]);
    }
  }
  line->state[agent] = (uint8_t)state;
  if (state == ST_E || state == ST_M) monitor_clear_others(agent, rec->line);
  if (rec->op == REQ_READ_EXCL) {
    monitor_valid[agent] = 1;
    monitor_line[agent] = rec->line;
    monitor_unsure[agent] = 0;
  }
  rec->granted = 1;
  txn_close(agent, txn);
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

/* Write data after CompDBID: the enabled bytes become the line's value */
int fbm_write_data(int agent, int txn, const svBitVecVal *data, const svBitVecVal *be) {
  txn_rec_t *rec;
  line_rec_t *line;
  int byte;
  if (!agent_ok(agent) || txn < 0 || txn >= NUM_TXN || !txns[agent][txn].valid) {
    return model_error("write data from agent %d txn %d, which has no request outstanding", agent, txn);
  }
  rec = &txns[agent][txn];
  if (!rec->dbid || (rec->op != REQ_WRITE_UNIQUE_FULL && rec->op != REQ_WRITE_UNIQUE_PTL)) {
    return model_error("write data from agent %d txn %d op %d without a CompDBID", agent, txn, rec->op);
  }
  line = find_line(rec->line);
  if (rec->stash_idx >= 0) memcpy(stashes[rec->stash_idx].old_value, line->cur, sizeof(line->cur));
  for (byte = 0; byte < 64; byte++) {
    if ((be[byte / 32] >> (byte % 32)) & 1u) {
      line_put(line->cur, byte, 1, (data[byte / 4] >> ((byte % 4) * 8)) & 0xffu);
    } else if (rec->op == REQ_WRITE_UNIQUE_FULL) {
      return model_error("WriteUniqueFull from agent %d txn %d with byte %d disabled", agent, txn, byte);
    }
  }
  read_once_note(line, 0);
  if (rec->stash_idx >= 0) {
    stash_rec_t *entry = &stashes[rec->stash_idx];
    memcpy(entry->new_value, line->cur, sizeof(line->cur));
    entry->wrote = 1;
    entry->wrote_at = ++event_clock;
    entry->base_done = 1;
    if (entry->phase == STASH_ACCEPTED || entry->phase == STASH_GRANTED) skip_arm(line, entry);
    stash_release(rec->stash_idx);
  }
  txn_close(agent, txn);
  return 0;
}

/* Operand data after CompDBID. The old value is the line's current value, every other copy is gone by now. */
int fbm_atomic_data(int agent, int txn, long long operand, long long swap) {
  txn_rec_t *rec;
  line_rec_t *line;
  int size;
  uint64_t old_value, new_value, mask;
  if (!agent_ok(agent) || txn < 0 || txn >= NUM_TXN || !txns[agent][txn].valid) {
    return model_error("atomic data from agent %d txn %d, which has no request outstanding", agent, txn);
  }
  rec = &txns[agent][txn];
  if (!rec->dbid || rec->op != REQ_ATOMIC) return model_error("atomic data from agent %d txn %d without a CompDBID", agent, txn);
  line = find_line(rec->line);
  size = rec->atomic_dword ? 8 : 4;
  mask = size == 8 ? ~0ULL : 0xffffffffULL;
  memcpy(rec->before, line->cur, sizeof(rec->before));
  rec->snoop_data = line->returns != rec->returns_at_req;
  old_value = line_get(line->cur, rec->offset, size);
  new_value = old_value;
  switch (rec->atomic_op) {
    case ATOMIC_ADD: new_value = (old_value + (uint64_t)operand) & mask; break;
    case ATOMIC_SWAP: new_value = (uint64_t)operand & mask; break;
    case ATOMIC_CAS:
      if (old_value == ((uint64_t)operand & mask)) new_value = (uint64_t)swap & mask;
      break;
    case ATOMIC_SMIN:
      new_value = sign_extend((uint64_t)operand & mask, size) < sign_extend(old_value, size) ? ((uint64_t)operand & mask) : old_value;
      break;
    case ATOMIC_SMAX:
      new_value = sign_extend((uint64_t)operand & mask, size) > sign_extend(old_value, size) ? ((uint64_t)operand & mask) : old_value;
      break;
    case ATOMIC_UMIN: new_value = ((uint64_t)operand & mask) < old_value ? ((uint64_t)operand & mask) : old_value; break;
    case ATOMIC_UMAX: new_value = ((uint64_t)operand & mask) > old_value ? ((uint64_t)operand & mask) : old_value; break;
    default: return model_error("atomic op %d from agent %d txn %d", rec->atomic_op, agent, txn);
  }
  line_put(line->cur, rec->offset, size, new_value);
  read_once_note(line, 0);
  rec->old_value = old_value;
  rec->result_due = 1;
  return 0;
}

/* DAT_ATOMIC_RESULT: the old value in its own lanes, exactly those byte enables set. With err set and no snoop data
   the operation was not applied and the line not written, so the line keeps its value and the old value lanes are
   left unchecked. */
int fbm_atomic_result(int agent, int txn, const svBitVecVal *data, const svBitVecVal *be, int err) {
  txn_rec_t *rec;
  int size, byte, unknown;
  uint64_t seen;
  if (!agent_ok(agent) || txn < 0 || txn >= NUM_TXN || !txns[agent][txn].valid) {
    return model_error("atomic result to agent %d txn %d, which has no request outstanding", agent, txn);
  }
  rec = &txns[agent][txn];
  if (!rec->result_due) return model_error("atomic result to agent %d txn %d before its operand was sent", agent, txn);
  size = rec->atomic_dword ? 8 : 4;
  for (byte = 0; byte < 64; byte++) {
    int want = byte >= rec->offset && byte < rec->offset + size;
    int got = (be[byte / 32] >> (byte % 32)) & 1u;
    /* Counted, and the value is still checked */
    if (want != got) {
      model_error("atomic result to agent %d txn %d line 0x%llx op %d size %d offset %d: byte enable %d is %d, "
                         "expected %d (byte enables 0x%08x%08x)", agent, txn, rec->line, rec->atomic_op, size,
                         rec->offset, byte, got, want, (unsigned)be[1], (unsigned)be[0]);
      break;
    }
  }
  unknown = err && !rec->snoop_data;
  if (unknown) {
    line_rec_t *line = find_line(rec->line);
    memcpy(line->cur, rec->before, sizeof(line->cur));
    if (verbose_level) printf("MODEL: atomic of agent %d line 0x%llx not applied after a failed read\n", agent, rec->line);
  }
  seen = line_get((const uint32_t *)data, rec->offset, size);
  if (!unknown && seen != rec->old_value) {
    model_error("atomic result to agent %d txn %d line 0x%llx op %d offset %d: old value 0x%llx, expected 0x%llx",
                       agent, txn, rec->line, rec->atomic_op, rec->offset, (unsigned long long)seen,
                       (unsigned long long)rec->old_value);
  }
  txn_close(agent, txn);
  return 0;
}

/* STASH OFFERS, ANSWERS AND DATA */
static void skip_arm(line_rec_t *rec, const stash_rec_t *stash) {
  if (!is_write_unique(stash->op) || !stash->wrote) return;
  if (memcmp(stash->old_value, stash->new_value, sizeof(stash->old_value)) == 0) return;
  rec->skip_armed = 1;
  rec->skip_agent = stash->tgt;
  memcpy(rec->skip_old, stash->old_value, sizeof(rec->skip_old));
  memcpy(rec->skip_new, stash->new_value, sizeof(rec->skip_new));
}

static int holders_other_than(line_rec_t *line, int agent) {
  int other, count = 0;
  for (other = 0; other < num_agents; other++) count += other != agent && line->state[other] != ST_I;
  return count;
}

/* An offer opens a record of its own, taken by its stash at once when its slot fits one stash only. Monitors change
   at the stash's first pass, and the offer shows that the first pass kept the stash. A StashOnceShared clears them
   only on a miss, which the model cannot tell from an SC hit whose sharers are all evicting. */
static int stash_offer(int agent, int opcode, long long line_addr, int slot) {
  int o, idx, found = -1, writes = 0, onces = 0;
  int unique = opcode == SNP_STASH_UNIQUE;
  line_rec_t *line = find_line(line_addr);
  offer_rec_t *offer;
  for (o = 0; o < MAX_OFFERS; o++) {
    if (offer_table[o].phase == OFFER_FREE) {
      if (found < 0) found = o;
    } else if (offer_table[o].slot == slot && !offer_closed(&offer_table[o])) {
      return model_error("stash offer on slot %d to agent %d line 0x%llx while the offer on that slot to agent %d line 0x%llx "
                         "was still open", slot, agent, line_addr, offer_table[o].tgt, offer_table[o].line);
    }
  }
  if (found < 0) return model_error("more than %d stash offers open", MAX_OFFERS);
  offer = &offer_table[found];
  memset(offer, 0, sizeof(*offer));
  offer->phase = OFFER_SENT;
  offer->slot = slot;
  offer->tgt = agent;
  offer->line = line_addr;
  offer->unique = unique;
  offer->seq_limit = req_seq + 1;
  offer->order = ++offer_order;
  offer->owner = -1;
  offer->tgt_online = online[agent];
  stash_offers++;
  if (verbose_level > 1) printf("MODEL: stash offer on slot %d to agent %d line 0x%llx\n", slot, agent, line_addr);

  /* Stashes of another line or target that named this slot held it before and were dropped */
  for (idx = 0; idx < MAX_STASHES; idx++) {
    stash_rec_t *rec = &stashes[idx];
    if (rec->slot != slot || rec->phase != STASH_OPEN || rec->retried || offer_fits(offer, rec) || stash_held(idx)) continue;
    stash_drop(idx);
  }

  for (idx = 0; idx < MAX_STASHES; idx++) {
    if (!offer_fits(offer, &stashes[idx])) continue;
    if (is_write_unique(stashes[idx].op)) writes++;
    else onces++;
  }
  if (unique && onces == 0) {
    monitor_clear_others(-1, line_addr);
  } else if (unique) {
    monitor_clear_others(agent, line_addr);
    if (writes != 0 && monitor_armed(agent, line_addr)) monitor_unsure[agent] = 1;
  } else if (holders_other_than(line, agent) == 0) {
    monitor_unsure_others(agent, line_addr);
  }
  return offers_resolve();
}

/* A target must decline a line that it holds, has in its eviction buffer, or has a request outstanding for. An
   accept names the txn_id under which the target then waits for its grant. */
int fbm_stash_answer(int agent, int slot, long long line_addr, int accept, int txn) {
  int o, found = -1, other, outstanding = 0;
  line_rec_t *line;
  offer_rec_t *offer;
  txn_rec_t *grant;
  if (!agent_ok(agent) || txn < 0 || txn >= NUM_TXN) return model_error("stash answer from bad agent %d txn %d", agent, txn);
  for (o = 0; o < MAX_OFFERS; o++) {
    if (offer_table[o].phase == OFFER_SENT && offer_table[o].tgt == agent && offer_table[o].slot == slot) found = o;
  }
  if (found < 0) return model_error("agent %d answers a stash offer on slot %d that was never made", agent, slot);
  offer = &offer_table[found];
  if (offer->line != line_addr) {
    return model_error("agent %d answers the offer on slot %d for line 0x%llx, but it was for line 0x%llx", agent, slot,
                       line_addr, offer->line);
  }
  line = find_line(line_addr);
  for (other = 0; other < NUM_TXN; other++) outstanding |= txns[agent][other].valid && txns[agent][other].line == line_addr;
  if (accept && (line->state[agent] != ST_I || line->evb[agent] != EVB_NONE || outstanding)) {
    return model_error("agent %d accepts a stash of line 0x%llx while it holds %s, eviction buffer %d, request %s", agent,
                       line_addr, state_name[line->state[agent]], line->evb[agent], outstanding ? "outstanding" : "none");
  }
  if (!accept) {
    offer->phase = OFFER_DECLINED;
    stash_declines++;
    if (offer->owner >= 0) stashes[offer->owner].phase = STASH_DECLINED;
    offer_settle(found);
    return 0;
  }
  grant = &txns[agent][txn];
  if (grant->valid) return model_error("agent %d accepts a stash under txn %d, which is outstanding", agent, txn);
  memset(grant, 0, sizeof(*grant));
  grant->valid = 1;
  grant->op = OP_STASH_GRANT;
  grant->line = line_addr;
  grant->stash_idx = found;
  offer->phase = OFFER_ACCEPTED;
  offer->returns = line->returns;
  stash_accepts++;
  if (offer->owner >= 0) {
    stash_rec_t *rec = &stashes[offer->owner];
    rec->phase = STASH_ACCEPTED;
    if (rec->wrote) skip_arm(line, rec);
  }
  return 0;
}

/* DAT_COMP_DATA to the target of an accepted stash. A grant state that only some of the stashes of a held offer
   allow leaves the others out. */
int fbm_stash_grant(int agent, int txn, int state, const svBitVecVal *data, int err) {
  int o, other, idx, fits = 0;
  long long line_addr;
  line_rec_t *line;
  offer_rec_t *offer;
  if (!agent_ok(agent) || txn < 0 || txn >= NUM_TXN) return model_error("stash data to bad agent %d txn %d", agent, txn);
  if (!txns[agent][txn].valid || txns[agent][txn].op != OP_STASH_GRANT) {
    return model_error("stash data to agent %d txn %d, which accepted no stash", agent, txn);
  }
  o = txns[agent][txn].stash_idx;
  offer = &offer_table[o];
  line_addr = txns[agent][txn].line;
  txn_close(agent, txn);
  if (offer->phase != OFFER_ACCEPTED) {
    return model_error("stash data to agent %d line 0x%llx without an accepted offer", agent, line_addr);
  }
  offer->phase = OFFER_GRANTED;
  offer->grant_state = state;
  offer->granted_at = ++event_clock;
  line = find_line(line_addr);
  if (offer->owner >= 0) {
    stash_rec_t *rec = &stashes[offer->owner];
    if (is_write_unique(rec->op) && !rec->wrote) {
      return model_error("write stash of line 0x%llx granted to agent %d before the writer sent its data", line_addr, agent);
    }
    if (!grant_allowed(rec, offer)) {
      return model_error("stash (op %d) of agent %d line 0x%llx granted %s to agent %d", rec->op, rec->requester, line_addr,
                         state_name[state & 7], agent);
    }
  } else {
    for (idx = 0; idx < MAX_STASHES; idx++) fits += offer_fits(offer, &stashes[idx]);
    if (fits == 0) {
      return model_error("stash grant of %s on slot %d to agent %d line 0x%llx fits none of the stashes its offer could be",
                         state_name[state & 7], offer->slot, agent, line_addr);
    }
  }
  if (err) {
    if (verbose_level) printf("MODEL: agent %d line 0x%llx got stash data with error status\n", agent, line_addr);
  } else if (!data_equal(line->cur, data)) {
    int word = first_diff(line->cur, data);
    return model_error("stash to agent %d line 0x%llx carried stale data: word %d is 0x%08x, current value 0x%08x", agent,
                       line_addr, word, (unsigned)data[word], line->cur[word]);
  }
  for (other = 0; other < num_agents; other++) {
    if (other == agent) continue;
    if (state != ST_S && line->state[other] != ST_I) {
      return model_error("stash to agent %d line 0x%llx granted %s while agent %d holds %s", agent, line_addr,
                         state_name[state & 7], other, state_name[line->state[other]]);
    }
    if (state == ST_S && (line->state[other] == ST_E || line->state[other] == ST_M)) {
      return model_error("stash to agent %d line 0x%llx granted S while agent %d holds %s", agent, line_addr, other,
                         state_name[line->state[other]]);
    }
  }
  line->state[agent] = (uint8_t)state;
  if (state != ST_S) monitor_clear_others(agent, line_addr);
  stash_grants++;
  if (offer->owner >= 0) {
    stashes[offer->owner].phase = STASH_GRANTED;
    offer_settle(o);
  } else if (offers_resolve()) {
    return 1;
  }
  return check_swmr(line, "a stash grant");
}

/* Once the slice is quiet every response is in, so no offer can still be held, and a stash that was never offered
   was dropped */
int fbm_stash_settle(void) {
  int idx, o, count = 0;
  if (offers_resolve()) return -1;
  for (o = 0; o < MAX_OFFERS; o++) {
    offer_rec_t *offer = &offer_table[o];
    if (!offer_held(offer)) continue;
    model_error("stash offer on slot %d to agent %d line 0x%llx still fits more than one stash at a quiet point", offer->slot,
                offer->tgt, offer->line);
    offer->phase = OFFER_FREE;
  }
  for (idx = 0; idx < MAX_STASHES; idx++) {
    if (stashes[idx].phase == STASH_OPEN && !stashes[idx].retried && stashes[idx].base_done) {
      stash_drop(idx);
      count++;
    }
  }
  return count;
}

void fbm_stash_counts(int *offers, int *accepts, int *declines, int *drops, int *grants) {
  *offers = stash_offers;
  *accepts = stash_accepts;
  *declines = stash_declines;
  *drops = stash_drops;
  *grants = stash_grants;
}

int fbm_snoop(int agent, int opcode, long long line_addr, int fwd_agent, int fwd_txn, int slot) {
  txn_rec_t *rec;
  int fwd = opcode == SNP_SHARED_FWD || opcode == SNP_UNIQUE_FWD || opcode == SNP_UNIQUE_FWD_CLEAN;
  if (!agent_ok(agent)) return model_error("snoop to bad agent %d", agent);
  if (opcode > SNP_STASH_UNIQUE) return model_error("snoop with bad opcode %d to agent %d", opcode, agent);
  if (opcode == SNP_STASH_SHARED || opcode == SNP_STASH_UNIQUE) return stash_offer(agent, opcode, line_addr, slot);
  if (opcode == SNP_CLEAN_SHARED) read_once_note(find_line(line_addr), 1);
  if (!fwd) return 0;
  if (!agent_ok(fwd_agent) || fwd_txn < 0 || fwd_txn >= NUM_TXN) {
    return model_error("forwarding snoop to agent %d names bad requester %d txn %d", agent, fwd_agent, fwd_txn);
  }
  if (fwd_agent == agent) return model_error("forwarding snoop to agent %d names itself as requester", agent);
  rec = &txns[fwd_agent][fwd_txn];
  if (!rec->valid || rec->line != line_addr) {
    return model_error("forwarding snoop (opcode %d) to agent %d line 0x%llx names agent %d txn %d, which has no request to that line",
                       opcode, agent, line_addr, fwd_agent, fwd_txn);
  }
  if (opcode == SNP_SHARED_FWD && rec->op != REQ_READ_SHARED && rec->op != REQ_READ_EXCL) {
    return model_error("SnpSharedFwd for agent %d txn %d op %d", fwd_agent, fwd_txn, rec->op);
  }
  if (opcode == SNP_UNIQUE_FWD && rec->op != REQ_READ_UNIQUE && rec->op != REQ_UPGRADE && rec->op != REQ_STORE_EXCL) {
    return model_error("SnpUniqueFwd for agent %d txn %d op %d", fwd_agent, fwd_txn, rec->op);
  }
  if (opcode == SNP_UNIQUE_FWD_CLEAN && rec->op != REQ_READ_SHARED) {
    return model_error("SnpUniqueFwdClean for agent %d txn %d op %d", fwd_agent, fwd_txn, rec->op);
  }
  return stash_finish_older(line_addr, rec->seq, offer_order + 1, "a forwarding snoop was sent");
}

int fbm_data_out(int agent, long long line_addr, int kind, const svBitVecVal *data, int be_all) {
  line_rec_t *line;
  if (!agent_ok(agent)) return model_error("data from bad agent %d", agent);
  line = find_line(line_addr);
  line->skip_armed = 0;
  line->returns++;
  if (kind == DATA_EVICT) {
    if (be_all && line->evb[agent] != EVB_DIRTY) {
      return model_error("agent %d sends eviction data for line 0x%llx with byte enables set after a snoop took it", agent, line_addr);
    }
    if (!be_all && line->evb[agent] != EVB_SNOOPED) {
      return model_error("agent %d sends eviction data for line 0x%llx with byte enables clear", agent, line_addr);
    }
    if (be_all && !data_equal(line->cur, data)) {
      return model_error("agent %d eviction data for line 0x%llx differs from the current value", agent, line_addr);
    }
    if (be_all) memcpy(line->sent, line->cur, sizeof(line->sent));
    evict_data_sent(agent, line);
    return 0;
  }
  if (!data_equal(line->cur, data)) {
    return model_error("agent %d %s data for line 0x%llx differs from the current value", agent,
                       kind == DATA_FORWARD ? "forwarded" : "snoop response", line_addr);
  }
  if (kind == DATA_SNOOP) memcpy(line->sent, line->cur, sizeof(line->sent));
  if (kind == DATA_SNOOP && line->evb[agent] == EVB_DIRTY) line->evb[agent] = EVB_SNOOPED;
  return 0;
}

/* AGENT EVENTS */
int fbm_state(int agent, long long line_addr, int state) {
  line_rec_t *line;
  int old;
  if (!agent_ok(agent)) return model_error("state change of bad agent %d", agent);
  line = find_line(line_addr);
  old = line->state[agent];
  if (state == ST_M && old != ST_E && old != ST_M) {
    return model_error("agent %d line 0x%llx moves %s to M without a grant", agent, line_addr, state_name[old]);
  }
  if (state == ST_E && old != ST_E && old != ST_M) {
    return model_error("agent %d line 0x%llx moves %s to E without a grant", agent, line_addr, state_name[old]);
  }
  if (state == ST_O && old != ST_M && old != ST_O) {
    return model_error("agent %d line 0x%llx moves %s to O", agent, line_addr, state_name[old]);
  }
  line->state[agent] = (uint8_t)state;
  return check_swmr(line, "a state change");
}

int fbm_store(int agent, long long line_addr, int word, long long value) {
  line_rec_t *line;
  int other;
  if (!agent_ok(agent) || word < 0 || word > 7) return model_error("bad store by agent %d", agent);
  line = find_line(line_addr);
  if (line->state[agent] != ST_M) {
    return model_error("agent %d stores to line 0x%llx in state %s", agent, line_addr, state_name[line->state[agent]]);
  }
  for (other = 0; other < num_agents; other++) {
    if (other != agent && line->state[other] != ST_I) {
      return model_error("agent %d stores to line 0x%llx while agent %d holds %s", agent, line_addr, other,
                         state_name[line->state[other]]);
    }
  }
  line->cur[word * 2] = (uint32_t)(unsigned long long)value;
  line->cur[word * 2 + 1] = (uint32_t)((unsigned long long)value >> 32);
  return 0;
}

int fbm_evict(int agent, long long line_addr, int dirty) {
  line_rec_t *line;
  int old;
  if (!agent_ok(agent)) return model_error("eviction by bad agent %d", agent);
  line = find_line(line_addr);
  old = line->state[agent];
  if (old == ST_I) return model_error("agent %d evicts line 0x%llx that it does not hold", agent, line_addr);
  if (dirty != (old == ST_M || old == ST_O)) {
    return model_error("agent %d evicts line 0x%llx in %s as %s", agent, line_addr, state_name[old], dirty ? "dirty" : "clean");
  }
  line->state[agent] = ST_I;
  line->evb[agent] = dirty ? EVB_DIRTY : EVB_CLEAN;
  return 0;
}

/* QUERIES */
int fbm_holders(long long line_addr) {
  line_rec_t *line = find_line(line_addr);
  int agent, count = 0;
  for (agent = 0; agent < num_agents; agent++) count += line->state[agent] != ST_I;
  return count;
}

/* RESULTS */
int fbm_final(void) {
  line_rec_t *rec;
  int bad = 0, lines = 0, remote = 0, agent, word, idx;
  for (rec = all_lines; rec; rec = rec->all_next) {
    lines++;
    for (agent = 0; agent < num_agents; agent++) {
      if (rec->state[agent] != ST_I || rec->evb[agent] != EVB_NONE) {
        bad++;
        model_error("final: agent %d still holds line 0x%llx (%s, eviction buffer %d)", agent, rec->line,
                    state_name[rec->state[agent]], rec->evb[agent]);
      }
    }
    if (line_linked(rec->line)) {
      remote++;
      if (rec->ra_state != ST_I) {
        bad++;
        model_error("final: a remote agent still holds line 0x%llx (%s)", rec->line, state_name[rec->ra_state & 7]);
      }
      for (word = 0; word < LINE_WORDS; word++) {
        if (rec->rmem[word] != rec->cur[word]) {
          bad++;
          model_error("final: remote home memory line 0x%llx word %d is 0x%08x, expected 0x%08x", rec->line, word,
                      rec->rmem[word], rec->cur[word]);
          break;
        }
      }
      continue;
    }
    for (word = 0; word < LINE_WORDS; word++) {
      if (rec->mem[word] != rec->cur[word]) {
        bad++;
        model_error("final: memory line 0x%llx word %d is 0x%08x, expected 0x%08x", rec->line, word, rec->mem[word],
                    rec->cur[word]);
        break;
      }
    }
    if (rec->rmem_touched) {
      bad++;
      model_error("final: the remote home's memory was written for local line 0x%llx", rec->line);
    }
  }
  fbm_stash_settle();
  for (idx = 0; idx < MAX_OFFERS; idx++) {
    if (offer_table[idx].phase == OFFER_SENT || offer_table[idx].phase == OFFER_ACCEPTED) {
      bad++;
      model_error("final: stash offer on slot %d to agent %d line 0x%llx still %s", offer_table[idx].slot,
                  offer_table[idx].tgt, offer_table[idx].line,
                  offer_table[idx].phase == OFFER_SENT ? "unanswered" : "waiting for its data");
    }
  }
  for (idx = 0; idx < MAX_STASHES; idx++) {
    if (stashes[idx].phase == STASH_OFFERED || stashes[idx].phase == STASH_ACCEPTED) {
      bad++;
      model_error("final: stash of agent %d line 0x%llx to agent %d still %s", stashes[idx].requester, stashes[idx].line,
                  stashes[idx].tgt, stashes[idx].phase == STASH_OFFERED ? "unanswered" : "waiting for its data");
    }
  }
  printf("MODEL: final image of %d lines checked (%d of them in the remote home's memory), %d mismatches\n", lines, remote,
         bad);
  if (stash_offers + stash_drops != 0) {
    printf("MODEL: stashes offered %d, accepted %d, declined %d, granted %d, dropped %d\n", stash_offers, stash_accepts,
           stash_declines, stash_grants, stash_drops);
  }
  return bad;
}

int fbm_errors(void) { return error_count; }

const char *fbm_first_error(void) { return first_error; }
