// Class floors at the limits of the register

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// For each floor setting: the write through the drain handshake, which the slice may refuse, then 40 ReadOnce
// from 40 requesters, 10 per class, held at memory to check the acceptance rule, then released and served, and
// then one more read per class 2 and 3 requester while classes 0 and 1 keep the tracker busy
struct ClassFloorExtremesTest : StepTest {
  static constexpr int PER_CLASS = 10;
  static constexpr int USED = 4 * PER_CLASS;
  const uint64_t serve_bound = 15000;
  const uint64_t busy_bound = 30000;

  std::vector<std::array<int, 4>> settings;
  uint32_t held_value = 0;  // CLASS_FLOOR as read back
  uint32_t read_back = 0;
  int write_err = 0;
  bool gate_open = true;
  std::vector<uint64_t> retried_before;
  std::vector<uint64_t> done_before;
  uint64_t grants_before = 0;
  uint64_t busy_start = 0;

  void configure(Config& cfg) override {
    cfg.rnf_weights = {{REQ_READ_ONCE, 1}};
    cfg.rni_weights = {{REQ_READ_ONCE, 1}};
    cfg.num_rnf = 32;
    cfg.num_rni = 16;
    cfg.max_outstanding = 3;
    cfg.issue_prob = 0.5;
    cfg.hold_while_retried = true;
    cfg.mem_lat_min = 200;
    cfg.mem_lat_max = 200;
    cfg.class_of_rn.assign(48, 0);
    for (int i = 0; i < USED; i++) cfg.class_of_rn[i] = i / PER_CLASS;
    settings = {{32, 32, 0, 0}, {21, 21, 21, 0}, {64, 0, 0, 0},     {16, 16, 16, 16},
                {63, 1, 0, 0},  {0, 0, 0, 63},   {127, 127, 127, 127}, {0, 0, 0, 0}};
  }

  // Requester i of the 40, RN-F 0 to 31 and then RN-I 0 to 7
  static Requester& req(Env& e, int i) { return i < NUM_RNF ? *e.rnf[i] : *e.rni[i - NUM_RNF]; }

  static uint32_t encode(const std::array<int, 4>& f) {
    uint32_t v = 0;
    for (int c = 0; c < 4; c++) v |= ((uint32_t)f[c] & EHN_CLASS_FLOOR_MASK) << EHN_CLASS_FLOOR_SHIFT(c);
    return v;
  }

  static int floor_of(uint32_t v, int c) { return (int)(v >> EHN_CLASS_FLOOR_SHIFT(c) & EHN_CLASS_FLOOR_MASK); }

  void start(Env& env) override {
    env.mem->read_gate = [this](uint64_t, uint32_t) { return gate_open; };
    for (int i = 0; i < USED; i++) {
      Requester& r = req(env, i);
      for (int k = 0; k < 48; k++) r.footprint.push_back(region_line(env.cfg, 40000 + 64 * i + k));
    }
    StepTest::start(env);
  }

  // Class order in which the held requests are sent
  static constexpr int ORDER[4] = {2, 3, 0, 1};

  uint64_t fresh_line(const Config& cfg, int s, int i) { return region_line(cfg, 10000 + 128 * s + i); }

  void write_floors(int s) {
    act("", [this, s](Env& e) {
      const auto& f = settings[s];
      note("setting %d: CLASS_FLOOR write %d, %d, %d, %d", s, f[0], f[1], f[2], f[3]);
      program_drain(e, true);
      e.apb.push_write_any(EHN_CLASS_FLOOR, encode(f), &write_err);
      e.apb.push_read(EHN_CLASS_FLOOR, &read_back);
      program_drain(e, false);
    });
    wait_apb();
    act("", [this, s](Env&) {
      uint32_t want = encode(settings[s]);
      if (write_err) {
        note("the write was refused with PSLVERR; CLASS_FLOOR reads %08x", read_back);
        if (read_back != held_value)
          fail("a refused CLASS_FLOOR write changed the register from %08x to %08x", held_value, read_back);
      } else {
        note("the write was taken; CLASS_FLOOR reads %08x", read_back);
        if (read_back != want) fail("CLASS_FLOOR reads %08x after a write of %08x", read_back, want);
      }
      held_value = read_back;
    });
  }

  // Replay the acceptance rule over the requests in their order of arrival. Where the floors add up to 63 or
  // less, every outcome follows from the rule. Otherwise the rule as written starves a class, so only the floor
  // guarantee is checked: a request of a class below its floor is accepted while an entry is free.
  void check_acceptance(Env& e) {
    int floors[4];
    int sum = 0;
    for (int c = 0; c < 4; c++) {
      floors[c] = floor_of(held_value, c);
      sum += floors[c];
    }
    bool strict = sum <= TRK_ENTRIES - 1;
    int occ[4] = {0, 0, 0, 0};
    int retried[4] = {0, 0, 0, 0}, expect[4] = {0, 0, 0, 0};
    for (int c : ORDER) {
      for (int k = 0; k < PER_CLASS; k++) {
        int i = c * PER_CLASS + k;
        bool was_retried = req(e, i).retried > retried_before[i];
        int used = occ[0] + occ[1] + occ[2] + occ[3];
        int free = TRK_ENTRIES - used, need = 0;
        for (int d = 0; d < 4; d++) need += std::max(0, floors[d] - occ[d]);
        bool below = occ[c] < floors[c];
        bool rule = free > 0 && (below || free > need);
        if (!rule) expect[c]++;
        if (was_retried) retried[c]++;
        if (strict && was_retried == rule)
          fail("class %d request %d (requester %d): %s, but the rule gives free %d, need %d, occ %d, floor %d",
               c, k, i, was_retried ? "retried" : "accepted", free, need, occ[c], floors[c]);
        if (!strict && was_retried && free > 0 && below)
          fail("class %d request %d was retried with %d entries free and the class at %d below its floor %d", c, k,
               free, occ[c], floors[c]);
        if (!was_retried && free == 0) fail("class %d request %d was accepted with no entry free", c, k);
        if (!was_retried) occ[c]++;
        if (g_log.failed) return;
      }
    }
    note("held reads retried per class: %d %d %d %d, by the acceptance rule %d %d %d %d%s", retried[0], retried[1],
         retried[2], retried[3], expect[0], expect[1], expect[2], expect[3],
         strict ? "" : " (floors add up to more than 63, so only the floor guarantee is checked)");
    if (strict && e.grants_total != grants_before)
      fail("%llu PCrdGrants while no entry was freed", (unsigned long long)(e.grants_total - grants_before));
  }

  std::string waiting_text(Env& e, int from, int to) {
    int per[4] = {0, 0, 0, 0};
    for (int i = from; i < to; i++) per[i / PER_CLASS] += req(e, i).outstanding();
    char buf[96];
    std::snprintf(buf, sizeof buf, "still waiting per class: %d %d %d %d", per[0], per[1], per[2], per[3]);
    return buf;
  }

  void held_phase(int s) {
    act("", [this, s](Env& e) {
      gate_open = false;
      grants_before = e.grants_total;
      retried_before.assign(USED, 0);
      for (int i = 0; i < USED; i++) retried_before[i] = req(e, i).retried;
      for (int c : ORDER)
        for (int k = 0; k < PER_CLASS; k++) {
          int i = c * PER_CLASS + k;
          Requester& r = req(e, i);
          if (r.issue(REQ_READ_ONCE, fresh_line(e.cfg, s, i), false, c) < 0)
            fail("ReadOnce of requester %d not issued", i);
        }
    });
    wait_cycles(600);
    act("", [this](Env& e) {
      check_acceptance(e);
      gate_open = true;
      busy_start = e.now;
    });
    then("", [this](Env& e) {
      bool all = true;
      for (int i = 0; i < USED; i++) all = all && req(e, i).outstanding() == 0;
      if (all) {
        note("all 40 reads served %llu cycles after memory was released", (unsigned long long)(e.now - busy_start));
        return true;
      }
      if (e.now - busy_start > serve_bound) {
        fail("floors %08x: reads not served %llu cycles after memory was released, %s", held_value,
             (unsigned long long)serve_bound, waiting_text(e, 0, USED).c_str());
        return true;
      }
      return false;
    });
  }

  void busy_phase(int s) {
    act("classes 0 and 1 busy", [this](Env& e) {
      for (int i = 0; i < 2 * PER_CLASS; i++) req(e, i).random_traffic = true;
    });
    wait_cycles(1500);
    act("", [this, s](Env& e) {
      done_before.assign(USED, 0);
      int busy = 0;
      for (int i = 0; i < USED; i++) done_before[i] = req(e, i).completed;
      for (int i = 0; i < 2 * PER_CLASS; i++) busy += req(e, i).outstanding();
      note("%d class 0 and 1 reads outstanding", busy);
      if (busy < 2 * PER_CLASS) fail("classes 0 and 1 are not busy: %d reads outstanding", busy);
      for (int i = 2 * PER_CLASS; i < USED; i++) {
        Requester& r = req(e, i);
        if (r.issue(REQ_READ_ONCE, fresh_line(e.cfg, s, 64 + i), false, i / PER_CLASS) < 0)
          fail("ReadOnce of requester %d not issued", i);
      }
      busy_start = e.now;
    });
    then("", [this](Env& e) {
      bool all = true;
      for (int i = 2 * PER_CLASS; i < USED; i++) all = all && req(e, i).outstanding() == 0;
      if (all) {
        uint64_t busy_done = 0;
        for (int i = 0; i < 2 * PER_CLASS; i++) busy_done += req(e, i).completed - done_before[i];
        note("classes 2 and 3 served in %llu cycles beside %llu class 0 and 1 reads",
             (unsigned long long)(e.now - busy_start), (unsigned long long)busy_done);
        return true;
      }
      if (e.now - busy_start > busy_bound) {
        fail("floors %08x: class 2 and 3 reads not served within %llu cycles beside busy classes 0 and 1, %s",
             held_value, (unsigned long long)busy_bound, waiting_text(e, 2 * PER_CLASS, USED).c_str());
        return true;
      }
      return false;
    });
    act("", [this](Env& e) {
      for (int i = 0; i < 2 * PER_CLASS; i++) req(e, i).random_traffic = false;
    });
    wait_quiet();
  }

  void build(Env&) override {
    prologue(0);

    slc_alloc_off("");
    for (int s = 0; s < (int)settings.size(); s++) {
      write_floors(s);
      held_phase(s);
      busy_phase(s);
    }
    epilogue();
  }
};

TestRegistration reg_class_floor_extremes("class-floor-extremes", maker<ClassFloorExtremesTest>());

}  // namespace

}  // namespace ehn
