// Reference model rules and entry points

#ifndef LMF_MODEL_H
#define LMF_MODEL_H

#include <stdint.h>

#define LMF_PORTS 3
#define LMF_SOURCE_COH 3
#define LMF_SUBCH 2
#define LMF_ENTRIES 64
#define LMF_ROB_TAGS 128
#define LMF_BANKS 64
#define LMF_RANKS 2
#define LMF_SETS 8
#define LMF_LINE_BYTES 64
#define LMF_MAX_BEATS 256
#define LMF_IDS 256
#define LMF_CLASSES 4

enum { LMF_CLASS_COH, LMF_CLASS_RT, LMF_CLASS_BE, LMF_CLASS_WR };
enum { LMF_TIER_URGENT, LMF_TIER_COH, LMF_TIER_HIT, LMF_TIER_REST };
enum { LMF_BURST_FIXED, LMF_BURST_INCR, LMF_BURST_WRAP };
enum { LMF_RESP_OKAY, LMF_RESP_EXOKAY, LMF_RESP_SLVERR, LMF_RESP_DECERR };
enum { LMF_COH_READ_LINE, LMF_COH_WRITE_FULL, LMF_COH_WRITE_PARTIAL };
enum { LMF_COH_READ_DATA, LMF_COH_WRITE_ACK };

struct lmf_map {
  int subch_bit;
  int rank_bit;
  int bank_group_bit[3];
  int bank_bit[2];
  int column_bit[6];
  int row_bits;
  uint32_t bank_group_hash[3];
  uint32_t bank_hash[2];
};

struct lmf_dram {
  int beyond;
  int subch;
  int rank;
  int bank_group;
  int bank;
  uint32_t row;
  int column;
};

struct lmf_run {
  uint64_t line;
  int first_beat;
  int beats;
};

struct lmf_split {
  int error;
  int beats;
  int runs;
  uint64_t lanes[LMF_MAX_BEATS];
  int beat_run[LMF_MAX_BEATS];
  struct lmf_run run[LMF_MAX_BEATS];
};

// Pure rules
void lmf_map_default(struct lmf_map *map);
void lmf_map_line(const struct lmf_map *map, uint64_t line, struct lmf_dram *dram);
uint64_t lmf_dram_key(const struct lmf_dram *dram);
int lmf_bank_index(const struct lmf_dram *dram);
uint8_t lmf_init_byte(uint64_t key, int byte);
int lmf_split_burst(uint64_t addr, int len, int size, int burst, struct lmf_split *split);
int lmf_class_admits(const int occupancy[LMF_CLASSES], const int reserve[LMF_CLASSES],
                     const int alpha_exp[LMF_CLASSES], int cls);

// Session
void lmf_model_init(int build_min, int seed);
void lmf_model_reset(int64_t cycle);
int lmf_model_final(int64_t cycle);
int lmf_model_error_count(void);
int lmf_model_occupancy(int subch, int cls);
void lmf_model_quiet(int quiet);

// Programmable fields
void lmf_model_set_map(int subch_bit, int rank_bit, int bank_group_bit0, int bank_group_bit1,
                       int bank_group_bit2, int bank_bit0, int bank_bit1, int column_bit0,
                       int column_bit1, int column_bit2, int column_bit3, int column_bit4,
                       int column_bit5, int row_bits, int bank_group_hash0, int bank_group_hash1,
                       int bank_group_hash2, int bank_hash0, int bank_hash1);
void lmf_model_set_class(int cls, int reserve, int alpha_exp);
void lmf_model_set_sched(int write_high, int write_low, int min_batch, int mode_timeout,
                         int bank_gap, int starve_threshold, int wait_limit, int bank_queue_max);
void lmf_model_set_qos(int prescale, int latency_coh, int latency_rt, int latency_be,
                       int latency_wr);
void lmf_model_set_rob_lines(int port, int reserve, int cap);
void lmf_model_set_rt_level(int port, int level);
void lmf_model_set_refresh_aware(int aware);
void lmf_model_quiesce(int quiesce, int64_t cycle);

// AXI handshakes
int lmf_model_ar(int port, int id, int64_t addr, int len, int size, int burst, int lock, int cache,
                 int qos, int64_t cycle);
int lmf_model_aw(int port, int id, int64_t addr, int len, int size, int burst, int lock, int cache,
                 int qos, int64_t cycle);
int lmf_model_w(int port, const uint32_t *data, const uint32_t *strb, int last, int64_t cycle);
int lmf_model_r(int port, int id, const uint32_t *data, int resp, int last, int64_t cycle);
int lmf_model_b(int port, int id, int resp, int64_t cycle);
int lmf_model_w_owed(int port);
int lmf_model_ar_quiesce_count(void);

// Event ports
int lmf_model_admit(int subch, int entry, int cls, int source, int64_t line, int write, int merged,
                    int forwarded, int target, int rob_tag, int id, int64_t cycle);
int lmf_model_pick(int subch, int entry, int tier, int forwarded, int mode, int64_t cycle);

// Back end
int lmf_model_be_cmd(int subch, int write, int rank, int bank_group, int bank, int row, int column,
                     int tag, int last_to_bank, int urgent, const uint32_t *data,
                     const uint32_t *mask, int64_t cycle);
int lmf_model_be_ret(int subch, int tag, const uint32_t *data, int error, int64_t cycle);
void lmf_model_be_evt(int subch, int rank, int bank_group, int bank, int row_open, int row,
                      int busy, int64_t cycle);
void lmf_model_refresh(int subch, int rank, int busy, int64_t cycle);
void lmf_model_set_refresh(int subch, int set, int due, int busy, int64_t cycle);
void lmf_model_be_idle(int subch, int idle, int64_t cycle);
int lmf_model_be_credit(int subch, int64_t cycle);

// Row-hammer tracking
void lmf_model_set_rh(int enable, int name_enable, int raaimt, int raammt, int ref_dec,
                      int row_min, int64_t cycle);
int lmf_model_rh_act(int subch, int rank, int bank_group, int bank, int row, int64_t cycle);
int lmf_model_rh_ref(int subch, int kind, int rank, int bank, int64_t cycle);
int lmf_model_rh_manage(int subch, int rank, int bank, int row_valid, const uint32_t *rows,
                        int ready, int64_t cycle);
int lmf_model_rh_expect(int offset, int64_t cycle);
int lmf_model_rh_read(int offset, int value, int64_t cycle);
void lmf_model_rh_err_clear(int64_t cycle);
int lmf_model_rh_idle(int64_t cycle);
int lmf_model_rh_raa(int subch, int bank);
int lmf_model_rh_pending(int subch, int set);
int lmf_model_rh_offer(int subch, int64_t cycle, int *set, int *row_valid, uint32_t rows[8]);
int lmf_model_rh_entry(int subch, int bank, int index, uint32_t *row, int *count);

// Coherent port
int lmf_model_coh_req(int op, int tag, int64_t line, const uint32_t *data, const uint32_t *mask,
                      int64_t cycle);
int lmf_model_coh_rsp(int op, int tag, const uint32_t *data, int error, int64_t cycle);
int lmf_model_coh_credit(int grant, int credit_return, int quiesce, int64_t cycle);

#endif
