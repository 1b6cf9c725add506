// Direct transfers: DCT, DMT and DWT

#include <algorithm>

#include "ehn_tb_direct.h"

namespace ehn {

namespace {

// One read that needs one DCT snoop, on an idle slice
struct LatencyDctTest : DirectTest {
  static constexpr uint64_t LIMIT = 10;
  uint64_t worst = 0;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    idle_link(cfg);
  }

  void measure(int op, uint64_t line) {
    auto txn = std::make_shared<int>(-1);
    take_dirty(0, line);
    wait_quiet();
    act("", [this, op, line, txn](Env& e) {
      snoops.clear();
      *txn = e.rnf[1]->issue(op, line, true, 0);
    });
    wait_quiet();
    act("", [this, op, line, txn](Env& e) {
      uint64_t sampled = e.req_sample_cycle(e.rnf[1]->node_id, (uint32_t)*txn);
      const SnoopSeen* s = first_snoop(0, line);
      if (!s || !sampled) {
        fail("no snoop to the owner for %s of line %llx", req_op_name(op), (unsigned long long)line);
        return;
      }
      uint64_t lat = s->cycle - sampled;
      note("%s of a UD line: %s %llu cycles after the REQ flit was sampled", req_op_name(op), snp_op_name(s->op),
           (unsigned long long)lat);
      if (!is_fwd_snoop(s->op)) fail("%s of a sole UD line sent %s, not a forwarding snoop", req_op_name(op),
                                     snp_op_name(s->op));
      worst = std::max(worst, lat);
    });
    flush_line(line);
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DCT_EN, 0);
    measure(REQ_READ_SHARED, x);
    measure(REQ_READ_CLEAN, y);
    measure(REQ_READ_UNIQUE, spare_line(env.cfg, 3));
    measure(REQ_READ_NOT_SHARED_DIRTY, spare_line(env.cfg, 4));
    act("", [this](Env&) {
      note("DCT snoop latency up to %llu cycles (limit %llu)", (unsigned long long)worst, (unsigned long long)LIMIT);
      if (worst > LIMIT)
        fail("DCT snoop latency %llu cycles, over the limit of %llu", (unsigned long long)worst,
             (unsigned long long)LIMIT);
    });
    finish();
  }
};

// Every forwarding snoop with every legal answer of its owner, and SnpResp I from an owner that dropped the line
struct DctForwardTest : DirectTest {
  struct Case {
    const char* label;
    int setup;  // 0 UC, 1 UD, 2 SD with a sharer
    int op;
    int snoop;
    int final_resp;  // -1: the owner dropped the line and answers SnpResp I
    int fwd_state;
    int reader;  // RN-F index, or 100 for the RN-I
  };
  std::vector<Case> cases;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.fwd_drop_prob = 0;
    cases = {
        {"ReadOnce of UC", 0, REQ_READ_ONCE, SNP_ONCE_FWD, RESP_UC, RESP_I, 100},
        {"ReadOnce of UD", 1, REQ_READ_ONCE, SNP_ONCE_FWD, RESP_SD, RESP_I, 100},
        {"ReadNoSnp of SD", 2, REQ_READ_NO_SNP, SNP_ONCE_FWD, RESP_SD, RESP_I, 100},
        {"ReadOnce, owner dropped UC", 0, REQ_READ_ONCE, SNP_ONCE_FWD, -1, 0, 1},
        {"ReadClean of UD", 1, REQ_READ_CLEAN, SNP_CLEAN_FWD, RESP_SD, RESP_SC, 1},
        {"ReadClean of UC, owner keeps SC", 0, REQ_READ_CLEAN, SNP_CLEAN_FWD, RESP_SC, RESP_SC, 1},
        {"ReadClean of UC, owner drops", 0, REQ_READ_CLEAN, SNP_CLEAN_FWD, RESP_I, RESP_SC, 1},
        {"ReadClean, owner dropped UC", 0, REQ_READ_CLEAN, SNP_CLEAN_FWD, -1, 0, 1},
        {"ReadShared of UD, owner keeps SD", 1, REQ_READ_SHARED, SNP_SHARED_FWD, RESP_SD, RESP_SC, 1},
        {"ReadShared of UD, dirty passed", 1, REQ_READ_SHARED, SNP_SHARED_FWD, RESP_I, RESP_UD_PD, 1},
        {"ReadShared of UC, owner keeps SC", 0, REQ_READ_SHARED, SNP_SHARED_FWD, RESP_SC, RESP_SC, 1},
        {"ReadShared of UC, SC forwarded", 0, REQ_READ_SHARED, SNP_SHARED_FWD, RESP_I, RESP_SC, 1},
        {"ReadShared of UC, UC forwarded", 0, REQ_READ_SHARED, SNP_SHARED_FWD, RESP_I, RESP_UC, 1},
        {"ReadShared, owner dropped UC", 0, REQ_READ_SHARED, SNP_SHARED_FWD, -1, 0, 1},
        {"ReadShared of owned-shared", 2, REQ_READ_SHARED, SNP_CLEAN_FWD, RESP_SD, RESP_SC, 1},
        {"ReadNotSharedDirty of UD, owner keeps SD", 1, REQ_READ_NOT_SHARED_DIRTY, SNP_NOT_SHARED_DIRTY_FWD, RESP_SD,
         RESP_SC, 1},
        {"ReadNotSharedDirty of UD, dirty passed", 1, REQ_READ_NOT_SHARED_DIRTY, SNP_NOT_SHARED_DIRTY_FWD, RESP_I,
         RESP_UD_PD, 1},
        {"ReadUnique of UD", 1, REQ_READ_UNIQUE, SNP_UNIQUE_FWD, RESP_I, RESP_UD_PD, 1},
        {"ReadUnique of UC", 0, REQ_READ_UNIQUE, SNP_UNIQUE_FWD, RESP_I, RESP_UC, 1},
        {"ReadUnique, owner dropped UC", 0, REQ_READ_UNIQUE, SNP_UNIQUE_FWD, -1, 0, 1},
    };
  }

  // The owner answers the case's forwarding snoop as the case says
  void pick(Env& env, const Case& c, uint64_t line) {
    Requester& a = *env.rnf[0];
    a.snoop_pick = [c, line](const SnpFlit& f, const std::vector<SnpAnswer>& answers) {
      if ((f.addr >> 3) != line || !is_fwd_snoop(f.opcode)) return -1;
      for (size_t k = 0; k < answers.size(); k++) {
        const SnpAnswer& s = answers[k];
        if (c.final_resp < 0 && !s.fwd) return (int)k;
        if (s.fwd && s.resp == c.final_resp && s.fwd_state == c.fwd_state) return (int)k;
      }
      fail("%s: the owner has no answer %s with %s forwarded", c.label, resp_name(c.final_resp),
           resp_name(c.fwd_state));
      return -1;
    };
  }

  void run_case(Env& env, const Case& c, uint64_t line) {
    auto txn = std::make_shared<int>(-1);
    auto from = std::make_shared<uint64_t>(0);
    act(std::string("case: ") + c.label, [](Env&) {});
    if (c.setup == 0) {
      request(0, REQ_READ_UNIQUE, line);
    } else {
      take_dirty(0, line);
    }
    if (c.setup == 2) {
      act("", [line](Env& e) {
        e.rnf[0]->snoop_pick = [](const SnpFlit&, const std::vector<SnpAnswer>& answers) {
          for (size_t k = 0; k < answers.size(); k++)
            if (answers[k].next == LS_SD) return (int)k;
          return -1;
        };
        e.rnf[2]->issue(REQ_READ_SHARED, line, true, 0);
      });
      wait_quiet();
      expect_state(0, line, LS_SD);
      expect_state(2, line, LS_SC);
    }
    act("", [this, c, line, txn, from](Env& e) {
      pick(e, c, line);
      *from = e.now;
      if (c.final_resp < 0) {
        // A clean line may be dropped without telling the slice
        e.rnf[0]->cache().erase(line);
      }
      Requester* r = c.reader == 100 ? e.rni[0].get() : e.rnf[c.reader].get();
      bool ack = c.op != REQ_READ_ONCE && c.op != REQ_READ_NO_SNP;
      *txn = r->issue(c.op, line, ack, 0);
    });
    wait_quiet();
    act("", [this, c, line, txn, from](Env& e) {
      e.rnf[0]->snoop_pick = nullptr;
      Requester* r = c.reader == 100 ? e.rni[0].get() : e.rnf[c.reader].get();
      std::vector<const SnoopSeen*> seen;
      for (auto& s : snoops)
        if (s.line == line && s.cycle >= *from) seen.push_back(&s);
      if (seen.size() != 1 || seen[0]->rn != 0) {
        fail("%s: %zu snoops, expected one to the owner", c.label, seen.size());
        return;
      }
      const SnoopSeen& s = *seen[0];
      if (s.op != c.snoop) fail("%s: the owner got %s, expected %s", c.label, snp_op_name(s.op), snp_op_name(c.snoop));
      if (s.fwd_nid != r->node_id || (int)s.fwd_txn != *txn || s.txn >= TRK_ENTRIES)
        fail("%s: %s txn %02x fwd_nid %u fwd_txn_id %02x, expected a tracker entry, node %u and txn %02x", c.label,
             snp_op_name(s.op), s.txn, s.fwd_nid, s.fwd_txn, r->node_id, *txn);
      const Txn* t = last(*r, line);
      if (!t || t->first_issue < *from) {
        fail("%s: the read did not complete", c.label);
        return;
      }
      uint32_t want_src = c.final_resp < 0 ? e.cfg.slice_nid : e.rnf[0]->node_id;
      if (t->data_src != want_src)
        fail("%s: CompData from node %u, expected %u", c.label, t->data_src, want_src);
      if (c.final_resp >= 0 && t->rresp != c.fwd_state && !(c.fwd_state == RESP_I && t->rresp == RESP_I))
        fail("%s: CompData %s, expected %s", c.label, resp_name(t->rresp), resp_name(c.fwd_state));
      if (c.final_resp >= 0 && t->dbid != (int)s.txn)
        fail("%s: forwarded CompData DBID %02x, the snoop's TxnID is %02x", c.label, t->dbid, s.txn);
    });

    // Snoop filter after the result pass: the owner by its final state, the reader by what it got
    wait_cycles(50);
    act("", [c, line](Env& e) {
      uint32_t presence = 0;
      int state = 0, owner = -1;
      bool found = e.sf_lookup(line, &presence, &state, &owner);
      for (int k = 0; k < 3; k++) {
        LineState st = e.rnf[k]->state_of(line);
        bool listed = found && (presence >> k & 1);
        if (st != LS_I && !listed)
          fail("%s: RN-F %d holds the line in %s, but the SF does not list it (presence %08x)", c.label, k,
               state_name(st), presence);
        if ((is_unique(st) || st == LS_SD) && (owner != k || (state != SF_UNIQUE && state != SF_OWNED)))
          fail("%s: RN-F %d holds the line in %s, but the SF has state %d owner %d", c.label, k, state_name(st),
               state, owner);
      }
    });
    flush_line(line);
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DCT_EN, 0);
    for (size_t k = 0; k < cases.size(); k++) run_case(env, cases[k], spare_line(env.cfg, 20 + (int)k));
    act("", [this](Env& e) { note("%zu cases, %llu forwarded", cases.size(), (unsigned long long)e.counters["fwd_data"]); });
    set_modes(0, 0);
    finish();
  }
};

// DMT reads with CompAck under load, so that tracker entries and memory TxnIDs are reused
struct DmtCompAckTest : DirectTest {
  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.num_rnf = 8;
    cfg.num_rni = 2;
    cfg.max_outstanding = 12;
    cfg.issue_prob = 0.5;
    cfg.mem_lat_min = 40;
    cfg.mem_lat_max = 60;
    cfg.comp_ack_delay_max = 80;
    cfg.cache_lines = 24;
    cfg.rnf_weights = {{REQ_READ_SHARED, 6}, {REQ_READ_UNIQUE, 4}, {REQ_READ_CLEAN, 2}, {REQ_READ_ONCE, 2},
                       {REQ_READ_NO_SNP, 1}, {REQ_EVICT, 4},       {OP_DROP, 2},        {OP_STORE, 2},
                       {REQ_WRITE_BACK_FULL, 2}};
    cfg.rni_weights = {{REQ_READ_ONCE, 3}, {REQ_READ_NO_SNP, 2}};
    cfg.footprint.clear();
    for (int i = 0; i < 160; i++) cfg.footprint.push_back(region_line(cfg, 5000 + 3 * i));
  }

  std::map<int, int> dbids;

  void build(Env& env) override {
    watch(env);
    for (auto& r : env.rnf)
      r->on_done = [this](const Txn& t) {
        if (t.data_src == t.home && is_read_op(t.op)) return;
        if (is_read_op(t.op) && t.exp_comp_ack) dbids[t.dbid]++;
      };
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DMT_EN, policy_all(EHN_POLICY_NONE));
    act("random reads with slow CompAcks", [this](Env& e) { traffic(e, true); });
    wait_cycles(25000);
    act("", [this](Env& e) {
      traffic(e, false);
      uint64_t reused = 0;
      for (auto& kv : dbids) reused += kv.second > 1;
      note("%llu DMT reads, %llu DMT fills with CompAck, %zu tracker entries used, %llu of them more than once",
           (unsigned long long)e.mem->dmt_reads, (unsigned long long)e.counters["dmt_fills"], dbids.size(),
           (unsigned long long)reused);
      if (e.mem->dmt_reads < 200) fail("only %llu DMT reads", (unsigned long long)e.mem->dmt_reads);
      if (reused < 16) fail("only %llu tracker entries were reused by DMT reads", (unsigned long long)reused);
    });
    set_modes(0, 0);
    finish();
  }
};

// DWT for full and partial writes, with and without CompAck, poisoned data included
struct DwtTest : DirectTest {
  struct Case {
    int op;
    bool ack;
    bool owner;  // an RN-F owns the line dirty
    bool poison;
  };
  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.mem_accept_poison = true;
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DWT_EN, policy_all(EHN_POLICY_NONE));
    std::vector<Case> cases = {
        {REQ_WRITE_UNIQUE_FULL, false, false, false}, {REQ_WRITE_UNIQUE_FULL, true, false, false},
        {REQ_WRITE_NO_SNP_FULL, false, false, false}, {REQ_WRITE_NO_SNP_FULL, true, false, true},
        {REQ_WRITE_UNIQUE_PTL, false, false, false},  {REQ_WRITE_UNIQUE_PTL, true, false, true},
        {REQ_WRITE_NO_SNP_PTL, true, false, false},   {REQ_WRITE_UNIQUE_FULL, true, true, false},
        {REQ_WRITE_UNIQUE_PTL, false, true, false},   {REQ_WRITE_NO_SNP_PTL, true, true, false},
    };
    for (size_t k = 0; k < cases.size(); k++) {
      Case c = cases[k];
      uint64_t line = spare_line(env.cfg, 60 + (int)k);
      auto txn = std::make_shared<int>(-1);
      auto expect = std::make_shared<LineData>();
      auto mask = std::make_shared<uint64_t>(0);
      if (c.owner) take_dirty(0, line);
      act(std::string(req_op_name(c.op)) + (c.ack ? " with CompAck" : "") + (c.owner ? ", owner listed" : "") +
              (c.poison ? ", poisoned" : ""),
          [c, line, txn](Env& e) {
            Requester& w = *e.rni[0];
            *txn = w.issue(c.op, line, c.ack, 0);
            if (c.poison) w.set_write_poison(*txn, 0x81);
          });
      wait_quiet();
      act("", [this, c, line, txn](Env& e) {
        const Txn* t = last(*e.rni[0], line);
        if (!t || t->id != *txn) {
          fail("the write did not complete");
          return;
        }
        bool full = c.op == REQ_WRITE_UNIQUE_FULL || c.op == REQ_WRITE_NO_SNP_FULL;
        bool want_dwt = full || !c.owner;
        if (t->dwt != want_dwt)
          fail("%s %s DWT", req_op_name(c.op), want_dwt ? "did not use" : "used");
        if (t->dwt && t->comp_at <= t->dbid_at) fail("the slice's Comp came before memory's DBIDResp");
        if (c.poison && (e.mem->poison(line) & 0x81) != (0x81 & granules_touched(t->wmask)))
          fail("memory line %llx holds poison %02x, the write carried 81", (unsigned long long)line,
               e.mem->poison(line));
        if (e.rnf[0]->state_of(line) != LS_I) fail("the owner still holds the line after the write");
      });
      if (!c.poison) {
        then("", clean_step({line}));
        act("", [line](Env& e) {
          LineData want = e.refm->current(line);
          if (e.mem->line(line) != want) fail("memory line %llx does not hold the written data", (unsigned long long)line);
        });
      } else {
        act("", [line](Env& e) { e.refm->make_invalid_done(line); });
      }
    }
    act("", [](Env& e) { note("%llu DWT writes", (unsigned long long)e.mem->dwt_writes); });
    set_modes(0, 0);
    finish();
  }
};

// A DMT read returns poison while a write to the line waits in its chain
struct DmtPoisonTest : DirectTest {
  bool gate = false;
  uint64_t read_done_at = 0;
  int read_txn = -1, write_txn = -1;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.accept_data_errors = true;
  }

  void build(Env& env) override {
    watch(env);
    env.mem->read_gate = [this](uint64_t line, uint32_t) { return line != x || gate; };
    env.mem->on_read = [this](uint64_t line, uint32_t, DatFlit* beats) {
      if (line != x) return;
      beats[1].poison = 0x4;
      beats[0].resp_err = ERR_DERR;
      beats[1].resp_err = ERR_DERR;
    };
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DMT_EN, policy_all(EHN_POLICY_NONE));
    act("ReadShared of a line no cache holds; memory holds the data", [this](Env& e) {
      read_txn = e.rnf[0]->issue(REQ_READ_SHARED, x, true, 0);
    });
    wait_cycles(300);
    act("WriteUniqueFull to the line", [this](Env& e) { write_txn = e.rni[0]->issue(REQ_WRITE_UNIQUE_FULL, x, true, 0); });
    wait_cycles(300);
    act("memory answers with poison", [this](Env& e) {
      const Txn* w = e.rni[0]->txn(write_txn);
      if (!w || w->dbid_seen) fail("the write was given a DBID while the DMT read was outstanding");
      gate = true;
    });
    wait_quiet();
    act("", [this](Env& e) {
      const Txn* r = last(*e.rnf[0], x);
      const Txn* w = last(*e.rni[0], x);
      if (!r || r->op != REQ_READ_SHARED || !w || w->op != REQ_WRITE_UNIQUE_FULL) {
        fail("the read or the write did not complete");
        return;
      }
      if (r->data_src != e.cfg.mem_nid) fail("the read's CompData came from node %u, not memory", r->data_src);
      if (r->rpoison != 0x40 || r->rerr_beat[0] != ERR_DERR || r->rerr_beat[1] != ERR_DERR)
        fail("the read got poison %02x RespErr %d/%d, memory sent 40 and DERR on both beats", r->rpoison,
             r->rerr_beat[0], r->rerr_beat[1]);
      if (w->dbid_at <= r->done_at)
        fail("the write got its DBID in cycle %llu, before the read completed in cycle %llu",
             (unsigned long long)w->dbid_at, (unsigned long long)r->done_at);
      gate = false;
      e.mem->on_read = nullptr;
      e.mem->read_gate = nullptr;
    });
    act("ReadOnce after the write", [this](Env& e) {
      // A DMT read passes memory's poison by the slice, so the memory record is not required either way
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_MEM), EHN_ERR_STATUS_VALID);
      e.rni[0]->issue(REQ_READ_ONCE, x, false, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      const Txn* r = last(*e.rni[0], x);
      if (!r || r->op != REQ_READ_ONCE) {
        fail("the ReadOnce did not complete");
        return;
      }
      if (r->rpoison || r->rerr != ERR_OK) fail("the ReadOnce after the write got poison %02x RespErr %d", r->rpoison,
                                                 r->rerr);
    });
    set_modes(0, 0);
    finish();
  }
};

// A DMT read whose ReadReceipt is lost, and a forwarding snoop whose SnpRespFwded is lost: the watchdog logs and
// interrupts, and the entry completes nobody because the data has already reached the requester
struct WatchdogDirectTest : DirectTest {
  const uint32_t limit = 8;
  bool drop_fwded = false;
  uint64_t armed_at = 0;

  // Model every RN-F, because a request to the contained line snoops all of them
  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.num_rnf = NUM_RNF;
    cfg.wdog_limit = limit;
    cfg.fwd_drop_prob = 0;
  }

  // The owner forwards its data and keeps SD, and its SnpRespFwded is lost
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
    note("RN-F 1 forwards line %llx to node %u and its SnpRespFwded is lost", (unsigned long long)line, f.fwd_nid);
    return true;
  }

  // Wait for the interrupt, check the watchdog record and clear it
  void expect_expiry(uint64_t line, const char* what) {
    wait_for(std::string("the watchdog interrupt after ") + what, [](Env& e) { return e.irq(); }, 4 * 256 * limit);
    act("", [this, line](Env& e) {
      note("watchdog interrupt %llu cycles after the request", (unsigned long long)(e.now - armed_at));
      uint64_t addr = e.line_addr(line);
      uint32_t s = EHN_ERR_SRC_WDOG;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)addr);
      e.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, EHN_IRQ_SRC(s));
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, 0);
    });
    wait_apb();
  }

  // A later request to the line completes through the error flow, then the absorbing entry is cleared
  void absorb_and_clear(uint64_t line) {
    act("a ReadOnce of the blocked line completes with NDERR", [line](Env& e) {
      if (e.rni[0]->issue(REQ_READ_ONCE, line, false, 0, true) < 0) fail("ReadOnce not issued");
    });
    wait_quiet();
    drain_within("draining with the absorbing entry", 5000, true);
    act("absorb clear", [](Env& e) {
      program_drain(e, false);
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_TRACKER);
    });
    wait_apb();
  }

  void build(Env& env) override {
    watch(env);
    env.mem->drop_receipt = [this](uint64_t line, uint32_t) { return line == x; };
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DCT_EN | EHN_DIRECT_CTRL_DMT_EN, policy_all(EHN_POLICY_NONE));

    act("DMT ReadShared whose ReadReceipt memory drops", [this](Env& e) {
      armed_at = e.now;
      e.rnf[0]->issue(REQ_READ_SHARED, x, true, 0);
    });
    wait_for("the read's data from memory", [this](Env& e) { return last(*e.rnf[0], x) != nullptr; }, 2000);
    act("", [this](Env& e) {
      const Txn* t = last(*e.rnf[0], x);
      if (t->data_src != e.cfg.mem_nid) fail("the ReadShared was not served by DMT (CompData from node %u)", t->data_src);
      if (e.mem->receipts_dropped != 1) fail("memory dropped %llu ReadReceipts", (unsigned long long)e.mem->receipts_dropped);
    });
    expect_expiry(x, "the lost ReadReceipt");
    absorb_and_clear(x);
    act("", [this](Env& e) { e.mem->drop_receipt = nullptr; });

    act("B takes the other line dirty", [](Env&) {});
    take_dirty(1, y);
    wait_quiet();
    act("C reads it, B forwards and its SnpRespFwded is lost", [this](Env& e) {
      // C's copy stays unlisted, because the result pass never runs
      e.sf_exempt_sets.insert(y & (uint64_t)(e.cfg.sf_sets - 1));
      drop_fwded = true;
      armed_at = e.now;
      e.rnf[2]->issue(REQ_READ_SHARED, y, true, 0);
    });
    wait_for("C's data from B", [this](Env& e) { return last(*e.rnf[2], y) != nullptr; }, 2000);
    act("", [this](Env& e) {
      const Txn* t = last(*e.rnf[2], y);
      if (t->data_src != e.rnf[1]->node_id) fail("C's ReadShared was not forwarded (CompData from node %u)", t->data_src);
    });
    expect_expiry(y, "the lost SnpRespFwded");
    act("the forwarding snoop was unanswered, so the line is contained", [this](Env& e) { e.refm->contain(y); });
    absorb_and_clear(y);
    flush_line(y);

    // Read the flushed line, which no cache holds, from the degraded and fenced set
    act("D reads the flushed line: a broadcast, then the fenced DERR", [this](Env& e) {
      e.rnf[3]->issue(REQ_READ_SHARED, y, true, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      const Txn* t = last(*e.rnf[3], y);
      if (!t) fail("D's ReadShared did not complete");
      if (e.refm->contained_reads != 1 || e.refm->fenced_misses != 1)
        fail("%llu reads of the contained line checked, %llu fenced misses, expected 1 and 1",
             (unsigned long long)e.refm->contained_reads, (unsigned long long)e.refm->fenced_misses);
    });
    flush_line(y);

    // Clear the fence and the degraded set after the flush
    act("fence and degraded set cleared", [this](Env& e) {
      e.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO);
      e.apb.push_write(EHN_DEGRADE_CLEAR, EHN_DEGRADE_CLEAR_GO);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, 0);
      e.refm->clear_containment();
    });
    wait_apb();
    set_modes(0, 0);
    finish();
  }
};

// Direct transfers are not used in a fenced SLC set: a read there comes through the slice poisoned
struct DirectFencedTest : DirectTest {
  static constexpr int TAG_WAY_W = SLC_TAG_ENTRY_W + secded_check_w(SLC_TAG_ENTRY_W);
  static constexpr int TAG_BITS = SLC_TAG_ENTRY_W - 10;
  uint64_t s0 = 0;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    s0 = region_line(cfg, 2600);
  }

  uint64_t in_set(const Env& e, int k) const { return s0 + (uint64_t)k * e.cfg.slc_sets; }

  // Way of the SLC set that holds the line, from the tag RAM model, or -1
  static int slc_way(const Env& e, uint64_t line) {
    int set = (int)(line & (uint64_t)(e.cfg.slc_sets - 1));
    uint64_t tag = line >> __builtin_ctz(e.cfg.slc_sets);
    const Bits& row = e.slct[set & 3]->peek(set >> 2);
    for (int w = 0; w < WAYS; w++) {
      int lo = w * TAG_WAY_W;
      if (row.bit(lo + TAG_BITS + 9) && row.get(lo, TAG_BITS) == tag) return w;
    }
    return -1;
  }

  void expect_read(int rn, uint64_t line, bool fenced, const char* what) {
    act("", [this, rn, line, fenced, what](Env& e) {
      Requester& r = rn >= 0 ? *e.rnf[rn] : *e.rni[0];
      const Txn* t = last(r, line);
      if (!t || !is_read_op(t->op)) {
        fail("%s: the read did not complete", what);
        return;
      }
      if (fenced && (t->data_src != e.cfg.slice_nid || t->rpoison != 0xff || t->rerr != ERR_DERR))
        fail("%s: CompData from node %u with poison %02x and RespErr %d, expected the slice, ff and DERR", what,
             t->data_src, t->rpoison, t->rerr);
      if (!fenced && (t->data_src != e.cfg.mem_nid || t->rpoison || t->rerr != ERR_OK))
        fail("%s: CompData from node %u with poison %02x and RespErr %d, expected DMT from memory", what,
             t->data_src, t->rpoison, t->rerr);
    });
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);

    // RN-I 0 allocates in the SLC (group 1), the RN-Fs allocate nothing (group 0)
    act("modes: DCT, DMT and DWT, RN-Fs allocate nothing", [](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_DIRECT_CTRL, EHN_DIRECT_CTRL_DCT_EN | EHN_DIRECT_CTRL_DMT_EN | EHN_DIRECT_CTRL_DWT_EN);
      e.apb.push_write(EHN_GROUP_POLICY, EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(0) |
                                             EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(1));
      e.apb.push_write(EHN_GROUP_MAP(NUM_RNF), 1u << EHN_GROUP_MAP_SHIFT(NUM_RNF));
      program_drain(e, false);
    });
    wait_apb();

    act("RN-I writes a line into the SLC", [this](Env& e) { e.rni[0]->issue(REQ_WRITE_UNIQUE_FULL, in_set(e, 0), false, 0); });
    wait_quiet();
    act("two bits flipped in its tag", [this](Env& e) {
      uint64_t z = in_set(e, 0);
      int w = slc_way(e, z);
      if (w < 0) {
        fail("line %llx is not in the SLC after a full write from group 1", (unsigned long long)z);
        return;
      }
      int set = (int)(z & (uint64_t)(e.cfg.slc_sets - 1));
      e.slct[set & 3]->upset(set >> 2, w * TAG_WAY_W + SLC_TAG_ENTRY_W);
      e.slct[set & 3]->upset(set >> 2, w * TAG_WAY_W + SLC_TAG_ENTRY_W + 2);
      e.refm->make_invalid_done(z);
    });
    act("a read in the set finds the error and fences the set", [this](Env& e) {
      e.rni[0]->issue(REQ_READ_ONCE, in_set(e, 1), false, 0);
    });
    wait_quiet();
    act("", [](Env& e) {
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, EHN_STATUS_FENCE_ACTIVE);
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_SLC_TAG), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_SLC_TAG), EHN_ERR_STATUS_VALID);
    });
    wait_apb();

    act("ReadShared in the fenced set, which DMT would serve elsewhere", [this](Env& e) {
      e.rnf[0]->issue(REQ_READ_SHARED, in_set(e, 2), true, 0);
    });
    wait_quiet();
    expect_read(0, in_set(env, 2), true, "ReadShared in the fenced set");

    act("an owner in the fenced set, then a read that DCT would serve elsewhere", [](Env&) {});
    act("", [this](Env& e) { e.rnf[1]->issue(REQ_READ_UNIQUE, in_set(e, 3), true, 0); });
    wait_quiet();
    act("", [this](Env& e) {
      uint64_t u = in_set(e, 3);
      if (is_unique(e.rnf[1]->state_of(u))) e.rnf[1]->store(u, true);
      snoops.clear();
      e.rnf[2]->issue(REQ_READ_SHARED, u, true, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      uint64_t u = in_set(e, 3);
      const SnoopSeen* s = first_snoop(1, u);
      if (!s) fail("the owner in the fenced set was not snooped");
      if (s && is_fwd_snoop(s->op)) fail("%s to an owner in a fenced set", snp_op_name(s->op));
      const Txn* t = last(*e.rnf[2], u);
      if (!t || t->data_src != e.cfg.slice_nid) fail("the read of the owned line was not served by the slice");
    });

    act("WriteUniqueFull in the fenced set, which DWT would serve elsewhere", [this](Env& e) {
      e.rnf[3]->issue(REQ_WRITE_UNIQUE_FULL, in_set(e, 4), false, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      const Txn* t = last(*e.rnf[3], in_set(e, 4));
      if (!t) fail("the write did not complete");
      if (t && t->dwt) fail("the write in the fenced set used DWT");
    });

    act("WriteUniquePtl of granules 0 to 3 in the fenced set, which DWT would serve elsewhere", [this](Env& e) {
      int id = e.rnf[3]->issue(REQ_WRITE_UNIQUE_PTL, in_set(e, 6), false, 0);
      if (id < 0) {
        fail("WriteUniquePtl not issued");
        return;
      }
      LineData d;
      for (int i = 0; i < LINE_BYTES; i++) d.b[i] = (uint8_t)(0xa5 ^ i);
      e.rnf[3]->set_write_data(id, d, 0xffffffffull);
    });
    wait_quiet();
    then("", clean_step({in_set(env, 6)}));
    act("", [this](Env& e) {
      uint64_t p = in_set(e, 6);
      const Txn* t = last(*e.rnf[3], p);
      if (!t) fail("the partial write did not complete");
      if (t && t->dwt) fail("the partial write in the fenced set used DWT");
      if (e.mem->poison(p) != 0xf0)
        fail("memory line %llx holds poison %02x after a partial write of granules 0 to 3 in the fenced set, "
             "expected f0", (unsigned long long)p, e.mem->poison(p));
    });

    act("fence cleared", [](Env& e) {
      e.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, 0);
    });
    wait_apb();
    act("ReadShared in the set again", [this](Env& e) { e.rnf[0]->issue(REQ_READ_SHARED, in_set(e, 5), true, 0); });
    wait_quiet();
    expect_read(0, in_set(env, 5), false, "ReadShared after the fence was cleared");
    act("", [](Env& e) {
      for (uint32_t s : {EHN_ERR_SRC_SLC_DATA, EHN_ERR_SRC_MEM, EHN_ERR_SRC_DB})
        e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    set_modes(0, 0);
    finish();
  }
};

// Direct transfers are not used while whole-filter broadcast is selected
struct DirectBroadcastTest : DirectTest {
  uint64_t dmt_before = 0, dwt_before = 0;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.num_rnf = NUM_RNF;
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);
    set_modes(EHN_DIRECT_CTRL_DCT_EN | EHN_DIRECT_CTRL_DMT_EN | EHN_DIRECT_CTRL_DWT_EN,
              policy_all(EHN_POLICY_NONE));
    take_dirty(1, y);
    wait_quiet();
    set_ctrl(EHN_CTRL_BCAST_ALL);

    // Count direct requests from here, because taking the line dirty may have used DMT
    act("ReadShared of a line no cache holds", [this](Env& e) {
      dmt_before = e.mem->dmt_reads;
      dwt_before = e.mem->dwt_writes;
      snoops.clear();
      e.rnf[0]->issue(REQ_READ_SHARED, x, true, 0);
    });
    wait_quiet();
    act("ReadShared of a line held dirty by one cache", [this](Env& e) { e.rnf[2]->issue(REQ_READ_SHARED, y, true, 0); });
    wait_quiet();
    act("WriteUniqueFull of another line", [](Env& e) {
      e.rni[0]->issue(REQ_WRITE_UNIQUE_FULL, spare_line(e.cfg, 3), false, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      for (auto& s : snoops)
        if (is_fwd_snoop(s.op)) fail("%s to RN-F %d under whole-filter broadcast", snp_op_name(s.op), s.rn);
      const Txn* a = last(*e.rnf[0], x);
      const Txn* b = last(*e.rnf[2], y);
      const Txn* w = last(*e.rni[0], spare_line(e.cfg, 3));
      if (!a || a->data_src != e.cfg.slice_nid) fail("the read of the uncached line was not served by the slice");
      if (!b || b->data_src != e.cfg.slice_nid) fail("the read of the dirty line was not served by the slice");
      if (!w || w->dwt) fail("the full write used DWT under whole-filter broadcast");
      if (e.mem->dmt_reads != dmt_before || e.mem->dwt_writes != dwt_before)
        fail("memory saw a direct request under whole-filter broadcast");
    });
    act("broadcast off through the drain handshake", [](Env& e) {
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | EHN_CTRL_BCAST_ALL);
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
      e.apb.push_write(EHN_CTRL, 0);
    });
    wait_apb();
    set_modes(0, 0);
    finish();
  }
};

TestRegistration reg_latency_dct("latency-dct", maker<LatencyDctTest>());
TestRegistration reg_dct_forward("dct-forward", maker<DctForwardTest>());
TestRegistration reg_dmt_compack("dmt-compack", maker<DmtCompAckTest>());
TestRegistration reg_dwt("dwt", maker<DwtTest>());
TestRegistration reg_dmt_poison("dmt-poison-write-waits", maker<DmtPoisonTest>());
TestRegistration reg_wdog_direct("watchdog-direct", maker<WatchdogDirectTest>());
TestRegistration reg_direct_fenced("direct-fenced", maker<DirectFencedTest>());
TestRegistration reg_direct_bcast("direct-broadcast", maker<DirectBroadcastTest>());

}  // namespace

}  // namespace ehn
