// Reference model self-test

#include <stdio.h>
#include <string.h>

#include "lmf_model.h"
#include "lmf_model_state.h"

static int failures;
static int checks;

#define EXPECT(condition)                                                     \
  do {                                                                        \
    checks++;                                                                 \
    if (!(condition)) {                                                       \
      failures++;                                                             \
      printf("test_model: FAIL %s:%d: %s\n", __FILE__, __LINE__, #condition); \
    }                                                                         \
  } while (0)

struct line_words {
  uint32_t data[16];
  uint32_t mask[2];
};

static void fill(struct line_words *words, const uint8_t bytes[64], uint64_t mask) {
  memset(words, 0, sizeof(*words));
  for (int k = 0; k < 64; k++) words->data[k / 4] |= (uint32_t)bytes[k] << (8 * (k % 4));
  words->mask[0] = (uint32_t)mask;
  words->mask[1] = (uint32_t)(mask >> 32);
}

static void pattern(uint8_t bytes[64], uint8_t seed) {
  for (int k = 0; k < 64; k++) bytes[k] = (uint8_t)(seed + 3 * k);
}

// Address map, hash and capacity
static void test_map(void) {
  struct lmf_map map;
  struct lmf_dram dram;
  uint64_t line =
      1ull | (0x2Aull << 1) | (5ull << 7) | (2ull << 10) | (1ull << 12) | (0x1234ull << 13);

  printf("test_model: address map and hash\n");
  lmf_map_default(&map);
  lmf_map_line(&map, line, &dram);
  EXPECT(dram.subch == 1 && dram.column == 0x2A && dram.bank_group == 5 && dram.bank == 2);
  EXPECT(dram.rank == 1 && dram.row == 0x1234 && !dram.beyond);
  EXPECT(lmf_dram_key(&dram) ==
         ((1ull << 30) | (1ull << 29) | (5ull << 26) | (2ull << 24) | (0x1234ull << 6) | 0x2A));
  EXPECT(lmf_bank_index(&dram) == ((1 << 5) | (5 << 2) | 2));

  // Row 0x1234 has bit 2 set and an even count in bits 4 and 5
  map.bank_group_hash[0] = 0x1;
  map.bank_hash[1] = 0x30;
  lmf_map_line(&map, line, &dram);
  EXPECT(dram.bank_group == 5 && dram.bank == 2);
  map.bank_group_hash[0] = 0x4;
  map.bank_hash[1] = 0x10;
  lmf_map_line(&map, line, &dram);
  EXPECT(dram.bank_group == 4 && dram.bank == 0);

  // Capacity at 18 and 16 row bits
  lmf_map_default(&map);
  lmf_map_line(&map, 1ull << 30, &dram);
  EXPECT(!dram.beyond && dram.row == 1u << 17);
  lmf_map_line(&map, 1ull << 31, &dram);
  EXPECT(dram.beyond);
  map.row_bits = 16;
  lmf_map_line(&map, 1ull << 29, &dram);
  EXPECT(dram.beyond);
  lmf_map_line(&map, 1ull << 28, &dram);
  EXPECT(!dram.beyond && dram.row == 1u << 15);

  // A map with the subchannel on top compresses the row below it
  map.subch_bit = 33;
  map.rank_bit = 0;
  for (int i = 0; i < 3; i++) map.bank_group_bit[i] = 1 + i;
  for (int i = 0; i < 2; i++) map.bank_bit[i] = 4 + i;
  for (int i = 0; i < 6; i++) map.column_bit[i] = 6 + i;
  map.row_bits = 18;
  lmf_map_line(&map, (1ull << 33) | (0x5ull << 12) | 0x3, &dram);
  EXPECT(dram.subch == 1 && dram.rank == 1 && dram.bank_group == 1 && dram.row == 5 &&
         !dram.beyond);
}

// Initial contents of an unwritten line
static void test_pattern(void) {
  printf("test_model: initial pattern\n");
  EXPECT(lmf_init_byte(0, 0) == 0 && lmf_init_byte(0, 8) == 37 && lmf_init_byte(0, 63) == 3);
  EXPECT(lmf_init_byte(1, 0) == 0x15 && lmf_init_byte(1, 1) == 0x7C && lmf_init_byte(1, 7) == 0x9E);
  EXPECT(lmf_init_byte(1, 8) == 0x3A);
}

// Class rule with positive and negative exponents
static void test_class(void) {
  int reserve[4] = {16, 4, 4, 4};
  int alpha[4] = {0, 0, 0, 0};
  int occupancy[4] = {0, 4, 10, 0};

  printf("test_model: class rule\n");
  EXPECT(lmf_class_admits(occupancy, reserve, alpha, 2));
  alpha[2] = -3;
  EXPECT(!lmf_class_admits(occupancy, reserve, alpha, 2));
  occupancy[2] = 7;
  EXPECT(lmf_class_admits(occupancy, reserve, alpha, 2));

  // F = 9 and u = 1 at 2^-3 admits because 8 < 9
  occupancy[2] = 5;
  occupancy[3] = 30;
  EXPECT(lmf_class_admits(occupancy, reserve, alpha, 2));
  occupancy[3] = 31;
  EXPECT(!lmf_class_admits(occupancy, reserve, alpha, 2));

  // Below the reserve always admits
  occupancy[1] = 3;
  occupancy[3] = 40;
  EXPECT(lmf_class_admits(occupancy, reserve, alpha, 1));
  EXPECT(!lmf_class_admits(occupancy, reserve, alpha, 3));

  // u < 8 F at 2^3
  alpha[3] = 3;
  occupancy[2] = 4;
  occupancy[3] = 4 + 31;
  EXPECT(lmf_class_admits(occupancy, reserve, alpha, 3));
  occupancy[3] = 4 + 32;
  EXPECT(!lmf_class_admits(occupancy, reserve, alpha, 3));
}

// WRAP order, narrow runs and burst errors
static void test_split(void) {
  static struct lmf_split split;

  printf("test_model: burst split\n");
  EXPECT(lmf_split_burst(0x60, 3, 5, LMF_BURST_WRAP, &split) == 0);
  EXPECT(split.runs == 3 && split.beats == 4);
  EXPECT(split.run[0].line == 1 && split.run[0].beats == 1);
  EXPECT(split.run[1].line == 0 && split.run[1].beats == 2);
  EXPECT(split.run[2].line == 1 && split.run[2].beats == 1);
  EXPECT(split.lanes[0] == 0xffffffff00000000ull && split.lanes[1] == 0xffffffffull);
  EXPECT(split.beat_run[2] == 1 && split.beat_run[3] == 2);

  EXPECT(lmf_split_burst(0x1030, 7, 4, LMF_BURST_INCR, &split) == 0);
  EXPECT(split.runs == 3 && split.run[0].line == 0x40 && split.run[0].beats == 1);
  EXPECT(split.run[1].line == 0x41 && split.run[1].beats == 4 && split.run[2].beats == 3);
  EXPECT(split.lanes[0] == 0xffffull << 48);

  EXPECT(lmf_split_burst(0x1005, 1, 3, LMF_BURST_INCR, &split) == 0);
  EXPECT(split.runs == 1 && split.lanes[0] == 0xe0ull && split.lanes[1] == 0xff00ull);

  EXPECT(lmf_split_burst(0x1080, 3, 6, LMF_BURST_WRAP, &split) == 0);
  EXPECT(split.runs == 4 && split.run[0].line == 0x42 && split.run[1].line == 0x43);
  EXPECT(split.run[2].line == 0x40 && split.run[3].line == 0x41 && split.lanes[2] == ~0ull);

  EXPECT(lmf_split_burst(0x1000, 0, 6, LMF_BURST_FIXED, &split) == 1);
  EXPECT(lmf_split_burst(0x1000, 2, 6, LMF_BURST_WRAP, &split) == 1);
  EXPECT(lmf_split_burst(0x1010, 1, 5, LMF_BURST_WRAP, &split) == 1);
  EXPECT(lmf_split_burst(0xfc0, 1, 6, LMF_BURST_INCR, &split) == 1);
  EXPECT(lmf_split_burst(0xf80, 1, 6, LMF_BURST_INCR, &split) == 0);
  EXPECT(lmf_split_burst(0x1000, 0, 7, LMF_BURST_INCR, &split) == 1);
}

// Drive the entry points through one line of subchannel 0
#define LINE 0x100ull
#define ADDR (LINE << 6)

static void command(int write, int tag, const struct line_words *words, int64_t cycle) {
  lmf_model_be_cmd(0, write, 0, 2, 0, 0, 0, tag, 0, 0, words->data, words->mask, cycle);
}

static void test_newest_write(void) {
  struct line_words full, narrow, read_back, zero;
  uint8_t first[64], second[64], expected[64];
  int errors;

  printf("test_model: newest write per byte\n");
  lmf_model_quiet(1);
  lmf_model_init(0, 1);

  // Full write from port 0, narrow write from port 1 over bytes 8 to 11, read from port 2
  pattern(first, 0x10);
  pattern(second, 0x80);
  fill(&full, first, ~0ull);
  fill(&narrow, second, 0xf00ull);
  memset(&zero, 0, sizeof(zero));
  lmf_model_ar(2, 3, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_aw(1, 2, ADDR + 8, 0, 2, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_w(0, full.data, full.mask, 1, 100);
  lmf_model_w(1, narrow.data, narrow.mask, 1, 101);

  // Admission order: full write, read, narrow write
  lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 103);
  lmf_model_admit(0, 1, LMF_CLASS_BE, 2, LINE, 0, 0, 0, 0, 5, 3, 104);
  lmf_model_admit(0, 2, LMF_CLASS_WR, 1, LINE, 1, 0, 0, 0, 0, 2, 105);
  lmf_model_b(0, 1, LMF_RESP_OKAY, 106);
  lmf_model_b(1, 2, LMF_RESP_OKAY, 106);
  EXPECT(lmf_model_error_count() == 0);

  // Dispatch in admission order
  lmf_model_pick(0, 0, LMF_TIER_REST, 0, 0, 110);
  command(1, 0, &full, 110);
  lmf_model_pick(0, 1, LMF_TIER_REST, 0, 0, 115);
  command(0, 5, &zero, 115);
  lmf_model_pick(0, 2, LMF_TIER_REST, 0, 1, 120);
  command(1, 0, &narrow, 120);
  lmf_model_be_ret(0, 5, full.data, 0, 125);
  EXPECT(lmf_model_error_count() == 0);

  // The read sees the full write only
  fill(&read_back, first, 0);
  EXPECT(lmf_model_r(2, 3, read_back.data, LMF_RESP_OKAY, 1, 130) == 0);

  // A second read now sees bytes 8 to 11 of the narrow write
  lmf_model_ar(2, 4, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 140);
  lmf_model_admit(0, 3, LMF_CLASS_BE, 2, LINE, 0, 0, 0, 0, 6, 4, 142);
  lmf_model_pick(0, 3, LMF_TIER_REST, 0, 0, 150);
  command(0, 6, &zero, 150);
  memcpy(expected, first, 64);
  memcpy(expected + 8, second + 8, 4);
  fill(&read_back, expected, 0);
  lmf_model_be_ret(0, 6, read_back.data, 0, 155);
  EXPECT(lmf_model_error_count() == 0);

  // Stale data in one byte is caught on R
  errors = lmf_model_error_count();
  fill(&read_back, first, 0);
  EXPECT(lmf_model_r(2, 4, read_back.data, LMF_RESP_OKAY, 1, 160) != 0);
  EXPECT(lmf_model_error_count() == errors + 1);
  EXPECT(lmf_model_final(200) == errors + 1);
}

static void test_merge_and_forward(void) {
  struct line_words low, middle, full, read_back, merged_line, zero;
  uint8_t low_bytes[64], middle_bytes[64], full_bytes[64], expected[64];

  printf("test_model: merge and forward\n");
  lmf_model_init(0, 2);
  pattern(low_bytes, 0x01);
  pattern(middle_bytes, 0x41);
  pattern(full_bytes, 0xa1);
  fill(&low, low_bytes, 0xffffffffull);
  fill(&middle, middle_bytes, 0xffffffffull << 16);
  fill(&full, full_bytes, ~0ull);
  memset(&zero, 0, sizeof(zero));

  // Bytes 0 to 31 then 16 to 47, merged into one command
  lmf_model_aw(0, 7, ADDR, 0, 5, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_w(0, low.data, low.mask, 1, 100);
  lmf_model_admit(0, 4, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 7, 103);
  lmf_model_aw(1, 8, ADDR + 16, 0, 6, LMF_BURST_INCR, 0, 2, 0, 103);
  lmf_model_w(1, middle.data, middle.mask, 1, 103);
  lmf_model_admit(0, 0, LMF_CLASS_WR, 1, LINE, 1, 1, 0, 4, 0, 8, 106);
  memcpy(expected, low_bytes, 64);
  memcpy(expected + 16, middle_bytes + 16, 32);
  fill(&merged_line, expected, 0xffffffffffffull);
  lmf_model_pick(0, 4, LMF_TIER_REST, 0, 0, 112);
  command(1, 0, &merged_line, 112);
  lmf_model_b(0, 7, LMF_RESP_OKAY, 113);
  lmf_model_b(1, 8, LMF_RESP_OKAY, 113);
  EXPECT(lmf_model_error_count() == 0);

  // A full write serves a read from the write buffer
  lmf_model_aw(0, 9, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 120);
  lmf_model_w(0, full.data, full.mask, 1, 120);
  lmf_model_admit(0, 5, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 9, 123);
  lmf_model_ar(1, 9, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 123);
  lmf_model_admit(0, 6, LMF_CLASS_BE, 1, LINE, 0, 0, 1, 5, 7, 9, 125);
  lmf_model_pick(0, 6, LMF_TIER_HIT, 1, 0, 130);
  lmf_model_pick(0, 5, LMF_TIER_REST, 0, 1, 134);
  command(1, 0, &full, 134);
  fill(&read_back, full_bytes, 0);
  EXPECT(lmf_model_r(1, 9, read_back.data, LMF_RESP_OKAY, 1, 135) == 0);
  lmf_model_b(0, 9, LMF_RESP_OKAY, 136);
  EXPECT(lmf_model_final(200) == 0);
}

// A reset keeps dispatched writes and drops the rest
static void test_reset(void) {
  struct line_words low, high, read_back, zero;
  uint8_t low_bytes[64], high_bytes[64], expected[64];

  printf("test_model: reset keeps dispatched writes only\n");
  lmf_model_init(0, 8);
  pattern(low_bytes, 0x11);
  pattern(high_bytes, 0x99);
  fill(&low, low_bytes, 0xffffffffull);
  fill(&high, high_bytes, 0xffffffffull << 32);
  memset(&zero, 0, sizeof(zero));

  // Bytes 0 to 31 reach the back end, bytes 32 to 63 do not
  lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_w(0, low.data, low.mask, 1, 100);
  lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 103);
  lmf_model_aw(1, 2, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 101);
  lmf_model_w(1, high.data, high.mask, 1, 101);
  lmf_model_admit(0, 1, LMF_CLASS_WR, 1, LINE, 1, 0, 0, 0, 0, 2, 104);
  lmf_model_pick(0, 0, LMF_TIER_REST, 0, 1, 110);
  command(1, 0, &low, 110);
  lmf_model_reset(112);
  EXPECT(lmf_model_error_count() == 0);

  // A read after reset sees the low half and the initial high half
  for (int k = 0; k < 64; k++) expected[k] = k < 32 ? low_bytes[k] : lmf_init_byte(2ull << 26, k);
  fill(&read_back, expected, 0);
  lmf_model_ar(2, 3, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 130);
  lmf_model_admit(0, 5, LMF_CLASS_BE, 2, LINE, 0, 0, 0, 0, 3, 3, 132);
  lmf_model_pick(0, 5, LMF_TIER_REST, 0, 0, 140);
  command(0, 3, &zero, 140);
  EXPECT(lmf_model_be_ret(0, 3, read_back.data, 0, 150) == 0);
  EXPECT(lmf_model_r(2, 3, read_back.data, LMF_RESP_OKAY, 1, 152) == 0);
  EXPECT(lmf_model_final(200) == 0);
}

static void test_order_rules(void) {
  struct line_words zero;

  printf("test_model: hazard order, tiers and limits\n");
  lmf_model_init(0, 3);
  memset(&zero, 0, sizeof(zero));

  // Picking the younger read of a line first is a hazard error
  lmf_model_ar(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_ar(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 101);
  lmf_model_admit(0, 0, LMF_CLASS_BE, 0, LINE, 0, 0, 0, 0, 0, 1, 102);
  lmf_model_admit(0, 1, LMF_CLASS_BE, 0, LINE, 0, 0, 0, 0, 1, 1, 103);
  EXPECT(lmf_model_pick(0, 1, LMF_TIER_REST, 0, 0, 110) != 0);

  // An AXI entry cannot come from the coherent tier
  lmf_model_init(0, 4);
  lmf_model_ar(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_admit(0, 0, LMF_CLASS_BE, 0, LINE, 0, 0, 0, 0, 0, 1, 102);
  EXPECT(lmf_model_pick(0, 0, LMF_TIER_COH, 0, 0, 110) != 0);

  // Reads of port 0 to subchannel 0 are admitted in split order
  lmf_model_init(0, 5);
  lmf_model_ar(0, 1, ADDR, 3, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  EXPECT(lmf_model_admit(0, 0, LMF_CLASS_BE, 0, LINE + 2, 0, 0, 0, 0, 0, 1, 102) != 0);

  // The class rule is checked at the end of the admission cycle
  lmf_model_init(0, 6);
  lmf_model_set_class(LMF_CLASS_BE, 1, 5);
  for (int line = 0; line < 12; line++) {
    uint64_t own_bank = LINE + ((uint64_t)line << 7);
    lmf_model_ar(0, 1, (int64_t)(own_bank << 6), 0, 6, LMF_BURST_INCR, 0, 2, 0, 100 + line);
    lmf_model_admit(0, line, LMF_CLASS_BE, 0, (int64_t)own_bank, 0, 0, 0, 0, line, 1, 101 + line);
  }
  lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 150);
  EXPECT(lmf_model_error_count() == 6);

  // A starved entry turns urgent and must win over a younger pick of its bank
  lmf_model_init(0, 9);
  lmf_model_set_sched(32, 8, 8, 128, 4, 2, 512, 16);
  for (int line = 0; line < 4; line++) {
    lmf_model_ar(0, line, (LINE + 2 * (uint64_t)line) << 6, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
    lmf_model_admit(0, line, LMF_CLASS_BE, 0, LINE + 2 * (uint64_t)line, 0, 0, 0, 0, line, line,
                    101 + line);
  }
  EXPECT(lmf_model_pick(0, 1, LMF_TIER_REST, 0, 0, 110) == 0);
  lmf_model_be_cmd(0, 0, 0, 2, 0, 0, 1, 1, 0, 0, zero.data, zero.mask, 110);
  EXPECT(lmf_model_pick(0, 2, LMF_TIER_REST, 0, 0, 115) == 0);
  lmf_model_be_cmd(0, 0, 0, 2, 0, 0, 2, 2, 0, 0, zero.data, zero.mask, 115);
  EXPECT(lmf_model_pick(0, 3, LMF_TIER_REST, 0, 0, 130) != 0);
  lmf_model_be_cmd(0, 0, 0, 2, 0, 0, 3, 3, 0, 0, zero.data, zero.mask, 130);

  // A pick of a coherent-tier entry while an older coherent entry was eligible
  lmf_model_init(0, 7);
  {
    struct line_words read_words;
    lmf_model_coh_req(LMF_COH_READ_LINE, 5, LINE, zero.data, zero.mask, 100);
    lmf_model_coh_req(LMF_COH_READ_LINE, 6, LINE + 2, zero.data, zero.mask, 100);
    lmf_model_admit(0, 0, LMF_CLASS_COH, 3, LINE, 0, 0, 0, 0, 0, 5, 102);
    lmf_model_admit(0, 1, LMF_CLASS_COH, 3, LINE + 2, 0, 0, 0, 0, 1, 6, 103);
    EXPECT(lmf_model_pick(0, 1, LMF_TIER_COH, 0, 0, 130) != 0);
    lmf_model_be_cmd(0, 0, 0, 2, 0, 0, 1, 1, 0, 0, zero.data, zero.mask, 130);
    memset(&read_words, 0, sizeof(read_words));
    for (int k = 0; k < 64; k++)
      read_words.data[k / 4] |= (uint32_t)lmf_init_byte(2ull << 26 | 1, k) << (8 * (k % 4));
    EXPECT(lmf_model_be_ret(0, 1, read_words.data, 0, 140) == 0);
    EXPECT(lmf_model_coh_rsp(LMF_COH_READ_DATA, 6, read_words.data, 0, 141) == 0);
  }
  lmf_model_quiet(0);
}

// Credits, coherent responses and modes
static void test_flow_rules(void) {
  struct line_words zero, full;
  uint8_t bytes[64];


  printf("test_model: credits, coherent order, merges and modes\n");
  lmf_model_quiet(1);
  memset(&zero, 0, sizeof(zero));

  // A seventeenth command needs a credit pulse
  for (int pulse = 1; pulse >= 0; pulse--) {
    lmf_model_init(0, 10);
    for (int k = 0; k < 17; k++) {
      uint64_t line = (uint64_t)k << 7;
      lmf_model_ar(k % 3, k, line << 6, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
      lmf_model_admit(0, k, LMF_CLASS_BE, k % 3, line, 0, 0, 0, 0, k, k, 101 + k);
    }
    for (int k = 0; k < 17; k++) {
      struct lmf_map map;
      struct lmf_dram dram;
      lmf_map_default(&map);
      lmf_map_line(&map, (uint64_t)k << 7, &dram);
      lmf_model_pick(0, k, LMF_TIER_REST, 0, 0, 200 + k);
      lmf_model_be_cmd(0, 0, dram.rank, dram.bank_group, dram.bank, (int)dram.row, dram.column, k,
                       0, 0, zero.data, zero.mask, 200 + k);
      if (pulse && k == 15) lmf_model_be_credit(0, 200 + k);
    }
    lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 400);
    EXPECT(lmf_model_error_count() == !pulse);
  }

  // Seventeen grants with no credit freed
  lmf_model_init(0, 11);
  for (int grant = 0; grant < 16; grant++) lmf_model_coh_credit(1, 0, 0, 100 + grant);
  lmf_model_coh_credit(0, 1, 0, 120);
  lmf_model_coh_credit(1, 0, 0, 121);
  lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 130);
  EXPECT(lmf_model_error_count() == 0);
  lmf_model_coh_credit(1, 0, 0, 131);
  lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 140);
  EXPECT(lmf_model_error_count() == 1);

  // A grant in the first cycle of the quiesce request only
  lmf_model_init(0, 15);
  lmf_model_coh_credit(0, 0, 0, 100);
  EXPECT(lmf_model_coh_credit(1, 0, 1, 101) == 0);
  EXPECT(lmf_model_coh_credit(2, 0, 1, 102) == 1);

  // A WriteAck owed for fewer than 8 cycles while a ReadData has reached its
  // release bound, one sent the cycle before the bound, and one owed for 8
  // cycles or more
  for (int trial = 0; trial < 3; trial++) {
    int wait = trial == 2 ? 8 : 4;
    int ack = trial == 1 ? 159 : 160;
    lmf_model_init(0, 12);
    for (int grant = 0; grant < 2; grant++) lmf_model_coh_credit(1, 0, 0, 90 + grant);
    pattern(bytes, 0x33);
    fill(&full, bytes, ~0ull);
    lmf_model_coh_req(LMF_COH_READ_LINE, 1, LINE, zero.data, zero.mask, 100);
    lmf_model_admit(0, 0, LMF_CLASS_COH, 3, LINE, 0, 0, 0, 0, 0, 1, 102);
    lmf_model_pick(0, 0, LMF_TIER_COH, 0, 0, 110);
    lmf_model_be_cmd(0, 0, 0, 2, 0, 0, 0, 0, 0, 0, zero.data, zero.mask, 110);
    for (int k = 0; k < 64; k++) bytes[k] = lmf_init_byte(2ull << 26, k);
    fill(&full, bytes, 0);
    lmf_model_be_ret(0, 0, full.data, 0, 120);
    pattern(bytes, 0x33);
    fill(&full, bytes, ~0ull);
    lmf_model_coh_req(LMF_COH_WRITE_FULL, 2, LINE + 2, full.data, full.mask, ack - wait - 2);
    lmf_model_admit(0, 1, LMF_CLASS_COH, 3, LINE + 2, 1, 0, 0, 0, 0, 2, ack - wait);
    EXPECT(lmf_model_coh_rsp(LMF_COH_WRITE_ACK, 2, zero.data, 0, ack) == (trial == 0));
  }

  // A WriteAck sent restarts the one timer, so a second WriteAck owed for
  // nine cycles may not pass the read four cycles later
  lmf_model_init(0, 17);
  for (int grant = 0; grant < 3; grant++) lmf_model_coh_credit(1, 0, 0, 90 + grant);
  lmf_model_coh_req(LMF_COH_READ_LINE, 1, LINE, zero.data, zero.mask, 100);
  lmf_model_admit(0, 0, LMF_CLASS_COH, 3, LINE, 0, 0, 0, 0, 0, 1, 102);
  lmf_model_pick(0, 0, LMF_TIER_COH, 0, 0, 110);
  lmf_model_be_cmd(0, 0, 0, 2, 0, 0, 0, 0, 0, 0, zero.data, zero.mask, 110);
  for (int k = 0; k < 64; k++) bytes[k] = lmf_init_byte(2ull << 26, k);
  fill(&full, bytes, 0);
  lmf_model_be_ret(0, 0, full.data, 0, 120);
  pattern(bytes, 0x33);
  fill(&full, bytes, ~0ull);
  lmf_model_coh_req(LMF_COH_WRITE_FULL, 2, LINE + 2, full.data, full.mask, 148);
  lmf_model_coh_req(LMF_COH_WRITE_FULL, 3, LINE + 4, full.data, full.mask, 149);
  lmf_model_admit(0, 1, LMF_CLASS_COH, 3, LINE + 2, 1, 0, 0, 0, 0, 2, 150);
  lmf_model_admit(0, 2, LMF_CLASS_COH, 3, LINE + 4, 1, 0, 0, 0, 0, 3, 151);
  EXPECT(lmf_model_coh_rsp(LMF_COH_WRITE_ACK, 2, zero.data, 0, 155) == 0);
  EXPECT(lmf_model_coh_rsp(LMF_COH_WRITE_ACK, 3, zero.data, 0, 160) == 1);

  // Pass a complete write with a second write, its bank busy and then ready
  pattern(bytes, 0x44);
  fill(&full, bytes, ~0ull);
  for (int busy = 1; busy >= 0; busy--) {
    lmf_model_init(0, 13);
    lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
    lmf_model_w(0, full.data, full.mask, 1, 100);
    lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 103);
    if (busy) lmf_model_be_evt(0, 0, 2, 0, 0, 0, 40, 104);
    lmf_model_b(0, 1, LMF_RESP_OKAY, 106);
    lmf_model_aw(1, 2, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 110);
    lmf_model_w(1, full.data, full.mask, 1, 110);
    lmf_model_admit(0, 1, LMF_CLASS_WR, 1, LINE, 1, 0, 0, 0, 0, 2, 113);
    EXPECT(lmf_model_error_count() == 0);
    lmf_model_pick(0, 0, LMF_TIER_REST, 0, 1, 150);
    EXPECT(lmf_model_error_count() == busy);
  }

  // Merge an AXI write into a coherent write, which is marked
  lmf_model_init(0, 16);
  lmf_model_coh_credit(1, 0, 0, 98);
  lmf_model_coh_req(LMF_COH_WRITE_FULL, 1, LINE, full.data, full.mask, 100);
  lmf_model_admit(0, 0, LMF_CLASS_COH, 3, LINE, 1, 0, 0, 0, 0, 1, 102);
  lmf_model_aw(0, 2, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 104);
  lmf_model_w(0, full.data, full.mask, 1, 104);
  EXPECT(lmf_model_admit(0, 1, LMF_CLASS_WR, 0, LINE, 1, 1, 0, 0, 0, 2, 107) == 1);

  // Pick a merge target in the cycle after the merge's lookup
  lmf_model_init(0, 17);
  lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_w(0, full.data, full.mask, 1, 100);
  lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 103);
  lmf_model_b(0, 1, LMF_RESP_OKAY, 106);
  lmf_model_aw(1, 2, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 106);
  lmf_model_w(1, full.data, full.mask, 1, 106);
  lmf_model_admit(0, 1, LMF_CLASS_WR, 1, LINE, 1, 1, 0, 0, 0, 2, 109);
  EXPECT(lmf_model_pick(0, 0, LMF_TIER_REST, 0, 1, 110) == 1);

  // Pick a pinned write in the cycle after its forwarded read
  lmf_model_init(0, 18);
  lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_w(0, full.data, full.mask, 1, 100);
  lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 103);
  lmf_model_b(0, 1, LMF_RESP_OKAY, 106);
  lmf_model_ar(1, 2, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 107);
  lmf_model_admit(0, 1, LMF_CLASS_BE, 1, LINE, 0, 0, 1, 0, 1, 2, 109);
  lmf_model_pick(0, 1, LMF_TIER_HIT, 1, 0, 114);
  EXPECT(lmf_model_pick(0, 0, LMF_TIER_REST, 0, 1, 115) == 1);

  // A merge into a pinned write, and an urgent pick with no source of urgency
  lmf_model_init(0, 14);
  lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_w(0, full.data, full.mask, 1, 100);
  lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 103);
  lmf_model_ar(1, 2, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 104);
  lmf_model_admit(0, 1, LMF_CLASS_BE, 1, LINE, 0, 0, 1, 0, 1, 2, 106);
  lmf_model_aw(2, 3, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 105);
  lmf_model_w(2, full.data, full.mask, 1, 105);
  EXPECT(lmf_model_admit(0, 2, LMF_CLASS_WR, 2, LINE, 1, 1, 0, 0, 0, 3, 109) == 1);
  EXPECT(lmf_model_pick(0, 1, LMF_TIER_URGENT, 1, 0, 112) == 1);
  lmf_model_quiet(0);
}

// Admit read k of subchannel 0 on its own bank, from port k % 3
static void bank_read(int k, int64_t cycle) {
  uint64_t line = (uint64_t)k << 7;
  lmf_model_ar(k % 3, k, (int64_t)(line << 6), 0, 6, LMF_BURST_INCR, 0, 2, 0, cycle - 2);
  lmf_model_admit(0, k, LMF_CLASS_BE, k % 3, (int64_t)line, 0, 0, 0, 0, k, k, cycle);
}

// Pick entry k and send its command
static int bank_pick(int k, int write, int tier, int mode, int64_t cycle) {
  struct lmf_map map;
  struct lmf_dram dram;
  struct line_words words;
  uint8_t bytes[64];
  int errors;
  pattern(bytes, (uint8_t)k);
  fill(&words, bytes, write ? ~0ull : 0);
  lmf_map_default(&map);
  lmf_map_line(&map, (uint64_t)k << 7, &dram);
  errors = lmf_model_pick(0, k, tier, 0, mode, cycle);
  errors += lmf_model_be_cmd(0, write, dram.rank, dram.bank_group, dram.bank, (int)dram.row,
                             dram.column, write ? 0 : k, 0, tier == LMF_TIER_URGENT, words.data,
                             words.mask, cycle);
  return errors;
}

// Admit a full write of port 0 as entry k, its W beat with the AW, then B
static void bank_write(int k, int64_t cycle) {
  struct line_words full;
  uint8_t bytes[64];
  uint64_t line = (uint64_t)k << 7;
  pattern(bytes, (uint8_t)k);
  fill(&full, bytes, ~0ull);
  lmf_model_aw(0, 0x40 + k, (int64_t)(line << 6), 0, 6, LMF_BURST_INCR, 0, 2, 0, cycle - 3);
  lmf_model_w(0, full.data, full.mask, 1, cycle - 3);
  lmf_model_admit(0, k, LMF_CLASS_WR, 0, (int64_t)line, 1, 0, 0, 0, 0, 0x40 + k, cycle);
  lmf_model_b(0, 0x40 + k, LMF_RESP_OKAY, cycle + 1);
}

static void test_mode_rules(void) {
  struct line_words zero;

  printf("test_model: wait limit, row-hit rivals and modes\n");
  lmf_model_quiet(1);
  memset(&zero, 0, sizeof(zero));

  // A coherent read eligible for wait_limit cycles must come from the urgent tier
  lmf_model_init(0, 20);
  lmf_model_set_sched(32, 8, 8, 128, 4, 16, 20, 16);
  lmf_model_coh_req(LMF_COH_READ_LINE, 1, 0, zero.data, zero.mask, 100);
  lmf_model_admit(0, 0, LMF_CLASS_COH, 3, 0, 0, 0, 0, 0, 0, 1, 102);
  EXPECT(bank_pick(0, 0, LMF_TIER_COH, 0, 200) == 1);

  // An eligible row hit of the read mode outranks a rest pick once the mode is settled
  lmf_model_init(0, 21);
  for (int k = 1; k <= 10; k++) bank_read(k, 100 + k);
  lmf_model_be_evt(0, 0, 2, 1, 1, 0, 0, 150);
  for (int k = 1; k <= 8; k++) EXPECT(bank_pick(k, 0, LMF_TIER_REST, 0, 200 + k) == 0);
  EXPECT(bank_pick(9, 0, LMF_TIER_REST, 0, 209) == 1);

  // A read picked in a settled write mode while a write could be picked
  lmf_model_init(0, 22);
  for (int k = 1; k <= 10; k++) bank_read(k, 100 + k);
  bank_write(11, 120);
  for (int k = 1; k <= 8; k++) EXPECT(bank_pick(k, 0, LMF_TIER_REST, 1, 200 + k) == 0);
  EXPECT(bank_pick(9, 0, LMF_TIER_REST, 1, 209) == 1);

  // Write mode starting with few entries, a read pending and no old write
  lmf_model_init(0, 23);
  lmf_model_set_sched(32, 8, 8, 1000, 4, 16, 512, 16);
  for (int k = 1; k <= 3; k++) bank_read(k, 100 + k);
  bank_write(11, 120);
  EXPECT(bank_pick(1, 0, LMF_TIER_REST, 0, 200) == 0);
  EXPECT(bank_pick(11, 1, LMF_TIER_REST, 1, 201) == 1);

  // Write mode ending after one write pick while another write is pickable
  lmf_model_init(0, 24);
  lmf_model_set_sched(32, 8, 8, 1000, 4, 16, 512, 16);
  for (int k = 1; k <= 3; k++) bank_read(k, 100 + k);
  bank_write(11, 120);
  bank_write(12, 125);
  EXPECT(bank_pick(11, 1, LMF_TIER_REST, 1, 200) == 0);
  EXPECT(bank_pick(1, 0, LMF_TIER_REST, 0, 201) == 1);
  lmf_model_quiet(0);
}

// Pick an entry of subchannel 0 on the given line and send its command
static int line_pick(int entry, uint64_t line, int write, int tag, int tier, int64_t cycle) {
  struct lmf_map map;
  struct lmf_dram dram;
  struct line_words zero;
  int errors;
  memset(&zero, 0, sizeof(zero));
  lmf_map_default(&map);
  lmf_map_line(&map, line, &dram);
  errors = lmf_model_pick(0, entry, tier, 0, write, cycle);
  errors += lmf_model_be_cmd(0, write, dram.rank, dram.bank_group, dram.bank, (int)dram.row,
                             dram.column, tag, 0, 0, zero.data, zero.mask, cycle);
  return errors;
}

// Writes admitted with their data, the shared bank cap and QUIESCE
static void test_admission_rules(void) {
  struct line_words full;
  uint8_t bytes[64];

  printf("test_model: writes admitted with data, bank cap, merge timing and quiesce\n");
  lmf_model_quiet(1);
  pattern(bytes, 0x5a);
  fill(&full, bytes, ~0ull);

  // A write admitted before its beat, and one admitted two cycles after it
  lmf_model_init(0, 30);
  lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  EXPECT(lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 103) == 1);
  lmf_model_init(0, 31);
  lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_w(0, full.data, full.mask, 1, 100);
  EXPECT(lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 102) == 1);

  // B in the cycle of the admit event, before the line is in the write buffer
  lmf_model_init(0, 32);
  lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
  lmf_model_w(0, full.data, full.mask, 1, 100);
  EXPECT(lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 103) == 0);
  EXPECT(lmf_model_b(0, 1, LMF_RESP_OKAY, 103) == 1);

  // Two reads and two writes to rows 1 to 4 of one bank against a cap of 3
  lmf_model_init(0, 33);
  for (int k = 1; k <= 4; k++) {
    uint64_t line = LINE + ((uint64_t)k << 13);
    if (k <= 2) {
      lmf_model_ar(k - 1, 1, (int64_t)(line << 6), 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
    } else {
      lmf_model_aw(2, k, (int64_t)(line << 6), 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
      lmf_model_w(2, full.data, full.mask, 1, 97 + k);
    }
  }
  lmf_model_admit(0, 0, LMF_CLASS_BE, 0, LINE + (1 << 13), 0, 0, 0, 0, 0, 1, 103);
  lmf_model_admit(0, 1, LMF_CLASS_BE, 1, LINE + (2 << 13), 0, 0, 0, 0, 1, 1, 104);
  lmf_model_admit(0, 2, LMF_CLASS_WR, 2, LINE + (3 << 13), 1, 0, 0, 0, 0, 3, 105);
  lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 106);
  EXPECT(lmf_model_error_count() == 0);
  lmf_model_admit(0, 3, LMF_CLASS_WR, 2, LINE + (4 << 13), 1, 0, 0, 0, 0, 4, 106);
  lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 107);
  EXPECT(lmf_model_error_count() == 1);

  // A merge into a target admitted in the cycle before, and into one whose merge is being
  // written; a cycle later both are legal
  for (int later = 0; later <= 1; later++) {
    int64_t first = 104 + later;
    int64_t second = first + 2;
    lmf_model_init(0, 34);
    for (int k = 0; k < 4; k++) {
      lmf_model_aw(k < 3 ? k : 2, k, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
      lmf_model_w(k < 3 ? k : 2, full.data, full.mask, 1, 100 + k / 3);
    }
    lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 0, 103);
    lmf_model_admit(0, 1, LMF_CLASS_WR, 1, LINE, 1, 1, 0, 0, 0, 1, first);
    lmf_model_admit(0, 2, LMF_CLASS_WR, 2, LINE, 1, 1, 0, 0, 0, 2, second);
    lmf_model_admit(0, 3, LMF_CLASS_WR, 2, LINE, 1, 1, 0, 0, 0, 3, second + 1 + later);
    lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 120);
    EXPECT(lmf_model_error_count() == 2 * !later);
  }

  // Under QUIESCE an AR on any port only while some port owes W beats, and never an AW. The
  // beat that port 0 takes at the edge of port 1's AR still counts as owed.
  lmf_model_init(0, 35);
  EXPECT(lmf_model_ar(1, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100) == 0);
  lmf_model_quiesce(1, 100);
  EXPECT(lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100) == 0);
  EXPECT(lmf_model_ar(1, 2, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 101) == 0);
  EXPECT(lmf_model_w_owed(0) == 1 && lmf_model_w_owed(1) == 0);
  lmf_model_w(0, full.data, full.mask, 1, 102);
  EXPECT(lmf_model_ar(1, 3, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 102) == 0);
  EXPECT(lmf_model_ar(2, 4, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 103) == 1);
  EXPECT(lmf_model_aw(2, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 103) == 1);
  EXPECT(lmf_model_ar_quiesce_count() == 2);
  lmf_model_quiesce(0, 104);
  EXPECT(lmf_model_ar(1, 5, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 105) == 0);
  lmf_model_quiesce(1, 110);
  lmf_model_reset(112);
  EXPECT(lmf_model_aw(1, 3, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 120) == 0);
  lmf_model_quiet(0);
}

// Coherent marks on the tier of a pick and on forwarding
static void test_marks(void) {
  struct line_words zero, full;
  uint8_t bytes[64];
  uint64_t other = LINE + (5 << 13);

  printf("test_model: coherent marks\n");
  lmf_model_quiet(1);
  memset(&zero, 0, sizeof(zero));
  pattern(bytes, 0x66);
  fill(&full, bytes, ~0ull);

  // A read of the line picked as a coherent entry too early, in time, and surely marked
  // from the rest tier
  for (int k = 0; k < 4; k++) {
    static const int pick_cycle[4] = {106, 107, 107, 108};
    static const int tier[4] = {LMF_TIER_COH, LMF_TIER_COH, LMF_TIER_REST, LMF_TIER_REST};
    static const int faults[4] = {1, 0, 1, 1};
    lmf_model_init(0, 40);
    lmf_model_ar(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
    lmf_model_admit(0, 0, LMF_CLASS_BE, 0, LINE, 0, 0, 0, 0, 0, 1, 102);
    lmf_model_coh_req(LMF_COH_READ_LINE, 1, LINE, zero.data, zero.mask, 102);
    lmf_model_admit(0, 1, LMF_CLASS_COH, 3, LINE, 0, 0, 0, 0, 1, 1, 104);
    EXPECT(line_pick(0, LINE, 0, 0, tier[k], pick_cycle[k]) == faults[k]);
  }

  // The mark spreads to the older non-modifiable read of the port and ID a cycle later
  for (int k = 0; k < 3; k++) {
    static const int pick_cycle[3] = {108, 108, 109};
    static const int tier[3] = {LMF_TIER_COH, LMF_TIER_REST, LMF_TIER_REST};
    static const int faults[3] = {0, 0, 1};
    lmf_model_init(0, 41);
    lmf_model_ar(0, 1, (int64_t)(other << 6), 0, 6, LMF_BURST_INCR, 0, 0, 0, 100);
    lmf_model_ar(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 0, 0, 101);
    lmf_model_admit(0, 0, LMF_CLASS_BE, 0, (int64_t)other, 0, 0, 0, 0, 0, 1, 102);
    lmf_model_admit(0, 1, LMF_CLASS_BE, 0, LINE, 0, 0, 0, 0, 1, 1, 103);
    lmf_model_coh_req(LMF_COH_READ_LINE, 1, LINE, zero.data, zero.mask, 103);
    lmf_model_admit(0, 2, LMF_CLASS_COH, 3, LINE, 0, 0, 0, 0, 2, 1, 105);
    EXPECT(line_pick(0, other, 0, 0, tier[k], pick_cycle[k]) == faults[k]);
  }

  // A coherent write merges into an AXI write and marks it, so no read forwards from it and
  // no write merges into it
  for (int write = 0; write <= 1; write++) {
    lmf_model_init(0, 42);
    lmf_model_aw(0, 1, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 100);
    lmf_model_w(0, full.data, full.mask, 1, 100);
    lmf_model_admit(0, 0, LMF_CLASS_WR, 0, LINE, 1, 0, 0, 0, 0, 1, 103);
    lmf_model_coh_req(LMF_COH_WRITE_FULL, 2, LINE, full.data, full.mask, 104);
    EXPECT(lmf_model_admit(0, 1, LMF_CLASS_COH, 3, LINE, 1, 1, 0, 0, 0, 2, 106) == 0);
    if (write) {
      lmf_model_aw(1, 2, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 105);
      lmf_model_w(1, full.data, full.mask, 1, 105);
      EXPECT(lmf_model_admit(0, 1, LMF_CLASS_WR, 1, LINE, 1, 1, 0, 0, 0, 2, 108) == 1);
    } else {
      lmf_model_ar(1, 2, ADDR, 0, 6, LMF_BURST_INCR, 0, 2, 0, 105);
      EXPECT(lmf_model_admit(0, 1, LMF_CLASS_BE, 1, LINE, 0, 0, 1, 0, 1, 2, 108) == 1);
    }
  }
  lmf_model_quiet(0);
}

// Entries k of bank_read and bank_write fall in set (k >> 3) & 3 of rank 0, and entry k opens
// row 0 of bank group k & 7
static void open_row(int k, int64_t cycle) {
  lmf_model_be_evt(0, 0, k & 7, (k >> 3) & 3, 1, 0, 0, cycle);
}

// Admit reads 1 to 7 and 16 and 17 (sets 0 and 2) and row hit 10 of set 1, then pick the
// others from the rest tier in settled read mode and return the faults of the last pick
static int row_hit_rival(int aware, int due, int busy) {
  lmf_model_init(0, 60);
  lmf_model_set_refresh_aware(aware);
  for (int k = 1; k <= 7; k++) bank_read(k, 100 + k);
  bank_read(16, 116);
  bank_read(17, 117);
  lmf_model_set_refresh(0, 1, due, 0, 118);
  bank_read(10, 120);
  open_row(10, 150);
  lmf_model_set_refresh(0, 1, due, busy, 180);
  for (int k = 1; k <= 7; k++) EXPECT(bank_pick(k, 0, LMF_TIER_REST, 0, 200 + k) == 0);
  EXPECT(bank_pick(16, 0, LMF_TIER_REST, 0, 208) == 0);
  return bank_pick(17, 0, LMF_TIER_REST, 0, 209);
}

static void test_due_refresh(void) {
  struct line_words zero;

  printf("test_model: due refreshes and same-bank refresh\n");
  lmf_model_quiet(1);
  memset(&zero, 0, sizeof(zero));

  // A read admitted while its set is due is held, with the field set only
  for (int aware = 1; aware >= 0; aware--) {
    lmf_model_init(0, 50);
    lmf_model_set_refresh_aware(aware);
    lmf_model_set_refresh(0, 0, 1, 0, 100);
    bank_read(1, 110);
    EXPECT(bank_pick(1, 0, LMF_TIER_REST, 0, 120) == aware);
  }

  // A row hit looked up before the rise goes, one looked up in the cycle of the rise is held
  for (int late = 0; late <= 1; late++) {
    lmf_model_init(0, 51);
    lmf_model_set_refresh_aware(1);
    open_row(1, 80);
    if (late) lmf_model_set_refresh(0, 0, 1, 0, 150);
    bank_read(1, 150 + late);
    if (!late) lmf_model_set_refresh(0, 0, 1, 0, 150);
    EXPECT(bank_pick(1, 0, LMF_TIER_HIT, 0, 170) == late);
  }

  // A fall of the level ends admitted-while-due, so the row hit goes after the next rise
  lmf_model_init(0, 52);
  lmf_model_set_refresh_aware(1);
  open_row(1, 80);
  lmf_model_set_refresh(0, 0, 1, 0, 100);
  bank_read(1, 110);
  lmf_model_set_refresh(0, 0, 0, 0, 120);
  lmf_model_set_refresh(0, 0, 1, 0, 121);
  EXPECT(bank_pick(1, 0, LMF_TIER_HIT, 0, 140) == 0);

  // Urgent, coherent, marked and forwarded entries admitted while due are not held
  lmf_model_init(0, 53);
  lmf_model_set_refresh_aware(1);
  lmf_model_set_sched(32, 8, 8, 128, 4, 16, 20, 16);
  lmf_model_set_refresh(0, 0, 1, 0, 100);
  bank_read(1, 110);
  lmf_model_coh_req(LMF_COH_READ_LINE, 1, 2 << 7, zero.data, zero.mask, 110);
  lmf_model_admit(0, 2, LMF_CLASS_COH, 3, 2 << 7, 0, 0, 0, 0, 2, 1, 112);
  lmf_model_ar(0, 3, 3 << 13, 0, 6, LMF_BURST_INCR, 0, 2, 0, 111);
  lmf_model_admit(0, 3, LMF_CLASS_BE, 0, 3 << 7, 0, 0, 0, 0, 3, 3, 113);
  lmf_model_coh_req(LMF_COH_READ_LINE, 2, 3 << 7, zero.data, zero.mask, 113);
  lmf_model_admit(0, 4, LMF_CLASS_COH, 3, 3 << 7, 0, 0, 0, 0, 4, 2, 115);
  bank_write(5, 120);
  lmf_model_ar(1, 6, 5 << 13, 0, 6, LMF_BURST_INCR, 0, 2, 0, 121);
  lmf_model_admit(0, 6, LMF_CLASS_BE, 1, 5 << 7, 0, 0, 1, 5, 6, 6, 123);
  EXPECT(lmf_model_error_count() == 0);
  EXPECT(bank_pick(1, 0, LMF_TIER_URGENT, 0, 135) == 0);
  EXPECT(bank_pick(2, 0, LMF_TIER_COH, 0, 140) == 0);
  EXPECT(bank_pick(3, 0, LMF_TIER_COH, 0, 145) == 0);
  EXPECT(lmf_model_pick(0, 6, LMF_TIER_HIT, 1, 0, 150) == 0);

  // The due level of the third cycle before qualify decides: a rise in 150 holds picks from
  // 154, and a fall in 170 frees them from 174
  for (int k = 0; k < 4; k++) {
    static const int pick_cycle[4] = {153, 154, 173, 174};
    static const int faults[4] = {0, 1, 1, 0};
    lmf_model_init(0, 54);
    lmf_model_set_refresh_aware(1);
    bank_read(1, 110);
    lmf_model_set_refresh(0, 0, 1, 0, 150);
    if (pick_cycle[k] > 160) lmf_model_set_refresh(0, 0, 0, 0, 170);
    EXPECT(bank_pick(1, 0, LMF_TIER_REST, 0, pick_cycle[k]) == faults[k]);
  }

  // The busy level of a set stops its banks with the same timing
  for (int k = 0; k < 4; k++) {
    static const int pick_cycle[4] = {153, 154, 173, 174};
    static const int faults[4] = {0, 1, 1, 0};
    lmf_model_init(0, 55);
    bank_read(1, 110);
    lmf_model_set_refresh(0, 0, 0, 1, 150);
    if (pick_cycle[k] > 160) lmf_model_set_refresh(0, 0, 0, 0, 170);
    EXPECT(bank_pick(1, 0, LMF_TIER_REST, 0, pick_cycle[k]) == faults[k]);
  }

  // A row hit that is held, or whose set is in refresh, is no rival of a rest pick
  EXPECT(row_hit_rival(0, 0, 0) == 1);
  EXPECT(row_hit_rival(0, 1, 0) == 1);
  EXPECT(row_hit_rival(1, 1, 0) == 0);
  EXPECT(row_hit_rival(0, 0, 1) == 0);

  // A held write is not pickable: a read in settled write mode and the end of write mode
  for (int aware = 1; aware >= 0; aware--) {
    lmf_model_init(0, 56);
    lmf_model_set_refresh_aware(aware);
    for (int k = 1; k <= 10; k++) bank_read(k, 100 + k);
    lmf_model_set_refresh(0, 2, 1, 0, 115);
    bank_write(16, 120);
    for (int k = 1; k <= 8; k++) EXPECT(bank_pick(k, 0, LMF_TIER_REST, 1, 200 + k) == 0);
    EXPECT(bank_pick(9, 0, LMF_TIER_REST, 1, 209) == !aware);
  }
  for (int aware = 1; aware >= 0; aware--) {
    lmf_model_init(0, 57);
    lmf_model_set_sched(32, 8, 8, 1000, 4, 16, 512, 16);
    lmf_model_set_refresh_aware(aware);
    for (int k = 1; k <= 3; k++) bank_read(k, 100 + k);
    lmf_model_set_refresh(0, 2, 1, 0, 115);
    bank_write(11, 120);
    bank_write(16, 125);
    EXPECT(bank_pick(11, 1, LMF_TIER_REST, 1, 200) == 0);
    EXPECT(bank_pick(1, 0, LMF_TIER_REST, 0, 201) == !aware);
  }

  // A held read is not pending, so write mode may start
  for (int aware = 1; aware >= 0; aware--) {
    lmf_model_init(0, 58);
    lmf_model_set_sched(32, 8, 8, 1000, 4, 16, 512, 16);
    lmf_model_set_refresh_aware(aware);
    lmf_model_set_refresh(0, 2, 1, 0, 100);
    bank_read(1, 101);
    bank_read(16, 116);
    bank_read(17, 117);
    bank_write(11, 120);
    EXPECT(bank_pick(1, 0, LMF_TIER_REST, 0, 200) == 0);
    EXPECT(bank_pick(11, 1, LMF_TIER_REST, 1, 201) == !aware);
  }

  // A row hit looked up before the rise is held outside its own mode
  for (int due = 0; due <= 1; due++) {
    lmf_model_init(0, 61);
    lmf_model_set_refresh_aware(1);
    for (int k = 1; k <= 7; k++) bank_read(k, 100 + k);
    bank_read(16, 116);
    bank_write(8, 120);
    open_row(8, 150);
    lmf_model_set_refresh(0, 1, due, 0, 160);
    for (int k = 1; k <= 7; k++) EXPECT(bank_pick(k, 0, LMF_TIER_REST, 0, 200 + k) == 0);
    EXPECT(bank_pick(16, 0, LMF_TIER_REST, 0, 208) == 0);
    EXPECT(bank_pick(8, 1, LMF_TIER_HIT, 0, 209) == due);
  }

  // A read held from its lookup counts toward wait_limit in any mode and turns urgent, so a
  // rest pick after that is wrong
  for (int aware = 1; aware >= 0; aware--) {
    lmf_model_init(0, 62);
    lmf_model_set_sched(32, 8, 8, 128, 4, 16, 20, 16);
    lmf_model_set_refresh_aware(aware);
    lmf_model_set_refresh(0, 0, 1, 0, 100);
    bank_read(1, 110);
    bank_read(16, 111);
    EXPECT(bank_pick(16, 0, LMF_TIER_REST, 0, 170) == aware);
    EXPECT(bank_pick(1, 0, LMF_TIER_URGENT, 0, 171) == 0);
  }

  // A coherent read counts toward wait_limit while its set is due, and not while it is in
  // refresh
  for (int busy = 0; busy <= 1; busy++) {
    lmf_model_init(0, 59);
    lmf_model_set_sched(32, 8, 8, 128, 4, 16, 20, 16);
    lmf_model_set_refresh_aware(1);
    lmf_model_set_refresh(0, 0, 1, busy, 100);
    lmf_model_coh_req(LMF_COH_READ_LINE, 1, 0, zero.data, zero.mask, 100);
    lmf_model_admit(0, 0, LMF_CLASS_COH, 3, 0, 0, 0, 0, 0, 0, 1, 102);
    lmf_model_set_refresh(0, 0, 1, 0, 190);
    EXPECT(bank_pick(0, 0, LMF_TIER_COH, 0, 200) == !busy);
  }
  lmf_model_quiet(0);
}

// Three coherent reads on two subchannels, returned in cycles 138 and 140
static const uint64_t release_lines[3] = {LINE, LINE + 0x80, LINE + 1};
static const int64_t release_returns[3] = {140, 138, 140};

static void release_setup(struct line_words data[3]) {
  struct line_words zero;
  struct lmf_map map;
  struct lmf_dram dram[3];
  memset(&zero, 0, sizeof(zero));
  lmf_map_default(&map);
  lmf_model_init(0, 16);
  for (int grant = 0; grant < 2; grant++) lmf_model_coh_credit(3, 0, 0, 90 + grant);
  for (int read = 0; read < 3; read++) {
    lmf_map_line(&map, release_lines[read], &dram[read]);
    memset(&data[read], 0, sizeof(data[read]));
    for (int k = 0; k < 64; k++)
      data[read].data[k / 4] |= (uint32_t)lmf_init_byte(lmf_dram_key(&dram[read]), k)
                                << (8 * (k % 4));
    lmf_model_coh_req(LMF_COH_READ_LINE, 1 + read, (int64_t)release_lines[read], zero.data,
                      zero.mask, 100 + read);
  }
  for (int read = 0; read < 3; read++) {
    int subch = dram[read].subch;
    lmf_model_admit(subch, read, LMF_CLASS_COH, 3, (int64_t)release_lines[read], 0, 0, 0, 0,
                    read + 64 * subch, 1 + read, 102 + read);
  }
  for (int read = 0; read < 3; read++) {
    int subch = dram[read].subch;
    lmf_model_pick(subch, read, LMF_TIER_COH, 0, 0, 110 + 10 * read);
    lmf_model_be_cmd(subch, 0, dram[read].rank, dram[read].bank_group, dram[read].bank,
                     (int)dram[read].row, dram[read].column, read + 64 * subch, 0, 0, zero.data,
                     zero.mask, 110 + 10 * read);
  }
  lmf_model_be_ret(0, 1, data[1].data, 0, release_returns[1]);
  lmf_model_be_ret(0, 0, data[0].data, 0, release_returns[0]);
  lmf_model_be_ret(1, 66, data[2].data, 0, release_returns[2]);
}

// Answer the three reads in the given order and cycles, and count the faults
static int release_run(const int order[3], const int64_t cycles[3]) {
  struct line_words data[3];
  int errors = 0;
  release_setup(data);
  if (lmf_model_error_count() != 0) return -1;
  for (int i = 0; i < 3; i++)
    errors += lmf_model_coh_rsp(LMF_COH_READ_DATA, 1 + order[i], data[order[i]].data, 0,
                                cycles[i]);
  lmf_model_final(400);
  return errors == lmf_model_error_count() ? errors : -1;
}

// Coherent release bound and the order of returned lines
static void test_release(void) {
  static const int in_order[3] = {1, 0, 2};
  static const int early_first[3] = {0, 1, 2};
  static const int subch_swapped[3] = {1, 2, 0};
  static const int64_t prompt[3] = {150, 151, 152};
  static const int64_t last_cycle[3] = {150, 151, 180};
  static const int64_t one_late[3] = {150, 151, 181};
  static const int64_t at_return[3] = {138, 151, 152};

  printf("test_model: coherent release bound and order\n");
  lmf_model_quiet(1);
  EXPECT(release_run(in_order, prompt) == 0);
  EXPECT(release_run(in_order, last_cycle) == 0);
  EXPECT(release_run(in_order, one_late) == 1);
  EXPECT(release_run(early_first, prompt) == 1);
  EXPECT(release_run(subch_swapped, prompt) == 1);
  EXPECT(release_run(in_order, at_return) == 1);

  // A read never answered is flagged once as the cycles pass
  {
    struct line_words data[3];
    release_setup(data);
    lmf_model_coh_rsp(LMF_COH_READ_DATA, 2, data[1].data, 0, 150);
    lmf_model_coh_rsp(LMF_COH_READ_DATA, 1, data[0].data, 0, 151);
    lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 180);
    EXPECT(lmf_model_error_count() == 0);
    lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 181);
    EXPECT(lmf_model_error_count() == 1);
    lmf_model_be_evt(0, 1, 0, 0, 0, 0, 0, 190);
    lmf_model_coh_rsp(LMF_COH_READ_DATA, 3, data[2].data, 0, 200);
    EXPECT(lmf_model_error_count() == 1);
  }
  lmf_model_quiet(0);
}


// Back end of one subchannel that takes every offer as the model expects it and reports each
// management three cycles later, counting the rows named in the offers it took. With wait
// set it shows the offer with manage_ready low.
struct rh_bench {
  int64_t report_at[LMF_SETS];
  int takes;
  int named;
  int wait;
};

static struct rh_bench rh_other;

static int manage_port(int subch, int valid, int ready, int set, int row_valid,
                       const uint32_t rows[8], int64_t cycle) {
  uint32_t packed[5] = {0};
  for (int g = 0; g < 8 && rows; g++) {
    int bit = 18 * g;
    uint64_t value = (uint64_t)(rows[g] & 0x3ffff) << (bit % 32);
    packed[bit / 32] |= (uint32_t)value;
    if (bit / 32 + 1 < 5) packed[bit / 32 + 1] |= (uint32_t)(value >> 32);
  }
  if (!valid) return lmf_model_coh_credit(0, 0, 0, cycle);
  return lmf_model_rh_manage(subch, set >> 2, set & 3, row_valid, packed, ready, cycle);
}

static int rh_bench_cycle(int subch, struct rh_bench *bench, int64_t cycle) {
  int set, row_valid;
  uint32_t rows[8];
  int errors = 0;
  for (int s = 0; s < LMF_SETS; s++) {
    if (bench->report_at[s] == cycle) {
      errors += lmf_model_rh_ref(subch, 2, s >> 2, s & 3, cycle);
      bench->report_at[s] = 0;
    }
  }
  if (!lmf_model_rh_offer(subch, cycle, &set, &row_valid, rows))
    return errors + manage_port(subch, 0, 0, 0, 0, NULL, cycle);
  if (bench->wait) return errors + manage_port(subch, 1, 0, set, row_valid, rows, cycle);
  bench->takes++;
  bench->report_at[set] = cycle + 3;
  for (int g = 0; g < 8; g++) bench->named += (row_valid >> g) & 1;
  return errors + manage_port(subch, 1, 1, set, row_valid, rows, cycle);
}

// Offer on subchannel 0 by hand while subchannel 1 runs its own back end
static int offer(int valid, int ready, int set, int row_valid, const uint32_t rows[8],
                 int64_t cycle) {
  int errors = rh_bench_cycle(1, &rh_other, cycle);
  return errors + manage_port(0, valid, ready, set, row_valid, rows, cycle);
}

// Bank index of bank group g in set s
static int set_bank(int set, int group) { return ((set >> 2) << 5) | (group << 2) | (set & 3); }

static int act(int bank, uint32_t row, int64_t cycle) {
  return lmf_model_rh_act(0, bank >> 5, (bank >> 2) & 7, bank & 3, (int)row, cycle);
}

static int manage_report(int set, int64_t cycle) {
  return lmf_model_rh_ref(0, 2, set >> 2, set & 3, cycle);
}

// Set ENABLE in cycle 100, which loads every count with 1023, and lower every count by
// lowered with all-bank refreshes of rank 0 in 101 and rank 1 in 102 on both subchannels. The
// fields of the call act from cycle 104.
static void rh_enable(int raaimt, int raammt, int ref_dec, int row_min, int lowered) {
  lmf_model_set_rh(0, 1, raaimt, raammt, lowered, row_min, 90);
  lmf_model_set_rh(1, 1, raaimt, raammt, lowered, row_min, 100);
  for (int rank = 0; rank < 2; rank++)
    for (int s = 0; s < 2; s++) lmf_model_rh_ref(s, 0, rank, 0, 101 + rank);
  lmf_model_set_rh(1, 1, raaimt, raammt, ref_dec, row_min, 103);
}

// Request states, round robin, takes, reports, the counters and the error bit, timed by hand
static void test_rh_requests(void) {
  int errors;

  printf("test_model: row-hammer requests and counters\n");
  lmf_model_quiet(1);
  lmf_model_init(0, 70);
  memset(&rh_other, 0, sizeof(rh_other));

  // ENABLE written in cycle 100 loads 1023, so every set is pending from 102 and offered
  // from 103, set 0 first. The refreshes bring every count to RAAMMT.
  rh_enable(8, 8, 4, 2, 1015);
  EXPECT(offer(1, 0, 0, 0, NULL, 103) == 0);
  EXPECT(offer(1, 1, 0, 0, NULL, 104) == 0);
  EXPECT(lmf_model_error_count() == 0);

  // Set 2 out of turn is caught once, and the model follows the port from there
  offer(1, 1, 2, 0, NULL, 105);
  for (int k = 0; k < 5; k++) offer(1, 1, 3 + k, 0, NULL, 106 + k);
  offer(1, 1, 1, 0, NULL, 111);
  EXPECT(offer(0, 0, 0, 0, NULL, 112) == 0);
  EXPECT(lmf_model_error_count() == 1);

  // A second take of a taken set, offered when nothing is pending
  offer(1, 1, 0, 0, NULL, 113);
  offer(0, 0, 0, 0, NULL, 114);
  EXPECT(lmf_model_error_count() == 3);

  // A read in cycle r counts the takes up to r - 2 and the held cycles up to r. The banks
  // are held from cycle 103, the third after the edge that sets ENABLE. Subchannel 1 takes
  // one request per cycle from 103.
  EXPECT(lmf_model_rh_expect(0x1CC, 112) == (7 | 8 << 16));
  EXPECT(lmf_model_rh_expect(0x1CC, 116) == (9 | 8 << 16));
  EXPECT(lmf_model_rh_read(0x1CC, 7 | 8 << 16, 112) == 0);
  EXPECT(lmf_model_rh_read(0x1CC, 6 | 8 << 16, 112) == 1);
  EXPECT(lmf_model_rh_read(0x1CC, 8 | 8 << 16, 112) == 1);
  EXPECT(lmf_model_rh_read(0x1CC, 9 << 16, 116) == 1);
  EXPECT(lmf_model_rh_expect(0x1D0, 112) == (10 | 10 << 16));
  EXPECT(lmf_model_rh_read(0x1D0, 10 | 10 << 16, 112) == 0);
  EXPECT(lmf_model_rh_read(0x1D0, 9 | 10 << 16, 112) == 1);
  EXPECT(lmf_model_rh_read(0x1D0, 11 | 10 << 16, 112) == 1);

  // A same-bank refresh of set 0 in 119 and its management in 120 bring it to 0 in 122
  errors = lmf_model_error_count();
  lmf_model_rh_ref(0, 1, 0, 0, 119);
  EXPECT(lmf_model_rh_raa(0, set_bank(0, 3)) == 8);
  manage_report(0, 120);
  offer(0, 0, 0, 0, NULL, 121);
  EXPECT(lmf_model_rh_raa(0, set_bank(0, 3)) == 4);
  EXPECT(lmf_model_rh_pending(0, 0) == LMF_SET_TAKEN);
  offer(0, 0, 0, 0, NULL, 122);
  EXPECT(lmf_model_rh_raa(0, set_bank(0, 3)) == 0);
  EXPECT(lmf_model_rh_pending(0, 0) == LMF_SET_NONE);
  EXPECT(lmf_model_rh_raa(0, set_bank(1, 3)) == 8);

  // A report of a set without a request sets MANAGE at the edge that ends the second cycle
  // after it, and a clear drops it
  manage_report(0, 125);
  EXPECT(lmf_model_rh_expect(0x020, 127) == 0);
  EXPECT(lmf_model_rh_expect(0x020, 128) == 1);
  EXPECT(lmf_model_rh_read(0x020, 0x100, 127) == 1);
  EXPECT(lmf_model_rh_read(0x020, 0, 127) == 0);
  EXPECT(lmf_model_rh_read(0x020, 0, 128) == 1);
  EXPECT(lmf_model_rh_read(0x020, 0x100, 130) == 0);
  lmf_model_rh_err_clear(130);
  EXPECT(lmf_model_rh_read(0x020, 0x100, 131) == 1);
  EXPECT(lmf_model_rh_read(0x020, 0, 132) == 0);
  EXPECT(lmf_model_error_count() == errors + 3);

  // A row miss of held set 1 is an error, the same bank with its row open is not judged, and
  // a bank of set 0 is free
  errors = lmf_model_error_count();
  bank_read(8, 134);
  bank_read(9, 135);
  bank_read(1, 136);
  open_row(9, 138);
  EXPECT(bank_pick(8, 0, LMF_TIER_REST, 0, 140) >= 1);
  EXPECT(bank_pick(1, 0, LMF_TIER_REST, 0, 141) == 0);
  EXPECT(bank_pick(9, 0, LMF_TIER_HIT, 0, 142) == 0);
  EXPECT(lmf_model_error_count() == errors + 1);

  // Set 1 is freed by its report in 150: its count falls in 152, the hold ends after qualify
  // cycle 153, so a row miss may be picked from 157
  manage_report(1, 150);
  bank_read(10, 150);
  bank_read(11, 151);
  EXPECT(bank_pick(10, 0, LMF_TIER_REST, 0, 156) >= 1);
  EXPECT(bank_pick(11, 0, LMF_TIER_REST, 0, 157) == 0);

  // Counts floor at 0 and saturate at 1023
  lmf_model_rh_ref(0, 0, 0, 0, 160);
  lmf_model_rh_ref(0, 0, 0, 0, 161);
  lmf_model_rh_ref(0, 0, 0, 0, 162);
  offer(0, 0, 0, 0, NULL, 165);
  EXPECT(lmf_model_rh_raa(0, set_bank(2, 0)) == 0);
  lmf_model_init(0, 71);
  memset(&rh_other, 0, sizeof(rh_other));
  rh_other.wait = 1;
  lmf_model_set_rh(1, 0, 1000, 1023, 4, 2, 100);
  act(5, 1, 101);
  act(5, 1, 102);
  for (int64_t c = 101; c < 106; c++) offer(c >= 103, 0, 0, 0, NULL, c);
  EXPECT(lmf_model_rh_raa(0, 5) == 1023);
  EXPECT(lmf_model_error_count() == 0);
  lmf_model_final(110);
  lmf_model_quiet(0);
}

static void rh_step(struct rh_bench *bench, int64_t cycle) {
  rh_bench_cycle(0, bench, cycle);
  rh_bench_cycle(1, &rh_other, cycle);
}

// Run the first requests after ENABLE to the end
static int64_t rh_bench_start(struct rh_bench *bench, int raaimt, int raammt, int ref_dec,
                              int row_min) {
  memset(bench, 0, sizeof(*bench));
  memset(&rh_other, 0, sizeof(rh_other));
  rh_enable(raaimt, raammt, ref_dec, row_min, 1023);
  for (int64_t c = 103; c < 130; c++) rh_step(bench, c);
  return 130;
}

static void test_rh_tracker(void) {
  struct rh_bench bench;
  uint32_t row;
  int count, set, row_valid;
  uint32_t rows[8];
  int64_t c;
  const int bank = set_bank(0, 0);

  printf("test_model: row-hammer tracker, naming and guarantee\n");
  lmf_model_quiet(1);
  lmf_model_init(0, 72);
  c = rh_bench_start(&bench, 16, 16, 4, 2);
  EXPECT(bench.takes == 8 && bench.named == 0);
  EXPECT(lmf_model_rh_raa(0, bank) == 0);

  // Row 0x100 once, rows 1 to 7 once, then 0x100 eight times in cycles 130 to 145. The count
  // reaches RAAIMT in 147, the set is pending in 148 and offered from 149, with the row's count
  // of 8 over the lowest of 1 as the tracker shows it in 148.
  act(bank, 0x100, c++);
  for (uint32_t r = 1; r <= 7; r++) act(bank, r, c++);
  for (int k = 0; k < 8; k++) act(bank, 0x100, c++);
  for (; c < 149; c++) {
    manage_port(0, 0, 0, 0, 0, NULL, c);
    rh_bench_cycle(1, &rh_other, c);
  }
  EXPECT(manage_port(0, 0, 0, 0, 0, NULL, 148) == 0);
  EXPECT(lmf_model_rh_offer(0, 149, &set, &row_valid, rows) == 1);
  EXPECT(set == 0 && row_valid == 1 && rows[0] == 0x100);
  manage_port(0, 1, 1, set, row_valid, rows, 149);
  rh_bench_cycle(1, &rh_other, 149);
  EXPECT(lmf_model_rh_entry(0, bank, 0, &row, &count) && row == 0x100 && count == 9);
  EXPECT(lmf_model_rh_entry(0, bank, 1, &row, &count) && row == 1 && count == 1);

  // The report and a miss of the bank in cycle 152: the adjustment goes first, so the named
  // row's entry (index 0) reads 0 and is the lowest that the new row replaces
  manage_report(0, 152);
  act(bank, 0x200, 152);
  for (c = 150; c < 160; c++) rh_step(&bench, c);
  EXPECT(lmf_model_rh_entry(0, bank, 0, &row, &count) && row == 0x200 && count == 1);
  EXPECT(lmf_model_rh_entry(0, bank, 1, &row, &count) && row == 1 && count == 0);
  EXPECT(lmf_model_rh_entry(0, bank, 7, &row, &count) && row == 7 && count == 0);
  EXPECT(lmf_state.rh[0].bank[bank].subtracted == 1);
  EXPECT(lmf_model_error_count() == 0);

  // A count lowered behind the model's back breaks the guarantee at the end of the test
  for (int k = 0; k < 16; k++) act(bank, 0x200, c + k);
  for (int k = 0; k < 30; k++) rh_step(&bench, c++);
  EXPECT(lmf_model_error_count() == 0);
  EXPECT(lmf_model_rh_entry(0, bank, 0, &row, &count) && row == 0x200 && count == 17);
  lmf_state.rh[0].bank[bank].entry[0].count -= 5;
  EXPECT(lmf_model_final(c) == 1);

  // Design review case: 16 rows in a fixed cycle with 8 entries, RAAIMT 32 and REF_DEC 16.
  // Every activation misses, no row leads the lowest by ROW_MIN, so every request is a plain
  // RFM and every row stays within the guarantee.
  lmf_model_init(0, 73);
  c = rh_bench_start(&bench, 32, 64, 16, 4);
  bench.named = 0;
  for (int k = 0; k < 40000; k++, c++) {
    act(bank, (uint32_t)(0x1000 + k % 16), c);
    if (k % 400 == 399) lmf_model_rh_ref(0, 1, 0, 0, c);
    rh_step(&bench, c);
  }
  for (int k = 0; k < 50; k++) rh_step(&bench, c++);
  EXPECT(bench.takes > 1000 && bench.named == 0);
  EXPECT(lmf_state.count.rh_guarantee_checks > 1000);
  EXPECT(lmf_model_final(c) == 0);

  // The same cycle with one row in every other activation: that row is named
  lmf_model_init(0, 74);
  c = rh_bench_start(&bench, 32, 64, 16, 4);
  bench.named = 0;
  for (int k = 0; k < 4000; k++, c++) {
    act(bank, k % 2 ? 0x2000u : (uint32_t)(0x1000 + (k / 2) % 16), c);
    rh_step(&bench, c);
  }
  for (int k = 0; k < 50; k++) rh_step(&bench, c++);
  EXPECT(bench.named > 100);
  EXPECT(lmf_model_final(c) == 0);
  lmf_model_quiet(0);
}

// Run both subchannels' back ends over cycles from to to - 1, with an ACT report of bank in
// every cycle of acts_from to acts_to - 1
static void rh_run(struct rh_bench *bench, int64_t from, int64_t to, int bank, int64_t acts_from,
                   int64_t acts_to) {
  for (int64_t c = from; c < to; c++) {
    if (c >= acts_from && c < acts_to) act(bank, 0x40, c);
    rh_step(bench, c);
  }
}

static int offered_set(int64_t cycle) {
  int set, row_valid;
  uint32_t rows[8];
  return lmf_model_rh_offer(0, cycle, &set, &row_valid, rows) ? set : -1;
}

// ENABLE set and cleared, the tracker's IDLE term, the round-robin start and the counter wrap
static void test_rh_enable(void) {
  struct rh_bench bench;
  int errors, first, second, set, row_valid;
  uint32_t rows[8];
  int64_t c;

  printf("test_model: row-hammer ENABLE, IDLE term, round robin and counter wrap\n");
  lmf_model_quiet(1);
  lmf_model_init(0, 75);
  memset(&bench, 0, sizeof(bench));
  memset(&rh_other, 0, sizeof(rh_other));

  // The edge that sets ENABLE loads 1023, so the IDLE term falls in the cycle after it and
  // every set is pending in the cycle after that
  lmf_model_set_rh(0, 1, 8, 16, 1023, 2, 90);
  EXPECT(lmf_model_rh_idle(100) == 1);
  lmf_model_set_rh(1, 1, 8, 16, 1023, 2, 100);
  EXPECT(lmf_model_rh_idle(101) == 0);
  EXPECT(lmf_model_rh_raa(0, 0) == 1023 && lmf_model_rh_raa(0, 63) == 1023);
  EXPECT(lmf_model_rh_pending(0, 7) == LMF_SET_NONE);
  for (int rank = 0; rank < 2; rank++)
    for (int s = 0; s < 2; s++) lmf_model_rh_ref(s, 0, rank, 0, 101 + rank);
  EXPECT(lmf_model_rh_idle(102) == 0);
  EXPECT(lmf_model_rh_pending(0, 0) == LMF_SET_PENDING);
  EXPECT(lmf_model_rh_pending(0, 7) == LMF_SET_PENDING);
  lmf_model_set_rh(1, 1, 8, 16, 4, 2, 103);

  // The refreshes bring every count to 0, and each set is taken once, the last (set 7) in
  // 110 and reported in 113, so the term rises in 115
  rh_run(&bench, 103, 114, 0, 0, 0);
  EXPECT(bench.takes == 8 && rh_other.takes == 8);
  EXPECT(lmf_model_rh_idle(114) == 0);
  rh_step(&bench, 114);
  EXPECT(lmf_model_rh_idle(115) == 1);
  EXPECT(lmf_model_rh_idle(114) == 0);

  // Sixteen ACTs of set 0 from 120 reach RAAIMT in 129, and the request taken in 140 and
  // reported in 143 leaves the count at RAAIMT in 145. The set is NONE in 145 and PENDING
  // again in 146, and the term stays low in 145.
  bench.wait = 1;
  rh_run(&bench, 115, 140, set_bank(0, 0), 120, 136);
  EXPECT(offered_set(131) == 0 && lmf_model_rh_raa(0, set_bank(0, 0)) == 16);
  bench.wait = 0;
  rh_run(&bench, 140, 145, 0, 0, 0);
  EXPECT(lmf_model_rh_idle(145) == 0);
  EXPECT(lmf_model_rh_pending(0, 0) == LMF_SET_NONE);
  EXPECT(lmf_model_rh_raa(0, set_bank(0, 0)) == 8);
  rh_step(&bench, 145);
  EXPECT(lmf_model_rh_idle(146) == 0);
  EXPECT(lmf_model_rh_pending(0, 0) == LMF_SET_PENDING);

  // Taken again in 147 and reported in 150, it is NONE with a count of 0 in 152
  rh_run(&bench, 146, 152, 0, 0, 0);
  EXPECT(lmf_model_rh_idle(151) == 0);
  EXPECT(lmf_model_rh_idle(152) == 1);
  EXPECT(bench.takes == 10);

  // Set 5 is offered alone from 171. Sets 2 and 6 turn pending while it waits. The search
  // after the take of set 5 in 192 starts at set 6, before set 2 (round robin from the set
  // taken, where the pointer before the take, set 0, would give set 2).
  bench.wait = 1;
  rh_run(&bench, 152, 172, set_bank(5, 3), 160, 168);
  EXPECT(offered_set(171) == 5);
  rh_run(&bench, 172, 181, set_bank(2, 1), 172, 180);
  rh_run(&bench, 181, 192, set_bank(6, 7), 181, 189);
  EXPECT(lmf_model_rh_pending(0, 2) == LMF_SET_PENDING);
  EXPECT(lmf_model_rh_pending(0, 6) == LMF_SET_PENDING);
  EXPECT(offered_set(191) == 5);
  bench.wait = 0;
  rh_step(&bench, 192);
  EXPECT(offered_set(193) == 6);
  rh_step(&bench, 193);
  EXPECT(offered_set(194) == 2);
  rh_run(&bench, 194, 205, 0, 0, 0);
  EXPECT(lmf_model_rh_idle(205) == 1);
  EXPECT(lmf_model_error_count() == 0);

  // Sets 3 and 1 pending, set 3 taken in 230 and reported in 235, the cycle whose closing
  // edge clears ENABLE, and set 1 offered from 231 and not taken. The port drops the offer
  // in 236, and every state is NONE and the offer register empty in 237.
  bench.wait = 1;
  rh_run(&bench, 205, 213, set_bank(3, 0), 205, 213);
  rh_run(&bench, 213, 230, set_bank(1, 2), 213, 221);
  EXPECT(offered_set(230) == 3);
  bench.wait = 0;
  rh_step(&bench, 230);
  bench.report_at[3] = 0;
  bench.wait = 1;
  rh_run(&bench, 231, 235, 0, 0, 0);
  EXPECT(offered_set(234) == 1 && lmf_model_rh_pending(0, 3) == LMF_SET_TAKEN);
  lmf_model_set_rh(0, 1, 8, 16, 4, 2, 235);
  manage_report(3, 235);
  rh_step(&bench, 235);
  EXPECT(offered_set(236) == -1 && lmf_state.rh[0].offer.valid);
  EXPECT(lmf_model_rh_pending(0, 1) == LMF_SET_PENDING);
  EXPECT(lmf_model_rh_pending(0, 3) == LMF_SET_TAKEN);
  EXPECT(lmf_model_rh_idle(236) == 0);

  // A port that still offers after the clearing edge is caught once
  errors = lmf_model_error_count();
  EXPECT(lmf_model_rh_offer(0, 236, &set, &row_valid, rows) == 0 && set == 1);
  manage_port(0, 1, 0, set, row_valid, rows, 236);
  rh_bench_cycle(1, &rh_other, 236);
  EXPECT(lmf_model_rh_idle(237) == 1);
  EXPECT(lmf_model_rh_pending(0, 1) == LMF_SET_NONE && lmf_model_rh_pending(0, 3) == LMF_SET_NONE);
  EXPECT(!lmf_state.rh[0].offer.valid);
  EXPECT(lmf_model_rh_expect(0x1CC, 237) == (14 | 8 << 16));
  rh_run(&bench, 237, 238, 0, 0, 0);
  EXPECT(lmf_model_error_count() == errors + 1);
  EXPECT(lmf_state.count.rh_stray == 0);

  // Reports with ENABLE clear are ignored without an error, and ACTs make no request
  manage_report(3, 238);
  manage_report(1, 240);
  rh_run(&bench, 238, 270, set_bank(0, 0), 241, 265);
  EXPECT(lmf_model_error_count() == errors + 1);
  EXPECT(lmf_model_rh_expect(0x020, 270) == 0);
  EXPECT(lmf_model_rh_read(0x020, 0, 270) == 0);
  EXPECT(lmf_model_rh_read(0x020, 0x100, 270) == 1);
  EXPECT(lmf_state.count.rh_manage_off == 2);
  EXPECT(offered_set(270) == -1 && lmf_model_rh_pending(0, 0) == LMF_SET_NONE);
  EXPECT(lmf_model_rh_idle(270) == 1);

  // Set again in 270, every count is 1023 in 271, and the first offer in 273 is set 4, after
  // set 3, the last taken
  lmf_model_set_rh(1, 1, 8, 16, 4, 2, 270);
  bench.wait = 1;
  rh_other.wait = 1;
  rh_run(&bench, 270, 274, 0, 0, 0);
  EXPECT(lmf_model_rh_raa(0, set_bank(3, 0)) == 1023);
  EXPECT(lmf_model_rh_idle(270) == 1 && lmf_model_rh_idle(271) == 0);
  EXPECT(offered_set(273) == 4);

  // Every bank is held from 272 on. RH_HOLD wraps at 2^16.
  errors = lmf_model_error_count();
  rh_run(&bench, 274, 280, 0, 0, 0);
  first = lmf_model_rh_expect(0x1D0, 280);
  rh_run(&bench, 280, 280 + 65536 + 10, 0, 0, 0);
  c = 280 + 65536 + 10;
  second = lmf_model_rh_expect(0x1D0, c);
  EXPECT(second == (((first & 0xffff) + 10) & 0xffff) + (((first >> 16) + 10) & 0xffff) * 65536);
  EXPECT(lmf_model_rh_read(0x1D0, second, c) == 0);

  // RH_REQUESTS wraps too, shown by a count moved to 0xffff before three takes
  lmf_state.rh[0].taken = 0xffff;
  bench.wait = 0;
  rh_run(&bench, c, c + 3, 0, 0, 0);
  bench.wait = 1;
  rh_run(&bench, c + 3, c + 6, 0, 0, 0);
  EXPECT((lmf_model_rh_expect(0x1CC, c + 6) & 0xffff) == 2);
  EXPECT(lmf_model_error_count() == errors);
  lmf_model_quiet(0);
}

int main(void) {
  test_map();
  test_pattern();
  test_class();
  test_split();
  test_newest_write();
  test_merge_and_forward();
  test_reset();
  test_order_rules();
  test_flow_rules();
  test_release();
  test_mode_rules();
  test_admission_rules();
  test_marks();
  test_due_refresh();
  test_rh_requests();
  test_rh_tracker();
  test_rh_enable();
  printf("test_model: %d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
