// DVM broadcast under random traffic

#include "ehn_tb_dvm_regs.h"
#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// Coherent traffic with a DVM stream, then the usual flush and memory check
struct DvmTrafficTest : StepTest {
  uint64_t cycles = 8000;
  uint64_t min_ops = 30;
  uint64_t min_syncs = 4;

  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }

  virtual void setup(Env& env) = 0;

  void build(Env&) override {
    prologue(0);
    act("registers programmed, coherent and DVM traffic starts", [this](Env& e) {
      traffic(e, true);
      setup(e);
    });
    wait_cycles(cycles);
    epilogue();
  }

  void report(Env& env) override {
    const DvmRef& d = *env.dvm;
    d.report();
    uint64_t held = 0, answered = 0;
    for (auto& r : env.rnf) {
      held += r->dvm_held;
      answered += r->dvm_answered;
    }
    for (auto& r : env.rni) {
      held += r->dvm_held;
      answered += r->dvm_answered;
    }
    note("targets answered %llu operations, Sync answers held for %llu cycles in all", (unsigned long long)answered,
         (unsigned long long)held);
    if (d.completed < min_ops) fail("only %llu DVMOps completed, expected at least %llu", (unsigned long long)d.completed,
                                    (unsigned long long)min_ops);
    if (d.syncs < min_syncs) fail("only %llu Syncs completed, expected at least %llu", (unsigned long long)d.syncs,
                                  (unsigned long long)min_syncs);
    if (d.broadcasts == 0 || d.answers == 0) fail("no DVM operation was broadcast and answered");
  }
};

// Several RN-F and one RN-D send DVMOps among coherent traffic. RN-F 7 sends but is not a participant, and
// RN-I 1 has no RN-D role, so neither may receive a SnpDVMOp.
struct DvmRandomTest : DvmTrafficTest {
  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.num_rnf = 8;
    cfg.num_rni = 2;
    cfg.dvm_en = true;
    cfg.dvm_rnf_mask = 0x7f;
    cfg.dvm_rnd_mask = 0x1;
  }

  void setup(Env& env) override {
    for (auto& r : env.rnf) {
      r->dvm.issue_prob = 0.015;
      r->dvm.sync_weight = 3;
      r->dvm.max_outstanding = 1 + r->index % 3;
      r->dvm.answer_min = 1 + r->index;
      r->dvm.answer_max = 8 + 24 * (r->index % 4);
      r->dvm.hold_sync = r->index == 1 || r->index == 4;
    }
    env.rni[0]->dvm.issue_prob = 0.015;
    env.rni[0]->dvm.max_outstanding = 2;
    env.rni[0]->dvm.hold_sync = true;
    env.rni[0]->dvm.answer_max = 60;
  }
};

// I/O requesters with the RN-D role send and receive DVM operations among RN-F and plain RN-I traffic
struct DvmRndTest : DvmTrafficTest {
  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.num_rnf = 4;
    cfg.num_rni = 6;
    cfg.dvm_en = true;
    cfg.dvm_rnf_mask = 0xf;
    cfg.dvm_rnd_mask = 0xf;
  }

  void setup(Env& env) override {
    for (auto& r : env.rnf) {
      r->dvm.issue_prob = 0.008;
      r->dvm.answer_max = 20;
    }
    for (int j = 0; j < 4; j++) {
      Requester& r = *env.rni[j];
      r.dvm.issue_prob = 0.02;
      r.dvm.max_outstanding = 1 + j;
      r.dvm.sync_weight = 3;
      r.dvm.answer_min = 2;
      r.dvm.answer_max = 30 + 30 * j;
      r.dvm.hold_sync = j < 2;
    }
  }

  void report(Env& env) override {
    DvmTrafficTest::report(env);
    uint64_t from_rnd = 0;
    for (int j = 0; j < 4; j++) from_rnd += env.rni[j]->dvm_completed;
    note("%llu DVMOps from RN-D requesters", (unsigned long long)from_rnd);
    if (from_rnd < min_ops / 3) fail("only %llu DVMOps from RN-D requesters completed", (unsigned long long)from_rnd);
  }
};

// RN-I 0 is an RN-D that holds each Sync answer until a write of its own, issued when the Sync arrives, has
// completed, while every other requester keeps as many DVMOps outstanding as it may. The slots and the DVM
// credits stay taken, so the write needs a tracker entry that DVM traffic must never hold.
struct DvmSyncStormTest : DvmTrafficTest {
  uint64_t writes = 0, writes_done = 0, write_failed_issue = 0;
  uint64_t longest_write = 0;
  std::set<int> open_writes;

  DvmSyncStormTest() {
    cycles = 10000;
    min_ops = 200;
    min_syncs = 10;
  }

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.num_rnf = 8;
    cfg.num_rni = 4;
    cfg.issue_prob = 0.05;
    cfg.dvm_en = true;
    cfg.dvm_rnf_mask = 0xff;
    cfg.dvm_rnd_mask = 0xf;
  }

  void setup(Env& env) override {
    for (auto& r : env.rnf) {
      r->dvm.issue_prob = 1.0;
      r->dvm.max_outstanding = 8;
      r->dvm.sync_weight = 1;
      r->dvm.answer_max = 8;
    }
    for (int j = 1; j < 4; j++) {
      env.rni[j]->dvm.issue_prob = 1.0;
      env.rni[j]->dvm.max_outstanding = 8;
      env.rni[j]->dvm.answer_max = 8;
    }

    // RN-F 0 sends a Sync whenever its previous DVMOp is done
    env.rnf[0]->dvm.max_outstanding = 1;
    env.rnf[0]->dvm.sync_weight = 40;

    Requester* smmu = env.rni[0].get();
    smmu->random_traffic = false;
    smmu->dvm.hold_sync = true;
    smmu->dvm.answer_max = 4;
    smmu->on_dvm_op = [this, &env, smmu](const DvmRx& rx) {
      if (!rx.is_sync()) return;
      for (int k = 0; k < 8; k++) {
        uint64_t line = spare_line(env.cfg, 40 + (int)((writes + k) % 8));
        if (smmu->busy(line)) continue;
        int id = smmu->issue(REQ_WRITE_NO_SNP_FULL, line, false, smmu->qos_class);
        if (id >= 0) {
          open_writes.insert(id);
          writes++;
          return;
        }
      }
      write_failed_issue++;
    };
    smmu->on_done = [this, &env](const Txn& t) {
      if (t.op != REQ_WRITE_NO_SNP_FULL || !open_writes.erase(t.id)) return;
      writes_done++;
      longest_write = std::max(longest_write, env.now - t.first_issue);
    };
  }

  void report(Env& env) override {
    DvmTrafficTest::report(env);
    const DvmRef& d = *env.dvm;
    note("RN-D 0 wrote %llu times on a Sync, %llu writes done, the longest in %llu cycles; it received %llu "
         "operations and held Sync answers for %llu cycles",
         (unsigned long long)writes, (unsigned long long)writes_done, (unsigned long long)longest_write,
         (unsigned long long)env.rni[0]->dvm_received, (unsigned long long)env.rni[0]->dvm_held);
    if (writes < min_syncs || writes_done != writes)
      fail("RN-D 0 issued %llu writes on a Sync and %llu completed", (unsigned long long)writes,
           (unsigned long long)writes_done);
    if (write_failed_issue) fail("RN-D 0 could not issue its write on %llu Syncs", (unsigned long long)write_failed_issue);
    if (env.rni[0]->dvm_held == 0) fail("no Sync answer was ever held for a write");
    if (d.max_live < 4) fail("at most %llu DVM slots were live at once, so the storm never filled them",
                             (unsigned long long)d.max_live);
    if (d.retries < 100) fail("only %llu DVMOps were retried, so the storm never kept the DVM credits taken",
                              (unsigned long long)d.retries);
  }
};

TestRegistration reg_dvm_random("dvm-random", maker<DvmRandomTest>());
TestRegistration reg_dvm_rnd("dvm-rnd", maker<DvmRndTest>());
TestRegistration reg_dvm_sync_storm("dvm-sync-storm", maker<DvmSyncStormTest>());

}  // namespace

}  // namespace ehn
