// Watchdog expiry waiting for CompAck, and the absorb clear

#include "ehn_tb_watchdog.h"

namespace ehn {

namespace {

// Tracker watchdog record INFO fields
constexpr uint32_t WDOG_INFO_ENTRY_MASK = 0x3Fu;
constexpr uint32_t WDOG_INFO_OPCODE_SHIFT = 6;
constexpr uint32_t WDOG_INFO_OPCODE_MASK = 0x3Fu;
constexpr uint32_t WDOG_INFO_WAITS_MASK = 0x7F8000u;
constexpr uint32_t WDOG_INFO_COMP_ACK = 1u << 19;
constexpr uint32_t WDOG_INFO_COMP_DATA = 1u << 20;

// A withheld CompAck stays back until the test releases or discards it
constexpr int ACK_HOLD = 1 << 30;

}  // namespace

// A requester that has its CompData or Comp and withholds CompAck past the watchdog limit
struct CompAckWatchdogTest : WatchdogStepTest {
  // One request whose CompAck is withheld
  struct Held {
    Requester* rn = nullptr;
    int op = 0;
    uint64_t line = 0;
    int entry = -1;
    uint64_t issued_at = 0;
    bool watching = false;
  };
  std::vector<Held> held;
  uint64_t irq_at = 0, done_before = 0;
  uint32_t info_read = 0, slice_nid = 0;
  std::map<Requester*, uint64_t> finished_at;

  Held* held_for(const Requester* rn, uint64_t line) {
    for (auto& h : held)
      if (h.rn == rn && h.line == line) return &h;
    return nullptr;
  }

  bool watched(uint64_t line) const {
    for (auto& h : held)
      if (h.line == line && h.watching) return true;
    return false;
  }

  // A response or data flit to a transaction of a watched line, or to no transaction
  bool stray(const Requester* rn, uint32_t txn_id) const {
    const Txn* t = rn->txn((int)txn_id);
    return !t || watched(t->line);
  }

  // Hold back the CompAck of the watched requests, and fail on anything sent for their lines later
  void hook(Requester* rn, Env& env) {
    slice_nid = env.cfg.slice_nid;
    rn->comp_ack_delay = [this, rn](const Txn& t) {
      Held* h = held_for(rn, t.line);
      return h && h->op == t.op && h->entry < 0 ? ACK_HOLD : -1;
    };
    rn->on_done = [this, rn](const Txn& t) {
      Held* h = held_for(rn, t.line);
      if (!h || h->op != t.op || h->entry >= 0) return;
      h->entry = t.ack_dbid;
      note("RN %u: %s line %llx complete on entry %d, CompAck withheld", rn->node_id, req_op_name(t.op),
           (unsigned long long)t.line, t.ack_dbid);
    };
    rn->rsp_take = [this, rn](const RspFlit& f) {
      bool credit = f.opcode == RSP_RETRY_ACK || f.opcode == RSP_PCRD_GRANT;
      if (!credit && stray(rn, f.txn_id))
        fail("RN %u: %s txn %02x after the expiry of its entry", rn->node_id, rsp_op_name(f.opcode), f.txn_id);
      if (f.src_id == slice_nid && dbid_carried(f.opcode)) check_id(f.dbid, rsp_op_name(f.opcode));
      return false;
    };
    rn->dat_seen = [this, rn](const DatFlit& f) {
      if (stray(rn, f.txn_id))
        fail("RN %u: DAT opcode %u txn %02x after the expiry of its entry", rn->node_id, f.opcode, f.txn_id);
      check_id(f.dbid, "CompData");
    };
    rn->snoop_override = [this, rn](const SnpFlit& f) {
      if (watched(f.addr >> 3))
        fail("RN %u: %s txn %02x after the expiry of its entry", rn->node_id, snp_op_name(f.opcode), f.txn_id);
      check_id(f.txn_id, snp_op_name(f.opcode));
      return false;
    };
  }

  // An entry keeps its IDs from its completion until the clear: none of its DBIDs, snoop TxnIDs or memory-read
  // TxnIDs may be seen meanwhile
  void check_id(uint32_t id, const char* what) {
    for (auto& h : held)
      if (h.watching && h.entry == (int)id) fail("%s under ID %02x, which the expired entry still holds", what, id);
  }

  void watch_ids(Env& env) {
    std::vector<Requester*> all;
    for (auto& r : env.rnf) all.push_back(r.get());
    for (auto& r : env.rni) all.push_back(r.get());
    for (Requester* rn : all) {
      if (rn->dat_seen) continue;
      rn->dat_seen = [this](const DatFlit& f) { check_id(f.dbid, "CompData"); };
      rn->rsp_take = [this, &env](const RspFlit& f) {
        if (f.src_id == env.cfg.slice_nid && dbid_carried(f.opcode)) check_id(f.dbid, rsp_op_name(f.opcode));
        return false;
      };
      if (rn->caching) rn->snoop_override = [this](const SnpFlit& f) {
        check_id(f.txn_id, snp_op_name(f.opcode));
        return false;
      };
    }
    env.mem->on_read = [this](uint64_t, uint32_t txn, DatFlit*) { check_id(txn, "memory read"); };
  }

  static bool dbid_carried(uint32_t opcode) {
    return opcode == RSP_COMP || opcode == RSP_COMP_DBID_RESP || opcode == RSP_DBID_RESP;
  }

  // Record when a requester's last transaction finished
  void track(Requester* rn) {
    rn->on_done = [this, rn](const Txn& t) { finished_at[rn] = t.done_at; };
  }

  void issue(Requester* rn, int op, uint64_t line, bool ack, bool error) {
    if (rn->issue(op, line, ack, 0, error) < 0)
      fail("RN %u: %s to line %llx not issued", rn->node_id, req_op_name(op), (unsigned long long)line);
  }

  void wait_idle(const std::string& what, Requester* rn, uint64_t line, uint64_t bound) {
    wait_for(what, [rn, line](Env&) { return !rn->busy(line); }, bound);
  }

  // Issue a request, take its completion with CompAck withheld, let the entry expire and check the record.
  // A request from the second requester, whose snoop must wait for the CompAck, is issued before the expiry.
  void expire_waiting(Requester* rn, int op, uint64_t line, Requester* behind) {
    held.push_back({rn, op, line});
    size_t k = held.size() - 1;
    std::string what = std::string(req_op_name(op));
    act(what + ": issued with its CompAck to be withheld", [this, k](Env& e) {
      Held& h = held[k];
      h.issued_at = e.now;
      issue(h.rn, h.op, h.line, true, false);
    });
    wait_idle(what + ": completion", rn, line, 2000);

    // Issue the request behind it more than one watchdog unit later, so that the two entries never expire together
    if (behind) wait_for("", [this, k](Env& e) { return e.now >= held[k].issued_at + 300; }, 400);
    act("", [this, k, behind](Env& e) {
      Held& h = held[k];
      if (h.entry < 0) fail("no completion recorded for the withheld request");
      h.watching = true;
      done_before = completed(e);
      if (behind) {
        note("RN %u: ReadUnique to the line waits for the CompAck", behind->node_id);
        track(behind);
        issue(behind, REQ_READ_UNIQUE, h.line, true, true);
      }
    });
    if (behind) {
      wait_cycles(300);
      act("", [behind, line](Env&) {
        if (!behind->busy(line)) fail("the ReadUnique behind the withheld CompAck completed before the expiry");
      });
    }
    wait_for(what + ": error interrupt", [](Env& e) { return e.irq(); }, 4 * 256 * limit);
    act(what + ": interrupt raised; record with CompAck awaited", [this, k](Env& e) {
      Held& h = held[k];
      irq_at = e.now;
      if (!h.rn->acks_in_flight.count(h.line)) fail("the CompAck left the requester before the expiry");
      expect_watchdog_record(e, h.line, h.issued_at, "request");
      e.apb.push_read(EHN_ERR_INFO(EHN_ERR_SRC_WDOG), &info_read);
    });
    wait_apb();

    // Check the record's entry, opcode and wait bits, and go on past a mismatch to check the rest
    act("", [this, k](Env&) {
      Held& h = held[k];
      uint32_t mask = WDOG_INFO_ENTRY_MASK | WDOG_INFO_OPCODE_MASK << WDOG_INFO_OPCODE_SHIFT | WDOG_INFO_WAITS_MASK;
      uint32_t want = (uint32_t)h.entry | (uint32_t)h.op << WDOG_INFO_OPCODE_SHIFT | WDOG_INFO_COMP_ACK;
      if ((info_read & mask) == want) return;
      char text[160];
      std::snprintf(text, sizeof text, "watchdog record INFO %08x under mask %08x, expected %08x (entry %d, %s)",
                    info_read, mask, want, h.entry, req_op_name(h.op));
      note("ERROR (reported at the end): %s", text);
      if (deferred_failure.empty()) deferred_failure = text;
    });
    wait_apb();
    if (behind) {
      wait_idle(what + ": CompData NDERR to the ReadUnique behind it", behind, line, 400);
      act("", [this, behind](Env&) {
        if (finished_at[behind] < irq_at)
          fail("the ReadUnique behind the withheld CompAck completed before the expiry");
      });
    }
  }

  // New requests to an absorbed line complete through the error flow, and other lines are served
  void error_flow(Requester* other, Requester* io, uint64_t line) {
    act("new requests to the absorbed line", [this, other, io, line](Env&) {
      issue(other, REQ_READ_SHARED, line, true, true);
      issue(io, REQ_READ_ONCE, line, false, true);
    });
    wait_for("the new requests complete with NDERR",
             [other, io, line](Env&) { return !other->busy(line) && !io->busy(line); }, 400);
    wait_cycles(2000);
    act("other lines served, nothing further logged", [this](Env& e) {
      uint64_t n = completed(e) - done_before;
      note("%llu requests completed since the withheld CompAck", (unsigned long long)n);
      if (n < 100) fail("only %llu requests completed around the expired entry", (unsigned long long)n);
      check_error_records(e, 0);
    });
    wait_apb();
  }

  // Send the withheld CompAcks, which the absorbing entries drop without a protocol record
  void late_acks() {
    act("late CompAcks sent", [this](Env&) {
      for (auto& h : held) h.rn->release_comp_acks(h.line);
    });
    wait_for("late CompAcks at the slice", [this](Env&) {
      for (auto& h : held)
        if (h.rn->acks_in_flight.count(h.line)) return false;
      return true;
    }, 200);
    wait_cycles(200);
    act("late CompAcks dropped without a record", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
  }

  // Drain with the absorbing entries, clear them, and serve their lines again
  void clear_and_serve(Requester* other) {
    act("traffic stops", [this](Env& e) { traffic(e, false); });
    wait_for("requesters idle", [](Env& e) { return e.quiesced(); }, 20000);
    drain_within("draining with the absorbing entries", 5000, true);
    act("drain request cleared; absorb clear", [this](Env& e) {
      program_drain(e, false);
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_TRACKER);
      for (auto& h : held) h.watching = false;
    });
    wait_apb();
    for (size_t k = 0; k < held.size(); k++) {
      act("absorbing entry cleared; ReadUnique and ReadShared of the line", [this, k, other](Env&) {
        issue(other, REQ_READ_UNIQUE, held[k].line, true, false);
      });
      wait_idle("ReadUnique after the clear", other, held[k].line, 4000);
      act("", [this, k](Env&) { issue(held[k].rn, REQ_READ_SHARED, held[k].line, true, false); });
      wait_idle("ReadShared after the clear", held[k].rn, held[k].line, 4000);
    }
    act("traffic again", [this](Env& e) { traffic(e, true); });
    wait_cycles(3000);
    epilogue();
  }

  void start_traffic() {
    prologue(0);
    act("traffic starts", [this](Env& e) { traffic(e, true); });
    wait_cycles(1000);
  }
};

// ReadShared whose CompAck never comes in time
struct CompAckReadTest : CompAckWatchdogTest {
  void build(Env& env) override {
    Requester* holder = env.rnf[3].get();
    Requester* other = env.rnf[4].get();
    uint64_t line = spare_line(env.cfg, 0);
    hook(holder, env);
    watch_ids(env);
    start_traffic();
    expire_waiting(holder, REQ_READ_SHARED, line, nullptr);
    error_flow(other, env.rni[0].get(), line);
    late_acks();
    clear_and_serve(other);
  }
};

// MakeUnique, then CleanUnique from a shared line, each with its CompAck withheld
struct CompAckDatalessTest : CompAckWatchdogTest {
  void build(Env& env) override {
    Requester* holder = env.rnf[3].get();
    Requester* other = env.rnf[4].get();
    uint64_t make_line = spare_line(env.cfg, 1);
    uint64_t clean_line = spare_line(env.cfg, 2);
    hook(holder, env);
    watch_ids(env);
    holder->snoop_pick = [](const SnpFlit&, const std::vector<SnpAnswer>& answers) {
      for (size_t i = 0; i < answers.size(); i++)
        if (answers[i].next == LS_SC) return (int)i;
      return -1;
    };
    start_traffic();
    expire_waiting(holder, REQ_MAKE_UNIQUE, make_line, nullptr);
    error_flow(other, env.rni[0].get(), make_line);

    act("both requesters read the second line", [this, holder, clean_line](Env&) {
      issue(holder, REQ_READ_SHARED, clean_line, true, false);
    });
    wait_idle("the holder's ReadShared", holder, clean_line, 4000);
    act("", [this, other, clean_line](Env&) { issue(other, REQ_READ_SHARED, clean_line, true, false); });
    wait_idle("the other ReadShared", other, clean_line, 4000);
    act("", [holder, clean_line](Env&) {
      if (holder->state_of(clean_line) != LS_SC) fail("the holder does not hold the second line in SC");
    });
    expire_waiting(holder, REQ_CLEAN_UNIQUE, clean_line, nullptr);
    error_flow(other, env.rni[1].get(), clean_line);
    late_acks();
    clear_and_serve(other);
  }
};

// ReadShared with its CompAck withheld and a ReadUnique from another requester waiting to snoop it
struct CompAckSnoopTest : CompAckWatchdogTest {
  void build(Env& env) override {
    Requester* holder = env.rnf[3].get();
    Requester* other = env.rnf[4].get();
    uint64_t line = spare_line(env.cfg, 3);
    hook(holder, env);
    watch_ids(env);
    start_traffic();
    expire_waiting(holder, REQ_READ_SHARED, line, other);
    error_flow(other, env.rni[0].get(), line);
    late_acks();
    clear_and_serve(other);
  }
};

// The absorb clear while another entry of the line is still live. The older request is a ReadOnce held at
// memory, or a ReadShared whose CompAck is lost where the clear comes too close to its expiry for a late memory
// response. The younger is a ReadUnique whose CompAck is lost, so it stays live in the error flow after the
// older one expires, and then expires itself. The clear is issued at a set offset from one of the two expiries,
// and a new request to the line follows.
struct AbsorbClearTest : WatchdogStepTest {
  enum Kind { MEASURE, AROUND_OLDER, AROUND_YOUNGER, SAME_UNIT, THREE };
  struct Round {
    int kind;
    int offset;
    uint64_t line = 0;
    uint64_t older_at = 0, older_irq = 0, younger_irq = 0, clear_at = 0, younger_done = 0;
    int newer_txn = -1;
    bool younger_error = true;
  };
  std::vector<Round> rounds;
  uint64_t held_line = 0;
  bool hold = false, read_seen = false;
  bool irq_before = false;
  std::vector<uint64_t> irq_rises;
  uint64_t phase = 0;
  bool phase_known = false;
  uint32_t status_read = 0, info_read = 0;
  int current = -1;
  bool clear_sent = false;
  static constexpr uint64_t UNIT = 256;
  // An expiry, a clear and a request this close to one another may take effect in either order
  static constexpr int WINDOW = 16;

  // Issue the new request this long after the clear, past the 8 cycles in which either outcome is allowed
  static constexpr uint64_t CLEAR_SETTLE = 16;

  void configure(Config& cfg) override {
    WatchdogStepTest::configure(cfg);
    cfg.num_rnf = 7;
    cfg.mem_lat_max = 120;
    for (size_t r = 0; r < rounds.size(); r++) rounds[r].line = spare_line(cfg, 10 + (int)r);
  }

  // The older requester forgets its lost CompAck once the clear has been sent and the entry has expired, so that
  // the model accepts a snoop for the line after that point
  bool step(Env& env) override {
    bool irq = env.irq();
    if (irq && !irq_before) irq_rises.push_back(env.now);
    irq_before = irq;
    if (current >= 0 && lost_ack(current) && clear_sent && rise_after(rounds[current].older_at))
      env.rnf[3]->discard_comp_acks(rounds[current].line);
    return StepTest::step(env);
  }

  uint64_t rise_after(uint64_t cycle) const {
    for (uint64_t c : irq_rises)
      if (c > cycle) return c;
    return 0;
  }

  void issue(Requester* rn, int op, uint64_t line, bool ack, bool error) {
    if (rn->issue(op, line, ack, 0, error) < 0)
      fail("RN %u: %s to line %llx not issued", rn->node_id, req_op_name(op), (unsigned long long)line);
  }

  // Check the tracker watchdog record against the line, the opcode and the wait bits, then clear it
  void check_record(size_t r, int op, uint32_t waits, const char* who) {
    act("", [this, r](Env& e) {
      e.apb.push_read(EHN_ERR_STATUS(EHN_ERR_SRC_WDOG), &status_read);
      e.apb.push_read(EHN_ERR_INFO(EHN_ERR_SRC_WDOG), &info_read);
      uint64_t addr = e.line_addr(rounds[r].line);
      e.apb.push_check(EHN_ERR_ADDR_LO(EHN_ERR_SRC_WDOG), ~0u, (uint32_t)addr);
      e.apb.push_check(EHN_ERR_ADDR_HI(EHN_ERR_SRC_WDOG), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_WDOG), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    act("", [this, r, op, waits, who](Env&) {
      uint32_t overflow = status_read >> EHN_ERR_STATUS_OVF_SHIFT & EHN_ERR_STATUS_OVF_MASK;
      uint32_t opcode = info_read >> WDOG_INFO_OPCODE_SHIFT & WDOG_INFO_OPCODE_MASK;
      uint32_t want = waits;
      uint32_t care = WDOG_INFO_WAITS_MASK;
      if (op == REQ_READ_UNIQUE && !rounds[r].younger_error) want &= ~(1u << 15);

      // A ReadUnique whose CompData reached its requester only after its own expiry still owed it then. With
      // few DAT credits from the partner the error-flow CompData can queue that long.
      if (op == REQ_READ_UNIQUE) {
        long long sent = (long long)rounds[r].younger_done - (long long)rounds[r].younger_irq;
        if (sent >= WINDOW)
          want |= WDOG_INFO_COMP_DATA;
        else if (sent > -WINDOW)
          care &= ~WDOG_INFO_COMP_DATA;
      }
      note("%s: watchdog record INFO %08x, overflow %u", who, info_read, overflow);
      char text[160];
      if (!(status_read & EHN_ERR_STATUS_VALID)) {
        std::snprintf(text, sizeof text, "%s: no watchdog record", who);
        defer(r, text);
      }
      if (op < 0) return;
      if (overflow != 0) {
        std::snprintf(text, sizeof text, "%s: record overflow %u after one expiry", who, overflow);
        defer(r, text);
      }
      if ((int)opcode != op) {
        std::snprintf(text, sizeof text, "%s: record opcode %02x, expected %s", who, opcode, req_op_name(op));
        defer(r, text);
      }
      if ((info_read & care) != (want & care)) {
        std::snprintf(text, sizeof text, "%s: record wait bits %08x, expected %08x under mask %08x", who,
                      info_read & WDOG_INFO_WAITS_MASK, want, care);
        defer(r, text);
      }
    });
  }

  // Issue the absorb clear once the cycle is reached, and note where it fell
  void clear_at(size_t r, std::function<uint64_t()> target, const char* what) {
    wait_for("", [target](Env& e) { return e.now + 1 >= target(); }, 4 * UNIT * limit);
    act("", [this](Env& e) {
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_TRACKER);
      clear_sent = true;
    });
    wait_apb();
    act("", [this, r, target, what](Env& e) {
      rounds[r].clear_at = e.now;
      note("absorb clear %+lld cycles from the %s expiry", (long long)(e.now - target()) + rounds[r].offset, what);
    });
  }

  // Wait for the older request's expiry and check its record
  void older_expiry(size_t r, Requester* older) {
    wait_for("the older request's expiry", [this, r](Env&) { return rise_after(rounds[r].older_at) != 0; },
             4 * UNIT * limit);
    act("", [this, r, older](Env&) {
      Round& w = rounds[r];
      w.older_irq = rise_after(w.older_at);
      if (lost_ack(r)) {
        older->discard_comp_acks(w.line);
      } else {
        hold = false;
        note("memory answers the absorbing entry late");
      }
      uint64_t waited = w.older_irq - w.older_at;
      note("older ReadOnce expired %llu cycles after its issue", (unsigned long long)waited);
      if (waited < UNIT * (limit - 1)) fail("the watchdog expired before its limit");
      if (!phase_known) {
        phase = w.older_irq % UNIT;
        phase_known = true;
      }
    });
    if (rounds[r].kind == SAME_UNIT) {
      wait_cycles(2 * UNIT);
      check_record(r, -1, 0, "both requests");
    } else if (lost_ack(r)) {
      check_record(r, REQ_READ_SHARED, WDOG_INFO_COMP_ACK, "older ReadShared");
    } else {
      check_record(r, REQ_READ_ONCE, 1u << 17, "older ReadOnce");
      wait_for("the older ReadOnce completes with NDERR",
               [older, this, r](Env&) { return !older->busy(rounds[r].line); }, 400);
    }
  }

  // The older request is a ReadShared whose CompAck is lost, instead of a ReadOnce held at memory
  bool lost_ack(size_t r) const { return rounds[r].kind == AROUND_OLDER || rounds[r].kind == SAME_UNIT; }

  void younger_expiry(size_t r) {
    wait_for("the younger request's expiry",
             [this, r](Env&) { return rise_after(rounds[r].older_irq + UNIT / 2) != 0; }, 4 * UNIT * limit);
    act("", [this, r](Env&) {
      Round& w = rounds[r];
      w.younger_irq = rise_after(w.older_irq + UNIT / 2);
      note("younger ReadUnique expired %llu cycles after the older one",
           (unsigned long long)(w.younger_irq - w.older_irq));
    });
    check_record(r, REQ_READ_UNIQUE, 1u << 15 | WDOG_INFO_COMP_ACK, "younger ReadUnique");
  }

  // A ReadShared after the last clear is served normally with the data that the reference model holds
  void served_again(size_t r, Requester* newer) {
    act("absorb clear; ReadShared served normally", [](Env& e) {
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_TRACKER);
    });
    wait_apb();
    act("", [this, r, newer](Env&) { issue(newer, REQ_READ_SHARED, rounds[r].line, true, false); });
    wait_for("the ReadShared after the clear", [this, r, newer](Env&) { return !newer->busy(rounds[r].line); },
             4000);
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
  }

  void round(size_t r, Env& env) {
    Requester* older = env.rnf[3].get();
    Requester* younger = env.rnf[4].get();
    Requester* newer = env.rnf[5].get();
    Requester* third = env.rnf[6].get();
    static const char* names[] = {"alone", "clear around the older expiry", "clear around the younger expiry",
                                  "both in one watchdog unit", "chain of three"};
    Round& w = rounds[r];
    std::string label = std::string("round ") + std::to_string(r) + ": " + names[w.kind];
    if (w.kind == AROUND_OLDER || w.kind == AROUND_YOUNGER) label += ", offset " + std::to_string(w.offset);

    // Issue the older request early in a watchdog unit
    if (r > 0)
      wait_for("", [this](Env& e) { return (e.now + UNIT - phase) % UNIT == 64; }, 2 * UNIT);
    act(label, [this, r, older](Env& e) {
      Round& x = rounds[r];
      x.older_at = e.now;
      current = (int)r;
      clear_sent = false;
      if (lost_ack(r)) {
        issue(older, REQ_READ_SHARED, x.line, true, false);
        return;
      }
      held_line = x.line;
      hold = true;
      read_seen = false;
      issue(older, REQ_READ_ONCE, x.line, false, true);
    });
    if (lost_ack(r)) {
      wait_for("the older ReadShared", [this, r, older](Env&) { return !older->busy(rounds[r].line); }, 1000);
    } else {
      wait_for("the older read at memory", [this](Env&) { return read_seen; }, 1000);
    }

    // Chain the younger requests behind it
    if (w.kind != MEASURE) {
      uint64_t gap = w.kind == SAME_UNIT ? 40 : UNIT;
      wait_for("", [this, r, gap](Env& e) { return e.now >= rounds[r].older_at + gap; }, 2 * UNIT);
      act("", [this, r, younger](Env&) {
        int id = younger->issue(REQ_READ_UNIQUE, rounds[r].line, true, 0, false);
        if (id < 0) fail("ReadUnique not issued");
        younger->set_maybe_error(id);
      });
    }
    if (w.kind == THREE) {
      wait_cycles(UNIT);
      act("", [this, r, third](Env&) { issue(third, REQ_CLEAN_SHARED, rounds[r].line, false, true); });
    }

    auto older_due = [this, r]() { return rounds[r].older_at - 64 + UNIT * limit; };
    if (w.kind == AROUND_OLDER) {
      clear_at(r, [older_due, this, r]() { return older_due() + rounds[r].offset; }, "older");
      // Issue the new request once both the clear and the older expiry are past
      wait_for("", [older_due, this, r](Env& e) {
        return e.now >= older_due() + 64 && e.now >= rounds[r].clear_at + CLEAR_SETTLE;
      }, 4 * UNIT);
      act("", [this, r, newer](Env&) { issue_newer(r, newer); });
    }
    older_expiry(r, older);
    if (w.kind != MEASURE) {
      wait_for("the younger ReadUnique", [this, r, younger](Env&) { return !younger->busy(rounds[r].line); },
               4 * UNIT * limit);
      act("", [this, r, younger](Env&) {
        const Txn* t = last(younger, rounds[r].line);
        if (!t) {
          fail("no completion recorded for the younger ReadUnique");
          return;
        }
        rounds[r].younger_error = t->expect_error;
        rounds[r].younger_done = t->done_at;
        note("younger ReadUnique %s", t->expect_error ? "completed through the error flow" : "served with data");
        // A clear that meets the older expiry may retire the older entry before the younger one is failed
        bool near = rounds[r].kind == AROUND_OLDER && near_expiry(rounds[r].clear_at, rounds[r].older_irq);
        if (!t->expect_error && !near) defer(r, "the ReadUnique chained behind the expired entry was served with data");
      });
    }
    if (w.kind == THREE)
      wait_for("the CleanShared completes with NDERR",
               [this, r, third](Env&) { return !third->busy(rounds[r].line); }, 400);

    if (w.kind == AROUND_YOUNGER || w.kind == THREE) {
      clear_at(r, [this, r]() { return rounds[r].older_irq + UNIT + rounds[r].offset; }, "younger");
      wait_cycles(CLEAR_SETTLE);
      act("", [this, r, newer](Env&) { issue_newer(r, newer); });
    }
    if (w.kind != MEASURE && w.kind != SAME_UNIT) younger_expiry(r);
    act("", [this, r, younger](Env&) { younger->discard_comp_acks(rounds[r].line); });
    if (w.kind == AROUND_OLDER || w.kind == AROUND_YOUNGER || w.kind == THREE) {
      wait_for("the new ReadShared", [this, r, newer](Env&) { return !newer->busy(rounds[r].line); },
               4 * UNIT * limit);
      act("", [this, r, newer](Env&) { check_newer(r, newer); });
    }
    served_again(r, newer);
  }

  // The new request after the clear may see either outcome when the clear falls close to an expiry
  void issue_newer(size_t r, Requester* newer) {
    Round& x = rounds[r];
    x.newer_txn = newer->issue(REQ_READ_SHARED, x.line, true, 0, false);
    if (x.newer_txn < 0) {
      fail("ReadShared not issued");
      return;
    }
    newer->set_maybe_error(x.newer_txn);
  }

  enum Outcome { SERVED, ERROR_FLOW, EITHER };

  // What one entry of the line does to a request that reaches the slice at the given cycle. Before its expiry
  // the entry holds the line only if it was served with data, and the request then waits for the expiry. From
  // its expiry it absorbs until a clear that comes after the expiry. Within the window of an expiry or a clear
  // either outcome is allowed.
  static Outcome effect(uint64_t arrival, uint64_t expiry, uint64_t clear, bool holds) {
    long long from_expiry = (long long)arrival - (long long)expiry;
    if (from_expiry <= -WINDOW) return holds ? ERROR_FLOW : SERVED;
    if (from_expiry < WINDOW && !holds) return EITHER;
    long long clear_from_expiry = (long long)clear - (long long)expiry;
    long long from_clear = (long long)arrival - (long long)clear;
    if (clear_from_expiry <= -WINDOW || from_clear <= -WINDOW) return ERROR_FLOW;
    if (clear_from_expiry < WINDOW || from_clear < WINDOW) return EITHER;
    return SERVED;
  }

  static const char* outcome_name(Outcome o) {
    return o == SERVED ? "served" : o == ERROR_FLOW ? "error flow" : "either";
  }

  // Compare the new request's outcome with the one that the two entries of the line decide. The older entry
  // held the line until its expiry. The younger ReadUnique holds it only if it was served with data, and absorbs
  // once its own watchdog expires.
  void check_newer(size_t r, Requester* newer) {
    Round& x = rounds[r];
    const Txn* t = last(newer, x.line);
    if (!t) {
      fail("no completion recorded for the new ReadShared");
      return;
    }
    bool waited = t->done_at >= x.younger_irq;
    bool error = t->expect_error;
    Outcome older = effect(t->issue, x.older_irq, x.clear_at, true);
    Outcome younger = effect(t->issue, x.younger_irq, x.clear_at, !x.younger_error);
    note("new ReadShared issued %+lld cycles from the younger interrupt, %s, completed %s it; the clear came "
         "%+lld cycles from the older and %+lld from the younger interrupt",
         (long long)t->issue - (long long)x.younger_irq, error ? "through the error flow" : "served with data",
         waited ? "after" : "before", (long long)x.clear_at - (long long)x.older_irq,
         (long long)x.clear_at - (long long)x.younger_irq);
    note("expected by the older entry: %s, by the younger entry: %s", outcome_name(older), outcome_name(younger));

    // Check the outcome, in which an absorbing entry decides over a window
    Outcome want = older == ERROR_FLOW || younger == ERROR_FLOW ? ERROR_FLOW
                   : older == EITHER || younger == EITHER     ? EITHER
                                                              : SERVED;
    if (want == ERROR_FLOW && !error)
      defer(r, "the new request was served with data while an entry of the line absorbed");
    if (want == SERVED && error)
      defer(r, "the new request took the error flow although no entry of the line absorbed");

    // An absorbing older entry sends it through the error flow at once
    if (older == ERROR_FLOW && waited) defer(r, "the new request waited although the older entry was absorbing");
  }

  // The order of a clear and an expiry within a few cycles of each other is not known from the ports
  static bool near_expiry(uint64_t clear, uint64_t expiry) {
    long long offset = (long long)clear - (long long)expiry;
    return offset > -WINDOW && offset < WINDOW;
  }

  const Txn* last(Requester* rn, uint64_t line) const {
    auto it = done.find(rn);
    return it != done.end() && it->second.line == line ? &it->second : nullptr;
  }

  // A broken rule is reported at the end, so that the later rounds still run
  void defer(size_t r, const char* what) {
    char text[200];
    std::snprintf(text, sizeof text, "round %zu (offset %d): %s", r, rounds[r].offset, what);
    note("ERROR (reported at the end): %s", text);
    if (deferred_failure.empty()) deferred_failure = text;
  }

  std::map<Requester*, Txn> done;

  void build(Env& env) override {
    env.mem->read_gate = [this](uint64_t line, uint32_t) {
      if (line != held_line) return true;
      read_seen = true;
      return !hold;
    };
    env.rnf[4]->comp_ack_delay = [](const Txn& t) { return t.op == REQ_READ_UNIQUE ? ACK_HOLD : -1; };
    env.rnf[3]->comp_ack_delay = [this](const Txn& t) {
      for (auto& w : rounds)
        if (w.line == t.line && t.op == REQ_READ_SHARED && !w.older_irq) return ACK_HOLD;
      return -1;
    };
    for (int i = 3; i < 7; i++) {
      Requester* rn = env.rnf[i].get();
      rn->on_done = [this, rn](const Txn& t) { done[rn] = t; };
    }
    prologue(0);
    act("traffic starts", [this](Env& e) { traffic(e, true); });
    wait_cycles(1000);
    for (size_t r = 0; r < rounds.size(); r++) round(r, env);
    act("traffic stops", [this](Env& e) { traffic(e, false); });
    wait_quiet();
    epilogue();
  }
};

// The clear around the younger entry's expiry, with the new request behind it
struct AbsorbClearYoungerTest : AbsorbClearTest {
  AbsorbClearYoungerTest() {
    rounds.push_back({MEASURE, 0});
    for (int d : {-64, -8, -4, -2, -1, 0, 1, 2, 4, 8, 64}) rounds.push_back({AROUND_YOUNGER, d});
  }
};

// The clear around the older entry's expiry, both expiring in one unit, and a chain of three
struct AbsorbClearOlderTest : AbsorbClearTest {
  AbsorbClearOlderTest() {
    rounds.push_back({MEASURE, 0});
    for (int d : {-64, -4, -2, 0, 2, 4, 64}) rounds.push_back({AROUND_OLDER, d});
    rounds.push_back({SAME_UNIT, 0});
    rounds.push_back({THREE, -64});
  }
};

// The younger sweep with one credit on every outbound channel, so that the younger entry's error-flow CompData
// can still be owed at its own expiry
struct AbsorbClearOneCreditTest : AbsorbClearYoungerTest {
  void configure(Config& cfg) override {
    AbsorbClearYoungerTest::configure(cfg);
    cfg.tx_credits_min = 1;
    cfg.tx_credits_max = 1;
  }
};

TestRegistration reg_wdog_compack_read("wdog-compack-read", maker<CompAckReadTest>());
TestRegistration reg_wdog_compack_dataless("wdog-compack-dataless", maker<CompAckDatalessTest>());
TestRegistration reg_wdog_compack_snoop("wdog-compack-snoop", maker<CompAckSnoopTest>());
TestRegistration reg_wdog_clear_younger("wdog-clear-younger", maker<AbsorbClearYoungerTest>());
TestRegistration reg_wdog_clear_older("wdog-clear-older", maker<AbsorbClearOlderTest>());
TestRegistration reg_wdog_clear_one_credit("wdog-clear-one-credit", maker<AbsorbClearOneCreditTest>());

}  // namespace ehn
