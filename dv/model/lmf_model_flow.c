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

// Interface specification, Coherent port: read data goes ahead of acknowledgements. A read
// counts as ready a fixed slack after its data came back, because the ROB's path to the
// response port has no bound at the ports.
static uint64_t read_ready_cycle(const struct coh *coh) {
  const struct req *req = &coh->req;
  if (req->write || req->finished) return 0;
  if (req->dram.beyond) return coh->cycle + LMF_COH_DATA_SLACK;
  if (req->forwarded && req->picked) return req->pick_cycle + LMF_COH_DATA_SLACK;
  if (req->returned) return req->return_cycle + LMF_COH_DATA_SLACK;
  return 0;
}

int lmf_check_rsp_order(const struct coh *answered, uint64_t cycle) {
  if (!answered->req.write || answered->req.dram.beyond) return 0;
  lmf_state.count.acks_judged++;
  for (const struct coh *coh = lmf_state.cohs; coh; coh = coh->all_next) {
    uint64_t ready = read_ready_cycle(coh);
    if (coh == answered || !ready || ready > cycle) continue;
    return lmf_fail(cycle, "coherent",
                    "WriteAck tag %d sent while ReadData tag %d (data back in cycle %llu) "
                    "waits (Interface specification, Coherent port)",
                    answered->tag, coh->tag,
                    (unsigned long long)(ready - LMF_COH_DATA_SLACK));
  }
  return 0;
}
