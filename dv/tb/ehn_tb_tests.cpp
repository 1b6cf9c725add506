// Top-level tests and entry point

#include <cstdlib>

#include "ehn_tb_env.h"

namespace ehn {

static void default_weights(Config& cfg) {
  cfg.rnf_weights = {{REQ_READ_SHARED, 10},     {REQ_READ_CLEAN, 5},       {REQ_READ_NOT_SHARED_DIRTY, 5},
                     {REQ_READ_UNIQUE, 8},      {REQ_MAKE_UNIQUE, 3},      {REQ_READ_ONCE, 3},
                     {REQ_READ_NO_SNP, 2},      {REQ_WRITE_UNIQUE_FULL, 2}, {REQ_WRITE_UNIQUE_PTL, 2},
                     {REQ_WRITE_NO_SNP_FULL, 1}, {REQ_WRITE_NO_SNP_PTL, 1}, {REQ_CLEAN_SHARED, 2},
                     {REQ_CLEAN_INVALID, 1},    {REQ_MAKE_INVALID, 1},     {REQ_CLEAN_UNIQUE, 6},
                     {REQ_EVICT, 3},            {REQ_WRITE_BACK_FULL, 5},  {REQ_WRITE_BACK_PTL, 3},
                     {REQ_WRITE_CLEAN_FULL, 3}, {REQ_WRITE_EVICT_FULL, 2}, {OP_STORE, 15},
                     {OP_DROP, 2}};
  cfg.rni_weights = {{REQ_READ_ONCE, 4},         {REQ_READ_NO_SNP, 3},       {REQ_WRITE_UNIQUE_FULL, 2},
                     {REQ_WRITE_UNIQUE_PTL, 3},  {REQ_WRITE_NO_SNP_FULL, 1}, {REQ_WRITE_NO_SNP_PTL, 2},
                     {REQ_CLEAN_SHARED, 1},      {REQ_CLEAN_INVALID, 1},     {REQ_MAKE_INVALID, 1}};
}

static uint64_t region_line(const Config& cfg, uint64_t offset) { return (cfg.region_base >> 6) + offset; }

// Lines that share one SF set, then lines in sets of their own
static void collide_footprint(Config& cfg, int set, int count, uint64_t first_k = 0) {
  for (int k = 0; k < count; k++) cfg.footprint.push_back(region_line(cfg, set + (first_k + k) * cfg.sf_sets));
}

// Random traffic, then a drain, a flush of every cache and the final memory check
struct RandomTest : Test {
  uint64_t cycles = 40000;
  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }
  int phase = 0;
  uint64_t phase_start = 0;
  LineCleaner cleaner;

  void configure(Config& cfg) override {
    default_weights(cfg);
    collide_footprint(cfg, 5, 20);
    collide_footprint(cfg, 6, 10, 3);
    for (int i = 0; i < 18; i++) cfg.footprint.push_back(region_line(cfg, 100 + 37 * i));
  }

  void set_traffic(Env& env, bool on) {
    for (auto& r : env.rnf) r->random_traffic = on;
    for (auto& r : env.rni) r->random_traffic = on;
  }

  virtual bool traffic_phase(Env& env) { return env.now - phase_start >= cycles; }

  void flush(Env& env) {
    for (auto& r : env.rnf) {
      std::vector<std::pair<uint64_t, LineState>> lines;
      for (auto& kv : r->cache()) lines.push_back({kv.first, kv.second.state});
      for (auto& l : lines) {
        if (l.second == LS_UD || l.second == LS_SD) {
          r->issue(REQ_WRITE_BACK_FULL, l.first, false, r->qos_class);
        } else if (l.second == LS_UDP) {
          r->issue(REQ_WRITE_BACK_PTL, l.first, false, r->qos_class);
        } else {
          r->issue(REQ_EVICT, l.first, false, r->qos_class);
        }
      }
    }
  }

  bool step(Env& env) override {
    switch (phase) {
      case 0:
        if (!env.in_reset()) {
          env.start_config();
          phase = 1;
        }
        return false;
      case 1:
        if (!env.config_done()) return false;
        note("registers programmed, traffic starts");
        set_traffic(env, true);
        phase = 2;
        phase_start = env.now;
        return false;
      case 2:
        if (!traffic_phase(env)) return false;
        set_traffic(env, false);
        note("traffic stops, draining");
        phase = 3;
        return false;
      case 3:
        if (!env.quiesced()) return false;
        flush(env);
        note("caches flushed");
        phase = 4;
        return false;
      case 4:
        if (!env.quiesced()) return false;
        cleaner.start_all(env);
        phase = 7;
        return false;
      case 7:
        // Write dirty SLC copies to memory for the final check
        if (!cleaner.step(env)) return false;
        phase_start = env.now;
        phase = 5;
        return false;
      case 5:
        if (env.now - phase_start < 200) return false;
        check_error_records(env, 0);
        phase = 6;
        return false;
      case 6:
        if (!env.apb.idle()) return false;
        env.refm->final_check();
        return true;
    }
    return true;
  }

  void report(Env& env) override {
    uint64_t cb = 0, cu = 0;
    for (auto& r : env.rnf) {
      cb += r->crossing_cb;
      cu += r->crossing_cu;
    }
    std::map<int, uint64_t> ops;
    for (auto& r : env.rnf)
      for (auto& kv : r->op_count) ops[kv.first] += kv.second;
    for (auto& r : env.rni)
      for (auto& kv : r->op_count) ops[kv.first] += kv.second;
    std::string s;
    for (auto& kv : ops) s += std::string(" ") + req_op_name(kv.first) + "=" + std::to_string(kv.second);
    note("requests:%s", s.c_str());
    note("grants checked %llu, snoops crossing copy-backs %llu, snoops crossing CleanUnique %llu",
         (unsigned long long)env.refm->grants, (unsigned long long)cb, (unsigned long long)cu);
  }
};

// Few lines shared by many requesters, with slow CompAcks and snoop answers
struct HotTest : RandomTest {
  void configure(Config& cfg) override {
    default_weights(cfg);
    cfg.num_rnf = 16;
    cfg.num_rni = 4;
    cfg.comp_ack_delay_max = 30;
    cfg.snoop_delay_max = 30;
    cfg.wdata_delay_max = 30;
    cfg.credit_delay_max = 20;
    cfg.max_outstanding = 4;
    collide_footprint(cfg, 17, 4);
    collide_footprint(cfg, 18, 2);
  }
};

struct SfThrashTest : RandomTest {
  void configure(Config& cfg) override {
    default_weights(cfg);
    cfg.rnf_weights[REQ_READ_SHARED] = 14;
    cfg.rnf_weights[REQ_READ_UNIQUE] = 12;
    cfg.rnf_weights[REQ_MAKE_INVALID] = 0;
    cfg.rnf_weights[OP_STORE] = 25;
    cfg.cache_lines = 16;
    cfg.num_rni = 1;
    collide_footprint(cfg, 9, 40);
    collide_footprint(cfg, 10, 24);
  }

  void report(Env& env) override {
    RandomTest::report(env);
    note("victim buffer peak %llu entries", (unsigned long long)env.counters["vb_peak"]);
    if (env.counters["vb_peak"] == 0) fail("no SF eviction was seen in the victim buffer");
  }
};

// Tracker held full by 48 requesters, with the grant bound checked per retried request. With several set,
// every requester keeps two ReadOnce to lines of its own outstanding, retried ones included. Otherwise a
// requester with a retried request issues nothing new until its credit comes, although requests it has
// already sent can still be retried.
struct RetryTest : RandomTest {
  bool spread = false;
  bool several = false;
  RetryTest(bool s, bool n) : spread(s), several(n) { cycles = 30000; }

  void configure(Config& cfg) override {
    cfg.num_rnf = 32;
    cfg.num_rni = 16;
    cfg.check_grant_bound = !getenv("EHN_TB_NO_BOUND");
    cfg.class_of_rn.assign(48, 0);
    if (several) {
      cfg.rnf_weights = {{REQ_READ_ONCE, 1}};
      cfg.rni_weights = {{REQ_READ_ONCE, 1}};
      cfg.max_outstanding = 2;
      cfg.issue_prob = 1.0;
      cfg.mem_lat_min = 280;
      cfg.mem_lat_max = 320;
      for (int i = 0; i < 48 * 8; i++) cfg.footprint.push_back(region_line(cfg, 1000 + 13 * i));
    } else {
      cfg.rnf_weights = {{REQ_READ_SHARED, 6}, {REQ_READ_UNIQUE, 3}, {REQ_READ_ONCE, 3},
                         {REQ_WRITE_UNIQUE_FULL, 1}, {OP_STORE, 2}, {REQ_EVICT, 2},
                         {REQ_WRITE_BACK_FULL, 3}, {REQ_CLEAN_UNIQUE, 1}};
      cfg.rni_weights = {{REQ_READ_ONCE, 4}, {REQ_READ_NO_SNP, 2}, {REQ_WRITE_UNIQUE_PTL, 2},
                         {REQ_WRITE_NO_SNP_FULL, 1}};
      cfg.max_outstanding = 6;
      cfg.issue_prob = 0.5;
      cfg.cache_lines = 16;
      cfg.mem_lat_min = 150;
      cfg.mem_lat_max = 200;
      cfg.hold_while_retried = true;
      for (int i = 0; i < 600; i++) cfg.footprint.push_back(region_line(cfg, 1000 + 13 * i));
    }
    if (spread) {
      // Floors that add up to less than the tracker, so that every class stays above its floor when full
      for (int i = 0; i < 48; i++) cfg.class_of_rn[i] = i % 4;
      for (int c = 0; c < 4; c++) cfg.floors[c] = several ? 15 : 2;
    }
  }

  // Give each requester eight lines of its own
  void start(Env& env) override {
    if (!several) return;
    const auto& fp = env.cfg.footprint;
    int n = 0;
    for (auto* group : {&env.rnf, &env.rni})
      for (auto& r : *group) {
        r->footprint.assign(fp.begin() + 8 * n, fp.begin() + 8 * (n + 1));
        n++;
      }
  }

  // Check the bound once the tracker has been full for a while
  bool step(Env& env) override {
    if (phase == 2 && !env.cfg.grant_check_from) env.cfg.grant_check_from = env.now + 2000;
    return RandomTest::step(env);
  }

  void report(Env& env) override {
    RandomTest::report(env);
    uint64_t worst = 0, ahead = 0, owed = 0;
    std::string who = "none";
    for (auto* group : {&env.rnf, &env.rni})
      for (auto& r : *group) {
        owed = std::max(owed, r->max_credits_owed);
        if (r->max_grant_wait > worst) {
          worst = r->max_grant_wait;
          ahead = r->max_grant_wait_ahead;
          who = std::string(r->caching ? "RN-F " : "RN-I ") + std::to_string(r->index);
        }
      }
    note("RetryAck %llu, PCrdGrant %llu, %llu retried requests measured", (unsigned long long)env.retry_acks,
         (unsigned long long)env.grants_total, (unsigned long long)env.grant_waits);
    note("at most %llu retried requests of one requester waited for credits at once", (unsigned long long)owed);
    note("longest wait of a retried request: %llu grants (%s, %llu credits owed ahead at its RetryAck, bound %d)",
         (unsigned long long)worst, who.c_str(), (unsigned long long)ahead, env.cfg.grant_bound);
    if (env.retry_acks < 100) fail("only %llu RetryAcks: the tracker was not held full", (unsigned long long)env.retry_acks);
    if (env.grant_bound_misses)
      fail("%llu of %llu retried requests waited more than %d grants and more than the credits owed ahead of "
           "them, longest %llu grants", (unsigned long long)env.grant_bound_misses,
           (unsigned long long)env.grant_waits, env.cfg.grant_bound, (unsigned long long)worst);
  }
};

// Back-invalidation crossing write-backs from the same requester
struct BiWbTest : RandomTest {
  int iter = 0, iters = 24, step_no = 0;
  uint64_t wait_until = 0;
  int set = 21;
  uint64_t extra = 0;

  void configure(Config& cfg) override {
    default_weights(cfg);
    cfg.cache_lines = 20;
    cfg.num_rni = 0;
    cfg.snoop_keep = true;
    collide_footprint(cfg, set, 16 + iters);
  }

  bool step(Env& env) override {
    if (phase < 2) {
      bool r = RandomTest::step(env);
      if (phase == 2) {
        set_traffic(env, false);
        phase = 10;
      }
      return r;
    }
    if (phase < 10) return RandomTest::step(env);
    Requester& a = *env.rnf[0];
    Requester& b = *env.rnf[1];
    const auto& fp = env.cfg.footprint;
    switch (step_no) {
      case 0:
        // A takes 16 lines of the set dirty
        if (!env.quiesced()) return false;
        for (int k = 0; k < 16; k++)
          if (a.state_of(fp[k]) == LS_I) a.issue(REQ_READ_UNIQUE, fp[k], true, 0);
        step_no = 1;
        return false;
      case 1:
        if (!env.quiesced()) return false;
        for (int k = 0; k < 16; k++)
          if (is_unique(a.state_of(fp[k]))) a.store(fp[k], true);
        wait_until = env.now + env.rng.range(0, 40);
        b.issue(REQ_READ_SHARED, fp[16 + iter], true, 0);
        step_no = 2;
        return false;
      case 2:
        // A writes everything back while B's read evicts one of its lines
        if (env.now < wait_until) return false;
        for (int k = 0; k < 16; k++)
          if (a.state_of(fp[k]) != LS_I) a.issue(REQ_WRITE_BACK_FULL, fp[k], false, 0);
        step_no = 3;
        return false;
      case 3:
        if (!env.quiesced()) return false;
        b.issue(REQ_EVICT, fp[16 + iter], false, 0);
        step_no = 4;
        return false;
      case 4:
        if (!env.quiesced()) return false;
        if (++iter < iters) {
          step_no = 0;
          return false;
        }
        phase = 3;
        return false;
    }
    return false;
  }

  void report(Env& env) override {
    RandomTest::report(env);
    if (env.rnf[0]->crossing_cb == 0) fail("no back-invalidation crossed a write-back in %d rounds", iters);
  }
};

// A snoop crossing the snooped requester's own CleanUnique
struct SnpCuTest : RandomTest {
  int iter = 0, iters = 40, step_no = 0;
  uint64_t wait_until = 0;

  void configure(Config& cfg) override {
    default_weights(cfg);
    cfg.num_rni = 0;
    cfg.snoop_keep = true;
    for (int i = 0; i < iters; i++) cfg.footprint.push_back(region_line(cfg, 300 + 7 * i));
  }

  bool step(Env& env) override {
    if (phase < 2) {
      bool r = RandomTest::step(env);
      if (phase == 2) {
        set_traffic(env, false);
        phase = 10;
      }
      return r;
    }
    if (phase < 10) return RandomTest::step(env);
    Requester& a = *env.rnf[0];
    Requester& b = *env.rnf[1];
    uint64_t line = env.cfg.footprint[iter];
    switch (step_no) {
      case 0:
        a.issue(REQ_READ_SHARED, line, true, 0);
        step_no = 1;
        return false;
      case 1:
        if (!env.quiesced()) return false;
        b.issue(REQ_READ_SHARED, line, true, 0);
        step_no = 2;
        return false;
      case 2:
        if (!env.quiesced()) return false;
        if (a.state_of(line) != LS_SC || b.state_of(line) != LS_SC) {
          note("round %d: line %llx not shared by both (%s, %s), skipped", iter, (unsigned long long)line,
               state_name(a.state_of(line)), state_name(b.state_of(line)));
          step_no = 4;
          return false;
        }
        a.issue(REQ_CLEAN_UNIQUE, line, true, 0);
        wait_until = env.now + env.rng.range(0, 6);
        step_no = 3;
        return false;
      case 3:
        if (env.now < wait_until) return false;
        b.issue(iter % 3 == 2 ? REQ_READ_UNIQUE : REQ_CLEAN_UNIQUE, line, true, 0);
        step_no = 4;
        return false;
      case 4:
        if (!env.quiesced()) return false;
        if (++iter < iters) {
          step_no = 0;
          return false;
        }
        phase = 3;
        return false;
    }
    return false;
  }

  void report(Env& env) override {
    RandomTest::report(env);
    uint64_t cu = env.rnf[0]->crossing_cu + env.rnf[1]->crossing_cu;
    if (cu == 0) fail("no snoop crossed a CleanUnique in %d rounds", iters);
  }
};

// Reset in mid-traffic, then a request in the first cycle a REQ credit is back
struct ResetTest : RandomTest {
  uint64_t reset_at = 15000;
  bool did_reset = false;
  bool first_checked = false;
  int after = 0;

  ResetTest() { cycles = 30000; }

  bool step(Env& env) override {
    if (!did_reset && phase == 2 && env.now - phase_start >= reset_at) {
      note("reset asserted in mid-traffic");
      did_reset = true;
      env.request_reset(10);
      phase = 0;
      after = 1;
      return false;
    }
    if (after == 1 && !env.in_reset()) {
      // Queue a request before the walk ends, so it leaves with the first credit
      env.rnf[0]->issue(REQ_READ_SHARED, env.cfg.footprint[0], true, 0);
      after = 2;
    }
    if (after == 2 && env.req_credit_seen() && !first_checked && env.req_sent_cycle(0)) {
      first_checked = true;
      note("first REQ credit after reset in cycle %llu, first request sent in cycle %llu",
           (unsigned long long)env.first_req_credit_cycle(), (unsigned long long)env.req_sent_cycle(0));
      if (env.req_sent_cycle(0) != env.first_req_credit_cycle() + 1)
        fail("the first request after reset did not leave in the cycle after the first REQ credit");
    }
    return RandomTest::step(env);
  }

  void report(Env& env) override {
    RandomTest::report(env);
    if (!did_reset || !first_checked) fail("the reset sequence did not run");
  }
};

// Start from random values in every flop
struct RandInitTest : RandomTest {
  RandInitTest() { cycles = 15000; }
  void configure(Config& cfg) override {
    RandomTest::configure(cfg);
    cfg.rand_init = true;
  }
};

// Unmapped addresses, illegal requests and an unknown source through the error flow
struct ErrorTest : RandomTest {
  int step_no = 0;
  ErrorTest() { cycles = 10000; }

  int first_txn = -1;
  uint64_t first_line = 0;

  void configure(Config& cfg) override {
    RandomTest::configure(cfg);
    cfg.allow_irq = true;
  }

  void start(Env& env) override {
    env.foreign.push_back(std::make_unique<Requester>(env, 0, false, 90, env.cfg.seed + 99));
  }

  bool step(Env& env) override {
    if (phase != 2 || step_no > 2) return RandomTest::step(env);
    if (step_no == 0) {
      set_traffic(env, false);
      uint64_t unmapped = (env.cfg.region_base + (1ull << env.cfg.region_log2) + 0x1000) >> 6;
      Requester& i0 = *env.rni[0];
      Requester& f0 = *env.rnf[0];
      Requester& f1 = *env.rnf[1];
      const auto& fp = env.cfg.footprint;

      // A mode write outside the drained state is refused
      refused_mode_write(env);

      // Unmapped: a read, a write and a dataless request
      first_line = unmapped;
      first_txn = i0.issue(REQ_READ_ONCE, unmapped, true, 0, true);
      i0.issue(REQ_WRITE_UNIQUE_PTL, unmapped + 1, false, 0, true);
      i0.issue(REQ_CLEAN_INVALID, unmapped + 2, false, 0, true);
      f0.issue(REQ_READ_SHARED, unmapped + 3, true, 0, true);
      f0.issue(REQ_WRITE_NO_SNP_FULL, unmapped + 4, true, 0, true);

      // Illegal for the role or for the CompAck table
      i0.issue(REQ_READ_SHARED, fp[0], true, 0, true);
      i0.issue(REQ_WRITE_BACK_FULL, fp[1], false, 0, true);
      i0.issue(REQ_CLEAN_UNIQUE, fp[2], true, 0, true);
      f1.issue(REQ_READ_UNIQUE, fp[3], false, 0, true);
      f1.issue(REQ_EVICT, fp[4], true, 0, true);
      f1.issue(REQ_WRITE_BACK_FULL, fp[5], true, 0, true);

      // Not served in this build
      f0.issue(REQ_ATOMIC_STORE, fp[6], false, 0, true);

      // Unknown source node
      env.foreign[0]->issue(REQ_READ_ONCE, fp[7], true, 0, true);
      step_no = 1;
      return false;
    }
    if (!env.quiesced() || !env.apb.idle()) return false;
    if (step_no == 1) {
      check_request_record(env, env.line_addr(first_line), env.cfg.rni_base, first_txn, REQ_READ_ONCE, 1);
      step_no = 2;
      return false;
    }
    note("error-flow requests completed, random traffic resumes");
    set_traffic(env, true);
    step_no = 3;
    phase_start = env.now;
    return false;
  }
};

std::vector<std::string> test_names() {
  std::vector<std::string> names = {"random",        "hot",   "retry-one-class", "retry-classes",
                                    "retry-one-class-single", "retry-classes-single", "sf-thrash",
                                    "bi-wb",         "snp-cu", "reset", "rand-init", "errors"};
  for (auto& kv : test_registry()) names.push_back(kv.first);
  return names;
}

std::unique_ptr<Test> make_test(const std::string& name) {
  std::unique_ptr<Test> t;
  if (name == "random") t = std::make_unique<RandomTest>();
  if (name == "retry-one-class") t = std::make_unique<RetryTest>(false, true);
  if (name == "retry-classes") t = std::make_unique<RetryTest>(true, true);
  if (name == "retry-one-class-single") t = std::make_unique<RetryTest>(false, false);
  if (name == "retry-classes-single") t = std::make_unique<RetryTest>(true, false);
  if (name == "sf-thrash") t = std::make_unique<SfThrashTest>();
  if (name == "hot") t = std::make_unique<HotTest>();
  if (name == "bi-wb") t = std::make_unique<BiWbTest>();
  if (name == "snp-cu") t = std::make_unique<SnpCuTest>();
  if (name == "reset") t = std::make_unique<ResetTest>();
  if (name == "rand-init") t = std::make_unique<RandInitTest>();
  if (name == "errors") t = std::make_unique<ErrorTest>();
  if (!t && test_registry().count(name)) t = test_registry()[name]();
  if (t) t->name = name;
  return t;
}

}  // namespace ehn

int main(int argc, char** argv) {
  using namespace ehn;
  std::string name;
  uint64_t seed = 1;
  long cycles = -1;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a == "--test" && i + 1 < argc) {
      name = argv[++i];
    } else if (a == "--seed" && i + 1 < argc) {
      seed = strtoull(argv[++i], nullptr, 0);
    } else if (a == "--cycles" && i + 1 < argc) {
      cycles = strtol(argv[++i], nullptr, 0);
    } else if (a == "--verbose") {
      g_log.verbose = true;
    } else if (a == "--list") {
      for (auto& n : test_names()) printf("%s\n", n.c_str());
      return 0;
    }
  }
  auto test = make_test(name);
  if (!test) {
    fprintf(stderr, "unknown test '%s'; --list shows the tests\n", name.c_str());
    return 2;
  }
  if (cycles >= 0 && !test->set_cycles((uint64_t)cycles)) {
    fprintf(stderr, "test '%s' has no traffic length, so --cycles cannot apply\n", name.c_str());
    return 2;
  }
  Config cfg;
  cfg.seed = seed;
#ifdef EHN_SF_SETS
  cfg.sf_sets = EHN_SF_SETS;
#endif
#ifdef EHN_SLC_SETS
  cfg.slc_sets = EHN_SLC_SETS;
#endif
  test->configure(cfg);
  Env env(cfg);
  return env.run(*test);
}
