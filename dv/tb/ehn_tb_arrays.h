// Views of the SLC arrays held by the SRAM models
#pragma once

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

}  // namespace ehn
