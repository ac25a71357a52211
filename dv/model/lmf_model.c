// Luskentyre-MCFE reference model

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lmf_model.h"

#define LMF_PRINT_LIMIT 50
#define LMF_PIPE_WINDOW 8
#define LMF_BANK_MARGIN 4
#define LMF_R_BUFFER_SLACK 8
#define LMF_BANK_HISTORY 4

static const char *const class_name[LMF_CLASSES] = {"C", "RT", "BE", "W"};
static const char *const tier_name[4] = {"urgent", "coherent", "row hit", "rest"};

// ---------------------------------------------------------------------------
// Pure rules

void lmf_map_default(struct lmf_map *map) {
  memset(map, 0, sizeof(*map));
  map->subch_bit = 0;
  for (int i = 0; i < 6; i++) map->column_bit[i] = 1 + i;
  for (int i = 0; i < 3; i++) map->bank_group_bit[i] = 7 + i;
  for (int i = 0; i < 2; i++) map->bank_bit[i] = 10 + i;
  map->rank_bit = 12;
  map->row_bits = 18;
}

static int parity32(uint32_t value) {
  value ^= value >> 16;
  value ^= value >> 8;
  value ^= value >> 4;
  value ^= value >> 2;
  value ^= value >> 1;
  return (int)(value & 1);
}

static int line_bit(uint64_t line, int index) { return (int)((line >> index) & 1); }

void lmf_map_line(const struct lmf_map *map, uint64_t line, struct lmf_dram *dram) {
  uint64_t picked = 0;
  uint64_t compressed = 0;
  int position = 0;

  // Mark the selected bits
  picked |= 1ull << map->subch_bit;
  picked |= 1ull << map->rank_bit;
  for (int i = 0; i < 3; i++) picked |= 1ull << map->bank_group_bit[i];
  for (int i = 0; i < 2; i++) picked |= 1ull << map->bank_bit[i];
  for (int i = 0; i < 6; i++) picked |= 1ull << map->column_bit[i];

  // Compress the rest into the row
  for (int i = 0; i < 34; i++) {
    if (!((picked >> i) & 1)) {
      compressed |= (uint64_t)line_bit(line, i) << position;
      position++;
    }
  }
  dram->beyond = (compressed >> map->row_bits) != 0;
  dram->row = (uint32_t)(compressed & 0x3ffff);

  // Select and hash the bank bits
  dram->subch = line_bit(line, map->subch_bit);
  dram->rank = line_bit(line, map->rank_bit);
  dram->bank_group = 0;
  for (int i = 0; i < 3; i++) {
    int bit = line_bit(line, map->bank_group_bit[i]) ^ parity32(dram->row & map->bank_group_hash[i]);
    dram->bank_group |= bit << i;
  }
  dram->bank = 0;
  for (int i = 0; i < 2; i++) {
    int bit = line_bit(line, map->bank_bit[i]) ^ parity32(dram->row & map->bank_hash[i]);
    dram->bank |= bit << i;
  }
  dram->column = 0;
  for (int i = 0; i < 6; i++) dram->column |= line_bit(line, map->column_bit[i]) << i;
}

uint64_t lmf_dram_key(const struct lmf_dram *dram) {
  return ((uint64_t)dram->subch << 30) | ((uint64_t)dram->rank << 29) |
         ((uint64_t)dram->bank_group << 26) | ((uint64_t)dram->bank << 24) |
         ((uint64_t)dram->row << 6) | (uint64_t)dram->column;
}

int lmf_bank_index(const struct lmf_dram *dram) {
  return (dram->rank << 5) | (dram->bank_group << 2) | dram->bank;
}

uint8_t lmf_init_byte(uint64_t key, int byte) {
  uint64_t hash = key * 0x9E3779B97F4A7C15ull;
  return (uint8_t)((hash >> (8 * (byte % 8))) + 37u * (unsigned)(byte / 8));
}

static uint64_t lane_mask(int first, int count) {
  if (count >= 64) return ~0ull;
  return ((1ull << count) - 1) << first;
}

int lmf_split_burst(uint64_t addr, int len, int size, int burst, struct lmf_split *split) {
  int beats = len + 1;
  uint64_t bytes = 1ull << (size > 7 ? 7 : size);
  uint64_t aligned = addr & ~(bytes - 1);

  memset(split, 0, sizeof(*split) - sizeof(split->run));
  split->beats = beats;

  // Reject the burst-level error cases
  if (size > 6 || burst == LMF_BURST_FIXED || burst > LMF_BURST_WRAP) split->error = 1;
  if (burst == LMF_BURST_WRAP &&
      ((beats != 2 && beats != 4 && beats != 8 && beats != 16) || addr != aligned))
    split->error = 1;
  if (burst == LMF_BURST_INCR && !split->error &&
      (addr >> 12) != ((aligned + (uint64_t)beats * bytes - 1) >> 12))
    split->error = 1;
  if (split->error) return 1;

  // Walk the beats and cut runs at line changes
  uint64_t total = (uint64_t)beats * bytes;
  uint64_t boundary = addr - (addr % total);
  for (int beat = 0; beat < beats; beat++) {
    uint64_t beat_addr;
    int first_lane;
    int count;
    if (burst == LMF_BURST_INCR) {
      beat_addr = beat == 0 ? addr : aligned + (uint64_t)beat * bytes;
    } else {
      beat_addr = boundary + ((addr - boundary) + (uint64_t)beat * bytes) % total;
    }
    first_lane = (int)(beat_addr & 63);
    count = (int)(((beat_addr & ~(bytes - 1)) + bytes) - beat_addr);
    split->lanes[beat] = lane_mask(first_lane, count);

    uint64_t line = (beat_addr >> 6) & 0x3ffffffffull;
    if (split->runs == 0 || split->run[split->runs - 1].line != line) {
      split->run[split->runs].line = line;
      split->run[split->runs].first_beat = beat;
      split->run[split->runs].beats = 0;
      split->runs++;
    }
    split->run[split->runs - 1].beats++;
    split->beat_run[beat] = split->runs - 1;
  }
  return 0;
}

int lmf_class_admits(const int occupancy[LMF_CLASSES], const int reserve[LMF_CLASSES],
                     const int alpha_exp[LMF_CLASSES], int cls, int takes_entry) {
  int shared = LMF_ENTRIES;
  int used = 0;
  int over;
  int free_shared;
  (void)takes_entry;

  if (occupancy[cls] < reserve[cls]) return 1;
  for (int c = 0; c < LMF_CLASSES; c++) {
    shared -= reserve[c];
    if (occupancy[c] > reserve[c]) used += occupancy[c] - reserve[c];
  }
  free_shared = shared - used;
  over = occupancy[cls] - reserve[cls];

  // Compare u < 2^k x F without truncating F for negative k
  if (free_shared <= 0) return 0;
  if (alpha_exp[cls] >= 0) return (int64_t)over < ((int64_t)free_shared << alpha_exp[cls]);
  return ((int64_t)over << -alpha_exp[cls]) < (int64_t)free_shared;
}

// ---------------------------------------------------------------------------
// Model state

struct line;
struct burst;

struct req {
  struct burst *burst;
  int run;
  int source;
  int write;
  int subch;
  int id;
  int cls;
  int nonmod;
  int coh_op;
  uint64_t line_addr;
  struct lmf_dram dram;
  uint64_t key;
  int bank;
  struct req *pend_next;

  int admitted;
  uint64_t admit_cycle;
  uint64_t seq;
  int entry;
  int merged;
  int forwarded;
  struct req *target;
  struct req *merges;
  struct req *merge_next;
  int rob_tag;
  int pins;
  uint64_t unpin_cycle;

  struct line *line;
  struct req *line_prev;
  struct req *line_next;

  uint8_t data[LMF_LINE_BYTES];
  uint64_t mask;
  int beats_expected;
  int beats_seen;
  uint64_t complete_cycle;

  int picked;
  uint64_t pick_cycle;
  int dispatched;
  int target_sent;
  int returned;
  uint64_t return_cycle;
  int return_error;
  int have_expect;
  uint8_t expect[LMF_LINE_BYTES];
  int beats_answered;
  uint64_t first_answer_cycle;
  int finished;
  int bypasses;
  uint64_t urgent_cycle;
  int check_pending;
  int released;
};

struct burst {
  int port;
  int write;
  int id;
  uint64_t addr;
  int len;
  int size;
  int type;
  int cache;
  uint64_t cycle;
  int error;
  int beats;
  int runs;
  uint64_t *lanes;
  int *beat_run;
  struct req *reqs;
  int beats_done;
  int answered;
  int live;
  int wlast_errors;
  struct burst *queue_next;
  struct burst *all_prev;
  struct burst *all_next;
};

struct coh {
  struct req req;
  int tag;
  uint64_t cycle;
  struct coh *all_prev;
  struct coh *all_next;
};

struct line {
  uint64_t key;
  uint8_t base[LMF_LINE_BYTES];
  uint64_t base_written;
  struct req *head;
  struct req *tail;
  struct line *hash_next;
};

struct fifo {
  struct req *head;
  struct req *tail;
};

struct bank_event {
  uint64_t cycle;
  int open;
  uint32_t row;
  int busy;
};

struct bank_state {
  struct bank_event history[LMF_BANK_HISTORY];
  int events;
  int picked_ever;
  uint64_t last_pick;
};

struct cmd_record {
  int valid;
  uint64_t cycle;
  int write;
  int rank;
  int bank_group;
  int bank;
  int row;
  int column;
  int tag;
  int last_to_bank;
  int urgent;
  uint8_t data[LMF_LINE_BYTES];
  uint64_t mask;
};

struct pick_record {
  int valid;
  uint64_t cycle;
  struct req *req;
  int tier;
};

struct admit_check {
  struct req *req;
  uint64_t cycle;
};

struct subch_state {
  struct req *entry[LMF_ENTRIES];
  int occupancy[LMF_CLASSES];
  int bank_axi[LMF_BANKS];
  uint64_t seq;
  uint64_t last_admit_cycle;
  int admitted_ever;
  struct req *tag_owner[LMF_ROB_TAGS];
  uint8_t stale_tag[LMF_ROB_TAGS];
  int stale_count;
  int closed;
  int idle_level;
  struct bank_state bank[LMF_BANKS];
  int refresh_high[LMF_RANKS];
  uint64_t refresh_rise[LMF_RANKS];
  uint64_t refresh_fall[LMF_RANKS];
  int refresh_ever[LMF_RANKS];
  struct pick_record pick;
  struct cmd_record cmd;
  struct admit_check checks[4];
  int check_count;
  struct fifo pend_coh;
};

struct port_state {
  struct burst *read_head[LMF_IDS];
  struct burst *read_tail[LMF_IDS];
  struct burst *write_head;
  struct burst *write_tail;
  struct burst *w_cursor;
  struct fifo pend_read[LMF_SUBCH];
  struct fifo pend_write[LMF_SUBCH];
  struct burst *run_burst;
  int run_index;
  int run_beats_left;
};

struct counts {
  uint64_t ar, aw, w, r, b, admits, merges, forwards, picks, cmds, returns, coh_reqs, coh_rsps;
  uint64_t stale_returns, resets, tier_checks;
};

static struct {
  int build_min;
  int seed;
  int quiet;
  int errors;
  uint64_t now;
  struct lmf_map map;
  int reserve[LMF_CLASSES];
  int alpha_exp[LMF_CLASSES];
  int rob_limit[LMF_PORTS];
  int rt_level[LMF_PORTS];
  int bank_gap;
  int starve_threshold;
  int bank_queue_max;
  int idle_reported;
  int tracing;
  uint64_t trace_line;
  struct subch_state subch[LMF_SUBCH];
  struct port_state port[LMF_PORTS];
  struct burst *bursts;
  struct coh *cohs;
  struct coh *coh_by_tag[256];
  struct line **lines;
  uint64_t line_buckets;
  uint64_t line_count;
  struct counts count;
} model;

// ---------------------------------------------------------------------------
// Reporting

static int fail(uint64_t cycle, const char *where, const char *format, ...) {
  va_list args;
  model.errors++;
  if (model.quiet || model.errors > LMF_PRINT_LIMIT) return 1;
  fprintf(stderr, "lmf_model: cycle %llu %s: ", (unsigned long long)cycle, where);
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
  if (model.errors == LMF_PRINT_LIMIT)
    fprintf(stderr, "lmf_model: further errors are counted but not printed\n");
  return 1;
}

static const char *where_port(int port) {
  static char text[32];
  snprintf(text, sizeof(text), "port %d", port);
  return text;
}

static const char *where_subch(int subch) {
  static char text[32];
  snprintf(text, sizeof(text), "subch %d", subch);
  return text;
}

// Print one event of the traced line (LMF_MODEL_TRACE=line address in hex)
static void trace(uint64_t cycle, uint64_t line, const char *format, ...) {
  va_list args;
  if (!model.tracing || line != model.trace_line) return;
  fprintf(stderr, "lmf_model: trace cycle %llu line 0x%llx: ", (unsigned long long)cycle,
          (unsigned long long)line);
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
}

static void unpack_bytes(const uint32_t *words, uint8_t bytes[LMF_LINE_BYTES]) {
  for (int k = 0; k < LMF_LINE_BYTES; k++) bytes[k] = (uint8_t)(words[k / 4] >> (8 * (k % 4)));
}

static uint64_t unpack_mask(const uint32_t *words) {
  return (uint64_t)words[0] | ((uint64_t)words[1] << 32);
}

// ---------------------------------------------------------------------------
// Memory image

static struct line *line_find(uint64_t key, int create) {
  uint64_t bucket;
  struct line *line;

  if (!model.lines) {
    model.line_buckets = 1u << 16;
    model.lines = calloc(model.line_buckets, sizeof(*model.lines));
  }
  bucket = (key * 0x9E3779B97F4A7C15ull) >> 40 & (model.line_buckets - 1);
  for (line = model.lines[bucket]; line; line = line->hash_next)
    if (line->key == key) return line;
  if (!create) return NULL;

  // Grow the table before chains get long
  if (model.line_count > model.line_buckets * 2) {
    uint64_t old_buckets = model.line_buckets;
    struct line **old = model.lines;
    model.line_buckets *= 4;
    model.lines = calloc(model.line_buckets, sizeof(*model.lines));
    for (uint64_t i = 0; i < old_buckets; i++) {
      while (old[i]) {
        struct line *moved = old[i];
        uint64_t target = (moved->key * 0x9E3779B97F4A7C15ull) >> 40 & (model.line_buckets - 1);
        old[i] = moved->hash_next;
        moved->hash_next = model.lines[target];
        model.lines[target] = moved;
      }
    }
    free(old);
    bucket = (key * 0x9E3779B97F4A7C15ull) >> 40 & (model.line_buckets - 1);
  }
  line = calloc(1, sizeof(*line));
  line->key = key;
  line->hash_next = model.lines[bucket];
  model.lines[bucket] = line;
  model.line_count++;
  return line;
}

static uint8_t base_byte(const struct line *line, uint64_t key, int byte) {
  if (line && ((line->base_written >> byte) & 1)) return line->base[byte];
  return lmf_init_byte(key, byte);
}

static int write_complete(const struct req *req) {
  return req->beats_seen >= req->beats_expected;
}

static int group_complete_by(const struct req *req, uint64_t cycle) {
  if (!write_complete(req) || req->complete_cycle > cycle) return 0;
  for (const struct req *merge = req->merges; merge; merge = merge->merge_next)
    if (!write_complete(merge) || merge->complete_cycle > cycle) return 0;
  return 1;
}

// A merged write keeps its own copy of the target's dispatch, because the target can be folded first
static int write_sent(const struct req *req) {
  if (req->merged) return req->target_sent;
  return req->dispatched;
}

static int backend_bound(const struct req *req) { return !req->merged && !req->forwarded; }

static void line_append(struct req *req) {
  struct line *line = line_find(req->key, 1);
  req->line = line;
  req->line_prev = line->tail;
  req->line_next = NULL;
  if (line->tail)
    line->tail->line_next = req;
  else
    line->head = req;
  line->tail = req;
}

static void line_unlink(struct req *req) {
  struct line *line = req->line;
  if (!line) return;
  if (req->line_prev)
    req->line_prev->line_next = req->line_next;
  else
    line->head = req->line_next;
  if (req->line_next)
    req->line_next->line_prev = req->line_prev;
  else
    line->tail = req->line_prev;
  req->line = NULL;
  req->line_prev = NULL;
  req->line_next = NULL;
}

static void fold_write(struct line *line, const struct req *req) {
  for (int k = 0; k < LMF_LINE_BYTES; k++) {
    if ((req->mask >> k) & 1) line->base[k] = req->data[k];
  }
  line->base_written |= req->mask;
}

// Take per byte the newest data admitted ahead of the read, and flag an older write still short of data
static int compute_expect(struct req *req, uint64_t cycle, const char *where) {
  uint64_t need = ~0ull;
  int short_data = 0;

  for (struct req *older = req->line_prev; older && need; older = older->line_prev) {
    uint64_t take;
    if (!older->write) continue;
    if (!write_complete(older)) short_data = 1;
    take = older->mask & need;
    for (int k = 0; k < LMF_LINE_BYTES; k++)
      if ((take >> k) & 1) req->expect[k] = older->data[k];
    need &= ~take;
  }
  for (int k = 0; k < LMF_LINE_BYTES; k++)
    if ((need >> k) & 1) req->expect[k] = base_byte(req->line, req->key, k);
  req->have_expect = 1;
  if (short_data)
    return fail(cycle, where,
                "read of line 0x%llx served while an older write to the line still lacks data",
                (unsigned long long)req->line_addr);
  return 0;
}

// ---------------------------------------------------------------------------
// Request lifetime

static void burst_free_if_done(struct burst *burst) {
  if (!burst || !burst->answered || burst->live > 0) return;
  if (burst->all_prev)
    burst->all_prev->all_next = burst->all_next;
  else
    model.bursts = burst->all_next;
  if (burst->all_next) burst->all_next->all_prev = burst->all_prev;
  if (model.port[burst->port].run_burst == burst) model.port[burst->port].run_burst = NULL;
  free(burst->lanes);
  free(burst->beat_run);
  free(burst->reqs);
  free(burst);
}

static void coh_free(struct coh *coh) {
  if (coh->all_prev)
    coh->all_prev->all_next = coh->all_next;
  else
    model.cohs = coh->all_next;
  if (coh->all_next) coh->all_next->all_prev = coh->all_prev;
  if (model.coh_by_tag[coh->tag] == coh) model.coh_by_tag[coh->tag] = NULL;
  free(coh);
}

static void req_release(struct req *req) {
  struct subch_state *subch = &model.subch[req->subch];
  if (req->released) return;
  req->released = 1;
  line_unlink(req);
  if (!req->write && req->admitted && subch->tag_owner[req->rob_tag] == req)
    subch->tag_owner[req->rob_tag] = NULL;
  if (req->burst) {
    req->burst->live--;
    burst_free_if_done(req->burst);
  } else if (req->finished) {
    coh_free((struct coh *)req);
  }
}

static int req_retirable(const struct req *req) {
  if (req->check_pending) return 0;
  if (req->write) return write_complete(req) && write_sent(req) && req->pins == 0;
  if (!req->finished) return 0;
  return req->forwarded ? req->picked : req->returned;
}

// Fold finished requests off the front of a line
static void line_retire(struct line *line) {
  while (line && line->head && req_retirable(line->head)) {
    struct req *head = line->head;
    if (head->write) fold_write(line, head);
    req_release(head);
  }
}

// ---------------------------------------------------------------------------
// Cycle bookkeeping

static int pick_vs_cmd(int subch_index, struct pick_record *pick, struct cmd_record *cmd);
static int admit_check(int subch_index, struct admit_check *check);

static int end_cycle(uint64_t cycle) {
  int errors = 0;
  for (int s = 0; s < LMF_SUBCH; s++) {
    struct subch_state *subch = &model.subch[s];
    if (subch->pick.valid && !subch->cmd.valid)
      errors += fail(cycle, where_subch(s), "entry %d picked (not forwarded) but no command sent",
                     subch->pick.req ? subch->pick.req->entry : -1);
    if (subch->cmd.valid && !subch->pick.valid)
      errors += fail(cycle, where_subch(s),
                     "command sent (write %d, bank %d.%d.%d row 0x%x col %d) without a pick event",
                     subch->cmd.write, subch->cmd.rank, subch->cmd.bank_group, subch->cmd.bank,
                     subch->cmd.row, subch->cmd.column);
    subch->pick.valid = 0;
    subch->cmd.valid = 0;
    for (int i = 0; i < subch->check_count; i++) {
      struct req *req = subch->checks[i].req;
      errors += admit_check(s, &subch->checks[i]);
      req->check_pending = 0;
      if (req->line) line_retire(req->line);
    }
    subch->check_count = 0;
  }
  return errors;
}

static int advance(int64_t cycle) {
  int errors = 0;
  if ((uint64_t)cycle > model.now) {
    errors = end_cycle(model.now);
    model.now = (uint64_t)cycle;
  }
  return errors;
}

// ---------------------------------------------------------------------------
// Session

// Keep what the back end reports, which a reset of the block does not change
static void subch_clear(struct subch_state *subch) {
  struct subch_state kept = *subch;
  memset(subch, 0, sizeof(*subch));
  memcpy(subch->bank, kept.bank, sizeof(kept.bank));
  memcpy(subch->refresh_high, kept.refresh_high, sizeof(kept.refresh_high));
  memcpy(subch->refresh_rise, kept.refresh_rise, sizeof(kept.refresh_rise));
  memcpy(subch->refresh_fall, kept.refresh_fall, sizeof(kept.refresh_fall));
  memcpy(subch->refresh_ever, kept.refresh_ever, sizeof(kept.refresh_ever));
  subch->idle_level = kept.idle_level;
}

static void free_all_requests(void) {
  while (model.bursts) {
    struct burst *burst = model.bursts;
    model.bursts = burst->all_next;
    free(burst->lanes);
    free(burst->beat_run);
    free(burst->reqs);
    free(burst);
  }
  while (model.cohs) {
    struct coh *coh = model.cohs;
    model.cohs = coh->all_next;
    free(coh);
  }
  memset(model.coh_by_tag, 0, sizeof(model.coh_by_tag));
  memset(model.port, 0, sizeof(model.port));
}

void lmf_model_init(int build_min, int seed) {
  int quiet = model.quiet;
  free_all_requests();
  if (model.lines) {
    for (uint64_t i = 0; i < model.line_buckets; i++) {
      while (model.lines[i]) {
        struct line *line = model.lines[i];
        model.lines[i] = line->hash_next;
        free(line);
      }
    }
    free(model.lines);
  }
  memset(&model, 0, sizeof(model));
  model.quiet = quiet;
  model.build_min = build_min;
  if (getenv("LMF_MODEL_TRACE")) {
    model.tracing = 1;
    model.trace_line = strtoull(getenv("LMF_MODEL_TRACE"), NULL, 16);
  }
  model.seed = seed;
  lmf_map_default(&model.map);

  // Load the reset values of the admission and scheduler fields
  model.reserve[LMF_CLASS_COH] = build_min ? 0 : 16;
  model.reserve[LMF_CLASS_RT] = 4;
  model.reserve[LMF_CLASS_BE] = 4;
  model.reserve[LMF_CLASS_WR] = 4;
  model.alpha_exp[LMF_CLASS_RT] = 1;
  model.rob_limit[0] = build_min ? 21 : 16;
  model.rob_limit[1] = build_min ? 21 : 16;
  model.rob_limit[2] = build_min ? 22 : 16;
  for (int p = 0; p < LMF_PORTS; p++) model.rt_level[p] = 12;
  model.bank_gap = 4;
  model.starve_threshold = 16;
  model.bank_queue_max = 16;
  if (!model.quiet)
    printf("lmf_model: %s build, seed %d\n", build_min ? "min" : "default", seed);
}

void lmf_model_quiet(int quiet) { model.quiet = quiet; }

int lmf_model_error_count(void) { return model.errors; }

int lmf_model_occupancy(int subch, int cls) {
  if (subch < 0 || subch >= LMF_SUBCH || cls < 0 || cls >= LMF_CLASSES) return -1;
  return model.subch[subch].occupancy[cls];
}

void lmf_model_reset(int64_t cycle) {
  advance(cycle);
  model.count.resets++;

  // Keep what reached the back end and drop the rest
  for (uint64_t i = 0; model.lines && i < model.line_buckets; i++) {
    for (struct line *line = model.lines[i]; line; line = line->hash_next) {
      for (struct req *req = line->head; req; req = req->line_next)
        if (req->write && write_sent(req)) fold_write(line, req);
      line->head = NULL;
      line->tail = NULL;
    }
  }

  // Remember reads the back end may still return
  for (int s = 0; s < LMF_SUBCH; s++) {
    struct subch_state *subch = &model.subch[s];
    uint8_t stale[LMF_ROB_TAGS];
    int stale_count = 0;
    memcpy(stale, subch->stale_tag, sizeof(stale));
    for (int t = 0; t < LMF_ROB_TAGS; t++) {
      struct req *owner = subch->tag_owner[t];
      if (owner && owner->dispatched && !owner->returned && !owner->forwarded) stale[t] = 1;
      if (stale[t]) stale_count++;
    }
    subch_clear(subch);
    memcpy(subch->stale_tag, stale, sizeof(stale));
    subch->stale_count = stale_count;
    subch->closed = model.idle_reported && !subch->idle_level;

    // Restart the row shadow closed
    for (int b = 0; b < LMF_BANKS; b++) {
      subch->bank[b].events = 0;
      subch->bank[b].picked_ever = 0;
    }
  }
  free_all_requests();
}

// ---------------------------------------------------------------------------
// Programmable fields

void lmf_model_set_map(int subch_bit, int rank_bit, int bank_group_bit0, int bank_group_bit1,
                       int bank_group_bit2, int bank_bit0, int bank_bit1, int column_bit0,
                       int column_bit1, int column_bit2, int column_bit3, int column_bit4,
                       int column_bit5, int row_bits, int bank_group_hash0, int bank_group_hash1,
                       int bank_group_hash2, int bank_hash0, int bank_hash1) {
  struct lmf_map *map = &model.map;
  map->subch_bit = subch_bit;
  map->rank_bit = rank_bit;
  map->bank_group_bit[0] = bank_group_bit0;
  map->bank_group_bit[1] = bank_group_bit1;
  map->bank_group_bit[2] = bank_group_bit2;
  map->bank_bit[0] = bank_bit0;
  map->bank_bit[1] = bank_bit1;
  map->column_bit[0] = column_bit0;
  map->column_bit[1] = column_bit1;
  map->column_bit[2] = column_bit2;
  map->column_bit[3] = column_bit3;
  map->column_bit[4] = column_bit4;
  map->column_bit[5] = column_bit5;
  map->row_bits = row_bits;
  map->bank_group_hash[0] = (uint32_t)bank_group_hash0 & 0x3ffff;
  map->bank_group_hash[1] = (uint32_t)bank_group_hash1 & 0x3ffff;
  map->bank_group_hash[2] = (uint32_t)bank_group_hash2 & 0x3ffff;
  map->bank_hash[0] = (uint32_t)bank_hash0 & 0x3ffff;
  map->bank_hash[1] = (uint32_t)bank_hash1 & 0x3ffff;
}

void lmf_model_set_class(int cls, int reserve, int alpha_exp) {
  if (cls < 0 || cls >= LMF_CLASSES) return;

  // Take the exponent as a 3-bit two's complement field or a plain signed value
  if (alpha_exp >= 4 && alpha_exp <= 7) alpha_exp -= 8;
  if (alpha_exp < -3) alpha_exp = -3;
  if (alpha_exp > 3) alpha_exp = 3;
  model.reserve[cls] = reserve;
  model.alpha_exp[cls] = alpha_exp;
}

void lmf_model_set_sched(int write_high, int write_low, int min_batch, int mode_timeout,
                         int bank_gap, int starve_threshold, int wait_limit, int bank_queue_max) {
  (void)write_high;
  (void)write_low;
  (void)min_batch;
  (void)mode_timeout;
  (void)wait_limit;
  model.bank_gap = bank_gap;
  model.starve_threshold = starve_threshold;
  model.bank_queue_max = bank_queue_max;
}

void lmf_model_set_rob_limit(int port, int limit) {
  if (port >= 0 && port < LMF_PORTS) model.rob_limit[port] = limit;
}

void lmf_model_set_rt_level(int port, int level) {
  if (port >= 0 && port < LMF_PORTS) model.rt_level[port] = level;
}

// ---------------------------------------------------------------------------
// AXI address channels

static void fifo_push(struct fifo *fifo, struct req *req) {
  req->pend_next = NULL;
  if (fifo->tail)
    fifo->tail->pend_next = req;
  else
    fifo->head = req;
  fifo->tail = req;
}

static struct burst *burst_create(int port, int write, int id, int64_t addr, int len, int size,
                                  int type, int lock, int cache, int qos, int64_t cycle) {
  static struct lmf_split split;
  struct burst *burst = calloc(1, sizeof(*burst));
  (void)lock;

  lmf_split_burst((uint64_t)addr, len, size, type, &split);
  burst->port = port;
  burst->write = write;
  burst->id = id;
  burst->addr = (uint64_t)addr;
  burst->len = len;
  burst->size = size;
  burst->type = type;
  burst->cache = cache;
  burst->cycle = (uint64_t)cycle;
  burst->error = split.error;
  burst->beats = split.beats;
  burst->runs = split.error ? 0 : split.runs;
  burst->lanes = calloc((size_t)burst->beats, sizeof(*burst->lanes));
  burst->beat_run = calloc((size_t)burst->beats, sizeof(*burst->beat_run));
  burst->reqs = calloc((size_t)(burst->runs ? burst->runs : 1), sizeof(*burst->reqs));
  memcpy(burst->lanes, split.lanes, (size_t)burst->beats * sizeof(*burst->lanes));
  memcpy(burst->beat_run, split.beat_run, (size_t)burst->beats * sizeof(*burst->beat_run));

  // Make one line request per run
  for (int r = 0; r < burst->runs; r++) {
    struct req *req = &burst->reqs[r];
    req->burst = burst;
    req->run = r;
    req->source = port;
    req->write = write;
    req->id = id;
    req->nonmod = !((cache >> 1) & 1);
    req->line_addr = split.run[r].line;
    lmf_map_line(&model.map, req->line_addr, &req->dram);
    req->subch = req->dram.subch;
    req->key = lmf_dram_key(&req->dram);
    req->bank = lmf_bank_index(&req->dram);
    req->beats_expected = write ? split.run[r].beats : 0;
    if (write)
      req->cls = LMF_CLASS_WR;
    else if (!model.build_min && qos >= model.rt_level[port])
      req->cls = LMF_CLASS_RT;
    else
      req->cls = LMF_CLASS_BE;
    if (req->dram.beyond) continue;
    burst->live++;
    fifo_push(write ? &model.port[port].pend_write[req->subch] : &model.port[port].pend_read[req->subch],
              req);
  }

  burst->all_next = model.bursts;
  if (model.bursts) model.bursts->all_prev = burst;
  model.bursts = burst;
  return burst;
}

int lmf_model_ar(int port, int id, int64_t addr, int len, int size, int burst_type, int lock,
                 int cache, int qos, int64_t cycle) {
  int errors = advance(cycle);
  if (port < 0 || port >= LMF_PORTS) return errors + fail(cycle, "AXI", "port %d out of range", port);
  struct port_state *state = &model.port[port];
  struct burst *burst;
  id &= 0xff;
  model.count.ar++;
  burst = burst_create(port, 0, id, addr, len, size, burst_type, lock, cache, qos, cycle);
  if (state->read_tail[id])
    state->read_tail[id]->queue_next = burst;
  else
    state->read_head[id] = burst;
  state->read_tail[id] = burst;
  return errors;
}

static int w_beat(struct port_state *state, int port, const uint8_t *bytes, uint64_t strb, int last,
                  uint64_t cycle);

int lmf_model_aw(int port, int id, int64_t addr, int len, int size, int burst_type, int lock,
                 int cache, int qos, int64_t cycle) {
  int errors = advance(cycle);
  if (port < 0 || port >= LMF_PORTS) return errors + fail(cycle, "AXI", "port %d out of range", port);
  struct port_state *state = &model.port[port];
  struct burst *burst;
  id &= 0xff;
  model.count.aw++;
  burst = burst_create(port, 1, id, addr, len, size, burst_type, lock, cache, qos, cycle);
  if (state->write_tail)
    state->write_tail->queue_next = burst;
  else
    state->write_head = burst;
  state->write_tail = burst;
  if (!state->w_cursor) state->w_cursor = burst;
  return errors;
}

// ---------------------------------------------------------------------------
// AXI write data and response

static int w_beat(struct port_state *state, int port, const uint8_t *bytes, uint64_t strb, int last,
                  uint64_t cycle) {
  struct burst *burst = state->w_cursor;
  int beat;
  int errors = 0;

  while (burst && burst->beats_done >= burst->beats) burst = burst->queue_next;
  state->w_cursor = burst;
  if (!burst)
    return fail(cycle, where_port(port), "W beat with no accepted AW waiting for data");

  // Apply the active strobes to the beat's line request
  beat = burst->beats_done++;
  if (last != (beat == burst->beats - 1)) burst->wlast_errors++;
  if (!burst->error) {
    struct req *req = &burst->reqs[burst->beat_run[beat]];
    uint64_t active = strb & burst->lanes[beat];
    if (!req->dram.beyond) {
      for (int k = 0; k < LMF_LINE_BYTES; k++)
        if ((active >> k) & 1) req->data[k] = bytes[k];
      req->mask |= active;
      req->beats_seen++;
      trace(cycle, req->line_addr, "W port %d ID 0x%x beat %d strobes 0x%016llx byte 1 0x%02x%s", port,
            burst->id, beat, (unsigned long long)active, bytes[1],
            write_complete(req) ? ", complete" : "");
      if (write_complete(req)) {
        req->complete_cycle = cycle;
        if (req->admitted && req->line) line_retire(req->line);
      }
    }
  }
  if (burst->beats_done >= burst->beats) state->w_cursor = burst->queue_next;
  return errors;
}

int lmf_model_w(int port, const uint32_t *data, const uint32_t *strb, int last, int64_t cycle) {
  int errors = advance(cycle);
  if (port < 0 || port >= LMF_PORTS) return errors + fail(cycle, "AXI", "port %d out of range", port);
  uint8_t bytes[LMF_LINE_BYTES];
  model.count.w++;
  unpack_bytes(data, bytes);
  return errors + w_beat(&model.port[port], port, bytes, unpack_mask(strb), last, (uint64_t)cycle);
}

int lmf_model_b(int port, int id, int resp, int64_t cycle) {
  int errors = advance(cycle);
  if (port < 0 || port >= LMF_PORTS) return errors + fail(cycle, "AXI", "port %d out of range", port);
  struct port_state *state = &model.port[port];
  struct burst *burst = state->write_head;
  int expected = LMF_RESP_OKAY;
  id &= 0xff;
  model.count.b++;

  if (!burst) return errors + fail(cycle, where_port(port), "B ID 0x%x with no write outstanding", id);
  if (burst->id != id)
    errors += fail(cycle, where_port(port), "B out of AW order: expected ID 0x%x, seen ID 0x%x",
                   burst->id, id);
  if (burst->beats_done < burst->beats)
    errors += fail(cycle, where_port(port), "B ID 0x%x before its W data: %d of %d beats taken", id,
                   burst->beats_done, burst->beats);

  // Work out the response, SLVERR ahead of DECERR
  if (burst->error) {
    expected = LMF_RESP_SLVERR;
  } else {
    for (int r = 0; r < burst->runs; r++) {
      struct req *req = &burst->reqs[r];
      if (req->dram.beyond) {
        expected = LMF_RESP_DECERR;
      } else if (!req->admitted) {
        errors += fail(cycle, where_port(port), "B ID 0x%x before its line 0x%llx was admitted", id,
                       (unsigned long long)req->line_addr);
      }
    }
  }
  if (resp != expected)
    errors += fail(cycle, where_port(port), "BRESP ID 0x%x addr 0x%llx: expected %d, seen %d", id,
                   (unsigned long long)burst->addr, expected, resp);

  state->write_head = burst->queue_next;
  if (!state->write_head) state->write_tail = NULL;
  if (state->w_cursor == burst) state->w_cursor = burst->queue_next;
  burst->answered = 1;
  burst_free_if_done(burst);
  return errors;
}

// ---------------------------------------------------------------------------
// AXI read data

int lmf_model_r(int port, int id, const uint32_t *data, int resp, int last, int64_t cycle) {
  int errors = advance(cycle);
  if (port < 0 || port >= LMF_PORTS) return errors + fail(cycle, "AXI", "port %d out of range", port);
  struct port_state *state = &model.port[port];
  struct burst *burst;
  struct req *req = NULL;
  int beat;
  int run;
  int expected_resp = LMF_RESP_OKAY;
  uint8_t bytes[LMF_LINE_BYTES];
  id &= 0xff;
  model.count.r++;

  burst = state->read_head[id];
  if (!burst) return errors + fail(cycle, where_port(port), "R beat ID 0x%x with no read outstanding", id);

  // Check that no burst cuts into a line request
  if (state->run_burst && state->run_beats_left > 0 && state->run_burst != burst)
    errors += fail(cycle, where_port(port),
                   "R beat ID 0x%x inside line request %d of ID 0x%x (%d beats left)", id,
                   state->run_index, state->run_burst->id, state->run_beats_left);

  beat = burst->beats_done++;
  run = burst->error ? -1 : burst->beat_run[beat];
  if (run >= 0) req = &burst->reqs[run];

  // Track the line request in progress
  if (run >= 0) {
    if (state->run_burst != burst || state->run_index != run || state->run_beats_left == 0) {
      state->run_burst = burst;
      state->run_index = run;
      state->run_beats_left = 0;
      for (int b = beat; b < burst->beats && burst->beat_run[b] == run; b++) state->run_beats_left++;
    }
    state->run_beats_left--;
  } else {
    state->run_burst = NULL;
    state->run_beats_left = 0;
  }

  // Work out the response of the beat
  if (burst->error) {
    expected_resp = LMF_RESP_SLVERR;
  } else if (req->dram.beyond) {
    expected_resp = LMF_RESP_DECERR;
  } else if (!req->admitted) {
    errors += fail(cycle, where_port(port), "R beat ID 0x%x for line 0x%llx before its admission", id,
                   (unsigned long long)req->line_addr);
  } else if (!(req->forwarded ? req->picked : req->returned)) {
    errors += fail(cycle, where_port(port), "R beat ID 0x%x for line 0x%llx before its data came back",
                   id, (unsigned long long)req->line_addr);
  } else if (req->return_error) {
    expected_resp = LMF_RESP_SLVERR;
  }
  if (resp != expected_resp)
    errors += fail(cycle, where_port(port), "RRESP ID 0x%x beat %d addr 0x%llx: expected %d, seen %d",
                   id, beat, (unsigned long long)burst->addr, expected_resp, resp);
  if (last != (beat == burst->beats - 1))
    errors += fail(cycle, where_port(port), "RLAST ID 0x%x beat %d of %d: expected %d, seen %d", id,
                   beat, burst->beats, beat == burst->beats - 1, last);

  // Compare the active lanes
  if (req && !req->dram.beyond && req->admitted && expected_resp == LMF_RESP_OKAY) {
    uint64_t lanes = burst->lanes[beat];
    unpack_bytes(data, bytes);
    if (!req->have_expect) errors += compute_expect(req, cycle, where_port(port));
    for (int k = 0; k < LMF_LINE_BYTES; k++) {
      if (((lanes >> k) & 1) && bytes[k] != req->expect[k]) {
        errors += fail(cycle, where_port(port),
                       "R data ID 0x%x addr 0x%llx beat %d line 0x%llx byte %d: expected 0x%02x, "
                       "seen 0x%02x",
                       id, (unsigned long long)burst->addr, beat, (unsigned long long)req->line_addr,
                       k, req->expect[k], bytes[k]);
        break;
      }
    }
  }

  // Close the line request and the burst
  if (req) {
    if (req->beats_answered++ == 0) req->first_answer_cycle = (uint64_t)cycle;
    if (beat == burst->beats - 1 || burst->beat_run[beat + 1] != run) {
      req->finished = 1;
      if (req->line) line_retire(req->line);
    }
  }
  if (beat == burst->beats - 1) {
    state->read_head[id] = burst->queue_next;
    if (!state->read_head[id]) state->read_tail[id] = NULL;
    burst->answered = 1;
    burst_free_if_done(burst);
  }
  return errors;
}

// ---------------------------------------------------------------------------
// Admission

static struct req *take_request(struct fifo *fifo, uint64_t line, int id, int *out_of_order) {
  struct req *previous = NULL;
  *out_of_order = 0;
  for (struct req *req = fifo->head; req; previous = req, req = req->pend_next) {
    if (req->line_addr != line || req->id != id) {
      *out_of_order = 1;
      continue;
    }
    if (previous)
      previous->pend_next = req->pend_next;
    else
      fifo->head = req->pend_next;
    if (fifo->tail == req) fifo->tail = previous;
    return req;
  }
  return NULL;
}

static int group_complete_before(const struct req *target, const struct req *stop, uint64_t cycle) {
  if (!write_complete(target) || target->complete_cycle > cycle) return 0;
  for (const struct req *merge = target->merges; merge && merge != stop; merge = merge->merge_next)
    if (!write_complete(merge) || merge->complete_cycle > cycle) return 0;
  return 1;
}

static uint64_t group_mask(const struct req *target) {
  uint64_t mask = target->mask;
  for (const struct req *merge = target->merges; merge; merge = merge->merge_next) mask |= merge->mask;
  return mask;
}

static int admit_check(int subch_index, struct admit_check *check) {
  struct subch_state *subch = &model.subch[subch_index];
  struct req *req = check->req;
  const char *where = where_subch(subch_index);
  int occupancy[LMF_CLASSES];
  int errors = 0;

  // Apply the class rule to the occupancy before this admission
  memcpy(occupancy, subch->occupancy, sizeof(occupancy));
  if (!req->merged) occupancy[req->cls]--;
  if (!lmf_class_admits(occupancy, model.reserve, model.alpha_exp, req->cls, !req->merged)) {
    int shared = LMF_ENTRIES;
    int used = 0;
    for (int c = 0; c < LMF_CLASSES; c++) {
      shared -= model.reserve[c];
      if (occupancy[c] > model.reserve[c]) used += occupancy[c] - model.reserve[c];
    }
    errors += fail(check->cycle, where,
                   "class %s admission (line 0x%llx%s) over its limit: occupancy C/RT/BE/W "
                   "%d/%d/%d/%d, reserve %d, alpha 2^%d, free shared %d",
                   class_name[req->cls], (unsigned long long)req->line_addr,
                   req->merged ? ", merged" : "", occupancy[0], occupancy[1], occupancy[2],
                   occupancy[3], model.reserve[req->cls], model.alpha_exp[req->cls], shared - used);
  }

  // Apply the bank cap on AXI entries
  if (req->source < LMF_PORTS && !req->merged && !req->forwarded &&
      subch->bank_axi[req->bank] - 1 >= model.bank_queue_max)
    errors += fail(check->cycle, where,
                   "port %d line 0x%llx admitted to bank %d already holding %d AXI entries (cap %d)",
                   req->source, (unsigned long long)req->line_addr, req->bank,
                   subch->bank_axi[req->bank] - 1, model.bank_queue_max);

  // Count the ROB lines the port surely still held
  if (req->source < LMF_PORTS && !req->write) {
    int without_data = 0;
    int not_started = 0;
    for (int t = 0; t < LMF_ROB_TAGS; t++) {
      struct req *owner = subch->tag_owner[t];
      int has_data;
      uint64_t data_cycle;
      if (!owner || owner == req || owner->source != req->source || owner->admit_cycle >= check->cycle)
        continue;
      has_data = owner->forwarded ? owner->picked : owner->returned;
      data_cycle = owner->forwarded ? owner->pick_cycle : owner->return_cycle;
      if (!has_data || data_cycle + 2 >= check->cycle) without_data++;
      if (owner->beats_answered == 0 || owner->first_answer_cycle >= check->cycle) not_started++;
    }
    if (not_started - LMF_R_BUFFER_SLACK > without_data) without_data = not_started - LMF_R_BUFFER_SLACK;
    if (without_data >= model.rob_limit[req->source])
      errors += fail(check->cycle, where,
                     "port %d read line 0x%llx admitted while the port held at least %d ROB lines "
                     "(limit %d)",
                     req->source, (unsigned long long)req->line_addr, without_data,
                     model.rob_limit[req->source]);
  }

  // Check merge and forward targets as of the lookup
  if (req->target) {
    struct req *target = req->target;
    if (target->picked && target->pick_cycle <= check->cycle)
      errors += fail(check->cycle, where, "%s entry %d, which was picked in cycle %llu",
                     req->merged ? "merged into" : "forwarded from", target->entry,
                     (unsigned long long)target->pick_cycle);
    if (req->merged && !group_complete_before(target, req, check->cycle))
      errors += fail(check->cycle, where, "merged into entry %d (line 0x%llx) before its data was complete",
                     target->entry, (unsigned long long)target->line_addr);
    if (req->forwarded &&
        (!group_complete_before(target, req, check->cycle) || group_mask(target) != ~0ull))
      errors += fail(check->cycle, where,
                     "read forwarded from entry %d (line 0x%llx) that is not a complete full write "
                     "(mask 0x%016llx)",
                     target->entry, (unsigned long long)target->line_addr,
                     (unsigned long long)group_mask(target));
  }
  return errors;
}

static struct req *newest_pending(struct req *req) {
  for (struct req *older = req->line_prev; older; older = older->line_prev)
    if (!older->forwarded && !older->merged) return older;
  return NULL;
}

int lmf_model_admit(int subch_index, int entry, int cls, int source, int64_t line, int write,
                    int merged, int forwarded, int target, int rob_tag, int id, int64_t cycle) {
  int errors = advance(cycle);
  struct subch_state *subch = &model.subch[subch_index & 1];
  const char *where = where_subch(subch_index);
  struct fifo *fifo;
  struct req *req;
  int out_of_order;
  uint64_t line_addr = (uint64_t)line & 0x3ffffffffull;

  subch_index &= 1;
  entry &= LMF_ENTRIES - 1;
  target &= LMF_ENTRIES - 1;
  rob_tag &= LMF_ROB_TAGS - 1;
  id &= 0xff;
  model.count.admits++;

  if (subch->closed)
    errors += fail(cycle, where, "admission before the back end reported idle after reset");
  if (subch->admitted_ever && subch->last_admit_cycle == (uint64_t)cycle)
    errors += fail(cycle, where, "second admission in one cycle");
  subch->admitted_ever = 1;
  subch->last_admit_cycle = (uint64_t)cycle;

  // Match the port's next line request to this subchannel
  if (source == LMF_SOURCE_COH)
    fifo = &subch->pend_coh;
  else if (source >= 0 && source < LMF_PORTS)
    fifo = write ? &model.port[source].pend_write[subch_index] : &model.port[source].pend_read[subch_index];
  else
    return errors + fail(cycle, where, "admission from source %d", source);
  req = take_request(fifo, line_addr, id, &out_of_order);
  if (!req)
    return errors + fail(cycle, where,
                         "admission of line 0x%llx (source %d, write %d, ID 0x%x) matches no waiting "
                         "request; next expected line 0x%llx ID 0x%x",
                         (unsigned long long)line_addr, source, write, id,
                         fifo->head ? (unsigned long long)fifo->head->line_addr : 0ull,
                         fifo->head ? fifo->head->id : 0);
  if (out_of_order)
    errors += fail(cycle, where,
                   "source %d %s line 0x%llx ID 0x%x admitted ahead of line 0x%llx ID 0x%x",
                   source, write ? "write" : "read", (unsigned long long)line_addr, id,
                   (unsigned long long)fifo->head->line_addr, fifo->head->id);

  // Check the fields the model can predict
  if (cls != req->cls)
    errors += fail(cycle, where, "line 0x%llx admitted in class %s, expected %s",
                   (unsigned long long)line_addr, class_name[cls & 3], class_name[req->cls]);
  if (merged && (!write || forwarded))
    errors += fail(cycle, where, "merged flag on a %s", write ? "forwarded write" : "read");
  if (forwarded && (write || model.build_min))
    errors += fail(cycle, where, "forwarded flag on a %s", write ? "write" : "read in the min build");
  if (!write && (rob_tag >> 6) != subch_index)
    errors += fail(cycle, where, "read ROB tag %d is in the other subchannel's half", rob_tag);

  // Record the admission
  req->admitted = 1;
  req->admit_cycle = (uint64_t)cycle;
  req->seq = ++subch->seq;
  req->merged = merged && write;
  req->forwarded = forwarded && !write;
  req->entry = req->merged ? -1 : entry;
  req->rob_tag = rob_tag;
  if (req->merged || req->forwarded) {
    struct req *holder = subch->entry[target];
    if (!holder || !holder->write) {
      errors += fail(cycle, where, "%s target entry %d holds no write",
                     req->merged ? "merge" : "forward", target);
      req->merged = 0;
      req->forwarded = 0;
      req->entry = entry;
    } else {
      req->target = holder;
      if (req->forwarded) holder->pins++;
    }
  }
  if (req->merged) {
    struct req **tail = &req->target->merges;
    while (*tail) tail = &(*tail)->merge_next;
    *tail = req;
    model.count.merges++;
  } else {
    if (subch->entry[entry])
      errors += fail(cycle, where, "entry %d admitted while it still holds line 0x%llx", entry,
                     (unsigned long long)subch->entry[entry]->line_addr);
    subch->entry[entry] = req;
    subch->occupancy[req->cls]++;
    if (req->source < LMF_PORTS && !req->forwarded) subch->bank_axi[req->bank]++;
  }
  if (req->forwarded) model.count.forwards++;
  if (!req->write) {
    struct req *owner = subch->tag_owner[rob_tag];
    if (owner && !(owner->forwarded ? owner->picked : owner->returned))
      errors += fail(cycle, where, "ROB tag %d given to line 0x%llx while line 0x%llx still waits for data",
                     rob_tag, (unsigned long long)line_addr, (unsigned long long)owner->line_addr);
    subch->tag_owner[rob_tag] = req;
    if (subch->stale_tag[rob_tag]) {
      subch->stale_tag[rob_tag] = 0;
      subch->stale_count--;
    }
  }
  line_append(req);
  trace(cycle, line_addr, "admit subch %d seq %llu entry %d source %d ID 0x%x %s%s%s target %d tag %d",
        subch_index, (unsigned long long)req->seq, entry, source, id, write ? "write" : "read",
        req->merged ? " merged" : "", req->forwarded ? " forwarded" : "", target, rob_tag);

  // Check that a merge or forward targets the newest pending request of the line
  if (req->target && newest_pending(req) != req->target)
    errors += fail(cycle, where, "%s entry %d, which is not the newest pending request of line 0x%llx",
                   req->merged ? "merged into" : "forwarded from", target,
                   (unsigned long long)line_addr);

  if (subch->check_count < 4) {
    req->check_pending = 1;
    subch->checks[subch->check_count].req = req;
    subch->checks[subch->check_count].cycle = (uint64_t)cycle;
    subch->check_count++;
  }
  return errors;
}

// ---------------------------------------------------------------------------
// Bank shadow as the events describe it

static int bank_state_at(const struct bank_state *bank, uint64_t cycle, int *open, uint32_t *row) {
  for (int i = bank->events - 1; i >= 0 && i >= bank->events - LMF_BANK_HISTORY; i--) {
    const struct bank_event *event = &bank->history[i % LMF_BANK_HISTORY];
    if (event->cycle <= cycle) {
      *open = event->open;
      *row = event->row;
      return 1;
    }
  }
  if (bank->events > LMF_BANK_HISTORY) return 0;
  *open = 0;
  *row = 0;
  return 1;
}

// Tell whether the row was open at some time in [from, to]: 1 yes, 0 never, -1 unknown
static int row_open_sometime(const struct bank_state *bank, uint32_t row, uint64_t from, uint64_t to) {
  int open;
  uint32_t open_row;
  if (!bank_state_at(bank, from, &open, &open_row)) return -1;
  if (open && open_row == row) return 1;
  for (int i = 0; i < bank->events && i < LMF_BANK_HISTORY; i++) {
    const struct bank_event *event = &bank->history[i];
    if (event->cycle > from && event->cycle <= to && event->open && event->row == row) return 1;
  }
  return 0;
}

// Find the event that left the row open through [from, to], or return 0
static uint64_t row_open_throughout(const struct bank_state *bank, uint32_t row, uint64_t from, uint64_t to) {
  const struct bank_event *newest;
  if (bank->events == 0) return 0;
  newest = &bank->history[(bank->events - 1) % LMF_BANK_HISTORY];
  if (newest->cycle > from || !newest->open || newest->row != row) return 0;
  (void)to;
  return newest->cycle ? newest->cycle : 1;
}

static int bank_ready_since(const struct subch_state *subch, const struct req *req, uint64_t from) {
  const struct bank_state *bank = &subch->bank[req->bank];
  int rank = req->dram.rank;
  if (bank->events > 0) {
    const struct bank_event *newest = &bank->history[(bank->events - 1) % LMF_BANK_HISTORY];
    if (newest->cycle + (uint64_t)newest->busy + LMF_BANK_MARGIN > from) return 0;
  }
  if (subch->refresh_high[rank]) return 0;
  if (subch->refresh_ever[rank] && subch->refresh_fall[rank] + LMF_BANK_MARGIN > from) return 0;
  if (bank->picked_ever && bank->last_pick + (uint64_t)model.bank_gap + LMF_BANK_MARGIN > from) return 0;
  return 1;
}

// Decide whether the entry was eligible for the whole window, as far as the model can tell.
// A pick to the entry's own bank proves that bank ready, so the caller can skip that part.
static int surely_eligible(const struct subch_state *subch, const struct req *req, uint64_t from,
                           int bank_known_ready) {
  if (req->forwarded || req->nonmod || req->admit_cycle > from) return 0;
  for (const struct req *older = req->line_prev; older; older = older->line_prev)
    if (backend_bound(older) && (!older->picked || older->pick_cycle > from)) return 0;
  if (req->write) {
    if (!group_complete_by(req, from)) return 0;
    if (req->pins > 0 || (req->unpin_cycle && req->unpin_cycle + LMF_BANK_MARGIN > from)) return 0;
  }
  return bank_known_ready || bank_ready_since(subch, req, from);
}

static int surely_urgent(const struct req *req, uint64_t from) {
  return model.starve_threshold > 0 && req->bypasses >= model.starve_threshold && req->urgent_cycle <= from;
}

// ---------------------------------------------------------------------------
// Picks

static int check_tier(int subch_index, struct req *req, int tier, uint64_t cycle) {
  struct subch_state *subch = &model.subch[subch_index];
  const char *where = where_subch(subch_index);
  const struct bank_state *bank = &subch->bank[req->bank];
  uint64_t from = cycle > LMF_PIPE_WINDOW ? cycle - LMF_PIPE_WINDOW : 0;
  int errors = 0;

  // Check the tiers the entry can belong to
  if (req->forwarded) {
    if (tier == LMF_TIER_REST || (tier == LMF_TIER_COH && req->cls != LMF_CLASS_COH))
      errors += fail(cycle, where, "forwarded read entry %d picked from the %s tier", req->entry,
                     tier_name[tier]);
    return errors;
  }
  if (req->cls == LMF_CLASS_COH && tier != LMF_TIER_URGENT && tier != LMF_TIER_COH)
    errors += fail(cycle, where, "coherent entry %d picked from the %s tier", req->entry, tier_name[tier]);
  if (req->cls != LMF_CLASS_COH && tier == LMF_TIER_COH)
    errors += fail(cycle, where, "class %s entry %d picked from the coherent tier",
                   class_name[req->cls], req->entry);
  if (surely_urgent(req, from) && tier != LMF_TIER_URGENT)
    errors += fail(cycle, where, "entry %d with %d bypasses (threshold %d, reached in cycle %llu) picked "
                   "from the %s tier", req->entry, req->bypasses, model.starve_threshold,
                   (unsigned long long)req->urgent_cycle, tier_name[tier]);

  // Check row-hit claims against the events
  if (tier == LMF_TIER_HIT) {
    uint64_t early = cycle > LMF_PIPE_WINDOW + 2 ? cycle - LMF_PIPE_WINDOW - 2 : 0;
    if (row_open_sometime(bank, req->dram.row, early, cycle) == 0)
      errors += fail(cycle, where, "entry %d (bank %d row 0x%x) picked as a row hit, but no event left "
                     "that row open since cycle %llu", req->entry, req->bank, req->dram.row,
                     (unsigned long long)early);
  }
  if (tier == LMF_TIER_REST && req->cls != LMF_CLASS_COH && cycle > LMF_PIPE_WINDOW + 4) {
    uint64_t event_cycle = row_open_throughout(bank, req->dram.row, cycle - LMF_PIPE_WINDOW - 4, cycle);
    if (event_cycle &&
        (req->admit_cycle + 4 <= event_cycle || req->admit_cycle >= event_cycle + LMF_PIPE_WINDOW))
      errors += fail(cycle, where, "entry %d (bank %d row 0x%x) picked from the rest tier, but the "
                     "event of cycle %llu left its row open", req->entry, req->bank, req->dram.row,
                     (unsigned long long)event_cycle);
  }

  // Look for surely eligible entries of a higher tier, or older ones of this tier
  for (int e = 0; e < LMF_ENTRIES; e++) {
    struct req *other = subch->entry[e];
    int other_tier;
    if (!other || other == req || !surely_eligible(subch, other, from, other->bank == req->bank))
      continue;
    if (surely_urgent(other, from))
      other_tier = LMF_TIER_URGENT;
    else if (other->cls == LMF_CLASS_COH)
      other_tier = LMF_TIER_COH;
    else
      continue;
    model.count.tier_checks++;
    if (other_tier < tier)
      errors += fail(cycle, where, "entry %d picked from the %s tier while entry %d (%s tier) was "
                     "eligible since cycle %llu", req->entry, tier_name[tier], e,
                     tier_name[other_tier], (unsigned long long)from);
    else if (other_tier == tier && other->seq < req->seq)
      errors += fail(cycle, where, "entry %d picked from the %s tier while older entry %d of that tier "
                     "was eligible since cycle %llu", req->entry, tier_name[tier], e,
                     (unsigned long long)from);
  }
  return errors;
}

int lmf_model_pick(int subch_index, int entry, int tier, int forwarded, int mode, int64_t cycle) {
  int errors = advance(cycle);
  struct subch_state *subch = &model.subch[subch_index & 1];
  const char *where = where_subch(subch_index);
  struct req *req;
  (void)mode;

  subch_index &= 1;
  entry &= LMF_ENTRIES - 1;
  tier &= 3;
  model.count.picks++;

  if (subch->pick.valid) errors += fail(cycle, where, "second pick in one cycle");
  req = subch->entry[entry];
  if (!req) return errors + fail(cycle, where, "pick of entry %d, which holds no request", entry);
  if (!!forwarded != req->forwarded)
    errors += fail(cycle, where, "pick of entry %d: forwarded expected %d, seen %d", entry,
                   req->forwarded, !!forwarded);

  // Check the ordering rules
  if (!req->forwarded) {
    for (struct req *older = req->line_prev; older; older = older->line_prev) {
      if (backend_bound(older) && !older->picked) {
        errors += fail(cycle, where, "entry %d (line 0x%llx) picked before older entry %d of its line",
                       entry, (unsigned long long)req->line_addr, older->entry);
        break;
      }
    }
  }
  if (req->write && req->pins > 0)
    errors += fail(cycle, where, "write entry %d picked while %d forwarded reads pin it", entry, req->pins);
  if (req->write && !group_complete_by(req, (uint64_t)cycle))
    errors += fail(cycle, where, "write entry %d (line 0x%llx) picked before its data was complete",
                   entry, (unsigned long long)req->line_addr);
  if (req->nonmod && req->source < LMF_PORTS) {
    for (int e = 0; e < LMF_ENTRIES; e++) {
      struct req *other = subch->entry[e];
      if (other && other != req && other->nonmod && other->source == req->source &&
          other->id == req->id && other->write == req->write && other->seq < req->seq) {
        errors += fail(cycle, where, "non-modifiable entry %d picked before older entry %d of port %d ID 0x%x",
                       entry, e, req->source, req->id);
        break;
      }
    }
  }

  // Check bank readiness where the events make it certain
  if (!req->forwarded) {
    struct bank_state *bank = &subch->bank[req->bank];
    int rank = req->dram.rank;
    if (bank->picked_ever && (uint64_t)cycle - bank->last_pick < (uint64_t)model.bank_gap)
      errors += fail(cycle, where, "bank %d picked again %llu cycles after cycle %llu (bank_gap %d)",
                     req->bank, (unsigned long long)((uint64_t)cycle - bank->last_pick),
                     (unsigned long long)bank->last_pick, model.bank_gap);
    if (bank->events > 0) {
      const struct bank_event *newest = &bank->history[(bank->events - 1) % LMF_BANK_HISTORY];
      if (newest->cycle + 6 <= (uint64_t)cycle && newest->cycle + (uint64_t)newest->busy >= (uint64_t)cycle + 2)
        errors += fail(cycle, where, "entry %d picked while bank %d is busy until cycle %llu (event of "
                       "cycle %llu)", entry, req->bank,
                       (unsigned long long)(newest->cycle + (uint64_t)newest->busy),
                       (unsigned long long)newest->cycle);
    }
    if (subch->refresh_high[rank] && subch->refresh_rise[rank] + 6 <= (uint64_t)cycle)
      errors += fail(cycle, where, "entry %d picked while rank %d has been in refresh since cycle %llu",
                     entry, rank, (unsigned long long)subch->refresh_rise[rank]);
  }
  errors += check_tier(subch_index, req, tier, (uint64_t)cycle);

  trace(cycle, req->line_addr, "pick subch %d entry %d seq %llu tier %d", subch_index, entry,
        (unsigned long long)req->seq, tier);

  // Retire the entry
  req->picked = 1;
  req->pick_cycle = (uint64_t)cycle;
  subch->entry[entry] = NULL;
  subch->occupancy[req->cls]--;
  if (req->source < LMF_PORTS && !req->forwarded) subch->bank_axi[req->bank]--;

  if (req->forwarded) {
    if (req->target) {
      req->target->pins--;
      req->target->unpin_cycle = (uint64_t)cycle;
    }
    errors += compute_expect(req, (uint64_t)cycle, where);
    line_retire(req->line);
    return errors;
  }

  // Count bypasses of older entries of the bank
  for (int e = 0; e < LMF_ENTRIES; e++) {
    struct req *other = subch->entry[e];
    if (other && !other->forwarded && other->bank == req->bank && other->seq < req->seq) {
      other->bypasses++;
      if (other->bypasses == model.starve_threshold) other->urgent_cycle = (uint64_t)cycle;
    }
  }
  subch->bank[req->bank].picked_ever = 1;
  subch->bank[req->bank].last_pick = (uint64_t)cycle;

  subch->pick.valid = 1;
  subch->pick.cycle = (uint64_t)cycle;
  subch->pick.req = req;
  subch->pick.tier = tier;
  if (subch->cmd.valid) errors += pick_vs_cmd(subch_index, &subch->pick, &subch->cmd);
  return errors;
}

// ---------------------------------------------------------------------------
// Back-end commands and returns

static int pick_vs_cmd(int subch_index, struct pick_record *pick, struct cmd_record *cmd) {
  struct subch_state *subch = &model.subch[subch_index];
  const char *where = where_subch(subch_index);
  struct req *req = pick->req;
  uint64_t cycle = cmd->cycle;
  int errors = 0;

  pick->valid = 0;
  cmd->valid = 0;

  if (cmd->write != req->write)
    return fail(cycle, where, "command write %d for entry %d, expected %d", cmd->write, req->entry,
                req->write);
  if (cmd->rank != req->dram.rank || cmd->bank_group != req->dram.bank_group ||
      cmd->bank != req->dram.bank || (uint32_t)cmd->row != req->dram.row || cmd->column != req->dram.column)
    errors += fail(cycle, where,
                   "command for line 0x%llx: expected rank %d group %d bank %d row 0x%x col %d, seen "
                   "rank %d group %d bank %d row 0x%x col %d",
                   (unsigned long long)req->line_addr, req->dram.rank, req->dram.bank_group,
                   req->dram.bank, req->dram.row, req->dram.column, cmd->rank, cmd->bank_group,
                   cmd->bank, cmd->row, cmd->column);
  if (!req->write && cmd->tag != req->rob_tag)
    errors += fail(cycle, where, "read command for line 0x%llx: expected tag %d, seen %d",
                   (unsigned long long)req->line_addr, req->rob_tag, cmd->tag);
  if (cmd->urgent != (pick->tier == LMF_TIER_URGENT))
    errors += fail(cycle, where, "command urgent hint %d for a pick from the %s tier", cmd->urgent,
                   tier_name[pick->tier]);
  if (cmd->last_to_bank) {
    for (int e = 0; e < LMF_ENTRIES; e++) {
      struct req *other = subch->entry[e];
      if (other && !other->forwarded && other->bank == req->bank &&
          other->admit_cycle + LMF_PIPE_WINDOW <= cycle) {
        errors += fail(cycle, where, "last_to_bank set on bank %d while entry %d (admitted in cycle %llu) "
                       "waits for it", req->bank, e, (unsigned long long)other->admit_cycle);
        break;
      }
    }
  }

  // Check that commands to one line leave in admission order
  for (struct req *older = req->line_prev; older; older = older->line_prev) {
    if (backend_bound(older) && !older->dispatched) {
      errors += fail(cycle, where, "command for line 0x%llx (entry %d) sent before the older entry %d "
                     "of the line", (unsigned long long)req->line_addr, req->entry, older->entry);
      break;
    }
  }

  // Check the write data and mask of the entry and its merges
  if (req->write) {
    uint8_t expected[LMF_LINE_BYTES];
    uint64_t mask = group_mask(req);
    for (int k = 0; k < LMF_LINE_BYTES; k++) expected[k] = req->data[k];
    for (struct req *merge = req->merges; merge; merge = merge->merge_next)
      for (int k = 0; k < LMF_LINE_BYTES; k++)
        if ((merge->mask >> k) & 1) expected[k] = merge->data[k];
    if (cmd->mask != mask)
      errors += fail(cycle, where, "write command for line 0x%llx: expected mask 0x%016llx, seen 0x%016llx",
                     (unsigned long long)req->line_addr, (unsigned long long)mask,
                     (unsigned long long)cmd->mask);
    for (int k = 0; k < LMF_LINE_BYTES; k++) {
      if (((mask & cmd->mask) >> k) & 1 && cmd->data[k] != expected[k]) {
        errors += fail(cycle, where, "write command for line 0x%llx byte %d: expected 0x%02x, seen 0x%02x",
                       (unsigned long long)req->line_addr, k, expected[k], cmd->data[k]);
        break;
      }
    }
  }

  trace(cycle, req->line_addr, "command %s entry %d mask 0x%016llx byte 1 0x%02x",
        req->write ? "write" : "read", req->entry, (unsigned long long)cmd->mask, cmd->data[1]);
  req->dispatched = 1;
  for (struct req *merge = req->merges; merge; merge = merge->merge_next) merge->target_sent = 1;
  if (req->write) line_retire(req->line);
  return errors;
}

int lmf_model_be_cmd(int subch_index, int write, int rank, int bank_group, int bank, int row, int column,
                     int tag, int last_to_bank, int urgent, const uint32_t *data, const uint32_t *mask,
                     int64_t cycle) {
  int errors = advance(cycle);
  struct subch_state *subch = &model.subch[subch_index & 1];
  struct cmd_record *cmd = &subch->cmd;
  subch_index &= 1;
  model.count.cmds++;

  if (subch->closed)
    errors += fail(cycle, where_subch(subch_index), "command before the back end reported idle after reset");
  if (cmd->valid) errors += fail(cycle, where_subch(subch_index), "second command in one cycle");
  cmd->valid = 1;
  cmd->cycle = (uint64_t)cycle;
  cmd->write = !!write;
  cmd->rank = rank;
  cmd->bank_group = bank_group;
  cmd->bank = bank;
  cmd->row = row;
  cmd->column = column;
  cmd->tag = tag & (LMF_ROB_TAGS - 1);
  cmd->last_to_bank = !!last_to_bank;
  cmd->urgent = !!urgent;
  unpack_bytes(data, cmd->data);
  cmd->mask = unpack_mask(mask);
  if (subch->pick.valid) errors += pick_vs_cmd(subch_index, &subch->pick, cmd);
  return errors;
}

int lmf_model_be_ret(int subch_index, int tag, const uint32_t *data, int error, int64_t cycle) {
  int errors = advance(cycle);
  struct subch_state *subch = &model.subch[subch_index & 1];
  const char *where = where_subch(subch_index);
  struct req *owner;
  uint8_t bytes[LMF_LINE_BYTES];
  subch_index &= 1;
  tag &= LMF_ROB_TAGS - 1;
  model.count.returns++;

  // Drop returns the block ignores after a reset
  if (subch->closed) {
    model.count.stale_returns++;
    return errors;
  }
  owner = subch->tag_owner[tag];
  if (subch->stale_tag[tag] && (!owner || !owner->dispatched)) {
    subch->stale_tag[tag] = 0;
    subch->stale_count--;
    model.count.stale_returns++;
    return errors;
  }
  if (!owner || owner->forwarded || !owner->dispatched || owner->returned)
    return errors + fail(cycle, where, "return with tag %d, which has no read at the back end", tag);

  trace(cycle, owner->line_addr, "return tag %d error %d", tag, !!error);
  owner->returned = 1;
  owner->return_cycle = (uint64_t)cycle;
  owner->return_error = !!error;
  if (!error) {
    errors += compute_expect(owner, (uint64_t)cycle, where);
    unpack_bytes(data, bytes);
    for (int k = 0; k < LMF_LINE_BYTES; k++) {
      if (bytes[k] != owner->expect[k]) {
        errors += fail(cycle, where, "back-end return tag %d line 0x%llx byte %d: expected 0x%02x, "
                       "seen 0x%02x", tag, (unsigned long long)owner->line_addr, k, owner->expect[k],
                       bytes[k]);
        break;
      }
    }
  }
  if (owner->finished) line_retire(owner->line);
  return errors;
}

void lmf_model_be_evt(int subch_index, int rank, int bank_group, int bank, int row_open, int row,
                      int busy, int64_t cycle) {
  struct subch_state *subch = &model.subch[subch_index & 1];
  struct bank_state *state;
  struct bank_event *event;
  advance(cycle);
  state = &subch->bank[((rank & 1) << 5) | ((bank_group & 7) << 2) | (bank & 3)];
  event = &state->history[state->events % LMF_BANK_HISTORY];
  event->cycle = (uint64_t)cycle;
  event->open = !!row_open;
  event->row = (uint32_t)row & 0x3ffff;
  event->busy = busy;
  state->events++;
}

void lmf_model_refresh(int subch_index, int rank, int busy, int64_t cycle) {
  struct subch_state *subch = &model.subch[subch_index & 1];
  advance(cycle);
  rank &= 1;
  if (busy && !subch->refresh_high[rank]) subch->refresh_rise[rank] = (uint64_t)cycle;
  if (!busy && subch->refresh_high[rank]) subch->refresh_fall[rank] = (uint64_t)cycle;
  if (busy) subch->refresh_ever[rank] = 1;
  subch->refresh_high[rank] = !!busy;
}

void lmf_model_be_idle(int subch_index, int idle, int64_t cycle) {
  struct subch_state *subch = &model.subch[subch_index & 1];
  advance(cycle);
  model.idle_reported = 1;
  subch->idle_level = !!idle;
  if (idle && subch->closed) {
    subch->closed = 0;
    memset(subch->stale_tag, 0, sizeof(subch->stale_tag));
    subch->stale_count = 0;
  }
}

// ---------------------------------------------------------------------------
// Coherent port

int lmf_model_coh_req(int op, int tag, int64_t line, const uint32_t *data, const uint32_t *mask,
                      int64_t cycle) {
  int errors = advance(cycle);
  struct coh *coh;
  struct req *req;
  tag &= 0xff;
  model.count.coh_reqs++;

  // Ignore the port in the min build
  if (model.build_min) return errors;

  coh = calloc(1, sizeof(*coh));
  req = &coh->req;
  coh->tag = tag;
  coh->cycle = (uint64_t)cycle;
  req->source = LMF_SOURCE_COH;
  req->write = op != LMF_COH_READ_LINE;
  req->coh_op = op;
  req->id = tag;
  req->cls = LMF_CLASS_COH;
  req->line_addr = (uint64_t)line & 0x3ffffffffull;
  lmf_map_line(&model.map, req->line_addr, &req->dram);
  req->subch = req->dram.subch;
  req->key = lmf_dram_key(&req->dram);
  req->bank = lmf_bank_index(&req->dram);
  if (req->write) {
    unpack_bytes(data, req->data);
    req->mask = op == LMF_COH_WRITE_FULL ? ~0ull : unpack_mask(mask);
    req->complete_cycle = (uint64_t)cycle;
  }

  if (model.coh_by_tag[tag])
    errors += fail(cycle, "coherent", "tag %d sent while a request with that tag is outstanding", tag);
  model.coh_by_tag[tag] = coh;
  coh->all_next = model.cohs;
  if (model.cohs) model.cohs->all_prev = coh;
  model.cohs = coh;

  if (req->dram.beyond)
    req->released = 1;
  else
    fifo_push(&model.subch[req->subch].pend_coh, req);
  return errors;
}

int lmf_model_coh_rsp(int op, int tag, const uint32_t *data, int error, int64_t cycle) {
  int errors = advance(cycle);
  struct coh *coh;
  struct req *req;
  uint8_t bytes[LMF_LINE_BYTES];
  int expected_op;
  int expected_error = 0;
  tag &= 0xff;
  model.count.coh_rsps++;

  coh = model.coh_by_tag[tag];
  if (!coh) return errors + fail(cycle, "coherent", "response with tag %d, which is not outstanding", tag);
  req = &coh->req;
  model.coh_by_tag[tag] = NULL;

  expected_op = req->write ? LMF_COH_WRITE_ACK : LMF_COH_READ_DATA;
  if (op != expected_op)
    errors += fail(cycle, "coherent", "tag %d answered with op %d, expected %d", tag, op, expected_op);
  unpack_bytes(data, bytes);
  if (req->dram.beyond) {
    expected_error = 1;
    if (!req->write)
      for (int k = 0; k < LMF_LINE_BYTES; k++)
        if (bytes[k]) {
          errors += fail(cycle, "coherent", "tag %d beyond capacity answered with nonzero data", tag);
          break;
        }
  } else if (!req->admitted) {
    errors += fail(cycle, "coherent", "tag %d (line 0x%llx) answered before its admission", tag,
                   (unsigned long long)req->line_addr);
  } else if (!req->write) {
    if (!(req->forwarded ? req->picked : req->returned)) {
      errors += fail(cycle, "coherent", "tag %d answered before its data came back", tag);
    } else {
      expected_error = req->return_error;
      if (!req->have_expect) errors += compute_expect(req, (uint64_t)cycle, "coherent");
      for (int k = 0; k < LMF_LINE_BYTES && !expected_error; k++) {
        if (bytes[k] != req->expect[k]) {
          errors += fail(cycle, "coherent", "ReadData tag %d line 0x%llx byte %d: expected 0x%02x, "
                         "seen 0x%02x", tag, (unsigned long long)req->line_addr, k, req->expect[k],
                         bytes[k]);
          break;
        }
      }
    }
  }
  if (!!error != expected_error)
    errors += fail(cycle, "coherent", "tag %d error flag %d, expected %d", tag, !!error, expected_error);

  req->finished = 1;
  if (req->released)
    coh_free(coh);
  else if (req->line)
    line_retire(req->line);
  return errors;
}

// ---------------------------------------------------------------------------
// End of test

static int report_outstanding(uint64_t cycle) {
  int errors = 0;
  uint64_t reads = 0, writes = 0, pending = 0, entries = 0, at_back_end = 0, coherent = 0;
  const struct burst *read_example = NULL, *write_example = NULL;
  const struct req *pending_example = NULL, *entry_example = NULL;

  for (const struct burst *burst = model.bursts; burst; burst = burst->all_next) {
    if (burst->answered) continue;
    if (burst->write) {
      writes++;
      if (!write_example) write_example = burst;
    } else {
      reads++;
      if (!read_example) read_example = burst;
    }
  }
  for (int p = 0; p < LMF_PORTS; p++) {
    for (int s = 0; s < LMF_SUBCH; s++) {
      for (const struct req *req = model.port[p].pend_read[s].head; req; req = req->pend_next, pending++)
        if (!pending_example) pending_example = req;
      for (const struct req *req = model.port[p].pend_write[s].head; req; req = req->pend_next, pending++)
        if (!pending_example) pending_example = req;
    }
  }
  for (int s = 0; s < LMF_SUBCH; s++) {
    for (const struct req *req = model.subch[s].pend_coh.head; req; req = req->pend_next) pending++;
    for (int e = 0; e < LMF_ENTRIES; e++) {
      if (model.subch[s].entry[e]) {
        entries++;
        if (!entry_example) entry_example = model.subch[s].entry[e];
      }
    }
    for (int t = 0; t < LMF_ROB_TAGS; t++) {
      const struct req *owner = model.subch[s].tag_owner[t];
      if (owner && owner->dispatched && !owner->returned) at_back_end++;
    }
  }
  for (const struct coh *coh = model.cohs; coh; coh = coh->all_next)
    if (!coh->req.finished) coherent++;

  if (reads)
    errors += fail(cycle, "final", "%llu read bursts not fully answered, first port %d ID 0x%x addr 0x%llx "
                   "(%d of %d beats)", (unsigned long long)reads, read_example->port, read_example->id,
                   (unsigned long long)read_example->addr, read_example->beats_done, read_example->beats);
  if (writes)
    errors += fail(cycle, "final", "%llu write bursts without B, first port %d ID 0x%x addr 0x%llx "
                   "(%d of %d W beats)", (unsigned long long)writes, write_example->port, write_example->id,
                   (unsigned long long)write_example->addr, write_example->beats_done, write_example->beats);
  if (pending)
    errors += fail(cycle, "final", "%llu line requests never admitted%s%llx", (unsigned long long)pending,
                   pending_example ? ", first line 0x" : "",
                   pending_example ? (unsigned long long)pending_example->line_addr : 0ull);
  if (entries)
    errors += fail(cycle, "final", "%llu admitted entries never picked, first line 0x%llx (subch %d entry %d)",
                   (unsigned long long)entries, (unsigned long long)entry_example->line_addr,
                   entry_example->subch, entry_example->entry);
  if (at_back_end)
    errors += fail(cycle, "final", "%llu reads sent to the back end never returned",
                   (unsigned long long)at_back_end);
  if (coherent)
    errors += fail(cycle, "final", "%llu coherent requests never answered", (unsigned long long)coherent);
  return errors;
}

int lmf_model_final(int64_t cycle) {
  struct counts *count = &model.count;
  advance(cycle);
  end_cycle(model.now);
  report_outstanding((uint64_t)cycle);

  if (!model.quiet)
    printf("lmf_model: AR %llu AW %llu W %llu R %llu B %llu, admits %llu (merged %llu, forwarded %llu), "
           "picks %llu, commands %llu, returns %llu (stale %llu), coherent %llu/%llu, resets %llu, "
           "tier comparisons %llu, errors %d\n",
           (unsigned long long)count->ar, (unsigned long long)count->aw, (unsigned long long)count->w,
           (unsigned long long)count->r, (unsigned long long)count->b, (unsigned long long)count->admits,
           (unsigned long long)count->merges, (unsigned long long)count->forwards,
           (unsigned long long)count->picks, (unsigned long long)count->cmds,
           (unsigned long long)count->returns, (unsigned long long)count->stale_returns,
           (unsigned long long)count->coh_reqs, (unsigned long long)count->coh_rsps,
           (unsigned long long)count->resets, (unsigned long long)count->tier_checks, model.errors);
  return model.errors;
}
