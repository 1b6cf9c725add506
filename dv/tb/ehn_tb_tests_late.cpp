// Late data beats around a data-buffer line release

#include <algorithm>
#include <memory>

#include "ehn_tb_arrays.h"
#include "ehn_tb_direct.h"

namespace ehn {

namespace {

enum class LateKind { MEMORY, WRITE_DATA, RETIRE };

// Sweep of the late beat's arrival, in cycles from the last CompData beat of the expired read, or from the
// interrupt of the expired write. The ports do not show the line's release, which follows the completion, so
// the sweep ends two cycles later than eight after the anchor.
constexpr int FIRST_OFFSET = -4;
constexpr int LAST_OFFSET = 10;

// Next owners issued around each release, one a cycle
constexpr int OWNERS_BEFORE = 12;
constexpr int OWNERS_AFTER = 10;
static_assert(OWNERS_BEFORE + OWNERS_AFTER + 1 < 39, "slot 39 of a round must stay free");

// Write data of a next owner, in cycles after its CompDBIDResp
constexpr int OWNER_DATA_DELAY = 24;

// Offset of the calibration round of the retire sweep, far from the release
constexpr int FAR_OFFSET = 24;

// Old write data of the calibration round, held from the old request until after its expiry
constexpr int64_t CALIBRATION_HOLD = 4 * 256;

// Latency a next owner may gain near a release over the far one, for a pipeline collision with the old
// entry's completion
constexpr uint64_t LATENCY_SLACK = 2;

struct LateBeatTest : StepTest {
  const LateKind kind;
  const uint32_t limit = 2;

  // Old entry of the current round
  uint64_t old_line = 0;
  int old_id = -1;
  int old_data_txn = -1;  // DBID that the old write's data carries
  uint32_t old_mem_txn = ~0u;
  bool hold = false, read_seen = false;

  // Cycles of the current round, 0 when not yet seen
  uint64_t issued_at = 0;      // old request issued
  uint64_t expired_at = 0;     // error interrupt seen
  uint64_t completed_at = 0;   // last beat of the old entry's CompData at the DAT output
  uint64_t released_at = 0;    // gate opened, or write data let go
  std::vector<uint64_t> arrivals;  // late beats on the DAT input

  // Data-buffer writes of the late beats' data
  LineData late_data;
  bool watch_rows = false;
  struct Stray {
    uint64_t cycle;
    int beat;
    int row;
  };
  std::vector<Stray> strays;

  // Data-buffer writes of next owners' read data
  struct OwnerRow {
    uint64_t cycle;
    int beat;
    int row;
    long owner;
  };
  std::vector<OwnerRow> owner_rows;
  int stray_rounds = 0;

  // Calibrated latencies, -1 until measured
  uint64_t issue_phase = 0;
  int64_t expiry_delay = -1;      // old request to the interrupt
  int64_t completion_delay = -1;  // expiry, or gate opening, to the last CompData beat
  int64_t arrival_delay = -1;     // gate opening, or write-data release, to the first beat on the input
  int64_t request_delay = -1;     // issue to REQ sampled

  // Next owners
  struct Owner {
    Requester* rn;
    int id;
    uint64_t line;
    uint64_t issued;
    bool reads;
  };
  std::vector<Owner> owners;
  int round = 0;
  uint64_t owner_reads = 0, owner_writes = 0;

  // Retire sweep: next owner's latency by offset
  std::map<int, uint64_t> latency_at;
  std::map<int, int> offset_seen;
  uint64_t far_latency = 0;

  Config lines_cfg;

  explicit LateBeatTest(LateKind k) : kind(k) {}

  void configure(Config& cfg) override {
    idle_link(cfg);
    cfg.num_rnf = 4;
    cfg.num_rni = 2;
    cfg.mem_lat_min = 60;
    cfg.mem_lat_max = 60;
    cfg.wdog_limit = kind == LateKind::RETIRE ? 0xfff : limit;
    cfg.allow_irq = true;
    cfg.footprint = {spare_line(cfg, 0)};
  }

  uint64_t old_line_of(int r) const { return spare_line(lines_cfg, 10 + r); }
  // Next owners keep out of the old line's sets, which its containment may fence or degrade. Slot 39 of a
  // round is never an owner's own, and at most one of its owners can share a set with the old line.
  uint64_t owner_line(int r, int j) const {
    uint64_t line = region_line(lines_cfg, 5000 + 40 * (uint64_t)r + j);
    return shares_set(line, old_line_of(r)) ? region_line(lines_cfg, 5000 + 40 * (uint64_t)r + 39) : line;
  }
  bool shares_set(uint64_t a, uint64_t b) const {
    uint64_t slc_mask = (uint64_t)lines_cfg.slc_sets - 1, sf_mask = (uint64_t)lines_cfg.sf_sets - 1;
    return (a & slc_mask) == (b & slc_mask) || (a & sf_mask) == (b & sf_mask);
  }

  // One next owner: reads from the RN-Fs and writes from the second I/O requester
  void issue_owner(Env& e) {
    int j = (int)owners.size();
    uint64_t line = owner_line(round, j);
    if (shares_set(line, old_line))
      fail("next owner %d: line %llx shares a set with the old line %llx, which may be contained", j,
           (unsigned long long)line, (unsigned long long)old_line);
    Requester* rn = nullptr;
    int op = 0;
    if (j % 3 == 2) {
      rn = e.rni[1].get();
      op = j % 2 ? REQ_WRITE_UNIQUE_PTL : REQ_WRITE_UNIQUE_FULL;
      owner_writes++;
    } else {
      rn = e.rnf[j % e.cfg.num_rnf].get();
      op = REQ_READ_ONCE;
      owner_reads++;
    }
    int id = rn->issue(op, line, false, 0);
    if (id < 0) fail("next owner %d: %s to line %llx not issued", j, req_op_name(op), (unsigned long long)line);
    owners.push_back({rn, id, line, e.now, op == REQ_READ_ONCE});
  }

  void start(Env& env) override {
    lines_cfg = env.cfg;
    env.mem->read_gate = [this](uint64_t line, uint32_t txn) {
      if (line != old_line || !hold) return true;
      read_seen = true;
      old_mem_txn = txn;
      return false;
    };

    // The beat is driven in the cycle after the link takes it from the queue
    env.corrupt_in = [this, &env](Chan ch, const Bits& payload) {
      if (ch != CH_DAT) return 0u;
      DatFlit f = DatFlit::unpack(payload);
      bool late = kind == LateKind::WRITE_DATA
                      ? f.src_id == env.rni[0]->node_id && old_data_txn >= 0 && (int)f.txn_id == old_data_txn
                      : f.src_id == env.cfg.mem_nid && f.txn_id == old_mem_txn;
      if (late) arrivals.push_back(env.now + 1);
      return 0u;
    };

    // Any data-buffer write of the old line's data, which no other transaction carries
    for (int b = 0; b < 2; b++)
      env.db[b]->on_write = [this, &env, b](int row, Bits& data) {
        if (!watch_rows) return;
        if (db_row_holds(data, late_data.b + 32 * b)) strays.push_back({env.now, b, row});
        for (size_t k = 0; k < owners.size(); k++)
          if (owners[k].reads && db_row_holds(data, env.mem->line(owners[k].line).b + 32 * b))
            owner_rows.push_back({env.now, b, row, (long)k});
      };
    env.rni[0]->dat_seen = [this, &env](const DatFlit& f) {
      if (f.opcode == DAT_COMP_DATA && (int)f.txn_id == old_id && f.src_id == env.cfg.slice_nid)
        completed_at = env.now;
    };
    env.rni[0]->wdata_delay = [this, &env](const Txn& t) {
      if (t.line != old_line) return -1;
      return (int)std::max<int64_t>(0, write_release() - (int64_t)env.now);
    };

    // Next owners' write data comes after the late beats, so that it does not delay them on the DAT input
    env.rni[1]->wdata_delay = [](const Txn&) { return OWNER_DATA_DELAY; };
    for (auto& r : env.rnf) {
      Requester* rn = r.get();
      rn->on_done = [this, &env, rn](const Txn& t) { owner_done(env, *rn, t); };
    }
    StepTest::start(env);
  }

  // Cycle at which the old write's data is sent. The calibration round holds it well past the expiry, and
  // later rounds aim it at the offset from the predicted interrupt.
  int sweep_offset = 0;
  int64_t write_release() const {
    if (expiry_delay < 0) return (int64_t)issued_at + CALIBRATION_HOLD;
    return (int64_t)issued_at + expiry_delay + sweep_offset - arrival_delay;
  }

  int old_dbid(Env& env) const {
    const Txn* t = env.rni[0]->txn(old_id);
    return t && t->dbid_seen ? t->data_txn : -1;
  }

  void owner_done(Env& env, Requester& rn, const Txn& t) {
    if (kind != LateKind::RETIRE || t.op != REQ_READ_ONCE) return;
    for (auto& o : owners)
      if (o.rn == &rn && o.id == t.id && o.line == t.line) {
        uint64_t sampled = env.req_sample_cycle(rn.node_id, (uint32_t)t.id);
        if (!sampled || t.first_data_at < sampled) {
          fail("next owner on line %llx: no REQ sample or first data cycle", (unsigned long long)t.line);
          return;
        }
        if (request_delay < 0) request_delay = (int64_t)(sampled - o.issued);
        int offset = (int)((int64_t)sampled - (int64_t)completed_at);
        uint64_t latency = t.first_data_at - sampled;
        latency_at[round] = latency;
        offset_seen[round] = offset;
      }
  }

  // Clear the tracker watchdog record of the old line, then the absorbing entry, if it expired
  void clear_expiry() {
    act("", [this](Env& e) {
      if (!expired_at) {
        check_error_records(e, 0);
        return;
      }
      uint64_t addr = e.line_addr(old_line);
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_WDOG), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_ADDR_LO(EHN_ERR_SRC_WDOG), ~0u, (uint32_t)addr);
      e.apb.push_check(EHN_ERR_ADDR_HI(EHN_ERR_SRC_WDOG), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_WDOG), EHN_ERR_STATUS_VALID);
      e.apb.push_write(EHN_ABSORB_CLEAR, EHN_ABSORB_CLEAR_TRACKER);
      check_error_records(e, 0);

      // An expired write that was sent CompDBIDResp contains its line, so clear the fence and the degraded
      // set before the next round. No cache holds the old line.
      e.apb.push_write(EHN_FENCE_CLEAR, EHN_FENCE_CLEAR_GO);
      e.apb.push_write(EHN_DEGRADE_CLEAR, EHN_DEGRADE_CLEAR_GO);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_FENCE_ACTIVE, 0);
    });
    wait_apb();
  }

  void new_round(int r) {
    act("", [this, r](Env&) {
      round = r;
      old_line = old_line_of(r);
      old_id = -1;
      old_data_txn = -1;
      old_mem_txn = ~0u;
      read_seen = false;
      expired_at = completed_at = released_at = 0;
      arrivals.clear();
      owners.clear();
      strays.clear();
      owner_rows.clear();
      watch_rows = false;
    });
  }

  // Old read held at memory until its entry expires, or released at once for the retire sweep
  void old_read(bool expect_error) {
    act("", [this, expect_error](Env& e) {
      hold = true;
      issued_at = e.now;
      late_data = e.mem->line(old_line);
      watch_rows = expect_error;
      old_id = e.rni[0]->issue(REQ_READ_ONCE, old_line, false, 0, expect_error);
      if (old_id < 0) fail("ReadOnce to line %llx not issued", (unsigned long long)old_line);
    });
    wait_for("the old read held at memory", [this](Env&) { return read_seen; }, 2000);
  }

  // Old WriteUniqueFull whose data is held until its entry expires. Its data is the line's present value, so
  // memory is right whether the slice drops the beats or not.
  void old_write() {
    act("", [this](Env& e) {
      issued_at = e.now;
      old_id = e.rni[0]->issue(REQ_WRITE_UNIQUE_FULL, old_line, false, 0);
      if (old_id < 0) {
        fail("WriteUniqueFull to line %llx not issued", (unsigned long long)old_line);
        return;
      }
      late_data = e.refm->current(old_line);
      e.rni[0]->set_write_data(old_id, late_data, ~0ull);
    });
    wait_for("CompDBIDResp of the old write", [this](Env& e) {
      old_data_txn = old_dbid(e);
      watch_rows = old_data_txn >= 0;
      return watch_rows;
    }, 2000);
  }

  // Release the late beat so that it reaches the input at the target cycle, and issue next owners one a
  // cycle around the anchor, until both beats have arrived. The anchor is the old read's last CompData beat,
  // or the interrupt of the old write. The calibration round waits for the anchor and releases the beat well
  // after it. Later rounds predict the interrupt from the calibration, because their old request is issued in
  // the same phase of the watchdog's 256-cycle unit, so the beat can be released before the anchor.
  void sweep_step(int offset, bool calibrate) {
    then("", [this, offset, calibrate](Env& e) {
      if (!expired_at && e.irq()) expired_at = e.now;
      int64_t predicted = calibrate ? (int64_t)expired_at : (int64_t)issued_at + expiry_delay;
      int64_t anchor = -1;
      if (kind == LateKind::WRITE_DATA) {
        anchor = expired_at || !calibrate ? predicted : -1;
      } else if (!calibrate) {
        anchor = predicted + completion_delay;
      } else if (completed_at) {
        anchor = (int64_t)completed_at;
      }

      // Release the beat. The requester sends the write data by itself at the cycle that write_release gave it.
      if (!released_at && kind == LateKind::WRITE_DATA) {
        if ((int64_t)e.now >= write_release()) released_at = e.now;
      } else if (!released_at && anchor >= 0) {
        if ((int64_t)e.now >= (calibrate ? anchor + 30 : anchor + offset - arrival_delay)) {
          released_at = e.now;
          hold = false;
        }
      }

      // Next owners, one a cycle
      if (anchor >= 0 && owners.size() < (size_t)(OWNERS_BEFORE + OWNERS_AFTER + 1) &&
          (int64_t)e.now >= anchor - OWNERS_BEFORE + (int64_t)owners.size())
        issue_owner(e);

      bool done = arrivals.size() >= 2 && owners.size() > (size_t)(OWNERS_BEFORE + OWNERS_AFTER) &&
                  (kind != LateKind::MEMORY || completed_at) && (expired_at || (int64_t)e.now > predicted + 50);
      if (!done && e.now - issued_at > 4 * 256 * limit) {
        fail("round %d: late beats %zu of 2, next owners %zu, interrupt %s, CompData %s", round, arrivals.size(),
             owners.size(), expired_at ? "seen" : "not seen", completed_at ? "sent" : "not sent");
        return true;
      }
      return done;
    });
  }

  // A write-data beat that reached the input once the interrupt was out came after the expiry, and a memory
  // beat that reached it once the expired read's completion had left came after its line was let go of.
  // Either must be written into no data-buffer line. A memory beat ahead of the completion may still land in
  // the expired entry's own line, which is freed unread.
  bool after_expiry(const Stray& st) const {
    if (arrivals.size() <= (size_t)st.beat) return true;
    if (kind == LateKind::MEMORY) return completed_at && arrivals[st.beat] >= completed_at;
    return expired_at && arrivals[st.beat] >= expired_at;
  }

  void check_strays() {
    bool any = false;
    for (auto& st : strays) {
      bool late = after_expiry(st);
      any |= late;
      note("%s: data of beat %d written into data-buffer row %d, %+lld cycles from the interrupt",
           late ? "ERROR" : "note", st.beat, st.row, (long long)((int64_t)st.cycle - (int64_t)expired_at));
      for (auto& o : owner_rows) {
        if (o.beat != st.beat || o.row != st.row || o.cycle < st.cycle) continue;
        const Owner& w = owners[o.owner];
        note("  the row's next data is that of the next owner of line %llx, issued %+lld cycles from the interrupt, "
             "written %llu cycles after the late beat",
             (unsigned long long)w.line, (long long)((int64_t)w.issued - (int64_t)expired_at),
             (unsigned long long)(o.cycle - st.cycle));
        break;
      }
    }
    if (any && deferred_failure.empty())
      deferred_failure = "a late beat after the release was written into a data-buffer line (first in round " +
                         std::to_string(round) + ")";
    stray_rounds += any;
  }

  void report_round(int offset, bool calibrate) {
    act("", [this, offset, calibrate](Env&) {
      if (kind == LateKind::MEMORY && (!expired_at || completed_at < expired_at)) {
        fail("round %d: the expired read's CompData left before the interrupt", round);
        return;
      }
      if (calibrate) {
        issue_phase = issued_at;
        expiry_delay = (int64_t)(expired_at - issued_at);
        completion_delay = kind == LateKind::MEMORY ? (int64_t)(completed_at - expired_at) : 0;
        arrival_delay = (int64_t)(arrivals[0] - released_at);
        if (kind == LateKind::MEMORY)
          note("calibration: interrupt %lld cycles after the old request, CompData %lld cycles after the interrupt, "
               "beat on the input %lld cycles after its release",
               (long long)expiry_delay, (long long)completion_delay, (long long)arrival_delay);
        else
          note("calibration: interrupt %lld cycles after the old request, beat on the input %lld cycles after its "
               "release", (long long)expiry_delay, (long long)arrival_delay);
        return;
      }
      int64_t predicted = (int64_t)issued_at + expiry_delay;
      if (expired_at && (int64_t)expired_at != predicted)
        note("interrupt at %+lld from the predicted cycle", (long long)((int64_t)expired_at - predicted));
      int64_t anchor = kind == LateKind::MEMORY ? (int64_t)completed_at
                       : expired_at             ? (int64_t)expired_at
                                                : predicted;
      note("offset %+d: late beats at %+lld and %+lld from the %s, next owners issued from %+lld to %+lld%s", offset,
           (long long)((int64_t)arrivals[0] - anchor), (long long)((int64_t)arrivals[1] - anchor),
           kind == LateKind::MEMORY ? "last CompData beat" : "interrupt",
           (long long)((int64_t)owners.front().issued - anchor), (long long)((int64_t)owners.back().issued - anchor),
           expired_at ? "" : "; no expiry, the data came before the watchdog");
    });
  }

  // Every third next owner reads a line that the SLC already holds, so that its data is in the data buffer
  // a few cycles after the line is taken, before a late write could land
  void prime_owner_lines(int r) {
    act("", [this, r](Env& e) {
      for (int j = 1; j <= OWNERS_BEFORE + OWNERS_AFTER; j += 3)
        if (e.rni[1]->issue(REQ_READ_ONCE, owner_line(r, j), false, 0) < 0)
          fail("ReadOnce to line %llx not issued", (unsigned long long)owner_line(r, j));
    });
    wait_quiet();
  }

  void expiry_round(int r, int offset, bool calibrate) {
    new_round(r);
    act("", [this, offset](Env&) { sweep_offset = offset; });
    prime_owner_lines(r);
    if (!calibrate)
      then("", [this](Env& e) { return (e.now - issue_phase) % 256 == 0; });
    if (kind == LateKind::MEMORY) {
      old_read(true);
    } else {
      old_write();
    }
    sweep_step(offset, calibrate);
    report_round(offset, calibrate);
    wait_quiet();
    act("", [this](Env&) {
      watch_rows = false;
      check_strays();
    });
    clear_expiry();
  }

  // The old read is answered at once and retires. One next owner is issued so that its REQ is sampled at
  // the offset from the old entry's last CompData beat.
  void retire_round(int r, int offset, bool calibrate) {
    new_round(r);
    old_read(false);
    wait_cycles(20);
    then("", [this, r, offset, calibrate](Env& e) {
      if (!released_at) {
        released_at = e.now;
        hold = false;
      }
      int64_t anchor = calibrate ? (completed_at ? (int64_t)completed_at : -1)
                                 : (int64_t)released_at + completion_delay;
      int64_t target = calibrate ? anchor + FAR_OFFSET : anchor + offset - request_delay;
      if (anchor >= 0 && owners.empty() && (int64_t)e.now >= target) {
        Requester* rn = e.rnf[r % e.cfg.num_rnf].get();
        uint64_t line = owner_line(r, 0);
        int id = rn->issue(REQ_READ_ONCE, line, false, 0);
        if (id < 0) fail("next owner ReadOnce to line %llx not issued", (unsigned long long)line);
        owners.push_back({rn, id, line, e.now, true});
        owner_reads++;
      }
      if (e.now - released_at > 2000) {
        fail("round %d: the old read did not complete", round);
        return true;
      }
      return !owners.empty() && completed_at;
    });
    wait_quiet();
    act("", [this, offset, calibrate](Env&) {
      if (!latency_at.count(round)) {
        fail("round %d: no latency for the next owner", round);
        return;
      }
      if (calibrate) {
        completion_delay = (int64_t)(completed_at - released_at);
        far_latency = latency_at[round];
        note("calibration: CompData %lld cycles after the memory data, next owner at %+d: read latency %llu",
             (long long)completion_delay, offset_seen[round], (unsigned long long)far_latency);
        return;
      }
      uint64_t latency = latency_at[round];
      note("offset %+d: next owner's REQ sampled at %+d from the old entry's last CompData beat, read latency %llu",
           offset, offset_seen[round], (unsigned long long)latency);
      if (latency > far_latency + LATENCY_SLACK)
        fail("next owner's read latency %llu at offset %+d, %llu far from any release", (unsigned long long)latency,
             offset_seen[round], (unsigned long long)far_latency);
    });
  }

  void build(Env&) override {
    const char* what = kind == LateKind::MEMORY       ? "memory CompData beat"
                       : kind == LateKind::WRITE_DATA ? "requester write-data beat"
                                                      : "normal retirement";
    prologue(0);
    act(std::string("sweep: ") + what, [](Env&) {});
    int r = 0;
    if (kind == LateKind::RETIRE) {
      retire_round(r++, FAR_OFFSET, true);
      for (int k = FIRST_OFFSET; k <= LAST_OFFSET; k++) retire_round(r++, k, false);
    } else {
      expiry_round(r++, 0, true);
      for (int k = FIRST_OFFSET; k <= LAST_OFFSET; k++) {
        act("", [k](Env&) { note("late beat at offset %+d", k); });
        expiry_round(r++, k, false);
      }
    }
    act("", [this](Env&) {
      note("%d rounds, %llu next-owner reads and %llu writes checked against the reference model", round + 1,
           (unsigned long long)owner_reads, (unsigned long long)owner_writes);
      if (kind != LateKind::RETIRE)
        note("%d rounds wrote a late beat into a data-buffer line", stray_rounds);
    });
    epilogue();
  }
};

struct LateMemoryTest : LateBeatTest {
  LateMemoryTest() : LateBeatTest(LateKind::MEMORY) {}
};
struct LateWriteDataTest : LateBeatTest {
  LateWriteDataTest() : LateBeatTest(LateKind::WRITE_DATA) {}
};
struct LateRetireTest : LateBeatTest {
  LateRetireTest() : LateBeatTest(LateKind::RETIRE) {}
};

TestRegistration reg_late_memory("late-beat-memory", maker<LateMemoryTest>());
TestRegistration reg_late_write_data("late-beat-write-data", maker<LateWriteDataTest>());
TestRegistration reg_late_retire("late-beat-retire", maker<LateRetireTest>());

}  // namespace

}  // namespace ehn
