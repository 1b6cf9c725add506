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

  // A write whose data beat 0 carries a data-chunk error beside a REQ header error
  const uint32_t write_txn = 0xd0;
  int write_dbid = -1;
  uint64_t write_line = 0;
  LineData write_data;

  void configure(Config& cfg) override {
    mixed_weights(cfg);
    mixed_footprint(cfg);
    cfg.in_flit_prob = 1.0;
    cfg.allow_irq = true;
    cfg.mem_accept_poison = true;
    write_line = spare_line(cfg, 20);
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
        if (!sent_at[ch]) sent_at[ch] = env.now;
        sent_count++;
      }
      return 0;
    };

    // Take the slice's answers to the raw write, standing in for the requester model
    env.rni[1]->rsp_take = [this, &env](const RspFlit& f) {
      if (f.txn_id != write_txn || f.opcode == RSP_PCRD_GRANT) return false;
      if (f.opcode != RSP_COMP_DBID_RESP || f.resp_err != ERR_OK || write_dbid >= 0) {
        fail("raw WriteUniqueFull: unexpected %s with RespErr %u", rsp_op_name(f.opcode), f.resp_err);
        return true;
      }
      write_dbid = (int)f.dbid;
      env.refm->close_overlays(write_line);
      env.refm->monitor_clear(write_line);
      return true;
    };
    StepTest::start(env);
  }

  // Send the flits of one case in one cycle; the idle link holds every credit
  void send_case(Env& e, int n, const Case& c) {
    uint32_t base = e.cfg.rnf_base;
    watch = true;
    sent_count = 0;
    for (auto& t : sent_at) t = 0;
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

  static int channels(const Case& c) {
    return (c.req_chunks ? 1 : 0) + (c.rsp_chunks ? 1 : 0) + (c.dat_chunks ? 1 : 0);
  }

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

  // WriteUniqueFull sent as raw flits, its data held until a REQ flit with a header error can go with beat 0
  void write_case() {
    act("REQ header error beside a data-chunk error in write data", [this](Env& e) {
      ReqFlit q;
      q.tgt_id = e.cfg.slice_nid;
      q.src_id = e.cfg.rni_base + 1;
      q.txn_id = write_txn;
      q.opcode = REQ_WRITE_UNIQUE_FULL;
      q.addr = e.line_addr(write_line);
      e.send(CH_REQ, q.pack());
    });
    wait_for("CompDBIDResp of the raw write", [this](Env&) { return write_dbid >= 0; }, 2000);
    act("", [this](Env& e) {
      for (int i = 0; i < LINE_BYTES; i++) write_data.b[i] = (uint8_t)e.rng.next();
      e.refm->write_unique_data(write_line, write_data, ~0ull);
      watch = true;
      sent_count = 0;
      for (auto& t : sent_at) t = 0;
      ReqFlit q;
      q.tgt_id = e.cfg.slice_nid;
      q.src_id = e.cfg.rnf_base + 5;
      q.txn_id = 0xd1;
      q.opcode = REQ_READ_SHARED;
      q.exp_comp_ack = 1;
      q.addr = 0x00c0ffee0000ull;
      e.send(CH_REQ, q.pack(), 0x2);
      for (int beat = 0; beat < 2; beat++) {
        DatFlit d;
        d.tgt_id = e.cfg.slice_nid;
        d.src_id = e.cfg.rni_base + 1;
        d.txn_id = (uint32_t)write_dbid;
        d.opcode = DAT_NON_COPY_BACK_WR_DATA;
        d.data_id = beat;
        d.be = 0xffffffffu;
        std::memcpy(d.data, write_data.b + 32 * beat, BEAT_BYTES);
        e.send(CH_DAT, d.pack(), beat == 0 ? 0x4 : 0);
      }
    });
    wait_cycles(60);
    act("", [this](Env& e) {
      watch = false;
      if (sent_count != 3 || sent_at[CH_REQ] != sent_at[CH_DAT]) {
        fail("the REQ flit and write-data beat 0 were not sampled in one cycle");
        return;
      }
      uint32_t info = 0x2u << EHN_LINK_INFO_REQ_SHIFT | 0x4u << EHN_LINK_INFO_DAT_SHIFT |
                      (uint32_t)write_dbid << EHN_LINK_INFO_TXN_SHIFT;
      note("expecting one fatal LINK record, address 00c0ffee0000, INFO %08x", info);
      uint32_t s = EHN_ERR_SRC_LINK;
      e.apb.push_check(EHN_ERR_STATUS(s), ~0u, EHN_ERR_STATUS_VALID | EHN_ERR_SEV_FATAL << EHN_ERR_STATUS_SEV_SHIFT);
      expect_record(e, s, EHN_ERR_SEV_FATAL, true, 0x00c0ffee0000ull, ~0u, info);
      check_error_records(e, 0);
    });
    wait_apb();
    then("", clean_step({write_line}));
    act("", [this](Env& e) {
      if (e.mem->poison(write_line) != 0x04)
        fail("memory line %llx holds poison %02x after a data parity error in granule 2 of the write, expected 04",
             (unsigned long long)write_line, e.mem->poison(write_line));
    });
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
        if (r.issue(REQ_READ_SHARED, line, true, 0) < 0)
          fail("ReadShared of line %llx not issued", (unsigned long long)line);
      });
      wait_quiet();
    }
    wait_quiet();
    write_case();
    wait_quiet();
    act("random traffic after the link errors", [this](Env& e) { traffic(e, true); });
    wait_cycles(4000);
    epilogue();
  }
};

TestRegistration reg_link_channels("link-parity-channels", maker<LinkParityChannelsTest>());

}  // namespace

}  // namespace ehn
