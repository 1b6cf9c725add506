// Watchdog expiry waiting for CompAck

#include "ehn_tb_watchdog.h"

namespace ehn {

namespace {

// Tracker watchdog record INFO fields
constexpr uint32_t WDOG_INFO_ENTRY_MASK = 0x3Fu;
constexpr uint32_t WDOG_INFO_OPCODE_SHIFT = 6;
constexpr uint32_t WDOG_INFO_OPCODE_MASK = 0x3Fu;
constexpr uint32_t WDOG_INFO_WAITS_MASK = 0x7F8000u;
constexpr uint32_t WDOG_INFO_COMP_ACK = 1u << 19;

// A withheld CompAck stays back until the test releases it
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
    uint64_t done_at = 0;
    bool watching = false;
  };
  std::vector<Held> held;
  uint64_t irq_at = 0, done_before = 0;
  uint32_t info_read = 0;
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
  void hook(Requester* rn) {
    rn->comp_ack_delay = [this, rn](const Txn& t) {
      Held* h = held_for(rn, t.line);
      return h && h->op == t.op && h->entry < 0 ? ACK_HOLD : -1;
    };
    rn->on_done = [this, rn](const Txn& t) {
      Held* h = held_for(rn, t.line);
      if (!h || h->op != t.op || h->entry >= 0) return;
      h->entry = t.ack_dbid;
      h->done_at = t.done_at;
      note("RN %u: %s line %llx complete on entry %d, CompAck withheld", rn->node_id, req_op_name(t.op),
           (unsigned long long)t.line, t.ack_dbid);
    };
    rn->rsp_take = [this, rn](const RspFlit& f) {
      bool credit = f.opcode == RSP_RETRY_ACK || f.opcode == RSP_PCRD_GRANT;
      if (!credit && stray(rn, f.txn_id))
        fail("RN %u: %s txn %02x after the expiry of its entry", rn->node_id, rsp_op_name(f.opcode), f.txn_id);
      return false;
    };
    rn->dat_seen = [this, rn](const DatFlit& f) {
      if (stray(rn, f.txn_id))
        fail("RN %u: DAT opcode %u txn %02x after the expiry of its entry", rn->node_id, f.opcode, f.txn_id);
    };
    rn->snoop_override = [this, rn](const SnpFlit& f) {
      if (watched(f.addr >> 3))
        fail("RN %u: %s txn %02x after the expiry of its entry", rn->node_id, snp_op_name(f.opcode), f.txn_id);
      return false;
    };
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
        if (finished_at[behind] < irq_at) fail("the ReadUnique behind the withheld CompAck completed before the expiry");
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
    hook(holder);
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
    hook(holder);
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
    hook(holder);
    start_traffic();
    expire_waiting(holder, REQ_READ_SHARED, line, other);
    error_flow(other, env.rni[0].get(), line);
    late_acks();
    clear_and_serve(other);
  }
};

TestRegistration reg_wdog_compack_read("wdog-compack-read", maker<CompAckReadTest>());
TestRegistration reg_wdog_compack_dataless("wdog-compack-dataless", maker<CompAckDatalessTest>());
TestRegistration reg_wdog_compack_snoop("wdog-compack-snoop", maker<CompAckSnoopTest>());

}  // namespace ehn
