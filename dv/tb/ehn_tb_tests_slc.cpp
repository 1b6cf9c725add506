// System-level cache tests

#include <memory>

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

constexpr int SLC_TAG_WAY_W = SLC_TAG_ENTRY_W + secded_check_w(SLC_TAG_ENTRY_W);
constexpr int SLC_TAG_BITS = SLC_TAG_ENTRY_W - 10;
constexpr int GRAN_ECC_W = 72;

// One way of an SLC tag row, read from the RAM model without its check bits
struct TagWay {
  bool valid = false;
  bool dirty = false;
  uint8_t poison = 0;
  uint64_t tag = 0;
};

struct SlcPlace {
  int set = 0;
  int bank = 0;
  int tag_row = 0;
  uint64_t tag = 0;
};

SlcPlace place(const Env& e, uint64_t line) {
  SlcPlace p;
  p.set = (int)(line & (uint64_t)(e.cfg.slc_sets - 1));
  p.bank = p.set & 3;
  p.tag_row = p.set >> 2;
  p.tag = line >> __builtin_ctz(e.cfg.slc_sets);
  return p;
}

TagWay tag_way(const Env& e, int set, int way) {
  const Bits& row = e.slct[set & 3]->peek(set >> 2);
  int lo = way * SLC_TAG_WAY_W;
  TagWay t;
  t.tag = row.get(lo, SLC_TAG_BITS);
  t.poison = (uint8_t)row.get(lo + SLC_TAG_BITS, 8);
  t.dirty = row.bit(lo + SLC_TAG_BITS + 8);
  t.valid = row.bit(lo + SLC_TAG_BITS + 9);
  return t;
}

// Way that holds the line, or -1
int slc_way(const Env& e, uint64_t line) {
  SlcPlace p = place(e, line);
  int found = -1;
  for (int w = 0; w < WAYS; w++) {
    TagWay t = tag_way(e, p.set, w);
    if (!t.valid || t.tag != p.tag) continue;
    if (found >= 0) fail("SLC set %d holds line %llx in ways %d and %d", p.set, (unsigned long long)line, found, w);
    found = w;
  }
  return found;
}

int data_row(int set, int way) { return (set >> 2) * WAYS + way; }

LineData slc_data(const Env& e, int set, int way) {
  const Bits& row = e.slcd[set & 3]->peek(data_row(set, way));
  LineData d;
  for (int g = 0; g < 8; g++) {
    uint64_t v = row.get(g * GRAN_ECC_W, 64);
    std::memcpy(d.b + 8 * g, &v, 8);
  }
  return d;
}

uint32_t group_map_word(const std::map<int, int>& group_of, int word) {
  uint32_t v = 0;
  for (auto& kv : group_of)
    if (kv.first / 16 == word) v |= (uint32_t)kv.second << EHN_GROUP_MAP_SHIFT(kv.first);
  return v;
}

// Step test that follows the SLC arrays and the memory traffic of each line
struct SlcTest : StepTest {
  struct ReadSeen {
    int resp = -1;
    int err[2] = {-1, -1};
    uint8_t poison = 0;
    uint64_t latency = 0;
    LineData data;
  };
  std::map<uint64_t, ReadSeen> seen;  // last read of each line
  std::map<uint64_t, uint64_t> line_reads, line_writes, base_reads, base_writes;
  std::vector<std::pair<int, int>> data_writes;  // SLC data-bank row writes as (bank, row)

  // Write every dirty SLC copy of the lines to memory
  void clean_lines(std::vector<uint64_t> lines) { then("", clean_step(lines)); }

  // Flush the caches and clean every SLC line before the final check
  void epilogue() {
    act("draining", [this](Env& e) { traffic(e, false); });
    wait_quiet();
    act("", [this](Env& e) { flush(e); });
    wait_quiet();
    act("caches flushed, cleaning every line", [](Env&) {});
    clean_lines({});
    act("", [](Env& e) { check_error_records(e, 0); });
    wait_apb();
    act("", [](Env& e) { e.refm->final_check(); });
  }

  // Change CTRL modes through the drain handshake. The drain request keeps the present modes, because a CTRL
  // write that changes a mode outside the drained state is refused.
  uint32_t ctrl_modes = 0;
  void set_ctrl(uint32_t modes, std::function<void(Env&)> more = nullptr) {
    act("", [this, modes, more](Env& e) {
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | ctrl_modes);
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      ctrl_modes = modes;
      if (more) more(e);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | modes);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ | modes);
      e.apb.push_write(EHN_CTRL, modes);
      e.apb.push_check(EHN_CTRL, ~0u, modes);
    });
    wait_apb();
  }

  // Program the partition groups through the drain handshake
  void set_groups(std::map<int, int> group_of, uint32_t policies, std::array<uint32_t, 4> masks) {
    act("", [this, group_of, policies, masks](Env& e) {
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | ctrl_modes);
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      for (int w = 0; w < 3; w++) e.apb.push_write(EHN_GROUP_MAP(16 * w), group_map_word(group_of, w));
      e.apb.push_write(EHN_GROUP_POLICY, policies);
      for (int g = 0; g < 4; g++) e.apb.push_write(EHN_WAY_MASK(g), masks[g]);
      for (int w = 0; w < 3; w++) e.apb.push_check(EHN_GROUP_MAP(16 * w), ~0u, group_map_word(group_of, w));
      e.apb.push_check(EHN_GROUP_POLICY, 0xff, policies);
      for (int g = 0; g < 4; g++) e.apb.push_check(EHN_WAY_MASK(g), EHN_WAY_MASK_MASK, masks[g]);
      e.apb.push_write(EHN_CTRL, ctrl_modes);
    });
    wait_apb();
  }

  // Issue one request and wait until the slice is quiet again
  void request(Requester* r, int op, uint64_t line, bool ack = false) {
    act("", [r, op, line, ack](Env&) {
      if (r->issue(op, line, ack, r->qos_class) < 0)
        fail("%s of line %llx not issued", req_op_name(op), (unsigned long long)line);
    });
    wait_quiet();
  }

  void read_line(Requester* r, uint64_t line) {
    request(r, r->caching ? REQ_READ_SHARED : REQ_READ_ONCE, line, r->caching);
    if (r->caching) act("", [r, line](Env&) {
        if (r->state_of(line) != LS_I) r->issue(REQ_EVICT, line, false, r->qos_class);
      });
    if (r->caching) wait_quiet();
  }

  // Full-line write with data of the requester's choosing
  void write_full(Requester* r, uint64_t line) { request(r, REQ_WRITE_UNIQUE_FULL, line); }

  // Memory reads and writes of a line since the last mark
  void mark(std::vector<uint64_t> lines) {
    act("", [this, lines](Env&) {
      for (uint64_t l : lines) {
        base_reads[l] = line_reads[l];
        base_writes[l] = line_writes[l];
      }
    });
  }

  void expect_memory(uint64_t line, int reads, int writes, const std::string& what) {
    act("", [this, line, reads, writes, what](Env&) {
      uint64_t r = line_reads[line] - base_reads[line], w = line_writes[line] - base_writes[line];
      if ((reads >= 0 && r != (uint64_t)reads) || (writes >= 0 && w != (uint64_t)writes))
        fail("%s: line %llx saw %llu memory reads and %llu writes, expected %d and %d", what.c_str(),
             (unsigned long long)line, (unsigned long long)r, (unsigned long long)w, reads, writes);
      base_reads[line] = line_reads[line];
      base_writes[line] = line_writes[line];
    });
  }

  // A read by a requester of a group that allocates nothing shows whether the line is in the SLC
  void probe(Requester* observer, uint64_t line, bool hit, const std::string& what) {
    mark({line});
    read_line(observer, line);
    expect_memory(line, hit ? 0 : 1, -1, what + (hit ? ": the read must hit the SLC" : ": the read must miss the SLC"));
  }

  void expect_read(uint64_t line, uint8_t poison, bool derr, const std::string& what) {
    act("", [this, line, poison, derr, what](Env&) {
      auto it = seen.find(line);
      if (it == seen.end()) {
        fail("%s: no read of line %llx completed", what.c_str(), (unsigned long long)line);
        return;
      }
      const ReadSeen& s = it->second;

      // A beat with a poisoned granule carries DERR, and a beat without may carry either
      bool ok = s.poison == poison;
      for (int b = 0; b < 2; b++) {
        bool beat_poisoned = (poison >> (4 * b) & 0xf) != 0;
        if (!derr && s.err[b] != ERR_OK) ok = false;
        if (derr && beat_poisoned && s.err[b] != ERR_DERR) ok = false;
        if (derr && s.err[b] != ERR_OK && s.err[b] != ERR_DERR) ok = false;
      }
      if (derr && s.err[0] != ERR_DERR && s.err[1] != ERR_DERR) ok = false;
      if (!ok)
        fail("%s: line %llx read with poison %02x and RespErr %d/%d, expected poison %02x%s", what.c_str(),
             (unsigned long long)line, s.poison, s.err[0], s.err[1], poison,
             derr ? " with DERR on each poisoned beat" : " and RespErr OK");
      seen.erase(it);
    });
  }

  // The line's way in the SLC, its dirty bit and poison bits as the tag row holds them
  void expect_tag(uint64_t line, int dirty, int poison, const std::string& what) {
    act("", [line, dirty, poison, what](Env& e) {
      int w = slc_way(e, line);
      if (w < 0) {
        fail("%s: line %llx is not in the SLC", what.c_str(), (unsigned long long)line);
        return;
      }
      TagWay t = tag_way(e, place(e, line).set, w);
      if ((dirty >= 0 && t.dirty != (dirty != 0)) || (poison >= 0 && t.poison != poison))
        fail("%s: line %llx in SLC way %d has dirty %d poison %02x, expected dirty %d poison %02x", what.c_str(),
             (unsigned long long)line, w, t.dirty, t.poison, dirty, poison & 0xff);
    });
  }

  void expect_absent(uint64_t line, const std::string& what) {
    act("", [line, what](Env& e) {
      int w = slc_way(e, line);
      if (w >= 0) fail("%s: line %llx is still in SLC way %d", what.c_str(), (unsigned long long)line, w);
    });
  }

  // The SLC data row of a dirty line must hold the reference value
  void expect_slc_data(uint64_t line, const std::string& what) {
    act("", [line, what](Env& e) {
      int w = slc_way(e, line);
      if (w < 0) {
        fail("%s: line %llx is not in the SLC", what.c_str(), (unsigned long long)line);
        return;
      }
      LineData d = slc_data(e, place(e, line).set, w);
      LineData ref = e.refm->current(line);
      if (d != ref)
        fail("%s: SLC way %d of line %llx holds\n  %s\n  reference %s", what.c_str(), w, (unsigned long long)line,
             hex_line(d).c_str(), hex_line(ref).c_str());
    });
  }

  // A record that a corrected error may have filled must say corrected, and is then cleared
  void clear_corrected(std::vector<uint32_t> sources) {
    auto status = std::make_shared<std::vector<uint32_t>>(sources.size());
    act("", [sources, status](Env& e) {
      for (size_t i = 0; i < sources.size(); i++) e.apb.push_read(EHN_ERR_STATUS(sources[i]), &(*status)[i]);
    });
    wait_apb();
    act("", [sources, status](Env& e) {
      for (size_t i = 0; i < sources.size(); i++) {
        uint32_t st = (*status)[i];
        uint32_t sev = st >> EHN_ERR_STATUS_SEV_SHIFT & EHN_ERR_STATUS_SEV_MASK;
        if ((st & EHN_ERR_STATUS_VALID) && sev != EHN_ERR_SEV_CORRECTED)
          fail("error record %u holds severity %u after corrected errors only", sources[i], sev);
        e.apb.push_write(EHN_ERR_STATUS(sources[i]), EHN_ERR_STATUS_VALID);
      }
    });
    wait_apb();
  }

  void clear_records(std::vector<uint32_t> sources) {
    act("", [sources](Env& e) {
      for (uint32_t s : sources) e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
  }

  void start(Env& env) override {
    env.mem->on_read = [this](uint64_t line, uint32_t, DatFlit*) { line_reads[line]++; };
    env.mem->on_write = [this](uint64_t line, bool) { line_writes[line]++; };
    for (int b = 0; b < SLC_DATA_BANKS; b++)
      env.slcd[b]->on_write = [this, b](int row, Bits&) { data_writes.push_back({b, row}); };
    StepTest::start(env);
  }

  void read_checked(Env& env, Requester& r, const Txn& t) override {
    ReadSeen s;
    s.resp = t.rresp;
    s.err[0] = t.rerr_beat[0];
    s.err[1] = t.rerr_beat[1];
    s.poison = t.rpoison;
    s.data = t.rdata;
    uint64_t sampled = env.req_sample_cycle(r.node_id, (uint32_t)t.id);
    s.latency = sampled && t.first_data_at >= sampled ? t.first_data_at - sampled : 0;
    seen[t.line] = s;
  }
};

// Requesters with an idle link partner that returns every credit at once
void idle_link(Config& cfg) {
  cfg.tx_credits_min = 16;
  cfg.tx_credits_max = 16;
  cfg.credit_delay_max = 0;
  cfg.credit_return_prob = 1.0;
  cfg.in_flit_prob = 1.0;
  cfg.comp_ack_delay_max = 0;
  cfg.wdata_delay_max = 0;
  cfg.snoop_delay_max = 0;
}

// A read that hits the SLC on an idle slice, from REQ sampled to the first DAT flit
struct LatencyTest : SlcTest {
  static constexpr uint64_t LIMIT = 18;
  std::vector<uint64_t> lines;
  uint64_t worst = 0, best = ~0ull, miss_worst = 0;

  void configure(Config& cfg) override {
    idle_link(cfg);
    cfg.num_rnf = 2;
    cfg.num_rni = 1;
    for (int k = 0; k < 8; k++) lines.push_back(region_line(cfg, 64 + 5 * k));
  }

  void build(Env& env) override {
    Requester* i0 = env.rni[0].get();
    Requester* f0 = env.rnf[0].get();
    prologue(0);
    act("bringing the lines into the SLC", [](Env&) {});
    for (uint64_t l : lines) {
      mark({l});
      read_line(i0, l);
      expect_memory(l, 1, 0, "first read");
      act("", [this, l](Env&) { miss_worst = std::max(miss_worst, seen[l].latency); });
    }
    act("reading them again on an idle slice", [](Env&) {});
    for (size_t k = 0; k < lines.size(); k++) {
      uint64_t l = lines[k];
      Requester* r = k % 2 ? f0 : i0;
      auto snoops = std::make_shared<uint64_t>(0);
      act("", [snoops](Env& e) { *snoops = e.counters["snoops"]; });
      mark({l});
      read_line(r, l);
      expect_memory(l, 0, 0, "second read");
      act("", [this, l, r, snoops](Env& e) {
        uint64_t lat = seen[l].latency;
        if (e.counters["snoops"] != *snoops) fail("the read of line %llx sent a snoop", (unsigned long long)l);
        if (lat == 0) fail("no latency recorded for line %llx", (unsigned long long)l);
        note("%s line %llx hit: first DAT flit %llu cycles after the REQ flit was sampled",
             req_op_name(r->caching ? REQ_READ_SHARED : REQ_READ_ONCE), (unsigned long long)l,
             (unsigned long long)lat);
        worst = std::max(worst, lat);
        best = std::min(best, lat);
      });
    }
    act("", [this](Env&) {
      note("SLC read-hit latency %llu to %llu cycles (limit %llu), read-miss latency up to %llu cycles",
           (unsigned long long)best, (unsigned long long)worst, (unsigned long long)LIMIT,
           (unsigned long long)miss_worst);
      if (worst > LIMIT)
        fail("SLC read-hit latency %llu cycles, over the limit of %llu", (unsigned long long)worst,
             (unsigned long long)LIMIT);
    });
    epilogue();
  }
};

// 32 RN-Fs reading and writing lines of their own that stay in the SLC
struct ThroughputTest : SlcTest {
  static constexpr uint64_t WINDOW = 20000;
  static constexpr double LIMIT = 0.85;
  static constexpr int LINES_EACH = 16;
  uint64_t dat0 = 0, mem_dat0 = 0, reads0 = 0, writes0 = 0, mem_reads0 = 0, start_cycle = 0;
  std::vector<uint64_t> perf0;
  std::map<std::string, uint64_t> counters0;

  void configure(Config& cfg) override {
    idle_link(cfg);
    cfg.credit_delay_max = 2;
    cfg.comp_ack_delay_max = 2;
    cfg.wdata_delay_max = 2;
    cfg.num_rnf = 32;
    cfg.num_rni = 0;
    cfg.issue_prob = 1.0;
    cfg.max_outstanding = 2;
    cfg.rnf_weights = {{REQ_READ_ONCE, 7}, {REQ_WRITE_UNIQUE_FULL, 3}};
    for (int k = 0; k < 32 * LINES_EACH; k++) cfg.footprint.push_back(region_line(cfg, 4096 + k));
    cfg.progress_every = 10000;
  }

  uint64_t count_ops(Env& env, int op) {
    uint64_t n = 0;
    for (auto& r : env.rnf) n += r->op_count[op];
    return n;
  }

  void build(Env& env) override {
    for (int k = 0; k < 32; k++)
      for (int i = 0; i < LINES_EACH; i++) env.rnf[k]->footprint.push_back(env.cfg.footprint[k * LINES_EACH + i]);
    prologue(0);
    act("warming the footprint into the SLC", [](Env& e) {
      for (auto& r : e.rnf)
        for (uint64_t l : r->footprint)
          if (r->issue(REQ_READ_ONCE, l, false, 0) < 0) fail("warm-up read of line %llx not issued", (unsigned long long)l);
    });
    wait_quiet();
    act("random reads and writes", [this](Env& e) { traffic(e, true); });
    wait_cycles(2000);
    act("measuring", [this](Env& e) {
      start_cycle = e.now;
      dat0 = e.out_flits(CH_DAT);
      mem_dat0 = e.counters["dat_to_mem"];
      reads0 = count_ops(e, REQ_READ_ONCE);
      writes0 = count_ops(e, REQ_WRITE_UNIQUE_FULL);
      mem_reads0 = e.mem->reads;
      perf0 = e.perf_counts();
      counters0 = e.counters;
    });
    wait_cycles(WINDOW);
    act("", [this](Env& e) {
      uint64_t cycles = e.now - start_cycle;
      uint64_t mem_dat = e.counters["dat_to_mem"] - mem_dat0;
      uint64_t comp_data = e.out_flits(CH_DAT) - dat0 - mem_dat;
      uint64_t reads = count_ops(e, REQ_READ_ONCE) - reads0, writes = count_ops(e, REQ_WRITE_UNIQUE_FULL) - writes0;
      uint64_t mem_reads = e.mem->reads - mem_reads0;
      double rate = (double)comp_data / (double)cycles;
      note("%llu cycles: %llu reads and %llu writes issued, %llu CompData beats (%.3f per cycle, limit %.2f), "
           "%llu DAT beats to memory, %llu memory reads",
           (unsigned long long)cycles, (unsigned long long)reads, (unsigned long long)writes,
           (unsigned long long)comp_data, rate, LIMIT, (unsigned long long)mem_dat, (unsigned long long)mem_reads);
      report_stalls(e);
      if (rate < LIMIT) fail("outbound data %.3f beats per cycle, under the limit of %.2f", rate, LIMIT);
      if (mem_reads * 100 > reads) fail("%llu memory reads for %llu reads of an SLC-resident footprint",
                                         (unsigned long long)mem_reads, (unsigned long long)reads);
      traffic(e, false);
    });
    epilogue();
  }

  // Print the stall counters over the window, each as a share of the cycles or of its events
  void report_stalls(Env& e) {
    std::vector<uint64_t> perf = e.perf_counts();
    std::vector<double> d(PERF_COUNTS);
    for (int i = 0; i < PERF_COUNTS; i++) d[i] = (double)(perf[i] - perf0[i]);
    double cycles = d[0] > 0 ? d[0] : 1;
    auto per = [&](const char* what, int i) { note("  %-46s %8.0f  %.3f per cycle", what, d[i], d[i] / cycles); };
    auto mean = [&](const char* what, int i) { note("  %-46s %8.2f", what, d[i] / cycles); };
    note("stall counters over %.0f cycles", cycles);
    per("result passes", 1);
    per("request passes", 2);
    per("replay passes", 3);
    per("victim passes", 4);
    per("maintenance passes", 5);
    per("S1 cycles with no pass", 6);
    per("S1 cycles with nothing offered", 7);
    per("result offer held: same set", 8);
    per("result offer held: bank port", 9);
    per("result offer held: snoop queue room", 10);
    per("result offer held: other", 11);
    per("request offer held: same set", 12);
    per("request offer held: bank port", 13);
    per("request offer held: snoop queue room", 14);
    per("request offer held: lost to a higher pass", 15);
    per("passes cancelled on a victim-buffer match", 16);
    per("passes replayed", 17);
    per("replays lacking a victim-buffer entry", 18);
    per("replays lacking data-buffer lines", 19);
    per("replays lacking a memory read slot", 20);
    per("replays lacking a memory write slot", 21);
    per("replays lacking SLC command room", 22);
    per("tag-pipe outcomes", 23);
    mean("mean tracker entries live", 24);
    mean("mean entries ready for a request pass", 25);
    mean("mean entries ready for a replay pass", 26);
    mean("mean entries ready for a result pass", 27);
    note("  %-46s %8llu", "peak tracker entries live", (unsigned long long)perf[28]);
    mean("mean tag-pipe SLC command queue", 29);
    mean("mean SLC data command queue", 30);
    per("SLC data commands", 31);
    per("SLC data queue not ready", 32);
    per("SLC data commands issued to a bank", 33);
    per("SLC data bank accesses", 34);
    per("SLC data bank write-backs", 35);
    per("SLC head waiting: write data fetch", 36);
    per("SLC head waiting: same row in flight", 37);
    per("SLC head waiting: checked lines full", 38);
    per("SLC head waiting: bank busy", 39);
    per("SLC head waiting: write-back holds the bank", 40);
    per("SLC data-buffer write refused", 41);
    per("SLC data-buffer read refused", 42);
    per("tracker send offered", 43);
    per("tracker send held: read port taken", 44);
    per("tracker send held: send slots full", 45);
    per("memory send held", 46);
    per("data-buffer reads for a merge", 47);
    per("data-buffer reads for the SLC", 48);
    per("data-buffer beat writes from link RX", 49);
    per("data-buffer beat writes from the SLC", 50);
    per("DAT beat held for a link credit", 51);
    per("DAT beats CompData", 52);
    per("DAT beats write data to memory", 53);
    per("DAT beats other", 54);
    per("cycles with no DAT beat offered", 55);
    for (const char* op : {"ReadOnce", "WriteUniqueFull"}) {
      std::string name = op;
      double count = (double)(e.counters["latency_count_" + name] - counters0["latency_count_" + name]);
      double sum = (double)(e.counters["latency_sum_" + name] - counters0["latency_sum_" + name]);
      double data = (double)(e.counters["latency_data_sum_" + name] - counters0["latency_data_sum_" + name]);
      if (count > 0)
        note("  %-16s %6.0f done, mean %.1f cycles REQ to completion, %.1f to first data", op, count, sum / count,
             data / count);
    }
  }
};

// A read miss fills the SLC, and the next read hits it
struct HitTest : SlcTest {
  std::vector<uint64_t> lines;

  void configure(Config& cfg) override {
    cfg.num_rnf = 2;
    cfg.num_rni = 1;
    for (int k = 0; k < 4; k++) lines.push_back(region_line(cfg, 900 + k));
  }

  void build(Env& env) override {
    Requester* i0 = env.rni[0].get();
    Requester* f1 = env.rnf[1].get();
    prologue(0);
    for (uint64_t l : lines) {
      auto before = std::make_shared<size_t>(0);
      act("read miss", [this, before](Env&) { *before = data_writes.size(); });
      mark({l});
      read_line(i0, l);
      expect_memory(l, 1, 0, "first read");
      expect_tag(l, 0, 0, "after the fill");
      act("", [this, l, before](Env& e) {
        SlcPlace p = place(e, l);
        int w = slc_way(e, l);
        if (w != 0) fail("line %llx filled way %d of an empty set, expected way 0", (unsigned long long)l, w);
        bool written = false;
        for (size_t i = *before; i < data_writes.size(); i++)
          if (data_writes[i].first == p.bank && data_writes[i].second == data_row(p.set, 0)) written = true;
        if (!written) fail("no write of SLC data bank %d row %d for line %llx", p.bank, data_row(p.set, 0),
                           (unsigned long long)l);
      });
      expect_slc_data(l, "after the fill");
      mark({l});
      read_line(i0, l);
      expect_memory(l, 0, 0, "ReadOnce after the fill");
      read_line(f1, l);
      expect_memory(l, 0, 0, "ReadShared after the fill");
      act("", [this, l](Env&) {
        if (seen[l].resp != RESP_UC) fail("ReadShared of line %llx hit and was granted %s, expected UC",
                                          (unsigned long long)l, resp_name(seen[l].resp));
      });
    }
    epilogue();
  }
};

// Allocation by policy and way mask, each group with a requester of its own
struct PolicyTest : SlcTest {
  uint64_t base = 0;
  uint64_t line(int k) const { return base + (uint64_t)k; }

  void configure(Config& cfg) override {
    cfg.num_rnf = 4;
    cfg.num_rni = 1;
    base = region_line(cfg, 1200);
  }

  void build(Env& env) override {
    Requester* f[4] = {env.rnf[0].get(), env.rnf[1].get(), env.rnf[2].get(), env.rnf[3].get()};
    Requester* obs = env.rni[0].get();
    int slc_sets = env.cfg.slc_sets;
    uint32_t policies = EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(0) | EHN_POLICY_VICTIM << EHN_GROUP_POLICY_SHIFT(1) |
                        EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(2) | EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(3);
    prologue(0);
    set_groups({{0, 0}, {1, 1}, {2, 2}, {3, 3}, {32, 2}}, policies, {0xffff, 0xffff, 0xffff, 0x0f00});

    // Read misses
    const bool read_alloc[3] = {true, false, false};
    for (int g = 0; g < 3; g++) {
      uint64_t l = line(g);
      act("read miss by group " + std::to_string(g), [](Env&) {});
      read_line(f[g], l);
      probe(obs, l, read_alloc[g], "read miss by group " + std::to_string(g));
    }

    // Full-line write misses
    for (int g = 0; g < 3; g++) {
      uint64_t l = line(10 + g);
      act("full-line write miss by group " + std::to_string(g), [](Env&) {});
      mark({l});
      write_full(f[g], l);
      expect_memory(l, 0, g == 0 ? 0 : 1, "full-line write by group " + std::to_string(g));
      if (g == 0) expect_tag(l, 1, 0, "full-line write by group 0");
      if (g == 0) expect_slc_data(l, "full-line write by group 0");
      probe(obs, l, g == 0, "full-line write by group " + std::to_string(g));
    }

    // Dirty copy-backs
    for (int g = 0; g < 3; g++) {
      uint64_t l = line(20 + g);
      act("dirty copy-back by group " + std::to_string(g), [](Env&) {});
      request(f[g], REQ_READ_UNIQUE, l, true);
      act("", [f, g, l](Env&) { f[g]->store(l, true); });
      mark({l});
      request(f[g], REQ_WRITE_BACK_FULL, l);
      expect_memory(l, 0, g == 2 ? 1 : 0, "WriteBackFull by group " + std::to_string(g));
      if (g != 2) expect_slc_data(l, "WriteBackFull by group " + std::to_string(g));
      probe(obs, l, g != 2, "WriteBackFull by group " + std::to_string(g));
    }

    // Clean copy-backs of WriteEvictFull
    for (int g = 1; g < 3; g++) {
      uint64_t l = line(30 + g);
      act("WriteEvictFull by group " + std::to_string(g), [](Env&) {});
      request(f[g], REQ_READ_SHARED, l, true);
      act("", [f, g, l](Env&) {
        if (f[g]->state_of(l) != LS_UC) fail("ReadShared of an uncached line granted %s", state_name(f[g]->state_of(l)));
      });
      mark({l});
      request(f[g], REQ_WRITE_EVICT_FULL, l);
      expect_memory(l, 0, 0, "WriteEvictFull by group " + std::to_string(g));
      if (g == 1) expect_tag(l, 0, 0, "WriteEvictFull by group 1");
      probe(obs, l, g == 1, "WriteEvictFull by group " + std::to_string(g));
    }

    // Hits are served and updated for a group that allocates nothing
    act("hit by group 2", [](Env&) {});
    mark({line(0)});
    write_full(f[2], line(0));
    expect_memory(line(0), 0, 0, "full-line write by group 2 to a line in the SLC");
    expect_tag(line(0), 1, 0, "full-line write by group 2 to a line in the SLC");
    expect_slc_data(line(0), "full-line write by group 2 to a line in the SLC");
    probe(obs, line(0), true, "read of the updated line");

    // Way mask 0x0f00: four fills take ways 8 to 11 in order, a fifth replaces one of them
    act("way mask of group 3", [](Env&) {});
    auto before = std::make_shared<size_t>(0);
    act("", [this, before](Env&) { *before = data_writes.size(); });
    for (int k = 0; k < 5; k++) {
      uint64_t l = line(40) + (uint64_t)k * slc_sets;
      read_line(f[3], l);
      if (k < 4) act("", [l, k](Env& e) {
          int w = slc_way(e, l);
          if (w != 8 + k) fail("fill %d of group 3 took way %d, expected %d", k, w, 8 + k);
        });
    }
    act("", [this, before, slc_sets](Env& e) {
      SlcPlace p = place(e, line(40));
      int held = 0;
      for (int w = 0; w < WAYS; w++) {
        TagWay t = tag_way(e, p.set, w);
        if (t.valid && (w < 8 || w > 11)) fail("SLC set %d way %d is valid outside the mask of group 3", p.set, w);
        if (t.valid) held++;
      }
      int w5 = slc_way(e, line(40) + 4ull * slc_sets);
      if (w5 < 8 || w5 > 11) fail("fill 5 of group 3 took way %d, outside the mask", w5);
      if (held != 4) fail("SLC set %d holds %d lines, expected 4", p.set, held);
      for (size_t i = *before; i < data_writes.size(); i++) {
        int way = data_writes[i].second % WAYS, set = data_writes[i].second / WAYS * 4 + data_writes[i].first;
        if (set == p.set && (way < 8 || way > 11))
          fail("SLC data bank %d row %d written, a way outside the mask of group 3", data_writes[i].first,
               data_writes[i].second);
      }
    });
    epilogue();
  }
};

// A dirty SLC victim written back while a read of the victim's line arrives
struct VictimRaceTest : SlcTest {
  int rounds = 24;
  int victim_rounds = 0, skipped_rounds = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 1;
    cfg.num_rni = 2;
    cfg.mem_lat_min = 40;
    cfg.mem_lat_max = 60;
  }

  void build(Env& env) override {
    Requester* writer = env.rni[1].get();
    Requester* reader = env.rni[0].get();
    uint32_t policies = EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(2) | EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(3);
    prologue(0);
    set_groups({{32, 2}, {33, 3}}, policies, {0xffff, 0xffff, 0xffff, 0x0001});
    for (int i = 0; i < rounds; i++) {
      uint64_t a = region_line(env.cfg, 1500 + i), b = a + (uint64_t)env.cfg.slc_sets;
      int delay = i;
      act("round " + std::to_string(i) + ": read " + std::to_string(delay) + " cycles after the victim's write", [](Env&) {});
      mark({a, b});
      write_full(writer, a);
      expect_memory(a, 0, 0, "write of the line that becomes the victim");
      expect_tag(a, 1, 0, "write of the line that becomes the victim");
      act("", [writer, b](Env&) {
        if (writer->issue(REQ_WRITE_UNIQUE_FULL, b, false, 0) < 0) fail("write of line %llx not issued", (unsigned long long)b);
      });
      wait_cycles((uint64_t)delay);
      act("", [reader, a](Env&) {
        if (reader->issue(REQ_READ_ONCE, a, false, 0) < 0) fail("read of line %llx not issued", (unsigned long long)a);
      });
      wait_quiet();
      act("", [this, a, b](Env& e) {
        int wa = slc_way(e, a), wb = slc_way(e, b);
        bool victim = wb == 0 && wa < 0;
        bool skipped = wa == 0 && wb < 0;
        if (victim) {
          victim_rounds++;
          if (line_writes[a] - base_writes[a] != 1) fail("victim line %llx was not written to memory once", (unsigned long long)a);
          if (e.mem->line(a) != e.refm->current(a)) fail("memory does not hold the victim line %llx", (unsigned long long)a);
        } else if (skipped) {
          skipped_rounds++;
          if (line_writes[b] - base_writes[b] != 1) fail("line %llx was neither allocated nor written to memory", (unsigned long long)b);
        } else {
          fail("after the race, line %llx is in way %d and line %llx in way %d of a set with one allowed way",
               (unsigned long long)a, wa, (unsigned long long)b, wb);
        }
      });
    }
    act("", [this](Env&) {
      note("%d rounds replaced the dirty line, %d skipped the allocation", victim_rounds, skipped_rounds);
      if (victim_rounds == 0) fail("no round wrote a dirty victim back");
    });
    epilogue();
  }
};

// Copy-back and dirty snoop data taken into the SLC under victim-only allocation, then read back
struct PullTest : SlcTest {
  void configure(Config& cfg) override {
    cfg.num_rnf = 3;
    cfg.num_rni = 1;
    cfg.snoop_keep = true;
  }

  void build(Env& env) override {
    Requester* f1 = env.rnf[1].get();
    Requester* f2 = env.rnf[2].get();
    Requester* obs = env.rni[0].get();
    uint32_t policies = EHN_POLICY_VICTIM << EHN_GROUP_POLICY_SHIFT(1) | EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(2);
    uint64_t x = region_line(env.cfg, 1700), y = x + 1, z = x + 2;
    prologue(0);
    set_groups({{0, 0}, {1, 1}, {2, 2}, {32, 2}}, policies, {0xffff, 0xffff, 0xffff, 0xffff});

    act("dirty copy-back", [](Env&) {});
    mark({x});
    request(f1, REQ_READ_UNIQUE, x, true);
    act("", [f1, x](Env&) { f1->store(x, true); });
    request(f1, REQ_WRITE_BACK_FULL, x);
    expect_memory(x, 1, 0, "ReadUnique and WriteBackFull");
    expect_tag(x, 1, 0, "WriteBackFull");
    expect_slc_data(x, "WriteBackFull");
    probe(obs, x, true, "read after the copy-back");

    act("clean copy-back of WriteEvictFull", [](Env&) {});
    request(f1, REQ_READ_SHARED, y, true);
    mark({y});
    request(f1, REQ_WRITE_EVICT_FULL, y);
    expect_memory(y, 0, 0, "WriteEvictFull");
    expect_tag(y, 0, 0, "WriteEvictFull");
    probe(obs, y, true, "read after WriteEvictFull");

    // SD owner in group 2, sharer in group 1 sends CleanUnique, so the owner's dirty data comes back
    act("dirty snoop data for CleanUnique", [](Env&) {});
    request(f2, REQ_READ_UNIQUE, z, true);
    act("", [f2, z](Env&) { f2->store(z, true); });
    request(f1, REQ_READ_SHARED, z, true);
    act("", [f1, f2, z](Env&) {
      if (f1->state_of(z) != LS_SC || f2->state_of(z) != LS_SD)
        fail("line %llx held in %s and %s, expected SC and SD", (unsigned long long)z, state_name(f1->state_of(z)),
             state_name(f2->state_of(z)));
    });
    mark({z});
    request(f1, REQ_CLEAN_UNIQUE, z, true);
    expect_memory(z, 0, 0, "CleanUnique with a dirty owner");
    expect_tag(z, 1, 0, "CleanUnique with a dirty owner");
    expect_slc_data(z, "CleanUnique with a dirty owner");
    request(f1, REQ_EVICT, z);
    probe(obs, z, true, "read after the snoop data was taken");

    // Sixteen dirty lines fill one SF set, a seventeenth read evicts one of them
    act("dirty back-invalidation data", [](Env&) {});
    std::vector<uint64_t> set_lines;
    for (int k = 0; k < 17; k++) set_lines.push_back(region_line(env.cfg, 1800) + (uint64_t)k * env.cfg.sf_sets);
    for (int k = 0; k < 16; k++) {
      request(f1, REQ_READ_UNIQUE, set_lines[k], true);
      act("", [f1, set_lines, k](Env&) { f1->store(set_lines[k], true); });
    }
    mark(set_lines);
    request(f2, REQ_READ_SHARED, set_lines[16], true);
    auto victim = std::make_shared<uint64_t>(0);
    act("", [f1, set_lines, victim](Env&) {
      int gone = 0;
      for (int k = 0; k < 16; k++)
        if (f1->state_of(set_lines[k]) == LS_I) {
          *victim = set_lines[k];
          gone++;
        }
      if (gone != 1) fail("%d lines left the cache for one SF eviction", gone);
    });
    then("", [this, victim, obs](Env& e) {
      uint64_t v = *victim;
      if (line_writes[v] != base_writes[v]) fail("back-invalidation data of line %llx went to memory", (unsigned long long)v);
      if (slc_way(e, v) < 0) fail("back-invalidation data of line %llx was not taken into the SLC", (unsigned long long)v);
      base_reads[v] = line_reads[v];
      if (obs->issue(REQ_READ_ONCE, v, false, 0) < 0) fail("read of line %llx not issued", (unsigned long long)v);
      return true;
    });
    wait_quiet();
    act("", [this, victim](Env&) {
      if (line_reads[*victim] != base_reads[*victim]) fail("the read of line %llx missed the SLC", (unsigned long long)*victim);
    });
    epilogue();
  }
};

// Partial writes that hit, merged in the SLC with poison in the old line and in the write data
struct RmwTest : SlcTest {
  void configure(Config& cfg) override {
    cfg.num_rnf = 1;
    cfg.num_rni = 1;
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
  }

  void build(Env& env) override {
    Requester* i0 = env.rni[0].get();
    uint64_t x = region_line(env.cfg, 2000), y = x + 1;
    env.mem->poison(x) = 0x03;
    prologue(0);

    act("fill from memory with granules 0 and 1 poisoned", [](Env&) {});
    mark({x, y});
    read_line(i0, x);
    expect_memory(x, 1, 0, "read miss");
    expect_read(x, 0x03, true, "read of the poisoned memory line");
    expect_tag(x, 0, 0x03, "fill of a poisoned line");
    clear_records({EHN_ERR_SRC_MEM});

    // Granule 0 written whole, 1 in part, 2 whole with poison, 3 in part
    act("partial write that hits", [i0, x](Env&) {
      int id = i0->issue(REQ_WRITE_UNIQUE_PTL, x, false, 0);
      if (id < 0) {
        fail("WriteUniquePtl not issued");
        return;
      }
      LineData d;
      for (int i = 0; i < LINE_BYTES; i++) d.b[i] = (uint8_t)(0xa0 + i);
      i0->set_write_data(id, d, 0x3cull << 24 | 0xffull << 16 | 0x0full << 8 | 0xffull);
      i0->set_write_poison(id, 0x04);
    });
    wait_quiet();
    expect_memory(x, 0, 0, "partial write that hits");
    expect_tag(x, 1, 0x06, "partial write that hits");
    read_line(i0, x);
    expect_read(x, 0x06, true, "read after the merge");
    expect_memory(x, 0, 0, "read after the merge");

    // A partial write without poison over a clean line
    act("partial write over a clean line", [](Env&) {});
    read_line(i0, y);
    act("", [i0, y](Env&) {
      int id = i0->issue(REQ_WRITE_UNIQUE_PTL, y, false, 0);
      if (id < 0) fail("WriteUniquePtl not issued");
    });
    wait_quiet();
    expect_memory(y, 1, 0, "read and partial write");
    expect_tag(y, 1, 0, "partial write over a clean line");
    expect_slc_data(y, "partial write over a clean line");

    // A double-bit error in the granule being merged is found after the tag write
    act("partial write into a granule with a double-bit error", [i0, y](Env& e) {
      int w = slc_way(e, y);
      if (w < 0) {
        fail("line %llx is not in the SLC", (unsigned long long)y);
        return;
      }
      SlcPlace p = place(e, y);
      e.slcd[p.bank]->upset(data_row(p.set, w), 4 * GRAN_ECC_W + 7);
      e.slcd[p.bank]->upset(data_row(p.set, w), 4 * GRAN_ECC_W + 50);
      int id = i0->issue(REQ_WRITE_UNIQUE_PTL, y, false, 0);
      if (id < 0) {
        fail("WriteUniquePtl not issued");
        return;
      }
      LineData d;
      for (int i = 0; i < LINE_BYTES; i++) d.b[i] = (uint8_t)(0x11 * i);
      i0->set_write_data(id, d, 0x3ull << 33);
    });
    wait_quiet();
    expect_memory(y, 0, 0, "partial write into a corrupt granule");
    expect_tag(y, 1, 0x10, "partial write into a corrupt granule");
    act("", [y](Env& e) {
      uint64_t a = e.line_addr(y);
      uint32_t s = EHN_ERR_SRC_SLC_DATA;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_SEV_MASK << EHN_ERR_STATUS_SEV_SHIFT,
                       EHN_ERR_STATUS_VALID | EHN_ERR_SEV_UNCORR << EHN_ERR_STATUS_SEV_SHIFT);
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)a);
      e.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(a >> 32));
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    read_line(i0, y);
    expect_read(y, 0x10, true, "read after the merge into a corrupt granule");

    act("writing both lines back", [](Env&) {});
    clean_lines({x, y});
    act("", [x](Env& e) {
      if (e.mem->poison(x) != 0x06) fail("memory line %llx holds poison %02x, expected 06", (unsigned long long)x, e.mem->poison(x));
    });
    expect_memory(x, 0, 1, "CleanInvalid of the merged line");
    expect_memory(y, 0, 1, "CleanInvalid of the merged line");
    epilogue();
  }
};

// Single-bit errors in an SLC data row and a tag row, corrected, written back and counted
struct CorrectedTest : SlcTest {
  void configure(Config& cfg) override {
    cfg.num_rnf = 1;
    cfg.num_rni = 1;
  }

  void build(Env& env) override {
    Requester* i0 = env.rni[0].get();
    uint64_t x = region_line(env.cfg, 2100), y = x + 1;
    auto saved = std::make_shared<Bits>();
    prologue(0);
    read_line(i0, x);
    read_line(i0, y);

    act("one bit flipped in the data row", [x, saved](Env& e) {
      int w = slc_way(e, x);
      if (w < 0) {
        fail("line %llx is not in the SLC", (unsigned long long)x);
        return;
      }
      SlcPlace p = place(e, x);
      *saved = e.slcd[p.bank]->peek(data_row(p.set, w));
      e.slcd[p.bank]->upset(data_row(p.set, w), 2 * GRAN_ECC_W + 9);
    });
    mark({x});
    read_line(i0, x);
    expect_memory(x, 0, 0, "read with a corrected data bit");
    expect_read(x, 0, false, "read with a corrected data bit");
    act("", [x, saved](Env& e) {
      SlcPlace p = place(e, x);
      if (!(e.slcd[p.bank]->peek(data_row(p.set, slc_way(e, x))) == *saved))
        fail("the corrected data line of %llx was not written back", (unsigned long long)x);
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SLC_DATA), EHN_CE_COUNT_MASK, 1);
    });
    read_line(i0, x);
    act("", [](Env& e) { e.apb.push_check(EHN_CE_COUNT(EHN_CE_SLC_DATA), EHN_CE_COUNT_MASK, 1); });
    wait_apb();

    act("one bit flipped in the tag row", [y, saved](Env& e) {
      int w = slc_way(e, y);
      if (w < 0) {
        fail("line %llx is not in the SLC", (unsigned long long)y);
        return;
      }
      SlcPlace p = place(e, y);
      *saved = e.slct[p.bank]->peek(p.tag_row);
      e.slct[p.bank]->upset(p.tag_row, w * SLC_TAG_WAY_W + 5);
    });
    mark({y});
    read_line(i0, y);
    expect_memory(y, 0, 0, "read with a corrected tag bit");
    expect_read(y, 0, false, "read with a corrected tag bit");
    act("", [y, saved](Env& e) {
      SlcPlace p = place(e, y);
      if (!(e.slct[p.bank]->peek(p.tag_row) == *saved))
        fail("the corrected tag row of set %d was not written back", p.set);
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SLC_TAG), EHN_CE_COUNT_MASK, 1);
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SLC_DATA), EHN_CE_COUNT_MASK, 1);
    });
    wait_apb();
    clear_corrected({EHN_ERR_SRC_SLC_TAG, EHN_ERR_SRC_SLC_DATA});
    epilogue();
  }
};

// A double-bit error in an SLC data granule: poisoned, logged once with the address
struct DataErrorTest : SlcTest {
  void configure(Config& cfg) override {
    cfg.num_rnf = 1;
    cfg.num_rni = 1;
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
  }

  static void flip2(Env& e, uint64_t line, int granule) {
    int w = slc_way(e, line);
    if (w < 0) {
      fail("line %llx is not in the SLC", (unsigned long long)line);
      return;
    }
    SlcPlace p = place(e, line);
    e.slcd[p.bank]->upset(data_row(p.set, w), granule * GRAN_ECC_W + 3);
    e.slcd[p.bank]->upset(data_row(p.set, w), granule * GRAN_ECC_W + 41);
  }

  void build(Env& env) override {
    Requester* i0 = env.rni[0].get();
    uint64_t x = region_line(env.cfg, 2200), y = x + 1;
    prologue(0);
    read_line(i0, x);

    act("two bits flipped in granule 5 of a clean line", [x](Env& e) { flip2(e, x, 5); });
    mark({x});
    read_line(i0, x);
    expect_memory(x, 0, 0, "read of the corrupt line");
    expect_read(x, 0x20, true, "read of the corrupt line");
    expect_tag(x, 0, 0x20, "after the maintenance pass");
    act("", [x](Env& e) {
      uint64_t a = e.line_addr(x);
      uint32_t s = EHN_ERR_SRC_SLC_DATA;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_SEV_MASK << EHN_ERR_STATUS_SEV_SHIFT,
                       EHN_ERR_STATUS_VALID | EHN_ERR_SEV_UNCORR << EHN_ERR_STATUS_SEV_SHIFT);
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)a);
      e.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(a >> 32));
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();

    act("second read: poisoned again and not logged", [](Env&) {});
    read_line(i0, x);
    expect_read(x, 0x20, true, "second read of the corrupt line");
    act("", [](Env& e) { e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_SLC_DATA), EHN_ERR_STATUS_VALID, 0); });
    wait_apb();

    act("two bits flipped in granule 0 of a dirty line", [](Env&) {});
    write_full(i0, y);
    act("", [y](Env& e) { flip2(e, y, 0); });
    read_line(i0, y);
    expect_read(y, 0x01, true, "read of the corrupt dirty line");
    clear_records({EHN_ERR_SRC_SLC_DATA});
    mark({y});
    clean_lines({y});
    expect_memory(y, 0, 1, "CleanInvalid of the corrupt dirty line");
    act("", [y](Env& e) {
      if (e.mem->poison(y) != 0x01)
        fail("memory line %llx holds poison %02x, expected granule 0 poisoned", (unsigned long long)y, e.mem->poison(y));
    });
    epilogue();
  }
};

// A double-bit error in a tag way: clean lines dropped, dirty ones kept, the set fenced
struct TagErrorTest : SlcTest {
  void configure(Config& cfg) override {
    cfg.num_rnf = 1;
    cfg.num_rni = 1;
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
  }

  void build(Env& env) override {
    Requester* i0 = env.rni[0].get();
    uint64_t s0 = region_line(env.cfg, 2300);
    auto in_set = [&env, s0](int k) { return s0 + (uint64_t)k * env.cfg.slc_sets; };
    uint64_t dirty = in_set(0), clean = in_set(1), lost = in_set(2), trigger = in_set(3), other = in_set(4),
             partial = in_set(5), fresh = in_set(6);
    prologue(0);
    write_full(i0, dirty);
    read_line(i0, clean);
    write_full(i0, lost);
    expect_tag(dirty, 1, 0, "dirty line");
    expect_tag(clean, 0, 0, "clean line");
    expect_tag(lost, 1, 0, "line whose tag is lost");

    // Flip two check bits, so that the tag bits read are the line's own
    act("two bits flipped in the tag of a dirty way", [lost](Env& e) {
      int w = slc_way(e, lost);
      SlcPlace p = place(e, lost);
      e.slct[p.bank]->upset(p.tag_row, w * SLC_TAG_WAY_W + SLC_TAG_ENTRY_W);
      e.slct[p.bank]->upset(p.tag_row, w * SLC_TAG_WAY_W + SLC_TAG_ENTRY_W + 2);
      e.refm->make_invalid_done(lost);
    });
    read_line(i0, trigger);
    act("", [lost](Env& e) {
      uint64_t a = e.line_addr(lost);
      uint32_t s = EHN_ERR_SRC_SLC_TAG;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_SEV_MASK << EHN_ERR_STATUS_SEV_SHIFT,
                       EHN_ERR_STATUS_VALID | EHN_ERR_SEV_UNCORR << EHN_ERR_STATUS_SEV_SHIFT);
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)a);
      e.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(a >> 32));
#ifdef EHN_STATUS_FENCE_ACTIVE
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, EHN_STATUS_FENCE_ACTIVE);
#else
      fail("the register map has no SLC fence status");
#endif
    });
    wait_apb();

    act("reads in the fenced set", [](Env&) {});
    mark({dirty, clean, lost, other});
    read_line(i0, other);
    expect_read(other, 0xff, true, "read that misses in the fenced set");
    read_line(i0, clean);
    expect_read(clean, 0xff, true, "read of the dropped clean line");
    read_line(i0, lost);
    expect_read(lost, 0xff, true, "read of the lost dirty line");
    read_line(i0, dirty);
    expect_read(dirty, 0, false, "read of the dirty line that was kept");
    expect_memory(dirty, 0, 0, "read of the dirty line that was kept");
    expect_memory(clean, 1, 0, "read of the dropped clean line");

    act("partial write in the fenced set", [i0, partial](Env&) {
      int id = i0->issue(REQ_WRITE_UNIQUE_PTL, partial, false, 0);
      if (id < 0) {
        fail("WriteUniquePtl not issued");
        return;
      }
      LineData d;
      for (int i = 0; i < LINE_BYTES; i++) d.b[i] = (uint8_t)(0x5a ^ i);
      i0->set_write_data(id, d, 0xffffffffull);
    });
    wait_quiet();
    clean_lines({partial});
    act("", [partial](Env& e) {
      if (e.mem->poison(partial) != 0xf0)
        fail("memory line %llx holds poison %02x after a partial write of granules 0 to 3 in a fenced set, "
             "expected f0", (unsigned long long)partial, e.mem->poison(partial));
    });

    act("fence cleared", [](Env& e) {
#ifdef EHN_FENCE_CLEAR
      e.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, 0);
#else
      (void)e;
      fail("the register map has no SLC fence clear command");
#endif
    });
    wait_apb();
    mark({fresh});
    read_line(i0, fresh);
    expect_read(fresh, 0, false, "read after the fence was cleared");
    expect_memory(fresh, 1, 0, "read after the fence was cleared");
    clear_records({EHN_ERR_SRC_SLC_TAG, EHN_ERR_SRC_SLC_DATA, EHN_ERR_SRC_MEM, EHN_ERR_SRC_DB});
    epilogue();
  }
};

// The scrubber corrects a data bit and a tag bit, and logs a double-bit data error
struct ScrubTest : SlcTest {
  static constexpr uint32_t INTERVAL = 2;
  uint64_t enabled_at = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 1;
    cfg.num_rni = 1;
    cfg.accept_data_errors = true;
    cfg.allow_irq = true;
    cfg.watchdog_cycles = 400000;
  }

  void build(Env& env) override {
    Requester* i0 = env.rni[0].get();
    uint64_t y = region_line(env.cfg, 0), x = region_line(env.cfg, 1), z = region_line(env.cfg, 2);
    auto data_saved = std::make_shared<Bits>();
    auto record = std::make_shared<std::array<uint32_t, 2>>();
    auto tag_saved = std::make_shared<Bits>();
    prologue(0);
    read_line(i0, x);
    read_line(i0, y);
    read_line(i0, z);
    act("flipping bits, then enabling the scrubber", [x, y, z, data_saved, tag_saved](Env& e) {
      int wx = slc_way(e, x), wy = slc_way(e, y), wz = slc_way(e, z);
      if (wx < 0 || wy < 0 || wz < 0) {
        fail("the lines are not in the SLC (ways %d, %d, %d)", wx, wy, wz);
        return;
      }
      SlcPlace px = place(e, x), py = place(e, y), pz = place(e, z);
      *data_saved = e.slcd[px.bank]->peek(data_row(px.set, wx));
      e.slcd[px.bank]->upset(data_row(px.set, wx), 6 * GRAN_ECC_W + 30);
      e.slcd[py.bank]->upset(data_row(py.set, wy), 3 * GRAN_ECC_W + 1);
      e.slcd[py.bank]->upset(data_row(py.set, wy), 3 * GRAN_ECC_W + 62);
      *tag_saved = e.slct[pz.bank]->peek(pz.tag_row);
      e.slct[pz.bank]->upset(pz.tag_row, wz * SLC_TAG_WAY_W + 12);
    });
    set_ctrl(EHN_CTRL_SCRUB_EN, [](Env& e) { e.apb.push_write(EHN_SCRUB_INTERVAL, INTERVAL); });
    act("", [this](Env& e) { enabled_at = e.now; });
    wait_for("the scrubber to mend both rows and poison the corrupt granule",
             [x, y, z, data_saved, tag_saved](Env& e) {
               int wx = slc_way(e, x), wy = slc_way(e, y);
               if (wx < 0 || wy < 0) return false;
               SlcPlace px = place(e, x), py = place(e, y), pz = place(e, z);
               return e.slcd[px.bank]->peek(data_row(px.set, wx)) == *data_saved &&
                      e.slct[pz.bank]->peek(pz.tag_row) == *tag_saved && tag_way(e, py.set, wy).poison == 0x08;
             },
             300000);
    act("", [this, record](Env& e) {
      note("scrubber done after %llu cycles", (unsigned long long)(e.now - enabled_at));
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SLC_DATA), EHN_CE_COUNT_MASK, 1);
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SLC_TAG), EHN_CE_COUNT_MASK, 1);
      e.apb.push_read(EHN_ERR_STATUS(EHN_ERR_SRC_SLC_DATA), &(*record)[0]);
      e.apb.push_read(EHN_ERR_ADDR_LO(EHN_ERR_SRC_SLC_DATA), &(*record)[1]);
    });
    wait_apb();

    // The record holds the double-bit error, or a corrected one first with the double-bit error counted after it
    act("", [y, record](Env& e) {
      uint32_t st = (*record)[0];
      uint32_t sev = st >> EHN_ERR_STATUS_SEV_SHIFT & EHN_ERR_STATUS_SEV_MASK;
      uint32_t more = st >> EHN_ERR_STATUS_OVF_SHIFT & EHN_ERR_STATUS_OVF_MASK;
      if (!(st & EHN_ERR_STATUS_VALID)) {
        fail("the double-bit error found by the scrubber was not logged");
      } else if (sev == EHN_ERR_SEV_UNCORR && (*record)[1] != (uint32_t)e.line_addr(y)) {
        fail("the SLC data record holds address %08x, expected %08x", (*record)[1], (uint32_t)e.line_addr(y));
      } else if (sev == EHN_ERR_SEV_CORRECTED && more == 0) {
        fail("the SLC data record holds a corrected error and counts no later error");
      } else if (sev != EHN_ERR_SEV_UNCORR && sev != EHN_ERR_SEV_CORRECTED) {
        fail("the SLC data record has severity %u", sev);
      }
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_SLC_DATA), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
    set_ctrl(0);
    mark({x, y, z});
    read_line(i0, x);
    expect_read(x, 0, false, "read of the scrubbed line");
    read_line(i0, y);
    expect_read(y, 0x08, true, "read of the line the scrubber poisoned");
    read_line(i0, z);
    expect_memory(x, 0, 0, "read of the scrubbed line");
    expect_memory(z, 0, 0, "read of the line whose tag was scrubbed");
    act("", [](Env& e) {
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SLC_DATA), EHN_CE_COUNT_MASK, 1);
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_SLC_DATA), EHN_ERR_STATUS_VALID, 0);
    });
    wait_apb();
    clear_corrected({EHN_ERR_SRC_SLC_TAG});
    epilogue();
  }
};

// Allocation modes change only after the drain handshake
struct ModesTest : SlcTest {
  void configure(Config& cfg) override {
    cfg.num_rnf = 1;
    cfg.num_rni = 1;
  }

  void build(Env& env) override {
    Requester* i0 = env.rni[0].get();
    uint64_t a = region_line(env.cfg, 2400), b = a + 1, c = a + 2, d = a + 3;
    uint32_t i0_word = EHN_GROUP_MAP(32);
    prologue(0);

    act("mode writes outside the drained state are refused", [i0_word](Env& e) {
      e.apb.push_write(EHN_GROUP_POLICY, EHN_POLICY_NONE, true);
      e.apb.push_write(EHN_WAY_MASK(0), 0x0100, true);
      e.apb.push_write(i0_word, 1, true);
      e.apb.push_write(EHN_SCRUB_INTERVAL, 5, true);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_SCRUB_EN, true);
      e.apb.push_check(EHN_GROUP_POLICY, ~0u, 0);
      e.apb.push_check(EHN_WAY_MASK(0), ~0u, 0xffff);
      e.apb.push_check(i0_word, ~0u, 0);
      e.apb.push_check(EHN_SCRUB_INTERVAL, ~0u, 0);
      e.apb.push_check(EHN_CTRL, ~0u, 0);
    });
    wait_apb();
    mark({a});
    read_line(i0, a);
    read_line(i0, a);
    expect_memory(a, 1, 0, "policy all kept: second read");

    act("policy none for group 0", [](Env&) {});
    set_groups({}, EHN_POLICY_NONE, {0xffff, 0xffff, 0xffff, 0xffff});
    mark({a, b});
    read_line(i0, b);
    read_line(i0, b);
    expect_memory(b, 2, 0, "policy none: two reads");
    read_line(i0, a);
    expect_memory(a, 0, 0, "policy none: a hit is still served");

    act("policy all with way mask 0x0100", [](Env&) {});
    set_groups({}, EHN_POLICY_ALL, {0x0100, 0xffff, 0xffff, 0xffff});
    read_line(i0, c);
    act("", [c](Env& e) {
      int w = slc_way(e, c);
      if (w != 8) fail("line %llx filled way %d, expected way 8 under mask 0x0100", (unsigned long long)c, w);
    });

    act("RN-I 0 moved to group 1, victim only", [](Env&) {});
    set_groups({{32, 1}}, EHN_POLICY_ALL | EHN_POLICY_VICTIM << EHN_GROUP_POLICY_SHIFT(1),
               {0xffff, 0xffff, 0xffff, 0xffff});
    mark({d});
    read_line(i0, d);
    read_line(i0, d);
    expect_memory(d, 2, 0, "victim only: two reads");
    epilogue();
  }
};

// CleanShared, CleanInvalid and MakeInvalid of a dirty SLC line, and Evict of a line in the SLC
struct CmoTest : SlcTest {
  void configure(Config& cfg) override {
    cfg.num_rnf = 1;
    cfg.num_rni = 2;
  }

  void build(Env& env) override {
    Requester* i0 = env.rni[0].get();
    Requester* i1 = env.rni[1].get();
    Requester* f0 = env.rnf[0].get();
    uint64_t x = region_line(env.cfg, 2500), y = x + 1;
    prologue(0);

    act("CleanShared of a dirty line", [](Env&) {});
    mark({x});
    write_full(i0, x);
    expect_memory(x, 0, 0, "full-line write");
    request(i1, REQ_CLEAN_SHARED, x);
    expect_memory(x, 0, 1, "CleanShared of a dirty line");
    expect_tag(x, 0, 0, "CleanShared of a dirty line");
    act("", [x](Env& e) {
      if (e.mem->line(x) != e.refm->current(x)) fail("memory does not hold line %llx after CleanShared", (unsigned long long)x);
    });
    request(i1, REQ_CLEAN_SHARED, x);
    read_line(i0, x);
    expect_memory(x, 0, 0, "CleanShared of a clean line, then a read");

    act("CleanInvalid of a dirty line", [](Env&) {});
    write_full(i0, x);
    request(i1, REQ_CLEAN_INVALID, x);
    expect_memory(x, 0, 1, "CleanInvalid of a dirty line");
    expect_absent(x, "CleanInvalid of a dirty line");
    act("", [x](Env& e) {
      if (e.mem->line(x) != e.refm->current(x)) fail("memory does not hold line %llx after CleanInvalid", (unsigned long long)x);
    });
    read_line(i0, x);
    expect_memory(x, 1, 0, "read after CleanInvalid");

    act("MakeInvalid of a dirty line", [](Env&) {});
    write_full(i0, x);
    request(i1, REQ_MAKE_INVALID, x);
    expect_memory(x, 0, 0, "MakeInvalid of a dirty line");
    expect_absent(x, "MakeInvalid of a dirty line");
    read_line(i0, x);
    expect_memory(x, 1, 0, "read after MakeInvalid");

    act("Evict leaves the SLC copy", [](Env&) {});
    mark({y});
    read_line(i0, y);
    request(f0, REQ_READ_SHARED, y, true);
    request(f0, REQ_EVICT, y);
    expect_tag(y, 0, 0, "Evict");
    read_line(i0, y);
    expect_memory(y, 1, 0, "reads around an Evict");
    epilogue();
  }
};

// Random traffic with the SLC on, over lines that collide in SLC and SF sets
struct SlcRandomTest : SlcTest {
  int rnf_count = 8;
  bool mixed = false;
  uint64_t cycles = 40000;
  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }
  SlcRandomTest(int n, bool mix) : rnf_count(n), mixed(mix) {}

  void configure(Config& cfg) override {
    cfg.rnf_weights = {{REQ_READ_SHARED, 10},     {REQ_READ_CLEAN, 5},       {REQ_READ_NOT_SHARED_DIRTY, 5},
                       {REQ_READ_UNIQUE, 8},      {REQ_MAKE_UNIQUE, 3},      {REQ_READ_ONCE, 6},
                       {REQ_READ_NO_SNP, 3},      {REQ_WRITE_UNIQUE_FULL, 3}, {REQ_WRITE_UNIQUE_PTL, 3},
                       {REQ_WRITE_NO_SNP_FULL, 1}, {REQ_WRITE_NO_SNP_PTL, 1}, {REQ_CLEAN_SHARED, 2},
                       {REQ_CLEAN_INVALID, 1},    {REQ_MAKE_INVALID, 1},     {REQ_CLEAN_UNIQUE, 6},
                       {REQ_EVICT, 3},            {REQ_WRITE_BACK_FULL, 5},  {REQ_WRITE_BACK_PTL, 3},
                       {REQ_WRITE_CLEAN_FULL, 3}, {REQ_WRITE_EVICT_FULL, 4}, {OP_STORE, 15},
                       {OP_DROP, 2}};
    cfg.rni_weights = {{REQ_READ_ONCE, 5},        {REQ_READ_NO_SNP, 3},       {REQ_WRITE_UNIQUE_FULL, 3},
                       {REQ_WRITE_UNIQUE_PTL, 3}, {REQ_WRITE_NO_SNP_FULL, 1}, {REQ_WRITE_NO_SNP_PTL, 2},
                       {REQ_CLEAN_SHARED, 1},     {REQ_CLEAN_INVALID, 1},     {REQ_MAKE_INVALID, 1}};
    cfg.num_rnf = rnf_count;
    cfg.num_rni = rnf_count == 8 ? 2 : 8;
    cfg.max_outstanding = rnf_count == 8 ? 8 : 3;
    cfg.progress_every = 10000;
    uint64_t base = cfg.region_base >> 6;

    // Twenty lines in one SLC set, ten in another, then lines of their own
    for (int k = 0; k < 20; k++) cfg.footprint.push_back(base + 7 + (uint64_t)k * cfg.slc_sets);
    for (int k = 0; k < 10; k++) cfg.footprint.push_back(base + 8 + (uint64_t)k * cfg.slc_sets);
    for (int i = 0; i < 30; i++) cfg.footprint.push_back(base + 300 + 41 * (uint64_t)i);
  }

  void build(Env& env) override {
    prologue(0);
    if (mixed) {
      // Groups: 0 all, 1 victim only in ways 0 to 7, 2 none, 3 all in ways 12 to 15
      std::map<int, int> group_of;
      for (int k = 0; k < rnf_count; k++) group_of[k] = k % 4;
      for (int j = 0; j < (int)env.rni.size(); j++) group_of[32 + j] = j % 2 ? 3 : 0;
      uint32_t policies = EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(0) | EHN_POLICY_VICTIM << EHN_GROUP_POLICY_SHIFT(1) |
                          EHN_POLICY_NONE << EHN_GROUP_POLICY_SHIFT(2) | EHN_POLICY_ALL << EHN_GROUP_POLICY_SHIFT(3);
      set_groups(group_of, policies, {0xffff, 0x00ff, 0xffff, 0xf000});
    }
    act("traffic starts", [this](Env& e) { traffic(e, true); });
    wait_cycles(cycles);
    epilogue();
  }

  void report(Env& env) override {
    uint64_t data_reads = 0, data_writes_count = 0, reads_done = 0;
    for (auto& a : env.slcd) {
      data_reads += a->reads;
      data_writes_count += a->writes;
    }
    for (auto& r : env.rnf)
      for (int op = REQ_READ_NO_SNP; op <= REQ_READ_UNIQUE; op++) reads_done += r->op_count[op];
    for (auto& r : env.rni)
      for (int op = REQ_READ_NO_SNP; op <= REQ_READ_UNIQUE; op++) reads_done += r->op_count[op];
    note("%llu reads issued, %llu memory reads, %llu memory writes, SLC data rows read %llu times and written %llu",
         (unsigned long long)reads_done, (unsigned long long)env.mem->reads, (unsigned long long)env.mem->writes,
         (unsigned long long)data_reads, (unsigned long long)data_writes_count);
    if (data_reads == 0 || data_writes_count == 0) fail("the SLC data banks were never read or never written");
  }
};

TestRegistration reg_latency("latency-slc-hit", maker<LatencyTest>());
TestRegistration reg_throughput("throughput", maker<ThroughputTest>());
TestRegistration reg_hit("slc-hit", maker<HitTest>());
TestRegistration reg_policy("slc-policy", maker<PolicyTest>());
TestRegistration reg_victim("slc-victim-race", maker<VictimRaceTest>());
TestRegistration reg_pull("slc-pull", maker<PullTest>());
TestRegistration reg_rmw("slc-rmw", maker<RmwTest>());
TestRegistration reg_ce("slc-ce", maker<CorrectedTest>());
TestRegistration reg_ue("slc-data-ue", maker<DataErrorTest>());
TestRegistration reg_tag("slc-tag-ue", maker<TagErrorTest>());
TestRegistration reg_scrub("slc-scrub", maker<ScrubTest>());
TestRegistration reg_modes("slc-modes", maker<ModesTest>());
TestRegistration reg_cmo("slc-cmo", maker<CmoTest>());
TestRegistration reg_random8("slc-random-8", [] { return std::make_unique<SlcRandomTest>(8, false); });
TestRegistration reg_random32("slc-random-32", [] { return std::make_unique<SlcRandomTest>(32, true); });

}  // namespace

}  // namespace ehn
