// Random probe of credit grants under class floors

#include <algorithm>
#include <array>
#include <cstdio>
#include <string>

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// Floor settings and spreads of the requesters over the classes that a seed can pick
enum FloorKind { FLOORS_ZERO, FLOORS_BELOW, FLOORS_EXACT, FLOORS_ABOVE, FLOORS_ONE_CLASS, FLOOR_KINDS };
const char* const FLOOR_KIND_NAMES[FLOOR_KINDS] = {"all zero", "sum below 64", "sum exactly 64", "sum above 64",
                                                   "one class 64"};

enum ClassKind { CLASSES_UNIFORM, CLASSES_SKEWED, CLASSES_TWO, CLASSES_ONE, CLASSES_AWAY, CLASS_KINDS };
const char* const CLASS_KIND_NAMES[CLASS_KINDS] = {"uniform", "skewed to one class", "two classes", "one class",
                                                   "away from the largest floor"};

using Floors = std::array<int, 4>;

int floor_sum(const Floors& f) { return f[0] + f[1] + f[2] + f[3]; }

uint32_t encode_floors(const Floors& f) {
  uint32_t v = 0;
  for (int c = 0; c < 4; c++) v |= ((uint32_t)f[c] & EHN_CLASS_FLOOR_MASK) << EHN_CLASS_FLOOR_SHIFT(c);
  return v;
}

const char* op_text(int op) {
  if (op == OP_EXCL_LOAD) return "exclusive";
  if (op == OP_ATOMIC) return "atomic";
  return req_op_name(op);
}

std::string floors_text(const Floors& f) {
  char buf[64];
  std::snprintf(buf, sizeof buf, "%d %d %d %d (sum %d)", f[0], f[1], f[2], f[3], floor_sum(f));
  return buf;
}

// Split total into parts over distinct random classes
Floors split_floors(Rng& rng, int total, int parts) {
  std::vector<int> cuts = {0, total};
  for (int k = 0; k < parts - 1; k++) cuts.push_back(rng.range(0, total));
  std::sort(cuts.begin(), cuts.end());
  std::array<int, 4> order = {0, 1, 2, 3};
  for (int k = 3; k > 0; k--) std::swap(order[k], order[rng.below(k + 1)]);
  Floors f = {0, 0, 0, 0};
  for (int k = 0; k < parts; k++) f[order[k]] = cuts[k + 1] - cuts[k];
  return f;
}

Floors pick_floors(Rng& rng, int kind) {
  Floors f = {0, 0, 0, 0};
  switch (kind) {
    case FLOORS_BELOW:
      f = split_floors(rng, rng.range(4, 63), rng.range(1, 4));
      break;
    case FLOORS_EXACT:
      f = split_floors(rng, 64, rng.range(2, 4));
      break;
    case FLOORS_ABOVE: {
      int parts = rng.range(1, 4);
      do {
        f = {0, 0, 0, 0};
        for (int k = 0; k < parts; k++) f[rng.below(4)] = rng.range(1, 127);
      } while (floor_sum(f) <= TRK_ENTRIES);
      break;
    }
    case FLOORS_ONE_CLASS:
      f[rng.below(4)] = TRK_ENTRIES;
      break;
  }
  return f;
}

int pick_floor_kind(Rng& rng) {
  static const int weights[FLOOR_KINDS] = {2, 3, 3, 3, 2};
  int r = (int)rng.below(13);
  for (int k = 0; k < FLOOR_KINDS; k++) {
    if (r < weights[k]) return k;
    r -= weights[k];
  }
  return FLOORS_ZERO;
}

// One retried request as the probe sees it at its RetryAck
struct Owed {
  uint64_t retry_cycle;
  uint64_t mark;   // class PCrdGrants seen before the RetryAck
  uint64_t ahead;  // credits owed ahead of it
  int txn;
  std::array<int, 4> owed_by_class;
  Floors floors;
};

struct Miss {
  Owed owed;
  uint64_t grant_cycle;
  uint64_t waited;
  int requester;
  int cls;
};

// Drain events during traffic: a short pulse of DRAIN_REQ, or the full handshake with an optional floor write
struct DrainEvent {
  uint64_t gap;
  bool full;
  bool change;
  Floors floors;
  int floor_kind;
  uint64_t hold;
};

struct GrantProbeTest : StepTest {
  // The queue of owed credits: places any class may take, and all places with the four kept for a class with
  // none queued. A credit owed beyond them may wait outside the queue, out of RetryAck order.
  static constexpr uint64_t SHARED_PLACES = 92;
  static constexpr uint64_t QUEUE_PLACES = 96;
  // Completions of other requests that one request may see before it counts as starved
  static constexpr uint64_t STARVE_COMPLETIONS = 4000;
  static constexpr int OWN_LINES = 12;
  static constexpr int SHARED_LINES = 32;
  static constexpr int MISSES_SHOWN = 6;

  uint64_t cycles = 24000;
  bool set_cycles(uint64_t n) override {
    cycles = n;
    return true;
  }

  // Settings of the seed
  Floors floors = {0, 0, 0, 0};
  int floor_kind = FLOORS_ZERO;
  int class_kind = CLASSES_UNIFORM;
  std::vector<int> outstanding;
  bool slc_off = true;
  bool dvm = false;
  std::vector<int> dvm_senders;
  std::vector<DrainEvent> events;
  std::vector<std::string> settings;

  // Probe state, per requester (RN-F first, then RN-I) and class
  std::vector<Requester*> all;
  std::vector<std::array<std::deque<Owed>, 4>> waiting;
  std::vector<std::array<int, 4>> early;
  struct Issued {
    uint64_t cycle;
    uint64_t completions;
  };
  std::map<std::pair<int, int>, Issued> issued_at;
  uint64_t completions = 0, most_passed = 0;
  Floors in_force = {0, 0, 0, 0};
  uint64_t measured = 0, checked = 0, unchecked = 0, misses = 0, misses_kept_places = 0;
  uint64_t longest = 0, longest_unchecked = 0;
  Owed longest_owed{};
  int longest_requester = -1, longest_class = -1;
  uint64_t misses_by_class[4] = {0, 0, 0, 0}, longest_by_class[4] = {0, 0, 0, 0};
  uint64_t most_owed = 0, oldest_done = 0, drains = 0, pulses = 0, floor_writes = 0;
  std::vector<Miss> shown;

  std::string requester_name(int k) const {
    const Requester* r = all[k];
    return std::string(r->caching ? "RN-F " : "RN-I ") + std::to_string(r->index);
  }

  void configure(Config& cfg) override {
    Rng pick(cfg.seed ^ 0x9e3779b97f4a7c15ull);

    // Requesters, their classes and outstanding requests
    int total = pick.one_in(2) ? NUM_RNF + NUM_RNI : pick.range(16, NUM_RNF + NUM_RNI - 1);
    cfg.num_rnf = pick.range(std::max(1, total - NUM_RNI), std::min(NUM_RNF, total));
    cfg.num_rni = total - cfg.num_rnf;
    floor_kind = pick_floor_kind(pick);
    floors = pick_floors(pick, floor_kind);
    in_force = floors;
    for (int c = 0; c < 4; c++) cfg.floors[c] = floors[c];
    class_kind = (int)pick.below(CLASS_KINDS);
    // Favour a class with a floor as the main class
    int main_class = (int)pick.below(4);
    for (int n = 0; n < 8 && !floors[main_class] && !pick.one_in(3); n++) main_class = (int)pick.below(4);
    int other_class = (main_class + pick.range(1, 3)) % 4;
    int largest = (int)(std::max_element(floors.begin(), floors.end()) - floors.begin());
    cfg.class_of_rn.assign(total, 0);
    for (int i = 0; i < total; i++) {
      int c = (int)pick.below(4);
      if (class_kind == CLASSES_SKEWED && !pick.one_in(4)) c = main_class;
      if (class_kind == CLASSES_TWO) c = pick.one_in(2) ? main_class : other_class;
      if (class_kind == CLASSES_ONE) c = main_class;
      if (class_kind == CLASSES_AWAY && floor_sum(floors) && c == largest) c = (c + pick.range(1, 3)) % 4;
      cfg.class_of_rn[i] = c;
    }
    outstanding.resize(total);
    for (int i = 0; i < total; i++) outstanding[i] = pick.range(1, 4);
    cfg.max_outstanding = 4;

    // Traffic mix
    mixed_weights(cfg);
    for (auto* w : {&cfg.rnf_weights, &cfg.rni_weights})
      for (auto& kv : *w) kv.second *= pick.range(0, 2);
    for (int op : {REQ_READ_ONCE, REQ_READ_SHARED, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL})
      cfg.rnf_weights[op] = pick.range(4, 16);
    for (int op : {REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL}) cfg.rni_weights[op] = pick.range(4, 12);
    if (pick.one_in(2)) {
      cfg.rnf_weights[OP_EXCL_LOAD] = pick.range(1, 3);
      cfg.rnf_weights[OP_ATOMIC] = pick.range(1, 2);
      cfg.rni_weights[OP_ATOMIC] = pick.range(1, 2);
    }
    cfg.issue_prob = pick.one_in(3) ? 0.25 : pick.one_in(2) ? 0.6 : 1.0;
    cfg.hold_while_retried = pick.one_in(2);
    cfg.cache_lines = 16;
    cfg.mem_lat_min = pick.range(50, 400);
    cfg.mem_lat_max = pick.range(cfg.mem_lat_min, 400);
    slc_off = !pick.one_in(4);

    // Lines of each requester's own, and a few that every requester shares
    for (int i = 0; i < total * OWN_LINES + SHARED_LINES; i++) cfg.footprint.push_back(region_line(cfg, 2000 + 7 * i));

    // DVM beside the traffic, from a few caching requesters and RN-D requesters
    dvm = pick.one_in(3);
    if (dvm) {
      cfg.dvm_en = true;
      for (int k = 0; k < cfg.num_rnf; k++)
        if (!pick.one_in(3)) cfg.dvm_rnf_mask |= 1u << k;
      for (int j = 0; j < cfg.num_rni; j++)
        if (pick.one_in(3)) cfg.dvm_rnd_mask |= 1u << j;
      for (int k = 0; k < cfg.num_rnf; k++)
        if (pick.one_in(6)) dvm_senders.push_back(k);
      for (int j = 0; j < cfg.num_rni; j++)
        if (cfg.dvm_rnd_mask >> j & 1 && pick.one_in(2)) dvm_senders.push_back(cfg.num_rnf + j);
    }

    // Drain events, spread over the traffic
    int count = (int)pick.below(5);
    for (int n = 0; n < count; n++) {
      DrainEvent ev{};
      ev.gap = cycles / (count + 1) + pick.below(2000);
      ev.full = !pick.one_in(3);
      ev.change = ev.full && !pick.one_in(4);
      ev.floor_kind = pick_floor_kind(pick);
      ev.floors = ev.change ? pick_floors(pick, ev.floor_kind) : floors;
      ev.hold = ev.full ? pick.below(1500) : pick.range(20, 400);
      events.push_back(ev);
    }

    cfg.check_grant_bound = true;
    cfg.grant_check_owed_max = SHARED_PLACES - 1;
    describe(cfg);
  }

  void describe(const Config& cfg) {
    char buf[256];
    std::snprintf(buf, sizeof buf, "floors %s, %s; %d RN-F and %d RN-I, classes %s", floors_text(floors).c_str(),
                  FLOOR_KIND_NAMES[floor_kind], cfg.num_rnf, cfg.num_rni, CLASS_KIND_NAMES[class_kind]);
    settings.push_back(buf);
    std::string cls, out;
    int per_class[4] = {0, 0, 0, 0};
    for (size_t i = 0; i < cfg.class_of_rn.size(); i++) {
      cls += (char)('0' + cfg.class_of_rn[i]);
      out += (char)('0' + outstanding[i]);
      per_class[cfg.class_of_rn[i]]++;
    }
    std::snprintf(buf, sizeof buf, "requesters per class %d %d %d %d", per_class[0], per_class[1], per_class[2],
                  per_class[3]);
    settings.push_back(buf);
    settings.push_back("class of each requester " + cls);
    settings.push_back("outstanding of each requester " + out);
    std::snprintf(buf, sizeof buf, "memory latency %d to %d, issue chance %.2f, %s while retried, SLC allocation %s",
                  cfg.mem_lat_min, cfg.mem_lat_max, cfg.issue_prob, cfg.hold_while_retried ? "hold" : "go on",
                  slc_off ? "none" : "all");
    settings.push_back(buf);
    std::string mix = "RN-F mix";
    for (auto& kv : cfg.rnf_weights)
      if (kv.second) mix += std::string(" ") + op_text(kv.first) + "=" + std::to_string(kv.second);
    settings.push_back(mix);
    mix = "RN-I mix";
    for (auto& kv : cfg.rni_weights)
      if (kv.second) mix += std::string(" ") + op_text(kv.first) + "=" + std::to_string(kv.second);
    settings.push_back(mix);
    if (dvm) {
      std::snprintf(buf, sizeof buf, "DVM on: RN-F mask %08x, RN-D mask %04x, %zu senders", cfg.dvm_rnf_mask,
                    cfg.dvm_rnd_mask, dvm_senders.size());
      settings.push_back(buf);
    } else {
      settings.push_back("DVM off");
    }
    for (size_t n = 0; n < events.size(); n++) {
      const DrainEvent& ev = events[n];
      if (!ev.full) {
        std::snprintf(buf, sizeof buf, "event %zu after %llu cycles: DRAIN_REQ pulse of %llu cycles", n,
                      (unsigned long long)ev.gap, (unsigned long long)ev.hold);
      } else if (ev.change) {
        std::snprintf(buf, sizeof buf, "event %zu after %llu cycles: drain, floors %s (%s), held %llu cycles", n,
                      (unsigned long long)ev.gap, floors_text(ev.floors).c_str(), FLOOR_KIND_NAMES[ev.floor_kind],
                      (unsigned long long)ev.hold);
      } else {
        std::snprintf(buf, sizeof buf, "event %zu after %llu cycles: drain held %llu cycles", n,
                      (unsigned long long)ev.gap, (unsigned long long)ev.hold);
      }
      settings.push_back(buf);
    }
  }

  // Follow every RetryAck and class PCrdGrant as the requester models pair them
  void observe(Env& env, int k, const RspFlit& f) {
    Requester& r = *all[k];
    if (f.pcrd_type >= 4) return;
    int c = (int)f.pcrd_type;
    if (f.opcode == RSP_RETRY_ACK && !r.dvm_txn((int)f.txn_id) && r.txn((int)f.txn_id)) {
      if (early[k][c] > 0) {
        early[k][c]--;
        return;
      }
      Owed o{};
      o.retry_cycle = env.now;
      o.mark = env.grants_total;
      o.ahead = env.retry_acks > env.grants_total ? env.retry_acks - env.grants_total : 0;
      o.txn = (int)f.txn_id;
      o.floors = in_force;
      uint64_t owed = 0;
      for (auto& w : waiting)
        for (int d = 0; d < 4; d++) {
          o.owed_by_class[d] += (int)w[d].size();
          owed += w[d].size();
        }
      most_owed = std::max(most_owed, owed + 1);
      waiting[k][c].push_back(o);
      return;
    }
    if (f.opcode != RSP_PCRD_GRANT) return;
    if (waiting[k][c].empty()) {
      early[k][c]++;
      return;
    }
    Owed o = waiting[k][c].front();
    waiting[k][c].pop_front();
    if (!env.cfg.grant_check_from || o.retry_cycle < env.cfg.grant_check_from) return;
    uint64_t waited = env.grants_total + 1 - o.mark;
    measured++;
    bool queued = o.ahead < SHARED_PLACES || (o.ahead < QUEUE_PLACES && o.owed_by_class[c] == 0);
    if (!queued) {
      unchecked++;
      longest_unchecked = std::max(longest_unchecked, waited);
      return;
    }
    checked++;
    longest_by_class[c] = std::max(longest_by_class[c], waited);
    if (waited > longest) {
      longest = waited;
      longest_owed = o;
      longest_requester = k;
      longest_class = c;
    }
    uint64_t bound = std::max((uint64_t)env.cfg.grant_bound, o.ahead + 1);
    if (waited <= bound) return;
    if (o.ahead < SHARED_PLACES) {
      misses++;
    } else {
      misses_kept_places++;
    }
    misses_by_class[c]++;
    if ((int)shown.size() < MISSES_SHOWN) shown.push_back({o, env.now, waited, k, c});
  }

  std::string owed_text(const Owed& o) {
    char buf[200];
    std::snprintf(buf, sizeof buf, "RetryAck at cycle %llu, %llu credits owed ahead (by class %d %d %d %d), floors %s",
                  (unsigned long long)o.retry_cycle, (unsigned long long)o.ahead, o.owed_by_class[0],
                  o.owed_by_class[1], o.owed_by_class[2], o.owed_by_class[3], floors_text(o.floors).c_str());
    return buf;
  }

  void start(Env& env) override {
    for (auto& r : env.rnf) all.push_back(r.get());
    for (auto& r : env.rni) all.push_back(r.get());
    waiting.resize(all.size());
    early.assign(all.size(), {0, 0, 0, 0});
    for (int k = 0; k < (int)all.size(); k++) {
      Requester* r = all[k];
      r->max_outstanding = outstanding[k];
      r->footprint.assign(env.cfg.footprint.begin() + OWN_LINES * k, env.cfg.footprint.begin() + OWN_LINES * (k + 1));
      r->footprint.insert(r->footprint.end(), env.cfg.footprint.end() - SHARED_LINES, env.cfg.footprint.end());
      r->rsp_take = [this, &env, k](const RspFlit& f) {
        observe(env, k, f);
        return false;
      };
      r->req_delay = [this, k](const Txn& t) {
        issued_at.emplace(std::make_pair(k, t.id), Issued{t.first_issue, completions});
        return 0;
      };
      r->on_done = [this, &env, k](const Txn& t) {
        auto it = issued_at.find({k, t.id});
        if (it != issued_at.end()) {
          most_passed = std::max(most_passed, completions - it->second.completions);
          issued_at.erase(it);
        }
        completions++;
        oldest_done = std::max(oldest_done, env.now - t.first_issue);
      };
    }
    for (int k : dvm_senders) {
      Requester* r = all[k];
      r->dvm.issue_prob = 0.004;
      r->dvm.max_outstanding = 1 + k % 2;
      r->dvm.answer_max = 20;
    }
    for (auto& r : all) r->dvm.hold_sync = false;
    StepTest::start(env);
  }

  void write_floors(Env& e, const Floors& f) {
    e.apb.push_write(EHN_CLASS_FLOOR, encode_floors(f));
    e.apb.push_check(EHN_CLASS_FLOOR, ~0u, encode_floors(f));
    for (int c = 0; c < 4; c++) e.cfg.floors[c] = f[c];
    in_force = f;
  }

  void event(const DrainEvent& ev, size_t n) {
    wait_cycles(ev.gap);
    if (!ev.full) {
      act("event " + std::to_string(n) + ": DRAIN_REQ pulse", [this](Env& e) {
        e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
        pulses++;
      });
      wait_apb();
      wait_cycles(ev.hold);
      act("", [](Env& e) { e.apb.push_write(EHN_CTRL, 0); });
      wait_apb();
      return;
    }
    drain_within("event " + std::to_string(n) + ": drain under traffic", 15000);
    act("", [this, ev](Env& e) {
      drains++;
      if (!ev.change) return;
      note("floors %s written while drained", floors_text(ev.floors).c_str());
      write_floors(e, ev.floors);
      floor_writes++;
    });
    wait_apb();
    wait_cycles(ev.hold);
    act("", [](Env& e) { e.apb.push_write(EHN_CTRL, 0); });
    wait_apb();
  }

  void build(Env&) override {
    prologue(0);
    if (slc_off) slc_alloc_off("");
    act("traffic starts", [this](Env& e) {
      for (auto& s : settings) note("%s", s.c_str());
      traffic(e, true);
      e.cfg.grant_check_from = e.now + 2000;
    });
    uint64_t used = 0;
    for (size_t n = 0; n < events.size(); n++) {
      event(events[n], n);
      used += events[n].gap;
    }
    wait_cycles(cycles > used ? cycles - used : 0);
    act("traffic stops", [this](Env& e) { traffic(e, false); });
    wait_quiet();

    // Clear the floors before the flush, so that a class of floor 0 is not held to one entry
    act("floors cleared for the flush", [this](Env& e) {
      program_drain(e, true);
      write_floors(e, {0, 0, 0, 0});
      program_drain(e, false);
    });
    wait_apb();
    epilogue();
  }

  // Fail on a request that other requests keep passing, and name it
  void check_starved(Env& env) {
    for (auto& kv : issued_at) {
      if (completions - kv.second.completions <= STARVE_COMPLETIONS) continue;
      int k = kv.first.first, id = kv.first.second;
      const Txn* t = all[k]->txn(id);
      std::string state = "not waiting for a credit";
      if (t && t->waiting_credit) {
        state = "waiting for its credit";
        for (const Owed& o : waiting[k][t->qos >> 2])
          if (o.txn == id)
            state += ", " + std::to_string(env.grants_total - o.mark) + " grants after its " + owed_text(o);
      }
      fail("%s txn %02x (%s, class %d) not complete after %llu other requests completed, %llu cycles after its first "
           "issue: %d retries, %s", requester_name(k).c_str(), id, t ? req_op_name(t->op) : "unknown",
           t ? t->qos >> 2 : -1, (unsigned long long)(completions - kv.second.completions),
           (unsigned long long)(env.now - kv.second.cycle), t ? t->retries : 0, state.c_str());
      return;
    }
  }

  bool step(Env& env) override {
    if (env.now % 256 == 0) check_starved(env);
    return StepTest::step(env);
  }

  void report(Env& env) override {
    note("RetryAck %llu, class PCrdGrant %llu, at most %llu credits owed at once, %llu drains, %llu DRAIN_REQ pulses, "
         "%llu floor changes", (unsigned long long)env.retry_acks, (unsigned long long)env.grants_total,
         (unsigned long long)most_owed, (unsigned long long)drains, (unsigned long long)pulses,
         (unsigned long long)floor_writes);
    note("retried requests measured %llu: %llu held to the bound, %llu that may have waited outside the queue "
         "(longest wait of those %llu grants)", (unsigned long long)measured, (unsigned long long)checked,
         (unsigned long long)unchecked, (unsigned long long)longest_unchecked);
    note("longest wait per class %llu %llu %llu %llu grants, misses per class %llu %llu %llu %llu",
         (unsigned long long)longest_by_class[0], (unsigned long long)longest_by_class[1],
         (unsigned long long)longest_by_class[2], (unsigned long long)longest_by_class[3],
         (unsigned long long)misses_by_class[0], (unsigned long long)misses_by_class[1],
         (unsigned long long)misses_by_class[2], (unsigned long long)misses_by_class[3]);
    if (longest_requester >= 0)
      note("longest wait %llu grants: %s class %d txn %02x, %s", (unsigned long long)longest,
           requester_name(longest_requester).c_str(), longest_class, longest_owed.txn,
           owed_text(longest_owed).c_str());
    note("longest request %llu cycles from first issue to completion, at most %llu others completed meanwhile",
         (unsigned long long)oldest_done, (unsigned long long)most_passed);
    for (const Miss& m : shown)
      note("miss: %s class %d txn %02x waited %llu grants, credit at cycle %llu; %s",
           requester_name(m.requester).c_str(), m.cls, m.owed.txn, (unsigned long long)m.waited,
           (unsigned long long)m.grant_cycle, owed_text(m.owed).c_str());
    if (misses != env.grant_bound_misses)
      fail("the probe counted %llu bound misses and the requester models %llu", (unsigned long long)misses,
           (unsigned long long)env.grant_bound_misses);
    if (misses + misses_kept_places)
      fail("%llu of %llu retried requests waited longer than %d grants and the credits owed ahead of them (%llu "
           "with fewer than %llu owed ahead, %llu in the places kept for a class with none owed); longest %llu grants",
           (unsigned long long)(misses + misses_kept_places), (unsigned long long)checked, env.cfg.grant_bound,
           (unsigned long long)misses, (unsigned long long)SHARED_PLACES, (unsigned long long)misses_kept_places,
           (unsigned long long)longest);
    if (!env.retry_acks) note("no request was retried, so no grant was measured");
  }
};

TestRegistration reg_grant_probe("grant-probe", maker<GrantProbeTest>());

}  // namespace

}  // namespace ehn
