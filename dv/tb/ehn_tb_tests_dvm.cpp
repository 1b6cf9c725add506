// Directed DVM tests

#include <algorithm>
#include <memory>

#include "ehn_tb_direct.h"
#include "ehn_tb_dvm_regs.h"

namespace ehn {

namespace {

constexpr uint32_t INFO_OPCODE = EHN_DVM_INFO_OPCODE_MASK << EHN_DVM_INFO_OPCODE_SHIFT;
constexpr uint32_t INFO_NODE = EHN_DVM_INFO_NODE_MASK << EHN_DVM_INFO_NODE_SHIFT;
constexpr uint32_t INFO_TXN = EHN_DVM_INFO_TXN_MASK << EHN_DVM_INFO_TXN_SHIFT;
constexpr uint32_t INFO_REQUESTER = EHN_DVM_INFO_REQUESTER_MASK << EHN_DVM_INFO_REQUESTER_SHIFT;
constexpr uint32_t INFO_RESP = (EHN_DVM_INFO_RESP_ERR_MASK << EHN_DVM_INFO_RESP_ERR_SHIFT) |
                               (EHN_DVM_INFO_RESP_MASK << EHN_DVM_INFO_RESP_SHIFT);

// One DVMOp that a test sends
struct DvmOp {
  std::string name;
  Requester* rn = nullptr;
  int type = 0;
  uint8_t poison = 0;
  bool hold_data = false;
  bool comp_ack = false;
  bool started = false;
  int id = -1;
  uint64_t part1 = 0, part2 = 0;  // as sent, with the type in part 1 bits 2:0
  uint64_t addr = 0;
  bool done = false;
  DvmTxn txn;  // as completed
  uint64_t beat_at = 0;
  uint64_t first_flit = 0, last_flit = 0;
  int flits = 0;
  std::set<uint32_t> reached;  // targets that received both parts
};
using OpRef = std::shared_ptr<DvmOp>;

// An operation as a held target received it
struct HeldRx {
  uint64_t at = 0;
  uint32_t txn = 0;
  uint32_t requester = 0;
  uint64_t part1 = 0;
  bool answered = false;
};

struct PendingAnswer {
  uint64_t at;
  Requester* rn;
  uint32_t txn;
};

std::string who(const Requester& r) { return std::string(r.caching ? "RN-F " : "RN-I ") + std::to_string(r.index); }

uint32_t info_field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) << shift; }

// Directed DVM steps over a few requester models. Targets answer after 1 to 6 cycles unless the test holds
// them, in which case it sends their answers itself.
struct DvmDirectTest : StepTest {
  std::vector<OpRef> ops;
  std::map<Requester*, std::vector<HeldRx>> held;
  std::map<Requester*, bool> echo;  // held targets that answer every new operation 2 cycles after part 2
  std::deque<PendingAnswer> pending;
  std::map<uint32_t, uint64_t> answer_at;  // by source and TxnID, when link RX last sampled an answer
  uint64_t stray_flits = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 4;
    cfg.num_rni = 2;
    cfg.footprint = {spare_line(cfg, 1)};
    cfg.allow_irq = true;
    cfg.dvm_en = true;
    cfg.dvm_rnf_mask = 0xf;
    cfg.dvm_rnd_mask = 0x1;
  }

  static std::vector<Requester*> requesters(Env& env) {
    std::vector<Requester*> all;
    for (auto& r : env.rnf) all.push_back(r.get());
    for (auto& r : env.rni) all.push_back(r.get());
    return all;
  }

  // Install the hooks that follow every operation
  void watch_dvm(Env& env) {
    for (Requester* r : requesters(env)) {
      r->dvm.answer_min = 1;
      r->dvm.answer_max = 6;
      r->on_dvm_op = [this, &env, r](const DvmRx& rx) { received(env, *r, rx); };
      r->on_dvm_done = [this, r](const DvmTxn& t) { completed(*r, t); };
    }
    env.dvm->on_snoop = [this, &env](const SnpFlit& f) { snoop_flit(env, f); };
    env.dvm->on_beat = [this](const DatFlit& f, uint64_t at) {
      for (auto it = ops.rbegin(); it != ops.rend(); ++it) {
        DvmOp& op = **it;
        if (op.started && !op.done && op.rn->node_id == f.src_id && dbid(op) == (int)f.txn_id && !op.beat_at) {
          op.beat_at = at;
          return;
        }
      }
    };
    env.dvm->on_answer = [this](const RspFlit& f, uint64_t at) { answer_at[f.src_id << 8 | f.txn_id] = at; };
  }

  bool step(Env& env) override {
    while (!pending.empty() && pending.front().at <= env.now) {
      PendingAnswer p = pending.front();
      pending.pop_front();
      send_answer(env, *p.rn, p.txn);
    }
    return StepTest::step(env);
  }

  static int dbid(const DvmOp& op) {
    if (op.done) return op.txn.dbid;
    if (!op.started) return -1;
    const DvmTxn* t = op.rn->dvm_txn(op.id);
    return t && t->dbid_seen ? t->dbid : -1;
  }

  OpRef find_op(uint32_t requester, uint64_t part1) {
    for (auto it = ops.rbegin(); it != ops.rend(); ++it)
      if ((*it)->started && (*it)->rn->node_id == requester && (*it)->part1 == part1) return *it;
    return nullptr;
  }

  void received(Env& env, Requester& r, const DvmRx& rx) {
    OpRef op = find_op(rx.requester, rx.part[0]);
    if (!op) {
      fail("%s received SnpDVMOp txn %02x of node %u with part 1 %011llx, which no test operation sent", who(r).c_str(),
           rx.txn, rx.requester, (unsigned long long)rx.part[0]);
      return;
    }
    if (!op->reached.insert(r.node_id).second) fail("%s received %s twice", who(r).c_str(), op->name.c_str());
    if (rx.part[1] != op->part2)
      fail("%s received %s with part 2 %011llx, but its requester sent %011llx", who(r).c_str(), op->name.c_str(),
           (unsigned long long)rx.part[1], (unsigned long long)op->part2);
    auto h = held.find(&r);
    if (h == held.end()) return;
    h->second.push_back({env.now, rx.txn, rx.requester, rx.part[0], false});
    if (echo[&r]) {
      h->second.back().answered = true;
      pending.push_back({env.now + 2, &r, rx.txn});
    }
  }

  void completed(Requester& r, const DvmTxn& t) {
    for (auto& op : ops)
      if (op->started && !op->done && op->rn == &r && op->id == t.id) {
        op->done = true;
        op->txn = t;
        note("%s: Comp with RespErr %d, DBID %02x, %llu cycles after the first request", op->name.c_str(),
             t.comp_err, t.dbid, (unsigned long long)(t.comp_at - t.first_issue));
        return;
      }
  }

  void snoop_flit(Env& env, const SnpFlit& f) {
    for (auto it = ops.rbegin(); it != ops.rend(); ++it) {
      DvmOp& op = **it;
      if (!op.started || op.rn->node_id != f.fwd_nid || dbid(op) != (int)f.txn_id) continue;
      if (!op.flits) op.first_flit = env.now;
      op.last_flit = env.now;
      op.flits++;
      return;
    }
    stray_flits++;
  }

  // Hold a target: it receives as before and the test sends its answers
  void hold(Requester& r) {
    act("", [this, &r](Env&) {
      r.dvm.silent = true;
      held[&r];
      echo[&r] = false;
    });
  }

  HeldRx* held_rx(Requester& r, const DvmOp& op) {
    for (auto& rx : held[&r])
      if (rx.requester == op.rn->node_id && rx.part1 == op.part1) return &rx;
    return nullptr;
  }

  static void send_answer(Env& e, const Requester& r, uint32_t txn, uint32_t opcode = RSP_SNP_RESP,
                          uint32_t resp = RESP_I, uint32_t err = ERR_OK) {
    RspFlit f;
    f.tgt_id = e.cfg.slice_nid;
    f.src_id = r.node_id;
    f.txn_id = txn;
    f.opcode = opcode;
    f.resp = resp;
    f.resp_err = err;
    e.send(CH_RSP, f.pack());
  }

  static void send_beat(Env& e, const Requester& r, uint32_t txn, uint64_t part2, uint8_t poison = 0) {
    DatFlit d;
    d.tgt_id = e.cfg.slice_nid;
    d.src_id = r.node_id;
    d.txn_id = txn;
    d.opcode = DAT_NON_COPY_BACK_WR_DATA;
    d.poison = poison;
    d.be = 0xff;
    std::memcpy(d.data, &part2, 8);
    e.send(CH_DAT, d.pack());
  }

  // Steps

  OpRef dvm(Requester& r, int type, const std::string& name, uint8_t poison = 0, bool hold_data = false,
            bool comp_ack = false) {
    auto op = std::make_shared<DvmOp>();
    op->name = name;
    op->rn = &r;
    op->type = type;
    op->poison = poison;
    op->hold_data = hold_data;
    op->comp_ack = comp_ack;
    ops.push_back(op);
    act("", [this, op](Env& e) { start_op(e, *op); });
    return op;
  }

  void start_op(Env& e, DvmOp& op) {
    uint64_t p1 = e.rng.next(), p2 = e.rng.next();
    op.part1 = (p1 & DVM_PART_MASK & ~7ull) | (uint64_t)(op.type & 7);
    op.part2 = p2 & DVM_PART_MASK;
    op.id = op.rn->issue_dvm(op.type, p1, p2, op.poison, op.hold_data, op.comp_ack);
    if (op.id < 0) {
      fail("%s could not issue %s", who(*op.rn).c_str(), op.name.c_str());
      return;
    }
    op.started = true;
    op.addr = op.rn->dvm_txn(op.id)->addr;
    note("%s: %s sends %s, txn %02x, part 1 %011llx, part 2 %011llx%s%s", op.name.c_str(), who(*op.rn).c_str(),
         dvm_type_name(op.type), op.id, (unsigned long long)op.part1, (unsigned long long)op.part2,
         op.poison ? ", poisoned" : "", op.comp_ack ? ", exp_comp_ack" : "");
  }

  void wait_done(const OpRef& op, uint64_t limit = 20000) {
    wait_for("Comp of " + op->name, [op](Env&) { return op->done; }, limit);
  }

  void wait_dbid(const OpRef& op, uint64_t limit = 20000) {
    wait_for("DBIDResp of " + op->name, [op](Env&) { return dbid(*op) >= 0; }, limit);
  }

  void wait_held(Requester& r, const OpRef& op, uint64_t limit = 20000) {
    wait_for(who(r) + " receiving " + op->name, [this, &r, op](Env&) { return held_rx(r, *op) != nullptr; }, limit);
  }

  void wait_beat(const OpRef& op) {
    wait_for("data beat of " + op->name, [op](Env&) { return op->beat_at != 0; });
  }

  // A held target answers one operation
  void answer(Requester& r, const OpRef& op, uint32_t opcode = RSP_SNP_RESP, uint32_t resp = RESP_I,
              uint32_t err = ERR_OK) {
    act("", [this, &r, op, opcode, resp, err](Env& e) {
      HeldRx* rx = held_rx(r, *op);
      if (!rx) {
        fail("%s has not received %s, so it cannot answer it", who(r).c_str(), op->name.c_str());
        return;
      }
      rx->answered = true;
      send_answer(e, r, rx->txn, opcode, resp, err);
      note("%s answers %s (txn %02x)", who(r).c_str(), op->name.c_str(), rx->txn);
    });
  }

  // Answer every operation that a held target received and has not answered
  void answer_all(Requester& r) {
    act("", [this, &r](Env& e) {
      for (auto& rx : held[&r])
        if (!rx.answered) {
          rx.answered = true;
          send_answer(e, r, rx.txn);
        }
    });
  }

  void set_echo(Requester& r, bool on) {
    act("", [this, &r, on](Env&) { echo[&r] = on; });
  }

  uint64_t answer_cycle(const Requester& r, uint32_t txn) const {
    auto it = answer_at.find(r.node_id << 8 | txn);
    return it == answer_at.end() ? 0 : it->second;
  }

  // Checks

  static void expect_comp(const DvmOp& op, int err) {
    if (!op.done) {
      fail("%s has not completed", op.name.c_str());
    } else if (op.txn.comp_err != err) {
      fail("%s completed with RespErr %d, expected %d", op.name.c_str(), op.txn.comp_err, err);
    }
  }

  // Every participant except the requester received both parts, and no other node did
  static void expect_broadcast(Env& e, const DvmOp& op) {
    std::vector<uint32_t> want = e.dvm->targets_of(op.rn->node_id);
    std::set<uint32_t> targets(want.begin(), want.end());
    if (op.reached != targets)
      fail("%s reached %zu nodes, expected its %zu targets", op.name.c_str(), op.reached.size(), targets.size());
    if (op.flits != 2 * (int)targets.size())
      fail("%s was sent as %d SnpDVMOp flits, expected %zu", op.name.c_str(), op.flits, 2 * targets.size());
  }

  static void expect_silent(const DvmOp& op) {
    if (op.flits || !op.reached.empty())
      fail("%s was broadcast (%d flits, %zu targets reached)", op.name.c_str(), op.flits, op.reached.size());
  }

  static void expect_not_cast(const DvmOp& op, const char* why) {
    if (op.flits) fail("%s was broadcast %s", op.name.c_str(), why);
  }

  // The DVM record of an operation: expired (cause 1), poisoned (5) or reserved (6)
  static void op_record(Env& e, uint32_t cause, const DvmOp& op, int node) {
    uint32_t mask = INFO_OPCODE | INFO_TXN | INFO_REQUESTER | (node >= 0 ? INFO_NODE : 0);
    uint32_t info = info_field((uint32_t)dbid(op), EHN_DVM_INFO_TXN_MASK, EHN_DVM_INFO_TXN_SHIFT) |
                    info_field(op.rn->node_id, EHN_DVM_INFO_REQUESTER_MASK, EHN_DVM_INFO_REQUESTER_SHIFT) |
                    info_field(node >= 0 ? (uint32_t)node : 0, EHN_DVM_INFO_NODE_MASK, EHN_DVM_INFO_NODE_SHIFT);
    check_dvm_record(e, cause, true, op.part1 << 4, mask, info);
  }

  // The DVM record of a flit: a stray answer (cause 2), a stray beat (3) or a bad answer (4)
  static void flit_record(Env& e, uint32_t cause, uint32_t opcode, uint32_t node, uint32_t txn, uint32_t resp_err,
                          uint32_t resp) {
    uint32_t info = info_field(opcode, EHN_DVM_INFO_OPCODE_MASK, EHN_DVM_INFO_OPCODE_SHIFT) |
                    info_field(node, EHN_DVM_INFO_NODE_MASK, EHN_DVM_INFO_NODE_SHIFT) |
                    info_field(txn, EHN_DVM_INFO_TXN_MASK, EHN_DVM_INFO_TXN_SHIFT) |
                    info_field(resp_err, EHN_DVM_INFO_RESP_ERR_MASK, EHN_DVM_INFO_RESP_ERR_SHIFT) |
                    info_field(resp, EHN_DVM_INFO_RESP_MASK, EHN_DVM_INFO_RESP_SHIFT);
    check_dvm_record(e, cause, true, 0, INFO_OPCODE | INFO_NODE | INFO_TXN | INFO_RESP, info);
  }

  void build(Env& env) override {
    watch_dvm(env);
    prologue(0);
    body(env);
    act("", [this](Env& e) {
      for (auto& op : ops)
        if (op->started && !op->done) fail("%s never completed", op->name.c_str());
      if (stray_flits) fail("%llu SnpDVMOp flits named no test operation", (unsigned long long)stray_flits);
      check_dvm_idle(e, true);
    });
    wait_apb();
    epilogue();
  }

  virtual void body(Env& env) = 0;
};

// Each DVM type from an RN-F and from an RN-D, one at a time and then four in flight before a Sync
struct DvmTypesTest : DvmDirectTest {
  void body(Env& env) override {
    Requester& rnf = *env.rnf[1];
    Requester& rnd = *env.rni[0];
    std::vector<OpRef> all;
    for (Requester* r : {&rnf, &rnd})
      for (int type = DVM_TLBI; type <= DVM_SYNC; type++) {
        OpRef op = dvm(*r, type, std::string(dvm_type_name(type)) + " from " + who(*r));
        wait_done(op);
        all.push_back(op);
      }

    // Four types in flight, then a Sync once each has its DBIDResp
    std::vector<OpRef> burst;
    for (int type = DVM_TLBI; type <= DVM_VICI; type++)
      burst.push_back(dvm(*env.rnf[2], type, std::string("burst ") + dvm_type_name(type)));
    for (auto& op : burst) wait_dbid(op);
    burst.push_back(dvm(*env.rnf[2], DVM_SYNC, "burst Sync"));
    for (auto& op : burst) wait_done(op);
    all.insert(all.end(), burst.begin(), burst.end());

    act("every operation completed OK at every target", [all](Env& e) {
      for (auto& op : all) {
        expect_comp(*op, ERR_OK);
        expect_broadcast(e, *op);
      }
      note("%zu operations checked", all.size());
    });
  }
};

// Illegal DVMOps: from an RN-I without the RN-D role, with DVM disabled, and with exp_comp_ack set
struct DvmIllegalTest : DvmDirectTest {
  static constexpr uint64_t FREE_BUDGET = 500;

  // Poll STATUS until the tracker is idle, for at most FREE_BUDGET cycles
  void wait_tracker_idle(std::shared_ptr<bool> idle) {
    auto status = std::make_shared<uint32_t>(0);
    auto start = std::make_shared<uint64_t>(~0ull);
    then("", [idle, status, start](Env& e) {
      if (*start == ~0ull) {
        *start = e.now;
        *idle = false;
      }
      if (!e.apb.idle()) return false;
      if (*status >> EHN_STATUS_IDLE_SHIFT & EHN_IDLE_TRACKER) {
        *idle = true;
        return true;
      }
      if (e.now - *start > FREE_BUDGET) return true;
      e.apb.push_read(EHN_STATUS, status.get());
      return false;
    });
  }

  void illegal(Env&, const OpRef& op) {
    auto flits = std::make_shared<uint64_t>(0);
    act("", [flits](Env& e) { *flits = e.counters["dvm_snoop_flits"]; });
    wait_done(op);
    wait_quiet();
    act("", [op, flits](Env& e) {
      int id = op->txn.dbid;
      note("%s: DBIDResp with DBID %02x, Comp with RespErr %d", op->name.c_str(), id, op->txn.comp_err);
      if (id < 0 || id >= TRK_ENTRIES) fail("%s got DBID %02x, not a tracker entry", op->name.c_str(), id);
      expect_comp(*op, ERR_NDERR);
      if (!op->txn.data_sent) fail("%s never sent its data beat", op->name.c_str());
      if (e.counters["dvm_snoop_flits"] != *flits) fail("%s was broadcast", op->name.c_str());
      expect_silent(*op);
      check_request_record(e, op->addr, op->rn->node_id, (uint32_t)op->id, REQ_DVM_OP, 3);
      check_dvm_idle(e, true);
    });
    wait_apb();

    // The entry must be freed by the one beat. When it is not, report it at the end and send a second beat, so
    // that the drain of the later cases can complete.
    auto idle = std::make_shared<bool>(false);
    wait_tracker_idle(idle);
    act("", [this, op, idle](Env& e) {
      if (*idle) return;
      defer("the tracker entry of %s (DBID %02x) is live %llu cycles after its one beat and both responses",
            op->name.c_str(), op->txn.dbid, (unsigned long long)FREE_BUDGET);
      DatFlit d;
      d.tgt_id = e.cfg.slice_nid;
      d.src_id = op->rn->node_id;
      d.txn_id = (uint32_t)op->txn.dbid;
      d.opcode = DAT_NON_COPY_BACK_WR_DATA;
      d.data_id = 1;
      d.be = 0xffffffffu;
      e.send(CH_DAT, d.pack());
    });
    auto second = std::make_shared<bool>(false);
    wait_tracker_idle(second);
    act("", [op, idle, second](Env&) {
      if (!*idle) note("a second beat (data_id 1) %s the entry of %s", *second ? "freed" : "did not free",
                       op->name.c_str());
    });
  }

  void body(Env& env) override {
    illegal(env, dvm(*env.rni[1], DVM_TLBI, "TLBI from RN-I 1 without the RN-D role"));
    illegal(env, dvm(*env.rni[1], DVM_SYNC, "Sync from RN-I 1 without the RN-D role"));

    act("DVM disabled", [](Env& e) { program_dvm(e, false, 0xf, 0x1); });
    wait_apb();
    illegal(env, dvm(*env.rnf[0], DVM_TLBI, "TLBI while DVM is disabled"));
    illegal(env, dvm(*env.rni[0], DVM_PICI, "PICI from the RN-D while DVM is disabled"));
    act("DVM enabled again", [](Env& e) { program_dvm(e, true, 0xf, 0x1); });
    wait_apb();

    illegal(env, dvm(*env.rnf[0], DVM_BPI, "BPI with exp_comp_ack", 0, false, true));
    illegal(env, dvm(*env.rni[0], DVM_SYNC, "Sync from the RN-D with exp_comp_ack", 0, false, true));

    // Legal operations are still served
    OpRef a = dvm(*env.rnf[0], DVM_TLBI, "TLBI after the illegal ones");
    OpRef b = dvm(*env.rni[0], DVM_VICI, "VICI from the RN-D after the illegal ones");
    wait_done(a);
    wait_done(b);
    act("", [a, b](Env& e) {
      expect_comp(*a, ERR_OK);
      expect_comp(*b, ERR_OK);
      expect_broadcast(e, *a);
      expect_broadcast(e, *b);
    });
  }
};

// A Sync behind two operations whose answers are held: it is broadcast only after their last answer, and a
// younger TLBI follows it
struct DvmSyncBehindTest : DvmDirectTest {
  void body(Env& env) override {
    Requester& target = *env.rni[0];
    hold(target);
    OpRef a = dvm(*env.rnf[0], DVM_TLBI, "TLBI A");
    OpRef b = dvm(*env.rnf[1], DVM_BPI, "BPI B");
    wait_held(target, b);
    OpRef s = dvm(*env.rnf[2], DVM_SYNC, "Sync S");
    wait_beat(s);
    OpRef y = dvm(*env.rnf[3], DVM_TLBI, "TLBI Y after the Sync");
    wait_beat(y);
    wait_cycles(300);
    act("A and B unanswered for 300 cycles", [s, y](Env&) {
      expect_not_cast(*s, "while two older operations had answers outstanding");
      expect_not_cast(*y, "before the older Sync");
    });
    answer(target, a);
    wait_done(a);
    wait_cycles(200);
    act("A answered, B still held", [s](Env&) { expect_not_cast(*s, "while B had an answer outstanding"); });
    answer(target, b);
    wait_held(target, s);
    answer(target, s);
    wait_held(target, y);
    answer(target, y);
    for (auto& op : {a, b, s, y}) wait_done(op);
    act("", [this, &target, a, b, s, y](Env& e) {
      uint64_t last = std::max(answer_cycle(target, (uint32_t)dbid(*a)), answer_cycle(target, (uint32_t)dbid(*b)));
      note("last older answer sampled in cycle %llu, first Sync flit in cycle %llu, first flit of Y in cycle %llu",
           (unsigned long long)last, (unsigned long long)s->first_flit, (unsigned long long)y->first_flit);
      if (!last || s->first_flit <= last) fail("the Sync was broadcast before the last answer of an older operation");
      if (y->first_flit <= s->last_flit) fail("TLBI Y was broadcast before the older Sync had finished its own");
      for (auto& op : {a, b, s, y}) {
        expect_comp(*op, ERR_OK);
        expect_broadcast(e, *op);
      }
    });
  }
};

// Observe RetryAck and PCrdGrant of the DVM credit type at some requesters
struct CreditLog {
  std::vector<Requester*> retries;
  std::vector<std::pair<Requester*, uint64_t>> grants;

  void watch(Env& env, Requester& r) {
    r.rsp_take = [this, &env, &r](const RspFlit& f) {
      if (f.pcrd_type != PCRD_DVM) return false;
      if (f.opcode == RSP_RETRY_ACK) retries.push_back(&r);
      if (f.opcode == RSP_PCRD_GRANT) {
        grants.push_back({&r, env.now});
        note("PCrdGrant of the DVM type to %s", who(r).c_str());
      }
      return false;
    };
  }
};

// Four slots held full, five DVMOps from four more requesters retried with the DVM type and granted in the
// order of their RetryAcks as the slots free
struct DvmSlotsFullTest : DvmDirectTest {
  CreditLog log;

  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    cfg.num_rnf = 8;
    cfg.num_rni = 1;
    cfg.dvm_rnf_mask = 0xff;
    cfg.dvm_rnd_mask = 0x1;
  }

  void body(Env& env) override {
    Requester& target = *env.rnf[7];
    hold(target);
    std::vector<OpRef> slot_ops;
    for (int k = 0; k < 4; k++) {
      slot_ops.push_back(dvm(*env.rnf[k], k, std::string("slot operation ") + std::to_string(k)));
      wait_dbid(slot_ops.back());
    }
    wait_held(target, slot_ops[3]);

    std::vector<Requester*> retried = {env.rnf[4].get(), env.rnf[5].get(), env.rnf[6].get(), env.rni[0].get(),
                                       env.rnf[4].get()};
    for (Requester* r : retried) log.watch(env, *r);
    std::vector<OpRef> waiting;
    for (size_t k = 0; k < retried.size(); k++) {
      waiting.push_back(dvm(*retried[k], (int)k % 4, "retried operation " + std::to_string(k)));
      size_t count = k + 1;
      wait_for("RetryAck " + std::to_string(count), [this, count](Env&) { return log.retries.size() >= count; });
    }
    wait_cycles(300);
    act("slots full, five requests owed a DVM credit", [this, retried, waiting](Env&) {
      if (log.retries != retried) fail("RetryAcks did not come in the order of the requests");
      if (!log.grants.empty()) fail("a DVM credit was granted while every slot was held");
      for (auto& op : waiting)
        if (dbid(*op) >= 0) fail("%s was accepted while every slot was held", op->name.c_str());
    });

    // Free one slot at a time; each grant goes to the oldest owed requester, which then gets its slot
    std::vector<OpRef> release = slot_ops;
    release.push_back(waiting[0]);
    for (size_t k = 0; k < waiting.size(); k++) {
      OpRef freed = release[k];
      OpRef next = waiting[k];
      if (k == 4) wait_held(target, freed);
      answer(target, freed);
      size_t count = k + 1;
      wait_for("PCrdGrant " + std::to_string(count), [this, count](Env&) { return log.grants.size() >= count; });
      wait_dbid(next);
      act("", [this, k, next, retried](Env&) {
        if (log.grants[k].first != retried[k])
          fail("DVM grant %zu went to %s, but %s was owed the credit first", k, who(*log.grants[k].first).c_str(),
               who(*retried[k]).c_str());
        if (log.grants.size() > k + 1) fail("more than one DVM grant for one freed slot");
        const DvmTxn* t = next->rn->dvm_txn(next->id);
        if (t && (!t->with_credit || t->pcrd_type != (int)PCRD_DVM || t->retries != 1))
          fail("%s was not accepted with the DVM credit after one retry", next->name.c_str());
      });
    }
    for (auto& op : waiting) wait_held(target, op);
    answer_all(target);
    for (auto& op : waiting) wait_done(op);
    act("", [this, slot_ops, waiting](Env& e) {
      for (auto& op : slot_ops) expect_comp(*op, ERR_OK);
      for (auto& op : waiting) {
        expect_comp(*op, ERR_OK);
        expect_broadcast(e, *op);
        if (op->txn.retries != 1) fail("%s was retried %d times", op->name.c_str(), op->txn.retries);
      }
      note("%zu DVM grants, in the order of the RetryAcks", log.grants.size());
    });
  }
};

// The case of the design review's finding on slot order: four live slots answered out of order, and a Sync
// that takes the first slot again while older operations are unanswered
struct DvmOutOfOrderTest : DvmDirectTest {
  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    cfg.num_rnf = 5;
    cfg.num_rni = 1;
    cfg.dvm_rnf_mask = 0x1f;
    cfg.dvm_rnd_mask = 0;
  }

  void body(Env& env) override {
    Requester& target = *env.rnf[4];
    hold(target);
    OpRef p = dvm(*env.rnf[0], DVM_TLBI, "TLBI P");
    wait_dbid(p);
    OpRef q = dvm(*env.rnf[1], DVM_SYNC, "Sync Q");
    wait_dbid(q);
    OpRef r = dvm(*env.rnf[2], DVM_TLBI, "TLBI R");
    wait_dbid(r);
    OpRef s = dvm(*env.rnf[3], DVM_TLBI, "TLBI S");
    wait_dbid(s);
    act("four slots live", [p, q, r, s](Env&) {
      std::set<int> ids = {dbid(*p), dbid(*q), dbid(*r), dbid(*s)};
      note("IDs %02x %02x %02x %02x", dbid(*p), dbid(*q), dbid(*r), dbid(*s));
      if (ids.size() != 4) fail("the four operations do not hold four slots");
    });
    wait_held(target, p);
    wait_cycles(100);
    act("", [q](Env&) { expect_not_cast(*q, "before the older TLBI P was answered"); });

    // P, then R, answered first
    answer(target, p);
    wait_done(p);
    wait_held(target, s);
    answer(target, r);
    wait_for("R answered", [this, &target, r](Env&) { return answer_cycle(target, (uint32_t)dbid(*r)) != 0; });
    wait_cycles(20);

    // The requester of S sends Sync T, which takes the slot P left
    OpRef t = dvm(*env.rnf[3], DVM_SYNC, "Sync T");
    wait_dbid(t);
    act("", [p, t](Env&) {
      note("Sync T has ID %02x, P had %02x", dbid(*t), dbid(*p));
      if ((dbid(*t) & 3) != (dbid(*p) & 3)) fail("Sync T did not take the slot that P freed");
    });
    wait_beat(t);
    wait_cycles(200);
    act("Q and S unanswered", [t](Env&) { expect_not_cast(*t, "while the older Q and S had answers outstanding"); });
    answer(target, s);
    wait_cycles(100);
    act("S answered, Q still held", [t](Env&) { expect_not_cast(*t, "while the older Q had an answer outstanding"); });
    answer(target, q);
    wait_held(target, t);
    answer(target, t);
    for (auto& op : {q, r, s, t}) wait_done(op);
    act("", [this, &target, p, q, r, s, t](Env& e) {
      uint64_t q_at = answer_cycle(target, (uint32_t)dbid(*q));
      uint64_t s_at = answer_cycle(target, (uint32_t)dbid(*s));
      note("answers of Q and S sampled in cycles %llu and %llu, first flit of Sync T in cycle %llu",
           (unsigned long long)q_at, (unsigned long long)s_at, (unsigned long long)t->first_flit);
      if (t->first_flit <= std::max(q_at, s_at)) fail("Sync T was broadcast before the older Q and S had finished");
      for (auto& op : {p, q, r, s, t}) {
        expect_comp(*op, ERR_OK);
        expect_broadcast(e, *op);
      }
    });
  }
};

// The case of the design review's finding on a retried TLBI: the requester's Sync leaves only after the TLBI's
// DBIDResp, and it must be broadcast after the TLBI has finished
struct DvmRetriedBeforeSyncTest : DvmDirectTest {
  CreditLog log;

  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    cfg.num_rnf = 7;
    cfg.num_rni = 1;
    cfg.dvm_rnf_mask = 0x7f;
    cfg.dvm_rnd_mask = 0;
  }

  void body(Env& env) override {
    Requester& target = *env.rnf[6];
    Requester& x = *env.rnf[5];
    hold(target);
    log.watch(env, x);
    std::vector<OpRef> fill;
    for (int k = 0; k < 4; k++) {
      fill.push_back(dvm(*env.rnf[k], DVM_BPI, "BPI in slot " + std::to_string(k)));
      wait_dbid(fill.back());
    }
    wait_held(target, fill[3]);
    OpRef tlbi = dvm(x, DVM_TLBI, "TLBI of RN-F 5");
    wait_for("RetryAck of the TLBI", [this](Env&) { return log.retries.size() == 1; });

    // Two slots free: one is granted to RN-F 5, whose Sync follows the TLBI's DBIDResp
    answer(target, fill[0]);
    answer(target, fill[1]);
    wait_dbid(tlbi);
    OpRef s = dvm(x, DVM_SYNC, "Sync of RN-F 5");
    wait_dbid(s);
    act("", [this, tlbi, s](Env&) {
      const DvmTxn* t = tlbi->rn->dvm_txn(tlbi->id);
      note("TLBI has ID %02x after %d retry, Sync has ID %02x after %d", dbid(*tlbi), t ? t->retries : -1, dbid(*s),
           s->rn->dvm_txn(s->id) ? s->rn->dvm_txn(s->id)->retries : -1);
      if (log.grants.empty()) fail("the TLBI was accepted without a DVM grant");
    });
    wait_held(target, tlbi);
    wait_beat(s);
    wait_cycles(300);
    act("the TLBI and two older BPIs unanswered", [s](Env&) {
      expect_not_cast(*s, "while its own retried TLBI and two older operations were unanswered");
    });
    answer(target, fill[2]);
    answer(target, fill[3]);
    wait_cycles(150);
    act("only the TLBI unanswered", [s](Env&) { expect_not_cast(*s, "while its own retried TLBI was unanswered"); });
    answer(target, tlbi);
    wait_held(target, s);
    answer(target, s);
    wait_done(tlbi);
    wait_done(s);
    act("", [this, &target, tlbi, s, fill](Env& e) {
      uint64_t tlbi_at = answer_cycle(target, (uint32_t)dbid(*tlbi));
      note("the TLBI's last answer sampled in cycle %llu, the Sync's first flit in cycle %llu",
           (unsigned long long)tlbi_at, (unsigned long long)s->first_flit);
      if (tlbi->txn.retries != 1) fail("the TLBI was retried %d times, expected once", tlbi->txn.retries);
      if (s->first_flit <= tlbi_at || s->first_flit <= tlbi->last_flit)
        fail("the Sync was broadcast before its requester's retried TLBI had finished");
      for (auto& op : fill) expect_comp(*op, ERR_OK);
      for (auto& op : {tlbi, s}) {
        expect_comp(*op, ERR_OK);
        expect_broadcast(e, *op);
      }
    });
  }
};

// A participant that never answers: every operation and the Sync expire with Comp NDERR, the first expiry is
// recorded with the silent target and counted with the rest, and once software removes the target from the mask
// service is normal again
struct DvmSilentTargetTest : DvmDirectTest {
  static constexpr uint32_t WDOG = 2;

  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    cfg.num_rni = 1;
    cfg.wdog_limit = WDOG;
  }

  void body(Env& env) override {
    Requester& silent = *env.rni[0];
    act("RN-I 0 never answers", [&silent](Env&) { silent.dvm.silent = true; });
    OpRef first = dvm(*env.rnf[0], DVM_TLBI, "TLBI 0");
    wait_dbid(first);

    // Keep the first expiry alone in its watchdog tick
    wait_cycles(300);
    std::vector<OpRef> rest;
    for (int k = 1; k < 5; k++) rest.push_back(dvm(*env.rnf[k % 4], k % 4, "operation " + std::to_string(k)));
    wait_dbid(rest[1]);
    rest.push_back(dvm(*env.rnf[2], DVM_SYNC, "Sync"));
    std::vector<OpRef> all = rest;
    all.insert(all.begin(), first);
    for (auto& op : all) wait_done(op, 10000);
    act("every operation expired", [all](Env& e) {
      for (auto& op : all) {
        expect_comp(*op, ERR_NDERR);
        note("%s: ID %02x, %d flits, Comp %llu cycles after issue", op->name.c_str(), op->txn.dbid, op->flits,
             (unsigned long long)(op->txn.comp_at - op->txn.first_issue));
      }
      if (!e.irq()) fail("no interrupt after the DVM expiries");
    });
    act("DVM record: the first expiry, five more counted", [this, first, &silent](Env& e) {
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_DVM), EHN_ERR_STATUS_OVF_MASK << EHN_ERR_STATUS_OVF_SHIFT,
                       5u << EHN_ERR_STATUS_OVF_SHIFT);
      op_record(e, EHN_DVM_CAUSE_EXPIRED, *first, (int)silent.node_id);
    });
    wait_apb();
    act("", [](Env& e) {
      if (e.irq()) fail("the interrupt stays up after the DVM record was cleared");
    });

    // Drain, and remove the silent target from the participants
    drain_within("drain", 2000);
    act("RN-I 0 is no longer a participant", [](Env& e) { program_dvm(e, true, 0xf, 0); });
    wait_apb();
    std::vector<OpRef> after;
    for (int k = 0; k < 4; k++) after.push_back(dvm(*env.rnf[k], k, "operation after the mask change " + std::to_string(k)));
    for (auto& op : after) wait_dbid(op);
    after.push_back(dvm(*env.rnf[1], DVM_SYNC, "Sync after the mask change"));
    for (auto& op : after) wait_done(op, 2000);
    act("normal service", [after](Env& e) {
      for (auto& op : after) {
        expect_comp(*op, ERR_OK);
        expect_broadcast(e, *op);
        uint64_t took = op->txn.comp_at - op->txn.first_issue;
        if (took > 200) fail("%s took %llu cycles", op->name.c_str(), (unsigned long long)took);
      }
    });
  }
};

// The case of the design review's finding on a reused slot ID: a late answer to an expired TLBI arrives after
// its slot was taken again by a Sync, and must be logged as a stray and not counted for the Sync
struct DvmLateAnswerTest : DvmDirectTest {
  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    cfg.num_rni = 1;
    cfg.wdog_limit = 3;
  }

  void body(Env& env) override {
    Requester& slow = *env.rni[0];
    hold(slow);
    act("", [](Env& e) { e.dvm->expect_strays = true; });
    OpRef tlbi = dvm(*env.rnf[0], DVM_TLBI, "TLBI 1");
    wait_held(slow, tlbi);
    wait_done(tlbi, 5000);
    act("TLBI 1 expired", [tlbi, &slow](Env& e) {
      expect_comp(*tlbi, ERR_NDERR);
      expect_broadcast(e, *tlbi);
      op_record(e, EHN_DVM_CAUSE_EXPIRED, *tlbi, (int)slow.node_id);
    });
    wait_apb();

    // Three more operations take the other slots, then Sync 2 takes the slot of TLBI 1
    set_echo(slow, true);
    for (int k = 1; k < 4; k++) {
      OpRef op = dvm(*env.rnf[k], DVM_BPI, "filler " + std::to_string(k));
      wait_done(op);
      act("", [op](Env&) { expect_comp(*op, ERR_OK); });
    }
    set_echo(slow, false);
    OpRef sync = dvm(*env.rnf[1], DVM_SYNC, "Sync 2");
    wait_held(slow, sync);
    act("the late answer to TLBI 1", [this, tlbi, sync, &slow](Env& e) {
      note("TLBI 1 had ID %02x, Sync 2 has %02x", dbid(*tlbi), dbid(*sync));
      if ((dbid(*tlbi) & 3) != (dbid(*sync) & 3) || dbid(*tlbi) == dbid(*sync))
        fail("Sync 2 did not take the slot of TLBI 1 with the other generation");
      send_answer(e, slow, (uint32_t)dbid(*tlbi));
    });
    wait_for("the late answer sampled",
             [this, tlbi, &slow](Env&) { return answer_cycle(slow, (uint32_t)tlbi->txn.dbid) != 0; });
    wait_cycles(150);
    act("the late answer is a stray", [tlbi, sync, &slow](Env& e) {
      if (sync->done) fail("Sync 2 completed on the late answer to TLBI 1, before its own answer");
      flit_record(e, EHN_DVM_CAUSE_STRAY_ANSWER, RSP_SNP_RESP, slow.node_id, (uint32_t)tlbi->txn.dbid, ERR_OK, RESP_I);
    });
    wait_apb();
    answer(slow, sync);
    wait_done(sync);
    act("", [this, sync, &slow](Env& e) {
      expect_comp(*sync, ERR_OK);
      expect_broadcast(e, *sync);
      uint64_t own = answer_cycle(slow, (uint32_t)dbid(*sync));
      if (own == 0 || sync->txn.comp_at <= own) fail("Sync 2 completed before its own answer from RN-I 0");
    });
  }
};

// Slot IDs repeat after two more uses of a slot, so filler operations take the other seven IDs in turn
struct DvmAliasTest : DvmDirectTest {
  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    cfg.num_rni = 1;
    cfg.wdog_limit = 3;
  }

  void fillers(Env& env, const std::string& what) {
    for (int k = 0; k < 7; k++) {
      OpRef op = dvm(*env.rnf[1 + k % 3], k % 4, what + " filler " + std::to_string(k));
      wait_done(op);
      act("", [op](Env&) { expect_comp(*op, ERR_OK); });
    }
  }

  static void same_id(const OpRef& old_op, const OpRef& new_op) {
    int was = old_op->txn.dbid;
    int now = dbid(*new_op);
    note("%s had ID %02x, %s has %02x", old_op->name.c_str(), was, new_op->name.c_str(), now);
    if (was != now) fail("%s did not take the slot and generation of %s", new_op->name.c_str(), old_op->name.c_str());
  }
};

// The model's counterexample for the data beat: a beat held past its slot's expiry arrives just before the beat of
// the requester's next DVMOp in the same slot and generation
struct DvmAliasBeatTest : DvmAliasTest {
  void body(Env& env) override {
    Requester& a = *env.rnf[0];
    act("", [](Env& e) { e.dvm->expect_strays = true; });
    OpRef old_op = dvm(a, DVM_TLBI, "TLBI with a held beat", 0, true);
    wait_done(old_op, 5000);
    act("expired before its broadcast", [old_op, &a](Env& e) {
      expect_comp(*old_op, ERR_NDERR);
      expect_silent(*old_op);
      op_record(e, EHN_DVM_CAUSE_EXPIRED, *old_op, (int)a.node_id);
    });
    wait_apb();
    fillers(env, "beat");
    OpRef new_op = dvm(a, DVM_BPI, "BPI in the same slot", 0, true);
    wait_dbid(new_op);
    act("the old beat, then the new one", [old_op, new_op, &a](Env& e) {
      same_id(old_op, new_op);
      send_beat(e, a, (uint32_t)old_op->txn.dbid, old_op->part2);
      a.send_dvm_data(new_op->id);
    });
    wait_done(new_op);
    wait_cycles(50);
    act("the old beat is a stray", [new_op, &a](Env& e) {
      expect_comp(*new_op, ERR_OK);
      expect_broadcast(e, *new_op);
      flit_record(e, EHN_DVM_CAUSE_STRAY_DATA, DAT_NON_COPY_BACK_WR_DATA, a.node_id, (uint32_t)new_op->txn.dbid, 0, 0);
    });
    wait_apb();
  }
};

// The model's counterexample for an answer: an answer held past its slot's expiry arrives after the target has
// received both parts of the operation that uses the same slot and generation. The late answer and the new one
// are the same flit, so the slot must count exactly one of the two.
struct DvmAliasAnswerTest : DvmAliasTest {
  void round(Env& env, Requester& target, const std::string& what) {
    OpRef old_op = dvm(*env.rnf[0], DVM_TLBI, what + " TLBI with a held answer");
    wait_held(target, old_op);
    wait_done(old_op, 5000);
    act("expired after its broadcast", [old_op, &target](Env& e) {
      expect_comp(*old_op, ERR_NDERR);
      expect_broadcast(e, *old_op);
      op_record(e, EHN_DVM_CAUSE_EXPIRED, *old_op, (int)target.node_id);
    });
    wait_apb();
    set_echo(target, true);
    fillers(env, what);
    set_echo(target, false);
    OpRef new_op = dvm(*env.rnf[1], DVM_VICI, what + " VICI in the same slot");
    wait_held(target, new_op);
    auto first_at = std::make_shared<uint64_t>(0);
    act("the late answer", [this, old_op, new_op, &target](Env& e) {
      same_id(old_op, new_op);
      HeldRx* rx = held_rx(target, *new_op);
      if (rx) rx->answered = true;
      send_answer(e, target, (uint32_t)old_op->txn.dbid);
    });
    wait_for("the first answer sampled", [this, new_op, &target, first_at](Env&) {
      *first_at = answer_cycle(target, (uint32_t)dbid(*new_op));
      return *first_at != 0;
    });
    wait_cycles(150);
    act("one answer in, and it is a stray", [new_op, &target](Env& e) {
      if (new_op->done) fail("%s completed after one of the two answers from its target", new_op->name.c_str());
      flit_record(e, EHN_DVM_CAUSE_STRAY_ANSWER, RSP_SNP_RESP, target.node_id, (uint32_t)dbid(*new_op), ERR_OK,
                  RESP_I);
    });
    wait_apb();
    act("the second answer", [this, new_op, &target](Env& e) {
      answer_at.erase(target.node_id << 8 | (uint32_t)dbid(*new_op));
      send_answer(e, target, (uint32_t)dbid(*new_op));
    });
    wait_done(new_op);
    act("", [this, new_op, &target](Env& e) {
      expect_comp(*new_op, ERR_OK);
      expect_broadcast(e, *new_op);
      uint64_t second = answer_cycle(target, (uint32_t)new_op->txn.dbid);
      if (!second || new_op->txn.comp_at <= second)
        fail("%s completed before the second answer from its target", new_op->name.c_str());
    });
  }

  void body(Env& env) override {
    Requester& target = *env.rni[0];
    hold(target);
    act("", [](Env& e) { e.dvm->expect_strays = true; });
    round(env, target, "slot 0:");
    round(env, target, "slot 1:");
  }
};

// Poisoned payload, reserved types, answers that are not SnpResp I OK, and stray answers and beats
struct DvmErrorsTest : DvmDirectTest {
  void answer_case(Env& env, const std::string& what, uint32_t opcode, uint32_t resp, uint32_t err) {
    Requester& bad = *env.rnf[3];
    act("", [&bad, opcode, resp, err](Env&) {
      bad.dvm_override.armed = true;
      bad.dvm_override.match = -1;
      bad.dvm_override.opcode = opcode;
      bad.dvm_override.resp = resp;
      bad.dvm_override.resp_err = err;
    });
    OpRef op = dvm(*env.rnf[0], DVM_TLBI, what);
    wait_done(op);
    act("", [op, &bad, opcode, resp, err](Env& e) {
      expect_comp(*op, ERR_NDERR);
      expect_broadcast(e, *op);
      flit_record(e, EHN_DVM_CAUSE_BAD_ANSWER, opcode, bad.node_id, (uint32_t)op->txn.dbid, err, resp);
    });
    wait_apb();
  }

  void body(Env& env) override {
    act("", [](Env& e) { e.dvm->expect_strays = true; });

    // Payloads that are not broadcast
    OpRef poisoned = dvm(*env.rnf[0], DVM_TLBI, "poisoned TLBI", 1);
    wait_done(poisoned);
    act("", [poisoned](Env& e) {
      expect_comp(*poisoned, ERR_DERR);
      expect_silent(*poisoned);
      op_record(e, EHN_DVM_CAUSE_POISON, *poisoned, -1);
    });
    wait_apb();
    OpRef other_granule = dvm(*env.rnf[0], DVM_BPI, "BPI with granules 1 to 3 poisoned", 0xe);
    wait_done(other_granule);
    act("", [other_granule](Env& e) {
      expect_comp(*other_granule, ERR_OK);
      expect_broadcast(e, *other_granule);
    });
    for (int type = 5; type <= 7; type++) {
      Requester& r = type == 6 ? *env.rni[0] : *env.rnf[1];
      OpRef op = dvm(r, type, std::string(dvm_type_name(type)) + " type from " + who(r), type == 7 ? 1 : 0);
      wait_done(op);
      act("", [op](Env& e) {
        expect_comp(*op, ERR_NDERR);
        expect_silent(*op);
        op_record(e, EHN_DVM_CAUSE_RESERVED_TYPE, *op, -1);
      });
      wait_apb();
    }

    // Answers that are counted but carry an error
    answer_case(env, "TLBI answered SnpResp SC", RSP_SNP_RESP, RESP_SC, ERR_OK);
    answer_case(env, "TLBI answered SnpResp I with NDERR", RSP_SNP_RESP, RESP_I, ERR_NDERR);
    answer_case(env, "TLBI answered SnpResp I with DERR", RSP_SNP_RESP, RESP_I, ERR_DERR);
    answer_case(env, "TLBI answered SnpRespFwded I", RSP_SNP_RESP_FWDED, RESP_I, ERR_OK);

    // A stray answer from the operation's own requester, which is not a target
    Requester& target = *env.rni[0];
    hold(target);
    OpRef op = dvm(*env.rnf[2], DVM_PICI, "PICI answered by its own requester");
    wait_held(target, op);
    act("", [op](Env& e) { send_answer(e, *op->rn, (uint32_t)dbid(*op)); });
    wait_cycles(100);
    act("", [op](Env& e) {
      if (op->done) fail("%s completed on an answer from its own requester", op->name.c_str());
      flit_record(e, EHN_DVM_CAUSE_STRAY_ANSWER, RSP_SNP_RESP, op->rn->node_id, (uint32_t)dbid(*op), ERR_OK, RESP_I);
    });
    wait_apb();
    answer(target, op);
    wait_done(op);
    act("", [op](Env& e) {
      expect_comp(*op, ERR_OK);
      expect_broadcast(e, *op);
    });

    // An answer and a beat to a free slot
    act("stray answer to a free slot", [op](Env& e) { send_answer(e, *e.rnf[1], (uint32_t)op->txn.dbid); });
    wait_cycles(100);
    act("", [op](Env& e) {
      flit_record(e, EHN_DVM_CAUSE_STRAY_ANSWER, RSP_SNP_RESP, e.rnf[1]->node_id, (uint32_t)op->txn.dbid, ERR_OK,
                  RESP_I);
    });
    wait_apb();
    act("stray beat to a free slot", [op](Env& e) { send_beat(e, *e.rnf[2], (uint32_t)op->txn.dbid, 0x123456789ull); });
    wait_cycles(100);
    act("", [op](Env& e) {
      flit_record(e, EHN_DVM_CAUSE_STRAY_DATA, DAT_NON_COPY_BACK_WR_DATA, e.rnf[2]->node_id, (uint32_t)op->txn.dbid,
                  0, 0);
    });
    wait_apb();

    // A second beat for a slot that already has its beat
    OpRef twice = dvm(*env.rnf[1], DVM_TLBI, "TLBI whose beat is sent twice", 0, true);
    wait_dbid(twice);
    act("", [twice](Env&) { twice->rn->send_dvm_data(twice->id); });
    wait_held(target, twice);
    act("", [twice](Env& e) { send_beat(e, *twice->rn, (uint32_t)dbid(*twice), 0x1ull); });
    wait_cycles(100);
    act("", [twice](Env& e) {
      flit_record(e, EHN_DVM_CAUSE_STRAY_DATA, DAT_NON_COPY_BACK_WR_DATA, twice->rn->node_id,
                  (uint32_t)dbid(*twice), 0, 0);
    });
    wait_apb();
    answer(target, twice);
    wait_done(twice);
    act("", [twice](Env& e) {
      expect_comp(*twice, ERR_OK);
      expect_broadcast(e, *twice);
    });
  }
};

// Mode writes refused outside the drained state, a drain that waits for a live slot, and new masks that take
// effect after it
struct DvmModeChangeTest : DvmDirectTest {
  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    cfg.num_rnf = 6;
    cfg.num_rni = 2;
    cfg.dvm_rnf_mask = 0x0f;
    cfg.dvm_rnd_mask = 0x1;
  }

  void body(Env& env) override {
    OpRef first = dvm(*env.rnf[0], DVM_TLBI, "TLBI under the first masks");
    wait_done(first);
    act("mode writes outside the drain", [](Env& e) { refused_dvm_write(e); });
    wait_apb();

    // Drain while a slot is live
    Requester& target = *env.rnf[2];
    hold(target);
    OpRef live = dvm(*env.rnf[1], DVM_BPI, "BPI held live");
    wait_held(target, live);
    act("drain requested with a slot live", [](Env& e) { e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ); });
    wait_apb();
    for (int k = 0; k < 3; k++) {
      wait_cycles(100);
      act("", [](Env& e) {
        e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED, 0);
        check_dvm_idle(e, false);
      });
      wait_apb();
    }
    act("mode writes while the drain waits", [](Env& e) { refused_dvm_write(e); });
    wait_apb();
    answer(target, live);
    wait_done(live);
    set_echo(target, true);
    act("", [](Env& e) {
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      check_dvm_idle(e, true);
    });
    wait_apb();

    // New masks: RN-F 2 to 5 and RN-I 1 take part, RN-F 0, RN-F 1 and RN-I 0 no longer
    act("new masks", [](Env& e) { program_dvm(e, true, 0x3c, 0x2); });
    wait_apb();
    std::vector<OpRef> after = {dvm(*env.rnf[0], DVM_TLBI, "TLBI from RN-F 0, no longer a participant"),
                                dvm(*env.rnf[4], DVM_PICI, "PICI from RN-F 4, a new participant"),
                                dvm(*env.rni[1], DVM_BPI, "BPI from RN-I 1, the new RN-D")};
    for (auto& op : after) wait_dbid(op);
    after.push_back(dvm(*env.rni[1], DVM_SYNC, "Sync from RN-I 1"));
    for (auto& op : after) wait_done(op);
    act("", [after](Env& e) {
      for (auto& op : after) {
        expect_comp(*op, ERR_OK);
        expect_broadcast(e, *op);
      }
    });
    OpRef old_rnd = dvm(*env.rni[0], DVM_TLBI, "TLBI from RN-I 0, no longer an RN-D");
    wait_done(old_rnd);
    wait_quiet();
    act("", [old_rnd](Env& e) {
      expect_comp(*old_rnd, ERR_NDERR);
      expect_silent(*old_rnd);
      if (old_rnd->txn.dbid >= TRK_ENTRIES) fail("%s got DBID %02x", old_rnd->name.c_str(), old_rnd->txn.dbid);
      check_request_record(e, old_rnd->addr, old_rnd->rn->node_id, (uint32_t)old_rnd->id, REQ_DVM_OP, 3);
    });
    wait_apb();
  }
};

// Reset in the middle of a broadcast to 34 targets, then a DVMOp that link RX samples in the first cycle a
// request can arrive after the initialization walk
struct DvmResetTest : DvmDirectTest {
  uint64_t flits_before = 0;
  uint64_t reset_end = 0;

  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    cfg.num_rnf = 32;
    cfg.num_rni = 4;
    cfg.dvm_rnf_mask = 0xffffffffu;
    cfg.dvm_rnd_mask = 0x7;
  }

  void body(Env& env) override {
    Requester& target = *env.rnf[31];
    hold(target);
    std::vector<OpRef> before = {dvm(*env.rnf[0], DVM_TLBI, "TLBI before reset"),
                                 dvm(*env.rni[0], DVM_BPI, "BPI before reset"),
                                 dvm(*env.rnf[1], DVM_PICI, "PICI before reset")};
    wait_held(target, before[0]);
    wait_for("the broadcast of the BPI under way", [before](Env&) { return before[1]->flits >= 20; });
    act("reset in mid-broadcast", [this, before](Env& e) {
      for (auto& op : before) note("%s: %d flits sent", op->name.c_str(), op->flits);
      if (before[1]->flits >= 2 * 34) fail("the BPI had finished its broadcast before the reset");
      flits_before = e.counters["dvm_snoop_flits"];
      e.request_reset(12);
    });
    then("", [](Env& e) { return e.in_reset(); });
    then("", [](Env& e) { return !e.in_reset(); });

    // The operations from before the reset are gone with the models
    act("reset ended; registers and a DVMOp queued at once", [this, &env, before](Env& e) {
      reset_end = e.now;
      for (auto& op : before) op->started = false;
      held[env.rnf[31].get()].clear();
      pending.clear();
      e.start_config();
    });
    OpRef op = dvm(*env.rnf[3], DVM_VICI, "VICI in the first cycle after the walk");
    wait_for("register programming", [](Env& e) { return e.config_done(); }, 400000);
    wait_held(target, op);
    answer(target, op);
    wait_done(op);
    act("", [this, op](Env& e) {
      uint64_t sampled = e.req_sample_cycle(op->rn->node_id, (uint32_t)op->id);
      uint64_t credit = e.first_credit_cycle(CH_REQ);
      note("first REQ credit %llu cycles after reset, DVMOp sampled %llu cycles after it, ID %02x",
           (unsigned long long)(credit - reset_end), (unsigned long long)(sampled - credit),
           op->txn.dbid);
      if (sampled != credit + 1) fail("the DVMOp was not sampled in the cycle after the first REQ credit");
      if (credit - reset_end < (uint64_t)e.cfg.sf_sets) fail("REQ credit before the initialization walk ended");
      expect_comp(*op, ERR_OK);
      expect_broadcast(e, *op);
      if (op->txn.dbid != (int)DVM_ID_BASE) fail("the first DVMOp after reset got ID %02x, expected %02x", op->txn.dbid,
                                                 DVM_ID_BASE);
      check_dvm_idle(e, true);
    });
    wait_apb();

    // Normal service from every slot
    set_echo(target, true);
    std::vector<OpRef> after;
    for (int k = 0; k < 4; k++) after.push_back(dvm(*env.rnf[4 + k], k, "operation after reset " + std::to_string(k)));
    for (auto& o : after) wait_dbid(o);
    after.push_back(dvm(*env.rni[2], DVM_SYNC, "Sync after reset"));
    for (auto& o : after) wait_done(o);
    act("", [after](Env& e) {
      for (auto& o : after) {
        expect_comp(*o, ERR_OK);
        expect_broadcast(e, *o);
      }
    });
  }
};

// Latency from the data beat sampled by link RX (cycle 0) to the first SnpDVMOp flit, on an idle slice
struct DvmLatencyTest : DvmDirectTest {
  static constexpr uint64_t TARGET = 6;

  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    idle_link(cfg);
  }

  void body(Env& env) override {
    std::vector<OpRef> all;
    for (Requester* r : {env.rnf[0].get(), env.rni[0].get(), env.rnf[3].get()})
      for (int type = DVM_TLBI; type <= DVM_SYNC; type++) {
        OpRef op = dvm(*r, type, std::string(dvm_type_name(type)) + " from " + who(*r));
        wait_done(op);
        wait_quiet();
        all.push_back(op);
      }
    act("", [all](Env& e) {
      uint64_t worst = 0, best = ~0ull;
      for (auto& op : all) {
        expect_comp(*op, ERR_OK);
        expect_broadcast(e, *op);
        if (!op->beat_at || !op->first_flit) {
          fail("%s: no beat or no flit seen", op->name.c_str());
          return;
        }
        uint64_t lat = op->first_flit - op->beat_at;
        worst = std::max(worst, lat);
        best = std::min(best, lat);
      }
      note("figure: DVM idle latency, data beat sampled to first SnpDVMOp flit: %llu to %llu cycles over %zu "
           "operations (target at most %llu)",
           (unsigned long long)best, (unsigned long long)worst, all.size(), (unsigned long long)TARGET);
      if (worst > TARGET)
        fail("DVM idle latency %llu cycles, over the target of %llu", (unsigned long long)worst,
             (unsigned long long)TARGET);
    });
  }
};

// A broadcast to 47 targets on an idle channel
struct DvmBroadcast47Test : DvmDirectTest {
  static constexpr uint64_t LATENCY = 6;
  static constexpr uint64_t FLITS = 94;

  void configure(Config& cfg) override {
    DvmDirectTest::configure(cfg);
    idle_link(cfg);
    cfg.num_rnf = NUM_RNF;
    cfg.num_rni = NUM_RNI;
    cfg.dvm_rnf_mask = 0xffffffffu;
    cfg.dvm_rnd_mask = 0xffff;
  }

  void body(Env& env) override {
    std::vector<OpRef> all;
    for (Requester* r : {env.rnf[5].get(), env.rni[9].get()}) {
      OpRef op = dvm(*r, DVM_TLBI, "TLBI from " + who(*r));
      wait_done(op);
      wait_quiet();
      all.push_back(op);
    }
    act("", [all](Env& e) {
      for (auto& op : all) {
        expect_comp(*op, ERR_OK);
        expect_broadcast(e, *op);
        if (op->reached.size() != 47) fail("%s reached %zu targets", op->name.c_str(), op->reached.size());
        uint64_t span = op->last_flit - op->first_flit + 1;
        uint64_t total = op->last_flit + 1 - op->beat_at;
        note("figure: broadcast of %s to %zu targets: %d flits in %llu cycles, %llu cycles from the data beat "
             "(targets %llu and %llu)",
             op->name.c_str(), op->reached.size(), op->flits, (unsigned long long)span, (unsigned long long)total,
             (unsigned long long)FLITS, (unsigned long long)(FLITS + LATENCY));
        if (span > FLITS) fail("%s took %llu cycles for %llu flits", op->name.c_str(), (unsigned long long)span,
                               (unsigned long long)FLITS);
        if (total > FLITS + LATENCY)
          fail("%s ended %llu cycles after its data beat, over %llu", op->name.c_str(), (unsigned long long)total,
               (unsigned long long)(FLITS + LATENCY));
      }
    });
  }
};

// DCT snoop latency while a DVM broadcast to 47 targets holds the snoop channel
struct DvmDctLatencyTest : DirectTest {
  static constexpr uint64_t TARGET = 10;
  uint64_t worst = 0;
  std::vector<uint64_t> dvm_flits;  // cycles of SnpDVMOp flits

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    idle_link(cfg);
    cfg.num_rnf = NUM_RNF;
    cfg.num_rni = NUM_RNI;
    cfg.dvm_en = true;
    cfg.dvm_rnf_mask = 0xffffffffu;
    cfg.dvm_rnd_mask = 0xffff;
  }

  void measure(Env& env, int op, uint64_t line) {
    auto txn = std::make_shared<int>(-1);
    auto from = std::make_shared<size_t>(0);
    take_dirty(0, line);
    wait_quiet();
    act("", [this, &env, from](Env&) {
      snoops.clear();
      *from = dvm_flits.size();
      env.rni[7]->issue_dvm(DVM_TLBI, env.rng.next(), env.rng.next());
    });
    wait_for("the broadcast under way", [this, from](Env&) { return dvm_flits.size() >= *from + 20; });
    act("", [txn, op, line](Env& e) { *txn = e.rnf[1]->issue(op, line, true, 0); });
    wait_quiet();
    act("", [this, op, line, txn, from](Env& e) {
      uint64_t sampled = e.req_sample_cycle(e.rnf[1]->node_id, (uint32_t)*txn);
      const SnoopSeen* s = first_snoop(0, line);
      if (!s || !sampled) {
        fail("no snoop to the owner for %s of line %llx", req_op_name(op), (unsigned long long)line);
        return;
      }
      uint64_t lat = s->cycle - sampled;
      size_t n = dvm_flits.size() - *from;
      uint64_t first = dvm_flits[*from], last = dvm_flits.back();
      note("%s of a UD line: %s %llu cycles after the REQ flit was sampled, within a broadcast of %zu flits in "
           "cycles %lld to %lld",
           req_op_name(op), snp_op_name(s->op), (unsigned long long)lat, n, (long long)(first - sampled),
           (long long)(last - sampled));
      if (!is_fwd_snoop(s->op)) fail("%s of a sole UD line sent %s", req_op_name(op), snp_op_name(s->op));
      if (n != 94) fail("the broadcast sent %zu flits, expected 94", n);
      if (!(first < s->cycle && s->cycle < last)) fail("the snoop did not leave during the DVM broadcast");
      worst = std::max(worst, lat);
    });
    flush_line(line);
  }

  // A ReadUnique of a line that three caches share sends three snoops during the broadcast. The DVM flits take
  // turns with them, so each waits at most one flit.
  void multicast(Env& env, uint64_t line) {
    for (int k = 2; k < 5; k++) request(k, REQ_READ_SHARED, line);
    auto txn = std::make_shared<int>(-1);
    auto from = std::make_shared<size_t>(0);
    act("", [this, &env, from](Env&) {
      snoops.clear();
      *from = dvm_flits.size();
      env.rni[7]->issue_dvm(DVM_BPI, env.rng.next(), env.rng.next());
    });
    wait_for("the broadcast under way", [this, from](Env&) { return dvm_flits.size() >= *from + 20; });
    act("", [txn, line](Env& e) { *txn = e.rnf[1]->issue(REQ_READ_UNIQUE, line, true, 0); });
    wait_quiet();
    act("", [this, line, txn](Env& e) {
      uint64_t sampled = e.req_sample_cycle(e.rnf[1]->node_id, (uint32_t)*txn);
      std::vector<uint64_t> at;
      for (auto& s : snoops)
        if (s.line == line && s.cycle >= sampled) at.push_back(s.cycle);
      std::sort(at.begin(), at.end());
      std::string seen;
      for (uint64_t c : at) seen += " " + std::to_string(c - sampled);
      note("ReadUnique of a line in three caches: snoops in cycles%s after the REQ flit was sampled", seen.c_str());
      if (at.size() < 2) {
        fail("the ReadUnique sent %zu snoops, so none waited behind a DVM flit", at.size());
        return;
      }
      if (at[0] - sampled > TARGET) fail("the first snoop left %llu cycles after the request", (unsigned long long)(at[0] - sampled));
      for (size_t k = 1; k < at.size(); k++)
        if (at[k] - at[k - 1] > 2) fail("a snoop waited %llu cycles behind the DVM broadcast", (unsigned long long)(at[k] - at[k - 1] - 1));
    });
    flush_line(line);
  }

  void build(Env& env) override {
    watch(env);
    env.dvm->on_snoop = [this, &env](const SnpFlit&) { dvm_flits.push_back(env.now); };
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DCT_EN, 0);
    measure(env, REQ_READ_SHARED, x);
    measure(env, REQ_READ_CLEAN, y);
    measure(env, REQ_READ_UNIQUE, spare_line(env.cfg, 3));
    measure(env, REQ_READ_NOT_SHARED_DIRTY, spare_line(env.cfg, 4));
    multicast(env, spare_line(env.cfg, 5));
    act("", [this](Env&) {
      note("figure: DCT snoop latency during a DVM broadcast: up to %llu cycles (target at most %llu)",
           (unsigned long long)worst, (unsigned long long)TARGET);
      if (worst > TARGET)
        fail("DCT snoop latency %llu cycles during a DVM broadcast, over the target of %llu", (unsigned long long)worst,
             (unsigned long long)TARGET);
    });
    finish();
  }
};

TestRegistration reg_dvm_types("dvm-types", maker<DvmTypesTest>());
TestRegistration reg_dvm_illegal("dvm-illegal", maker<DvmIllegalTest>());
TestRegistration reg_dvm_sync_behind("dvm-sync-behind", maker<DvmSyncBehindTest>());
TestRegistration reg_dvm_slots_full("dvm-slots-full", maker<DvmSlotsFullTest>());
TestRegistration reg_dvm_out_of_order("dvm-out-of-order", maker<DvmOutOfOrderTest>());
TestRegistration reg_dvm_retried_before_sync("dvm-retried-before-sync", maker<DvmRetriedBeforeSyncTest>());
TestRegistration reg_dvm_silent_target("dvm-silent-target", maker<DvmSilentTargetTest>());
TestRegistration reg_dvm_late_answer("dvm-late-answer", maker<DvmLateAnswerTest>());
TestRegistration reg_dvm_alias_beat("dvm-alias-beat", maker<DvmAliasBeatTest>());
TestRegistration reg_dvm_alias_answer("dvm-alias-answer", maker<DvmAliasAnswerTest>());
TestRegistration reg_dvm_errors("dvm-errors", maker<DvmErrorsTest>());
TestRegistration reg_dvm_mode_change("dvm-mode-change", maker<DvmModeChangeTest>());
TestRegistration reg_dvm_reset("dvm-reset", maker<DvmResetTest>());
TestRegistration reg_dvm_latency("dvm-latency", maker<DvmLatencyTest>());
TestRegistration reg_dvm_broadcast_47("dvm-broadcast-47", maker<DvmBroadcast47Test>());
TestRegistration reg_dvm_dct_latency("dvm-dct-latency", maker<DvmDctLatencyTest>());

}  // namespace

}  // namespace ehn
