// Monitor grants, credits after a drain, fenced atomics and registers

#include <algorithm>

#include "ehn_tb_direct.h"

namespace ehn {

namespace {

int keep_shared(const SnpFlit&, const std::vector<SnpAnswer>& answers) {
  for (size_t k = 0; k < answers.size(); k++)
    if (answers[k].next == LS_SC || answers[k].next == LS_SD) return (int)k;
  return -1;
}

int pass_dirty(const SnpFlit&, const std::vector<SnpAnswer>& answers) {
  for (size_t k = 0; k < answers.size(); k++)
    if (answers[k].data && answers[k].resp == RESP_I_PD) return (int)k;
  return -1;
}

// Forwarding answer that gives the requester a unique state and leaves the owner invalid
int forward_unique(const SnpFlit&, const std::vector<SnpAnswer>& answers) {
  for (size_t k = 0; k < answers.size(); k++)
    if (answers[k].fwd && answers[k].next == LS_I &&
        (answers[k].fwd_state == RESP_UC || answers[k].fwd_state == RESP_UD_PD))
      return (int)k;
  return -1;
}

// A unique grant by a read, or by a stash pull, empties the other monitor slots that hold the line
struct UniqueGrantTest : DirectTest {
  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.footprint.push_back(spare_line(cfg, 3));
    cfg.footprint.push_back(spare_line(cfg, 4));
    cfg.footprint.push_back(spare_line(cfg, 5));
    cfg.fwd_drop_prob = 0;
  }

  void excl(int rn, int op, uint64_t line) {
    act("", [rn, op, line](Env& e) {
      if (e.rnf[rn]->issue_excl(op, line, 0, true) < 0) fail("RN-F %d: exclusive %s not issued", rn, req_op_name(op));
    });
    wait_quiet();
  }

  void expect_grant(int rn, uint64_t line, int resp, bool direct, const char* what) {
    act("", [this, rn, line, resp, direct, what](Env& e) {
      const Txn* t = last(*e.rnf[rn], line);
      if (!t || !is_read_op(t->op)) {
        fail("%s: RN-F %d has no completed read of line %llx", what, rn, (unsigned long long)line);
        return;
      }
      bool forwarded = t->data_src != e.cfg.slice_nid;
      if (t->rresp != resp || forwarded != direct)
        fail("%s: RN-F %d got %s from node %u, expected %s %s", what, rn, resp_name(t->rresp), t->data_src,
             resp_name(resp), direct ? "forwarded by the owner" : "from the slice");
      else
        note("%s: RN-F %d granted %s", what, rn, resp_name(t->rresp));
    });
  }

  // A's slot holds the line, B is granted it unique and writes it, then A's exclusive store must fail
  void store_fails(uint64_t line, const char* kind) {
    act("", [line](Env& e) {
      if (is_unique(e.rnf[1]->state_of(line)) && e.rnf[1]->state_of(line) != LS_UCE) {
        e.rnf[1]->store(line, true);
      } else {
        fail("RN-F 1 cannot write line %llx, it holds it in %s", (unsigned long long)line,
             state_name(e.rnf[1]->state_of(line)));
      }
      e.rnf[1]->snoop_pick = keep_shared;
    });
    act("", [this, line](Env& e) {
      snoops.clear();
      e.rnf[0]->issue(REQ_READ_SHARED, line, true, 0);
    });
    wait_quiet();
    expect_state(0, line, LS_SC);
    act("", [this](Env&) { snoops.clear(); });
    excl(0, REQ_CLEAN_UNIQUE, line);
    act("", [this, line, kind](Env& e) {
      const Txn* t = last(*e.rnf[0], line);
      if (!t || t->op != REQ_CLEAN_UNIQUE || !t->excl) {
        fail("%s: the exclusive CleanUnique did not complete", kind);
        return;
      }
      note("%s: exclusive CleanUnique %s", kind, t->excl_result == 1 ? "passed" : "failed");
      if (t->excl_result != 0) fail("%s: A's exclusive CleanUnique passed after B's unique grant and write", kind);
      for (auto& s : snoops)
        if (s.line == line) fail("%s: the failed CleanUnique sent %s to RN-F %d", kind, snp_op_name(s.op), s.rn);
      e.rnf[1]->snoop_pick = nullptr;
    });
    expect_state(0, line, LS_SC);
    expect_state(1, line, LS_SD);
    flush_line(line);
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);
    uint64_t v = spare_line(env.cfg, 3), w = spare_line(env.cfg, 4), z = spare_line(env.cfg, 5);

    act("memory grants UC to B with no other holder", [](Env&) {});
    excl(0, REQ_READ_SHARED, x);
    expect_state(0, x, LS_UC);
    request(0, REQ_EVICT, x);
    request(1, REQ_READ_SHARED, x);
    expect_grant(1, x, RESP_UC, false, "ReadShared after A's eviction");
    store_fails(x, "memory UC");

    act("the owner passes dirty data, B is granted UD_PD", [](Env& e) { e.rnf[0]->snoop_pick = pass_dirty; });
    excl(0, REQ_READ_SHARED, y);
    act("", [this](Env& e) {
      if (e.rnf[0]->state_of(y) == LS_UC) e.rnf[0]->store(y, true);
    });
    request(1, REQ_READ_SHARED, y);
    expect_grant(1, y, RESP_UD_PD, false, "ReadShared of A's dirty line");
    act("", [](Env& e) { e.rnf[0]->snoop_pick = nullptr; });
    store_fails(y, "owner's UD_PD");

    set_modes(EHN_DIRECT_CTRL_DCT_EN, policy_all(EHN_POLICY_ALL));
    act("A forwards UC with DCT", [](Env& e) { e.rnf[0]->snoop_pick = forward_unique; });
    excl(0, REQ_READ_SHARED, v);
    request(1, REQ_READ_SHARED, v);
    expect_grant(1, v, RESP_UC, true, "ReadShared of A's clean line");
    store_fails(v, "forwarded UC");

    act("A forwards UD_PD with DCT", [](Env&) {});
    excl(0, REQ_READ_SHARED, w);
    act("", [w](Env& e) {
      if (e.rnf[0]->state_of(w) == LS_UC) e.rnf[0]->store(w, true);
    });
    request(1, REQ_READ_SHARED, w);
    expect_grant(1, w, RESP_UD_PD, true, "ReadShared of A's dirty line");
    act("", [](Env& e) { e.rnf[0]->snoop_pick = nullptr; });
    store_fails(w, "forwarded UD_PD");
    set_modes(0, policy_all(EHN_POLICY_ALL));

    act("B pulls the line of a StashOnceShared as UC", [](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_STASH_EN, 0x2);
      program_drain(e, false);
      e.cfg.stash_en = 0x2;
      e.rnf[1]->stash_choice = [](const SnpFlit&) { return 1; };
    });
    wait_apb();
    excl(0, REQ_READ_SHARED, z);
    expect_state(0, z, LS_UC);
    request(0, REQ_EVICT, z);
    act("", [z](Env& e) {
      if (e.rni[0]->issue_stash(REQ_STASH_ONCE_SHARED, z, (int)e.rnf[1]->node_id, false) < 0)
        fail("StashOnceShared not issued");
    });
    wait_quiet();
    expect_state(1, z, LS_UC);
    act("", [](Env& e) { e.rnf[1]->stash_choice = nullptr; });
    store_fails(z, "stash pull UC");
    finish();
  }
};

// The tracker held full by reads that memory holds back, and 16 more requests retried and owed credits
struct CreditsOwedTest : StepTest {
  static constexpr int REQUESTS = 80;
  static constexpr int OWED = REQUESTS - TRK_ENTRIES;
  bool gate_open = false, armed = false;
  uint64_t retries_before = 0, grants_before = 0, completed_before = 0;
  uint64_t release_cycle = 0, first_grant = 0;
  uint32_t status = 0;

  void configure(Config& cfg) override {
    idle_link(cfg);
    cfg.num_rnf = 8;
    cfg.num_rni = 1;
    for (int i = 0; i < REQUESTS; i++) cfg.footprint.push_back(spare_line(cfg, 10 + i));
    cfg.allow_irq = true;
  }

  // Fill the tracker, set DRAIN_REQ, then release memory and wait until every entry has retired
  void fill_and_drain(Env& env) {
    env.mem->read_gate = [this](uint64_t, uint32_t) { return gate_open; };
    for (auto& r : env.rnf) {
      r->rsp_hold = [this, &env](const RspFlit& f) {
        if (f.opcode == RSP_PCRD_GRANT && armed && !first_grant) first_grant = env.now;
        return 0;
      };
    }
    prologue(0);

    act("the tracker fills with held reads, the rest are retried", [this](Env& e) {
      retries_before = e.retry_acks;
      completed_before = completed(e);
      for (int i = 0; i < REQUESTS; i++) e.rnf[i % 8]->issue(REQ_READ_ONCE, spare_line(e.cfg, 10 + i), false, 0);
    });
    wait_cycles(400);
    act("", [this](Env& e) {
      uint64_t retried = e.retry_acks - retries_before;
      note("%llu of %d requests retried, %llu PCrdGrants so far", (unsigned long long)retried, REQUESTS,
           (unsigned long long)e.grants_total);
      if (retried != (uint64_t)OWED)
        fail("%llu requests retried, expected %d with the tracker full", (unsigned long long)retried, OWED);
      if (e.grants_total) fail("%llu PCrdGrants while the tracker was full", (unsigned long long)e.grants_total);
      grants_before = e.grants_total;
      armed = true;
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
    });
    wait_apb();
    act("drain requested, memory released", [this](Env&) { gate_open = true; });
    wait_for("the reads in the tracker", [this](Env& e) { return completed(e) - completed_before == TRK_ENTRIES; });
    wait_cycles(300);
    act("", [this](Env&) {
      if (first_grant) fail("PCrdGrant at cycle %llu while DRAIN_REQ was set", (unsigned long long)first_grant);
    });
  }

  // Clear DRAIN_REQ and record the cycle of the write's access phase, which is the cycle whose step first sees
  // the APB idle again
  void release() {
    act("DRAIN_REQ cleared", [](Env& e) { e.apb.push_write(EHN_CTRL, 0); });
    then("", [this](Env& e) {
      if (!e.apb.idle()) return false;
      release_cycle = e.now;
      return true;
    });
    wait_for("every owed credit", [this](Env& e) { return e.grants_total - grants_before == (uint64_t)OWED; }, 20000);
    wait_quiet();
    act("", [this](Env& e) {
      uint64_t done = completed(e) - completed_before;
      note("%llu PCrdGrants after the drain for %d retried requests",
           (unsigned long long)(e.grants_total - grants_before), OWED);
      if (done != (uint64_t)REQUESTS) fail("%llu of %d reads completed", (unsigned long long)done, REQUESTS);
    });
  }
};

// No PCrdGrant while DRAIN_REQ is set, the first one no earlier than the fifth cycle after the access phase of
// the write that clears it, and every owed credit granted afterwards
struct GrantAfterDrainTest : CreditsOwedTest {
  void build(Env& env) override {
    fill_and_drain(env);
    release();
    act("", [this](Env&) {
      note("APB access phase at cycle %llu, first PCrdGrant at cycle %llu: %lld cycles after, at least 5 required",
           (unsigned long long)release_cycle, (unsigned long long)first_grant,
           (long long)first_grant - (long long)release_cycle);
      if (!first_grant) fail("no PCrdGrant after the drain");
      if (first_grant && first_grant < release_cycle + 5)
        fail("first PCrdGrant %llu cycles after the write that cleared DRAIN_REQ, expected at least 5",
             (unsigned long long)(first_grant - release_cycle));
    });
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    epilogue();
  }
};

// Owed credits do not hold the drain: with 16 requests owed credits the slice drains, sends no PCrdGrant while
// DRAIN_REQ is set, and grants every owed credit after it clears
struct DrainCreditsOwedTest : CreditsOwedTest {
  void build(Env& env) override {
    fill_and_drain(env);
    act("status with credits owed", [this](Env& e) { e.apb.push_read(EHN_STATUS, &status); });
    wait_apb();
    act("", [this](Env&) {
      bool ingress_idle = status >> EHN_STATUS_IDLE_SHIFT & EHN_IDLE_INGRESS;
      note("STATUS %08x with %d credits owed", status, OWED);
      if (!(status & EHN_STATUS_DRAINED)) fail("not drained with %d P-credits owed and the tracker empty", OWED);
      if (!ingress_idle) fail("ingress not idle with %d P-credits owed", OWED);
    });
    release();
    act("drain with no credit owed", [](Env& e) {
      uint32_t idle = EHN_IDLE_INGRESS << EHN_STATUS_IDLE_SHIFT;
      program_drain(e, true);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED | idle, EHN_STATUS_DRAINED | idle);
      program_drain(e, false);
    });
    wait_apb();
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    epilogue();
  }
};

// An atomic that misses in a fenced SLC set works on a poisoned line and completes with DERR
struct AtomicFencedTest : DirectTest {
  static constexpr int TAG_WAY_W = SLC_TAG_ENTRY_W + secded_check_w(SLC_TAG_ENTRY_W);
  static constexpr int TAG_BITS = SLC_TAG_ENTRY_W - 10;
  uint64_t s0 = 0;
  struct Case {
    int op;
    int size;
    int offset;
    int atomic_op;
    int k;  // line in the set
  };
  std::vector<Case> cases = {{REQ_ATOMIC_LOAD, 3, 8, ATOMIC_ADD, 2},
                             {REQ_ATOMIC_STORE, 2, 36, ATOMIC_EOR, 3},
                             {REQ_ATOMIC_SWAP, 0, 63, 0, 4},
                             {REQ_ATOMIC_COMPARE, 4, 16, 0, 5}};

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    s0 = region_line(cfg, 2700);
    for (int k = 0; k < 6; k++) cfg.footprint.push_back(s0 + (uint64_t)k * cfg.slc_sets);
  }

  uint64_t in_set(const Env& e, int k) const { return s0 + (uint64_t)k * e.cfg.slc_sets; }

  static int slc_way(const Env& e, uint64_t line) {
    int set = (int)(line & (uint64_t)(e.cfg.slc_sets - 1));
    uint64_t tag = line >> __builtin_ctz(e.cfg.slc_sets);
    const Bits& row = e.slct[set & 3]->peek(set >> 2);
    for (int w = 0; w < WAYS; w++) {
      int lo = w * TAG_WAY_W;
      if (row.bit(lo + TAG_BITS + 9) && row.get(lo, TAG_BITS) == tag) return w;
    }
    return -1;
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);

    act("RN-I writes a line into the SLC",
        [this](Env& e) { e.rni[0]->issue(REQ_WRITE_UNIQUE_FULL, in_set(e, 0), false, 0); });
    wait_quiet();
    act("two bits flipped in its tag", [this](Env& e) {
      uint64_t z = in_set(e, 0);
      int w = slc_way(e, z);
      if (w < 0) {
        fail("line %llx is not in the SLC after a full write", (unsigned long long)z);
        return;
      }
      int set = (int)(z & (uint64_t)(e.cfg.slc_sets - 1));
      e.slct[set & 3]->upset(set >> 2, w * TAG_WAY_W + SLC_TAG_ENTRY_W);
      e.slct[set & 3]->upset(set >> 2, w * TAG_WAY_W + SLC_TAG_ENTRY_W + 2);
      e.refm->make_invalid_done(z);
    });
    act("a read in the set finds the error and fences the set", [this](Env& e) {
      e.rni[0]->issue(REQ_READ_ONCE, in_set(e, 1), false, 0);
    });
    wait_quiet();
    act("", [](Env& e) {
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, EHN_STATUS_FENCE_ACTIVE);
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_SLC_TAG), EHN_ERR_STATUS_VALID);
    });
    wait_apb();

    act("atomics to lines of the fenced set that miss the SLC", [this](Env& e) {
      for (size_t i = 0; i < cases.size(); i++) {
        const Case& c = cases[i];
        uint64_t line = in_set(e, c.k);
        LineData operand;
        for (int b = 0; b < LINE_BYTES; b++) operand.b[b] = (uint8_t)(0x3c + 7 * b);
        Requester& r = i % 2 ? *e.rni[0] : *e.rnf[i % 4];
        int id = r.issue_atomic(c.op, line, c.offset, c.size, c.atomic_op, operand);
        if (id < 0) {
          fail("%s not issued", req_op_name(c.op));
          return;
        }
        r.set_want_derr(id);
      }
    });
    wait_quiet();
    act("", [this](Env& e) {
      for (size_t i = 0; i < cases.size(); i++) {
        const Case& c = cases[i];
        uint64_t line = in_set(e, c.k);
        Requester& r = i % 2 ? *e.rni[0] : *e.rnf[i % 4];
        const Txn* t = last(r, line);
        if (!t || t->op != c.op) {
          fail("%s to the fenced set did not complete", req_op_name(c.op));
          continue;
        }
        AtomicShape s = atomic_shape(c.op, c.size, c.offset);
        uint32_t want = granules_touched(((1ull << s.bytes) - 1) << s.target);
        if (s.bytes >= 64) want = 0xff;
        if (c.op == REQ_ATOMIC_STORE) {
          note("%s in the fenced set completed with Comp", req_op_name(c.op));
        } else {
          note("%s in the fenced set: RespErr %d, poison %02x", req_op_name(c.op), t->rerr, t->rpoison);
          if (t->rerr != ERR_DERR)
            fail("%s in the fenced set returned RespErr %d, expected DERR", req_op_name(c.op), t->rerr);
          if ((t->rpoison & want) != want)
            fail("%s in the fenced set returned poison %02x, the old value's granules %02x must be poisoned",
                 req_op_name(c.op), t->rpoison, want);
        }
      }
    });
    then("", clean_step({in_set(env, 2), in_set(env, 3), in_set(env, 4), in_set(env, 5)}));
    act("", [this](Env& e) {
      for (const Case& c : cases) {
        uint64_t line = in_set(e, c.k);
        AtomicShape s = atomic_shape(c.op, c.size, c.offset);
        uint32_t want = granules_touched(((1ull << s.bytes) - 1) << s.target);
        if ((e.mem->poison(line) & want) != want)
          fail("memory line %llx holds poison %02x after %s in the fenced set, granules %02x must be poisoned",
               (unsigned long long)line, e.mem->poison(line), req_op_name(c.op), want);
      }
    });
    act("fence cleared", [](Env& e) {
      e.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, 0);
      for (uint32_t s : {EHN_ERR_SRC_SLC_DATA, EHN_ERR_SRC_MEM, EHN_ERR_SRC_DB})
        e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    finish();
  }
};

// Register map: unused addresses, read-only and pulse registers, byte strobes on every mode register, mode
// refusals with PSLVERR, and the interrupt gated by its enable
struct RegisterMapTest : StepTest {
  struct Reg {
    uint32_t addr;
    uint32_t mask;
  };
  std::vector<Reg> modes;
  std::map<uint32_t, uint32_t> value;  // what each mode register holds
  uint64_t unmapped = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 4;
    cfg.num_rni = 2;
    cfg.footprint = {spare_line(cfg, 1)};
    cfg.allow_irq = true;
    unmapped = (cfg.region_base + (1ull << cfg.region_log2)) >> 6;
  }

  static uint32_t region_ctrl(uint32_t v) {
    uint32_t size = v & EHN_REGION_CTRL_SIZE_MASK;
    size = std::min(std::max(size, EHN_REGION_CTRL_SIZE_MIN), EHN_REGION_CTRL_SIZE_MAX);
    return (v & (EHN_REGION_CTRL_VALID | EHN_REGION_CTRL_NID_MASK << EHN_REGION_CTRL_NID_SHIFT)) | size;
  }

  // Value a register keeps after a write under byte strobes
  static uint32_t strobed(const Reg& r, uint32_t old, uint32_t data, uint32_t strb) {
    uint32_t lanes = 0;
    for (int b = 0; b < 4; b++)
      if (strb >> b & 1) lanes |= 0xffu << (8 * b);
    uint32_t v = ((old & ~lanes) | (data & lanes)) & r.mask;
    for (uint32_t n = 0; n < EHN_REGIONS; n++)
      if (r.addr == EHN_REGION_CTRL(n)) return region_ctrl(v);
    return v;
  }

  void check_irq(bool want, const char* what) {
    wait_apb();
    wait_cycles(4);
    act("", [want, what](Env& e) {
      if (e.irq() != want) fail("%s: o_err_irq %d, expected %d", what, e.irq(), want);
    });
  }

  void build(Env& env) override {
    const Config& c = env.cfg;
    modes = {{EHN_RNF_BASE, EHN_NODE_ID_MASK},          {EHN_RNI_BASE, EHN_NODE_ID_MASK},
             {EHN_HASH_CTRL, EHN_HASH_CTRL_CHECK_EN},   {EHN_DIRECT_CTRL, 0x7},
             {EHN_STASH_EN, 0xffffffffu},               {EHN_WDOG_LIMIT, EHN_WDOG_LIMIT_MASK},
             {EHN_SCRUB_INTERVAL, EHN_SCRUB_INTERVAL_MASK}, {EHN_CLASS_FLOOR, 0x7f7f7f7fu},
             {EHN_GROUP_POLICY, 0xff}};
    for (uint32_t g = 0; g < 4; g++) modes.push_back({EHN_WAY_MASK(g), EHN_WAY_MASK_MASK});
    for (uint32_t w = 0; w < 3; w++) modes.push_back({EHN_GROUP_MAP(16 * w), 0xffffffffu});
    for (uint32_t n = 0; n < EHN_REGIONS; n++) {
      modes.push_back({EHN_REGION_BASE_LO(n), EHN_REGION_BASE_LO_MASK});
      modes.push_back({EHN_REGION_BASE_HI(n), EHN_REGION_BASE_HI_MASK});
      modes.push_back({EHN_REGION_CTRL(n), 0x80007f3fu});
    }
    for (const Reg& r : modes) value[r.addr] = 0;
    value[EHN_RNI_BASE] = 32;
    for (uint32_t g = 0; g < 4; g++) value[EHN_WAY_MASK(g)] = 0xffff;
    for (uint32_t n = 0; n < EHN_REGIONS; n++) value[EHN_REGION_CTRL(n)] = EHN_REGION_CTRL_SIZE_MIN;
    value[EHN_RNF_BASE] = c.rnf_base;
    value[EHN_RNI_BASE] = c.rni_base;
    value[EHN_WDOG_LIMIT] = c.wdog_limit & EHN_WDOG_LIMIT_MASK;
    value[EHN_REGION_BASE_LO(0)] = (uint32_t)c.region_base & EHN_REGION_BASE_LO_MASK;
    value[EHN_REGION_BASE_HI(0)] = (uint32_t)(c.region_base >> 32) & EHN_REGION_BASE_HI_MASK;
    value[EHN_REGION_CTRL(0)] =
        (uint32_t)c.region_log2 | c.mem_nid << EHN_REGION_CTRL_NID_SHIFT | EHN_REGION_CTRL_VALID;
    prologue(0);

    // Read unused addresses as zero, and ignore writes to them without an error
    act("unused addresses", [](Env& e) {
      for (uint32_t a : {0x05Cu, 0x06Cu, 0x07Cu, 0x180u, 0x1FCu, 0x2C0u, 0x2FCu, 0x314u, 0x37Cu, 0x388u, 0x400u,
                         0x800u, 0xFFCu}) {
        e.apb.push_write(a, 0xffffffffu);
        e.apb.push_check(a, ~0u, 0);
      }
    });
    wait_apb();

    // Ignore writes to read-only registers, and read the pulse registers as zero
    act("read-only and pulse registers", [](Env& e) {
      e.apb.push_write(EHN_ID, 0);
      e.apb.push_check(EHN_ID, ~0u, EHN_ID_VALUE);
      e.apb.push_write(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK);
      e.apb.push_check(EHN_VB_ABSORBED, ~0u, 0);
      for (uint32_t i : {0u, 7u, 15u}) {
        e.apb.push_write(EHN_VB_ABSORB_ADDR_LO(i), 0xffffffffu);
        e.apb.push_write(EHN_VB_ABSORB_ADDR_HI(i), 0xffffffffu);
        e.apb.push_read(EHN_VB_ABSORB_ADDR_LO(i), nullptr);
        e.apb.push_read(EHN_VB_ABSORB_ADDR_HI(i), nullptr);
      }
      for (uint32_t s = 0; s < EHN_ERR_SOURCES; s++) {
        e.apb.push_write(EHN_ERR_ADDR_LO(s), 0xffffffffu);
        e.apb.push_write(EHN_ERR_ADDR_HI(s), 0xffffffffu);
        e.apb.push_write(EHN_ERR_INFO(s), 0xffffffffu);
        e.apb.push_write(EHN_ERR_STATUS(s), 0xffffffffu);
        e.apb.push_check(EHN_ERR_STATUS(s), ~0u, 0);
        e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, 0);
        e.apb.push_check(EHN_ERR_ADDR_HI(s), ~0u, 0);
        e.apb.push_check(EHN_ERR_INFO(s), ~0u, 0);
      }
      e.apb.push_write(EHN_IRQ_STATUS, EHN_IRQ_MASK);
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, 0);
      for (uint32_t a : {EHN_DEGRADE_CLEAR, EHN_FENCE_CLEAR, EHN_ABSORB_CLEAR}) {
        e.apb.push_write(a, 0xffffffffu);
        e.apb.push_check(a, ~0u, 0);
      }
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE | EHN_STATUS_FENCE_ALL, 0);
    });
    wait_apb();

    // Refuse a mode write outside the drained state under every byte strobe
    act("mode writes refused under byte strobes", [this](Env& e) {
      for (const Reg& r : modes) {
        for (uint32_t strb : {0x1u, 0x2u, 0x4u, 0x8u, 0xfu})
          e.apb.push_write_strb(r.addr, r.addr == EHN_GROUP_POLICY ? 0x55u : 0xa5a5a5a5u, strb, true);
        e.apb.push_check(r.addr, ~0u, value[r.addr]);
      }
      for (uint32_t bit : {EHN_CTRL_BCAST_ALL, EHN_CTRL_POISON_MODE_ERR, EHN_CTRL_SCRUB_EN})
        e.apb.push_write_strb(EHN_CTRL, bit, 0x1, true);
      e.apb.push_write_strb(EHN_CTRL, 0xffffff00u, 0xe);
      e.apb.push_check(EHN_CTRL, ~0u, 0);
    });
    wait_apb();

    // Write every byte lane of every mode register while drained, then restore it
    act("mode writes under byte strobes while drained", [this](Env& e) {
      program_drain(e, true);
      for (const Reg& r : modes) {
        uint32_t v = value[r.addr];
        for (uint32_t strb : {0x1u, 0x2u, 0x4u, 0x8u, 0x5u, 0x0u}) {
          uint32_t data = r.addr == EHN_GROUP_POLICY ? 0x66u : 0x5ac3e10fu * (strb + 1);
          e.apb.push_write_strb(r.addr, data, strb);
          v = strobed(r, v, data, strb);
          e.apb.push_check(r.addr, ~0u, v);
        }
        e.apb.push_write(r.addr, value[r.addr]);
        e.apb.push_check(r.addr, ~0u, value[r.addr]);
      }
      uint32_t modes_on = EHN_CTRL_BCAST_ALL | EHN_CTRL_POISON_MODE_ERR | EHN_CTRL_SCRUB_EN;
      e.apb.push_write_strb(EHN_CTRL, EHN_CTRL_DRAIN_REQ | modes_on, 0x1);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ | modes_on);
      e.apb.push_write_strb(EHN_CTRL, 0, 0x2);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ | modes_on);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ);
      program_drain(e, false);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED, 0);
    });
    wait_apb();

    // The interrupt follows a pending record and its enable bit, and a corrected error raises nothing
    act("interrupt enable and status", [](Env& e) { e.apb.push_write(EHN_IRQ_ENABLE, 0); });
    check_irq(false, "no record");
    act("", [this](Env& e) { e.rni[0]->issue(REQ_READ_ONCE, unmapped, false, 0, true); });
    wait_quiet();
    act("", [](Env& e) {
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, EHN_IRQ_SRC(EHN_ERR_SRC_REQ));
      e.apb.push_write(EHN_IRQ_ENABLE, EHN_IRQ_MASK & ~EHN_IRQ_SRC(EHN_ERR_SRC_REQ));
    });
    check_irq(false, "request record pending, its enable clear");
    act("", [](Env& e) { e.apb.push_write_strb(EHN_IRQ_ENABLE, EHN_IRQ_SRC(EHN_ERR_SRC_REQ), 0x1); });
    check_irq(true, "request record pending, its enable set");
    act("", [](Env& e) {
      e.apb.push_check(EHN_IRQ_ENABLE, ~0u, EHN_IRQ_SRC(EHN_ERR_SRC_REQ) | (EHN_IRQ_MASK & ~0xFFu));
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_REQ), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, 0);
    });
    check_irq(false, "request record cleared");

    // Corrected errors in the SF, SLC tag and pLRU arrays are counted and raise no interrupt
    act("corrected errors", [](Env& e) {
      e.apb.push_write(EHN_IRQ_ENABLE, EHN_IRQ_MASK);
      uint64_t line = spare_line(e.cfg, 80);
      uint64_t set = line & (uint64_t)(e.cfg.sf_sets - 1);
      uint64_t slc_set = line & (uint64_t)(e.cfg.slc_sets - 1);
      e.sf[set & 3]->upset((int)(set >> 2), 3);
      e.slct[slc_set & 3]->upset((int)(slc_set >> 2), 3);
      e.sfp->upset((int)set, 2);
      e.rnf[2]->issue(REQ_READ_SHARED, line, true, 0);
    });
    wait_quiet();
    act("", [](Env& e) {
      for (uint32_t ce : {EHN_CE_SF, EHN_CE_SLC_TAG, EHN_CE_PLRU}) e.apb.push_check(EHN_CE_COUNT(ce), ~0u, 1);
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, 0);
    });
    check_irq(false, "corrected records only");
    act("", [](Env& e) {
      for (uint32_t ce = 0; ce < EHN_CE_SOURCES; ce++) {
        e.apb.push_write_strb(EHN_CE_COUNT(ce), 0x1234, 0x2);
        e.apb.push_check(EHN_CE_COUNT(ce), ~0u, 0);
      }
    });
    wait_apb();
    epilogue();
  }
};

TestRegistration reg_unique_grant("unique-grant-clears-monitor", maker<UniqueGrantTest>());
TestRegistration reg_grant_after_drain("pcrdgrant-after-drain", maker<GrantAfterDrainTest>());
TestRegistration reg_drain_credits_owed("drain-credits-owed", maker<DrainCreditsOwedTest>());
TestRegistration reg_atomic_fenced("atomic-fenced-miss", maker<AtomicFencedTest>());
TestRegistration reg_register_map("register-map", maker<RegisterMapTest>());

}  // namespace

}  // namespace ehn
