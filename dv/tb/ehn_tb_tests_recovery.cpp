// Recovery target under SRAM bit flips

#include <cstdarg>
#include <cstdio>
#include <memory>

#include "ehn_tb_arrays.h"
#include "ehn_tb_steps.h"

namespace ehn {

namespace {

std::string strprintf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string strprintf(const char* fmt, ...) {
  va_list ap, again;
  va_start(ap, fmt);
  va_copy(again, ap);
  int n = vsnprintf(nullptr, 0, fmt, ap);
  va_end(ap);
  std::string text(n > 0 ? (size_t)n : 0, '\0');
  if (n > 0) vsnprintf(&text[0], (size_t)n + 1, fmt, again);
  va_end(again);
  return text;
}


// A write of an SLC data row this many cycles after a read is taken as the write of its read-modify-write
constexpr uint64_t RMW_WINDOW = 10;

enum ArrayKind { ARR_SF, ARR_SFP, ARR_SLCT, ARR_SLCP, ARR_SLCD, ARR_DB, ARR_COUNT };
const char* const ARRAY_NAMES[ARR_COUNT] = {"SF", "SF pLRU", "SLC tag", "SLC pLRU", "SLC data", "data buffer"};

struct RecoveryTest : StepTest {
  static constexpr uint32_t SCRUB_INTERVAL = 16;
  uint64_t cycles = 200000;
  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }

  // Injections per array: single and double flips
  uint64_t single[ARR_COUNT] = {}, dual[ARR_COUNT] = {};
  // SLC data flips in granules that the next write of the row changed, and double flips in poisoned granules
  uint64_t slcd_single_covered = 0, slcd_double_covered = 0, slcd_double_poisoned = 0;
  struct DataFlip {
    uint64_t cycle;
    int granule;
    int bits;
    uint64_t stored_lo;
    uint64_t stored_hi;
    bool poisoned;
  };
  std::map<std::pair<int, int>, std::vector<DataFlip>> data_flips;  // by (bank, row)

  // Every flip with what the ports showed around it, for the cases that the counters do not account for
  struct FlipRecord {
    uint64_t cycle;
    ArrayKind kind;
    int bank;
    int row;
    int bits;
    int bit[2];
    Bits stored;
    int64_t prev_read_row = -1;
    uint64_t prev_read_cycle = 0;
    int64_t next_read_row = -1;
    uint64_t next_read_cycle = 0;
    int64_t write_after = -1;
    uint32_t written_words = 0;
    bool repeat = false;  // a single flip in a data-buffer row that already waited for its write-back
  };
  std::vector<FlipRecord> flips;
  struct LastRead {
    int64_t row = -1;
    uint64_t cycle = 0;
    int64_t prev_row = -1;
    uint64_t prev_cycle = 0;
    std::vector<size_t> open;
  };
  std::map<const SramArray*, LastRead> last_read;
  RowWriteBacks db_write_backs;

  // Register samples taken through APB while the traffic runs
  struct Sample {
    uint64_t cycle;
    uint64_t value;
  };
  static constexpr int SAMPLED = 10;
  std::vector<Sample> samples[SAMPLED];
  bool sampling = false;
  int sample_next = 0, sample_pending = -1;
  uint32_t sample_value = 0;

  std::vector<std::string> mismatches;
  std::set<uint64_t> fenced_sets;
  std::set<uint64_t> lost_lines;
  uint64_t poisoned_reads = 0, clean_reads = 0;

  uint32_t ce[EHN_CE_SOURCES] = {};
  uint32_t status[EHN_ERR_SOURCES] = {};
  uint32_t slice_status = 0;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    uint64_t base = cfg.region_base >> 6;
    for (int k = 0; k < 20; k++) cfg.footprint.push_back(base + 7 + (uint64_t)k * cfg.slc_sets);
    for (int i = 0; i < 40; i++) cfg.footprint.push_back(region_line(cfg, 700 + 53 * i));
    cfg.num_rnf = 32;
    cfg.num_rni = 4;
    cfg.max_outstanding = 3;
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
    cfg.flip1_in = 1000;
    cfg.flip2_in = 20000;
    cfg.progress_every = 20000;
  }

  // Register sampled for a flip: the corrected-error counter for one bit, the error record for two
  static int sampled_reg(ArrayKind k, int bits) {
    static const int ce_of[ARR_COUNT] = {EHN_CE_SF,   EHN_CE_PLRU,     EHN_CE_SLC_TAG,
                                         EHN_CE_PLRU, EHN_CE_SLC_DATA, EHN_CE_DB};
    static const int rec_of[ARR_COUNT] = {0, 4, 1, 4, 2, 3};
    return bits == 1 ? ce_of[k] : EHN_CE_SOURCES + rec_of[k];
  }
  static uint32_t sampled_addr(int reg) {
    static const uint32_t sources[5] = {EHN_ERR_SRC_SF, EHN_ERR_SRC_SLC_TAG, EHN_ERR_SRC_SLC_DATA, EHN_ERR_SRC_DB,
                                        EHN_ERR_SRC_PLRU};
    return reg < (int)EHN_CE_SOURCES ? EHN_CE_COUNT(reg) : EHN_ERR_STATUS(sources[reg - EHN_CE_SOURCES]);
  }

  void sample(Env& env) {
    if (sample_pending >= 0 && env.apb.idle()) {
      uint64_t v = sample_pending < (int)EHN_CE_SOURCES ? sample_value & EHN_CE_COUNT_MASK : logged(sample_value);
      samples[sample_pending].push_back({env.now, v});
      sample_pending = -1;
    }
    if (!sampling || sample_pending >= 0 || !env.apb.idle()) return;
    sample_pending = sample_next;
    sample_next = (sample_next + 1) % SAMPLED;
    env.apb.push_read(sampled_addr(sample_pending), &sample_value);
  }

  bool step(Env& env) override {
    sample(env);
    report_stall(env);
    return StepTest::step(env);
  }

  // Show what is outstanding before the harness gives up on a slice that makes no progress
  uint64_t last_completed = 0, last_change = 0;
  bool stall_shown = false, status_shown = false;
  uint32_t stall_status = 0;
  void report_stall(Env& env) {
    uint64_t done = completed(env);
    if (done != last_completed || env.quiesced()) {
      last_completed = done;
      last_change = env.now;
      return;
    }
    if (stall_shown && !status_shown && env.apb.idle()) {
      status_shown = true;
      note("stalled: STATUS %08x", stall_status);
    }
    if (stall_shown || env.now - last_change < env.cfg.watchdog_cycles / 2) return;
    stall_shown = true;
    env.apb.push_read(EHN_STATUS, &stall_status);
    for (auto* list : {&env.rnf, &env.rni})
      for (auto& r : *list)
        for (uint64_t line : env.refm->lines())
          if (r->busy(line)) {
            uint64_t slc_set = line & (uint64_t)(env.cfg.slc_sets - 1), sf_set = line & (uint64_t)(env.cfg.sf_sets - 1);
            note("stalled: RN %u %s line %llx, SLC set %llu%s, SF set %llu%s", r->node_id,
                 req_op_name(r->pending_op(line)), (unsigned long long)line, (unsigned long long)slc_set,
                 fenced_sets.count(slc_set) ? " (took a tag double flip)" : "", (unsigned long long)sf_set,
                 env.sf_exempt_sets.count(sf_set) ? " (took an SF double flip)" : "");
          }
  }

  void watch(Env& env, SramArray* a, ArrayKind kind, int bank) {
    a->on_read = [this, &env, a](int row) {
      LastRead& l = last_read[a];
      for (size_t i : l.open) {
        FlipRecord& f = flips[i];
        if (f.next_read_row < 0 && f.cycle < env.now) {
          f.next_read_row = row;
          f.next_read_cycle = env.now;
        }
      }
      l.prev_row = l.row;
      l.prev_cycle = l.cycle;
      l.row = row;
      l.cycle = env.now;
    };
    auto counted = a->on_flip;
    a->on_flip = [this, &env, a, kind, bank, counted](int row, int bits) {
      LastRead& l = last_read[a];
      FlipRecord f{env.now, kind, bank, row, bits, {a->flip_at[0], a->flip_at[1]}, a->peek(row)};
      f.repeat = kind == ARR_DB && bits == 1 && db_write_backs.last_repeat;
      for (size_t i = l.open.size(); i-- > 0;)
        if (env.now - flips[l.open[i]].cycle > 40) l.open.erase(l.open.begin() + (long)i);
      f.prev_read_row = l.prev_row;
      f.prev_read_cycle = l.prev_cycle;
      l.open.push_back(flips.size());
      flips.push_back(std::move(f));
      if (counted) counted(row, bits);
    };
    auto written = a->on_write;
    a->on_write = [this, &env, a, written](int row, Bits& data) {
      for (size_t i : last_read[a].open) {
        FlipRecord& f = flips[i];
        if (f.row != row || f.write_after >= 0 || env.now - f.cycle > 40) continue;
        f.write_after = (int64_t)(env.now - f.cycle);
        for (int w = 0; w * GRANULE_W < a->width(); w++) {
          int n = std::min(GRANULE_W, a->width() - w * GRANULE_W);
          for (int k = 0; k < n; k += 64) {
            int m = std::min(64, n - k);
            if (data.get(w * GRANULE_W + k, m) != f.stored.get(w * GRANULE_W + k, m)) f.written_words |= 1u << w;
          }
        }
      }
      if (written) written(row, data);
    };
  }

  // Flips that a sampled register had not counted 60 cycles later. The samples of each register are walked in
  // order, and every rise of the deficit (flips older than 60 cycles minus the count) names the flips injected
  // since the previous sample as the candidates for the miss.
  static constexpr uint64_t COUNT_LATENCY = 60;
  std::vector<std::string> uncounted;

  std::string describe(const FlipRecord& f) const {
    std::string where = strprintf("%s bank %d row %d bit %d", ARRAY_NAMES[f.kind], f.bank, f.row, f.bit[0]);
    if (f.bits == 2) where += strprintf("/%d", f.bit[1]);
    std::string after = f.write_after < 0 ? "row not written within 40 cycles"
                                          : strprintf("row written %lld cycles later", (long long)f.write_after);
    if (f.kind == ARR_SLCD && f.write_after >= 0 && (f.written_words >> (f.bit[0] / GRANULE_W) & 1))
      after += ", granule overwritten";
    return strprintf("cycle %llu %s (%s)", (unsigned long long)f.cycle, where.c_str(), after.c_str());
  }

  void explain(Env&) {
    static const char* const REG_NAMES[SAMPLED] = {"CE 0 (SF)",        "CE 1 (SLC tag)",     "CE 2 (SLC data)",
                                                   "CE 3 (data buffer)", "CE 4 (pLRU)",        "SF record",
                                                   "SLC tag record",   "SLC data record",    "data-buffer record",
                                                   "pLRU record"};
    for (int reg = 0; reg < SAMPLED; reg++) {
      std::vector<size_t> mine;
      for (size_t i = 0; i < flips.size(); i++)
        if (sampled_reg(flips[i].kind, flips[i].bits) == reg && !flips[i].repeat) mine.push_back(i);
      const std::vector<Sample>& s = samples[reg];
      uint64_t saturate = reg < (int)EHN_CE_SOURCES ? 0xffff : 256;
      int64_t worst = 0;
      bool over_shown = false;
      size_t next = 0, window_from = 0;
      for (const Sample& k : s) {
        if (k.value >= saturate || k.cycle < COUNT_LATENCY) continue;
        uint64_t due_by = k.cycle - COUNT_LATENCY;
        while (next < mine.size() && flips[mine[next]].cycle < due_by) next++;
        int64_t deficit = (int64_t)next - (int64_t)k.value;
        size_t injected_by_sample = next;
        while (injected_by_sample < mine.size() && flips[mine[injected_by_sample]].cycle < k.cycle)
          injected_by_sample++;
        if (!over_shown && k.value > injected_by_sample) {
          over_shown = true;
          uncounted.push_back(strprintf("%s: %llu counted by cycle %llu, only %zu injected", REG_NAMES[reg],
                                        (unsigned long long)k.value, (unsigned long long)k.cycle, injected_by_sample));
        }
        if (deficit > worst) {
          std::string names;
          for (size_t j = window_from; j < next; j++) names += (names.empty() ? "" : "; ") + describe(flips[mine[j]]);
          uncounted.push_back(strprintf("%s: %lld more not counted by cycle %llu, among: %s", REG_NAMES[reg],
                                        (long long)(deficit - worst), (unsigned long long)k.cycle,
                                        names.empty() ? "no flip of this window" : names.c_str()));
          worst = deficit;
        }
        window_from = next;
      }
    }
    note("uncounted injections, by the sample that showed them: %zu", uncounted.size());
    for (const std::string& u : uncounted) note("  %s", u.c_str());
  }

  // Keep the flips of an SLC data read until a write shows whether a read-modify-write may have covered them
  void data_read_flip(Env& env, int bank, int row, SramArray& a, int bits) {
    int granule = a.flip_at[0] / GRANULE_W;
    const Bits& stored = a.peek(row);
    int set = (row / WAYS) * TAG_BANKS + bank, way = row % WAYS;
    const Bits& tag_row = env.slct[bank]->peek(set / TAG_BANKS);
    uint8_t poison = (uint8_t)tag_row.get(way * SLC_TAG_WAY_W + SLC_TAG_BITS, 8);
    DataFlip f{env.now, granule, bits, stored.get(granule * GRANULE_W, 64),
               stored.get(granule * GRANULE_W + 64, 8), (poison >> granule & 1) != 0};
    if (bits == 2 && f.poisoned) slcd_double_poisoned++;
    data_flips[{bank, row}].push_back(f);
  }

  void data_row_written(Env& env, int bank, int row, const Bits& data) {
    auto it = data_flips.find({bank, row});
    if (it == data_flips.end()) return;
    for (const DataFlip& f : it->second) {
      if (env.now - f.cycle > RMW_WINDOW) continue;
      bool changed = data.get(f.granule * GRANULE_W, 64) != f.stored_lo ||
                     data.get(f.granule * GRANULE_W + 64, 8) != f.stored_hi;
      if (!changed) continue;
      if (f.bits == 1) slcd_single_covered++;
      if (f.bits == 2 && !f.poisoned) slcd_double_covered++;
    }
    data_flips.erase(it);
  }

  // A tag double flip drops the way, which loses the line if it was dirty
  void tag_double_flip(Env& env, int bank, int row, SramArray& a) {
    int way = a.flip_at[0] / SLC_TAG_WAY_W;
    int set = row * TAG_BANKS + bank;
    const Bits& stored = a.peek(row);
    int lo = way * SLC_TAG_WAY_W;
    bool dirty = stored.bit(lo + SLC_TAG_BITS + 8), valid = stored.bit(lo + SLC_TAG_BITS + 9);
    fenced_sets.insert((uint64_t)set);
    if (!valid || !dirty) return;
    uint64_t line = stored.get(lo, SLC_TAG_BITS) << __builtin_ctz(env.cfg.slc_sets) | (uint64_t)set;
    lost_lines.insert(line);
    note("double flip in SLC tag set %d way %d, dirty line %llx may be lost", set, way, (unsigned long long)line);
  }

  void build(Env& env) override {
    // Name the protected words of each row
    for (int b = 0; b < TAG_BANKS; b++) {
      for (int w = 0; w < WAYS; w++) env.sf[b]->words.push_back({w * SF_WAY_W, SF_WAY_W});
      for (int w = 0; w < WAYS; w++) env.slct[b]->words.push_back({w * SLC_TAG_WAY_W, SLC_TAG_WAY_W});
      for (int g = 0; g < 8; g++) env.slcd[b]->words.push_back({g * GRANULE_W, GRANULE_W});
    }
    for (int b = 0; b < 2; b++) {
      for (int g = 0; g < 4; g++) env.db[b]->words.push_back({g * GRANULE_W, GRANULE_W});
      env.db[b]->words.push_back({4 * GRANULE_W, DB_ROW_W - 4 * GRANULE_W});
    }

    // Count every injection, with the side effects that the checks need
    auto count = [this](ArrayKind k, int bits) { (bits == 2 ? dual : single)[k]++; };
    for (int b = 0; b < TAG_BANKS; b++) {
      env.sf[b]->on_flip = [this, &env, b, count](int row, int bits) {
        count(ARR_SF, bits);
        if (bits != 2) return;
        env.sf_exempt_sets.insert((uint64_t)row * TAG_BANKS + b);
        note("double flip in an SF read of set %d", row * TAG_BANKS + b);
      };
      SramArray* tag = env.slct[b].get();
      tag->on_flip = [this, &env, b, tag, count](int row, int bits) {
        count(ARR_SLCT, bits);
        if (bits == 2) tag_double_flip(env, b, row, *tag);
      };
      SramArray* data = env.slcd[b].get();
      data->on_flip = [this, &env, b, data, count](int row, int bits) {
        count(ARR_SLCD, bits);
        data_read_flip(env, b, row, *data, bits);
      };
      data->on_write = [this, &env, b](int row, Bits& written) { data_row_written(env, b, row, written); };
    }
    env.sfp->on_flip = [count](int, int bits) { count(ARR_SFP, bits); };
    env.slcp->on_flip = [count](int, int bits) { count(ARR_SLCP, bits); };
    for (int b = 0; b < 2; b++) env.db[b]->on_flip = [count](int, int bits) { count(ARR_DB, bits); };
    for (int b = 0; b < TAG_BANKS; b++) {
      watch(env, env.sf[b].get(), ARR_SF, b);
      watch(env, env.slct[b].get(), ARR_SLCT, b);
      watch(env, env.slcd[b].get(), ARR_SLCD, b);
    }
    watch(env, env.sfp.get(), ARR_SFP, 0);
    watch(env, env.slcp.get(), ARR_SLCP, 0);
    for (int b = 0; b < 2; b++) watch(env, env.db[b].get(), ARR_DB, b);
    for (int b = 0; b < 2; b++) db_write_backs.watch(*env.db[b]);

    // Enable the scrubber through the drain handshake, then run the traffic
    then("", [](Env& e) { return !e.in_reset(); });
    act("", [](Env& e) { e.start_config(); });
    wait_for("register programming", [](Env& e) { return e.config_done(); }, 400000);
    act("scrubber on, one step every 16 cycles", [](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_SCRUB_INTERVAL, SCRUB_INTERVAL);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | EHN_CTRL_SCRUB_EN);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_SCRUB_EN);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_SCRUB_EN);
      e.apb.push_check(EHN_SCRUB_INTERVAL, EHN_SCRUB_INTERVAL_MASK, SCRUB_INTERVAL);
    });
    wait_apb();
    act("traffic starts with bit flips in every array", [this](Env& e) {
      sampling = true;
      traffic(e, true);
    });
    wait_cycles(cycles);
    act("traffic stops", [this](Env& e) {
      sampling = false;
      traffic(e, false);
    });
    wait_quiet();

    // Stop the flips and let the last scrub steps finish before the counters are read
    act("every request completed, reading the counters and records", [this](Env& e) {
      check_all_completed(e);
      e.cfg.flip1_in = 0;
      e.cfg.flip2_in = 0;
    });
    wait_cycles(200);
    act("", [this](Env& e) {
      for (uint32_t c = 0; c < EHN_CE_SOURCES; c++) e.apb.push_read(EHN_CE_COUNT(c), &ce[c]);
      for (uint32_t s = 0; s < EHN_ERR_SOURCES; s++) e.apb.push_read(EHN_ERR_STATUS(s), &status[s]);
      e.apb.push_read(EHN_STATUS, &slice_status);
    });
    wait_apb();
    act("", [this](Env& e) {
      check_counts(e);
      explain(e);
      for (uint32_t s : {EHN_ERR_SRC_SF, EHN_ERR_SRC_SLC_TAG, EHN_ERR_SRC_SLC_DATA, EHN_ERR_SRC_DB, EHN_ERR_SRC_PLRU,
                         EHN_ERR_SRC_MEM})
        e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    act("", [this](Env& e) { forget_lost_lines(e); });
    epilogue();

    // Fail on the counts only now, so that the drain and the memory compare still run
    act("", [this](Env& e) { print_figure(e); });
    act("", [this](Env&) {
      std::string all;
      for (const std::string& m : mismatches) all += (all.empty() ? "" : "; ") + m;
      if (all.empty()) return;
      const size_t shown = 12;
      all += strprintf(". Uncounted injections (%zu, the first %zu):", uncounted.size(),
                       std::min(shown, uncounted.size()));
      for (size_t i = 0; i < uncounted.size() && i < shown; i++) all += " [" + uncounted[i] + "]";
      fail("%s", all.c_str());
    });
  }

  void check_all_completed(Env& env) {
    for (auto* list : {&env.rnf, &env.rni})
      for (auto& r : *list)
        if (r->outstanding()) fail("RN %u still has %d requests outstanding", r->node_id, r->outstanding());
  }

  // Memory may be older than a lost dirty line, so the end-of-test compare leaves those lines out
  void forget_lost_lines(Env& env) {
    for (uint64_t line : lost_lines) env.refm->make_invalid_done(line);
  }

  // Errors that a record has seen: the first, then the overflow count, which saturates at 255
  static uint64_t logged(uint32_t s) {
    if (!(s & EHN_ERR_STATUS_VALID)) return 0;
    return 1 + (s >> EHN_ERR_STATUS_OVF_SHIFT & EHN_ERR_STATUS_OVF_MASK);
  }

  void compare(const char* what, uint64_t expected, uint64_t seen, uint64_t saturate) {
    bool ok = expected >= saturate ? seen == saturate : seen == expected;
    note("  %-34s expected %6llu  slice %6llu%s", what, (unsigned long long)expected, (unsigned long long)seen,
         ok ? "" : "  MISMATCH");
    if (!ok) mismatches.push_back(strprintf("%s: the slice shows %llu, the injections give %llu", what,
                                            (unsigned long long)seen, (unsigned long long)expected));
  }

  // The SLC data array gives a range, because the ports do not show which granules a write covered whole
  void compare_range(const char* what, uint64_t low, uint64_t high, uint64_t seen) {
    bool ok = seen >= low && seen <= high;
    note("  %-34s expected %6llu to %llu  slice %6llu%s", what, (unsigned long long)low, (unsigned long long)high,
         (unsigned long long)seen, ok ? "" : "  MISMATCH");
    if (!ok)
      mismatches.push_back(strprintf("%s: the slice shows %llu, the injections give %llu to %llu", what,
                                     (unsigned long long)seen, (unsigned long long)low, (unsigned long long)high));
  }

  void check_counts(Env&) {
    note("injections per array (reads returned to the slice):");
    for (int k = 0; k < ARR_COUNT; k++)
      note("  %-12s single %6llu  double %4llu", ARRAY_NAMES[k], (unsigned long long)single[k],
           (unsigned long long)dual[k]);
    note("  SLC data flips in granules that the next write changed: single %llu, double %llu; double flips in poisoned "
         "granules %llu",
         (unsigned long long)slcd_single_covered, (unsigned long long)slcd_double_covered,
         (unsigned long long)slcd_double_poisoned);

    for (int k = 0; k < ARR_COUNT; k++)
      if (single[k] == 0) fail("no single flip was injected in the %s array", ARRAY_NAMES[k]);

    note("corrected-error counters:");
    compare("SF (CE 0)", single[ARR_SF], ce[EHN_CE_SF] & EHN_CE_COUNT_MASK, 0xffff);
    compare("SLC tag (CE 1)", single[ARR_SLCT], ce[EHN_CE_SLC_TAG] & EHN_CE_COUNT_MASK, 0xffff);
    compare_range("SLC data (CE 2)", single[ARR_SLCD] - slcd_single_covered, single[ARR_SLCD],
                  ce[EHN_CE_SLC_DATA] & EHN_CE_COUNT_MASK);
    note("  data-buffer single flips in rows already waiting for their write-back, counted once: %llu",
         (unsigned long long)db_write_backs.repeats);
    compare("data buffer (CE 3)", single[ARR_DB] - db_write_backs.repeats, ce[EHN_CE_DB] & EHN_CE_COUNT_MASK, 0xffff);
    compare("pLRU (CE 4)", single[ARR_SFP] + single[ARR_SLCP], ce[EHN_CE_PLRU] & EHN_CE_COUNT_MASK, 0xffff);

    note("double-bit errors logged (1 + OVERFLOW of each record):");
    compare("SF record", dual[ARR_SF], logged(status[EHN_ERR_SRC_SF]), 256);
    compare("SLC tag record", dual[ARR_SLCT], logged(status[EHN_ERR_SRC_SLC_TAG]), 256);
    compare_range("SLC data record", dual[ARR_SLCD] - slcd_double_covered - slcd_double_poisoned,
                  std::min<uint64_t>(dual[ARR_SLCD] - slcd_double_poisoned, 256), logged(status[EHN_ERR_SRC_SLC_DATA]));
    compare("data-buffer record", dual[ARR_DB], logged(status[EHN_ERR_SRC_DB]), 256);
    compare("pLRU record", dual[ARR_SFP] + dual[ARR_SLCP], logged(status[EHN_ERR_SRC_PLRU]), 256);

    // Records that no flip may fill
    for (uint32_t s : {EHN_ERR_SRC_LINK, EHN_ERR_SRC_REQ, EHN_ERR_SRC_WDOG, EHN_ERR_SRC_PROTO, EHN_ERR_SRC_VB_WDOG})
      if (status[s] & EHN_ERR_STATUS_VALID) fail("error record %u is valid (status %08x)", s, status[s]);
  }

  void read_checked(Env&, Requester&, const Txn& t) override {
    if (t.rpoison || t.rerr == ERR_DERR)
      poisoned_reads++;
    else
      clean_reads++;
  }

  // Degraded sets and fences are cleared only once no cache holds a line
  void after_flush(Env& env) override {
    env.apb.push_write(EHN_DEGRADE_CLEAR, EHN_DEGRADE_CLEAR_GO);
    env.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO);
  }

  void print_figure(Env& env) {
    uint64_t injected = 0, reads = 0;
    for (int k = 0; k < ARR_COUNT; k++) injected += single[k] + dual[k];
    for (auto* list : {&env.sf, &env.slct, &env.slcd, &env.db})
      for (auto& a : *list) reads += a->reads;
    reads += env.sfp->reads + env.slcp->reads;
    uint64_t corrected = 0;
    for (uint32_t c = 0; c < EHN_CE_SOURCES; c++) corrected += ce[c] & EHN_CE_COUNT_MASK;
    uint64_t double_logged = 0;
    for (uint32_t s : {EHN_ERR_SRC_SF, EHN_ERR_SRC_SLC_TAG, EHN_ERR_SRC_SLC_DATA, EHN_ERR_SRC_DB, EHN_ERR_SRC_PLRU})
      double_logged += logged(status[s]);
    note("recovery figure over %llu cycles:", (unsigned long long)cycles);
    note("  SRAM reads                     %llu", (unsigned long long)reads);
    note("  flips injected                 %llu", (unsigned long long)injected);
    note("  corrections counted by slice   %llu", (unsigned long long)corrected);
    note("  double-bit errors logged       %llu", (unsigned long long)double_logged);
    note("  reads delivered clean          %llu", (unsigned long long)clean_reads);
    note("  reads delivered poisoned       %llu", (unsigned long long)poisoned_reads);
    note("  fenced sets                    %zu%s", fenced_sets.size(),
         slice_status & EHN_STATUS_FENCE_ALL ? " (table overflowed, whole SLC fenced)" : "");
    note("  degraded sets                  %zu", env.sf_exempt_sets.size());
    note("  dirty lines possibly lost      %zu", lost_lines.size());
    note("  data-buffer rows written back  %llu", (unsigned long long)db_write_backs.count);
    note("  data-buffer rows rewritten     %llu", (unsigned long long)db_write_backs.rewritten);
    note("  data-buffer rows not written   %zu", db_write_backs.unwritten());
  }
};

// One bit flipped in a data-buffer row of an SLC fill line, which stays allocated after its CompData is sent.
// The requester's copy is not cached, so the second read of the line is served from the SLC.
struct DbRowWriteBackTest : StepTest {
  static constexpr int FLIP_GRANULE = 1;
  static constexpr int FLIP_BIT = 9;

  // Row under watch: the first write of the armed beat's memory data
  bool armed = false;
  int beat = 0;
  LineData memory_data;
  int row = -1;
  Bits good;
  struct Access {
    uint64_t cycle;
    bool write;
    bool intact;  // the row's granules held the data as written, before the flip
  };
  std::vector<Access> accesses;
  bool closed = false;
  uint32_t ce_count = 0;

  // Report a finding and go on, so that every check of the case runs; the test fails at its end
  void problem(const std::string& text) {
    note("ERROR (reported at the end): %s", text.c_str());
    if (deferred_failure.empty()) deferred_failure = text;
  }

  void configure(Config& cfg) override {
    cfg.num_rnf = 2;
    cfg.num_rni = 1;
    cfg.footprint = {spare_line(cfg, 40), spare_line(cfg, 41)};
  }

  void start(Env& env) override {
    for (int b = 0; b < 2; b++) {
      env.db[b]->on_write = [this, &env, b](int r, Bits& data) {
        if (armed && b == beat && db_row_holds(data, memory_data.b + 32 * b)) {
          armed = false;
          row = r;
          good = data;
          data.flip(FLIP_GRANULE * GRANULE_W + FLIP_BIT);
          accesses.clear();
          closed = false;
          return;
        }
        if (b != beat || r != row || closed) return;
        bool intact = db_granules_equal(data, good);
        accesses.push_back({env.now, true, intact});
        if (!intact) closed = true;
      };
      env.db[b]->on_read = [this, &env, b](int r) {
        if (b != beat || r != row || closed) return;
        accesses.push_back({env.now, false, db_granules_equal(env.db[b]->peek(r), good)});
      };
    }
    StepTest::start(env);
  }

  // The error is counted once, at the read that found it
  void expect_count(int b, const char* when) {
    act("", [this, b, when](Env&) {
      uint32_t n = ce_count & EHN_CE_COUNT_MASK;
      note("beat %d: data-buffer corrected-error count %u %s", b, n, when);
      if (n != 1) problem(strprintf("beat %d: corrected-error count %u, expected 1", b, n));
    });
  }

  void round(int b, uint64_t x) {
    act(b ? "beat 1: ReadOnce miss filled into the SLC, one bit flipped in the data-buffer row of the memory data"
          : "beat 0: ReadOnce miss filled into the SLC, one bit flipped in the data-buffer row of the memory data",
        [this, b, x](Env& e) {
          beat = b;
          memory_data = e.mem->line(x);
          row = -1;
          armed = true;
          e.apb.push_write(EHN_CE_COUNT(EHN_CE_DB), 0);
          e.apb.push_check(EHN_CE_COUNT(EHN_CE_DB), EHN_CE_COUNT_MASK, 0);
        });
    wait_apb();
    act("", [x](Env& e) {
      if (e.rnf[0]->issue(REQ_READ_ONCE, x, false, 0) < 0)
        fail("ReadOnce to line %llx not issued", (unsigned long long)x);
    });
    wait_quiet();
    act("", [this, b](Env& e) {
      closed = true;
      if (row < 0) {
        fail("beat %d: the memory data was written into no data-buffer row", b);
        return;
      }
      std::string trace;
      for (auto& a : accesses) {
        char text[48];
        std::snprintf(text, sizeof text, " %s%s", a.write ? "W" : "R", a.intact ? "" : "*");
        trace += text;
      }
      note("beat %d: row %d, accesses after the flip (* row not as written):%s", b, row, trace.c_str());

      // First read finds the flip, a write puts the row back, and a later read finds it intact
      size_t first_read = accesses.size(), write_back = accesses.size();
      for (size_t i = 0; i < accesses.size(); i++)
        if (!accesses[i].write) {
          first_read = i;
          break;
        }
      if (first_read == accesses.size()) {
        problem(strprintf("beat %d: the row was never read after the flip", b));
        return;
      }
      for (size_t i = first_read + 1; i < accesses.size(); i++)
        if (accesses[i].write) {
          if (accesses[i].intact) write_back = i;
          break;
        }
      if (write_back == accesses.size()) {
        problem(strprintf("beat %d: the corrected row was not written back after the read that corrected it", b));
      } else {
        note("beat %d: corrected row written back %llu cycles after the read", b,
             (unsigned long long)(accesses[write_back].cycle - accesses[first_read].cycle));
        int later = 0;
        for (size_t i = write_back + 1; i < accesses.size() && !accesses[i].write; i++) {
          later++;
          if (!accesses[i].intact) problem(strprintf("beat %d: a read after the write-back found the row changed", b));
        }
        note("beat %d: %d reads of the row after the write-back, before it was rewritten", b, later);
      }
      e.apb.push_read(EHN_CE_COUNT(EHN_CE_DB), &ce_count);
    });
    wait_apb();
    expect_count(b, "after the first read");

    // The SLC copy, read back by another requester, is checked against the reference model
    act("", [x](Env& e) {
      if (e.rni[0]->issue(REQ_READ_ONCE, x, false, 0) < 0)
        fail("ReadOnce to line %llx not issued", (unsigned long long)x);
    });
    wait_quiet();
    act("", [this](Env& e) { e.apb.push_read(EHN_CE_COUNT(EHN_CE_DB), &ce_count); });
    wait_apb();
    expect_count(b, "after the SLC copy was read back and checked against the reference model");
  }

  void build(Env& env) override {
    prologue(0);
    round(0, env.cfg.footprint[0]);
    round(1, env.cfg.footprint[1]);
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    epilogue();
  }
};

TestRegistration reg_recovery("recovery", maker<RecoveryTest>());
TestRegistration reg_db_row_write_back("db-row-writeback", maker<DbRowWriteBackTest>());

}  // namespace

}  // namespace ehn
