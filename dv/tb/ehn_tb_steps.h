// Step-driven top-level tests
#pragma once

#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>

#include "ehn_regs.h"
#include "ehn_tb_env.h"

namespace ehn {

inline int severity(int err) { return err == ERR_NDERR ? 3 : err == ERR_DERR ? 2 : 0; }

inline uint64_t region_line(const Config& cfg, uint64_t offset) { return (cfg.region_base >> 6) + offset; }

inline void mixed_weights(Config& cfg) {
  cfg.rnf_weights = {{REQ_READ_SHARED, 10},     {REQ_READ_CLEAN, 5},        {REQ_READ_NOT_SHARED_DIRTY, 5},
                     {REQ_READ_UNIQUE, 8},      {REQ_MAKE_UNIQUE, 3},       {REQ_READ_ONCE, 3},
                     {REQ_READ_NO_SNP, 2},      {REQ_WRITE_UNIQUE_FULL, 2}, {REQ_WRITE_UNIQUE_PTL, 2},
                     {REQ_WRITE_NO_SNP_FULL, 1}, {REQ_WRITE_NO_SNP_PTL, 1}, {REQ_CLEAN_SHARED, 2},
                     {REQ_CLEAN_INVALID, 1},    {REQ_MAKE_INVALID, 1},      {REQ_CLEAN_UNIQUE, 6},
                     {REQ_EVICT, 3},            {REQ_WRITE_BACK_FULL, 5},   {REQ_WRITE_BACK_PTL, 3},
                     {REQ_WRITE_CLEAN_FULL, 3}, {REQ_WRITE_EVICT_FULL, 2},  {OP_STORE, 15},
                     {OP_DROP, 2}};
  cfg.rni_weights = {{REQ_READ_ONCE, 4},        {REQ_READ_NO_SNP, 3},       {REQ_WRITE_UNIQUE_FULL, 2},
                     {REQ_WRITE_UNIQUE_PTL, 3}, {REQ_WRITE_NO_SNP_FULL, 1}, {REQ_WRITE_NO_SNP_PTL, 2},
                     {REQ_CLEAN_SHARED, 1},     {REQ_CLEAN_INVALID, 1},     {REQ_MAKE_INVALID, 1}};
}

// Lines that share SF sets, then lines in sets of their own
inline void mixed_footprint(Config& cfg) {
  for (int k = 0; k < 16; k++) cfg.footprint.push_back(region_line(cfg, 5 + (uint64_t)k * cfg.sf_sets));
  for (int k = 0; k < 8; k++) cfg.footprint.push_back(region_line(cfg, 6 + (uint64_t)(k + 3) * cfg.sf_sets));
  for (int i = 0; i < 24; i++) cfg.footprint.push_back(region_line(cfg, 100 + 37 * i));
}

// Directed lines, away from the random footprint and each in its own SF set
inline uint64_t spare_line(const Config& cfg, int k) { return region_line(cfg, 3000 + 11 * k); }

// Send SnpRespData for both beats of a line
inline void send_snoop_data(Env& env, const Requester& rn, const SnpFlit& f, const LineData& data, uint8_t resp,
                            uint32_t err = ERR_OK) {
  for (int beat = 0; beat < 2; beat++) {
    DatFlit d;
    d.tgt_id = f.src_id;
    d.src_id = rn.node_id;
    d.txn_id = f.txn_id;
    d.opcode = DAT_SNP_RESP_DATA;
    d.resp = resp;
    d.resp_err = err;
    d.data_id = beat;
    d.be = 0xffffffffu;
    std::memcpy(d.data, data.b + 32 * beat, BEAT_BYTES);
    env.send(CH_DAT, d.pack());
  }
}

// Answer a snoop that returns data with SnpRespData SC and RespErr DERR on both beats, keeping the line in SC.
// Returns false when the requester does not hold the line or the snoop asks for no data.
inline bool answer_data_derr(Env& env, Requester& rn, const SnpFlit& f) {
  uint64_t line = f.addr >> 3;
  auto it = rn.cache().find(line);
  if (!f.ret_to_src || it == rn.cache().end()) return false;
  LineData data = it->second.data;
  it->second.state = LS_SC;
  env.refm->snoop_answer(line, f.txn_id, f.opcode, rn.index, true, RESP_SC);
  send_snoop_data(env, rn, f, data, RESP_SC, ERR_DERR);
  note("SnpRespData SC with DERR for line %llx", (unsigned long long)line);
  return true;
}

// Test driven by a list of steps, each called once per cycle until it reports done
struct StepTest : Test {
  using Step = std::function<bool(Env&)>;
  struct Entry {
    std::string label;
    Step run;
  };
  std::deque<Entry> steps;
  bool entered = false;
  int traffic_rnf = -1;  // RN-Fs that run random traffic, -1 for every one
  bool log_mem_reads = false;
  std::string deferred_failure;

  // Report a broken rule at the end, so that the later steps still run
  void defer(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    char text[640];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    note("ERROR (reported at the end): %s", text);
    if (deferred_failure.empty()) deferred_failure = text;
  }

  // Snoops seen by the RN-Fs once record_snoops has been called, oldest first
  struct SnoopSeen {
    uint64_t cycle;
    int rn;
    int op;
    uint32_t txn;
    bool ret_to_src;
    uint64_t line;
    uint32_t fwd_nid;
    uint32_t fwd_txn;
    bool busy;  // the snooped requester had a request of its own to the line, or a pull, outstanding
  };
  std::vector<SnoopSeen> snoops;

  struct MemRead {
    uint64_t cycle;
    uint64_t line;
    int err[2];
    uint8_t poison;
  };
  std::map<uint32_t, MemRead> mem_reads;  // by TxnID
  uint64_t mem_reads_checked = 0, mem_reads_bad = 0;
  bool first_mem_error_seen = false;
  uint64_t first_mem_error_line = 0;

  void then(const std::string& label, Step s) { steps.push_back({label, std::move(s)}); }

  void act(const std::string& label, std::function<void(Env&)> f) {
    then(label, [f](Env& e) {
      f(e);
      return true;
    });
  }

  void wait_cycles(uint64_t n) {
    auto start = std::make_shared<uint64_t>(~0ull);
    then("", [n, start](Env& e) {
      if (*start == ~0ull) *start = e.now;
      return e.now - *start >= n;
    });
  }

  void wait_for(const std::string& what, std::function<bool(Env&)> cond, uint64_t limit = 60000) {
    auto start = std::make_shared<uint64_t>(~0ull);
    then("", [what, cond, limit, start](Env& e) {
      if (*start == ~0ull) *start = e.now;
      if (cond(e)) return true;
      if (e.now - *start > limit) {
        fail("%s: not reached within %llu cycles", what.c_str(), (unsigned long long)limit);
        return true;
      }
      return false;
    });
  }

  // Record every snoop to an RN-F, then let the test or the model answer it
  void record_snoops(Env& env) {
    for (auto& r : env.rnf) {
      Requester* rn = r.get();
      rn->snoop_override = [this, &env, rn](const SnpFlit& f) {
        uint64_t line = f.addr >> 3;
        snoops.push_back({env.now, rn->index, (int)f.opcode, f.txn_id, f.ret_to_src != 0, line, f.fwd_nid,
                          f.fwd_txn_id, rn->busy(line)});
        return answer(env, *rn, f);
      };
    }
  }

  // A test that answers a snoop itself returns true
  virtual bool answer(Env&, Requester&, const SnpFlit&) { return false; }

  // Take a line in UD: ReadUnique, then a store
  void take_dirty(int rn, uint64_t line) {
    act("", [rn, line](Env& e) { e.rnf[rn]->issue(REQ_READ_UNIQUE, line, true, 0); });
    wait_quiet();
    act("", [rn, line](Env& e) {
      if (!is_unique(e.rnf[rn]->state_of(line))) {
        fail("RN-F %d does not hold line %llx unique after ReadUnique", rn, (unsigned long long)line);
        return;
      }
      e.rnf[rn]->store(line, true);
    });
  }

  // Quiet for a while, so that the slice has also passed the last data on to memory
  void wait_quiet() {
    auto since = std::make_shared<uint64_t>(~0ull);
    wait_for("quiet slice", [since](Env& e) {
      if (!e.quiesced() || !e.apb.idle()) {
        *since = ~0ull;
        return false;
      }
      if (*since == ~0ull) *since = e.now;
      return e.now - *since >= 100;
    });
  }

  void wait_apb() {
    wait_for("register accesses", [](Env& e) { return e.apb.idle(); }, 400000);
  }

  void traffic(Env& env, bool on) {
    for (auto& r : env.rnf) r->random_traffic = on && (traffic_rnf < 0 || r->index < traffic_rnf);
    for (auto& r : env.rni) r->random_traffic = on;
  }

  void flush(Env& env) {
    for (auto& r : env.rnf) {
      std::vector<std::pair<uint64_t, LineState>> lines;
      for (auto& kv : r->cache()) lines.push_back({kv.first, kv.second.state});
      for (auto& l : lines) {
        if (l.second == LS_UD || l.second == LS_SD) {
          r->issue(REQ_WRITE_BACK_FULL, l.first, false, r->qos_class);
        } else if (l.second == LS_UDP) {
          r->issue(REQ_WRITE_BACK_PTL, l.first, false, r->qos_class);
        } else {
          r->issue(REQ_EVICT, l.first, false, r->qos_class);
        }
      }
    }
  }

  uint64_t completed(Env& env) {
    uint64_t n = 0;
    for (auto& r : env.rnf) n += r->completed;
    for (auto& r : env.rni) n += r->completed;
    return n;
  }

  // Reset, register programming, then random traffic for the given cycles
  void prologue(uint64_t traffic_cycles) {
    then("", [](Env& e) { return !e.in_reset(); });
    act("", [](Env& e) { e.start_config(); });
    wait_for("register programming", [](Env& e) { return e.config_done(); }, 400000);
    if (traffic_cycles) {
      act("registers programmed, traffic starts", [this](Env& e) { traffic(e, true); });
      wait_cycles(traffic_cycles);
      act("traffic stops", [this](Env& e) { traffic(e, false); });
      wait_quiet();
    }
  }

  // Flush every cache, check that no error record is left and compare memory with the reference
  void epilogue() {
    act("draining", [this](Env& e) { traffic(e, false); });
    wait_quiet();
    act("", [this](Env& e) { flush(e); });
    wait_quiet();
    act("caches flushed", [this](Env& e) { after_flush(e); });
    wait_cycles(200);
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    then("", clean_step());
    act("", [](Env& e) { e.refm->final_check(); });
    act("", [this](Env&) {
      if (!deferred_failure.empty()) fail("%s", deferred_failure.c_str());
    });
  }

  // Allocate nothing in the SLC through the drain handshake, so that every read goes to memory
  void slc_alloc_off(const std::string& label) {
    act(label, [](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_GROUP_POLICY, 0xaa);
      e.apb.push_check(EHN_GROUP_POLICY, ~0u, 0xaa);
      program_drain(e, false);
    });
    wait_apb();
  }

  // Change CTRL modes through the drain handshake
  void set_ctrl(uint32_t modes) {
    act("", [modes](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | modes);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ | modes);
      e.apb.push_write(EHN_CTRL, modes);
      e.apb.push_check(EHN_CTRL, ~0u, modes);
    });
    wait_apb();
  }

  // Request the drain and poll STATUS, naming the busy units if it does not complete in time. With defer set,
  // the test goes on and fails at its end, so that the steps after the drain are still checked.
  void drain_within(const std::string& label, uint64_t budget, bool defer = false) {
    auto status = std::make_shared<uint32_t>(0);
    auto start = std::make_shared<uint64_t>(~0ull);
    act(label, [](Env& e) { e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ); });
    then("", [this, status, start, budget, defer](Env& e) {
      if (*start == ~0ull) *start = e.now;
      if (!e.apb.idle()) return false;
      if (*status & EHN_STATUS_DRAINED) {
        note("drained after %llu cycles", (unsigned long long)(e.now - *start));
        return true;
      }
      if (e.now - *start > budget) {
        char text[160];
        std::snprintf(text, sizeof text, "not drained %llu cycles after the request: STATUS %08x, idle flags %02x",
                      (unsigned long long)budget, *status, *status >> EHN_STATUS_IDLE_SHIFT & EHN_STATUS_IDLE_MASK);
        if (!defer) {
          fail("%s", text);
        } else {
          StepTest::defer("%s", text);
        }
        return true;
      }
      e.apb.push_read(EHN_STATUS, status.get());
      return false;
    });
  }

  // Check one error record, then clear it
  static void expect_record(Env& e, uint32_t s, uint32_t sev, bool check_addr, uint64_t addr, uint32_t info_mask,
                            uint32_t info) {
    e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_SEV_MASK << EHN_ERR_STATUS_SEV_SHIFT,
                     EHN_ERR_STATUS_VALID | sev << EHN_ERR_STATUS_SEV_SHIFT);
    if (check_addr) {
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)addr);
      e.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
    }
    if (info_mask) e.apb.push_check(EHN_ERR_INFO(s), info_mask, info);
    e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_SRC(s), EHN_IRQ_SRC(s));
    e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 0);
  }

  void start(Env& env) override {
    if (log_mem_reads) {
      env.mem->on_read = [this, &env](uint64_t line, uint32_t txn, DatFlit* beats) {
        memory_read(env, line, txn, beats);
        MemRead m{env.now, line, {(int)beats[0].resp_err, (int)beats[1].resp_err},
                  (uint8_t)(beats[0].poison | beats[1].poison << 4)};
        mem_reads[txn] = m;
        bool bad = m.poison || m.err[0] != ERR_OK || m.err[1] != ERR_OK;
        if (bad) mem_reads_bad++;
        if (bad && !first_mem_error_seen) {
          first_mem_error_seen = true;
          first_mem_error_line = line;
        }
      };
    }
    build(env);
  }

  virtual void build(Env& env) = 0;
  virtual void after_flush(Env&) {}
  virtual void memory_read(Env&, uint64_t, uint32_t, DatFlit*) {}
  virtual void read_checked(Env&, Requester&, const Txn&) {}

  // Check that a read served from memory carries its poison exactly and a RespErr at least as bad
  void read_done(Env& env, Requester& r, const Txn& t) override {
    if (log_mem_reads && !t.expect_error) {
      auto it = mem_reads.find((uint32_t)t.dbid);
      if (it != mem_reads.end() && it->second.line == t.line && it->second.cycle >= t.first_issue) {
        const MemRead& m = it->second;
        mem_reads_checked++;
        if (t.rpoison != m.poison)
          fail("RN %u: %s txn %02x line %llx: poison %02x, memory sent %02x", r.node_id, req_op_name(t.op), t.id,
               (unsigned long long)t.line, t.rpoison, m.poison);
        for (int b = 0; b < 2; b++) {
          if (severity(t.rerr_beat[b]) < severity(m.err[b]))
            fail("RN %u: %s txn %02x line %llx: beat %d RespErr %d, memory sent %d", r.node_id, req_op_name(t.op),
                 t.id, (unsigned long long)t.line, b, t.rerr_beat[b], m.err[b]);
        }
        mem_reads.erase(it);
      }
    }
    read_checked(env, r, t);
  }

  bool step(Env& env) override {
    while (!steps.empty()) {
      Entry& s = steps.front();
      if (!entered) {
        if (!s.label.empty()) note("%s", s.label.c_str());
        entered = true;
      }
      if (!s.run(env)) return false;
      steps.pop_front();
      entered = false;
      if (g_log.failed) return true;
    }
    return true;
  }
};

template <typename T>
TestMaker maker() {
  return [] { return std::make_unique<T>(); };
}

}  // namespace ehn
