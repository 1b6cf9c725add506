// Link errors on several channels in one cycle

#include "ehn_tb_steps.h"

namespace ehn {

namespace {

// Header parity errors on REQ, RSP and DAT flits sampled in the same cycle share one LINK record
struct LinkParityChannelsTest : StepTest {
  struct Case {
    const char* label;
    uint32_t req_chunks;  // failing chunks per channel, 0 for no flit
    uint32_t rsp_chunks;
    uint32_t dat_chunks;
    uint64_t addr;
  };
  std::vector<Case> cases;
  bool watch = false;
  uint64_t sent_at[CH_COUNT] = {};
  int sent_count = 0;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.in_flit_prob = 1.0;
    cfg.allow_irq = true;
    uint64_t high = 0x9a7654321000ull;
    uint64_t low = cfg.region_base + 0x5540;
    cases = {
        {"REQ and RSP", 0x1, 0x1, 0, high},
        {"REQ and DAT", 0x2, 0, 0x10, low},
        {"REQ, RSP and DAT", 0x3, 0x1, 0x20, high + 0x40},
        {"RSP and DAT", 0, 0x1, 0x30, 0},
        {"REQ and RSP, REQ chunk 1", 0x2, 0x1, 0, low + 0x80},
        {"REQ and DAT, both header chunks of DAT", 0x1, 0, 0x30, high + 0xfc0},
        {"REQ alone", 0x1, 0, 0, high + 0x100},
    };
  }

  void start(Env& env) override {
    env.corrupt_in = [this, &env](Chan ch, const Bits&) -> uint32_t {
      if (watch) {
        sent_at[ch] = env.now;
        sent_count++;
      }
      return 0;
    };
    StepTest::start(env);
  }

  // Send the flits of one case in one cycle; the idle link holds every credit
  void send_case(Env& e, int n, const Case& c) {
    uint32_t base = e.cfg.rnf_base;
    watch = true;
    sent_count = 0;
    if (c.req_chunks) {
      ReqFlit q;
      q.tgt_id = e.cfg.slice_nid;
      q.src_id = base + 2;
      q.txn_id = 0xc0 + n;
      q.opcode = REQ_READ_SHARED;
      q.exp_comp_ack = 1;
      q.addr = c.addr;
      e.send(CH_REQ, q.pack(), c.req_chunks);
    }
    if (c.rsp_chunks) {
      RspFlit a;
      a.tgt_id = e.cfg.slice_nid;
      a.src_id = base + 3;
      a.txn_id = 0x20 + n;
      a.opcode = RSP_COMP_ACK;
      e.send(CH_RSP, a.pack(), c.rsp_chunks);
    }
    if (c.dat_chunks) {
      DatFlit d;
      d.tgt_id = e.cfg.slice_nid;
      d.src_id = base + 4;
      d.txn_id = 0x30 + n;
      d.opcode = DAT_NON_COPY_BACK_WR_DATA;
      d.be = 0xffffffffu;
      for (int i = 0; i < BEAT_BYTES; i++) d.data[i] = (uint8_t)e.rng.next();
      e.send(CH_DAT, d.pack(), c.dat_chunks);
    }
  }

  static int channels(const Case& c) { return (c.req_chunks ? 1 : 0) + (c.rsp_chunks ? 1 : 0) + (c.dat_chunks ? 1 : 0); }

  void check_case(Env& e, int n, const Case& c) {
    watch = false;
    if (sent_count != channels(c)) {
      fail("%s: %d flits sent, expected %d", c.label, sent_count, channels(c));
      return;
    }
    uint64_t at = 0;
    for (int ch : {CH_REQ, CH_RSP, CH_DAT}) {
      bool used = (ch == CH_REQ && c.req_chunks) || (ch == CH_RSP && c.rsp_chunks) || (ch == CH_DAT && c.dat_chunks);
      if (!used) continue;
      if (at && sent_at[ch] != at) {
        fail("%s: the flits were not sampled in one cycle", c.label);
        return;
      }
      at = sent_at[ch];
    }
    uint32_t txn = c.dat_chunks ? 0x30u + n : c.rsp_chunks ? 0x20u + n : 0xc0u + n;
    uint32_t info = c.req_chunks << EHN_LINK_INFO_REQ_SHIFT | c.rsp_chunks << EHN_LINK_INFO_RSP_SHIFT |
                    c.dat_chunks << EHN_LINK_INFO_DAT_SHIFT | txn << EHN_LINK_INFO_TXN_SHIFT;
    uint64_t addr = c.req_chunks ? c.addr : 0;
    note("%s: expecting one fatal LINK record, address %012llx, INFO %08x", c.label, (unsigned long long)addr, info);
    uint32_t s = EHN_ERR_SRC_LINK;
    e.apb.push_check(EHN_ERR_STATUS(s), ~0u, EHN_ERR_STATUS_VALID | EHN_ERR_SEV_FATAL << EHN_ERR_STATUS_SEV_SHIFT);
    expect_record(e, s, EHN_ERR_SEV_FATAL, true, addr, ~0u, info);
    check_error_records(e, 0);
  }

  void build(Env& env) override {
    prologue(0);
    for (size_t n = 0; n < cases.size(); n++) {
      wait_quiet();
      act(std::string("header errors on ") + cases[n].label, [this, n](Env& e) { send_case(e, (int)n, cases[n]); });
      wait_cycles(60);
      act("", [this, n](Env& e) { check_case(e, (int)n, cases[n]); });
      wait_apb();

      // Serve a request after each case, so the dropped flits' credits have come back
      act("", [n](Env& e) {
        Requester& r = *e.rnf[(int)n % 4];
        uint64_t line = spare_line(e.cfg, (int)n);
        if (r.issue(REQ_READ_SHARED, line, true, 0) < 0) fail("ReadShared of line %llx not issued", (unsigned long long)line);
      });
      wait_quiet();
    }
    act("random traffic after the link errors", [this](Env& e) { traffic(e, true); });
    wait_cycles(4000);
    epilogue();
  }
};

TestRegistration reg_link_channels("link-parity-channels", maker<LinkParityChannelsTest>());

}  // namespace

}  // namespace ehn
