// Register programming

#include "ehn_tb_env.h"

#if __has_include("ehn_regs.h")
#include "ehn_regs.h"
#define EHN_HAVE_REGS 1
#endif

namespace ehn {

#ifdef EHN_HAVE_REGS
void program_drain(Env& env, bool on) {
  env.apb.push_write(EHN_CTRL, on ? EHN_CTRL_DRAIN_REQ : 0);
  if (on) env.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
}

void program_registers(Env& env) {
  Apb& apb = env.apb;
  const Config& c = env.cfg;

  apb.push_check(EHN_ID, ~0u, EHN_ID_VALUE);
  program_drain(env, true);

  apb.push_write(EHN_RNF_BASE, c.rnf_base);
  apb.push_write(EHN_RNI_BASE, c.rni_base);

  // One region over the test footprint, the others invalid
  apb.push_write(EHN_REGION_BASE_LO(0), (uint32_t)c.region_base & EHN_REGION_BASE_LO_MASK);
  apb.push_write(EHN_REGION_BASE_HI(0), (uint32_t)(c.region_base >> 32) & EHN_REGION_BASE_HI_MASK);
  apb.push_write(EHN_REGION_CTRL(0), (uint32_t)c.region_log2 << EHN_REGION_CTRL_SIZE_SHIFT |
                                          c.mem_nid << EHN_REGION_CTRL_NID_SHIFT | EHN_REGION_CTRL_VALID);

  uint32_t floors = 0;
  for (int k = 0; k < 4; k++) floors |= ((uint32_t)c.floors[k] & EHN_CLASS_FLOOR_MASK) << EHN_CLASS_FLOOR_SHIFT(k);
  apb.push_write(EHN_CLASS_FLOOR, floors);
  apb.push_write(EHN_WDOG_LIMIT, c.wdog_limit & EHN_WDOG_LIMIT_MASK);
  apb.push_write(EHN_DIRECT_CTRL, 0);
  apb.push_write(EHN_HASH_CTRL, 0);
  apb.push_write(EHN_IRQ_ENABLE, EHN_IRQ_MASK);

  // Read back what the slice kept
  apb.push_check(EHN_RNF_BASE, EHN_NODE_ID_MASK, c.rnf_base);
  apb.push_check(EHN_RNI_BASE, EHN_NODE_ID_MASK, c.rni_base);
  apb.push_check(EHN_CLASS_FLOOR, ~0u, floors);
  apb.push_check(EHN_STATUS, EHN_STATUS_INIT_DONE, EHN_STATUS_INIT_DONE);

  program_drain(env, false);
}

void check_error_records(Env& env, uint32_t expect_valid) {
  for (uint32_t s = 0; s < EHN_ERR_SOURCES; s++)
    env.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, expect_valid >> s & 1 ? EHN_ERR_STATUS_VALID : 0);
  env.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_MASK, expect_valid & EHN_IRQ_MASK);
}

void check_request_record(Env& env, uint64_t addr, uint32_t src, uint32_t txn, uint32_t opcode, uint32_t cause) {
  uint32_t s = EHN_ERR_SRC_REQ;
  env.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_SEV_MASK << EHN_ERR_STATUS_SEV_SHIFT,
                     EHN_ERR_STATUS_VALID | EHN_ERR_SEV_UNCORR << EHN_ERR_STATUS_SEV_SHIFT);
  env.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)addr);
  env.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
  env.apb.push_check(EHN_ERR_INFO(s),
                     EHN_REQ_INFO_TXN_MASK << EHN_REQ_INFO_TXN_SHIFT | EHN_REQ_INFO_SRC_MASK << EHN_REQ_INFO_SRC_SHIFT |
                         EHN_REQ_INFO_OPCODE_MASK << EHN_REQ_INFO_OPCODE_SHIFT |
                         EHN_REQ_INFO_CAUSE_MASK << EHN_REQ_INFO_CAUSE_SHIFT,
                     txn << EHN_REQ_INFO_TXN_SHIFT | src << EHN_REQ_INFO_SRC_SHIFT | opcode << EHN_REQ_INFO_OPCODE_SHIFT |
                         cause << EHN_REQ_INFO_CAUSE_SHIFT);
  env.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
}

void refused_mode_write(Env& env) { env.apb.push_write(EHN_CLASS_FLOOR, 0x01010101u, true); }

uint32_t err_source_req() { return EHN_ERR_SRC_REQ; }
#else
void program_drain(Env&, bool) { fail("the register header is missing"); }
void program_registers(Env&) { fail("the register header is missing, so the registers cannot be programmed"); }
void check_error_records(Env&, uint32_t) { fail("the register header is missing"); }
void check_request_record(Env&, uint64_t, uint32_t, uint32_t, uint32_t, uint32_t) {
  fail("the register header is missing");
}
void refused_mode_write(Env&) { fail("the register header is missing"); }
uint32_t err_source_req() { return 1; }
#endif

}  // namespace ehn
