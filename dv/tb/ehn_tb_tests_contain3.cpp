// Containment of dirty data dropped at a watchdog expiry

#include "ehn_tb_contain.h"

namespace ehn {

namespace {

constexpr uint64_t UNIT = CONTAIN_UNIT;

enum class Dirty { SNOOP_UNIQUE, SNOOP_SHARED, SNOOP_PTL, WRITE_BACK, WRITE_BACK_SLC, WRITE_BACK_PTL, WRITE_CLEAN };

// WDOG INFO fields
constexpr uint32_t INFO_SNOOP_AWAITED = 1u << 16;
constexpr uint32_t INFO_WDATA_AWAITED = 1u << 18;

// B takes a fresh line dirty in each round, and the dirty data (its snoop answer to C's read, or the data of its
// copy-back) is sent at an offset from the expiry of the entry that takes it. D then reads the line with no cache
// holding it. That read must return the new data clean, or, where the line was contained, poisoned data with
// DERR after a broadcast. The old data returned clean means that the dirty data was dropped without containment.
struct DirtySweepTest : ContainCase {
  // Data sent this many cycles before the interrupt has been taken before the expiry. The margin covers the link,
  // the second beat, the three cycles before inbound data is written and the record's own delay, none of which
  // the specification bounds.
  static constexpr int TAKEN_BEFORE = 20;

  enum Outcome { WRITTEN, CONTAINED, STALE, OTHER };

  struct Round {
    int offset;    // send cycle of the data relative to the predicted interrupt
    bool measure;  // data long after the expiry, to find the expiry's timing
    uint64_t line = 0;
    LineData before, after;
    uint64_t issued_at = 0, data_at = 0, irq_at = 0;
    int txn = -1;
    uint32_t info = 0;
    bool fenced = false;
    Outcome outcome = OTHER;
  };

  const Dirty kind;
  std::vector<Round> rounds;
  std::map<uint64_t, size_t> round_of;
  std::vector<uint64_t> lines;
  uint64_t phase = 0, expiry_after_issue = 0;
  uint32_t wdog_addr[2] = {};

  explicit DirtySweepTest(Dirty k) : kind(k) {
    // Keep the rounds short. Every other flow of a round ends well within the two ticks before the earliest expiry.
    limit = 3;
    rounds.push_back({0, true});
    rounds.push_back({0, true});
    for (int d : {-256, -128, -64, -32, -24, -20, -19, -18, -17, -16, -15, -14, -13, -12, -11, -10, -9, -8, -7, -6,
                  -5, -4, -3, -2, -1, 0, 1, 2, 4, 8, 16})
      rounds.push_back({d, false});
  }

  bool is_snoop() const {
    return kind == Dirty::SNOOP_UNIQUE || kind == Dirty::SNOOP_SHARED || kind == Dirty::SNOOP_PTL;
  }
  bool is_partial() const { return kind == Dirty::SNOOP_PTL || kind == Dirty::WRITE_BACK_PTL; }

  int request_op() const {
    switch (kind) {
      case Dirty::SNOOP_UNIQUE:
      case Dirty::SNOOP_PTL: return REQ_READ_UNIQUE;
      case Dirty::SNOOP_SHARED: return REQ_READ_SHARED;
      case Dirty::WRITE_BACK:
      case Dirty::WRITE_BACK_SLC: return REQ_WRITE_BACK_FULL;
      case Dirty::WRITE_BACK_PTL: return REQ_WRITE_BACK_PTL;
      case Dirty::WRITE_CLEAN: return REQ_WRITE_CLEAN_FULL;
    }
    return 0;
  }

  void configure(Config& cfg) override {
    ContainCase::configure(cfg);
    idle_link(cfg);
    cfg.allow_udp = is_partial();
    for (size_t r = 0; r < rounds.size(); r++) {
      rounds[r].line = region_line(cfg, 5000 + 17 * (uint64_t)r);
      lines.push_back(rounds[r].line);
      round_of[rounds[r].line] = r;
    }
    cfg.footprint.insert(cfg.footprint.end(), lines.begin(), lines.end());
  }

  Round* round_for(uint64_t line) {
    auto it = round_of.find(line);
    return it == round_of.end() ? nullptr : &rounds[it->second];
  }

  // The round's snoop to B that is still to be answered, and not the later ones of the check read
  Round* answering(const SnpFlit& f) {
    Round* w = round_for(f.addr >> 3);
    return w && is_snoop() && w->issued_at && !w->data_at ? w : nullptr;
  }

  // Delay that puts the dirty data at the predicted interrupt plus the round's offset
  int data_delay(Env& e, const Round& w) const {
    if (w.measure) return (int)(UNIT * (limit + 1));
    long long at = (long long)(w.issued_at + expiry_after_issue) + w.offset;
    return at > (long long)e.now ? (int)(at - (long long)e.now) : 0;
  }

  void hooks(Env& env) {
    Requester* b = env.rnf[1].get();

    // B answers with the data answer that passes the dirty state and leaves it without a copy
    b->snoop_pick = [this](const SnpFlit& f, const std::vector<SnpAnswer>& answers) {
      if (!answering(f)) return -1;
      for (size_t k = 0; k < answers.size(); k++)
        if (answers[k].data && (answers[k].resp & RESP_PD) && answers[k].next == LS_I) return (int)k;
      defer("B has no answer to %s that passes the dirty state", snp_op_name(f.opcode));
      return -1;
    };
    b->snoop_delay = [this, &env](const SnpFlit& f) {
      Round* w = answering(f);
      return w ? data_delay(env, *w) : -1;
    };
    b->snoop_answered = [this](const SnpFlit& f, const SnpAnswer&, uint64_t at) {
      Round* w = answering(f);
      if (w) w->data_at = at;
    };
    b->wdata_delay = [this, &env](const Txn& t) {
      Round* w = round_for(t.line);
      if (!w || is_snoop() || t.op != request_op() || t.first_issue != w->issued_at) return -1;
      int delay = data_delay(env, *w);
      w->data_at = env.now + (uint64_t)delay;
      return delay;
    };
  }

  // Give B the round's line dirty and note the line's value before and after its store
  void take_line(size_t r) {
    uint64_t line = rounds[r].line;
    if (kind == Dirty::WRITE_BACK_SLC) {
      act("", [line](Env& e) { e.rni[0]->issue(REQ_READ_ONCE, line, false, 0); });
      wait_quiet();
    }
    act("", [this, line](Env& e) {
      // A CleanUnique of a line that B does not hold leaves it in UCE, from which a partial store leads to UDP
      int op = is_partial() ? REQ_CLEAN_UNIQUE : REQ_READ_UNIQUE;
      if (e.rnf[1]->issue(op, line, true, 0) < 0) fail("B's %s not issued", req_op_name(op));
    });
    wait_quiet();
    act("", [this, r](Env& e) {
      Round& w = rounds[r];
      Requester* b = e.rnf[1].get();
      LineState want = is_partial() ? LS_UCE : LS_UC;
      if (b->state_of(w.line) != want) {
        fail("B holds line %llx in %s, expected %s", (unsigned long long)w.line, state_name(b->state_of(w.line)),
             state_name(want));
        return;
      }
      w.before = e.refm->current(w.line);
      if (is_partial()) {
        b->store_mask(w.line, 0x00ffff00ff0000ffull);
      } else {
        b->store(w.line, true);
      }
      w.after = e.refm->current(w.line);
      LineState held = b->state_of(w.line);
      if (held != (is_partial() ? LS_UDP : LS_UD))
        fail("B holds line %llx in %s after its store", (unsigned long long)w.line, state_name(held));
      if (w.before == w.after) fail("B's store left line %llx unchanged", (unsigned long long)w.line);
    });
  }

  void issue(Env& e, size_t r) {
    Round& w = rounds[r];
    w.issued_at = e.now;
    if (is_snoop()) {
      w.txn = e.rnf[2]->issue(request_op(), w.line, true, 0);
      if (w.txn >= 0) e.rnf[2]->set_maybe_error(w.txn);
    } else {
      w.txn = e.rnf[1]->issue(request_op(), w.line, false, 0);
    }
    if (w.txn < 0) fail("%s of line %llx not issued", req_op_name(request_op()), (unsigned long long)w.line);
  }

  bool settled(Env& e, const Round& w) const {
    Requester* rn = is_snoop() ? e.rnf[2].get() : e.rnf[1].get();
    return !rn->busy(w.line) && w.data_at && e.now > w.data_at + 300 && e.now > w.issued_at + expiry_after_issue + 100;
  }

  // Read the watchdog record of an expiry and clear it, and the protocol record of a late snoop answer
  void read_records(Env& e, size_t r) {
    Round& w = rounds[r];
    uint64_t bound = w.issued_at + (w.measure ? UNIT * (limit + 2) : expiry_after_issue + 64);
    uint64_t rise = rise_after(w.issued_at);
    w.irq_at = rise && rise <= bound ? rise : 0;
    if (w.measure) {
      if (!w.irq_at) {
        fail("round %zu: no expiry although the dirty data came long after the limit", r);
        return;
      }
      phase = w.irq_at % UNIT;
      expiry_after_issue = w.irq_at - w.issued_at;
    }
    if (w.irq_at) {
      uint32_t s = EHN_ERR_SRC_WDOG;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_read(EHN_ERR_ADDR_LO(s), &wdog_addr[0]);
      e.apb.push_read(EHN_ERR_ADDR_HI(s), &wdog_addr[1]);
      e.apb.push_read(EHN_ERR_INFO(s), &w.info);
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_SRC(s), EHN_IRQ_SRC(s));
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_read(EHN_STATUS, &status_read);
    }
    e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID);
    e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, 0);
  }

  // Check the record against the request and the time of its data
  void check_record(Env& e, size_t r) {
    Round& w = rounds[r];
    if (!w.irq_at) return;
    w.fenced = (status_read & EHN_STATUS_FENCE_ACTIVE) != 0;
    uint64_t addr = wdog_addr[0] | (uint64_t)(wdog_addr[1] & EHN_ERR_ADDR_HI_MASK) << 32;
    if (addr != e.line_addr(w.line))
      defer("round %zu: watchdog record address %llx, expected %llx", r, (unsigned long long)addr,
            (unsigned long long)e.line_addr(w.line));
    uint32_t opcode = w.info >> 6 & 0x3f;
    if (opcode != (uint32_t)request_op())
      defer("round %zu: watchdog record opcode %02x, expected %02x", r, opcode, request_op());
    uint32_t awaited_bit = is_snoop() ? INFO_SNOOP_AWAITED : INFO_WDATA_AWAITED;
    bool awaited = (w.info & awaited_bit) != 0;
    long long sent = (long long)w.data_at - (long long)w.irq_at;
    if (sent <= -TAKEN_BEFORE && awaited)
      defer("round %zu: the record shows the dirty data awaited, but it was sent %lld cycles before the interrupt", r,
            -sent);
    if (sent >= 0 && !awaited)
      defer("round %zu: the record shows the dirty data taken, but it was sent %lld cycles after the interrupt", r,
            sent);
    if (!is_snoop()) return;
    const Txn* t = last(*e.rnf[2], w.line);
    if (e.rnf[2]->busy(w.line)) {
      defer("round %zu: C's %s has no completion after the expiry", r, req_op_name(request_op()));
      e.rnf[2]->abandon(w.txn);
    } else if (t) {
      note("round %zu: C's %s completed %+lld cycles from the interrupt with %s", r, req_op_name(request_op()),
           (long long)t->done_at - (long long)w.irq_at, t->expect_error ? "NDERR" : resp_name(t->rresp));
    }
  }

  void judge(Env& e, size_t r) {
    Round& w = rounds[r];
    const Txn* t = last(*e.rnf[3], w.line);
    if (!t || t->op != REQ_READ_SHARED) {
      fail("round %zu: D's ReadShared of line %llx did not complete", r, (unsigned long long)w.line);
      return;
    }
    bool clean = t->rpoison == 0 && t->rerr_beat[0] == ERR_OK && t->rerr_beat[1] == ERR_OK;
    bool poisoned = t->data_src == e.cfg.slice_nid && t->rpoison == 0xff && t->rerr_beat[0] == ERR_DERR &&
                    t->rerr_beat[1] == ERR_DERR;
    if (clean && t->rdata == w.after) {
      w.outcome = WRITTEN;
    } else if (poisoned) {
      w.outcome = CONTAINED;
    } else if (clean && t->rdata == w.before) {
      w.outcome = STALE;
    } else {
      w.outcome = OTHER;
    }
    static const char* const names[] = {"new data clean", "poisoned with DERR", "OLD DATA CLEAN", "other data"};
    long long sent = w.irq_at ? (long long)w.data_at - (long long)w.irq_at : 0;
    bool awaited = (w.info & (is_snoop() ? INFO_SNOOP_AWAITED : INFO_WDATA_AWAITED)) != 0;
    if (w.irq_at)
      note("round %zu: data sent %+lld cycles from the interrupt, record INFO %08x, fence %d, D's read: %s", r, sent,
           w.info, w.fenced ? 1 : 0, names[w.outcome]);
    else
      note("round %zu: no expiry, D's read: %s", r, names[w.outcome]);

    if (!w.irq_at && w.outcome != WRITTEN) {
      defer("round %zu: no expiry, yet D's read of line %llx was %s, expected the new data clean", r,
            (unsigned long long)w.line, names[w.outcome]);
      return;
    }
    int missed = 0;
    for (int k = 0; k < e.cfg.num_rnf; k++)
      if (k != 3 && !first_snoop(k, w.line)) missed++;
    switch (w.outcome) {
      case WRITTEN:
        break;
      case CONTAINED:
        if (!w.fenced) defer("round %zu: line %llx is contained but STATUS.FENCE_ACTIVE was 0 after the expiry", r,
                             (unsigned long long)w.line);
        if (missed) defer("round %zu: D's read of the contained line %llx left %d RN-Fs unsnooped", r,
                          (unsigned long long)w.line, missed);
        break;
      case STALE:
        defer("round %zu: %s, data sent %+lld cycles from the interrupt: D read the old data of line %llx clean "
              "(record INFO %08x, fence %d)",
              r, req_op_name(request_op()), sent, (unsigned long long)w.line, w.info, w.fenced ? 1 : 0);
        break;
      case OTHER:
        defer("round %zu: D's read of line %llx: poison %02x, RespErr %d and %d, data neither old nor new", r,
              (unsigned long long)w.line, t->rpoison, t->rerr_beat[0], t->rerr_beat[1]);
        break;
    }
  }

  void round(size_t r) {
    const Round& w = rounds[r];
    std::string label = "round " + std::to_string(r) + ": ";
    label += w.measure ? "dirty data long after the expiry"
                       : "dirty data " + std::to_string(w.offset) + " cycles from the expiry";
    act(label, [](Env&) {});
    take_line(r);

    // Issue the request at a fixed distance from the watchdog tick once its phase is known
    if (r > 0) wait_for("", [this](Env& e) { return (e.now + UNIT - phase) % UNIT == 64; }, 2 * UNIT);
    act("", [this, r](Env& e) { issue(e, r); });
    wait_for("the round's request and its dirty data", [this, r](Env& e) { return settled(e, rounds[r]); },
             UNIT * (limit + 4) + 2000);
    act("", [this, r](Env& e) { read_records(e, r); });
    wait_apb();
    act("", [this, r](Env& e) { check_record(e, r); });

    // Requests to an absorbed line complete through the error flow
    act("", [this, r](Env& e) {
      if (rounds[r].irq_at && e.rni[0]->issue(REQ_READ_ONCE, rounds[r].line, false, 0, true) < 0)
        fail("RN-I ReadOnce not issued");
    });
    wait_for("the RN-I ReadOnce", [this, r](Env& e) { return !e.rni[0]->busy(rounds[r].line); }, 1000);

    // The drain counts the absorbing entry as idle, and the clear retires it
    drain_within("", 2000, true);
    act("", [](Env& e) { program_drain(e, false); });
    absorb_clear();

    // Read the line once no cache holds it
    act("", [this, r](Env& e) { e.refm->make_invalid_done(rounds[r].line); });
    flush_line(w.line);
    act("", [this, r](Env& e) {
      snoops.clear();
      if (e.rnf[3]->issue(REQ_READ_SHARED, rounds[r].line, true, 0) < 0) fail("D's ReadShared not issued");
    });
    wait_quiet();
    act("", [this, r](Env& e) { judge(e, r); });
    clear_containment({w.line});
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
  }

  void summary() {
    act("", [this](Env&) {
      int counts[4] = {};
      for (size_t r = 2; r < rounds.size(); r++) counts[rounds[r].outcome]++;
      note("%s sweep: %d rounds with the new data, %d contained, %d with the old data clean, %d other",
           req_op_name(request_op()), counts[WRITTEN], counts[CONTAINED], counts[STALE], counts[OTHER]);
    });
  }

  void build(Env& env) override {
    hooks(env);
    prologue(0);
    set_modes(0, policy_all(kind == Dirty::WRITE_BACK_SLC ? EHN_POLICY_ALL : EHN_POLICY_NONE));
    for (uint64_t line : lines) exempt(line);
    for (size_t r = 0; r < rounds.size(); r++) round(r);
    summary();
    set_modes(0, 0);
    finish();
  }
};

struct DirtySnoopTest : DirtySweepTest {
  DirtySnoopTest() : DirtySweepTest(Dirty::SNOOP_UNIQUE) {}
};
struct DirtySnoopSharedTest : DirtySweepTest {
  DirtySnoopSharedTest() : DirtySweepTest(Dirty::SNOOP_SHARED) {}
};
struct DirtySnoopPtlTest : DirtySweepTest {
  DirtySnoopPtlTest() : DirtySweepTest(Dirty::SNOOP_PTL) {}
};
struct DirtyWriteBackTest : DirtySweepTest {
  DirtyWriteBackTest() : DirtySweepTest(Dirty::WRITE_BACK) {}
};
struct DirtyWriteBackSlcTest : DirtySweepTest {
  DirtyWriteBackSlcTest() : DirtySweepTest(Dirty::WRITE_BACK_SLC) {}
};
struct DirtyWriteBackPtlTest : DirtySweepTest {
  DirtyWriteBackPtlTest() : DirtySweepTest(Dirty::WRITE_BACK_PTL) {}
};
struct DirtyWriteCleanTest : DirtySweepTest {
  DirtyWriteCleanTest() : DirtySweepTest(Dirty::WRITE_CLEAN) {}
};

TestRegistration reg_contain_dirty_snoop("contain-dirty-snoop", maker<DirtySnoopTest>());
TestRegistration reg_contain_dirty_snoop_shared("contain-dirty-snoop-shared", maker<DirtySnoopSharedTest>());
TestRegistration reg_contain_dirty_snoop_ptl("contain-dirty-snoop-ptl", maker<DirtySnoopPtlTest>());
TestRegistration reg_contain_dirty_writeback("contain-dirty-writeback", maker<DirtyWriteBackTest>());
TestRegistration reg_contain_dirty_writeback_slc("contain-dirty-writeback-slc", maker<DirtyWriteBackSlcTest>());
TestRegistration reg_contain_dirty_writeback_ptl("contain-dirty-writeback-ptl", maker<DirtyWriteBackPtlTest>());
TestRegistration reg_contain_dirty_writeclean("contain-dirty-writeclean", maker<DirtyWriteCleanTest>());

}  // namespace

}  // namespace ehn
