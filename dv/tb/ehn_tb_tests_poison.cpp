// Poison policy on every path that returns data

#include <cstdarg>
#include <memory>

#include "ehn_tb_arrays.h"
#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// RespErr values a beat may carry
constexpr uint32_t ALLOW_OK = 1u << ERR_OK;
constexpr uint32_t ALLOW_DERR = 1u << ERR_DERR;

struct Outcome {
  uint8_t poison = 0;
  uint32_t allowed[2] = {ALLOW_OK, ALLOW_OK};
  bool zero = false;
};

// Each path runs once in the mode that the test selects. Expected values follow the Errors section of the
// specification: in poison mode the bad granules are poisoned and the good ones delivered, in error mode the
// line is zeroed and poisoned whole, and data that the slice marks DERR itself is poisoned whole in both modes.
// Memory's poison passes unchanged in both modes. A beat that memory sent with OK may leave with DERR, because
// both beats of a line are checked together before the first is sent.
struct PoisonPathsTest : StepTest {
  bool error_mode = false;
  std::vector<std::string> misses;
  std::map<uint64_t, Txn> last_read;
  std::set<uint64_t> mem_poison_lines, mem_derr_lines;
  int db_armed = -1;
  uint64_t db_corrupted = 0;

  explicit PoisonPathsTest(bool error) : error_mode(error) {}

  __attribute__((format(printf, 2, 3))) void miss(const char* fmt, ...) {
    char text[400];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(text, sizeof text, fmt, ap);
    va_end(ap);
    note("MISS: %s", text);
    misses.push_back(text);
  }

  void configure(Config& cfg) override {
    cfg.num_rnf = 3;
    cfg.num_rni = 1;
    cfg.footprint = {spare_line(cfg, 60)};
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
  }

  void read_checked(Env&, Requester&, const Txn& t) override { last_read[t.line] = t; }

  // What a read must show when its data has the given bad granules
  Outcome bad_granules(uint8_t granules) const {
    Outcome o;
    if (error_mode) {
      o.poison = 0xff;
      o.zero = true;
      o.allowed[0] = o.allowed[1] = ALLOW_DERR;
      return o;
    }
    o.poison = granules;
    for (int b = 0; b < 2; b++) o.allowed[b] = (granules >> (4 * b) & 0xf) ? ALLOW_DERR : ALLOW_OK | ALLOW_DERR;
    return o;
  }

  Outcome marked_derr() const {
    Outcome o;
    o.poison = 0xff;
    o.zero = error_mode;
    o.allowed[0] = o.allowed[1] = ALLOW_DERR;
    return o;
  }

  void expect(const std::string& what, uint64_t line, std::function<Outcome()> outcome) {
    act("", [this, what, line, outcome](Env&) {
      auto it = last_read.find(line);
      if (it == last_read.end()) {
        miss("%s: no read of line %llx completed", what.c_str(), (unsigned long long)line);
        return;
      }
      const Txn& t = it->second;
      Outcome o = outcome();
      note("%s: line %llx poison %02x RespErr %d/%d", what.c_str(), (unsigned long long)line, t.rpoison,
           t.rerr_beat[0], t.rerr_beat[1]);
      if (t.rpoison != o.poison)
        miss("%s: line %llx poison %02x, expected %02x", what.c_str(), (unsigned long long)line, t.rpoison, o.poison);
      for (int b = 0; b < 2; b++)
        if (t.rerr_beat[b] < 0 || !(o.allowed[b] >> t.rerr_beat[b] & 1))
          miss("%s: line %llx beat %d RespErr %d, expected %s", what.c_str(), (unsigned long long)line, b,
               t.rerr_beat[b],
               o.allowed[b] == ALLOW_DERR ? "DERR" : o.allowed[b] == ALLOW_OK ? "OK" : "OK or DERR");
      LineData zero;
      if (o.zero && t.rdata != zero)
        miss("%s: line %llx data %s, expected zero in error mode", what.c_str(), (unsigned long long)line,
             hex_line(t.rdata).c_str());
      last_read.erase(it);
    });
  }

  void read(Requester* r, int op, uint64_t line) {
    act("", [r, op, line](Env&) {
      if (r->issue(op, line, r->caching, 0) < 0)
        fail("RN %u: %s of line %llx not issued", r->node_id, req_op_name(op), (unsigned long long)line);
    });
    wait_quiet();
  }

  void evict(Requester* r, uint64_t line) {
    act("", [r, line](Env&) {
      LineState s = r->state_of(line);
      if (s == LS_I) return;
      r->issue(is_dirty(s) ? REQ_WRITE_BACK_FULL : REQ_EVICT, line, false, 0);
    });
    wait_quiet();
  }

  // Allocate a line in the SLC by a read, and check that it is there
  void allocate(Requester* r, uint64_t line) {
    read(r, REQ_READ_ONCE, line);
    act("", [this, line](Env& e) {
      if (slc_way_of(e, line) < 0) miss("line %llx was not allocated in the SLC", (unsigned long long)line);
      last_read.erase(line);
    });
  }

  void build(Env& env) override {
    Requester* io = env.rni[0].get();
    Requester* reader = env.rnf[0].get();
    Requester* owner = env.rnf[1].get();
    Requester* clean_owner = env.rnf[2].get();
    const Config& c = env.cfg;
    uint64_t mem_poisoned = spare_line(c, 0), mem_derr = spare_line(c, 1), slc_line = spare_line(c, 2),
             dirty_snooped = spare_line(c, 3), derr_snooped = spare_line(c, 4), fenced = spare_line(c, 5),
             db_line = spare_line(c, 6);

    env.mem->on_read = [this](uint64_t line, uint32_t, DatFlit* beats) {
      if (mem_poison_lines.count(line)) {
        beats[1].poison = 0x2;
        beats[1].resp_err = ERR_DERR;
      }
      if (mem_derr_lines.count(line)) beats[0].resp_err = ERR_DERR;
    };
    env.db[1]->on_write = [this](int, Bits& row) {
      if (db_armed < 0) return;
      row.flip(db_armed * GRANULE_W + 3);
      row.flip(db_armed * GRANULE_W + 41);
      db_corrupted++;
    };

    // The clean owner answers its snoop itself: SnpRespData SC with RespErr DERR on both beats
    clean_owner->snoop_override = [&env, clean_owner, derr_snooped](const SnpFlit& f) {
      return (f.addr >> 3) == derr_snooped && answer_data_derr(env, *clean_owner, f);
    };
    owner->snoop_pick = [dirty_snooped](const SnpFlit& f, const std::vector<SnpAnswer>& answers) {
      if ((f.addr >> 3) != dirty_snooped) return -1;
      for (size_t i = 0; i < answers.size(); i++)
        if (answers[i].data && answers[i].next != LS_I) return (int)i;
      return -1;
    };

    prologue(0);
    if (error_mode) {
      act("error mode selected", [](Env&) {});
      set_ctrl(EHN_CTRL_POISON_MODE_ERR);
    } else {
      act("poison mode (the reset value)", [](Env& e) { e.apb.push_check(EHN_CTRL, EHN_CTRL_POISON_MODE_ERR, 0); });
      wait_apb();
    }

    // Memory data, not direct
    act("memory data: poison and DERR on beat 1, then DERR alone on beat 0", [this, mem_poisoned, mem_derr](Env&) {
      mem_poison_lines = {mem_poisoned};
      mem_derr_lines = {mem_derr};
    });
    read(io, REQ_READ_ONCE, mem_poisoned);
    expect("memory data with granule 5 poisoned", mem_poisoned, [] {
      Outcome o;
      o.poison = 0x20;
      o.allowed[0] = ALLOW_OK | ALLOW_DERR;
      o.allowed[1] = ALLOW_DERR;
      return o;
    });
    read(io, REQ_READ_ONCE, mem_derr);
    expect("memory data with DERR on beat 0", mem_derr, [] {
      Outcome o;
      o.allowed[0] = ALLOW_DERR;
      o.allowed[1] = ALLOW_OK | ALLOW_DERR;
      return o;
    });
    act("", [this](Env&) {
      mem_poison_lines.clear();
      mem_derr_lines.clear();
    });

    // SLC hit with a double-bit error in granule 3, then the same line delivered through its tag poison
    act("SLC hit data with a double-bit error in granule 3", [](Env&) {});
    allocate(io, slc_line);
    act("", [slc_line](Env& e) {
      int w = slc_way_of(e, slc_line);
      if (w < 0) return;
      int set = slc_set_of(e, slc_line);
      e.slcd[set & 3]->upset(slc_data_row(set, w), 3 * GRANULE_W + 3);
      e.slcd[set & 3]->upset(slc_data_row(set, w), 3 * GRANULE_W + 41);
    });
    read(io, REQ_READ_ONCE, slc_line);
    expect("SLC hit, double-bit error found", slc_line, [this] { return bad_granules(0x08); });
    read(reader, REQ_READ_SHARED, slc_line);
    expect("SLC hit, granule poisoned in the tag", slc_line, [this] { return bad_granules(0x08); });
    evict(reader, slc_line);

    // Snoop data carrying a poisoned granule from a dirty owner
    act("snoop data with granule 6 poisoned by its owner", [](Env&) {});
    read(owner, REQ_READ_UNIQUE, dirty_snooped);
    act("", [owner, dirty_snooped](Env&) {
      owner->store(dirty_snooped, true);
      owner->cache()[dirty_snooped].poison = 0x40;
    });
    read(reader, REQ_READ_SHARED, dirty_snooped);
    expect("snoop data with a poisoned granule", dirty_snooped, [this] { return bad_granules(0x40); });
    evict(reader, dirty_snooped);
    evict(owner, dirty_snooped);

    // Snoop data that its owner marks DERR
    act("snoop data returned with DERR", [](Env&) {});
    read(clean_owner, REQ_READ_UNIQUE, derr_snooped);
    read(reader, REQ_READ_SHARED, derr_snooped);
    expect("snoop data with DERR", derr_snooped, [this] { return marked_derr(); });
    evict(reader, derr_snooped);
    evict(clean_owner, derr_snooped);

    // A read that misses in a fenced set
    act("read that misses in a fenced SLC set", [](Env&) {});
    allocate(io, fenced);
    act("", [fenced](Env& e) {
      int w = slc_way_of(e, fenced);
      if (w < 0) return;
      int set = slc_set_of(e, fenced);
      e.slct[set & 3]->upset(set >> 2, w * SLC_TAG_WAY_W + SLC_TAG_ENTRY_W + 1);
      e.slct[set & 3]->upset(set >> 2, w * SLC_TAG_WAY_W + SLC_TAG_ENTRY_W + 4);
    });
    read(io, REQ_READ_ONCE, fenced + c.slc_sets);
    act("", [this](Env& e) {
      last_read.clear();
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, EHN_STATUS_FENCE_ACTIVE);
    });
    wait_apb();
    read(io, REQ_READ_ONCE, fenced + 2 * c.slc_sets);
    expect("miss in a fenced set", fenced + 2 * c.slc_sets, [this] { return marked_derr(); });
    act("", [](Env& e) { e.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO); });
    wait_apb();

    // Data-buffer double-bit error in beat 1, found on the send path
    act("data-buffer double-bit error in granule 2 of beat 1 on the send path", [](Env&) {});
    allocate(io, db_line);
    act("", [this](Env&) { db_armed = 2; });
    read(io, REQ_READ_ONCE, db_line);
    act("", [this](Env&) {
      db_armed = -1;
      if (db_corrupted != 1) miss("%llu beat-1 data-buffer writes corrupted, expected 1",
                                  (unsigned long long)db_corrupted);
    });
    expect("data-buffer error on send", db_line, [this] {
      Outcome o = bad_granules(0x40);
      o.allowed[0] = ALLOW_DERR;
      return o;
    });

    act("", [](Env& e) {
      for (uint32_t s = 0; s < EHN_ERR_SOURCES; s++) e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    act("", [this](Env&) {
      if (misses.empty()) return;
      std::string all;
      for (const std::string& m : misses) all += (all.empty() ? "" : "; ") + m;
      fail("%zu misses: %s", misses.size(), all.c_str());
    });
    epilogue();
  }
};

TestRegistration reg_poison_mode("poison-paths-poison", [] { return std::make_unique<PoisonPathsTest>(false); });
TestRegistration reg_error_mode("poison-paths-error", [] { return std::make_unique<PoisonPathsTest>(true); });

}  // namespace

}  // namespace ehn
