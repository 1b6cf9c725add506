// Containment test helpers
#pragma once


#include "ehn_tb_direct.h"

namespace ehn {

constexpr uint64_t CONTAIN_UNIT = EHN_WDOG_LIMIT_UNIT;

// A withheld CompAck stays back until the test discards it
constexpr int ACK_HOLD = 1 << 30;

// A short watchdog limit, a model for every RN-F so that a broadcast is answered, and erroneous data accepted
struct ContainCase : DirectTest {
  uint32_t limit = 8;
  uint64_t armed_at = 0;
  std::map<uint64_t, int> memory_reads;
  uint32_t status_read = 0;

  // Rising edges of the interrupt, which mark the expiries
  std::vector<uint64_t> irq_rises;
  bool irq_before = false;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.num_rnf = NUM_RNF;
    cfg.wdog_limit = limit;
    cfg.fwd_drop_prob = 0;
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
  }

  bool step(Env& env) override {
    bool irq = env.irq();
    if (irq && !irq_before) irq_rises.push_back(env.now);
    irq_before = irq;
    return StepTest::step(env);
  }

  uint64_t rise_after(uint64_t cycle) const {
    for (uint64_t c : irq_rises)
      if (c > cycle) return c;
    return 0;
  }

  void start(Env& env) override {
    env.mem->on_read = [this](uint64_t line, uint32_t, DatFlit*) { memory_reads[line]++; };
    watch(env);
    StepTest::start(env);
  }

  // The line's SF set may be degraded, so it leaves the exactness check
  void exempt(uint64_t line) {
    act("", [line](Env& e) { e.sf_exempt_sets.insert(line & (uint64_t)(e.cfg.sf_sets - 1)); });
  }

  // Wait for the interrupt, check the watchdog record and clear it
  void expect_expiry(uint64_t line, const char* what) {
    wait_for(std::string("the watchdog interrupt after ") + what, [](Env& e) { return e.irq(); },
             4 * CONTAIN_UNIT * limit);
    act("", [this, line](Env& e) {
      note("watchdog interrupt %llu cycles after the request", (unsigned long long)(e.now - armed_at));
      uint64_t addr = e.line_addr(line);
      uint32_t s = EHN_ERR_SRC_WDOG;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)addr);
      e.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_SRC(s), EHN_IRQ_SRC(s));
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
  }

  void expect_fence(bool on, const char* why) {
    std::string text = why;
    act("", [this](Env& e) { e.apb.push_read(EHN_STATUS, &status_read); });
    wait_apb();
    act("", [this, on, text](Env&) {
      bool fenced = (status_read & EHN_STATUS_FENCE_ACTIVE) != 0;
      if (fenced != on)
        defer("STATUS.FENCE_ACTIVE is %d %s, expected %d", fenced ? 1 : 0, text.c_str(), on ? 1 : 0);
      else
        note("STATUS.FENCE_ACTIVE is %d %s", on ? 1 : 0, text.c_str());
    });
  }

  // Retire the absorbing entries, then wait past the cycles in which a request may still meet them
  void absorb_clear() {
    act("absorb clear", [](Env& e) { e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_TRACKER); });
    wait_apb();
    wait_cycles(16);
  }

  // Every RN-F but the requester was snooped for the line since the snoop list was cleared, with ret_to_src
  // where the flow needs data
  void expect_broadcast(int requester, uint64_t line, bool with_data = false) {
    act("", [this, requester, line, with_data](Env& e) {
      int missed = 0, first = -1, no_data = 0;
      for (int r = 0; r < e.cfg.num_rnf; r++) {
        const SnoopSeen* snoop = r == requester ? nullptr : first_snoop(r, line);
        if (snoop && !snoop->ret_to_src) no_data++;
        if (r == requester || snoop) continue;
        if (first < 0) first = r;
        missed++;
      }
      if (missed)
        defer("line %llx in a degraded set: %d RN-Fs were not snooped, the first RN-F %d", (unsigned long long)line,
              missed, first);
      else
        note("every RN-F but RN-F %d was snooped for line %llx", requester, (unsigned long long)line);
      if (with_data && no_data)
        defer("line %llx in a degraded set: %d RN-Fs were snooped without ret_to_src", (unsigned long long)line,
              no_data);
    });
  }

  // A read that found no cached copy of a contained line: CompData from the slice, every granule poisoned, DERR
  void expect_poisoned_read(int requester, uint64_t line, int op) {
    act("", [this, requester, line, op](Env& e) {
      const Txn* t = last(*e.rnf[requester], line);
      if (!t || t->op != op) {
        fail("RN-F %d's %s of line %llx did not complete", requester, req_op_name(op), (unsigned long long)line);
        return;
      }
      if (t->data_src != e.cfg.slice_nid || t->rpoison != 0xff || t->rerr_beat[0] != ERR_DERR ||
          t->rerr_beat[1] != ERR_DERR)
        defer("RN-F %d's %s of line %llx: CompData from node %u with poison %02x and RespErr %d and %d, expected "
              "the slice, ff and DERR", requester, req_op_name(op), (unsigned long long)line, t->data_src,
              t->rpoison, t->rerr_beat[0], t->rerr_beat[1]);
      else
        note("RN-F %d's %s of line %llx came poisoned with DERR", requester, req_op_name(op),
             (unsigned long long)line);
    });
  }

  // Read the line twice from the RN-I, so that the SLC holds it, and check that the second read hit
  void fill_slc(uint64_t line) {
    act("RN-I reads the line twice, the second time from the SLC", [line](Env& e) {
      e.rni[0]->issue(REQ_READ_ONCE, line, false, 0);
    });
    wait_quiet();
    act("", [this, line](Env& e) {
      memory_reads.erase(line);
      e.rni[0]->issue(REQ_READ_ONCE, line, false, 0);
    });
    wait_quiet();
    act("", [this, line](Env&) {
      if (memory_reads[line]) fail("the second ReadOnce of line %llx read memory", (unsigned long long)line);
    });
  }

  // Every RN-F gives the lines up
  void flush_lines(const std::vector<uint64_t>& lines) {
    act("", [lines](Env& e) {
      for (uint64_t line : lines)
        for (auto& r : e.rnf) {
          LineState st = r->state_of(line);
          if (st == LS_SD || st == LS_UD) r->issue(REQ_WRITE_BACK_FULL, line, false, 0);
          if (st == LS_SC || st == LS_UC || st == LS_UCE) r->issue(REQ_EVICT, line, false, 0);
        }
    });
    wait_quiet();
  }

  // Flush the lines, then clear the fences and the degraded sets
  void clear_containment(const std::vector<uint64_t>& lines) {
    flush_lines(lines);
    act("fence and degraded sets cleared", [lines](Env& e) {
      e.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO);
      e.apb.push_write(EHN_DEGRADE_CLEAR, EHN_DEGRADE_CLEAR_GO);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, 0);
      for (uint64_t line : lines) e.sf_exempt_sets.erase(line & (uint64_t)(e.cfg.sf_sets - 1));
      e.refm->clear_containment();
    });
    wait_apb();
  }
};

}  // namespace ehn
