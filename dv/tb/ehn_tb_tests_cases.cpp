// Protocol-model counterexamples as top-level tests

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

bool forwarding(int op) { return op >= 0x09 && op <= 0x0d; }

// One directed case on a few lines, with no random traffic
struct CaseTest : StepTest {
  struct ReadSeen {
    uint64_t cycle;
    int op;
    int resp;
    LineData data;
  };
  std::map<std::pair<int, uint64_t>, ReadSeen> reads;  // last read by (RN-F index, or 100 + RN-I index), line
  uint64_t x = 0, y = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 4;
    cfg.num_rni = 1;
    x = spare_line(cfg, 1);
    y = spare_line(cfg, 2);
    cfg.footprint = {x, y};
    cfg.allow_irq = true;
  }

  void read_checked(Env& env, Requester& r, const Txn& t) override {
    int who = r.caching ? r.index : 100 + r.index;
    reads[{who, t.line}] = {env.now, t.op, t.rresp, t.rdata};
  }

  int snoops_to(int rn, uint64_t line, uint64_t from = 0) const {
    int n = 0;
    for (auto& s : snoops) n += s.rn == rn && s.line == line && s.cycle >= from;
    return n;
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

  // Write DIRECT_CTRL through the drain handshake
  void set_direct(uint32_t value) {
    act("", [value](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_DIRECT_CTRL, value);
      e.apb.push_check(EHN_DIRECT_CTRL, ~0u, value);
      e.apb.push_write(EHN_CTRL, 0);
    });
    wait_apb();
  }

  // Check that no error was logged, then flush and compare memory
  void finish() {
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    epilogue();
  }
};

// A copy-back holds a later read of its line until its data has arrived
struct CopybackListedTest : CaseTest {
  int wb_txn = -1;
  uint64_t data_cycle = 0;
  LineData written;

  void build(Env& env) override {
    record_snoops(env);
    prologue(0);
    take_dirty(0, x);
    act("WriteBackFull with its data held 50 cycles", [this](Env& e) {
      Requester& a = *e.rnf[0];
      written = a.cache().at(x).data;
      a.wdata_delay = [](const Txn& t) { return t.op == REQ_WRITE_BACK_FULL ? 50 : -1; };
      wb_txn = a.issue(REQ_WRITE_BACK_FULL, x, false, 0);
    });
    wait_for("CompDBIDResp for the write-back", [this](Env& e) {
      const Txn* t = e.rnf[0]->txn(wb_txn);
      return t && t->dbid_seen;
    });
    act("ReadShared from B waits in the chain", [this](Env& e) { e.rnf[1]->issue(REQ_READ_SHARED, x, true, 0); });
    wait_for("the copy-back data", [this](Env& e) {
      if (reads.count({1, x})) {
        fail("B's CompData arrived before A's CopyBackWrData was sent");
        return true;
      }
      if (e.rnf[0]->txn(wb_txn)) return false;
      data_cycle = e.now;
      return true;
    });
    wait_quiet();
    act("", [this](Env& e) {
      auto it = reads.find({1, x});
      if (it == reads.end()) {
        fail("B's ReadShared did not complete");
        return;
      }
      if (it->second.resp != RESP_UC) fail("B got CompData %s, expected UC", resp_name(it->second.resp));
      if (it->second.data != written) fail("B's CompData does not carry A's written data");
      if (snoops_to(0, x, data_cycle)) fail("A was snooped for B's read after its write-back");
    });
    then("", clean_step({x}));
    act("", [this](Env& e) {
      if (e.mem->line(x) != written) fail("memory does not hold A's written data");
    });
    finish();
  }
};

// A PCrdGrant that overtakes its RetryAck is kept and used
struct GrantBeforeRetryTest : CaseTest {
  bool gate_open = false;
  uint64_t grant_cycle = 0, retry_cycle = 0;

  void configure(Config& cfg) override {
    CaseTest::configure(cfg);
    cfg.num_rnf = 8;
    cfg.max_outstanding = 16;
  }

  void build(Env& env) override {
    env.mem->read_gate = [this](uint64_t, uint32_t) { return gate_open; };
    prologue(0);
    act("64 reads fill the tracker while memory holds its data", [](Env& e) {
      for (int i = 0; i < TRK_ENTRIES; i++) e.rnf[i % 8]->issue(REQ_READ_SHARED, spare_line(e.cfg, 10 + i), true, 0);
    });
    wait_cycles(300);
    act("B's request is retried and its RetryAck held", [this](Env& e) {
      Requester& b = *e.rni[0];
      b.rsp_hold = [this, &e](const RspFlit& f) {
        if (f.opcode == RSP_RETRY_ACK) {
          retry_cycle = e.now + 200;
          return 200;
        }
        if (f.opcode == RSP_PCRD_GRANT) grant_cycle = e.now;
        return 0;
      };
      b.issue(REQ_READ_ONCE, y, false, 0);
    });
    wait_cycles(60);
    act("memory answers", [this](Env&) { gate_open = true; });
    wait_quiet();
    act("", [this](Env& e) {
      Requester& b = *e.rni[0];
      if (b.retried != 1) fail("B was retried %llu times, expected once", (unsigned long long)b.retried);
      if (b.early_grants != 1 || grant_cycle >= retry_cycle)
        fail("the PCrdGrant did not reach B ahead of its RetryAck (grant %llu, RetryAck %llu)",
             (unsigned long long)grant_cycle, (unsigned long long)retry_cycle);
      if (!reads.count({100, y})) fail("B's ReadOnce did not complete");
      b.rsp_hold = nullptr;
    });
    finish();
  }
};

// After WriteCleanFull the requester stays the owner, so its later store is snooped
struct WritecleanOwnerTest : CaseTest {
  uint64_t mem_reads = 0, asked = 0;
  LineData second;

  void build(Env& env) override {
    record_snoops(env);
    prologue(0);
    take_dirty(0, x);
    request(0, REQ_WRITE_CLEAN_FULL, x);
    expect_state(0, x, LS_UC);
    act("A writes again without a request, then B reads", [this](Env& e) {
      e.rnf[0]->store(x, true);
      second = e.rnf[0]->cache().at(x).data;
      mem_reads = e.mem->reads;
      asked = e.now;
      e.rnf[1]->issue(REQ_READ_SHARED, x, true, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      if (!snoops_to(0, x, asked)) fail("A was not snooped for B's ReadShared");
      if (e.mem->reads != mem_reads) fail("memory was read for B's ReadShared");
      auto it = reads.find({1, x});
      if (it == reads.end() || it->second.data != second) fail("B's CompData does not carry A's second value");
    });
    finish();
  }
};

// A ReadOnce served by an owner that keeps the line and writes it again
struct ReadonceSnapshotTest : CaseTest {
  LineData answered, newer;
  bool seen = false;

  bool answer(Env&, Requester& r, const SnpFlit& f) override {
    if (r.index != 0 || f.opcode != SNP_ONCE) return false;
    r.snoop_pick = [](const SnpFlit&, const std::vector<SnpAnswer>& answers) {
      for (size_t k = 0; k < answers.size(); k++)
        if (answers[k].data && answers[k].next == LS_UD) return (int)k;
      return -1;
    };
    r.snoop_answered = [this, &r](const SnpFlit& s, const SnpAnswer&, uint64_t) {
      uint64_t line = s.addr >> 3;
      answered = r.cache().at(line).data;
      seen = true;
      r.store(line, true);
      newer = r.cache().at(line).data;
    };
    return false;
  }

  void build(Env& env) override {
    record_snoops(env);
    prologue(0);
    take_dirty(0, x);
    act("RN-I ReadOnce while A keeps UD", [this](Env& e) { e.rni[0]->issue(REQ_READ_ONCE, x, false, 0); });
    wait_quiet();
    act("", [this](Env& e) {
      Requester& a = *e.rnf[0];
      a.snoop_answered = nullptr;
      a.snoop_pick = nullptr;
      auto it = reads.find({100, x});
      if (!seen) fail("A got no SnpOnce with a data answer");
      if (it == reads.end() || it->second.data != answered) fail("the ReadOnce did not return A's snoop answer");
      if (a.state_of(x) != LS_UD || a.cache().at(x).data != newer) fail("A lost its newer value");
    });
    finish();
  }
};

// ReadUnique data leaves only after every sharer has answered
struct ReadUniqueSharersTest : CaseTest {
  uint64_t answer_at = 0;

  bool answer(Env& env, Requester& r, const SnpFlit& f) override {
    if (r.index == 1 && f.opcode == SNP_UNIQUE) {
      r.snoop_delay = [](const SnpFlit&) { return 100; };
      answer_at = env.now + 100;
    }
    return false;
  }

  void build(Env& env) override {
    record_snoops(env);
    prologue(0);
    act("", [](Env& e) {
      for (auto& r : e.rnf)
        r->snoop_pick = [](const SnpFlit&, const std::vector<SnpAnswer>& answers) {
          for (size_t k = 0; k < answers.size(); k++)
            if (answers[k].next == LS_SC) return (int)k;
          return -1;
        };
    });
    request(0, REQ_READ_SHARED, x);
    request(1, REQ_READ_SHARED, x);
    expect_state(0, x, LS_SC);
    expect_state(1, x, LS_SC);
    act("C's ReadUnique, B answers 100 cycles late", [this](Env& e) { e.rnf[2]->issue(REQ_READ_UNIQUE, x, true, 0); });
    wait_quiet();
    act("", [this](Env& e) {
      e.rnf[1]->snoop_delay = nullptr;
      auto it = reads.find({2, x});
      if (it == reads.end()) {
        fail("C's ReadUnique did not complete");
        return;
      }
      if (!answer_at) fail("B got no SnpUnique");
      if (it->second.cycle <= answer_at)
        fail("C's CompData arrived in cycle %llu, before B answered in cycle %llu",
             (unsigned long long)it->second.cycle, (unsigned long long)answer_at);
      if (it->second.resp != RESP_UC) fail("C got CompData %s, expected UC", resp_name(it->second.resp));
    });
    finish();
  }
};

// An SD owner with sharers is snooped with SnpClean and keeps SD
struct SdOwnerTest : CaseTest {
  bool bad_answer = false;
  bool dct = false;

  bool answer(Env& env, Requester& r, const SnpFlit& f) override {
    if (r.index != 0) return false;
    if (dct) {
      // A unique line is forwarded with SnpSharedFwd, an owned-shared one with SnpCleanFwd
      bool shared = r.state_of(f.addr >> 3) == LS_SD;
      int want = shared ? SNP_CLEAN_FWD : SNP_SHARED_FWD;
      if ((int)f.opcode != want)
        fail("A in %s got %s with DCT enabled, expected %s", state_name(r.state_of(f.addr >> 3)),
             snp_op_name(f.opcode), snp_op_name(want));
      return false;
    }
    if (!bad_answer) return false;

    // Pass dirty data from SD, which the slice must log and drop, then answer legally
    bad_answer = false;
    const LineData& d = r.cache().at(f.addr >> 3).data;
    send_snoop_data(env, r, f, d, RESP_I_PD);
    send_snoop_data(env, r, f, d, RESP_SD);
    env.refm->snoop_answer(f.addr >> 3, f.txn_id, f.opcode, r.index, true, RESP_SD);
    return true;
  }

  void owned_shared(int reader) {
    act("", [](Env& e) {
      e.rnf[0]->snoop_pick = [](const SnpFlit&, const std::vector<SnpAnswer>& answers) {
        for (size_t k = 0; k < answers.size(); k++)
          if (answers[k].next == LS_SD) return (int)k;
        return -1;
      };
    });
    take_dirty(0, x);
    request(1, REQ_READ_SHARED, x);
    expect_state(0, x, LS_SD);
    request(reader, REQ_READ_SHARED, x);
    expect_state(0, x, LS_SD);
    expect_state(reader, x, LS_SC);
  }

  void flush_line() {
    act("", [this](Env& e) {
      for (auto& r : e.rnf) {
        LineState st = r->state_of(x);
        if (st == LS_SD || st == LS_UD) r->issue(REQ_WRITE_BACK_FULL, x, false, 0);
        if (st == LS_SC || st == LS_UC) r->issue(REQ_EVICT, x, false, 0);
      }
    });
    wait_quiet();
  }

  void build(Env& env) override {
    record_snoops(env);
    prologue(0);
    owned_shared(2);
    act("", [this](Env& e) {
      uint32_t presence = 0;
      int state = 0, owner = -1;
      if (!e.sf_lookup(x, &presence, &state, &owner) || state != SF_OWNED || owner != 0 || (presence & 7) != 7)
        fail("SF row for line %llx: state %d owner %d presence %08x, expected owned-shared by A with B and C",
             (unsigned long long)x, state, owner, presence);
    });
    flush_line();

    take_dirty(0, x);
    request(1, REQ_READ_SHARED, x);
    act("an SD owner passes dirty data", [this](Env&) { bad_answer = true; });
    request(2, REQ_READ_SHARED, x);
    act("", [](Env& e) {
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    flush_line();

    act("DCT enabled", [this](Env&) { dct = true; });
    set_direct(EHN_DIRECT_CTRL_DCT_EN);
    owned_shared(3);
    set_direct(0);
    finish();
  }
};

// ReadUnique forwards only from a sole holder
struct DctReadUniqueTest : CaseTest {
  bool expect_fwd = false;
  bool sharers = false;  // C's ReadUnique while B shares the line
  uint64_t answered[4] = {};

  bool answer(Env& env, Requester& r, const SnpFlit& f) override {
    if (expect_fwd && r.index == 0 && f.opcode != SNP_UNIQUE_FWD)
      fail("A got %s for a ReadUnique of its sole UD line, expected SnpUniqueFwd", snp_op_name(f.opcode));
    if (sharers && forwarding(f.opcode)) fail("forwarding snoop %s with sharers listed", snp_op_name(f.opcode));
    if (sharers && f.opcode == SNP_UNIQUE && r.index == 0 && !f.ret_to_src)
      fail("SnpUnique to the SD owner without RetToSrc");
    answered[r.index] = env.now;
    return false;
  }

  void build(Env& env) override {
    record_snoops(env);
    prologue(0);
    set_direct(EHN_DIRECT_CTRL_DCT_EN);

    act("A in SD and B in SC, C's ReadUnique", [](Env& e) {
      e.rnf[0]->snoop_pick = [](const SnpFlit&, const std::vector<SnpAnswer>& answers) {
        for (size_t k = 0; k < answers.size(); k++)
          if (answers[k].next == LS_SD || (answers[k].next == LS_I && answers[k].resp == RESP_I_PD)) return (int)k;
        return -1;
      };
    });
    take_dirty(0, x);
    request(1, REQ_READ_SHARED, x);
    expect_state(0, x, LS_SD);
    act("", [this](Env& e) {
      sharers = true;
      e.rnf[0]->snoop_pick = nullptr;
      e.rnf[0]->snoop_delay = [](const SnpFlit&) { return 30; };
      e.rnf[2]->issue(REQ_READ_UNIQUE, x, true, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      sharers = false;
      e.rnf[0]->snoop_delay = nullptr;
      auto it = reads.find({2, x});
      if (it == reads.end()) {
        fail("C's ReadUnique did not complete");
        return;
      }
      if (it->second.resp != RESP_UD_PD) fail("C got CompData %s, expected UD_PD", resp_name(it->second.resp));
      if (it->second.cycle <= answered[0] + 30 || it->second.cycle <= answered[1])
        fail("C's CompData arrived before both snoop answers");
    });
    request(2, REQ_WRITE_BACK_FULL, x);

    act("A alone in UD, C's ReadUnique", [this](Env&) { expect_fwd = true; });
    take_dirty(0, y);
    act("", [this](Env& e) { e.rnf[2]->issue(REQ_READ_UNIQUE, y, true, 0); });
    wait_quiet();
    act("", [this](Env&) {
      expect_fwd = false;
      if (!reads.count({2, y})) fail("C's ReadUnique did not complete");
    });
    set_direct(0);
    finish();
  }
};

TestRegistration reg_copyback("copyback-listed-until-data", maker<CopybackListedTest>());
TestRegistration reg_grant("pcrdgrant-before-retryack", maker<GrantBeforeRetryTest>());
TestRegistration reg_writeclean("writeclean-keeps-owner", maker<WritecleanOwnerTest>());
TestRegistration reg_readonce("readonce-snapshot", maker<ReadonceSnapshotTest>());
TestRegistration reg_sharers("readunique-waits-for-sharers", maker<ReadUniqueSharersTest>());
TestRegistration reg_sd("sd-owner-keeps-sd", maker<SdOwnerTest>());
TestRegistration reg_dct("dct-readunique-sole-holder", maker<DctReadUniqueTest>());

}  // namespace

}  // namespace ehn
