// Containment after a watchdog expiry

#include "ehn_tb_contain.h"

namespace ehn {

namespace {

constexpr uint64_t UNIT = CONTAIN_UNIT;

// DCT on, B holds the line dirty, C reads it, B forwards and keeps SD, and its SnpRespFwded is lost. The expiry
// sends a containment pass, so after the absorb clear D's ReadUnique snoops every cache, including C, whose
// copy the snoop filter never listed.
struct ForwardLostTest : ContainCase {
  bool drop_fwded = false;

  bool answer(Env& env, Requester& r, const SnpFlit& f) override {
    uint64_t line = f.addr >> 3;
    if (!drop_fwded || r.index != 1 || line != y || !is_fwd_snoop(f.opcode)) return false;
    drop_fwded = false;
    CacheLine& cl = r.cache().at(line);
    for (int beat = 0; beat < 2; beat++) {
      DatFlit d;
      d.tgt_id = f.fwd_nid;
      d.src_id = r.node_id;
      d.txn_id = f.fwd_txn_id;
      d.home_nid = f.src_id;
      d.opcode = DAT_COMP_DATA;
      d.resp = RESP_SC;
      d.dbid = f.txn_id;
      d.data_id = beat;
      d.be = 0xffffffffu;
      std::memcpy(d.data, cl.data.b + 32 * beat, BEAT_BYTES);
      env.mesh_send(CH_DAT, d.pack());
    }
    cl.state = LS_SD;
    env.refm->snoop_answer(line, f.txn_id, plain_snoop(f.opcode), r.index, true, RESP_SD);
    note("B forwards line %llx to node %u and its SnpRespFwded is lost", (unsigned long long)line, f.fwd_nid);
    return true;
  }

  void build(Env&) override {
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DCT_EN, policy_all(EHN_POLICY_NONE));
    act("B takes the line dirty", [](Env&) {});
    take_dirty(1, y);
    wait_quiet();
    exempt(y);
    act("C reads it, B forwards and its SnpRespFwded is lost", [this](Env& e) {
      drop_fwded = true;
      armed_at = e.now;
      e.rnf[2]->issue(REQ_READ_SHARED, y, true, 0);
    });
    wait_for("C's data from B", [this](Env& e) { return last(*e.rnf[2], y) != nullptr; }, 2000);
    act("", [this](Env& e) {
      const Txn* t = last(*e.rnf[2], y);
      if (t->data_src != e.rnf[1]->node_id)
        fail("C's ReadShared was not forwarded (CompData from node %u)", t->data_src);
    });
    expect_expiry(y, "the lost SnpRespFwded");
    expect_fence(true, "after an expiry with a snoop outstanding");
    absorb_clear();

    act("D ReadUnique of the line", [this](Env& e) {
      snoops.clear();
      e.rnf[3]->issue(REQ_READ_UNIQUE, y, true, 0);
    });
    wait_quiet();
    expect_broadcast(3, y);
    act("", [this](Env& e) {
      const SnoopSeen* c = first_snoop(2, y);
      if (!c) defer("C, which holds the line unlisted, was not snooped");
      const Txn* t = last(*e.rnf[3], y);
      if (!t || t->op != REQ_READ_UNIQUE) {
        fail("D's ReadUnique did not complete");
        return;
      }
      if (t->rpoison || t->rerr_beat[0] != ERR_OK || t->rerr_beat[1] != ERR_OK)
        defer("D's ReadUnique got poison %02x and RespErr %d and %d, expected B's dirty data clean", t->rpoison,
              t->rerr_beat[0], t->rerr_beat[1]);
      for (int r : {0, 1, 2})
        if (e.rnf[r]->state_of(y) != LS_I)
          defer("RN-F %d holds the line in %s after D's ReadUnique", r, state_name(e.rnf[r]->state_of(y)));
      if (!is_unique(e.rnf[3]->state_of(y))) defer("D holds the line in %s", state_name(e.rnf[3]->state_of(y)));
      note("D got %s, B and C end in I, data checked by the reference", resp_name(t->rresp));
    });
    clear_containment({y});
    set_modes(0, 0);
    finish();
  }
};

// B holds the line dirty and answers C's ReadUnique with SnpRespData I_PD only after the expiry. C completes
// with NDERR, the late data is dropped and logged, and the line's only current copy is gone. A later read that
// finds no cached copy must come poisoned with DERR, also when the SLC held the line before.
struct LateDataTest : ContainCase {
  bool slc_before = false;
  bool late = false;
  uint64_t answer_at = 0;

  void build(Env& env) override {
    // The model asks for the delay more than once per snoop, so it must not change until the answer is sent
    env.rnf[1]->snoop_delay = [this](const SnpFlit& f) {
      if (!late || (f.addr >> 3) != y || f.opcode != SNP_UNIQUE) return -1;
      return (int)(UNIT * (limit + 2));
    };
    env.rnf[1]->snoop_answered = [this](const SnpFlit& f, const SnpAnswer&, uint64_t at) {
      if ((f.addr >> 3) != y || !late) return;
      late = false;
      answer_at = at;
    };
    prologue(0);
    set_modes(0, policy_all(slc_before ? EHN_POLICY_ALL : EHN_POLICY_NONE));
    if (slc_before) fill_slc(y);
    act("B takes the line dirty", [](Env&) {});
    take_dirty(1, y);
    wait_quiet();
    exempt(y);

    act("C ReadUnique, B answers after the expiry", [this](Env& e) {
      late = true;
      armed_at = e.now;
      if (e.rnf[2]->issue(REQ_READ_UNIQUE, y, true, 0, true) < 0) fail("ReadUnique not issued");
    });
    expect_expiry(y, "the unanswered SnpUnique");
    expect_fence(true, "after an expiry with a snoop outstanding");
    wait_for("C's NDERR completion", [this](Env& e) { return !e.rnf[2]->busy(y); }, 1000);
    wait_for("B's late answer", [this](Env& e) { return answer_at && e.now > answer_at + 200; }, 4 * UNIT * limit);
    act("the late data is logged as a protocol error", [this](Env& e) {
      note("B answered %llu cycles after C's request", (unsigned long long)(answer_at - armed_at));
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID);
      // The dirty data is lost, so any value of the line is accepted from here
      e.refm->make_invalid_done(y);
    });
    wait_apb();
    absorb_clear();

    act("D ReadShared of the line", [this](Env& e) {
      snoops.clear();
      e.rnf[3]->issue(REQ_READ_SHARED, y, true, 0);
    });
    wait_quiet();
    expect_broadcast(3, y);
    expect_poisoned_read(3, y, REQ_READ_SHARED);
    clear_containment({y});
    set_modes(0, 0);
    finish();
  }
};

struct LateDataSlcTest : LateDataTest {
  LateDataSlcTest() { slc_before = true; }
};

// C withholds its CompAck after B answered its snoop, so the expiry finds no snoop outstanding: no set is
// fenced or degraded, and after the clear a ReadShared snoops only the listed owner.
struct AnsweredTest : ContainCase {
  void build(Env& env) override {
    env.rnf[2]->comp_ack_delay = [this](const Txn& t) {
      return t.line == y && t.op == REQ_READ_SHARED ? ACK_HOLD : -1;
    };
    prologue(0);
    set_modes(0, policy_all(EHN_POLICY_ALL));
    act("B takes the line dirty", [](Env&) {});
    take_dirty(1, y);
    wait_quiet();
    act("C ReadShared, B answers, C withholds its CompAck", [this](Env& e) {
      armed_at = e.now;
      e.rnf[2]->issue(REQ_READ_SHARED, y, true, 0);
    });
    expect_expiry(y, "the withheld CompAck");
    expect_fence(false, "after an expiry with every snoop answered");
    act("", [this](Env& e) { e.rnf[2]->discard_comp_acks(y); });
    absorb_clear();

    act("D ReadShared of the line", [this](Env& e) {
      snoops.clear();
      e.rnf[3]->issue(REQ_READ_SHARED, y, true, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      for (auto& s : snoops)
        if (s.line == y && s.rn != 1 && s.rn != 2)
          defer("RN-F %d, which never held the line, was snooped: the set was degraded", s.rn);
      const Txn* t = last(*e.rnf[3], y);
      if (!t || t->op != REQ_READ_SHARED) {
        fail("D's ReadShared did not complete");
        return;
      }
      if (t->rpoison || t->rerr_beat[0] != ERR_OK || t->rerr_beat[1] != ERR_OK)
        defer("D's ReadShared got poison %02x and RespErr %d and %d", t->rpoison, t->rerr_beat[0], t->rerr_beat[1]);
      note("D got %s after %zu snoops", resp_name(t->rresp), snoops.size());
    });
    expect_fence(false, "after the clear");
    set_modes(0, 0);
    finish();
  }
};

// DCT on, B holds the line clean in UC, drops it and answers the forwarding snoop with SnpResp I at a delay swept
// across the expiry. Once the answer has been taken, C must get exactly one completion: CompData from the slice,
// or NDERR. An entry that expires before it has taken the answer completes nobody, so there C gets at most one.
struct ForwardWindowTest : ContainCase {
  // An answer sent this many cycles before the interrupt has been taken before the expiry
  static constexpr int TAKEN_BEFORE = 8;
  struct Round {
    int delay;        // answer cycle relative to the predicted expiry
    bool measure;     // answer long after the expiry, to find the expiry's timing
    uint64_t line = 0;
    uint64_t issued_at = 0, answer_at = 0, irq_at = 0;
    int txn = -1;
    int completions = 0;
  };
  std::vector<Round> rounds;
  std::vector<uint64_t> lines;
  std::map<uint64_t, size_t> round_of;
  uint64_t phase = 0, expiry_after_issue = 0;
  int current = -1;

  ForwardWindowTest() {
    rounds.push_back({0, true});
    rounds.push_back({0, true});
    for (int d : {-200, -64, -16, -12, -10, -8, -6, -4, -3, -2, -1, 0, 1, 2, 4, 8, 16, 64}) rounds.push_back({d, false});
  }

  void configure(Config& cfg) override {
    ContainCase::configure(cfg);
    idle_link(cfg);
    cfg.fwd_drop_prob = 1.0;
    for (size_t r = 0; r < rounds.size(); r++) {
      rounds[r].line = region_line(cfg, 4000 + 17 * (uint64_t)r);
      lines.push_back(rounds[r].line);
      round_of[rounds[r].line] = r;
    }
    cfg.footprint.insert(cfg.footprint.end(), lines.begin(), lines.end());
  }

  void round(size_t r) {
    std::string label = "round " + std::to_string(r) + ": ";
    label += rounds[r].measure ? "answer long after the expiry" : "answer " + std::to_string(rounds[r].delay) +
                                                                     " cycles from the expiry";
    act(label, [this, r](Env& e) { e.rnf[1]->issue(REQ_READ_UNIQUE, rounds[r].line, true, 0); });
    wait_quiet();
    act("", [this, r](Env& e) {
      if (e.rnf[1]->state_of(rounds[r].line) != LS_UC)
        fail("B holds line %llx in %s after ReadUnique, expected UC", (unsigned long long)rounds[r].line,
             state_name(e.rnf[1]->state_of(rounds[r].line)));
    });

    // Issue the read at a fixed distance from the watchdog tick once its phase is known
    if (r > 0) wait_for("", [this](Env& e) { return (e.now + UNIT - phase) % UNIT == 64; }, 2 * UNIT);
    act("", [this, r](Env& e) {
      Round& w = rounds[r];
      current = (int)r;
      w.issued_at = e.now;
      w.txn = e.rnf[2]->issue(REQ_READ_SHARED, w.line, true, 0);
      if (w.txn < 0) {
        fail("ReadShared not issued");
        return;
      }
      e.rnf[2]->set_maybe_error(w.txn);
    });
    wait_for("", [this, r](Env& e) {
      const Round& w = rounds[r];
      return e.now > w.issued_at + UNIT * (limit + 2) + 1500 || (!e.rnf[2]->busy(w.line) && e.now > w.answer_at + 400);
    }, UNIT * (limit + 4) + 2000);
    act("", [this, r](Env& e) { judge(e, r); });
    wait_apb();
    absorb_clear();
  }

  // Delay of B's answer, so that it is sent at the predicted expiry plus the round's offset
  int answer_delay(Env& e, const SnpFlit& f) {
    auto it = round_of.find(f.addr >> 3);
    if (it == round_of.end() || !is_fwd_snoop(f.opcode)) return -1;
    const Round& w = rounds[it->second];
    if (w.measure) return (int)(UNIT * (limit + 1));
    long long at = (long long)(w.issued_at + expiry_after_issue) + w.delay;
    return at > (long long)e.now ? (int)(at - (long long)e.now) : 0;
  }

  void judge(Env& e, size_t r) {
    Round& w = rounds[r];
    w.irq_at = rise_after(w.issued_at);
    if (w.measure) {
      if (!w.irq_at) {
        fail("round %zu: no expiry although B answered long after the limit", r);
        return;
      }
      phase = w.irq_at % UNIT;
      expiry_after_issue = w.irq_at - w.issued_at;
    }
    long long offset = w.irq_at ? (long long)w.answer_at - (long long)w.irq_at : -1000000;
    bool busy = e.rnf[2]->busy(w.line);
    const Txn* t = last(*e.rnf[2], w.line);
    note("round %zu: answer %lld cycles from the interrupt, %d completions%s%s", r, offset, w.completions,
         w.completions && t ? (t->expect_error ? ", NDERR" : ", CompData") : "", w.irq_at ? "" : ", no expiry");
    if (w.completions > 1) defer("round %zu: C got %d completions", r, w.completions);
    if (w.completions == 1 && t && !t->expect_error && t->data_src != e.cfg.slice_nid)
      defer("round %zu: C's CompData came from node %u, not the slice", r, t->data_src);
    if (offset <= -TAKEN_BEFORE && w.completions != 1)
      defer("round %zu: B's SnpResp I was sent %lld cycles before the interrupt, but C got no completion", r,
            -offset);
    if (busy) {
      note("round %zu: the answer came after the expiry, so the entry completed nobody", r);
      e.rnf[2]->abandon(w.txn);
    }

    // Clear the records that the expiry and a late answer leave
    if (w.irq_at) e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_WDOG), EHN_ERR_STATUS_VALID);
    e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID);
    e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, 0);
  }

  void build(Env& env) override {
    env.rnf[1]->snoop_delay = [this, &env](const SnpFlit& f) { return answer_delay(env, f); };
    env.rnf[1]->snoop_answered = [this](const SnpFlit& f, const SnpAnswer&, uint64_t at) {
      auto it = round_of.find(f.addr >> 3);
      if (it != round_of.end()) rounds[it->second].answer_at = at;
    };
    Requester* c = env.rnf[2].get();
    c->on_done = [this, c](const Txn& t) {
      done[{key(*c), t.line}] = t;
      auto it = round_of.find(t.line);
      if (it != round_of.end() && t.op == REQ_READ_SHARED) rounds[it->second].completions++;
    };
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DCT_EN, policy_all(EHN_POLICY_NONE));
    for (uint64_t line : lines) exempt(line);
    for (size_t r = 0; r < rounds.size(); r++) round(r);
    clear_containment(lines);
    set_modes(0, 0);
    finish();
  }
};

TestRegistration reg_contain_fwd_lost("contain-fwd-lost", maker<ForwardLostTest>());
TestRegistration reg_contain_late_data("contain-late-data", maker<LateDataTest>());
TestRegistration reg_contain_late_data_slc("contain-late-data-slc", maker<LateDataSlcTest>());
TestRegistration reg_contain_answered("contain-answered", maker<AnsweredTest>());
TestRegistration reg_contain_fwd_window("contain-fwd-window", maker<ForwardWindowTest>());

}  // namespace

}  // namespace ehn
