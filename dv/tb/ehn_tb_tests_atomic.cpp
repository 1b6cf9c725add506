// Exclusive monitor and atomic operations

#include <algorithm>

#include "ehn_tb_direct.h"

namespace ehn {

namespace {

int keep_shared(const SnpFlit&, const std::vector<SnpAnswer>& answers) {
  for (size_t k = 0; k < answers.size(); k++)
    if (answers[k].next == LS_SC) return (int)k;
  return -1;
}

struct ExclTest : DirectTest {
  // Exclusive request from one logical processor
  void excl(int rn, int op, uint64_t line, int lpid) {
    act("", [rn, op, line, lpid](Env& e) {
      bool ack = op != REQ_READ_NO_SNP && op != REQ_WRITE_NO_SNP_FULL && op != REQ_WRITE_NO_SNP_PTL;
      if (e.rnf[rn]->issue_excl(op, line, lpid, ack) < 0)
        fail("RN-F %d: exclusive %s not issued", rn, req_op_name(op));
    });
    wait_quiet();
  }

  void expect_excl(int rn, uint64_t line, int op, int result, const char* what) {
    act("", [this, rn, line, op, result, what](Env& e) {
      const Txn* t = last(*e.rnf[rn], line);
      if (!t || t->op != op || !t->excl) {
        fail("%s: RN-F %d has no completed exclusive %s", what, rn, req_op_name(op));
        return;
      }
      if (t->excl_result != result)
        fail("%s: RN-F %d exclusive %s %s, expected it to %s", what, rn, req_op_name(op),
             t->excl_result == 1 ? "passed" : "failed", result ? "pass" : "fail");
    });
  }

  void expect_exok_load(int rn, uint64_t line, const char* what) {
    act("", [this, rn, line, what](Env& e) {
      const Txn* t = last(*e.rnf[rn], line);
      if (!t || !t->excl || !is_read_op(t->op) || t->rerr != ERR_EXOK)
        fail("%s: RN-F %d exclusive load of line %llx without EXOK", what, rn, (unsigned long long)line);
    });
  }
};

// Two exclusive stores to one line in one cycle: the first passes and the second fails
struct ExclTwoStoresTest : ExclTest {
  LineData first_data;

  void build(Env& env) override {
    watch(env);
    prologue(0);

    act("A and B load the line exclusively and share it", [](Env& e) { e.rnf[0]->snoop_pick = keep_shared; });
    excl(0, REQ_READ_SHARED, x, 0);
    excl(1, REQ_READ_SHARED, x, 0);
    expect_state(0, x, LS_SC);
    expect_state(1, x, LS_SC);
    expect_exok_load(0, x, "A's load");
    expect_exok_load(1, x, "B's load");
    act("A and B send CleanUnique exclusive in one cycle", [this](Env& e) {
      e.rnf[0]->issue_excl(REQ_CLEAN_UNIQUE, x, 0, true);
      e.rnf[1]->issue_excl(REQ_CLEAN_UNIQUE, x, 0, true);
    });
    wait_quiet();
    expect_excl(0, x, REQ_CLEAN_UNIQUE, 1, "first CleanUnique");
    expect_excl(1, x, REQ_CLEAN_UNIQUE, 0, "second CleanUnique");
    expect_state(0, x, LS_UC);
    expect_state(1, x, LS_I);
    flush_line(x);

    act("A and B load a line they do not cache", [](Env&) {});
    excl(0, REQ_READ_NO_SNP, y, 1);
    excl(1, REQ_READ_NO_SNP, y, 1);
    act("A and B send WriteNoSnpFull exclusive in one cycle", [this](Env& e) {
      int a = e.rnf[0]->issue_excl(REQ_WRITE_NO_SNP_FULL, y, 1, false);
      e.rnf[1]->issue_excl(REQ_WRITE_NO_SNP_FULL, y, 1, true);
      if (a >= 0) first_data = e.rnf[0]->txn(a)->wdata;
    });
    wait_quiet();
    expect_excl(0, y, REQ_WRITE_NO_SNP_FULL, 1, "first WriteNoSnpFull");
    expect_excl(1, y, REQ_WRITE_NO_SNP_FULL, 0, "second WriteNoSnpFull");
    then("", clean_step({y}));
    act("", [this](Env& e) {
      if (e.mem->line(y) != first_data) fail("memory does not hold the data of the store that passed");
    });

    act("an exclusive store after a plain ReadUnique from another requester fails", [](Env&) {});
    excl(2, REQ_READ_NO_SNP, x, 0);
    request(3, REQ_READ_UNIQUE, x);
    excl(2, REQ_WRITE_NO_SNP_PTL, x, 0);
    expect_excl(2, x, REQ_WRITE_NO_SNP_PTL, 0, "store after ReadUnique");
    flush_line(x);
    act("", [](Env& e) {
      note("%llu exclusive stores passed, %llu failed", (unsigned long long)e.counters["excl_pass"],
           (unsigned long long)e.counters["excl_fail"]);
    });
    finish();
  }
};

// A failed exclusive store sets its slot, so that the retry passes
struct ExclRetryTest : ExclTest {
  void build(Env& env) override {
    watch(env);
    prologue(0);
    uint64_t z = spare_line(env.cfg, 3);

    act("A's exclusive load hits in its own cache, so its first store fails", [](Env& e) {
      e.rnf[1]->snoop_pick = keep_shared;
      e.rnf[0]->snoop_pick = keep_shared;
    });
    request(0, REQ_READ_SHARED, y);
    request(1, REQ_READ_SHARED, y);
    expect_state(0, y, LS_SC);
    excl(0, REQ_CLEAN_UNIQUE, y, 1);
    expect_excl(0, y, REQ_CLEAN_UNIQUE, 0, "CleanUnique with an empty slot");
    excl(0, REQ_CLEAN_UNIQUE, y, 1);
    expect_excl(0, y, REQ_CLEAN_UNIQUE, 1, "retried CleanUnique");
    expect_state(0, y, LS_UC);
    expect_state(1, y, LS_I);
    flush_line(y);

    act("B holds the line, A loads it exclusively", [](Env& e) { e.rnf[0]->snoop_pick = nullptr; });
    request(1, REQ_READ_SHARED, x);
    excl(0, REQ_READ_SHARED, x, 0);
    expect_state(0, x, LS_SC);
    act("A's slot moves to another line", [](Env&) {});
    excl(0, REQ_READ_SHARED, y, 0);
    excl(0, REQ_CLEAN_UNIQUE, x, 0);
    expect_excl(0, x, REQ_CLEAN_UNIQUE, 0, "CleanUnique after the slot moved");
    expect_state(0, x, LS_SC);
    expect_state(1, x, LS_SC);
    act("retry", [](Env&) {});
    excl(0, REQ_CLEAN_UNIQUE, x, 0);
    expect_excl(0, x, REQ_CLEAN_UNIQUE, 1, "retried CleanUnique");
    expect_state(0, x, LS_UC);
    expect_state(1, x, LS_I);

    act("WriteNoSnpPtl exclusive after another requester's ReadUnique, then its retry", [](Env&) {});
    excl(0, REQ_READ_NO_SNP, z, 1);
    request(2, REQ_READ_UNIQUE, z);
    excl(0, REQ_WRITE_NO_SNP_PTL, z, 1);
    expect_excl(0, z, REQ_WRITE_NO_SNP_PTL, 0, "WriteNoSnpPtl after ReadUnique");
    excl(0, REQ_WRITE_NO_SNP_PTL, z, 1);
    expect_excl(0, z, REQ_WRITE_NO_SNP_PTL, 1, "retried WriteNoSnpPtl");
    expect_state(2, z, LS_I);
    finish();
  }
};

// Every atomic type, size and alignment, on lines held dirty, shared, in the SLC or only in memory
struct AtomicsTest : DirectTest {
  struct Case {
    int op;
    int size;
    int offset;
    int atomic_op;
    bool match;  // compare: the compare value equals the line
    bool legal;
    uint64_t mask;  // byte enables of an illegal case, 0 for the shape's own
    uint8_t poison;
  };
  std::vector<Case> cases;
  std::vector<uint64_t> lines;
  uint64_t issued = 0, malformed = 0;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    for (int k = 0; k < 8; k++) lines.push_back(spare_line(cfg, 40 + k));
    cfg.footprint = lines;

    // Store and load: every operation at every size, the offset walking through the line
    for (int op : {REQ_ATOMIC_STORE, REQ_ATOMIC_LOAD})
      for (int aop = 0; aop < 8; aop++)
        for (int size = 0; size < 4; size++) {
          int bytes = 1 << size;
          int offsets[4] = {0, 32 - bytes, 32, 64 - bytes};
          cases.push_back({op, size, offsets[(aop + size) % 4], aop, false, true, 0, 0});
        }
    for (int size = 0; size < 4; size++) {
      int bytes = 1 << size;
      for (int offset : {0, 32 - bytes, 32, 64 - bytes}) cases.push_back({REQ_ATOMIC_SWAP, size, offset, 0, false, true, 0, 0});
    }
    for (int size = 1; size <= 4; size++) {
      int half = (1 << size) / 2;
      for (int offset : {0, half, 32, 64 - half})
        for (bool match : {true, false}) cases.push_back({REQ_ATOMIC_COMPARE, size, offset, 0, match, true, 0, 0});
    }

    // Shapes the rules refuse
    cases.push_back({REQ_ATOMIC_STORE, 4, 0, ATOMIC_ADD, false, false, 0, 0});
    cases.push_back({REQ_ATOMIC_LOAD, 2, 2, ATOMIC_EOR, false, false, 0, 0});
    cases.push_back({REQ_ATOMIC_COMPARE, 0, 0, 0, false, false, 0, 0});
    cases.push_back({REQ_ATOMIC_SWAP, 3, 8, 0, false, false, 0xffffull << 8, 0});
    cases.push_back({REQ_ATOMIC_COMPARE, 3, 4, 0, false, false, 0xffull << 4, 0});

    // Poisoned operands
    cases.push_back({REQ_ATOMIC_LOAD, 2, 36, ATOMIC_ADD, false, true, 0, 0x10});
    cases.push_back({REQ_ATOMIC_STORE, 3, 8, ATOMIC_SET, false, true, 0, 0x02});
  }

  // Holders for the next batch: none, a dirty owner, two sharers, or an SLC copy written by the RN-I
  void prepare(size_t batch) {
    for (size_t k = 0; k < lines.size(); k++) {
      uint64_t line = lines[k];
      switch ((k + batch) % 4) {
        case 1:
          act("", [line](Env& e) { e.rnf[3]->issue(REQ_READ_UNIQUE, line, true, 0); });
          break;
        case 2:
          act("", [line](Env& e) {
            e.rnf[2]->issue(REQ_READ_SHARED, line, true, 0);
            e.rnf[2]->snoop_pick = keep_shared;
          });
          break;
        case 3:
          act("", [line](Env& e) { e.rni[0]->issue(REQ_WRITE_UNIQUE_FULL, line, false, 0); });
          break;
        default:
          break;
      }
    }
    wait_quiet();
    for (size_t k = 0; k < lines.size(); k++) {
      uint64_t line = lines[k];
      size_t kind = (k + batch) % 4;
      act("", [line, kind](Env& e) {
        if (kind == 1 && is_unique(e.rnf[3]->state_of(line))) e.rnf[3]->store(line, true);
        if (kind == 2) e.rnf[3]->issue(REQ_READ_SHARED, line, true, 0);
      });
    }
    wait_quiet();
  }

  void issue_case(Env& e, const Case& c, uint64_t line, Requester* r) {
    LineData operand;
    for (int i = 0; i < LINE_BYTES; i++) operand.b[i] = (uint8_t)e.rng.next();
    if (c.op == REQ_ATOMIC_COMPARE && c.legal) {
      AtomicShape s = atomic_shape(c.op, c.size, c.offset);
      LineData cur = e.refm->current(line);
      if (c.match) {
        std::memcpy(operand.b + s.target, cur.b + s.target, s.bytes);
      } else {
        operand.b[s.target] = (uint8_t)(cur.b[s.target] ^ 0x5a);
      }
    }
    issued++;
    if (c.legal) {
      int id = r->issue_atomic(c.op, line, c.offset, c.size, c.atomic_op, operand);
      if (id < 0) {
        fail("%s not issued", req_op_name(c.op));
        return;
      }
      if (c.poison) {
        r->set_write_poison(id, c.poison);
        r->set_want_derr(id);
      }
      return;
    }

    // Refused shapes go through the error flow or end in NDERR
    malformed++;
    ReqExtras x;
    x.size = c.size;
    x.offset = c.offset;
    x.atomic_op = c.atomic_op;
    r->next = x;
    int id = r->issue(c.op, line, false, 0, true, e.line_addr(line) + (uint64_t)c.offset);
    if (id < 0) {
      fail("malformed %s not issued", req_op_name(c.op));
      return;
    }
    uint64_t mask = c.mask ? c.mask : ((1ull << std::min(1 << c.size, 8)) - 1) << c.offset;
    r->set_write_data(id, operand, mask);
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);
    size_t per_batch = lines.size();
    for (size_t first = 0, batch = 0; first < cases.size(); first += per_batch, batch++) {
      prepare(batch);
      act("", [this, first, per_batch](Env& e) {
        for (size_t k = 0; k < per_batch && first + k < cases.size(); k++) {
          Requester* r = k % 3 == 2 ? e.rni[0].get() : e.rnf[k % 3].get();
          issue_case(e, cases[first + k], lines[k], r);
        }
      });
      wait_quiet();
      act("", [](Env& e) { e.rnf[2]->snoop_pick = nullptr; });
      for (uint64_t l : lines) flush_line(l);
    }
    act("", [this](Env& e) {
      note("%llu atomics issued, %llu with refused shapes, %llu results checked against the model",
           (unsigned long long)issued, (unsigned long long)malformed, (unsigned long long)e.refm->atomics);
      if (e.refm->atomics + malformed != issued)
        fail("%llu atomics were checked, %llu were issued with legal shapes", (unsigned long long)e.refm->atomics,
             (unsigned long long)(issued - malformed));

      // Poisoned results may be logged as they pass the data paths, which this test does not require
      for (uint32_t s : {EHN_ERR_SRC_DB, EHN_ERR_SRC_SLC_DATA, EHN_ERR_SRC_MEM})
        e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    finish();
  }
};

// Random traffic of 32 RN-Fs and 16 I/O requesters with DCT, DMT and DWT on, exclusives and atomics mixed in
struct RandomDirectTest : StepTest {
  uint64_t cycles = 30000;
  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }
  bool hot = false;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    cfg.rnf_weights[OP_EXCL_LOAD] = 6;
    cfg.rnf_weights[OP_ATOMIC] = 3;
    cfg.rni_weights[OP_ATOMIC] = 3;
    cfg.num_rnf = NUM_RNF;
    cfg.num_rni = NUM_RNI;
    cfg.max_outstanding = 4;
    cfg.issue_prob = 0.1;
    cfg.allow_irq = false;
    if (hot) {
      for (int k = 0; k < 6; k++) cfg.footprint.push_back(region_line(cfg, 17 + (uint64_t)k * cfg.sf_sets));
      for (int i = 0; i < 6; i++) cfg.footprint.push_back(region_line(cfg, 700 + 5 * i));
      cfg.snoop_delay_max = 20;
      cfg.comp_ack_delay_max = 20;
    } else {
      mixed_footprint(cfg);
    }
  }

  // Groups by requester index, with every allocation policy in use
  void modes() {
    act("modes: DCT, DMT and DWT on, groups all, victim only, none and none", [](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_DIRECT_CTRL, EHN_DIRECT_CTRL_DCT_EN | EHN_DIRECT_CTRL_DMT_EN | EHN_DIRECT_CTRL_DWT_EN);
      e.apb.push_write(EHN_GROUP_POLICY, EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(0) |
                                             EHN_POLICY_VICTIM << EHN_GROUP_POLICY_SHIFT(1) |
                                             EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(2) |
                                             EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(3));
      for (uint32_t w = 0; w < 3; w++) {
        uint32_t v = 0;
        for (uint32_t k = 0; k < 16; k++) v |= (k % 4) << EHN_GROUP_MAP_SHIFT(k);
        e.apb.push_write(EHN_GROUP_MAP(16 * w), v);
      }
      program_drain(e, false);
    });
    wait_apb();
  }

  void build(Env&) override {
    prologue(0);
    modes();
    act("traffic starts", [this](Env& e) { traffic(e, true); });
    wait_cycles(cycles);
    act("", [this](Env& e) {
      uint64_t pass = e.counters["excl_pass"], fail_n = e.counters["excl_fail"];
      note("%llu DMT reads, %llu DWT writes, %llu forwarding snoops of which %llu forwarded, %llu DMT and %llu DCT "
           "fills, exclusive stores %llu passed and %llu failed, %llu atomics checked",
           (unsigned long long)e.mem->dmt_reads, (unsigned long long)e.mem->dwt_writes,
           (unsigned long long)e.counters["fwd_snoops"], (unsigned long long)e.counters["fwd_data"],
           (unsigned long long)e.counters["dmt_fills"], (unsigned long long)e.counters["dct_fills"],
           (unsigned long long)pass, (unsigned long long)fail_n, (unsigned long long)e.refm->atomics);
      if (!e.mem->dmt_reads || !e.mem->dwt_writes || !e.counters["fwd_data"])
        fail("a direct transfer was never used");
      // Under the hot footprint nearly every slot is emptied by another store before its exclusive store is
      // served, so only the spread footprint must show a pass. Every outcome is still checked against the model.
      if (!fail_n || (!pass && !hot)) fail("exclusive stores did not both pass and fail");
      if (!pass && hot) note("no exclusive store passed under the hot footprint");
      if (!e.refm->atomics) fail("no atomic was checked");
    });
    epilogue();
  }
};

struct RandomDirectHotTest : RandomDirectTest {
  RandomDirectHotTest() {
    hot = true;
    cycles = 20000;
  }
};

TestRegistration reg_excl_two("excl-two-stores", maker<ExclTwoStoresTest>());
TestRegistration reg_excl_retry("excl-retry", maker<ExclRetryTest>());
TestRegistration reg_atomics("atomics", maker<AtomicsTest>());
TestRegistration reg_random_direct("random-direct", maker<RandomDirectTest>());
TestRegistration reg_random_direct_hot("random-direct-hot", maker<RandomDirectHotTest>());

}  // namespace

}  // namespace ehn
