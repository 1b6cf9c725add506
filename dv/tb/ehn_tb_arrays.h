// Views of the arrays held by the SRAM models
#pragma once

#include <algorithm>
#include <map>

#include "ehn_tb_env.h"

namespace ehn {

constexpr int SLC_TAG_WAY_W = SLC_TAG_ENTRY_W + secded_check_w(SLC_TAG_ENTRY_W);
constexpr int SLC_TAG_BITS = SLC_TAG_ENTRY_W - 10;
constexpr int GRANULE_W = 72;

inline int slc_set_of(const Env& e, uint64_t line) { return (int)(line & (uint64_t)(e.cfg.slc_sets - 1)); }

// Way of the SLC that holds the line, or -1
inline int slc_way_of(const Env& e, uint64_t line) {
  int set = slc_set_of(e, line);
  uint64_t tag = line >> __builtin_ctz(e.cfg.slc_sets);
  const Bits& row = e.slct[set & 3]->peek(set >> 2);
  for (int w = 0; w < WAYS; w++) {
    int lo = w * SLC_TAG_WAY_W;
    if (row.bit(lo + SLC_TAG_BITS + 9) && row.get(lo, SLC_TAG_BITS) == tag) return w;
  }
  return -1;
}

inline int slc_data_row(int set, int way) { return (set >> 2) * WAYS + way; }

// Data of one beat as the four data words of a data-buffer row
inline bool db_row_holds(const Bits& row, const uint8_t* beat) {
  for (int g = 0; g < 4; g++) {
    uint64_t v = 0;
    for (int i = 7; i >= 0; i--) v = v << 8 | beat[8 * g + i];
    if (row.get(GRANULE_W * g, 64) != v) return false;
  }
  return true;
}

// Same data and check bits in the four granules of two data-buffer rows, whatever the line's metadata
inline bool db_granules_equal(const Bits& a, const Bits& b) {
  for (int lo = 0; lo < 4 * GRANULE_W; lo += 64) {
    int n = std::min(64, 4 * GRANULE_W - lo);
    if (a.get(lo, n) != b.get(lo, n)) return false;
  }
  return true;
}

// Writes that put a data-buffer row back unchanged after a read of it returned a single-bit flip, taken as
// write-backs of the corrected row. A write with other data closes the row as rewritten. A row is still open
// at a later flip when no write came in between, so a single flip there finds a row that already waits for
// its write-back, which the slice counts once.
class RowWriteBacks {
 public:
  void watch(SramArray& array) {
    auto flipped = array.on_flip;
    array.on_flip = [this, &array, flipped](int row, int bits) {
      auto key = std::make_pair((const SramArray*)&array, row);
      last_repeat = open_.count(key) != 0;
      if (bits == 1 && last_repeat) repeats++;
      if (bits == 1 && !last_repeat) open_[key] = array.peek(row);
      if (flipped) flipped(row, bits);
    };
    auto written = array.on_write;
    array.on_write = [this, &array, written](int row, Bits& data) {
      auto it = open_.find({&array, row});
      if (it != open_.end()) {
        if (data == it->second) {
          count++;
        } else {
          rewritten++;
        }
        open_.erase(it);
      }
      if (written) written(row, data);
    };
  }

  // Rows whose correction was neither written back nor overwritten, as when the line was freed
  size_t unwritten() const { return open_.size(); }

  uint64_t count = 0;
  uint64_t rewritten = 0;
  uint64_t repeats = 0;       // single flips in rows that were open already
  bool last_repeat = false;   // the latest flip was in an open row

 private:
  std::map<std::pair<const SramArray*, int>, Bits> open_;
};

}  // namespace ehn
