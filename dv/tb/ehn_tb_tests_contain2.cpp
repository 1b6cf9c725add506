// Containment after the expiry of writes, dataless requests, atomics and stashes

#include <algorithm>

#include "ehn_tb_arrays.h"
#include "ehn_tb_contain.h"

namespace ehn {

namespace {

constexpr uint64_t TICK = CONTAIN_UNIT;

// The completion that an expiry sends may leave a few cycles either side of the interrupt
constexpr uint64_t COMPLETION_SLACK = 8;

enum class Flow { WRITE_FULL, WRITE_PTL, CLEAN_UNIQUE, MAKE_UNIQUE, ATOMIC, ATOMIC_LOAD, STASH };

// B holds the line, which the SLC holds dirty, and answers the expiring request's snoop only after the expiry
struct ContainFlowTest : ContainCase {
  const Flow flow;
  uint64_t z = 0;

  // The expiring request and what reached its requester
  Requester* requester = nullptr;
  int txn = -1;
  int op = 0;
  uint64_t issued_at = 0, irq_at = 0;
  struct Response {
    uint64_t cycle;
    int opcode;
    int resp;
    int err;
  };
  std::vector<Response> responses;

  // B's late answer
  bool late = false;
  uint32_t snoop_txn = ~0u;
  uint64_t answer_at = 0;

  bool count_writes = false;
  int memory_writes = 0;
  uint32_t wdog_addr[2] = {}, wdog_info = 0, proto_info = 0;
  uint64_t fenced_before = 0;
  bool slc_held = false;

  explicit ContainFlowTest(Flow f) : flow(f) {}

  static int opcode_of(Flow f) {
    switch (f) {
      case Flow::WRITE_FULL: return REQ_WRITE_UNIQUE_FULL;
      case Flow::WRITE_PTL: return REQ_WRITE_UNIQUE_PTL;
      case Flow::CLEAN_UNIQUE: return REQ_CLEAN_UNIQUE;
      case Flow::MAKE_UNIQUE: return REQ_MAKE_UNIQUE;
      case Flow::ATOMIC: return REQ_ATOMIC_STORE;
      case Flow::ATOMIC_LOAD: return REQ_ATOMIC_LOAD;
      case Flow::STASH: return REQ_STASH_ONCE_UNIQUE;
    }
    return 0;
  }

  bool is_write() const { return flow == Flow::WRITE_FULL || flow == Flow::WRITE_PTL; }

  void configure(Config& cfg) override {
    ContainCase::configure(cfg);
    cfg.snoop_keep = true;
    z = spare_line(cfg, 3);
    cfg.footprint.push_back(z);
    op = opcode_of(flow);
  }

  // Record the snoop that B is to answer late
  bool answer(Env&, Requester& r, const SnpFlit& f) override {
    if (late && r.index == 1 && (f.addr >> 3) == y && snoop_txn == ~0u) {
      snoop_txn = f.txn_id;
      note("B gets %s txn %02x and answers after the expiry", snp_op_name(f.opcode), f.txn_id);
    }
    return false;
  }

  void start(Env& env) override {
    env.mem->on_write = [this](uint64_t line, bool) {
      if (count_writes && line == y) memory_writes++;
    };
    ContainCase::start(env);
  }

  // Hook the requesters: B answers late, and the expiring request's responses are recorded
  void hooks(Env& env) {
    env.rnf[1]->snoop_delay = [this](const SnpFlit& f) {
      if (!late || (f.addr >> 3) != y) return -1;
      return (int)(TICK * (limit + 4));
    };
    env.rnf[1]->snoop_answered = [this](const SnpFlit& f, const SnpAnswer&, uint64_t at) {
      if (!late || (f.addr >> 3) != y) return;
      late = false;
      answer_at = at;
    };
    for (Requester* r : {env.rni[0].get(), env.rnf[2].get()}) {
      r->rsp_take = [this, r, &env](const RspFlit& f) {
        if (r != requester || (int)f.txn_id != txn || f.opcode == RSP_RETRY_ACK || f.opcode == RSP_PCRD_GRANT)
          return false;
        const Txn* t = r->txn(txn);
        if (!t || t->line != y) return false;
        responses.push_back({env.now, (int)f.opcode, (int)f.resp, (int)f.resp_err});
        // A CompDBIDResp that the expiry sends carries NDERR
        if (is_write() && f.opcode == RSP_COMP_DBID_RESP && f.resp_err == ERR_NDERR && !t->expect_error)
          r->mark_dropped(txn);
        return false;
      };
    }

    // The slice drops the expiring write's data, so the reference model must not take it
    env.rni[0]->wdata_delay = [this, &env](const Txn& t) {
      if (is_write() && t.line == y && t.id == txn && requester == env.rni[0].get() && !t.expect_error)
        env.rni[0]->mark_dropped(t.id);
      return -1;
    };
  }

  void issue_expiring(Env& e) {
    Requester* io = e.rni[0].get();
    Requester* c = e.rnf[2].get();
    snoops.clear();
    responses.clear();
    late = true;
    count_writes = true;
    memory_writes = 0;
    issued_at = e.now;
    switch (flow) {
      case Flow::WRITE_FULL:
      case Flow::WRITE_PTL:
        requester = io;
        txn = io->issue(op, y, false, 0);
        break;
      case Flow::CLEAN_UNIQUE:
      case Flow::MAKE_UNIQUE:
        requester = c;
        txn = c->issue(op, y, true, 0, true);
        break;
      case Flow::ATOMIC:
      case Flow::ATOMIC_LOAD: {
        requester = io;
        LineData operand;
        for (int i = 0; i < 8; i++) operand.b[8 + i] = (uint8_t)(0x31 + i);
        txn = io->issue_atomic(op, y, 8, 3, ATOMIC_ADD, operand);
        if (txn >= 0) io->mark_dropped(txn);
        break;
      }
      case Flow::STASH:
        requester = io;
        txn = io->issue_stash(op, y, (int)c->node_id, false);
        break;
    }
    if (txn < 0) fail("%s to line %llx not issued", req_op_name(op), (unsigned long long)y);
  }

  // Check the watchdog record of the line and clear it, then take the line as contained and its value as lost
  void expect_flow_expiry() {
    wait_for("the watchdog interrupt", [](Env& e) { return e.irq(); }, 4 * TICK * limit);
    act("", [this](Env& e) {
      irq_at = e.now;
      note("watchdog interrupt %llu cycles after the request", (unsigned long long)(e.now - issued_at));
      uint32_t s = EHN_ERR_SRC_WDOG;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_read(EHN_ERR_ADDR_LO(s), &wdog_addr[0]);
      e.apb.push_read(EHN_ERR_ADDR_HI(s), &wdog_addr[1]);
      e.apb.push_read(EHN_ERR_INFO(s), &wdog_info);
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_SRC(s), EHN_IRQ_SRC(s));
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.refm->contain(y);
      e.refm->make_invalid_done(y);
      auto& waiting = e.refm->stash_waiting;
      waiting.erase(std::remove_if(waiting.begin(), waiting.end(),
                                   [this](const RefModel::StashReq& s) { return s.line == y; }),
                    waiting.end());
    });
    wait_apb();
    act("", [this](Env& e) {
      uint64_t addr = wdog_addr[0] | (uint64_t)(wdog_addr[1] & EHN_ERR_ADDR_HI_MASK) << 32;
      if (addr != e.line_addr(y))
        defer("watchdog record address %llx, expected the line address %llx", (unsigned long long)addr,
              (unsigned long long)e.line_addr(y));
      uint32_t opcode = wdog_info >> 6 & 0x3f;
      note("watchdog record INFO %08x: opcode %02x, snoop responses awaited %u", wdog_info, opcode,
           wdog_info >> 16 & 1);
      if (opcode != (uint32_t)op) defer("watchdog record opcode %02x, expected %02x", opcode, op);
      if (!(wdog_info >> 16 & 1)) defer("watchdog record does not show snoop responses awaited");
    });
  }

  // The completion of the expiring request, from the specification's table of completions on expiry
  void judge_completion() {
    act("", [this](Env& e) {
      std::string seen;
      for (auto& r : responses) {
        char text[80];
        std::snprintf(text, sizeof text, " %s/%s/RespErr %d at %+lld", rsp_op_name(r.opcode), resp_name(r.resp),
                      r.err, (long long)r.cycle - (long long)irq_at);
        seen += text;
      }
      note("responses to the expiring %s (cycles from the interrupt):%s", req_op_name(op),
           seen.empty() ? " none" : seen.c_str());
      if (requester->busy(y)) {
        defer("the expiring %s has no completion %llu cycles after the interrupt", req_op_name(op),
              (unsigned long long)(e.now - irq_at));
        requester->abandon(txn);
        return;
      }
      auto before = [this](const Response& r) { return r.cycle + COMPLETION_SLACK <= irq_at; };
      auto after = [this](const Response& r) { return r.cycle + COMPLETION_SLACK >= irq_at; };
      switch (flow) {
        case Flow::WRITE_FULL:
        case Flow::WRITE_PTL: {
          if (responses.size() != 1 || responses[0].opcode != RSP_COMP_DBID_RESP) {
            defer("the expiring write got %zu responses, expected one CompDBIDResp", responses.size());
            break;
          }
          const Response& r = responses[0];
          if (r.err == ERR_NDERR && !after(r))
            defer("CompDBIDResp with NDERR %llu cycles before the expiry", (unsigned long long)(irq_at - r.cycle));
          if (r.err == ERR_OK && r.cycle > irq_at + COMPLETION_SLACK)
            defer("CompDBIDResp with RespErr OK %llu cycles after the expiry, expected NDERR",
                  (unsigned long long)(r.cycle - irq_at));
          note(r.err == ERR_OK ? "the write had its CompDBIDResp before the expiry, so the expiry completes nobody"
                               : "the write had no DBID at the expiry and gets CompDBIDResp with NDERR");
          break;
        }
        case Flow::CLEAN_UNIQUE:
        case Flow::MAKE_UNIQUE:
          if (responses.size() != 1 || responses[0].opcode != RSP_COMP || responses[0].err != ERR_NDERR ||
              responses[0].resp != RESP_I || !after(responses[0]))
            defer("the expiring %s did not get exactly one Comp I with NDERR at the expiry", req_op_name(op));
          break;
        case Flow::ATOMIC:
          if (responses.size() != 2 || responses[0].opcode != RSP_DBID_RESP || responses[1].opcode != RSP_COMP ||
              responses[1].err != ERR_NDERR || responses[1].resp != RESP_I || !before(responses[0]) ||
              !after(responses[1]))
            defer("the expiring AtomicStore did not get DBIDResp before the expiry and Comp I with NDERR at it");
          break;
        case Flow::ATOMIC_LOAD: {
          // An atomic with a result completes with CompData once it has its DBIDResp
          const Txn* t = last(*requester, y);
          if (responses.size() != 1 || responses[0].opcode != RSP_DBID_RESP || !before(responses[0]))
            defer("the expiring AtomicLoad did not get DBIDResp before the expiry and no other response");
          if (!t || t->rerr != ERR_NDERR || t->done_at + COMPLETION_SLACK < irq_at)
            defer("the expiring AtomicLoad did not get CompData with NDERR at the expiry");
          break;
        }
        case Flow::STASH:
          if (responses.size() != 1 || responses[0].opcode != RSP_COMP || responses[0].err != ERR_OK ||
              !before(responses[0]))
            defer("the StashOnceUnique did not get exactly one Comp with RespErr OK before the expiry");
          for (auto& s : snoops)
            if (s.rn == 2 && s.line == y) defer("the stash target was snooped with %s after the expiry",
                                                snp_op_name(s.op));
          break;
      }
    });
  }

  void build(Env& env) override {
    Requester* io = env.rni[0].get();
    hooks(env);
    prologue(0);
    set_modes(0, policy_all(EHN_POLICY_ALL));
    if (flow == Flow::STASH) {
      act("RN-F 2 accepts stashes", [](Env& e) {
        program_drain(e, true);
        e.apb.push_write(EHN_STASH_EN, 1u << 2);
        program_drain(e, false);
        e.cfg.stash_en = 1u << 2;
      });
      wait_apb();
    }

    // Put the line dirty in the SLC, then give it to B
    act("RN-I writes the line, B reads it", [io, this](Env&) {
      if (io->issue(REQ_WRITE_UNIQUE_FULL, y, false, 0) < 0) fail("WriteUniqueFull not issued");
    });
    wait_quiet();
    act("", [this](Env& e) {
      slc_held = slc_way_of(e, y) >= 0;
      note("the SLC %s the line", slc_held ? "holds" : "does not hold");
    });
    request(1, REQ_READ_SHARED, y);
    if (flow == Flow::CLEAN_UNIQUE) {
      request(2, REQ_READ_SHARED, y);
      expect_state(2, y, LS_SC);
    }
    act("", [this](Env& e) {
      note("B holds the line in %s", state_name(e.rnf[1]->state_of(y)));
      e.sf_exempt_sets.insert(y & (uint64_t)(e.cfg.sf_sets - 1));
    });

    // The expiring request, and a ReadUnique chained behind it
    act(std::string(req_op_name(op)) + " to the line, B answers its snoop after the expiry",
        [this](Env& e) { issue_expiring(e); });
    wait_cycles(200);
    act("F's ReadUnique waits behind it", [this](Env& e) {
      if (e.rnf[5]->issue(REQ_READ_UNIQUE, y, true, 0, true) < 0) fail("F's ReadUnique not issued");
    });
    expect_flow_expiry();
    wait_for("the expiring request and the chained ReadUnique complete", [this](Env& e) {
      return !requester->busy(y) && !e.rnf[5]->busy(y);
    }, 400);
    judge_completion();
    act("", [this](Env& e) {
      const Txn* t = last(*e.rnf[5], y);
      if (t && t->done_at + COMPLETION_SLACK < irq_at)
        defer("the chained ReadUnique completed %llu cycles before the expiry",
              (unsigned long long)(irq_at - t->done_at));
    });
    expect_fence(true, "after an expiry with a snoop outstanding");

    // New requests to the line take the error flow, and other lines are served
    act("new requests to the line, and requests to two other lines", [this, io](Env& e) {
      if (e.rnf[4]->issue(REQ_READ_SHARED, y, true, 0, true) < 0) fail("E's ReadShared not issued");
      if (io->issue(REQ_WRITE_UNIQUE_PTL, y, false, 0, true) < 0) fail("RN-I WriteUniquePtl not issued");
      if (e.rnf[3]->issue(REQ_READ_UNIQUE, x, true, 0) < 0) fail("D's ReadUnique of another line not issued");
      if (io->issue(REQ_WRITE_UNIQUE_FULL, z, false, 0) < 0) fail("RN-I WriteUniqueFull of another line not issued");
    });
    wait_for("the new requests complete", [this, io](Env& e) {
      return !e.rnf[4]->busy(y) && !io->busy(y) && !e.rnf[3]->busy(x) && !io->busy(z);
    }, 1000);
    act("", [this](Env& e) {
      if (e.rnf[6]->issue(REQ_READ_SHARED, z, true, 0) < 0) fail("ReadShared of another line not issued");
    });
    wait_for("", [this](Env& e) { return !e.rnf[6]->busy(z); }, 1000);
    act("", [this](Env& e) {
      for (auto p : {std::make_pair(3, x), std::make_pair(6, z)}) {
        const Txn* t = last(*e.rnf[p.first], p.second);
        if (!t || t->rpoison || t->rerr != ERR_OK)
          defer("RN-F %d's read of line %llx, which no expiry touched, was not served clean", p.first,
                (unsigned long long)p.second);
      }
      if (answer_at && answer_at <= e.now) defer("B answered before the checks of the absorbing period were done");
      check_error_records(e, 0);
    });
    wait_apb();

    // B's late answer finds no open gather
    wait_for("B's late answer", [this](Env& e) { return answer_at && e.now > answer_at + 200; }, 4 * TICK * limit);
    act("B's late answer is logged as a protocol error", [this](Env& e) {
      uint32_t s = EHN_ERR_SRC_PROTO;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_read(EHN_ERR_INFO(s), &proto_info);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      check_error_records(e, 0);
    });
    wait_apb();
    act("", [this](Env&) {
      uint32_t kind = proto_info >> 28;
      uint32_t id = kind == EHN_PROTO_KIND_DAT ? proto_info >> 8 & 0x7f : proto_info >> 8 & 0xff;
      note("protocol record INFO %08x", proto_info);
      if ((kind != EHN_PROTO_KIND_RSP && kind != EHN_PROTO_KIND_DAT) ||
          id != (kind == EHN_PROTO_KIND_DAT ? snoop_txn & 0x7f : snoop_txn))
        defer("protocol record INFO %08x does not name B's answer to txn %02x", proto_info, snoop_txn);
    });

    // The drain counts the absorbing entry as idle
    drain_within("drain with the absorbing entry", 2000, true);
    act("drain released", [](Env& e) { program_drain(e, false); });
    absorb_clear();

    // A read that finds no cached copy is poisoned, and the SLC copy is gone without a write-back
    flush_line(y);
    act("D reads the line once no cache holds it", [this](Env& e) {
      snoops.clear();
      fenced_before = e.refm->fenced_misses;
      if (e.rnf[3]->issue(REQ_READ_SHARED, y, true, 0) < 0) fail("D's ReadShared not issued");
    });
    wait_quiet();
    expect_broadcast(3, y, true);
    expect_poisoned_read(3, y, REQ_READ_SHARED);
    act("", [this](Env& e) {
      if (e.refm->fenced_misses != fenced_before + 1) defer("the reference model saw no fenced miss");
      if (memory_writes)
        defer("memory took %d writes of the line after the request, although the SLC copy must be dropped",
              memory_writes);
      else
        note("no memory write of the line since the request%s", slc_held ? ", so the dirty SLC copy was dropped" : "");
      count_writes = false;
    });

    // Clear the containment, then the line is served again
    clear_containment({y});
    act("the line is served again", [this](Env& e) {
      if (e.rnf[6]->issue(REQ_READ_UNIQUE, y, true, 0) < 0) fail("ReadUnique not issued");
    });
    wait_quiet();
    act("", [this](Env& e) {
      const Txn* t = last(*e.rnf[6], y);
      if (!t || t->op != REQ_READ_UNIQUE || t->rpoison || t->rerr != ERR_OK)
        defer("the ReadUnique after the clears was not served clean");
    });
    set_modes(0, 0);
    finish();
  }
};

struct ContainWriteFullTest : ContainFlowTest {
  ContainWriteFullTest() : ContainFlowTest(Flow::WRITE_FULL) {}
};
struct ContainWritePtlTest : ContainFlowTest {
  ContainWritePtlTest() : ContainFlowTest(Flow::WRITE_PTL) {}
};
struct ContainCleanUniqueTest : ContainFlowTest {
  ContainCleanUniqueTest() : ContainFlowTest(Flow::CLEAN_UNIQUE) {}
};
struct ContainMakeUniqueTest : ContainFlowTest {
  ContainMakeUniqueTest() : ContainFlowTest(Flow::MAKE_UNIQUE) {}
};
struct ContainAtomicTest : ContainFlowTest {
  ContainAtomicTest() : ContainFlowTest(Flow::ATOMIC) {}
};
struct ContainAtomicLoadTest : ContainFlowTest {
  ContainAtomicLoadTest() : ContainFlowTest(Flow::ATOMIC_LOAD) {}
};
struct ContainStashTest : ContainFlowTest {
  ContainStashTest() : ContainFlowTest(Flow::STASH) {}
};

TestRegistration reg_contain_write_full("contain-write-full", maker<ContainWriteFullTest>());
TestRegistration reg_contain_write_ptl("contain-write-ptl", maker<ContainWritePtlTest>());
TestRegistration reg_contain_clean_unique("contain-clean-unique", maker<ContainCleanUniqueTest>());
TestRegistration reg_contain_make_unique("contain-make-unique", maker<ContainMakeUniqueTest>());
TestRegistration reg_contain_atomic("contain-atomic", maker<ContainAtomicTest>());
TestRegistration reg_contain_atomic_load("contain-atomic-load", maker<ContainAtomicLoadTest>());
TestRegistration reg_contain_stash("contain-stash", maker<ContainStashTest>());

}  // namespace

}  // namespace ehn
