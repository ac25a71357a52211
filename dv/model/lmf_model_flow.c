// Reference model credits and coherent responses

#include <stdio.h>

#include "lmf_model_state.h"

// ---------------------------------------------------------------------------
// Back-end command credits

int lmf_spend_be_credit(int subch_index, uint64_t cycle) {
  struct subch_state *subch = &lmf_state.subch[subch_index];
  if (subch->be_credits <= 0)
    return lmf_fail(cycle, lmf_where_subch(subch_index),
                    "command sent with no back-end credit left (Interface specification, "
                    "Back-end interface)");
  subch->be_credits--;
  return 0;
}

// Pulses before the block owns its credits again are ignored, as the block does
int lmf_model_be_credit(int subch_index, int64_t cycle) {
  int errors = lmf_advance(cycle);
  struct subch_state *subch = &lmf_state.subch[subch_index & 1];
  subch_index &= 1;
  if (subch->closed || (subch->be_open_cycle && (uint64_t)cycle <= subch->be_open_cycle))
    return errors;
  subch->be_credits++;
  if (subch->be_credits > LMF_BE_CREDITS) {
    subch->be_credits = LMF_BE_CREDITS;
    errors += lmf_fail(cycle, lmf_where_subch(subch_index),
                       "credit pulse takes the back-end credits above be_credits (%d) "
                       "(Interface specification, Back-end interface)",
                       LMF_BE_CREDITS);
  }
  return errors;
}

// ---------------------------------------------------------------------------
// Coherent credits

// Interface specification, Coherent port: a write's credit is free once it is dispatched or
// merged and acknowledged, a read's once its data is sent, and a request beyond the capacity
// once it is answered
int lmf_coh_credit_free(struct coh *coh, uint64_t cycle) {
  struct req *req = &coh->req;
  int done;
  (void)cycle;
  if (coh->credit_freed || !coh->acked) return 0;
  done = !req->write || req->dram.beyond || req->merged || req->dispatched;
  if (!done) return 0;
  coh->credit_freed = 1;
  lmf_state.subch[req->subch].coh_freed++;
  return 0;
}

// Interface specification, Coherent port: a grant may still come in the first cycle of the
// quiesce request, and never later while it stays high
int lmf_model_coh_credit(int grant, int credit_return, int quiesce, int64_t cycle) {
  int errors = lmf_advance(cycle);
  int held_quiesce = quiesce && lmf_state.quiesce_seen &&
                     lmf_state.quiesce_cycle + 1 == (uint64_t)cycle;
  if (lmf_state.build_min) return errors;
  lmf_state.quiesce_seen = !!quiesce;
  lmf_state.quiesce_cycle = (uint64_t)cycle;
  for (int s = 0; s < LMF_SUBCH; s++) {
    struct subch_state *subch = &lmf_state.subch[s];
    if ((credit_return >> s) & 1) subch->coh_returned++;
    if (!((grant >> s) & 1)) continue;
    if (held_quiesce)
      errors += lmf_fail(cycle, lmf_where_subch(s),
                         "coherent credit granted while coh_quiesce_req has been high since an "
                         "earlier cycle (Interface specification, Coherent port)");
    subch->coh_granted++;
    if (subch->grant_count < LMF_GRANT_CHECKS) {
      struct grant_check *check = &subch->grants[subch->grant_count++];
      check->cycle = (uint64_t)cycle;
      check->granted = subch->coh_granted;
      check->returned = subch->coh_returned;
    }
  }
  return errors;
}

// Judge each grant once the events of the next cycle are in, because a write's credit can
// be freed by the pick that the next cycle's pick event shows
int lmf_check_grants(uint64_t cycle) {
  int errors = 0;
  for (int s = 0; s < LMF_SUBCH; s++) {
    struct subch_state *subch = &lmf_state.subch[s];
    int kept = 0;
    for (int i = 0; i < subch->grant_count; i++) {
      struct grant_check *check = &subch->grants[i];
      uint64_t held;
      if (check->cycle + 1 >= cycle) {
        subch->grants[kept++] = *check;
        continue;
      }
      lmf_state.count.grants_judged++;
      held = check->granted - check->returned - subch->coh_freed;
      if (check->granted < check->returned + subch->coh_freed) held = 0;
      if (held > LMF_COH_CREDITS)
        errors += lmf_fail(check->cycle, lmf_where_subch(s),
                           "coherent grant leaves %llu credits at the home node: %llu granted, "
                           "%llu returned unused, %llu freed by their requests (limit %d, "
                           "Interface specification, Coherent port)",
                           (unsigned long long)held, (unsigned long long)check->granted,
                           (unsigned long long)check->returned,
                           (unsigned long long)subch->coh_freed, LMF_COH_CREDITS);
    }
    subch->grant_count = kept;
  }
  return errors;
}

// ---------------------------------------------------------------------------
// Coherent reserve

// Admission, Classes: every credit the home node holds or has spent on a request not yet
// admitted must still find a pool entry and a ROB line after this admission
int lmf_check_coh_reserve(int subch_index, const struct admit_check *check) {
  struct subch_state *subch = &lmf_state.subch[subch_index];
  int used = 0;
  int rob_held = 0;
  int errors = 0;

  if (lmf_state.build_min || check->coh_need <= 0) return 0;
  for (int c = 0; c < LMF_CLASSES; c++) used += subch->occupancy[c];
  if (LMF_ENTRIES - used < check->coh_need)
    errors += lmf_fail(check->cycle, lmf_where_subch(subch_index),
                       "admission of line 0x%llx leaves %d free entries for %d coherent credits "
                       "(Interface specification, Admission)",
                       (unsigned long long)check->req->line_addr, LMF_ENTRIES - used,
                       check->coh_need);

  for (int source = 0; source <= LMF_SOURCE_COH; source++)
    rob_held += lmf_rob_held_lower(subch, source, NULL, check->cycle + 1);
  if (!check->req->write && LMF_ROB_TAGS / LMF_SUBCH - rob_held < check->coh_need)
    errors += lmf_fail(check->cycle, lmf_where_subch(subch_index),
                       "admission of line 0x%llx leaves at most %d free ROB lines for %d coherent "
                       "credits (Interface specification, Admission)",
                       (unsigned long long)check->req->line_addr,
                       LMF_ROB_TAGS / LMF_SUBCH - rob_held, check->coh_need);
  return errors;
}

// ---------------------------------------------------------------------------
// Coherent response order

// Tell whether a coherent read's line reached the ROB on a back-end return, the only arrival
// that the ports show
static int returned_read(const struct coh *coh) {
  const struct req *req = &coh->req;
  return !req->write && !req->dram.beyond && !req->forwarded && req->returned;
}

// Interface specification, Coherent port: read data goes ahead of acknowledgements. A returned
// read is surely waiting once its release bound is reached. A forwarded read reaches the ROB
// when the forward buffer writes it and an error answer beyond the capacity does not pass the
// ROB, so the ports show neither; the model allows those its own slack.
static uint64_t read_ready_cycle(const struct coh *coh) {
  const struct req *req = &coh->req;
  if (req->write || req->finished) return 0;
  if (req->dram.beyond) return coh->cycle + LMF_COH_ANSWER_SLACK;
  if (req->forwarded && req->picked) return req->pick_cycle + LMF_COH_ANSWER_SLACK;
  if (req->returned) return req->return_cycle + LMF_COH_RELEASE_BOUND;
  return 0;
}

// Give the first cycle in which a WriteAck is owed, or 0 when none is
// Interface specification, Coherent port: from the write's admit event, or the
// cycle after arrival for a write beyond capacity, until it is sent
static uint64_t ack_owed_cycle(const struct coh *coh) {
  if (!coh->req.write || coh->acked) return 0;
  if (coh->req.dram.beyond) return coh->cycle + 1;
  if (coh->req.admitted) return coh->req.admit_cycle;
  return 0;
}

// A WriteAck may pass waiting read data once the one timer has counted
// LMF_ACK_PASS_WAIT cycles with WriteAcks owed and none sent since the last
// WriteAck (Interface specification, Coherent port)
#define LMF_ACK_PASS_WAIT 8

// Count the cycles from one cycle up to another, the first left out when a
// WriteAck was sent in it
void lmf_count_ack_timer(uint64_t from, uint64_t to) {
  for (uint64_t cycle = from; cycle < to; cycle++) {
    int owed = 0;
    if (lmf_state.ack_sent_cycle == cycle && cycle != 0) continue;
    for (const struct coh *coh = lmf_state.cohs; coh && !owed; coh = coh->all_next) {
      uint64_t first = ack_owed_cycle(coh);
      owed = first && first <= cycle;
    }
    if (!owed) continue;
    lmf_state.ack_timer++;
    if (lmf_state.ack_timer >= LMF_ACK_PASS_WAIT) {
      lmf_state.ack_timer = LMF_ACK_PASS_WAIT;
      return;
    }
  }
}

void lmf_note_ack_sent(uint64_t cycle) {
  lmf_state.ack_timer = 0;
  lmf_state.ack_sent_cycle = cycle;
}

int lmf_check_rsp_order(const struct coh *answered, uint64_t cycle) {
  if (!answered->req.write || answered->req.dram.beyond) return 0;
  lmf_state.count.acks_judged++;
  if (lmf_state.ack_timer >= LMF_ACK_PASS_WAIT) return 0;
  for (const struct coh *coh = lmf_state.cohs; coh; coh = coh->all_next) {
    uint64_t ready = read_ready_cycle(coh);
    if (coh == answered || !ready || ready > cycle) continue;
    return lmf_fail(cycle, "coherent",
                    "WriteAck tag %d sent while ReadData tag %d (line in the ROB in cycle %llu "
                    "at the latest) waits (Interface specification, Coherent port)",
                    answered->tag, coh->tag,
                    (unsigned long long)(ready - (returned_read(coh) ? LMF_COH_RELEASE_BOUND
                                                                       : LMF_COH_ANSWER_SLACK)));
  }
  return 0;
}

// Interface specification, Coherent port: a read whose line reaches the ROB in cycle t is
// answered in cycles t + 1 to t + LMF_COH_RELEASE_BOUND, and returned lines leave in the order
// of their returns, subchannel 0 first within a cycle
int lmf_check_release(const struct coh *answered, uint64_t cycle) {
  const struct req *req = &answered->req;
  uint64_t delay;
  int errors = 0;
  if (!returned_read(answered)) return 0;
  delay = cycle - req->return_cycle;
  lmf_state.count.releases_timed++;
  if (delay > lmf_state.count.release_worst) lmf_state.count.release_worst = delay;
  if (cycle <= req->return_cycle)
    errors += lmf_fail(cycle, "coherent",
                       "ReadData tag %d sent in the cycle of its return (%llu) or before "
                       "(Interface specification, Coherent port)",
                       answered->tag, (unsigned long long)req->return_cycle);
  else if (delay > LMF_COH_RELEASE_BOUND && !answered->late_flagged)
    errors += lmf_fail(cycle, "coherent",
                       "ReadData tag %d sent %llu cycles after its return in cycle %llu, bound %d "
                       "(Interface specification, Coherent port)",
                       answered->tag, (unsigned long long)delay,
                       (unsigned long long)req->return_cycle, LMF_COH_RELEASE_BOUND);
  for (const struct coh *coh = lmf_state.cohs; coh; coh = coh->all_next) {
    const struct req *other = &coh->req;
    if (coh == answered || other->finished || !returned_read(coh)) continue;
    if (other->return_cycle > req->return_cycle) continue;
    if (other->return_cycle == req->return_cycle && other->subch >= req->subch) continue;
    errors += lmf_fail(cycle, "coherent",
                       "ReadData tag %d (returned in cycle %llu, subch %d) sent ahead of tag %d "
                       "(returned in cycle %llu, subch %d) (Interface specification, Coherent "
                       "port)",
                       answered->tag, (unsigned long long)req->return_cycle, req->subch, coh->tag,
                       (unsigned long long)other->return_cycle, other->subch);
  }
  return errors;
}

// Flag each returned read still unanswered past its bound, once, as the cycle advances
int lmf_check_overdue_reads(uint64_t cycle) {
  int errors = 0;
  for (struct coh *coh = lmf_state.cohs; coh; coh = coh->all_next) {
    const struct req *req = &coh->req;
    if (req->finished || coh->late_flagged || !returned_read(coh)) continue;
    if (req->return_cycle + LMF_COH_RELEASE_BOUND >= cycle) continue;
    coh->late_flagged = 1;
    errors += lmf_fail(cycle, "coherent",
                       "ReadData tag %d not sent %d cycles after its return in cycle %llu "
                       "(Interface specification, Coherent port)",
                       coh->tag, LMF_COH_RELEASE_BOUND, (unsigned long long)req->return_cycle);
  }
  return errors;
}
