// Lost responses and protocol records

#include <algorithm>

#include "ehn_tb_watchdog.h"

namespace ehn {

namespace {

uint32_t proto_compack_info(uint32_t src, uint32_t txn) {
  return 3u << 28 | (uint32_t)RSP_COMP_ACK << 24 | src << 16 | txn << 8;
}

constexpr uint32_t PROTO_RSP_MASK = 0xFF7FFF00u;

void send_comp_ack(Env& e, uint32_t src, uint32_t txn) {
  RspFlit f;
  f.tgt_id = e.cfg.slice_nid;
  f.src_id = src;
  f.txn_id = txn;
  f.opcode = RSP_COMP_ACK;
  e.send(CH_RSP, f.pack());
}

// Check a protocol record (address zero), then clear it
void expect_proto(Env& e, uint32_t info_mask, uint32_t info) {
  uint32_t s = EHN_ERR_SRC_PROTO;
  e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
  e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, 0);
  e.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, 0);
  e.apb.push_check(EHN_ERR_INFO(s), info_mask, info);
  e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
  e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 0);
}

int dataless_answer(const std::vector<SnpAnswer>& answers) {
  for (size_t i = 0; i < answers.size(); i++)
    if (!answers[i].data) return (int)i;
  return -1;
}

}  // namespace

// A snoop response dropped for a header parity error, the watchdog expiry that follows, and the clear
struct WatchdogLostSnoopTest : WatchdogStepTest {
  uint64_t line = 0;
  bool corrupt_armed = false;
  int lost_txn = -1;
  uint64_t issued_at = 0, done_before = 0;

  // Model every RN-F, because a request to the contained line snoops all of them
  void configure(Config& cfg) override {
    WatchdogStepTest::configure(cfg);
    cfg.num_rnf = NUM_RNF;
    line = spare_line(cfg, 4);
  }

  void issue(Requester* r, int op, bool ack, bool error) {
    if (r->issue(op, line, ack, 0, error) < 0) fail("RN %u: %s not issued", r->node_id, req_op_name(op));
  }

  void build(Env& env) override {
    Requester* holder = env.rnf[3].get();
    Requester* other = env.rnf[4].get();
    Requester* io = env.rni[0].get();

    holder->snoop_pick = [this](const SnpFlit& f, const std::vector<SnpAnswer>& answers) {
      return (f.addr >> 3) == line ? dataless_answer(answers) : -1;
    };
    env.corrupt_in = [this, holder](Chan ch, const Bits& payload) -> uint32_t {
      if (ch != CH_RSP || !corrupt_armed) return 0;
      RspFlit f = RspFlit::unpack(payload);
      if (f.src_id != holder->node_id || f.opcode != RSP_SNP_RESP) return 0;
      corrupt_armed = false;
      lost_txn = (int)f.txn_id;
      return 1u;
    };

    prologue(0);
    act("the holder reads the line", [this, holder](Env&) { issue(holder, REQ_READ_SHARED, true, false); });
    wait_for("the holder's read", [this, holder](Env&) { return !holder->busy(line); }, 2000);
    act("traffic starts", [this](Env& e) { traffic(e, true); });
    wait_cycles(2000);

    act("CleanInvalid; the holder's SnpResp is dropped for header parity", [this, other](Env& e) {
      done_before = completed(e);
      corrupt_armed = true;
      issue(other, REQ_CLEAN_INVALID, false, true);
      issued_at = e.now;
    });
    wait_for("the dropped SnpResp", [this](Env&) { return lost_txn >= 0; }, 2000);
    wait_cycles(50);
    act("link record: fatal, RSP chunk 0, the snoop's TxnID", [this](Env& e) {
      uint32_t s = EHN_ERR_SRC_LINK;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_SEV_MASK << EHN_ERR_STATUS_SEV_SHIFT,
                       EHN_ERR_STATUS_VALID | EHN_ERR_SEV_FATAL << EHN_ERR_STATUS_SEV_SHIFT);
      e.apb.push_check(EHN_ERR_INFO(s),
                       EHN_LINK_INFO_CHUNKS_MASK << EHN_LINK_INFO_RSP_SHIFT | EHN_LINK_INFO_TXN_MASK << EHN_LINK_INFO_TXN_SHIFT,
                       1u << EHN_LINK_INFO_RSP_SHIFT | (uint32_t)lost_txn << EHN_LINK_INFO_TXN_SHIFT);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, 0);
    });
    wait_apb();

    wait_for("the watchdog interrupt", [](Env& e) { return e.irq(); }, 4 * 256 * limit);
    act("watchdog record; the line is contained", [this](Env& e) {
      e.refm->contain(line);
      expect_watchdog_record(e, line, issued_at, "CleanInvalid");
    });
    wait_apb();
    wait_for("Comp I NDERR to the CleanInvalid", [this, other](Env&) { return !other->busy(line); }, 400);

    act("three new requests to the line", [this, holder, other, io](Env&) {
      issue(holder, REQ_READ_SHARED, true, true);
      issue(other, REQ_READ_UNIQUE, true, true);
      issue(io, REQ_WRITE_UNIQUE_FULL, false, true);
    });
    wait_for("the new requests complete with NDERR", [this, holder, other, io](Env&) {
      return !holder->busy(line) && !other->busy(line) && !io->busy(line);
    }, 400);
    wait_cycles(3000);
    act("other lines served", [this](Env& e) {
      uint64_t n = completed(e) - done_before;
      note("%llu requests completed since the CleanInvalid", (unsigned long long)n);
      if (n < 100) fail("only %llu requests completed around the expired entry", (unsigned long long)n);
      check_error_records(e, 0);
    });
    wait_apb();

    act("traffic stops", [this](Env& e) { traffic(e, false); });
    wait_for("requesters idle", [](Env& e) { return e.quiesced(); }, 20000);
    drain_within("draining with the absorbing entry", 5000, true);
    act("drain request cleared; absorb clear", [](Env& e) {
      program_drain(e, false);
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_TRACKER);
    });
    wait_apb();
    act("ReadUnique after the clear", [this, other](Env&) { issue(other, REQ_READ_UNIQUE, true, false); });
    wait_for("the ReadUnique", [this, other](Env&) { return !other->busy(line); }, 4000);
    act("the ReadUnique snooped every other RN-F and got the fenced DERR", [](Env& e) {
      if (e.refm->contained_reads != 1 || e.refm->fenced_misses != 1)
        fail("%llu reads of the contained line checked, %llu fenced misses, expected 1 and 1",
             (unsigned long long)e.refm->contained_reads, (unsigned long long)e.refm->fenced_misses);
    });
    act("traffic again", [this](Env& e) { traffic(e, true); });
    wait_cycles(3000);
    epilogue();
  }
};

// CompAcks that no entry expects, each dropped and logged
struct StrayCompAckTest : StepTest {
  uint64_t held = 0;
  bool hold = false;
  int held_entry = -1;
  int write_txn = -1, write_dbid = -1;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    for (int i = 0; i < 60; i++) cfg.footprint.push_back(region_line(cfg, 200 + 29 * i));
    cfg.num_rnf = 4;
    cfg.num_rni = 2;
    cfg.max_outstanding = 3;
    cfg.issue_prob = 0.2;
    cfg.comp_ack_delay_max = 0;
    cfg.allow_irq = true;
  }

  // Hold the memory read of one line, and report the tracker entry named by its TxnID
  void hold_read(uint64_t line) {
    act("", [this, line](Env&) {
      held = line;
      hold = true;
      held_entry = -1;
    });
  }

  void check_and_clear(const std::string& what, uint32_t src_nid, std::function<int()> txn) {
    wait_cycles(40);
    act(what + ": protocol record", [src_nid, txn](Env& e) {
      expect_proto(e, PROTO_RSP_MASK, proto_compack_info(src_nid, (uint32_t)txn()));
    });
    wait_apb();
  }

  void build(Env& env) override {
    Requester* f2 = env.rnf[2].get();
    Requester* f3 = env.rnf[3].get();
    Requester* io = env.rni[1].get();
    uint64_t l3 = spare_line(env.cfg, 5), l4 = spare_line(env.cfg, 6), l5 = spare_line(env.cfg, 7);

    env.mem->read_gate = [this](uint64_t line, uint32_t txn) {
      if (!hold || line != held) return true;
      held_entry = (int)txn;
      return false;
    };
    io->wdata_delay = [l5](const Txn& t) { return t.line == l5 ? 200 : -1; };
    io->rsp_take = [this, &env, io](const RspFlit& f) {
      if ((int)f.txn_id == write_txn && f.opcode == RSP_COMP_DBID_RESP && write_dbid < 0) {
        write_dbid = (int)f.dbid;
        send_comp_ack(env, io->node_id, f.dbid);
      }
      return false;
    };

    prologue(0);

    act("CompAck to TxnID 0xc5, which names no tracker entry", [f2](Env& e) { send_comp_ack(e, f2->node_id, 0xc5); });
    check_and_clear("no entry", f2->node_id, [] { return 0xc5; });

    act("CompAck to free entry 0x07", [f2](Env& e) { send_comp_ack(e, f2->node_id, 0x07); });
    check_and_clear("free entry", f2->node_id, [] { return 0x07; });

    hold_read(l3);
    act("ReadOnce without CompAck held at memory", [io, l3](Env&) {
      if (io->issue(REQ_READ_ONCE, l3, false, 0) < 0) fail("ReadOnce not issued");
    });
    wait_for("the held read", [this](Env&) { return held_entry >= 0; }, 2000);
    act("CompAck to the ReadOnce's entry", [this, io](Env& e) { send_comp_ack(e, io->node_id, (uint32_t)held_entry); });
    check_and_clear("request without exp_comp_ack", io->node_id, [this] { return held_entry; });
    act("read released", [this](Env&) { hold = false; });
    wait_for("the ReadOnce completes", [io, l3](Env&) { return !io->busy(l3); }, 2000);

    hold_read(l4);
    act("ReadShared held at memory", [f2, l4](Env&) {
      if (f2->issue(REQ_READ_SHARED, l4, true, 0) < 0) fail("ReadShared not issued");
    });
    wait_for("the held read", [this](Env&) { return held_entry >= 0; }, 2000);
    act("CompAck to the ReadShared's entry from another node", [this, f3](Env& e) {
      send_comp_ack(e, f3->node_id, (uint32_t)held_entry);
    });
    check_and_clear("wrong node", f3->node_id, [this] { return held_entry; });
    act("read released", [this](Env&) { hold = false; });
    wait_for("the ReadShared completes", [f2, l4](Env&) { return !f2->busy(l4); }, 2000);
    wait_cycles(40);
    act("its own CompAck is taken", [](Env& e) { check_error_records(e, 0); });
    wait_apb();

    act("WriteUniqueFull with CompAck, acknowledged before its data", [this, io, l5](Env&) {
      write_txn = io->issue(REQ_WRITE_UNIQUE_FULL, l5, true, 0);
      if (write_txn < 0) fail("WriteUniqueFull not issued");
    });
    wait_for("the write's data and second CompAck", [io, l5](Env&) { return !io->busy(l5); }, 2000);
    check_and_clear("second CompAck", io->node_id, [this] { return write_dbid; });

    act("the lines are served normally", [f3, l3, l4, l5](Env&) {
      f3->issue(REQ_READ_UNIQUE, l3, true, 0);
      f3->issue(REQ_READ_SHARED, l4, true, 0);
      f3->issue(REQ_READ_SHARED, l5, true, 0);
    });
    wait_for("the reads", [f3, l3, l4, l5](Env&) { return !f3->busy(l3) && !f3->busy(l4) && !f3->busy(l5); }, 4000);
    act("traffic", [this](Env& e) { traffic(e, true); });
    wait_cycles(3000);
    epilogue();
  }
};

// A back-invalidation whose response is lost, the victim-buffer watchdog record and its clear
struct VictimWatchdogTest : WatchdogStepTest {
  std::vector<uint64_t> set_lines;
  bool armed = false;
  int lost_txn = -1;
  uint64_t lost_line = 0, issued_at = 0;
  bool absorbed = false;
  int later_invalidations = 0;

  void configure(Config& cfg) override {
    WatchdogStepTest::configure(cfg);
    cfg.cache_lines = 40;
    for (int k = 0; k < 20; k++) set_lines.push_back(region_line(cfg, 3500 + (uint64_t)k * cfg.sf_sets));
  }

  void reads(Requester* r, int first, int count) {
    act("", [this, r, first, count](Env&) {
      for (int k = first; k < first + count; k++)
        if (r->issue(REQ_READ_SHARED, set_lines[k], true, 0) < 0) fail("ReadShared %d not issued", k);
    });
    wait_for("the reads", [this, r, first, count](Env&) {
      for (int k = first; k < first + count; k++)
        if (r->busy(set_lines[k])) return false;
      return true;
    }, 6000);
  }

  void build(Env& env) override {
    Requester* holder = env.rnf[3].get();
    Requester* reader = env.rnf[4].get();
    Requester* io = env.rni[0].get();

    // The holder drops the line at once but its SnpResp never leaves
    holder->snoop_override = [this, holder](const SnpFlit& f) {
      if (!armed || f.opcode != SNP_CLEAN_INVALID || f.txn_id < 0x40 || f.txn_id > 0x4f) return false;
      armed = false;
      lost_txn = (int)f.txn_id;
      lost_line = f.addr >> 3;
      holder->cache().erase(lost_line);
      return true;
    };

    // Count later back-invalidations, none of them under the TxnID that the record holds
    for (Requester* r : {holder, reader}) {
      r->snoop_answered = [this](const SnpFlit& f, const SnpAnswer&, uint64_t) {
        if (f.txn_id < 0x40 || f.txn_id > 0x4f || lost_txn < 0) return;
        if ((int)f.txn_id == lost_txn && absorbed)
          fail("back-invalidation under TxnID %02x, which an absorbing record holds", f.txn_id);
        later_invalidations++;
      };
    }

    prologue(0);
    act("traffic starts; the holder fills one SF set", [this](Env& e) { traffic(e, true); });
    reads(holder, 0, 16);
    act("a 17th line in the set evicts one; its SnpCleanInvalid is not answered", [this](Env& e) {
      armed = true;
      issued_at = e.now;
    });
    reads(reader, 16, 1);
    wait_for("the lost back-invalidation", [this](Env&) { return lost_txn >= 0; }, 2000);
    act("", [this](Env&) {
      note("lost SnpCleanInvalid txn %02x line %llx", lost_txn, (unsigned long long)lost_line);
      if (std::find(set_lines.begin(), set_lines.begin() + 16, lost_line) == set_lines.begin() + 16)
        fail("the back-invalidation is for line %llx, not one of the holder's lines", (unsigned long long)lost_line);
    });

    wait_for("the victim watchdog interrupt", [](Env& e) { return e.irq(); }, 4 * 256 * limit);
    act("victim watchdog record, VB_ABSORBED and VB_ABSORB_ADDR", [this, holder](Env& e) {
      absorbed = true;
      uint64_t waited = e.now - issued_at;
      note("interrupt %llu cycles after the eviction (limit %u x 256)", (unsigned long long)waited, limit);
      if (waited < 256ull * (limit - 1)) fail("the victim watchdog expired before its limit");
      uint64_t addr = e.line_addr(lost_line);
      uint32_t info = (uint32_t)lost_txn << EHN_VB_WDOG_INFO_TXN_SHIFT | 1u << EHN_VB_WDOG_INFO_PHASE_SHIFT |
                      (uint32_t)holder->index << EHN_VB_WDOG_INFO_OWNER_SHIFT | 2u << EHN_VB_WDOG_INFO_STATE_SHIFT;
      uint32_t mask = EHN_VB_WDOG_INFO_TXN_MASK << EHN_VB_WDOG_INFO_TXN_SHIFT |
                      EHN_VB_WDOG_INFO_PHASE_MASK << EHN_VB_WDOG_INFO_PHASE_SHIFT |
                      EHN_VB_WDOG_INFO_OWNER_MASK << EHN_VB_WDOG_INFO_OWNER_SHIFT |
                      EHN_VB_WDOG_INFO_STATE_MASK << EHN_VB_WDOG_INFO_STATE_SHIFT;
      expect_record(e, EHN_ERR_SRC_VB_WDOG, EHN_ERR_SEV_UNCORR, true, addr, mask, info);
      e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, 0);
      int i = lost_txn - 0x40;
      e.apb.push_check(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK, 1u << i);
      e.apb.push_check(EHN_VB_ABSORB_ADDR_LO(i), EHN_VB_ABSORB_ADDR_LO_MASK, (uint32_t)addr);
      e.apb.push_check(EHN_VB_ABSORB_ADDR_HI(i), EHN_VB_ABSORB_ADDR_HI_MASK, (uint32_t)(addr >> 32));
    });
    wait_apb();

    act("the absorbed line and three more evictions in the set", [this, io](Env&) {
      if (io->issue(REQ_READ_ONCE, lost_line, false, 0) < 0) fail("ReadOnce not issued");
    });
    reads(reader, 17, 3);
    wait_for("the ReadOnce of the absorbed line", [this, io](Env&) { return !io->busy(lost_line); }, 2000);
    act("", [this](Env&) {
      note("%d back-invalidations answered after the expiry", later_invalidations);
      if (later_invalidations < 3) fail("only %d back-invalidations after the expiry, 3 evictions expected",
                                        later_invalidations);
    });

    act("traffic stops", [this](Env& e) { traffic(e, false); });
    wait_for("requesters idle", [](Env& e) { return e.quiesced(); }, 20000);
    drain_within("draining with the absorbing record", 5000);
    act("drained", [](Env& e) { program_drain(e, false); });
    wait_apb();

    act("late SnpResp I to the absorbed TxnID", [this, holder](Env& e) {
      RspFlit f;
      f.tgt_id = e.cfg.slice_nid;
      f.src_id = holder->node_id;
      f.txn_id = (uint32_t)lost_txn;
      f.opcode = RSP_SNP_RESP;
      f.resp = RESP_I;
      e.send(CH_RSP, f.pack());
    });
    wait_cycles(40);
    act("protocol record of the late response", [this, holder](Env& e) {
      expect_proto(e, 0xFF7FFFFFu,
                   1u << 28 | (uint32_t)RSP_SNP_RESP << 24 | holder->node_id << 16 | (uint32_t)lost_txn << 8 | RESP_I);
      e.apb.push_check(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK, 1u << (lost_txn - 0x40));
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_VICTIM);
      e.apb.push_check(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK, 0);
    });
    wait_apb();
    act("", [this](Env&) { absorbed = false; });
    act("traffic again", [this](Env& e) { traffic(e, true); });
    wait_cycles(3000);
    epilogue();
  }
};

// Double-bit errors in two granules of a data-buffer row found by an inbound merge
//
// Only check bits are flipped. Their columns in the systematic code are unit vectors, so the syndrome of a
// granule with check bits a and b flipped is (1 << a) | (1 << b), whatever the data columns are.
struct DbMergeSyndromeTest : StepTest {
  uint64_t line = 0;
  bool armed = false;
  int corrupted_row = -1, write_txn = -1, write_dbid = -1;
  LineData owner_data;
  static constexpr int LOW_GRANULE = 1, HIGH_GRANULE = 3;
  static constexpr int LOW_CHECKS[2] = {0, 1}, HIGH_CHECKS[2] = {4, 6};

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    for (int i = 0; i < 60; i++) cfg.footprint.push_back(region_line(cfg, 200 + 29 * i));
    cfg.num_rnf = 4;
    cfg.num_rni = 2;
    cfg.max_outstanding = 3;
    cfg.issue_prob = 0.2;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
    traffic_rnf = 3;
    line = spare_line(cfg, 8);
  }

  bool holds_owner_beat0(const Bits& row) const {
    for (int g = 0; g < 4; g++) {
      uint64_t v = 0;
      for (int i = 7; i >= 0; i--) v = v << 8 | owner_data.b[8 * g + i];
      if (row.get(72 * g, 64) != v) return false;
    }
    return true;
  }

  void build(Env& env) override {
    Requester* owner = env.rnf[3].get();
    Requester* io = env.rni[0].get();

    env.db[0]->on_write = [this](int row, Bits& data) {
      if (!armed || !holds_owner_beat0(data)) return;
      armed = false;
      corrupted_row = row;
      for (int k : LOW_CHECKS) data.flip(72 * LOW_GRANULE + 64 + k);
      for (int k : HIGH_CHECKS) data.flip(72 * HIGH_GRANULE + 64 + k);
    };
    owner->snoop_pick = [this](const SnpFlit& f, const std::vector<SnpAnswer>& answers) {
      if ((f.addr >> 3) != line) return -1;
      for (size_t i = 0; i < answers.size(); i++)
        if (answers[i].data) return (int)i;
      return -1;
    };
    owner->snoop_delay = [this](const SnpFlit& f) { return (f.addr >> 3) == line ? 0 : -1; };
    io->wdata_delay = [this](const Txn& t) { return t.id == write_txn && t.line == line ? 300 : -1; };
    io->rsp_take = [this](const RspFlit& f) {
      if ((int)f.txn_id == write_txn && f.opcode == RSP_COMP_DBID_RESP && write_dbid < 0) write_dbid = (int)f.dbid;
      return false;
    };

    prologue(0);
    act("the owner takes the line dirty", [this, owner](Env&) {
      if (owner->issue(REQ_READ_UNIQUE, line, true, 0) < 0) fail("ReadUnique not issued");
    });
    wait_for("the ReadUnique", [this, owner](Env&) { return !owner->busy(line); }, 2000);
    act("WriteUniquePtl over beat 0; the owner's data lands first and two granules are corrupted",
        [this, owner, io](Env&) {
          owner->store(line, true);
          owner_data = owner->cache().at(line).data;
          armed = true;
          write_txn = io->issue(REQ_WRITE_UNIQUE_PTL, line, false, 0);
          if (write_txn < 0) {
            fail("WriteUniquePtl not issued");
            return;
          }
          LineData d;
          for (int i = 0; i < LINE_BYTES; i++) d.b[i] = (uint8_t)(0xa0 + i);
          io->set_write_data(write_txn, d, 0x01010101ull);
        });
    wait_for("the write", [this, io](Env&) { return !io->busy(line); }, 4000);
    wait_cycles(100);
    act("data-buffer record: merge, line, granules 1 and 3 of beat 0, owner, syndrome of granule 1",
        [this](Env& e) {
          if (corrupted_row < 0 || write_dbid < 0) {
            fail("no data-buffer row with the owner's data was written (row %d, DBID %d)", corrupted_row, write_dbid);
            return;
          }
          uint32_t syndrome = 1u << LOW_CHECKS[0] | 1u << LOW_CHECKS[1];
          uint32_t granules = 1u << LOW_GRANULE | 1u << HIGH_GRANULE;
          uint32_t info = 2u << 30 | (uint32_t)corrupted_row << 24 | granules << 16 | (uint32_t)write_dbid << 8 | syndrome;
          note("row %d, DBID %02x: expected INFO %08x", corrupted_row, write_dbid, info);
          expect_record(e, EHN_ERR_SRC_DB, EHN_ERR_SEV_UNCORR, true, e.line_addr(line), ~0u, info);
        });
    wait_apb();
    act("full write over the poisoned line", [this, io](Env&) {
      if (io->issue(REQ_WRITE_UNIQUE_FULL, line, false, 0) < 0) fail("WriteUniqueFull not issued");
    });
    wait_for("the full write", [this, io](Env&) { return !io->busy(line); }, 4000);
    act("traffic", [this](Env& e) { traffic(e, true); });
    wait_cycles(3000);
    epilogue();
  }
};

TestRegistration reg_wdog_snoop("watchdog-lost-snoop", maker<WatchdogLostSnoopTest>());
TestRegistration reg_stray_ack("stray-compack", maker<StrayCompAckTest>());
TestRegistration reg_vb_wdog("vb-watchdog", maker<VictimWatchdogTest>());
TestRegistration reg_db_syndrome("db-merge-syndrome", maker<DbMergeSyndromeTest>());

}  // namespace ehn
