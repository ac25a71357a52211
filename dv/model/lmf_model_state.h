// Reference model state shared by its source files

#ifndef LMF_MODEL_STATE_H
#define LMF_MODEL_STATE_H

#include <stdint.h>

#include "lmf_model.h"

#define LMF_PRINT_LIMIT 50
#define LMF_PIPE_WINDOW 8
#define LMF_BANK_MARGIN 4
#define LMF_R_BUFFER_SLACK 8
#define LMF_BANK_HISTORY 4
#define LMF_WBUF_LAG 2
#define LMF_ADMIT_AFTER_W 3
#define LMF_MARK_TIER_LAG 4
#define LMF_UNPIN_LAG 1
#define LMF_URGENT_SLACK 2
#define LMF_MODE_SLACK 4
#define LMF_COH_RELEASE_BOUND 40
#define LMF_COH_ANSWER_SLACK 16
#define LMF_RECENT_PICKS 16
#define LMF_GRANT_CHECKS 8
#define LMF_BE_CREDITS 16
#define LMF_LEVEL_HISTORY 16
#define LMF_QUALIFY_LAG 3
#define LMF_COH_CREDITS 16
#define LMF_TRACK_ENTRIES 8
#define LMF_RAA_MAX 1023
#define LMF_TRACK_MAX 1023
#define LMF_RAA_HISTORY 8
#define LMF_RH_QUEUE 64
#define LMF_RH_PENDING_SPANS 4
// Cycles from a bank's hold to the qualify stage that it stops
#define LMF_HOLD_TO_QUALIFY 1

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
  uint64_t line_prev_pick;

  uint8_t data[LMF_LINE_BYTES];
  uint64_t mask;
  int beats_expected;
  int beats_seen;
  uint64_t complete_cycle;
  uint64_t buffered_cycle;
  uint64_t merge_due_cycle;
  uint64_t forward_due_cycle;
  int marked;
  uint64_t mark_first;
  uint64_t mark_sure;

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
  int bypasses_any;
  uint64_t urgent_cycle;
  uint64_t wait_count;
  uint64_t wait_urgent_cycle;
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
  uint64_t last_w_cycle;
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
  int acked;
  int credit_freed;
  int late_flagged;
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

// Changes of a level that starts low: even changes rise, odd ones fall
struct level_track {
  int changes;
  uint64_t cycle[LMF_LEVEL_HISTORY];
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
  int coh_need;
};

struct recent_pick {
  uint64_t cycle;
  uint64_t admit_cycle;
  int write;
};

struct grant_check {
  uint64_t cycle;
  uint64_t granted;
  uint64_t returned;
};

// Row-hammer tracking of one subchannel
enum { LMF_SET_NONE, LMF_SET_PENDING, LMF_SET_TAKEN };

struct rh_row {
  uint32_t row;
  int bank;
  uint64_t count;
  uint64_t base;
  int in_word;
  int left;
  struct rh_row *hash_next;
  struct rh_row *bank_next;
};

struct rh_entry {
  int valid;
  uint32_t row;
  int count;
};

// Per bank: the count, a short history of it for the hold, the tracker word and the exact
// per-row counts behind the guarantee
struct rh_bank {
  int raa;
  int raa_changes;
  uint64_t raa_from[LMF_RAA_HISTORY];
  int raa_value[LMF_RAA_HISTORY];

  int written;
  struct rh_entry entry[LMF_TRACK_ENTRIES];
  int adjust;
  int adjust_named;
  uint32_t adjust_row;
  int named;
  uint32_t named_row;
  int pending_spans;
  uint64_t pending_from[LMF_RH_PENDING_SPANS];
  uint64_t pending_until[LMF_RH_PENDING_SPANS];

  uint64_t subtracted;
  struct rh_row *rows;
  uint64_t outside_max;
  int outside_stale;
  int saturated;
  int dirty;
};

// Tracker updates in report order, each applied once the tracker shows it
struct rh_update {
  uint64_t cycle;
  int adjust;
  int bank;
  uint32_t row;
  int named;
  uint32_t named_row;
};

struct rh_offer {
  int valid;
  int set;
  int row_valid;
  uint32_t row[8];
};

// Cumulative counters by cycle, kept for the last cycles so that a read can be timed
#define LMF_RH_COUNT_RING 16

struct rh_regs {
  int enable;
  int name_enable;
  int raaimt;
  int raammt;
  int ref_dec;
  int row_min;
};

struct rh_subch {
  struct rh_bank bank[LMF_BANKS];
  int state[LMF_SETS];
  int last_taken;
  struct rh_offer offer;

  // Reports of the current cycle, and those of the cycle before in the count pipeline
  int act_valid;
  int act_bank;
  uint32_t act_row;
  int ref_valid;
  int ref_kind;
  int ref_set;
  int ref_rank;
  int ref_open;
  int staged_act_valid;
  int staged_act_counted;
  int staged_ref_counted;
  int staged_ref_open;
  int staged_act_bank;
  uint32_t staged_act_row;
  int staged_ref_valid;
  int staged_ref_kind;
  int staged_ref_set;
  int staged_ref_rank;

  // Offer seen on the port in the current cycle
  int seen_valid;
  int seen_ready;
  struct rh_offer seen;
  int offer_flagged;

  struct rh_update queue[LMF_RH_QUEUE];
  int queue_head;
  int queue_count;
  struct rh_row **rows;
  uint64_t row_buckets;
  uint64_t row_count;

  uint64_t taken;
  uint64_t held;
  uint64_t taken_by[LMF_RH_COUNT_RING];
  uint64_t held_by[LMF_RH_COUNT_RING];
  int idle_by[LMF_RH_COUNT_RING];
  uint64_t quiet_from;
  int held_any;
  int idle;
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
  struct level_track set_due[LMF_SETS];
  struct level_track set_busy[LMF_SETS];
  struct pick_record pick;
  struct cmd_record cmd;
  struct admit_check checks[4];
  int check_count;
  struct fifo pend_coh;
  int pend_coh_count;

  int be_credits;
  uint64_t be_open_cycle;

  int mode;
  int mode_seen;
  uint64_t mode_pick_cycle;
  uint64_t mode_run_start;
  int batch_writes;
  struct recent_pick recent[LMF_RECENT_PICKS];
  int recent_count;

  uint64_t coh_granted;
  uint64_t coh_spent;
  uint64_t coh_returned;
  uint64_t coh_freed;
  struct grant_check grants[LMF_GRANT_CHECKS];
  int grant_count;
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
  uint64_t stale_returns, resets;
  uint64_t mode_judged, mode_changes_judged, merges_due, forwards_due, grants_judged;
  uint64_t acks_judged, urgent_judged, marks, marked_picks, ar_quiesce;
  uint64_t due_picks, due_unjudged, due_held, due_would_hold;
  uint64_t releases_timed, release_worst;
  uint64_t rh_offers, rh_takes, rh_named, rh_reports, rh_stray, rh_held_cmds, rh_hold_unjudged;
  uint64_t rh_rows_checked, rh_guarantee_checks, rh_acts, rh_adjusts, rh_ignored;
  uint64_t rh_manage_off;
};

struct lmf_model_state {
  int build_min;
  int seed;
  int quiet;
  int errors;
  uint64_t now;
  struct lmf_map map;
  int reserve[LMF_CLASSES];
  int alpha_exp[LMF_CLASSES];
  int rob_reserve[LMF_PORTS];
  int rob_cap[LMF_PORTS];
  int rt_level[LMF_PORTS];
  int bank_gap;
  int starve_threshold;
  int bank_queue_max;
  int write_high;
  int write_low;
  int min_batch;
  int mode_timeout;
  int wait_limit;
  int refresh_aware;
  int qos_prescale;
  int qos_latency[LMF_CLASSES];
  int idle_reported;
  int quiesce_seen;
  uint64_t quiesce_cycle;
  uint64_t ack_timer;
  uint64_t ack_sent_cycle;
  int ctrl_quiesce;
  int ctrl_quiesce_before;
  uint64_t ctrl_quiesce_cycle;
  int tracing;
  uint64_t trace_line;
  struct subch_state subch[LMF_SUBCH];
  struct rh_subch rh[LMF_SUBCH];
  struct rh_regs rh_regs;
  struct rh_regs rh_regs_before;
  uint64_t rh_write_cycle;
  uint64_t rh_err_pulse[4];
  int rh_err_pulses;
  uint64_t rh_err_clear;
  struct port_state port[LMF_PORTS];
  struct burst *bursts;
  struct coh *cohs;
  struct coh *coh_by_tag[256];
  struct line **lines;
  uint64_t line_buckets;
  uint64_t line_count;
  struct counts count;
};

extern struct lmf_model_state lmf_state;
extern const char *const lmf_class_name[LMF_CLASSES];
extern const char *const lmf_tier_name[4];

// Reporting
int lmf_fail(uint64_t cycle, const char *where, const char *format, ...);
const char *lmf_where_port(int port);
const char *lmf_where_subch(int subch);
void lmf_trace(uint64_t cycle, uint64_t line, const char *format, ...);
void lmf_unpack_bytes(const uint32_t *words, uint8_t bytes[LMF_LINE_BYTES]);
uint64_t lmf_unpack_mask(const uint32_t *words);

// Memory image and request groups
int lmf_write_complete(const struct req *req);
int lmf_group_complete_by(const struct req *req, uint64_t cycle);
uint64_t lmf_group_mask(const struct req *target);
int lmf_backend_bound(const struct req *req);
int lmf_compute_expect(struct req *req, uint64_t cycle, const char *where);
void lmf_line_retire(struct line *line);

// Cycle bookkeeping
int lmf_advance(int64_t cycle);
int lmf_pick_vs_cmd(int subch_index, struct pick_record *pick, struct cmd_record *cmd);
void lmf_count_waits(uint64_t from, uint64_t to);

// Rules that follow the pick pipeline and the write buffer
uint64_t lmf_write_eligible_from(const struct req *req);
int lmf_line_written_by(const struct req *req, uint64_t cycle);
int lmf_marked_by(const struct req *req, uint64_t cycle, int surely);
int lmf_lookup_sees(uint64_t pick_cycle, uint64_t admit_cycle);
int lmf_surely_not_candidate(const struct subch_state *subch, const struct req *req,
                             uint64_t lookup);
int lmf_surely_eligible(const struct subch_state *subch, const struct req *req, uint64_t from,
                        int bank_known_ready);
int lmf_surely_starved(const struct req *req, uint64_t from);

// Credits, coherent responses and the coherent reserve
int lmf_spend_be_credit(int subch_index, uint64_t cycle);
int lmf_coh_credit_free(struct coh *coh, uint64_t cycle);
int lmf_check_grants(uint64_t cycle);
int lmf_check_coh_reserve(int subch_index, const struct admit_check *check);
int lmf_check_rsp_order(const struct coh *answered, uint64_t cycle);
int lmf_check_release(const struct coh *answered, uint64_t cycle);
int lmf_check_overdue_reads(uint64_t cycle);
void lmf_count_ack_timer(uint64_t from, uint64_t to);
void lmf_note_ack_sent(uint64_t cycle);
int lmf_rob_held_lower(const struct subch_state *subch, int source, const struct req *skip,
                       uint64_t cycle);

// Row-hammer tracking
void lmf_rh_init(void);
void lmf_rh_reset(uint64_t cycle);
int lmf_rh_advance(uint64_t from, uint64_t to);
int lmf_rh_held(int subch_index, int bank, uint64_t cycle);
int lmf_rh_final(uint64_t cycle);
void lmf_rh_summary(void);

#endif
