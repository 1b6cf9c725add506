// DVM Sync answers held across a drain

#include <memory>

#include "ehn_tb_direct.h"
#include "ehn_tb_dvm_regs.h"

namespace ehn {

namespace {

constexpr int MEM_LATENCY = 600;
constexpr uint32_t WDOG_LIMIT = 32;
constexpr uint64_t WDOG_PERIOD = WDOG_LIMIT * 256;
constexpr int READS_PER_RNI = TRK_ENTRIES / NUM_RNI;

// The slice keeps 32 memory reads in flight, so the 64 held reads and the participant's own read need three
// memory latencies at most. The margin covers the pipeline, the grant, the answer, the Comp and the polls.
constexpr uint64_t DRAIN_BOUND = 3 * MEM_LATENCY + 400;

// Lines, each in an SF set of its own
constexpr int HELD_BASE = 10;
constexpr int OWN_LINE = HELD_BASE + TRK_ENTRIES;
constexpr int AHEAD_LINE = OWN_LINE + 1;
constexpr int LATE_LINE = OWN_LINE + 2;
constexpr int RESUME_BASE = OWN_LINE + 3;
constexpr int RESUME_LINES = NUM_RNI + 4;

constexpr uint32_t STATUS_DVM_IDLE = EHN_IDLE_DVM << EHN_STATUS_IDLE_SHIFT;

struct CreditEvent {
  uint64_t at;
  const Requester* rn;
  uint32_t opcode;
  uint32_t type;
};

std::string who(const Requester& r) { return std::string(r.caching ? "RN-F " : "RN-I ") + std::to_string(r.index); }

// Sixteen I/O requesters hold every tracker entry with reads that memory answers after 600 cycles. RN-F 0 sends a
// Sync to RN-F 1 to 3, and RN-F 2 holds its answer until its own ReadOnce has completed.
struct DrainSyncTest : StepTest {
  std::vector<CreditEvent> credits;
  std::map<std::pair<const Requester*, int>, DvmTxn> dvm_done;
  std::map<std::pair<const Requester*, uint64_t>, Txn> reads_done;
  std::map<uint32_t, uint64_t> sync_answer_at;  // by node, when link RX sampled its answer to the Sync
  std::map<uint64_t, uint64_t> mem_data_at;     // by line, when memory sent the data
  std::vector<int> held_ids;
  int sync_id = -1, own_id = -1;
  int64_t sync_dbid = -1;
  uint64_t sync_rx_at = 0, irq_at = 0;
  uint64_t drain_at = 0, drained_at = 0, clear_at = 0;
  uint32_t dvm_status = 0, dvm_info = 0;

  void configure(Config& cfg) override {
    idle_link(cfg);
    cfg.num_rnf = 4;
    cfg.num_rni = NUM_RNI;
    cfg.mem_lat_min = MEM_LATENCY;
    cfg.mem_lat_max = MEM_LATENCY;
    cfg.wdog_limit = WDOG_LIMIT;
    cfg.dvm_en = true;
    cfg.dvm_rnf_mask = 0xf;
    cfg.dvm_rnd_mask = 0;
    cfg.allow_irq = true;
    for (int k = HELD_BASE; k < RESUME_BASE + RESUME_LINES; k++) cfg.footprint.push_back(spare_line(cfg, k));
  }

  static uint64_t line(Env& e, int k) { return spare_line(e.cfg, k); }
  Requester& participant(Env& e) { return *e.rnf[2]; }

  bool step(Env& env) override {
    if (!irq_at && env.irq()) {
      irq_at = env.now;
      note("error interrupt raised");
    }
    return StepTest::step(env);
  }

  // Install the hooks that log credits, completions, answers and memory data
  void watch(Env& env) {
    std::vector<Requester*> all;
    for (auto& r : env.rnf) all.push_back(r.get());
    for (auto& r : env.rni) all.push_back(r.get());
    for (Requester* r : all) {
      r->rsp_take = [this, &env, r](const RspFlit& f) {
        if (f.opcode == RSP_RETRY_ACK || f.opcode == RSP_PCRD_GRANT)
          credits.push_back({env.now, r, f.opcode, f.pcrd_type});
        return false;
      };
      r->on_done = [this, r](const Txn& t) { reads_done[{r, t.line}] = t; };
      r->on_dvm_done = [this, r](const DvmTxn& t) {
        dvm_done[{r, t.id}] = t;
        note("%s: DVMOp %s txn %02x completed with RespErr %d, ID %02x, %llu cycles after its first request",
             who(*r).c_str(), dvm_type_name(t.type), t.id, t.comp_err, t.dbid,
             (unsigned long long)(t.comp_at - t.first_issue));
      };
      r->dvm.answer_min = 1;
      r->dvm.answer_max = 4;
    }
    participant(env).dvm.hold_sync = true;
    participant(env).on_dvm_op = [this, &env](const DvmRx& rx) {
      if (rx.is_sync() && rx.requester == env.rnf[0]->node_id && !sync_rx_at) {
        sync_rx_at = env.now;
        note("RN-F 2 has both parts of the Sync (txn %02x) and holds its answer", rx.txn);
      }
    };
    env.dvm->on_answer = [this](const RspFlit& f, uint64_t at) {
      if ((int64_t)f.txn_id == sync_dbid && !sync_answer_at.count(f.src_id)) sync_answer_at[f.src_id] = at;
    };
    env.mem->on_read = [this, &env](uint64_t l, uint32_t, DatFlit*) { mem_data_at[l] = env.now; };
  }

  const CreditEvent* first_credit(const Requester& r, uint32_t opcode, uint64_t after) const {
    for (auto& c : credits)
      if (c.rn == &r && c.opcode == opcode && c.at > after) return &c;
    return nullptr;
  }

  const Txn* done_read(const Requester& r, uint64_t l) const {
    auto it = reads_done.find({&r, l});
    return it == reads_done.end() ? nullptr : &it->second;
  }

  const DvmTxn* done_dvm(const Requester& r, int id) const {
    auto it = dvm_done.find({&r, id});
    return it == dvm_done.end() ? nullptr : &it->second;
  }

  // Steps

  void fill_tracker() {
    act("the 16 I/O requesters send 64 ReadOnce, which memory answers after 600 cycles", [this](Env& e) {
      for (int k = 0; k < READS_PER_RNI; k++)
        for (int j = 0; j < NUM_RNI; j++)
          held_ids.push_back(e.rni[j]->issue(REQ_READ_ONCE, line(e, HELD_BASE + READS_PER_RNI * j + k), false, 0));
    });
    wait_for("the 64 reads on the link", [this](Env& e) {
      for (size_t i = 0; i < held_ids.size(); i++)
        if (!e.req_sample_cycle(e.rni[i % NUM_RNI]->node_id, (uint32_t)held_ids[i])) return false;
      return true;
    });
    wait_cycles(40);
    act("", [](Env& e) {
      note("%llu RetryAcks, %llu memory reads so far", (unsigned long long)e.retry_acks,
           (unsigned long long)e.mem->reads);
      if (e.retry_acks)
        fail("%llu of the 64 reads were retried with the tracker empty", (unsigned long long)e.retry_acks);
    });
  }

  void send_sync(bool hold_data) {
    act("RN-F 0 sends a Sync", [this, hold_data](Env& e) {
      sync_id = e.rnf[0]->issue_dvm(DVM_SYNC, e.rng.next(), e.rng.next(), 0, hold_data);
      if (sync_id < 0) fail("RN-F 0 could not issue the Sync");
    });
    wait_for("DBIDResp of the Sync", [this](Env& e) {
      const DvmTxn* t = e.rnf[0]->dvm_txn(sync_id);
      if (!t || !t->dbid_seen) return false;
      sync_dbid = t->dbid;
      note("the Sync has ID %02x", t->dbid);
      return true;
    });
  }

  // The cycle of the write's access phase is the cycle whose step first sees the APB idle again
  void note_drain_set() {
    then("", [this](Env& e) {
      if (!e.apb.idle()) return false;
      drain_at = e.now;
      note("DRAIN_REQ written in cycle %llu", (unsigned long long)drain_at);
      return true;
    });
  }

  // Poll STATUS until DRAINED, for up to four watchdog periods so that a drain that ends only at an expiry is
  // still measured
  void poll_drained() {
    auto status = std::make_shared<uint32_t>(0);
    then("", [this, status](Env& e) {
      if (!e.apb.idle()) return false;
      if (*status & EHN_STATUS_DRAINED) {
        drained_at = e.now;
        uint64_t took = drained_at - drain_at;
        note("STATUS.DRAINED seen in cycle %llu, %llu cycles after the drain request (bound %llu, watchdog period "
             "%llu)",
             (unsigned long long)drained_at, (unsigned long long)took, (unsigned long long)DRAIN_BOUND,
             (unsigned long long)WDOG_PERIOD);
        if (took > DRAIN_BOUND)
          defer("drained %llu cycles after the drain request, beyond the bound of %llu", (unsigned long long)took,
                  (unsigned long long)DRAIN_BOUND);
        return true;
      }
      if (e.now - drain_at > 4 * WDOG_PERIOD) {
        fail("not drained %llu cycles after the drain request: STATUS %08x", (unsigned long long)(e.now - drain_at),
             *status);
        return true;
      }
      e.apb.push_read(EHN_STATUS, status.get());
      return false;
    });
  }

  // Wait for a condition that a faulty slice may never meet, and go on either way
  void soft_wait(const std::string& what, std::function<bool(Env&)> cond, uint64_t limit) {
    auto start = std::make_shared<uint64_t>(~0ull);
    then("", [this, what, cond, limit, start](Env& e) {
      if (*start == ~0ull) *start = e.now;
      if (cond(e)) return true;
      if (e.now - *start <= limit) return false;
      defer("%s: not reached within %llu cycles", what.c_str(), (unsigned long long)limit);
      return true;
    });
  }

  // The Sync completed OK, and RN-F 2's ReadOnce completed and was answered before the drain ended
  void check_sync(Env& e, bool want_grant) {
    const DvmTxn* s = done_dvm(*e.rnf[0], sync_id);
    if (!s) {
      defer("the Sync had not completed when the drain ended");
    } else if (s->comp_err != ERR_OK) {
      defer("the Sync completed with RespErr %d, expected OK", s->comp_err);
    }

    Requester& p = participant(e);
    const CreditEvent* grant = first_credit(p, RSP_PCRD_GRANT, drain_at);
    if (grant)
      note("RN-F 2: PCrdGrant with pcrd_type %u in cycle %llu, %llu cycles into the drain", grant->type,
           (unsigned long long)grant->at, (unsigned long long)(grant->at - drain_at));
    if (want_grant && (!grant || grant->at > drained_at)) defer("RN-F 2 got no PCrdGrant during the drain");

    const Txn* own = done_read(p, line(e, OWN_LINE));
    if (!own || own->done_at > drained_at) {
      defer("RN-F 2's ReadOnce had not completed when the drain ended");
    } else {
      note("RN-F 2: ReadOnce completed in cycle %llu after %d retry, RespErr %d", (unsigned long long)own->done_at,
           own->retries, own->rerr);
      if (own->rerr != ERR_OK) defer("RN-F 2's ReadOnce completed with RespErr %d", own->rerr);
    }

    auto answer = sync_answer_at.find(p.node_id);
    if (answer == sync_answer_at.end() || answer->second > drained_at) {
      defer("RN-F 2 had not answered the Sync when the drain ended");
    } else {
      note("RN-F 2 answered the Sync in cycle %llu", (unsigned long long)answer->second);
      if (own && answer->second < own->done_at) defer("RN-F 2 answered the Sync before its ReadOnce completed");
    }
    for (int k : {1, 3}) {
      auto a = sync_answer_at.find(e.rnf[k]->node_id);
      if (a == sync_answer_at.end() || a->second > sync_rx_at + 20)
        defer("RN-F %d did not answer the Sync within a few cycles", k);
    }
  }

  // The DVM record is clear and no interrupt was raised. A record found is reported and cleared.
  void check_no_record() {
    act("", [this](Env& e) {
      e.apb.push_read(EHN_ERR_STATUS(EHN_ERR_SRC_DVM), &dvm_status);
      e.apb.push_read(EHN_ERR_INFO(EHN_ERR_SRC_DVM), &dvm_info);
    });
    wait_apb();
    act("", [this](Env& e) {
      if (dvm_status & EHN_ERR_STATUS_VALID) {
        defer("DVM record set: INFO %08x (cause %u, node %u, ID %02x)", dvm_info,
                dvm_info >> EHN_DVM_INFO_CAUSE_SHIFT & EHN_DVM_INFO_CAUSE_MASK,
                dvm_info >> EHN_DVM_INFO_NODE_SHIFT & EHN_DVM_INFO_NODE_MASK,
                dvm_info >> EHN_DVM_INFO_TXN_SHIFT & EHN_DVM_INFO_TXN_MASK);
        e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_DVM), EHN_ERR_STATUS_VALID);
      }
      if (irq_at) defer("error interrupt raised in cycle %llu", (unsigned long long)irq_at);
    });
    wait_apb();
  }

  void release_drain() {
    act("DRAIN_REQ cleared", [](Env& e) { e.apb.push_write(EHN_CTRL, 0); });
    then("", [this](Env& e) {
      if (!e.apb.idle()) return false;
      clear_at = e.now;
      return true;
    });
    act("", [this](Env&) {
      for (auto& c : credits)
        if (c.opcode == RSP_PCRD_GRANT && c.type == PCRD_DVM && c.at > drain_at && c.at <= clear_at)
          defer("PCrdGrant of the DVM type to %s in cycle %llu, during the drain", who(*c.rn).c_str(),
                  (unsigned long long)c.at);
    });
  }

  void finish_checks() {
    act("", [this](Env& e) {
      uint64_t held = 0;
      for (int j = 0; j < NUM_RNI; j++)
        for (int k = 0; k < READS_PER_RNI; k++)
          if (done_read(*e.rni[j], line(e, HELD_BASE + READS_PER_RNI * j + k))) held++;
      if (held != (uint64_t)TRK_ENTRIES) fail("%llu of the 64 held reads completed", (unsigned long long)held);
    });
    epilogue();
  }
};

// The participant's ReadOnce was retried before the Sync, so its credit is owed when the drain starts
struct DvmSyncDrainTest : DrainSyncTest {
  std::vector<std::pair<Requester*, int>> resume_dvm;

  void build(Env& env) override {
    watch(env);
    prologue(0);
    fill_tracker();

    act("RN-F 2 sends a ReadOnce to another line", [this](Env& e) {
      own_id = participant(e).issue(REQ_READ_ONCE, line(e, OWN_LINE), false, 0);
    });
    wait_for("RetryAck of RN-F 2's ReadOnce", [this](Env& e) {
      const Txn* t = participant(e).txn(own_id);
      return t && t->waiting_credit;
    }, 200);
    act("RN-F 2 is owed a credit", [](Env&) {});
    send_sync(false);
    wait_for("RN-F 2 receiving both parts of the Sync", [this](Env&) { return sync_rx_at != 0; }, 2000);

    act("drain requested", [](Env& e) { e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ); });
    note_drain_set();
    poll_drained();
    act("drained", [this](Env& e) { check_sync(e, true); });
    check_no_record();
    release_drain();
    resume();
    finish_checks();
  }

  // Reads from every requester, a TLBI and a Sync after the drain
  void resume() {
    act("traffic resumes", [this](Env& e) {
      for (int j = 0; j < NUM_RNI; j++) e.rni[j]->issue(REQ_READ_ONCE, line(e, RESUME_BASE + j), false, 0);
      for (int k = 0; k < 4; k++) e.rnf[k]->issue(REQ_READ_SHARED, line(e, RESUME_BASE + NUM_RNI + k), true, 0);
      resume_dvm.push_back({e.rnf[3].get(), e.rnf[3]->issue_dvm(DVM_TLBI, e.rng.next(), e.rng.next())});
    });
    wait_for("DBIDResp of the TLBI", [this](Env&) {
      const DvmTxn* t = resume_dvm[0].first->dvm_txn(resume_dvm[0].second);
      return !t || t->dbid_seen;
    });
    act("", [this](Env& e) {
      resume_dvm.push_back({e.rnf[1].get(), e.rnf[1]->issue_dvm(DVM_SYNC, e.rng.next(), e.rng.next())});
    });
    wait_quiet();
    act("", [this](Env& e) {
      int reads = 0;
      for (int j = 0; j < NUM_RNI; j++)
        if (done_read(*e.rni[j], line(e, RESUME_BASE + j))) reads++;
      for (int k = 0; k < 4; k++)
        if (done_read(*e.rnf[k], line(e, RESUME_BASE + NUM_RNI + k))) reads++;
      note("%d of %d reads after the drain completed", reads, NUM_RNI + 4);
      if (reads != NUM_RNI + 4) fail("%d of %d reads after the drain completed", reads, NUM_RNI + 4);
      for (auto& op : resume_dvm) {
        const DvmTxn* t = done_dvm(*op.first, op.second);
        if (!t) {
          fail("the DVMOp txn %02x of %s did not complete", op.second, who(*op.first).c_str());
        } else if (t->comp_err != ERR_OK) {
          fail("the %s of %s completed with RespErr %d", dvm_type_name(t->type), who(*op.first).c_str(), t->comp_err);
        }
      }
    });
  }
};

// The participant's ReadOnce is still on the link, behind an RN-I ReadOnce, when the drain starts. A TLBI sent
// during the drain is retried, and a request sent after the Sync has finished waits in the link.
struct DvmSyncDrainLinkTest : DrainSyncTest {
  int ahead_id = -1, tlbi_id = -1, late_id = -1;
  uint64_t ahead_sampled = 0, own_sampled = 0, late_sampled = 0, tlbi_at = 0, slots_free_at = 0;

  void build(Env& env) override {
    watch(env);
    prologue(0);
    fill_tracker();
    send_sync(true);

    // Both ReadOnce are sampled by link RX from the cycle of the write's access phase on, so ingress has taken
    // neither when DRAIN_REQ is set
    act("drain requested while the Sync holds its slot",
        [](Env& e) { e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ); });
    wait_cycles(1);
    act("RN-I 0, then RN-F 2, send a ReadOnce; RN-F 0 sends the Sync's data beat", [this](Env& e) {
      ahead_id = e.rni[0]->issue(REQ_READ_ONCE, line(e, AHEAD_LINE), false, 0);
      own_id = participant(e).issue(REQ_READ_ONCE, line(e, OWN_LINE), false, 0);
      e.rnf[0]->send_dvm_data(sync_id);
    });
    note_drain_set();
    wait_for("both ReadOnce on the link", [this](Env& e) {
      ahead_sampled = e.req_sample_cycle(e.rni[0]->node_id, (uint32_t)ahead_id);
      own_sampled = e.req_sample_cycle(participant(e).node_id, (uint32_t)own_id);
      return ahead_sampled && own_sampled;
    });
    act("", [this](Env&) {
      note("link RX sampled the RN-I 0 ReadOnce in cycle %llu and the RN-F 2 ReadOnce in cycle %llu",
           (unsigned long long)ahead_sampled, (unsigned long long)own_sampled);
      if (ahead_sampled < drain_at || own_sampled <= ahead_sampled)
        fail("the two ReadOnce were not on the link, RN-I 0 first, when DRAIN_REQ was written");
    });
    wait_for("RN-F 2 receiving both parts of the Sync", [this](Env&) { return sync_rx_at != 0; }, 2000);

    // A TLBI while the Sync is live and three slots are free
    act("RN-F 3 sends a TLBI", [this](Env& e) {
      tlbi_id = e.rnf[3]->issue_dvm(DVM_TLBI, e.rng.next(), e.rng.next());
      tlbi_at = e.now;
    });
    soft_wait("RetryAck of the TLBI", [this](Env& e) {
      const DvmTxn* t = e.rnf[3]->dvm_txn(tlbi_id);
      return first_credit(*e.rnf[3], RSP_RETRY_ACK, tlbi_at) || (t && t->dbid_seen);
    }, 300);
    act("", [this](Env& e) {
      const CreditEvent* retry = first_credit(*e.rnf[3], RSP_RETRY_ACK, tlbi_at);
      const DvmTxn* t = e.rnf[3]->dvm_txn(tlbi_id);
      if (t && t->dbid_seen) defer("the TLBI was accepted during the drain");
      if (retry) {
        note("RetryAck with pcrd_type %u for the TLBI, %llu cycles after it was sent", retry->type,
             (unsigned long long)(retry->at - tlbi_at));
        if (retry->type != PCRD_DVM) defer("RetryAck of the TLBI has pcrd_type %u, expected 4", retry->type);
      }
    });

    wait_for("Comp of the Sync", [this](Env& e) { return done_dvm(*e.rnf[0], sync_id) != nullptr; },
             4 * WDOG_PERIOD);
    act("the Sync has completed", [](Env& e) {
      e.apb.push_poll(EHN_STATUS, STATUS_DVM_IDLE, STATUS_DVM_IDLE);
    });
    then("", [this](Env& e) {
      if (!e.apb.idle()) return false;
      slots_free_at = e.now;
      return true;
    });

    // The slots are free again, so a new request must wait in the link and no credit may be granted
    act("", [this](Env& e) {
      note("STATUS shows the DVM slots idle in cycle %llu; RN-F 1 sends a ReadOnce",
           (unsigned long long)slots_free_at);
      late_id = e.rnf[1]->issue(REQ_READ_ONCE, line(e, LATE_LINE), false, 0);
    });
    poll_drained();
    act("drained", [this](Env& e) { check_sync(e, false); });
    then("", [this](Env& e) {
      late_sampled = e.req_sample_cycle(e.rnf[1]->node_id, (uint32_t)late_id);
      return late_sampled && e.now >= late_sampled + MEM_LATENCY + 200;
    });
    act("", [this](Env& e) {
      const Txn* t = e.rnf[1]->txn(late_id);
      uint64_t l = line(e, LATE_LINE);
      note("RN-F 1's ReadOnce was sampled by link RX in cycle %llu and has waited %llu cycles",
           (unsigned long long)late_sampled, (unsigned long long)(e.now - late_sampled));
      if (first_credit(*e.rnf[1], RSP_RETRY_ACK, slots_free_at)) defer("RN-F 1's ReadOnce got RetryAck in the drain");
      if (!t || t->rresp >= 0 || t->dbid_seen) defer("RN-F 1's ReadOnce was served in the drain");
      if (mem_data_at.count(l)) defer("memory was read for RN-F 1's ReadOnce in the drain");
    });
    check_no_record();
    release_drain();
    act("", [this](Env&) {
      for (auto& c : credits)
        if (c.opcode == RSP_PCRD_GRANT && c.at > slots_free_at && c.at <= clear_at)
          defer("PCrdGrant with pcrd_type %u to %s in cycle %llu, after the Sync's slot was freed and before "
                  "DRAIN_REQ cleared",
                  c.type, who(*c.rn).c_str(), (unsigned long long)c.at);
    });

    // The TLBI's DVM credit comes only now
    wait_for("PCrdGrant of the DVM type to RN-F 3", [this](Env& e) {
      const CreditEvent* g = first_credit(*e.rnf[3], RSP_PCRD_GRANT, tlbi_at);
      return g && g->type == PCRD_DVM;
    }, 2000);
    act("", [this](Env& e) {
      const CreditEvent* g = first_credit(*e.rnf[3], RSP_PCRD_GRANT, tlbi_at);
      note("PCrdGrant of the DVM type to RN-F 3 in cycle %llu, %lld cycles after the access phase of the clear",
           (unsigned long long)g->at, (long long)g->at - (long long)clear_at);
      if (g->at <= clear_at) fail("the TLBI's DVM credit was granted before DRAIN_REQ cleared");
    });
    wait_for("Comp of the TLBI", [this](Env& e) { return done_dvm(*e.rnf[3], tlbi_id) != nullptr; }, 2000);
    wait_for("RN-F 1's ReadOnce", [this](Env& e) { return done_read(*e.rnf[1], line(e, LATE_LINE)) != nullptr; },
             3 * MEM_LATENCY);
    act("", [this](Env& e) {
      const DvmTxn* t = done_dvm(*e.rnf[3], tlbi_id);
      if (t->comp_err != ERR_OK) fail("the TLBI completed with RespErr %d", t->comp_err);
      if (t->retries != 1 || !t->with_credit || t->pcrd_type != (int)PCRD_DVM)
        fail("the TLBI was not accepted with a DVM credit after one retry");
      const Txn* late = done_read(*e.rnf[1], line(e, LATE_LINE));
      if (late->retries) fail("RN-F 1's ReadOnce was retried %d times", late->retries);
      const Txn* ahead = done_read(*e.rni[0], line(e, AHEAD_LINE));
      if (!ahead) fail("the RN-I 0 ReadOnce that was ahead of RN-F 2's did not complete");
    });
    finish_checks();
  }
};

}  // namespace

TestRegistration reg_dvm_sync_drain("dvm-sync-drain", maker<DvmSyncDrainTest>());
TestRegistration reg_dvm_sync_drain_link("dvm-sync-drain-link", maker<DvmSyncDrainLinkTest>());

}  // namespace ehn
