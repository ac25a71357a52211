// Luskentyre-MCFE reference model

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lmf_model_state.h"

struct lmf_model_state lmf_state;
const char *const lmf_class_name[LMF_CLASSES] = {"C", "RT", "BE", "W"};
const char *const lmf_tier_name[4] = {"urgent", "coherent", "row hit", "rest"};

// ---------------------------------------------------------------------------
// Reporting

int lmf_fail(uint64_t cycle, const char *where, const char *format, ...) {
  va_list args;
  lmf_state.errors++;
  if (lmf_state.quiet || lmf_state.errors > LMF_PRINT_LIMIT) return 1;
  fprintf(stderr, "lmf_model: cycle %llu %s: ", (unsigned long long)cycle, where);
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
  if (lmf_state.errors == LMF_PRINT_LIMIT)
    fprintf(stderr, "lmf_model: further errors are counted but not printed\n");
  return 1;
}

const char *lmf_where_port(int port) {
  static char text[32];
  snprintf(text, sizeof(text), "port %d", port);
  return text;
}

const char *lmf_where_subch(int subch) {
  static char text[32];
  snprintf(text, sizeof(text), "subch %d", subch);
  return text;
}

// Print one event of the traced line (LMF_MODEL_TRACE=line address in hex)
void lmf_trace(uint64_t cycle, uint64_t line, const char *format, ...) {
  va_list args;
  if (!lmf_state.tracing || line != lmf_state.trace_line) return;
  fprintf(stderr, "lmf_model: trace cycle %llu line 0x%llx: ", (unsigned long long)cycle,
          (unsigned long long)line);
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
}

void lmf_unpack_bytes(const uint32_t *words, uint8_t bytes[LMF_LINE_BYTES]) {
  for (int k = 0; k < LMF_LINE_BYTES; k++) bytes[k] = (uint8_t)(words[k / 4] >> (8 * (k % 4)));
}

uint64_t lmf_unpack_mask(const uint32_t *words) {
  return (uint64_t)words[0] | ((uint64_t)words[1] << 32);
}

// ---------------------------------------------------------------------------
// Memory image

static struct line *line_find(uint64_t key, int create) {
  uint64_t bucket;
  struct line *line;

  if (!lmf_state.lines) {
    lmf_state.line_buckets = 1u << 16;
    lmf_state.lines = calloc(lmf_state.line_buckets, sizeof(*lmf_state.lines));
  }
  bucket = (key * 0x9E3779B97F4A7C15ull) >> 40 & (lmf_state.line_buckets - 1);
  for (line = lmf_state.lines[bucket]; line; line = line->hash_next)
    if (line->key == key) return line;
  if (!create) return NULL;

  // Grow the table before chains get long
  if (lmf_state.line_count > lmf_state.line_buckets * 2) {
    uint64_t old_buckets = lmf_state.line_buckets;
    struct line **old = lmf_state.lines;
    lmf_state.line_buckets *= 4;
    lmf_state.lines = calloc(lmf_state.line_buckets, sizeof(*lmf_state.lines));
    for (uint64_t i = 0; i < old_buckets; i++) {
      while (old[i]) {
        struct line *moved = old[i];
        uint64_t target = (moved->key * 0x9E3779B97F4A7C15ull) >> 40 & (lmf_state.line_buckets - 1);
        old[i] = moved->hash_next;
        moved->hash_next = lmf_state.lines[target];
        lmf_state.lines[target] = moved;
      }
    }
    free(old);
    bucket = (key * 0x9E3779B97F4A7C15ull) >> 40 & (lmf_state.line_buckets - 1);
  }
  line = calloc(1, sizeof(*line));
  line->key = key;
  line->hash_next = lmf_state.lines[bucket];
  lmf_state.lines[bucket] = line;
  lmf_state.line_count++;
  return line;
}

static uint8_t base_byte(const struct line *line, uint64_t key, int byte) {
  if (line && ((line->base_written >> byte) & 1)) return line->base[byte];
  return lmf_init_byte(key, byte);
}

int lmf_write_complete(const struct req *req) { return req->beats_seen >= req->beats_expected; }

int lmf_group_complete_by(const struct req *req, uint64_t cycle) {
  if (!lmf_write_complete(req) || req->complete_cycle > cycle) return 0;
  for (const struct req *merge = req->merges; merge; merge = merge->merge_next)
    if (!lmf_write_complete(merge) || merge->complete_cycle > cycle) return 0;
  return 1;
}

// Keep a merged write's own copy of the target's dispatch, as the target can fold first
static int write_sent(const struct req *req) {
  if (req->merged) return req->target_sent;
  return req->dispatched;
}

int lmf_backend_bound(const struct req *req) { return !req->merged && !req->forwarded; }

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

// A predecessor can retire within a successor's pick window, so each successor keeps the
// newest pick cycle of the predecessors that have left its line
static void line_unlink(struct req *req) {
  struct line *line = req->line;
  if (!line) return;
  if (lmf_backend_bound(req) && req->picked) {
    for (struct req *newer = req->line_next; newer; newer = newer->line_next)
      if (newer->line_prev_pick < req->pick_cycle) newer->line_prev_pick = req->pick_cycle;
  }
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

// Take the newest data per byte admitted ahead of the read, and flag an older write short of data
int lmf_compute_expect(struct req *req, uint64_t cycle, const char *where) {
  uint64_t need = ~0ull;
  int short_data = 0;

  for (struct req *older = req->line_prev; older && need; older = older->line_prev) {
    uint64_t take;
    if (!older->write) continue;
    if (!lmf_write_complete(older)) short_data = 1;
    take = older->mask & need;
    for (int k = 0; k < LMF_LINE_BYTES; k++)
      if ((take >> k) & 1) req->expect[k] = older->data[k];
    need &= ~take;
  }
  for (int k = 0; k < LMF_LINE_BYTES; k++)
    if ((need >> k) & 1) req->expect[k] = base_byte(req->line, req->key, k);
  req->have_expect = 1;
  if (short_data)
    return lmf_fail(cycle, where,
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
    lmf_state.bursts = burst->all_next;
  if (burst->all_next) burst->all_next->all_prev = burst->all_prev;
  if (lmf_state.port[burst->port].run_burst == burst) lmf_state.port[burst->port].run_burst = NULL;
  free(burst->lanes);
  free(burst->beat_run);
  free(burst->reqs);
  free(burst);
}

static void coh_free(struct coh *coh) {
  if (coh->all_prev)
    coh->all_prev->all_next = coh->all_next;
  else
    lmf_state.cohs = coh->all_next;
  if (coh->all_next) coh->all_next->all_prev = coh->all_prev;
  if (lmf_state.coh_by_tag[coh->tag] == coh) lmf_state.coh_by_tag[coh->tag] = NULL;
  free(coh);
}

static void req_release(struct req *req) {
  struct subch_state *subch = &lmf_state.subch[req->subch];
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
  if (req->write) return lmf_write_complete(req) && write_sent(req) && req->pins == 0;
  if (!req->finished) return 0;
  return req->forwarded ? req->picked : req->returned;
}

// Fold finished requests off the front of a line
void lmf_line_retire(struct line *line) {
  while (line && line->head && req_retirable(line->head)) {
    struct req *head = line->head;
    if (head->write) fold_write(line, head);
    req_release(head);
  }
}

// ---------------------------------------------------------------------------
// Cycle bookkeeping

static int admit_check(int subch_index, struct admit_check *check);

static int end_cycle(uint64_t cycle) {
  int errors = 0;
  for (int s = 0; s < LMF_SUBCH; s++) {
    struct subch_state *subch = &lmf_state.subch[s];
    if (subch->pick.valid && !subch->cmd.valid)
      errors +=
          lmf_fail(cycle, lmf_where_subch(s), "entry %d picked (not forwarded) but no command sent",
                   subch->pick.req ? subch->pick.req->entry : -1);
    if (subch->cmd.valid && !subch->pick.valid)
      errors +=
          lmf_fail(cycle, lmf_where_subch(s),
                   "command sent (write %d, bank %d.%d.%d row 0x%x col %d) without a pick event",
                   subch->cmd.write, subch->cmd.rank, subch->cmd.bank_group, subch->cmd.bank,
                   subch->cmd.row, subch->cmd.column);
    subch->pick.valid = 0;
    subch->cmd.valid = 0;
    for (int i = 0; i < subch->check_count; i++) {
      struct req *req = subch->checks[i].req;
      errors += admit_check(s, &subch->checks[i]);
      req->check_pending = 0;
      if (req->line) lmf_line_retire(req->line);
    }
    subch->check_count = 0;
  }
  return errors;
}

int lmf_advance(int64_t cycle) {
  int errors = 0;
  if ((uint64_t)cycle > lmf_state.now) {
    errors = end_cycle(lmf_state.now);
    errors += lmf_rh_advance(lmf_state.now, (uint64_t)cycle);
    lmf_count_waits(lmf_state.now, (uint64_t)cycle);
    lmf_count_ack_timer(lmf_state.now, (uint64_t)cycle);
    lmf_state.now = (uint64_t)cycle;
    errors += lmf_check_grants((uint64_t)cycle);
    errors += lmf_check_overdue_reads((uint64_t)cycle);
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
  memcpy(subch->set_due, kept.set_due, sizeof(kept.set_due));
  memcpy(subch->set_busy, kept.set_busy, sizeof(kept.set_busy));
  subch->idle_level = kept.idle_level;
}

static void free_all_requests(void) {
  while (lmf_state.bursts) {
    struct burst *burst = lmf_state.bursts;
    lmf_state.bursts = burst->all_next;
    free(burst->lanes);
    free(burst->beat_run);
    free(burst->reqs);
    free(burst);
  }
  while (lmf_state.cohs) {
    struct coh *coh = lmf_state.cohs;
    lmf_state.cohs = coh->all_next;
    free(coh);
  }
  memset(lmf_state.coh_by_tag, 0, sizeof(lmf_state.coh_by_tag));
  memset(lmf_state.port, 0, sizeof(lmf_state.port));
}

void lmf_model_init(int build_min, int seed) {
  int quiet = lmf_state.quiet;
  free_all_requests();
  lmf_rh_init();
  if (lmf_state.lines) {
    for (uint64_t i = 0; i < lmf_state.line_buckets; i++) {
      while (lmf_state.lines[i]) {
        struct line *line = lmf_state.lines[i];
        lmf_state.lines[i] = line->hash_next;
        free(line);
      }
    }
    free(lmf_state.lines);
  }
  memset(&lmf_state, 0, sizeof(lmf_state));
  lmf_state.quiet = quiet;
  lmf_state.build_min = build_min;
  if (getenv("LMF_MODEL_TRACE")) {
    lmf_state.tracing = 1;
    lmf_state.trace_line = strtoull(getenv("LMF_MODEL_TRACE"), NULL, 16);
  }
  lmf_state.seed = seed;
  lmf_map_default(&lmf_state.map);
  lmf_rh_init();

  // Load the reset values of the admission and scheduler fields
  lmf_state.reserve[LMF_CLASS_COH] = build_min ? 0 : 16;
  lmf_state.reserve[LMF_CLASS_RT] = 4;
  lmf_state.reserve[LMF_CLASS_BE] = 4;
  lmf_state.reserve[LMF_CLASS_WR] = 4;
  lmf_state.alpha_exp[LMF_CLASS_RT] = 1;
  for (int p = 0; p < LMF_PORTS; p++) {
    lmf_state.rob_reserve[p] = 4;
    lmf_state.rob_cap[p] = build_min ? 64 : 48;
  }
  for (int p = 0; p < LMF_PORTS; p++) lmf_state.rt_level[p] = 12;
  lmf_state.bank_gap = 4;
  lmf_state.starve_threshold = 16;
  lmf_state.bank_queue_max = 3;
  lmf_state.write_high = 32;
  lmf_state.write_low = 8;
  lmf_state.min_batch = 8;
  lmf_state.mode_timeout = 128;
  lmf_state.wait_limit = 512;
  lmf_state.qos_prescale = 15;
  for (int s = 0; s < LMF_SUBCH; s++) lmf_state.subch[s].be_credits = LMF_BE_CREDITS;
  if (!lmf_state.quiet)
    printf("lmf_model: %s build, seed %d\n", build_min ? "min" : "default", seed);
}

void lmf_model_quiet(int quiet) { lmf_state.quiet = quiet; }

int lmf_model_error_count(void) { return lmf_state.errors; }

int lmf_model_occupancy(int subch, int cls) {
  if (subch < 0 || subch >= LMF_SUBCH || cls < 0 || cls >= LMF_CLASSES) return -1;
  return lmf_state.subch[subch].occupancy[cls];
}

void lmf_model_reset(int64_t cycle) {
  lmf_advance(cycle);
  lmf_state.count.resets++;
  lmf_state.refresh_aware = 0;
  lmf_state.ack_timer = 0;
  lmf_state.ctrl_quiesce = 0;
  lmf_state.ctrl_quiesce_before = 0;
  lmf_state.ctrl_quiesce_cycle = (uint64_t)cycle;
  lmf_rh_reset((uint64_t)cycle);

  // Keep what reached the back end and drop the rest
  for (uint64_t i = 0; lmf_state.lines && i < lmf_state.line_buckets; i++) {
    for (struct line *line = lmf_state.lines[i]; line; line = line->hash_next) {
      for (struct req *req = line->head; req; req = req->line_next)
        if (req->write && write_sent(req)) fold_write(line, req);
      line->head = NULL;
      line->tail = NULL;
    }
  }

  // Remember reads the back end may still return
  for (int s = 0; s < LMF_SUBCH; s++) {
    struct subch_state *subch = &lmf_state.subch[s];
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
    subch->closed = lmf_state.idle_reported;
    subch->be_credits = subch->closed ? 0 : LMF_BE_CREDITS;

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
  struct lmf_map *map = &lmf_state.map;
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
  lmf_state.reserve[cls] = reserve;
  lmf_state.alpha_exp[cls] = alpha_exp;
}

void lmf_model_set_sched(int write_high, int write_low, int min_batch, int mode_timeout,
                         int bank_gap, int starve_threshold, int wait_limit, int bank_queue_max) {
  lmf_state.write_high = write_high;
  lmf_state.write_low = write_low;
  lmf_state.min_batch = min_batch;
  lmf_state.mode_timeout = mode_timeout;
  lmf_state.wait_limit = wait_limit;
  lmf_state.bank_gap = bank_gap;
  lmf_state.starve_threshold = starve_threshold;
  lmf_state.bank_queue_max = bank_queue_max;
}

void lmf_model_set_refresh_aware(int aware) { lmf_state.refresh_aware = !!aware; }

void lmf_model_set_qos(int prescale, int latency_coh, int latency_rt, int latency_be,
                       int latency_wr) {
  lmf_state.qos_prescale = prescale & 0xff;
  lmf_state.qos_latency[LMF_CLASS_COH] = latency_coh & 0xff;
  lmf_state.qos_latency[LMF_CLASS_RT] = latency_rt & 0xff;
  lmf_state.qos_latency[LMF_CLASS_BE] = latency_be & 0xff;
  lmf_state.qos_latency[LMF_CLASS_WR] = latency_wr & 0xff;
}

void lmf_model_set_rob_lines(int port, int reserve, int cap) {
  if (port >= 0 && port < LMF_PORTS) {
    lmf_state.rob_reserve[port] = reserve;
    lmf_state.rob_cap[port] = cap;
  }
}

void lmf_model_set_rt_level(int port, int level) {
  if (port >= 0 && port < LMF_PORTS) lmf_state.rt_level[port] = level;
}

// The CTRL write takes effect at the edge that ends the cycle, so the ports
// refuse from the next cycle on
void lmf_model_quiesce(int quiesce, int64_t cycle) {
  lmf_advance(cycle);
  if ((uint64_t)cycle > lmf_state.ctrl_quiesce_cycle)
    lmf_state.ctrl_quiesce_before = lmf_state.ctrl_quiesce;
  lmf_state.ctrl_quiesce = !!quiesce;
  lmf_state.ctrl_quiesce_cycle = (uint64_t)cycle;
}

static int quiesce_at(uint64_t cycle) {
  return cycle > lmf_state.ctrl_quiesce_cycle ? lmf_state.ctrl_quiesce
                                              : lmf_state.ctrl_quiesce_before;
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
    lmf_map_line(&lmf_state.map, req->line_addr, &req->dram);
    req->subch = req->dram.subch;
    req->key = lmf_dram_key(&req->dram);
    req->bank = lmf_bank_index(&req->dram);
    req->beats_expected = write ? split.run[r].beats : 0;
    if (write)
      req->cls = LMF_CLASS_WR;
    else if (!lmf_state.build_min && qos >= lmf_state.rt_level[port])
      req->cls = LMF_CLASS_RT;
    else
      req->cls = LMF_CLASS_BE;
    if (req->dram.beyond) continue;
    burst->live++;
    fifo_push(write ? &lmf_state.port[port].pend_write[req->subch]
                    : &lmf_state.port[port].pend_read[req->subch],
              req);
  }

  burst->all_next = lmf_state.bursts;
  if (lmf_state.bursts) lmf_state.bursts->all_prev = burst;
  lmf_state.bursts = burst;
  return burst;
}

// Count the W beats that every port owed at the start of the cycle. A port takes at most one
// beat per cycle, and a burst stays queued until its B, which comes after its last beat.
static int w_owed_at_start(uint64_t cycle) {
  int owed = 0;
  for (int p = 0; p < LMF_PORTS; p++) {
    owed += lmf_model_w_owed(p);
    for (const struct burst *burst = lmf_state.port[p].write_head; burst;
         burst = burst->queue_next)
      if (burst->beats_done > 0 && burst->last_w_cycle == cycle) owed++;
  }
  return owed;
}

int lmf_model_ar(int port, int id, int64_t addr, int len, int size, int burst_type, int lock,
                 int cache, int qos, int64_t cycle) {
  int errors = lmf_advance(cycle);
  if (port < 0 || port >= LMF_PORTS)
    return errors + lmf_fail(cycle, "AXI", "port %d out of range", port);
  struct port_state *state = &lmf_state.port[port];
  struct burst *burst;
  id &= 0xff;
  lmf_state.count.ar++;

  // Check an AR taken under QUIESCE against the W data that any port still owed
  if (quiesce_at((uint64_t)cycle)) {
    if (w_owed_at_start((uint64_t)cycle) == 0)
      errors += lmf_fail(cycle, lmf_where_port(port),
                         "AR ID 0x%x addr 0x%llx taken under QUIESCE while no port held an "
                         "accepted write lacking W data (Interface specification, AXI ports)",
                         id, (unsigned long long)addr);
    else
      lmf_state.count.ar_quiesce++;
  }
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
  int errors = lmf_advance(cycle);
  if (port < 0 || port >= LMF_PORTS)
    return errors + lmf_fail(cycle, "AXI", "port %d out of range", port);
  struct port_state *state = &lmf_state.port[port];
  struct burst *burst;
  id &= 0xff;
  lmf_state.count.aw++;
  if (quiesce_at((uint64_t)cycle))
    errors += lmf_fail(cycle, lmf_where_port(port),
                       "AW ID 0x%x addr 0x%llx taken under QUIESCE (Interface specification, AXI "
                       "ports)",
                       id, (unsigned long long)addr);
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
    return lmf_fail(cycle, lmf_where_port(port), "W beat with no accepted AW waiting for data");

  // Apply the active strobes to the beat's line request
  beat = burst->beats_done++;
  burst->last_w_cycle = cycle;
  if (last != (beat == burst->beats - 1)) burst->wlast_errors++;
  if (!burst->error) {
    struct req *req = &burst->reqs[burst->beat_run[beat]];
    uint64_t active = strb & burst->lanes[beat];
    if (!req->dram.beyond) {
      for (int k = 0; k < LMF_LINE_BYTES; k++)
        if ((active >> k) & 1) req->data[k] = bytes[k];
      req->mask |= active;
      req->beats_seen++;
      lmf_trace(cycle, req->line_addr,
                "W port %d ID 0x%x beat %d strobes 0x%016llx byte 1 0x%02x%s", port, burst->id,
                beat, (unsigned long long)active, bytes[1],
                lmf_write_complete(req) ? ", complete" : "");
      if (lmf_write_complete(req)) {
        req->complete_cycle = cycle;
        if (req->admitted && req->line) lmf_line_retire(req->line);
      }
    }
  }
  if (burst->beats_done >= burst->beats) state->w_cursor = burst->queue_next;
  return errors;
}

int lmf_model_w(int port, const uint32_t *data, const uint32_t *strb, int last, int64_t cycle) {
  int errors = lmf_advance(cycle);
  if (port < 0 || port >= LMF_PORTS)
    return errors + lmf_fail(cycle, "AXI", "port %d out of range", port);
  uint8_t bytes[LMF_LINE_BYTES];
  lmf_state.count.w++;
  lmf_unpack_bytes(data, bytes);
  return errors +
         w_beat(&lmf_state.port[port], port, bytes, lmf_unpack_mask(strb), last, (uint64_t)cycle);
}

// Count the W beats that the port's accepted writes still lack
int lmf_model_w_owed(int port) {
  int owed = 0;
  if (port < 0 || port >= LMF_PORTS) return 0;
  for (const struct burst *burst = lmf_state.port[port].write_head; burst;
       burst = burst->queue_next)
    owed += burst->beats - burst->beats_done;
  return owed;
}

int lmf_model_ar_quiesce_count(void) { return (int)lmf_state.count.ar_quiesce; }

int lmf_model_b(int port, int id, int resp, int64_t cycle) {
  int errors = lmf_advance(cycle);
  if (port < 0 || port >= LMF_PORTS)
    return errors + lmf_fail(cycle, "AXI", "port %d out of range", port);
  struct port_state *state = &lmf_state.port[port];
  struct burst *burst = state->write_head;
  int expected = LMF_RESP_OKAY;
  id &= 0xff;
  lmf_state.count.b++;

  if (!burst)
    return errors +
           lmf_fail(cycle, lmf_where_port(port), "B ID 0x%x with no write outstanding", id);
  if (burst->id != id)
    errors += lmf_fail(cycle, lmf_where_port(port),
                       "B out of AW order: expected ID 0x%x, seen ID 0x%x", burst->id, id);
  if (burst->beats_done < burst->beats)
    errors +=
        lmf_fail(cycle, lmf_where_port(port), "B ID 0x%x before its W data: %d of %d beats taken",
                 id, burst->beats_done, burst->beats);

  // Work out the response, SLVERR ahead of DECERR. B follows the edge that writes the last
  // line into the write buffer, or the last beat of a burst that takes no line.
  if (burst->beats_done >= burst->beats && burst->last_w_cycle >= (uint64_t)cycle)
    errors += lmf_fail(cycle, lmf_where_port(port),
                       "B ID 0x%x in the cycle of its last W beat (Interface specification, Write "
                       "responses)",
                       id);
  if (burst->error) {
    expected = LMF_RESP_SLVERR;
  } else {
    for (int r = 0; r < burst->runs; r++) {
      struct req *req = &burst->reqs[r];
      if (req->dram.beyond) {
        expected = LMF_RESP_DECERR;
      } else if (!req->admitted) {
        errors +=
            lmf_fail(cycle, lmf_where_port(port), "B ID 0x%x before its line 0x%llx was admitted",
                     id, (unsigned long long)req->line_addr);
      } else if (req->buffered_cycle >= (uint64_t)cycle) {
        errors += lmf_fail(cycle, lmf_where_port(port),
                           "B ID 0x%x before its line 0x%llx was written into the write buffer "
                           "(Interface specification, Write responses)",
                           id, (unsigned long long)req->line_addr);
      }
    }
  }
  if (resp != expected)
    errors +=
        lmf_fail(cycle, lmf_where_port(port), "BRESP ID 0x%x addr 0x%llx: expected %d, seen %d", id,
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
  int errors = lmf_advance(cycle);
  if (port < 0 || port >= LMF_PORTS)
    return errors + lmf_fail(cycle, "AXI", "port %d out of range", port);
  struct port_state *state = &lmf_state.port[port];
  struct burst *burst;
  struct req *req = NULL;
  int beat;
  int run;
  int expected_resp = LMF_RESP_OKAY;
  uint8_t bytes[LMF_LINE_BYTES];
  id &= 0xff;
  lmf_state.count.r++;

  burst = state->read_head[id];
  if (!burst)
    return errors +
           lmf_fail(cycle, lmf_where_port(port), "R beat ID 0x%x with no read outstanding", id);

  // Check that no burst cuts into a line request
  if (state->run_burst && state->run_beats_left > 0 && state->run_burst != burst)
    errors += lmf_fail(cycle, lmf_where_port(port),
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
      for (int b = beat; b < burst->beats && burst->beat_run[b] == run; b++)
        state->run_beats_left++;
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
    errors +=
        lmf_fail(cycle, lmf_where_port(port), "R beat ID 0x%x for line 0x%llx before its admission",
                 id, (unsigned long long)req->line_addr);
  } else if (!(req->forwarded ? req->picked : req->returned)) {
    errors += lmf_fail(cycle, lmf_where_port(port),
                       "R beat ID 0x%x for line 0x%llx before its data came back", id,
                       (unsigned long long)req->line_addr);
  } else if (req->return_error) {
    expected_resp = LMF_RESP_SLVERR;
  }
  if (resp != expected_resp)
    errors += lmf_fail(cycle, lmf_where_port(port),
                       "RRESP ID 0x%x beat %d addr 0x%llx: expected %d, seen %d", id, beat,
                       (unsigned long long)burst->addr, expected_resp, resp);
  if (last != (beat == burst->beats - 1))
    errors +=
        lmf_fail(cycle, lmf_where_port(port), "RLAST ID 0x%x beat %d of %d: expected %d, seen %d",
                 id, beat, burst->beats, beat == burst->beats - 1, last);

  // Compare the active lanes
  if (req && !req->dram.beyond && req->admitted && expected_resp == LMF_RESP_OKAY) {
    uint64_t lanes = burst->lanes[beat];
    lmf_unpack_bytes(data, bytes);
    if (!req->have_expect) errors += lmf_compute_expect(req, cycle, lmf_where_port(port));
    for (int k = 0; k < LMF_LINE_BYTES; k++) {
      if (((lanes >> k) & 1) && bytes[k] != req->expect[k]) {
        errors +=
            lmf_fail(cycle, lmf_where_port(port),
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
      if (req->line) lmf_line_retire(req->line);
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

uint64_t lmf_group_mask(const struct req *target) {
  uint64_t mask = target->mask;
  for (const struct req *merge = target->merges; merge; merge = merge->merge_next)
    mask |= merge->mask;
  return mask;
}

// Give a lower bound on the ROB lines a source holds in the subchannel's half
int lmf_rob_held_lower(const struct subch_state *subch, int source, const struct req *skip,
                       uint64_t cycle) {
  int without_data = 0;
  int not_started = 0;
  for (int t = 0; t < LMF_ROB_TAGS; t++) {
    const struct req *owner = subch->tag_owner[t];
    int has_data;
    uint64_t data_cycle;
    if (!owner || owner == skip || owner->source != source || owner->admit_cycle >= cycle)
      continue;

    // Coherent lines leave the ROB with their response
    if (source == LMF_SOURCE_COH) {
      if (!owner->finished) without_data++;
      continue;
    }
    has_data = owner->forwarded ? owner->picked : owner->returned;
    data_cycle = owner->forwarded ? owner->pick_cycle : owner->return_cycle;
    if (!has_data || data_cycle + 2 >= cycle) without_data++;
    if (owner->beats_answered == 0 || owner->first_answer_cycle >= cycle) not_started++;
  }
  if (not_started - LMF_R_BUFFER_SLACK > without_data)
    without_data = not_started - LMF_R_BUFFER_SLACK;
  return without_data;
}

static int admit_check(int subch_index, struct admit_check *check) {
  struct subch_state *subch = &lmf_state.subch[subch_index];
  struct req *req = check->req;
  const char *where = lmf_where_subch(subch_index);
  int occupancy[LMF_CLASSES];
  int errors = 0;

  // Apply the class rule to the occupancy before this admission
  memcpy(occupancy, subch->occupancy, sizeof(occupancy));
  if (!req->merged) occupancy[req->cls]--;
  if (!lmf_class_admits(occupancy, lmf_state.reserve, lmf_state.alpha_exp, req->cls)) {
    int shared = LMF_ENTRIES;
    int used = 0;
    for (int c = 0; c < LMF_CLASSES; c++) {
      shared -= lmf_state.reserve[c];
      if (occupancy[c] > lmf_state.reserve[c]) used += occupancy[c] - lmf_state.reserve[c];
    }
    errors += lmf_fail(check->cycle, where,
                       "class %s admission (line 0x%llx%s) over its limit: occupancy C/RT/BE/W "
                       "%d/%d/%d/%d, reserve %d, alpha 2^%d, free shared %d",
                       lmf_class_name[req->cls], (unsigned long long)req->line_addr,
                       req->merged ? ", merged" : "", occupancy[0], occupancy[1], occupancy[2],
                       occupancy[3], lmf_state.reserve[req->cls], lmf_state.alpha_exp[req->cls],
                       shared - used);
  }

  // Apply the bank cap on AXI reads and writes together
  if (req->source < LMF_PORTS && !req->merged && !req->forwarded &&
      subch->bank_axi[req->bank] - 1 >= lmf_state.bank_queue_max)
    errors += lmf_fail(check->cycle, where,
                       "port %d %s line 0x%llx admitted to bank %d already holding %d AXI entries "
                       "(cap %d, Interface specification, Admission)",
                       req->source, req->write ? "write" : "read",
                       (unsigned long long)req->line_addr, req->bank,
                       subch->bank_axi[req->bank] - 1, lmf_state.bank_queue_max);

  // Apply the ROB line rule to the lines every port surely still held
  // Interface specification, Admission, ROB lines and bank cap
  if (req->source < LMF_PORTS && !req->write) {
    int held[LMF_PORTS];
    int shared = (lmf_state.build_min ? 64 : 48);
    int shared_used = 0;
    int p = req->source;
    for (int q = 0; q < LMF_PORTS; q++) {
      held[q] = lmf_rob_held_lower(subch, q, req, check->cycle);
      shared -= lmf_state.rob_reserve[q];
      if (held[q] > lmf_state.rob_reserve[q]) shared_used += held[q] - lmf_state.rob_reserve[q];
    }
    if (held[p] >= lmf_state.rob_cap[p] ||
        (held[p] >= lmf_state.rob_reserve[p] && shared_used >= shared))
      errors += lmf_fail(check->cycle, where,
                         "port %d read line 0x%llx admitted while the port held at least %d ROB "
                         "lines (reserve %d, cap %d) and the ports used at least %d of %d shared "
                         "lines",
                         p, (unsigned long long)req->line_addr, held[p],
                         lmf_state.rob_reserve[p], lmf_state.rob_cap[p], shared_used, shared);
  }

  errors += lmf_check_coh_reserve(subch_index, check);

  // Check merge and forward targets as of the lookup
  if (req->target) {
    struct req *target = req->target;
    if (target->picked && !lmf_lookup_sees(target->pick_cycle, check->cycle))
      errors += lmf_fail(check->cycle, where, "%s entry %d, which was picked in cycle %llu",
                         req->merged ? "merged into" : "forwarded from", target->entry,
                         (unsigned long long)target->pick_cycle);
    if (!lmf_line_written_by(target, check->cycle - 1))
      errors += lmf_fail(check->cycle, where,
                         "%s entry %d (line 0x%llx), admitted in the cycle before the lookup and "
                         "not yet in the write buffer (Ordering, Merging)",
                         req->merged ? "merged into" : "forwarded from", target->entry,
                         (unsigned long long)target->line_addr);
    if (req->forwarded && lmf_group_mask(target) != ~0ull)
      errors += lmf_fail(check->cycle, where,
                         "read forwarded from entry %d (line 0x%llx) that is not a full write "
                         "(mask 0x%016llx)",
                         target->entry, (unsigned long long)target->line_addr,
                         (unsigned long long)lmf_group_mask(target));
  }
  return errors;
}

static struct req *newest_pending(struct req *req) {
  for (struct req *older = req->line_prev; older; older = older->line_prev)
    if (!older->forwarded && !older->merged) return older;
  return NULL;
}

// Find an earlier merge into the target whose line the lookup cycle still writes, so the
// target was merge-pending
static const struct req *merge_pending_at(const struct req *target, const struct req *skip,
                                          uint64_t lookup) {
  for (const struct req *merge = target->merges; merge; merge = merge->merge_next)
    if (merge != skip && !lmf_line_written_by(merge, lookup)) return merge;
  return NULL;
}

// Tell whether the target and its merges were in the write buffer as the lookup saw it
static int group_buffered_by(const struct req *target, const struct req *skip, uint64_t lookup) {
  return lmf_line_written_by(target, lookup) && !merge_pending_at(target, skip, lookup);
}

// Tell whether a lookup in the cycle surely saw the write marked. A coherent request is marked
// at its own lookup edge, and an entry of its closure by the edge of its step.
static int surely_marked_at(const struct req *req, uint64_t lookup) {
  if (req->source == LMF_SOURCE_COH) return req->admit_cycle <= lookup;
  return req->marked && req->mark_sure < lookup;
}

// Mark every entry that the coherent request waits for. The entries of its line are marked at
// the lookup edge and the mark spreads one step per cycle along line and non-modifiable order
// predecessors, so an entry n steps away is marked n cycles later at the latest.
static void mark_closure(struct subch_state *subch, const struct req *coherent, uint64_t lookup) {
  struct req *queue[LMF_ENTRIES];
  int depth[LMF_ENTRIES];
  int head = 0;
  int tail = 0;

  for (int e = 0; e < LMF_ENTRIES; e++) {
    struct req *other = subch->entry[e];
    if (other && other != coherent && other->key == coherent->key) {
      queue[tail] = other;
      depth[tail++] = 0;
    }
  }

  while (head < tail) {
    struct req *member = queue[head];
    int step = depth[head++];
    struct req *waits_on[2] = {NULL, NULL};

    // Line predecessor, unless the entry is a forwarded read outside the chain
    if (!member->forwarded) {
      for (struct req *older = member->line_prev; older; older = older->line_prev) {
        if (!lmf_backend_bound(older)) continue;
        if (!older->picked) waits_on[0] = older;
        break;
      }
    }

    // Non-modifiable order predecessor of the same port, ID and kind
    if (member->nonmod && member->source < LMF_PORTS) {
      for (int e = 0; e < LMF_ENTRIES; e++) {
        struct req *other = subch->entry[e];
        if (other && other->nonmod && other->source == member->source &&
            other->id == member->id && other->write == member->write &&
            other->seq < member->seq && (!waits_on[1] || other->seq > waits_on[1]->seq))
          waits_on[1] = other;
      }
    }
    for (int k = 0; k < 2; k++) {
      struct req *next = waits_on[k];
      int seen = 0;
      for (int i = 0; i < tail && !seen; i++) seen = queue[i] == next;
      if (!next || seen || tail >= LMF_ENTRIES) continue;
      queue[tail] = next;
      depth[tail++] = step + 1;
    }
  }

  for (int i = 0; i < tail; i++) {
    struct req *member = queue[i];
    uint64_t sure = lookup + (uint64_t)depth[i];
    if (!member->marked) {
      member->marked = 1;
      member->mark_first = lookup;
      member->mark_sure = sure;
      lmf_state.count.marks++;
    } else if (sure < member->mark_sure) {
      member->mark_sure = sure;
    }
    lmf_trace(lookup + 1, member->line_addr, "mark subch %d entry %d seq %llu, step %d",
              member->subch, member->entry, (unsigned long long)member->seq, depth[i]);
  }
}

// Check the merge and forward conditions of Ordering, Merging and Forwarding. A merge or
// forward that is refused here is an error at once. One that must happen is recorded on
// the target and judged at its pick, once it is known that the lookup still saw it. The
// select candidates are not visible, so a merge or forward is demanded only where the target
// was surely not a candidate in the lookup cycle.
static int check_merge_forward(int subch_index, struct req *req, struct req *tail,
                               uint64_t cycle) {
  const char *where = lmf_where_subch(subch_index);
  uint64_t lookup = cycle - 1;
  int errors = 0;

  // Refusals
  if (req->merged && req->target) {
    struct req *target = req->target;
    if (req->nonmod || target->nonmod)
      errors += lmf_fail(cycle, where,
                         "non-modifiable write merged into entry %d of line 0x%llx "
                         "(Interface specification, Ordering)",
                         target->entry, (unsigned long long)req->line_addr);
    if (target->pins > 0 || (target->unpin_cycle && target->unpin_cycle + LMF_UNPIN_LAG > lookup))
      errors += lmf_fail(cycle, where,
                         "write merged into entry %d of line 0x%llx while a forwarded read pinned "
                         "it (Ordering, Merging)",
                         target->entry, (unsigned long long)req->line_addr);
    if (lmf_surely_starved(target, lookup - LMF_URGENT_SLACK))
      errors += lmf_fail(cycle, where,
                         "write merged into starvation-urgent entry %d of line 0x%llx "
                         "(Ordering, Merging)",
                         target->entry, (unsigned long long)req->line_addr);
    if (surely_marked_at(target, lookup))
      errors += lmf_fail(cycle, where,
                         "write merged into entry %d of line 0x%llx, a %s (Ordering, Merging)",
                         target->entry, (unsigned long long)req->line_addr,
                         target->source == LMF_SOURCE_COH ? "coherent write"
                                                          : "write that a coherent request marked");
  }
  if (req->target && (req->merged || req->forwarded)) {
    const struct req *pending = merge_pending_at(req->target, req, lookup);
    if (pending)
      errors += lmf_fail(cycle, where,
                         "%s entry %d of line 0x%llx while the merge admitted in cycle %llu was "
                         "still being written (Ordering, Merging)",
                         req->merged ? "write merged into" : "read forwarded from",
                         req->target->entry, (unsigned long long)req->line_addr,
                         (unsigned long long)pending->admit_cycle);
  }
  if (req->forwarded && req->target) {
    struct req *target = req->target;
    if (req->nonmod)
      errors += lmf_fail(cycle, where,
                         "non-modifiable read of line 0x%llx forwarded from entry %d "
                         "(Ordering, Forwarding)",
                         (unsigned long long)req->line_addr, target->entry);
    if (lmf_surely_starved(target, lookup - LMF_URGENT_SLACK))
      errors += lmf_fail(cycle, where,
                         "read of line 0x%llx forwarded from starvation-urgent entry %d "
                         "(Ordering, Forwarding)",
                         (unsigned long long)req->line_addr, target->entry);
    if (surely_marked_at(target, lookup))
      errors += lmf_fail(cycle, where,
                         "read of line 0x%llx forwarded from entry %d, a %s (Ordering, "
                         "Forwarding)",
                         (unsigned long long)req->line_addr, target->entry,
                         target->source == LMF_SOURCE_COH ? "coherent write"
                                                          : "write that a coherent request marked");
  }

  // Merges and forwards the lookup had to make, never into a marked tail. A coherent read is
  // left out because its own lookup marks the tail.
  if (!tail || !tail->write || tail->picked || tail->nonmod) return errors;
  if (tail->source == LMF_SOURCE_COH || tail->marked) return errors;
  if (req->nonmod || req->merged || req->forwarded) return errors;
  if (!req->write && req->source == LMF_SOURCE_COH) return errors;
  if (!group_buffered_by(tail, NULL, lookup) || tail->bypasses >= lmf_state.starve_threshold)
    return errors;
  if (!lmf_surely_not_candidate(&lmf_state.subch[subch_index], tail, lookup)) return errors;
  if (req->write) {
    if (tail->pins > 0 || (tail->unpin_cycle && tail->unpin_cycle + LMF_UNPIN_LAG > lookup))
      return errors;
    if (!tail->merge_due_cycle) tail->merge_due_cycle = cycle;
    lmf_state.count.merges_due++;
  } else if (!lmf_state.build_min && lmf_group_mask(tail) == ~0ull) {
    if (!tail->forward_due_cycle) tail->forward_due_cycle = cycle;
    lmf_state.count.forwards_due++;
  }
  return errors;
}

int lmf_model_admit(int subch_index, int entry, int cls, int source, int64_t line, int write,
                    int merged, int forwarded, int target, int rob_tag, int id, int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct subch_state *subch = &lmf_state.subch[subch_index & 1];
  const char *where = lmf_where_subch(subch_index);
  struct fifo *fifo;
  struct req *req;
  int out_of_order;
  uint64_t line_addr = (uint64_t)line & 0x3ffffffffull;

  subch_index &= 1;
  entry &= LMF_ENTRIES - 1;
  target &= LMF_ENTRIES - 1;
  rob_tag &= LMF_ROB_TAGS - 1;
  id &= 0xff;
  lmf_state.count.admits++;

  if (subch->closed)
    errors += lmf_fail(cycle, where, "admission before the back end reported idle after reset");
  if (subch->admitted_ever && subch->last_admit_cycle == (uint64_t)cycle)
    errors += lmf_fail(cycle, where, "second admission in one cycle");
  subch->admitted_ever = 1;
  subch->last_admit_cycle = (uint64_t)cycle;

  // Match the port's next line request to this subchannel
  if (source == LMF_SOURCE_COH)
    fifo = &subch->pend_coh;
  else if (source >= 0 && source < LMF_PORTS)
    fifo = write ? &lmf_state.port[source].pend_write[subch_index]
                 : &lmf_state.port[source].pend_read[subch_index];
  else
    return errors + lmf_fail(cycle, where, "admission from source %d", source);
  req = take_request(fifo, line_addr, id, &out_of_order);
  if (req && source == LMF_SOURCE_COH) subch->pend_coh_count--;
  if (!req)
    return errors +
           lmf_fail(cycle, where,
                    "admission of line 0x%llx (source %d, write %d, ID 0x%x) matches no waiting "
                    "request; next expected line 0x%llx ID 0x%x",
                    (unsigned long long)line_addr, source, write, id,
                    fifo->head ? (unsigned long long)fifo->head->line_addr : 0ull,
                    fifo->head ? fifo->head->id : 0);
  if (out_of_order)
    errors += lmf_fail(cycle, where,
                       "source %d %s line 0x%llx ID 0x%x admitted ahead of line 0x%llx ID 0x%x",
                       source, write ? "write" : "read", (unsigned long long)line_addr, id,
                       (unsigned long long)fifo->head->line_addr, fifo->head->id);

  // Check the fields the model can predict
  if (cls != req->cls)
    errors +=
        lmf_fail(cycle, where, "line 0x%llx admitted in class %s, expected %s",
                 (unsigned long long)line_addr, lmf_class_name[cls & 3], lmf_class_name[req->cls]);
  if (merged && (!write || forwarded))
    errors += lmf_fail(cycle, where, "merged flag on a %s", write ? "forwarded write" : "read");
  if (forwarded && (write || lmf_state.build_min))
    errors +=
        lmf_fail(cycle, where, "forwarded flag on a %s", write ? "write" : "read in the min build");
  if (!write && (rob_tag >> 6) != subch_index)
    errors += lmf_fail(cycle, where, "read ROB tag %d is in the other subchannel's half", rob_tag);

  // Check that an AXI write line comes with all of its data
  if (req->write && req->source < LMF_PORTS) {
    if (!lmf_write_complete(req))
      errors += lmf_fail(cycle, where,
                         "port %d write line 0x%llx admitted with %d of its %d W beats "
                         "(Interface specification, Ordering)",
                         source, (unsigned long long)line_addr, req->beats_seen,
                         req->beats_expected);
    else if (req->complete_cycle + LMF_ADMIT_AFTER_W > (uint64_t)cycle)
      errors += lmf_fail(cycle, where,
                         "port %d write line 0x%llx admitted %llu cycles after its last W beat, "
                         "%d at the earliest (Microarchitecture, Cycle numbering)",
                         source, (unsigned long long)line_addr,
                         (unsigned long long)((uint64_t)cycle - req->complete_cycle),
                         LMF_ADMIT_AFTER_W);
  }

  // Record the admission
  req->admitted = 1;
  req->admit_cycle = (uint64_t)cycle;
  req->seq = ++subch->seq;
  req->merged = merged && write;
  req->forwarded = forwarded && !write;
  req->entry = req->merged ? -1 : entry;
  req->rob_tag = rob_tag;
  if (req->write) req->buffered_cycle = (uint64_t)cycle;
  if (req->merged || req->forwarded) {
    struct req *holder = subch->entry[target];
    if (!holder || !holder->write) {
      errors += lmf_fail(cycle, where, "%s target entry %d holds no write",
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
    lmf_state.count.merges++;
  } else {
    if (subch->entry[entry])
      errors += lmf_fail(cycle, where, "entry %d admitted while it still holds line 0x%llx", entry,
                         (unsigned long long)subch->entry[entry]->line_addr);
    subch->entry[entry] = req;
    subch->occupancy[req->cls]++;
    if (req->source < LMF_PORTS && !req->forwarded) subch->bank_axi[req->bank]++;
  }
  if (req->forwarded) lmf_state.count.forwards++;
  if (!req->write) {
    struct req *owner = subch->tag_owner[rob_tag];
    if (owner && !(owner->forwarded ? owner->picked : owner->returned))
      errors += lmf_fail(
          cycle, where, "ROB tag %d given to line 0x%llx while line 0x%llx still waits for data",
          rob_tag, (unsigned long long)line_addr, (unsigned long long)owner->line_addr);
    subch->tag_owner[rob_tag] = req;
    if (subch->stale_tag[rob_tag]) {
      subch->stale_tag[rob_tag] = 0;
      subch->stale_count--;
    }
  }
  line_append(req);
  errors += check_merge_forward(subch_index, req, newest_pending(req), (uint64_t)cycle);
  if (req->source == LMF_SOURCE_COH) mark_closure(subch, req, (uint64_t)cycle - 1);
  lmf_trace(cycle, line_addr,
            "admit subch %d seq %llu entry %d source %d ID 0x%x %s%s%s target %d tag %d",
            subch_index, (unsigned long long)req->seq, entry, source, id, write ? "write" : "read",
            req->merged ? " merged" : "", req->forwarded ? " forwarded" : "", target, rob_tag);

  // Check that a merge or forward targets the newest pending request of the line
  if (req->target && newest_pending(req) != req->target)
    errors += lmf_fail(
        cycle, where, "%s entry %d, which is not the newest pending request of line 0x%llx",
        req->merged ? "merged into" : "forwarded from", target, (unsigned long long)line_addr);

  if (subch->check_count < 4) {
    req->check_pending = 1;
    subch->checks[subch->check_count].req = req;
    subch->checks[subch->check_count].cycle = (uint64_t)cycle;
    subch->checks[subch->check_count].coh_need =
        (int)(subch->coh_granted - subch->coh_spent - subch->coh_returned) + subch->pend_coh_count;
    subch->check_count++;
  }
  return errors;
}

// ---------------------------------------------------------------------------
// Coherent port

int lmf_model_coh_req(int op, int tag, int64_t line, const uint32_t *data, const uint32_t *mask,
                      int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct coh *coh;
  struct req *req;
  tag &= 0xff;
  lmf_state.count.coh_reqs++;

  // Ignore the port in the min build
  if (lmf_state.build_min) return errors;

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
  lmf_map_line(&lmf_state.map, req->line_addr, &req->dram);
  req->subch = req->dram.subch;
  req->key = lmf_dram_key(&req->dram);
  req->bank = lmf_bank_index(&req->dram);
  if (req->write) {
    lmf_unpack_bytes(data, req->data);
    req->mask = op == LMF_COH_WRITE_FULL ? ~0ull : lmf_unpack_mask(mask);
    req->complete_cycle = (uint64_t)cycle;
  }

  if (lmf_state.coh_by_tag[tag])
    errors += lmf_fail(cycle, "coherent",
                       "tag %d sent while a request with that tag is outstanding", tag);
  lmf_state.coh_by_tag[tag] = coh;
  coh->all_next = lmf_state.cohs;
  if (lmf_state.cohs) lmf_state.cohs->all_prev = coh;
  lmf_state.cohs = coh;

  lmf_state.subch[req->subch].coh_spent++;
  if (req->dram.beyond) {
    req->released = 1;
  } else {
    fifo_push(&lmf_state.subch[req->subch].pend_coh, req);
    lmf_state.subch[req->subch].pend_coh_count++;
  }
  return errors;
}

int lmf_model_coh_rsp(int op, int tag, const uint32_t *data, int error, int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct coh *coh;
  struct req *req;
  uint8_t bytes[LMF_LINE_BYTES];
  int expected_op;
  int expected_error = 0;
  tag &= 0xff;
  lmf_state.count.coh_rsps++;

  coh = lmf_state.coh_by_tag[tag];
  if (!coh)
    return errors +
           lmf_fail(cycle, "coherent", "response with tag %d, which is not outstanding", tag);
  req = &coh->req;
  lmf_state.coh_by_tag[tag] = NULL;

  expected_op = req->write ? LMF_COH_WRITE_ACK : LMF_COH_READ_DATA;
  if (op != expected_op)
    errors += lmf_fail(cycle, "coherent", "tag %d answered with op %d, expected %d", tag, op,
                       expected_op);
  lmf_unpack_bytes(data, bytes);
  if (req->dram.beyond) {
    expected_error = 1;
    if (!req->write)
      for (int k = 0; k < LMF_LINE_BYTES; k++)
        if (bytes[k]) {
          errors +=
              lmf_fail(cycle, "coherent", "tag %d beyond capacity answered with nonzero data", tag);
          break;
        }
  } else if (!req->admitted) {
    errors += lmf_fail(cycle, "coherent", "tag %d (line 0x%llx) answered before its admission", tag,
                       (unsigned long long)req->line_addr);
  } else if (!req->write) {
    if (!(req->forwarded ? req->picked : req->returned)) {
      errors += lmf_fail(cycle, "coherent", "tag %d answered before its data came back", tag);
    } else {
      expected_error = req->return_error;
      if (!req->have_expect) errors += lmf_compute_expect(req, (uint64_t)cycle, "coherent");
      for (int k = 0; k < LMF_LINE_BYTES && !expected_error; k++) {
        if (bytes[k] != req->expect[k]) {
          errors += lmf_fail(cycle, "coherent",
                             "ReadData tag %d line 0x%llx byte %d: expected 0x%02x, "
                             "seen 0x%02x",
                             tag, (unsigned long long)req->line_addr, k, req->expect[k], bytes[k]);
          break;
        }
      }
    }
  }
  if (!!error != expected_error)
    errors += lmf_fail(cycle, "coherent", "tag %d error flag %d, expected %d", tag, !!error,
                       expected_error);
  errors += lmf_check_rsp_order(coh, (uint64_t)cycle);
  errors += lmf_check_release(coh, (uint64_t)cycle);
  if (op == LMF_COH_WRITE_ACK) lmf_note_ack_sent((uint64_t)cycle);

  req->finished = 1;
  coh->acked = 1;
  errors += lmf_coh_credit_free(coh, (uint64_t)cycle);
  if (req->released)
    coh_free(coh);
  else if (req->line)
    lmf_line_retire(req->line);
  return errors;
}

// ---------------------------------------------------------------------------
// End of test

static int report_outstanding(uint64_t cycle) {
  int errors = 0;
  uint64_t reads = 0, writes = 0, pending = 0, entries = 0, at_back_end = 0, coherent = 0;
  const struct burst *read_example = NULL, *write_example = NULL;
  const struct req *pending_example = NULL, *entry_example = NULL;

  for (const struct burst *burst = lmf_state.bursts; burst; burst = burst->all_next) {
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
      for (const struct req *req = lmf_state.port[p].pend_read[s].head; req;
           req = req->pend_next, pending++)
        if (!pending_example) pending_example = req;
      for (const struct req *req = lmf_state.port[p].pend_write[s].head; req;
           req = req->pend_next, pending++)
        if (!pending_example) pending_example = req;
    }
  }
  for (int s = 0; s < LMF_SUBCH; s++) {
    for (const struct req *req = lmf_state.subch[s].pend_coh.head; req; req = req->pend_next)
      pending++;
    for (int e = 0; e < LMF_ENTRIES; e++) {
      if (lmf_state.subch[s].entry[e]) {
        entries++;
        if (!entry_example) entry_example = lmf_state.subch[s].entry[e];
      }
    }
    for (int t = 0; t < LMF_ROB_TAGS; t++) {
      const struct req *owner = lmf_state.subch[s].tag_owner[t];
      if (owner && owner->dispatched && !owner->returned) at_back_end++;
    }
  }
  for (const struct coh *coh = lmf_state.cohs; coh; coh = coh->all_next)
    if (!coh->req.finished) coherent++;

  if (reads)
    errors += lmf_fail(cycle, "final",
                       "%llu read bursts not fully answered, first port %d ID 0x%x addr 0x%llx "
                       "(%d of %d beats)",
                       (unsigned long long)reads, read_example->port, read_example->id,
                       (unsigned long long)read_example->addr, read_example->beats_done,
                       read_example->beats);
  if (writes)
    errors += lmf_fail(cycle, "final",
                       "%llu write bursts without B, first port %d ID 0x%x addr 0x%llx "
                       "(%d of %d W beats)",
                       (unsigned long long)writes, write_example->port, write_example->id,
                       (unsigned long long)write_example->addr, write_example->beats_done,
                       write_example->beats);
  if (pending)
    errors += lmf_fail(cycle, "final", "%llu line requests never admitted%s%llx",
                       (unsigned long long)pending, pending_example ? ", first line 0x" : "",
                       pending_example ? (unsigned long long)pending_example->line_addr : 0ull);
  if (entries)
    errors += lmf_fail(cycle, "final",
                       "%llu admitted entries never picked, first line 0x%llx (subch %d entry %d)",
                       (unsigned long long)entries, (unsigned long long)entry_example->line_addr,
                       entry_example->subch, entry_example->entry);
  if (at_back_end)
    errors += lmf_fail(cycle, "final", "%llu reads sent to the back end never returned",
                       (unsigned long long)at_back_end);
  if (coherent)
    errors += lmf_fail(cycle, "final", "%llu coherent requests never answered",
                       (unsigned long long)coherent);
  return errors;
}

int lmf_model_final(int64_t cycle) {
  struct counts *count = &lmf_state.count;
  lmf_advance(cycle);
  end_cycle(lmf_state.now);
  report_outstanding((uint64_t)cycle);
  lmf_rh_final((uint64_t)cycle);

  if (!lmf_state.quiet)
    printf(
        "lmf_model: AR %llu AW %llu W %llu R %llu B %llu, admits %llu (merged %llu, forwarded "
        "%llu), "
        "picks %llu, commands %llu, returns %llu (stale %llu), coherent %llu/%llu, resets %llu, "
        "errors %d\n",
        (unsigned long long)count->ar, (unsigned long long)count->aw, (unsigned long long)count->w,
        (unsigned long long)count->r, (unsigned long long)count->b,
        (unsigned long long)count->admits, (unsigned long long)count->merges,
        (unsigned long long)count->forwards, (unsigned long long)count->picks,
        (unsigned long long)count->cmds, (unsigned long long)count->returns,
        (unsigned long long)count->stale_returns, (unsigned long long)count->coh_reqs,
        (unsigned long long)count->coh_rsps, (unsigned long long)count->resets, lmf_state.errors);
  if (!lmf_state.quiet)
    printf("lmf_model: judged %llu picks against the mode, %llu mode changes, %llu urgent picks, "
           "%llu grants, %llu WriteAcks; %llu merges and %llu forwards were due\n",
           (unsigned long long)count->mode_judged, (unsigned long long)count->mode_changes_judged,
           (unsigned long long)count->urgent_judged, (unsigned long long)count->grants_judged,
           (unsigned long long)count->acks_judged, (unsigned long long)count->merges_due,
           (unsigned long long)count->forwards_due);
  if (!lmf_state.quiet)
    printf("lmf_model: %llu entries marked by coherent requests, %llu AXI entries picked from the "
           "coherent tier, %llu AR taken under QUIESCE\n",
           (unsigned long long)count->marks, (unsigned long long)count->marked_picks,
           (unsigned long long)count->ar_quiesce);
  if (!lmf_state.quiet)
    printf("lmf_model: %llu picks of due sets judged against the due rule, %llu not judged, %llu "
           "held picks; %llu picks the rule would have held with REFRESH_AWARE clear\n",
           (unsigned long long)count->due_picks, (unsigned long long)count->due_unjudged,
           (unsigned long long)count->due_held, (unsigned long long)count->due_would_hold);
  if (!lmf_state.quiet && !lmf_state.build_min)
    printf("lmf_model: %llu coherent ReadData of returned lines timed against the release bound "
           "of %d cycles, longest %llu\n",
           (unsigned long long)count->releases_timed, LMF_COH_RELEASE_BOUND,
           (unsigned long long)count->release_worst);
  if (!lmf_state.quiet) lmf_rh_summary();
  return lmf_state.errors;
}
