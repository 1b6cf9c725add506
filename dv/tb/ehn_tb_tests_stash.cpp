// Stash requests at the top level

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// Idle SLC read-hit latency of the specification, REQ sampled to first DAT flit
constexpr uint64_t HIT_LIMIT = 18;

// Requester keys: RN-F index, or RNI + I/O requester index
constexpr int RNI = 100;

constexpr int PULL = 1;
constexpr int REFUSE = 0;

uint32_t all_modes() { return EHN_DIRECT_CTRL_DCT_EN | EHN_DIRECT_CTRL_DMT_EN | EHN_DIRECT_CTRL_DWT_EN; }

// Directed stash cases on a few lines of their own
struct StashCase : StepTest {
  struct ReadSeen {
    uint64_t cycle;
    int op;
    int resp;
    uint64_t latency;
    LineData data;
  };
  std::map<std::pair<int, uint64_t>, ReadSeen> reads;
  std::map<std::pair<int, uint64_t>, uint64_t> done_at;  // last completion by (requester key, line)
  std::map<uint64_t, int> mem_reads_of, mem_writes_of;
  std::map<std::pair<int, uint64_t>, uint64_t> stash_answer_at;  // last stash answer by (RN-F index, line)
  std::vector<uint64_t> lines;

  void configure(Config& cfg) override {
    cfg.num_rnf = 4;
    cfg.num_rni = 1;
    for (int k = 0; k < 12; k++) lines.push_back(spare_line(cfg, 20 + k));
    cfg.footprint = lines;

    // Snooped caches keep what they may, so that each case knows the states it starts from
    cfg.snoop_keep = true;

    // An error record fails the case at its end, after the requester has reported the completion it got
    cfg.allow_irq = true;

    // The partner returns every credit at once, so that the hit latency is the slice's own
    cfg.tx_credits_min = LINK_CREDITS;
    cfg.credit_delay_max = 0;
    cfg.credit_return_prob = 1.0;
  }

  static Requester& who(Env& e, int key) { return key >= RNI ? *e.rni[key - RNI] : *e.rnf[key]; }

  void start(Env& env) override {
    env.mem->on_read = [this](uint64_t line, uint32_t, DatFlit*) { mem_reads_of[line]++; };
    env.mem->on_write = [this](uint64_t line, bool) { mem_writes_of[line]++; };
    record_snoops(env);
    for (auto& r : env.rnf) {
      Requester* rn = r.get();

      // Hold every stash answer for a while, so that an early Comp is told apart from one that waits for it
      rn->snoop_delay = [](const SnpFlit& f) { return is_stash_snoop(f.opcode) ? 40 : -1; };
      rn->snoop_answered = [this, rn](const SnpFlit& f, const SnpAnswer&, uint64_t at) {
        if (is_stash_snoop(f.opcode)) stash_answer_at[{rn->index, f.addr >> 3}] = at;
      };
      rn->on_done = [this, &env, rn](const Txn& t) { done_at[{rn->index, t.line}] = env.now; };
    }
    for (auto& r : env.rni) {
      Requester* rn = r.get();
      rn->on_done = [this, &env, rn](const Txn& t) { done_at[{RNI + rn->index, t.line}] = env.now; };
    }
    StepTest::start(env);
  }

  void read_checked(Env& env, Requester& r, const Txn& t) override {
    uint64_t sampled = env.req_sample_cycle(r.node_id, (uint32_t)t.id);
    uint64_t latency = sampled && t.first_data_at >= sampled ? t.first_data_at - sampled : 0;
    reads[{r.caching ? r.index : RNI + r.index, t.line}] = {env.now, t.op, t.rresp, latency, t.rdata};
  }

  // Write STASH_EN through the drain handshake, and tell the models
  void set_stash_en(uint32_t mask) {
    act("", [mask](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_STASH_EN, mask);
      e.apb.push_check(EHN_STASH_EN, ~0u, mask);
      program_drain(e, false);
      e.cfg.stash_en = mask;
    });
    wait_apb();
  }

  void set_modes(uint32_t direct, uint32_t policy0) {
    act("", [direct, policy0](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_DIRECT_CTRL, direct);
      e.apb.push_write(EHN_GROUP_POLICY, policy0 << EHN_GROUP_POLICY_SHIFT(0));
      program_drain(e, false);
    });
    wait_apb();
  }

  void take_shared(int rn, uint64_t line) {
    act("", [rn, line](Env& e) { e.rnf[rn]->issue(REQ_READ_SHARED, line, true, 0); });
    wait_quiet();
  }

  // One stash request to the node ID of the target, which pulls or refuses when it may choose
  void stash(int key, int op, uint64_t line, int target_rn, int choice, bool ack = false) {
    act("", [key, op, line, target_rn, choice, ack](Env& e) {
      for (auto& r : e.rnf) r->stash_choice = [choice](const SnpFlit&) { return choice; };
      if (who(e, key).issue_stash(op, line, (int)e.rnf[target_rn]->node_id, ack) < 0)
        fail("%s to line %llx could not be issued", req_op_name(op), (unsigned long long)line);
    });
    wait_quiet();
  }

  // Targets that are not valid, by kind: an I/O node, the requester itself, an RN-F with STASH_EN off (with
  // STASH_EN 0xb), and stash_nid_valid clear. Each kind has its requester.
  static uint32_t invalid_nid(Env& e, int kind) {
    if (kind == 0) return e.cfg.rni_base;
    if (kind == 1) return e.rnf[0]->node_id;
    return kind == 2 ? e.rnf[2]->node_id : e.rnf[1]->node_id;
  }
  static int invalid_key(int kind) { return kind == 1 ? 0 : kind == 0 ? 1 : RNI; }

  void stash_invalid(int op, uint64_t line, int kind) {
    act("", [op, line, kind](Env& e) {
      if (who(e, invalid_key(kind)).issue_stash(op, line, (int)invalid_nid(e, kind), false, kind != 3) < 0)
        fail("%s to line %llx could not be issued", req_op_name(op), (unsigned long long)line);
    });
    wait_quiet();
  }

  int snoops_to(int rn, uint64_t line, int op, uint64_t from) const {
    int n = 0;
    for (auto& s : snoops) n += s.rn == rn && s.line == line && s.op == op && s.cycle >= from;
    return n;
  }

  int stash_snoops_on(uint64_t line, uint64_t from) const {
    int n = 0;
    for (auto& s : snoops) n += s.line == line && is_stash_snoop(s.op) && s.cycle >= from;
    return n;
  }

  int all_snoops_on(uint64_t line, uint64_t from) const {
    int n = 0;
    for (auto& s : snoops) n += s.line == line && s.cycle >= from;
    return n;
  }

  const SnoopSeen* last_snoop(int rn, uint64_t line, int op) const {
    for (auto it = snoops.rbegin(); it != snoops.rend(); ++it)
      if (it->rn == rn && it->line == line && it->op == op) return &*it;
    return nullptr;
  }

  // Check the snoops sent since the mark: one stash snoop of the given kind to the target and the given count
  // of other snoops of the given opcode
  void expect_snoops(std::shared_ptr<uint64_t> mark, uint64_t line, int target, int stash_op, int other_op,
                     std::vector<int> others) {
    act("", [this, mark, line, target, stash_op, other_op, others](Env&) {
      int n = stash_snoops_on(line, *mark);
      int want = stash_op ? 1 : 0;
      if (n != want || (stash_op && snoops_to(target, line, stash_op, *mark) != 1))
        fail("line %llx: %d stash snoops, expected %d %s to RN-F %d", (unsigned long long)line, n, want,
             stash_op ? snp_op_name(stash_op) : "", target);
      if (!other_op && all_snoops_on(line, *mark) != n)
        fail("line %llx: %d snoops besides the stash snoop, expected none", (unsigned long long)line,
             all_snoops_on(line, *mark) - n);
      for (int rn : others)
        if (snoops_to(rn, line, other_op, *mark) != 1)
          fail("line %llx: RN-F %d got %d %s, expected 1", (unsigned long long)line, rn,
               snoops_to(rn, line, other_op, *mark), snp_op_name(other_op));
      if (stash_op) {
        const SnoopSeen* s = last_snoop(target, line, stash_op);
        if (s && s->ret_to_src) fail("%s with RetToSrc set", snp_op_name(stash_op));
        for (auto& o : snoops)
          if (o.line == line && o.cycle >= *mark && !is_stash_snoop(o.op) && s && o.cycle > s->cycle)
            fail("line %llx: %s to RN-F %d after the stash snoop", (unsigned long long)line, snp_op_name(o.op), o.rn);
      }
    });
  }

  std::shared_ptr<uint64_t> mark_now() {
    auto mark = std::make_shared<uint64_t>(0);
    act("", [mark](Env& e) { *mark = e.now; });
    return mark;
  }

  void expect_state(int rn, uint64_t line, LineState want) {
    act("", [rn, line, want](Env& e) {
      LineState st = e.rnf[rn]->state_of(line);
      if (st != want)
        fail("RN-F %d holds line %llx in %s, expected %s", rn, (unsigned long long)line, state_name(st),
             state_name(want));
    });
  }

  // Snoop-filter entry of a line: presence, state (-1 for any valid one) and owner index (-1 for any)
  void expect_sf(uint64_t line, uint32_t presence, int state, int owner = -1) {
    act("", [line, presence, state, owner](Env& e) {
      uint32_t pres = 0;
      int st = SF_INVALID, own = 0;
      if (!e.sf_lookup(line, &pres, &st, &own)) st = SF_INVALID;
      if (st == SF_INVALID) pres = 0;
      bool ok = pres == presence && (state < 0 ? st != SF_INVALID : st == state) && (owner < 0 || own == owner);
      if (!ok)
        fail("SF entry of line %llx: presence %08x state %d owner %d, expected %08x state %d owner %d",
             (unsigned long long)line, pres, st, own, presence, state, owner);
    });
  }

  // A read after the fallback hits the SLC: no memory read, and the data within the hit latency
  void expect_hit(int key, uint64_t line, bool hit = true) {
    auto before = std::make_shared<int>(0);
    act("", [this, key, line, before](Env& e) {
      *before = mem_reads_of[line];
      Requester& r = who(e, key);
      r.issue(r.caching ? REQ_READ_SHARED : REQ_READ_ONCE, line, r.caching, 0);
    });
    wait_quiet();
    act("", [this, key, line, before, hit](Env&) {
      int n = mem_reads_of[line] - *before;
      auto it = reads.find({key, line});
      if (it == reads.end()) {
        fail("no read of line %llx was recorded", (unsigned long long)line);
        return;
      }
      note("read of line %llx: %d memory reads, first DAT flit %llu cycles after the REQ flit", (unsigned long long)line,
           n, (unsigned long long)it->second.latency);
      if (hit && n) fail("line %llx was read from memory, expected an SLC hit", (unsigned long long)line);
      if (!hit && !n) fail("line %llx was not read from memory, expected a miss", (unsigned long long)line);
      if (hit && (it->second.latency == 0 || it->second.latency > HIT_LIMIT))
        fail("SLC hit on line %llx took %llu cycles, limit %llu", (unsigned long long)line,
             (unsigned long long)it->second.latency, (unsigned long long)HIT_LIMIT);
    });
  }

  // The requester's Comp does not wait for the target's answer
  void expect_comp_first(int key, uint64_t line, int target) {
    act("", [this, key, line, target](Env&) {
      auto answer = stash_answer_at.find({target, line});
      auto it = done_at.find({key, line});
      if (answer == stash_answer_at.end() || it == done_at.end()) {
        fail("line %llx: no stash answer or no completion to compare", (unsigned long long)line);
        return;
      }
      if (it->second > answer->second)
        fail("line %llx: Comp reached the requester in cycle %llu, after the target answered in cycle %llu",
             (unsigned long long)line, (unsigned long long)it->second, (unsigned long long)answer->second);
    });
  }

  // A departure from the specification that leaves the data intact is reported at the end, so that the
  // rest of the case still runs
  void defer(const std::string& text) {
    note("ERROR (reported at the end): %s", text.c_str());
    if (deferred_failure.empty()) deferred_failure = text;
  }

  void expect_pulls(int target, uint64_t pulls) {
    act("", [target, pulls](Env& e) {
      if (e.rnf[target]->stash_pulls != pulls)
        fail("RN-F %d pulled %llu lines, expected %llu", target, (unsigned long long)e.rnf[target]->stash_pulls,
             (unsigned long long)pulls);
    });
  }

  void finish() {
    act("", [](Env& e) {
      for (auto& r : e.rnf) r->stash_choice = nullptr;
    });
    epilogue();
  }
};

// WriteUniqueFullStash accepted by the target, refused into the SLC, and refused under policy none
struct StashWriteFullTest : StashCase {
  void build(Env&) override {
    uint64_t x = lines[0], y = lines[1], z = lines[2], d = lines[3];
    prologue(0);
    set_stash_en(0xf);

    act("sharers A and B, then WriteUniqueFullStash from the I/O requester to C, which pulls", [](Env&) {});
    take_shared(0, x);
    take_shared(1, x);
    auto m1 = mark_now();
    stash(RNI, REQ_WRITE_UNIQUE_FULL_STASH, x, 2, PULL, true);
    expect_snoops(m1, x, 2, SNP_UNIQUE_STASH, SNP_MAKE_INVALID, {0, 1});
    expect_state(0, x, LS_I);
    expect_state(1, x, LS_I);
    expect_state(2, x, LS_UD);
    expect_sf(x, 1u << 2, SF_UNIQUE, 2);
    expect_pulls(2, 1);

    act("D reads the stashed line from C", [](Env&) {});
    auto m2 = mark_now();
    take_shared(3, x);
    act("", [this, m2, x](Env&) {
      if (all_snoops_on(x, *m2) != 1 || snoops_to(2, x, SNP_SHARED, *m2) + snoops_to(2, x, SNP_NOT_SHARED_DIRTY, *m2) +
                                                snoops_to(2, x, SNP_CLEAN, *m2) !=
                                            1)
        fail("D's read of line %llx did not snoop C once", (unsigned long long)x);
    });

    act("WriteUniqueFullStash to C, which refuses: the line is kept in the SLC", [](Env&) {});
    auto m3 = mark_now();
    stash(RNI, REQ_WRITE_UNIQUE_FULL_STASH, y, 2, REFUSE);
    expect_snoops(m3, y, 2, SNP_UNIQUE_STASH, 0, {});
    expect_state(2, y, LS_I);
    expect_sf(y, 0, SF_INVALID);
    act("", [this, y](Env&) {
      if (mem_writes_of[y]) fail("the refused stash of line %llx was written to memory", (unsigned long long)y);
    });
    expect_hit(RNI, y);

    act("policy none for the requester's group: the refused line goes to memory", [](Env&) {});
    set_modes(0, EHN_POLICY_NONE);
    stash(RNI, REQ_WRITE_UNIQUE_FULL_STASH, z, 2, REFUSE);
    act("", [this, z](Env&) {
      if (mem_writes_of[z] != 1)
        fail("the refused stash of line %llx made %d memory writes, expected 1", (unsigned long long)z,
             mem_writes_of[z]);
    });
    expect_hit(RNI, z, false);

    act("RN-F requester, target pulls with the group policy none", [](Env&) {});
    auto m4 = mark_now();
    stash(1, REQ_WRITE_UNIQUE_FULL_STASH, d, 3, PULL);
    expect_snoops(m4, d, 3, SNP_UNIQUE_STASH, 0, {});
    expect_state(3, d, LS_UD);
    expect_sf(d, 1u << 3, SF_UNIQUE, 3);
    act("", [this, d](Env&) {
      if (mem_writes_of[d]) fail("the pulled stash of line %llx was written to memory", (unsigned long long)d);
    });
    set_modes(0, EHN_POLICY_ALL);
    finish();
  }
};

// WriteUniquePtlStash merged with memory or with an owner's dirty data, then pulled or refused
struct StashWritePtlTest : StashCase {
  void build(Env&) override {
    uint64_t x = lines[0], y = lines[1], z = lines[2];
    prologue(0);
    set_stash_en(0xf);

    act("A holds the line dirty, WriteUniquePtlStash from the I/O requester to C, which pulls", [](Env&) {});
    take_dirty(0, x);
    auto m1 = mark_now();
    stash(RNI, REQ_WRITE_UNIQUE_PTL_STASH, x, 2, PULL, true);
    expect_snoops(m1, x, 2, SNP_UNIQUE_STASH, SNP_CLEAN_INVALID, {0});
    act("", [this, x](Env&) {
      const SnoopSeen* s = last_snoop(0, x, SNP_CLEAN_INVALID);
      if (s && !s->ret_to_src) defer("the owner's SnpCleanInvalid for WriteUniquePtlStash has no RetToSrc");
    });
    expect_state(0, x, LS_I);
    expect_state(2, x, LS_UD);
    expect_sf(x, 1u << 2, SF_UNIQUE, 2);

    act("no holder, WriteUniquePtlStash to C, which refuses: the merged line is kept in the SLC", [](Env&) {});
    auto m2 = mark_now();
    stash(RNI, REQ_WRITE_UNIQUE_PTL_STASH, y, 2, REFUSE);
    expect_snoops(m2, y, 2, SNP_UNIQUE_STASH, 0, {});
    expect_state(2, y, LS_I);
    expect_sf(y, 0, SF_INVALID);
    expect_hit(RNI, y);

    act("no holder, WriteUniquePtlStash from an RN-F to D, which pulls", [](Env&) {});
    auto m3 = mark_now();
    stash(1, REQ_WRITE_UNIQUE_PTL_STASH, z, 3, PULL);
    expect_snoops(m3, z, 3, SNP_UNIQUE_STASH, 0, {});
    expect_state(3, z, LS_UD);
    expect_sf(z, 1u << 3, SF_UNIQUE, 3);
    expect_pulls(2, 1);
    expect_pulls(3, 1);
    finish();
  }
};

// StashOnceUnique: sharers and a dirty owner invalidated, then a pull, and a refusal into the SLC
struct StashOnceUniqueTest : StashCase {
  void build(Env&) override {
    uint64_t x = lines[0], w = lines[1], y = lines[2];
    prologue(0);
    set_stash_en(0xf);

    act("sharers A and B, StashOnceUnique from the I/O requester to C, which pulls", [](Env&) {});
    take_shared(0, x);
    take_shared(1, x);
    auto m1 = mark_now();
    stash(RNI, REQ_STASH_ONCE_UNIQUE, x, 2, PULL);
    expect_snoops(m1, x, 2, SNP_STASH_UNIQUE, SNP_UNIQUE, {0, 1});
    expect_comp_first(RNI, x, 2);
    expect_state(0, x, LS_I);
    expect_state(1, x, LS_I);
    expect_state(2, x, LS_UC);
    expect_sf(x, 1u << 2, SF_UNIQUE, 2);

    act("A holds the line dirty, StashOnceUnique to C, which pulls A's data", [](Env&) {});
    take_dirty(0, w);
    auto m2 = mark_now();
    stash(RNI, REQ_STASH_ONCE_UNIQUE, w, 2, PULL);
    expect_snoops(m2, w, 2, SNP_STASH_UNIQUE, SNP_UNIQUE, {0});
    act("", [this, w](Env&) {
      const SnoopSeen* s = last_snoop(0, w, SNP_UNIQUE);
      if (s && !s->ret_to_src) defer("the owner's SnpUnique for StashOnceUnique has no RetToSrc");
    });
    expect_state(0, w, LS_I);
    expect_state(2, w, LS_UC);
    expect_sf(w, 1u << 2, SF_UNIQUE, 2);

    act("no holder, StashOnceUnique from an RN-F to C, which refuses: the line is allocated in the SLC", [](Env&) {});
    auto m3 = mark_now();
    stash(3, REQ_STASH_ONCE_UNIQUE, y, 2, REFUSE);
    expect_snoops(m3, y, 2, SNP_STASH_UNIQUE, 0, {});
    expect_comp_first(3, y, 2);
    expect_state(2, y, LS_I);
    expect_sf(y, 0, SF_INVALID);
    expect_hit(RNI, y);
    expect_pulls(2, 2);
    finish();
  }
};

// StashOnceShared: an owner that keeps SD, no holder at all, and a refusal into the SLC
struct StashOnceSharedTest : StashCase {
  void build(Env& env) override {
    uint64_t x = lines[0], y = lines[1], z = lines[2];
    prologue(0);
    set_stash_en(0xf);

    act("A holds the line dirty and keeps SD, StashOnceShared from the I/O requester to C, which pulls", [](Env&) {});
    take_dirty(0, x);
    act("", [&env](Env&) {
      env.rnf[0]->snoop_pick = [](const SnpFlit& f, const std::vector<SnpAnswer>& a) {
        for (size_t k = 0; k < a.size(); k++)
          if (f.opcode == SNP_SHARED && a[k].next == LS_SD) return (int)k;
        return -1;
      };
    });
    auto m1 = mark_now();
    stash(RNI, REQ_STASH_ONCE_SHARED, x, 2, PULL);
    expect_snoops(m1, x, 2, SNP_STASH_SHARED, SNP_SHARED, {0});
    expect_comp_first(RNI, x, 2);
    act("", [this, x](Env& e) {
      e.rnf[0]->snoop_pick = nullptr;
      const SnoopSeen* s = last_snoop(0, x, SNP_SHARED);
      if (s && !s->ret_to_src) defer("the owner's SnpShared for StashOnceShared has no RetToSrc");
    });
    expect_state(0, x, LS_SD);
    expect_state(2, x, LS_SC);
    expect_sf(x, 1u << 0 | 1u << 2, SF_OWNED, 0);

    act("no holder, StashOnceShared from an RN-F to C, which pulls UC", [](Env&) {});
    auto m2 = mark_now();
    stash(1, REQ_STASH_ONCE_SHARED, y, 2, PULL);
    expect_snoops(m2, y, 2, SNP_STASH_SHARED, 0, {});
    expect_state(2, y, LS_UC);
    expect_sf(y, 1u << 2, SF_UNIQUE, 2);

    act("no holder, StashOnceShared to C, which refuses: the line is allocated in the SLC", [](Env&) {});
    auto m3 = mark_now();
    stash(RNI, REQ_STASH_ONCE_SHARED, z, 2, REFUSE);
    expect_snoops(m3, z, 2, SNP_STASH_SHARED, 0, {});
    expect_state(2, z, LS_I);
    expect_sf(z, 0, SF_INVALID);
    expect_hit(RNI, z);
    expect_pulls(2, 2);
    finish();
  }
};

// A refused stash while the line is dirty in a third cache
struct StashDirtyThirdTest : StashCase {
  void build(Env& env) override {
    uint64_t x = lines[0], y = lines[1], z = lines[2];
    prologue(0);
    set_stash_en(0xf);
    auto pick = [&env](LineState keep) {
      env.rnf[0]->snoop_pick = [keep](const SnpFlit&, const std::vector<SnpAnswer>& a) {
        for (size_t k = 0; k < a.size(); k++)
          if (a[k].next == keep) return (int)k;
        return -1;
      };
    };

    act("A holds the line dirty and passes it on SnpShared, B's StashOnceShared to C is refused", [](Env&) {});
    take_dirty(0, x);
    act("", [pick](Env&) { pick(LS_I); });
    auto m1 = mark_now();
    stash(1, REQ_STASH_ONCE_SHARED, x, 2, REFUSE);
    expect_snoops(m1, x, 2, SNP_STASH_SHARED, SNP_SHARED, {0});
    expect_state(0, x, LS_I);
    expect_state(2, x, LS_I);
    expect_sf(x, 0, SF_INVALID);
    act("C reads the line: A's dirty data from the SLC", [](Env&) {});
    expect_hit(2, x);

    act("A keeps SD, B's StashOnceShared to C is refused", [](Env&) {});
    take_dirty(0, y);
    act("", [pick](Env&) { pick(LS_SD); });
    auto m2 = mark_now();
    stash(1, REQ_STASH_ONCE_SHARED, y, 2, REFUSE);
    expect_snoops(m2, y, 2, SNP_STASH_SHARED, SNP_SHARED, {0});
    expect_state(0, y, LS_SD);
    expect_state(2, y, LS_I);
    expect_sf(y, 1u << 0, -1, 0);
    act("", [](Env& e) { e.rnf[0]->snoop_pick = nullptr; });
    take_shared(2, y);
    expect_state(2, y, LS_SC);

    act("A holds the line dirty, the I/O requester's WriteUniquePtlStash to C is refused", [](Env&) {});
    take_dirty(0, z);
    auto m3 = mark_now();
    stash(RNI, REQ_WRITE_UNIQUE_PTL_STASH, z, 2, REFUSE);
    expect_snoops(m3, z, 2, SNP_UNIQUE_STASH, SNP_CLEAN_INVALID, {0});
    expect_state(0, z, LS_I);
    expect_state(2, z, LS_I);
    expect_hit(2, z);
    expect_pulls(2, 0);
    finish();
  }
};

// A target that is not valid: an I/O node, the requester itself, STASH_EN off, or stash_nid_valid clear
struct StashInvalidTargetTest : StashCase {
  void configure(Config& cfg) override {
    StashCase::configure(cfg);
    lines.clear();
    for (int k = 0; k < 19; k++) lines.push_back(spare_line(cfg, 40 + k));
    cfg.footprint = lines;
  }

  void build(Env&) override {
    prologue(0);
    set_stash_en(0xb);
    set_modes(all_modes(), EHN_POLICY_ALL);
    static const int ops[] = {REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH, REQ_STASH_ONCE_UNIQUE,
                              REQ_STASH_ONCE_SHARED};
    static const char* kinds[] = {"an I/O node", "the requester itself", "an RN-F with STASH_EN off",
                                  "stash_nid_valid clear"};

    // The stash part is dropped: the writes snoop the holder as WriteUnique does, the others snoop nobody
    for (int o = 0; o < 4; o++) {
      for (int k = 0; k < 4; k++) {
        uint64_t line = lines[o * 4 + k];
        int op = ops[o];
        act(std::string(req_op_name(op)) + " to " + kinds[k] + ", RN-F 3 holds the line in UC", [](Env&) {});
        take_shared(3, line);
        expect_state(3, line, LS_UC);
        auto m = mark_now();
        stash_invalid(op, line, k);
        act("", [this, m, line, op](Env&) {
          if (stash_snoops_on(line, *m))
            fail("line %llx: stash snoop to a target that is not valid", (unsigned long long)line);
          int want = is_stash_write(op) ? 1 : 0;
          int got = all_snoops_on(line, *m);
          if (got != want) fail("line %llx: %d snoops, expected %d", (unsigned long long)line, got, want);
        });
        expect_state(3, line, is_stash_write(op) ? LS_I : LS_UC);
      }
    }

    // Lines in no cache and not in the SLC: the line is allocated as the requester's, so a later read hits
    static const int fresh_ops[] = {REQ_WRITE_UNIQUE_FULL_STASH, REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED};
    for (int o = 0; o < 3; o++) {
      uint64_t line = lines[16 + o];
      int op = fresh_ops[o];
      int kind = o + 1;
      act(std::string(req_op_name(op)) + " to " + kinds[kind] + " on a line in no cache", [](Env&) {});
      stash_invalid(op, line, kind);
      act("", [this, line, op](Env&) {
        int want = is_stash_write(op) ? 0 : 1;
        if (mem_reads_of[line] != want)
          fail("line %llx: %d memory reads, expected %d", (unsigned long long)line, mem_reads_of[line], want);
      });
      expect_hit(RNI, line);
    }
    act("", [](Env& e) {
      for (auto& r : e.rnf)
        if (r->stash_snoops) fail("RN-F %d got %llu stash snoops", r->index, (unsigned long long)r->stash_snoops);
    });
    set_modes(0, EHN_POLICY_ALL);
    finish();
  }
};

// A target that holds the line refuses and keeps its state
struct StashTargetHoldsTest : StashCase {
  void build(Env&) override {
    uint64_t x = lines[0], y = lines[1], z = lines[2], w = lines[3];
    prologue(0);
    set_stash_en(0xf);

    act("C holds the line in UC, StashOnceShared to C", [](Env&) {});
    take_shared(2, x);
    expect_state(2, x, LS_UC);
    auto m1 = mark_now();
    stash(RNI, REQ_STASH_ONCE_SHARED, x, 2, PULL);
    expect_snoops(m1, x, 2, SNP_STASH_SHARED, 0, {});
    expect_state(2, x, LS_UC);
    expect_sf(x, 1u << 2, SF_UNIQUE, 2);

    act("C holds the line dirty, StashOnceUnique to C", [](Env&) {});
    take_dirty(2, y);
    auto m2 = mark_now();
    stash(RNI, REQ_STASH_ONCE_UNIQUE, y, 2, PULL);
    expect_snoops(m2, y, 2, SNP_STASH_UNIQUE, 0, {});
    expect_state(2, y, LS_UD);
    expect_sf(y, 1u << 2, SF_UNIQUE, 2);

    act("B and C share the line, StashOnceUnique to C invalidates B only", [](Env&) {});
    take_shared(1, z);
    take_shared(2, z);
    auto m3 = mark_now();
    stash(RNI, REQ_STASH_ONCE_UNIQUE, z, 2, PULL);
    expect_snoops(m3, z, 2, SNP_STASH_UNIQUE, SNP_UNIQUE, {1});
    expect_state(1, z, LS_I);
    expect_state(2, z, LS_SC);
    act("", [z](Env& e) {
      uint32_t pres = 0;
      int st = 0, own = 0;
      if (!e.sf_lookup(z, &pres, &st, &own) || !(pres >> 2 & 1) || (pres >> 1 & 1))
        fail("SF entry of line %llx: presence %08x, expected C listed and B not", (unsigned long long)z, pres);
    });

    act("C holds the line dirty, WriteUniqueFullStash to C invalidates C first, then C pulls", [](Env&) {});
    take_dirty(2, w);
    auto m4 = mark_now();
    stash(RNI, REQ_WRITE_UNIQUE_FULL_STASH, w, 2, PULL);
    expect_snoops(m4, w, 2, SNP_UNIQUE_STASH, SNP_MAKE_INVALID, {2});
    expect_state(2, w, LS_UD);
    expect_sf(w, 1u << 2, SF_UNIQUE, 2);
    expect_pulls(2, 1);
    finish();
  }
};

// A target whose own request to the line is outstanding refuses, and its request is served afterwards
struct StashTargetOwnRequestTest : StashCase {
  void build(Env&) override {
    uint64_t x = lines[0], y = lines[1];
    prologue(0);
    set_stash_en(0xf);
    static const int ops[] = {REQ_STASH_ONCE_SHARED, REQ_STASH_ONCE_UNIQUE};
    static const int reqs[] = {REQ_READ_SHARED, REQ_READ_UNIQUE};
    static const int snps[] = {SNP_STASH_SHARED, SNP_STASH_UNIQUE};
    for (int k = 0; k < 2; k++) {
      uint64_t line = k ? y : x;
      int op = ops[k], req = reqs[k], snp = snps[k];
      act(std::string("C's ") + req_op_name(req) + " held in the mesh, " + req_op_name(op) + " to C", [](Env&) {});
      auto m = mark_now();
      act("", [line, op, req](Env& e) {
        Requester& c = *e.rnf[2];
        c.req_delay = [req](const Txn& t) { return t.op == req ? 400 : 0; };
        c.issue(req, line, true, 0);
        for (auto& r : e.rnf) r->stash_choice = [](const SnpFlit&) { return PULL; };
        e.rni[0]->issue_stash(op, line, (int)c.node_id, false);
      });
      wait_quiet();
      act("", [this, m, line, snp, req](Env& e) {
        e.rnf[2]->req_delay = nullptr;
        const SnoopSeen* s = last_snoop(2, line, snp);
        if (stash_snoops_on(line, *m) != 1 || !s) {
          fail("line %llx: expected one %s to C", (unsigned long long)line, snp_op_name(snp));
          return;
        }
        if (!s->busy) fail("C's %s was not outstanding when the stash snoop arrived", req_op_name(req));
        auto it = reads.find({2, line});
        if (it == reads.end() || it->second.cycle < s->cycle)
          fail("C's %s did not complete after the stash snoop", req_op_name(req));
      });
      expect_state(2, line, LS_UC);
    }
    expect_pulls(2, 0);
    finish();
  }
};

// The protocol model's case: C's ReadUnique held in the mesh while A stashes into C
struct StashDeclinedTest : StashCase {
  LineData written;

  void build(Env&) override {
    uint64_t x = lines[0];
    prologue(0);
    set_stash_en(0xf);
    auto m = mark_now();
    act("C's ReadUnique held in the mesh, A's WriteUniqueFullStash to C", [this, x](Env& e) {
      Requester& c = *e.rnf[2];
      c.req_delay = [](const Txn& t) { return t.op == REQ_READ_UNIQUE ? 400 : 0; };
      c.stash_choice = [](const SnpFlit&) { return PULL; };
      c.issue(REQ_READ_UNIQUE, x, true, 0);
      Requester& a = *e.rnf[0];
      int id = a.issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, x, (int)c.node_id, false);
      if (id < 0 || !a.txn(id)) {
        fail("A's WriteUniqueFullStash could not be issued");
        return;
      }
      written = a.txn(id)->wdata;
    });
    wait_quiet();
    act("", [this, m, x](Env& e) {
      e.rnf[2]->req_delay = nullptr;
      const SnoopSeen* s = last_snoop(2, x, SNP_UNIQUE_STASH);
      if (stash_snoops_on(x, *m) != 1 || !s) {
        fail("C got %d stash snoops, expected one SnpUniqueStash", stash_snoops_on(x, *m));
        return;
      }
      if (!s->busy) fail("C's ReadUnique was not outstanding when SnpUniqueStash arrived");
      auto it = reads.find({2, x});
      if (it == reads.end() || it->second.data != written) fail("C's ReadUnique does not return A's data");
    });
    expect_state(2, x, LS_UC);
    expect_pulls(2, 0);
    finish();
  }
};

// Stash answers that the specification does not allow are logged and dropped, and the legal answer decides
struct StashAnswerErrorsTest : StashCase {
  struct Pending {
    uint64_t at;
    Chan ch;
    Bits flit;
  };
  std::deque<Pending> pending;
  int mode = 0;  // 1: SnpResp with a data pull from a holder, 2: snoop data
  uint32_t snoop_txn = 0;

  bool answer(Env& env, Requester& r, const SnpFlit& f) override {
    if (!is_stash_snoop(f.opcode) || !mode) return false;
    snoop_txn = f.txn_id;
    uint64_t line = f.addr >> 3;
    LineState st = r.state_of(line);
    uint8_t own = st == LS_I ? RESP_I : st == LS_SC ? RESP_SC : st == LS_SD ? RESP_SD : RESP_UC;
    if (mode == 1) {
      RspFlit bad;
      bad.tgt_id = f.src_id;
      bad.src_id = r.node_id;
      bad.txn_id = f.txn_id;
      bad.opcode = RSP_SNP_RESP;
      bad.resp = own;
      bad.data_pull = 1;
      env.send(CH_RSP, bad.pack());
    } else {
      LineData junk;
      std::memset(junk.b, 0xa5, LINE_BYTES);
      send_snoop_data(env, r, f, junk, RESP_I);
    }
    RspFlit good;
    good.tgt_id = f.src_id;
    good.src_id = r.node_id;
    good.txn_id = f.txn_id;
    good.opcode = RSP_SNP_RESP;
    good.resp = own;
    pending.push_back({env.now + 40, CH_RSP, good.pack()});
    return true;
  }

  bool step(Env& env) override {
    while (!pending.empty() && pending.front().at <= env.now) {
      env.send(pending.front().ch, pending.front().flit);
      pending.pop_front();
    }
    return StashCase::step(env);
  }

  void expect_proto_record(uint32_t mask, std::function<uint32_t(Env&)> info) {
    act("", [this, mask, info](Env& e) {
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_INFO(EHN_ERR_SRC_PROTO), mask, info(e));
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID, 0);
    });
    wait_apb();
  }

  void build(Env&) override {
    uint64_t x = lines[0], y = lines[1];
    prologue(0);
    set_stash_en(0xf);

    act("C holds the line in UC and answers StashOnceShared with a data pull, then without", [this](Env&) {
      mode = 1;
    });
    take_shared(2, x);
    auto m1 = mark_now();
    stash(RNI, REQ_STASH_ONCE_SHARED, x, 2, REFUSE);
    expect_snoops(m1, x, 2, SNP_STASH_SHARED, 0, {});
    expect_state(2, x, LS_UC);
    expect_sf(x, 1u << 2, SF_UNIQUE, 2);
    expect_proto_record(0xff7fff1fu, [this](Env& e) {
      return 1u << 28 | (uint32_t)RSP_SNP_RESP << 24 | e.rnf[2]->node_id << 16 | snoop_txn << 8 | RESP_UC;
    });

    act("C answers StashOnceUnique with snoop data, then with SnpResp I", [this](Env&) { mode = 2; });
    auto m2 = mark_now();
    stash(RNI, REQ_STASH_ONCE_UNIQUE, y, 2, REFUSE);
    expect_snoops(m2, y, 2, SNP_STASH_UNIQUE, 0, {});
    expect_state(2, y, LS_I);
    expect_proto_record(0xff000000u, [](Env&) { return 2u << 28 | (uint32_t)DAT_SNP_RESP_DATA << 24; });
    act("", [this](Env&) { mode = 0; });
    expect_hit(RNI, y);
    finish();
  }
};

// Random traffic with stash requests from every requester, targets valid and not, pulls and refusals
struct RandomStashTest : StepTest {
  uint64_t cycles = 30000;
  int rnf_count = NUM_RNF;
  int rni_count = 4;
  bool hot = false;
  uint32_t stash_mask = 0;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    for (auto* w : {&cfg.rnf_weights, &cfg.rni_weights}) {
      (*w)[REQ_WRITE_UNIQUE_FULL_STASH] = 2;
      (*w)[REQ_WRITE_UNIQUE_PTL_STASH] = 2;
      (*w)[REQ_STASH_ONCE_UNIQUE] = 3;
      (*w)[REQ_STASH_ONCE_SHARED] = 3;
    }
    cfg.num_rnf = rnf_count;
    cfg.num_rni = rni_count;
    cfg.max_outstanding = 4;
    cfg.issue_prob = 0.1;
    cfg.stash_accept_prob = 0.5;
    cfg.stash_invalid_prob = 0.25;
    if (hot) {
      for (int k = 0; k < 4; k++) cfg.footprint.push_back(region_line(cfg, 23 + (uint64_t)k * cfg.sf_sets));
      for (int i = 0; i < 4; i++) cfg.footprint.push_back(region_line(cfg, 900 + 7 * i));
      cfg.snoop_delay_max = 20;
      cfg.comp_ack_delay_max = 20;
    } else {
      mixed_footprint(cfg);
    }

    // About one RN-F in four may not be a target, through STASH_EN
    Rng pick(cfg.seed ^ 0x57a5u);
    for (int k = 0; k < rnf_count; k++)
      if (!pick.one_in(4)) stash_mask |= 1u << k;
  }

  void modes() {
    uint32_t mask = stash_mask;
    act("modes: DCT, DMT and DWT on, groups all, victim only, none and all, STASH_EN set", [mask](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_DIRECT_CTRL, all_modes());
      e.apb.push_write(EHN_GROUP_POLICY, EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(0) |
                                             EHN_POLICY_VICTIM << EHN_GROUP_POLICY_SHIFT(1) |
                                             EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(2) |
                                             EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(3));
      for (uint32_t w = 0; w < 3; w++) {
        uint32_t v = 0;
        for (uint32_t k = 0; k < 16; k++) v |= (k % 4) << EHN_GROUP_MAP_SHIFT(k);
        e.apb.push_write(EHN_GROUP_MAP(16 * w), v);
      }
      e.apb.push_write(EHN_STASH_EN, mask);
      program_drain(e, false);
      e.cfg.stash_en = mask;
    });
    wait_apb();
  }

  void build(Env&) override {
    prologue(0);
    modes();
    act("traffic starts", [this](Env& e) { traffic(e, true); });
    wait_cycles(cycles);
    act("", [](Env& e) {
      const RefModel& r = *e.refm;
      note("%llu stash requests, %llu with a valid target, %llu stash snoops, %llu pulls, %llu refusals, %llu pulled "
           "lines checked, %llu DMT reads, %llu DWT writes, %llu forwarded",
           (unsigned long long)r.stash_requests, (unsigned long long)r.stash_valid_requests,
           (unsigned long long)r.stash_snoops, (unsigned long long)e.counters["stash_pulls"],
           (unsigned long long)e.counters["stash_refusals"], (unsigned long long)r.stash_fills,
           (unsigned long long)e.mem->dmt_reads, (unsigned long long)e.mem->dwt_writes,
           (unsigned long long)e.counters["fwd_data"]);
      if (!r.stash_fills || !e.counters["stash_refusals"] || r.stash_valid_requests == r.stash_requests)
        fail("random stash traffic did not see pulls, refusals and targets that are not valid");
    });
    epilogue();
  }
};

// Few lines and slow answers, so that stash flows meet copy-backs, upgrades and other stashes on one line
struct RandomStashHotTest : RandomStashTest {
  RandomStashHotTest() {
    hot = true;
    cycles = 20000;
  }
};

// Reset while stash flows are busy, with requests queued in the first cycle after reset
struct StashResetTest : RandomStashTest {
  uint64_t reset_at = 0;
  uint32_t stash_en_read = ~0u;
  static constexpr int RESET_CYCLES = 6;

  StashResetTest() {
    rnf_count = 8;
    rni_count = 2;
  }

  void build(Env&) override {
    prologue(0);
    modes();
    act("traffic until a data pull is outstanding", [this](Env& e) { traffic(e, true); });
    wait_for("a data pull in flight after a few stash snoops", [](Env& e) {
      bool pull = false;
      for (auto& r : e.rnf) pull |= r->stash_busy();
      return pull && e.counters["stash_snoops"] >= 20;
    });
    act("data pull in flight, reset asserted", [this](Env& e) {
      traffic(e, false);
      note("  %llu stash snoops, %llu pulls before the reset", (unsigned long long)e.counters["stash_snoops"],
           (unsigned long long)e.counters["stash_pulls"]);
      reset_at = e.now;
      e.request_reset(RESET_CYCLES);
    });
    then("", [](Env& e) { return !e.in_reset(); });
    act("first cycle after reset: stash requests queued, STASH_EN read, registers programmed again", [this](Env& e) {
      e.cfg.stash_en = 0;
      e.apb.push_read(EHN_STASH_EN, &stash_en_read);
      e.rni[0]->issue_stash(REQ_WRITE_UNIQUE_FULL_STASH, e.cfg.footprint[0], (int)e.rnf[1]->node_id, false);
      e.rnf[0]->issue_stash(REQ_STASH_ONCE_UNIQUE, e.cfg.footprint[1], (int)e.rnf[1]->node_id, false);
      e.start_config();
    });
    wait_for("register programming", [](Env& e) { return e.config_done(); }, 400000);
    act("", [this](Env&) {
      if (stash_en_read != 0) fail("STASH_EN reads %08x after reset, expected 0", stash_en_read);
    });
    wait_quiet();
    modes();
    act("traffic after reset", [this](Env& e) { traffic(e, true); });
    wait_cycles(8000);
    epilogue();
  }
};

// Snoop data that the owner returns with DERR and no poison reaches the stash target with DERR on a pull
struct StashPullDerrTest : StashCase {
  int derr_beats = 0, ok_beats = 0;

  void configure(Config& cfg) override {
    StashCase::configure(cfg);
    cfg.accept_data_errors = true;
  }

  void build(Env& env) override {
    uint64_t x = lines[0];
    prologue(0);
    set_stash_en(0xf);

    act("A holds the line clean, and answers its snoop with SnpRespData SC and DERR", [](Env&) {});
    take_shared(0, x);
    expect_state(0, x, LS_UC);
    act("", [this, &env, x](Env&) {
      Requester* owner = env.rnf[0].get();
      owner->snoop_override = [&env, owner, x](const SnpFlit& f) {
        return (f.addr >> 3) == x && answer_data_derr(env, *owner, f);
      };
      env.rnf[2]->dat_seen = [this, &env](const DatFlit& f) {
        if (f.opcode != DAT_COMP_DATA || f.dbid != f.txn_id || f.src_id != env.cfg.slice_nid) return;
        (f.resp_err == ERR_DERR ? derr_beats : ok_beats)++;
      };
    });

    act("StashOnceShared from the I/O requester to C, which pulls", [](Env&) {});
    stash(RNI, REQ_STASH_ONCE_SHARED, x, 2, PULL);
    expect_state(2, x, LS_SC);
    act("", [this, &env](Env&) {
      env.rnf[0]->snoop_override = nullptr;
      env.rnf[2]->dat_seen = nullptr;
      note("pulled CompData beats: %d with DERR, %d with OK", derr_beats, ok_beats);
      if (derr_beats != 2 || ok_beats != 0)
        fail("the pulled CompData carries DERR on %d of 2 beats, expected both", derr_beats);
    });
    expect_pulls(2, 1);
    finish();
  }
};

TestRegistration reg_write_full("stash-write-full", maker<StashWriteFullTest>());
TestRegistration reg_pull_derr("stash-pull-derr", maker<StashPullDerrTest>());
TestRegistration reg_write_ptl("stash-write-ptl", maker<StashWritePtlTest>());
TestRegistration reg_once_unique("stash-once-unique", maker<StashOnceUniqueTest>());
TestRegistration reg_once_shared("stash-once-shared", maker<StashOnceSharedTest>());
TestRegistration reg_dirty_third("stash-declined-dirty-third", maker<StashDirtyThirdTest>());
TestRegistration reg_invalid("stash-invalid-target", maker<StashInvalidTargetTest>());
TestRegistration reg_holds("stash-target-holds", maker<StashTargetHoldsTest>());
TestRegistration reg_own("stash-target-own-request", maker<StashTargetOwnRequestTest>());
TestRegistration reg_declined("stash-declined-with-own-request", maker<StashDeclinedTest>());
TestRegistration reg_answer_errors("stash-answer-errors", maker<StashAnswerErrorsTest>());
TestRegistration reg_random("random-stash", maker<RandomStashTest>());
TestRegistration reg_random_hot("random-stash-hot", maker<RandomStashHotTest>());
TestRegistration reg_reset("stash-reset-busy", maker<StashResetTest>());

}  // namespace

}  // namespace ehn
