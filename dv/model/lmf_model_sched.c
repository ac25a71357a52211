// Reference model picks and back end

#include <stdio.h>
#include <string.h>

#include "lmf_model_state.h"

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
static int row_open_sometime(const struct bank_state *bank, uint32_t row, uint64_t from,
                             uint64_t to) {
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
static uint64_t row_open_throughout(const struct bank_state *bank, uint32_t row, uint64_t from,
                                    uint64_t to) {
  const struct bank_event *newest;
  if (bank->events == 0) return 0;
  newest = &bank->history[(bank->events - 1) % LMF_BANK_HISTORY];
  if (newest->cycle > from || !newest->open || newest->row != row) return 0;
  (void)to;
  return newest->cycle ? newest->cycle : 1;
}

// ---------------------------------------------------------------------------
// Refresh levels of the bank sets

static int set_of(const struct req *req) { return req->dram.rank * 4 + req->dram.bank; }

static void level_change(struct level_track *track, int high, uint64_t cycle) {
  if (high == (track->changes & 1)) return;
  track->cycle[track->changes % LMF_LEVEL_HISTORY] = cycle;
  track->changes++;
}

// Find the level in the cycle and the cycle of the change that set it (0 before the first
// change). Return 0 when that change has left the history.
static int level_at(const struct level_track *track, uint64_t cycle, int *high, uint64_t *since) {
  int oldest = track->changes > LMF_LEVEL_HISTORY ? track->changes - LMF_LEVEL_HISTORY : 0;
  for (int i = track->changes - 1; i >= oldest; i--) {
    uint64_t at = track->cycle[i % LMF_LEVEL_HISTORY];
    if (at <= cycle) {
      *high = !(i & 1);
      *since = at;
      return 1;
    }
  }
  if (oldest > 0) return 0;
  *high = 0;
  *since = 0;
  return 1;
}

// Tell whether the level surely stayed high (or low) in every cycle of [from, to]
static int level_through(const struct level_track *track, int high, uint64_t from, uint64_t to) {
  int level;
  uint64_t since;
  if (!level_at(track, to, &level, &since)) return 0;
  return level == high && since <= from;
}

static int bank_ready_since(const struct subch_state *subch, const struct req *req, uint64_t from) {
  const struct bank_state *bank = &subch->bank[req->bank];
  int rank = req->dram.rank;
  uint64_t set_from = from > LMF_BANK_MARGIN ? from - LMF_BANK_MARGIN : 0;
  if (subch->refresh_high[rank]) return 0;
  if (!level_through(&subch->set_busy[set_of(req)], 0, set_from, lmf_state.now)) return 0;

  if (bank->events > 0) {
    const struct bank_event *newest = &bank->history[(bank->events - 1) % LMF_BANK_HISTORY];
    if (newest->cycle + (uint64_t)newest->busy + LMF_BANK_MARGIN > from) return 0;
  }
  if (subch->refresh_ever[rank] && subch->refresh_fall[rank] + LMF_BANK_MARGIN > from) return 0;
  if (bank->picked_ever && bank->last_pick + (uint64_t)lmf_state.bank_gap + LMF_BANK_MARGIN > from)
    return 0;
  return 1;
}

// ---------------------------------------------------------------------------
// Rules that move with the pick pipeline

// Every admitted line is written into the write buffer at the edge that ends its admit
// event's cycle. The select stage can pick the write in the next cycle, so its pick event
// comes two cycles after the admit event at the earliest.
uint64_t lmf_write_eligible_from(const struct req *req) {
  if (!req->admitted || !req->write) return 0;
  return req->buffered_cycle + LMF_WBUF_LAG;
}

// Tell whether a lookup in the cycle sees the line in the write buffer. A line admitted in the
// cycle before reads as incomplete, because the outputs apply the clear of alloc.
int lmf_line_written_by(const struct req *req, uint64_t cycle) {
  return req->admitted && req->write && req->buffered_cycle < cycle;
}

// A mark set at an edge reaches the tier of a pick event four cycles later, through qualify,
// tier and select. The closure marks an entry at its first lookup edge at the earliest and n
// edges later at the latest for an entry n steps away, so both readings are accepted between.
int lmf_marked_by(const struct req *req, uint64_t cycle, int surely) {
  if (!req->marked) return 0;
  return (surely ? req->mark_sure : req->mark_first) + LMF_MARK_TIER_LAG <= cycle;
}

// A lookup finds the entry usable as a merge or forward target only when the entry's select
// cycle comes after the lookup. In the select cycle itself the entry is still in the CAM but
// is a select candidate. Both arguments are event cycles, one after the select and one after
// the lookup.
int lmf_lookup_sees(uint64_t pick_cycle, uint64_t admit_cycle) { return pick_cycle > admit_cycle; }

// Tell whether the write was surely not a select candidate in the lookup cycle. An entry is
// a candidate from three cycles after it qualifies on its own allocation, on the release of
// its line predecessor (pick event plus two) or on a ready bank, so each of these that had
// not happened in time rules it out.
int lmf_surely_not_candidate(const struct subch_state *subch, const struct req *req,
                             uint64_t lookup) {
  const struct bank_state *bank = &subch->bank[req->bank];
  int rank = req->dram.rank;

  // Allocated too recently
  if (req->admit_cycle + 2 > lookup) return 1;

  // Line predecessor not yet released
  if (req->line_prev_pick + 2 >= lookup) return 1;
  for (const struct req *older = req->line_prev; older; older = older->line_prev)
    if (lmf_backend_bound(older) && (!older->picked || older->pick_cycle + 2 >= lookup)) return 1;

  // Bank busy by its newest event from before the qualify cycle until after the lookup
  if (bank->events > 0) {
    const struct bank_event *newest = &bank->history[(bank->events - 1) % LMF_BANK_HISTORY];
    if (newest->cycle + LMF_BANK_MARGIN <= lookup &&
        newest->cycle + (uint64_t)newest->busy >= lookup + 2)
      return 1;
  }

  // Rank or set in refresh from before the qualify cycle through the lookup
  if (subch->refresh_high[rank] && subch->refresh_rise[rank] + LMF_BANK_MARGIN <= lookup) return 1;
  return lookup >= LMF_BANK_MARGIN && level_through(&subch->set_busy[set_of(req)], 1,
                                                    lookup - LMF_BANK_MARGIN, lmf_state.now);
}

// Decide whether the entry was eligible for the whole window, as far as the model can tell,
// leaving out the mode. A pick to the entry's own bank proves that bank ready, so the caller
// can skip that part.
int lmf_surely_eligible(const struct subch_state *subch, const struct req *req, uint64_t from,
                        int bank_known_ready) {
  if (req->forwarded || req->nonmod || req->admit_cycle > from) return 0;
  if (req->line_prev_pick > from) return 0;
  for (const struct req *older = req->line_prev; older; older = older->line_prev)
    if (lmf_backend_bound(older) && (!older->picked || older->pick_cycle > from)) return 0;
  if (req->write) {
    uint64_t data_from = lmf_write_eligible_from(req);
    if (!data_from || data_from > from) return 0;

    // A merge target is masked until the merged line is written
    for (const struct req *merge = req->merges; merge; merge = merge->merge_next) {
      data_from = lmf_write_eligible_from(merge);
      if (!data_from || data_from > from) return 0;
    }
    if (req->pins > 0 || (req->unpin_cycle && req->unpin_cycle + LMF_UNPIN_LAG + 1 > from))
      return 0;
  }
  return bank_known_ready || bank_ready_since(subch, req, from);
}

// ---------------------------------------------------------------------------
// Urgency

int lmf_surely_starved(const struct req *req, uint64_t from) {
  return lmf_state.starve_threshold > 0 && req->bypasses >= lmf_state.starve_threshold &&
         req->urgent_cycle <= from;
}

// QoS regulators: urgency is seen between (LIMIT - 1) x (PRESCALE + 1) + 2 and
// LIMIT x (PRESCALE + 1) + 1 cycles after the admit event. Return the bound asked for, or 0
// when the timer is off.
static uint64_t qos_urgent_cycle(const struct req *req, int latest) {
  uint64_t limit = (uint64_t)lmf_state.qos_latency[req->cls];
  uint64_t tick = (uint64_t)lmf_state.qos_prescale + 1;
  if (lmf_state.build_min || limit == 0) return 0;
  return req->admit_cycle + (latest ? limit * tick + 1 : (limit - 1) * tick + 2);
}

// Scheduling, Urgency: starvation bypasses, the wait limit and the QoS latency timer
static int surely_urgent(const struct req *req, uint64_t from) {
  uint64_t qos = qos_urgent_cycle(req, 1);
  if (lmf_surely_starved(req, from)) return 1;
  if (qos && qos <= from) return 1;
  return req->wait_urgent_cycle && req->wait_urgent_cycle <= from;
}

static int urgency_possible(const struct req *req, uint64_t cycle) {
  uint64_t qos = qos_urgent_cycle(req, 0);
  if (req->bypasses_any >= lmf_state.starve_threshold) return 1;
  if (req->admit_cycle + (uint64_t)lmf_state.wait_limit <= cycle + LMF_URGENT_SLACK) return 1;
  return qos && qos <= cycle + LMF_URGENT_SLACK;
}

// Tell whether a due refresh surely held the entry in the cycle because the set was due from
// the entry's lookup on. A marked entry is not held but counts its wait in either mode too.
static int held_from_lookup(const struct subch_state *subch, const struct req *req,
                            uint64_t cycle) {
  if (!lmf_state.refresh_aware || req->forwarded || req->admit_cycle == 0) return 0;
  return cycle > req->admit_cycle &&
         level_through(&subch->set_due[set_of(req)], 1, req->admit_cycle - 1, cycle - 1);
}

// Count the cycles each entry surely waited while eligible. Only the entries that count
// whatever the mode are followed, because the mode between two picks is not known: coherent
// requests, and AXI entries in the cycles in which a due refresh surely held them.
void lmf_count_waits(uint64_t from, uint64_t to) {
  for (int s = 0; s < LMF_SUBCH; s++) {
    struct subch_state *subch = &lmf_state.subch[s];
    for (int e = 0; e < LMF_ENTRIES; e++) {
      struct req *req = subch->entry[e];
      if (!req || req->wait_urgent_cycle) continue;
      if (req->cls != LMF_CLASS_COH && !lmf_state.refresh_aware) continue;
      for (uint64_t t = from; t < to; t++) {
        if (t < LMF_PIPE_WINDOW || !lmf_surely_eligible(subch, req, t - LMF_PIPE_WINDOW, 0))
          continue;
        if (req->cls != LMF_CLASS_COH && !held_from_lookup(subch, req, t - LMF_PIPE_WINDOW))
          continue;
        req->wait_count++;
        if (req->wait_count >= (uint64_t)lmf_state.wait_limit) {
          req->wait_urgent_cycle = t;
          break;
        }
      }
    }
  }
}

// ---------------------------------------------------------------------------
// Picks

// Tell whether pick events showed this mode in every cycle of the window. An entry qualifies
// in the mode of a cycle before select, so only then is the mode of the window known.
static int mode_settled(const struct subch_state *subch, int mode, uint64_t cycle) {
  uint64_t from = cycle > LMF_PIPE_WINDOW ? cycle - LMF_PIPE_WINDOW : 0;
  if (!from || !subch->mode_seen || mode != subch->mode) return 0;
  return cycle == subch->mode_pick_cycle + 1 && subch->mode_run_start <= from;
}

// Tell whether another entry of the bank could be urgent, which masks the bank's row hits
static int bank_may_mask(const struct subch_state *subch, const struct req *req, uint64_t cycle) {
  for (int e = 0; e < LMF_ENTRIES; e++) {
    const struct req *other = subch->entry[e];
    if (other && other != req && !other->forwarded && other->bank == req->bank &&
        urgency_possible(other, cycle))
      return 1;
  }
  return 0;
}

// Tell whether the entry surely sat in the row-hit tier through the window: the bank's last
// event opened its row well before the window, clear of the entry's admission and of any
// refresh of its rank, which may close the row
static int surely_row_hit(const struct subch_state *subch, const struct req *req, uint64_t cycle) {
  const struct bank_state *bank = &subch->bank[req->bank];
  uint64_t event_cycle;
  if (cycle <= LMF_PIPE_WINDOW + 4) return 0;
  event_cycle = row_open_throughout(bank, req->dram.row, cycle - LMF_PIPE_WINDOW - 4, cycle);
  if (!event_cycle)
    return 0;
  if (req->admit_cycle + 4 > event_cycle && req->admit_cycle < event_cycle + LMF_PIPE_WINDOW)
    return 0;
  if (subch->refresh_ever[req->dram.rank] &&
      (subch->refresh_high[req->dram.rank] || subch->refresh_fall[req->dram.rank] >= event_cycle))
    return 0;
  return level_through(&subch->set_busy[set_of(req)], 0, event_cycle - 1, lmf_state.now);
}

// Tell whether the due rule surely left the entry alone in every qualify cycle from the cycle
// on. Urgent, coherent and marked entries are never held.
static int surely_not_held(const struct subch_state *subch, const struct req *req,
                           uint64_t from) {
  if (!lmf_state.refresh_aware || req->cls == LMF_CLASS_COH || req->forwarded) return 1;
  if (lmf_marked_by(req, from, 1) || surely_urgent(req, from)) return 1;
  return from > 0 && level_through(&subch->set_due[set_of(req)], 0, from - 1, lmf_state.now);
}

enum { DUE_CLEAR, DUE_FREE, DUE_HELD, DUE_UNKNOWN };

// Scheduling, Due refreshes: judge the due hold of the qualify cycle of a pick event, with the
// cycle in which the set's due level last rose before it
static int due_hold(const struct subch_state *subch, const struct req *req, int tier, int mode,
                    uint64_t cycle, uint64_t *rise, const char **reason) {
  uint64_t qualify = cycle - LMF_QUALIFY_LAG;
  int high;

  // Take the due level of the cycle before qualify
  if (cycle <= LMF_QUALIFY_LAG + 1) return DUE_UNKNOWN;
  if (!level_at(&subch->set_due[set_of(req)], qualify - 1, &high, rise)) return DUE_UNKNOWN;
  if (!high) return DUE_CLEAR;
  if (req->admit_cycle > qualify) return DUE_UNKNOWN;

  // Leave out the entries that must not wait, and those the urgency checks judge
  if (req->forwarded || req->cls == LMF_CLASS_COH) return DUE_FREE;
  if (tier == LMF_TIER_URGENT || tier == LMF_TIER_COH) return DUE_FREE;
  if (cycle > LMF_PIPE_WINDOW && surely_urgent(req, cycle - LMF_PIPE_WINDOW)) return DUE_FREE;
  if (lmf_marked_by(req, cycle, 0)) return DUE_UNKNOWN;

  // Hold entries admitted while due and row misses
  *reason = "admitted while due";
  if (*rise + 1 <= req->admit_cycle) return DUE_HELD;
  *reason = "not a row hit";
  if (qualify >= LMF_PIPE_WINDOW &&
      row_open_sometime(&subch->bank[req->bank], req->dram.row, qualify - LMF_PIPE_WINDOW,
                        qualify) == 0)
    return DUE_HELD;

  // Hold row hits of the other mode's kind, which the settled mode of the window shows
  if (!mode_settled(subch, mode, cycle)) return DUE_UNKNOWN;
  *reason = "a row hit outside the current mode";
  if (req->write != mode) return DUE_HELD;
  return surely_row_hit(subch, req, cycle) ? DUE_FREE : DUE_UNKNOWN;
}

static int check_due_hold(int subch_index, const struct req *req, int tier, int mode,
                          uint64_t cycle) {
  const struct subch_state *subch = &lmf_state.subch[subch_index];
  const char *reason = "";
  uint64_t rise = 0;
  int verdict = due_hold(subch, req, tier, mode, cycle, &rise, &reason);

  // Count what the rule would hold with the field clear
  if (!lmf_state.refresh_aware) {
    if (verdict == DUE_HELD) lmf_state.count.due_would_hold++;
    return 0;
  }
  if (verdict == DUE_CLEAR) return 0;
  lmf_state.count.due_picks++;
  if (verdict == DUE_UNKNOWN) lmf_state.count.due_unjudged++;
  if (verdict != DUE_HELD) return 0;
  lmf_state.count.due_held++;
  return lmf_fail(cycle, lmf_where_subch(subch_index),
                  "entry %d (set %d, admitted in cycle %llu) picked from the %s tier, but the "
                  "due refresh of its set held it in cycle %llu: due since cycle %llu, %s "
                  "(Interface specification, Scheduling)",
                  req->entry, set_of(req), (unsigned long long)req->admit_cycle,
                  lmf_tier_name[tier], (unsigned long long)(cycle - LMF_QUALIFY_LAG),
                  (unsigned long long)rise, reason);
}

static int check_tier(int subch_index, struct req *req, int tier, int mode, uint64_t cycle) {
  struct subch_state *subch = &lmf_state.subch[subch_index];
  const char *where = lmf_where_subch(subch_index);
  const struct bank_state *bank = &subch->bank[req->bank];
  uint64_t from = cycle > LMF_PIPE_WINDOW ? cycle - LMF_PIPE_WINDOW : 0;
  int possibly_marked = lmf_marked_by(req, cycle, 0);
  int surely_marked = lmf_marked_by(req, cycle, 1);
  int settled;
  int errors = 0;

  // Check the tiers the entry can belong to, a marked entry's among them
  if (req->cls != LMF_CLASS_COH && tier == LMF_TIER_COH) lmf_state.count.marked_picks++;
  if (req->forwarded) {
    if (tier == LMF_TIER_REST ||
        (tier == LMF_TIER_COH && req->cls != LMF_CLASS_COH && !possibly_marked))
      errors += lmf_fail(cycle, where, "forwarded read entry %d picked from the %s tier",
                         req->entry, lmf_tier_name[tier]);
    if (tier == LMF_TIER_HIT && surely_marked)
      errors += lmf_fail(cycle, where,
                         "forwarded read entry %d, marked in cycle %llu, picked from the row-hit "
                         "tier (Interface specification, Scheduling)",
                         req->entry, (unsigned long long)req->mark_sure);
    if (tier == LMF_TIER_URGENT && !urgency_possible(req, cycle))
      errors += lmf_fail(cycle, where,
                         "forwarded read entry %d picked from the urgent tier with no source of "
                         "urgency (Interface specification, Scheduling)",
                         req->entry);
    return errors;
  }
  if (req->cls == LMF_CLASS_COH && tier != LMF_TIER_URGENT && tier != LMF_TIER_COH)
    errors += lmf_fail(cycle, where, "coherent entry %d picked from the %s tier", req->entry,
                       lmf_tier_name[tier]);
  if (req->cls != LMF_CLASS_COH && tier == LMF_TIER_COH && !possibly_marked)
    errors += lmf_fail(cycle, where,
                       "class %s entry %d picked from the coherent tier without a coherent mark "
                       "(Interface specification, Scheduling)",
                       lmf_class_name[req->cls], req->entry);
  if (req->cls != LMF_CLASS_COH && surely_marked &&
      (tier == LMF_TIER_HIT || tier == LMF_TIER_REST))
    errors += lmf_fail(cycle, where,
                       "class %s entry %d, marked in cycle %llu, picked from the %s tier "
                       "(Interface specification, Scheduling)",
                       lmf_class_name[req->cls], req->entry, (unsigned long long)req->mark_sure,
                       lmf_tier_name[tier]);
  if (surely_urgent(req, from) && tier != LMF_TIER_URGENT)
    errors += lmf_fail(cycle, where,
                       "entry %d picked from the %s tier although urgent: %d bypasses "
                       "(threshold %d), %llu eligible cycles (wait_limit %d), admitted in cycle "
                       "%llu (Interface specification, Scheduling)",
                       req->entry, lmf_tier_name[tier], req->bypasses, lmf_state.starve_threshold,
                       (unsigned long long)req->wait_count, lmf_state.wait_limit,
                       (unsigned long long)req->admit_cycle);
  if (tier == LMF_TIER_URGENT) lmf_state.count.urgent_judged++;
  if (tier == LMF_TIER_URGENT && !urgency_possible(req, cycle))
    errors += lmf_fail(cycle, where,
                       "entry %d picked from the urgent tier with no source of urgency: %d "
                       "bypasses (threshold %d), admitted in cycle %llu (wait_limit %d), QoS limit "
                       "%d (Interface specification, Scheduling)",
                       req->entry, req->bypasses_any, lmf_state.starve_threshold,
                       (unsigned long long)req->admit_cycle, lmf_state.wait_limit,
                       lmf_state.build_min ? 0 : lmf_state.qos_latency[req->cls]);

  // Check row-hit claims against the events
  if (tier == LMF_TIER_HIT) {
    uint64_t early = cycle > LMF_PIPE_WINDOW + 2 ? cycle - LMF_PIPE_WINDOW - 2 : 0;
    if (row_open_sometime(bank, req->dram.row, early, cycle) == 0)
      errors += lmf_fail(cycle, where,
                         "entry %d (bank %d row 0x%x) picked as a row hit, but no event left "
                         "that row open since cycle %llu",
                         req->entry, req->bank, req->dram.row, (unsigned long long)early);
  }
  if (tier == LMF_TIER_REST && req->cls != LMF_CLASS_COH && cycle > LMF_PIPE_WINDOW + 4) {
    uint64_t event_cycle =
        row_open_throughout(bank, req->dram.row, cycle - LMF_PIPE_WINDOW - 4, cycle);
    if (event_cycle &&
        (req->admit_cycle + 4 <= event_cycle || req->admit_cycle >= event_cycle + LMF_PIPE_WINDOW))
      errors += lmf_fail(cycle, where,
                         "entry %d (bank %d row 0x%x) picked from the rest tier, but the "
                         "event of cycle %llu left its row open",
                         req->entry, req->bank, req->dram.row, (unsigned long long)event_cycle);
  }

  // Look for surely eligible entries of a higher tier, or older ones of this tier. An AXI
  // entry of the settled mode's own kind is allowed whatever else is pending.
  settled = mode_settled(subch, mode, cycle);
  for (int e = 0; e < LMF_ENTRIES; e++) {
    struct req *other = subch->entry[e];
    int other_tier;
    if (!other || other == req ||
        !lmf_surely_eligible(subch, other, from, other->bank == req->bank))
      continue;
    if (surely_urgent(other, from))
      other_tier = LMF_TIER_URGENT;
    else if (other->cls == LMF_CLASS_COH || lmf_marked_by(other, from, 1))
      other_tier = LMF_TIER_COH;
    else if (settled && other->write == mode && !bank_may_mask(subch, other, cycle) &&
             surely_not_held(subch, other, from))
      other_tier = surely_row_hit(subch, other, cycle) ? LMF_TIER_HIT : LMF_TIER_REST;
    else
      continue;
    if (other_tier < tier)
      errors += lmf_fail(cycle, where,
                         "entry %d picked from the %s tier while entry %d (%s tier) was "
                         "eligible since cycle %llu (Interface specification, Scheduling)",
                         req->entry, lmf_tier_name[tier], e, lmf_tier_name[other_tier],
                         (unsigned long long)from);
    else if (other_tier == tier && other->seq < req->seq)
      errors += lmf_fail(cycle, where,
                         "entry %d picked from the %s tier while older entry %d of that tier "
                         "was eligible since cycle %llu (Interface specification, Scheduling)",
                         req->entry, lmf_tier_name[tier], e, (unsigned long long)from);
  }
  return errors;
}

// ---------------------------------------------------------------------------
// Read and write modes

static struct req *surely_pending(const struct subch_state *subch, int write, uint64_t from,
                                  const struct req *skip, int *count) {
  struct req *found = NULL;
  if (count) *count = 0;
  for (int e = 0; e < LMF_ENTRIES; e++) {
    struct req *other = subch->entry[e];
    if (!other || other == skip || other->write != write || other->source == LMF_SOURCE_COH)
      continue;
    if (!lmf_surely_eligible(subch, other, from, 0) || !surely_not_held(subch, other, from))
      continue;
    if (!found) found = other;
    if (!count) break;
    (*count)++;
  }
  return found;
}

// Tell whether a write (or read) in the pool or picked since the cycle has waited the mode
// timeout by now
static int waited_mode_timeout(const struct subch_state *subch, int write, uint64_t since,
                               uint64_t cycle) {
  uint64_t limit = cycle + LMF_MODE_SLACK;
  for (int e = 0; e < LMF_ENTRIES; e++) {
    const struct req *other = subch->entry[e];
    if (other && other->write == write &&
        other->admit_cycle + (uint64_t)lmf_state.mode_timeout <= limit)
      return 1;
  }
  for (int i = 0; i < subch->recent_count && i < LMF_RECENT_PICKS; i++) {
    const struct recent_pick *pick = &subch->recent[i];
    if (pick->cycle >= since && pick->write == write &&
        pick->admit_cycle + (uint64_t)lmf_state.mode_timeout <= limit)
      return 1;
  }
  return 0;
}

static int pending_upper_bound(const struct subch_state *subch, uint64_t since) {
  int bound = 0;
  for (int c = 0; c < LMF_CLASSES; c++) bound += subch->occupancy[c];
  for (int i = 0; i < subch->recent_count && i < LMF_RECENT_PICKS; i++)
    if (subch->recent[i].cycle >= since) bound++;
  return bound;
}

// Scheduling, Modes: in read mode writes pass only while no read is pending, in write mode
// reads only while no write is pending. Urgent, coherent and forwarded picks pass in both.
static int check_mode_allows(int subch_index, const struct req *req, int tier, int mode,
                             uint64_t cycle) {
  struct subch_state *subch = &lmf_state.subch[subch_index];
  uint64_t from = cycle > LMF_PIPE_WINDOW ? cycle - LMF_PIPE_WINDOW : 0;
  const struct req *blocker;
  if (tier == LMF_TIER_URGENT || req->cls == LMF_CLASS_COH || req->forwarded || !from) return 0;
  if (lmf_marked_by(req, cycle, 0)) return 0;
  if (req->write == mode || !mode_settled(subch, mode, cycle)) return 0;
  lmf_state.count.mode_judged++;
  blocker = surely_pending(subch, !req->write, from, req, NULL);
  if (!blocker) return 0;
  return lmf_fail(cycle, lmf_where_subch(subch_index),
                  "%s entry %d picked in %s mode while %s entry %d could be picked since cycle "
                  "%llu (Interface specification, Scheduling)",
                  req->write ? "write" : "read", req->entry, mode ? "write" : "read",
                  blocker->write ? "write" : "read", blocker->entry, (unsigned long long)from);
}

// Scheduling, Modes: a change of mode between two close picks needs one of the start or end
// reasons. The check is made only where the model can rule every reason out.
static int check_mode_change(int subch_index, int mode, uint64_t cycle) {
  struct subch_state *subch = &lmf_state.subch[subch_index];
  uint64_t since;
  int bound;
  int pickable;
  const struct req *other;

  if (!subch->mode_seen || mode == subch->mode || cycle > subch->mode_pick_cycle + LMF_MODE_SLACK)
    return 0;
  since = subch->mode_pick_cycle > LMF_PIPE_WINDOW ? subch->mode_pick_cycle - LMF_PIPE_WINDOW : 0;
  if (!since) return 0;
  lmf_state.count.mode_changes_judged++;

  // Start of write mode
  if (mode) {
    bound = pending_upper_bound(subch, since);
    other = surely_pending(subch, 0, since, NULL, NULL);
    if (bound >= lmf_state.write_high || !other || waited_mode_timeout(subch, 1, since, cycle))
      return 0;
    return lmf_fail(cycle, lmf_where_subch(subch_index),
                    "write mode started with at most %d pending entries (write_high %d), read "
                    "entry %d pending and no write waiting %d cycles (Interface specification, "
                    "Scheduling)",
                    bound, lmf_state.write_high, other->entry, lmf_state.mode_timeout);
  }

  // End of write mode
  other = surely_pending(subch, 1, since, NULL, &pickable);
  if (!other || waited_mode_timeout(subch, 0, since, cycle)) return 0;
  if (subch->batch_writes >= lmf_state.min_batch && pickable <= lmf_state.write_low) return 0;
  return lmf_fail(cycle, lmf_where_subch(subch_index),
                  "write mode ended after %d write picks (min_batch %d) with %d writes pickable "
                  "(write_low %d), write entry %d among them and no read waiting %d cycles "
                  "(Interface specification, Scheduling)",
                  subch->batch_writes, lmf_state.min_batch, pickable, lmf_state.write_low,
                  other->entry, lmf_state.mode_timeout);
}

static void note_mode(struct subch_state *subch, const struct req *req, int mode, uint64_t cycle) {
  struct recent_pick *pick = &subch->recent[subch->recent_count % LMF_RECENT_PICKS];
  if (!mode)
    subch->batch_writes = 0;
  else if (req->write)
    subch->batch_writes++;
  if (!subch->mode_seen || mode != subch->mode || cycle != subch->mode_pick_cycle + 1)
    subch->mode_run_start = cycle;
  subch->mode = mode;
  subch->mode_seen = 1;
  subch->mode_pick_cycle = cycle;
  pick->cycle = cycle;
  pick->admit_cycle = req->admit_cycle;
  pick->write = req->write;
  subch->recent_count++;
}

// Judge the merge or forward that the target had to take when it is picked
static int check_due_merges(int subch_index, const struct req *req, uint64_t cycle) {
  int errors = 0;
  if (req->merge_due_cycle && lmf_lookup_sees(cycle, req->merge_due_cycle))
    errors += lmf_fail(cycle, lmf_where_subch(subch_index),
                       "a write to line 0x%llx admitted in cycle %llu took its own entry, but "
                       "complete write entry %d could take the merge (Ordering, Merging)",
                       (unsigned long long)req->line_addr,
                       (unsigned long long)req->merge_due_cycle, req->entry);
  if (req->forward_due_cycle && lmf_lookup_sees(cycle, req->forward_due_cycle))
    errors += lmf_fail(cycle, lmf_where_subch(subch_index),
                       "a read of line 0x%llx admitted in cycle %llu was not forwarded, but "
                       "complete full write entry %d could serve it (Ordering, Forwarding)",
                       (unsigned long long)req->line_addr,
                       (unsigned long long)req->forward_due_cycle, req->entry);
  return errors;
}

int lmf_model_pick(int subch_index, int entry, int tier, int forwarded, int mode, int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct subch_state *subch = &lmf_state.subch[subch_index & 1];
  const char *where = lmf_where_subch(subch_index);
  struct req *req;

  subch_index &= 1;
  entry &= LMF_ENTRIES - 1;
  tier &= 3;
  mode &= 1;
  lmf_state.count.picks++;

  if (subch->pick.valid) errors += lmf_fail(cycle, where, "second pick in one cycle");
  req = subch->entry[entry];
  if (!req)
    return errors + lmf_fail(cycle, where, "pick of entry %d, which holds no request", entry);
  if (!!forwarded != req->forwarded)
    errors += lmf_fail(cycle, where, "pick of entry %d: forwarded expected %d, seen %d", entry,
                       req->forwarded, !!forwarded);

  // Check the ordering rules
  if (!req->forwarded) {
    for (struct req *older = req->line_prev; older; older = older->line_prev) {
      if (lmf_backend_bound(older) && !older->picked) {
        errors += lmf_fail(cycle, where,
                           "entry %d (line 0x%llx) picked before older entry %d of its line", entry,
                           (unsigned long long)req->line_addr, older->entry);
        break;
      }
    }
  }
  if (req->write && req->pins > 0)
    errors += lmf_fail(cycle, where, "write entry %d picked while %d forwarded reads pin it", entry,
                       req->pins);
  if (req->write && req->unpin_cycle && req->unpin_cycle + LMF_UNPIN_LAG + 1 > (uint64_t)cycle)
    errors += lmf_fail(cycle, where,
                       "write entry %d picked one cycle after its last forwarded read "
                       "(Ordering, Forwarding)",
                       entry);
  for (const struct req *merge = req->merges; merge; merge = merge->merge_next)
    if (merge->admit_cycle + 2 > (uint64_t)cycle)
      errors += lmf_fail(cycle, where,
                         "write entry %d picked in the cycle after a merge into it was looked up "
                         "(Ordering, Merging)",
                         entry);
  if (req->write && !lmf_group_complete_by(req, (uint64_t)cycle))
    errors +=
        lmf_fail(cycle, where, "write entry %d (line 0x%llx) picked before its data was complete",
                 entry, (unsigned long long)req->line_addr);
  else if (req->write && lmf_write_eligible_from(req) > (uint64_t)cycle)
    errors += lmf_fail(cycle, where,
                       "write entry %d (line 0x%llx) picked %llu cycles after its admit event, "
                       "before its line was in the write buffer (Interface specification, "
                       "Scheduling)",
                       entry, (unsigned long long)req->line_addr,
                       (unsigned long long)((uint64_t)cycle - req->admit_cycle));
  if (req->nonmod && req->source < LMF_PORTS) {
    for (int e = 0; e < LMF_ENTRIES; e++) {
      struct req *other = subch->entry[e];
      if (other && other != req && other->nonmod && other->source == req->source &&
          other->id == req->id && other->write == req->write && other->seq < req->seq) {
        errors += lmf_fail(
            cycle, where, "non-modifiable entry %d picked before older entry %d of port %d ID 0x%x",
            entry, e, req->source, req->id);
        break;
      }
    }
  }

  // Check bank readiness where the events make it certain
  if (!req->forwarded) {
    struct bank_state *bank = &subch->bank[req->bank];
    int rank = req->dram.rank;
    if (bank->picked_ever && (uint64_t)cycle - bank->last_pick < (uint64_t)lmf_state.bank_gap)
      errors +=
          lmf_fail(cycle, where, "bank %d picked again %llu cycles after cycle %llu (bank_gap %d)",
                   req->bank, (unsigned long long)((uint64_t)cycle - bank->last_pick),
                   (unsigned long long)bank->last_pick, lmf_state.bank_gap);
    if (bank->events > 0) {
      const struct bank_event *newest = &bank->history[(bank->events - 1) % LMF_BANK_HISTORY];
      if (newest->cycle + 6 <= (uint64_t)cycle &&
          newest->cycle + (uint64_t)newest->busy >= (uint64_t)cycle + 2)
        errors +=
            lmf_fail(cycle, where,
                     "entry %d picked while bank %d is busy until cycle %llu (event of "
                     "cycle %llu)",
                     entry, req->bank, (unsigned long long)(newest->cycle + (uint64_t)newest->busy),
                     (unsigned long long)newest->cycle);
    }
    // Commands already in the pick pipeline reach the back end in the first four refresh cycles
    if (subch->refresh_high[rank] && subch->refresh_rise[rank] + 4 <= (uint64_t)cycle)
      errors += lmf_fail(cycle, where,
                         "entry %d picked while rank %d has been in refresh since cycle %llu",
                         entry, rank, (unsigned long long)subch->refresh_rise[rank]);

    // The set's level of the cycle before qualify keeps the bank from being ready
    if (cycle > LMF_QUALIFY_LAG) {
      int high;
      uint64_t rise;
      uint64_t qualify = (uint64_t)cycle - LMF_QUALIFY_LAG;
      if (level_at(&subch->set_busy[set_of(req)], qualify - 1, &high, &rise) && high)
        errors += lmf_fail(cycle, where,
                           "entry %d picked, but set %d was in same-bank refresh in cycle %llu, "
                           "since cycle %llu (Interface specification, Back-end interface)",
                           entry, set_of(req), (unsigned long long)(qualify - 1),
                           (unsigned long long)rise);
    }
  }
  errors += check_tier(subch_index, req, tier, mode, (uint64_t)cycle);
  errors += check_due_hold(subch_index, req, tier, mode, (uint64_t)cycle);
  errors += check_mode_allows(subch_index, req, tier, mode, (uint64_t)cycle);
  errors += check_mode_change(subch_index, mode, (uint64_t)cycle);
  errors += check_due_merges(subch_index, req, (uint64_t)cycle);
  note_mode(subch, req, mode, (uint64_t)cycle);

  lmf_trace(cycle, req->line_addr, "pick subch %d entry %d seq %llu tier %d", subch_index, entry,
            (unsigned long long)req->seq, tier);

  // Retire the entry
  req->picked = 1;
  req->pick_cycle = (uint64_t)cycle;
  subch->entry[entry] = NULL;
  subch->occupancy[req->cls]--;
  if (req->source < LMF_PORTS && !req->forwarded) subch->bank_axi[req->bank]--;

  // Count bypasses of older entries of the bank
  for (int e = 0; e < LMF_ENTRIES && !req->forwarded; e++) {
    struct req *other = subch->entry[e];
    if (other && other->bank == req->bank && other->seq < req->seq) {
      other->bypasses_any++;
      if (other->forwarded) continue;
      other->bypasses++;
      if (other->bypasses == lmf_state.starve_threshold) other->urgent_cycle = (uint64_t)cycle;
    }
  }

  if (req->forwarded) {
    if (req->target) {
      req->target->pins--;
      req->target->unpin_cycle = (uint64_t)cycle;
    }
    errors += lmf_compute_expect(req, (uint64_t)cycle, where);
    lmf_line_retire(req->line);
    return errors;
  }

  subch->bank[req->bank].picked_ever = 1;
  subch->bank[req->bank].last_pick = (uint64_t)cycle;

  subch->pick.valid = 1;
  subch->pick.cycle = (uint64_t)cycle;
  subch->pick.req = req;
  subch->pick.tier = tier;
  if (subch->cmd.valid) errors += lmf_pick_vs_cmd(subch_index, &subch->pick, &subch->cmd);
  return errors;
}

// ---------------------------------------------------------------------------
// Back-end commands and returns

int lmf_pick_vs_cmd(int subch_index, struct pick_record *pick, struct cmd_record *cmd) {
  struct subch_state *subch = &lmf_state.subch[subch_index];
  const char *where = lmf_where_subch(subch_index);
  struct req *req = pick->req;
  uint64_t cycle = cmd->cycle;
  int errors = 0;

  pick->valid = 0;
  cmd->valid = 0;

  if (cmd->write != req->write)
    return lmf_fail(cycle, where, "command write %d for entry %d, expected %d", cmd->write,
                    req->entry, req->write);
  if (cmd->rank != req->dram.rank || cmd->bank_group != req->dram.bank_group ||
      cmd->bank != req->dram.bank || (uint32_t)cmd->row != req->dram.row ||
      cmd->column != req->dram.column)
    errors +=
        lmf_fail(cycle, where,
                 "command for line 0x%llx: expected rank %d group %d bank %d row 0x%x col %d, seen "
                 "rank %d group %d bank %d row 0x%x col %d",
                 (unsigned long long)req->line_addr, req->dram.rank, req->dram.bank_group,
                 req->dram.bank, req->dram.row, req->dram.column, cmd->rank, cmd->bank_group,
                 cmd->bank, cmd->row, cmd->column);
  if (!req->write && cmd->tag != req->rob_tag)
    errors += lmf_fail(cycle, where, "read command for line 0x%llx: expected tag %d, seen %d",
                       (unsigned long long)req->line_addr, req->rob_tag, cmd->tag);
  if (cmd->urgent != (pick->tier == LMF_TIER_URGENT))
    errors += lmf_fail(cycle, where, "command urgent hint %d for a pick from the %s tier",
                       cmd->urgent, lmf_tier_name[pick->tier]);
  if (cmd->last_to_bank) {
    for (int e = 0; e < LMF_ENTRIES; e++) {
      struct req *other = subch->entry[e];
      if (other && !other->forwarded && other->bank == req->bank &&
          other->admit_cycle + LMF_PIPE_WINDOW <= cycle) {
        errors += lmf_fail(cycle, where,
                           "last_to_bank set on bank %d while entry %d (admitted in cycle %llu) "
                           "waits for it",
                           req->bank, e, (unsigned long long)other->admit_cycle);
        break;
      }
    }
  }

  // Check that commands to one line leave in admission order
  for (struct req *older = req->line_prev; older; older = older->line_prev) {
    if (lmf_backend_bound(older) && !older->dispatched) {
      errors += lmf_fail(cycle, where,
                         "command for line 0x%llx (entry %d) sent before the older entry %d "
                         "of the line",
                         (unsigned long long)req->line_addr, req->entry, older->entry);
      break;
    }
  }

  // Check the write data and mask of the entry and its merges
  if (req->write) {
    uint8_t expected[LMF_LINE_BYTES];
    uint64_t mask = lmf_group_mask(req);
    for (int k = 0; k < LMF_LINE_BYTES; k++) expected[k] = req->data[k];
    for (struct req *merge = req->merges; merge; merge = merge->merge_next)
      for (int k = 0; k < LMF_LINE_BYTES; k++)
        if ((merge->mask >> k) & 1) expected[k] = merge->data[k];
    if (cmd->mask != mask)
      errors += lmf_fail(cycle, where,
                         "write command for line 0x%llx: expected mask 0x%016llx, seen 0x%016llx",
                         (unsigned long long)req->line_addr, (unsigned long long)mask,
                         (unsigned long long)cmd->mask);
    for (int k = 0; k < LMF_LINE_BYTES; k++) {
      if (((mask & cmd->mask) >> k) & 1 && cmd->data[k] != expected[k]) {
        errors += lmf_fail(cycle, where,
                           "write command for line 0x%llx byte %d: expected 0x%02x, seen 0x%02x",
                           (unsigned long long)req->line_addr, k, expected[k], cmd->data[k]);
        break;
      }
    }
  }

  lmf_trace(cycle, req->line_addr, "command %s entry %d mask 0x%016llx byte 1 0x%02x",
            req->write ? "write" : "read", req->entry, (unsigned long long)cmd->mask, cmd->data[1]);
  req->dispatched = 1;
  if (req->source == LMF_SOURCE_COH) errors += lmf_coh_credit_free((struct coh *)req, cycle);
  for (struct req *merge = req->merges; merge; merge = merge->merge_next) merge->target_sent = 1;
  if (req->write) lmf_line_retire(req->line);
  return errors;
}

// A bank whose count was at RAAMMT in the cycle before qualify is held, so the command of a
// pick from that cycle must not need an activation. Only a row that no event left open in the
// window up to qualify is surely a row miss.
static int check_activation_hold(int subch_index, const struct cmd_record *cmd) {
  struct subch_state *subch = &lmf_state.subch[subch_index];
  int bank = ((cmd->rank & 1) << 5) | ((cmd->bank_group & 7) << 2) | (cmd->bank & 3);
  uint64_t qualify;
  int open;

  if (cmd->cycle <= LMF_QUALIFY_LAG + LMF_PIPE_WINDOW + LMF_HOLD_TO_QUALIFY) return 0;
  qualify = cmd->cycle - LMF_QUALIFY_LAG;
  if (!lmf_rh_held(subch_index, bank, qualify - LMF_HOLD_TO_QUALIFY)) return 0;
  lmf_state.count.rh_held_cmds++;
  open = row_open_sometime(&subch->bank[bank], (uint32_t)cmd->row, qualify - LMF_PIPE_WINDOW,
                           qualify);
  if (open != 0) {
    lmf_state.count.rh_hold_unjudged++;
    return 0;
  }
  return lmf_fail(cmd->cycle, lmf_where_subch(subch_index),
                  "%s command to bank %d row 0x%x needs an activation, but the bank's count "
                  "was at RAAMMT %d in cycle %llu, so the activation hold held it in qualify "
                  "cycle %llu (Interface specification, Row-hammer tracking)",
                  cmd->write ? "write" : "read", bank, cmd->row, lmf_state.rh_regs.raammt,
                  (unsigned long long)(qualify - 1), (unsigned long long)qualify);
}

int lmf_model_be_cmd(int subch_index, int write, int rank, int bank_group, int bank, int row,
                     int column, int tag, int last_to_bank, int urgent, const uint32_t *data,
                     const uint32_t *mask, int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct subch_state *subch = &lmf_state.subch[subch_index & 1];
  struct cmd_record *cmd = &subch->cmd;
  subch_index &= 1;
  lmf_state.count.cmds++;

  if (subch->closed)
    errors += lmf_fail(cycle, lmf_where_subch(subch_index),
                       "command before the back end reported idle after reset");
  else
    errors += lmf_spend_be_credit(subch_index, (uint64_t)cycle);
  if (cmd->valid)
    errors += lmf_fail(cycle, lmf_where_subch(subch_index), "second command in one cycle");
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
  lmf_unpack_bytes(data, cmd->data);
  cmd->mask = lmf_unpack_mask(mask);
  errors += check_activation_hold(subch_index, cmd);
  if (subch->pick.valid) errors += lmf_pick_vs_cmd(subch_index, &subch->pick, cmd);
  return errors;
}

int lmf_model_be_ret(int subch_index, int tag, const uint32_t *data, int error, int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct subch_state *subch = &lmf_state.subch[subch_index & 1];
  const char *where = lmf_where_subch(subch_index);
  struct req *owner;
  uint8_t bytes[LMF_LINE_BYTES];
  subch_index &= 1;
  tag &= LMF_ROB_TAGS - 1;
  lmf_state.count.returns++;

  // Drop returns the block ignores after a reset
  if (subch->closed) {
    lmf_state.count.stale_returns++;
    return errors;
  }
  owner = subch->tag_owner[tag];
  if (subch->stale_tag[tag] && (!owner || !owner->dispatched)) {
    subch->stale_tag[tag] = 0;
    subch->stale_count--;
    lmf_state.count.stale_returns++;
    return errors;
  }
  if (!owner || owner->forwarded || !owner->dispatched || owner->returned)
    return errors +
           lmf_fail(cycle, where, "return with tag %d, which has no read at the back end", tag);

  lmf_trace(cycle, owner->line_addr, "return tag %d error %d", tag, !!error);
  owner->returned = 1;
  owner->return_cycle = (uint64_t)cycle;
  owner->return_error = !!error;
  if (!error) {
    errors += lmf_compute_expect(owner, (uint64_t)cycle, where);
    lmf_unpack_bytes(data, bytes);
    for (int k = 0; k < LMF_LINE_BYTES; k++) {
      if (bytes[k] != owner->expect[k]) {
        errors +=
            lmf_fail(cycle, where,
                     "back-end return tag %d line 0x%llx byte %d: expected 0x%02x, "
                     "seen 0x%02x",
                     tag, (unsigned long long)owner->line_addr, k, owner->expect[k], bytes[k]);
        break;
      }
    }
  }
  if (owner->finished) lmf_line_retire(owner->line);
  return errors;
}

void lmf_model_be_evt(int subch_index, int rank, int bank_group, int bank, int row_open, int row,
                      int busy, int64_t cycle) {
  struct subch_state *subch = &lmf_state.subch[subch_index & 1];
  struct bank_state *state;
  struct bank_event *event;
  lmf_advance(cycle);
  state = &subch->bank[((rank & 1) << 5) | ((bank_group & 7) << 2) | (bank & 3)];
  event = &state->history[state->events % LMF_BANK_HISTORY];
  event->cycle = (uint64_t)cycle;
  event->open = !!row_open;
  event->row = (uint32_t)row & 0x3ffff;
  event->busy = busy;
  state->events++;
}

void lmf_model_refresh(int subch_index, int rank, int busy, int64_t cycle) {
  struct subch_state *subch = &lmf_state.subch[subch_index & 1];
  lmf_advance(cycle);
  rank &= 1;
  if (busy && !subch->refresh_high[rank]) subch->refresh_rise[rank] = (uint64_t)cycle;
  if (!busy && subch->refresh_high[rank]) subch->refresh_fall[rank] = (uint64_t)cycle;
  if (busy) subch->refresh_ever[rank] = 1;
  subch->refresh_high[rank] = !!busy;
}

void lmf_model_set_refresh(int subch_index, int set, int due, int busy, int64_t cycle) {
  struct subch_state *subch = &lmf_state.subch[subch_index & 1];
  lmf_advance(cycle);
  set &= LMF_SETS - 1;
  level_change(&subch->set_due[set], !!due, (uint64_t)cycle);
  level_change(&subch->set_busy[set], !!busy, (uint64_t)cycle);
}

void lmf_model_be_idle(int subch_index, int idle, int64_t cycle) {
  struct subch_state *subch = &lmf_state.subch[subch_index & 1];
  lmf_advance(cycle);
  lmf_state.idle_reported = 1;
  subch->idle_level = !!idle;
  if (idle && subch->closed) {
    subch->closed = 0;
    subch->be_credits = LMF_BE_CREDITS;
    subch->be_open_cycle = (uint64_t)cycle;
    memset(subch->stale_tag, 0, sizeof(subch->stale_tag));
    subch->stale_count = 0;
  }
}
