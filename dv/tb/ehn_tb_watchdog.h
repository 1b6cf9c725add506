// Watchdog step tests
#pragma once

#include "ehn_tb_steps.h"

namespace ehn {

// Light traffic from three RN-Fs and the I/O requesters, a short watchdog limit and the error interrupt
struct WatchdogStepTest : StepTest {
  const uint32_t limit = 8;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    for (int i = 0; i < 60; i++) cfg.footprint.push_back(region_line(cfg, 200 + 29 * i));
    cfg.num_rnf = 5;
    cfg.num_rni = 2;
    cfg.max_outstanding = 3;
    cfg.issue_prob = 0.2;
    cfg.wdog_limit = limit;
    cfg.allow_irq = true;
    traffic_rnf = 3;
  }

  // Check the tracker watchdog record of a line and its interrupt, then clear both. The expiry must come no
  // sooner than the limit after the event that started the wait.
  void expect_watchdog_record(Env& e, uint64_t line, uint64_t since, const char* event) {
    uint64_t waited = e.now - since;
    note("interrupt %llu cycles after the %s (limit %u x 256)", (unsigned long long)waited, event, limit);
    if (waited < 256ull * (limit - 1)) fail("the watchdog expired before its limit");
    uint64_t addr = e.line_addr(line);
    e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_WDOG), EHN_ERR_STATUS_VALID, EHN_ERR_STATUS_VALID);
    e.apb.push_check(EHN_ERR_ADDR_LO(EHN_ERR_SRC_WDOG), ~0u, (uint32_t)addr);
    e.apb.push_check(EHN_ERR_ADDR_HI(EHN_ERR_SRC_WDOG), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
    e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, EHN_IRQ_SRC(EHN_ERR_SRC_WDOG));
    e.apb.push_write(EHN_ERR_STATUS(EHN_ERR_SRC_WDOG), EHN_ERR_STATUS_VALID);
    e.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, 0);
  }
};

}  // namespace ehn
