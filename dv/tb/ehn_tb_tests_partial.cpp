// Partial dirty lines at the top level

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// Random traffic in which caches enter UDP, with the SLC, DMT, DWT and stash on. DCT, ReadOnce,
// ReadNoSnp and ReadClean stay off, because the requester model answers every snoop but
// SnpMakeInvalid from UDP with I_PD and its check expects UD_PD for a ReadClean that met dirty data.
struct PartialRandomTest : StepTest {
  uint64_t cycles = 30000;
  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    // StashOnce and stash writes come from different requesters, because the reference model
    // matches a stash write's DBID to the oldest stash request with the same TxnID, and a
    // StashOnce completes before its stash snoop
    cfg.rnf_weights[REQ_STASH_ONCE_UNIQUE] = 2;
    cfg.rnf_weights[REQ_STASH_ONCE_SHARED] = 2;
    cfg.rni_weights[REQ_WRITE_UNIQUE_PTL_STASH] = 3;
    cfg.rnf_weights[OP_ATOMIC] = 2;
    cfg.rni_weights[OP_ATOMIC] = 2;
    // A cache reaches UDP from UCE with a partial store
    cfg.rnf_weights[REQ_CLEAN_UNIQUE] = 10;
    cfg.rnf_weights[REQ_READ_UNIQUE] = 10;
    cfg.rnf_weights[OP_STORE] = 25;
    for (auto* w : {&cfg.rnf_weights, &cfg.rni_weights}) {
      w->erase(REQ_READ_ONCE);
      w->erase(REQ_READ_NO_SNP);
      w->erase(REQ_READ_CLEAN);
    }
    cfg.allow_udp = true;
    cfg.num_rnf = 8;
    cfg.num_rni = 2;
    cfg.max_outstanding = 4;
    cfg.issue_prob = 0.15;
    cfg.stash_accept_prob = 0.5;
    mixed_footprint(cfg);
  }

  void build(Env&) override {
    prologue(0);
    act("modes: DMT and DWT on, groups all, victim only, none and all, STASH_EN set", [](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_DIRECT_CTRL, EHN_DIRECT_CTRL_DMT_EN | EHN_DIRECT_CTRL_DWT_EN);
      e.apb.push_write(EHN_GROUP_POLICY, EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(0) |
                                             EHN_POLICY_VICTIM << EHN_GROUP_POLICY_SHIFT(1) |
                                             EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(2) |
                                             EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(3));
      for (uint32_t w = 0; w < 3; w++) {
        uint32_t v = 0;
        for (uint32_t k = 0; k < 16; k++) v |= (k % 4) << EHN_GROUP_MAP_SHIFT(k);
        e.apb.push_write(EHN_GROUP_MAP(16 * w), v);
      }
      e.apb.push_write(EHN_STASH_EN, 0xffu);
      program_drain(e, false);
      e.cfg.stash_en = 0xffu;
    });
    wait_apb();

    // Hold clean lines that CleanUnique or ReadUnique leave in UC as UCE, so that a partial store
    // leaves them in UDP
    act("CleanUnique and ReadUnique grants held as UCE", [](Env& e) {
      for (auto& r : e.rnf) {
        Requester* req = r.get();
        req->on_done = [req](const Txn& t) {
          if (t.op != REQ_CLEAN_UNIQUE && t.op != REQ_READ_UNIQUE) return;
          auto it = req->cache().find(t.line);
          if (it == req->cache().end() || it->second.state != LS_UC) return;
          it->second.state = LS_UCE;
          it->second.dirty_mask = 0;
        };
      }
    });
    act("traffic starts", [this](Env& e) { traffic(e, true); });
    wait_cycles(cycles);
    epilogue();
  }
};

TestRegistration reg_partial_random("partial-random", maker<PartialRandomTest>());

}  // namespace

}  // namespace ehn
