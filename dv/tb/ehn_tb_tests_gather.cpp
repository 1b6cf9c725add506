// Snoop data gather tests
#include <algorithm>
#include <cstring>

#include "ehn_tb_direct.h"

namespace ehn {
namespace {

// Way of the SF row that holds the line, or -1
int sf_row_way(Env& env, uint64_t line) {
  int set_w = __builtin_ctz(env.cfg.sf_sets);
  uint64_t set = line & (env.cfg.sf_sets - 1);
  const Bits& row = env.sf[set & 3]->peek((int)(set >> 2));
  for (int w = 0; w < WAYS; w++) {
    int lo = w * SF_WAY_W;
    if (row.get(lo + 37 + SF_TAG_W, 2) != SF_INVALID && row.get(lo + 37, SF_TAG_W) == line >> set_w) return w;
  }
  return -1;
}

DatFlit snoop_beat(uint32_t src, const SnpFlit& f, int opcode, uint8_t resp, int beat, const LineData& data) {
  DatFlit d;
  d.tgt_id = f.src_id;
  d.src_id = src;
  d.txn_id = f.txn_id;
  d.opcode = opcode;
  d.resp = resp;
  d.data_id = beat;
  d.be = 0xffffffffu;
  std::memcpy(d.data, data.b + 32 * beat, BEAT_BYTES);
  return d;
}

LineData pattern_line(uint8_t seed) {
  LineData l;
  for (int i = 0; i < LINE_BYTES; i++) l.b[i] = (uint8_t)(seed ^ (i * 37));
  return l;
}

}  // namespace

// Snoop answers that the test scripts, and flits that it sends at a given cycle
struct ScriptedSnoopTest : DirectTest {
  struct Scripted {
    int rn;
    bool data;
    uint8_t resp;
    bool seen = false;
    Bits beats[2];
  };
  struct Timed {
    uint64_t at;
    Chan ch;
    Bits flit;
  };
  struct Beat {
    int answer;  // index among the data answers of the script
    int beat;
  };
  uint64_t armed_line = ~0ull;
  std::vector<Scripted> script;
  std::vector<Beat> plan;
  int spacing = 1;
  std::vector<Timed> timed;

  // Answer the next snoops of the line as listed. Once every data answer has been decided, its beats leave in
  // the order of the plan, one every spacing cycles. The default plan takes turns: beat 0 of every data answer
  // in list order, then beat 1.
  void arm(uint64_t line, std::vector<Scripted> answers, std::vector<Beat> order = {}, int gap = 1) {
    act("", [this, line, answers, order, gap](Env&) {
      armed_line = line;
      script = answers;
      plan = order;
      spacing = gap;
      int n = 0;
      for (auto& a : answers) n += a.data;
      if (plan.empty())
        for (int b = 0; b < 2; b++)
          for (int k = 0; k < n; k++) plan.push_back({k, b});
    });
  }

  void check_script_done() {
    act("", [this](Env&) {
      for (auto& s : script)
        if (!s.seen) fail("RN-F %d was not snooped for line %llx", s.rn, (unsigned long long)armed_line);
      armed_line = ~0ull;
      script.clear();
    });
  }

  void send_at(uint64_t at, Chan ch, const Bits& flit) { timed.push_back({at, ch, flit}); }

  bool answer(Env& env, Requester& rn, const SnpFlit& f) override {
    uint64_t line = f.addr >> 3;
    if (line != armed_line) return false;
    auto it = std::find_if(script.begin(), script.end(), [&rn](const Scripted& s) { return s.rn == rn.index; });
    if (it == script.end()) return false;
    if (it->seen) {
      fail("RN-F %d snooped twice for line %llx", rn.index, (unsigned long long)line);
      return true;
    }
    it->seen = true;

    // Take the scripted answer, which must be legal for the snoop and the cache's state
    LineState st = rn.state_of(line);
    const SnpAnswer* pick = nullptr;
    auto legal = legal_snoop_answers(f.opcode, st, f.ret_to_src);
    for (auto& a : legal)
      if (a.data == it->data && a.resp == it->resp) pick = &a;
    if (!pick) {
      fail("RN-F %d in %s cannot answer %s (ret_to_src %u) with %s %s", rn.index, state_name(st),
           snp_op_name(f.opcode), f.ret_to_src, it->data ? "SnpRespData" : "SnpResp", resp_name(it->resp));
      return true;
    }
    LineData data;
    if (st != LS_I) data = rn.cache().at(line).data;
    if (pick->next == LS_I) {
      rn.cache().erase(line);
    } else {
      rn.cache().at(line).state = pick->next;
    }
    env.refm->snoop_answer(line, f.txn_id, f.opcode, rn.index, pick->data, pick->resp);
    note("RN-F %d: %s txn %02x ret_to_src %u in %s, answers %s %s", rn.index, snp_op_name(f.opcode), f.txn_id,
         f.ret_to_src, state_name(st), it->data ? "SnpRespData" : "SnpResp", resp_name(it->resp));

    if (!it->data) {
      RspFlit r;
      r.tgt_id = f.src_id;
      r.src_id = rn.node_id;
      r.txn_id = f.txn_id;
      r.opcode = RSP_SNP_RESP;
      r.resp = it->resp;
      env.send(CH_RSP, r.pack());
      return true;
    }
    for (int b = 0; b < 2; b++) it->beats[b] = snoop_beat(rn.node_id, f, DAT_SNP_RESP_DATA, it->resp, b, data).pack();

    // Send the beats once every data answer is decided
    std::vector<Scripted*> data_answers;
    for (auto& s : script) {
      if (s.data && !s.seen) return true;
      if (s.data) data_answers.push_back(&s);
    }
    for (size_t i = 0; i < plan.size(); i++)
      send_at(env.now + i * spacing, CH_DAT, data_answers[plan[i].answer]->beats[plan[i].beat]);
    return true;
  }

  bool step(Env& env) override {
    for (size_t i = 0; i < timed.size();) {
      if (timed[i].at <= env.now) {
        env.send(timed[i].ch, timed[i].flit);
        timed.erase(timed.begin() + (long)i);
      } else {
        i++;
      }
    }
    return DirectTest::step(env);
  }

  void expect_grant(int rn, uint64_t line, uint8_t resp, const char* what) {
    act("", [this, rn, line, resp, what](Env& e) {
      const Txn* t = last(*e.rnf[rn], line);
      if (!t) {
        fail("%s: RN-F %d has no completed request to line %llx", what, rn, (unsigned long long)line);
        return;
      }
      if (t->rresp != resp)
        fail("%s: RN-F %d granted %s, expected %s", what, rn, resp_name(t->rresp), resp_name(resp));
      if (t->rerr != ERR_OK || t->rpoison)
        fail("%s: RN-F %d read with RespErr %d and poison %02x", what, rn, t->rerr, t->rpoison);
    });
  }

  // Send a read from an RN-F and wait until the slice is quiet
  void read(int rn, int op, uint64_t line) {
    act(std::string("RN-F ") + std::to_string(rn) + " sends " + req_op_name(op),
        [rn, op, line](Env& e) { e.rnf[rn]->issue(op, line, op != REQ_READ_ONCE && op != REQ_READ_NO_SNP, 0); });
    wait_quiet();
  }
};

// Two snoop data answers whose beats interleave, in a degraded set and under whole-filter broadcast
struct SnoopDataInterleaveTest : ScriptedSnoopTest {
  uint64_t degraded_set = 0;
  uint64_t line_dirty = 0, line_clean = 0, line_filler = 0, line_shared = 0, line_single = 0;
  size_t mark = 0;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    idle_link(cfg);
    cfg.num_rnf = NUM_RNF;
    cfg.num_rni = 9;
    cfg.snoop_keep = true;
    line_dirty = region_line(cfg, 3300 + (uint64_t)cfg.sf_sets);
    line_clean = region_line(cfg, 3300 + 2 * (uint64_t)cfg.sf_sets);
    line_filler = region_line(cfg, 3300 + 3 * (uint64_t)cfg.sf_sets);
    line_shared = spare_line(cfg, 5);
    line_single = spare_line(cfg, 6);
    degraded_set = line_dirty & (cfg.sf_sets - 1);
    cfg.footprint = {line_dirty, line_clean, line_filler, line_shared, line_single};
  }

  void expect_states(uint64_t line, std::vector<std::pair<int, LineState>> want) {
    for (auto& w : want) expect_state(w.first, line, w.second);
  }

  void degraded_owner_sd() {
    uint64_t x = line_dirty;
    take_dirty(8, x);
    wait_quiet();

    // Upset two bits of the line's SF entry and let a read of another line in the set find them
    act("double-bit error in the SF entry of the line held UD by RN-F 8", [this, x](Env& e) {
      int w = sf_row_way(e, x);
      if (w < 0) {
        fail("no SF way holds line %llx", (unsigned long long)x);
        return;
      }
      e.sf_exempt_sets.insert(degraded_set);
      e.sf[degraded_set & 3]->upset((int)(degraded_set >> 2), w * SF_WAY_W + 8);
      e.sf[degraded_set & 3]->upset((int)(degraded_set >> 2), w * SF_WAY_W + 21);
      e.rni[0]->issue(REQ_READ_ONCE, line_filler, false, 0);
    });
    wait_quiet();
    act("", [](Env& e) { expect_record(e, EHN_ERR_SRC_SF, EHN_ERR_SEV_UNCORR, false, 0, 0, 0); });
    wait_apb();

    arm(x, {{8, true, RESP_SD}});
    read(5, REQ_READ_SHARED, x);
    check_script_done();
    expect_grant(5, x, RESP_SC, "degraded set, ReadShared of a UD line");
    expect_states(x, {{8, LS_SD}, {5, LS_SC}});

    arm(x, {{8, true, RESP_SD}, {5, true, RESP_I}});
    read(11, REQ_READ_NOT_SHARED_DIRTY, x);
    check_script_done();
    expect_grant(11, x, RESP_SC, "degraded set, SD owner and a sharer answer with data, beats interleaved");
    expect_states(x, {{8, LS_SD}, {5, LS_I}, {11, LS_SC}});
  }

  void degraded_two_sharers() {
    uint64_t x = line_clean;
    read(2, REQ_READ_SHARED, x);
    expect_grant(2, x, RESP_UC, "degraded set, ReadShared of an uncached line");
    arm(x, {{2, true, RESP_SC}});
    read(3, REQ_READ_SHARED, x);
    check_script_done();
    expect_grant(3, x, RESP_SC, "degraded set, ReadShared of a UC line");

    arm(x, {{3, true, RESP_SC}, {2, true, RESP_I}});
    read(9, REQ_READ_SHARED, x);
    check_script_done();
    expect_grant(9, x, RESP_SC, "degraded set, two sharers answer with data, beats interleaved");
    expect_states(x, {{3, LS_SC}, {2, LS_I}, {9, LS_SC}});
  }

  // Sweep the order and spacing of the four beats: a sharer that keeps SC (answer 0) and one that drops (answer 1)
  void degraded_sweep() {
    uint64_t x = line_clean;
    const std::vector<std::vector<int>> senders = {{0, 1, 0, 1}, {0, 1, 1, 0}, {1, 0, 0, 1}, {1, 0, 1, 0}};
    int round = 0;
    for (int gap = 1; gap <= 2; gap++)
      for (auto& order : senders)
        for (int first = 0; first < 4; first++) {
          int keeper = 12 + round % 3, dropper = 16 + round % 5, reader = 22 + round % 7;
          std::vector<Beat> plan;
          int next[2] = {first & 1, first >> 1};
          for (int who : order) {
            plan.push_back({who, next[who]});
            next[who] ^= 1;
          }
          char label[160];
          std::snprintf(label, sizeof label, "sweep %d: RN-F %d keeps SC, RN-F %d drops, beats %d.%d %d.%d %d.%d %d.%d "
                        "every %d cycles", round, keeper, dropper, plan[0].answer, plan[0].beat, plan[1].answer,
                        plan[1].beat, plan[2].answer, plan[2].beat, plan[3].answer, plan[3].beat, gap);
          act(label, [](Env&) {});
          read(keeper, REQ_READ_SHARED, x);
          arm(x, {{keeper, true, RESP_SC}});
          read(dropper, REQ_READ_SHARED, x);
          check_script_done();
          arm(x, {{keeper, true, RESP_SC}, {dropper, true, RESP_I}}, plan, gap);
          read(reader, REQ_READ_SHARED, x);
          check_script_done();
          expect_grant(reader, x, RESP_SC, "degraded set, sweep of the beat order");
          expect_states(x, {{keeper, LS_SC}, {dropper, LS_I}, {reader, LS_SC}});
          flush_line(x);
          round++;
        }
  }

  void broadcast_sharers() {
    uint64_t x = line_shared, s = line_single;
    act("whole-filter broadcast on through the drain handshake", [](Env&) {});
    set_ctrl(EHN_CTRL_BCAST_ALL);

    // Make RN-F 2 and RN-F 3 sharers of both lines
    for (uint64_t l : {x, s}) {
      read(2, REQ_READ_SHARED, l);
      expect_grant(2, l, RESP_UC, "broadcast, ReadShared of an uncached line");
      arm(l, {{2, true, RESP_SC}});
      read(3, REQ_READ_SHARED, l);
      check_script_done();
      expect_grant(3, l, RESP_SC, "broadcast, ReadShared of a UC line");
    }

    // Both answer SnpOnce with data, then SnpClean or SnpShared with data
    arm(x, {{2, true, RESP_SC}, {3, true, RESP_SC}});
    act("RN-I 8 sends ReadOnce", [x](Env& e) { e.rni[8]->issue(REQ_READ_ONCE, x, false, 0); });
    wait_quiet();
    check_script_done();
    arm(x, {{3, true, RESP_SC}, {2, true, RESP_SC}});
    read(4, REQ_READ_SHARED, x);
    check_script_done();
    expect_grant(4, x, RESP_SC, "broadcast, two sharers answer with data, beats interleaved");

    // Leave RN-F 2 the only holder of the other line, in SC
    arm(s, {{2, true, RESP_SC}, {3, false, RESP_I}});
    act("RN-I 8 sends ReadOnce; RN-F 3 drops its copy", [s](Env& e) { e.rni[8]->issue(REQ_READ_ONCE, s, false, 0); });
    wait_quiet();
    check_script_done();
    expect_states(s, {{2, LS_SC}, {3, LS_I}});

    act("whole-filter broadcast off through the drain handshake", [](Env& e) {
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | EHN_CTRL_BCAST_ALL);
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ);
      e.apb.push_write(EHN_CTRL, 0);
    });
    wait_apb();

    // Check that the ReadUnique invalidates all three sharers, none of them as owner
    act("", [this](Env&) { mark = snoops.size(); });
    read(5, REQ_READ_UNIQUE, x);
    act("", [this, x](Env& e) {
      std::set<int> seen;
      for (size_t i = mark; i < snoops.size(); i++) {
        const SnoopSeen& q = snoops[i];
        if (q.line != x) continue;
        seen.insert(q.rn);
        if (q.op != SNP_UNIQUE || q.ret_to_src)
          fail("ReadUnique of a line shared by RN-F 2, 3 and 4: %s with ret_to_src %d to RN-F %d", snp_op_name(q.op),
               q.ret_to_src, q.rn);
      }
      std::string got;
      for (int r : seen) got += " " + std::to_string(r);
      if (seen != std::set<int>{2, 3, 4})
        fail("ReadUnique of a line shared by RN-F 2, 3 and 4 snooped:%s", got.c_str());
      for (int r : {2, 3, 4})
        if (e.rnf[r]->state_of(x) != LS_I) fail("RN-F %d still holds the line after the ReadUnique", r);
    });
    expect_grant(5, x, RESP_UC, "ReadUnique of a shared line");

    // A line with one sharer left is shared, so ReadNotSharedDirty snoops nobody
    act("", [this](Env&) { mark = snoops.size(); });
    read(6, REQ_READ_NOT_SHARED_DIRTY, s);
    act("", [this, s](Env&) {
      for (size_t i = mark; i < snoops.size(); i++) {
        const SnoopSeen& q = snoops[i];
        if (q.line == s)
          fail("ReadNotSharedDirty of a line shared by RN-F 2 alone: %s with ret_to_src %d to RN-F %d",
               snp_op_name(q.op), q.ret_to_src, q.rn);
      }
    });
    expect_grant(6, s, RESP_SC, "ReadNotSharedDirty of a line with one sharer");
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);
    act("degraded set: SD owner and a sharer", [](Env&) {});
    degraded_owner_sd();
    act("degraded set: two clean sharers", [](Env&) {});
    degraded_two_sharers();
    flush_line(line_clean);
    degraded_sweep();
    act("whole-filter broadcast: two sharers", [](Env&) {});
    broadcast_sharers();
    finish();
  }

  void after_flush(Env& env) override { env.apb.push_write(EHN_DEGRADE_CLEAR, EHN_DEGRADE_CLEAR_GO); }
};

// A snoop data beat that the slice refuses, followed by the owner's legal answer, swept over the beat timing
struct SnoopDataRefusedBeatTest : ScriptedSnoopTest {
  struct Round {
    bool stray;    // the refused beat is SnpRespData from an I/O node that was not snooped
    int bad_beat;  // data_id of the refused beat
    int first;     // legal beat sent first
    int gap;       // cycles from the refused beat to the first legal beat
    int wdelay;    // cycles from CompDBIDResp to the writer's data
  };
  std::vector<Round> rounds;
  Round cur{};
  bool armed = false;
  uint32_t bad_txn = 0;
  uint64_t line = 0;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    idle_link(cfg);
    cfg.num_rni = 2;
    line = spare_line(cfg, 7);
    cfg.footprint = {line};
    for (int stray = 0; stray < 2; stray++)
      for (int bad_beat = 1; bad_beat >= 0; bad_beat--)
        for (int first = 0; first < 2; first++)
          for (int wdelay : {2, 4})
            for (int gap = 2; gap <= 7; gap++) rounds.push_back({stray != 0, bad_beat, first, gap, wdelay});
  }

  bool answer(Env& env, Requester& rn, const SnpFlit& f) override {
    uint64_t l = f.addr >> 3;
    if (!armed || l != line || rn.index != 1) return false;
    armed = false;
    if (f.opcode != SNP_CLEAN_INVALID || f.ret_to_src) {
      fail("WriteUniquePtl of a UD line: %s with ret_to_src %u to the owner", snp_op_name(f.opcode), f.ret_to_src);
      return true;
    }
    LineData data = rn.cache().at(l).data;
    rn.cache().erase(l);
    env.refm->snoop_answer(l, f.txn_id, f.opcode, rn.index, true, RESP_I_PD);
    bad_txn = f.txn_id;

    // Refused beat now, then the legal answer a few cycles later
    LineData junk = pattern_line(0xa5);
    DatFlit bad;
    if (cur.stray) {
      bad = snoop_beat(env.rni[0]->node_id, f, DAT_SNP_RESP_DATA, RESP_I_PD, cur.bad_beat, junk);
    } else {
      bad = snoop_beat(rn.node_id, f, DAT_SNP_RESP_DATA_PTL, RESP_SC, cur.bad_beat, junk);
    }
    env.send(CH_DAT, bad.pack());
    for (int k = 0; k < 2; k++) {
      int beat = cur.first ^ k;
      DatFlit legal = snoop_beat(rn.node_id, f, DAT_SNP_RESP_DATA, RESP_I_PD, beat, data);
      send_at(env.now + cur.gap + k, CH_DAT, legal.pack());
    }
    return true;
  }

  void round(int k) {
    const Round r = rounds[k];
    char label[160];
    std::snprintf(label, sizeof label, "round %d: %s beat %d, legal beat %d first after %d cycles, write data after %d",
                  k, r.stray ? "SnpRespData from RN-I 0" : "SnpRespDataPtl SC from the owner", r.bad_beat, r.first,
                  r.gap, r.wdelay);
    take_dirty(1, line);
    wait_quiet();
    act(label, [this, r](Env& e) {
      cur = r;
      armed = true;
      e.rni[1]->wdata_delay = [r](const Txn&) { return r.wdelay; };
      int id = e.rni[1]->issue(REQ_WRITE_UNIQUE_PTL, line, false, 0);
      if (id < 0) {
        fail("WriteUniquePtl not issued");
        return;
      }
      e.rni[1]->set_write_data(id, pattern_line(0x3c), 0x00ff00ff00ff00ffull);
    });
    wait_quiet();

    // Check the protocol record of the refused beat
    act("", [this, r](Env& e) {
      if (armed) {
        fail("the owner was not snooped");
        return;
      }
      uint32_t op = r.stray ? DAT_SNP_RESP_DATA : DAT_SNP_RESP_DATA_PTL;
      uint32_t resp = r.stray ? RESP_I_PD : RESP_SC;
      uint32_t info = EHN_PROTO_KIND_DAT << EHN_PROTO_INFO_KIND_SHIFT | op << 24 |
                      (bad_txn & EHN_PROTO_INFO_DAT_TXN_MASK) << EHN_PROTO_INFO_DAT_TXN_SHIFT |
                      (uint32_t)r.bad_beat << 6 | resp;
      uint32_t s = EHN_ERR_SRC_PROTO;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, 0);
      e.apb.push_check(EHN_ERR_INFO(s), 0xFF7F7F7Fu, info);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 0);
    });
    wait_apb();

    // Read the line back: the owner's data under the writer's bytes
    act("", [this](Env& e) { e.rni[0]->issue(REQ_READ_ONCE, line, false, 0); });
    wait_quiet();
    act("", [this, k](Env& e) {
      const Txn* t = last(*e.rni[0], line);
      if (!t || t->done_at < e.now - 2000) {
        fail("round %d: the ReadOnce did not complete", k);
        return;
      }
      if (t->rerr != ERR_OK || t->rpoison) fail("round %d: ReadOnce with RespErr %d and poison %02x", k, t->rerr,
                                                t->rpoison);
    });
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);
    for (int k = 0; k < (int)rounds.size(); k++) round(k);
    act("", [this](Env&) { note("%zu timings passed", rounds.size()); });
    finish();
  }
};

TestRegistration reg_snoop_data_interleave("snoop-data-interleave", maker<SnoopDataInterleaveTest>());
TestRegistration reg_snoop_data_refused_beat("snoop-data-refused-beat", maker<SnoopDataRefusedBeatTest>());

}  // namespace ehn
