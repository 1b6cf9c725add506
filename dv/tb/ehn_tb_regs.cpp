// Register programming

#include "ehn_tb_env.h"

#if __has_include("ehn_regs.h")
#include "ehn_tb_dvm_regs.h"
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

  // DVM roles, only where the test asks for them
  if (c.dvm_en || c.dvm_rnf_mask || c.dvm_rnd_mask) {
    apb.push_write(EHN_DVM_RNF_MASK, c.dvm_rnf_mask);
    apb.push_write(EHN_DVM_RND_MASK, c.dvm_rnd_mask & EHN_DVM_RND_MASK_MASK);
    apb.push_write(EHN_DVM_CTRL, c.dvm_en ? EHN_DVM_CTRL_EN : 0);
    apb.push_check(EHN_DVM_RNF_MASK, ~0u, c.dvm_rnf_mask);
    apb.push_check(EHN_DVM_RND_MASK, ~0u, c.dvm_rnd_mask & EHN_DVM_RND_MASK_MASK);
    apb.push_check(EHN_DVM_CTRL, ~0u, c.dvm_en ? EHN_DVM_CTRL_EN : 0);
  }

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

// The configuration changes at once, so call this only while no DVMOp is in flight
void program_dvm(Env& env, bool en, uint32_t rnf_mask, uint32_t rnd_mask) {
  env.cfg.dvm_en = en;
  env.cfg.dvm_rnf_mask = rnf_mask;
  env.cfg.dvm_rnd_mask = rnd_mask & EHN_DVM_RND_MASK_MASK;
  program_drain(env, true);
  env.apb.push_write(EHN_DVM_RNF_MASK, rnf_mask);
  env.apb.push_write(EHN_DVM_RND_MASK, rnd_mask);
  env.apb.push_write(EHN_DVM_CTRL, en ? EHN_DVM_CTRL_EN : 0);
  env.apb.push_check(EHN_DVM_RNF_MASK, ~0u, rnf_mask);
  env.apb.push_check(EHN_DVM_RND_MASK, ~0u, rnd_mask & EHN_DVM_RND_MASK_MASK);
  env.apb.push_check(EHN_DVM_CTRL, ~0u, en ? EHN_DVM_CTRL_EN : 0);
  program_drain(env, false);
}

// Outside the drained state every DVM register keeps its value
void refused_dvm_write(Env& env) {
  const Config& c = env.cfg;
  env.apb.push_write(EHN_DVM_CTRL, c.dvm_en ? 0 : EHN_DVM_CTRL_EN, true);
  env.apb.push_write(EHN_DVM_RNF_MASK, ~c.dvm_rnf_mask, true);
  env.apb.push_write(EHN_DVM_RND_MASK, ~c.dvm_rnd_mask & EHN_DVM_RND_MASK_MASK, true);
  env.apb.push_check(EHN_DVM_CTRL, ~0u, c.dvm_en ? EHN_DVM_CTRL_EN : 0);
  env.apb.push_check(EHN_DVM_RNF_MASK, ~0u, c.dvm_rnf_mask);
  env.apb.push_check(EHN_DVM_RND_MASK, ~0u, c.dvm_rnd_mask);
}

// The DVM record is uncorrected. Check it, then clear it.
void check_dvm_record(Env& env, uint32_t cause, bool check_addr, uint64_t addr, uint32_t info_mask, uint32_t info) {
  uint32_t s = EHN_ERR_SRC_DVM;
  uint32_t cause_field = EHN_DVM_INFO_CAUSE_MASK << EHN_DVM_INFO_CAUSE_SHIFT;
  env.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_SEV_MASK << EHN_ERR_STATUS_SEV_SHIFT,
                     EHN_ERR_STATUS_VALID | EHN_ERR_SEV_UNCORR << EHN_ERR_STATUS_SEV_SHIFT);
  if (check_addr) {
    env.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)addr);
    env.apb.push_check(EHN_ERR_ADDR_HI(s), EHN_ERR_ADDR_HI_MASK, (uint32_t)(addr >> 32));
  }
  env.apb.push_check(EHN_ERR_INFO(s), cause_field | info_mask, cause << EHN_DVM_INFO_CAUSE_SHIFT | (info & info_mask));
  env.apb.push_check(EHN_IRQ_STATUS, EHN_IRQ_SRC(s), EHN_IRQ_SRC(s));
  env.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
  env.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 0);
}

void check_dvm_idle(Env& env, bool idle) {
  uint32_t bit = EHN_IDLE_DVM << EHN_STATUS_IDLE_SHIFT;
  env.apb.push_check(EHN_STATUS, bit, idle ? bit : 0);
}

uint32_t err_source_dvm() { return EHN_ERR_SRC_DVM; }
#else
void program_drain(Env&, bool) { fail("the register header is missing"); }
void program_registers(Env&) { fail("the register header is missing, so the registers cannot be programmed"); }
void check_error_records(Env&, uint32_t) { fail("the register header is missing"); }
void check_request_record(Env&, uint64_t, uint32_t, uint32_t, uint32_t, uint32_t) {
  fail("the register header is missing");
}
void refused_mode_write(Env&) { fail("the register header is missing"); }
uint32_t err_source_req() { return 1; }
void program_dvm(Env&, bool, uint32_t, uint32_t) { fail("the register header is missing"); }
void refused_dvm_write(Env&) { fail("the register header is missing"); }
void check_dvm_record(Env&, uint32_t, bool, uint64_t, uint32_t, uint32_t) { fail("the register header is missing"); }
void check_dvm_idle(Env&, bool) { fail("the register header is missing"); }
uint32_t err_source_dvm() { return 11; }
#endif

}  // namespace ehn
