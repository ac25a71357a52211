// Reference model row-hammer tracking

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lmf_model_state.h"

enum { RH_REF_ALL_BANK, RH_REF_SAME_BANK, RH_REF_MANAGE };

// A report in cycle t is registered at the end of t: the counts of t + 2 include it, and a
// management report is judged against the request state of t + 1
#define RH_TRACKER_DELAY 4
#define RH_QUIET_CYCLES 6

static const struct rh_regs rh_regs_reset = {0, 0, 64, 192, 32, 4};

static const struct rh_regs *regs_at(uint64_t cycle) {
  return cycle > lmf_state.rh_write_cycle ? &lmf_state.rh_regs : &lmf_state.rh_regs_before;
}

static int bank_of_set(int set, int group) { return ((set >> 2) << 5) | (group << 2) | (set & 3); }

static int set_of_bank(int bank) { return ((bank >> 5) << 2) | (bank & 3); }

static const char *where_rh(int subch) {
  static char text[40];
  snprintf(text, sizeof(text), "subch %d row hammer", subch);
  return text;
}

// ---------------------------------------------------------------------------
// Counts and their history

static void raa_set(struct rh_bank *bank, int value, uint64_t from) {
  if (value == bank->raa && bank->raa_changes > 0) return;
  bank->raa = value;
  bank->raa_from[bank->raa_changes % LMF_RAA_HISTORY] = from;
  bank->raa_value[bank->raa_changes % LMF_RAA_HISTORY] = value;
  bank->raa_changes++;
}

// Return the count of the cycle, or -1 when the history no longer reaches it
static int raa_at(const struct rh_bank *bank, uint64_t cycle) {
  int oldest = bank->raa_changes > LMF_RAA_HISTORY ? bank->raa_changes - LMF_RAA_HISTORY : 0;
  for (int i = bank->raa_changes - 1; i >= oldest; i--)
    if (bank->raa_from[i % LMF_RAA_HISTORY] <= cycle) return bank->raa_value[i % LMF_RAA_HISTORY];
  return oldest > 0 ? -1 : 0;
}

// A bank is held in a cycle when its count of the cycle before was at RAAMMT with ENABLE set
int lmf_rh_held(int subch_index, int bank, uint64_t cycle) {
  const struct rh_regs *regs;
  int raa;
  if (cycle == 0) return 0;
  regs = regs_at(cycle - 1);
  if (!regs->enable) return 0;
  raa = raa_at(&lmf_state.rh[subch_index].bank[bank], cycle - 1);
  return raa >= regs->raammt;
}

// ---------------------------------------------------------------------------
// Exact activation counts per row

static uint64_t row_hash(int bank, uint32_t row, uint64_t buckets) {
  uint64_t key = ((uint64_t)bank << 18) | row;
  return (key * 0x9E3779B97F4A7C15ull) >> 40 & (buckets - 1);
}

static struct rh_row *row_find(struct rh_subch *rh, int bank, uint32_t row, int create) {
  struct rh_row *found;
  uint64_t bucket;

  if (!rh->rows) {
    rh->row_buckets = 1u << 12;
    rh->rows = calloc(rh->row_buckets, sizeof(*rh->rows));
  }
  bucket = row_hash(bank, row, rh->row_buckets);
  for (found = rh->rows[bucket]; found; found = found->hash_next)
    if (found->bank == bank && found->row == row) return found;
  if (!create) return NULL;

  // Grow the table before chains get long
  if (rh->row_count > rh->row_buckets * 2) {
    uint64_t old_buckets = rh->row_buckets;
    struct rh_row **old = rh->rows;
    rh->row_buckets *= 4;
    rh->rows = calloc(rh->row_buckets, sizeof(*rh->rows));
    for (uint64_t i = 0; i < old_buckets; i++) {
      while (old[i]) {
        struct rh_row *moved = old[i];
        uint64_t target = row_hash(moved->bank, moved->row, rh->row_buckets);
        old[i] = moved->hash_next;
        moved->hash_next = rh->rows[target];
        rh->rows[target] = moved;
      }
    }
    free(old);
    bucket = row_hash(bank, row, rh->row_buckets);
  }
  found = calloc(1, sizeof(*found));
  found->row = row;
  found->bank = bank;
  found->base = rh->bank[bank].subtracted;
  found->hash_next = rh->rows[bucket];
  rh->rows[bucket] = found;
  found->bank_next = rh->bank[bank].rows;
  rh->bank[bank].rows = found;
  rh->row_count++;
  return found;
}

static void rows_clear(struct rh_subch *rh) {
  for (uint64_t i = 0; rh->rows && i < rh->row_buckets; i++) {
    while (rh->rows[i]) {
      struct rh_row *row = rh->rows[i];
      rh->rows[i] = row->hash_next;
      free(row);
    }
  }
  free(rh->rows);
  rh->rows = NULL;
  rh->row_buckets = 0;
  rh->row_count = 0;
  for (int b = 0; b < LMF_BANKS; b++) {
    rh->bank[b].rows = NULL;
    rh->bank[b].subtracted = 0;
    rh->bank[b].outside_max = 0;
    rh->bank[b].outside_stale = 0;
  }
}

// Activations less the lowest counts subtracted since the row's count restarted
static int64_t row_excess(const struct rh_bank *bank, const struct rh_row *row) {
  return (int64_t)(row->count + row->base) - (int64_t)bank->subtracted;
}

// ---------------------------------------------------------------------------
// Aggressor tracker

static int word_lowest(const struct rh_bank *bank, int *index) {
  int lowest = LMF_TRACK_MAX + 1;
  *index = 0;
  for (int i = 0; i < LMF_TRACK_ENTRIES; i++) {
    int count = bank->entry[i].valid ? bank->entry[i].count : 0;
    if (count < lowest) {
      lowest = count;
      *index = i;
    }
  }
  return lowest;
}

static int word_highest(const struct rh_bank *bank) {
  int best = -1;
  for (int i = 0; i < LMF_TRACK_ENTRIES; i++)
    if (bank->entry[i].valid && (best < 0 || bank->entry[i].count > bank->entry[best].count))
      best = i;
  return best;
}

static void row_leaves(struct rh_subch *rh, int bank_index, uint32_t row) {
  struct rh_bank *bank = &rh->bank[bank_index];
  struct rh_row *record = row_find(rh, bank_index, row, 0);
  int64_t excess;
  if (!record) return;
  record->in_word = 0;
  record->left = 1;
  excess = (int64_t)(record->count + record->base);
  if (excess > (int64_t)bank->outside_max) bank->outside_max = (uint64_t)excess;
}

// A row that comes back may have held the largest excess outside the word
static void row_enters(struct rh_bank *bank, struct rh_row *record) {
  if (record->left && record->count - 1 + record->base >= bank->outside_max)
    bank->outside_stale = 1;
  record->in_word = 1;
}

// Subtract the lowest count from every valid entry and zero the named row's entry
static void tracker_adjust(struct rh_subch *rh, int bank_index) {
  struct rh_bank *bank = &rh->bank[bank_index];
  int index;
  int lowest = word_lowest(bank, &index);

  bank->adjust = 0;
  lmf_state.count.rh_adjusts++;
  bank->subtracted += (uint64_t)lowest;
  for (int i = 0; i < LMF_TRACK_ENTRIES; i++)
    if (bank->entry[i].valid) bank->entry[i].count -= lowest;
  if (!bank->adjust_named) return;
  for (int i = 0; i < LMF_TRACK_ENTRIES; i++) {
    if (bank->entry[i].valid && bank->entry[i].row == bank->adjust_row) {
      struct rh_row *record = row_find(rh, bank_index, bank->adjust_row, 1);
      bank->entry[i].count = 0;
      record->count = 0;
      record->base = bank->subtracted;
    }
  }
}

static void tracker_act(struct rh_subch *rh, int bank_index, uint32_t row) {
  struct rh_bank *bank = &rh->bank[bank_index];
  struct rh_row *record;
  int index;
  int lowest;

  if (bank->adjust) tracker_adjust(rh, bank_index);
  bank->written = 1;
  bank->dirty = 1;
  record = row_find(rh, bank_index, row, 1);
  record->count++;
  for (int i = 0; i < LMF_TRACK_ENTRIES; i++) {
    struct rh_entry *entry = &bank->entry[i];
    if (entry->valid && entry->row == row) {
      if (entry->count < LMF_TRACK_MAX) entry->count++;
      if (entry->count == LMF_TRACK_MAX) bank->saturated = 1;
      return;
    }
  }

  // Replace the lowest entry, invalid entries counting 0
  lowest = word_lowest(bank, &index);
  if (bank->entry[index].valid) row_leaves(rh, bank_index, bank->entry[index].row);
  bank->entry[index].valid = 1;
  bank->entry[index].row = row;
  bank->entry[index].count = lowest == LMF_TRACK_MAX ? LMF_TRACK_MAX : lowest + 1;
  if (bank->entry[index].count == LMF_TRACK_MAX) bank->saturated = 1;
  row_enters(bank, record);
}

static void queue_push(struct rh_subch *rh, const struct rh_update *update);

// Apply the updates that the tracker shows by the cycle, in report order
static void tracker_catch_up(struct rh_subch *rh, uint64_t cycle) {
  while (rh->queue_count > 0) {
    struct rh_update *update = &rh->queue[rh->queue_head];
    if (update->cycle + RH_TRACKER_DELAY > cycle) break;
    // A second adjustment before the bank's next activation would subtract nothing and name
    // nothing once the first has applied, so it is merged into the first
    if (update->adjust) {
      struct rh_bank *bank = &rh->bank[update->bank];
      if (!bank->adjust) {
        bank->adjust = 1;
        bank->adjust_named = update->named;
        bank->adjust_row = update->named_row;
      }
    } else {
      tracker_act(rh, update->bank, update->row);
    }
    rh->queue_head = (rh->queue_head + 1) % LMF_RH_QUEUE;
    rh->queue_count--;
  }
}

static void queue_push(struct rh_subch *rh, const struct rh_update *update) {
  if (rh->queue_count == LMF_RH_QUEUE) tracker_catch_up(rh, ~0ull);
  rh->queue[(rh->queue_head + rh->queue_count) % LMF_RH_QUEUE] = *update;
  rh->queue_count++;
}

// The bank names no row from the cycle after its management report is judged until its next
// activation reaches the tracker's flops
static int adjust_pending_at(const struct rh_bank *bank, uint64_t cycle) {
  int oldest = bank->pending_spans > LMF_RH_PENDING_SPANS
                   ? bank->pending_spans - LMF_RH_PENDING_SPANS
                   : 0;
  for (int i = oldest; i < bank->pending_spans; i++) {
    int k = i % LMF_RH_PENDING_SPANS;
    if (bank->pending_from[k] <= cycle && cycle < bank->pending_until[k]) return 1;
  }
  return 0;
}

static void pending_open(struct rh_bank *bank, uint64_t from) {
  int k = bank->pending_spans % LMF_RH_PENDING_SPANS;
  bank->pending_from[k] = from;
  bank->pending_until[k] = ~0ull;
  bank->pending_spans++;
}

static void pending_close(struct rh_bank *bank, uint64_t until) {
  int oldest = bank->pending_spans > LMF_RH_PENDING_SPANS
                   ? bank->pending_spans - LMF_RH_PENDING_SPANS
                   : 0;
  for (int i = oldest; i < bank->pending_spans; i++) {
    int k = i % LMF_RH_PENDING_SPANS;
    if (bank->pending_until[k] == ~0ull) bank->pending_until[k] = until;
  }
}

// Name the rows of a set as the offer register loads in the cycle
static void name_rows(struct rh_subch *rh, struct rh_offer *offer, uint64_t cycle) {
  const struct rh_regs *regs = regs_at(cycle);
  offer->row_valid = 0;
  for (int g = 0; g < 8; g++) {
    const struct rh_bank *bank = &rh->bank[bank_of_set(offer->set, g)];
    int index;
    int lowest = word_lowest(bank, &index);
    int highest = word_highest(bank);
    offer->row[g] = 0;
    if (!regs->name_enable || !bank->written || adjust_pending_at(bank, cycle) || highest < 0)
      continue;
    if (bank->entry[highest].count - lowest < regs->row_min) continue;
    offer->row_valid |= 1 << g;
    offer->row[g] = bank->entry[highest].row;
  }
}

// ---------------------------------------------------------------------------
// Tracker guarantee

// Every row's activations less the lowest counts subtracted since its count restarted stay
// at or below its estimate: its entry's count, or the bank's lowest count without an entry
static int check_bank_guarantee(int subch_index, int bank_index, uint64_t cycle) {
  struct rh_subch *rh = &lmf_state.rh[subch_index];
  struct rh_bank *bank = &rh->bank[bank_index];
  int index;
  int lowest = word_lowest(bank, &index);
  int errors = 0;

  bank->dirty = 0;
  if (bank->saturated) return 0;
  lmf_state.count.rh_guarantee_checks++;

  // Check the rows with an entry
  for (int i = 0; i < LMF_TRACK_ENTRIES; i++) {
    const struct rh_entry *entry = &bank->entry[i];
    const struct rh_row *record;
    if (!entry->valid) continue;
    record = row_find(rh, bank_index, entry->row, 0);
    lmf_state.count.rh_rows_checked++;
    if (record && row_excess(bank, record) > entry->count)
      errors += lmf_fail(cycle, where_rh(subch_index),
                         "bank %d row 0x%x: %llu activations less %llu subtracted exceed its "
                         "tracker count %d (Interface specification, Row-hammer tracking)",
                         bank_index, entry->row, (unsigned long long)record->count,
                         (unsigned long long)(bank->subtracted - record->base), entry->count);
  }

  // Check the rows without an entry through their largest excess
  if (bank->outside_stale) {
    bank->outside_max = 0;
    for (const struct rh_row *record = bank->rows; record; record = record->bank_next)
      if (!record->in_word && record->count + record->base > bank->outside_max)
        bank->outside_max = record->count + record->base;
    bank->outside_stale = 0;
  }
  if ((int64_t)bank->outside_max - (int64_t)bank->subtracted > lowest) {
    for (const struct rh_row *record = bank->rows; record; record = record->bank_next) {
      if (record->in_word) continue;
      lmf_state.count.rh_rows_checked++;
      if (row_excess(bank, record) > lowest) {
        errors += lmf_fail(cycle, where_rh(subch_index),
                           "bank %d row 0x%x without an entry: %llu activations less %llu "
                           "subtracted exceed the lowest count %d (Interface specification, "
                           "Row-hammer tracking)",
                           bank_index, record->row, (unsigned long long)record->count,
                           (unsigned long long)(bank->subtracted - record->base), lowest);
        break;
      }
    }
  }
  return errors;
}

static int check_guarantee(int subch_index, uint64_t cycle) {
  int errors = 0;
  for (int b = 0; b < LMF_BANKS; b++)
    if (lmf_state.rh[subch_index].bank[b].dirty) errors += check_bank_guarantee(subch_index, b, cycle);
  return errors;
}

// ---------------------------------------------------------------------------
// Cycle steps

// While ENABLE is clear every count stays at the largest count, which the edge that sets
// ENABLE then keeps, and the tracker keeps nothing
static void disabled_cycle(struct rh_subch *rh, uint64_t cycle) {
  int moved = 0;
  for (int b = 0; b < LMF_BANKS; b++) {
    struct rh_bank *bank = &rh->bank[b];
    if (bank->raa != LMF_RAA_MAX) moved = 1;
    raa_set(bank, LMF_RAA_MAX, cycle + 1);
    if (!bank->written && !bank->adjust && !bank->named && !bank->pending_spans) continue;
    bank->written = 0;
    memset(bank->entry, 0, sizeof(bank->entry));
    bank->adjust = 0;
    bank->named = 0;
    bank->pending_spans = 0;
    bank->saturated = 0;
    bank->dirty = 0;
  }
  if (rh->row_count) rows_clear(rh);
  rh->queue_count = 0;
  if (moved) rh->quiet_from = cycle + RH_QUIET_CYCLES;
}

static void err_pulse(uint64_t cycle) {
  lmf_state.rh_err_pulse[lmf_state.rh_err_pulses % 4] = cycle;
  lmf_state.rh_err_pulses++;
}

static int offers_equal(const struct rh_offer *a, const struct rh_offer *b) {
  if (a->valid != b->valid) return 0;
  if (!a->valid) return 1;
  if (a->set != b->set || a->row_valid != b->row_valid) return 0;
  for (int g = 0; g < 8; g++)
    if (((a->row_valid >> g) & 1) && a->row[g] != b->row[g]) return 0;
  return 1;
}

static int describe_offer(char *text, size_t size, const struct rh_offer *offer) {
  int used;
  if (!offer->valid) return snprintf(text, size, "no offer");
  used = snprintf(text, size, "set %d rows", offer->set);
  for (int g = 0; g < 8 && used < (int)size; g++) {
    if ((offer->row_valid >> g) & 1)
      used += snprintf(text + used, size - (size_t)used, " %d:0x%x", g, offer->row[g]);
    else
      used += snprintf(text + used, size - (size_t)used, " %d:-", g);
  }
  return used;
}

static const char *describe_states(const struct rh_subch *rh) {
  static char text[LMF_SETS + 1];
  for (int s = 0; s < LMF_SETS; s++) text[s] = "NPT"[rh->state[s]];
  text[LMF_SETS] = 0;
  return text;
}

// Compare the port with the offer register of the cycle, which ENABLE clear hides, and follow
// the port after a fault so that one fault is reported once
static int check_offer(int subch_index, uint64_t cycle, int enable) {
  struct rh_subch *rh = &lmf_state.rh[subch_index];
  struct rh_offer shown = rh->offer;
  char expected[160], seen[160];
  int errors = 0;

  shown.valid = rh->offer.valid && enable;
  if (shown.valid) lmf_state.count.rh_offers++;
  if (offers_equal(&shown, &rh->seen)) {
    rh->offer_flagged = 0;
    return 0;
  }
  if (!rh->offer_flagged) {
    describe_offer(expected, sizeof(expected), &shown);
    describe_offer(seen, sizeof(seen), &rh->seen);
    errors += lmf_fail(cycle, where_rh(subch_index),
                       "management offer: expected %s, seen %s; request states %s "
                       "(Interface specification, Row-hammer tracking)",
                       expected, seen, describe_states(rh));
  }
  rh->offer_flagged = 1;
  rh->offer = rh->seen;
  return errors;
}

// The tracker lets IDLE rise in a cycle with every request state NONE and, while ENABLE is
// set, no set that needs management, so IDLE stays low between a report and the set turning
// PENDING again
static int tracker_idle(const struct rh_subch *rh, const struct rh_regs *regs,
                        const int needs[LMF_SETS]) {
  for (int s = 0; s < LMF_SETS; s++)
    if (rh->state[s] != LMF_SET_NONE || (regs->enable && needs[s])) return 0;
  return 1;
}

static int step(int subch_index, uint64_t cycle) {
  struct rh_subch *rh = &lmf_state.rh[subch_index];
  const struct rh_regs *regs = regs_at(cycle);
  int needs[LMF_SETS] = {0};
  int accepted_set = -1;
  int taken_set = -1;
  int held_any = 0;
  int moved = 0;
  int errors = 0;

  // Judge the port's offer and note the take
  errors += check_offer(subch_index, cycle, regs->enable);
  if (rh->seen_valid && rh->seen_ready) {
    taken_set = rh->seen.set;
    lmf_state.count.rh_takes++;
    rh->taken++;
    if (rh->state[taken_set] != LMF_SET_PENDING)
      errors += lmf_fail(cycle, where_rh(subch_index),
                         "management request of set %d taken while its state is %s "
                         "(Interface specification, Row-hammer tracking)",
                         taken_set, rh->state[taken_set] == LMF_SET_TAKEN ? "taken" : "none");
  }

  // Find the banks held in the cycle and the sets that need management
  for (int b = 0; b < LMF_BANKS; b++) {
    if (lmf_rh_held(subch_index, b, cycle)) held_any = 1;
    if (rh->bank[b].raa >= regs->raaimt) needs[set_of_bank(b)] = 1;
  }
  if (held_any) rh->held++;
  if (held_any != rh->held_any) moved = 1;
  rh->held_any = held_any;
  rh->idle = tracker_idle(rh, regs, needs);

  // Judge the management report of the cycle before against this cycle's state
  if (rh->staged_ref_valid && rh->staged_ref_kind == RH_REF_MANAGE && !rh->staged_ref_counted) {
    lmf_state.count.rh_manage_off++;
  } else if (rh->staged_ref_valid && rh->staged_ref_kind == RH_REF_MANAGE) {
    int set = rh->staged_ref_set;
    lmf_state.count.rh_reports++;
    if (rh->state[set] == LMF_SET_TAKEN) {
      accepted_set = set;
      for (int g = 0; g < 8; g++) {
        int b = bank_of_set(set, g);
        struct rh_update update = {cycle - 1, 1, b, 0, rh->bank[b].named, rh->bank[b].named_row};
        queue_push(rh, &update);
        pending_open(&rh->bank[b], cycle + 1);
      }
    } else {
      lmf_state.count.rh_stray++;
      if (rh->staged_ref_open) err_pulse(cycle);
      if (!lmf_state.quiet && lmf_state.count.rh_stray <= LMF_PRINT_LIMIT)
        fprintf(stderr,
                "lmf_model: cycle %llu %s: management report of set %d without a request "
                "taken, %s\n",
                (unsigned long long)(cycle - 1), where_rh(subch_index), set,
                rh->staged_ref_open ? "ERR_STATUS.MANAGE expected" : "ignored before the open");
    }
  }

  // Pass the activation of the cycle before to the tracker, behind any adjustment
  if (rh->staged_act_valid && rh->staged_act_counted) {
    struct rh_update update = {cycle - 1, 0, rh->staged_act_bank, rh->staged_act_row, 0, 0};
    lmf_state.count.rh_acts++;
    queue_push(rh, &update);
    pending_close(&rh->bank[rh->staged_act_bank], cycle - 1 + RH_TRACKER_DELAY);
  }

  // Load the offer register from this cycle's state
  tracker_catch_up(rh, cycle);
  if (taken_set >= 0) rh->last_taken = taken_set;
  if (!rh->offer.valid || taken_set >= 0) {
    rh->offer.valid = 0;
    for (int k = 1; k <= LMF_SETS; k++) {
      int set = (rh->last_taken + k) % LMF_SETS;
      if (rh->state[set] != LMF_SET_PENDING || set == taken_set) continue;
      rh->offer.valid = 1;
      rh->offer.set = set;
      name_rows(rh, &rh->offer, cycle);
      break;
    }
  }

  // Move the request states
  for (int s = 0; s < LMF_SETS; s++) {
    int before = rh->state[s];
    if (s == accepted_set)
      rh->state[s] = LMF_SET_NONE;
    else if (s == taken_set && rh->state[s] == LMF_SET_PENDING)
      rh->state[s] = LMF_SET_TAKEN;
    else if (rh->state[s] == LMF_SET_NONE && regs->enable && needs[s])
      rh->state[s] = LMF_SET_PENDING;
    if (!regs->enable) rh->state[s] = LMF_SET_NONE;
    if (rh->state[s] != before) moved = 1;
  }

  // Empty the offer register at the end of every cycle with ENABLE clear
  if (rh->offer.valid && !regs->enable) {
    rh->offer.valid = 0;
    moved = 1;
  }
  if (taken_set >= 0) {
    for (int g = 0; g < 8; g++) {
      struct rh_bank *bank = &rh->bank[bank_of_set(taken_set, g)];
      bank->named = (rh->seen.row_valid >> g) & 1;
      bank->named_row = rh->seen.row[g];
      if (bank->named) lmf_state.count.rh_named++;
    }
  }

  // Count the reports of the cycle before that came with ENABLE set
  if (!regs->enable) {
    disabled_cycle(rh, cycle);
  } else {
    for (int b = 0; b < LMF_BANKS; b++) {
      struct rh_bank *bank = &rh->bank[b];
      int change = 0;
      if (rh->staged_act_valid && rh->staged_act_counted && rh->staged_act_bank == b) change++;
      if (rh->staged_ref_valid && rh->staged_ref_counted) {
        if (rh->staged_ref_kind == RH_REF_ALL_BANK && (b >> 5) == rh->staged_ref_rank)
          change -= regs->ref_dec;
        if (rh->staged_ref_kind == RH_REF_SAME_BANK && set_of_bank(b) == rh->staged_ref_set)
          change -= regs->ref_dec;
        if (rh->staged_ref_kind == RH_REF_MANAGE && set_of_bank(b) == accepted_set)
          change -= regs->raaimt;
      }
      if (change) {
        moved = 1;
        int value = bank->raa + change;
        raa_set(bank, value < 0 ? 0 : value > LMF_RAA_MAX ? LMF_RAA_MAX : value, cycle + 1);
      }
    }
  }

  // Register the reports of this cycle
  rh->staged_act_valid = rh->act_valid;
  rh->staged_act_counted = regs->enable;
  rh->staged_ref_counted = regs->enable;
  rh->staged_ref_open = rh->ref_open;
  rh->staged_act_bank = rh->act_bank;
  rh->staged_act_row = rh->act_row;
  rh->staged_ref_valid = rh->ref_valid;
  rh->staged_ref_kind = rh->ref_kind;
  rh->staged_ref_set = rh->ref_set;
  rh->staged_ref_rank = rh->ref_rank;
  if (moved || rh->act_valid || rh->ref_valid || rh->seen_valid || rh->offer.valid ||
      rh->staged_act_valid || rh->staged_ref_valid || rh->queue_count > 0)
    rh->quiet_from = cycle + RH_QUIET_CYCLES;
  rh->act_valid = 0;
  rh->ref_valid = 0;
  rh->seen_valid = 0;
  rh->seen_ready = 0;
  memset(&rh->seen, 0, sizeof(rh->seen));

  rh->taken_by[cycle % LMF_RH_COUNT_RING] = rh->taken;
  rh->held_by[cycle % LMF_RH_COUNT_RING] = rh->held;
  rh->idle_by[cycle % LMF_RH_COUNT_RING] = rh->idle;
  if (accepted_set >= 0 || taken_set >= 0) errors += check_guarantee(subch_index, cycle);
  return errors;
}

// Step every cycle from the one the model stands in up to the new one. Once nothing has moved
// for a few cycles, only the hold counter advances.
int lmf_rh_advance(uint64_t from, uint64_t to) {
  int errors = 0;
  for (int s = 0; s < LMF_SUBCH; s++) {
    struct rh_subch *rh = &lmf_state.rh[s];
    for (uint64_t c = from; c < to; c++) {
      if (c < rh->quiet_from || c <= lmf_state.rh_write_cycle + 2 || rh->act_valid ||
          rh->ref_valid || rh->seen_valid) {
        errors += step(s, c);
        continue;
      }
      if (rh->held_any) rh->held++;
      rh->taken_by[c % LMF_RH_COUNT_RING] = rh->taken;
      rh->held_by[c % LMF_RH_COUNT_RING] = rh->held;
      rh->idle_by[c % LMF_RH_COUNT_RING] = rh->idle;
    }
  }
  return errors;
}

// ---------------------------------------------------------------------------
// Session

void lmf_rh_init(void) {
  for (int s = 0; s < LMF_SUBCH; s++) rows_clear(&lmf_state.rh[s]);
  memset(lmf_state.rh, 0, sizeof(lmf_state.rh));
  lmf_state.rh_regs = rh_regs_reset;
  lmf_state.rh_regs_before = rh_regs_reset;
  lmf_state.rh_write_cycle = 0;
  lmf_state.rh_err_pulses = 0;
  lmf_state.rh_err_clear = 0;
  for (int s = 0; s < LMF_SUBCH; s++) {
    lmf_state.rh[s].last_taken = LMF_SETS - 1;
    lmf_state.rh[s].idle = 1;
  }
}

// A reset of the block clears ENABLE, the request states, the counters and the error bit
void lmf_rh_reset(uint64_t cycle) {
  lmf_rh_init();
  lmf_state.rh_write_cycle = cycle;
  lmf_state.rh_err_clear = cycle + 1;
}

void lmf_model_set_rh(int enable, int name_enable, int raaimt, int raammt, int ref_dec,
                      int row_min, int64_t cycle) {
  lmf_advance(cycle);
  if ((uint64_t)cycle > lmf_state.rh_write_cycle) lmf_state.rh_regs_before = lmf_state.rh_regs;
  lmf_state.rh_regs.enable = !!enable;
  lmf_state.rh_regs.name_enable = !!name_enable;
  lmf_state.rh_regs.raaimt = raaimt & LMF_RAA_MAX;
  lmf_state.rh_regs.raammt = raammt & LMF_RAA_MAX;
  lmf_state.rh_regs.ref_dec = ref_dec & LMF_RAA_MAX;
  lmf_state.rh_regs.row_min = row_min & LMF_TRACK_MAX;
  lmf_state.rh_write_cycle = (uint64_t)cycle;
}

// ---------------------------------------------------------------------------
// Ports

// A subchannel is open in a cycle once the block has seen be_idle high for it in an earlier
// cycle after reset
static int subch_open(int subch_index, uint64_t cycle) {
  const struct subch_state *subch = &lmf_state.subch[subch_index];
  return !subch->closed && subch->be_open_cycle < cycle;
}

int lmf_model_rh_act(int subch_index, int rank, int bank_group, int bank, int row,
                     int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct rh_subch *rh = &lmf_state.rh[subch_index & 1];
  subch_index &= 1;
  if (!subch_open(subch_index, (uint64_t)cycle)) return errors;
  if (rh->act_valid)
    errors += lmf_fail(cycle, where_rh(subch_index), "second activation report in one cycle");
  rh->act_valid = 1;
  rh->act_bank = ((rank & 1) << 5) | ((bank_group & 7) << 2) | (bank & 3);
  rh->act_row = (uint32_t)row & 0x3ffff;
  return errors;
}

int lmf_model_rh_ref(int subch_index, int kind, int rank, int bank, int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct rh_subch *rh = &lmf_state.rh[subch_index & 1];
  subch_index &= 1;
  if (rh->ref_valid)
    errors += lmf_fail(cycle, where_rh(subch_index), "second refresh report in one cycle");
  if (!subch_open(subch_index, (uint64_t)cycle)) {
    lmf_state.count.rh_ignored++;
    return errors;
  }
  rh->ref_valid = 1;
  rh->ref_open = 1;
  rh->ref_kind = kind & 3;
  rh->ref_rank = rank & 1;
  rh->ref_set = ((rank & 1) << 2) | (bank & 3);
  return errors;
}

// Called in the cycles manage_valid is high only, so a cycle without a call had no offer
int lmf_model_rh_manage(int subch_index, int rank, int bank, int row_valid, const uint32_t *rows,
                        int ready, int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct rh_subch *rh = &lmf_state.rh[subch_index & 1];
  subch_index &= 1;

  // Check that an offer not taken stays as it was
  if (rh->seen_valid)
    errors += lmf_fail(cycle, where_rh(subch_index), "second management offer in one cycle");
  rh->seen_valid = 1;
  rh->seen_ready = !!ready;
  rh->seen.valid = 1;
  rh->seen.set = ((rank & 1) << 2) | (bank & 3);
  rh->seen.row_valid = row_valid & 0xff;
  for (int g = 0; g < 8; g++) {
    int bit = 18 * g;
    uint64_t pair = rows[bit / 32] | (bit / 32 + 1 < 5 ? (uint64_t)rows[bit / 32 + 1] << 32 : 0);
    rh->seen.row[g] = (uint32_t)(pair >> (bit % 32)) & 0x3ffff;
  }
  return errors;
}

// Return a counter's 16 bits as the ring kept them at the end of a cycle
static uint64_t counter_at(const uint64_t *ring, uint64_t cycle) {
  return ring[cycle % LMF_RH_COUNT_RING] & 0xffff;
}

// A read in cycle r sees the takes up to r - 2, and the held cycles up to r. The hold of the
// specification in cycle c is the bank hold kept here for c - 1, so the ring entry of r - 1
// holds it.
static uint32_t counter_word(int offset, uint64_t cycle) {
  const struct rh_subch *rh = lmf_state.rh;
  if (offset == 0x1CC)
    return cycle < 2 ? 0
                     : (uint32_t)(counter_at(rh[0].taken_by, cycle - 2) |
                                  counter_at(rh[1].taken_by, cycle - 2) << 16);
  return cycle < 1 ? 0
                   : (uint32_t)(counter_at(rh[0].held_by, cycle - 1) |
                                counter_at(rh[1].held_by, cycle - 1) << 16);
}

// A report of cycle t is judged in t + 1 and sets the bit at the edge that ends t + 2, so a
// read sees it from t + 3. The bit reads set when such an edge comes after the last clear and
// before the read.
static int err_bit_at(uint64_t cycle) {
  int oldest = lmf_state.rh_err_pulses > 4 ? lmf_state.rh_err_pulses - 4 : 0;
  for (int i = lmf_state.rh_err_pulses - 1; i >= oldest; i--) {
    uint64_t edge = lmf_state.rh_err_pulse[i % 4] + 1;
    if (edge < cycle && edge >= lmf_state.rh_err_clear) return 1;
  }
  return 0;
}

// Return the value that a read sampled in the cycle sees
int lmf_model_rh_expect(int offset, int64_t cycle) {
  lmf_advance(cycle);
  if (offset == 0x1CC || offset == 0x1D0) return (int)counter_word(offset, (uint64_t)cycle);
  if (offset == 0x020) return err_bit_at((uint64_t)cycle);
  return -1;
}

int lmf_model_rh_read(int offset, int value, int64_t cycle) {
  int errors = lmf_advance(cycle);
  uint32_t expected, seen = (uint32_t)value;

  if (offset == 0x020) {
    expected = (uint32_t)err_bit_at((uint64_t)cycle);
    seen = (seen >> 8) & 1;
    if (seen == expected) return errors;
    return errors + lmf_fail(cycle, "registers",
                             "ERR_STATUS read %u in bit MANAGE, expected %u (Interface "
                             "specification, Activation tracking, Management requests)",
                             seen, expected);
  }
  if (offset != 0x1CC && offset != 0x1D0) return errors;
  expected = counter_word(offset, (uint64_t)cycle);
  if (seen == expected) return errors;
  return errors + lmf_fail(cycle, "registers",
                           "%s read 0x%x, expected 0x%x (Register map, Activation tracking)",
                           offset == 0x1CC ? "RH_REQUESTS" : "RH_HOLD", seen, expected);
}

void lmf_model_rh_err_clear(int64_t cycle) {
  lmf_advance(cycle);
  lmf_state.rh_err_clear = (uint64_t)cycle;
}

int lmf_model_rh_offer(int subch, int64_t cycle, int *set, int *row_valid, uint32_t rows[8]) {
  const struct rh_offer *offer = &lmf_state.rh[subch & 1].offer;
  lmf_advance(cycle);
  *set = offer->set;
  *row_valid = offer->row_valid;
  for (int g = 0; g < 8; g++) rows[g] = offer->row[g];
  return offer->valid && regs_at((uint64_t)cycle)->enable;
}

int lmf_model_rh_entry(int subch, int bank, int index, uint32_t *row, int *count) {
  struct rh_subch *rh = &lmf_state.rh[subch & 1];
  const struct rh_entry *entry = &rh->bank[bank & 63].entry[index % LMF_TRACK_ENTRIES];
  tracker_catch_up(rh, lmf_state.now);
  *row = entry->row;
  *count = entry->count;
  return entry->valid;
}

// Tell whether the tracker terms of both subchannels let STATUS.IDLE be high in the cycle
int lmf_model_rh_idle(int64_t cycle) {
  int idle = 1;
  lmf_advance(cycle);
  if ((uint64_t)cycle + LMF_RH_COUNT_RING <= lmf_state.now) return -1;
  for (int s = 0; s < LMF_SUBCH; s++) {
    const struct rh_subch *rh = &lmf_state.rh[s];
    if ((uint64_t)cycle < lmf_state.now) {
      idle &= rh->idle_by[cycle % LMF_RH_COUNT_RING];
    } else {
      const struct rh_regs *regs = regs_at((uint64_t)cycle);
      int needs[LMF_SETS] = {0};
      for (int b = 0; b < LMF_BANKS; b++)
        if (rh->bank[b].raa >= regs->raaimt) needs[set_of_bank(b)] = 1;
      idle &= tracker_idle(rh, regs, needs);
    }
  }
  return idle;
}

int lmf_model_rh_raa(int subch, int bank) { return lmf_state.rh[subch & 1].bank[bank & 63].raa; }

int lmf_model_rh_pending(int subch, int set) { return lmf_state.rh[subch & 1].state[set & 7]; }

// ---------------------------------------------------------------------------
// End of test

int lmf_rh_final(uint64_t cycle) {
  int errors = 0;
  for (int s = 0; s < LMF_SUBCH; s++) {
    struct rh_subch *rh = &lmf_state.rh[s];
    tracker_catch_up(rh, ~0ull);
    for (int b = 0; b < LMF_BANKS; b++) rh->bank[b].dirty = rh->bank[b].written;
    errors += check_guarantee(s, cycle);
  }
  return errors;
}

void lmf_rh_summary(void) {
  const struct counts *count = &lmf_state.count;
  printf("lmf_model: row hammer: %llu activations, %llu management reports (%llu without a "
         "request, %llu with ENABLE clear), %llu refresh reports before the open, %llu offer "
         "cycles, %llu takes, %llu rows named, %llu adjustments; %llu "
         "commands to held banks, %llu of them possibly row hits and not judged; %llu bank checks of the guarantee "
         "over %llu rows\n",
         (unsigned long long)count->rh_acts, (unsigned long long)count->rh_reports,
         (unsigned long long)count->rh_stray, (unsigned long long)count->rh_manage_off,
         (unsigned long long)count->rh_ignored,
         (unsigned long long)count->rh_offers,
         (unsigned long long)count->rh_takes, (unsigned long long)count->rh_named,
         (unsigned long long)count->rh_adjusts, (unsigned long long)count->rh_held_cmds,
         (unsigned long long)count->rh_hold_unjudged,
         (unsigned long long)count->rh_guarantee_checks,
         (unsigned long long)count->rh_rows_checked);
}
