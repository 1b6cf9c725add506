// Reset in mid-traffic with every unit busy, then the first cycle on each port

#include <memory>

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

struct ResetBusyTest : StepTest {
  static constexpr int RESET_CYCLES = 12;
  static constexpr uint32_t SCRUB_INTERVAL = 4;
  static constexpr uint64_t BUSY_LIMIT = 80000;
  static constexpr uint32_t STRAY_TXN = 0x3f;

  // Evidence that each unit is busy, by the cycle it was last seen
  uint64_t last_retry = 0, last_mem_read = 0, last_mem_write = 0, snoop_answer_due = 0;
  uint64_t retry_count = 0, mem_reads_seen = 0;
  uint32_t status = 0;
  bool polling = false;
  uint32_t busy_seen = 0;  // one bit per condition, for the report

  // Reset and first-cycle bookkeeping
  uint64_t reset_at = 0, reset_end = 0;
  bool reset_done = false;
  std::vector<std::string> misses;
  size_t apb_left = 0;
  uint64_t write_done = 0, read_done_at = 0, status_done = 0;
  uint32_t irq_enable_read = 0, status_read = 0;
  int first_txn = -1;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    for (int k = 16; k < 24; k++) cfg.footprint.push_back(region_line(cfg, 5 + (uint64_t)k * cfg.sf_sets));
    cfg.num_rnf = NUM_RNF;
    cfg.num_rni = NUM_RNI;
    cfg.max_outstanding = 6;
    cfg.issue_prob = 0.5;
    cfg.snoop_delay_max = 30;
    cfg.allow_irq = true;
    cfg.progress_every = 10000;
  }

  void miss(const std::string& text) {
    note("MISS: %s", text.c_str());
    misses.push_back(text);
  }

  static const char* condition_name(int k) {
    static const char* const names[] = {"tracker full (RetryAck in the last 100 cycles)",
                                        "victim buffer entry live",
                                        "snoop gather open (a snoop answer still due)",
                                        "memory read in flight (sent in the last 40 cycles)",
                                        "memory write in flight (sent in the last 40 cycles)",
                                        "tracker, tag pipe, SF, snoop engine, data buffer, memif and SLC not idle"};
    return names[k];
  }
  static constexpr int CONDITIONS = 6;

  uint32_t busy_now(Env& e) const {
    uint32_t b = 0;
    if (retry_count && e.now - last_retry < 100) b |= 1;
    if (e.vb_live() > 0) b |= 2;
    if (snoop_answer_due > e.now) b |= 4;
    if (mem_reads_seen && e.now - last_mem_read < 40) b |= 8;
    if (last_mem_write && e.now - last_mem_write < 40) b |= 16;
    if ((status >> EHN_STATUS_IDLE_SHIFT & 0x7f) == 0) b |= 32;
    return b;
  }

  // Track the evidence every cycle
  bool step(Env& env) override {
    if (env.retry_acks != retry_count) {
      retry_count = env.retry_acks;
      last_retry = env.now;
    }
    if (env.mem->reads != mem_reads_seen) {
      mem_reads_seen = env.mem->reads;
      last_mem_read = env.now;
    }
    if (polling && env.apb.idle()) env.apb.push_read(EHN_STATUS, &status);
    return StepTest::step(env);
  }

  void build(Env& env) override {
    for (auto& r : env.rnf)
      r->snoop_answered = [this](const SnpFlit&, const SnpAnswer&, uint64_t at) {
        if (at > snoop_answer_due) snoop_answer_due = at;
      };
    env.mem->on_write = [this, &env](uint64_t, bool) { last_mem_write = env.now; };

    prologue(0);
    act("scrubber on, one step every 4 cycles", [](Env& e) {
      program_drain(e, true);
      e.apb.push_write(EHN_SCRUB_INTERVAL, SCRUB_INTERVAL);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | EHN_CTRL_SCRUB_EN);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_SCRUB_EN);
    });
    wait_apb();
    act("traffic from 48 requesters until every unit is busy", [this](Env& e) {
      traffic(e, true);
      polling = true;
    });

    // Wait for one STATUS sample that shows every unit busy while the other evidence holds too
    auto start = std::make_shared<uint64_t>(~0ull);
    then("", [this, start](Env& e) {
      if (*start == ~0ull) *start = e.now;
      uint32_t b = busy_now(e);
      busy_seen |= b;

      if (b == (1u << CONDITIONS) - 1) return true;
      if (e.now - *start > BUSY_LIMIT) {
        std::string never;
        for (int k = 0; k < CONDITIONS; k++)
          if (!(busy_seen >> k & 1)) never += std::string(never.empty() ? "" : ", ") + condition_name(k);
        fail("every unit was never busy at once within %llu cycles%s%s", (unsigned long long)BUSY_LIMIT,
             never.empty() ? "" : "; never seen: ", never.c_str());
        return true;
      }
      return false;
    });

    // Reset for RESET_CYCLES - 1 cycles, starting in the next cycle
    act("every unit busy, reset asserted", [this](Env& e) {
      polling = false;
      traffic(e, false);
      for (int k = 0; k < CONDITIONS; k++) note("  busy: %s", condition_name(k));
      note("  STATUS %08x, %d victim entries live, %llu RetryAcks so far", status, e.vb_live(),
           (unsigned long long)e.retry_acks);
      reset_at = e.now;
      reset_end = e.now + RESET_CYCLES;
      e.request_reset(RESET_CYCLES);
    });
    then("", [this](Env& e) {
      if (e.now >= reset_at + 2 && e.apb_ready()) miss("PREADY high in reset cycle " + std::to_string(e.now - reset_at));
      if (e.now + 1 < reset_end) return false;

      // Last reset cycle: queue the first-cycle accesses of each port
      e.cfg.in_flit_prob = 1.0;
      e.apb.push_write(EHN_IRQ_ENABLE, EHN_IRQ_MASK);
      e.apb.push_read(EHN_IRQ_ENABLE, &irq_enable_read);
      e.apb.push_read(EHN_STATUS, &status_read);
      e.apb.phase = 1;
      apb_left = e.apb.queue.size();
      RspFlit r;
      r.tgt_id = e.cfg.slice_nid;
      r.src_id = e.cfg.rnf_base;
      r.txn_id = STRAY_TXN;
      r.opcode = RSP_COMP_ACK;
      e.send(CH_RSP, r.pack());
      return true;
    });
    then("", [this](Env& e) {
      if (e.in_reset()) return false;
      if (e.now != reset_end) miss("reset ended in cycle " + std::to_string(e.now - reset_at) + " after its request");
      note("reset ended; APB setup, RSP flit and a request queued for the first cycle");
      if (e.apb_ready()) miss("PREADY high in the first cycle after reset");
      first_txn = e.rnf[0]->issue(REQ_READ_SHARED, e.cfg.footprint[0], true, 0);
      return true;
    });

    // Completion cycles of the APB accesses: write in its first access cycle, read after one wait state
    then("", [this](Env& e) {
      size_t left = e.apb.queue.size();
      if (left < apb_left) {
        uint64_t after = e.now - reset_end;
        if (apb_left == 3) write_done = after;
        if (apb_left == 2) read_done_at = after;
        if (apb_left == 1) status_done = after;
        apb_left = left;
      }
      if (left) return e.now - reset_end < 100 ? false : (miss("APB accesses after reset did not complete"), true);
      auto expect = [this](const char* what, uint64_t seen, uint64_t want) {
        note("%s completed in cycle %llu after reset (expected %llu)", what, (unsigned long long)seen,
             (unsigned long long)want);
        if (seen != want)
          miss(std::string(what) + " completed in cycle " + std::to_string(seen) + " after reset, expected " +
               std::to_string(want));
      };
      expect("write set up in the first cycle", write_done, 1);
      expect("read of the same register", read_done_at, 4);
      if (irq_enable_read != EHN_IRQ_MASK) miss("IRQ_ENABLE read back " + std::to_string(irq_enable_read));
      if (status_read & EHN_STATUS_INIT_DONE) miss("STATUS shows INIT_DONE a few cycles after reset");
      e.start_config();
      return true;
    });
    wait_for("register programming", [](Env& e) { return e.config_done(); }, 400000);

    // Credits: RSP and DAT from the second cycle, REQ only after the walk
    wait_for("the first REQ credit", [](Env& e) { return e.first_credit_cycle(CH_REQ) != 0; }, 20000);
    act("", [this](Env& e) {
      for (int ch : {CH_RSP, CH_DAT}) {
        uint64_t c = e.first_credit_cycle(ch);
        note("first %s credit in cycle %llu after reset", chan_name(ch), (unsigned long long)(c - reset_end));
        if (c != reset_end + 1)
          miss(std::string("first ") + chan_name(ch) + " credit in cycle " + std::to_string(c - reset_end) +
               " after reset, expected 1");
      }
      uint64_t req = e.first_credit_cycle(CH_REQ) - reset_end;
      note("first REQ credit in cycle %llu after reset, walk of %d SF sets", (unsigned long long)req, e.cfg.sf_sets);
      if (req < (uint64_t)e.cfg.sf_sets) miss("REQ credit before the initialization walk could have ended");
      if (e.req_sent_cycle(0) != e.first_req_credit_cycle() + 1)
        miss("the first request did not leave in the cycle after the first REQ credit");
      e.cfg.in_flit_prob = 0.7;
    });
    wait_for("the first request after reset", [this](Env& e) { return !e.rnf[0]->busy(e.cfg.footprint[0]); }, 5000);

    // The stray CompAck sent at the first RSP credit was taken and logged
    act("protocol record of the CompAck sent at the first RSP credit", [](Env& e) {
      uint32_t info = 3u << 28 | (uint32_t)RSP_COMP_ACK << 24 | e.cfg.rnf_base << 16 | STRAY_TXN << 8;
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_INFO(EHN_ERR_SRC_PROTO), 0xFF7FFF00u, info);
      e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), EHN_ERR_STATUS_VALID);
    });
    wait_apb();

    act("traffic after reset", [this](Env& e) { traffic(e, true); });
    wait_cycles(10000);
    act("", [this](Env&) {
      if (misses.empty()) return;
      std::string all;
      for (const std::string& m : misses) all += (all.empty() ? "" : "; ") + m;
      fail("%zu misses: %s", misses.size(), all.c_str());
    });
    epilogue();
  }
};

TestRegistration reg_reset_busy("reset-busy", maker<ResetBusyTest>());

}  // namespace

}  // namespace ehn
