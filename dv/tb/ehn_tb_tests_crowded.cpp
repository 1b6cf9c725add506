// Crowded snoop-filter sets and victim-buffer wake-ups

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// Traffic settings of the crowded-set test
struct CrowdedSettings {
  int exclusives = 0;
  int outstanding = 2;
  double issue_prob = 0.05;
  uint64_t held = 500;
  bool free_ways = true;
};

// Random requests of every opcode (exclusives only where the settings weight them) from 32 RN-Fs and 16 I/O
// requesters to 60 to 80 lines of two SF sets
struct CrowdedSetsTest : StepTest {
  static constexpr int SET_A = 41;
  static constexpr int SET_B = 42;
  static constexpr uint64_t PERIOD = 1500;
  CrowdedSettings set;
  uint64_t cycles = 20000;
  uint32_t stash_mask = 0;

  CrowdedSetsTest() = default;
  explicit CrowdedSetsTest(const CrowdedSettings& settings) : set(settings) {}

  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    cfg.rnf_weights[OP_ATOMIC] = 2;
    cfg.rni_weights[OP_ATOMIC] = 2;
    for (auto* w : {&cfg.rnf_weights, &cfg.rni_weights}) {
      (*w)[REQ_WRITE_UNIQUE_FULL_STASH] = 1;
      (*w)[REQ_WRITE_UNIQUE_PTL_STASH] = 1;
      (*w)[REQ_STASH_ONCE_UNIQUE] = 1;
      (*w)[REQ_STASH_ONCE_SHARED] = 1;
    }

    // Free SF ways often, so that a replay waiting for a victim-buffer entry may find it no longer needs one
    if (set.free_ways) {
      cfg.rni_weights[REQ_CLEAN_INVALID] = 4;
      cfg.rni_weights[REQ_MAKE_INVALID] = 4;
      cfg.rni_weights[REQ_WRITE_UNIQUE_FULL] = 4;
      cfg.rnf_weights[REQ_EVICT] = 8;
      cfg.rnf_weights[REQ_WRITE_BACK_FULL] = 8;
    }
    if (set.exclusives) cfg.rnf_weights[OP_EXCL_LOAD] = set.exclusives;

    cfg.num_rnf = NUM_RNF;
    cfg.num_rni = NUM_RNI;
    cfg.max_outstanding = set.outstanding;
    cfg.issue_prob = set.issue_prob;
    cfg.mem_lat_min = 40;
    cfg.mem_lat_max = 200;

    // Split 60 to 80 lines between the two sets
    Rng pick(cfg.seed ^ 0xc0deu);
    int lines = 60 + (int)pick.below(21);
    int in_a = lines / 2 + (int)pick.below(9) - 4;
    for (int k = 0; k < in_a; k++) cfg.footprint.push_back(region_line(cfg, SET_A + (uint64_t)k * cfg.sf_sets));
    for (int k = 0; k < lines - in_a; k++)
      cfg.footprint.push_back(region_line(cfg, SET_B + (uint64_t)(k + 7) * cfg.sf_sets));
    for (int k = 0; k < 32; k++)
      if (!pick.one_in(4)) stash_mask |= 1u << k;
  }

  void build(Env&) override {
    prologue(0);
    uint32_t mask = stash_mask;
    act("STASH_EN set", [mask](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_STASH_EN, mask);
      program_drain(e, false);
      e.cfg.stash_en = mask;
    });
    wait_apb();

    // Hold every snoop answer in the first part of each period until that part ends, so that the victim
    // buffer fills, waiters gather, and the held answers then free its entries together
    if (set.held) {
      act("snoop answers held in the first " + std::to_string(set.held) + " cycles of every 1500", [this](Env& e) {
        for (auto& r : e.rnf)
          r->snoop_delay = [this, &e](const SnpFlit& f) {
            uint64_t at = e.now % PERIOD;
            if (at >= set.held) return -1;
            return (int)(set.held - at + (f.txn_id & 7));
          };
      });
    }
    act("traffic starts", [this](Env& e) {
      note("%zu lines in SF sets %d and %d", e.cfg.footprint.size(), SET_A, SET_B);
      traffic(e, true);
    });
    wait_cycles(cycles);
    act("traffic stops, every request must complete", [this](Env& e) {
      note("victim buffer peak %llu entries, full for %llu cycles, %llu RetryAcks",
           (unsigned long long)e.counters["vb_peak"], (unsigned long long)e.counters["vb_full_cycles"],
           (unsigned long long)e.retry_acks);
      if (set.held && e.counters["vb_peak"] < (uint64_t)VB_ENTRIES) fail("the victim buffer was never full");
    });
    epilogue();
  }
};

// A replay woken by a victim-buffer free, met by new reads that need a victim. Eight back-invalidations from SF
// set P fill the buffer with their answers held, and a further read of P waits for an entry. After an Evict has
// freed a way of P (or with a second answer released), one answer is released, and four new reads that need
// victims in P and in the full set Q are sent at an offset from that release. The other held answers are
// released only once every read has been served.
struct VictimWakeTest : StepTest {
  static constexpr int FIRST_SET = 300;
  static constexpr int FIRST_OFFSET = -6;
  static constexpr int LAST_OFFSET = 33;
  static constexpr uint64_t HOLD = 1000000000ull;
  std::vector<uint64_t> held;
  int rounds = 0, waited = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 8;
    cfg.num_rni = 1;
    cfg.footprint = {spare_line(cfg, 1)};
    cfg.cache_lines = 64;
    cfg.snoop_delay_max = 2;
    cfg.comp_ack_delay_max = 2;
    cfg.wdata_delay_max = 2;
    cfg.in_flit_prob = 1.0;
    cfg.tx_credits_min = 16;
    cfg.tx_credits_max = 16;
    cfg.credit_delay_max = 1;
    cfg.credit_return_prob = 1.0;
    cfg.mem_lat_min = 100;
    cfg.mem_lat_max = 100;
    cfg.watchdog_cycles = 4000;
  }

  static uint64_t set_line(const Config& cfg, int set, int k) {
    return region_line(cfg, set + (uint64_t)k * cfg.sf_sets);
  }

  static bool all_served(Env& e) {
    for (auto& r : e.rnf)
      if (r->outstanding()) return false;
    return true;
  }

  void release(Env& e, size_t count) {
    for (size_t i = 0; i < count && i < held.size(); i++) e.rnf[0]->release_snoop_answers(held[i]);
  }

  void round(int offset, bool evict) {
    int set_p = FIRST_SET + 2 * rounds;
    act("", [offset, evict](Env&) { note("offset %+d, %s", offset, evict ? "one free after an Evict" : "two frees"); });
    int set_q = set_p + 1;
    rounds++;

    // Fill both sets
    act("", [set_p, set_q](Env& e) {
      for (int k = 0; k < 16; k++) {
        e.rnf[0]->issue(REQ_READ_SHARED, set_line(e.cfg, set_p, k), true, 0);
        e.rnf[7]->issue(REQ_READ_SHARED, set_line(e.cfg, set_q, k), true, 0);
      }
    });
    wait_quiet();

    // Fill the victim buffer with back-invalidations whose answers are held
    act("", [this, set_p](Env& e) {
      held.clear();
      e.rnf[0]->snoop_delay = [this](const SnpFlit& f) {
        if (f.opcode != SNP_CLEAN_INVALID) return -1;
        held.push_back(f.addr >> 3);
        return (int)HOLD;
      };
      for (int k = 16; k < 24; k++) e.rnf[1]->issue(REQ_READ_SHARED, set_line(e.cfg, set_p, k), true, 0);
    });
    wait_for("a full victim buffer", [](Env& e) {
      return e.vb_valid() == (1u << VB_ENTRIES) - 1 && !e.rnf[1]->outstanding();
    }, 5000);

    // A read that waits for a victim-buffer entry
    act("", [set_p](Env& e) {
      e.rnf[0]->snoop_delay = nullptr;
      e.rnf[2]->issue(REQ_READ_SHARED, set_line(e.cfg, set_p, 24), true, 0);
    });
    wait_cycles(300);
    if (evict) {
      act("", [set_p](Env& e) {
        for (int k = 0; k < 16; k++) {
          uint64_t line = set_line(e.cfg, set_p, k);
          if (e.rnf[0]->state_of(line) != LS_I && !e.vb_lists(line, 0)) {
            e.rnf[0]->issue(REQ_EVICT, line, false, 0);
            break;
          }
        }
      });
      wait_for("the Evict", [](Env& e) { return !e.rnf[0]->outstanding(); }, 2000);
    }
    act("", [this](Env& e) {
      if (e.rnf[2]->outstanding()) waited++;
    });

    // Release one held answer, or two, and send the new reads at the offset
    auto send = [set_p, set_q](Env& e) {
      e.rnf[3]->issue(REQ_READ_SHARED, set_line(e.cfg, set_q, 16), true, 0);
      e.rnf[4]->issue(REQ_READ_SHARED, set_line(e.cfg, set_q, 17), true, 0);
      e.rnf[5]->issue(REQ_READ_SHARED, set_line(e.cfg, set_p, 25), true, 0);
      e.rnf[6]->issue(REQ_READ_SHARED, set_line(e.cfg, set_p, 26), true, 0);
    };
    size_t frees = evict ? 1 : 2;
    if (offset < 0) {
      act("", send);
      wait_cycles(-offset);
      act("", [this, frees](Env& e) { release(e, frees); });
    } else {
      act("", [this, frees](Env& e) { release(e, frees); });
      if (offset) wait_cycles(offset);
      act("", send);
    }

    // Every read must be served while the other answers are still held
    auto since = std::make_shared<uint64_t>(0);
    then("", [since, offset](Env& e) {
      if (!*since) *since = e.now;
      if (e.now - *since == 1000)
        note("offset %+d: reads still waiting after 1000 cycles, %d victim-buffer entries valid", offset,
             __builtin_popcount(e.vb_valid()));
      return all_served(e);
    });
    act("", [this](Env& e) { release(e, held.size()); });
    wait_quiet();
    act("", [this](Env& e) { flush(e); });
    wait_quiet();
  }

  void build(Env&) override {
    prologue(0);
    for (int evict = 1; evict >= 0; evict--)
      for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) {
        act(offset == FIRST_OFFSET ? (evict ? "one free after an Evict, offsets -6 to 33 cycles"
                                            : "two frees at once, offsets -6 to 33 cycles")
                                   : "",
            [](Env&) {});
        round(offset, evict);
      }
    act("", [this](Env&) {
      note("%d rounds, the read waited for a victim-buffer entry in %d", rounds, waited);
      if (waited < rounds) fail("the read did not wait for a victim-buffer entry in %d rounds", rounds - waited);
    });
    epilogue();
  }
};

// Exclusive pairs among deeper and denser traffic, with the harness's own snoop delays
TestMaker crowded_exclusive() {
  CrowdedSettings set;
  set.exclusives = 3;
  set.outstanding = 4;
  set.issue_prob = 0.2;
  set.held = 0;
  set.free_ways = false;
  return [set] { return std::make_unique<CrowdedSetsTest>(set); };
}

// Four requests outstanding per requester at twice the issue rate, without the extra SF way frees
TestMaker crowded_deep() {
  CrowdedSettings set;
  set.outstanding = 4;
  set.issue_prob = 0.1;
  set.free_ways = false;
  return [set] { return std::make_unique<CrowdedSetsTest>(set); };
}

TestRegistration reg_crowded("sf-crowded", maker<CrowdedSetsTest>());
TestRegistration reg_crowded_exclusive("sf-crowded-exclusive", crowded_exclusive());
TestRegistration reg_crowded_deep("sf-crowded-deep", crowded_deep());
TestRegistration reg_wake("sf-victim-wake", maker<VictimWakeTest>());

}  // namespace

}  // namespace ehn
