// Grant waits under class floors

#include <array>

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// 48 requesters, requester n in class n mod 4, each keeping its own ReadOnce outstanding, retried ones
// included. SLC allocation is off and memory answers after 300 cycles, so every read holds its tracker entry
// for the whole memory round trip and the tracker stays full. Every request retried after the warm-up is held
// to the grant bound.
struct FairnessFloorsTest : StepTest {
  std::array<int, 4> floors;
  std::array<int, 4> depth;  // ReadOnce kept outstanding by each requester of the class
  uint64_t cycles;
  const uint64_t warmup = 2000;
  uint64_t longest_life = 0;

  FairnessFloorsTest(std::array<int, 4> f, std::array<int, 4> d, uint64_t n) : floors(f), depth(d), cycles(n) {}

  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }

  void configure(Config& cfg) override {
    cfg.num_rnf = 32;
    cfg.num_rni = 16;
    cfg.rnf_weights = {{REQ_READ_ONCE, 1}};
    cfg.rni_weights = {{REQ_READ_ONCE, 1}};
    cfg.issue_prob = 1.0;
    cfg.mem_lat_min = 300;
    cfg.mem_lat_max = 300;
    cfg.check_grant_bound = true;
    cfg.class_of_rn.assign(48, 0);
    for (int i = 0; i < 48; i++) cfg.class_of_rn[i] = i % 4;
    for (int c = 0; c < 4; c++) cfg.floors[c] = floors[c];
    for (int i = 0; i < 48 * 8; i++) cfg.footprint.push_back(region_line(cfg, 1000 + 13 * i));
  }

  void build(Env& env) override {
    // Give each requester eight lines of its own and its class's depth
    int n = 0;
    for (auto* group : {&env.rnf, &env.rni})
      for (auto& r : *group) {
        const auto& fp = env.cfg.footprint;
        r->footprint.assign(fp.begin() + 8 * n, fp.begin() + 8 * (n + 1));
        r->max_outstanding = depth[r->qos_class];
        r->on_done = [this, &env](const Txn& t) { longest_life = std::max(longest_life, env.now - t.first_issue); };
        n++;
      }

    prologue(0);

    slc_alloc_off("SLC allocation off");

    act("traffic starts", [this](Env& e) {
      traffic(e, true);
      e.cfg.grant_check_from = e.now + warmup;
    });
    wait_cycles(cycles);
    epilogue();
  }

  void report(Env& env) override {
    uint64_t worst = 0, ahead = 0;
    std::string who = "none";
    std::array<uint64_t, 4> class_worst = {0, 0, 0, 0};
    for (auto* group : {&env.rnf, &env.rni})
      for (auto& r : *group) {
        int c = r->qos_class;
        class_worst[c] = std::max(class_worst[c], r->max_grant_wait);
        if (r->max_grant_wait > worst) {
          worst = r->max_grant_wait;
          ahead = r->max_grant_wait_ahead;
          who = std::string(r->caching ? "RN-F " : "RN-I ") + std::to_string(r->index) + ", class " +
                std::to_string(c);
        }
      }
    note("RetryAck %llu, PCrdGrant %llu, %llu retried requests measured", (unsigned long long)env.retry_acks,
         (unsigned long long)env.grants_total, (unsigned long long)env.grant_waits);
    note("longest wait by class: %llu, %llu, %llu, %llu grants", (unsigned long long)class_worst[0],
         (unsigned long long)class_worst[1], (unsigned long long)class_worst[2], (unsigned long long)class_worst[3]);
    note("longest wait of a retried request: %llu grants (%s, %llu credits owed ahead at its RetryAck, bound %d)",
         (unsigned long long)worst, who.c_str(), (unsigned long long)ahead, env.cfg.grant_bound);
    note("longest request life %llu cycles", (unsigned long long)longest_life);

    if (env.retry_acks < 100) fail("only %llu RetryAcks: the tracker was not held full", (unsigned long long)env.retry_acks);
    if (env.grant_waits == 0) fail("no retried request was measured");
    if (env.grant_bound_misses)
      fail("%llu of %llu retried requests waited more than %d grants and more than the credits owed ahead of "
           "them, longest %llu grants",
           (unsigned long long)env.grant_bound_misses, (unsigned long long)env.grant_waits, env.cfg.grant_bound,
           (unsigned long long)worst);
  }
};

// Floors of 16 in every class, two reads per requester
TestRegistration reg_even("fairness-floors-even", [] {
  return std::make_unique<FairnessFloorsTest>(std::array<int, 4>{16, 16, 16, 16}, std::array<int, 4>{2, 2, 2, 2},
                                              30000);
});

// Floors 32, 32, 0 and 0, four reads per requester of classes 0 and 1 and two per requester of classes 2 and 3
TestRegistration reg_split("fairness-floors-split", [] {
  return std::make_unique<FairnessFloorsTest>(std::array<int, 4>{32, 32, 0, 0}, std::array<int, 4>{4, 4, 2, 2},
                                              30000);
});

}  // namespace

}  // namespace ehn
