// Directed tests of direct transfers, exclusives and atomics
#pragma once

#include <memory>

#include "ehn_tb_steps.h"

namespace ehn {

// Link partner that never stalls, for latency figures
inline void idle_link(Config& cfg) {
  cfg.tx_credits_min = 16;
  cfg.tx_credits_max = 16;
  cfg.credit_delay_max = 0;
  cfg.credit_return_prob = 1.0;
  cfg.in_flit_prob = 1.0;
  cfg.comp_ack_delay_max = 0;
  cfg.wdata_delay_max = 0;
  cfg.snoop_delay_max = 0;
  cfg.mesh_delay_max = 0;
}

// GROUP_POLICY with one policy for all four groups
inline uint32_t policy_all(uint32_t policy) {
  uint32_t v = 0;
  for (int g = 0; g < 4; g++) v |= policy << EHN_GROUP_POLICY_SHIFT(g);
  return v;
}

struct DirectTest : StepTest {
  std::map<std::pair<int, uint64_t>, Txn> done;  // last completed transaction by requester and line
  uint64_t x = 0, y = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 4;
    cfg.num_rni = 1;
    x = spare_line(cfg, 1);
    y = spare_line(cfg, 2);
    cfg.footprint = {x, y};
    cfg.allow_irq = true;
  }

  static int key(const Requester& r) { return r.caching ? r.index : 100 + r.index; }

  // Record every snoop and every completed transaction
  void watch(Env& env) {
    record_snoops(env);
    for (auto& r : env.rnf) {
      Requester* rn = r.get();
      rn->on_done = [this, rn](const Txn& t) { done[{key(*rn), t.line}] = t; };
    }
    for (auto& r : env.rni) {
      Requester* rn = r.get();
      rn->on_done = [this, rn](const Txn& t) { done[{key(*rn), t.line}] = t; };
    }
  }

  const Txn* last(const Requester& r, uint64_t line) const {
    auto it = done.find({key(r), line});
    return it == done.end() ? nullptr : &it->second;
  }

  const SnoopSeen* first_snoop(int rn, uint64_t line) const {
    for (auto& s : snoops)
      if (s.rn == rn && s.line == line) return &s;
    return nullptr;
  }

  // Write DIRECT_CTRL and GROUP_POLICY through the drain handshake
  void set_modes(uint32_t direct, uint32_t policy) {
    act("", [direct, policy](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_DIRECT_CTRL, direct);
      e.apb.push_write(EHN_GROUP_POLICY, policy);
      e.apb.push_check(EHN_DIRECT_CTRL, ~0u, direct);
      e.apb.push_check(EHN_GROUP_POLICY, ~0u, policy);
      program_drain(e, false);
    });
    wait_apb();
  }

  void request(int rn, int op, uint64_t line) {
    bool ack = is_read_op(op) && op != REQ_READ_ONCE && op != REQ_READ_NO_SNP;
    act("", [rn, op, line, ack](Env& e) { e.rnf[rn]->issue(op, line, ack, 0); });
    wait_quiet();
  }

  void expect_state(int rn, uint64_t line, LineState want) {
    act("", [rn, line, want](Env& e) {
      LineState st = e.rnf[rn]->state_of(line);
      if (st != want)
        fail("RN-F %d holds line %llx in %s, expected %s", rn, (unsigned long long)line, state_name(st),
             state_name(want));
    });
  }

  // Every RN-F gives the line up
  void flush_line(uint64_t line) {
    act("", [line](Env& e) {
      for (auto& r : e.rnf) {
        LineState st = r->state_of(line);
        if (st == LS_SD || st == LS_UD) r->issue(REQ_WRITE_BACK_FULL, line, false, 0);
        if (st == LS_SC || st == LS_UC || st == LS_UCE) r->issue(REQ_EVICT, line, false, 0);
      }
    });
    wait_quiet();
  }

  // Check that no error was logged, then flush and compare memory
  void finish() {
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    epilogue();
  }
};

}  // namespace ehn
