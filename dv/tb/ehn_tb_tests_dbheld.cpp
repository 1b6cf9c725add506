// Corrected data-buffer rows of lines held until CompAck

#include <cstdio>
#include <memory>
#include <set>
#include <string>

#include "ehn_tb_arrays.h"
#include "ehn_tb_direct.h"

namespace ehn {

namespace {

// Fixed memory latency, so that the reads of a burst arrive close together
constexpr int MEM_LATENCY = 60;

// CompAcks stay back until the test releases them
constexpr int ACK_HOLD = 1 << 30;

// Cycles from the last completion of a burst to the release of its CompAcks
constexpr uint64_t HOLD_CYCLES = 300;

// Reads of other lines issued while the CompAcks are held
constexpr int FILLERS = 12;

// The specification gives no latency for the write-back. A corrected row is taken as overdue only once its bank
// had a cycle free of writes at least this many cycles after the correcting read, before the CompAck release.
constexpr uint64_t WRITE_BACK_DELAY = 8;

// One upset data-buffer row, from the write that stored it until the next write of the row
struct Upset {
  int bank = 0;
  int row = 0;
  uint64_t line = 0;
  std::string source;
  Bits good;
  int granule = 0;
  int bit = 0;
  int reads_clean = 0, reads_corrected = 0, reads_other = 0;
  uint64_t first_corrected_at = 0;
  std::vector<uint64_t> read_at;
  enum Outcome { OPEN, WRITTEN_BACK, REWRITTEN } outcome = OPEN;
  uint64_t closed_at = 0;
};

// Beat data that the next write of a bank will carry, for the row to upset
struct Armed {
  int bank;
  LineData data;
  uint64_t line;
  std::string source;
};

// A read whose requester holds its CompAck keeps its entry, and so its data-buffer line, until the CompAck
// arrives. One bit is upset in the row of each such line as it is written, and the corrected row must be
// written back while the line is held.
struct DbFixHeldTest : StepTest {
  std::vector<Armed> armed;
  std::vector<Upset> upsets;
  std::map<std::pair<int, int>, size_t> open;
  size_t round_base = 0;
  uint64_t next_upset = 0;
  std::set<uint64_t> write_cycles[2];
  std::set<uint64_t> held;
  uint64_t release_at = 0;
  uint32_t ce_count = 0;
  uint64_t corrected_total = 0, written_back_total = 0;
  int most_waiting = 0;

  void problem(const std::string& text) {
    note("ERROR (reported at the end): %s", text.c_str());
    if (deferred_failure.empty()) deferred_failure = text;
  }

  static std::string hex(uint64_t v) {
    char text[24];
    std::snprintf(text, sizeof text, "%llx", (unsigned long long)v);
    return text;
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
    cfg.snoop_keep = true;
    cfg.footprint = {spare_line(cfg, 0)};
  }

  static uint64_t line_of(const Config& cfg, int round, int k) { return region_line(cfg, 7000 + 64 * round + k); }

  void arm(int bank, const LineData& data, uint64_t line, const std::string& source) {
    armed.push_back({bank, data, line, source});
  }

  uint64_t first_free(int bank, uint64_t from) const {
    while (write_cycles[bank].count(from)) from++;
    return from;
  }

  int waiting(const Env& env, int bank) const {
    int n = 0;
    for (auto& kv : open) {
      const Upset& u = upsets[kv.second];
      n += u.bank == bank && u.reads_corrected > 0 && env.now >= u.first_corrected_at;
    }
    return n;
  }

  void row_written(Env& env, int bank, int row, Bits& data) {
    write_cycles[bank].insert(env.now);
    auto it = open.find({bank, row});
    if (it != open.end()) {
      Upset& u = upsets[it->second];
      u.closed_at = env.now;
      u.outcome = db_granules_equal(data, u.good) ? Upset::WRITTEN_BACK : Upset::REWRITTEN;
      open.erase(it);
    }
    for (size_t a = 0; a < armed.size(); a++) {
      if (armed[a].bank != bank || !db_row_holds(data, armed[a].data.b + 32 * bank)) continue;
      Upset u;
      u.bank = bank;
      u.row = row;
      u.line = armed[a].line;
      u.source = armed[a].source;
      u.good = data;
      u.granule = (int)(next_upset % 4);
      u.bit = u.granule * GRANULE_W + (int)(3 + 11 * next_upset % 61);
      next_upset++;
      data.flip(u.bit);
      open[{bank, row}] = upsets.size();
      upsets.push_back(u);
      armed.erase(armed.begin() + (long)a);
      break;
    }
  }

  void row_read(Env& env, int bank, int row) {
    auto it = open.find({bank, row});
    if (it == open.end()) return;
    Upset& u = upsets[it->second];
    u.read_at.push_back(env.now);
    const Bits& stored = env.db[bank]->peek(row);
    int bits = 0;
    for (int i = u.granule * GRANULE_W; i < (u.granule + 1) * GRANULE_W; i++) bits += stored.bit(i) != u.good.bit(i);
    if (bits == 0) {
      u.reads_clean++;
    } else if (bits == 1) {
      if (!u.reads_corrected) {
        u.first_corrected_at = env.now;
        most_waiting = std::max(most_waiting, waiting(env, bank) + 1);
      }
      u.reads_corrected++;
    } else {
      u.reads_other++;
    }
  }

  void start(Env& env) override {
    for (int b = 0; b < 2; b++) {
      env.db[b]->on_write = [this, &env, b](int row, Bits& data) { row_written(env, b, row, data); };
      env.db[b]->on_read = [this, &env, b](int row) { row_read(env, b, row); };
    }
    for (auto& r : env.rnf) r->comp_ack_delay = [this](const Txn& t) { return held.count(t.line) ? ACK_HOLD : -1; };
    for (auto& r : env.rni) r->comp_ack_delay = [this](const Txn& t) { return held.count(t.line) ? ACK_HOLD : -1; };
    StepTest::start(env);
  }

  void set_policy(uint32_t policy) {
    act("", [policy](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_DIRECT_CTRL, 0);
      e.apb.push_write(EHN_GROUP_POLICY, policy_all(policy));
      e.apb.push_check(EHN_GROUP_POLICY, 0xff, policy_all(policy));
      program_drain(e, false);
    });
    wait_apb();
  }

  void issue(Requester* rn, int op, uint64_t line, bool ack) {
    if (rn->issue(op, line, ack, 0) < 0)
      fail("RN %u: %s to line %llx not issued", rn->node_id, req_op_name(op), (unsigned long long)line);
  }

  void clear_count() {
    act("", [this](Env& e) {
      round_base = upsets.size();
      e.apb.push_write(EHN_CE_COUNT(EHN_CE_DB), 0);
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_DB), EHN_CE_COUNT_MASK, 0);
    });
    wait_apb();
  }

  // Wait until every read of the burst has its data, hold the CompAcks, then release them
  void hold_and_release(int round) {
    wait_for("the burst's completions", [this](Env& e) {
      for (uint64_t line : held) {
        for (auto& r : e.rnf)
          if (r->busy(line)) return false;
        for (auto& r : e.rni)
          if (r->busy(line)) return false;
      }
      return true;
    }, 4000);

    // Reads of other lines while the CompAcks are held, which must take other data-buffer lines
    wait_cycles(HOLD_CYCLES / 3);
    act("12 ReadOnce of other lines while the CompAcks are held", [this, round](Env& e) {
      for (int k = 0; k < FILLERS; k++) issue(e.rni[1].get(), REQ_READ_ONCE, line_of(e.cfg, round, 32 + k), false);
    });
    wait_cycles(HOLD_CYCLES - HOLD_CYCLES / 3);
    act("CompAcks released", [this](Env& e) {
      release_at = e.now;
      for (uint64_t line : held) {
        for (auto& r : e.rnf) r->release_comp_acks(line);
        for (auto& r : e.rni) r->release_comp_acks(line);
      }
      held.clear();
    });
    wait_quiet();
  }

  // Check the round's upset rows against the write-back rule and the counter
  void check_round(const std::string& what) {
    act("", [this](Env& e) { e.apb.push_read(EHN_CE_COUNT(EHN_CE_DB), &ce_count); });
    wait_apb();
    act("", [this, what](Env&) {
      uint64_t corrected = 0;
      for (size_t i = round_base; i < upsets.size(); i++) {
        Upset& u = upsets[i];
        static const char* const OUTCOMES[] = {"never written again", "written back", "rewritten"};
        std::string when;
        if (u.outcome != Upset::OPEN && u.reads_corrected)
          when = " " + std::to_string((long long)u.closed_at - (long long)u.first_corrected_at) +
                 " cycles after the correction";
        if (u.read_at.size() > 1) {
          when += ", reads at +0";
          for (size_t r = 1; r < u.read_at.size(); r++) when += " +" + std::to_string(u.read_at[r] - u.read_at[0]);
        }
        note("  bank %d row %2d line %llx (%s): reads %d clean, %d corrected; %s%s", u.bank, u.row,
             (unsigned long long)u.line, u.source.c_str(), u.reads_clean, u.reads_corrected, OUTCOMES[u.outcome],
             when.c_str());
        if (u.reads_other) problem("line " + hex(u.line) + ": a read found more than the one upset bit");
        if (!u.reads_corrected) {
          problem("line " + hex(u.line) + " (" + u.source + "): the upset row was never read while upset");
          continue;
        }
        corrected++;
        if (u.outcome == Upset::WRITTEN_BACK && u.closed_at < release_at) {
          written_back_total++;
          continue;
        }
        if (u.outcome == Upset::REWRITTEN && u.closed_at < release_at) {
          problem("line " + hex(u.line) + " (" + u.source + "): its row was rewritten with other data " +
                  std::to_string(u.closed_at - u.first_corrected_at) + " cycles after the correction, while the "
                  "line was held for its CompAck");
          continue;
        }
        uint64_t free_at = first_free(u.bank, u.first_corrected_at + WRITE_BACK_DELAY);
        if (free_at < release_at)
          problem("line " + hex(u.line) + " (" + u.source + "): the corrected row was not written back while the "
                  "line was held for its CompAck, although its bank took no write " +
                  std::to_string(free_at - u.first_corrected_at) + " cycles after the correction and the CompAck " +
                  "came " + std::to_string(release_at - u.first_corrected_at) + " cycles after it");
        else
          note("  its bank took a write in every cycle until the CompAck, so the write-back may be dropped");
      }
      corrected_total += corrected;
      uint32_t n = ce_count & EHN_CE_COUNT_MASK;
      note("%s: %llu corrected rows, data-buffer corrected-error count %u", what.c_str(),
           (unsigned long long)corrected, n);
      if (n != corrected)
        problem(what + ": corrected-error count " + std::to_string(n) + ", expected " + std::to_string(corrected));
      if (!armed.empty()) {
        problem(what + ": the data of " + std::to_string(armed.size()) + " beats never reached a data-buffer row");
        armed.clear();
      }
      open.clear();
    });
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
  }

  // Read the round's lines back from an I/O requester, checked against the reference model, and check that
  // the counter did not move for rows already counted
  void read_back(int round, int count) {
    act("", [this, round, count](Env& e) {
      for (int k = 0; k < count; k++) issue(e.rni[1].get(), REQ_READ_ONCE, line_of(e.cfg, round, k), false);
    });
    wait_quiet();
    act("", [this](Env& e) { e.apb.push_read(EHN_CE_COUNT(EHN_CE_DB), &ce_count); });
    wait_apb();
    act("", [this, round](Env&) {
      uint64_t expected = 0;
      for (size_t i = round_base; i < upsets.size(); i++) expected += upsets[i].reads_corrected > 0;
      uint32_t n = ce_count & EHN_CE_COUNT_MASK;
      note("round %d read back: data-buffer corrected-error count %u", round, n);
      if (n != expected)
        problem("round " + std::to_string(round) + ": corrected-error count " + std::to_string(n) +
                " after the read-back, expected " + std::to_string(expected));
    });
  }

  // Policy none: ReadShared and ReadUnique misses served from memory, ReadShared of lines that their dirty
  // owner keeps in SD, and ReadOnce with CompAck from an I/O requester
  void round_memory(int round) {
    Config& c = lines_cfg;
    for (int i = 0; i < 2; i++) take_dirty(4 + i, line_of(c, round, 4 + i));
    wait_quiet();
    clear_count();
    act("burst, policy none: 4 reads from memory, 2 from a dirty owner that keeps SD, 2 ReadOnce with CompAck; "
        "every CompAck held",
        [this, round](Env& e) {
          for (int k = 0; k < 8; k++) held.insert(line_of(e.cfg, round, k));
          for (int k = 0; k < 4; k++) {
            uint64_t x = line_of(e.cfg, round, k);
            arm(0, e.mem->line(x), x, "memory data");
            issue(e.rnf[k].get(), k % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, x, true);
          }
          for (int i = 0; i < 2; i++) {
            uint64_t x = line_of(e.cfg, round, 4 + i);
            arm(0, e.rnf[4 + i]->cache().at(x).data, x, "snoop data, owner keeps SD");
            issue(e.rnf[8 + i].get(), REQ_READ_SHARED, x, true);
          }
          for (int k = 6; k < 8; k++) {
            uint64_t x = line_of(e.cfg, round, k);
            arm(1, e.mem->line(x), x, "memory data, ReadOnce");
            issue(e.rni[0].get(), REQ_READ_ONCE, x, true);
          }
        });
    hold_and_release(round);
    check_round("round " + std::to_string(round));
    read_back(round, 8);
  }

  // Policy all: misses whose memory data the SLC allocates, so the line is also held for the SLC write
  void round_fill(int round) {
    clear_count();
    act("burst, policy all: 6 ReadShared and ReadUnique misses and 2 ReadOnce misses filled into the SLC; every "
        "CompAck held",
        [this, round](Env& e) {
          for (int k = 0; k < 8; k++) held.insert(line_of(e.cfg, round, k));
          for (int k = 0; k < 6; k++) {
            uint64_t x = line_of(e.cfg, round, k);
            arm(0, e.mem->line(x), x, "SLC fill");
            issue(e.rnf[k].get(), k % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, x, true);
          }
          for (int k = 6; k < 8; k++) {
            uint64_t x = line_of(e.cfg, round, k);
            arm(0, e.mem->line(x), x, "SLC fill, ReadOnce");
            arm(1, e.mem->line(x), x, "SLC fill, ReadOnce");
            issue(e.rni[0].get(), REQ_READ_ONCE, x, true);
          }
        });
    hold_and_release(round);
    check_round("round " + std::to_string(round));
    read_back(round, 8);
  }

  // Policy all: ReadUnique and ReadOnce served from SLC hits
  void round_hits(int round) {
    act("the lines are filled into the SLC", [this, round](Env& e) {
      for (int k = 0; k < 6; k++) issue(e.rni[1].get(), REQ_READ_ONCE, line_of(e.cfg, round, k), false);
    });
    wait_quiet();
    clear_count();
    act("burst, policy all: 4 ReadUnique and 2 ReadOnce SLC hits; every CompAck held", [this, round](Env& e) {
      for (int k = 0; k < 6; k++) held.insert(line_of(e.cfg, round, k));
      for (int k = 0; k < 4; k++) {
        uint64_t x = line_of(e.cfg, round, k);
        arm(0, e.mem->line(x), x, "SLC hit");
        if (k < 2) arm(1, e.mem->line(x), x, "SLC hit");
        issue(e.rnf[10 + k].get(), REQ_READ_UNIQUE, x, true);
      }
      for (int k = 4; k < 6; k++) {
        uint64_t x = line_of(e.cfg, round, k);
        arm(0, e.mem->line(x), x, "SLC hit, ReadOnce");
        issue(e.rni[0].get(), REQ_READ_ONCE, x, true);
      }
    });
    hold_and_release(round);
    check_round("round " + std::to_string(round));
    read_back(round, 6);
  }

  Config lines_cfg;

  void build(Env& env) override {
    lines_cfg = env.cfg;
    prologue(0);
    set_policy(EHN_POLICY_ALL);
    round_fill(0);
    set_policy(EHN_POLICY_NONE);
    round_memory(1);
    set_policy(EHN_POLICY_ALL);
    round_hits(2);
    act("", [this](Env&) {
      note("%llu corrected rows, %llu written back while their line was held; most corrected rows of one bank "
           "waiting at once: %d",
           (unsigned long long)corrected_total, (unsigned long long)written_back_total, most_waiting);
      if (most_waiting < 2) problem("no two corrected rows of one bank waited at once");
    });
    epilogue();
  }
};

TestRegistration reg_db_fix_held("db-fix-held", maker<DbFixHeldTest>());

}  // namespace

}  // namespace ehn
