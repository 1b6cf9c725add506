// Partial dirty lines at the top level


#include "ehn_tb_direct.h"

namespace ehn {

namespace {

constexpr int OWNER = 0;
constexpr int READER = 1;
constexpr int TARGET = 2;

// Byte masks of the owner's valid bytes
constexpr uint64_t MASK_SPREAD = 0x00ff0f00f0f0ff3cull;
constexpr uint64_t MASK_LOW_BEAT = 0x00000000ff00f00full;
constexpr uint64_t MASK_HIGH_BEAT = 0x0ff0000f00000000ull;

// Directed cases with one cache holding a line in UDP
struct UdpCase : DirectTest {
  std::vector<uint64_t> lines;
  std::map<uint64_t, std::vector<bool>> mem_writes;  // full flag of every memory write, by line
  std::map<uint64_t, int> mem_reads;

  void configure(Config& cfg) override {
    DirectTest::configure(cfg);
    for (int k = 0; k < 4; k++) lines.push_back(spare_line(cfg, 40 + k));
    cfg.footprint.insert(cfg.footprint.end(), lines.begin(), lines.end());
    cfg.allow_udp = true;
    cfg.snoop_keep = true;
  }

  void start(Env& env) override {
    env.mem->on_write = [this](uint64_t line, bool full) { mem_writes[line].push_back(full); };
    env.mem->on_read = [this, &env](uint64_t line, uint32_t txn, DatFlit* beats) {
      mem_reads[line]++;
      memory_read(env, line, txn, beats);
    };
    watch(env);
    StepTest::start(env);
  }

  void clear_counts(uint64_t line) {
    act("", [this, line](Env&) {
      mem_writes.erase(line);
      mem_reads.erase(line);
    });
  }

  // CleanUnique from I gives UCE, and a store of some bytes then gives UDP
  void take_udp(int rn, uint64_t line, uint64_t mask) {
    act("", [rn, line](Env& e) { e.rnf[rn]->issue(REQ_CLEAN_UNIQUE, line, true, 0); });
    wait_quiet();
    act("", [rn, line, mask](Env& e) {
      Requester& r = *e.rnf[rn];
      if (r.state_of(line) != LS_UCE) {
        fail("RN-F %d holds line %llx in %s after CleanUnique from I, expected UCE", rn, (unsigned long long)line,
             state_name(r.state_of(line)));
        return;
      }
      r.store_mask(line, mask);
      if (r.state_of(line) != LS_UDP) {
        fail("RN-F %d holds line %llx in %s after a partial store, expected UDP", rn, (unsigned long long)line,
             state_name(r.state_of(line)));
        return;
      }
      note("RN-F %d holds line %llx in UDP with bytes %016llx", rn, (unsigned long long)line,
           (unsigned long long)mask);
    });
  }

  // The snoop filter lists exactly one cache, as the unique owner
  void expect_owner(int rn, uint64_t line) {
    act("", [rn, line](Env& e) {
      uint32_t presence = 0;
      int st = 0, owner = -1;
      if (!e.sf_lookup(line, &presence, &st, &owner) || st != SF_UNIQUE || owner != rn || presence != 1u << rn)
        fail("SF entry of line %llx: state %d owner %d presence %08x, expected unique owner RN-F %d alone",
             (unsigned long long)line, st, owner, presence, rn);
      else
        note("SF lists RN-F %d as the unique owner of line %llx", rn, (unsigned long long)line);
    });
  }

  void expect_mask(int rn, uint64_t line, uint64_t mask) {
    act("", [rn, line, mask](Env& e) {
      auto it = e.rnf[rn]->cache().find(line);
      if (it == e.rnf[rn]->cache().end() || it->second.state != LS_UDP || it->second.dirty_mask != mask)
        fail("RN-F %d no longer holds line %llx in UDP with bytes %016llx", rn, (unsigned long long)line,
             (unsigned long long)mask);
    });
  }

  // Memory holds the reference's latest value of the line
  void expect_memory_current(uint64_t line, const char* why) {
    std::string text = why;
    act("", [line, text](Env& e) {
      LineData want = e.refm->current(line);
      const LineData& got = e.mem->line(line);
      if (got != want)
        fail("memory line %llx after %s\n  memory    %s\n  reference %s", (unsigned long long)line, text.c_str(),
             hex_line(got).c_str(), hex_line(want).c_str());
      else
        note("memory holds the reference value of line %llx after %s", (unsigned long long)line, text.c_str());
    });
  }

  void expect_mem_writes(uint64_t line, int count, int full) {
    act("", [this, line, count, full](Env&) {
      auto& w = mem_writes[line];
      if ((int)w.size() != count) {
        fail("line %llx: %zu memory writes, expected %d", (unsigned long long)line, w.size(), count);
        return;
      }
      for (bool f : w)
        if (full >= 0 && f != (full == 1)) {
          fail("line %llx: memory write is %s, expected %s", (unsigned long long)line, f ? "full" : "partial",
               full ? "full" : "partial");
          return;
        }
      note("line %llx: %d memory writes%s, as expected", (unsigned long long)line, count,
           full < 0 ? "" : full ? ", full line" : ", partial");
    });
  }

  // A read's completion: opcode, grant, and the node that sent the data
  void expect_read(int key_rn, bool rni, uint64_t line, int op, int resp) {
    act("", [this, key_rn, rni, line, op, resp](Env& e) {
      Requester& r = rni ? *e.rni[key_rn] : *e.rnf[key_rn];
      const Txn* t = last(r, line);
      if (!t || t->op != op) {
        fail("%s of line %llx did not complete", req_op_name(op), (unsigned long long)line);
        return;
      }
      if (t->rresp != resp)
        fail("%s of line %llx granted %s, expected %s", req_op_name(op), (unsigned long long)line,
             resp_name(t->rresp), resp_name(resp));
      if (t->data_src != e.cfg.slice_nid)
        fail("%s of line %llx took its data from node %u, not the slice", req_op_name(op), (unsigned long long)line,
             t->data_src);
      note("%s of line %llx got CompData %s from the slice, data checked by the reference", req_op_name(op),
           (unsigned long long)line, resp_name(t->rresp));
    });
  }

  void expect_snoop(int rn, uint64_t line, int op) {
    act("", [this, rn, line, op](Env&) {
      const SnoopSeen* s = nullptr;
      for (auto& x : snoops)
        if (x.rn == rn && x.line == line) s = &x;
      if (!s || s->op != op)
        fail("RN-F %d got %s for line %llx, expected %s", rn, s ? snp_op_name(s->op) : "no snoop",
             (unsigned long long)line, snp_op_name(op));
    });
  }

  // Write back every line the caches hold, UDP lines with WriteBackPtl
  void flush_all() {
    act("", [](Env& e) {
      for (auto& r : e.rnf) {
        std::vector<std::pair<uint64_t, LineState>> held;
        for (auto& kv : r->cache()) held.push_back({kv.first, kv.second.state});
        for (auto& h : held) {
          if (h.second == LS_UDP)
            r->issue(REQ_WRITE_BACK_PTL, h.first, false, 0);
          else if (h.second == LS_UD || h.second == LS_SD)
            r->issue(REQ_WRITE_BACK_FULL, h.first, false, 0);
          else
            r->issue(REQ_EVICT, h.first, false, 0);
        }
      }
    });
    wait_quiet();
  }

  void quiet_modes(uint32_t direct, uint32_t policy) {
    prologue(0);
    set_modes(direct, policy);
  }
};

// WriteBackPtl of a UDP line whose home copy is in the SLC: merged there, memory is not written
struct WriteBackHitTest : UdpCase {
  void build(Env&) override {
    uint64_t line = lines[0];
    quiet_modes(0, policy_all(EHN_POLICY_ALL));
    act("ReadShared allocates the line in the SLC, then Evict", [line](Env& e) {
      e.rnf[READER]->issue(REQ_READ_SHARED, line, true, 0);
    });
    wait_quiet();
    act("", [line](Env& e) { e.rnf[READER]->issue(REQ_EVICT, line, false, 0); });
    wait_quiet();
    clear_counts(line);
    act("ReadOnce must hit the SLC", [line](Env& e) { e.rnf[TARGET]->issue(REQ_READ_ONCE, line, false, 0); });
    wait_quiet();
    act("", [this, line](Env&) {
      if (mem_reads[line])
        fail("ReadOnce of line %llx read memory, so the line is not in the SLC", (unsigned long long)line);
    });
    take_udp(OWNER, line, MASK_SPREAD);
    clear_counts(line);
    act("WriteBackPtl of the UDP line", [line](Env& e) { e.rnf[OWNER]->issue(REQ_WRITE_BACK_PTL, line, false, 0); });
    wait_quiet();
    expect_state(OWNER, line, LS_I);
    expect_mem_writes(line, 0, -1);
    act("ReadShared takes the merged line from the SLC", [line](Env& e) {
      e.rnf[READER]->issue(REQ_READ_SHARED, line, true, 0);
    });
    wait_quiet();
    expect_read(READER, false, line, REQ_READ_SHARED, RESP_UC);
    act("", [this, line](Env&) {
      if (mem_reads[line]) fail("ReadShared of line %llx read memory after the merge", (unsigned long long)line);
    });
    finish();
  }
};

// WriteBackPtl of a UDP line that misses the SLC: a partial memory write under its byte enables
struct WriteBackMissTest : UdpCase {
  void build(Env&) override {
    uint64_t line = lines[0];
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, line, MASK_SPREAD);
    clear_counts(line);
    act("WriteBackPtl of the UDP line", [line](Env& e) { e.rnf[OWNER]->issue(REQ_WRITE_BACK_PTL, line, false, 0); });
    wait_quiet();
    expect_state(OWNER, line, LS_I);
    expect_mem_writes(line, 1, 0);
    expect_memory_current(line, "WriteBackPtl");
    finish();
  }
};

// ReadOnce: SnpOnce, SnpRespDataPtl UC, CompData I from the completed line, the owner stays listed
struct ReadOnceTest : UdpCase {
  void build(Env&) override {
    uint64_t line = lines[0];
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, line, MASK_SPREAD);
    clear_counts(line);
    act("ReadOnce of the UDP line", [line](Env& e) { e.rnf[READER]->issue(REQ_READ_ONCE, line, false, 0); });
    wait_quiet();
    expect_snoop(OWNER, line, SNP_ONCE);
    expect_read(READER, false, line, REQ_READ_ONCE, RESP_I);
    expect_mask(OWNER, line, MASK_SPREAD);
    expect_owner(OWNER, line);
    expect_mem_writes(line, 0, -1);
    act("RN-I ReadNoSnp of the same line", [line](Env& e) { e.rni[0]->issue(REQ_READ_NO_SNP, line, false, 0); });
    wait_quiet();
    expect_read(0, true, line, REQ_READ_NO_SNP, RESP_I);
    expect_mask(OWNER, line, MASK_SPREAD);
    expect_owner(OWNER, line);
    finish();
  }
};

// ReadClean: SnpClean, SnpRespDataPtl I_PD, the snoop bytes are written home as a partial write and the grant is UC
struct ReadCleanTest : UdpCase {
  void build(Env&) override {
    uint64_t line = lines[0];
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, line, MASK_SPREAD);
    clear_counts(line);
    act("ReadClean of the UDP line", [line](Env& e) { e.rnf[READER]->issue(REQ_READ_CLEAN, line, true, 0); });
    wait_quiet();
    expect_snoop(OWNER, line, SNP_CLEAN);
    expect_read(READER, false, line, REQ_READ_CLEAN, RESP_UC);
    expect_state(OWNER, line, LS_I);
    expect_state(READER, line, LS_UC);
    expect_owner(READER, line);
    expect_mem_writes(line, 1, 0);
    expect_memory_current(line, "ReadClean of a UDP line");
    finish();
  }
};

// ReadShared and ReadUnique: the dirty line passes to the requester as UD_PD, completed, and memory is not written
struct ReadDirtyTest : UdpCase {
  void build(Env&) override {
    uint64_t a = lines[0], b = lines[1];
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, a, MASK_SPREAD);
    take_udp(OWNER, b, MASK_SPREAD);
    clear_counts(a);
    clear_counts(b);
    act("ReadShared of a UDP line", [a](Env& e) { e.rnf[READER]->issue(REQ_READ_SHARED, a, true, 0); });
    wait_quiet();
    expect_snoop(OWNER, a, SNP_SHARED);
    expect_read(READER, false, a, REQ_READ_SHARED, RESP_UD_PD);
    expect_state(OWNER, a, LS_I);
    expect_state(READER, a, LS_UD);
    expect_owner(READER, a);
    expect_mem_writes(a, 0, -1);
    act("ReadUnique of a UDP line", [b](Env& e) { e.rnf[READER]->issue(REQ_READ_UNIQUE, b, true, 0); });
    wait_quiet();
    expect_snoop(OWNER, b, SNP_UNIQUE);
    expect_read(READER, false, b, REQ_READ_UNIQUE, RESP_UD_PD);
    expect_state(OWNER, b, LS_I);
    expect_state(READER, b, LS_UD);
    expect_owner(READER, b);
    expect_mem_writes(b, 0, -1);
    finish();
  }
};

// ReadShared and ReadUnique of a UDP line that hits the SLC: the snoop bytes are merged into the SLC line, the
// completed line passes as UD_PD, and the SLC copy is dropped. With allocation then off, the new owner's
// write-back must go to memory, and a third requester's read must come from memory with the written data.
struct PassDirtySlcTest : UdpCase {
  void build(Env&) override {
    quiet_modes(0, policy_all(EHN_POLICY_ALL));
    const int ops[2] = {REQ_READ_SHARED, REQ_READ_UNIQUE};
    for (int k = 0; k < 2; k++) {
      uint64_t line = lines[k];
      int op = ops[k];
      act("ReadShared allocates the line in the SLC, then Evict", [line](Env& e) {
        e.rnf[READER]->issue(REQ_READ_SHARED, line, true, 0);
      });
      wait_quiet();
      act("", [line](Env& e) { e.rnf[READER]->issue(REQ_EVICT, line, false, 0); });
      wait_quiet();
      clear_counts(line);
      act("ReadOnce must hit the SLC", [line](Env& e) { e.rnf[TARGET]->issue(REQ_READ_ONCE, line, false, 0); });
      wait_quiet();
      act("", [this, line](Env&) {
        if (mem_reads[line])
          fail("ReadOnce of line %llx read memory, so the line is not in the SLC", (unsigned long long)line);
      });
      take_udp(OWNER, line, MASK_SPREAD);
      clear_counts(line);
      act(std::string(req_op_name(op)) + " of the UDP line, completed from the SLC", [line, op](Env& e) {
        e.rnf[READER]->issue(op, line, true, 0);
      });
      wait_quiet();
      expect_snoop(OWNER, line, op == REQ_READ_SHARED ? SNP_SHARED : SNP_UNIQUE);
      expect_read(READER, false, line, op, RESP_UD_PD);
      expect_state(OWNER, line, LS_I);
      expect_state(READER, line, LS_UD);
      expect_owner(READER, line);
      expect_mem_writes(line, 0, -1);
      act("", [this, line](Env&) {
        if (mem_reads[line]) fail("line %llx was completed from memory, not from the SLC", (unsigned long long)line);
      });
    }

    // Allocation off, so that a write-back that still found the SLC copy would be seen not to write memory
    set_modes(0, policy_all(EHN_POLICY_NONE));
    for (int k = 0; k < 2; k++) {
      uint64_t line = lines[k];
      clear_counts(line);
      act("the new owner stores and writes the line back", [line](Env& e) {
        e.rnf[READER]->store(line, true);
        e.rnf[READER]->issue(REQ_WRITE_BACK_FULL, line, false, 0);
      });
      wait_quiet();
      expect_state(READER, line, LS_I);
      expect_mem_writes(line, 1, 1);
      expect_memory_current(line, "the write-back after UD_PD");
      clear_counts(line);
      act("a third requester reads the line", [line](Env& e) { e.rnf[TARGET]->issue(REQ_READ_SHARED, line, true, 0); });
      wait_quiet();
      expect_read(TARGET, false, line, REQ_READ_SHARED, RESP_UC);
      act("", [this, line](Env&) {
        if (mem_reads[line] != 1)
          fail("the read of line %llx after the write-back made %d memory reads, expected 1 (no SLC copy)",
               (unsigned long long)line, mem_reads[line]);
      });
    }
    finish();
  }
};

// CleanShared and CleanInvalid: the owner passes its bytes, and memory gets the whole completed line
struct CleanTest : UdpCase {
  int op = REQ_CLEAN_SHARED;
  void build(Env&) override {
    uint64_t line = lines[0];
    int cmo = op;
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, line, MASK_SPREAD);
    clear_counts(line);
    act(std::string(req_op_name(cmo)) + " of the UDP line from the RN-I",
        [line, cmo](Env& e) { e.rni[0]->issue(cmo, line, false, 0); });
    wait_quiet();
    expect_snoop(OWNER, line, cmo == REQ_CLEAN_SHARED ? SNP_CLEAN_SHARED : SNP_CLEAN_INVALID);
    act("", [this, line, cmo](Env& e) {
      const Txn* t = last(*e.rni[0], line);
      if (!t || t->op != cmo) fail("%s of line %llx did not complete", req_op_name(cmo), (unsigned long long)line);
    });
    expect_state(OWNER, line, LS_I);
    expect_mem_writes(line, 1, 1);
    expect_memory_current(line, req_op_name(cmo));
    finish();
  }
};

struct CleanInvalidTest : CleanTest {
  CleanInvalidTest() { op = REQ_CLEAN_INVALID; }
};

// WriteUniquePtl over a UDP owner: the requester's bytes win, and memory gets the union of both byte sets
struct WriteUniquePtlTest : UdpCase {
  void build(Env&) override {
    uint64_t line = lines[0];
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, line, MASK_SPREAD);
    clear_counts(line);
    act("WriteUniquePtl over the UDP owner, overlapping some of its bytes", [line](Env& e) {
      int id = e.rni[0]->issue(REQ_WRITE_UNIQUE_PTL, line, false, 0);
      LineData d;
      for (int i = 0; i < LINE_BYTES; i++) d.b[i] = (uint8_t)(0xa0 + i);
      if (id >= 0) e.rni[0]->set_write_data(id, d, 0x0000ffff00ff00ffull);
    });
    wait_quiet();
    expect_snoop(OWNER, line, SNP_CLEAN_INVALID);
    expect_state(OWNER, line, LS_I);
    expect_mem_writes(line, 1, 0);
    expect_memory_current(line, "WriteUniquePtl over a UDP owner");
    act("ReadOnce of the written line", [line](Env& e) { e.rnf[READER]->issue(REQ_READ_ONCE, line, false, 0); });
    wait_quiet();
    expect_read(READER, false, line, REQ_READ_ONCE, RESP_I);
    finish();
  }
};

// An atomic over a UDP owner: the ALU works on the completed line
struct AtomicTest : UdpCase {
  void build(Env&) override {
    uint64_t line = lines[0];
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, line, MASK_SPREAD);
    act("AtomicLoad ADD of 8 bytes over bytes the owner and home share", [line](Env& e) {
      LineData operand;
      for (int i = 0; i < LINE_BYTES; i++) operand.b[i] = (uint8_t)(0x11 * (i & 7) + 1);
      e.rni[0]->issue_atomic(REQ_ATOMIC_LOAD, line, 16, 3, ATOMIC_ADD, operand);
    });
    wait_quiet();
    expect_snoop(OWNER, line, SNP_UNIQUE);
    expect_state(OWNER, line, LS_I);
    act("", [this, line](Env& e) {
      const Txn* t = last(*e.rni[0], line);
      if (!t || t->op != REQ_ATOMIC_LOAD)
        fail("AtomicLoad of line %llx did not complete", (unsigned long long)line);
      else
        note("AtomicLoad returned the old value that the reference computed, resp %s", resp_name(t->rresp));
    });
    take_udp(OWNER, lines[1], MASK_LOW_BEAT);
    act("AtomicCompare over the owner's bytes of a second UDP line", [this](Env& e) {
      LineData operand;
      LineData cur = e.refm->current(lines[1]);
      std::memcpy(operand.b + 0, cur.b + 0, 4);
      for (int i = 4; i < 8; i++) operand.b[i] = (uint8_t)(0x5a + i);
      e.rni[0]->issue_atomic(REQ_ATOMIC_COMPARE, lines[1], 0, 3, 0, operand);
    });
    wait_quiet();
    expect_state(OWNER, lines[1], LS_I);
    act("ReadOnce of both lines after the atomics", [this](Env& e) {
      e.rnf[READER]->issue(REQ_READ_ONCE, lines[0], false, 0);
      e.rnf[READER]->issue(REQ_READ_ONCE, lines[1], false, 0);
    });
    wait_quiet();
    expect_read(READER, false, lines[0], REQ_READ_ONCE, RESP_I);
    expect_read(READER, false, lines[1], REQ_READ_ONCE, RESP_I);
    finish();
  }
};

// STASH_EN through the drain handshake, told to the models as well
struct StashUdpCase : UdpCase {
  void set_stash_en(uint32_t mask) {
    act("", [mask](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_STASH_EN, mask);
      e.apb.push_check(EHN_STASH_EN, ~0u, mask);
      program_drain(e, false);
      e.cfg.stash_en = mask;
    });
    wait_apb();
  }
};

// StashOnceShared with a UDP owner other than the target: the owner passes its bytes, the target pulls the
// completed line, granted UC because no other cache is listed
struct StashOwnerTest : StashUdpCase {
  void build(Env&) override {
    uint64_t line = lines[0];
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    set_stash_en(1u << TARGET);
    take_udp(OWNER, line, MASK_SPREAD);
    clear_counts(line);
    act("StashOnceShared to a free target", [line](Env& e) {
      e.rnf[TARGET]->stash_choice = [](const SnpFlit&) { return 1; };
      e.rni[0]->issue_stash(REQ_STASH_ONCE_SHARED, line, (int)e.rnf[TARGET]->node_id, false);
    });
    wait_quiet();
    expect_snoop(OWNER, line, SNP_SHARED);
    expect_snoop(TARGET, line, SNP_STASH_SHARED);
    expect_state(OWNER, line, LS_I);
    expect_state(TARGET, line, LS_UC);
    expect_owner(TARGET, line);
    expect_mem_writes(line, 1, 1);
    expect_memory_current(line, "the owner's bytes of a StashOnceShared");
    act("", [](Env& e) {
      if (e.rnf[TARGET]->stash_pulls != 1) fail("the target pulled %llu lines, expected 1",
                                                 (unsigned long long)e.rnf[TARGET]->stash_pulls);
      e.rnf[TARGET]->stash_choice = nullptr;
    });
    finish();
  }
};

// StashOnceShared whose target holds the line in UDP: SnpResp UC without a pull, and the target stays the owner
struct StashTargetTest : StashUdpCase {
  void build(Env&) override {
    uint64_t line = lines[0];
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    set_stash_en(1u << TARGET);
    take_udp(TARGET, line, MASK_SPREAD);
    clear_counts(line);
    act("StashOnceShared to the UDP holder", [line](Env& e) {
      e.rni[0]->issue_stash(REQ_STASH_ONCE_SHARED, line, (int)e.rnf[TARGET]->node_id, false);
    });
    wait_quiet();
    expect_snoop(TARGET, line, SNP_STASH_SHARED);
    act("", [line](Env& e) {
      if (e.rnf[TARGET]->stash_pulls) fail("the UDP target pulled line %llx", (unsigned long long)line);
    });
    expect_mask(TARGET, line, MASK_SPREAD);
    expect_owner(TARGET, line);
    expect_mem_writes(line, 0, -1);
    act("ReadOnce still sees the target's bytes",
        [line](Env& e) { e.rnf[READER]->issue(REQ_READ_ONCE, line, false, 0); });
    wait_quiet();
    expect_snoop(TARGET, line, SNP_ONCE);
    expect_read(READER, false, line, REQ_READ_ONCE, RESP_I);
    finish();
  }
};

// Forwarding snoops to a UDP owner are answered without forwarding, and the slice sends CompData itself
struct DctTest : UdpCase {
  void build(Env&) override {
    quiet_modes(EHN_DIRECT_CTRL_DCT_EN, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, lines[0], MASK_SPREAD);
    take_udp(OWNER, lines[1], MASK_HIGH_BEAT);
    take_udp(OWNER, lines[2], MASK_LOW_BEAT);
    for (int k = 0; k < 3; k++) clear_counts(lines[k]);

    act("ReadShared: SnpSharedFwd to the UDP owner", [this](Env& e) {
      e.rnf[READER]->issue(REQ_READ_SHARED, lines[0], true, 0);
    });
    wait_quiet();
    expect_snoop(OWNER, lines[0], SNP_SHARED_FWD);
    expect_read(READER, false, lines[0], REQ_READ_SHARED, RESP_UD_PD);
    expect_state(OWNER, lines[0], LS_I);
    expect_owner(READER, lines[0]);

    act("ReadOnce: SnpOnceFwd to the UDP owner", [this](Env& e) {
      e.rnf[READER]->issue(REQ_READ_ONCE, lines[1], false, 0);
    });
    wait_quiet();
    expect_snoop(OWNER, lines[1], SNP_ONCE_FWD);
    expect_read(READER, false, lines[1], REQ_READ_ONCE, RESP_I);
    expect_mask(OWNER, lines[1], MASK_HIGH_BEAT);
    expect_owner(OWNER, lines[1]);

    act("ReadClean: SnpCleanFwd to the UDP owner", [this](Env& e) {
      e.rnf[READER]->issue(REQ_READ_CLEAN, lines[2], true, 0);
    });
    wait_quiet();
    expect_snoop(OWNER, lines[2], SNP_CLEAN_FWD);
    expect_read(READER, false, lines[2], REQ_READ_CLEAN, RESP_UC);
    expect_state(OWNER, lines[2], LS_I);
    expect_mem_writes(lines[2], 1, 0);
    expect_memory_current(lines[2], "ReadClean with SnpCleanFwd to a UDP owner");
    act("", [](Env& e) {
      uint64_t sent = e.rnf[OWNER]->fwd_sent;
      if (sent) fail("the UDP owner forwarded %llu times", (unsigned long long)sent);
      note("no forward from the UDP owner, %llu forwarding snoops declined",
           (unsigned long long)e.counters["udp_fwd_declined"]);
    });
    set_modes(0, policy_all(EHN_POLICY_NONE));
    finish();
  }
};

// The home part of a completed line comes from poisoned memory: a granule is poisoned when any source of its
// bytes is, and RespErr is the worse of the two
struct PoisonFillTest : UdpCase {
  static constexpr uint8_t MEM_POISON = 0x17;  // granules 0, 1, 2 and 4
  // Granule 0 whole from the owner, granules 1 and 4 in part, the others from memory
  static constexpr uint64_t OWNER_MASK = 0x0000000f00000fffull;
  bool poison_on = false;

  void configure(Config& cfg) override {
    UdpCase::configure(cfg);
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
  }

  void memory_read(Env&, uint64_t line, uint32_t, DatFlit* beats) override {
    if (!poison_on || line != lines[0]) return;
    for (int b = 0; b < 2; b++) {
      beats[b].poison = MEM_POISON >> (4 * b) & 0xf;
      beats[b].resp_err = ERR_DERR;
    }
  }

  void build(Env&) override {
    uint64_t line = lines[0];
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, line, OWNER_MASK);
    act("memory returns the line poisoned and with DERR", [this](Env&) { poison_on = true; });
    act("ReadShared of the UDP line", [line](Env& e) { e.rnf[READER]->issue(REQ_READ_SHARED, line, true, 0); });
    wait_quiet();
    act("", [this, line](Env& e) {
      poison_on = false;
      const Txn* t = last(*e.rnf[READER], line);
      if (!t || t->op != REQ_READ_SHARED) {
        fail("ReadShared of line %llx did not complete", (unsigned long long)line);
        return;
      }
      RefModel::PartialFill want = e.refm->partial_fill(line, OWNER_MASK, 0, ERR_OK, MEM_POISON, ERR_DERR);
      if (t->rpoison != want.poison)
        fail("ReadShared got poison %02x, expected %02x", t->rpoison, want.poison);
      for (int b = 0; b < 2; b++)
        if (t->rerr_beat[b] != want.resp_err)
          fail("ReadShared beat %d has RespErr %d, expected %d", b, t->rerr_beat[b], want.resp_err);
      uint64_t clean = ~granule_bytes(want.poison);
      for (int i = 0; i < LINE_BYTES; i++)
        if ((clean >> i & 1) && t->rdata.b[i] != want.data.b[i]) {
          fail("ReadShared byte %d is %02x, expected %02x", i, t->rdata.b[i], want.data.b[i]);
          break;
        }
      note("ReadShared got %s with poison %02x and RespErr %d", resp_name(t->rresp), t->rpoison, t->rerr);
      // Memory's poison reaches the requester, so a memory error record may be logged
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_MEM), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    finish();
  }
};

// SnpRespDataPtl with one beat that enables no byte
struct EmptyBeatTest : UdpCase {
  void build(Env&) override {
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    take_udp(OWNER, lines[0], MASK_LOW_BEAT);
    take_udp(OWNER, lines[1], MASK_HIGH_BEAT);
    take_udp(OWNER, lines[2], MASK_HIGH_BEAT);
    act("ReadUnique of a line with valid bytes in beat 0 only", [this](Env& e) {
      e.rnf[READER]->issue(REQ_READ_UNIQUE, lines[0], true, 0);
    });
    wait_quiet();
    expect_read(READER, false, lines[0], REQ_READ_UNIQUE, RESP_UD_PD);
    expect_state(OWNER, lines[0], LS_I);
    act("ReadOnce of a line with valid bytes in beat 1 only", [this](Env& e) {
      e.rnf[READER]->issue(REQ_READ_ONCE, lines[1], false, 0);
    });
    wait_quiet();
    expect_read(READER, false, lines[1], REQ_READ_ONCE, RESP_I);
    expect_mask(OWNER, lines[1], MASK_HIGH_BEAT);
    clear_counts(lines[2]);
    act("CleanInvalid of a line with valid bytes in beat 1 only", [this](Env& e) {
      e.rni[0]->issue(REQ_CLEAN_INVALID, lines[2], false, 0);
    });
    wait_quiet();
    expect_state(OWNER, lines[2], LS_I);
    expect_mem_writes(lines[2], 1, 1);
    expect_memory_current(lines[2], "CleanInvalid with an empty beat 0");
    finish();
  }
};

// Back-invalidation of a UDP line: RN-F 0 holds 16 lines of one SF set in UDP, and a ReadShared of a 17th line
// by RN-F 1 evicts one of them. The owner's SnpRespDataPtl I_PD is merged into the SLC line on a hit, otherwise
// written to memory under its byte enables and never allocated.
struct BackInvalidateTest : UdpCase {
  static constexpr int WAYS = 16;
  uint32_t policy = EHN_POLICY_NONE;
  bool slc_hit = false;
  std::vector<uint64_t> set_lines;
  std::map<uint64_t, LineData> memory_before, owner_data;
  std::map<uint64_t, uint64_t> owner_mask;
  uint64_t victim = 0;

  void configure(Config& cfg) override {
    UdpCase::configure(cfg);
    cfg.cache_lines = 2 * WAYS;
    for (int k = 0; k <= WAYS; k++) set_lines.push_back(region_line(cfg, 9 + (uint64_t)k * cfg.sf_sets));
    cfg.footprint.insert(cfg.footprint.end(), set_lines.begin(), set_lines.end());
  }

  // Byte masks that differ from line to line and leave both beats partly to the home copy
  static uint64_t mask_of(int k) {
    uint64_t m = MASK_SPREAD ^ (0x0101010101010101ull << (k % 8));
    return m & 0x7f7f7f7f7f7f7f7full;
  }

  void build(Env&) override {
    quiet_modes(0, policy_all(slc_hit ? EHN_POLICY_ALL : policy));

    // Place the 16 lines in the SLC for the hit case
    if (slc_hit) {
      for (int k = 0; k < WAYS; k++) {
        uint64_t line = set_lines[k];
        act("", [line](Env& e) { e.rnf[TARGET]->issue(REQ_READ_SHARED, line, true, 0); });
        wait_quiet();
        act("", [line](Env& e) { e.rnf[TARGET]->issue(REQ_EVICT, line, false, 0); });
        wait_quiet();
      }
      set_modes(0, policy_all(EHN_POLICY_NONE));
    }

    // Take the 16 lines of the set in UDP
    for (int k = 0; k < WAYS; k++) take_udp(OWNER, set_lines[k], mask_of(k));
    act("RN-F 0 holds 16 lines of one SF set in UDP", [this](Env& e) {
      for (int k = 0; k < WAYS; k++) {
        uint64_t line = set_lines[k];
        memory_before[line] = e.mem->line(line);
        auto it = e.rnf[OWNER]->cache().find(line);
        if (it == e.rnf[OWNER]->cache().end()) continue;
        owner_data[line] = it->second.data;
        owner_mask[line] = it->second.dirty_mask;
        mem_writes.erase(line);
        mem_reads.erase(line);
      }
    });

    // Read a 17th line of the set, which evicts one
    act("RN-F 1 ReadShared of a 17th line of the set", [this](Env& e) {
      e.rnf[READER]->issue(REQ_READ_SHARED, set_lines[WAYS], true, 0);
    });
    wait_quiet();
    act("", [this](Env& e) {
      int lost = 0;
      for (int k = 0; k < WAYS; k++)
        if (e.rnf[OWNER]->state_of(set_lines[k]) != LS_UDP) {
          victim = set_lines[k];
          lost++;
        }
      if (lost != 1) {
        fail("RN-F 0 lost %d of its 16 UDP lines to the SF eviction, expected 1", lost);
        return;
      }
      note("back-invalidation of line %llx, owner bytes %016llx", (unsigned long long)victim,
           (unsigned long long)owner_mask[victim]);
    });
    act("", [this](Env& e) { check_victim(e); });

    // Read the evicted line back
    act("RN-F 2 ReadOnce of the evicted line", [this](Env& e) {
      e.rnf[TARGET]->issue(REQ_READ_ONCE, victim, false, 0);
    });
    wait_quiet();
    act("", [this](Env& e) { check_read_back(e); });
    finish();
  }

  // The snoop, the memory writes and the memory image of the victim
  void check_victim(Env& e) {
    uint64_t line = victim;
    const SnoopSeen* s = first_snoop(OWNER, line);
    if (!s || s->op != SNP_CLEAN_INVALID || s->ret_to_src)
      defer("the victim line %llx got %s%s, expected SnpCleanInvalid without RetToSrc", (unsigned long long)line,
            s ? snp_op_name(s->op) : "no snoop", s && s->ret_to_src ? " with RetToSrc" : "");
    auto& w = mem_writes[line];
    if (slc_hit) {
      if (!w.empty()) defer("the victim line %llx hit the SLC, but memory was written %zu times",
                            (unsigned long long)line, w.size());
      return;
    }
    if (w.size() != 1 || w[0]) {
      defer("the victim line %llx: %zu memory writes (first %s), expected one partial write",
            (unsigned long long)line, w.size(), w.empty() ? "none" : w[0] ? "full" : "partial");
    }

    // Owner bytes over the earlier memory bytes, computed here and by the reference
    LineData want = memory_before[line];
    for (int i = 0; i < LINE_BYTES; i++)
      if (owner_mask[line] >> i & 1) want.b[i] = owner_data[line].b[i];
    const LineData& got = e.mem->line(line);
    if (got != want || got != e.refm->current(line))
      defer("memory line %llx after the back-invalidation\n  memory    %s\n  expected  %s\n  reference %s",
            (unsigned long long)line, hex_line(got).c_str(), hex_line(want).c_str(),
            hex_line(e.refm->current(line)).c_str());
    else
      note("memory holds the owner's bytes over its own for line %llx", (unsigned long long)line);
  }

  void check_read_back(Env& e) {
    uint64_t line = victim;
    const Txn* t = last(*e.rnf[TARGET], line);
    if (!t || t->op != REQ_READ_ONCE) {
      fail("ReadOnce of line %llx did not complete", (unsigned long long)line);
      return;
    }
    if (t->rerr_beat[0] != ERR_OK || t->rerr_beat[1] != ERR_OK || t->rpoison)
      defer("ReadOnce of the evicted line: RespErr %d and %d, poison %02x, expected OK and no poison",
            t->rerr_beat[0], t->rerr_beat[1], t->rpoison);
    LineData want = e.refm->current(line);
    for (int i = 0; i < LINE_BYTES; i++)
      if (t->rdata.b[i] != want.b[i]) {
        defer("ReadOnce of the evicted line: byte %d is %02x, the latest write was %02x", i, t->rdata.b[i],
              want.b[i]);
        break;
      }
    int reads = mem_reads[line];
    if (slc_hit && reads) defer("ReadOnce of the evicted line read memory, expected the merged SLC line");
    if (!slc_hit && reads != 1)
      defer("ReadOnce of the evicted line made %d memory reads, expected 1 (the partial data is not allocated)", reads);
    note("ReadOnce of the evicted line got the latest data with RespErr OK");
  }
};

struct BackInvalidateAllTest : BackInvalidateTest {
  BackInvalidateAllTest() { policy = EHN_POLICY_ALL; }
};

struct BackInvalidateHitTest : BackInvalidateTest {
  BackInvalidateHitTest() { slc_hit = true; }
};

// ReadUnique of a UDP line that misses the SLC while memory sends beat 0 with DERR and poison. When the owner
// enables every byte of beat 0, memory's bad beat supplies nothing and the line completes clean. Otherwise
// the poison stays on the granules that take memory bytes, and both beats carry DERR.
struct CompletedErrorTest : UdpCase {
  static constexpr uint8_t BEAT0_POISON = 0x3;  // granules 0 and 1
  static constexpr uint64_t WHOLE_BEAT0 = 0x00f0000fffffffffull;
  static constexpr uint64_t PART_BEAT0 = 0x00f00000000000ffull;
  bool bad_beat = false;

  void configure(Config& cfg) override {
    UdpCase::configure(cfg);
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
  }

  void memory_read(Env&, uint64_t line, uint32_t, DatFlit* beats) override {
    if (!bad_beat || (line != lines[0] && line != lines[1])) return;
    beats[0].poison = BEAT0_POISON;
    beats[0].resp_err = ERR_DERR;
  }

  void read_with_bad_beat(uint64_t line, uint64_t mask) {
    take_udp(OWNER, line, mask);
    act("", [this](Env&) { bad_beat = true; });
    act("ReadUnique of the UDP line, memory beat 0 poisoned with DERR", [line](Env& e) {
      e.rnf[READER]->issue(REQ_READ_UNIQUE, line, true, 0);
    });
    wait_quiet();
    act("", [this, line, mask](Env& e) {
      bad_beat = false;
      const Txn* t = last(*e.rnf[READER], line);
      if (!t || t->op != REQ_READ_UNIQUE) {
        fail("ReadUnique of line %llx did not complete", (unsigned long long)line);
        return;
      }
      RefModel::PartialFill want = e.refm->partial_fill(line, mask, 0, ERR_OK, BEAT0_POISON, ERR_DERR, ERR_OK);
      if (t->rresp != RESP_UD_PD) defer("ReadUnique granted %s, expected UD_PD", resp_name(t->rresp));
      if (t->rpoison != want.poison) defer("ReadUnique got poison %02x, expected %02x", t->rpoison, want.poison);
      for (int b = 0; b < 2; b++)
        if (t->rerr_beat[b] != want.resp_err)
          defer("ReadUnique beat %d has RespErr %d, expected %d", b, t->rerr_beat[b], want.resp_err);
      uint64_t clean = ~granule_bytes(want.poison);
      for (int i = 0; i < LINE_BYTES; i++)
        if ((clean >> i & 1) && t->rdata.b[i] != want.data.b[i]) {
          defer("ReadUnique byte %d is %02x, expected %02x", i, t->rdata.b[i], want.data.b[i]);
          break;
        }
      note("owner bytes %016llx: CompData %s, poison %02x, RespErr %d and %d", (unsigned long long)mask,
           resp_name(t->rresp), t->rpoison, t->rerr_beat[0], t->rerr_beat[1]);

      // Memory's poison may be logged, so its record is cleared
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_MEM), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
  }

  void build(Env&) override {
    quiet_modes(0, policy_all(EHN_POLICY_NONE));
    read_with_bad_beat(lines[0], WHOLE_BEAT0);
    read_with_bad_beat(lines[1], PART_BEAT0);

    // Store over the poisoned granules, so that the flush writes a clean line
    act("", [this](Env& e) { e.rnf[READER]->store(lines[1], true); });
    finish();
  }
};

// Random traffic with UDP on, DCT and stash on, against the reference model and every invariant
struct RandomUdpTest : StepTest {
  uint64_t cycles = 30000;
  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }

  void configure(Config& cfg) override {
    cfg.num_rnf = 8;
    cfg.num_rni = 2;
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.allow_udp = true;
    cfg.rnf_weights[REQ_CLEAN_UNIQUE] = 8;
    cfg.rnf_weights[REQ_WRITE_BACK_PTL] = 20;
    cfg.rnf_weights[REQ_STASH_ONCE_SHARED] = 1;
    cfg.rni_weights[OP_ATOMIC] = 1;
    cfg.rni_weights[REQ_STASH_ONCE_SHARED] = 1;
    cfg.stash_en = 0xff;
  }

  void build(Env&) override {
    prologue(0);
    act("", [](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_DIRECT_CTRL, EHN_DIRECT_CTRL_DCT_EN);
      e.apb.push_write(EHN_STASH_EN, e.cfg.stash_en);
      program_drain(e, false);
    });
    wait_apb();
    act("DCT and stash on, UDP traffic starts", [this](Env& e) { traffic(e, true); });
    wait_cycles(cycles);
    epilogue();
  }

  void report(Env& env) override {
    uint64_t ptl = 0, cu = 0, stores = 0;
    for (auto& r : env.rnf) {
      ptl += r->op_count[REQ_WRITE_BACK_PTL];
      cu += r->op_count[REQ_CLEAN_UNIQUE];
      stores += r->op_count[OP_STORE];
    }
    note("UDP traffic: %llu CleanUnique, %llu stores, %llu WriteBackPtl, %llu SnpRespDataPtl, %llu forwarding snoops "
         "declined, %llu grants checked",
         (unsigned long long)cu, (unsigned long long)stores, (unsigned long long)ptl,
         (unsigned long long)env.counters["udp_snoop_data"], (unsigned long long)env.counters["udp_fwd_declined"],
         (unsigned long long)env.refm->grants);
    if (!g_log.failed && (env.counters["udp_snoop_data"] == 0 || ptl == 0))
      fail("the random traffic sent no SnpRespDataPtl or no WriteBackPtl");
  }
};

TestRegistration reg_wb_hit("udp-writeback-hit", maker<WriteBackHitTest>());
TestRegistration reg_wb_miss("udp-writeback-miss", maker<WriteBackMissTest>());
TestRegistration reg_read_once("udp-read-once", maker<ReadOnceTest>());
TestRegistration reg_read_clean("udp-read-clean", maker<ReadCleanTest>());
TestRegistration reg_read_dirty("udp-read-dirty", maker<ReadDirtyTest>());
TestRegistration reg_clean_shared("udp-clean-shared", maker<CleanTest>());
TestRegistration reg_clean_invalid("udp-clean-invalid", maker<CleanInvalidTest>());
TestRegistration reg_wu_ptl("udp-write-unique-ptl", maker<WriteUniquePtlTest>());
TestRegistration reg_atomic("udp-atomic", maker<AtomicTest>());
TestRegistration reg_stash_owner("udp-stash-owner", maker<StashOwnerTest>());
TestRegistration reg_stash_target("udp-stash-target", maker<StashTargetTest>());
TestRegistration reg_dct("udp-dct", maker<DctTest>());
TestRegistration reg_poison_fill("udp-poison-fill", maker<PoisonFillTest>());
TestRegistration reg_empty_beat("udp-empty-beat", maker<EmptyBeatTest>());
TestRegistration reg_random("udp-random", maker<RandomUdpTest>());
TestRegistration reg_passdirty_slc("udp-passdirty-slc", maker<PassDirtySlcTest>());
TestRegistration reg_backinv_none("udp-backinv-none", maker<BackInvalidateTest>());
TestRegistration reg_backinv_all("udp-backinv-all", maker<BackInvalidateAllTest>());
TestRegistration reg_backinv_hit("udp-backinv-hit", maker<BackInvalidateHitTest>());
TestRegistration reg_completed_error("udp-completed-error", maker<CompletedErrorTest>());

}  // namespace

}  // namespace ehn
