// Error records and mode-register refusals

#include <array>
#include <cstdarg>
#include <memory>

#include "ehn_tb_arrays.h"
#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// Record fields as expected from the register map
struct Expected {
  uint32_t sev = EHN_ERR_SEV_UNCORR;
  uint32_t overflow = 0;
  bool check_addr = false;
  uint64_t addr = 0;
  uint32_t info_mask = 0;
  uint32_t info = 0;
};

const char* const SOURCE_NAMES[EHN_ERR_SOURCES] = {"LINK", "REQ",  "WDOG", "SF",    "SLC_TAG", "SLC_DATA",
                                                   "DB",   "PLRU", "MEM",  "PROTO", "VB_WDOG",  "DVM"};

// Steps that read a record, compare it and clear it. A miss is kept and reported at the end, so that every
// record is still checked after the first miss.
struct RecordTest : StepTest {
  std::vector<std::string> misses;

  __attribute__((format(printf, 2, 3))) void miss(const char* fmt, ...) {
    char text[320];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(text, sizeof text, fmt, ap);
    va_end(ap);
    note("MISS: %s", text);
    misses.push_back(text);
  }

  void check_record(uint32_t s, std::function<Expected(Env&)> expect) {
    auto regs = std::make_shared<std::array<uint32_t, 5>>();
    act("", [s, regs](Env& e) {
      e.apb.push_read(EHN_ERR_STATUS(s), &(*regs)[0]);
      e.apb.push_read(EHN_ERR_ADDR_LO(s), &(*regs)[1]);
      e.apb.push_read(EHN_ERR_ADDR_HI(s), &(*regs)[2]);
      e.apb.push_read(EHN_ERR_INFO(s), &(*regs)[3]);
      e.apb.push_read(EHN_IRQ_STATUS, &(*regs)[4]);
    });
    wait_apb();
    act("", [this, s, regs, expect](Env& e) {
      Expected x = expect(e);
      const auto& r = *regs;
      const char* name = SOURCE_NAMES[s];
      uint32_t sev = r[0] >> EHN_ERR_STATUS_SEV_SHIFT & EHN_ERR_STATUS_SEV_MASK;
      uint32_t ovf = r[0] >> EHN_ERR_STATUS_OVF_SHIFT & EHN_ERR_STATUS_OVF_MASK;
      uint64_t addr = (uint64_t)(r[2] & EHN_ERR_ADDR_HI_MASK) << 32 | r[1];
      note("%s record: STATUS %08x ADDR %012llx INFO %08x", name, r[0], (unsigned long long)addr, r[3]);
      if (!(r[0] & EHN_ERR_STATUS_VALID)) {
        miss("%s record not valid (STATUS %08x)", name, r[0]);
      } else {
        if (sev != x.sev) miss("%s record: severity %u, expected %u", name, sev, x.sev);
        if (ovf != x.overflow) miss("%s record: OVERFLOW %u, expected %u", name, ovf, x.overflow);
        if (x.check_addr && addr != x.addr)
          miss("%s record: address %llx, expected the first error's %llx", name, (unsigned long long)addr,
               (unsigned long long)x.addr);
        if ((r[3] & x.info_mask) != x.info)
          miss("%s record: INFO %08x under mask %08x, expected %08x", name, r[3] & x.info_mask, x.info_mask, x.info);
        if (!(r[4] & EHN_IRQ_SRC(s))) miss("%s record valid but IRQ_STATUS %03x lacks its bit", name, r[4]);
      }
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 0);
    });
    wait_apb();
  }

  void report_misses() {
    act("", [this](Env&) {
      if (misses.empty()) return;
      std::string all;
      for (const std::string& m : misses) all += (all.empty() ? "" : "; ") + m;
      fail("%zu record misses: %s", misses.size(), all.c_str());
    });
  }

  void issue(Requester* r, int op, uint64_t line, bool error = false) {
    act("", [r, op, line, error](Env&) {
      if (r->issue(op, line, op != REQ_READ_ONCE && r->caching, 0, error) < 0)
        fail("RN %u: %s of line %llx not issued", r->node_id, req_op_name(op), (unsigned long long)line);
    });
  }

  void read_once(Requester* r, uint64_t line) {
    issue(r, REQ_READ_ONCE, line);
    wait_quiet();
  }

  void clear_all_records() {
    act("", [](Env& e) {
      for (uint32_t s = 0; s < EHN_ERR_SOURCES; s++) e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();
  }
};

// Two errors into each array record: the first is captured whole, the second counts in OVERFLOW
struct ArrayRecordsTest : RecordTest {
  static constexpr int DATA_GRANULE[2] = {2, 6};
  static constexpr int DATA_CHECKS[2][2] = {{0, 3}, {1, 5}};
  static constexpr int DB_GRANULE = 1;
  static constexpr int DB_CHECKS[2] = {2, 4};
  static constexpr int FENCE_SETS = 9;
  int tag_way[2] = {-1, -1}, data_way[2] = {-1, -1}, fence_way[FENCE_SETS] = {};
  bool db_armed = false;
  uint64_t db_corrupted = 0;
  std::set<uint64_t> mem_error_lines;

  void configure(Config& cfg) override {
    cfg.num_rnf = NUM_RNF;
    cfg.num_rni = 2;
    cfg.footprint = {spare_line(cfg, 40)};
    cfg.accept_data_errors = true;
    cfg.mem_accept_poison = true;
    cfg.allow_irq = true;
  }

  void build(Env& env) override {
    Requester* io0 = env.rni[0].get();
    Requester* io1 = env.rni[1].get();
    const Config& c = env.cfg;
    uint64_t sf_line[2] = {spare_line(c, 0), spare_line(c, 1)};
    uint64_t tag_line[2] = {spare_line(c, 2), spare_line(c, 3)};
    uint64_t data_line[2] = {spare_line(c, 4), spare_line(c, 5)};
    uint64_t db_line[2] = {spare_line(c, 6), spare_line(c, 7)};
    uint64_t mem_line[2] = {spare_line(c, 8), spare_line(c, 9)};

    env.db[1]->on_write = [this](int, Bits& row) {
      if (!db_armed) return;
      for (int k : DB_CHECKS) row.flip(GRANULE_W * DB_GRANULE + 64 + k);
      db_corrupted++;
    };
    env.mem->on_read = [this](uint64_t line, uint32_t, DatFlit* beats) {
      if (mem_error_lines.count(line)) beats[1].resp_err = ERR_DERR;
    };

    prologue(0);

    // SF: two check bits of way 0 flipped in two sets
    act("SF record: double-bit errors in two SF sets", [sf_line](Env& e) {
      for (uint64_t line : sf_line) {
        uint64_t set = line & (uint64_t)(e.cfg.sf_sets - 1);
        e.sf[set & 3]->upset((int)(set >> 2), SF_ENTRY_W);
        e.sf[set & 3]->upset((int)(set >> 2), SF_ENTRY_W + 2);
        e.sf_exempt_sets.insert(set);
      }
    });
    read_once(io0, sf_line[0]);
    read_once(io0, sf_line[1]);
    check_record(EHN_ERR_SRC_SF, [](Env&) {
      Expected x;
      x.overflow = 1;
      return x;
    });
    act("", [](Env& e) { e.apb.push_write(EHN_DEGRADE_CLEAR, EHN_DEGRADE_CLEAR_GO); });
    wait_apb();

    // SLC tag: two check bits of a clean way flipped in two sets, found by a read of another line of the set
    act("SLC tag record: double-bit errors in the tags of two clean lines", [](Env&) {});
    read_once(io0, tag_line[0]);
    read_once(io0, tag_line[1]);
    act("", [this, tag_line](Env& e) {
      for (int k = 0; k < 2; k++) {
        tag_way[k] = slc_way_of(e, tag_line[k]);
        if (tag_way[k] < 0) {
          miss("line %llx was not allocated in the SLC, so its tag cannot be corrupted",
               (unsigned long long)tag_line[k]);
          continue;
        }
        int set = slc_set_of(e, tag_line[k]);
        int lo = tag_way[k] * SLC_TAG_WAY_W + SLC_TAG_ENTRY_W;
        e.slct[set & 3]->upset(set >> 2, lo + 1);
        e.slct[set & 3]->upset(set >> 2, lo + 4);
      }
    });
    read_once(io1, tag_line[0] + c.slc_sets);
    read_once(io1, tag_line[1] + c.slc_sets);
    act("", [](Env& e) { e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, EHN_STATUS_FENCE_ACTIVE); });
    check_record(EHN_ERR_SRC_SLC_TAG, [this, tag_line](Env& e) {
      Expected x;
      x.overflow = 1;
      x.check_addr = true;
      x.addr = e.line_addr(tag_line[0]);
      uint32_t way = tag_way[0] < 0 ? 0 : (uint32_t)tag_way[0];
      x.info_mask = ~0u;
      x.info = (1u << way) << 16 | (uint32_t)slc_set_of(e, tag_line[0]) << 4 | way;
      return x;
    });
    act("", [](Env& e) {
      e.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE | EHN_STATUS_FENCE_ALL, 0);
    });
    wait_apb();

    // Nine fenced sets overflow the fence table of eight, and the whole SLC is fenced
    act("SLC tag record: nine sets fenced, one past the table", [](Env&) {});
    for (int k = 0; k < FENCE_SETS; k++) read_once(io0, spare_line(c, 11 + k));
    act("", [this](Env& e) {
      for (int k = 0; k < FENCE_SETS; k++) {
        uint64_t line = spare_line(e.cfg, 11 + k);
        fence_way[k] = slc_way_of(e, line);
        if (fence_way[k] < 0) {
          miss("line %llx was not allocated in the SLC, so its tag cannot be corrupted", (unsigned long long)line);
          continue;
        }
        int set = slc_set_of(e, line);
        int lo = fence_way[k] * SLC_TAG_WAY_W + SLC_TAG_ENTRY_W;
        e.slct[set & 3]->upset(set >> 2, lo + 2);
        e.slct[set & 3]->upset(set >> 2, lo + 5);
      }
    });
    for (int k = 0; k < FENCE_SETS; k++) {
      read_once(io1, spare_line(c, 11 + k) + c.slc_sets);
      if (k == FENCE_SETS - 2)
        act("", [](Env& e) {
          e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE | EHN_STATUS_FENCE_ALL, EHN_STATUS_FENCE_ACTIVE);
        });
    }
    act("", [](Env& e) {
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE | EHN_STATUS_FENCE_ALL,
                       EHN_STATUS_FENCE_ACTIVE | EHN_STATUS_FENCE_ALL);
    });
    check_record(EHN_ERR_SRC_SLC_TAG, [this](Env& e) {
      Expected x;
      x.overflow = FENCE_SETS - 1;
      x.check_addr = true;
      uint64_t line = spare_line(e.cfg, 11);
      x.addr = e.line_addr(line);
      uint32_t way = fence_way[0] < 0 ? 0 : (uint32_t)fence_way[0];
      x.info_mask = ~0u;
      x.info = (1u << way) << 16 | (uint32_t)slc_set_of(e, line) << 4 | way;
      return x;
    });
    act("", [](Env& e) {
      e.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE | EHN_STATUS_FENCE_ALL, 0);
    });
    wait_apb();

    // SLC data: two check bits flipped in one granule of each of two lines, found by read hits
    act("SLC data record: double-bit errors in two lines, found by read hits", [](Env&) {});
    read_once(io0, data_line[0]);
    read_once(io0, data_line[1]);
    act("", [this, data_line](Env& e) {
      for (int k = 0; k < 2; k++) {
        data_way[k] = slc_way_of(e, data_line[k]);
        if (data_way[k] < 0) {
          miss("line %llx was not allocated in the SLC, so its data cannot be corrupted",
               (unsigned long long)data_line[k]);
          continue;
        }
        int set = slc_set_of(e, data_line[k]);
        for (int b : DATA_CHECKS[k])
          e.slcd[set & 3]->upset(slc_data_row(set, data_way[k]), GRANULE_W * DATA_GRANULE[k] + 64 + b);
      }
    });
    read_once(io1, data_line[0]);
    read_once(io1, data_line[1]);
    check_record(EHN_ERR_SRC_SLC_DATA, [this, data_line](Env& e) {
      Expected x;
      x.overflow = 1;
      x.check_addr = true;
      x.addr = e.line_addr(data_line[0]);
      uint32_t way = data_way[0] < 0 ? 0 : (uint32_t)data_way[0];
      uint32_t syndrome = 1u << DATA_CHECKS[0][0] | 1u << DATA_CHECKS[0][1];
      x.info_mask = 0xC0FF0FFFu;
      x.info = (1u << DATA_GRANULE[0]) << 16 | way << 8 | syndrome;
      return x;
    });

    // Data buffer: two check bits of one beat-1 granule flipped on the way out of two read hits
    act("data-buffer record: double-bit errors on the send path of two read hits", [](Env&) {});
    read_once(io0, db_line[0]);
    read_once(io0, db_line[1]);
    for (int k = 0; k < 2; k++) {
      act("", [this, k, db_line](Env& e) {
        if (slc_way_of(e, db_line[k]) < 0)
          miss("line %llx was not allocated in the SLC, so its second read may be merged as well as sent",
               (unsigned long long)db_line[k]);
        db_armed = true;
      });
      read_once(io1, db_line[k]);
      act("", [this](Env&) { db_armed = false; });
    }
    act("", [this](Env&) {
      if (db_corrupted != 2) miss("%llu beat-1 data-buffer writes were corrupted, expected 2",
                                  (unsigned long long)db_corrupted);
    });
    check_record(EHN_ERR_SRC_DB, [db_line](Env& e) {
      Expected x;
      x.overflow = 1;
      x.check_addr = true;
      x.addr = e.line_addr(db_line[0]);
      uint32_t syndrome = 1u << DB_CHECKS[0] | 1u << DB_CHECKS[1];
      x.info_mask = 0xC0FF00FFu;
      x.info = 1u << 30 | (1u << (4 + DB_GRANULE)) << 16 | syndrome;
      return x;
    });

    // Memory: DERR on beat 1 of two reads
    act("memory record: error responses to two reads", [this, mem_line](Env&) {
      mem_error_lines = {mem_line[0], mem_line[1]};
    });
    read_once(io0, mem_line[0]);
    read_once(io0, mem_line[1]);
    act("", [this](Env&) { mem_error_lines.clear(); });
    check_record(EHN_ERR_SRC_MEM, [mem_line](Env& e) {
      Expected x;
      x.overflow = 1;
      x.check_addr = true;
      x.addr = e.line_addr(mem_line[0]);
      return x;
    });

    clear_all_records();
    report_misses();
    epilogue();
  }
};

// Two expiries of the tracker watchdog and two of the victim-buffer watchdog
struct WatchdogRecordsTest : RecordTest {
  static constexpr uint32_t LIMIT = 8;
  static constexpr int SET_LINES = 17;
  std::vector<uint64_t> set_lines[2];
  std::set<uint64_t> held;
  bool armed = false;
  int lost_txn[2] = {-1, -1};
  uint64_t lost_line[2] = {0, 0};
  int lost = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 3;
    cfg.num_rni = 2;
    cfg.cache_lines = 40;
    cfg.footprint = {spare_line(cfg, 40)};
    cfg.wdog_limit = LIMIT;
    cfg.accept_data_errors = true;
    cfg.allow_irq = true;
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < SET_LINES; k++)
        set_lines[s].push_back(region_line(cfg, 3500 + 100 * (uint64_t)s + (uint64_t)k * cfg.sf_sets));
  }

  void reads(Requester* r, int s, int first, int count) {
    act("", [this, r, s, first, count](Env&) {
      for (int k = first; k < first + count; k++)
        if (r->issue(REQ_READ_SHARED, set_lines[s][k], true, 0) < 0) fail("ReadShared %d not issued", k);
    });
    wait_for("the reads", [this, r, s, first, count](Env&) {
      for (int k = first; k < first + count; k++)
        if (r->busy(set_lines[s][k])) return false;
      return true;
    }, 8000);
  }

  void build(Env& env) override {
    Requester* io0 = env.rni[0].get();
    Requester* io1 = env.rni[1].get();
    Requester* holder = env.rnf[1].get();
    Requester* reader = env.rnf[2].get();
    uint64_t wdog_line[2] = {spare_line(env.cfg, 20), spare_line(env.cfg, 21)};

    env.mem->read_gate = [this](uint64_t line, uint32_t) { return held.count(line) == 0; };
    holder->snoop_override = [this, holder](const SnpFlit& f) {
      if (!armed || f.opcode != SNP_CLEAN_INVALID || f.txn_id < 0x40 || f.txn_id > 0x4f) return false;
      armed = false;
      lost_txn[lost] = (int)f.txn_id;
      lost_line[lost] = f.addr >> 3;
      holder->cache().erase(f.addr >> 3);
      note("back-invalidation txn %02x of line %llx is not answered", f.txn_id, (unsigned long long)(f.addr >> 3));
      lost++;
      return true;
    };

    prologue(0);

    // Tracker watchdog: two reads whose memory data is held back
    act("WDOG record: two reads whose memory data never arrives in time", [this, wdog_line, io0](Env&) {
      held = {wdog_line[0], wdog_line[1]};
      if (io0->issue(REQ_READ_ONCE, wdog_line[0], false, 0, true) < 0) fail("ReadOnce not issued");
    });
    wait_cycles(40);
    act("", [wdog_line, io1](Env&) {
      if (io1->issue(REQ_READ_ONCE, wdog_line[1], false, 0, true) < 0) fail("ReadOnce not issued");
    });
    wait_for("both reads completed with NDERR", [wdog_line, io0, io1](Env&) {
      return !io0->busy(wdog_line[0]) && !io1->busy(wdog_line[1]);
    }, 4 * 256 * LIMIT);
    check_record(EHN_ERR_SRC_WDOG, [wdog_line](Env& e) {
      Expected x;
      x.overflow = 1;
      x.check_addr = true;
      x.addr = e.line_addr(wdog_line[0]);
      x.info_mask = 0x3fu << 6 | 1u << 15 | 1u << 16 | 1u << 17;
      x.info = (uint32_t)REQ_READ_ONCE << 6 | 1u << 17;
      return x;
    });
    act("memory data released to the absorbing entries, then the absorb clear", [this](Env&) { held.clear(); });
    wait_quiet();
    act("", [](Env& e) { e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_TRACKER); });
    wait_apb();

    // Victim-buffer watchdog: two SF sets overfilled, each back-invalidation left unanswered
    for (int s = 0; s < 2; s++) {
      act(s ? "" : "VB_WDOG record: two back-invalidations left unanswered", [](Env&) {});
      reads(holder, s, 0, SET_LINES - 1);
      act("", [this](Env&) { armed = true; });
      reads(reader, s, SET_LINES - 1, 1);
      wait_for("the unanswered back-invalidation", [this, s](Env&) { return lost > s; }, 4000);
    }
    wait_cycles(256 * (LIMIT + 2));
    check_record(EHN_ERR_SRC_VB_WDOG, [this, holder](Env& e) {
      Expected x;
      x.overflow = 1;
      x.check_addr = true;
      x.addr = e.line_addr(lost_line[0]);
      x.info_mask = 0xff | 0x7u << 8 | 0x1fu << 16 | 0x3u << 24;
      x.info = (uint32_t)lost_txn[0] | 1u << 8 | (uint32_t)holder->index << 16 | 2u << 24;
      return x;
    });
    act("", [this](Env& e) {
      uint32_t bits = 0;
      for (int k = 0; k < 2; k++)
        if (lost_txn[k] >= 0) bits |= 1u << (lost_txn[k] - 0x40);
      e.apb.push_check(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK, bits);
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_VICTIM);
      e.apb.push_check(EHN_VB_ABSORBED, EHN_VB_ABSORBED_MASK, 0);
    });
    wait_apb();

    clear_all_records();
    report_misses();
    epilogue();
  }
};

// Mode registers with the value that register programming leaves and their writable bits
struct ModeReg {
  uint32_t addr;
  uint32_t mask;
  uint32_t reset;
};

std::vector<ModeReg> mode_registers() {
  std::vector<ModeReg> m = {{EHN_RNF_BASE, 0x7f, 0},          {EHN_RNI_BASE, 0x7f, 32},
                            {EHN_HASH_CTRL, 0x1, 0},          {EHN_DIRECT_CTRL, 0x7, 0},
                            {EHN_STASH_EN, 0xffffffffu, 0},   {EHN_WDOG_LIMIT, 0xfff, 0xfff},
                            {EHN_SCRUB_INTERVAL, 0xffff, 0},  {EHN_CLASS_FLOOR, 0x7f7f7f7fu, 0},
                            {EHN_GROUP_POLICY, 0xff, 0},      {EHN_DVM_CTRL, 0x1, 0},
                            {EHN_DVM_RNF_MASK, 0xffffffffu, 0}, {EHN_DVM_RND_MASK, 0xffff, 0}};
  for (uint32_t g = 0; g < 4; g++) m.push_back({EHN_WAY_MASK(g), 0xffff, 0xffff});
  for (uint32_t w = 0; w < 3; w++) m.push_back({EHN_GROUP_MAP(16 * w), 0xffffffffu, 0});
  for (uint32_t n = 0; n < EHN_REGIONS; n++) {
    m.push_back({EHN_REGION_BASE_LO(n), EHN_REGION_BASE_LO_MASK, 0});
    m.push_back({EHN_REGION_BASE_HI(n), EHN_REGION_BASE_HI_MASK, 0});
    m.push_back({EHN_REGION_CTRL(n), 0x80007f3fu, EHN_REGION_CTRL_SIZE_MIN});
  }
  return m;
}

uint32_t programmed(const Env& e, const ModeReg& r) {
  const Config& c = e.cfg;
  if (r.addr == EHN_RNF_BASE) return c.rnf_base;
  if (r.addr == EHN_RNI_BASE) return c.rni_base;
  if (r.addr == EHN_WDOG_LIMIT) return c.wdog_limit & EHN_WDOG_LIMIT_MASK;
  if (r.addr == EHN_REGION_BASE_LO(0)) return (uint32_t)c.region_base & EHN_REGION_BASE_LO_MASK;
  if (r.addr == EHN_REGION_BASE_HI(0)) return (uint32_t)(c.region_base >> 32) & EHN_REGION_BASE_HI_MASK;
  if (r.addr == EHN_REGION_CTRL(0))
    return (uint32_t)c.region_log2 | c.mem_nid << EHN_REGION_CTRL_NID_SHIFT | EHN_REGION_CTRL_VALID;
  return r.reset;
}

// A value that changes every writable bit and writes no reserved policy
uint32_t flipped(const ModeReg& r, uint32_t now) {
  if (r.addr == EHN_GROUP_POLICY) return now == 0x66 ? 0x99 : 0x66;
  return ~now & r.mask;
}

// Every mode write refused in each state other than drained
struct ModeRefusalTest : RecordTest {
  static constexpr int HOLD_DATA = 1500;
  uint64_t held_line = 0;

  void configure(Config& cfg) override {
    cfg.num_rnf = 2;
    cfg.num_rni = 2;
    cfg.footprint = {spare_line(cfg, 40)};
    held_line = spare_line(cfg, 10);
  }

  // Every mode register refuses a write of new bits, by whole word and by one byte, and keeps its value
  void refuse_all(const std::string& state, uint32_t ctrl_now) {
    act("mode writes refused: " + state, [ctrl_now](Env& e) {
      for (const ModeReg& r : mode_registers()) {
        uint32_t now = programmed(e, r);
        e.apb.push_write(r.addr, flipped(r, now), true);
        e.apb.push_write_strb(r.addr, flipped(r, now), 0x1, true);
        e.apb.push_check(r.addr, ~0u, now);
      }
      for (uint32_t mode : {EHN_CTRL_BCAST_ALL, EHN_CTRL_POISON_MODE_ERR, EHN_CTRL_SCRUB_EN})
        e.apb.push_write(EHN_CTRL, ctrl_now ^ mode, true);
      e.apb.push_check(EHN_CTRL, ~0u, ctrl_now);
    });
    wait_apb();
  }

  void build(Env& env) override {
    Requester* io0 = env.rni[0].get();
    io0->wdata_delay = [this](const Txn& t) { return t.line == held_line ? HOLD_DATA : -1; };

    prologue(0);
    refuse_all("idle, no drain requested", 0);

    // Drain requested while a write waits for its data
    act("a write holds its data, then the drain is requested", [this, io0](Env&) {
      if (io0->issue(REQ_WRITE_NO_SNP_FULL, held_line, false, 0) < 0) fail("WriteNoSnpFull not issued");
    });
    wait_cycles(200);
    act("", [](Env& e) {
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED, 0);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ);
    });
    wait_apb();
    refuse_all("drain requested, tracker busy", EHN_CTRL_DRAIN_REQ);
    act("", [this, io0](Env& e) {
      if (!io0->busy(held_line)) fail("the held write finished before the refusals were checked");
      e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED, 0);
    });
    wait_apb();

    // Drained: a mode write is taken, and refused again once the request is cleared
    act("drained: CTRL modes taken, then refused after the drain request is cleared", [](Env& e) {
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | EHN_CTRL_POISON_MODE_ERR);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_POISON_MODE_ERR);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_POISON_MODE_ERR);
      e.apb.push_write(EHN_CTRL, 0, true);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_POISON_MODE_ERR | EHN_CTRL_BCAST_ALL, true);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_POISON_MODE_ERR);
      e.apb.push_write(EHN_SCRUB_INTERVAL, 0x33, true);
      e.apb.push_check(EHN_SCRUB_INTERVAL, ~0u, 0);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | EHN_CTRL_POISON_MODE_ERR);
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
      e.apb.push_write(EHN_CTRL, 0);
      e.apb.push_check(EHN_CTRL, ~0u, 0);
    });
    wait_apb();
    refuse_all("drain request cleared after the drained state", 0);

    // CTRL: a write that changes no mode is taken outside the drained state, by whole word or by byte
    act("CTRL writes that change no mode, and every byte lane of every mode register while drained",
        [](Env& e) {
          e.apb.push_write_strb(EHN_CTRL, EHN_CTRL_BCAST_ALL | EHN_CTRL_SCRUB_EN, 0x0);
          e.apb.push_write_strb(EHN_CTRL, 0xffffff00u, 0xe);
          e.apb.push_write(EHN_CTRL, 0);
          e.apb.push_check(EHN_CTRL, ~0u, 0);
          program_drain(e, true);
          for (const ModeReg& r : mode_registers()) {
            uint32_t now = programmed(e, r);
            for (uint32_t lane = 0; lane < 4; lane++) {
              uint32_t bits = 0xffu << (8 * lane);
              if (!(r.mask & bits)) continue;
              uint32_t next = (now & ~bits) | (flipped(r, now) & bits);
              uint32_t kept = next & r.mask;
              if (r.addr >= EHN_REGION_CTRL(0) && (r.addr & 0xf) == 0x8) {
                uint32_t size = next & EHN_REGION_CTRL_SIZE_MASK;
                if (size < EHN_REGION_CTRL_SIZE_MIN) size = EHN_REGION_CTRL_SIZE_MIN;
                if (size > EHN_REGION_CTRL_SIZE_MAX) size = EHN_REGION_CTRL_SIZE_MAX;
                kept = (next & 0x80007f00u) | size;
              }
              e.apb.push_write_strb(r.addr, flipped(r, now), 1u << lane);
              e.apb.push_check(r.addr, ~0u, kept);
              e.apb.push_write(r.addr, now);
            }
            e.apb.push_check(r.addr, ~0u, now);
          }
          program_drain(e, false);
        });
    wait_apb();

    // Every word address reads as the map gives, and an unused one ignores writes
    act("every word of the register space", [](Env& e) {
      std::set<uint32_t> used = {EHN_ID, EHN_CTRL, EHN_STATUS, EHN_DEGRADE_CLEAR, EHN_FENCE_CLEAR, EHN_ABSORB_CLEAR,
                                 EHN_VB_ABSORBED, EHN_IRQ_ENABLE, EHN_IRQ_STATUS};
      for (const ModeReg& r : mode_registers()) used.insert(r.addr);
      for (uint32_t i = 0; i < EHN_VB_TXN_IDS; i++) {
        used.insert(EHN_VB_ABSORB_ADDR_LO(i));
        used.insert(EHN_VB_ABSORB_ADDR_HI(i));
      }
      for (uint32_t s = 0; s < EHN_ERR_SOURCES; s++)
        for (uint32_t a : {EHN_ERR_STATUS(s), EHN_ERR_ADDR_LO(s), EHN_ERR_ADDR_HI(s), EHN_ERR_INFO(s)}) used.insert(a);
      for (uint32_t c = 0; c < EHN_CE_SOURCES; c++) used.insert(EHN_CE_COUNT(c));
      for (uint32_t a = 0; a < 0x1000; a += 4) {
        if (used.count(a)) continue;
        e.apb.push_write(a, 0xffffffffu);
        e.apb.push_check(a, ~0u, 0);
      }
      for (const ModeReg& r : mode_registers()) e.apb.push_check(r.addr, ~0u, programmed(e, r));
    });
    wait_apb();
    wait_quiet();
    epilogue();
  }
};

TestRegistration reg_array_records("error-records-arrays", maker<ArrayRecordsTest>());
TestRegistration reg_wdog_records("error-records-watchdogs", maker<WatchdogRecordsTest>());
TestRegistration reg_mode_refusals("mode-refusals", maker<ModeRefusalTest>());

}  // namespace

}  // namespace ehn
