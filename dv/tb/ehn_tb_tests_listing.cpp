// Snoop-filter listings and victim-buffer TxnIDs
#include <algorithm>

#include "ehn_tb_direct.h"

namespace ehn {

// A read from a cache that is listed but dropped its copy silently drops the listing
struct ReadDropsListingTest : DirectTest {
  size_t mark = 0;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    cfg.snoop_keep = true;
    cfg.footprint.clear();
    for (int k = 0; k < 6; k++) cfg.footprint.push_back(spare_line(cfg, 10 + k));
  }

  void no_snoop_to(int rn, uint64_t line, const std::string& what) {
    act("", [this, rn, line, what](Env&) {
      for (size_t i = mark; i < snoops.size(); i++)
        if (snoops[i].rn == rn && snoops[i].line == line)
          fail("%s: %s with ret_to_src %d to RN-F %d", what.c_str(), snp_op_name(snoops[i].op), snoops[i].ret_to_src,
               rn);
    });
  }

  // RN-F 1 is listed for the line as owner (UC) or as a sharer beside RN-F 0, drops its copy silently and reads
  // the line with op. A later read by RN-F 2 must not snoop it.
  void run_case(const Config& cfg, int k, bool sharer, int op, int later) {
    uint64_t x = spare_line(cfg, 10 + k);
    std::string name = std::string(sharer ? "sharer" : "owner") + " then " + req_op_name(op);
    act("RN-F 1 listed as " + name + ", then " + req_op_name(later) + " from RN-F 2", [](Env&) {});
    if (sharer) {
      request(0, REQ_READ_SHARED, x);
      expect_state(0, x, LS_UC);
    }
    request(1, REQ_READ_SHARED, x);
    expect_state(1, x, sharer ? LS_SC : LS_UC);
    act("RN-F 1 drops the line silently", [this, x](Env& e) {
      e.rnf[1]->cache().erase(x);
      mark = snoops.size();
    });
    request(1, op, x);
    no_snoop_to(1, x, name + ", the read of RN-F 1");
    request(2, later, x);
    no_snoop_to(1, x, name + ", a later " + req_op_name(later) + " of RN-F 2");
    act("", [this, x, sharer, name, later](Env& e) {
      bool snooped0 = false;
      for (size_t i = mark; i < snoops.size(); i++)
        if (snoops[i].rn == 0 && snoops[i].line == x) snooped0 = true;
      if (sharer && later == REQ_READ_UNIQUE && !snooped0)
        fail("%s: the ReadUnique did not snoop the other sharer, RN-F 0", name.c_str());
      uint8_t want = sharer && later != REQ_READ_UNIQUE ? RESP_SC : RESP_UC;
      const Txn* t = last(*e.rnf[2], x);
      if (!t || t->rresp != want)
        fail("%s: the %s of RN-F 2 was granted %s, expected %s", name.c_str(), req_op_name(later),
             t ? resp_name(t->rresp) : "nothing", resp_name(want));
    });
    flush_line(x);
  }

  void build(Env& env) override {
    watch(env);
    prologue(0);
    int k = 0;
    for (bool sharer : {false, true})
      for (int op : {REQ_READ_ONCE, REQ_READ_NO_SNP}) run_case(env.cfg, k++, sharer, op, REQ_READ_UNIQUE);

    // With DCT on, a stale owner listing would also draw a forwarding snoop
    act("DCT on", [](Env&) {});
    set_modes(EHN_DIRECT_CTRL_DCT_EN, 0);
    for (int op : {REQ_READ_ONCE, REQ_READ_NO_SNP}) run_case(env.cfg, k++, false, op, REQ_READ_SHARED);
    set_modes(0, 0);
    finish();
  }
};

// Victim-buffer entries whose two TxnIDs are both held by absorbing records are not used until the clear
struct VbIdsHeldTest : StepTest {
  static constexpr int SILENT = 1, LATE_READER = 12;
  std::vector<uint64_t> set_lines;
  bool swallow = false;                     // every cache drops back-invalidated lines without an answer
  std::map<uint32_t, uint64_t> unanswered;  // TxnID to line of every unanswered back-invalidation since the clear
  int back_invalidations = 0;
  int seen_before_late = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 13;
    cfg.num_rni = 1;
    cfg.cache_lines = 40;
    cfg.wdog_limit = 2;
    cfg.allow_irq = true;
    for (int k = 0; k < 33; k++) set_lines.push_back(region_line(cfg, 3700 + (uint64_t)k * cfg.sf_sets));
    cfg.footprint = set_lines;
  }

  static bool is_back_invalidation(const SnpFlit& f) { return f.txn_id >= 0x40 && f.txn_id <= 0x4f; }

  void reads(std::vector<std::pair<int, int>> which) {
    act("", [this, which](Env& e) {
      for (auto& w : which)
        if (e.rnf[w.first]->issue(REQ_READ_SHARED, set_lines[w.second], true, 0) < 0)
          fail("ReadShared of set line %d not issued", w.second);
    });
    wait_for("the reads", [this, which](Env& e) {
      for (auto& w : which)
        if (e.rnf[w.first]->busy(set_lines[w.second])) return false;
      return true;
    }, 6000);
  }

  // Poll VB_ABSORBED, then check the address of every record against the back-invalidation it holds
  void expect_absorbed(uint32_t bits) {
    act("", [bits](Env& e) { e.apb.push_poll(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK, bits); });
    wait_apb();
    act("", [this, bits](Env& e) {
      note("VB_ABSORBED reads %04x", bits);
      for (int i = 0; i < 16; i++) {
        if (!(bits >> i & 1)) continue;
        auto it = unanswered.find(0x40u + i);
        if (it == unanswered.end()) {
          fail("VB_ABSORBED bit %d set, but no back-invalidation under TxnID %02x is unanswered", i, 0x40 + i);
          continue;
        }
        uint64_t addr = e.line_addr(it->second);
        e.apb.push_check(EHN_VB_ABSORB_ADDR_LO(i), EHN_VB_ABSORB_ADDR_LO_MASK, (uint32_t)addr);
        e.apb.push_check(EHN_VB_ABSORB_ADDR_HI(i), EHN_VB_ABSORB_ADDR_HI_MASK, (uint32_t)(addr >> 32));
      }
    });
    wait_apb();
  }

  void clear_vb_record() {
    act("", [](Env& e) {
      uint32_t s = EHN_ERR_SRC_VB_WDOG;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 0);
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, 0);
    });
    wait_apb();
  }

  void build(Env& env) override {
    for (auto& r : env.rnf) {
      Requester* rn = r.get();
      rn->snoop_override = [this, rn](const SnpFlit& f) {
        uint64_t line = f.addr >> 3;
        if (is_back_invalidation(f)) {
          back_invalidations++;
          if (unanswered.count(f.txn_id))
            fail("SnpCleanInvalid for line %llx under TxnID %02x, which a record holds", (unsigned long long)line,
                 f.txn_id);
        }
        if (!(is_back_invalidation(f) && swallow) && rn->index != SILENT) return false;
        if (is_back_invalidation(f)) unanswered[f.txn_id] = line;
        rn->cache().erase(line);
        return true;
      };
    }

    prologue(0);
    act("RN-F 1 fills one SF set and then answers no snoop", [](Env&) {});
    for (int k = 0; k < 16; k += 4) reads({{SILENT, k}, {SILENT, k + 1}, {SILENT, k + 2}, {SILENT, k + 3}});
    act("eight new lines of the set; no back-invalidation is answered", [this](Env&) { swallow = true; });
    reads({{4, 16}, {5, 17}, {6, 18}, {7, 19}, {8, 20}, {9, 21}, {10, 22}, {11, 23}});
    expect_absorbed(0x00ff);
    act("eight more", [](Env&) {});
    reads({{4, 24}, {5, 25}, {6, 26}, {7, 27}, {8, 28}, {9, 29}, {10, 30}, {11, 31}});
    expect_absorbed(0xffff);
    clear_vb_record();

    // The tracker watchdog shares WDOG_LIMIT, so raise it through a drain before a read is left to wait
    act("every TxnID held; WDOG_LIMIT raised through a drain", [this](Env& e) {
      swallow = false;
      program_drain(e, true);
      e.apb.push_write(EHN_WDOG_LIMIT, 0xfff);
      e.apb.push_check(EHN_WDOG_LIMIT, ~0u, 0xfff);
      program_drain(e, false);
    });
    wait_apb();

    act("RN-F 12 reads a 17th new line of the set", [this](Env& e) {
      seen_before_late = back_invalidations;
      e.rnf[LATE_READER]->issue(REQ_READ_SHARED, set_lines[32], true, 0);
    });
    wait_cycles(3000);
    act("", [this](Env& e) {
      if (!e.rnf[LATE_READER]->busy(set_lines[32]))
        fail("the 17th read completed while both TxnIDs of every victim-buffer entry are held");
      if (back_invalidations != seen_before_late)
        fail("%d back-invalidations sent while every TxnID is held", back_invalidations - seen_before_late);
    });

    act("late SnpResp I from RN-F 1 under the held TxnID 40", [](Env& e) {
      RspFlit f;
      f.tgt_id = e.cfg.slice_nid;
      f.src_id = e.rnf[SILENT]->node_id;
      f.txn_id = 0x40;
      f.opcode = RSP_SNP_RESP;
      f.resp = RESP_I;
      e.send(CH_RSP, f.pack());
    });
    wait_cycles(100);
    act("", [](Env& e) {
      uint32_t s = EHN_ERR_SRC_PROTO;
      uint32_t info = EHN_PROTO_KIND_RSP << EHN_PROTO_INFO_KIND_SHIFT | (uint32_t)RSP_SNP_RESP << 24 |
                      e.rnf[SILENT]->node_id << 16 | 0x40u << EHN_PROTO_INFO_RSP_TXN_SHIFT | RESP_I;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, 0);
      e.apb.push_check(EHN_ERR_INFO(s), 0xFF7FFFFFu, info);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 0);
      e.apb.push_check(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK, 0xffff);
    });
    wait_apb();

    // Late dirty data under another held TxnID must be dropped, so memory keeps the reference value
    act("late SnpRespData I_PD from RN-F 1 under the held TxnID 49", [](Env& e) {
      for (int beat = 0; beat < 2; beat++) {
        DatFlit d;
        d.tgt_id = e.cfg.slice_nid;
        d.src_id = e.rnf[SILENT]->node_id;
        d.txn_id = 0x49;
        d.opcode = DAT_SNP_RESP_DATA;
        d.resp = RESP_I_PD;
        d.data_id = beat;
        d.be = 0xffffffffu;
        for (int i = 0; i < BEAT_BYTES; i++) d.data[i] = (uint8_t)(0x5a ^ i);
        e.send(CH_DAT, d.pack());
      }
    });
    wait_cycles(100);
    act("", [](Env& e) {
      uint32_t s = EHN_ERR_SRC_PROTO;
      uint32_t info = EHN_PROTO_KIND_DAT << EHN_PROTO_INFO_KIND_SHIFT | (uint32_t)DAT_SNP_RESP_DATA << 24 |
                      0x49u << EHN_PROTO_INFO_DAT_TXN_SHIFT | RESP_I_PD;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_INFO(s), 0xFF7F7F3Fu, info);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 0);
      e.apb.push_check(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK, 0xffff);
    });
    wait_apb();
    act("", [this](Env& e) {
      if (!e.rnf[LATE_READER]->busy(set_lines[32])) fail("the 17th read completed before ABSORB_CLEAR.VICTIM");
    });

    act("ABSORB_CLEAR.VICTIM", [this](Env& e) {
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_VICTIM);
      e.apb.push_check(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK, 0);
      unanswered.clear();
    });
    wait_apb();
    wait_for("the 17th read", [this](Env& e) { return !e.rnf[LATE_READER]->busy(set_lines[32]); }, 4000);
    wait_quiet();
    act("", [this](Env&) {
      if (back_invalidations == seen_before_late) fail("the 17th read sent no back-invalidation after the clear");
    });
    epilogue();
  }
};

TestRegistration reg_read_drops_listing("read-drops-listing", maker<ReadDropsListingTest>());
TestRegistration reg_vb_ids_held("vb-ids-held", maker<VbIdsHeldTest>());

}  // namespace ehn
