// Reference model address map, bursts and class rule

#include <string.h>

#include "lmf_model.h"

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
    int bit =
        line_bit(line, map->bank_group_bit[i]) ^ parity32(dram->row & map->bank_group_hash[i]);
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
                     const int alpha_exp[LMF_CLASSES], int cls) {
  int shared = LMF_ENTRIES;
  int used = 0;
  int over;
  int free_shared;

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
