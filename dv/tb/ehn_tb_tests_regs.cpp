// Register block: status, CTRL refusals, record overflow, interrupts

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

struct RecordsTest : StepTest {
  static constexpr int REQ_ERRORS = 260;
  uint64_t unmapped = 0;
  int first_txn = -1;

  void configure(Config& cfg) override {
    cfg.num_rnf = 4;
    cfg.num_rni = 2;
    cfg.footprint = {spare_line(cfg, 1)};
    cfg.allow_irq = true;
    unmapped = (cfg.region_base + (1ull << cfg.region_log2)) >> 6;
  }

  static uint32_t status(uint32_t sev, uint32_t overflow) {
    return EHN_ERR_STATUS_VALID | sev << EHN_ERR_STATUS_SEV_SHIFT | overflow << EHN_ERR_STATUS_OVF_SHIFT;
  }

  void build(Env& env) override {
    prologue(0);

    // Idle flags and the drained state
    act("status and idle flags", [](Env& e) {
      uint32_t idle = EHN_STATUS_IDLE_MASK << EHN_STATUS_IDLE_SHIFT;
      e.apb.push_check(EHN_STATUS, idle | EHN_STATUS_DRAINED | EHN_STATUS_INIT_DONE, idle | EHN_STATUS_INIT_DONE);
      e.apb.push_write(EHN_STATUS, 0xffffffffu);
      e.apb.push_check(EHN_STATUS, idle | EHN_STATUS_DRAINED | EHN_STATUS_INIT_DONE, idle | EHN_STATUS_INIT_DONE);
      program_drain(e, true);
      e.apb.push_check(EHN_STATUS, idle | EHN_STATUS_DRAINED | EHN_STATUS_INIT_DONE,
                       idle | EHN_STATUS_DRAINED | EHN_STATUS_INIT_DONE);
    });
    wait_apb();

    // CTRL modes change only while drained, DRAIN_REQ at any time
    act("CTRL refusals", [](Env& e) {
      uint32_t modes = EHN_CTRL_BCAST_ALL | EHN_CTRL_POISON_MODE_ERR;
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ | modes);
      e.apb.push_write(EHN_CTRL, modes);
      e.apb.push_check(EHN_CTRL, ~0u, modes);
      e.apb.push_check(EHN_STATUS, EHN_STATUS_DRAINED, 0);
      e.apb.push_write(EHN_CTRL, 0, true);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_BCAST_ALL, true);
      e.apb.push_write(EHN_CTRL, modes | EHN_CTRL_SCRUB_EN, true);
      e.apb.push_check(EHN_CTRL, ~0u, modes);
      e.apb.push_write(EHN_CTRL, modes | EHN_CTRL_DRAIN_REQ);
      e.apb.push_poll(EHN_STATUS, EHN_STATUS_DRAINED, EHN_STATUS_DRAINED);
      e.apb.push_write(EHN_CTRL, EHN_CTRL_DRAIN_REQ);
      e.apb.push_check(EHN_CTRL, ~0u, EHN_CTRL_DRAIN_REQ);

      // Region sizes above the limit are kept as the limit
      e.apb.push_write(EHN_REGION_CTRL(5), 63);
      e.apb.push_check(EHN_REGION_CTRL(5), ~0u, EHN_REGION_CTRL_SIZE_MAX);
      e.apb.push_write(EHN_REGION_CTRL(5), EHN_REGION_CTRL_SIZE_MIN);
      e.apb.push_write(EHN_CTRL, 0);
      e.apb.push_check(EHN_CTRL, ~0u, 0);

      // Write-one pulse and interrupt enable width
      e.apb.push_write(EHN_DEGRADE_CLEAR, EHN_DEGRADE_CLEAR_GO);
      e.apb.push_check(EHN_DEGRADE_CLEAR, ~0u, 0);
      e.apb.push_write(EHN_IRQ_ENABLE, 0xffffffffu);
      e.apb.push_check(EHN_IRQ_ENABLE, ~0u, EHN_IRQ_MASK);
    });
    wait_apb();

    // A data-buffer line held for write data keeps the data buffer and the tracker busy
    act("idle flags while a write waits for its data", [](Env& e) {
      e.rni[1]->wdata_delay = [](const Txn&) { return 400; };
      e.rni[1]->issue(REQ_WRITE_NO_SNP_FULL, spare_line(e.cfg, 70), false, 0);
    });
    wait_cycles(150);
    act("", [](Env& e) {
      uint32_t busy = 1u << 22 | 1u << 18;
      e.apb.push_check(EHN_STATUS, busy, 0);
    });
    wait_quiet();
    act("", [](Env& e) {
      e.rni[1]->wdata_delay = nullptr;
      uint32_t idle = EHN_STATUS_IDLE_MASK << EHN_STATUS_IDLE_SHIFT;
      e.apb.push_check(EHN_STATUS, idle, idle);
    });
    wait_apb();

    // Request record: the first error is kept and the overflow count saturates at 255
    act("request record overflow", [this](Env& e) { first_txn = e.rni[0]->issue(REQ_READ_ONCE, unmapped, false, 0, true); });
    wait_quiet();
    act("", [this](Env& e) {
      for (int k = 1; k < REQ_ERRORS; k++)
        e.rni[k % 2]->issue(k % 3 ? REQ_READ_ONCE : REQ_CLEAN_INVALID, unmapped + k, false, 0, true);
    });
    wait_quiet();
    act("", [this](Env& e) {
      uint32_t s = EHN_ERR_SRC_REQ;
      e.apb.push_check(EHN_ERR_STATUS(s), ~0u, status(EHN_ERR_SEV_UNCORR, 255));
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, (uint32_t)e.line_addr(unmapped));
      e.apb.push_check(EHN_ERR_INFO(s), 0xff, (uint32_t)first_txn);
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, EHN_IRQ_SRC(s));

      // A write with no byte enabled or without bit 0 clears nothing
      e.apb.push_write_strb(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 0);
      e.apb.push_write(EHN_ERR_STATUS(s), 0xfffffffeu);
      e.apb.push_check(EHN_ERR_STATUS(s), ~0u, status(EHN_ERR_SEV_UNCORR, 255));
      e.apb.push_write_strb(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID, 1);
      e.apb.push_check(EHN_ERR_STATUS(s), ~0u, 0);
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, 0);
    });
    wait_apb();

    // Link record: three RSP flits with a header parity error, dropped and logged as fatal
    act("link record overflow", [](Env& e) {
      for (uint32_t k = 0; k < 3; k++) {
        RspFlit r;
        r.tgt_id = e.cfg.slice_nid;
        r.src_id = e.cfg.rnf_base + 1;
        r.txn_id = 0x21 + k;
        r.opcode = RSP_SNP_RESP;
        e.send(CH_RSP, r.pack(), 1);
      }
    });
    wait_quiet();
    act("", [](Env& e) {
      uint32_t s = EHN_ERR_SRC_LINK;
      e.apb.push_check(EHN_ERR_STATUS(s), ~0u, status(EHN_ERR_SEV_FATAL, 2));
      e.apb.push_check(EHN_ERR_ADDR_LO(s), ~0u, 0);
      e.apb.push_check(EHN_ERR_INFO(s), ~0u, 0x21u << 24 | 1u << 8);
      e.apb.push_check(EHN_IRQ_STATUS, ~0u, EHN_IRQ_SRC(s));
      e.apb.push_check(EHN_ERR_STATUS(EHN_ERR_SRC_PROTO), ~0u, 0);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();

    // Protocol record: snoop responses that no snoop asked for
    act("protocol record overflow", [](Env& e) {
      for (uint32_t k = 0; k < 4; k++) {
        RspFlit r;
        r.tgt_id = e.cfg.slice_nid;
        r.src_id = e.cfg.rnf_base + 2;
        r.txn_id = 0x30 + k;
        r.opcode = RSP_SNP_RESP;
        e.send(CH_RSP, r.pack());
      }
    });
    wait_quiet();
    act("", [](Env& e) {
      uint32_t s = EHN_ERR_SRC_PROTO;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_OVF_MASK << EHN_ERR_STATUS_OVF_SHIFT,
                       EHN_ERR_STATUS_VALID | 3u << EHN_ERR_STATUS_OVF_SHIFT);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
      e.apb.push_check(EHN_ERR_STATUS(s), ~0u, 0);
    });
    wait_apb();

    // pLRU record: two double-bit errors in two sets
    act("pLRU record overflow", [](Env& e) {
      for (int k = 0; k < 2; k++) {
        uint64_t line = spare_line(e.cfg, 50 + k);
        int row = (int)(line & (e.cfg.sf_sets - 1));
        e.sfp->upset(row, 1);
        e.sfp->upset(row, 4);
        e.rnf[k]->issue(REQ_READ_SHARED, line, true, 0);
      }
    });
    wait_quiet();
    act("", [](Env& e) {
      uint32_t s = EHN_ERR_SRC_PLRU;
      e.apb.push_check(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID | EHN_ERR_STATUS_OVF_MASK << EHN_ERR_STATUS_OVF_SHIFT,
                       EHN_ERR_STATUS_VALID | 1u << EHN_ERR_STATUS_OVF_SHIFT);
      e.apb.push_write(EHN_ERR_STATUS(s), EHN_ERR_STATUS_VALID);
    });
    wait_apb();

    // Corrected SF errors count one per corrected read, and a write of any value clears the count
    act("corrected-error counts", [](Env& e) {
      for (int k = 0; k < 3; k++) {
        uint64_t line = spare_line(e.cfg, 60 + k);
        uint64_t set = line & (e.cfg.sf_sets - 1);
        e.sf[set & 3]->upset((int)(set >> 2), 5 + k);
        e.rni[0]->issue(REQ_READ_ONCE, line, false, 0);
      }
    });
    wait_quiet();
    act("", [](Env& e) {
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SF), ~0u, 3);
      e.apb.push_write_strb(EHN_CE_COUNT(EHN_CE_SF), 0, 0x4);
      e.apb.push_check(EHN_CE_COUNT(EHN_CE_SF), ~0u, 0);
      e.apb.push_write(EHN_IRQ_ENABLE, EHN_IRQ_MASK);
    });
    wait_apb();
    epilogue();
  }
};

TestRegistration reg_records("register-records", maker<RecordsTest>());

}  // namespace

}  // namespace ehn
