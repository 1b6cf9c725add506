// Atomic requests in the error flow

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// Slice hash of the package: the line address folded to 4 bits by XOR
uint32_t slice_hash(uint64_t addr) {
  uint32_t h = 0;
  for (int i = 6; i < ADDR_W; i += 4) h ^= (uint32_t)(addr >> i) & 0xf;
  return h;
}

// Unmapped, misrouted, illegal (excl = 1) and foreign-source atomics of every type, each with its one operand
// beat, then a burst that needs every tracker entry
struct AtomicErrorFlowTest : StepTest {
  enum Kind { UNMAPPED, MISROUTED, ILLEGAL, FOREIGN };
  struct Case {
    Kind kind;
    int op;
    int size;
    int offset;
    bool ack;
  };
  std::vector<Case> cases;
  std::vector<uint64_t> misrouted;
  const uint32_t foreign_nid = 90;
  const uint64_t bound = 3000;

  // Messages of the case in flight
  struct Seen {
    uint64_t cycle;
    bool dat;
    int opcode;
    int err;
    int resp;
    int data_id;
  };
  std::vector<Seen> seen;
  uint32_t cur_node = 0;
  int cur_txn = -1;
  std::vector<std::pair<uint64_t, int>> beats;  // cycle and data_id of each operand beat
  uint64_t cur_addr = 0;
  uint32_t status = 0;
  bool gate_open = true;
  uint64_t retries_before = 0;
  Env* env_ = nullptr;

  static const char* kind_name(Kind k) {
    switch (k) {
      case UNMAPPED: return "unmapped";
      case MISROUTED: return "misrouted";
      case ILLEGAL: return "exclusive (illegal)";
      default: return "foreign-source";
    }
  }

  static std::string label(const Case& c) {
    return std::string(kind_name(c.kind)) + " " + req_op_name(c.op) + (c.ack ? " with CompAck" : "");
  }

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.wdog_limit = 16;
    cfg.allow_irq = true;
    for (int k = 0; k < 200 && misrouted.size() < 4; k++) {
      uint64_t line = spare_line(cfg, 100 + k);
      if (slice_hash(line << 6) != cfg.slice_idx) misrouted.push_back(line);
    }
    for (Kind kind : {UNMAPPED, MISROUTED, ILLEGAL, FOREIGN})
      for (bool ack : {false, true}) {
        cases.push_back({kind, REQ_ATOMIC_STORE, 3, ack ? 0x08 : 0x28, ack});
        cases.push_back({kind, REQ_ATOMIC_LOAD, 2, ack ? 0x24 : 0x04, ack});
        cases.push_back({kind, REQ_ATOMIC_SWAP, 0, ack ? 0x1f : 0x3f, ack});
        cases.push_back({kind, REQ_ATOMIC_COMPARE, 4, ack ? 0x30 : 0x10, ack});
      }
  }

  void watch(Requester& r) {
    r.atomic_single_beat = true;
    Requester* rp = &r;
    r.rsp_take = [this, rp](const RspFlit& f) {
      if (rp->node_id == cur_node && (int)f.txn_id == cur_txn && f.opcode != RSP_PCRD_GRANT) {
        seen.push_back({env_->now, false, (int)f.opcode, (int)f.resp_err, (int)f.resp, 0});
      }
      return false;
    };
    r.dat_seen = [this, rp](const DatFlit& f) {
      if (rp->node_id == cur_node && (int)f.txn_id == cur_txn)
        seen.push_back({env_->now, true, (int)f.opcode, (int)f.resp_err, (int)f.resp, (int)f.data_id});
    };
  }

  void start(Env& env) override {
    env_ = &env;
    env.foreign.push_back(std::make_unique<Requester>(env, 0, false, foreign_nid, env.cfg.seed + 77));
    for (auto& r : env.rnf) watch(*r);
    for (auto& r : env.rni) watch(*r);
    watch(*env.foreign[0]);
    env.corrupt_in = [this, &env](Chan ch, const Bits& payload) -> uint32_t {
      if (ch != CH_DAT) return 0;
      DatFlit d = DatFlit::unpack(payload);
      if (d.src_id == cur_node && d.opcode == DAT_NON_COPY_BACK_WR_DATA) beats.push_back({env.now, (int)d.data_id});
      return 0;
    };
    env.mem->read_gate = [this](uint64_t, uint32_t) { return gate_open; };
    StepTest::start(env);
  }

  std::string seen_text() const {
    std::string s;
    for (const Seen& m : seen) {
      char buf[96];
      std::snprintf(buf, sizeof buf, " %s%s(err %d resp %s)@%llu",
                    m.dat ? dat_op_name(m.opcode) : rsp_op_name(m.opcode), m.dat ? (m.data_id ? "[1]" : "[0]") : "",
                    m.err, resp_name(m.resp), (unsigned long long)m.cycle);
      s += buf;
    }
    for (auto& b : beats) s += " operand[" + std::to_string(b.second) + "]@" + std::to_string(b.first);
    return s.empty() ? " nothing" : s;
  }

  Requester* requester_of(Env& e, const Case& c, int n) {
    if (c.kind == FOREIGN) return e.foreign[0].get();
    if (c.kind == ILLEGAL) return e.rnf[n % 4].get();
    return n % 2 ? e.rni[n / 2 % 2].get() : e.rnf[n % 8].get();
  }

  uint64_t line_of(Env& e, const Case& c, int n) {
    switch (c.kind) {
      case UNMAPPED: return (e.cfg.region_base + (1ull << e.cfg.region_log2) + 0x3000) / 64 + (uint64_t)n;
      case MISROUTED: return misrouted[n % misrouted.size()];
      default: return spare_line(e.cfg, 60 + n);
    }
  }

  void issue_case(Env& e, int n, const Case& c) {
    Requester* r = requester_of(e, c, n);
    uint64_t line = line_of(e, c, n);
    LineData operand;
    for (int i = 0; i < LINE_BYTES; i++) operand.b[i] = (uint8_t)e.rng.next();
    AtomicShape sh = atomic_shape(c.op, c.size, c.offset);
    if (!sh.legal) {
      fail("case %d: shape of %s size %d offset %d is not legal", n, req_op_name(c.op), c.size, c.offset);
      return;
    }
    seen.clear();
    beats.clear();
    cur_node = r->node_id;
    r->next = ReqExtras();
    r->next.excl = c.kind == ILLEGAL;
    r->next.size = c.size;
    r->next.offset = c.offset;
    r->next.atomic_op = c.kind == ILLEGAL ? ATOMIC_EOR : ATOMIC_ADD;
    int id = r->issue(c.op, line, c.ack, r->qos_class, true);
    if (id >= 0) {
      uint64_t mask = 0;
      for (int i = sh.base; i < sh.base + sh.sent; i++) mask |= 1ull << i;
      r->set_write_data(id, operand, mask);
    }
    if (id < 0) {
      fail("case %d: %s not issued", n, req_op_name(c.op));
      return;
    }
    cur_txn = id;
    cur_addr = r->txn(id)->addr;
    note("%s %s from node %u txn %02x, address %012llx, exp_comp_ack %d", kind_name(c.kind), req_op_name(c.op),
         r->node_id, id, (unsigned long long)cur_addr, c.ack ? 1 : 0);
  }

  // Wait for the requester to see its completion
  void wait_done(int n) {
    auto start = std::make_shared<uint64_t>(~0ull);
    then("", [this, n, start](Env& e) {
      if (*start == ~0ull) *start = e.now;
      const Case& c = cases[n];
      Requester* r = requester_of(e, c, n);
      if (!r->txn(cur_txn)) {
        return true;
      }
      uint64_t from = beats.empty() ? *start : beats.front().first;
      if (e.now - from > bound) {
        fail("%s txn %02x: no completion %llu cycles after %s; seen:%s", label(c).c_str(), cur_txn,
             (unsigned long long)bound, beats.empty() ? "the request" : "its operand beat", seen_text().c_str());
        return true;
      }
      return false;
    });
  }

  void check_messages(const Case& c) {
    std::string where = label(c);
    int want_beat = (int)(cur_addr >> 5 & 1);
    if (beats.size() != 1 || beats[0].second != want_beat) {
      fail("%s: operand beats sent:%s, expected one beat %d", where.c_str(), seen_text().c_str(), want_beat);
      return;
    }
    uint64_t beat_at = beats[0].first;
    std::vector<Seen> rsp, dat;
    for (const Seen& m : seen) (m.dat ? dat : rsp).push_back(m);
    bool ok = true;
    if (c.op == REQ_ATOMIC_STORE) {
      bool combined = rsp.size() == 1 && rsp[0].opcode == RSP_COMP_DBID_RESP && rsp[0].err == ERR_NDERR;
      bool split = rsp.size() == 2 && rsp[0].opcode == RSP_DBID_RESP &&
                   (rsp[0].err == ERR_OK || rsp[0].err == ERR_NDERR) && rsp[1].opcode == RSP_COMP &&
                   rsp[1].err == ERR_NDERR && rsp[1].resp == RESP_I && rsp[1].cycle > beat_at;
      ok = dat.empty() && (combined || split);
    } else {
      ok = rsp.size() == 1 && rsp[0].opcode == RSP_DBID_RESP && (rsp[0].err == ERR_OK || rsp[0].err == ERR_NDERR) &&
           dat.size() == 2;
      for (const Seen& m : dat)
        ok = ok && m.opcode == DAT_COMP_DATA && m.err == ERR_NDERR && m.resp == RESP_I && m.cycle > beat_at;
      if (ok && dat[0].data_id == dat[1].data_id) ok = false;
    }
    if (!ok) {
      fail("%s txn %02x: messages%s do not form its error-flow completion", where.c_str(), cur_txn,
           seen_text().c_str());
      return;
    }
    note("%s completed%s", where.c_str(), seen_text().c_str());
  }

  uint32_t cause_of(const Case& c) {
    if (c.kind == UNMAPPED) return EHN_REQ_CAUSE_UNMAPPED;
    return c.kind == MISROUTED ? EHN_REQ_CAUSE_MISROUTE : EHN_REQ_CAUSE_ILLEGAL;
  }

  void run_case(int n) {
    act("", [this, n](Env& e) { issue_case(e, n, cases[n]); });
    wait_done(n);
    wait_cycles(100);

    // Check the messages, the request record and that the tracker has gone idle
    act("", [this, n](Env& e) {
      const Case& c = cases[n];
      check_messages(c);
      check_request_record(e, cur_addr, cur_node, (uint32_t)cur_txn, (uint32_t)c.op, cause_of(c));
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID, 0);
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_WDOG), EHN_ERR_STATUS_VALID, 0);
      e.apb.push_read(EHN_STATUS, &status);
    });
    wait_apb();
    act("", [this, n](Env&) {
      const Case& c = cases[n];
      uint32_t tracker = 1u << (22 - EHN_STATUS_IDLE_SHIFT);
      uint32_t idle = status >> EHN_STATUS_IDLE_SHIFT & EHN_STATUS_IDLE_MASK;
      if (!(idle & tracker))
        fail("%s txn %02x: tracker not idle 100 cycles after the completion (STATUS %08x), so its entry was not "
             "freed", label(c).c_str(), cur_txn, status);
    });
    act("", [this](Env&) {
      cur_node = 0;
      cur_txn = -1;
    });
  }

  void set_hash_check(bool on) {
    act("", [on](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_HASH_CTRL, on ? EHN_HASH_CTRL_CHECK_EN : 0);
      e.apb.push_check(EHN_HASH_CTRL, ~0u, on ? EHN_HASH_CTRL_CHECK_EN : 0);
      program_drain(e, false);
    });
    wait_apb();
  }

  void build(Env& env) override {
    prologue(3000);
    act("", [this](Env&) {
      if (misrouted.size() < 4) fail("only %zu spare lines hash to another slice", misrouted.size());
    });
    bool hash_on = false;
    for (size_t n = 0; n < cases.size(); n++) {
      bool want = cases[n].kind == MISROUTED;
      if (want != hash_on) {
        act(want ? "slice-hash check on" : "slice-hash check off", [](Env&) {});
        set_hash_check(want);
        hash_on = want;
      }
      run_case((int)n);
    }
    if (hash_on) set_hash_check(false);

    // Every entry must be free: 64 reads held at memory are all accepted without a RetryAck
    act("burst of 64 reads held at memory", [this](Env& e) {
      gate_open = false;
      retries_before = e.retry_acks;
      for (int k = 0; k < TRK_ENTRIES; k++) {
        Requester& r = k % 5 == 4 ? *e.rni[k % 2] : *e.rnf[k % 8];
        uint64_t line = spare_line(e.cfg, 200 + k);
        if (r.issue(REQ_READ_ONCE, line, false, 0) < 0) fail("ReadOnce %d of the burst not issued", k);
      }
    });
    wait_cycles(1000);
    act("", [this](Env& e) {
      uint64_t retried = e.retry_acks - retries_before;
      note("%llu of the 64 burst reads retried", (unsigned long long)retried);
      if (retried) fail("%llu of 64 reads retried after the error-flow atomics, so a tracker entry is still held",
                        (unsigned long long)retried);
      gate_open = true;
    });
    wait_quiet();
    act("no watchdog record", [](Env& e) {
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_WDOG), EHN_ERR_STATUS_VALID, 0);
    });
    wait_apb();
    act("random traffic after the burst", [this](Env& e) { traffic(e, true); });
    wait_cycles(3000);
    epilogue();
  }
};

TestRegistration reg_atomic_error_flow("atomic-error-flow", maker<AtomicErrorFlowTest>());

}  // namespace

}  // namespace ehn
