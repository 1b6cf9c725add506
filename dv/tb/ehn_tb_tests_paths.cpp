// Directed tests of the victim buffer, write merges, memory write errors, floors and RSP backpressure

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// Requests to each line issued at once, then a wait until the slice is quiet
struct DirectedTest : StepTest {
  void configure(Config& cfg) override {
    cfg.num_rnf = 4;
    cfg.num_rni = 2;
    cfg.footprint = {spare_line(cfg, 1)};
    cfg.allow_irq = true;
  }

  static uint64_t set_line(const Config& cfg, int set, int k) { return region_line(cfg, set + (uint64_t)k * cfg.sf_sets); }
};

// A full victim buffer: later SF evictions replay until a back-invalidation ends
struct VictimBufferFullTest : DirectedTest {
  static constexpr int SETS = 12;
  static constexpr int FIRST_SET = 500;
  uint64_t first_answer = ~0ull;
  std::map<uint64_t, uint64_t> done;  // line: completion cycle
  std::map<uint64_t, uint64_t> victims;  // line read while in the victim buffer: issue cycle

  void read_checked(Env& env, Requester&, const Txn& t) override { done[t.line] = env.now; }

  void build(Env& env) override {
    prologue(0);

    // Fill every way of each set, every other line dirty
    for (int k = 0; k < 16; k++) {
      act(k ? "" : "fill 16 ways of 12 SF sets", [k](Env& e) {
        for (int s = 0; s < SETS; s++) e.rnf[0]->issue(REQ_READ_UNIQUE, set_line(e.cfg, FIRST_SET + s, k), true, 0);
      });
      wait_quiet();
    }
    act("", [](Env& e) {
      for (int s = 0; s < SETS; s++)
        for (int k = 0; k < 16; k += 2) e.rnf[0]->store(set_line(e.cfg, FIRST_SET + s, k), true);
    });

    // Hold each back-invalidation answer, the first set's longest
    act("a 17th line in each set, back-invalidations answered late", [this](Env& e) {
      e.rnf[0]->snoop_delay = [this, &e](const SnpFlit& f) {
        if (f.opcode != SNP_CLEAN_INVALID) return -1;
        int set = (int)((f.addr >> 3) & (e.cfg.sf_sets - 1)) - FIRST_SET;
        uint64_t delay = 1500 + 150 * (uint64_t)(SETS - set);
        first_answer = std::min(first_answer, e.now + delay);
        return (int)delay;
      };
      for (int s = 0; s < SETS; s++) e.rnf[1]->issue(REQ_READ_SHARED, set_line(e.cfg, FIRST_SET + s, 16), true, 0);
    });

    // Read each victim while its back-invalidation is in flight, so the read waits for the entry to finish
    wait_cycles(400);
    act("reads of the lines held in the victim buffer", [this](Env& e) {
      for (int s = 0; s < SETS; s++)
        for (int k = 0; k < 16; k++) {
          uint64_t line = set_line(e.cfg, FIRST_SET + s, k);
          if (e.vb_lists(line, 0)) {
            victims[line] = e.now;
            e.rnf[2]->issue(REQ_READ_SHARED, line, true, 0);
          }
        }
      note("%zu reads of lines in the victim buffer", victims.size());
      if (victims.size() != VB_ENTRIES) fail("%zu victim lines seen, expected %d", victims.size(), VB_ENTRIES);
    });
    wait_quiet();
    act("", [this](Env& e) {
      e.rnf[0]->snoop_delay = nullptr;
      uint64_t peak = e.counters["vb_peak"];
      if (peak != VB_ENTRIES) fail("victim buffer peak %llu entries, expected %d", (unsigned long long)peak, VB_ENTRIES);
      int late = 0;
      for (int s = 0; s < SETS; s++) {
        auto it = done.find(set_line(e.cfg, FIRST_SET + s, 16));
        if (it == done.end()) {
          fail("the read of set %d did not complete", FIRST_SET + s);
          return;
        }
        late += it->second > first_answer;
      }
      for (auto& v : victims) {
        auto it = done.find(v.first);
        if (it == done.end() || it->second <= first_answer)
          fail("the read of victim line %llx did not wait for its back-invalidation", (unsigned long long)v.first);
      }
      note("%d of %d reads completed after the first back-invalidation ended", late, SETS);
      if (late < SETS - VB_ENTRIES) fail("only %d reads waited for a victim entry, expected %d", late, SETS - VB_ENTRIES);
    });
    epilogue();
  }
};

// Partial writes merged with dirty snoop data, in both arrival orders
struct WriteMergeTest : DirectedTest {
  static constexpr int ROUNDS = 24;

  void build(Env& env) override {
    prologue(0);
    for (int r = 0; r < ROUNDS; r++) {
      uint64_t line = spare_line(env.cfg, 20 + r);
      act(r ? "" : "WriteUniquePtl over a dirty owner", [line](Env& e) { e.rnf[0]->issue(REQ_READ_UNIQUE, line, true, 0); });
      wait_quiet();
      act("", [line, r](Env& e) {
        Requester& a = *e.rnf[0];
        a.store(line, r % 3 != 0);
        bool snoop_late = r % 2;
        a.snoop_delay = [snoop_late](const SnpFlit&) { return snoop_late ? 60 : 0; };
        for (auto& w : e.rni) w->wdata_delay = [snoop_late](const Txn&) { return snoop_late ? 0 : 60; };
        e.rni[r % 2]->issue(r % 4 < 2 ? REQ_WRITE_UNIQUE_PTL : REQ_WRITE_NO_SNP_PTL, line, r % 5 == 0, 0);
      });
      wait_quiet();
      act("", [](Env& e) {
        e.rnf[0]->snoop_delay = nullptr;
        for (auto& w : e.rni) w->wdata_delay = nullptr;
      });
      then("", clean_step({line}));
      act("", [line](Env& e) {
        if (e.mem->poison(line)) fail("memory holds line %llx poisoned after a merge", (unsigned long long)line);
        if (e.mem->line(line) != e.refm->current(line))
          fail("memory holds the wrong merge of line %llx", (unsigned long long)line);
      });
    }
    epilogue();
  }
};

// Memory write completions with RespErr are logged with the line address
struct MemWriteErrorTest : DirectedTest {
  std::set<uint64_t> bad;

  void build(Env& env) override {
    env.mem->write_resp_err = [this](uint64_t line) { return bad.count(line) ? (int)ERR_DERR : (int)ERR_OK; };
    prologue(0);
    act("groups allocate nothing, so every write reaches memory", [](Env& e) {
      uint32_t none = 0;
      for (int g = 0; g < 4; g++) none |= EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(g);
      program_drain(e, true);
      e.apb.push_write(EHN_GROUP_POLICY, none);
      e.apb.push_check(EHN_GROUP_POLICY, 0xff, none);
      program_drain(e, false);
    });
    wait_apb();
    for (int k = 0; k < 3; k++) {
      act(k ? "" : "writes whose memory completion carries DERR", [this, k](Env& e) {
        uint64_t line = spare_line(e.cfg, 40 + k);
        bad.insert(line);
        e.rni[0]->issue(k == 1 ? REQ_WRITE_UNIQUE_PTL : REQ_WRITE_NO_SNP_FULL, line, false, 0);
      });
      wait_quiet();
    }
    act("", [](Env& e) {
      uint64_t addr = e.line_addr(spare_line(e.cfg, 40));
      uint32_t s = EHN_ERR_SRC_MEM;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_OVF_MASK << EHN_ERR_STATUS_OVF_SHIFT,
                       2u << EHN_ERR_STATUS_OVF_SHIFT);
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)addr);
      e.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_STATUS(s), ~0u, 0);
    });
    wait_apb();
    act("a write completion error alone", [this](Env& e) {
      uint64_t line = spare_line(e.cfg, 44);
      bad.insert(line);
      e.rnf[1]->issue(REQ_WRITE_NO_SNP_PTL, line, true, 0);
    });
    wait_quiet();
    act("", [](Env& e) {
      uint64_t addr = e.line_addr(spare_line(e.cfg, 44));
      uint32_t s = EHN_ERR_SRC_MEM;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_OVF_MASK << EHN_ERR_STATUS_OVF_SHIFT,
                       EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)addr);
      e.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    act("", [this](Env&) { bad.clear(); });
    epilogue();
  }
};

// New floors take effect at once after the drain
struct FloorChangeTest : DirectedTest {
  bool gate_open = false;
  uint64_t retries_before = 0;

  void configure(Config& cfg) override {
    DirectedTest::configure(cfg);
    cfg.num_rnf = 8;
  }

  // Requests of one class that the retry rule accepts before the first RetryAck
  static int accepted(const int floors[4], const int occ_in[4], int cls, int count) {
    int occ[4] = {occ_in[0], occ_in[1], occ_in[2], occ_in[3]};
    int n = 0;
    for (int i = 0; i < count; i++) {
      int used = occ[0] + occ[1] + occ[2] + occ[3];
      int free = TRK_ENTRIES - used, need = 0;
      for (int c = 0; c < 4; c++) need += std::max(0, floors[c] - occ[c]);
      if (free > 0 && (occ[cls] < floors[cls] || free > need)) {
        occ[cls]++;
        n++;
      }
    }
    return n;
  }

  void issue_class(Env& e, int cls, int count, int first) {
    for (int i = 0; i < count; i++) {
      Requester& r = *e.rnf[i % 8];
      r.issue(REQ_READ_SHARED, spare_line(e.cfg, first + i), true, cls);
    }
  }

  // Queue the class-0 requests during the drain, so ingress takes them in the first cycles after it
  void phase(const int floors[4], int first, int class0 = 10) {
    act("", [floors](Env& e) {
      program_drain(e, true);
      uint32_t value = 0;
      for (int c = 0; c < 4; c++) value |= (uint32_t)floors[c] << EHN_CLASS_FLOOR_SHIFT(c);
      e.apb.push_write(EHN_CLASS_FLOOR, value);
      e.apb.push_check(EHN_CLASS_FLOOR, ~0u, value);
    });
    wait_apb();
    act("", [this, first, class0](Env& e) {
      gate_open = false;
      retries_before = e.retry_acks;
      issue_class(e, 0, class0, first);
    });
    wait_cycles(40);
    act("", [](Env& e) { e.apb.push_write(EHN_CTRL, 0); });
    wait_apb();
    wait_cycles(300);
    act("", [this, floors, first, class0](Env& e) {
      int none[4] = {0, 0, 0, 0};
      int expect = class0 - accepted(floors, none, 0, class0);
      uint64_t seen = e.retry_acks - retries_before;
      note("floors %d %d %d %d: %llu of %d class-0 requests retried, %d expected", floors[0], floors[1], floors[2],
           floors[3], (unsigned long long)seen, class0, expect);
      if ((int)seen != expect) fail("class-0 requests retried %llu times, expected %d", (unsigned long long)seen, expect);
      retries_before = e.retry_acks;
      issue_class(e, 3, 6, first + 10);
    });
    wait_cycles(300);
    act("", [this, floors, class0](Env& e) {
      int none[4] = {0, 0, 0, 0};
      int occ[4] = {accepted(floors, none, 0, class0), 0, 0, 0};
      int expect = 6 - accepted(floors, occ, 3, 6);
      uint64_t seen = e.retry_acks - retries_before;
      if ((int)seen != expect) fail("class-3 requests retried %llu times, expected %d", (unsigned long long)seen, expect);
      gate_open = true;
    });
    wait_quiet();
  }

  void build(Env& env) override {
    env.mem->read_gate = [this](uint64_t, uint32_t) { return gate_open; };
    prologue(0);
    static const int high[4] = {0, 0, 0, 60};
    static const int mixed[4] = {2, 0, 20, 40};
    static const int full[4] = {0, 0, 0, 64};
    static const int none[4] = {0, 0, 0, 0};
    act("class 3 floor 60", [](Env&) {});
    phase(high, 100);
    act("floors 2, 0, 20 and 40", [](Env&) {});
    phase(mixed, 200);
    act("class 3 floor 64, class-3 requests only", [](Env&) {});
    phase(full, 250, 0);
    act("floors cleared", [](Env&) {});
    phase(none, 300);
    act("", [this](Env&) { gate_open = true; });
    epilogue();
  }
};

// Tracker responses and RetryAcks meet on an RSP channel with one credit
struct RspBackpressureTest : StepTest {
  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.num_rnf = 32;
    cfg.num_rni = 16;
    cfg.issue_prob = 0.6;
    cfg.max_outstanding = 6;
    cfg.tx_credits_min = 1;
    cfg.tx_credits_max = 3;
    cfg.credit_delay_max = 8;
    cfg.mem_lat_min = 150;
    cfg.hold_while_retried = true;
  }

  void build(Env&) override {
    prologue(5000);
    epilogue();
  }
};

TestRegistration reg_vb("vb-full", maker<VictimBufferFullTest>());
TestRegistration reg_merge("write-merge", maker<WriteMergeTest>());
TestRegistration reg_memwr("mem-write-errors", maker<MemWriteErrorTest>());
TestRegistration reg_floor("floor-change", maker<FloorChangeTest>());
TestRegistration reg_rsp("rsp-backpressure", maker<RspBackpressureTest>());

}  // namespace

}  // namespace ehn
