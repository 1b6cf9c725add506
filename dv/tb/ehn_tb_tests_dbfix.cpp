// Corrected data-buffer rows and their write-back

#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>
#include <string>

#include "ehn_tb_arrays.h"
#include "ehn_tb_direct.h"

namespace ehn {

namespace {

enum class FixCase { WAITING, REREAD, RACE, SECOND_FLIP, REREAD_COUNT };

// Fixed memory latency, so that the fill data of one burst arrives back to back
constexpr int MEM_LATENCY = 60;

// A write of a row with the data of an episode closed by a rewrite, this soon after the rewrite, is taken as a
// write-back that should have been dropped
constexpr uint64_t STALE_WINDOW = 64;

// A corrected row not written back this long after its correction is no longer taken as waiting, because its
// line may have been freed
constexpr uint64_t WAIT_WINDOW = 16;

// The specification gives no latency for the write-back. The checks take a corrected row as overdue only once
// its bank had a cycle free of writes at least this many cycles after the correcting read, while its line was
// still in use: before a later read of the row, or within the grace period after a single read. The delay
// leaves room for a write-back pipeline of several stages.
constexpr uint64_t WRITE_BACK_DELAY = 8;
constexpr uint64_t SINGLE_READ_GRACE = 8;

// Partial write data, in cycles after CompDBIDResp by line, so that the owner's snoop data reaches the row
// before it on some lines and after it on others
constexpr int PARTIAL_DATA_DELAY[4] = {0, 4, 12, 20};

// Bytes of the partial writes
constexpr uint64_t PARTIAL_MASK = 0x00ff00ff00ff00ffull;

// Rounds of the reread and second-flip sweeps, and the step of the hit burst's delay
constexpr int SWEEP_ROUNDS = 12;
constexpr int SWEEP_STEP = 4;

// Rounds of fills whose rows take a second flip in another granule, and the cycles between two fills
constexpr int COUNT_ROUNDS = 4;
constexpr uint64_t COUNT_SPACING = 100;

// One upset data-buffer row, from the write that stored it until the next write of the row
struct Episode {
  int bank = 0;
  int row = 0;
  uint64_t line = 0;
  std::string source;
  bool must_write_back = false;
  Bits good;
  int granule = 0;
  int bit[2] = {-1, -1};
  bool second_wanted = false;
  bool second_due = false;
  int other_granule = -1;  // granule of a second flip that stays correctable, -1 for none
  int reads_other = 0;     // reads that found that flip
  uint64_t other_last_at = 0;
  int reads_clean = 0, reads_corrected = 0, reads_uncorrectable = 0;
  uint64_t first_corrected_at = 0, first_uncorrectable_at = 0, last_read_at = 0;
  int waiting_at_correction = 0;  // corrected rows of the bank that waited when this one was found
  enum Outcome { OPEN, WRITTEN_BACK, REWRITTEN } outcome = OPEN;
  uint64_t closed_at = 0;
};

// Data that the next write of a bank will carry, for the row to upset
struct Armed {
  int bank;
  LineData data;
  uint64_t line;
  std::string source;
  bool must_write_back;
  bool second_flip;
};

struct DbFixTest : StepTest {
  const FixCase which;

  std::vector<Armed> armed;
  std::vector<Episode> episodes;
  std::map<std::pair<int, int>, size_t> open;  // (bank, row) to its open episode
  int episode_base = 0;                        // first episode of the current round
  uint64_t next_upset = 0;
  int max_waiting[2] = {0, 0};
  std::vector<std::string> row_errors;

  uint32_t ce_count = 0;
  uint64_t corrected_rows = 0, written_back = 0, rewritten = 0, freed = 0, reread = 0, uncorrectable_rows = 0;
  uint64_t rounds_reached = 0, busy_drops = 0;
  uint64_t second_counted = 0, found_by_reread = 0;

  explicit DbFixTest(FixCase c) : which(c) {}

  void problem(const std::string& text) {
    note("ERROR (reported at the end): %s", text.c_str());
    if (deferred_failure.empty()) deferred_failure = text;
  }

  void configure(Config& cfg) override {
    idle_link(cfg);
    cfg.num_rnf = 16;
    cfg.num_rni = 2;
    cfg.mem_lat_min = MEM_LATENCY;
    cfg.mem_lat_max = MEM_LATENCY;
    cfg.flip1_in = 0;
    cfg.flip2_in = 0;
    cfg.allow_irq = true;
    cfg.accept_data_errors = which == FixCase::SECOND_FLIP;
    cfg.mem_accept_poison = which == FixCase::SECOND_FLIP;
    cfg.footprint = {spare_line(cfg, 0)};
  }

  // Lines of one round, each in its own SF set and away from the other rounds
  static uint64_t fresh_line(const Config& cfg, int round, int k) { return region_line(cfg, 6000 + 64 * round + k); }
  static uint64_t fresh_line(const Env& e, int round, int k) { return fresh_line(e.cfg, round, k); }

  static int flipped_in(const Bits& stored, const Episode& ep, int granule) {
    int n = 0;
    for (int i = granule * GRANULE_W; i < (granule + 1) * GRANULE_W; i++) n += stored.bit(i) != ep.good.bit(i);
    return n;
  }
  static int flipped_in(const Bits& stored, const Episode& ep) { return flipped_in(stored, ep, ep.granule); }

  void arm(int bank, const LineData& data, uint64_t line, const std::string& source, bool must, bool second = false) {
    armed.push_back({bank, data, line, source, must, second});
  }

  int waiting(const Env& env, int bank) const {
    int n = 0;
    for (auto& kv : open) {
      const Episode& ep = episodes[kv.second];
      n += ep.bank == bank && ep.reads_corrected > 0 && env.now - ep.first_corrected_at <= WAIT_WINDOW;
    }
    return n;
  }

  std::set<uint64_t> write_cycles[2];

  // First cycle from the given one in which the bank took no write
  uint64_t first_free(int bank, uint64_t from) const {
    while (write_cycles[bank].count(from)) from++;
    return from;
  }

  void row_written(Env& env, int bank, int row, Bits& data) {
    write_cycles[bank].insert(env.now);

    // Close the row's open episode
    auto it = open.find({bank, row});
    if (it != open.end()) {
      Episode& ep = episodes[it->second];
      ep.closed_at = env.now;
      ep.outcome = db_granules_equal(data, ep.good) ? Episode::WRITTEN_BACK : Episode::REWRITTEN;
      if (ep.outcome == Episode::WRITTEN_BACK && !(data == ep.good))
        row_errors.push_back("bank " + std::to_string(bank) + " row " + std::to_string(row) + ": line " +
                             hex(ep.line) + " written back with its data but other byte enables or poison");
      open.erase(it);
    }

    // Flag a stale write-back after a rewrite of the row
    for (size_t i = episode_base; i < episodes.size(); i++) {
      const Episode& ep = episodes[i];
      if (ep.bank != bank || ep.row != row || ep.outcome != Episode::REWRITTEN || env.now == ep.closed_at) continue;
      if (env.now - ep.closed_at > STALE_WINDOW || !db_granules_equal(data, ep.good)) continue;
      char text[160];
      std::snprintf(text, sizeof text,
                    "bank %d row %d: the corrected data of line %llx written %llu cycles after the row was rewritten",
                    bank, row, (unsigned long long)ep.line, (unsigned long long)(env.now - ep.closed_at));
      row_errors.push_back(text);
    }

    // Upset a data bit of the row that takes armed data
    for (size_t a = 0; a < armed.size(); a++) {
      if (armed[a].bank != bank || !db_row_holds(data, armed[a].data.b + 32 * bank)) continue;
      Episode ep;
      ep.bank = bank;
      ep.row = row;
      ep.line = armed[a].line;
      ep.source = armed[a].source;
      ep.must_write_back = armed[a].must_write_back;
      ep.second_wanted = armed[a].second_flip;
      ep.good = data;
      ep.granule = (int)(next_upset % 4);
      ep.bit[0] = ep.granule * GRANULE_W + (int)(5 + 7 * next_upset % 59);
      ep.bit[1] = ep.granule * GRANULE_W + (int)(ep.bit[0] % GRANULE_W + 1) % 64;
      if (which == FixCase::REREAD_COUNT) {
        ep.other_granule = (ep.granule + 1) % 4;
        ep.bit[1] = ep.other_granule * GRANULE_W + (ep.bit[0] % GRANULE_W + 17) % 64;
      }
      next_upset++;
      data.flip(ep.bit[0]);
      open[{bank, row}] = episodes.size();
      episodes.push_back(ep);

      // Drop the other data that the line's row could have taken
      uint64_t line = armed[a].line;
      armed.erase(std::remove_if(armed.begin(), armed.end(),
                                 [line, bank](const Armed& x) { return x.line == line && x.bank == bank; }),
                  armed.end());
      break;
    }
  }

  void row_read(Env& env, int bank, int row) {
    auto it = open.find({bank, row});
    if (it == open.end()) return;
    Episode& ep = episodes[it->second];
    ep.last_read_at = env.now;
    if (ep.other_granule >= 0 && flipped_in(env.db[bank]->peek(row), ep, ep.other_granule)) {
      ep.reads_other++;
      ep.other_last_at = env.now;
    }
    int bits = flipped_in(env.db[bank]->peek(row), ep);
    if (bits == 0) {
      ep.reads_clean++;
    } else if (bits == 1) {
      if (!ep.reads_corrected) {
        ep.first_corrected_at = env.now;
        ep.waiting_at_correction = waiting(env, bank);
        max_waiting[bank] = std::max(max_waiting[bank], ep.waiting_at_correction + 1);
        ep.second_due = ep.second_wanted;
      }
      ep.reads_corrected++;
    } else {
      if (!ep.reads_uncorrectable) ep.first_uncorrectable_at = env.now;
      ep.reads_uncorrectable++;
    }
  }

  void start(Env& env) override {
    for (int b = 0; b < 2; b++) {
      env.db[b]->on_write = [this, &env, b](int row, Bits& data) { row_written(env, b, row, data); };
      env.db[b]->on_read = [this, &env, b](int row) { row_read(env, b, row); };
    }
    StepTest::start(env);
  }

  // Upset a second bit, in the granule of the first, a cycle after the read that corrected the row
  bool step(Env& env) override {
    for (auto& kv : open) {
      Episode& ep = episodes[kv.second];
      if (!ep.second_due || env.now <= ep.first_corrected_at) continue;
      ep.second_due = false;
      env.db[ep.bank]->upset(ep.row, ep.bit[1]);
    }
    return StepTest::step(env);
  }

  void clear_count() {
    act("", [this](Env& e) {
      episode_base = (int)episodes.size();
      e.apb.push_write(EHN_CE_COUNT(EHN_CE_DB), 0);
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_DB), EHN_CE_COUNT_MASK, 0);
    });
    wait_apb();
  }

  void issue(Env&, Requester* rn, int op, uint64_t line) {
    if (rn->issue(op, line, op == REQ_READ_SHARED, 0) < 0)
      fail("RN %u: %s to line %llx not issued", rn->node_id, req_op_name(op), (unsigned long long)line);
  }

  // Issue ReadOnce misses whose memory data the SLC allocates
  void fills(Env& e, int round, int first, int count, int bank, bool second = false) {
    for (int k = 0; k < count; k++) {
      uint64_t x = fresh_line(e, round, first + k);
      arm(bank, e.mem->line(x), x, "SLC fill", true, second);
      Requester* rn = k % 4 == 3 ? e.rni[0].get() : e.rnf[(first + k) % 8].get();
      issue(e, rn, REQ_READ_ONCE, x);
    }
  }

  // Check the episodes of the round against the counter and the rules
  void check_round(const std::string& what) {
    wait_quiet();
    act("", [this](Env& e) { e.apb.push_read(EHN_CE_COUNT(EHN_CE_DB), &ce_count); });
    wait_apb();
    act("", [this, what](Env& e) {
      uint64_t expected = 0, found_by_demand = 0;
      bool reached = false;
      for (size_t i = episode_base; i < episodes.size(); i++) {
        Episode& ep = episodes[i];
        static const char* const OUTCOMES[] = {"never written again", "written back", "rewritten"};
        note("  bank %d row %2d line %llx (%s): reads %d clean, %d corrected, %d uncorrectable; %s%s", ep.bank, ep.row,
             (unsigned long long)ep.line, ep.source.c_str(), ep.reads_clean, ep.reads_corrected,
             ep.reads_uncorrectable, OUTCOMES[ep.outcome],
             ep.outcome != Episode::OPEN && ep.reads_corrected
                 ? (" " + std::to_string(ep.closed_at - ep.first_corrected_at) + " cycles after the correction").c_str()
                 : "");
        if (ep.other_granule >= 0)
          note("    second flip in granule %d found by %d reads%s", ep.other_granule, ep.reads_other,
               ep.reads_other == 1 && ep.other_last_at == ep.last_read_at && ep.outcome == Episode::WRITTEN_BACK
                   ? ", only by the re-read before the write-back"
                   : "");
        if (ep.reads_corrected) {
          expected++;
          corrected_rows++;
        }

        // A second flip in another granule is a second error of the row. One that only the re-read before the
        // write-back found must be counted. One that a demand read found first is taken either way, because the
        // specification counts a row once however many reads find it.
        bool reread_only =
            ep.reads_other == 1 && ep.other_last_at == ep.last_read_at && ep.outcome == Episode::WRITTEN_BACK;
        if (ep.reads_other) second_counted++;
        if (reread_only) {
          expected++;
          found_by_reread++;
        } else if (ep.reads_other) {
          found_by_demand++;
        }
        if (ep.reads_uncorrectable) uncorrectable_rows++;
        written_back += ep.outcome == Episode::WRITTEN_BACK;
        rewritten += ep.outcome == Episode::REWRITTEN;
        freed += ep.outcome == Episode::OPEN;
        if (ep.reads_corrected > 1) reread++;
        reached |= which == FixCase::REREAD         ? ep.reads_corrected > 1
                   : which == FixCase::SECOND_FLIP  ? ep.reads_uncorrectable > 0
                   : which == FixCase::REREAD_COUNT ? reread_only
                                                    : true;
        if (!ep.reads_corrected && !ep.reads_uncorrectable)
          problem("line " + hex(ep.line) + ": the upset row was never read while upset");
        if (ep.must_write_back && ep.reads_corrected && !ep.reads_uncorrectable &&
            ep.outcome != Episode::WRITTEN_BACK) {
          uint64_t free_at = first_free(ep.bank, ep.first_corrected_at + WRITE_BACK_DELAY);
          uint64_t in_use = ep.last_read_at > ep.first_corrected_at
                                ? ep.last_read_at
                                : ep.first_corrected_at + WRITE_BACK_DELAY + SINGLE_READ_GRACE;
          if (free_at < in_use) {
            std::string use = ep.last_read_at > ep.first_corrected_at
                                  ? "the row was read again " +
                                        std::to_string(ep.last_read_at - ep.first_corrected_at) + " cycles after it"
                                  : "the line stays allocated after its read";
            problem("line " + hex(ep.line) + " (" + ep.source + "): the corrected row was not written back, although "
                    "its bank took no write " + std::to_string(free_at - ep.first_corrected_at) +
                    " cycles after the correction and " + use);
          } else {
            busy_drops++;
            note("  its bank took a write in every cycle until the line's last use, so the write-back may be dropped");
          }
        }
        if (ep.outcome == Episode::WRITTEN_BACK && !ep.reads_corrected)
          problem("line " + hex(ep.line) + ": the row was written back before any read corrected it");
        if (ep.outcome == Episode::OPEN && ep.reads_corrected && e.db[ep.bank]->peek(ep.row) == ep.good)
          problem("line " + hex(ep.line) + ": the row changed without a write");
      }
      if (!armed.empty()) {
        std::set<uint64_t> lines;
        for (auto& a : armed) lines.insert(a.line);
        problem(what + ": the data of " + std::to_string(lines.size()) + " lines never reached a data-buffer row");
        armed.clear();
      }
      rounds_reached += reached;
      uint32_t n = ce_count & EHN_CE_COUNT_MASK;
      if (found_by_demand) {
        note("%s: %llu corrected errors and %llu second flips found by a demand read, data-buffer corrected-error "
             "count %u", what.c_str(), (unsigned long long)expected, (unsigned long long)found_by_demand, n);
        if (n < expected || n > expected + found_by_demand)
          problem(what + ": corrected-error count " + std::to_string(n) + ", expected " + std::to_string(expected) +
                  " to " + std::to_string(expected + found_by_demand));
      } else {
        note("%s: %llu corrected errors, data-buffer corrected-error count %u", what.c_str(),
             (unsigned long long)expected, n);
        if (n != expected)
          problem(what + ": corrected-error count " + std::to_string(n) + ", expected " + std::to_string(expected));
      }
      for (auto& s : row_errors) problem(s);
      row_errors.clear();
      open.clear();
    });
  }

  // Check the data-buffer record that the first uncorrectable read of the round leaves, or that none is set.
  // Reads this close to the first may reach the record ahead of it, because the paths that find errors differ.
  static constexpr uint64_t RECORD_SLACK = 8;
  uint32_t record[4] = {};
  bool record_due = false;

  void check_records() {
    act("", [this](Env& e) {
      record_due = false;
      for (size_t i = episode_base; i < episodes.size(); i++) record_due |= episodes[i].reads_uncorrectable > 0;
      if (!record_due) {
        check_error_records(e, 0);
        return;
      }
      e.apb.push_read(EHN_ERR_STATUS(EHN_ERR_SRC_DB), &record[0]);
      e.apb.push_read(EHN_ERR_ADDR_LO(EHN_ERR_SRC_DB), &record[1]);
      e.apb.push_read(EHN_ERR_ADDR_HI(EHN_ERR_SRC_DB), &record[2]);
      e.apb.push_read(EHN_ERR_INFO(EHN_ERR_SRC_DB), &record[3]);
    });
    wait_apb();
    act("", [this](Env& e) {
      if (!record_due) return;
      uint64_t earliest = ~0ull;
      for (size_t i = episode_base; i < episodes.size(); i++)
        if (episodes[i].reads_uncorrectable) earliest = std::min(earliest, episodes[i].first_uncorrectable_at);
      uint64_t addr = record[1] | (uint64_t)(record[2] & EHN_ERR_ADDR_HI_MASK) << 32;
      uint32_t sev = record[0] >> EHN_ERR_STATUS_SEV_SHIFT & EHN_ERR_STATUS_SEV_MASK;
      const Episode* match = nullptr;
      for (size_t i = episode_base; i < episodes.size() && !match; i++) {
        const Episode& ep = episodes[i];
        if (!ep.reads_uncorrectable || ep.first_uncorrectable_at > earliest + RECORD_SLACK) continue;
        uint32_t bad = 1u << (16 + 4 * ep.bank + ep.granule);
        if (addr == e.line_addr(ep.line) && (record[3] >> 24 & 0x3f) == (uint32_t)ep.row && (record[3] & bad))
          match = &ep;
      }
      char text[200];
      std::snprintf(text, sizeof text, "data-buffer record: status %08x, address %llx, info %08x", record[0],
                    (unsigned long long)addr, record[3]);
      note("%s", text);
      if (!(record[0] & EHN_ERR_STATUS_VALID) || sev != EHN_ERR_SEV_UNCORR || !match)
        problem(std::string(text) + ", which names no row that a read found uncorrectable first");
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_SRC(EHN_ERR_SRC_DB), EHN_IRQ_SRC(EHN_ERR_SRC_DB));
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_DB), EHN_ERR_STATUS_VALID);
      check_error_records(e, 0);
    });
    wait_apb();
  }

  // Read every line of the round back from the I/O requester, checked against the reference model
  void read_back(int round, int count) {
    act("", [this, round, count](Env& e) {
      for (int k = 0; k < count; k++) issue(e, e.rni[1].get(), REQ_READ_ONCE, fresh_line(e, round, k));
    });
    wait_quiet();
  }

  static std::string hex(uint64_t v) {
    char text[24];
    std::snprintf(text, sizeof text, "%llx", (unsigned long long)v);
    return text;
  }

  // Several corrected rows of bank 0 waiting at once: fills, lines sent and kept, and atomic operands
  void waiting_round(int round) {
    // Take the kept lines dirty in three caches
    for (int i = 0; i < 3; i++) take_dirty(i, fresh_line(lines_cfg, round, 8 + i));
    wait_quiet();
    clear_count();
    act("burst: 8 fills, 3 snooped dirty lines and 3 atomics, one bit upset in each bank-0 row",
        [this, round](Env& e) {
          fills(e, round, 0, 8, 0);
          for (int i = 0; i < 3; i++) {
            uint64_t x = fresh_line(e, round, 8 + i);
            arm(0, e.rnf[i]->cache().at(x).data, x, "sent and kept", true);
            issue(e, e.rnf[8 + i].get(), REQ_READ_SHARED, x);
          }
          for (int i = 0; i < 3; i++) {
            uint64_t x = fresh_line(e, round, 11 + i);
            LineData operand;
            for (int k = 0; k < 8; k++) operand.b[40 + k] = (uint8_t)(0x11 * (i + 1) + k);
            arm(0, e.mem->line(x), x, "atomic operand", true);
            if (e.rnf[12 + i]->issue_atomic(REQ_ATOMIC_LOAD, x, 40, 3, ATOMIC_ADD, operand) < 0)
              fail("AtomicLoad to line %llx not issued", (unsigned long long)x);
          }
        });
    check_round("round " + std::to_string(round));
    check_records();
    read_back(round, 14);
  }

  // Fills of bank 0 under a burst of SLC hits that take the bank's write port, at a swept delay
  void sweep_round(int round, int delay, bool second) {
    act("", [this, round](Env& e) {
      for (int k = 0; k < 12; k++) issue(e, e.rni[0].get(), REQ_READ_ONCE, fresh_line(e, round, 16 + k));
    });
    wait_quiet();
    clear_count();
    act("", [this, round, delay](Env&) { note("round %d: 4 fills, 12 SLC hits %d cycles later", round, delay); });
    act("", [this, round, second](Env& e) { fills(e, round, 0, 4, 0, second); });
    wait_cycles((uint64_t)delay);
    act("", [this, round](Env& e) {
      for (int k = 0; k < 12; k++) issue(e, e.rnf[4 + k].get(), REQ_READ_ONCE, fresh_line(e, round, 16 + k));
    });
    check_round("round " + std::to_string(round));
    check_records();
    read_back(round, 4);
  }

  // A free and a rewrite racing the write-back: reads freed after their CompData with SLC allocation off, partial
  // writes merged over a corrected row of snoop data, and atomics
  void race_round(int round, bool allocate) {
    for (int k = 10; k < 14; k++) take_dirty(k, fresh_line(lines_cfg, round, k));
    wait_quiet();
    clear_count();
    act(allocate ? "SLC allocation on: fills, atomics, and partial writes merged over snoop data"
                 : "SLC allocation off: reads freed after their CompData, atomics, and partial writes merged over "
                   "snoop data",
        [this, round, allocate](Env& e) {
          for (int k = 0; k < 6; k++) {
            uint64_t x = fresh_line(e, round, k);
            arm(k % 2, e.mem->line(x), x, allocate ? "SLC fill" : "read freed after sending", allocate);
            issue(e, e.rnf[k].get(), REQ_READ_ONCE, x);
          }
          for (int k = 6; k < 10; k++) {
            uint64_t x = fresh_line(e, round, k);
            LineData operand;
            for (int i = 0; i < 4; i++) operand.b[8 * (k - 6) + i] = (uint8_t)(0x5a + k + i);
            arm(0, e.mem->line(x), x, "atomic operand", false);
            static const int OPS[4] = {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_LOAD};
            int op = OPS[k - 6];
            if (e.rnf[k]->issue_atomic(op, x, 8 * (k - 6), 2, ATOMIC_EOR, operand) < 0)
              fail("%s to line %llx not issued", req_op_name(op), (unsigned long long)x);
          }
          for (int k = 10; k < 14; k++) {
            uint64_t x = fresh_line(e, round, k);
            const LineData& owner = e.rnf[k]->cache().at(x).data;
            LineData d, merged;
            for (int i = 0; i < LINE_BYTES; i++) {
              d.b[i] = (uint8_t)(round * 31 + k * 7 + i);
              merged.b[i] = PARTIAL_MASK >> i & 1 ? d.b[i] : owner.b[i];
            }
            arm(1, owner, x, "snoop data, then a partial write merged over it", false);
            arm(1, merged, x, "partial write, then snoop data merged under it", false);
            int id = e.rni[0]->issue(REQ_WRITE_UNIQUE_PTL, x, false, 0);
            if (id < 0) {
              fail("WriteUniquePtl to line %llx not issued", (unsigned long long)x);
              continue;
            }
            e.rni[0]->set_write_data(id, d, PARTIAL_MASK);
          }
        });
    check_round(allocate ? "allocating round" : "non-allocating round");
    check_records();
    read_back(round, 14);
  }

  // Fills of bank 0, far enough apart that the bank is free for each write-back, so that a corrected row is read
  // once more, just before its write-back. A cycle after the read that corrects a row, a bit of another granule
  // flips, which that re-read alone can find.
  void count_round(int round) {
    clear_count();
    act("", [this, round](Env&) { note("round %d: 2 fills of bank 0, a second flip in each row", round); });
    for (int k = 0; k < 2; k++) {
      act("", [this, round, k](Env& e) { fills(e, round, k, 1, 0, true); });
      wait_cycles(COUNT_SPACING);
    }
    check_round("round " + std::to_string(round));
    check_records();
    read_back(round, 2);
  }

  void set_policy(uint32_t policy) {
    act("", [policy](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_GROUP_POLICY, policy_all(policy));
      e.apb.push_check(EHN_GROUP_POLICY, 0xff, policy_all(policy));
      program_drain(e, false);
    });
    wait_apb();
  }

  Config lines_cfg;

  void build(Env& env) override {
    lines_cfg = env.cfg;
    prologue(0);
    int r = 0;
    switch (which) {
      case FixCase::WAITING:
        for (; r < 3; r++) waiting_round(r);
        break;
      case FixCase::REREAD:
      case FixCase::SECOND_FLIP:
        for (; r < SWEEP_ROUNDS; r++) sweep_round(r, MEM_LATENCY - 24 + SWEEP_STEP * r, which == FixCase::SECOND_FLIP);
        break;
      case FixCase::REREAD_COUNT:
        for (; r < COUNT_ROUNDS; r++) count_round(r);
        break;
      case FixCase::RACE:
        act("", [this](Env& e) {
          e.rni[0]->wdata_delay = [this](const Txn& t) {
            return t.op == REQ_WRITE_UNIQUE_PTL ? PARTIAL_DATA_DELAY[t.line % 4] : -1;
          };
        });
        set_policy(EHN_POLICY_NONE);
        race_round(r++, false);
        race_round(r++, false);
        set_policy(EHN_POLICY_ALL);
        race_round(r++, true);
        break;
    }
    act("", [this](Env&) {
      note("%llu corrected rows: %llu written back, %llu rewritten, %llu never written again; %llu read more than "
           "once while corrected, %llu uncorrectable after a second upset",
           (unsigned long long)corrected_rows, (unsigned long long)written_back, (unsigned long long)rewritten,
           (unsigned long long)freed, (unsigned long long)reread, (unsigned long long)uncorrectable_rows);
      note("most corrected rows waiting at once: bank 0 %d, bank 1 %d; write-backs excused by a busy bank %llu",
           max_waiting[0], max_waiting[1], (unsigned long long)busy_drops);
      if (which == FixCase::WAITING && max_waiting[0] < 2)
        problem("no two corrected rows of bank 0 waited for their write-back at once");
      if (which == FixCase::REREAD && !reread) problem("no corrected row was read twice before its write-back");
      if (which == FixCase::SECOND_FLIP && !uncorrectable_rows)
        problem("no row was read after its second upset and before its write-back");
      if (which == FixCase::REREAD || which == FixCase::SECOND_FLIP)
        note("%llu of %d rounds reached the case", (unsigned long long)rounds_reached, SWEEP_ROUNDS);
      if (which == FixCase::REREAD_COUNT) {
        note("%llu second flips found, %llu of them only by the re-read before the write-back; %llu of %d rounds "
             "reached the case", (unsigned long long)second_counted, (unsigned long long)found_by_reread,
             (unsigned long long)rounds_reached, COUNT_ROUNDS);
        if (!found_by_reread) problem("no second flip was found only by the re-read before the write-back");
      }
    });
    epilogue();
  }
};

struct DbFixWaitingTest : DbFixTest {
  DbFixWaitingTest() : DbFixTest(FixCase::WAITING) {}
};
struct DbFixRereadTest : DbFixTest {
  DbFixRereadTest() : DbFixTest(FixCase::REREAD) {}
};
struct DbFixRaceTest : DbFixTest {
  DbFixRaceTest() : DbFixTest(FixCase::RACE) {}
};
struct DbFixSecondFlipTest : DbFixTest {
  DbFixSecondFlipTest() : DbFixTest(FixCase::SECOND_FLIP) {}
};
struct DbFixRereadCountTest : DbFixTest {
  DbFixRereadCountTest() : DbFixTest(FixCase::REREAD_COUNT) {}
};

TestRegistration reg_db_fix_waiting("db-fix-waiting", maker<DbFixWaitingTest>());
TestRegistration reg_db_fix_reread("db-fix-reread", maker<DbFixRereadTest>());
TestRegistration reg_db_fix_race("db-fix-race", maker<DbFixRaceTest>());
TestRegistration reg_db_fix_second_flip("db-fix-second-flip", maker<DbFixSecondFlipTest>());
TestRegistration reg_db_fix_reread_count("db-fix-reread-count", maker<DbFixRereadCountTest>());

}  // namespace

}  // namespace ehn
